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
              reference monitor ─ hold ─┐       │
                               │        ▼       │
                          reference PLL ──► rational synthesizer ──► base phase B,
                                              (P, B, wrap counters,   steps, slots
                                               global rotator)            │
 per channel k:                                                           ▼
 adc[1+2k] cavity ─► front end ─► DDC ─┬─► CORDIC ─┐              ratio NCO p/q
 adc[2+2k] forward ─► front end ─► DDC ┘     │     │                  │ sin/cos
                                  │          ▼     ▼                  │
                                  │  controller (I/Q or A/P PI) ─► upconverter ─► dac[k]
                                  │          │                        ▲
                                  ├──► capture buffer (SRAM)          │
                                  └──► tuner ─► step[k], dir[k]       │
 interlock[k] ─► sync ─► fault manager ───────────── trip ────────────┘

 APB4 ─► register file (shadow and active banks, commit, status, irq, capture windows)
```

The specification is [doc/interface.rst](doc/interface.rst). The design review
table is [doc/design_review.rst](doc/design_review.rst), the test plan
[doc/test_plan.rst](doc/test_plan.rst) and the timing results
[doc/timing.rst](doc/timing.rst). The register header for software is
[sw/ub_llrf_regs.h](sw/ub_llrf_regs.h).

## Features

- Front end with offset and gain trim, saturation and per-sample overrange
  flags, reported as sticky status bits with an interrupt.
- DDC per input: two-sample-parallel mixer, third-order CIC by 8 aligned to the
  4-clock frame, three programmable complex compensator taps that a bank
  commit changes together at one output.
- 14-iteration vectoring CORDIC per channel, shared by the cavity, forward and
  drive streams.
- Channel controller in I/Q mode (default) and amplitude/phase mode with a
  bumpless switch, complex proportional gain, clamped integrator with
  anti-windup, ramped amplitude and phase setpoints, and a trip input. The two
  modes share two gain multiplies over the frame.
- Upconverter applying each drive on arrival, with a trip gate into the DAC
  register.
- Reference PLL with the quadrature-arm detector (one stable zero), clamped PI
  filter and lock status.
- Reference monitor with programmable loss and return thresholds and a return
  debounce. Track-and-hold freezes the PLL integrator, the frequency word,
  every channel step, the rotator and all ratio state from a qualified history
  set, defers synthesizer and ratio commits to the return, and counts
  dropouts.
- Rational synthesizer: 48-bit PLL and base accumulators, wrap counters for
  q = 2..31, exact p/q channel phases with a remainder, a radix-4 divider per
  channel, slot scheduling of loads, and the global phase rotator.
- Interlock and fault manager per channel: asynchronous interlock input
  through a two-flop synchronizer, cavity collapse and forward power trips,
  first cause, causes and timestamp, DAC zero within 4 clocks, re-arm rules.
- Capture buffer per channel: 4,096 words of I/Q in two SRAM macros, from the
  cavity, forward or drive stream with decimation, frozen a programmed number
  of writes after a trip or host trigger, read through an APB window with two
  wait states.
- Tuner controller per channel: wrapped cavity-forward phase error averaged
  over 2^n frames, deadband, step and direction pulses with programmable width
  and interval, limit switches, trip and low-amplitude stops, and a signed step
  count.
- APB4 register file with shadow and active banks, atomic commit at slot
  boundaries, pending bits, sticky status, interrupts and 64-bit read latches.

## Measured results

Each figure names the make target that measured it.

| figure | target | limit | measured |
|---|---|---|---|
| cavity input to DAC latency, I/Q mode, both builds | `make test-top-latency-small test-top-latency-large` | 32 clocks | 29 clocks |
| cavity input to DAC latency, amplitude/phase mode, both builds | same | 64 clocks | 49 clocks |
| closed-loop rms error against the floating-point model, I/Q mode | `make test-top-hold-iq-small` | within 10 % | 321.6 against 321.6 |
| closed-loop rms error against the floating-point model, A/P mode | `make test-top-hold-ap-small` | within 10 % | 341.0 against 341.1 |
| DDC plus detector amplitude error, 23.06 / 46.12 / 4.612 MHz | `make test-ddc` | 0.02 % FS | 0.0016 / 0.0013 / 0.0016 % FS |
| DDC plus detector phase error, same carriers | `make test-ddc` | 0.02 deg | 0.008 / 0.010 / 0.009 deg |
| sine and cosine error over all 2^20 phases | `make test-sincos` | 2 LSB | 1 LSB |
| channel phase against the exact model, 10,000,000 clocks at 1/5 and 2/1 | `make test-synth` | under 1 LSB | 0 LSB |
| channel phase relation to the reference at the DAC, 1/1, 2/1, 1/5 | `make test-top-pll-lock-small` | | within 0.2 deg |
| reference PLL lock from 12 start phases at +/-350 Hz (unit) | `make test-pll` | | slowest 222 us |
| 50 dropouts up to 500 us, return up to 300 Hz off at any phase, slowest re-lock | `make test-top-dropouts-1-small` to `-5-small` | 400 us | 44.9 us |
| same, worst residual against the pre-dropout relation at the DAC | same | 1 deg | 0.149 deg |
| half-turn return on the large build with 1/5 at two alignments | `make test-top-dropout-half-large` | 400 us, 1 deg | 47.7 us, 0.269 deg |
| interlock to DAC zero, counting the start edge | `make test-fault` | 4 clocks | 4 clocks |
| worst setup slack at the slow corner, netlist, small / large build | `make synth-ub_llrf_small`, `make synth-ub_llrf_large` | 0 ns | +0.669 / +0.293 ns |
| worst setup slack at the slow corner, layout estimate, small / large build | same | 0 ns | +2.33 / +1.76 ns |
| channel controller cells, before and after sharing the multiplies | `make synth-unit-ub_chan_ctrl` | | 29,960 to 14,148 |
| line and branch coverage of `rtl/`, small build | `make coverage` | 90 % | 99.7 % lines, 99.2 % branches |

## Running

Test command: `make ci`

`make ci` runs `lint` (Verilator and slang on both builds), `elab` (synthesis
reads both builds and refuses latches, loops and bad drivers), `test` (unit
and top-level tests), `formal` (the SymbiYosys proofs) and `mutants` (the
one-line faults of `dv/mutants/mutants.tsv`, each planted in a copy and run
against its test). `make synth` synthesizes both builds at the slow corner.
CI runs `bash .ci/run`, which installs NumPy and SciPy and calls the test
command above. From a fresh clone with an empty HOME it took 494 s on eight
cores. The team's tools, their versions and which one runs each step
are described in [tools/README.rst](tools/README.rst).

## Known issues

- `make pnr` is not set up, so no layout, routed timing or equivalence check
  of a routed netlist has been run. `ub_channel` synthesizes to about 97,000
  cells, beyond the 40,000 cells per unit that the layout plan assumes.
- The large build meets the slow corner with little margin (+0.293 ns in the
  netlist, `make synth-ub_llrf_large`) on the polar to I/Q lookup, and its
  register read path, which runs from port to port, meets the clock but not
  the aim that synthesis is given.
- `make formal-rational` is bounded: 48 clocks with free stimulus, 49 clocks
  for a rotator step under a fixed 3/5 ratio and 67 clocks for a second load
  (3/5, then 7/6) without hold, the PLL or rotator moves. With free ratios the
  solver did not reach those depths, and no unbounded proof was tried for the
  invariant. `make formal-hold` proves the freeze without a bound, but the
  constant advance of the accumulators during hold only to 64 clocks.
- Two mutants (M05, M24) are waived as equivalent by argument, because the
  equivalence check cannot use the invariant that makes them equivalent.
- The ratio NCO's divider keeps dividing the held word during hold. Its result
  is never applied, so no phase, step or word changes, but those working
  registers are not frozen.
- A held frequency word carries the proportional term of its slot, bounded by
  `PLL_KP * PLL_LOCK_THRESHOLD * 2^8` through `HOLD_QUALIFY`. In the dropout
  tests the held word was up to 177 Hz off the reference, which moved P by up
  to 28 degrees during a hold, and every re-lock absorbed it.
- After an I/Q to amplitude/phase switch the new integrators load from the
  detector output of a drive one to two frames old. The drive step stays
  within the bound of the specification in the tests.
- The capture tests cannot see a constant error in the post count, because the
  specification leaves each source's latency free. Capture words never written
  since power-up read as unknown in simulation, and the tests do not read them.
- The tuner tests do not cover the wrap of `TUNER_STEPS`, a phase error exactly
  at `TUNER_DEADBAND`, or the rounding of the average.
- Line and branch coverage is not in CI, because `make coverage` took 1,135 s
  on eight cores, most of it the Verilator build of the bench. It reported
  99.7% of lines (1,174/1,178) and 99.2% of branches (913/920) of `rtl/` on
  the small build against the 90% target, with three files excluded for the
  reasons in `dv/coverage/exclusions.txt`. The large build is not covered.
- The register file relies on the requester holding address, direction,
  strobes and write data stable from the setup phase to completion, as APB4
  requires. Assertions check it in simulation.
