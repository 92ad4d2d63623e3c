# Umbriel-LLRF 1.4.3

Umbriel-LLRF is a multi-channel digital low-level RF controller in
SystemVerilog for IHP SG13G2, on one 80 MHz clock. Its 16-bit ADC inputs
deliver two samples per clock. Each input is mixed to baseband, decimated by 8
and detected, a reference PLL locks 48-bit phase accumulators to the reference,
and every channel runs its own PI loop from its cavity pickup to its DAC at an
exact p/q ratio of the reference. A self-excited mode starts a cavity far off
its channel frequency, keeps it oscillating at its own resonance and lets the
tuner pull it in before the host hands it over to a locked mode. Adaptive
feedforward plays a drive table in step with a trigger and learns it from the
loop error of earlier pulses, so the repetitive part of beam loading shrinks
from pulse to pulse. Vector-sum control drives several cavities from one
amplifier: the leader's loop regulates the calibrated sum of its group's
cavity fields, while every cavity keeps its own tuner, trips and capture. In
pulsed operation each channel plays the setpoint of every RF pulse (fill,
flat top, decay) from a table of ramp segments, started by the block's trigger,
with its loop closed through the pulse and held between pulses. Two
builds ship: `ub_llrf_small` (3 channels, 7 inputs) and `ub_llrf_large` (6 channels,
13 inputs).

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
 adc[1+2k] cavity ─► front end ─► DDC ─┬─► CORDIC ◄─ sum ◄─┐          ratio NCO p/q
 adc[2+2k] forward ─► front end ─► DDC ┘     │             │               │ next phase
                                  │          │       vector sum ◄──────────┘
  cavity DDC outputs of all channels ───────────────► (ub_vsum: groups, shift,
                                  │          │        leader's phase, group trips)
                                  │          ▼             │ sum     │ sin/cos of the leader
                                  │  controller (I/Q, A/P or SEL) ◄┘         ▼
                                  │          └─────────────────────────► upconverter ─► dac[k]
                                  │          ▲ SEL_FREQ                      ▲
                                  │  frequency tracker ◄─ CORDIC             │
                                  │          ▼ SEL_FREQ                      │
                                  ├──► capture buffer (SRAM)                 │
                                  └──► tuner ─► step[k], dir[k]              │
 ff_trigger ─► sync ─► feedforward table (SRAM) ◄─► controller               │
            └────────► pulse sequencer (SRAM) ─► controller, fault manager,  │
                                                 tuner, capture              │
 interlock[k] ─► sync ─► fault manager ─► trip ─► vector sum (group trips) ──┘

 APB4 ─► register file (shadow and active banks, commit, status, irq, capture, feedforward and pulse table windows)
```

The specification is [doc/interface.rst](doc/interface.rst). The design review
table is [doc/design_review.rst](doc/design_review.rst), the test plan
[doc/test_plan.rst](doc/test_plan.rst) and the timing results
[doc/timing.rst](doc/timing.rst). The register header for software is
[sw/ub_llrf_regs.h](sw/ub_llrf_regs.h).

## Features

Release 1.0 holds every feature of the requirements. Four later releases add
items of the requirements' later work:

- 1.1 the self-excited mode (SEL)
- 1.2 adaptive feedforward for repetitive beam loading
- 1.3 vector-sum control of several cavities from one amplifier
- 1.4 pulsed operation from ramp tables

Each feature below is built in both builds and exercised at the top level by
the tests named beside it (`make test-top-<name>-small` and `-large`, or
`-small` alone where marked).

| feature | top-level tests |
|---|---|
| Front end: two-sample words, offset and gain trim, saturation, per-sample overrange flags as sticky status with an interrupt | `overrange` |
| DDC per input: two-sample-parallel mixer, third-order CIC by 8 aligned to the 4-clock frame, three complex compensator taps committed together | `latency`, `hold-iq`, `pll-lock`, `capture-latency` |
| 14-iteration vectoring CORDIC per channel for the cavity, forward and drive streams | `hold-ap`, `ref-sweep`, `tuner-exact` |
| Channel controller: I/Q mode (default) and amplitude/phase mode with a bumpless switch, PI with clamped integrator and anti-windup, ramped setpoints, output clamp, two shared gain multiplies, every field of a frame from the bank of one clock | `hold-iq`, `hold-ap`, `mode-switch`, `limit-change`, `ramp`, `ramp-first-step`, `latency`, `bank-split` |
| Upconverter and DAC register with the trip gate | `latency`, `trip`, `trip-rearm` |
| Reference PLL: multiplier detector with one stable zero in a turn, clamped PI filter, lock status | `ref-sweep`, `pll-lock`, `pll-freq-read` |
| Reference monitor with loss and return thresholds and a return debounce, and track-and-hold of the PLL integrator, frequency word, channel steps, rotator and ratio state | `dropouts-1` to `-5`, `dropout-edge` and `dropout-reset` (small), `dropout-half`, `dropout-spark` |
| Rational synthesizer: 48-bit PLL and base accumulators, wrap counters, exact p/q channel phases with a remainder for p and q up to 31, host choice of alignment, slot-scheduled loads | `pll-lock`, `ratio-refuse`, `ratio-load-edge`, `ratio-refused-edge`, `word-overflow`, `dropout-ratio` (small) |
| Global phase rotator with ramped steps | `rotator`, `rot-prep`, `commit-edge-move`, `dropout-rotator` (small) |
| Interlock and fault manager: synchronized interlock input, cavity collapse and forward power trips, first cause, causes and timestamp, DAC zero within 4 clocks, re-arm and ramp from zero | `trip`, `trip-rearm`, `trip-commit`, `trip-mode`, `dropout-trip` (small) |
| Capture buffer: 4,096 I/Q words per channel in two SRAM macros, cavity, forward or drive source with decimation, frozen a programmed count after a trip or host trigger, read through an APB window | `capture-trip`, `capture-host`, `capture-reset`, `capture-latency`, `capture-drive-trip`, `capture-window` |
| Tuner: wrapped cavity-forward phase error averaged over 2^n frames, deadband, step and direction pulses, limit switches, trip and low-amplitude stops, a signed step count that the host can load, a new window with the new fields after a change of the mode, the follower role or pulsed operation | `tuner-move`, `tuner-half-turn`, `tuner-limits`, `tuner-stop`, `tuner-exact`, `tuner-deadband`, `tuner-deadband-enable`, `tuner-rounding`, `tuner-steps-wrap`, `tuner-mode-fields`, `tuner-mode-pulsed`, `tuner-mode-follower`, `tuner-pulse-start`, `tuner-pulse-copy`, `tuner-pulse-width`, `tuner-trip-start`, `tuner-amp-start` |
| APB4 register file: shadow and active banks, atomic commit at slot boundaries, pending bits, sticky status, interrupts, 64-bit read latches | `apb`, `apb-random`, `commit-edge-control`, `commit-edge-synth`, `commit-edge-channel`, `commit-edge-again`, `commit-edge-race`, `ratio-refuse`, `dropout-commit` (small) |
| Self-excited mode: drive phase from the cavity phase with a ramped loop-phase offset and a delay term, held without field, the amplitude loop of A/P mode, the phase setpoint following the cavity for a bumpless handover, bumpless entry from both locked modes, trips and re-arm as in every mode | `sel-latency`, `sel-start-up`, `sel-start-down`, `sel-error`, `sel-detune-step`, `sel-handover-iq`, `sel-handover-ap`, `sel-entry-iq`, `sel-entry-ap`, `sel-trip`, `sel-trip-commit`, `sel-dropout`, `sel-reset` |
| Frequency tracker per channel: windowed phase advance of the cavity without a divide, `SEL_FREQ` in 2^-32 turn per frame, estimate-valid bit, `sel_in_window` status and interrupt | `sel-freq`, `sel-avg`, `sel-min-amp`, `sel-window-poll` |
| Tuner in SEL: steps on the frequency estimate with its own deadband, once per window | `sel-pull-in`, `sel-tuner-start` |
| SEL in the register file and capture: the reserved mode refused, ratio and alignment commits refused around SEL, the drive source at the A/P latency | `sel-mode-reserved`, `sel-ratio-refuse`, `sel-capture` |
| Feedforward trigger: `ff_trigger_i` through a synchronizer and edge detect, or the `FF_TRIGGER` register, reaching every channel in one clock; refused while a pulse, clear or table write runs, when tripped or outside I/Q mode | `ff-trigger`, `ff-both-triggers`, `ff-period`, `ff-mode`, `ff-write-refused` |
| Feedforward pulse per channel: delay, play of up to 1,024 entries of 2^0 to 2^7 frames, observation and an 8-frame tail, fields taken at the trigger, the table value joining the I/Q sum ahead of the output clamp with no added latency | `ff-latency`, `ff-trigger`, `ff-commit` |
| Learning: entry averages of the loop error, [1 2 1]/4 smoothing, complex gain, rounded leak, clamp-flag hold against windup, `FF_LIMIT`, `FF_ERR_LIMIT`, learned half kept pending and swapped in at the next accepted trigger | `ff-learn`, `ff-learn-off`, `ff-stability`, `ff-clamp`, `ff-leak`, `ff-err-limit` |
| Drop causes (trip, mode, hold, error limit, clear, disable, ratio change), stops, status, counters and events with interrupts | `ff-trip`, `ff-collapse-late`, `ff-dropout`, `ff-disable`, `ff-ratio`, `ff-clear-mid`, `ff-stop-phase` |
| Table of 2,048 x 64 bits per channel in one SRAM macro, cleared after reset and on command, host window at 6 wait states with the Q word latched on the I read and writes landing in both halves | `ff-host-table`, `ff-reset-clear`, `ff-swap-read`, `ff-throughput`, `ff-fields`, `ff-reset-mid` |
| Vector-sum groups from each channel's `VS_LEADER`: leader, followers, standalone and invalid roles decided every clock, a leader outside the build refused at the write | `vs-membership`, `vs-reset` |
| Vector-sum stage for every channel: the group's calibrated cavity I/Q summed at full width, shifted by 0 to 3 with rounding and saturated in one registered stage, with an overflow event; the sum as loop measurement, detector stream, readback and capture source | `vs-latency`, `vs-loop`, `vs-shift`, `vs-capture`, `vs-detector` |
| Loops on the sum: I/Q and A/P regulate it, SEL tracks the leader's own cavity with the sum's amplitude and phase setpoint, feedforward plays and learns on the leader | `vs-loop`, `vs-sel`, `vs-ff` |
| Followers: loop held idle with the DAC at zero, triggers refused, tuner on the cavity-forward phase, both DDCs on the leader's oscillator, selected from the next phase with no added clock | `vs-ratio`, `vs-tuner`, `vs-dropout`, `vs-ff`, `vs-ff-disabled` |
| Group trips: a level in the leader while any follower is tripped, an event in the followers, the leader's DAC gated by its followers' trips, the leader's re-arm refused while a follower is tripped | `vs-trip`, `vs-trip-commit`, `vs-rearm`, `vs-join-tripped` |
| Pulse sequencer per channel: the feedforward trigger accepted or refused (pulse running, table clear busy, tripped, no valid table) with its event, `PULSE_DELAY` and a fixed first frame, up to 64 ramp segments with amplitude and phase targets, steps, durations and flags, ended by the `last` flag, segment 63 or a zero duration, status, pulse count and interrupts | `pulse-latency`, `pulse-period`, `pulse-period-phase`, `pulse-loop-iq`, `pulse-loop-ap` |
| Pulse table of 256 x 64 bits per channel in one SRAM macro, two halves, cleared after reset, host window at 5 wait states with the segment landing whole at its last word, writes to the active half and zero durations refused, a swap command applied at the next accepted trigger | `apb`, `apb-random`, `pulse-swap`, `pulse-mode` |
| Controller in pulsed operation: the ramp takes its targets and steps from the playing segment, the loop held between pulses, pulsed operation on and off in idle and mid-pulse, SEL with pulsed operation refused, every feedback latency as in CW | `pulse-latency`, `pulse-loop-iq`, `pulse-loop-ap`, `pulse-mode` |
| Trips in pulsed operation: collapse runs started in `collapse`-flagged frames lined up with the detector sample, the established flag kept clear, and after leaving pulsed operation or a group set again only once the ramp has settled | `pulse-trip` |
| Feedforward, tuner, capture and groups in pulsed operation: the table's trigger taken only with the sequencer's and a pulse past its RF pulse dropped with cause bit 7, tuner windows of `tuner`-flagged frames only, the pulse-start capture freeze replaced by a trip, the leader's pulse state to its followers, a table that starts to play while the loop is held, a table playing when pulsed operation is left | `pulse-ff`, `pulse-ff-early`, `pulse-ff-exit`, `pulse-tuner`, `pulse-capture`, `pulse-vs` |

The unit benches, the proofs and the mutants of `make ci` are described in
[doc/test_plan.rst](doc/test_plan.rst).

## Measured results

Each figure names the make target that measured it.

| figure | target | limit | measured |
|---|---|---|---|
| cavity input to DAC latency, I/Q mode, both builds | `make test-top-latency-small test-top-latency-large` | 32 clocks | 30 clocks |
| cavity input to DAC latency, amplitude/phase mode, both builds | same | 64 clocks | 51 clocks |
| closed-loop rms error against the floating-point model, I/Q mode | `make test-top-hold-iq-small` | within 10 % | 322.4 within the model's 290.0 to 354.5 |
| closed-loop rms error against the floating-point model, A/P mode | `make test-top-hold-ap-small` | within 10 % | 346.5 to 346.6 within the model's 311.9 to 381.2 |
| banks landing at every clock of amplitude/phase and SEL frames in flight: every captured drive against the model run with the bank of one clock per frame, both builds | `make test-top-bank-split-small test-top-bank-split-large` | no mismatch | none in 3,021 / 3,099 checks |
| cavity phase to DAC latency, SEL, both builds | `make test-top-sel-latency-small test-top-sel-latency-large` | 64 clocks | 51 clocks |
| SEL start from zero field 400 kHz (40 half bandwidths) above and below, clock of 90% of the setpoint, both builds | `make test-top-sel-start-up-small test-top-sel-start-down-small` and `-large` | the model's 2,323 plus 10% | 2,323 on every channel |
| same, I/Q mode with the same drive limit and detuning, peak field | same | under 10% of the setpoint | 7.0% |
| closed-loop amplitude error in SEL against the model | `make test-top-sel-error-small` | within 10% | rms 1,267.5 at most, within 1,116.3 to 1,408.7 |
| `SEL_FREQ` against the model's oscillation offset, 1,024-frame window, -1 MHz to +1 MHz | `make test-top-sel-freq-small test-top-sel-freq-large` | 1% or 10 Hz | within 4.2 Hz |
| tuner pull-in from 400 kHz above and below: steps in the wrong direction, `sel_in_window` interrupt | `make test-top-sel-pull-in-small` and `-large` | none, raised | none, raised on every channel |
| handover to I/Q / A/P: drive step, DAC relation to the reference off the model, rms error | `make test-top-sel-handover-iq-small`, `-ap-small` | switch bound, 1 deg, within 10% of the model | 702 of 1,283 / 492 of 1,281 LSB, DAC relation as the test checks, 4,307 against 4,250 / 4,546 against 4,555 |
| entry into SEL from I/Q and A/P, cavity 30 degrees off resonance, largest drive step, both builds | `make test-top-sel-entry-iq-small`, `-ap-small` and `-large` | switch bound | at most 27% of the bound (49.9 of 193.8 LSB small, 51.5 of 192.2 LSB large) |
| DDC plus detector amplitude error, 23.06 / 46.12 / 4.612 MHz | `make test-ddc` | 0.02 % FS | 0.0016 / 0.0013 / 0.0016 % FS |
| DDC plus detector phase error, same carriers | `make test-ddc` | 0.02 deg | 0.009 / 0.010 / 0.009 deg |
| sine and cosine error over all 2^20 phases | `make test-sincos` | 2 LSB | 1 LSB |
| channel phase against the exact model, 10,000,000 clocks at 1/5 and 2/1 | `make test-synth` | under 1 LSB | 0 LSB |
| channel phase relation to the reference at the DAC, 1/1, 2/1, 1/5 | `make test-top-pll-lock-small` | | within 0.22 deg |
| reference PLL lock from 12 start phases at +/-350 Hz (unit) | `make test-pll` | | slowest 222 us |
| 50 dropouts up to 500 us, return up to 300 Hz off at any phase, slowest re-lock | `make test-top-dropouts-1-small` to `-5-small` | 400 us | 44.9 us |
| same, worst residual against the pre-dropout relation at the DAC | same | 1 deg | 0.149 deg |
| half-turn return on the large build with 1/5 at two alignments | `make test-top-dropout-half-large` | 400 us, 1 deg | 47.7 us, 0.269 deg |
| interlock to DAC zero, counting the start edge | `make test-fault` | 4 clocks | 4 clocks |
| frame to capture write, cavity and forward / drive in I/Q / drive in A/P, both builds | `make test-top-capture-latency-small test-top-capture-latency-large` | as specified | 17 / 27 / 48 clocks |
| frame to capture write, drive in SEL, both builds | `make test-top-sel-capture-small test-top-sel-capture-large` | as specified (48 clocks) | 48 clocks |
| cavity input to DAC latency, I/Q mode with a feedforward table playing, both builds | `make test-top-ff-latency-small test-top-ff-latency-large` | 32 clocks, unchanged | 30 clocks, as without the table |
| feedforward trigger to DAC for a setup edge at frame phase 0 / 1 / 2 / 3, every channel, both builds | `make test-top-ff-trigger-small test-top-ff-trigger-large` | 32 clocks, fixed per phase | 17 / 16 / 19 / 18 clocks |
| peak amplitude / phase error in the beam window after 20 learned pulses, against the first pulse | `make test-top-ff-learn-small` and `-large` | 20% | 9.8% / 7.6% |
| RMS error in the beam window of every learned pulse against the model | same | within 10% | within 10% on every pulse, 1,015 to 57 against the model's 1,011 to 57 |
| the same pulses with learning off, pulse 21 against pulse 1 | `make test-top-ff-learn-off-small` and `-large` | no improvement beyond 10% | RMS 0.950 (model 0.950) |
| 100 learned pulses with leak and smoothing, largest RMS error after pulse 20 against pulse 20 | `make test-top-ff-stability-small` and `-large` | +10% | +3.1% (194.9 against 189.1), table within `FF_LIMIT` |
| beam beyond the output clamp, largest table entry (review case AFF-7) | `make test-top-ff-clamp-small` and `-large` | the model's range | 4,356 at most against the model's 5,245 (50,528 without the clamp-flag rule) |
| learning law and pulse sequencer bit-exact against the integer model | `make test-ff-table` | no mismatch | none in 409,648 clocks |
| clear of both table halves | `make test-ff-table` | 2,048 frames | 683 frames (2,731 clocks at most) |
| table window reads during pulses at the shortest period | `make test-top-ff-throughput-small` and `-large` | fixed wait states, no entry missed | 1,556 reads at 6 wait states, no entry missed |
| vector-sum latency from a follower's cavity input and from the leader's own, in a group and standalone, I/Q / A/P / SEL, both builds | `make test-top-vs-latency-small test-top-vs-latency-large` | 32 / 64 / 64 clocks, the same in every configuration | 30 / 51 / 51 clocks in every configuration |
| closed loop of three cavities on one amplifier with detunings, rotations up to 180 degrees, gains 0.6 to 1.6, beam and detuning steps: the sum's rms and peak error against the model | `make test-top-vs-loop-small` (`-large` runs two groups) | within 10% | rms 444.4 against 444.8, peak 1,495 against 1,481; second group 467.6 against 468.5, peak 1,566 against 1,540 |
| each member's own amplitude and phase deviation, read back and captured, against the model | same | within 10% | within 10% for every member, both steps |
| detector on a follower's own stream with calibration taps, 0.11 to 0.95 of full scale, carriers held at their alignment | `make test-top-vs-detector-small` and `-large` | 0.02% FS, 0.02 deg | 0.0015% FS, 0.007 deg |
| sum shifts 0 to 3 with half-up rounding, saturation and the overflow event | `make test-top-vs-shift-small` and `-large` | exact | every captured word exact, overflow exactly on saturating sums |
| 20 learned pulses on a group leader: peak amplitude / phase error of the sum, RMS against the model | `make test-top-vs-ff-small` and `-large` | 20%, within 10% | 10% / 9%, RMS 1,766 to 110 against the model's 1,758 to 113 |
| any source of any member to the leader's DAC zero, counted as for its own sources | `make test-top-vs-trip-small` and `-large`, `make formal-group` | 4 clocks | 4 clocks, every member tripped and its capture frozen |
| SEL entry and handover on a group leader whose own pickup reads half the sum | `make test-top-vs-sel-small` and `-large` | switch bound, members within 2% | passed |
| pulse trigger setup edge to the first clock of segment 0, frame phase 0 / 1 / 2 / 3, every channel and pulse, `PULSE_DELAY` 0 and 1,000 frames, input and software triggers, both builds | `make test-top-pulse-latency-small test-top-pulse-latency-large` | fixed per phase, as specified | 9 / 8 / 11 / 10 clocks plus 4 per frame of delay, in all 32 pulses |
| same, to the first DAC word of segment 0 in an open loop, I/Q / A/P | same | fixed per phase, as specified | 33 / 32 / 35 / 34 and 34 / 33 / 36 / 35 clocks |
| cavity input to DAC latency inside a pulse, I/Q / A/P | same | 32 / 64 clocks, equal to CW | 30 / 51 clocks |
| closed loop over whole pulses (fill, flat top with a beam step, decay), flat-top rms and peak error against the model, I/Q mode | `make test-top-pulse-loop-iq-small` and `-large` | within 10% | rms 281.6 against 281.5, peak 643.8 against 645.9 |
| same, A/P mode | `make test-top-pulse-loop-ap-small` and `-large` | within 10% | rms 508.6 against 508.1, peak 946.3 against 936.1 |
| ramped setpoint of the sequencer against the integer model, random tables, triggers and swaps | `make test-pulse-seq` | no mismatch | none in 438,715 output checks over 396,856 result clocks, 734 pulses accepted and 980 triggers refused |
| 100 pulses at the shortest trigger period, then a trigger one frame early | `make test-top-pulse-period-small` and `-large` | none refused, then refused with its event | 100 pulses every 23 frames, none refused, the early trigger refused with `pulse_refused` |
| tables of changing length written and swapped during running pulses | `make test-top-pulse-swap-small` and `-large` | every pulse one whole table, active half refused | 6 pulses on 5 swaps, each its own table whole, every write to the active half refused |
| drive step when pulsed operation is left mid-pulse, I/Q / A/P, small build | `make test-top-pulse-mode-small` | the switch bound | 198 to 222 of 534 to 571 LSB / 82 to 139 of 350 to 417 LSB |
| feedforward learning over 20 pulses: rms error of the flat top against the model, peak amplitude / phase error against the first pulse | `make test-top-pulse-ff-small` and `-large` | within 10%, 20% | rms 720 to 67 against the model's 720 to 65, peak 582 to 81 LSB (14%) and 4.14 to 0.44 deg (11%) |
| first tuner step after a change of the mode, the follower role or pulsed operation inside a window, with a new `avg_log2` or `TUNER_DEADBAND` in the same commit or a slot before, 11 cases | `make test-top-tuner-mode-fields-small`, `-pulsed-small`, `-follower-small` and `-large` | 6 clocks after the last frame of the first window on the new fields, or no step where the new deadband forbids it | every case at that clock in both builds |
| tuner pulse and direction change start clocks: after a phase window (`c + 6`) and a SEL window (`4m + 39`), around the copy clock of a mode change, a disable or a new `TUNER_PULSE`, and at trip and amplitude stops | `make test-top-tuner-pulse-start-small` and `-large`, the same for `tuner-pulse-copy`, `tuner-pulse-width`, `tuner-trip-start`, `tuner-amp-start`, `sel-tuner-start` | at the specified clock | every pulse and direction change at its clock, 1,900 checks in each build |
| `COMMIT` completing in each of the 16 slot phases for the control, synthesizer and a channel bank, a move start and a ratio load in the last clock of a slot | `make test-top-commit-edge-control-small` and `-large`, the same for `-synth`, `-channel`, `-again`, `-race`, `-move`, `ratio-load-edge` | landing at the specified boundary | every landing at its boundary, 11,696 checks in each build |
| drive step when pulsed operation is left while a feedforward table plays, the table ending on the first and the second frame of an entry, both builds | `make test-top-pulse-ff-exit-small test-top-pulse-ff-exit-large` | the switch bound (proportional term plus 0.1% of full scale, 131 LSB) | at most 2.6 LSB beyond the proportional term, no table value after the stop |
| tuner pull-in over pulses with windows spanning pulses | `make test-top-pulse-tuner-small` and `-large` | no step in the wrong direction | none in 14 windows, cavity phase within 1.71 deg at the end |
| one whole pulse captured on the pulse-start freeze, then a trip in a later pulse | `make test-top-pulse-capture-small` and `-large` | the frozen count exact, the trip's record with `capture_replaced` | frozen at the edge writing the 240th frame after S0, every frame within 1% of the model pulse, replaced with the pointer at 239 and the bit set |
| pulsed group of three (two groups in the large build), flat-top rms and peak error of the sum against the model | `make test-top-pulse-vs-small` and `-large` | within 10% | rms 1,656 against 1,657, peak 2,253 against 2,191; second group rms 1,824 against 1,822, peak 2,367 against 2,347 |
| active half held through a pulse, pulse end within its bound, at small widths | `make formal-pulse` | proved | proved by k-induction of depth 8 at 4 and at 2 segments a half, every cover reached within 44 clocks |
| worst setup slack at the slow corner, netlist, small / large build | `make synth-ub_llrf_small`, `make synth-ub_llrf_large` | 0 ns | +0.212 / +0.204 ns |
| worst setup slack at the slow corner, layout estimate, small / large build | same | 0 ns | +1.97 / +0.33 ns |
| layout of 19 units, each from its present RTL: nets routed, router DRC violations | `make pnr` (each unit run as `make pnr-<unit>`) | all, 0 | all, 0 |
| least setup slack after layout, slow / fast corner | same | 0 ns | +2.718 / +4.656 ns (`ub_regfile_bank_chan`) |
| least hold slack after layout, slow / fast corner | same | 0 ns | +0.187 (`ub_ref_pll`) / +0.160 ns (`ub_regfile_bank_chan`) |
| routed netlist of every laid-out unit equal to its RTL | `make equiv-<unit>`, `make equiv-probe` | all, probe refused | 19 of 19 by the proofs of their layouts, `ub_chan_ctrl` and `ub_fault_mgr` proved on the present RTL and the other 17 on RTL unchanged since their proof, the probe's planted difference reported not equivalent |
| small and large build netlists, `latency`, `pll-lock`, `sel-latency`, `ff-latency`, `ff-trigger`, `vs-latency`, `vs-trip` and `pulse-latency` tests from unknown state | `make gate-sim` | pass | 16 of 16 passed, 30 / 51 / 51 / 30 clocks in both, 30 / 51 / 51 in every group configuration, trigger and group trip timing as specified, segment 0 and its first DAC word of all 32 pulses in the clocks of the RTL run |
| outputs of the small / large build netlist known after reset from unknown state | `make gate-xcheck` | no unknown bit | none in 5,252 / 6,020 clocks |
| line and branch coverage of `rtl/`, small build | `make coverage` | 90 % | 99.9 % lines, 99.6 % branches |
| cover points named in the test plan, each reached | same | 149 of 149 | 149 of 149 |

The layout table per unit is in [doc/timing.rst](doc/timing.rst) and the
equivalence and gate-level runs in [doc/signoff.rst](doc/signoff.rst).

## Running

Test command: `make ci`

`make ci` runs `lint` (Verilator and slang on both builds and on the unit tops
of `syn/units`), `elab` (synthesis reads both builds and refuses latches,
loops and bad drivers), `test` (unit and top-level tests), `formal` (the
SymbiYosys proofs), `mutants` (the one-line faults of
`dv/mutants/mutants.tsv`, each planted in a copy and run against its test)
and `coverage` (line and branch coverage of `rtl/` in Verilator with the test
plan's cover points). CI runs `bash .ci/run`, which installs NumPy and SciPy
into a virtual environment under `build/venv` and calls the test command above.
From fresh clones with an empty HOME the test command of release 1.4.3 took
970 s on all eight cores of an otherwise idle machine and 2,661 s pinned to
two cores with `taskset -c 0,1`, after about 10 s to build the virtual
environment. The mutants step, at 117 rows,
takes the longest, mostly for the equivalence proof of one mutant in the
register file core. The test plan gives the step times.

The release runs stay outside CI. `make synth` synthesizes both builds at the
slow corner. `make pnr` lays out every unit to GDS at both corners,
`make equiv` proves each routed unit equal to its RTL, and `make gate-sim`
and `make gate-xcheck` run the synthesized netlists. The team's tools, their
versions and which one runs each step are described in
[tools/README.rst](tools/README.rst).

## Known issues

None of these is a loss of data, a hang or a missing feature.

- The glue between the laid-out units (`ub_channel`, `ub_llrf`, the timer,
  the limit switch synchronizers and the build tops) is not laid out, and
  paths between units are timed only by the whole-build synthesis. The builds
  and `ub_channel` are past the 40,000 cells that we lay out in one piece, so
  `make pnr` lays out the units one at a time. The large build's register
  file has 54,106 cells (`make synth-unit-ub_regfile_large`), so its core
  (`ub_regfile_core_large`) and one channel bank (`ub_regfile_bank_chan`) are
  laid out instead, and its read path from the banks through the core to
  `prdata_o` is also timed only by the whole-build synthesis.
- The first stage of a sine and cosine lookup (`ub_sincos`) holds the least
  setup slack of both netlists at the slow corner, +0.212 ns and +0.204 ns
  (`make synth-ub_llrf_small`, `make synth-ub_llrf_large`). A change elsewhere
  can bring it under the 0.1 ns that we aim for, or past the clock, because
  the whole-build netlist moves by up to about a nanosecond in units that a
  change does not touch. The stage is not split, because that would mean
  laying out its users (`ub_ratio_nco`, `ub_rational_synth`,
  `ub_rational_synth_large` and `ub_chan_ctrl`) again.
  [doc/timing.rst](doc/timing.rst) gives each run.
- The large build's layout estimate meets the clock but not the aim that
  synthesis is given, on the register file's read path from the registered
  address to `prdata_o`. The small build's latest estimated path runs from the
  feedforward table's SRAM output, which takes about 9 ns from the clock, to
  its read register.
- Hold repair leaves +0.187 ns in `ub_ref_pll` at the slow corner, and
  +0.160 ns in `ub_regfile_bank_chan` and +0.167 ns in `ub_vsum` at the fast
  corner, with other units also between 0.17 and 0.2 ns at one corner. That
  is positive but under the 0.2 ns margin that the flow aims at. In
  `ub_pulse_seq` hold repair adds 600 buffers, a fifth of its layout, only 56
  of them in front of the macro, for a reason not known.
- The layouts are not checked by DRC or LVS, because the kit's KLayout decks
  are not part of `make pnr`. The one DRC run, recorded in
  [doc/timing.rst](doc/timing.rst), flagged pins inside the kit's SRAM macro
  only.
- `make formal-rational` is bounded: 48 clocks with free stimulus, 49 clocks
  for a rotator step under a fixed 3/5 ratio and 67 clocks for a second load
  (3/5, then 7/6) without hold, the PLL or rotator moves. With free ratios the
  solver does not reach those depths, and the invariant has no unbounded
  proof. `make formal-hold` proves the freeze without a bound, but the
  constant advance of the accumulators during hold only to 64 clocks.
- Two mutants (M05, M24) are waived as equivalent by argument, because the
  equivalence check cannot use the invariant that makes them equivalent.
- The ratio NCO's divider keeps dividing the held word during hold, so those
  working registers are not frozen. Its result is never applied, and no
  phase, step or word changes.
- A held frequency word carries the proportional term of its slot, bounded by
  `PLL_KP * PLL_LOCK_THRESHOLD * 2^8` through `HOLD_QUALIFY`. In the dropout
  tests the held word is up to 177 Hz off the reference, which moves P by up
  to 28 degrees during a hold, and every re-lock absorbs it.
- After an I/Q to amplitude/phase switch the new integrators load from the
  detector output of a drive one to two frames old. The drive step stays
  within the bound of the specification in the tests.
- Capture words never written since power-up read as unknown in simulation,
  and the tests do not read them.
- The capture drive source is tested in an open loop only, and in
  amplitude/phase mode to the detector's accuracy.
- The tuner tests place detected phases by trying up to 20 tap settings until
  both parities of the phase sum appear, so a change of the detector's
  rounding can make that search fail (it fails with a message).
- The tuner tests of the motion itself (`tuner-move`, `tuner-half-turn`,
  `tuner-limits`, `tuner-stop`, `tuner-exact`, `tuner-deadband` and the rest
  of that group) accept a decision up to 44 clocks after a window's last
  frame, because they check the direction and count of the steps. The
  decision and start clocks are checked by the `tuner-mode` and
  `tuner-pulse` tests, `tuner-trip-start`, `tuner-amp-start` and
  `sel-tuner-start`.
- `make equiv` proves the laid-out units only, with registers matched freely
  and no clock crossing signed off, so `interlock_ni` and `tuner_limit_ni` are
  proved as if synchronous. The glue of `ub_channel` and `ub_llrf` is covered
  at gate level only by `make gate-sim`, which runs without timing on the
  netlists that `make synth` must write first. No proof covers a whole
  build's netlist, because the checker left the small build's undecided
  ([doc/signoff.rst](doc/signoff.rst), Limits).
- On a SEL to I/Q handover the I/Q integrator takes the last SEL drive, which
  leaves the loop about eight frames before the first I/Q drive, because a
  SEL drive takes 21 clocks longer. With the cavity 2 kHz off, the first I/Q
  drive step is 702 LSB against the model's 369, inside the bound of 1,283
  (`make test-top-sel-handover-iq-small`). The model takes the drive of the
  frame before, and its entry frame falls one frame later than the design's.
- The first frame of a new mode and the SEL entry frame run on the bank
  before the commit, because an amplitude/phase or SEL frame takes every bank
  field, `SEL_FREQ` and the valid bit from clock `4m + 31`, four clocks before
  its detector output (specification, Amplitude/phase mode and Self-excited
  mode). So a commit that enters SEL on an empty cavity and changes
  `SEL_PHASE` keeps the old `SEL_PHASE` until the field rises above
  `SEL_MIN_AMP`, a new `SEL_MIN_AMP` for an entry must be committed one commit
  ahead, and a live entry frame's delay term rests on the locked mode's
  estimate, which is near zero.
- The frequency tracker reads `SEL_MIN_AMP` in clock `4m + 34`, so for one
  frame after a landing that changes it, the tracker's test of a live frame
  can differ from the loop's.
- `test-ctrl` gives the controller a valid estimate throughout, so the delay
  term's gate by the valid bit is tested at the top level only (`sel-start-up`,
  `sel-start-down`, `sel-detune-step`).
- The trip tests of the locked modes (`trip`, `trip-rearm`, `trip-commit`,
  `trip-mode`) require zeros up to the first new drive but do not check the
  first ramped frame, which the SEL trip tests do.
- The SEL handover and entry tests search a window of DAC words for the
  largest step rather than picking the first drive of the new mode, and they
  record the envelope of channel 0 only.
- The pull-in test times `irq_o` against polled reads to within 3 clocks.
- The tracker's unit bench changes banks only at copy edges, as the design
  does.
- `make coverage` runs the small build only. The large build,
  `test-ram-macro`, `test-header` and `test-model` do not run under it.
- The register file relies on the requester holding address, direction,
  strobes and write data stable from the setup phase to completion, as APB4
  requires. Assertions check it in simulation.
- The host cannot read a one-frame feedforward entry in every frame as it
  plays, because a table window answers every access after 6 wait states, so
  back-to-back reads come once every 8 clocks, every second frame.
  `ff-throughput` runs reads back to back at that rate.
- The controller bench (`test-ctrl`) ties the table's stop input low, so the
  sum's drop of the component of a stopping clock is checked only at the top
  level (`ff-stop-phase`, `pulse-ff-exit`, `ff-clear-mid`, `ff-disable`) and
  by the assertions of `ub_ctrl_iq`. `test-ff-table` checks the stop output
  itself in every clock.
- The floating-point model learns with real arithmetic, and the integer law,
  with its floors and rounding, is modelled only in `ff_law.py` for the unit
  bench.
- `ff-learn-off` allows 10%, because the model itself improves by 5% over 21
  pulses at the 200-frame period, where the integrator has not settled
  between pulses.
- `ff-clamp` checks the held table against the model's range with
  `OUT_LIMIT` moved by 0.5% either way plus 10% of the largest entry, because
  whether a drive reaches the clamp is marginal in some entries.
- A table window write refused for its strobes never reaches the channel, so
  a trigger during it is accepted (specification, Trigger).
- Banks land in the clock in which the I/Q loop reads its measurement,
  because the controller, the feedforward table and the capture drive source
  run on a loop frame one clock behind the block's frame (specification, Loop
  frame). The I/Q loop therefore copies its integral gains and limits to keep
  every part of a frame on the bank of that clock, and `test-ctrl` commits
  limits and gains while the drive is clamped and the integrators wind.
- After a change from amplitude/phase mode or SEL to I/Q mode while the
  channel is tripped, or before the first new drive, the capture buffer
  writes no word for the first I/Q zero word of the drive source, because it
  comes 3 clocks after the last word of the old mode (specification, Capture,
  Counted words). `capture-drive-trip` checks it.
- The fault manager's latency assertions and the fault bench's interlock
  checks skip the clock edge that releases reset, where the synchronizer is
  still held and a low interlock sample is lost by design. `make test-fault`
  passes on seeds 1 to 16, and CI runs seed 1.
- `vs-detector` holds the 0.02% and 0.02 degree bounds on a follower's own
  stream only with no synthesizer word, where every carrier stands at its
  alignment phase and the inputs are constant words. A running carrier on a
  follower's own stream is checked only to the 10% of `vs-loop`, and
  `test-ddc` covers the detector on running carriers.
- `vs-sel` builds its groups from identical cavities whose pickups add to one
  field, so that the single-cavity SEL model's bounds apply. It compares the
  followers' frequency trackers with the leader's over 16-frame windows, not
  the 1,024-frame windows of the SEL frequency target.
- `vs-ff` takes the specification's I/Q latency of 30 clocks for its model
  rather than the measured one (they agree) and learns on one group in both
  builds.
- `formal-group` proves the leader's side at two channels. It does not check
  a follower's own group source or DAC, it reaches a follower's collapse and
  forward sources only through its trip latch, it builds no group of three or
  more and it leaves the carrier free.
- The assertion `a_follower_interlock_zeroes_leader` in `ub_llrf` takes the
  membership of the interlock sample, so a membership change within the four
  clocks after it is outside that assertion. The group tests do not make one.
- The frequency tracker of a channel that joins or leaves a group keeps its
  window, because only a change of `CH_CTRL.mode` clears it. The controller,
  the feedforward table and the tuner take the role change as a mode change.
- A membership change steps the leader's measurement in one frame, so the
  host must change groups with the leader's drive off. Nothing in the block
  enforces it.
- After the channel leaves pulsed operation or a group, it has no collapse
  protection while its CW ramp climbs, because the established flag waits for
  the ramped amplitude to reach `SP_AMP` (specification, Pulsed operation,
  Trips). `pulse-trip` times the flag to within one frame of the specified
  clock, and `test-fault` and `formal-trip` check it to the clock.
- `pulse-period` compares every pulse's open-loop drive at the DAC with the
  first pulse's to within 8 LSB rather than bit for bit, because the carrier
  phase differs from pulse to pulse. The setpoint sequence is bit-exact
  against the integer model in `test-pulse-seq` and the controller bench, and
  the top-level open-loop checks see it through the DAC to about 8 LSB and
  0.1%.
- `pulse-mode` sets its switch bound from `CAV_AMP` and `CAV_PHASE` read back
  over a window, so the bound is loose, 2.4 to 4.3 times the measured
  steps.
- `pulse-swap` swaps the table of channel 0 only, because a whole table per
  channel takes longer to write than the shortest period.
- `pulse-ff` checks learning over 20 pulses and the drop of a pulse past its
  RF pulse. Learning off, leak and smoothing over 100 pulses and the
  feedforward latencies are tested in CW only.
- `formal-pulse` proves the sequencer at 2-bit durations, a delay of at most
  3 frames and 4 segments per half.
- `PULSE_COUNT` is not run to its wrap in any test.
- `make gate-xcheck` does not read the pulse table windows, which the clear
  after reset leaves zero by clock 511.
- A pulse table window write to the shadow half is refused while a swap is
  pending, so the host must write the next table after the swap has been
  taken (specification, Pulse table access).
