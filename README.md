# Umbriel-LLRF

Umbriel-LLRF is a multi-channel digital low-level RF controller in
SystemVerilog for IHP SG13G2, on one 80 MHz clock. Its 16-bit ADC inputs
deliver two samples per clock. Each input is mixed to baseband, decimated by 8
and detected, a reference PLL locks 48-bit phase accumulators to the reference,
and every channel runs its own PI loop from its cavity pickup to its DAC at an
exact p/q ratio of the reference. Two builds ship: `ub_llrf_small` (3 channels,
7 inputs) and `ub_llrf_large` (6 channels, 13 inputs).

```
 adc[0] ref ──► front end ─► DDC ◄─ sin/cos(P) ─┐
                               │                │
                               ▼                │
                          reference PLL ──► rational synthesizer ──► base phase B,
                                              (P, B, wrap counters,   steps, slots
                                               global rotator)            │
 per channel k:                                                           ▼
 adc[1+2k] cavity ─► front end ─► DDC ─┬─► CORDIC ─┐              ratio NCO p/q
 adc[2+2k] forward ─► front end ─► DDC ┘     │     │                  │ sin/cos
                                             ▼     ▼                  │
                                   controller (I/Q or A/P PI) ─► upconverter ─► dac[k]
                                                                      ▲
 interlock[k] ─► sync ─► fault manager ───────────── trip ────────────┘

 APB4 ─► register file (shadow and active banks, commit, status, irq)
```

The specification is [doc/interface.rst](doc/interface.rst). The design review
table is [doc/design_review.rst](doc/design_review.rst), the test plan
[doc/test_plan.rst](doc/test_plan.rst) and the timing results
[doc/timing.rst](doc/timing.rst). The register header for software is
[sw/ub_llrf_regs.h](sw/ub_llrf_regs.h).

## Features that work today

- Front end with offset and gain trim, saturation and per-sample overrange
  flags, reported as sticky status bits with an interrupt.
- DDC per input: two-sample-parallel mixer, third-order CIC by 8 aligned to the
  4-clock frame, three programmable complex compensator taps.
- 14-iteration vectoring CORDIC per channel, shared by the cavity, forward and
  drive streams.
- Channel controller in I/Q mode (default) and amplitude/phase mode with a
  bumpless switch, complex proportional gain, clamped integrator with
  anti-windup, ramped amplitude and phase setpoints, and a trip input.
- Upconverter applying each drive on arrival, with a trip gate into the DAC
  register.
- Reference PLL with the quadrature-arm detector (one stable zero), clamped PI
  filter, lock status and a hold interface with a qualified history.
- Rational synthesizer: 48-bit PLL and base accumulators, wrap counters for
  q = 2..31, exact p/q channel phases with a remainder, a radix-2 divider per
  channel, slot scheduling of loads, and the global phase rotator.
- Interlock and fault manager per channel: asynchronous interlock input
  through a two-flop synchronizer, cavity collapse and forward power trips,
  first cause, causes and timestamp, DAC zero within 4 clocks, re-arm rules.
- APB4 register file with shadow and active banks, atomic commit at slot
  boundaries, pending bits, sticky status, interrupts and 64-bit read latches.
- RAM wrapper `ub_ram_sp` with a behavioral model and a mapping to two SRAM
  macros, for the capture buffers that come later.

## Measured results

Each figure names the make target that measured it.

| figure | target | limit | measured |
|---|---|---|---|
| cavity input to DAC latency, I/Q mode, both builds | `make test-top-latency-small test-top-latency-large` | 32 clocks | 26 clocks |
| cavity input to DAC latency, amplitude/phase mode, both builds | same | 64 clocks | 47 clocks |
| closed-loop rms error against the floating-point model, I/Q mode | `make test-top-hold-iq-small` | within 10 % | 319.5 against 319.5 |
| closed-loop rms error against the floating-point model, A/P mode | `make test-top-hold-ap-small` | within 10 % | 336.2 against 336.2 |
| DDC plus detector amplitude error, 23.06 / 46.12 / 4.612 MHz | `make test-ddc` | 0.02 % FS | 0.0016 / 0.0013 / 0.0016 % FS |
| DDC plus detector phase error, same carriers | `make test-ddc` | 0.02 deg | 0.008 / 0.010 / 0.009 deg |
| sine and cosine error over all 2^20 phases | `make test-sincos` | 2 LSB | 1 LSB |
| channel phase against the exact model, 10,000,000 clocks at 1/5 and 2/1 | `make test-synth` | under 1 LSB | 0 LSB |
| channel phase relation to the reference at the DAC, 1/1, 2/1, 1/5 | `make test-top-pll-lock-small` | | within 0.2 deg |
| reference PLL lock from 12 start phases at +/-350 Hz (unit) | `make test-pll` | | slowest 222 us |
| interlock to DAC zero, counting the start edge | `make test-fault` | 4 clocks | 4 clocks |
| worst setup slack at the slow corner, small / large build | `make synth-ub_llrf_small`, `make synth-ub_llrf_large` | 0 ns | -2.27 / -3.50 ns |

## Running

Test command: `make ci`

`make ci` runs `lint` (Verilator and slang on both builds), `elab` (synthesis
reads both builds and refuses latches, loops and bad drivers) and `test` (unit
and top-level tests). `make formal` runs the SymbiYosys proofs and
`make synth` synthesizes both builds at the slow corner. CI runs
`bash .ci/run`, which installs NumPy and SciPy and calls the test command
above. The team's tools, their versions and which one runs each step are
described in [tools/README.rst](tools/README.rst).

## Known issues

- Slow-corner timing is not met after two attempts. `make synth` reports a
  worst setup slack of -2.27 ns (small build) and -3.50 ns (large build), and
  synthesis's layout estimate misses by 0.21 ns and 0.15 ns. The worst path
  is the ratio NCO's 48-bit phase accumulator, where the remainder carry and
  the step add share one clock. [doc/timing.rst](doc/timing.rst) has the
  units and the paths.
- `ub_channel` synthesizes to about 109,000 cells, beyond the 40,000 cells per
  unit that the layout plan assumes, and `make pnr` is not set up yet.
- The reference monitor is not built. Hold is never asserted at the top level,
  `ref_present`, `ref_loss`, `ref_return` and `DROPOUT_COUNT` stay zero, and
  the dropout tests (50 dropouts, a trip during a dropout) are not written. The
  hold path is tested only in the synthesizer and PLL unit benches.
- Capture buffers are not built. Capture windows read zero and capture status
  stays clear. `ub_ram_sp` is tested on its own only.
- The tuner is not built. Its outputs stay low and `TUNER_STEPS` reads zero.
  The limit switches are synchronized and reported in `CH_STATUS.tuner_limit`.
- `make formal-rational` is a bounded proof to 44 clocks at a 4-bit phase. It
  covers one ratio load and a word change, not a second load or a rotator step
  after a load, and an unbounded proof was undecided. `make formal` is not in
  CI yet.
- Two mutants (M05, M24) are waived as equivalent by argument, because the
  equivalence check cannot use the invariant that makes them equivalent.
- Line and branch coverage (`make coverage`) is not set up yet. The top-level
  bench compiles in Verilator, but no coverage figure is claimed.
- A compensator tap commit mixes old and new taps in the next two DDC outputs,
  because the older taps are summed ahead of the newest.
- After an I/Q to amplitude/phase switch the new integrators load from the
  detector output of a drive one to two frames old. The drive step stays
  within the bound of the specification in the tests.
- A PLL frame that arrives during hold still updates the integrator if its
  update lands after hold falls.
