Umbriel-LLRF test plan
======================

We verify the block against the interface specification with one floating-point
reference model, a few unit benches for the hardest units and one top-level
testbench that drives both builds through behavioral plant models. Expected
values come from the model or from rules written into the bench, never from the
design. Every bench starts from a random register state, runs with assertions
on, prints ``TEST PASSED`` as its last line and has a cycle watchdog.

Reference model
---------------

The model is the Python package ``ub_model`` in ``dv/model``. It holds the front
end and the CIC response exactly, the DDC, detector, controllers and PLL filter
in floating point, and the synthesizer as an exact integer model. ``loop.py``
runs one closed channel loop clock by clock with the same cavity, converters and
latency as the bench, and ``gen_top_expect.py`` turns the stimulus in
``dv/tests/cases/top_loop.json`` into the loop gains, image-null taps and bounds
that the bench includes (``build/model/top_expect.svh``, with the full results
in ``top_expect.json``).

Because the latency of the design is only bounded by the specification, the
model runs the hold cases at every I/Q latency from 16 to 32 clocks and every
A/P latency from 36 to 64 clocks. Each hold test runs after the latency test
of the same build, takes the row of the latency it measured
(``build/top/<build>/latency.txt``) and allows 10% about it. A missing or
unreadable figure, or one outside the model's range, fails the hold test. The
ramp case runs at three latency pairs (24/44, 28/54 and 32/64).

``make test-model`` runs the model's own checks (``dv/model/test_model.py``):

- the front end on hand-worked rounding, saturation and rail words;
- the CIC impulse and response against ``scipy.signal.freqz`` and the sinc form;
- the compensator response against ``freqz`` and the image null at 1/1, 2/1
  and 1/5 of a 23.06 MHz base, also after quantization to register words;
- the DDC gain of four at the carrier and the removal of the 1/5 image ripple;
- the detector gain and phase, the polar conversion, the setpoint ramp (steps,
  a zero step, the shorter way, exactly half a turn going negative);
- both controllers on hand-worked cases, with clamps and anti-windup;
- the PLL detector rule, its single stable zero and the loop filter;
- the exact synthesizer: the channel phase formula, and an incremental ratio
  NCO that keeps ``q theta + r`` equal to the numerator over 300 slots of
  random words and signed rotator steps, including backward wraps;
- the SEL model: the tracker's estimate of an ideal turning phasor, its floor
  for a negative sum, its clear and window length, the delay term and its
  zero while the estimate is not valid, the offset ramp, the loop constants,
  the loop settling on resonance and the offset that a delay error of one
  frame leaves, a bumpless first live frame, the fresh and empty-entry phases,
  and I/Q mode staying low far off resonance;
- the pulse sequencer model: the pulse timing table at every frame phase and
  two delays, pulses ending on a ``last`` flag, on a zero duration, after
  segment 63 and before a segment 0 of zero duration, the shortest period,
  stops by a trip and by a mode change, triggers refused while tripped or
  without a valid half, the swap rules and a follower ignoring triggers, the
  clear with triggers in clocks 510 and 511, window reads and writes with
  their refusals, and the ramp through two segments;
- the pulse loop model: the timing table with its DAC columns one CW latency
  after the frame of the first ramp step, the open-loop setpoints, zero DAC
  words outside the pulses, a pulse without beam reaching its flat top and
  decaying freely, a beam step on the flat top, feedforward learning over
  pulses, and a group holding its sum while the followers decay.

Plant models
------------

The plant models sit at the digital ports (``dv/tb``).

.. list-table::
   :header-rows: 1

   * - model
     - behavior
   * - cavity
     - one complex pole of a real second-order resonator stepped once per
       sample at 160 MS/s (not an envelope model), 100 kHz half bandwidth
       (10 kHz in the SEL tests), unity gain at resonance, detuning steps and a
       tuner term per motor step, and a tone at a given offset that can be
       added to the pickup
   * - beam loading
     - a carrier current added to the cavity input from a given clock, its
       phase set against the settled field
   * - ADC
     - gain, Gaussian noise (3 LSB in the loop tests), rounding and clipping
   * - DAC
     - word to real sample, and a phasor estimate from the two samples of a
       word at a known carrier
   * - forward sample
     - half of the cavity input, through its own ADC
   * - reference source
     - carrier at the nominal word plus an offset, phase jumps (180 degrees
       included) and dropouts, with its unwrapped phase kept for phase checks
   * - interlock chain
     - asynchronous active-low outputs that change off the clock grid
   * - motor driver
     - step and direction with end-of-travel switches that are low at the
       limits, flagging any step into a closed switch
   * - APB4 requester
     - transfers with zero or more wait states, random ``pprot``, reset in a
       transfer, and assertions on ``pready``, ``pslverr`` and ``prdata``

The plant is stepped at the falling edge of clock k. It reads the DAC word
loaded at edge k - 1 and drives the ADC word that edge k registers, so the loop
outside the block has a delay of two samples. The model uses the same delay.
The loop error is the deviation of the cavity envelope from its mean over a
reference window, taken once per frame, so it does not depend on the carrier
phase of the block against the bench.

Top-level tests
---------------

Every top-level test has one target per build, ``test-top-<name>-<build>``,
with ``<build>`` ``small`` or ``large``. The bench is ``dv/top/ub_top_tb.sv``
and the tests are in ``dv/top/ub_top_tests.svh`` and the files it includes.
The budget is the watchdog limit in clocks, and Running gives the run
times.

.. list-table::
   :header-rows: 1

   * - name
     - checks
     - budget
     - cover points
   * - ``apb``
     - access in the first clock after release, ``ID``, ``BUILD``,
       ``TIMESTAMP_LO`` against the completion clock, reset values, field
       widths and sign extension, ``pslverr`` with a zero read for gaps,
       unmapped regions, channels, inputs and capture windows beyond the build,
       writes to read-only registers and windows, partial strobes, commits of an
       invalid ratio and, on the small build, of a channel it lacks, a shadow write while pending (refused), a
       shadow write in the copy clock (accepted, active bank keeps the old
       mode), reset in the access phase and in the setup phase of a transfer.
       The pulse table window from the map of revision 5: busy falling at the
       edge ending clock 510, words 0 to 2 held per channel and word 3
       landing in the shadow half only, refused writes (active half, swap
       pending, zero duration) changing neither the RAM nor a held word, a
       pending swap, a reset clearing both halves, the held words and the
       swap, and two software-triggered pulses of a one-frame and a two-frame
       segment whose ``PULSE_STATE`` is read in every clock, with
       ``pulse_ended`` on ``irq_o``. SEL and pulsed operation refused against
       the shadow bank
     - 6,000
     - ``c_apb_error``, ``c_apb_first_access``, ``c_reset_in_access``,
       ``ub_pulse_seq.c_write_refused_busy``
   * - ``apb-random``
     - 4,000 random operations on every read-write and shadowed register of
       the build against a register model of widths, signs and reset values:
       writes with full or partial strobes, reads, accesses outside the map,
       commits of random banks (refused for an invalid ratio) with a shadow
       write while pending, which is refused unless it lands in the copy clock.
       Random pulse table accesses and swap commands against a model of the
       window, also while the clear runs, and a sweep of every segment at the
       end. The PLL stays disabled and the word below 2^47, because random loop
       gains could otherwise pull the applied word past 2^47
     - 40,000
     - ``c_apb_error``
   * - ``ratio-refuse``
     - a channel commit of 26/9 alignment 7 against a word of 0x7000_0000_0000
       is refused at the load boundary: ``ratio_refused`` and ``irq_o`` set,
       no ratio load pending, shadow kept, W1C clear, then a valid ratio loads
     - 4,000
     - ``c_irq_rise``
   * - ``overrange``
     - each input flags ``OVR_STATUS`` for +FS and -FS in either sample slot,
       ``irq_o`` follows the enable, W1C clear, no flag one LSB inside the
       rails, flags from trimmed saturation by gain and by offset, an event
       during the clear keeps the bit
     - 6,000
     - ``c_irq_rise``
   * - ``latency``
     - open-loop step on every cavity input at the last sample of frame 150,
       run twice from reset with and without the step, first differing DAC
       word in clocks from edge 4m + 3. I/Q with Kp = 8, A/P with amplitude Kp
       = 1. At most 32 and 64 clocks, the same on every channel, and the large
       build must equal the small build
     - 6,000
     -
   * - ``hold-iq``
     - closed I/Q loop on every channel from clock 400, each with its own
       cavity, beam-loading step of 10% at clock 4,000, 30 kHz detuning step
       at clock 8,000, ADC noise and image-null cavity taps. For each channel
       the RMS and peak envelope error over clocks 4,000 to 12,000 are within
       10% of the model, the settled field within 1% of the model and
       ``CAV_AMP`` within 2% of the setpoint
     - 13,000
     -
   * - ``hold-ap``
     - the same in A/P mode, entered by a mode switch of every channel at
       clock 2,400 under load. The largest drive step at the DAC of channel 0
       across the switch must stay within the A/P proportional term (from
       ``CAV_AMP`` and ``CAV_PHASE`` just before the switch) plus 0.1% of full
       scale
     - 13,000
     -
   * - ``mode-switch``
     - switches I/Q to A/P, A/P to I/Q and back under load with the loop
       settled. Each time the largest drive step at the DAC stays within the
       new mode's proportional term (from ``CAV_AMP`` and ``CAV_PHASE``) plus
       0.1% of full scale, and ``CH_STATE`` shows the new mode
     - 7,000
     -
   * - ``limit-change``
     - A/P drive clamped at ``OUT_LIMIT`` = 90,000, then a commit lowers it to
       20,000. ``DRIVE_I`` and ``DRIVE_Q`` show the clamp, and every DAC word
       from the copy edge plus 32 clocks on is within the new limit
     - 4,000
     -
   * - ``bank-split``
     - every cavity input holds a constant word, so the detector output is
       read back and the setpoints, ``SEL_PHASE`` and ``SEL_MIN_AMP`` are
       written against it. Banks land in every channel at 21 slot boundaries,
       first under an open A/P loop (gains, ``OUT_LIMIT`` and ``INT_LIMIT``,
       two of them one slot apart), then in SEL with ``SEL_FREQ`` kept valid
       from a window on a turning carrier (amplitude gains and limits,
       ``SEL_PHASE``, ``RAMP_PHASE_STEP``, ``SEL_DELAY`` and ``SEL_MIN_AMP``),
       and last at the fresh first frame after a trip, which the re-arms place
       at clock L - 1, L + 3 and later against the landing L. While the SEL
       offset still ramps, one landing sets ``SEL_MIN_AMP`` exactly to the
       amplitude read back and the next sets it one LSB below. At the
       threshold the frames are not live and hold the drive phase, and one
       below they are live again. The amplitude read after the SEL part must
       equal the one read before it. The drive of
       every frame in the capture buffer must match the model
       (``bank_split.py``) run with the bank active in clock 4m + 31, within
       3 LSB for polar to I/Q plus one LSB of drive amplitude and of phase.
       The model also runs each frame from 4m + 31 = L - 13 to L + 3 with the
       gains, limits or SEL fields of the other bank, and every such frame
       that falls outside the tolerance must fail the word check, at both
       neighbours of every landing. The drive clock is the bench's A/P figure
       unless ``BANK_SPLIT_DRIVE_CLOCK`` sets it
     - 12,000 + 2,500 per channel
     -
   * - ``ramp``
     - amplitude ramp of 100 per frame from zero (no dip, no overshoot, phase
       steady, 90% reached when the model reaches it within 10 frames), then a
       half-turn phase move at 400 per frame that must go the negative way,
       never turn back by more than 0.5 degree and hold the field within 10%
       of the dip the model predicts for the same loop
     - 9,000
     -
   * - ``ref-sweep``
     - reference at the nominal word, stepped by 1 degree 360 times with the
       PLL enabled and zero gains. ``PLL_DETECTOR`` must have exactly one
       rising zero crossing, one jump between the rails, full scale 180 degrees
       from the zero, and follow the detector rule within 0.5% of full scale.
       ``REF_POWER`` within 2% of (4 A)^2 / 2^4
     - 22,000
     -
   * - ``pll-lock``
     - reference offset by 350 Hz (sign from the seed) at a random start
       phase. Channels at 1/1, 2/1 and 1/5 (large build adds 1/5 alignment 2,
       1/1 and 1/5 alignment 4) with a constant drive. Lock within 1.5 times
       the model's time plus 2,000 clocks, every DAC within 0.5 degree of its
       relation to the reference through the 18-sample transmit lag, 1/5
       channels apart by a/5 turn, and a reload to alignment 3 moving only that
       channel by 3/5 turn while the lock holds. Then a reference jump of
       exactly 180 degrees must drop the lock and set ``pll_unlock``, lock
       again within the same bound and leave every channel at one of its
       allowed relations. ``STATUS`` is clear before the first lock, and the
       applied word in ``PLL_FREQ_LO`` and ``PLL_FREQ_HI``, averaged over 128
       reads, is within 5% of the nominal word plus the reference offset
     - 26,000
     - ``c_irq_rise``
   * - ``rotator``
     - PLL disabled, channels at the same ratios as ``pll-lock`` with a
       constant drive. A move of 30 steps of one degree of base phase every 2
       slots, then 10 steps back with an interval of 0. Each DAC moves by p/q
       of the base move within 0.05 degree, ``ROT_STATE`` shows busy and the
       count, every step lands ``ROT_INTERVAL`` slots after the one before and
       the first one that long after the start, a second start during the move
       is refused with ``rot_refused`` while the move finishes, ``ROT_START``
       reads zero after its commit, ``rot_done`` raises ``irq_o``, and a count
       of zero is done at the start
     - 9,000
     - ``c_irq_rise``
   * - ``rot-prep``
     - PLL disabled, a constant drive on every channel and steps of 1/16 turn
       of base phase. Eleven cases run in turn, each with ``STATUS`` cleared
       and a running move of one step per slot. A start committed in slot s
       meets the move's last step at s + 4, s + 2 and s + 1. Behind a ratio
       load of channel 1 committed in slot t, a start in slot t + 1 meets a
       move that pauses at t + 2 to t + 5 and steps past t + 6 or last at
       t + 6, a start in slot t + 1, t + 3, t + 4, t + 5 or t + 6 follows a
       move that ended at t + 1, and a word commit without a start follows in
       slot t + 1. The bench derives the expected slots from the preparation
       rule under Channel phase. With the last step at s + 4 or s + 2 the
       start's bank lands at s + 2, where the start is refused, and with the
       last step at s + 1 the start is prepared and lands at s + 6. Behind the
       load, both starts that meet the move are refused at t + 6, the starts
       after the ended move land at t + 11 (t + 12 from t + 6), and the word
       lands at t + 6. ``ROT_STATE``, ``COMMIT``, ``STATUS`` and
       ``PLL_FREQ_LO`` are read in every slot and must match: the landing of
       every bank, ``rot_refused`` from a refused start's landing only, the
       remaining count at every step with the pause at the load's
       preparation and none for a refused start, and the new word from the
       landing. The DAC of channel 0 must step by 1/16 turn at the expected
       boundaries only and run on the new word from the landing slot
     - 10,000
     -
   * - ``commit-edge-control``, ``commit-edge-synth``,
       ``commit-edge-channel``
     - PLL disabled, every input at zero and channel 0 on a constant drive
       at 1/1. A ``COMMIT`` of the control bank, the synthesizer bank or the
       bank of the build's last channel completes in clock w at each of the
       16 slot phases. Each phase runs four times, every time committing the
       opposite setting (``pll_enable``, a word about 1/256 turn per sample
       away, I/Q or A/P mode), and the runs read ``COMMIT`` or the active
       value (``PLL_STATE.enabled``, ``PLL_FREQ_LO``, the mode in
       ``CH_STATE``) in the even or the odd clocks from w - 5 to L + 5, where
       L is the copy edge. Every read must show the bank pending from w + 1
       to L only and the new value from L + 1. L is the first boundary after
       edge w for the control and channel banks, so w + 16 for a write in the
       last clock of a slot, and the boundary of slot s + 2 for a
       synthesizer commit in slot s. The new word must reach the DAC of
       channel 0 in the word of edge L + 10, checked by demodulating every
       DAC word with the phase the words give, and the same check with every
       change one word earlier or later must fail. Clock w + 1 is never read,
       because the first transfer after the write completes in w + 2
     - 4,000, 8,000 and 4,000
     -
   * - ``commit-edge-again``
     - a second ``COMMIT`` of each bank in its copy clock L, and one while
       the bank is pending (two clocks after the first, or one slot after it
       for the synthesizer). ``COMMIT`` is read in every clock from w - 5 to
       L + 40 over two runs and must show the bank pending up to L only. A
       shadow write in clock L + 4 must be accepted and read back, and the
       active value must keep the first commit's setting through the next two
       boundaries
     - 2,000
     -
   * - ``commit-edge-race``
     - a shadow write of the setting active before a commit, completing in
       the copy clock L of each bank, is accepted and read back, while the
       active value takes the committed setting at L and keeps it through
       the next two boundaries. The same write in clock L - 1 returns
       ``pslverr`` and leaves the shadow unchanged. A later ``COMMIT`` lands
       the accepted value
     - 1,500
     -
   * - ``commit-edge-move``
     - PLL disabled, steps of 1/16 turn of base phase and an interval of 1.
       A move start of two steps committed in the last clock of slot s lands
       at the boundary of s + 6, and the same start one clock later, in slot
       s + 1, at s + 7. Against a running move of four steps, a start
       committed in the last clock of slot s is refused at s + 2 when the
       running move's last step falls at s + 3 or s + 2, and the running move
       goes on. When that step falls at s + 1, the edge ending the write's
       clock, the start is prepared and lands at s + 6. ``COMMIT``,
       ``ROT_STATE``, ``rot_done`` and ``rot_refused`` in ``STATUS`` and the
       read-back of ``ROT_START`` are each read in every clock over two runs.
       The DAC of channel 0 must take each step in the word of edge E + 10 for
       a step at boundary E, and one word earlier or later must not fit
     - 14,000
     -
   * - ``ratio-load-edge``
     - PLL disabled, every input at zero and every channel on a constant
       drive, so two channels at one ratio and alignment give the same DAC
       words. Channel 0 holds 1/2 alignment 1 and channel 1 3/4 alignment 2,
       and the last channel is loaded with one and the other in turn, with
       its ``COMMIT`` completing in each of the 16 phases of slot s four
       times, then with 2/3 alignments 0 and 2 once per phase. ``COMMIT`` and
       ``CH_STATE.ratio load pending`` are read in every clock over the
       passes and must show the load from w + 1 to the copy clock E of the
       boundary of s + 5 only. Every DAC word of the last channel from 24
       words before that of edge E + 10 to 24 after must equal the word of the
       reference at its ratio, and the references must differ on both sides
       of edge E + 10. ``ratio_refused`` stays clear
     - 14,000
     -
   * - ``ratio-refused-edge``
     - the set-up of ``ratio-load-edge`` with 1/2 and 3/4. After two valid
       loads, a load with SEL in the shadow mode and a load of 15/4, whose
       15 F is at least 2^47 4, each with its ``COMMIT`` in slot phases 5 and
       15 of slot s, four passes each. ``ratio_refused`` and ``COMMIT`` are
       read in every clock over the passes. The bit reads 0 up to the copy
       clock and 1 from the landing clock of the refusing boundary, which is
       that of s + 1 for SEL (s + 2 for the last clock of the slot) and that
       of s + 5 for the word limit, and the pending bit clears there. The
       active mode stays I/Q, the last channel's DAC words stay those of 1/2,
       and a W1C write clears the bit
     - 3,000
     -
   * - ``ramp-first-step``
     - no synthesizer word, so every DAC sample is the drive's I scaled by
       (2^17 - 1) / 2^19, and every input at zero. Channel 0 runs I/Q with a
       unit gain and channel 1 A/P with a unit amplitude gain and no phase
       gain after a re-arm. Banks land in both: a ramp of 700 per frame, a
       reversal at 1,100 per frame while it still moves, a step of 0 from
       rest, a step of 500 from rest, and a phase ramp of 4,000 per frame
       reversed at 2,500. Every DAC word must match a ramp model within 2 LSB
       that steps at the edges ending clocks 4k + 3, first towards a bank
       landing in clock 16j at edge 16j + 3, and shows a step of edge X in
       the word of edge X + 22 (I/Q) or X + 23 (A/P). The words must not fit
       a lag one edge shorter or longer, nor a bank's first step at its copy
       edge or one step late
     - 1,000
     -
   * - ``pll-freq-read``
     - PLL disabled, four synthesizer commits between words that differ in
       both halves. ``PLL_FREQ_LO`` read in every clock over two passes
       returns the word of the read's slot, the new one from the landing
       clock, and ``PLL_FREQ_HI`` read after ``PLL_FREQ_LO`` in the copy
       clock or the landing clock returns that read's high half. Then the PLL
       locks on a reference at exactly 9,445 2^32 per sample from a word
       350 Hz below it. ``PLL_FREQ_LO`` read in every clock of 40 slots, over
       two passes while it locks and two locked, must hold within each slot
       and change at half of the boundaries or more. Locked, 64 pairs from the
       last clock of a slot and the third of the next must each give a word
       within 2^31 of the reference word, with the high half changing across
       some of these boundaries. After two commits that clear ``pll_enable``
       landing in clock 16j, the word is FREQ from clock 16 (j + 2), the
       slot after the one that carries the correction of clock 16j, and not
       before
     - 12,000
     -
   * - ``word-overflow``
     - ratios load under a small word, then a word change makes p F pass
       2^47 q (p F / q of about 2.2 and 15.25 turns per sample, with 31/2,
       31/1 and 3/1). Every DAC must stay coherent at p/q of the new word, a
       31/2 channel must keep half the phase of the 1/1 or 31/1 channel up to
       its two allowed offsets, and no ratio refusal is raised
     - 4,000
     -
   * - ``trip``
     - closed I/Q loops on every channel with a setpoint ramp of 200 per frame,
       a collapse threshold of 15% of the setpoint over 3 frames and a forward
       threshold of 2.2 times the settled forward amplitude. Channel 0 trips on
       its interlock three times, with the input falling 1 ps after an edge,
       1 ps before one and at a random offset. Channel 1 trips on collapse when
       its cavity input is removed at a frame start, and channel 2 on forward
       power when its forward sample is tripled. Each trip must zero the DAC
       words from the start edge + 3 until the re-arm, raise ``trip_o`` and
       ``irq_o`` at the edge that ``TRIP_TIME`` names, set ``CH_STATUS.trip``
       (sticky, and cleared by W1C while still tripped), clear the established
       flag and latch the first cause. A forward tone during the interlock trip
       joins the set of causes, and ``TRIP_CAUSE`` and ``TRIP_TIME`` keep their
       values after the re-arm. The forward trip runs with its interrupt
       disabled (``irq_o`` low) and then enables it late. The other channels
       keep their DAC drive within 5% and their ``trip_o`` low
     - 20,000
     - ``c_trip_rise``, ``c_trip_irq``
   * - ``trip-rearm``
     - a re-arm of a healthy channel changes nothing. After an interlock trip a
       re-arm is refused with the input low, then refused again with the input
       high and a forward tone above the threshold, with ``rearm_refused`` and
       ``irq_o`` set each time. It is accepted once both sources are gone. A
       collapse with the cavity input removed leaves ``DRIVE_I`` and
       ``DRIVE_Q`` at zero, new ramp steps are committed while tripped, and the
       re-arm is accepted. With the detector reading zero, the DAC drive of the
       next 32 frames must match a model of both ramps from zero (100 per frame
       in amplitude, 1,000 per frame in phase). Then an A/P commit while tripped
       and a re-arm must give the A/P model of a 250 per frame ramp from zero.
       Eight trips of one clock follow, one in each frame phase of each mode,
       with the re-arm in the latch clock. The DAC must be zero up to the
       first new drive, and the drives after it must match the ramp-from-zero
       model
     - 12,000
     - ``c_trip_rise``
   * - ``trip-commit``
     - the interlock latch offset is measured first. A setpoint commit (60% of
       the amplitude, 30,000 more phase, ramps of 150 and 200 per frame) and an
       interlock timed so that its latch edge is the copy edge. ``TRIP_TIME``
       must equal the copy edge, the commit must land, the DAC stays at zero
       from the start edge + 3 until the re-arm, and the open-loop drive after
       the re-arm must follow the new ramps from zero. With the cavity input
       back, the field settles at the committed amplitude within 2% and phase
       within 1 degree
     - 12,000
     - ``c_trip_on_copy``
   * - ``trip-mode``
     - the same alignment with a mode-change commit, from a settled I/Q loop to
       A/P and from an A/P drive held at its clamp back to I/Q. ``CH_STATE``
       shows the new mode, the drive reads zero while tripped, and after the
       re-arm the first drive is the first ramp step from zero (about 730,
       where a bumpless load would give 65,000 or 143,000), followed frame by
       frame for 32 frames against the model
     - 9,000
     - ``c_trip_on_copy``, ``c_dac_rail``

The model for the re-arm checks is written into the bench. The cavity input is
removed, so the detector reads zero and the drive depends only on the ramped
setpoint, the gains and the integrator from zero. A frame's drive is the mean
phasor of its four DAC words, and it must match within 1% plus 40 LSB. In I/Q
mode the phase change since the fifth frame must also match within 1 degree
plus the error that 40 LSB gives at that frame. The A/P drive phase depends on
the detector phase of a zero input, so only the magnitude is compared.

For collapse and forward trips the start edge is the edge that registers the
completing detector output, which the bench cannot see. It measures the clock
phase at which new ``CAV_AMP`` and ``FWD_AMP`` values first read back, then
polls the register at that phase during the trip. The edge before the first
clock that shows the completing value is the latest possible start edge, and
the DAC must be zero from three edges after it. On both builds the DAC is zero
one edge after that bound and ``TRIP_TIME`` is the bound itself. The interlock
latch is two edges after the start edge and the DAC is zero at start edge + 3.

The loops in the trip tests start with the inputs at zero until the collapse
threshold is active. With the reset threshold of zero the established flag is
set by ADC noise alone, and a later nonzero threshold would trip the empty
cavity at once. For the same reason every re-arm waits until ``CAV_AMP`` is
below an eighth of the threshold, because a field that is still decaying
would set the flag again and trip the channel while the ramp restarts from
zero.

A bench-wide assertion requires every DUT output to be known out of reset, and
a bench check requires ``dac_data_o``, ``trip_o``, the tuner outputs and
``irq_o`` to be low during reset. ``c_dac_rail`` covers a DAC word at a rail.
The bench records ``trip_o`` and ``irq_o`` at every edge next to the DAC words,
and its plant can scale each channel's forward sample and add a carrier to it.

Dropout tests
-------------

The dropout tests run on the ``pll-lock`` set-up with ``MON_LOW`` and
``MON_HIGH`` at a quarter and a half of the reference's ``REF_POWER``,
``MON_DEBOUNCE`` 16, ``HOLD_QUALIFY`` 64 and ``HOLD_HISTORY`` 2. The start-up
commits the word and the ratios first and then enables the PLL and the
monitor. Before each loss the bench records every channel's relation, the DAC
phase against p/q of the source's unwrapped phase through the transmit lag. It
brings the source back at a chosen phase from the hold phase of ``P``,
measured at the 1/1 DAC, and up to 300 Hz off.

- Every loss must show hold within 96 clocks, with ``ref_loss``,
  ``pll_unlock``, ``irq_o`` and ``DROPOUT_COUNT`` one higher.
- Hold must not fall before ``MON_DEBOUNCE`` frames after the return and must
  fall within 96 clocks after them, with ``ref_return``.
- ``P`` must move the shorter way round. Within 0.2 degree of half a turn
  either way is accepted.
- Every channel must return within 1 degree of its relation plus p/q of the
  movement of ``P`` within 400 us, and stay there for 2,048 clocks. So a 1/5
  channel may move by a fifth of the wrapped jump, never by a fifth of a turn.
  The PLL must lock within 400 us.
- The held word is bounded by ``PLL_KP * PLL_LOCK_THRESHOLD * 2^8`` plus
  100 Hz.

Each log ends with a ``DROPOUT RESULT`` line with the slowest re-lock, the
worst residual and its make target.

.. list-table::
   :header-rows: 1

   * - name
     - checks
     - budget
   * - ``dropouts-1`` to ``dropouts-5`` (small)
     - 10 dropouts each from 5 to 500 us, on seeds 1 to 5. Returns exactly
       180 degrees away, within a degree, at +300 Hz and -300 Hz, then random
     - 800,000
   * - ``dropout-half``
     - half-turn, within-a-degree and 179-degree returns. The large build runs
       1/5 at alignments 2 and 4
     - 180,000
   * - ``dropout-spark``
     - a second 400 us loss while ``P`` is still about 120 degrees off. The
       held word must come from the settled loop and every channel must keep
       its relation (DR-14)
     - 90,000
   * - ``dropout-ratio`` (small)
     - hold within three slots of a 2/5 and a 3/4 load: the new steps run in
       hold and the exact relation holds through the re-lock (DR-15). A 4/5
       load met by hold stays pending and lands after return
     - 100,000
   * - ``dropout-ramp`` (small)
     - a dropout in an amplitude ramp, 90% reached within the model's time
       plus 10 frames
     - 25,000
   * - ``dropout-trip`` (small)
     - interlock, collapse and forward trips in hold: DAC zero from the start
       edge plus 3, cause and time latched, re-arm after return, field back
       within 2%
     - 50,000
   * - ``dropout-commit`` (small)
     - the control bank lands at once, synthesizer and ratio commits stay
       pending with shadow writes refused, the word stays frozen, and both
       land within 9 slots after hold falls
     - 70,000
   * - ``dropout-edge`` (small)
     - four two-clock gaps, two with a debounce of 0. ``MON_HIGH`` above the
       real reference, corrected in hold (DR-1). The PLL disabled in hold and
       re-enabled while the reference is away (DR-24). Thresholds set the
       wrong way round around a locked reference (DR-20). A reference that
       never returns
     - 80,000
   * - ``dropout-reset`` (small)
     - reset in hold under APB traffic, an access completing in clock 1, reset
       values, a start with word, ratios, monitor and PLL enable in one commit
       (DR-24), and a full dropout
     - 110,000
   * - ``dropout-rotator`` (small)
     - a rotator move paused in hold and finished after return, channels at
       p/q of the whole move
     - 50,000

A loss and a return within one slot is not visible at the ports as a missing
hold entry. ``dropout-edge`` checks the flags, the count, a short hold and
unmoved channels, and requires at least one of its gaps to fall within one
slot. The ramp case covers the amplitude ramp only.

Capture and tuner tests
-----------------------

The capture tests force every ADC input on a zero frequency word. Each input
plays a periodic sequence of 5,003 frames from the model
(``dv/model/capture_vectors.py``), which also gives the DDC output of every
frame and the drive that a proportional gain of -1 against a zero setpoint
forms from the cavity output in either loop mode. A buffer check matches the
word at ``CAPTURE_POINTER`` against the frames that the trigger clock and the
post count allow, requires every valid word across the wrap to agree with the
model within 3 DDC LSB before bits 1:0 are dropped (a drive in amplitude/phase
mode passes the detector and back and may also carry the detector's error of
0.02% of full scale and 0.02 degree), requires one write lag per source for
every capture of a run, the freeze one clock after the last write and address 0
holding the first frame after a re-arm. Every window read must take exactly 2
wait states.

``capture-latency`` and ``capture-drive-trip`` take each source's latency from
the specification, and ``capture-drive-trip`` also the zero words that the
drive source presents from a trip to the first new drive. Each case re-arms the
buffer two clocks clear of the source's presentations, so that the model names
the frame at every address, and places the trigger on the write edge of the
eighth written frame or one clock before it. The test then requires
``CAPTURE_POINTER`` at the trigger frame's address plus the post count, the
trigger frame at ``CAPTURE_POINTER - CAPTURE_POST_COUNT``, every word from
address 0 to the pointer on the model, and the freeze in the first or second
clock after the expected freeze edge. A post count one word long or short moves
the pointer by one, puts the neighbouring written frame at
``CAPTURE_POINTER - CAPTURE_POST_COUNT`` and moves the freeze by one write. A latency that is too
long by one clock up to one written frame makes the trigger on the write edge
miss its frame, and one that is too short makes the trigger one clock before
the edge catch it. Either way the trigger frame and the pointer move by one
word and the freeze moves with the error. In a copy outside the repository,
``capture-latency`` failed with its own latencies changed by one clock or by
one frame either way for every source and loop mode, and with the post count
changed by one either way. ``capture-drive-trip`` failed with the first new
drive expected one frame early or late, the first zero word one clock early or
one frame late, or the post count one word long.

The mode-change cases of ``capture-drive-trip`` build the expected record
clock by clock from the drive clocks of the specification (Capture, Counted
words), with the zero words in the drive clock of the mode active in their
clock and the first I/Q word after a change from A/P mode skipped, so that its
window writes nothing. In a copy outside the repository, the test failed on
the freeze edge and on the words with the skip left out of the expectations,
and again with the words kept in the old mode's drive clock.

``capture-window`` runs back-to-back reads of a window from shortly after a
re-arm until past the freeze, at each of the four phases against the capture
writes, while a trip acts one clock before, on or after the write edge of the
eighth frame. A read holds the RAM in the first clock of its access phase.
Each record is matched against all four clocks that a read spans, and only
that one may fit every case, so a design that holds the RAM in another clock
fails and is named. With the reads at the four phases that clock is the write
clock, the clock before or the clock after. Every
address from 0 to the pointer must hold the next frame, so a frame lost or
written twice fails. The frame written one clock late under a trip on its
nominal edge is counted, and one under a trip one clock later is not. A delay
of two clocks or none, a count taken at the nominal edge, a freeze at the
nominal edge that drops the delayed last word, a post count one word long and
a delayed word kept at a freeze with a post count of 0 each move the pointer
or the trigger frame by one word in at least one case. In a copy outside the
repository, the test failed on both builds with each of these six errors in
its expectations.

The tuner tests run the hold-test loops with the motor detuning each cavity by
-1,500 Hz per step. A port monitor checks the pulse width, the rising-edge
interval, that the direction leads the first pulse by exactly one interval and
changes only between pulses, and that ``TUNER_STEPS`` equals the counted
pulses. The motor model fails the test on a step into a closed switch.

.. list-table::
   :header-rows: 1

   * - name
     - checks
     - budget
   * - ``capture-trip``
     - trips on interlock, collapse and forward power with post counts 0 to
       4,095. Every window is read whole after 4,000 clocks of back-to-back
       window reads while capture runs. A further trip and a trigger leave a
       frozen buffer unchanged, and a freeze with a re-arm in the same clock
       stays frozen
     - 40,000 + 17,000 per channel
   * - ``capture-host``
     - host triggers on each source. A trigger, a new post count or a trip
       while counting is ignored. A refused window write, re-arms with
       decimation 2^1 to 2^4, re-arm and trigger in one write, source 3,
       post-0 freezes at every clock phase each followed by a re-arm, a
       decimation change while running, and ``CAPTURE_POINTER`` at 4095 after
       a freeze with nothing written in either command order (DR-22)
     - 50,000 + 17,000 per channel
   * - ``capture-reset``
     - a reset in a window read, then a window read set up in clock 0
       completes in clock 3
     - 16,000
   * - ``capture-latency``
     - host triggers under the cavity, forward and drive sources at
       decimations 2^0 and 2^2, the drive in both loop modes, and interlock
       trips under the cavity and forward sources at both decimations, with
       post counts from 0 to 300
     - 12,000
   * - ``capture-drive-trip``
     - trips under the drive source at all four phases against the drive
       presentations in each loop mode, at decimations 2^0 and 2^2. Counts
       of up to 24 zero words that end with the channel still tripped, counts
       that run through a re-arm placed on a cavity output clock or one clock
       before it into the first new drives, and post counts of 0. Three counts
       run across a loop-mode change that lands while the channel is tripped
       (A/P to I/Q, I/Q to A/P with a re-arm at decimation 2^2, and A/P to I/Q
       with a re-arm), with the zero words in the new mode's drive clocks and
       the skipped first I/Q word
     - 7,000
   * - ``capture-window``
     - trips one clock before, on and after a write edge under back-to-back
       window reads at all four phases, with post counts 0 to 6, and reads of
       another channel's window that must delay nothing. Every word from
       address 0 to the pointer, the pointer, the trigger frame at
       ``CAPTURE_POINTER - CAPTURE_POST_COUNT`` and 2 wait states on every
       read
     - 16,000
   * - ``tuner-move``
     - each channel settles inside the deadband and stays still for 3,000
       clocks
     - 20,000
   * - ``tuner-half-turn``
     - a phase difference wobbling across 180 degrees with the setpoint there:
       no step (DR-19)
     - 16,000
   * - ``tuner-limits``
     - each switch blocks its own direction only
     - 20,000
   * - ``tuner-stop``
     - a trip, a low amplitude and a disable stop stepping, which then
       resumes. A tuned cavity tripped and re-armed takes no step (DR-21)
     - 32,000
   * - ``tuner-exact``
     - stepping at 3.4 degrees and none at 2.7 degrees inside a 3-degree
       deadband, the wrap at 355 degrees, ``TUNER_MIN_AMP`` at +/-2%, and a new
       ``TUNER_PULSE`` from the next pulse
     - 9,000
   * - ``tuner-steps-wrap``
     - with the plant off and held phases, ``TUNER_STEPS`` loaded with
       0x7FFFFFFE steps up six times across the wrap and 0x80000001 steps
       down six times. A step whose pulse rises at edge r reads unchanged in
       clock r + 2 and changed in clock r + 3, each pulse checked at one of
       the two in turn. Every pulse, its direction and the count after the
       disable
     - 4,000
   * - ``tuner-deadband``
     - held errors at ``TUNER_DEADBAND`` and one LSB either side, of both
       signs, with deadbands of 3, 1,000 and 40,000 and averages over 2^0 to
       2^4 frames. The large build adds deadbands of 0, 1 and 700, averages
       up to 2^6, errors of -2^17 and 2^17 - 1 against deadbands of 2^17 - 2
       and 2^17 - 1, and a deadband of 2^18 - 1. The tuner model gives the
       steps of each span, the direction and the first pulse
     - 27,200
   * - ``tuner-deadband-enable``
     - the cases of ``tuner-deadband`` with each new setpoint and deadband
       landing with the enable, so the first window must use the new error
     - 27,200
   * - ``tuner-rounding``
     - the cavity word alternates every frame, so the detected phase takes two
       values and every window sums pairs of errors. With a deadband D, pair
       sums of -2D - 1 and below step down, -2D to 2D + 1 do not, and 2D + 2
       and above step up. Deadbands run from 0 to 3,000 and averages over
       2^1 to 2^6 frames. At deadbands of 1,000 and 3,000 one error of each
       pair lies inside the deadband and one outside
     - 27,200
   * - ``tuner-mode-fields``
     - with the plant off and the held phases of ``tuner-deadband`` on
       channel 1, windows placed off the slot grid by a trip and a re-arm, and
       one commit that changes ``CH_CTRL.mode`` inside a window together with
       ``avg_log2`` 2 to 3, or with ``TUNER_DEADBAND`` 100 to 200 or 200 to
       100 against an error of 150, and the deadband committed one slot
       before the mode change. The window after the change starts with the
       forward frame of the first clock that shows it, so the first pulse
       comes 6 clocks after its last frame, or none comes
     - 3,000
   * - ``tuner-mode-pulsed``
     - the same with pulsed operation entered (the first window counts the
       flagged frames of the pulse) and left with ``avg_log2`` 3 to 2
     - 2,000
   * - ``tuner-mode-follower``
     - the same with channel 1 joining channel 0's group after a deadband
       landing, and joining and leaving with ``avg_log2`` 2 to 3
     - 2,000
   * - ``tuner-pulse-start``
     - with the plant off and the held phases of ``tuner-deadband`` on the
       last channel, eight enables with averages over 2^0 to 2^5 frames,
       errors of both signs, widths of 0 to 6 and intervals of 0 to 12. A
       bench model of the specification's tuner gives ``tuner_step_o`` and
       ``tuner_dir_o`` for every clock, and the ports must match it. The first
       pulse shows from clock c + 6 after a window's last frame in clock c, or
       the direction changes there and the first pulse follows one interval
       later. ``TUNER_STEPS`` is read in the clock of a step's counting edge,
       in the clock after it and after each case
     - 2,500
   * - ``tuner-pulse-copy``
     - the same with a mode change (I/Q to A/P and back) or a disable landing
       at a boundary whose copy clock holds a pulse start, with widths of 1
       to 6 and intervals of 2 to 14, or holds none. The pulse that starts in
       the copy clock shows from the next clock at its full width, the window
       in flight decides nothing, and after a mode change the first pulse
       comes from the first window of the new mode or one interval after the
       last start, whichever is later
     - 2,500
   * - ``tuner-pulse-width``
     - a new ``TUNER_PULSE`` landing with a pulse start in its copy clock
       (that pulse keeps the old width and the old interval follows it) or
       with none (the next start takes the new width and interval, also in the
       first clock of the new bank), after a direction change whose interval
       spans the commit, and with a direction change in the copy clock
     - 2,000
   * - ``tuner-trip-start``
     - the held phases of ``tuner-pulse-start`` and a steady error, against
       the same clock-by-clock model with the stops added. An interlock trip
       is placed so that a pulse or direction change starts in the trip clock
       L, the clock that ends with the latch edge (``TRIP_TIME`` must read
       L), or in L + 1. The start in L shows from L + 1 at its full width, the
       start in L + 1 never comes, and nothing starts again before the first
       window whose first forward frame comes after the re-arm clock R, with
       R at each frame phase. ``TUNER_MIN_AMP`` one above the held cavity
       amplitude lands with a start in its copy clock or in its landing
       clock, which shows from the next clock at its full width, and nothing
       starts from the clock after the landing clock. ``TUNER_MIN_AMP`` equal
       to the amplitude lets the next window start with the frame of its
       landing clock
     - 4,500
   * - ``tuner-amp-start``
     - with the plant off and the held phases of ``tuner-deadband`` on the
       last channel, the first clock S that an amplitude stop holds falls one
       clock after, on and one clock before a pulse start or a direction
       change. The stop is the cavity word switched off from edge S - 36 for
       two to four frames, so the frame whose cavity output comes in clock
       S - 2 is the first below ``TUNER_MIN_AMP`` (83% of the held
       amplitude), or a ``TUNER_MIN_AMP`` of 125% whose landing clock is
       S - 1, for two slots. A bench model of the
       specification's tuner with the stop gives both ports in every clock. A
       start in S - 1 shows from S at its full width, none starts from S while
       the amplitude is low, and the first start after the stop comes from a
       whole new window, with averages over 2^0 to 2^2 frames
     - 5,000

The tests avoid reading words never written since power-up, which read as
unknown. The skipped frame on a source or loop mode change is covered by
``test-capture`` only.

Self-excited mode tests
-----------------------

The self-excited mode (SEL) tests replace the bench cavity of a channel with
one of 10 kHz half bandwidth, the test cavity of the specification's SEL
targets, so 40 half bandwidths are 400 kHz. The model (``sel.py``) runs the
same loop clock by clock: cavity, converters and noise, DDC and detector, the
amplitude path of amplitude/phase mode, the SEL drive phase with its offset,
held phase and delay term, the frequency tracker and the three loop modes with
their switches. It gives the loop gains, ``SEL_PHASE`` (the transmit lag of 18
samples and the plant delay of 2), ``SEL_DELAY`` for every latency from 36 to
64 clocks and every bound the bench checks, as tables over that latency. The
loop tests run after ``sel-latency`` of their build and take the row of the
latency it measured, as the hold tests do. A missing figure or one outside the
table fails the test. ``sel_pull.py`` runs the pull-in, handover and entry
cases on the same model, with a tuner written from the specification and the
motor coupled to the cavity's detuning.

Where a test needs a turning phasor without a loop, the bench adds a tone at a
given offset from the carrier to the cavity pickup (``pickup_tone`` and
``pickup_tone_hz``). The tracker runs in every mode, so these tests can read
it in I/Q mode with zero gains.

.. list-table::
   :header-rows: 1

   * - name
     - checks
     - budget
     - cover points
   * - ``sel-latency``
     - open-loop phase step on every cavity input at six frames covering the
       four slot phases. The first DAC word whose phase depends on the step is
       at most 64 clocks after edge 4m + 3, the same at every step and on every
       channel, and the large build must equal the small build
     - 4,000
     -
   * - ``sel-start-up``
     - every even channel starts SEL from zero field with the cavity 400 kHz
       above the channel frequency. The field reaches 90% of ``SP_AMP`` no
       later than the model's time plus 10% and never falls by more than 1% of
       ``SP_AMP`` on its way. Every odd channel runs I/Q mode with the same
       drive limit and detuning and stays below 10% of ``SP_AMP``
     - 4,600
     - ``c_not_live_frame``
   * - ``sel-start-down``
     - the same 400 kHz below
     - 4,600
     -
   * - ``sel-error``
     - SEL at +100 kHz with a beam-loading step. The RMS envelope error lies
       within 10% of the model's range over four beam phases, the settled field
       within 1% of the model
     - 8,000
     -
   * - ``sel-freq``
     - SEL on cavities at -1 MHz, -400 kHz, -100 kHz, +100 kHz, +400 kHz and
       +1 MHz with ``SEL_AVG_LOG2`` = 10. ``SEL_FREQ`` lies within 1% of the
       model's oscillation offset or 10 Hz, whichever is larger
     - 16,104 (small), 8,552 (large)
     -
   * - ``sel-detune-step``
     - a detuning step of 200 kHz (20 half bandwidths) in SEL. The estimate
       settles within two windows of 256 frames, and the field's dip and final
       value follow the model
     - 9,096
     -
   * - ``sel-pull-in``
     - SEL with the tuner on the motor model from 400 kHz above and below.
       The tuner brings each cavity into ``SEL_WINDOW``, no step goes the wrong
       way after the first valid estimate, the step count is within two of the
       model's, ``CH_STATE.sel_in_window`` rises and its status bit raises
       ``irq_o``
     - 19,200
     - ``c_sel_step_up``, ``c_sel_step_down``
   * - ``sel-handover-iq``
     - SEL with the cavity 2 kHz off and the PLL locked, then a commit of I/Q
       mode with the phase setpoint 45 degrees from the cavity: no trip, the
       drive step within the mode switch bound, the cavity phase never ahead of
       the phase ramp and its move within 0.1 degree of the model, then the DAC
       relation to the reference within 1 degree and the RMS error within 10%
       of the model
     - 12,056
     -
   * - ``sel-handover-ap``
     - the same with a commit of amplitude/phase mode
     - 12,056
     -
   * - ``sel-entry-iq``
     - I/Q mode holding a cavity 30 degrees off resonance, then a commit of
       SEL. The first SEL drive differs from the last I/Q drive by no more than
       the mode switch bound on every channel
     - 7,200
     - ``c_sel_entry_from_iq``
   * - ``sel-entry-ap``
     - the same from amplitude/phase mode
     - 7,200
     - ``c_sel_entry_from_ap``
   * - ``sel-ratio-refuse``
     - ratio and alignment commits refused at the next boundary with SEL
       active, with SEL committed and in the commit that leaves SEL, and an
       alignment change from 0 to 2 at q = 5 in SEL: pending clear at B + 1,
       ``ratio_refused`` and ``irq_o`` set, no ratio load pending and the DAC
       relation unchanged. Same-ratio commits into and out of SEL land, ratio
       and alignment changes in a locked mode still load, and a refusal during
       a reference dropout comes at the next boundary while hold stays high
     - 16,000
     - ``c_sel_refuse_from_active``,
       ``c_sel_refuse_into_sel``,
       ``c_sel_refuse_within_sel``
   * - ``sel-mode-reserved``
     - a ``CH_CTRL`` write of 3, also with other bits set and in the copy
       clock, returns ``pslverr_o`` and leaves the shadow unchanged. Modes 0 to
       2 are accepted and ``CH_STATE`` shows them in bits 6 and 2
     - 3,000
     -
   * - ``sel-window-poll``
     - a tone 200 kHz off, valid and inside ``SEL_WINDOW`` in I/Q mode, then a
       commit of SEL. ``CH_STATE`` is polled from the clock after the copy
       edge: ``sel_valid`` and ``sel_in_window`` read 0 until the first SEL
       window, rise at the specified edges and set the status bit and
       ``irq_o``. Outside the window the bit stays 0, and leaving SEL drops it
     - 4,000
     - ``c_clear_by_mode``, ``c_in_window_event``
   * - ``sel-min-amp``
     - a detector amplitude exactly at ``SEL_MIN_AMP`` is not live and clears
       the window, one LSB above it is live, with the valid edge at the
       specified clock
     - 5,000
     - ``c_clear_by_dead_frame``
   * - ``sel-avg``
     - a tone at a known offset with ``SEL_AVG_LOG2`` = 0, where every
       estimate is 2^14 times the difference of consecutive ``CAV_PHASE``
       reads, and 14 and 15, where the estimate is within the detector's phase
       accuracy of 2^32 times the offset over 20 MHz. The first window's edge
       is exact
     - 134,272
     - ``c_window_longest``
   * - ``sel-reset``
     - reset in a running SEL loop: the DAC is zero in every clock of reset,
       an access set up in clock 0 completes in clock 1 with ``SEL_FREQ`` zero,
       every SEL register back at its reset value, and the loop restarts to the
       same oscillation
     - 19,000
     -
   * - ``sel-trip``
     - SEL on every channel, then trips by interlock, collapse and forward
       power. The trip latency, cause and time as in ``trip``, the valid bit
       cleared after the trip, windows of the ring-down reading the cavity's
       own offset, the re-arm with the DAC zero up to the first ramped frame
       that the specification names, the amplitude ramp from zero and the drive
       phase at ``SEL_PHASE`` within 0.1 degree
     - 32,000
     - ``c_clear_by_trip``
   * - ``sel-trip-commit``
     - trips latched on the copy edge of commits from SEL to amplitude/phase
       mode, back, SEL to I/Q and I/Q to SEL. The commit lands, the DAC stays
       zero, and after the re-arm the committed mode ramps from zero from the
       specified frame, a SEL start from ``SEL_PHASE``
     - 40,000
     -
   * - ``sel-dropout``
     - a reference loss of 200 us with the PLL locked and one channel in SEL:
       no trip, the field within its noise band plus 0.5% through the hold and
       plus 2% through the re-lock, ``SEL_FREQ`` within the held word's error
       plus 300 Hz
     - 90,000
     -
   * - ``sel-capture``
     - the drive source in SEL with ``CAPTURE_DECIM_LOG2`` of 0 and 2, from host triggers and
       trips, with a re-arm during a count. The write latency is 48 clocks,
       shown by frame identity, the words follow the drive at the DAC and the
       ramp from zero after a re-arm, and the post count and pointer follow
       the counted-words rules
     - 26,000
     -
   * - ``sel-tuner-start``
     - a tone 80 to 500 kHz above or below the carrier on the last channel's
       pickup and no drive to its cavity. Eight cases enter SEL with the
       tuner enabled at boundary B, with ``SEL_AVG_LOG2`` 0 to 5, widths of 0
       to 6 and intervals of 0 to 12, and leave it in one commit. The first
       window ends with the frame m of clock 4m + 34 = B + 2 + 4 2^n.
       ``sel_valid`` and ``SEL_FREQ`` are read either side of the edge ending
       4m + 36 (``SEL_MIN_AMP`` at its largest between the cases holds the
       last estimate), and the first pulse, or the direction change with the
       pulse one interval later, must show from clock 4m + 39. The ports are
       compared in every clock with the tuner model of ``tuner-trip-start``
     - 4,000
     -

Feedforward tests
-----------------

``ff.py`` adds the feedforward pulse to the model. It plays and learns the
table in the hold test's I/Q loop, with the same cavity, converters and
latency as the bench, and a beam pulse that the bench starts a fixed time after
every trigger (``ub_beam_pulses`` in the plant models). It writes the trigger
timing, the learning and learning-off traces per pulse, the stability run and
the clamp case into the bench's constants. Its learning law is in floating
point. The exact integer law and the pulse sequencer, clock by clock, are in
``ff_law.py``, written from the specification text, and serve the unit bench.

The loop tests with a table and zero loop gains compare the DAC with the
rounded table value, so every entry's first DAC word is timed to the edge. The
learning tests compare each pulse's RMS error in the beam window with the
model's for the same pulse.

.. list-table::
   :header-rows: 1

   * - name
     - checks
     - budget
     - cover points
   * - ``ff-latency``
     - the open-loop step latency with feedforward enabled and a nonzero
       table playing equals the I/Q latency that ``latency`` measured, on every
       channel
     - about 8,100
     - ``c_table_in_sum``
   * - ``ff-trigger``
     - the input meets setup at edges of all four frame phases, and the first
       DAC word of entry 0 is 17, 16, 19 and 18 clocks later, the same on
       every channel. The software trigger's timing from its write. Impulse
       tables at entry sizes 2^0 and 2^7 with delays of 5 and 37 frames, every
       DAC word on its edge
     - about 8,500
     - ``c_trigger_input``, ``c_trigger_software``,
       ``ub_ff_table.c_accept_phase_0``, ``ub_ff_table.c_accept_phase_3``
   * - ``ff-learn``
     - the hold gains, a beam pulse of over 20% of the setpoint repeated on
       the trigger. After 20 learned pulses the peak amplitude and phase
       errors in the beam window are at most 20% of the first pulse's, and
       every pulse's RMS error is within 10% of the model's
     - about 23,000
     - ``c_learned``, ``c_swap``, ``c_smooth_update``
   * - ``ff-learn-off``
     - the same pulses with learning off improve by no more than 10%, as in
       the model, and the table stays zero
     - about 23,000
     -
   * - ``ff-stability``
     - 100 learned pulses with leak 4 and smoothing. No pulse's RMS error
       exceeds the 20th pulse's by more than 10%, and no entry read back lies
       beyond ``FF_LIMIT``
     - about 46,500
     -
   * - ``ff-clamp``
     - beam loading beyond ``OUT_LIMIT`` (review case AFF-7). The table stays
       within the model's range with the clamp-flag rule, far below the
       model's value without it, and after the beam stops the error falls
       within the model's bound
     - 16,031 small, 18,335 large
     - ``c_ff_clamped``, ``c_hold_high``
   * - ``ff-period``
     - one-frame entries, length 1,000, advance 4, smoothing on: triggers at
       the shortest period are accepted and play whole tables, one frame
       earlier is refused with ``ff_refused`` and the running pulse untouched
       (AFF-1)
     - 36,000
     - ``c_accept_after_tail``, ``ub_ff_table.c_refused_running``
   * - ``ff-host-table``
     - a 1,000-entry table, length 500 and a learned pulse, then every written
       entry read back from both halves (AFF-2)
     - 62,000
     -
   * - ``ff-reset-clear``
     - window reads during the clear after reset take 6 wait states and read
       zero, triggers are refused until busy falls within 683 frames (AFF-3)
     - 7,000
     - ``ub_ff_table.c_refused_busy``, ``ub_ff_table.c_read_while_busy``
   * - ``ff-disable``
     - a commit clearing ``FF_CTRL.enable`` at entry 400 stops play, sets the
       disable cause and ``ff_dropped``, leaves nothing pending and the table
       unchanged (AFF-4)
     - 21,000
     - ``c_cause_disabled``
   * - ``ff-ratio``
     - the same with a ratio change landing mid-pulse, play going on
     - 21,000
     - ``c_cause_ratio``
   * - ``ff-swap-read``
     - an I word read before a swap and its Q word after it return one entry,
       and a Q read of another entry reads the new table (AFF-5)
     - 8,000
     - ``c_latch_hit``
   * - ``ff-leak``
     - small positive and negative entries and exact halves with gain 0 and
       leak 10 and 14, every entry after one learned pulse as the rounded leak
       gives it (AFF-6)
     - 11,000
     - ``c_leak_exact_half``
   * - ``ff-fields``
     - out-of-range words of the four ranged fields refused with the shadow
       unchanged, the extremes accepted
     - 1,500
     -
   * - ``ff-err-limit``
     - a large error against a small ``FF_ERR_LIMIT`` drops the pulse with the
       error-limit cause, a limit of 0 does not
     - 6,000
     - ``c_cause_err_limit``
   * - ``ff-clear-mid``
     - ``FF_CMD`` clear mid-pulse: play stops, the clear cause, busy, and the
       table reads zero after
     - 19,000
     - ``c_clear_mid_pulse``
   * - ``ff-reset-mid``
     - reset mid-pulse, a window read and a register read in the first clock
       after release, the pulse gone, half 0 active and the clear running
     - 13,000
     -
   * - ``ff-both-triggers``
     - input edge and software trigger in one clock start one pulse, in
       consecutive clocks the second is refused
     - 5,000
     - ``c_trigger_both_sources``
   * - ``ff-commit``
     - feedforward fields committed mid-pulse apply from the next trigger, and
       a copy in the accepting clock leaves the pulse on the old fields
     - 6,000
     -
   * - ``ff-write-refused``
     - table writes during a pulse and while busy, and with partial strobes,
       refused and changing nothing, a trigger during an accepted write refused
     - 8,000
     - ``c_write_refused``, ``c_refused_host_write``
   * - ``ff-throughput``
     - one-frame entries, 1,024 entries, triggers at the shortest period and
       back-to-back window reads (one every 8 clocks, the window's most), with
       no entry missed and every read at 6 wait states
     - 36,000
     -
   * - ``ff-trip``
     - trips by interlock, collapse and forward power during play and
       observation, in the accepting clock of a trigger and in the clock after
       a swap, then re-arm and the next pulse playing the table the rules leave
     - 36,000
     - ``c_cause_trip``, ``ub_ff_table.c_refused_trip``,
       ``c_pending_dropped_at_accept``
   * - ``ff-collapse-late``
     - a collapse declared after a clean pulse's end drops its pending half,
       and the next pulse plays the old table (AFF-8)
     - 8,000
     - ``c_pending_dropped``
   * - ``ff-mode``
     - triggers refused in amplitude/phase mode and SEL, a commit to
       amplitude/phase mode mid-pulse stops play within the mode switch bound
     - 10,000
     - ``c_refused_mode``, ``c_cause_mode``
   * - ``ff-dropout``
     - a reference dropout during a learning pulse sets the hold cause, play
       goes on and the PLL re-locks as in the dropout tests
     - 60,000
     - ``c_cause_hold``
   * - ``ff-stop-phase``
     - zero inputs and loop gains, no synthesizer word and the ratio 1/8 with
       alignment 1 or 3, so the carrier stands at 1/8 or 3/8 turn and the DAC
       words of a frame with I and Q, with I alone and with neither differ.
       Random tables of 20,000 to 90,000 drive LSB per component, one or four
       frames per entry. An ``FF_CMD`` clear seen in clock 4m + 24, 25, 26
       and 27 of a frame m in play leaves m neither component, I alone, I
       alone and both. A disable is seen in a boundary clock, always 4m + 24,
       and runs with the cut frame at each place of its entry. Every DAC word
       from pulse frame 0 to the end of the tail within 2 LSB of the rule,
       ``FF_STATE`` idle from the clock after the stop (busy after a clear),
       the cause and ``ff_dropped``, and a whole pulse before and after
     - 40,000
     -

The table value in the host tests' DAC checks is seen through its I component
only, because the synthesizer word is zero there and the carrier phase stays
at zero. The Q component is checked through window reads, and the learned law
with a nonzero gain and error in ``test-ff-table``. ``ff-stop-phase`` turns
the carrier with the channel's alignment instead, so its DAC words show both
components.

Vector-sum tests
----------------

``vsum.py`` adds a group of cavities on one amplifier to the model: the
leader's DAC through a splitter to every member, each cavity with its own
detuning, pickup rotation and gain, beam and converter noise, and the
calibration folded into each member's cavity taps and quantized as the
registers hold them. It forms the sum from the rounded DDC words with the
shift's half-up rounding and saturation, closes the leader's I/Q loop on it at
the measured latency, and plays and learns feedforward on the leader with
``ff.py``. The bench's plant gives every cavity a drive source, a splitter gain
and a pickup gain and rotation for the same purpose.

The trip, membership, capture and shift tests force constant ADC words with
taps of -1, 0 or 1, so every DDC output, sum and captured word is exact. The
mode tests build groups whose loops are the single-cavity SEL, dropout and
tuner cases of the tables above, so they take those bounds.

.. list-table::
   :header-rows: 1

   * - name
     - checks
     - budget
     - cover points
   * - ``vs-latency``
     - open-loop steps in I/Q, A/P and SEL from a follower's input (amplitude
       step) and from the leader's and a standalone channel's own input (phase
       step), with shift 1 (small) and 2 (large). Every figure within 32, 64
       and 64 clocks, equal in every configuration, 30, 51 and 51 from the
       trigger and capture timing, and the large build equal to the small
     - 8,330
     -
   * - ``vs-loop``
     - a group of three with detunings of -25 to +40 kHz, rotations up to 180
       degrees, pickup gains 0.6 to 1.6, noise, a beam step and a detuning
       step (two such groups at once in the large build). The sum's RMS and
       peak error within 10% of the model at the measured latency, each
       member's amplitude and phase from ``CAV_AMP``/``CAV_PHASE`` and the
       cavity capture within 10% of the model's deviation for that cavity,
       ``VS_AMP``/``VS_PHASE`` within 0.5%, followers' DACs zero
     - 11,900 small, 15,800 large
     - ``c_leader_two_followers``, ``c_role_leader_read``,
       ``c_role_follower_read``, ``c_follower_entry``
   * - ``vs-detector``
     - no synthesizer word, leader ratio 1/7 with alignment 3, followers on
       ratios of their own, constant inputs and calibration taps for six cases
       from 0.11 to 0.95 of full scale. ``CAV_AMP``/``CAV_PHASE`` of every
       follower within 0.02% of full scale and 0.02 degree (review case VS-3),
       sum readback and captured words as the model
     - 4,620 small, 5,940 large
     -
   * - ``vs-shift``
     - members at the rails or zero, shifts 0 to 3 with exact halves, negative
       sums and the saturation boundaries on the captured sum of leader and
       follower, ``vs_overflow`` and ``irq_o`` exactly on saturating cases and
       never on followers, a follower's own ``VS_SHIFT`` ignored
     - 4,880 small, 4,360 large
     - ``c_sum_saturated``, ``c_vs_overflow_set``
   * - ``vs-ff``
     - 21 triggers on a group with beam in every member. After 20 learned
       pulses the sum's peak amplitude and phase errors at most 20% of the
       first pulse's, every pulse's RMS within 10% of the model's, and every
       trigger on a follower refused with ``ff_refused`` and ``FF_COUNT``
       unchanged
     - 14,407
     -
   * - ``vs-sel``
     - a group whose leader pickup reads half the sum, turned 30 degrees. SEL
       entry from both locked modes and handover to both within the mode
       switch bound (review case VS-1), the sum and every member within 2% of
       ``SP_AMP`` in SEL, followers' trackers on the leader's resonance, the
       drive held while the own cavity is at or below ``SEL_MIN_AMP``
     - 34,000
     - ``c_mode_change_at_iq_input``
   * - ``vs-ratio``
     - followers on ratios of their own measure their cavities at the
       leader's frequency, a rotator move and a ratio change of the leader
       reach every member within 0.5 degree, a follower's own ratio load is
       accepted and serves it once it leaves the group
     - 22,000
     -
   * - ``vs-dropout``
     - a dropout on groups whose followers run other ratios, hold and re-lock
       within the dropout bounds, every follower against its leader within
       0.5 degree and 1% before, in and after hold
     - 75,000
     -
   * - ``vs-tuner``
     - every member's motor moves towards its own resonance with no wrong
       step and settles in the deadband, a follower whose mode field is SEL
       steps on its phase
     - 12,000
     - ``c_follower_steps_in_sel``
   * - ``vs-trip``
     - interlock, collapse and forward on every member: the leader's DAC zero
       from the member's start edge + 3, first cause and causes, ``TRIP_TIME``
       one clock after the first member, ``group_trip``, every capture frozen
       with its pointer, the other group untouched
     - 22,000 small, 30,000 large
     - ``c_follower_group_event``, ``c_leader_group_level``, ``c_group_trip``,
       ``c_group_trip_set``, ``c_follower_interlock``, ``c_group_cause_added``
   * - ``vs-trip-commit``
     - a follower's collapse during a reference dropout, and a follower's trip
       on the copy edge of a leader setpoint commit, with the committed values
       used after the re-arm
     - 22,000
     -
   * - ``vs-rearm``
     - the leader's re-arm while a follower is tripped refused with
       ``rearm_refused`` and ``rearm_group``, the followers one at a time, then
       the leader, the DAC zero until its first drive
     - 5,000
     - ``c_group_rearm_refused``, ``c_rearm_group_set``
   * - ``vs-join-tripped``
     - a tripped channel committed as a follower trips its leader at the first
       clock of the membership (review case VS-2), also with the trip on the
       copy edge
     - 10,000
     -
   * - ``vs-membership``
     - ``VS_CTRL`` reset, refused leaders outside the build, roles, an invalid
       chain, membership changes while running stepping the sum in the frame
       the specification gives, a channel leaving a group and a leader that
       stops naming itself
     - 5,500
     - ``c_invalid_channel``, ``c_role_change``, ``c_leader_refused``,
       ``c_leader_error``, ``c_role_invalid_read``, ``c_follower_exit``,
       ``c_follower_exit_same_mode``, ``c_follower_drive_filled``
   * - ``vs-capture``
     - capture source 3 at 18 clocks with triggers on and before the write
       edge, decimation 2^0 and 2^2, post counts 0 to 5, ``VS_AMP``/``VS_PHASE``
       against the detector of the sum, a six-member group at shift 3 in the
       large build
     - 6,000
     -
   * - ``vs-reset``
     - reset in traffic with groups and an invalid channel set, an access in
       the first clock after it, every channel standalone and every DAC zero
       afterwards
     - 3,000
     -
   * - ``vs-ff-disabled``
     - channel 1 follows channel 0, and channel 2 runs standalone with its
       feedforward enabled, so it accepts and counts every trigger. For the
       ``ff_trigger_i`` input and for ``FF_TRIGGER``, triggers decided in
       clock t with the follower's ``FF_CTRL.enable`` clear, set, and landing
       set or clear with t its copy clock or its landing clock. The
       follower's ``CH_STATUS`` is read in clocks t to t + 3: ``ff_refused``
       stays clear when the enable is clear in clock t, and otherwise reads 0
       in t and 1 from t + 1. The follower's ``FF_COUNT`` stays 0 and its
       ``FF_STATE`` idle
     - 5,500
     -

Pulsed operation tests
----------------------

The sequencer has an exact integer model, ``pulse_seq.py``, written from the
specification. It steps one channel clock by clock from the release of reset
and gives every output of ``ub_pulse_seq``: the clear, the acceptance and
refusal of triggers, the swap, the delay and segment schedule with its three
ends, stops by a trip or a mode-change strobe, the hold, the segment and its
flags, the status and events, and the window with its held words, refusals
and 5 wait states. A model of the controller's setpoint ramp, written from
the ramp rules of the specification (Pulsed operation, Loop in pulsed
operation), sits on it and gives the ramped setpoint of every clock for a
table and a list of triggers. ``test-pulse-seq`` compares the RTL with it in
every clock.

``pulse.py`` runs pulses through the loop of one channel, or of a group with
``vsum.py``'s plant, in floating point and sample by sample: the cavities,
converters and noise, the DDC, the detector and the I/Q or amplitude/phase
controller with its clamps and anti-windup. The setpoint of every clock comes
from ``pulse_seq.py``. The loop runs from S0 to E and is held in every other
clock as the specification gives (Pulsed operation, Loop in pulsed operation),
so the cavity is filled and decays freely every pulse. A beam pulse starts a
fixed time after S0. With a feedforward bank the I/Q loop plays and learns
with ``ff.py``'s law on the same triggers. The model also gives the clocks of
the pulse timing table (b, S0, the first ramp step and the first DAC word in
either mode). ``gen_top_expect.py`` writes S0 and the first DAC words of that
table, the setpoints the DAC carries in an open loop, and the flat-top figures
of every pulse at every latency of a range into
``build/model/pulse_expect.svh``, from ``dv/tests/cases/top_pulse.json``.

The pulse tests run on the detuned cavity (30 kHz) with noise. Their I/Q gains
are the hold test's with an 80 kHz integrator corner, so the flat top settles
within the pulse, and the amplitude/phase gains (1, 0.5 and an integral of
1,647 on both, limits 100,000) are lower than the hold test's, because a loop
that starts from zero every pulse with the hold gains locks the phase at a
different time in every run. The flat top is 400 frames long after a 48-frame
fill, with a beam step from clock S0 + 1,400 to S0 + 1,720. The error is taken
from S0 + 1,150 to S0 + 1,790 against the mean field of S0 + 1,150 to
S0 + 1,396. The beam takes its phase from that mean field, 30 degrees past the
opposite phase, in the bench as in the model, because the field's phase against
the bench carrier depends on the NCO's phase origin.

In an open loop the drive shows the setpoint: with no cavity input, unity
proportional gain and no integral gain the I/Q drive of a frame is its
converted setpoint, and with unity amplitude gain the amplitude/phase drive
has the setpoint's amplitude. The bench averages each frame's four DAC words,
fits one rotation for the carrier's phase origin, and compares every frame
within 8 LSB plus 0.1%, far less than any step of the tables.

.. list-table::
   :header-rows: 1

   * - name
     - checks
     - budget
     - cover points
   * - ``pulse-latency``
     - open-loop steps in a 200-frame segment give the I/Q and A/P latencies
       of the latency test of the same build. Triggers from the input and by
       software at every frame phase with ``PULSE_DELAY`` 0 and 1,000, in both
       loop modes: ``PULSE_STATE`` delay and segment in clocks S0 - 1 and
       S0 + 1 or S0 - 2 and S0, ``irq_o`` from ``pulse_ended`` at the edge
       ending E, the first DAC word of segment 0 at the edge of the pulse
       timing table in every channel and every word from t to E + 8 against
       the model, 32 pulses
     - 92,800
     - ``ub_pulse_seq.c_accept_phase_0``, ``ub_pulse_seq.c_accept_phase_3``,
       ``c_end_at_last_flag``, ``c_pulse_release_ap``
   * - ``pulse-loop-iq``, ``pulse-loop-ap``
     - three pulses with fill, flat top, beam step and decay on every channel.
       Flat-top RMS and peak error within 10% and the field within 1% of the
       model's row at the measured latency, the free decay over 256 clocks
       after E within 2%, the DAC zero from E + 1 until the next pulse's first
       drive, ``established`` reading 0. Then four open-loop pulses against
       the integer model, the amplitude/phase drive in amplitude and phase: a
       table ending on its ``last`` flag, with a half-turn move, a one-frame
       segment and targets not reached, twice a table ending on a cleared
       segment, and a random table of 12 segments of 1 to 6 frames, a third
       of them with steps of 0
     - 17,603
     - ``c_one_frame_segment``, ``c_end_at_zero_duration``,
       ``c_phase_half_turn``, ``c_segment_zero_steps``, ``c_pulse_release_iq``,
       ``c_pulse_hold_drive_filled``
   * - ``pulse-period``
     - 100 input triggers at N = ``PULSE_DELAY`` + sum(d) + 2 frames from
       frame phase 2, so each is accepted in clock E + 1 of the pulse before,
       all accepted, then one a frame early refused with ``pulse_refused``
       and the count unchanged. Every pulse's drive against the model, the
       fitted rotation of all pulses within 0.2 degree and every frame's
       drive within two DAC steps of the first pulse's
     - 12,586
     - ``ub_pulse_seq.c_refused_running``, ``c_source_to_segment``,
       ``c_pulse_hold_entry``, ``c_pulse_release``, ``c_segment_step``
   * - ``pulse-period-phase``
     - every channel pulsed with N of 8, 3 and 11 frames (``PULSE_DELAY`` 1,
       0 and 5). A first trigger accepted in clock t1 at each frame phase and
       a second 4 N - 4 to 4 N clocks after it, one from the input and the
       other by software. The one 4 N - 4 clocks after is refused and the one
       4 N after is accepted, and between the two it is accepted from clock
       E + 1 of the running pulse. ``PULSE_STATE`` of one channel in t2 + 1,
       and in t2 - 1 for an input trigger, then ``PULSE_COUNT``,
       ``pulse_ended``, ``pulse_refused`` and the idle state on every channel
     - 12,000
     -
   * - ``pulse-swap``
     - five tables of 1 to 4 segments and 46 to 60 frames and six pulses,
       each at the shortest period of the pulse before. Channel 0 writes the
       next table and swaps it in during every pulse but the last, so the
       sixth pulse plays table 0 again. Every pulse plays one table whole on
       channel 0, the other channels keep table 0, and writes to the active
       half and to the shadow while a swap is pending are refused with 5 wait
       states and leave the word
     - 5,648
     - ``c_swap_at_trigger``, ``c_write_refused_active``,
       ``c_write_refused_pending``, ``c_landing``, ``c_pulse_swap``,
       ``c_pulse_write``, ``c_pulse_write_refused``
   * - ``pulse-mode``
     - ``CH_CTRL`` SEL and ``PULSE_CTRL.enable`` refused in both orders.
       Pulsed operation on in idle from a CW field (DAC zero from the first
       clock showing the bank, no collapse trip), the enable cleared on a
       flat top in I/Q and in A/P mode (``pulse_stopped``, every channel's
       drive step within the mode switch bound, CW after), a mode change in a
       pulse (held), the enable cleared in idle and in a pulse's delay (DAC
       zero through the copy clock + 13, then the CW field). A reset in a
       pulse with a swap pending: state, count and bank at reset values, busy
       until clock 510,
       both halves zero, the DAC zero, and a window write and a read as the
       first transfer after a release, each refused or zero after 5 wait
       states. A reference dropout in a pulse: hold, and the pulse drives to
       E with ``pulse_ended``
     - 70,000
     - ``c_pulsed_entry``, ``c_pulsed_exit_held``, ``c_pulsed_exit_running``,
       ``c_pulse_stop_by_mode``, ``c_stop_by_mode_change``,
       ``c_source_to_bank``, ``c_pulse_bank_copy``, ``c_sel_refused``,
       ``c_pulse_refused``, ``c_pulse_ctrl_error``,
       ``ub_pulse_seq.c_read_while_busy``, ``c_pulse_read``,
       ``c_wait_settled_sets``
   * - ``pulse-trip``
     - every channel pulsed from one table (a flagged fill, settle, flat top and
       decay to half the field, then an unflagged decay to zero). Interlock and
       forward trips in the fill, the flat top, both decays, a 40-frame delay
       and idle, collapse trips completing in the flat top and in the flagged
       decay: ``TRIP_TIME`` from the start edge or the polled detector, the DAC
       zero from start edge + 3 through the re-arm to the next pulse's S0 + 15,
       ``pulse_stopped`` with the index of the segment playing in the first
       tripped clock, idle after the re-arm, then a whole pulse. A pulse that
       never fills trips with the output of its 32nd flagged frame (clock S0 +
       157), a collapse late in the flagged decay trips in the unflagged one,
       an empty cavity in idle and in the delay never trips. Triggers in the
       trip clock (accepted with its swap and count, stopped), while tripped
       (refused, swap kept), in the copy clock of a commit clearing the enable
       or changing ``PULSE_DELAY``, in the command clock of a swap with and
       without one pending, in the first access clock of a landing write, in
       clocks 510 and 511 and in clocks E and E + 1, and trips first seen in
       the last clock of a segment, the first of the next and E. Leaving pulsed
       operation in idle, in the fill, on the flat top and in either decay
       runs CW to the setpoint without a trip, with ``established`` read clear
       up to the detector output two clocks after the ramp reaches ``SP_AMP``
       and set within a frame after it. ``established`` reads 0 in every pulse
       and again after a return to pulsed operation
     - 99,640
     - ``c_pulsed_collapse_trip``, ``c_run_done_unflagged``,
       ``c_unflagged_decay``, ``ub_pulse_seq.c_refused_trip``,
       ``ub_pulse_seq.c_refused_busy``, ``c_refused_at_end``,
       ``c_swap_command_at_trigger``, ``c_stop_in_delay``,
       ``c_stop_at_segment_end``, ``c_end_at_zero_first_segment``,
       ``c_wait_unsettled_above``, ``c_pulse_event_set``
   * - ``pulse-ff``
     - 20 pulses on every channel with a beam on the flat top and the table on
       the settle and the flat top, each feedforward pulse taking its RF
       pulse's trigger: RMS error of every pulse within 10% of the model (or
       its beam-free floor), peak amplitude and phase error of the last pulse
       at most 20% of the first's, 20 pulses learned. A trigger while the RF
       pulse runs after its feedforward pulse refused with ``pulse_refused``
       and ``ff_refused``. A 48-frame RF pulse drops its feedforward pulse at
       E: ``FF_STATE`` running at E - 3 and idle at E + 2 with nothing
       pending, ``FF_CAUSE`` bit 7 alone and ``ff_dropped``
     - 32,339
     - ``c_pulsed_accept``, ``c_refused_with_sequencer``,
       ``c_pulse_end_with_pending``
   * - ``pulse-ff-early``
     - every channel pulsed from one 40-frame segment of amplitude 0 in an
       open loop (Kp 1, no integral gain, no cavity input), with feedforward
       of four 2-frame entries and two more past ``FF_LENGTH``, all distinct
       in I and Q. ``PULSE_DELAY`` D of 1 to 3 with every ``FF_DELAY`` from 0
       to D + 2, one ``FF_TRIGGER`` write per pulse at turning frame phases,
       15 pulses with the carrier at phase 0 and 15 with the synthesizer
       running. Every DAC word of each run is zero while the loop is held,
       carries from the first drive of segment 0 (pulse frame D + 2) the
       entry of its pulse frame and nothing after the play. At phase 0 both
       samples are within 2 LSB of I (2^17 - 1) / 2^19, and Q is not seen.
       With the carrier running each word's I and Q are within 8 LSB plus
       0.1% after one rotation fitted per channel. Every pulse ends with
       ``pulse_ended`` alone, the feedforward count one higher and
       ``FF_CAUSE`` zero
     - 19,132
     -
   * - ``pulse-ff-exit``
     - every channel pulsed from one 64-frame segment at amplitude 1,000 and
       phase 30,000, with the same setpoint in the bank, in an open loop (Kp 1,
       no integral gain, no cavity input), so the drive is s + T while the
       table plays. Feedforward of sixteen 2-frame entries, distinct in I and Q
       by thousands of LSB, plays from pulse frame D + 8. In four pulses a
       commit clearing ``PULSE_CTRL.enable`` lands while entries 6 and 7 play.
       One ``FF_TRIGGER`` write per pulse, at each frame phase in turn, is
       placed so that the last frame with a table value is each of the four
       frames of a slot in turn, which ends the table on the first and on the
       second frame of an entry. That frame is the one whose Q sum comes in the
       clock before the landing, and its drive still reaches the DAC. Every
       later drive is s plus that frame's drive, with no table value, and every
       DAC word from two frames before the play to 20 frames after the last
       table frame is within 8 LSB plus 0.1% of the rule after one rotation
       fitted per channel. The step from the last table frame to the first
       frame after the load is within s plus 0.1% of full scale in each
       component. Each pulse ends with ``pulse_stopped`` alone, the sequencer
       idle in segment 0, and the feedforward idle with nothing pending,
       ``FF_CAUSE`` bits 1 (mode) and 7 (pulse), ``ff_dropped`` and its count
       one higher
     - 12,732
     -
   * - ``pulse-tuner``
     - every cavity detuned by 21 to 30 kHz and coupled to its motor, 20
       pulses whose 90 flat-top frames carry the ``tuner`` flag, windows of
       128 frames. No step or direction change until the output of flagged
       frame 128 in the second pulse, and one within 8 clocks of it. Each step
       goes the way the plant phase of its window says, steps continue between
       pulses, and the cavity ends inside the 3 degree deadband with the last
       window asking for none. ``TUNER_STEPS`` and the pulse rules of the CW
       tests hold
     - 28,880
     - ``c_unflagged_frame``, ``c_unflagged_low_amp``, ``c_pulsed_step``,
       ``c_step_between_pulses``
   * - ``pulse-capture``
     - channel 0 with the capture option and a post count of 240: the buffer
       freezes at the edge writing the 240th frame after the last frame
       written by S0, the pointer at that frame, and every frame's amplitude
       within 1% of the model pulse. A second pulse leaves the freeze, and a
       trip in its flat top re-arms the buffer and freezes its own record with
       the pointer at 239 and ``capture_replaced``. A trip during a pulse count
       restarts the count from its trip frame, with ``capture_replaced``
     - 10,960
     - ``c_pulse_freeze``, ``c_pulse_count_replaced``,
       ``c_pulse_freeze_replaced``
   * - ``pulse-vs``
     - the groups of ``vs-loop`` (two on the large build), each leader
       pulsed from the table at its own flat-top setpoint with the beam of
       each member: the sum's flat-top RMS and peak error of six pulses within
       10% of the model. Collapse thresholds from each member's flat top, and
       no member trips while its field decays between pulses. A follower's
       collapse in the flat top trips it, the leader one clock later with the
       group cause, and stops the pulse in segment 2, the other group
       untouched. Group 0 is re-armed, and its leader's ``PULSE_CTRL.enable``
       is committed off in idle with the group standing: the leader's DAC
       zero to the landing and then driven to the CW setpoint, the members'
       established flags clear until each field is read above its threshold,
       a trigger ignored, and every member's ``VS_AMP`` within 5% of the
       setpoint after 3,000 clocks with no trip. The enable committed on
       again clears every flag, the fields decay without a trip, and the next
       group pulse plays as the timing table gives with the followers' DAC
       zero. Follower 2 then leaves with its own enable set: a trigger
       refused for want of a table, then after a swap its own pulse played
       whole with its DAC timing and the established flag clear
     - 21,779
     - ``c_follower_takes_leader_pulse``, ``c_pulsed_change_in_follower``,
       ``c_leave_group_pulsed``

The trip, feedforward, tuner, capture and group tests on pulses take their
figures from ``pulse_ops.py``, which runs ``pulse.py`` on its own table and
writes ``build/model/pulse_ops_expect.svh``. The flagged fill is below the
collapse threshold (15% of the flat top) for 19 frames in the model, against a
run of 32 frames. The trip tests take the CW trip tests' ways of timing the
start edge, and the collapse case that never fills is timed by the flags alone.
The NCO's phase origin against the bench carrier depends on when the
synthesizer word lands, so the beam is placed at 30 degrees from the half turn
of the field the bench measures in the first pulse's reference window, summed
over a group, as the model places it against its own field.

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - target
     - unit
     - checks
     - cover points
   * - ``test-model``
     - reference model
     - the self-checks listed above
     -
   * - ``test-ddc``
     - front end, DDC and detector
     - stimulus from the model, results compared with it, CORDIC angle table
       checked against its generator. Nine tap banks land at slot boundaries
       and every output is checked against the rule that one bank serves an
       output whole
     -
   * - ``test-ctrl``
     - channel controller, polar to I/Q and upconverter
     - segments of stimulus from a script, dumped drives and integrators
       checked against the model. SEL segments turn the plant's phasor and
       give ``SEL_FREQ`` per slot or at random in every clock, and every SEL
       drive phase is checked against the checker's own model of the SEL
       rules: entries from both locked modes, live and not, fresh frames,
       frames that are not live, the offset ramp and the delay term, one-clock
       trips in SEL and bumpless switches between SEL and both locked modes.
       The bench gives a valid estimate throughout, so the delay term's gate
       by the valid bit runs at the top level only. It re-arms in each frame phase, four times
       with zero ramp steps and once after a three-clock trip. After each
       re-arm a ramp step begun before it does not move, the first full step
       equals a step from zero, and the selected mode's integrators stay
       exactly zero until the first frame measured after the re-arm. It also
       trips for one clock with the re-arm in the next clock, in every frame
       phase of I/Q mode and in six clocks of A/P mode. From the trip until the
       first drive of a frame after the re-arm no drive is presented and the
       DAC is zero. The bench runs on the loop timing, with the own cavity a
       clock ahead of the sum and different from it in SEL, enters and leaves
       the follower hold in every mode, and commits ``OUT_LIMIT``, ``KI`` and
       ``INT_LIMIT`` in loop phase 3 while the drive is clamped and the
       integrators wind, so that every part of a frame must use the bank of
       the clock that reads its measurement. In both loop modes it plays
       pulses that start and end in every loop frame phase, with the ramp on
       the playing segment, trips and re-arms in pulsed operation, pulsed
       operation left while a segment plays and while held, a mode change
       in pulsed operation, and a pulsed follower that leaves its group
     -
   * - ``test-ctrl-phase-wrap``
     - channel controller
     - repeated phase moves in amplitude/phase mode with the limits at half
       scale
     -
   * - ``test-synth``
     - rational synthesizer and ratio NCOs
     - a compiled run of 10,000,000 clocks against the exact integer model,
       then 50,000 clocks in the simulator from a random start state
     -
   * - ``test-fault``
     - fault manager and DAC trip gate
     - trips, first causes, added causes, re-arms and trip latency cases
       against the trip rules in the bench. In pulsed operation: a pulse that
       never fills, a collapse late in a flat top that completes its run in
       the decay, a normal decay, one-frame segments, runs ended by a trip or
       a change of pulsed operation, the established flag after leaving
       pulsed operation or a group (the wait for a settled ramp, a re-arm
       ending it and a re-arm in the clock of leaving), and random pulses.
       The run fails unless each kind of pulsed case was reached
     - ``c_change_ends_run``, ``c_leave_beats_set``, ``c_rearm_meets_leaving``,
       ``c_wait_ended_by_rearm``
   * - ``test-pll``
     - reference PLL
     - detector sweep, loop filter, hold, lock and closed loop against vectors
       from the model, reference frames in flight when hold rises or falls,
       and the monitor run on the PLL's own power with the integrator checked
       across the loss frame (DR-23)
     -
   * - ``test-regfile``
     - register file
     - both channel counts, with an access phase without its own setup phase
       after a completed transfer, after a refused one and after release, on
       every kind of register and on capture windows. The SEL words and
       fields, the reserved mode (also in the copy clock and without a setup
       phase), ``SEL_FREQ`` and the ``CH_STATE`` and ``CH_STATUS`` bits, and the
       three forms of the SEL ratio refusal, one in hold, with the load request
       never raised. ``PULSE_CTRL`` and ``PULSE_DELAY`` through shadow and
       copy, SEL and pulsed operation refused in a shadow bank whichever is
       written first, the pulse events as sticky bits and their interrupt,
       one-clock ``PULSE_CMD`` swaps, and the pulse table windows against a
       stand-in for each channel's sequencer, with exactly 5 wait states
     -
   * - ``test-sincos``
     - ``ub_sincos``
     - every 20-bit phase against the rounded result, table checked against
       its generator
     -
   * - ``test-header``
     - software register header
     - header against the register map, and its revision, status and state
       bits and mode values against the specification's field text
     -
   * - ``test-monitor``
     - reference monitor
     - loss, debounce, thresholds equal to the power and set the wrong way
       round, arming, PLL disable, count saturation, reset in traffic and
       20,000 random frames against rules in the bench
     -
   * - ``test-capture``
     - capture buffer and RAM wrapper
     - runs on every source with decimation, triggers, trips and re-arms under
       window reads, source changes with frames 1 to 3 clocks apart, freeze
       timing and pointer, every stored word read back against a model of the
       capture rules. Pulse triggers: a pulse freeze held against host and
       pulse triggers and replaced by a trip, a trip during a pulse count and
       in the clock of its last write, a re-arm in the trip clock, a re-arm
       ending a pulse record, and a pulse trigger in the clock of a host
       trigger or a trip
     - ``c_replaced_at_count_end``, ``c_pulse_rearm_in_trip_clock``
   * - ``test-tuner``
     - tuner
     - averaging, deadband, pulse width and interval, direction lead,
       limits, stops, the step count and its load, and banks and trips
       changing in the clock of a forward frame, against rules in the bench.
       Window restarts by a mode, follower or pulsed-operation change, the
       enable or a trip in each clock of a frame, with a new ``avg_log2`` or
       ``TUNER_DEADBAND``, the first pulse against a model of the windows.
       Decisions in flight: a window that would step or turn meets a mode or
       follower change, or the enable low for a slot, in each clock from 4
       before its last frame to 10 after it. Every pulse start, turn and
       ``TUNER_STEPS`` value is checked against the clock of the change, and
       the next window against its new ``avg_log2`` or a deadband above the
       error.
       In SEL: estimates at the deadband and one LSB either side of both signs,
       the full 32-bit compare, one decision per window, clears by the valid
       bit, a trip, the enable and a mode change, the amplitude stop, limits,
       and a whole new phase window after a handover. In pulsed operation:
       windows of flagged frames spanning two pulses, with garbled flags and
       with an empty cavity between flat tops, leaving pulsed operation, a
       flagged frame below ``TUNER_MIN_AMP`` and a trip between pulses
     -
   * - ``test-freq-track``
     - frequency tracker
     - every output clock by clock against a model of the tracker rules, with
       random trips, mode changes, empty frames and bank changes at copy
       edges, windows of 2^0, 2^14 and 2^15 differences at the largest steps
       of both signs with an odd sum, and ``SEL_WINDOW`` at and one below the
       estimate's magnitude, -2^31 included. The run fails unless every kind
       of window, clear and edge case was reached
     -
   * - ``test-ff-table``
     - feedforward table
     - every output in every clock against ``ff_law.py``: the learning law at
       entry sizes 2^0 and 2^7, advance 0 and 63, length 1 and 1,024, leak 0
       to 14, smoothing on and off, both gains at both signed limits,
       ``FF_LIMIT`` and the clamp-flag hold, the error limit, every drop cause
       in every pulse phase, while pending and in the accepting clock, the
       refusal rules, the clear of all 2,048 words read back through both
       halves, the window's latch across swaps, writes to both halves, reset
       mid-pulse and a random soak. In pulsed operation triggers are taken
       only with the sequencer's accept, and an RF pulse ends in every part
       of a feedforward pulse and after a clean one. ``stop_o`` is high only
       in the clock in which the model stops a running pulse, and stops are
       counted by cause and phase. The generator fails unless each kind of
       case was reached
     - ``c_sequencer_accepts_alone``, ``c_pulse_end_in_play``,
       ``c_pulse_end_in_tail``
   * - ``test-pulse-seq``
     - pulse sequencer
     - every output in every clock against ``pulse_seq.py``: triggers in each
       frame phase at delays 0, 1, 2, 7 and 65,535, at the shortest period and one
       frame before it, in clocks E and E + 1 and in clocks 510 and 511. Random
       tables of one-frame segments, all 64 segments without a ``last`` flag,
       zero-duration ends after the clear, targets and steps of 0 and 2^18 - 1,
       phase targets by the wrap, a segment of 2^14 + 3 frames and the largest
       duration cut by a trip. Swaps during pulses and in accepting clocks with
       and without a swap pending, trips and mode changes in every part of the
       delay and of a segment, enable shown or cleared in the clock of a trigger
       and a trigger in the copy clock, a follower, window reads in every loop
       frame phase, every write refusal and the held words, resets mid-pulse
       with an access in clock 0 or 1 after them, and a random soak. The
       generator fails unless each kind of case was reached. It runs 440,000
       clocks in about 9 s in the simulator and in Verilator
     - ``c_one_frame_run``, ``c_end_after_all_segments``,
       ``c_refused_no_table``, ``c_write_refused_zero``,
       ``ub_pulse_seq.c_refused_running``
   * - ``test-ram``, ``test-ram-macro``
     - RAM wrapper
     - the behavioral model and the SRAM macros' models against one bench, for
       the 4,096 x 32 capture RAM and the 2,048 x 64 feedforward table
     -

Formal proofs
-------------

``make formal`` runs seven SymbiYosys proofs at reduced sizes. Each property is
also written as concurrent SVA in the RTL and runs in every simulation; the
group trip path is asserted in ``ub_llrf`` for every follower and leader
(``a_follower_interlock_zeroes_leader``, ``a_tripped_dac_zero``,
``a_follower_dac_zero``).

.. list-table::
   :header-rows: 1

   * - target
     - property
     - depth
   * - ``formal-commit``
     - atomic bank commit
     - unbounded
   * - ``formal-trip``
     - trip to DAC zero within 4 clocks, held until re-arm
     - unbounded
   * - ``formal-capture``
     - a frozen buffer is never written until re-armed, at 3 address bits
     - unbounded
   * - ``formal-hold``
     - no PLL or NCO state change while the reference is absent, with frames
       in flight, and no landing in hold
     - unbounded, except the constant advance of the accumulators in hold,
       bounded at 64 clocks
   * - ``formal-rational``
     - rational phase invariant at a 4-bit phase
     - 48 clocks free, 49 clocks for a rotator step under a 3/5 ratio, 67
       clocks for a second load (3/5, then 7/6) without hold, PLL or moves
   * - ``formal-group``
     - at two channels with membership, shifts and every other input free: a
       follower's interlock zeroes the leader's DAC from start edge + 3 and it
       stays zero until the leader's accepted re-arm, the leader trips one
       edge after the follower, and the leader's re-arm is refused while the
       follower is tripped. The upconverter's products are cut to free values
       in the proof and kept in the cover run
     - unbounded
   * - ``formal-pulse``
     - one ``ub_pulse_seq`` with its RAM and every input free, so the design
       writes, refuses, swaps and clears its own table. The active half does
       not change from the edge ending the accepting clock t until the pulse
       is idle, a pulse is idle by clock t + 4 (D + sum(d)) + 8, a pulse that
       is not stopped ends in clock E and no other, and segment 0 starts in
       clock S0. At 4 segments per half (and 2 in a second task), durations
       of 1 to 3 frames, delays of 0 to 3 frames and a 16-word RAM, with
       window accesses and swap commands spaced as APB transfers allow
     - unbounded (k-induction of length 8), and a cover task at 2 segments
       that reaches a swap at a trigger, a refusal, a zero-duration end, a
       stop in a segment and a played pulse within 44 clocks

Mutants
-------

``dv/mutants/mutants.tsv`` holds deliberate one-line faults, drawn by
``dv/mutants/draw.sh`` with a fixed key across the units, about half in
control logic, each with the test that must catch it. ``make mutants`` plants
each one in a copy of the tree under ``build/mutants`` and runs its test. Of
the 117 rows, 110 are killed, 5 are proved equivalent with eqy (M15, M22, M67,
M72, M124) and 2 are waived with the reason in the table (M05, M24).

Each row gives its file, line and old text. ``make mutants-check``
(``dv/mutants/check.sh``) lists every row whose old text is not at its line
and fails on any. The runner refuses to start under ``make -n``, ``-q`` or
``-t``, because make runs a recipe that names ``$(MAKE)`` even then and every
mutant would pass without a build.

M01 to M39 come from the first draw, and M40 to M45 add two rows each in the
reference monitor, the capture unit and the tuner. From M46 on, each group is
drawn with ``DRAW_SINCE`` set to a commit, so that only lines new or changed
since that commit are candidates, and the sections below name the commits.
M11, M17 and M19 are left out, because the RTL has no line that matches
them (the bank refusal input of M11 also takes the SEL refusal). The capture
bench kills M43 through its model of the frame guard.

Some rows sit on a line other than the one drawn, in another file or
rewritten, each with its operator kept:

- M09, M35 and M36 in ``ub_regfile_core.sv``, where the split of the
  register file places their lines,
- M14 on the zero-step test of ``amp_step``, which selects the segment's step
  in pulsed operation,
- M47 on the tracker's longest-window test, M64 on the I error, and M65 and
  M66 on the integrator and table adds of the I/Q raw sum, which share one
  line,
- M51 on the SEL delay multiply, one line of four slices, and M53 on the sum
  of its upper pair of slices,
- M80 on the controller's trip input, which also takes the pulse hold.

Self-excited mode
~~~~~~~~~~~~~~~~~

M46 to M57 are drawn with ``DRAW_SINCE`` at the last commit of release 1.0:
four in the frequency tracker against ``test-freq-track``, four in the
controller against ``test-ctrl``, two in the tuner against ``test-tuner`` and
two in the register file's channel bank against ``test-regfile``. The
changed lines of the channel bank hold no datapath candidate, so both of its
rows are control rows.

Adaptive feedforward
~~~~~~~~~~~~~~~~~~~~

M58 to M71 are drawn with ``DRAW_SINCE`` at the last commit of release 1.1.
Seven of them are in control logic. The changed lines of the register file
core, the channel and the top hold no datapath candidate and those of the
controller hold two, so the table unit holds four datapath rows and two
control rows:

- six in ``ub_ff_table.sv`` and ``ub_ff_learn.sv`` against ``test-ff-table``,
- three in ``ub_ctrl_iq.sv`` against ``test-ctrl``,
- two in ``ub_regfile_core.sv`` against ``test-regfile``,
- two in the trigger path of ``ub_llrf.sv`` against
  ``test-top-ff-trigger-small``,
- one in the 4,096 x 32 macro mapping of ``ub_ram_sp.sv`` against
  ``test-ram-macro``.

The table bench kills M58 and M60 to M63 on its value, state and read checks.
The controller bench kills M64 to M66 on its I/Q integrator and drive checks,
the register file bench kills M68 on valid writes answered with an error, the
trigger test kills M69 on its DAC words and the macro test kills M71 on
unknown read data. M59 and M70 are caught only by the design's assertions
(``a_clear_between_accesses``, ``a_trigger_clock``), because neither reaches a
port. M59 raises ``host_second_q`` in the host phase, where no write reads it,
and M70 sends one trigger right after reset, while every channel is disabled.
M67 is proved equivalent, because ``range_write`` feeds only an assertion and
a cover point. Its proof partitions the whole register file core (7,720
partitions), so ``prove.sh`` runs the partitions in parallel (``PROVE_JOBS``,
every core by default). Running gives its time.

Vector-sum control
~~~~~~~~~~~~~~~~~~

M72 to M85 are drawn with ``DRAW_SINCE`` at the last commit of release 1.2:

- four in ``ub_vsum.sv`` against ``test-top-vs-shift-small``,
- two in ``ub_fault_mgr.sv`` against ``test-fault``,
- two in ``ub_ctrl_iq.sv`` against ``test-ctrl``,
- two in ``ub_channel.sv`` against ``test-top-vs-trip-small``,
- one each in ``ub_regfile_core.sv`` (``test-regfile``), ``ub_tuner.sv``
  (``test-tuner``), ``ub_ratio_nco.sv`` (``test-synth``) and ``ub_timer.sv``
  (``test-top-latency-small``).

The changed lines of the capture unit and of the register file's channel
bank hold no candidate, and those of the core one control line only.
Thirteen are killed. M72 sets a signal that feeds only the cover point
``c_leader_two_followers``, so it is proved equivalent. ``prove.sh`` reads
the small build's file list for a row whose test runs at the top level.
``vs-shift`` kills M74 (the negative saturation value of the sum) with its
negative saturating case. The controller bench kills M78 (the loop phase of
the I/Q loop's bank copy), because its checker takes the bank of each frame
from the specification's one-bank rule (DR-32). A SymbiYosys proof of
``ub_ctrl_iq`` against M78, with banks landing and measurements arriving only
in loop phase 3, showed the two equal there. That proof was run by hand and
is not part of the repository.

Conversion stage and one bank per frame
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

M86 to M94 are drawn with ``DRAW_SINCE`` at the last commit of release 1.3:

- six in the controller (``ub_ctrl_gain.sv``, ``ub_ctrl_sel.sv``,
  ``ub_ctrl_iq.sv`` and ``ub_polar_to_iq.sv``) against ``test-ctrl``, three
  of them in control logic,
- one in ``ub_freq_track.sv`` against ``test-freq-track``,
- one in the capture drive clock of ``ub_channel.sv`` against
  ``test-top-capture-drive-trip-small``,
- one in the counter increments of ``ub_ff_table.sv`` against
  ``test-ff-table``.

The changed lines of the tracker hold no datapath candidate, so its row is a
control row. M87 (the SEL live test at ``SEL_MIN_AMP`` itself) points at
``bank-split``, which lands ``SEL_MIN_AMP`` at and one below the amplitude it
reads back.

Pulsed operation
~~~~~~~~~~~~~~~~

M95 to M121 are drawn over the lines new or changed since the last commit of
release 1.3.1 (3ec03bd):

- seven in ``ub_pulse_seq.sv`` against ``test-pulse-seq``, three of them in
  the datapath,
- five in ``ub_fault_mgr.sv`` against ``test-fault``, one of them in the
  datapath,
- four in ``ub_setpoint_ramp.sv`` against ``test-ctrl``, two of them in the
  datapath,
- three each in ``ub_tuner.sv`` (``test-tuner``), ``ub_capture.sv``
  (``test-capture``) and ``ub_regfile_core.sv`` (``test-regfile``),
- two in ``ub_ff_table.sv`` against ``test-ff-table``.

The draw commands are::

   export DRAW_SINCE=3ec03bd
   bash dv/mutants/draw.sh pulse_seq test-pulse-seq 4 3 rtl/ub_pulse_seq.sv
   bash dv/mutants/draw.sh tuner test-tuner 3 0 rtl/ub_tuner.sv
   bash dv/mutants/draw.sh capture test-capture 3 0 rtl/ub_capture.sv
   bash dv/mutants/draw.sh feedforward test-ff-table 2 0 rtl/ub_ff_table.sv
   bash dv/mutants/draw.sh regfile test-regfile 3 0 \
     rtl/ub_regfile_core.sv rtl/ub_regfile_bank_chan.sv
   bash dv/mutants/draw.sh controller test-ctrl 2 2 \
     rtl/ub_setpoint_ramp.sv rtl/ub_chan_ctrl.sv
   bash dv/mutants/draw.sh fault test-fault 4 1 rtl/ub_fault_mgr.sv

Only six rows are in the datapath, because the changed lines of the tuner,
the capture unit, the feedforward table and the register file hold no
datapath candidate, and those of the fault manager hold one. The changed
lines of the register file's channel bank hold no candidate at all. Those of
``ub_vsum.sv`` hold two, both in the cover block that synthesis drops, so no
row comes from there. The wiring of ``ub_channel.sv``, ``ub_llrf.sv`` and
``ub_regfile.sv`` is not drawn over. Two of the register file rows (M110,
M111) sit on ``write_ok`` and ``read_ok``, which changed only because the
reset port left them for timing.

All 27 are killed. M95 presets the landing count of a pulse table write to 3
instead of 2. The landing then first writes the entry's first RAM word where
the second belongs, writes both again and ends one host clock late, after
clock a + 4. Only the assertion ``a_window_served`` catches it, because the
landing still ends before the next window access, which comes at least 7
clocks later, and no port shows the difference. Every other row of this group
also fails a bench check when the design's assertions are left out
(``UB_NO_ASSERT``). That was checked by hand and is not part of the runner.

Upconverter and smoothing window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

M122 to M124 are drawn with ``DRAW_SINCE`` at 3ec03bd, as the pulsed rows::

   bash dv/mutants/draw.sh upconv test-ctrl 0 2 rtl/ub_upconv.sv
   bash dv/mutants/draw.sh feedforward test-ff-table 1 0 rtl/ub_ff_learn.sv

M122 and M123 turn an add of the upconverter's lower product parts into a
subtract, and both are killed. M124 turns the arithmetic shift of the
smoothing window into a logical one. The cast to the error width keeps bits
2 and up of a sum that is two bits wider, so both shifts give the same bits,
and ``prove.sh`` finds the synthesized unit unchanged. ``prove.sh`` finds a
bench folder named with underscores (``dv/unit/ff_table`` for
``test-ff-table``), as M124 needs.

Tuner window fields and the I/Q switch load
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

M125 to M127 are drawn over the tuner's window latch and the I/Q loop's
switch load, with ``DRAW_SINCE`` at the last commit of release 1.4::

   bash dv/mutants/draw.sh tuner test-tuner 1 0 rtl/ub_tuner.sv
   bash dv/mutants/draw.sh controller test-ctrl 1 0 rtl/ub_ctrl_iq.sv
   bash dv/mutants/draw.sh controller test-ctrl 1 0 rtl/ub_ctrl_iq.sv

M125 turns the enable of the tuner's window latch into an OR with the
forward frame, so the fields follow the bank at every frame. M126 keeps the
Q write of the frame in flight only at a switch, and M127 loads the drive
of the frame in flight at every switch in I/Q mode, also from another mode.
All three are killed.

Move-start preparation
~~~~~~~~~~~~~~~~~~~~~~

M128 and M129 are chosen by hand, not drawn, on the two lines of the
synthesizer's plan that decide whether a move start is prepared, against
``test-top-rot-prep-small``. M128 drops the negation of the running-move test,
so a start is wanted only while a move runs, and M129 that of the flag of the
boundary after a preparation, so a preparation can begin only there. Both are
killed (``MUTANT_JOBS=2 bash dv/mutants/run.sh M128 M129``).

Running
-------

``make test`` runs every unit and top-level target and summarizes them: 298
targets. The vector-sum tests take 2 to 20 s each. The dropout tests take 5
to 14 s each in the simulator, the capture tests 2 to 14 s, the tuner tests 1
to 5 s, the SEL tests 1 to 8 s, the feedforward tests 1 to 11 s on the small
build and up to 64 s on the large one (``ff-host-table``), and
``test-ff-table`` about 12 s. A single test runs as, for example,
``make test-top-hold-iq-small``, with the seed in ``TOP_SEED`` (default 1).

The table gives the times of ``bash .ci/run`` of release 1.4.3 from a fresh
clone with an empty HOME, on all eight cores of an otherwise idle machine and
then pinned to two with ``taskset -c 0,1`` while other jobs ran on the other
six cores. Step times are read from the times their logs were last written,
and the totals are those that ``.ci/run`` prints for the test command.
Building the virtual environment and installing NumPy and SciPy into it comes
first and takes about 10 s.

.. list-table::
   :header-rows: 1

   * - step
     - eight cores
     - two cores
   * - ``lint`` and ``elab``
     - 27 s
     - 26 s
   * - ``test``
     - 4 min 24 s
     - 12 min 58 s
   * - ``formal``
     - 1 min 17 s
     - 3 min 10 s
   * - ``mutants``
     - 7 min 31 s
     - 21 min 7 s
   * - ``coverage``
     - 2 min 31 s
     - 6 min 40 s
   * - all of ``.ci/run``
     - 970 s
     - 2,661 s

The mutants step is the longest because of the proof of M67, whose
partitions take about 4.5 minutes on eight cores and 12 minutes on two in
these runs.

The totals of earlier releases are below, each from a fresh clone with an
empty HOME and pinned with ``taskset`` where it used fewer than eight cores.
The two runs of release 1.4 shared one eight-core machine. The speed of these
machines against the one above is not known, so the totals do not compare
releases.

.. list-table::
   :header-rows: 1

   * - release
     - machine
     - cores
     - all of ``.ci/run``
   * - 1.3
     - otherwise idle
     - 8
     - 1,386 s
   * - 1.3
     - otherwise idle
     - 2
     - 4,202 s, of which the mutants step took 40 min 15 s
   * - 1.4
     - shared with the other run
     - 6
     - 2,335 s
   * - 1.4
     - shared with the other run
     - 2
     - 6,195 s
   * - 1.4.1
     - otherwise idle
     - 8
     - 700 s
   * - 1.4.1
     - otherwise idle
     - 2
     - 2,170 s
   * - 1.4.2
     - otherwise idle
     - 8
     - 886 s
   * - 1.4.2
     - otherwise idle
     - 2
     - 2,663 s

``make coverage`` measures line and branch coverage of ``rtl/`` in Verilator
and counts the cover points named in the cover-points columns of the
top-level and unit tables. The small-build bench is built once, with line
coverage and its cover points, and every small-build top-level test runs on
that build through its own make target, so a new test is included with its
arguments and order. The unit benches listed in
``dv/coverage/run_units.py`` are built and run beside it. The large build,
``test-ram-macro``, ``test-header`` and ``test-model`` do not run under
coverage. The tuner bench holds its mid-pulse reset across a clock edge,
because Verilator evaluates ``disable iff`` only at clock edges and fails
``a_count_held`` on a reset that begins and ends between two edges.
Testbench code is left out of the build's coverage.

The report in ``coverage/report.txt`` under the build folder gives the
figures per file, every exclusion of ``dv/coverage/exclusions.txt`` with its
reason, and the count of every cover point named in the tables. The target
fails on a failed build, run or model check, an unreadable coverage file,
lines or branches under 90%, and a cover point of the tables that no run
reached or that the build lacks. CI runs it after the mutants.

Some names are used by two modules, because the pulse sequencer and the
feedforward table have the same refusal and acceptance points. Such a point
is named with its module in front (``ub_pulse_seq.c_refused_running``), and
a bare name that two modules use fails the report, because its count could
come from either of them.

The figures below are from the coverage step of the ``.ci/run`` of release
1.4.2 on eight cores above, with the 16 unit benches and the 127 small-build
top-level tests. The two-core run has the same figures.

.. list-table::
   :header-rows: 1

   * - figure
     - measured
   * - lines of ``rtl/``
     - 99.9% (1,956 of 1,957)
   * - branches of ``rtl/``
     - 99.6% (1,466 of 1,472)
   * - cover points of the tables reached
     - 149 of 149
   * - time within ``.ci/run`` on 8 / 2 cores
     - 1 min 49 s / 5 min 32 s

``c_pulsed_change_in_follower`` and ``c_leave_group_pulsed`` are continuous
conditions in ``ub_channel.sv``, which line coverage does not mark, so only
the cover points show that ``pulse-vs`` reaches them.

The cover points count each test and unit bench that reaches them.
``c_window_longest`` is reached by ``test-freq-track`` and ``sel-avg``, the
three SEL refusal points by ``test-regfile`` and ``sel-ratio-refuse``, and
``c_trigger_both_sources`` once, by ``ff-both-triggers``. Of the pulsed
points, ``c_one_frame_run``, ``c_end_after_all_segments``,
``c_replaced_at_count_end``, ``c_pulse_rearm_in_trip_clock``,
``c_change_ends_run``, ``c_leave_beats_set``, ``c_rearm_meets_leaving``,
``c_sequencer_accepts_alone``, ``c_pulse_end_in_play`` and
``c_pulse_end_in_tail`` are reached by their unit benches only, and
``c_refused_no_table`` by ``test-pulse-seq``, once by ``apb`` and once by
``pulse-vs``.
The count of ``c_dac_rail`` follows the random register draws of
``apb-random``, which change with every new register. Its counts by release
are 3,946 (1.0), 167 (1.1), 1,794 (1.2), 2,233 (1.3) and 3,190 (1.4.1).

.. list-table::
   :header-rows: 1

   * - cover point
     - count
   * - ``c_apb_error``
     - 1,081
   * - ``c_apb_first_access``
     - 147
   * - ``c_reset_in_access``
     - 5
   * - ``c_irq_rise``
     - 235
   * - ``c_trip_rise``
     - 160
   * - ``c_trip_irq``
     - 21
   * - ``c_trip_on_copy``
     - 23
   * - ``c_dac_rail``
     - 3,190
   * - ``c_not_live_frame``
     - 7,282
   * - ``c_sel_step_up``
     - 968
   * - ``c_sel_step_down``
     - 446
   * - ``c_sel_entry_from_iq``
     - 70
   * - ``c_sel_entry_from_ap``
     - 15
   * - ``c_sel_refuse_from_active``
     - 2,350
   * - ``c_sel_refuse_into_sel``
     - 407
   * - ``c_sel_refuse_within_sel``
     - 2,310
   * - ``c_clear_by_mode``
     - 165
   * - ``c_in_window_event``
     - 1,180
   * - ``c_clear_by_dead_frame``
     - 2,485
   * - ``c_window_longest``
     - 3
   * - ``c_clear_by_trip``
     - 446
   * - ``c_table_in_sum``
     - 47,133
   * - ``c_trigger_input``
     - 483
   * - ``c_trigger_software``
     - 79
   * - ``ub_ff_table.c_accept_phase_0``
     - 286
   * - ``ub_ff_table.c_accept_phase_3``
     - 148
   * - ``c_learned``
     - 766
   * - ``c_swap``
     - 706
   * - ``c_smooth_update``
     - 20,780
   * - ``c_ff_clamped``
     - 9,799
   * - ``c_hold_high``
     - 1,523
   * - ``c_accept_after_tail``
     - 144
   * - ``ub_ff_table.c_refused_running``
     - 1,036
   * - ``ub_ff_table.c_refused_busy``
     - 25
   * - ``ub_ff_table.c_read_while_busy``
     - 44
   * - ``c_cause_disabled``
     - 26
   * - ``c_cause_ratio``
     - 60
   * - ``c_latch_hit``
     - 13,609
   * - ``c_leak_exact_half``
     - 5,903
   * - ``c_cause_err_limit``
     - 284
   * - ``c_clear_mid_pulse``
     - 11
   * - ``c_trigger_both_sources``
     - 1
   * - ``c_write_refused``
     - 148
   * - ``c_refused_host_write``
     - 64
   * - ``c_cause_trip``
     - 34
   * - ``ub_ff_table.c_refused_trip``
     - 5
   * - ``c_pending_dropped_at_accept``
     - 3
   * - ``c_pending_dropped``
     - 38
   * - ``c_refused_mode``
     - 52
   * - ``c_cause_mode``
     - 36
   * - ``c_cause_hold``
     - 1,273
   * - ``c_leader_two_followers``
     - 73,505
   * - ``c_role_leader_read``
     - 240
   * - ``c_role_follower_read``
     - 303
   * - ``c_follower_entry``
     - 47
   * - ``c_sum_saturated``
     - 881
   * - ``c_vs_overflow_set``
     - 150
   * - ``c_mode_change_at_iq_input``
     - 185
   * - ``c_follower_steps_in_sel``
     - 32
   * - ``c_follower_group_event``
     - 15
   * - ``c_leader_group_level``
     - 6,613
   * - ``c_group_trip``
     - 68
   * - ``c_group_trip_set``
     - 166
   * - ``c_follower_interlock``
     - 13
   * - ``c_group_cause_added``
     - 68
   * - ``c_group_rearm_refused``
     - 39
   * - ``c_rearm_group_set``
     - 148
   * - ``c_invalid_channel``
     - 7,974
   * - ``c_role_change``
     - 3
   * - ``c_leader_refused``
     - 170
   * - ``c_leader_error``
     - 170
   * - ``c_role_invalid_read``
     - 99
   * - ``c_follower_exit``
     - 16
   * - ``c_follower_exit_same_mode``
     - 15
   * - ``c_follower_drive_filled``
     - 58,428
   * - ``ub_pulse_seq.c_accept_phase_0``
     - 543
   * - ``ub_pulse_seq.c_accept_phase_3``
     - 220
   * - ``c_end_at_last_flag``
     - 1,034
   * - ``c_pulse_release_ap``
     - 88
   * - ``c_one_frame_segment``
     - 1,126
   * - ``c_end_at_zero_duration``
     - 24
   * - ``c_phase_half_turn``
     - 22
   * - ``c_segment_zero_steps``
     - 46,616
   * - ``c_pulse_release_iq``
     - 702
   * - ``c_pulse_hold_drive_filled``
     - 101,892
   * - ``ub_pulse_seq.c_refused_running``
     - 941
   * - ``c_source_to_segment``
     - 776
   * - ``c_pulse_hold_entry``
     - 808
   * - ``c_pulse_release``
     - 790
   * - ``c_segment_step``
     - 83,959
   * - ``c_swap_at_trigger``
     - 213
   * - ``c_write_refused_active``
     - 146
   * - ``c_write_refused_pending``
     - 34
   * - ``ub_pulse_seq.c_write_refused_busy``
     - 18
   * - ``c_landing``
     - 1,599
   * - ``c_pulse_swap``
     - 200
   * - ``c_pulse_write``
     - 1,615
   * - ``c_pulse_write_refused``
     - 632
   * - ``c_pulsed_entry``
     - 79
   * - ``c_pulsed_exit_held``
     - 14
   * - ``c_pulsed_exit_running``
     - 11
   * - ``c_pulse_stop_by_mode``
     - 4
   * - ``c_stop_by_mode_change``
     - 240
   * - ``c_source_to_bank``
     - 11
   * - ``c_pulse_bank_copy``
     - 671
   * - ``c_sel_refused``
     - 138
   * - ``c_pulse_refused``
     - 97
   * - ``c_pulse_ctrl_error``
     - 96
   * - ``ub_pulse_seq.c_read_while_busy``
     - 22
   * - ``c_pulse_read``
     - 2,596
   * - ``c_wait_settled_sets``
     - 108
   * - ``c_pulsed_collapse_trip``
     - 94
   * - ``c_run_done_unflagged``
     - 29
   * - ``c_unflagged_decay``
     - 45,393
   * - ``ub_pulse_seq.c_refused_trip``
     - 12
   * - ``ub_pulse_seq.c_refused_busy``
     - 5
   * - ``c_refused_at_end``
     - 18
   * - ``c_swap_command_at_trigger``
     - 6
   * - ``c_stop_in_delay``
     - 147
   * - ``c_stop_at_segment_end``
     - 75
   * - ``c_end_at_zero_first_segment``
     - 4
   * - ``c_wait_unsettled_above``
     - 1,029
   * - ``c_pulse_event_set``
     - 695
   * - ``c_pulsed_accept``
     - 153
   * - ``c_refused_with_sequencer``
     - 43
   * - ``c_pulse_end_with_pending``
     - 80
   * - ``c_unflagged_frame``
     - 12,161
   * - ``c_unflagged_low_amp``
     - 3,854
   * - ``c_pulsed_step``
     - 229
   * - ``c_step_between_pulses``
     - 66
   * - ``c_pulse_freeze``
     - 21
   * - ``c_pulse_count_replaced``
     - 19
   * - ``c_pulse_freeze_replaced``
     - 8
   * - ``c_follower_takes_leader_pulse``
     - 8,668
   * - ``c_pulsed_change_in_follower``
     - 4
   * - ``c_leave_group_pulsed``
     - 1
   * - ``c_change_ends_run``
     - 7
   * - ``c_leave_beats_set``
     - 25
   * - ``c_rearm_meets_leaving``
     - 3
   * - ``c_wait_ended_by_rearm``
     - 180
   * - ``c_replaced_at_count_end``
     - 7
   * - ``c_pulse_rearm_in_trip_clock``
     - 6
   * - ``c_sequencer_accepts_alone``
     - 13
   * - ``c_pulse_end_in_play``
     - 15
   * - ``c_pulse_end_in_tail``
     - 16
   * - ``c_one_frame_run``
     - 294
   * - ``c_end_after_all_segments``
     - 3
   * - ``c_refused_no_table``
     - 37
   * - ``c_write_refused_zero``
     - 21

The branches not reached are the else branches at ``ub_fault_mgr.sv`` 134
and 158, ``ub_ref_monitor.sv`` 80 and ``ub_ref_pll.sv`` 187, the if branch at
``ub_ref_pll.sv`` 376, and the default arm of the RAM slot case in
``ub_ff_table.sv`` (line 507), which no frame phase selects. That arm is the
one line not reached.

The coverage build keeps the bench's tasks as functions
(``-fno-inline-funcs``), because inlining them at every call makes one C++
function that takes most of the build time. In one measurement that
function was 39 MB, and the option cut Verilator's time from 322 s to 6 s and
the C++ from 63 MB to 16 MB. The C++ is compiled at ``-O1``, because a dropout
test runs for 82 s at ``-O0`` and 12 s at ``-O1``, and the unit builds share
the bench's Verilator run-time library. The bench also builds in Verilator
with ``make top-verilator-small`` or ``make top-verilator-large``. The binary
takes ``+test=<name>`` and stops with a non-zero exit at the first error.
