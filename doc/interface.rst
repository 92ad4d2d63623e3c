Umbriel-LLRF interface specification
====================================

Umbriel-LLRF is one synchronous block on ``clk_i`` (80 MHz). Each converter
port carries two samples per clock, so the sample rate is 160 MS/s. Every input
is mixed to baseband, decimated by 8 and compensated. The reference input locks
a PLL, a rational synthesizer derives each channel's carrier exactly from the
PLL phase, and each channel closes a feedback loop from its cavity pickup to its
drive output. This document states what is seen at the ports and registers. It
is the reference for the testbench and the reference model, and where the RTL
and this document disagree, this document decides.

Builds and ports
----------------

We ship two builds of the parameterized top level ``ub_llrf``. Any other value
of ``NUM_CHANNELS`` stops elaboration.

.. list-table::
   :header-rows: 1

   * - build
     - top module
     - ``NUM_CHANNELS``
     - inputs
     - file list
   * - small
     - ``ub_llrf_small``
     - 3
     - 7
     - ``rtl/ub_llrf_small.f``
   * - large
     - ``ub_llrf_large``
     - 6
     - 13
     - ``rtl/ub_llrf_large.f``

Input 0 is the reference. Input 1 + 2k is the cavity pickup of channel k and
input 2 + 2k is its forward sample.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - description
   * - ``clk_i``
     - in
     - 1
     - 80 MHz clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous assert, synchronous release, active low
   * - ``adc_data_i``
     - in
     - ``sample_pair_t [NUM_INPUTS]``
     - signed 16-bit words, ``s0`` is the older sample
   * - ``dac_data_o``
     - out
     - ``sample_pair_t [NUM_CHANNELS]``
     - signed 16-bit words, registered, ``s0`` is the older sample
   * - ``interlock_ni``
     - in
     - ``NUM_CHANNELS``
     - asynchronous, low trips the channel
   * - ``trip_o``
     - out
     - ``NUM_CHANNELS``
     - high while the channel is tripped
   * - ``tuner_step_o``
     - out
     - ``NUM_CHANNELS``
     - step pulse to the motor driver
   * - ``tuner_dir_o``
     - out
     - ``NUM_CHANNELS``
     - direction, high moves towards the upper limit
   * - ``tuner_limit_ni``
     - in
     - ``[NUM_CHANNELS][2]``
     - asynchronous end-of-travel switches, low at the limit, index 0 is the
       lower and index 1 the upper limit
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``paddr_i``
     - in
     - 18
     - byte address, bits 1:0 are ignored
   * - ``pwdata_i``, ``prdata_o``
     - in, out
     - 32
     - APB4 data
   * - ``pstrb_i``
     - in
     - 4
     - write strobes
   * - ``pprot_i``
     - in
     - 3
     - accepted and ignored
   * - ``pready_o``, ``pslverr_o``
     - out
     - 1
     - APB4 response
   * - ``irq_o``
     - out
     - 1
     - level, high while any enabled status bit is set
   * - ``ff_trigger_i``
     - in
     - 1
     - asynchronous, a rising edge triggers a feedforward pulse and, in pulsed
       operation, an RF pulse

``sample_pair_t`` is the packed pair ``{s1, s0}`` of ``ub_pkg``, so ``s0``
occupies bits 15:0 of each 32-bit element.

Clock, reset and timing
-----------------------

There is one clock domain and one reset. While ``rst_ni`` is low every register
is at its reset value, ``dac_data_o`` is zero, ``trip_o`` is low, the tuner
outputs are low, ``irq_o`` is low and ``pready_o`` is low, so no APB transfer
completes. A transfer in progress when reset asserts is abandoned and has no
effect. The integrator releases ``rst_ni`` synchronously to ``clk_i``.

We number clocks from the release. Clock 0 is the first clock period with
``rst_ni`` high, and edge c is the rising edge that ends clock c. The
timestamp counter reads c during clock c. The frame phase is ``c mod 4`` and
the slot phase is ``c mod 16``, so a testbench finds both phases by counting
clocks from the release, or by reading ``TIMESTAMP_LO``, which returns the
count of the clock in which the access phase completes.

The ADC word registered at edge c holds samples ``n = 2c`` (``s0``) and
``n = 2c + 1`` (``s1``). Decimation frame m holds samples ``8m`` to ``8m + 7``,
which are registered at edges ``4m`` to ``4m + 3``. Update slot j covers clocks
``16j`` to ``16j + 15`` and samples ``32j`` to ``32j + 31``. The slot boundary
of slot j is edge ``16j - 1``, the edge that ends the last clock of slot j - 1.
Bank copies and every synthesizer state change happen at slot boundaries. The
edge that copies a bank is its copy edge, and the clock that this edge ends is
its copy clock. The bank is active from the next clock, its landing clock. For
a bank that lands at the boundary of slot j the copy clock is clock
``16j - 1`` and the landing clock is clock ``16j``.

The controller, the feedforward table and the pulse sequencer run on the
loop frame, one clock behind: their frame phase in clock c is
``(c - 1) mod 4``, so loop frame m is the frame whose vector-sum output comes
in clock ``4m + 20`` (see Vector-sum control).

A reset may be as short as one clock and may come at any time. An APB access
in the first clock after reset is released completes normally.
The setup phase may be in clock 0 and the access completes in clock 1.

Signal conventions
------------------

Phases
~~~~~~

Phase accumulators are 48-bit and a full turn is 2^48. Detector phases are
18-bit and a full turn is 2^18. ``ub_sincos`` takes the top 20 bits of a phase
and returns 18-bit signed cosine and sine of amplitude 2^17 - 1. Each output is
within 2 LSB of ``round((2^17 - 1) * cos(2 pi x / 2^20))`` for every 20-bit
phase x, and likewise for the sine. The table holds a quarter wave and the
output is interpolated to first order.

Receive and transmit mixing
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A receive input at sample n is multiplied by ``exp(-j theta(n))``, where theta
is the channel phase (for inputs 1 + 2k and 2 + 2k) or the PLL phase ``P`` (for
input 0) at the same sample n. So an input ``A cos(theta(n) + phi)`` gives a
baseband value of phase ``phi``.

The DAC word loaded at edge c carries, for sample ``n = 2c + s``,

``dac(n) = sat16(round((I cos(theta(n - 18)) - Q sin(theta(n - 18))) / 2^19))``

where I and Q are the drive components, cos and sin are the ``ub_sincos``
outputs and the lag of 18 samples is ``2 * TX_PHASE_LAG`` of ``ub_pkg``. The
lag exists because the cavity mixer, the forward mixer and the upconverter of a
channel use the same sine and cosine values. A drive of magnitude 2^17 - 1
gives a DAC amplitude of about 2^15 - 1.

Front end
~~~~~~~~~

Each input is trimmed per sample as
``y = sat16(round((x - offset) * gain / 2^15))``, where ``offset`` is signed
and ``gain`` unsigned (0x8000 is unity) from the input's ``FE_TRIM`` register.
A sample is flagged as overrange when the ADC word is -32768 or 32767, or when
the trimmed result saturated. Rounding is half up (towards plus infinity). A flagged sample of input i sets
bit i of ``OVR_STATUS``.

DDC
~~~

For input x the DDC forms ``v(n) = y(n) exp(-j theta(n))``, then the
third-order CIC response ``h`` of length 22 (the coefficients of
``(1 + z^-1 + ... + z^-7)^3``, divided by 512) gives one value per frame

``c(m) = sum_{k=0}^{21} h(k) v(8m + 7 - k)``

and the compensator gives the DDC output

``z(m) = sat18(8 * (t0 c(m) + t1 c(m - 1) + t2 c(m - 2)))``

where ``t0``, ``t1`` and ``t2`` are the input's complex taps (18-bit signed
components, 2^16 is unity). With taps of 1, 0 and 0, an input of amplitude A at
the channel's carrier gives ``|z| = 4 A`` (apart from the CIC droop and the
folded image), so a full-scale input gives about 2^17. The host computes the
taps to correct the CIC droop at the carrier and to place a zero at the folded
mixing image (the input's carrier at minus twice its frequency, folded into
the 20 MS/s band). Outputs are rounded, not truncated. All three taps of
``z(m)`` come from the bank active in clock ``4m + 9``, so a bank that lands at
the slot boundary of slot j is first used, whole, by ``z(4j - 2)``, the third
DDC output after that boundary.

Detector
~~~~~~~~

The vectoring CORDIC (14 iterations) turns a DDC output z into an amplitude
and a phase:

- ``amp = G |z|`` with ``G = K / 2 = 0.823380...``, where ``K`` is the product
  of ``sqrt(1 + 2^-2i)`` for i = 0 to 13, as 18-bit unsigned;
- ``phase = atan2(Im z, Re z) * 2^18 / (2 pi)`` modulo 2^18, which is free for
  z = 0.

Amplitudes everywhere else in the block (setpoints, thresholds, limits in
amplitude/phase mode) are in these detector units. The DDC and detector
together must match the floating-point model within 0.02% of full scale
(2^17) in amplitude and 0.02 degree in phase for inputs above -20 dBFS.

Polar to I/Q
~~~~~~~~~~~~

``ub_polar_to_iq`` inverts the detector scaling. An amplitude a and phase p
give ``I = round(a cos(p) / G)`` and ``Q = round(a sin(p) / G)``, with cos and
sin from ``ub_sincos``, saturated to 18 bits.

Channel controller
------------------

Setpoints
~~~~~~~~~

The host gives the setpoint as an amplitude and a phase in both modes. The loop
uses a ramped setpoint that moves once per frame towards the committed target
by at most ``RAMP_AMP_STEP`` in amplitude and ``RAMP_PHASE_STEP`` in phase. A
step of zero makes the ramped value follow the target at once. The phase moves
the shorter way round. A difference of exactly half a turn moves in the
negative direction. After reset and after a re-arm the ramped amplitude and
phase start from zero. The ramp steps at the edges that end clocks ``4k + 3``
(loop frame phase 2). A bank whose landing clock is ``16j`` gives the first
step towards its target at the edge ending clock ``16j + 3``, and the step at
its copy edge still moves towards the target of the bank before. In pulsed
operation the target and the steps come from the segment that plays (see Pulsed
operation).

I/Q mode
~~~~~~~~

I/Q mode is the default (``CH_CTRL.mode`` = 0). With ``y(m)`` the channel's
vector-sum output of frame m (its group's cavity DDC outputs, summed and
shifted, which for a standalone channel with ``VS_SHIFT`` 0 is its own cavity
DDC output; see Vector-sum control) and ``s(m)`` the ramped setpoint in I/Q form
(``ub_polar_to_iq``), the error is ``e(m) = s(m) - y(m)`` and the drive is

``u(m) = clamp(Kp e(m) + I(m), OUT_LIMIT)``

``I(m + 1) = clamp(I(m) + Ki e(m), INT_LIMIT)``

with ``Kp = (KP_RE + j KP_IM) / 2^10`` and ``Ki = (KI_RE + j KI_IM) / 2^16``.
Clamps act on each component separately, symmetric about zero. Anti-windup: a
component of I does not move further in the direction in which the same
component of u is clamped. Because the integrator of frame m is formed from
the error of frame m - 1, it never waits for the measurement of frame m.

Amplitude/phase mode
~~~~~~~~~~~~~~~~~~~~

With the detector output ``(A(m), phi(m))`` of ``y(m)`` and the ramped setpoint
``(a(m), p(m))``:

- ``ea(m) = a(m) - A(m)`` and ``ep(m) = wrap(p(m) - phi(m))`` in
  ``[-2^17, 2^17)``;
- drive amplitude ``ua(m) = clamp(AP_KP_AMP ea(m) / 2^10 + Ia(m), 0, OUT_LIMIT)``;
- drive phase ``up(m) = (AP_KP_PHASE ep(m) / 2^10 + Ip(m)) mod 2^18``;
- ``Ia(m + 1) = clamp(Ia(m) + AP_KI_AMP ea(m) / 2^16, 0, INT_LIMIT)`` with the
  same anti-windup as in I/Q mode;
- ``Ip(m + 1) = (Ip(m) + AP_KI_PHASE ep(m) / 2^16) mod 2^18``.

The phase integrator and phase output wrap modulo a full turn and are never
clamped, so repeated phase moves in one direction never stall the loop.
``INT_LIMIT`` and ``OUT_LIMIT`` are in detector amplitude units in this mode.
The drive is ``ub_polar_to_iq(ua, up)``.

Frame m takes every bank field it uses from the bank active in clock
``4m + 31``, four clocks before its detector output. These are the four gains
and both limits, in the output clamp, the integrator clamp and the anti-windup
alike. A bank that lands later reaches only the frames whose clock ``4m + 31``
is its landing clock or later, so no frame mixes two banks. The first frame of
a new mode has this clock at or before the copy clock of its commit and
therefore runs on the gains and limits of the bank before the commit. The
ramped setpoint is not a bank field, and a frame takes it as given under Trip
input.

Mode switch
~~~~~~~~~~~

A commit that changes ``CH_CTRL.mode`` is bumpless in every direction. In the
landing clock of the commit the new mode's integrators are loaded: the I/Q
integrator takes the last drive I/Q, and the amplitude/phase integrators take
the amplitude and phase of the drive detector output held in that clock. The
drive detector lags the drive, so that output belongs to an earlier drive than
the last one. Every drive carries the tag of the mode that produced it, and drives of
the old mode still in the pipeline are dropped. With the loop settled, the
first drive of the new mode differs from the last drive of the old mode by no
more than the new mode's proportional term plus 0.1% of full scale.

Self-excited mode
~~~~~~~~~~~~~~~~~

Self-excited mode (SEL, ``CH_CTRL.mode`` = 2) starts a cavity whose resonance
is far from the channel frequency and keeps it oscillating at its own
resonance while the tuner pulls it in. The channel's NCO stays at its exact
p/q frequency, so the cavity appears at baseband as a phasor turning at the
offset between the resonance and the channel frequency, and the loop follows
it. SEL follows a resonance within +/-1 MHz of the channel frequency, that is
up to 0.05 turn per frame.

With the cavity detector output ``(A(m), phi(m))`` of frame m, the drive
amplitude ``ua(m)`` and the amplitude integrator are formed exactly as in
amplitude/phase mode, with the same gains, limits and anti-windup. Here the
amplitude loop and the setpoint load below use the detector output of the
channel's vector-sum output ``y(m)``, and the drive phase, the live test and
the frequency tracker the channel's own cavity, held one clock so that both are
read in clock ``4m + 35``. For a standalone channel with ``VS_SHIFT`` 0 the two
are equal. No integrator acts on the phase. A frame is live when
``A(m) > SEL_MIN_AMP``, so an amplitude equal to ``SEL_MIN_AMP`` is not live,
and the drive phase is

- ``up(m) = (phi(m) + o(m) + d(m)) mod 2^18`` for a live frame;
- ``up(m) = h(m)`` otherwise, the held phase.

The delay term ``d(m) = floor(SEL_FREQ * SEL_DELAY / 2^22) mod 2^18`` turns the
latest frequency estimate (2^-32 turn per frame) and the loop delay (2^-8
frame) into the phase the cavity advances while a drive travels round the loop.
It uses ``SEL_FREQ`` as it is in clock ``4m + 31``, three clocks before the
frame's cavity detector output. While ``CH_STATE.sel_valid`` is clear in that
clock the delay term is zero, so an estimate left over from before a clear
(from a locked mode, from noise on an empty cavity or from a ring-down) never
turns the drive. The first SEL windows therefore run without it. The drive is
``ub_polar_to_iq(ua(m), up(m))`` and carries the SEL tag.

The loop-phase offset ``o(m)`` and the held phase ``h(m)`` start from one of
three values, decided at the frame in this order:

1. After reset and after every trip, until the first frame that forms a drive
   in any mode, the channel is fresh: ``o`` and ``h`` take ``SEL_PHASE``.
2. The first frame of SEL after a mode change (the entry frame), when it is
   live, takes ``o(m) = p_drive - phi(m)`` and ``h(m) = p_drive``. An entry
   frame that is not live has no cavity phase to continue from and takes
   ``SEL_PHASE`` for both, as a fresh frame does. ``p_drive`` is the
   phase of the latest drive detector output, the same value that loads the
   amplitude/phase integrator at a mode change. The first SEL drive thus
   continues the last drive of the old mode, apart from the delay term. The
   entry frame's clock ``4m + 31`` comes before the copy edge, so that term
   still rests on the old mode's estimate, which is near zero in a locked mode
   because the cavity phasor does not turn. The mode change then clears the
   valid bit, and the frames after the entry run without the delay term until
   SEL's own first window completes.
3. Every other frame starts from ``o(m - 1)`` and takes ``h(m) = up(m - 1)``.

In every SEL frame except the entry frame and the fresh ones, the offset then
moves towards ``SEL_PHASE`` by at most ``RAMP_PHASE_STEP``, the shorter way
round, with half a turn moving negative, as the setpoint ramp does. A
``RAMP_PHASE_STEP`` of 0 makes it take ``SEL_PHASE`` at once. So a start from
zero field drives at the channel frequency with phase ``SEL_PHASE`` until the
off-resonance response rises above ``SEL_MIN_AMP``, and the oscillation then
moves to the resonance.

While SEL is active the ramped phase setpoint is loaded in every live frame
with ``phi(m)`` and takes no step, and it holds in the other frames. The ramped
amplitude moves as in the other modes. After a handover to a locked mode the
phase setpoint therefore ramps at ``RAMP_PHASE_STEP`` from where the cavity was
to ``SP_PHASE``.

A commit into SEL, out of it, or between the locked modes follows the mode
switch rules above, with the integrator load given in the rules below.

The following rules fix what the equations above leave open.

- Frame m takes every bank field from the bank active in clock ``4m + 31``.
  These are ``SEL_PHASE`` and ``RAMP_PHASE_STEP`` for the offset, the
  ``SEL_PHASE`` that a fresh frame takes, ``SEL_DELAY``, the ``SEL_MIN_AMP`` of
  the drive's live test (the frequency tracker's own is given under Frequency
  tracker) and the gains and limits of the amplitude loop, as in
  amplitude/phase mode. For the entry frame, that is the bank before the
  commit. An entry frame that is not live by that bank's ``SEL_MIN_AMP`` takes
  that bank's ``SEL_PHASE``, and the drive holds that phase until the field
  rises above ``SEL_MIN_AMP``. A new ``SEL_MIN_AMP`` for the entry must
  therefore be committed before the commit that enters SEL.
- ``p_drive`` is the drive detector output held in the first clock of the new
  mode, so it is exactly the value that the amplitude/phase integrators take at
  the switch. A drive detector output between the switch and the entry frame
  does not replace it.
- A frame forms a drive, and so ends the fresh state, when it enters the loop
  of the selected mode with the trip input low. That is a cavity DDC output in
  I/Q mode and a cavity detector output in amplitude/phase mode and SEL. A
  fresh first frame of SEL uses up the entry, so no entry frame follows it.
- Every commit that changes the mode loads both amplitude/phase integrators
  as given under Mode switch, and frames of the old mode still in the
  amplitude/phase loop stop in the landing clock. None of them writes an integrator after the
  load or presents a drive.
- The ramped phase setpoint is loaded at the edge that ends clock ``4m + 35``,
  where a step would apply, so it reads ``phi(m)`` from the next clock on.

The SEL drive of frame m is presented in clock ``4m + 50``, the clock of an
amplitude/phase drive, so both modes have the same latency and capture source
timing. A trip restarts SEL fresh, and the offset, the held phase and every
SEL drive in flight are dropped with the other loop state.

The self-excited loop is held to these targets. The test cavity for them has
a half-bandwidth of 10 kHz, so 40 half-bandwidths are 400 kHz.

.. list-table::
   :header-rows: 1

   * - case
     - target
   * - start from zero field, cavity 40 half-bandwidths above and below the
       channel frequency
     - cavity amplitude at 90% of ``SP_AMP`` no later than the floating-point
       model of the same loop plus 10%. I/Q mode with the same drive limit and
       detuning stays below 10% of ``SP_AMP``
   * - closed-loop amplitude error in SEL
     - within 10% of the model of the same loop
   * - ``SEL_FREQ`` with a 1,024-frame window, resonance anywhere within
       +/-1 MHz
     - within 1% of the model's oscillation offset or 10 Hz, whichever is
       larger
   * - pull-in by the tuner from 40 half-bandwidths
     - ``CH_STATE.sel_in_window`` rises and raises the interrupt, and no step
       goes in the wrong direction after the first valid estimate
   * - handover to I/Q or amplitude/phase mode once ``sel_in_window`` is set
     - no trip, drive step within the mode switch bound, phase setpoint moving
       by at most ``RAMP_PHASE_STEP`` per frame, then the DAC phase relation to
       the reference within 1 degree and the closed-loop error within 10% of
       the model
   * - entry into SEL from either locked mode, cavity 30 degrees off resonance
     - drive step within the mode switch bound

Trip input
~~~~~~~~~~

While the channel is tripped, its integrators and ramped setpoints are held at
zero on every clock. This overrides a bumpless load in the same clock. After
re-arm every mode starts from zero and the setpoints ramp up from zero.

A trip also drops every drive in flight, in the output registers of both loops,
in the amplitude/phase conversion and in the upconverter's products. The DAC
words are zero from the trip until the first drive formed after the re-arm
reaches them. That drive is formed from the first frame whose vector-sum output
(I/Q mode) or its detector output (amplitude/phase mode and SEL) comes after
the clock that ends with the edge clearing the trip. A trip that lasts a single
clock obeys the same rule.

That first drive is formed from the setpoints that the frame sees, and they may
still be zero. With R the clock that ends with the edge clearing the trip, the
ramped setpoint takes its first step at the edge that ends clock ``c + 2``,
where c is the first clock after R with loop frame phase 0 (frame phase 1). In
amplitude/phase mode and SEL a frame uses the ramped setpoint of the clock in
which the controller reads its detector output, so a step at the edge ending
clock ``4k + 3`` is first used by the frame whose sum detector output comes in
clock ``4k + 7``. In I/Q mode the setpoint passes the polar-to-I/Q conversion
first, and the same step is first used by the frame whose vector-sum output
comes in clock ``4k + 12``. With no field in
the cavity, the drives before those frames are zero.

Upconverter
~~~~~~~~~~~

The upconverter applies a drive on the clock it arrives and holds it until the
next one, so no wait for a frame boundary is added. Its trip gate forces zero
into the DAC output register.

Latency
-------

Latency is counted from the edge that registers the last ADC sample of a frame
(edge ``4m + 3`` for frame m) to the edge that loads the first DAC word whose
value depends on that frame. It is fixed, the same for every channel and the
same in both builds. Every channel's measurement passes the vector-sum stage,
grouped or not, so the latency is the same in every group configuration, from
a follower's cavity input as from the leader's own.

.. list-table::
   :header-rows: 1

   * - path
     - limit
   * - cavity input to DAC, I/Q mode
     - 32 clocks
   * - cavity input to DAC, amplitude/phase mode
     - 64 clocks
   * - cavity phase to DAC, SEL
     - 64 clocks
   * - trip source to DAC zero
     - 4 clocks, counting the start edge as the first
   * - feedforward trigger to DAC
     - 32 clocks, fixed per frame phase as given under Adaptive feedforward
   * - pulse trigger to segment 0 and to DAC
     - fixed per frame phase as given under Pulsed operation

A feedforward table playing in I/Q mode leaves the I/Q latency unchanged, and
so does pulsed operation every latency.

In SEL the latency runs from the last ADC sample of a frame to the first DAC
word whose phase depends on that frame's cavity phase, measured with an
open-loop phase step on the cavity input. From a follower's cavity input, whose
phase the leader's SEL drive does not follow, it runs to the first DAC word
whose amplitude depends on that frame, through the amplitude of the sum.

For an interlock input the start edge is the first edge at which the low input
meets setup at the first synchronizer flop. For the collapse and forward
sources it is the edge that registers the detector output that completes the
trip condition. The DAC register holds zero from the fourth edge counted this
way, that is from start edge + 3, for as long as given under Trip input.

Reference PLL
-------------

Detector and loop filter
~~~~~~~~~~~~~~~~~~~~~~~~

The reference is mixed with ``P`` and passes the same front end and DDC as
every input, with the ``REF_TAP`` taps. With ``(I, Q)`` its DDC output, the
phase detector output of frame m is

- ``D = Q`` while ``I >= 0``;
- ``D = +(2^17 - 1)`` while ``I < 0`` and ``Q >= 0``;
- ``D = -(2^17 - 1)`` while ``I < 0`` and ``Q < 0``.

So the characteristic has one stable zero crossing in a full turn, at zero
phase, and a reference 180 degrees away starts the loop moving at once. A
positive D (reference ahead of ``P``) raises the frequency. Once per frame the
PI filter forms

``Ipll(m + 1) = clamp(Ipll(m) + PLL_KI D(m), L)``

``corr(m) = clamp(PLL_KP D(m) 2^8 + Ipll(m), L)``

with ``L = PLL_CORR_LIMIT * 2^8``, in frequency-word LSBs, and with the same
anti-windup as the channel controller. ``Ipll`` and ``corr`` are zero from the
clock after the first clock that shows ``CTRL.pll_enable`` low, and stay zero
while it is low, so the synthesizer runs open loop on the nominal word. The
word applied in slot j is ``FREQ + corr``, with ``corr`` as it is in clock
``16 (j - 1)``, the first clock of slot j - 1, and ``FREQ`` from the
synthesizer bank that lands at the boundary of slot j where one does, and from
the active bank otherwise. A control commit that clears ``pll_enable`` with
landing clock ``16j`` therefore leaves the correction of that clock in the
word of slot j + 1, and slot j + 2 applies the nominal word. A read of
``PLL_FREQ_LO`` that completes in a clock of slot j returns the word applied in
slot j.

Lock
~~~~

``PLL_STATE.locked`` is set after 256 consecutive frames with ``I > 0`` and
``|D| <= PLL_LOCK_THRESHOLD`` while the PLL is enabled and the reference
present, and clears in the first frame that breaks the condition. While the
reference is absent (in hold included) and while the PLL is disabled it is
clear. Its falling edge sets ``STATUS.pll_unlock``.

Monitor and track-and-hold
~~~~~~~~~~~~~~~~~~~~~~~~~~

The monitor compares the reference power ``(I^2 + Q^2) / 2^4`` (readable as
``REF_POWER``) with ``MON_LOW`` and ``MON_HIGH``. Loss is declared in the first
frame whose power is below ``MON_LOW`` and not above ``MON_HIGH``. Return needs
``MON_DEBOUNCE`` consecutive frames above ``MON_HIGH``. Hold acts only while the
PLL is enabled.

- The monitor decides on each frame's power in the clock in which
  ``REF_POWER`` first shows it. ``PLL_STATE.ref_present``, ``PLL_STATE.hold``,
  ``DROPOUT_COUNT`` and the ``STATUS.ref_loss`` or ``STATUS.ref_return`` bit
  change at the edge that ends that clock.
- Both comparisons are strict. A power equal to ``MON_LOW`` is no loss, and a
  power equal to ``MON_HIGH`` does not count towards return and restarts the
  count.
- With ``MON_LOW`` set above ``MON_HIGH``, a power between the two is no loss
  and counts towards return. Such thresholds give no hysteresis, but a steady
  reference never cycles between loss and return.
- Frames count towards return only while the reference is absent, and any
  frame not above ``MON_HIGH`` restarts the count. A ``MON_DEBOUNCE`` of 0 acts
  as 1.
- After reset the reference is absent and no loss is counted for it. Its first
  arrival sets ``PLL_STATE.ref_present`` without ``STATUS.ref_return``, which
  only a return after a declared loss sets.
- ``DROPOUT_COUNT`` counts the losses declared since reset and stops at
  2^32 - 1.
- The monitor runs whatever the PLL state. ``PLL_STATE.hold`` is high while the
  reference is absent and ``CTRL.pll_enable`` is set, once the reference has
  been present in a clock with the PLL enabled since it was last enabled.
  Clearing ``CTRL.pll_enable`` drops hold.
- Before that, an absent reference only freezes ``Ipll`` and ``corr``, and
  commits land as usual. So a PLL enabled in the same commit as the first word
  runs on that word until the reference shows, and a reference that has never
  been tracked is never held.
- The thresholds come from the active control bank, so a commit during an
  absence applies from the first frame decided after it lands.
- Hold entry is one update at the first slot boundary whose last clock sees
  hold, the entry boundary. ``P``, ``B`` and every channel switch to a saved
  set of frequency word, integrator and per-channel steps, and the PLL
  correction is set to the restored integrator.
- A set is saved at every slot boundary at which the PLL is enabled, not in
  hold, and ``|D|`` has stayed within ``PLL_LOCK_THRESHOLD`` for the last
  ``HOLD_QUALIFY`` frames (a value of 0 qualifies every boundary). A set saved
  at a boundary holds the word applied from that boundary. The newest set has
  index 0 and eight are kept. Hold entry restores the set of index
  ``HOLD_HISTORY`` when more than ``HOLD_HISTORY`` sets have been saved since
  the PLL last became qualified, and the newest saved set otherwise. With no
  set saved since the PLL was enabled, entry keeps the current integrator and
  word. Clearing ``CTRL.pll_enable`` discards every saved set.
- With ``HOLD_QUALIFY`` above 0, and long enough that a loop still pulling in
  cannot qualify, a loss during a re-lock restores a set from a settled loop,
  never a transient one. With 0 the boundaries at which the loop still pulls in
  after a return save sets too, so a loss during a re-lock can restore a
  transient set and slip a subharmonic channel by whole reference turns. The
  dropout tests (``make test-top-dropouts-1-small`` to ``-5-small`` and
  ``test-top-dropout-half-large``) run with ``HOLD_QUALIFY`` 64.
- A channel ratio load discards every set saved before the load began, for
  all channels, so that the remaining sets stay consistent. Hold therefore
  never restores steps that belong to an earlier ratio. A load begins at the
  start of its preparation, so sets saved at the preparation boundaries, the
  landing one included, are kept. A load whose channels are all refused
  discards nothing. A discarded set is not counted among those saved since the
  PLL became qualified.
- Hold ends at the return boundary, the first slot boundary whose last clock
  sees hold low. The return boundary changes no word, step or ratio, and the
  synthesizer plans again from the slot after it, so a deferred commit lands
  one slot after the return boundary at the earliest.
- A set is saved at the return boundary when the PLL is qualified there. A loss
  and a return within one slot are not a new hold entry.
- From entry until return the integrator, the frequency word, every step, the
  rotator and all ratio state are frozen. Banks and commit gives the commits
  that wait for the return.
- A reference frame updates the loop filter only if hold stayed low from the
  clock the frame reaches the PLL to its update 7 clocks later. A frame in
  flight when hold rises or falls changes neither the integrator nor the
  correction.
- On return the loop restarts from the held integrator and acquires the
  reference the shorter way round, so every channel keeps its alignment.

Rational synthesizer
--------------------

Accumulators
~~~~~~~~~~~~

The PLL accumulator ``P`` and the base accumulator ``B`` advance by the applied
word ``F_j`` per sample in slot j. The global rotator adds its steps to ``B``
at slot boundaries, so ``B - P`` is the global phase. The word ``F_j`` first
applies to sample ``32j``, so ``P(32j) = P(32j - 1) + F_j``. After reset ``P``, ``B``
and the wrap count are zero and ``F`` is zero until the first synthesizer
commit. ``W`` counts forward wraps of ``B`` minus backward ones, and only
``W mod q`` is kept for q = 2 to 31. The applied word must stay below 2^47.

Channel phase
~~~~~~~~~~~~~

Channel k runs at ``p/q`` of the base with alignment ``a``:

``theta_k(n) = floor((p (B(n) + (W(n) mod q) 2^48) + a 2^48) / q) mod 2^48``

This holds exactly at every sample, across frequency updates, rotator steps,
ratio loads and hold. A ratio or alignment change lands whole with the rest of
the channel bank on the slot boundary where the load applies. A load or a move
start whose ``COMMIT`` completes in slot s is prepared at the boundaries of
slots s + 2 to s + 5, unless hold, another preparation or a synthesizer commit
that lands first delays it. The load lands at the last of these boundaries and
the move start at the next one. At a preparation boundary the applied word is
kept, a running move applies no step and does not count the boundary towards
its interval, and the PLL integrator keeps running. The boundary after the
last one of a preparation prepares nothing, so the applied word is kept for at
most four boundaries in a row. A prepared move start lands there, and so does
a pending synthesizer commit that needs no preparation, while a further load
or move start is prepared from the boundary after it.

A move start is not prepared when the last step of a running move falls at or
after the first boundary that can take its commit, which is that of slot s + 2
unless delayed as above. Its bank then lands at that boundary, where the start
is refused (see Global rotator). No boundary is spent on preparation, so the
running move does not pause.

.. list-table:: Ratio validity
   :header-rows: 1

   * - condition
     - outcome
   * - p or q is 0, or the alignment is not below q, in a channel shadow named
       by a ``COMMIT`` write
     - the ``COMMIT`` write returns ``pslverr_o`` and requests nothing
   * - ``p F >= 2^47 q`` for the word applied at the load boundary
     - the load is refused at that boundary, as given under Banks and commit
   * - a later word change makes ``p F >= 2^47 q``
     - not checked, the channel phase stays exact modulo 2^48

Global rotator
~~~~~~~~~~~~~~

The synthesizer bank holds ``ROT_STEP``, ``ROT_COUNT``, ``ROT_INTERVAL`` and the
self-clearing ``ROT_START``. Only a synthesizer commit that lands with
``ROT_START`` set starts a move, and the move latches the step, count and
interval at its start. Other synthesizer commits change the nominal word and
leave the rotator alone. A move adds ``sign(ROT_COUNT) * ROT_STEP * 2^16`` to
``B`` every ``ROT_INTERVAL`` slots (0 acts as 1), ``|ROT_COUNT|`` times, the
first step ``ROT_INTERVAL`` slots after the start. ``STATUS.rot_done`` is set
when the last step applies, or at the start for a count of zero. A start that
lands during a move, or at the boundary of the running move's last step, is
refused: ``STATUS.rot_refused`` is set, the running move continues and the rest
of the bank lands. Channel phase gives the boundary at which such a start
lands. ``ROT_START`` reads back as zero once its commit has landed. Where
requests meet gives the effect of hold on a move.

Interlocks and trips
--------------------

Each channel trips on its interlock input, on cavity amplitude below
``COLLAPSE_THRESHOLD`` for ``COLLAPSE_FRAMES`` consecutive frames once the
field has been established, and on forward amplitude above ``FWD_THRESHOLD``
for ``FWD_FRAMES`` consecutive frames, and, in a vector-sum group, on the group
source (see Vector-sum control). The established flag is set when the cavity
amplitude first rises above the collapse threshold after a re-arm, and cleared
by a trip. A trip zeroes the DAC words within the trip latency, latches the
first cause, the set of causes and the timestamp, asserts ``trip_o``, sets
``CH_STATUS.trip`` and freezes the channel's capture. A trip persists until the
host writes ``REARM``. The DAC words after the re-arm are given under Trip
input. Re-arm is refused, and ``CH_STATUS.rearm_refused`` set, while the
interlock input is low or the forward amplitude is above its threshold, and in
a group leader while any follower is tripped (which also sets
``CH_STATUS.rearm_group``). Trips do not depend on the PLL state. After reset
no channel is tripped. In pulsed operation the collapse source and the
established flag follow the rules under Pulsed operation.

- A ``COLLAPSE_THRESHOLD`` of 0 turns the collapse source off and keeps the
  established flag clear, so noise on an idle input cannot establish the field
  before the host commits a real threshold.
- A re-arm while the field is still above the collapse threshold sets the
  established flag again at once. The host should wait for the field to decay
  below the threshold, or the ramp from zero will trip the channel again on
  collapse.
- A frame count of 0 acts as 1. Below and above are strict, so an amplitude
  equal to a threshold neither counts towards a run nor sets the established
  flag.
- When sources start in the same clock, the first cause is taken in the order
  interlock, forward, collapse, group. While tripped, later causes are added to the
  set of causes.
- The latch edge is start edge + 2 for an interlock and start edge + 1 for the
  collapse and forward sources (see Latency). The clock that ends with the
  latch edge is the trip clock, and ``TRIP_TIME`` is its timestamp.
  ``TRIP_CAUSE`` and ``TRIP_TIME`` keep their values after a re-arm until the
  next trip.
- A re-arm in the same clock as a new trip condition starts a new trip with its
  own cause and time. A re-arm while not tripped changes nothing, but it is
  still refused and flagged while a source is active. The forward check for a
  re-arm uses the latest forward frame.
- The re-arm sees the interlock input through its synchronizer. A re-arm in
  clock R (the clock after its ``REARM`` write completes) is refused when the
  input was low at edge R - 2, as the first synchronizer flop samples it. An
  input first low at edge R - 1 or later trips the channel again after an
  accepted re-arm, latched at edge R + 1 or later.
- ``CH_STATUS.trip`` is set at the same edge as ``CH_STATE.tripped``.

Frequency tracker
-----------------

Each channel measures how fast its cavity phasor turns, in every loop mode. In
a locked mode the phasor does not turn and the estimate stays near zero. In SEL
it is the offset of the resonance from the channel frequency, and while the
field rings down after a trip it is the cavity's own offset.

- The window is cleared by reset, by a frame that is not live (see Self-excited
  mode), by a trip and by every change of the active ``CH_CTRL.mode``, at the
  edges given below. A clear drops the partial sum and the previous phase and
  clears the valid bit. It leaves ``SEL_FREQ`` as it was.
- After a clear the first live frame gives the previous phase. Every later
  live frame adds the wrapped difference
  ``wrap(phi(m) - phi(m - 1))`` in ``[-2^17, 2^17)`` to the window sum S.
- A frame belongs to the clock of its cavity detector output (``4m + 34``),
  and its live test uses ``SEL_MIN_AMP`` of the active bank in that clock.
- A window is ``2^SEL_AVG_LOG2`` differences, taking ``SEL_AVG_LOG2`` from the
  active bank in the clock of its first difference. When it is complete,
  ``SEL_FREQ = floor(S * 2^14 / 2^SEL_AVG_LOG2)``, which is exact for
  ``SEL_AVG_LOG2`` up to 14, and the valid bit is set. The next window starts
  with the next difference, so windows follow each other without a gap.
- ``SEL_FREQ`` is signed, in 2^-32 turn per frame (about 4.66 mHz per LSB at
  20 MS/s). A cavity resonating above the channel frequency gives a positive
  value, the same sign as the tuner's phase error in a locked mode.
- For a window whose last frame is m, ``SEL_FREQ`` and ``CH_STATE.sel_valid``
  change at the edge that ends clock ``4m + 36``. A clear by frame m drops the
  valid bit at the same edge, a trip at its latch edge + 1 and a mode change at
  the copy edge + 1.
- Frame m takes effect at the edge that ends clock ``4m + 36``, and a trip or
  mode change at the edge where it drops the valid bit. A frame that takes
  effect at an earlier edge counts as usual. A frame that would take effect at
  that same edge is dropped with the window, so its window never completes
  and ``SEL_FREQ`` keeps its value. A mode change therefore drops the frame
  that comes in the clock before its copy clock, and a trip drops a frame
  that comes in the clock before the trip clock. A frame that comes in the
  trip clock itself is the first frame after the clear and gives the previous
  phase.
- ``CH_STATE.sel_in_window`` is high while the active mode is SEL, the valid bit
  is set and ``|SEL_FREQ| <= SEL_WINDOW``. The locked modes leave it low, so the
  estimate near zero there never sets ``CH_STATUS.sel_in_window``. It follows
  one edge after the values it is formed from, and its rising edge sets
  ``CH_STATUS.sel_in_window`` at the same edge. After reset, and from the edge
  at which a clear drops the valid bit until a new window completes, it reads 0
  whatever ``SEL_FREQ`` holds. An estimate from a locked mode therefore never
  raises it at the change into SEL, and the first rise after that change comes
  with the first SEL window.

Adaptive feedforward
--------------------

Beam pulses that repeat load the cavity the same way each time, and the I/Q
loop corrects that load only after the error has appeared. Each channel can
play a drive table in step with a trigger and learn the table from the loop
error of the pulses before, so the repetitive part of the error shrinks from
pulse to pulse while the loop keeps handling the rest. Feedforward acts in I/Q
mode only.

Table and drive
~~~~~~~~~~~~~~~

Each channel holds 2,048 entries in two halves of 1,024. An entry is a
complex value ``T = (T_I, T_Q)`` with 32-bit signed components in drive LSB
with 14 fraction bits (2^-14 drive LSB per table LSB). One half is active and
is the one played and read by the host. The other half receives what a pulse
learns. ``FF_STATE.active_half`` tells which half is active, and it is 0 after
reset.

While a pulse plays entry k, the I/Q drive of each frame becomes

``u(m) = clamp(Kp e(m) + I(m) + T_k, OUT_LIMIT)``

with ``T_k`` added exactly (before the drive is rounded), and outside play
the table adds nothing. The output clamp acts on the sum, and the integrator's
anti-windup uses the clamped sum as in I/Q mode without feedforward. The table
value adds no clock to the I/Q latency. Loop frame m takes ``T_k,I`` in clock
``4m + 24`` and ``T_k,Q`` in clock ``4m + 26``. Amplitude/phase mode and SEL
never receive a table value.

Pulse
~~~~~

A trigger starts a pulse in every channel whose ``FF_CTRL.enable`` is set and
whose active mode is I/Q, all on the same frame. The pulse counts loop frames
(see Clock, reset and timing), and the I/Q drive of loop frame m is presented
in clock ``4m + 29``. A trigger accepted in clock t makes loop frame m0 its
pulse frame 0, where ``4 m0 + 20`` is the first clock at or after t with frame
phase 0. Pulse frame f is loop frame ``m0 + f``, and with
``n = 2^FF_ENTRY_LOG2`` the pulse runs through these phases:

.. list-table::
   :header-rows: 1

   * - phase
     - pulse frames
     - table value in the drive
   * - delay
     - ``0`` to ``D - 1``
     - none
   * - play
     - ``D`` to ``D + L n - 1``, entry ``k = floor((f - D) / n)``
     - ``T_k`` of the active half
   * - observation
     - the next ``(A + 1) n`` frames, entries L to ``L + A``
     - none
   * - tail
     - the next 8 frames
     - none

with ``D = FF_DELAY``, ``L = FF_LENGTH`` and ``A = FF_ADVANCE``. A pulse
therefore lasts ``N = D + (L + A + 1) n + 8`` frames, and entry k is first
carried by the DAC word of loop frame ``m0 + D + k n``. The tail is where the
learning of the last entries completes, because the error of the last
observation frame arrives only in that frame. Every clock of the pulse belongs
to a pulse frame: pulse frame f spans clocks ``4(m0 + f) + 17`` to
``4(m0 + f) + 20``, and the channel is idle again from clock
``4(m0 + N) + 17``.

Every feedforward field of the channel's active bank is sampled in clock t
and holds for the whole pulse, including its learning. A commit that lands
during a pulse therefore applies from the next trigger. The one exception is
a commit that clears ``FF_CTRL.enable``, which stops the pulse.

Trigger
~~~~~~~

There are two trigger sources, and both reach every channel in the same clock:

- the ``ff_trigger_i`` input, asynchronous, through a two-flop synchronizer.
  With s the first edge at which a high level meets setup at the first flop,
  the rising edge is seen in clock ``r = s + 2``. A level must be held for
  two clocks to be seen with certainty, so the input must stay high and then
  low for at least two clock periods each;
- a write of one to ``FF_TRIGGER[0]``, seen in clock ``r = w + 1`` for a write
  that completes in clock w.

Each channel decides in clock ``t = r + 1``, the accepting clock. An input
edge and a software trigger seen in the same clock r give one trigger. A
channel whose ``FF_CTRL.enable`` is clear in clock t ignores the trigger. An
enabled channel refuses it, and sets ``CH_STATUS.ff_refused``, when in clock t

- a pulse runs, in any of its phases including the tail;
- ``FF_STATE.busy`` is set;
- the channel is tripped;
- the active mode is not I/Q;
- the channel is a follower of a vector-sum group;
- a host table write that the channel accepts is in progress (from the first
  clock of its access phase to its completion). A write refused for its
  strobes never reaches the channel and does not count;
- the channel is in pulsed operation and its pulse sequencer does not accept
  the trigger (see Pulsed operation).

A refused trigger changes nothing else. Otherwise the trigger is accepted:
``FF_COUNT.pulses`` counts it, ``FF_CAUSE`` clears, and a pending half swaps
in at the edge ending clock t, before the pulse's first table read.

The trigger to DAC time runs from edge s to the edge that loads the first DAC
word carrying entry 0 with ``FF_DELAY`` 0. It is fixed for each frame phase of
s, the same in every channel and both builds:

.. list-table::
   :header-rows: 1

   * - ``s mod 4``
     - trigger to DAC
   * - 0
     - 17 clocks
   * - 1
     - 16 clocks
   * - 2
     - 19 clocks
   * - 3
     - 18 clocks

The shortest trigger period is N frames. A trigger at the same frame phase N
frames after an accepted one is accepted, and one that comes a frame earlier
is refused.

Learning
~~~~~~~~

With ``FF_CTRL.learn`` set, a pulse learns a new table into the other half.
The error is the one the I/Q loop forms, ``e(m) = s(m) - y(m)``, as 19-bit
signed components. For every entry j from 0 to ``L + A`` the average over the
entry's frames is

``a_j = floor(sum of e over the n frames of entry j / n)`` per component.

The error used for entry c is ``g_c = a_c`` with ``FF_CTRL.smooth`` clear,
and with it set

``g_c = floor((a_(c-1) + 2 a_c + a_(c+1)) / 4)``, where ``a_(-1)`` is ``a_0``.

Each entry k from 0 to ``L - 1`` is updated once per pulse from
``c = k + A``, with G = ``(FF_GAIN_RE + j FF_GAIN_IM) / 2^12``:

- ``inc = 4 (FF_GAIN_RE g_c,I - FF_GAIN_IM g_c,Q)`` for I and
  ``4 (FF_GAIN_RE g_c,Q + FF_GAIN_IM g_c,I)`` for Q, in table LSB, which is
  G times the error exactly;
- the leak ``r = floor((T_k + 2^(FF_LEAK - 1) - b) / 2^FF_LEAK)`` per
  component, where b is 1 for a negative ``T_k`` and 0 otherwise, which rounds
  halves away from zero. ``FF_LEAK`` 0 means ``r = 0``;
- ``x = T_k - r + inc`` per component, with ``T_k`` from the active half;
- if the component's drive was clamped high in any frame of entry k and
  ``x > T_k``, or clamped low and ``x < T_k``, then ``x = T_k``. A drive is
  clamped high when the sum before the output clamp exceeds ``OUT_LIMIT``
  and low when it is below ``-OUT_LIMIT``;
- the new entry is x clamped to ``[-FF_LIMIT 2^14, FF_LIMIT 2^14]`` per
  component, written to entry k of the other half.

With ``FF_ERR_LIMIT`` nonzero, a ``g_c`` used for an update with a component
of magnitude above ``FF_ERR_LIMIT`` drops the pulse with the error-limit
cause. Learning never writes the active half, and a pulse without learning
writes nothing. Entries at and above ``FF_LENGTH`` are neither learned nor
kept equal in the two halves, because a dropped pulse may have written some
of them. A host that lengthens the pulse must write or clear the added
entries first.

End of pulse and swap
~~~~~~~~~~~~~~~~~~~~~

A learning pulse that reaches the end of its tail with ``FF_CAUSE`` zero
leaves the other half pending: ``FF_STATE.pending`` rises,
``FF_COUNT.learned`` counts it and ``CH_STATUS.ff_learned`` is set, all at the
edge ending clock ``4(m0 + N) + 15``. The pending half swaps in when the next
trigger is accepted, whatever that pulse's own ``learn`` bit, so every pulse
plays one whole table.

A cause recorded between the accepting clock and the swap drops the pulse, or
its pending half. ``FF_CAUSE`` records every cause seen in the clocks after
the accepting clock, up to and including the accepting clock of the next
accepted trigger, or up to the pulse's return to idle (the end of its tail,
or the edge at which it stops) for a pulse that leaves no pending half. The first cause sets ``CH_STATUS.ff_dropped``. A dropped pulse
leaves nothing pending and a dropped pending half does not swap in.

.. list-table::
   :header-rows: 1

   * - ``FF_CAUSE`` bit
     - cause
     - play
   * - 0 trip
     - the channel is tripped
     - stops
   * - 1 mode
     - the active mode changes
     - stops
   * - 2 hold
     - the reference monitor holds (reference absent with the PLL enabled)
     - continues
   * - 3 error limit
     - a learned error above ``FF_ERR_LIMIT``
     - continues
   * - 4 clear
     - a clear command
     - stops
   * - 5 disable
     - the active ``FF_CTRL.enable`` falls
     - stops
   * - 6 ratio
     - a change of the channel's active ratio or alignment lands
     - continues
   * - 7 pulse
     - the channel's RF pulse ends or stops while the feedforward pulse runs
       (see Pulsed operation), never recorded against a pending half
     - stops

A pulse that stops returns to idle at the edge ending the clock in which its
cause is seen. From that edge it adds no table value and none of its learning
writes still in flight takes place. A table component taken in the clock in
which the cause is seen is not added either, so a cause seen in clock
``4m + 25`` or ``4m + 26`` leaves loop frame m with ``T_k,I`` alone. A cause seen in
the accepting clock of a trigger that is accepted drops the pending half (no
swap) and sets ``CH_STATUS.ff_dropped``, but belongs to the old pulse and is
not kept in the cleared ``FF_CAUSE``. A mode change, a ratio change and the
disable are seen in the landing clock of the bank that makes them.

Clear
~~~~~

After reset, and on an ``FF_CMD.clear`` write, the channel zeroes both
halves. The command acts in the clock after its write completes (the command
clock): it stops a running pulse and drops a pending half with the clear
cause, and a trigger in that clock is refused. ``FF_STATE.busy`` is set while
the clear runs, from clock 0 after reset and from the clock after the command
clock otherwise, and it falls within 683 frames. A clear command while busy is
ignored. What busy blocks is given under Trigger and Host access to the table.

Host access to the table
~~~~~~~~~~~~~~~~~~~~~~~~

Each channel has a table window with two words per entry of the active half:
the I component at ``8k`` and the Q component at ``8k + 4``. Every access to
the window takes the fixed wait states given under Access rules, so the window
serves one read every 8 clocks at most.

- Reading the I word of entry k returns ``T_k,I`` of the active half and
  latches ``T_k,Q`` from the same RAM read. Reading the Q word of the entry
  whose I word was read last returns the latched value, even across a swap,
  so an entry read I first never tears. A Q word read of any other entry, or
  with no latch, reads the RAM. The latch is dropped by an accepted table
  write, by a clear and by reset.
- While busy every window read returns zero and latches nothing.
- A write is accepted only when, in the first clock of its access phase, the
  channel has no pulse running (a pending half is allowed), is not busy and
  the strobes name all four lanes. Otherwise it returns ``pslverr_o`` and
  changes nothing. An accepted I word write is held. An accepted Q word write
  of entry k writes ``(held I, written Q)`` into entry k of both halves, so a
  pending or later swap never hides it. The held I word is zero after reset.
- Entries at and above ``FF_LENGTH`` are read and written like any other.

Feedforward targets
~~~~~~~~~~~~~~~~~~~

Feedforward is held to these targets in I/Q mode at the loop gains of the
hold test, with beam pulses repeated on the trigger that induce at least 20%
of the setpoint.

.. list-table::
   :header-rows: 1

   * - case
     - target
   * - I/Q latency with feedforward enabled and a nonzero table playing
     - unchanged, at most 32 clocks and identical in both builds.
       Amplitude/phase and SEL latencies unchanged
   * - trigger to DAC
     - at most 32 clocks, fixed for each frame phase of arrival and the same
       in every channel and both builds, as given under Trigger
   * - 20 learned pulses
     - peak amplitude error and peak phase error in the beam window each at
       most 20% of those of the first pulse (table zero), and every pulse's
       RMS error in the beam window within 10% of the floating-point model's
       for the same pulse, whose error without beam is the floor
   * - the same pulses with learning off
     - no improvement
   * - 100 learned pulses with leak and smoothing
     - no pulse's RMS error above the 20th pulse's by more than 10%, and the
       table within ``FF_LIMIT``
   * - learning law
     - bit-exact with the rules under Learning at every field's extremes
   * - one-frame entries, a 1,024-entry pulse, triggers at the shortest period
       and window reads back to back
     - no entry or learning write missed, every read at the window's fixed
       wait states
   * - clear
     - both halves zero within 2,048 frames

Vector-sum control
------------------

Several cavities can be driven by one amplifier through a power splitter. The
amplifier sets only the vector sum of their fields, so that sum is what the
loop regulates, while each cavity keeps its own tuner, its own trips and its
own capture. A group is one leader channel, whose DAC drives the amplifier,
and any number of follower channels, whose cavity pickups and forward samples
are read as in any channel but whose drive is not used. ``ub_vsum``, one
instance in ``ub_llrf``, forms the groups, the sums, the oscillator selection
and the group trip routing.

Membership
~~~~~~~~~~

Each channel bank holds ``VS_LEADER`` and ``VS_SHIFT``, the leader and shift
fields of ``VS_CTRL``. With L(k) the active ``VS_LEADER`` of channel k:

- channel k is a follower of leader j when ``L(k) = j``, ``j != k`` and
  ``L(j) = j``;
- channel j is a leader when at least one channel is its follower;
- channel k is invalid when ``L(k) != k`` and k is not a follower (its field
  names a follower). An invalid channel runs as a standalone channel;
- every other channel is standalone.

A ``VS_CTRL`` write that names a channel beyond the build is refused as given
under Access rules, so an active field always names a channel of the build. The
role reads in ``CH_STATE[10:9]``. The group of channel k is its leader when k
is a follower and k itself otherwise, so a standalone or invalid channel is a
group of one, and every path below is the same for it.

Membership is decided in every clock from the active banks, so it changes at
the slot boundary where a bank lands. The host changes a group by committing
its members' banks together. A bank of one channel can change the role of
another: when a leader's bank lands with a field that names another channel,
its followers become invalid in the same clock.

Sum
~~~

Every channel's loop measurement is the sum of its group's cavity DDC
outputs. With ``z_j(m)`` the cavity DDC output of channel j for frame m
(clock ``4m + 19``) and s the active ``VS_SHIFT`` of the group's leader (of
the channel itself when it is a group of one),

``w(m) = sum of z_j(m) over every channel j of the group``, at 21 bits,

``y_k(m) = sat18(floor((w(m) + r) / 2^s))`` per component, with ``r = 2^(s-1)``
for s > 0 and ``r = 0`` for s = 0,

so the shift rounds half up. ``y_k(m)`` is registered at the edge ending clock
``4m + 19`` and presented in clock ``4m + 20``, for every channel of the build,
grouped or not. A follower's ``y`` is its group's sum, the same word as its
leader's. Membership and shifts are those of clock ``4m + 19``. A group of one
with ``VS_SHIFT`` 0 therefore measures exactly its own cavity DDC output, one
clock after the DDC presents it.

When a component of ``y`` saturates for a channel that is not a follower,
``CH_STATUS.vs_overflow`` of that channel is set at the edge ending clock
``4m + 20``. The host picks ``VS_SHIFT`` for the size of the group, and the
setpoint, limits and gains of the leader are in units of the shifted sum. The
calibration of each member (pickup rotation and relative gain) lives in its
cavity compensator taps, which the host multiplies by the member's complex
calibration factor; the taps keep their full scale, so each cavity's own
detector, trips, tuner, capture and readback keep the accuracy of the
requirements and work in calibrated units.

Loop frame
~~~~~~~~~~

The controller and the feedforward table take ``y`` as their measurement and
run on the loop frame defined under Clock, reset and timing (``ub_timer``'s
loop timing).

The channel's detector serves four streams in fixed clocks of the frame: the
own cavity DDC output enters in clock ``4m + 19``, ``y`` in ``4m + 20``, the
forward DDC output in ``4m + 21`` and the drive in ``4m + 22``. Their outputs
come in clocks ``4m + 34`` (own cavity), ``4m + 35`` (sum), ``4m + 36``
(forward) and ``4m + 37`` (drive). The drive stream takes the drive of clock
``4m + 22``. In amplitude/phase mode and SEL that is the drive of frame
``m - 7``, presented in that clock, and in I/Q mode the drive of frame
``m - 2``, presented in the clock before.

- The I/Q loop takes ``y(m)`` in clock ``4m + 20``.
- The amplitude/phase loop takes the detector output of ``y(m)`` in clock
  ``4m + 35``.
- In SEL the controller reads ``y`` and the channel's own cavity as given
  under Self-excited mode. The ramped phase setpoint is loaded from the phase
  of ``y``, so the setpoint means the same in every mode and entry and handover
  stay bumpless in a group.
- Trips, the tuner, the frequency tracker, the cavity readback and the cavity
  capture source use the channel's own cavity, in the clocks above.

Follower
~~~~~~~~

A follower's loop is idle. Its controller is held as during a trip (see Trip
input) without tripping the channel: ``trip_o`` stays low and no cause is
latched. Its feedforward table refuses triggers as listed under Trigger in
Adaptive feedforward. Its tuner uses the cavity minus forward phase whatever
``CH_CTRL.mode`` says, because a follower is always driven. Its frequency
tracker, fault manager, capture and readback run as in a standalone channel. It
takes its leader's pulses as given under Pulsed operation.

Becoming a follower and ceasing to be one raise the mode-change strobe of the
channel's controller, feedforward table and tuner, in the landing clock of the
bank that changes the role, as a commit of a new mode does. A role change does
not clear the frequency tracker's window, which a change of ``CH_CTRL.mode``
does.
A pulse of the channel's feedforward is dropped with cause bit 1 (mode).
A channel that leaves a group starts its loop as after a re-arm: integrators
from zero and the setpoints ramping from zero.

A membership change while the leader runs steps the leader's measurement at
once, and the loop treats it as a measurement step. The host therefore
changes groups with the leader's drive off (tripped, or its setpoint ramped to
zero).

Local oscillator
~~~~~~~~~~~~~~~~

The amplifier drives every cavity of a group at the leader's frequency, so
both DDCs of a follower mix with its leader's sine and cosine, whatever the
follower's own ratio. Every channel's sine and cosine pair comes through this
selection. The ratio NCO of channel j presents in clock t the top 20 bits of
both sample phases it will hold in clock t + 1. ``ub_vsum`` registers, for
every channel k, those of its group's leader, chosen by the membership of
clock t, and in clock t + 1 channel k's two ``ub_sincos`` take them. For a
leader or a group of one that is the channel's own phase, so its mixers and
upconverter take its own carrier with the timing given under Carrier timing. A
channel whose role changes at the edge E where a bank lands mixes its samples
from sample 2E on with its leader's carrier when it becomes a follower, and
with its own carrier again when it ceases to be one. A follower's own ratio NCO
keeps running, with its commits, its refusals and track-and-hold as in any
channel, and serves the channel again when it leaves the group. The leader's
hold, ratio changes and rotator steps therefore reach the whole group. The
follower's upconverter takes the selected pair too; its drive is zero.

Trips of a group
~~~~~~~~~~~~~~~~

A trip of any member trips every member of its group through the trip source
``group`` (cause bit 3, last in the priority order given under Interlocks and
trips):

- in a leader the source is a level, high in every clock in which any of its
  current followers is tripped. A follower that joins while tripped, or whose
  trip clock is the copy clock of its membership, is tripped in the landing
  clock of that membership, which therefore becomes the leader's trip clock;
- in a follower the source is an event, high in the clock after the trip clock
  of a new trip of its leader or of another follower of the same leader, with
  the membership of the clock in which the source is high. A trip whose trip
  clock is the copy clock of a membership change therefore reaches the
  followers of the new membership, and the landing clock becomes their trip
  clock. Followers can be re-armed one at a time without tripping each other
  again, because an event passes once.

So every member latches its trip, cause and timestamp one clock after the
first member, and every capture of the group freezes in its own trip clock.
``CH_STATUS.group_trip`` is set when a trip starts with the group source among
its sources.

The leader's trip gate also takes the OR of its current followers' trip
latches, so the leader's DAC words are zero within the trip latency (see
Latency) of any member's own source, counted as for the leader's own sources:
for a follower's interlock, from the first edge at which the low input meets
setup at that follower's synchronizer. The gate holds the leader's DAC at zero
in the clock before the leader's own latch follows, and the leader's latch then
holds it.

The leader's re-arm is refused while any current follower is tripped, as given
under Interlocks and trips, and changes nothing else. So the host re-arms the
followers first, then the leader. A follower's re-arm follows the rules of its
own sources, also while its leader is tripped.

Where vector-sum requests meet
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - a tripped channel committed as a follower of a running leader
     - the leader's group source is high from the landing clock, which is the
       leader's trip clock (cause group), and its gate zeroes the DAC word
       loaded at the edge that ends that clock. The other followers' trip
       clock is the next clock
   * - a follower whose trip clock is the copy clock of its membership
     - the landing clock is the trip clock of the leader, as above, and of
       the group's other followers
   * - a member's trip and a setpoint commit in the same clock
     - both take effect; the committed values apply after the re-arm
   * - a trip of a member during a reference dropout
     - as any trip; trips do not depend on the PLL state
   * - the leader's re-arm while a follower is tripped
     - refused, ``rearm_refused`` and ``rearm_group`` set
   * - a follower's re-arm in the clock of a group event for it
     - a new trip starts, with cause group, as any source at a re-arm
   * - a leader's bank that stops naming itself
     - its followers become invalid (standalone) in the same clock, each with a
       mode-change strobe, and start as after a re-arm
   * - a trigger on a follower
     - refused with ``ff_refused`` set when its ``FF_CTRL.enable`` is set, and
       ignored when it is clear, as in any channel (see Trigger)
   * - a membership change while the leader runs
     - the sum steps in the frame whose clock ``4m + 19`` sees the new
       membership, and the carrier changes as given under Local oscillator
   * - reset
     - every ``VS_LEADER`` takes its own index, so every channel is
       standalone

Vector-sum targets
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - case
     - target
   * - latency from a follower's cavity input and from the leader's own, in a
       group and standalone, open-loop step
     - I/Q at most 32 clocks, amplitude/phase at most 64, SEL at most 64, each
       the same in every configuration and in both builds
   * - closed loop of a group of three cavities on one amplifier (two groups
       at once in the large build), detunings, pickup rotations up to 180
       degrees and relative gains 0.6 to 1.6, converter quantization and noise,
       a detuning step and a beam-loading step
     - the regulated sum's closed-loop error within 10% of the floating-point
       model of the same loop, and each member's own amplitude and phase, read
       back and captured, within 10% of the model's deviation for that cavity
   * - detector accuracy on a follower's own cavity stream with calibration
       taps loaded, inputs above -20 dBFS
     - 0.02% of full scale in amplitude, 0.02 degree in phase
   * - every source (interlock, collapse, forward) of every member
     - the leader's DAC zero within 4 clocks, counted as for its own sources,
       every member tripped with its cause and timestamp, every member's
       capture frozen

Pulsed operation
----------------

A pulsed linac or buncher runs its RF in pulses that repeat at tens to
hundreds of hertz. Each pulse fills the cavity, holds a flat top while the
beam passes and lets the field decay, and the drive is off between pulses. In
pulsed operation a channel plays the setpoint of every pulse from its own ramp
table, started by the block's trigger, with its loop closed through the pulse
and held between pulses. Continuous (CW) operation stays the default.

A channel is in pulsed operation while ``PULSE_CTRL.enable`` of its active
bank is set and it is not a follower, and a follower is in pulsed operation
while its leader is (see Pulses of a group). ``ub_pulse_seq``, one per channel
in ``ub_channel``, holds the table, accepts triggers and presents the targets
and steps of each segment to the controller's setpoint ramp. The setpoint is
formed off the feedback path, so every feedback latency stays as given under
Latency.

SEL starts a cavity in CW, so a bank never holds SEL with pulsed operation.
The writes that would combine the two are refused as given under Access rules.

Segments
~~~~~~~~

A segment holds an amplitude target and a phase target (in the units of
``SP_AMP`` and ``SP_PHASE``), an amplitude step and a phase step per frame (in
the units of ``RAMP_AMP_STEP`` and ``RAMP_PHASE_STEP``, where 0 follows the
target at once), a duration of 1 to 2^20 - 1 frames and three flags:

- ``collapse`` marks frames in which the field must be up, for the collapse
  trip;
- ``tuner`` marks frames that the tuner averages;
- ``last`` ends the pulse after this segment.

The table of a channel is one RAM of 256 words of 64 bits, in two halves of 64
segments. Segment j of half h occupies RAM words ``128 h + 2 j`` (word 0) and
``128 h + 2 j + 1`` (word 1). All other bits are zero.

.. list-table::
   :header-rows: 1

   * - RAM word
     - bits
     - field
   * - 0
     - 17:0
     - amplitude target
   * - 0
     - 31:18
     - duration bits 13:0
   * - 0
     - 49:32
     - phase target
   * - 0
     - 55:50
     - duration bits 19:14
   * - 0
     - 56, 57, 58
     - ``collapse``, ``tuner``, ``last``
   * - 1
     - 17:0
     - amplitude step
   * - 1
     - 49:32
     - phase step

A duration of zero is left only by the clear, because the host cannot write
one.

Pulse table access
~~~~~~~~~~~~~~~~~~

Each channel has a pulse table window. Word w (0 to 3) of segment j of half h
of channel k is at ``0x1C000 + 0x800 k + 0x400 h + 0x10 j + 4 w``, and it is
bits ``32 (w mod 2) + 31`` to ``32 (w mod 2)`` of RAM word ``floor(w / 2)``:

.. list-table::
   :header-rows: 1

   * - word
     - offset
     - fields
   * - 0
     - 0x0
     - [17:0] amplitude target, [31:18] duration bits 13:0
   * - 1
     - 0x4
     - [17:0] phase target, [23:18] duration bits 19:14, [24] ``collapse``,
       [25] ``tuner``, [26] ``last``
   * - 2
     - 0x8
     - [17:0] amplitude step
   * - 3
     - 0xC
     - [17:0] phase step, written last

Addresses name the halves absolutely. One half is active, and pulses play it.
``PULSE_STATE.active_half`` tells which, and it is 0 after reset. We call the
other half the shadow half.

- A read returns the word as the RAM holds it, from either half in every
  state, with the unused bits zero. A read whose access phase starts while
  the clear is busy returns zero.
- A write of word 0, 1 or 2 is held, in one register per word whatever segment
  it names. A write of word 3 lands the segment whole: it writes the held words
  and the written word 3 into both RAM words of segment j of half h. The held
  words are zero after reset and keep their values after a landing.
- A write is accepted only when, in the first clock of its access phase, it
  names the shadow half, no swap is pending and the clear is not busy. A write
  of word 3 is also refused when the duration in the held words 0 and 1 is
  zero. A refused write returns ``pslverr_o`` and changes neither the RAM nor
  a held word. A write refused for its strobes never reaches the channel.
- Every access to the window takes the wait states given under Access rules.

While a swap is pending the shadow half can become active at any trigger, so
it takes no writes. The host therefore writes a whole table into the shadow
half before it commands the swap. The first table after reset therefore goes
into half 1, the shadow half.

The RAM has one port with one clock of read latency. In every loop frame the
sequencer owns loop frame phases 0 and 1 and the host phases 2 and 3. A
request reaches the sequencer at the edge ending the first clock a of the
access phase, and the next host clock is at most three clocks later. The RAM
output of a read is registered in the clock after it, so the word is on
``prdata_o`` in clock a + 5. The two writes of a landing take the first two
host clocks after a, the later one no later than clock a + 4. This schedule
sets the window's wait states, which are the same in every state. No swap can
fall between the first clock of an accepted write and its landing, because a
swap needs a swap command, which is an APB write itself.

Pulse table clear
~~~~~~~~~~~~~~~~~

The RAM powers up with any content. After reset the sequencer writes zero into
both halves, two words per frame in its own RAM clocks and in address order.
``PULSE_STATE.busy`` is set from clock 0 and falls at the edge ending clock
510, after the 256th write. What busy blocks is given under Pulse table access
and Pulse trigger. There is no clear command, so only a reset clears the table.

Pulse trigger
~~~~~~~~~~~~~

The pulse trigger is the feedforward trigger. Its two sources, the edge s of
the input and the accepting clock t, in which every channel decides, are
those given under Trigger in Adaptive feedforward.

A channel that is not in pulsed operation in clock t, or is a follower,
ignores the trigger. A channel in pulsed operation refuses it, and sets
``CH_STATUS.pulse_refused``, when in clock t

- a pulse runs (``PULSE_STATE.state`` is delay or segment);
- ``PULSE_STATE.busy`` is set;
- the channel is tripped;
- ``PULSE_STATE.valid`` is clear and no swap is pending.

A refused trigger changes nothing else. Otherwise the trigger is accepted, and
at the edge ending clock t

- ``PULSE_COUNT`` counts it;
- a pending swap is applied: the shadow half becomes active,
  ``PULSE_STATE.pending`` clears and ``PULSE_STATE.valid`` is set;
- ``PULSE_DELAY`` and ``PULSE_CTRL.capture`` of the active bank of clock t are
  taken, and they hold for the whole pulse;
- ``PULSE_STATE.state`` becomes delay and ``PULSE_STATE.segment`` 0.

``PULSE_STATE.valid`` is clear after reset and set by the first swap, so a
trigger before a table has been swapped in is refused. The active half never
changes from the edge ending t until the pulse returns to idle.

A write of one to ``PULSE_CMD[0]`` is a swap command. It acts in the clock
after its write completes (the command clock) and sets ``PULSE_STATE.pending``
at the edge ending that clock. A command that finds the bit set in its command
clock has no effect. The command is taken in every state, also while busy,
outside pulsed operation and on a follower, and the swap waits for the next
accepted trigger, so every pulse plays one table whole.

Pulse timing
~~~~~~~~~~~~

The sequencer runs on the loop frame. Its frame n is the four clocks
``4n + 1`` to ``4n + 4`` (loop frame phases 0 to 3), which are the clocks of
loop frame n - 4. Let b be the first clock at or after t with ``b mod 4 = 0``
(loop frame phase 3), which ends the trigger frame and is the last clock of
feedforward pulse frame 0, and let D be the ``PULSE_DELAY`` taken at t. A
pulse then runs through these frames:

.. list-table::
   :header-rows: 1

   * - frames
     - clocks
     - sequencer
     - loop
   * - rest of the trigger frame
     - t + 1 to b
     - delay, the swap done at the edge ending t
     - held
   * - fixed frame
     - b + 1 to b + 4
     - delay, reads segment 0 in clocks b + 1 and b + 2
     - held
   * - D delay frames
     - b + 5 to b + 4 D + 4
     - delay
     - held
   * - segments
     - ``S0 = b + 4 D + 5`` to E
     - segment
     - runs

The fixed frame holds the swap and the first read whatever the arrival phase,
so the time from the trigger to segment 0 depends only on the frame phase of
the trigger and on D. It is the same in every channel, pulse and build:

.. list-table::
   :header-rows: 1

   * - ``s mod 4``
     - last clock b of the trigger frame
     - first clock S0 of segment 0
     - first ramp step towards segment 0
     - first DAC word of segment 0, I/Q mode
     - first DAC word of segment 0, amplitude/phase mode
   * - 0
     - s + 4
     - s + 9 + 4 D
     - edge s + 11 + 4 D
     - edge s + 33 + 4 D
     - edge s + 34 + 4 D
   * - 1
     - s + 3
     - s + 8 + 4 D
     - edge s + 10 + 4 D
     - edge s + 32 + 4 D
     - edge s + 33 + 4 D
   * - 2
     - s + 6
     - s + 11 + 4 D
     - edge s + 13 + 4 D
     - edge s + 35 + 4 D
     - edge s + 36 + 4 D
   * - 3
     - s + 5
     - s + 10 + 4 D
     - edge s + 12 + 4 D
     - edge s + 34 + 4 D
     - edge s + 35 + 4 D

For a software trigger s is ``w - 1``. The DAC columns give the edge that
loads the first DAC word depending on segment 0 in an open loop (no cavity
input). The two loop modes differ because the I/Q loop takes the setpoint
through the polar-to-I/Q conversion, ready for the frame whose vector-sum
output comes in clock ``S0 + 11``, and the amplitude/phase loop takes it
directly, in the frame whose detector output comes in clock ``S0 + 6``.

Segment k starts in clock ``Sk = S0 + 4 (d0 + ... + d(k-1))``, where di is
the duration of segment i, and plays for dk frames, up to clock
``Sk + 4 dk - 1``, whether or not the ramp reaches its targets. The next
segment starts from the ramp's value. The pulse ends after

- the first segment whose ``last`` flag is set;
- segment 63, whatever its ``last`` flag;
- the segment before one whose duration reads zero, which never plays.

With ``sum(d)`` the sum of the durations of the segments played, the last
segment ends with clock ``E = S0 + 4 sum(d) - 1``. The sequencer returns to
idle at the edge ending E, where ``CH_STATUS.pulse_ended`` is set. A segment 0
whose duration reads zero ends the pulse at the edge ending ``S0 - 1``, with
``pulse_ended``, and the loop is never released.

A pulse stops early in the clock in which a stopping cause is seen, a trip
(see Trips) or a mode-change strobe (see Loop in pulsed operation). The
sequencer returns to idle at the edge ending that clock and sets
``CH_STATUS.pulse_stopped`` there.

The sequencer reads the two words of the next segment in loop frame phases 0
and 1 of every frame of a segment and registers them. The controller sees a
new segment from the clock after the edge ending the last clock of the
segment before (a clock of frame phase 0), so one-frame segments follow each
other without a gap.

``PULSE_STATE.state`` reads delay from clock t + 1 to ``S0 - 1`` and segment
from S0 to E. ``PULSE_STATE.segment`` is the segment playing. After the pulse
it keeps the index of the last segment that started, until the next accepted
trigger sets it to 0.

A pulse accepted in clock t is idle again from clock ``E + 1``, no later than
clock ``t + 4 (D + sum(d)) + 8``, and a stopped pulse earlier. The shortest
trigger period is therefore ``N = D + sum(d) + 2`` frames of the running pulse.
A trigger whose accepting clock is 4 N clocks or more after the accepting clock
of the running pulse is accepted, and one whose accepting clock is 4 (N - 1)
clocks or less after it is refused with ``pulse_refused`` and leaves the
running pulse alone.

Loop in pulsed operation
~~~~~~~~~~~~~~~~~~~~~~~~

In pulsed operation the loop runs in the clocks S0 to E of a pulse and is held
in every other clock, as a follower's is (see Follower). It is also held in a
clock in which a stopping cause is seen. So the field decays freely between
pulses, and every pulse starts from zero as after a re-arm.

- The loop starts as after a re-arm whose R (see Trip input) is ``S0 - 1``. The
  ramp takes its first step at the edge ending ``S0 + 2``, and the first drive
  is formed from the first frame whose vector-sum output (I/Q mode) or its
  detector output (amplitude/phase mode) comes in clock S0 or later.
- The ramp step at the edge ending clock ``4n + 3`` takes the targets and the
  steps of the segment that plays in clock ``4n + 1``, and those of the active
  bank when none plays. It moves as in CW: the phase the shorter way round,
  half a turn in the negative direction, a step of 0 to the target at once.
- In every held clock the upconverter's trip gate forces zero into the DAC
  register, so the DAC word loaded at the edge ending ``E + 1`` is zero, and
  the capture drive source offers a zero word for every frame as for a
  follower.
- Within a pulse the I/Q and amplitude/phase loops run as in CW, with their
  gains, clamps and anti-windup, and with the feedback latencies of CW.

A change of the channel's pulsed operation raises its mode-change strobe in
the landing clock of the bank that makes it, as a new ``CH_CTRL.mode`` does.
A mode-change strobe seen while a pulse runs (a new active mode, follower role
or pulsed operation) stops the pulse with ``pulse_stopped``, and the loop then
follows the active bank:

.. list-table::
   :header-rows: 1

   * - landing
     - loop from the landing clock
   * - ``PULSE_CTRL.enable`` set
     - held, the RF off
   * - ``PULSE_CTRL.enable`` cleared while the loop is held (idle, or a pulse
       before S0)
     - starts as after a re-arm whose R is the copy clock, the ramp moving
       from zero towards the bank's setpoint
   * - ``PULSE_CTRL.enable`` cleared while a segment plays
     - runs on. The ramp moves from its value towards the bank's setpoint at
       the bank's steps, and the integrators take the load of a mode switch,
       so the drive step stays within the mode switch bound. The mode is
       unchanged, so the drives in flight reach the DAC. In I/Q mode the
       load is the drive of the frame whose I write falls in the landing
       clock, which is presented at the edge ending it. That frame writes
       neither integrator, and every frame that reads its integrators after
       the landing reads the load. In amplitude/phase mode the frames still
       in the loop stop at the load, as at a mode switch
   * - ``CH_CTRL.mode`` changed, ``PULSE_CTRL.enable`` still set
     - held
   * - the channel becomes a follower
     - held as a follower

Trips
~~~~~

The sequencer sees a trip in the first clock in which the channel is tripped
(the clock after the trip clock), and a running pulse stops there as given
under Pulse timing. The trip path and its latency are those of CW. After the
re-arm the channel waits in idle, with the loop held, for the next accepted
trigger. The interlock and forward sources act as in CW.

The collapse source works differently in pulsed operation:

- The established flag is not used. It is held clear in every clock of pulsed
  operation, and it is cleared in the first clock after the channel leaves
  pulsed operation or stops being a follower, overriding a set in that clock.
  Until the flag is next set, a cavity detector output above the threshold
  sets it only if the controller's ramped amplitude equalled the active
  ``SP_AMP`` in the clock before that output. So no collapse run counts while
  the CW loop takes over a fill or a decay and its ramp brings the field up,
  and a channel that holds its field is protected once the ramp has settled.
  An accepted re-arm of a tripped channel ends this wait, and the CW rules
  apply from its clock on, except that a re-arm in the clock that leaves
  pulsed operation or the follower role does not end it.
  ``CH_STATE.established`` reads 0 in pulsed operation.
- The cavity detector output of clock ``4n + 34`` (frame n) goes with the
  ``collapse`` flag of the segment that plays in clock ``4n + 1``, and with
  zero when none plays, so each flag is judged on the detector sample of the
  frame in which it played.
- A frame below ``COLLAPSE_THRESHOLD`` starts a run when its flag is set, and
  continues a run that has started whatever its flag. A frame that is not
  below the threshold ends the run. The channel trips on the frame that makes
  the run ``COLLAPSE_FRAMES`` long (0 acts as 1), with cause collapse.
- A trip, and a change into or out of pulsed operation, end a run. A frame
  in the first clock of a change is judged by the new rules, with no run
  started.

So a pulse that never fills trips in its flagged frames, a collapse late in a
flagged segment completes its run through the decay, and a normal decay, which
falls below the threshold only in unflagged frames, never starts a run.
``COLLAPSE_THRESHOLD`` 0 turns the source off as in CW.

Tuner in pulsed operation
~~~~~~~~~~~~~~~~~~~~~~~~~

In pulsed operation the tuner windows take only flagged frames. The tuner
frame whose forward detector output comes in clock ``4n + 36`` is flagged when
the segment that plays in clock ``4n + 1`` has its ``tuner`` flag set.

- A flagged frame counts, and stops the tuner as in CW: while the channel is
  tripped, or with the cavity amplitude of clock ``4n + 34`` below
  ``TUNER_MIN_AMP``, it clears the window and the decision.
- An unflagged frame neither counts nor clears, so a window can span several
  pulses. While the channel is tripped it clears the window and the decision
  as in CW.
- The amplitude test of the step pulses uses the cavity amplitude of the
  latest flagged frame, so the motor can move between pulses on the last
  decision.
- A frame follows these rules when the channel is in pulsed operation in
  the clock of its forward detector output. Entering or leaving pulsed
  operation acts on the window and the decision as given under Tuner.

Capture of a pulse
~~~~~~~~~~~~~~~~~~

With ``PULSE_CTRL.capture`` taken at the trigger, S0 is the trigger clock T
(see Capture, Counted words) of a pulse trigger of the channel's capture. The
buffer counts ``CAPTURE_POST_COUNT`` words from there and freezes, so a post
count that covers the pulse leaves one whole pulse in the buffer. A pulse
trigger that finds the buffer counting or frozen is ignored, as any trigger.
A pulse trigger in the clock of a host trigger or a trip gives a host or a
trip count.

A freeze after a pulse trigger holds until a ``CAPTURE_CMD`` re-arm or a trip.
A trip never loses its post-mortem record to it:

- a trip while the buffer counts after a pulse trigger restarts the count in
  the trip clock, with the post count read there, as a trip count;
- a trip while the buffer holds a pulse freeze re-arms it and starts a count,
  as a capture re-arm and a trigger in the trip clock do;
- either sets ``CH_STATUS.capture_replaced`` at the edge ending the trip clock.

A pulse count still counts in the clock whose ending edge would write its
last word, so a trip there restarts the count and that word becomes the
trip's trigger frame. A ``CAPTURE_CMD`` re-arm in the trip clock acts first,
as it does before any trigger, so the trip then starts an ordinary count in
the re-armed buffer and ``capture_replaced`` stays clear.

Feedforward on pulses
~~~~~~~~~~~~~~~~~~~~~

In pulsed operation the feedforward table accepts a trigger only in the clock
in which the channel's sequencer accepts it, as listed under Trigger in
Adaptive feedforward, so a feedforward pulse always starts inside an RF pulse.
The other refusals of the feedforward table still apply, so an RF pulse can
run without feedforward.

Both pulses count from the trigger frame, so feedforward pulse frame f is
clocks ``b - 3 + 4 f`` to ``b + 4 f``, and an ``FF_DELAY`` of D + 2 adds entry 0
to the first drive formed in segment 0. A feedforward pulse, with its
observation and tail, must end before the last frame of its RF pulse, that is
its length N under Adaptive feedforward must not exceed ``D + sum(d) + 1``.

A feedforward pulse that still runs in the clock in which the sequencer sets
``pulse_ended`` or ``pulse_stopped`` is dropped with ``FF_CAUSE`` bit 7
(pulse): play stops at the edge ending that clock and nothing is left pending.
The bit is recorded only while the feedforward pulse runs, so an RF pulse that
ends after a clean learning pulse leaves its pending half alone.

Pulses of a group
~~~~~~~~~~~~~~~~~

A group's leader plays its table, and its loop regulates the sum through the
pulse. Followers stay idle as in CW. A follower's own ``PULSE_CTRL`` and
``PULSE_DELAY`` are ignored, and it is in pulsed operation exactly while its
leader is. ``ub_vsum`` hands every follower its leader's pulse state in the
same clock:

- its collapse source and its tuner use the leader's segment flags, lined up
  with its own detector outputs by the clocks above;
- its capture takes the leader's pulse trigger, which carries the leader's
  capture option, so every capture of the group holds the same pulse.

A follower's cavity decays between pulses in unflagged frames and does not
trip it. A follower's table window and swap commands work as in any channel,
and its table plays once it leaves the group.

A reference dropout does not stop a pulse. Hold freezes the NCO frequency as
in CW, and a ratio or alignment change that lands leaves the pulse running.

Reset
~~~~~

A reset ends everything in flight and leaves the sequencer idle. Every channel
then runs CW, because ``PULSE_CTRL`` resets to zero. The halves, the held words
and the valid bit after reset are given under Pulse table access and Pulse
trigger, and the clear runs from clock 0 as given under Pulse table clear. A
window transfer whose setup phase is in the first clock after reset takes the
window's wait states, a read returns zero and a write is refused, because the
clear is busy. An access phase in that clock without a setup phase completes at
once with ``pslverr_o``, as under Access rules.

Where pulsed-operation requests meet
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - trigger in a clock in which the channel is tripped
     - refused, ``pulse_refused`` set
   * - trigger in the trip clock
     - accepted, with its swap and count. The pulse stops in the next clock,
       the first one tripped, with ``pulse_stopped``, and the loop stays held
   * - trigger in the copy clock of a channel commit
     - decided, and its fields taken, with the bank before the copy. A copy
       that clears ``PULSE_CTRL.enable``, changes ``CH_CTRL.mode`` or makes
       the channel a follower stops the new pulse in the next clock with
       ``pulse_stopped``. A new ``PULSE_DELAY`` or capture option applies
       from the next trigger
   * - trigger in the landing clock of a bank that sets ``PULSE_CTRL.enable``
     - accepted when the other conditions hold. The loop is held from that
       clock either way
   * - trigger in the landing clock of a bank that clears ``PULSE_CTRL.enable``
     - ignored. The loop starts as after a re-arm
   * - commit that changes only ``PULSE_DELAY`` or the capture option,
       landing while a pulse runs
     - the pulse keeps the values taken at its trigger
   * - trigger in the command clock of a swap command
     - the trigger sees the pending bit of that clock. When it is set the
       trigger swaps and clears it and the command has no effect. When it is
       clear the pulse plays the active half, or is refused with no valid
       half, and the command sets the bit for the next accepted trigger
   * - trigger during a window write
     - decided on its own conditions. An accepted write names the shadow half
       with no swap pending, so it lands there and the trigger swaps nothing
   * - trigger in clock 510, the last busy clock, and in clock 511
     - refused with ``pulse_refused``, and decided as usual
   * - trigger in clock E, the last clock of the last segment, and in clock
       E + 1
     - refused with ``pulse_refused`` while the pulse ends normally, and
       accepted
   * - trip first seen in the last clock of a segment
     - the pulse stops at the edge ending that clock and the next segment
       never starts. Seen in the first clock of the next segment, it stops
       the pulse there with that segment's index. Seen in clock E, it gives
       ``pulse_stopped`` and not ``pulse_ended``
   * - window read in a clock of a prefetch
     - the two never share a RAM clock. The read takes the window's wait
       states
   * - window write naming the active half, while a swap is pending or while
       busy, and a word 3 write with a zero duration
     - refused with ``pslverr_o`` after the window's wait states, the RAM and
       the held words unchanged
   * - swap command while a swap is pending
     - no effect
   * - mode-change strobe while a pulse runs
     - the pulse stops in that clock with ``pulse_stopped``, and the loop
       follows the mode change table above
   * - trip and a commit that clears ``PULSE_CTRL.enable`` in one clock
     - both take effect, and after the re-arm the loop runs CW from zero
   * - reference hold, or a ratio or alignment change, while a pulse runs
     - the pulse runs on
   * - feedforward trigger in pulsed operation that the sequencer refuses
     - refused by an enabled feedforward too, ``ff_refused`` set
   * - RF pulse ending or stopping while its feedforward pulse runs
     - the feedforward pulse is dropped with ``FF_CAUSE`` bit 7
   * - trip while the capture counts after a pulse trigger, or holds a pulse
       freeze
     - the trip's own count replaces it, ``capture_replaced`` set
   * - trip and capture re-arm in one clock, on a pulse count or freeze
     - the buffer is re-armed, the trip starts its count,
       ``capture_replaced`` stays clear
   * - segment 0 with a duration that reads zero
     - the pulse ends at the edge ending ``S0 - 1`` with ``pulse_ended`` and
       the loop stays held
   * - reset during a pulse
     - the pulse, a pending swap and both tables are gone, the clear runs
       again and half 0 is active

Pulsed-operation targets
~~~~~~~~~~~~~~~~~~~~~~~~

Pulsed operation is held to these targets in both builds, in I/Q and
amplitude/phase mode, with a cavity filled and emptied every pulse and beam on
the flat top.

.. list-table::
   :header-rows: 1

   * - case
     - target
   * - trigger at each of the four frame phases, ``PULSE_DELAY`` 0 and a
       large value
     - first clock of segment 0 and first DAC word of segment 0 in open loop
       exactly as in the pulse timing table, in every channel, pulse and
       build
   * - I/Q and amplitude/phase latency measured inside a pulse
     - equal to CW, and within 32 and 64 clocks
   * - closed loop over whole pulses
     - RMS and peak amplitude and phase error on the flat top each within 10%
       of the floating-point model of the same pulse
   * - ramped setpoint over random tables
     - bit-exact with the integer model of the segment rules
   * - 100 pulses at the shortest period N, then a trigger one frame earlier
     - none refused, then ``pulse_refused`` and the running pulse unchanged
   * - swap commands during running pulses, tables of different lengths
     - every pulse plays one whole table with its own length
   * - trip from every source in every kind of segment and in idle
     - DAC zero within 4 clocks, ``pulse_stopped`` for a running pulse, idle
       after the re-arm until the next accepted trigger
   * - collapse late in a flagged segment, and a pulse that never fills
     - collapse trip
   * - normal decay, and leaving pulsed operation from idle, during the fill
       and during the decay, also for a group
     - no collapse trip
   * - ``PULSE_CTRL.enable`` cleared while a segment plays
     - no trip, drive step within the mode switch bound
   * - learned feedforward on pulses, beam window on the flat top
     - the feedforward targets of Adaptive feedforward
   * - tuner pull-in over pulses, ``tuner`` flag on the flat top
     - no step in the wrong direction after the first window
   * - pulse capture, then a trip before the host re-arms the capture
     - one whole pulse in the buffer, then the trip's own record and
       ``capture_replaced``
   * - pulsed group
     - the regulated sum on the flat top within 10% of the model, no follower
       tripped by a decay
   * - window accesses during pulses and the clear
     - exactly the window's wait states each, every landed segment read back,
       every refused write without effect, both halves zero once busy falls
   * - proof at small widths
     - the active half unchanged from the edge ending t until the pulse is
       idle, and the pulse idle by clock ``t + 4 (D + sum(d)) + 8``


Capture
-------

Each channel has a ring of 4,096 words written once per frame, or once every
``2^CAPTURE_DECIM_LOG2`` frames, from the source chosen in ``CAPTURE_CTRL``
(cavity DDC output, forward DDC output, drive or the vector-sum output ``y``).
A word is ``{Q[17:2], I[17:2]}``.
A trip or a ``CAPTURE_CMD`` trigger starts a count of ``CAPTURE_POST_COUNT``
further writes, after which the buffer freezes, ``CH_STATUS.capture_frozen`` is
set and ``CAPTURE_POINTER`` holds the address before the next write. That is
the address of the last word written, or 4095 when nothing has been written
since the reset or the last re-arm. Apart from a pulse freeze (see the last
item below), a frozen buffer is never written again until ``CAPTURE_CMD``
re-arms it. The host reads a buffer through its capture window. A capture
write and a window read never use the RAM in the same clock, so a window read
takes the fixed wait states given under Access rules.

- After reset the buffer is writing, the first word goes to address 0 and
  ``CAPTURE_POINTER`` reads 0 until the first freeze.
- A frame's word is written in the clock after the source presents it, or one
  clock later when a window read holds the RAM in that clock. A window read
  holds the RAM in the first clock of its access phase only. The source
  latencies below give both clocks.
- With decimation the first frame after reset or re-arm is written, and then
  every ``2^CAPTURE_DECIM_LOG2``-th frame. A new ``CAPTURE_DECIM_LOG2`` sets
  the gap that follows the next written frame.
- A frame that arrives less than 4 clocks after the previous frame offered to
  the buffer is skipped. This happens only when the source or the loop mode
  changes. A frame is offered when it is not skipped and the buffer is not
  frozen in its clock, and a frame dropped at a re-arm or a freeze still
  counts as offered.
- A ``CAPTURE_CMD`` trigger or re-arm acts in the clock after its write
  completes. A trip triggers in its trip clock, so a buffer re-armed while the
  channel stays tripped waits for a host trigger or the next trip.
- The post count is read at the trigger. The writes counted are those in the
  clocks after the trigger. A count of 0 freezes the buffer at the trigger, and
  a write in the trigger clock is then the last one.
- A trigger while counting or frozen is ignored. A re-arm and a trigger in the
  same clock re-arm the buffer and then start a count. With a count of 0 the
  buffer freezes in that clock with ``CAPTURE_POINTER`` at 4095, because a
  write in the re-arm clock still belongs to the buffer before the re-arm.
- A word still waiting for the RAM when the buffer freezes or is re-armed is
  dropped, and so is a frame presented in that clock.
- A re-arm ends a count or a freeze, sends the next word to address 0 and
  restarts the decimation. The stored words and ``CAPTURE_POINTER`` keep their
  values until they are overwritten or the next freeze.
- A word never written since power-up has no defined value, and neither reset
  nor re-arm clears the buffer.
- ``CH_STATUS.capture_frozen`` and ``CH_STATE.capture frozen`` are set at the
  freeze edge, and the ``CH_STATE`` bit falls at the re-arm edge.
- In pulsed operation a pulse can trigger the buffer, and such a count or
  freeze follows the rules under Capture of a pulse.

Source latency
~~~~~~~~~~~~~~

Each source has a fixed latency, the same for every channel and in both
builds. It is counted from edge ``4m + 3``, which registers the last ADC sample
of frame m, to the edge that writes the word of frame m when no window read
holds the RAM in the write clock. The source presents the frame in the clock
before that edge. The drive of frame m is the drive formed from the vector-sum
output of frame m, so its latency depends on the loop mode.

.. list-table::
   :header-rows: 1

   * - source
     - loop mode
     - presented in clock
     - written at edge
     - latency
   * - cavity DDC output
     - either
     - ``4m + 19``
     - ``4m + 20``
     - 17 clocks
   * - forward DDC output
     - either
     - ``4m + 19``
     - ``4m + 20``
     - 17 clocks
   * - vector-sum output
     - either
     - ``4m + 20``
     - ``4m + 21``
     - 18 clocks
   * - drive
     - I/Q
     - ``4m + 29``
     - ``4m + 30``
     - 27 clocks
   * - drive
     - amplitude/phase or SEL
     - ``4m + 50``
     - ``4m + 51``
     - 48 clocks

Counted words
~~~~~~~~~~~~~

We call the clock in which a trigger acts, as given in the list above, its
trigger clock T. For a trip T is the value of ``TRIP_TIME``. The words counted
are those
written at edge T + 1 or later, at the edge of the actual write. With latency d
of the source, the first counted word is that of the first written frame m
with ``4m + 3 + d > T``, when no window read delays it. We call the last frame
written at or before edge T the trigger frame.

The buffer freezes at the edge that writes the ``CAPTURE_POST_COUNT``-th
counted word, and ``CAPTURE_POINTER`` holds its address. The trigger frame's
word is then at ``CAPTURE_POINTER - CAPTURE_POST_COUNT`` (modulo 4096), and
exactly ``CAPTURE_POST_COUNT`` words follow it. As an example, with the
cavity source, no decimation and a ``CAPTURE_CMD`` write that completes in
clock 602, T is 603. Frame 145, written at edge 600, is the trigger frame, and
a post count of 5 counts frames 146 to 150 and freezes at edge 620. With
decimation the same rule applies to the frames that are written.

A trip does not stop the drive source. The trip drops the drives in flight as
given under Trip input, so the drive source offers a word for every frame that
the trip leaves without a drive, and while the channel is a follower
it offers a zero word for every frame in the same way. The I/Q loop presents
its drives in clocks ``4k + 1`` only (clock ``4m + 29`` for frame m), and the
amplitude/phase loop and SEL in clocks ``4k + 2`` only (clock ``4m + 50``). We
call these the drive clocks of the modes, and the words below take the drive
clock of the mode active in that clock. We write L for the trip clock, the T
of the trip, and R for the clock after an accepted ``REARM`` write completes,
which ends with the edge that clears the trip.

- Drives presented up to clock L keep their values.
- In every drive clock after L, for as long as the channel is tripped, the
  drive source presents exactly one word, and it is zero. The drives still in
  the pipeline at the trip are among these words.
- After the re-arm, every drive clock before the first new drive presents one
  word, and it is zero.
- The first new drive is the first drive formed after the re-arm, as given
  under Trip input. For frame m it is presented in clock ``4m + 29`` or
  ``4m + 50``, and the drives follow once per frame.
- Every drive clock from L + 1 to the first new drive thus presents exactly one
  word, so no frame is written twice and none is missing. A word in clock
  ``4k + 1`` stands for frame ``k - 7`` in I/Q mode, and a word in clock
  ``4k + 2`` for frame ``k - 12`` in amplitude/phase mode and SEL.
- A loop-mode change while the channel is tripped, or before the first new
  drive, moves the words to the drive clock of the new mode and decides which
  loop presents the first new drive. The landing clock of a mode is a clock
  ``4k``, and every drive clock of a mode lies in the four clocks from ``4k``
  to ``4k + 3``, so each such window still presents one word. After a change
  from amplitude/phase mode or SEL to I/Q mode the first I/Q word comes 3 clocks
  after the last word of the old mode, and the buffer skips it as a frame that
  arrives less than 4 clocks after the previous one. That window then writes
  no word. A change between amplitude/phase mode and SEL moves no word.
- No drive formed before the trip reaches the record with its value, however
  soon the re-arm follows. The drive record is thus zero from the trip to the
  first new drive, as the DAC is under Trip input, also after a trip of a
  single clock.
- Outside these intervals a frame without a drive offers no word. This is the
  case after reset until the first drive, and for frames whose drive the
  controller drops at a loop-mode change while the channel is not tripped.
- These words count for decimation and for the post count like any other. A
  count started by a trip under the drive source therefore ends while the
  channel is still tripped, unless the re-arm comes first.

As an example, in I/Q mode with L = 3046 and a post count of 24, frame 754 is
the trigger frame and keeps its drive (presented in clock 3045, written at edge
3046). Frames 755 to 778 are zero words presented in clocks 3049 to 3141, and
the buffer freezes at edge 3142 with the channel still tripped.

Tuner
-----

Each frame the tuner forms ``e = wrap(phi_cav - phi_fwd - TUNER_SETPOINT)`` in
``[-2^17, 2^17)``, and averages e over ``2^avg_log2`` frames. Wrapping before
the average keeps the error near zero when the resonant phase difference is
near half a turn. When the average exceeds ``TUNER_DEADBAND`` in magnitude it
issues step pulses of ``TUNER_PULSE`` width and interval (clocks), with
``tuner_dir_o`` high for a positive average. The direction is set one interval
before the first step in a new direction. It does not step towards a limit
switch that is low, and it stops while the channel is tripped or the cavity
amplitude is below ``TUNER_MIN_AMP``. ``TUNER_STEPS`` counts steps, up with
``tuner_dir_o`` high and down with it low, and the host can load it, for
example to set the motor position at a reference mark. In pulsed operation
the windows take only the frames that the table flags, as given under Pulsed
operation.

- Windows are consecutive runs of ``2^avg_log2`` forward frames. The first
  starts with the first frame after reset or after ``TUNER_CTRL.enable``
  rises, and each window takes ``avg_log2`` and ``TUNER_DEADBAND`` at its
  first frame. After a change of the active mode, of the follower role or of
  pulsed operation, the next window starts with the forward frame of the
  landing clock, so it takes both from the new bank.
- A frame belongs to the clock in which its forward detector output comes, and
  it uses the active bank of that clock. Its error uses that bank's
  ``TUNER_SETPOINT`` and its amplitude test that bank's ``TUNER_MIN_AMP``.
  Forward outputs come in clocks ``4m + 36``, never in the copy clock of a
  commit, so the first frame after the copy is the first to use the new bank.
- A new ``TUNER_SETPOINT`` or ``TUNER_MIN_AMP`` committed while the tuner is
  enabled applies to the windows from the first frame after the copy clock, so
  the window under way averages errors of both setpoints. A new ``avg_log2`` or
  ``TUNER_DEADBAND`` applies from the next window.
- A forward frame that comes while the channel is tripped, or in a clock that
  fails the amplitude test given below, clears the window, and the decision
  from the next clock. The next window starts with the first frame clear of
  both. The phase of an empty cavity thus never reaches a decision, and after
  a trip or a loss of field the tuner waits for a whole new window before it
  steps.
- The average is the window sum divided by ``2^avg_log2`` and rounded towards
  minus infinity.
- The decision made at the end of a window holds until the end of the next,
  unless such a frame, ``TUNER_CTRL.enable`` low or a change of the active
  mode, the follower role or pulsed operation clears it first. While the
  average is outside the deadband, steps repeat every interval. A window
  whose last forward frame comes in clock c decides at the edge ending clock
  c + 4, so a first pulse or direction change that no interval or stop delays
  starts in clock c + 5 and shows from clock c + 6. When the enable is low or
  such a change shows in clock c + 4 or earlier, the window decides nothing.
  A pulse or direction change that starts in a clock shows at the ports from
  the next clock. No pulse or direction change starts in a clock that shows
  the enable low or the change. One may still start in the copy clock of
  that commit, and it then shows from the landing clock, a pulse at its full
  width.
- The interval is counted in clocks from the rising edge of one pulse to the
  next, and from a direction change to the first pulse. A width of 0 acts as
  1, and an interval not above the width acts as the width plus 1. A pulse
  takes its width, and a pulse or direction change the interval that follows
  it, from the active ``TUNER_PULSE`` of the clock in which it starts. A
  pulse that starts in the copy clock of a commit therefore keeps the earlier
  width and interval, and a new ``TUNER_PULSE`` applies from the next start.
- The direction changes only when an interval has passed since the last
  pulse start or direction change.
- No pulse or direction change starts in a clock in which the channel is
  tripped, or in a clock after one that fails the amplitude test. A clock
  fails it when the amplitude of the latest cavity frame, the last whose
  cavity detector output came in an earlier clock, is below that clock's
  ``TUNER_MIN_AMP``. A new ``TUNER_MIN_AMP`` therefore stops starts from the
  clock after its landing clock, and a cavity frame whose detector output
  comes in clock ``4n + 34`` stops them from clock ``4n + 36``. One that
  starts in the trip clock or in the last clock before an amplitude stop
  shows from the next clock, a pulse at its full width, and a pulse already
  started runs to its full width. A request towards a low limit switch
  changes neither.
- ``TUNER_STEPS`` is a signed 32-bit count that wraps, so a step up from
  0x7FFFFFFF gives 0x80000000 and a step down from 0x80000000 gives
  0x7FFFFFFF. A step whose pulse rises at edge r is counted at edge r + 2.
- A write to ``TUNER_STEPS`` loads the count at the edge that ends the clock
  after the one in which the write completes, so a read in the next access
  returns it. When a step is counted at that same edge, the count becomes the
  written value plus one for a step up, or minus one for a step down, so no
  step is lost. A step counted at an earlier edge is replaced
  by the written value, and a step counted at a later edge moves the count on
  from it.
- A write to ``TUNER_STEPS`` with fewer than four byte strobes is refused like
  any other, and the count does not change. The count resets to zero, and a
  load is taken whether the tuner is enabled, stopped or tripped.
- ``TUNER_CTRL.enable`` low clears the window and the decision, so no new
  pulse starts. The direction and ``TUNER_STEPS`` keep their values.
- After reset ``tuner_dir_o`` is low and counts as the set direction, so a
  first step downwards does not wait.
- ``CH_STATE.tuner moving`` is high while a decision to step is not blocked,
  and while a pulse is high.

Tuner in self-excited mode
~~~~~~~~~~~~~~~~~~~~~~~~~~

In SEL the cavity is driven at its own resonance, so the cavity-forward phase
stays near zero whatever the detuning. While the active mode is SEL the tuner
therefore takes the frequency estimate as its error instead of the phase
windows.

- The tuner decides once per completed tracker window. For a window whose last
  frame is m it decides at the edge ending clock ``4m + 37``, one edge after
  ``SEL_FREQ`` takes the window's value (see Frequency tracker), so a first
  pulse or direction change that no interval or stop delays starts in clock
  ``4m + 38`` and shows from clock ``4m + 39``. It requests steps while
  ``|SEL_FREQ| > SEL_TUNER_DEADBAND``, with ``tuner_dir_o`` high for a positive
  estimate, so one motor direction convention serves both error sources. The
  comparison uses the whole estimate, not a value rounded to a phase LSB.
- The decision holds until the next completed window. A tracker clear, a trip,
  ``TUNER_CTRL.enable`` low, a change of the active mode, and a completed
  window while the latest cavity amplitude is below ``TUNER_MIN_AMP`` clear it.
- The phase windows do not run in SEL. A change of the active mode clears the
  phase window and the decision, so after a handover the first locked-mode
  decision comes from a whole new phase window. This holds for a change
  between the two locked modes as well.
- A tracker clear, a trip or ``TUNER_CTRL.enable`` low blocks a new pulse in
  the clock in which it shows, as the other stop conditions do.
- Pulse width and interval, direction set-up, limit switches, the trip and
  amplitude stops and ``TUNER_STEPS`` behave as in the locked modes.

Registers
---------

Banks and commit
~~~~~~~~~~~~~~~~

Every parameter the data path uses sits in a shadow bank. There is a control
bank, a synthesizer bank and one bank per channel. Reads return the shadow. A
``COMMIT`` write selects banks, each selected bank sets its pending bit, and it
copies whole to its active bank at a slot boundary:

- the control bank at the next slot boundary, whatever the hold state;
- a channel bank whose ratio and alignment equal the active ones at the next
  slot boundary;
- a channel bank whose ratio or alignment differ while the active or the
  shadow ``CH_CTRL.mode`` is SEL is refused at the next slot boundary, whatever
  the hold state, and the synthesizer never sees the load;
- the synthesizer bank, and a channel bank whose ratio or alignment differ, at
  the boundary where the synthesizer applies them, which is deferred while hold
  is asserted with the PLL enabled. A synthesizer commit without ``ROT_START``
  whose ``COMMIT`` write completes in slot s lands at the boundary of slot
  s + 2, whatever the clock of slot s, the last one included, unless hold or a
  preparation delays it. Channel phase gives the boundaries of a ratio load
  and a move start.

A channel bank refused for SEL, or by the synthesizer (see Ratio validity),
leaves the active bank unchanged. Its pending bit clears and
``CH_STATUS.ratio_refused`` is set at the slot boundary that refuses it, the
edge that ends the last clock of the slot, so the bit reads 1 from the next
clock.

Every field of a bank changes at the same edge and at no other, with one
exception: the active ``ROT_START`` bit is high only in the landing clock of
its commit and falls at the edge that ends it. A ``COMMIT`` write that
completes in the last clock of slot s sets the pending bit at the edge ending
that clock, which is the boundary of slot s + 1, so a bank that copies at the
next slot boundary (the control bank, and a channel bank whose ratio and
alignment are unchanged) copies at the boundary of slot s + 2. The synthesizer
bank, a ratio load and a move start are not delayed this way, because they
count their boundaries from slot s (see above and Channel phase). A ``COMMIT``
write in the copy clock of a pending bank has no effect, and the bank is not
pending after the copy. While a bank's pending bit is set, a write to its
shadow returns ``pslverr_o`` and changes nothing, so the copy and any ratio
load use exactly the values the host committed. The one exception is the copy
clock (see Clock, reset and timing). A shadow write completing in that clock is
accepted, and the active bank takes the values from before it. Writing
``COMMIT`` for a bank that is already pending has no further effect.

Access rules
~~~~~~~~~~~~

Registers answer with zero wait states. Capture windows answer with 2,
feedforward table windows with 6 and pulse table windows with 5. Every access
to a window of a channel in the build takes its window's wait states in every
state, a refused write included, with ``pready_o`` low for that many clocks at
the start of the access phase. An access to a capture, feedforward table or
pulse table window of a channel beyond the build, or to the space from
``0x1F000`` to ``0x1FFFF``, answers with zero wait states and ``pslverr_o``.

As APB4 requires, the address, direction, strobes and write data must stay
stable from the setup phase to the completion. These transfers return
``pslverr_o``, change nothing and read as zero:

- an address that is not in the map, including channels, inputs and capture
  windows beyond the build's counts and gaps between registers;
- a write to a read-only register or a capture window;
- a write whose ``pstrb_i`` is not all four lanes;
- a write of ``CH_CTRL`` with the reserved mode value 3, which leaves the
  shadow unchanged;
- a write of ``FF_ENTRY_LOG2``, ``FF_LENGTH``, ``FF_ADVANCE`` or ``FF_LEAK``
  whose written word is not among the accepted values listed under Map, which
  leaves the shadow unchanged;
- a write of ``VS_CTRL`` whose leader field is not below ``NUM_CHANNELS``
  (whatever its other bits), which leaves the shadow unchanged;
- a write of ``CH_CTRL`` with mode SEL while the shadow ``PULSE_CTRL.enable``
  is set, or of ``PULSE_CTRL`` with enable set while the shadow mode is SEL,
  which leaves the shadow unchanged;
- a feedforward or pulse table window write that the channel does not accept
  (see Adaptive feedforward and Pulsed operation), which takes the window's
  wait states;
- a shadow write that Banks and commit refuses while the bank is pending;
- a ``COMMIT`` write that names a bank the build lacks or a channel whose
  shadow ratio is invalid;
- an access phase without a setup phase of its own since the release of
  reset or the last completed transfer, which completes at once, also in a
  capture window.

Bits 8 + k of ``COMMIT`` for k from ``NUM_CHANNELS`` to 5 name an absent
bank. Bits 2 to 7 and 14 to 31 are ignored in both builds. A refused ``COMMIT`` write requests
no bank at all, including the control and synthesizer bits. ``pstrb_i`` is
ignored on reads, and a refused low-word read does not latch the high word.

Reading an action register (``REARM``, ``CAPTURE_CMD``, ``FF_CMD``,
``PULSE_CMD``, ``FF_TRIGGER``) returns zero. Status registers are sticky and
cleared by writing one. An event in the clock of the clearing write wins, so
the bit stays set. Reading ``TIMESTAMP_LO``, ``PLL_FREQ_LO`` or
``TRIP_TIME_LO`` latches the high word, which the matching ``_HI`` register
returns until the next low-word read. ``irq_o`` is the OR of
``STATUS & IRQ_ENABLE``, ``OVR_STATUS & OVR_IRQ_ENABLE`` and, per channel,
``CH_STATUS & CH_IRQ_ENABLE``, registered, so it changes at the same edge as
the status and enable bits it depends on. ``CH_STATE.active mode`` (bits 6 and
2) is ``CH_CTRL.mode`` of the active bank and ``PLL_STATE.enabled`` is
``CTRL.pll_enable`` of the active bank. ``CH_STATUS.tuner_limit`` is set in
every clock in which either end-of-travel switch of the channel reads low after
its synchronizer.

Map
~~~

.. list-table:: Regions
   :header-rows: 1

   * - base
     - size
     - region
   * - 0x00000
     - 0x1000
     - global registers
   * - 0x01000
     - 0x1000
     - control bank
   * - 0x02000
     - 0x1000
     - synthesizer bank
   * - 0x04000 + 0x400 k
     - 0x400
     - channel k: bank at +0x000, local registers at +0x100
   * - 0x10000 + 0x2000 k
     - 0x2000
     - feedforward table window of channel k, 1,024 entries of two words
   * - 0x1C000 + 0x800 k
     - 0x800
     - pulse table window of channel k, two halves of 64 segments of four
       words, half 1 at +0x400
   * - 0x20000 + 0x4000 k
     - 0x4000
     - capture window of channel k, 4,096 words, read only

Access types are RO (read only), RW (read and write), W1C (sticky, write one to
clear), BANK (shadowed, read and write) and ACT (action, reads zero). Signed
fields are sign-extended on reads. Unused bits read zero and ignore writes.

.. list-table:: Global registers (0x00000)
   :header-rows: 1

   * - offset
     - name
     - type
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x55424C52
     - block identifier
   * - 0x004
     - ``BUILD``
     - RO
     - build
     - [7:0] channels, [15:8] inputs, [31:16] revision (5)
   * - 0x008
     - ``COMMIT``
     - RW
     - 0
     - write: [0] control, [1] synthesizer, [8 + k] channel k. Read: pending
       bits in the same positions
   * - 0x010
     - ``STATUS``
     - W1C
     - 0
     - [0] pll_unlock, [1] ref_loss, [2] ref_return, [3] rot_done,
       [4] rot_refused
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - enables for ``STATUS``
   * - 0x018
     - ``OVR_STATUS``
     - W1C
     - 0
     - [i] overrange on input i
   * - 0x01C
     - ``OVR_IRQ_ENABLE``
     - RW
     - 0
     - enables for ``OVR_STATUS``
   * - 0x020
     - ``TIMESTAMP_LO``
     - RO
     - 0
     - clock count [31:0], latches [63:32]
   * - 0x024
     - ``TIMESTAMP_HI``
     - RO
     - 0
     - latched clock count [63:32]
   * - 0x028
     - ``DROPOUT_COUNT``
     - RO
     - 0
     - reference losses since reset
   * - 0x030
     - ``PLL_STATE``
     - RO
     - 0
     - [0] locked, [1] hold, [2] ref_present, [3] enabled
   * - 0x034
     - ``PLL_FREQ_LO``
     - RO
     - 0
     - applied word [31:0], latches [47:32]
   * - 0x038
     - ``PLL_FREQ_HI``
     - RO
     - 0
     - latched applied word [47:32]
   * - 0x03C
     - ``PLL_DETECTOR``
     - RO
     - 0
     - detector output D, signed 18-bit
   * - 0x040
     - ``REF_POWER``
     - RO
     - 0
     - ``(I^2 + Q^2) / 2^4`` of the reference
   * - 0x044
     - ``ROT_STATE``
     - RO
     - 0
     - [0] busy, [31:16] steps remaining
   * - 0x048
     - ``FF_TRIGGER``
     - ACT
     - 0
     - [0] software trigger of feedforward and pulsed operation for every
       channel

.. list-table:: Control bank (0x01000), type BANK
   :header-rows: 1

   * - offset
     - name
     - reset
     - fields
   * - 0x000
     - ``CTRL``
     - 0
     - [0] pll_enable
   * - 0x004
     - ``PLL_KP``
     - 0
     - signed 16-bit, 2^8 word LSB per detector LSB
   * - 0x008
     - ``PLL_KI``
     - 0
     - signed 16-bit, word LSB per detector LSB per frame
   * - 0x00C
     - ``PLL_CORR_LIMIT``
     - 0
     - unsigned 32-bit, 2^8 word LSB
   * - 0x010
     - ``PLL_LOCK_THRESHOLD``
     - 0
     - [17:0] detector LSB
   * - 0x014
     - ``MON_LOW``
     - 0
     - reference power
   * - 0x018
     - ``MON_HIGH``
     - 0
     - reference power
   * - 0x01C
     - ``MON_DEBOUNCE``
     - 16
     - [15:0] frames
   * - 0x020
     - ``HOLD_HISTORY``
     - 2
     - [2:0] slots
   * - 0x024
     - ``HOLD_QUALIFY``
     - 0
     - [15:0] frames
   * - 0x040 + 8 t
     - ``REF_TAP_RE(t)``
     - 0x10000 for t = 0, else 0
     - signed 18-bit, t = 0 to 2
   * - 0x044 + 8 t
     - ``REF_TAP_IM(t)``
     - 0
     - signed 18-bit
   * - 0x080 + 4 i
     - ``FE_TRIM(i)``
     - 0x80000000
     - [15:0] offset (signed), [31:16] gain, for each input i of the build

.. list-table:: Synthesizer bank (0x02000), type BANK
   :header-rows: 1

   * - offset
     - name
     - reset
     - fields
   * - 0x000
     - ``FREQ_LO``
     - 0
     - nominal word [31:0]
   * - 0x004
     - ``FREQ_HI``
     - 0
     - nominal word [47:32] in [15:0]
   * - 0x008
     - ``ROT_STEP``
     - 0
     - step size, 2^16 base-phase LSB
   * - 0x00C
     - ``ROT_COUNT``
     - 0
     - signed 16-bit number of steps
   * - 0x010
     - ``ROT_INTERVAL``
     - 1
     - [15:0] slots per step
   * - 0x014
     - ``ROT_START``
     - 0
     - [0] start a move when the commit lands, self-clearing

.. list-table:: Channel bank (0x04000 + 0x400 k), type BANK
   :header-rows: 1

   * - offset
     - name
     - reset
     - fields
   * - 0x000
     - ``CH_CTRL``
     - 0
     - [1:0] mode, 0 I/Q, 1 amplitude/phase, 2 SEL, 3 reserved
   * - 0x004
     - ``SP_AMP``
     - 0
     - [17:0] detector units
   * - 0x008
     - ``SP_PHASE``
     - 0
     - [17:0] 2^18 per turn
   * - 0x00C
     - ``RAMP_AMP_STEP``
     - 0
     - [17:0] per frame
   * - 0x010
     - ``RAMP_PHASE_STEP``
     - 0
     - [17:0] per frame
   * - 0x014, 0x018
     - ``KP_RE``, ``KP_IM``
     - 0
     - signed 16-bit, 2^-10
   * - 0x01C, 0x020
     - ``KI_RE``, ``KI_IM``
     - 0
     - signed 16-bit, 2^-16 per frame
   * - 0x024, 0x028
     - ``AP_KP_AMP``, ``AP_KP_PHASE``
     - 0
     - signed 16-bit, 2^-10
   * - 0x02C, 0x030
     - ``AP_KI_AMP``, ``AP_KI_PHASE``
     - 0
     - signed 16-bit, 2^-16 per frame
   * - 0x034
     - ``INT_LIMIT``
     - 0x1FFFF
     - [16:0]
   * - 0x038
     - ``OUT_LIMIT``
     - 0x1FFFF
     - [16:0]
   * - 0x03C
     - ``RATIO``
     - 0x00000101
     - [4:0] p, [12:8] q, [20:16] alignment
   * - 0x040 + 8 t, 0x044 + 8 t
     - ``CAV_TAP_RE(t)``, ``CAV_TAP_IM(t)``
     - as ``REF_TAP``
     - signed 18-bit, cavity input taps
   * - 0x058 + 8 t, 0x05C + 8 t
     - ``FWD_TAP_RE(t)``, ``FWD_TAP_IM(t)``
     - as ``REF_TAP``
     - signed 18-bit, forward input taps
   * - 0x070
     - ``COLLAPSE_THRESHOLD``
     - 0
     - [17:0]
   * - 0x074
     - ``COLLAPSE_FRAMES``
     - 0
     - [15:0]
   * - 0x078
     - ``FWD_THRESHOLD``
     - 0x3FFFF
     - [17:0]
   * - 0x07C
     - ``FWD_FRAMES``
     - 0
     - [15:0]
   * - 0x080
     - ``TUNER_CTRL``
     - 0
     - [0] enable, [7:4] avg_log2
   * - 0x084
     - ``TUNER_SETPOINT``
     - 0
     - [17:0] phase
   * - 0x088
     - ``TUNER_DEADBAND``
     - 0
     - [17:0] phase
   * - 0x08C
     - ``TUNER_PULSE``
     - 0
     - [15:0] width, [31:16] interval, clocks
   * - 0x090
     - ``TUNER_MIN_AMP``
     - 0
     - [17:0]
   * - 0x094
     - ``CAPTURE_CTRL``
     - 0
     - [1:0] source (0 cavity, 1 forward, 2 drive, 3 vector sum), [7:4] decim_log2,
       [27:16] post_count
   * - 0x098
     - ``SEL_PHASE``
     - 0
     - [17:0] loop-phase offset, 2^18 per turn
   * - 0x09C
     - ``SEL_DELAY``
     - 0
     - [15:0] loop delay, 2^-8 frame
   * - 0x0A0
     - ``SEL_MIN_AMP``
     - 0
     - [17:0] detector units
   * - 0x0A4
     - ``SEL_AVG_LOG2``
     - 0
     - [3:0] tracker window of 2^n frame differences
   * - 0x0A8
     - ``SEL_WINDOW``
     - 0
     - unsigned 32-bit, ``SEL_FREQ`` units
   * - 0x0AC
     - ``SEL_TUNER_DEADBAND``
     - 0
     - unsigned 32-bit, ``SEL_FREQ`` units
   * - 0x0B0
     - ``FF_CTRL``
     - 0
     - [0] enable, [1] learn, [2] smooth
   * - 0x0B4
     - ``FF_ENTRY_LOG2``
     - 0
     - [2:0] frames per entry 2^n
   * - 0x0B8
     - ``FF_LENGTH``
     - 1
     - [10:0] entries played
   * - 0x0BC
     - ``FF_DELAY``
     - 0
     - [15:0] frames from pulse frame 0 to entry 0
   * - 0x0C0
     - ``FF_ADVANCE``
     - 0
     - [5:0] entries
   * - 0x0C4, 0x0C8
     - ``FF_GAIN_RE``, ``FF_GAIN_IM``
     - 0
     - signed 16-bit, 2^-12
   * - 0x0CC
     - ``FF_LEAK``
     - 0
     - [3:0], 0 is no leak
   * - 0x0D0
     - ``FF_LIMIT``
     - 0x1FFFF
     - [16:0] drive LSB
   * - 0x0D4
     - ``FF_ERR_LIMIT``
     - 0
     - [17:0] error LSB, 0 is no limit
   * - 0x0D8
     - ``VS_CTRL``
     - k
     - [2:0] leader, a channel of the build, reset the channel's own index k;
       [5:4] shift, 0 to 3
   * - 0x0DC
     - ``PULSE_CTRL``
     - 0
     - [0] enable, [1] capture (start a capture count at S0)
   * - 0x0E0
     - ``PULSE_DELAY``
     - 0
     - [15:0] frames from the fixed frame to segment 0

Four channel bank registers take only some values of the written word. A
write of any other value is refused as given under Access rules.

.. list-table:: Accepted values
   :header-rows: 1

   * - register
     - accepted values of the written word
   * - ``FF_ENTRY_LOG2``
     - 0 to 7
   * - ``FF_LENGTH``
     - 1 to 1,024
   * - ``FF_ADVANCE``
     - 0 to 63
   * - ``FF_LEAK``
     - 0 to 14

.. list-table:: Channel local registers (0x04100 + 0x400 k)
   :header-rows: 1

   * - offset
     - name
     - type
     - fields
   * - 0x100
     - ``CH_STATUS``
     - W1C
     - [0] trip, [1] rearm_refused, [2] ratio_refused, [3] capture_frozen,
       [4] tuner_limit, [5] sel_in_window, [6] ff_learned, [7] ff_dropped,
       [8] ff_refused, [9] vs_overflow, [10] group_trip, [11] rearm_group,
       [12] pulse_ended, [13] pulse_stopped, [14] pulse_refused,
       [15] capture_replaced
   * - 0x104
     - ``CH_IRQ_ENABLE``
     - RW
     - enables for ``CH_STATUS``
   * - 0x108
     - ``CH_STATE``
     - RO
     - [0] tripped, [1] established, [2] active mode bit 0, [3] capture
       frozen, [4] tuner moving, [5] ratio load pending, [6] active mode bit 1,
       [7] sel_valid, [8] sel_in_window, [10:9] vector-sum role (0 standalone,
       1 leader, 2 follower, 3 invalid)
   * - 0x10C
     - ``TRIP_CAUSE``
     - RO
     - [3:0] first cause, [7:4] all causes, bit 0 interlock, 1 collapse,
       2 forward, 3 group
   * - 0x110
     - ``TRIP_TIME_LO``
     - RO
     - timestamp of the trip [31:0], latches [63:32]
   * - 0x114
     - ``TRIP_TIME_HI``
     - RO
     - latched [63:32]
   * - 0x118
     - ``REARM``
     - ACT
     - [0] re-arm the channel
   * - 0x11C
     - ``CAPTURE_CMD``
     - ACT
     - [0] trigger, [1] re-arm the capture
   * - 0x120
     - ``CAPTURE_POINTER``
     - RO
     - [11:0] address before the next write, taken at the freeze
   * - 0x124
     - ``TUNER_STEPS``
     - RW
     - signed step count, a write loads it
   * - 0x128, 0x12C
     - ``CAV_AMP``, ``CAV_PHASE``
     - RO
     - latest cavity detector output
   * - 0x130, 0x134
     - ``FWD_AMP``, ``FWD_PHASE``
     - RO
     - latest forward detector output
   * - 0x138, 0x13C
     - ``DRIVE_I``, ``DRIVE_Q``
     - RO
     - latest drive, signed 18-bit
   * - 0x140
     - ``SEL_FREQ``
     - RO
     - signed 32-bit frequency estimate, 2^-32 turn per frame
   * - 0x144
     - ``FF_CMD``
     - ACT
     - [0] clear the feedforward table
   * - 0x148
     - ``FF_STATE``
     - RO
     - [2:0] state (0 idle, 1 delay, 2 play, 3 observation, 4 tail),
       [4] active half, [5] pending, [6] busy
   * - 0x14C
     - ``FF_COUNT``
     - RO
     - [15:0] accepted pulses, [31:16] learned pulses, both wrap
   * - 0x150
     - ``FF_CAUSE``
     - RO
     - cause bits of the last pulse, as listed under Adaptive feedforward
   * - 0x154, 0x158
     - ``VS_AMP``, ``VS_PHASE``
     - RO
     - latest detector output of the channel's vector-sum output
   * - 0x15C
     - ``PULSE_CMD``
     - ACT
     - [0] swap the pulse table halves at the next accepted trigger
   * - 0x160
     - ``PULSE_STATE``
     - RO
     - [1:0] state (0 idle, 1 delay, 2 segment), [13:8] segment, [16] active
       half, [17] valid, [18] pending, [19] busy
   * - 0x164
     - ``PULSE_COUNT``
     - RO
     - accepted pulse triggers, 32 bits, wraps

All other reset values are zero. All RO and W1C values are zero after reset,
except ``FF_STATE.busy`` and ``PULSE_STATE.busy``, which are set from clock 0
while the tables clear.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - shadow write in the clock of its bank's copy
     - accepted, the active bank takes the value from before the write
   * - shadow write while its bank is pending, other clocks
     - refused with ``pslverr_o``
   * - trip and commit in the same clock
     - both take effect, the committed values apply after re-arm, the DAC stays
       at zero
   * - clear and new event on one status bit in the same clock
     - the bit stays set
   * - re-arm while a trip source is active
     - an interlock input low or forward amplitude above threshold refuses the
       re-arm and sets ``rearm_refused``. A collapse does not, because the trip
       cleared the established flag. In a group leader a tripped follower
       refuses it and also sets ``rearm_group``; in a follower a group event
       in the re-arm clock starts a new trip
   * - capture freeze and host capture re-arm in the same clock
     - the freeze wins, the re-arm is ignored
   * - capture write and window read of the same buffer
     - never in the same clock, the read takes its fixed wait states
   * - capture trigger or trip while the capture counts or is frozen
     - ignored, except a trip on a pulse count or freeze, which replaces it
       (see Capture of a pulse)
   * - capture re-arm and trigger in the same clock
     - the buffer is re-armed, then the trigger starts a count, unless a freeze
       in that clock wins
   * - tuner stop condition during a step pulse
     - the pulse runs to its full width, no new pulse starts
   * - ``TUNER_STEPS`` write completing in the clock before the one whose
       ending edge counts a step
     - the count becomes the written value plus that step
   * - ``TUNER_CTRL.enable`` rising in the commit of a new ``TUNER_SETPOINT``,
       ``TUNER_DEADBAND`` or ``avg_log2``
     - the first window starts with the first frame after the copy clock and
       uses the new values only
   * - tuner bank commit while the tuner is enabled
     - a new setpoint or minimum amplitude applies to the windows from the
       first frame after the copy clock, and the window under way averages
       both setpoints. A new ``avg_log2`` or deadband applies from the next
       window
   * - ``ROT_START`` landing during a move
     - refused, ``rot_refused`` set, the move continues, the rest of the bank
       lands at the boundary given under Channel phase
   * - frequency commit during a move
     - the nominal word changes, the move continues with its latched
       parameters
   * - ratio-changing channel commit or synthesizer commit during hold with the
       PLL enabled
     - pending until the boundary where the synthesizer applies it after return
   * - hold entry during a rotator move
     - the move pauses. The entry boundary, the return boundary and every
       boundary between them apply no step and do not count towards
       ``ROT_INTERVAL``, and the count goes on from where it stopped
   * - hold entry during the preparation of a ratio load or a move start
     - the preparation is abandoned at the entry boundary and nothing of it
       applies. The commit stays pending and a new preparation begins in the
       slot after the return boundary
   * - hold entry on the boundary where a synthesizer commit, a ratio load or a
       move start would land
     - hold wins. Nothing of it lands at the entry boundary and the commit stays
       pending. A synthesizer commit lands one slot after the return boundary,
       a ratio load or move start after a new preparation. Control bank and
       same-ratio channel commits due at that boundary land
   * - the same commits after a PLL disable
     - applied at the synthesizer's next load boundary, because hold acts only
       while the PLL is enabled
   * - control bank commit during hold
     - lands at the next boundary
   * - invalid ratio
     - see the ratio validity table
   * - commit of a bank already pending
     - no further effect
   * - channel commit changing ratio or alignment while the active or the
       shadow mode is SEL, also the commit that leaves SEL
     - refused at the next slot boundary whatever the hold state,
       ``ratio_refused`` set, the active bank unchanged
   * - trip in the clock of a commit that enters or leaves SEL
     - both take effect, the DAC stays at zero, and after re-arm the committed
       mode runs from zero with the fresh SEL phase rules
   * - ``CH_CTRL`` write of the reserved mode value
     - refused with ``pslverr_o``, the shadow unchanged
   * - a new word and a rotator step or move start due at one boundary
     - both apply at that boundary, the invariant holds. A ratio load never
       meets a word change or a step, because it lands at a preparation
       boundary
   * - feedforward trigger in the clock of a trip, of a mode change away from
       I/Q or of a disabling commit (the first clock showing it)
     - refused (trip, mode) or ignored (disable). A pending half is dropped
       with that cause
   * - feedforward trigger in the clock of a commit's copy
     - the trigger samples the bank before the copy. A copy that changes the
       mode or clears ``FF_CTRL.enable`` then stops the new pulse in the next
       clock with that cause
   * - feedforward trigger in the clock of a clear command
     - refused, the clear runs
   * - feedforward trigger in the first clock of a table write's access phase,
       or during its wait states
     - the write is accepted when the channel is idle, and the trigger is
       refused
   * - feedforward trigger in the clock after the tail's last clock
     - accepted, the swap of a clean learning pulse applies
   * - trip, disabling commit or clear in the clock after a swap
     - the new pulse stops with that cause. The swapped table stays active
   * - host window read in the frame of a swap
     - an I word read before the swap edge returns the old table and latches
       its Q word, which the Q word read then returns
   * - feedforward trigger one frame before the shortest period
     - refused, ``ff_refused`` set, the running pulse goes on
   * - reset during a pulse
     - the pulse and any pending half are gone, the table is cleared again and
       ``FF_STATE.active_half`` is 0

The order of APB transfers against data-path events not listed here is free:
the data path samples active banks only, and active banks change only at slot
boundaries.

Internal interfaces
-------------------

Units exchange the packed types of ``ub_pkg``. Every stream between units has a
fixed position in the frame, and a valid strobe marks the clock in which a new
value is presented.

Carrier timing
~~~~~~~~~~~~~~

The front end registers the trimmed word for the ADC word of edge c at edge
``c + FRONTEND_DEPTH``. A channel's ratio NCO presents, in clock t, the sine and
cosine pair of the samples of the ADC word registered at edge
``t - CARRIER_LEAD``, so the mixers take data and carrier in the same clock.
The pair is that of the phase that ``ub_vsum`` selected (the channel's own, or
its leader's when it is a follower), which the ratio NCOs present one clock
ahead, so the selection register adds no clock.
The upconverter takes the same pair and the current drive in clock t and its
result reaches the DAC register at edge ``t + UPCONV_DEPTH``, which gives the
transmit lag ``TX_PHASE_LAG = CARRIER_LEAD + UPCONV_DEPTH`` clocks. The
synthesizer presents the PLL phase pair to the reference mixer with the same
lead.

Bank handshake
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - from
     - meaning
   * - ``*_active``
     - register file
     - active bank, changes only at the copy edge
   * - ``*_commit``
     - register file
     - high in the landing clock of a newly copied bank
   * - ``synth_shadow``, ``chan_shadow``
     - register file
     - shadow bank, frozen while pending
   * - ``synth_pending``
     - register file
     - synthesizer bank commit requested and not yet landed
   * - ``chan_load_req[k]``
     - register file
     - channel k pending with a ratio or alignment that differs from the
       active one, and neither its active nor its shadow mode is SEL
   * - ``synth_land``, ``chan_land[k]``
     - synthesizer
     - high in the last clock of a slot, the pending bank is accepted and
       applies at the edge that ends it. ``chan_land[k]`` is never high for a
       refused load
   * - ``chan_refuse[k]``
     - synthesizer
     - high in the last clock of a slot, the pending load of channel k is
       refused and its pending bit clears at the edge that ends it
   * - ``hold``
     - monitor
     - reference absent with ``pll_enable`` high, the synthesizer raises no
       land or refusal strobe at a boundary whose last clock sees it

The register file copies the control bank and every pending channel bank
without a ratio change at the end of each slot by itself. It copies the
synthesizer bank and ratio-changing channel banks only on the land strobes.

Frequency tracker outputs
~~~~~~~~~~~~~~~~~~~~~~~~~

``ub_freq_track`` sits in each ``ub_channel`` beside the controller and the
tuner, and takes the cavity detector output, the channel's active bank and the
fault manager's trip event.

.. list-table::
   :header-rows: 1

   * - signal
     - to
     - meaning
   * - ``freq_o``
     - controller, tuner, register file
     - ``SEL_FREQ``, signed, 2^-32 turn per frame
   * - ``valid_o``
     - tuner, register file
     - ``CH_STATE.sel_valid``
   * - ``done_o``
     - tuner
     - high for one clock, the first one in which ``freq_o`` and ``valid_o``
       show a completed window
   * - ``in_window_o``
     - register file
     - ``CH_STATE.sel_in_window``
   * - ``in_window_event_o``
     - register file
     - high in the clock whose ending edge raises ``in_window_o``

Feedforward table
~~~~~~~~~~~~~~~~~

``ub_ff_table`` sits in each ``ub_channel``. It takes the channel's active
``ff_bank_t``, the controller's loop error and clamp flags, and returns the
table value to the I/Q loop. Clocks below refer to loop frame m.

.. list-table::
   :header-rows: 1

   * - signal
     - from, to
     - meaning
   * - ``trigger_i``
     - top level
     - high in the accepting clock t, for every channel at once
   * - ``timing_i``
     - timer
     - loop timing, frame phase ``(c - 1) mod 4`` in clock c
   * - ``iq_mode_i``
     - channel
     - active mode is I/Q and the channel is not a follower
   * - ``mode_change_i``, ``ratio_change_i``
     - channel
     - high in the landing clock of a bank that changes the active mode, the
       follower role, pulsed operation, or the active ratio or alignment
   * - ``pulsed_i``
     - channel
     - the channel is in pulsed operation, level
   * - ``pulse_accept_i``, ``pulse_end_i``
     - pulse sequencer
     - its ``accept_o`` and ``end_o``
   * - ``trip_i``
     - fault manager
     - channel tripped, level
   * - ``hold_i``
     - reference monitor
     - hold, level
   * - ``clear_i``
     - register file
     - clear command, one clock, the clock after the write completes
   * - ``error_i``, ``error_valid_i``
     - controller
     - ``e(m)`` (``ff_error_t``), valid in clock ``4m + 21``
   * - ``clamp_i``, ``clamp_valid_i``
     - controller
     - clamp flags of the drive of frame m (``ff_clamp_t``), valid in clock
       ``4m + 29``
   * - ``value_o``
     - controller
     - table value for frame m (``ff_value_t``, zero outside play), registered.
       It holds the value of frame m in clocks ``4m + 24`` to ``4m + 27`` and
       changes at edges that end a clock of frame phase 3 (loop frame phase
       2), and at the edge ending the clock in which a stopping cause is seen,
       where it becomes zero. The controller takes I and Q in the clocks
       given under Table and drive
   * - ``stop_o``
     - controller
     - high in the clock in which a stopping cause is seen while a pulse
       runs, so the controller drops a component that it takes in that clock
   * - ``access_i``
     - register file
     - ``ff_access_t``, ``req`` high in the first clock a of a window access
       phase
   * - ``rdata_o``, ``refused_o``
     - register file
     - read data and write refusal, valid in clock ``a + 6`` and held until the
       next request
   * - ``status_o``, ``events_o``
     - register file
     - ``ff_status_t`` and ``ff_events_t``, events one clock each

The RAM is one port of 2,048 x 64 bits with one clock of read latency, and
each loop frame has four fixed slots by loop frame phase: 0 reads the entry played in
the coming frame, 1 reads the entry being learned, 2 writes the learned entry
(and the second half of a host write), 3 serves the host. The clear writes in
slots 0 to 2.

Pulse sequencer
~~~~~~~~~~~~~~~

``ub_pulse_seq`` sits in each ``ub_channel`` beside the feedforward table and
is laid out as a unit with its RAM, as ``ub_ff_table`` is. It takes the
channel's active ``pulse_bank_t`` and presents the playing segment to the
controller. Frame n below is clocks ``4n + 1`` to ``4n + 4``.

.. list-table::
   :header-rows: 1

   * - signal
     - from, to
     - meaning
   * - ``timing_i``
     - timer
     - loop timing, frame phase ``(c - 1) mod 4`` in clock c
   * - ``bank_i``
     - register file
     - ``pulse_bank_t`` of the active channel bank
   * - ``follower_i``
     - channel
     - the channel is a follower in this clock
   * - ``mode_change_i``
     - channel
     - the channel's mode-change strobe (new active mode, follower role or
       pulsed operation)
   * - ``trip_i``
     - fault manager
     - channel tripped, level
   * - ``trigger_i``
     - top level
     - high in the accepting clock t, for every channel at once
   * - ``swap_i``
     - register file
     - swap command, one clock, the command clock
   * - ``accept_o``
     - feedforward table
     - high in a clock t in which the trigger is accepted
   * - ``end_o``
     - feedforward table
     - high in the clock of a ``pulse_ended`` or ``pulse_stopped`` event
   * - ``hold_o``
     - controller, upconverter trip gate, capture drive source
     - the loop is held: the channel is in pulsed operation, and no segment
       plays or a stopping cause is seen
   * - ``playing_o``
     - controller
     - a segment plays, from S0 to E, and the ramp takes ``segment_o``
   * - ``segment_o``
     - controller
     - ``pulse_setpoint_t`` (targets and steps) of the playing segment, zero
       when none plays. It changes only at edges ending a clock of frame
       phase 0 (loop frame phase 3), so after a stop it keeps its value to
       the end of that frame
   * - ``flags_o``
     - ``ub_vsum``
     - ``pulse_flags_t`` of the channel's own pulses: in pulsed operation
       (zero on a follower), a segment playing, its ``collapse`` and
       ``tuner`` flags, which fall with ``playing`` at a stop, and the
       capture trigger (high in clock S0 of a pulse that took the capture
       option)
   * - ``access_i``
     - register file
     - ``pulse_access_t``, ``req`` high in the first clock a of a window
       access phase
   * - ``rdata_o``, ``refused_o``
     - register file
     - read data and write refusal, valid in clock ``a + 5`` and held until
       the next request
   * - ``status_o``, ``events_o``
     - register file
     - ``pulse_status_t`` and ``pulse_events_t``, events one clock each, in
       the deciding clock (t, E or the stop clock) like ``accept_o`` and
       ``end_o``. ``refused_o`` is low after a read

The RAM is one ``ub_ram_sp`` of 256 x 64 bits with one clock of read latency
(``RM_IHPSG13_1P_256x64_c2_bm_bist`` for synthesis, the wrapper's own model in
simulation), addressed ``{half, segment, word}``. Loop frame phases 0 and 1
read the two words of the next segment, or take two writes of the clear, and
phases 2 and 3 serve the host, a read or the two writes of a landing. The
output of every read is registered before use.

The channel passes the flags that ``ub_vsum`` returns for it (its own, or its
leader's when it is a follower) to the fault manager, the tuner and the
capture. ``ub_fault_mgr`` takes them and a ``leave_group_i`` strobe (the first
clock after the channel stops being a follower), lines the ``collapse`` flag
of frame n up with the cavity detector output of clock ``4n + 34`` and keeps
the established flag clear. Its ``ramp_settled_i`` is the controller's
``amp_settled_o``, a register of the setpoint ramp that is high in clock t when
the ramped amplitude equalled the active ``SP_AMP`` in clock t - 1, and it
qualifies the cavity detector output of the same clock t. ``ub_tuner`` lines
the ``tuner`` flag of frame n up with the forward detector output of clock
``4n + 36``. ``ub_capture`` takes the capture trigger as a pulse trigger and
reports ``capture_replaced``. ``ub_chan_ctrl`` holds its loop on ``hold_o`` as on
``follower_i`` and takes the ramp's target and steps from ``segment_o`` in
frames that start with ``playing_o`` high. The channel's pulsed operation is
the ``pulsed`` flag that ``ub_vsum`` returns for it, so a follower's follows
its leader's. Its change joins the mode-change strobe of ``ub_channel``, and
the level goes to the feedforward table as ``pulsed_i``. The upconverter's
trip gate and the capture drive source take ``hold_o`` as they take the
follower role.

Vector sum
~~~~~~~~~~

``ub_vsum`` sits in ``ub_llrf`` with ``NUM_CHANNELS`` as its parameter. Every
output is a function of its inputs in the same clock, except the two
registered ones marked below. m is a frame, t any clock.

.. list-table::
   :header-rows: 1

   * - signal
     - from, to
     - meaning
   * - ``leader_i[k]``, ``shift_i[k]``
     - register file
     - ``VS_LEADER`` and ``VS_SHIFT`` of channel k's active bank
   * - ``cav_iq_i[k]``, ``cav_valid_i``
     - channel k
     - cavity DDC output ``z_k(m)``, valid in clock ``4m + 19`` (all channels
       at once)
   * - ``sum_iq_o[k]``, ``sum_valid_o``
     - channel k
     - registered: ``y_k(m)``, valid in clock ``4m + 20``; a follower gets its
       group's sum
   * - ``overflow_o[k]``
     - register file
     - registered with ``y``: a component of ``y_k(m)`` saturated and k is not
       a follower, one clock
   * - ``phase_next_i[k]``
     - channel k's ratio NCO
     - ``carrier_phase_t``, the top phase bits it will hold in clock t + 1
   * - ``carrier_phase_o[k]``
     - channel k's ``ub_sincos`` pair
     - registered: in clock t + 1, ``phase_next_i`` of k's group leader as in
       clock t
   * - ``role_o[k]``
     - channel k, register file
     - ``vs_role_e`` of clock t
   * - ``trip_i[k]``, ``trip_event_i[k]``
     - channel k's fault manager
     - trip latch, and trip start (high in the trip clock of a new trip)
   * - ``group_trip_o[k]``
     - channel k's fault manager
     - the group source: in a leader, any current follower's ``trip_i``; in a
       follower, ``trip_event_i`` of another member as in clock t - 1
       (``ub_vsum`` registers the events); zero otherwise
   * - ``rearm_block_o[k]``
     - channel k's fault manager
     - k is a leader and a current follower's ``trip_i`` is high
   * - ``gate_o[k]``
     - channel k's upconverter trip gate
     - k is a follower, or k is a leader and a current follower's ``trip_i`` is
       high
   * - ``pulse_i[k]``
     - channel k's pulse sequencer
     - ``pulse_flags_t`` of k's own pulses
   * - ``pulse_o[k]``
     - channel k
     - ``pulse_i`` of k's group leader in the same clock, k's own when k is
       not a follower

The channel passes ``y`` to the controller as its measurement (``cav_iq_i``
and ``cav_polar_i`` of ``ub_chan_ctrl`` carry ``y`` and its detector output,
clock ``4m + 35``) and its own cavity detector output, clock ``4m + 34``, as
``own_polar_i``. ``ub_chan_ctrl`` and ``ub_ff_table`` take the loop timing of
``ub_timer``. The controller's trip input stays the fault manager's latch, and
its ``follower_i`` holds it as a trip does. The upconverter's trip gate takes
the latch ORed with ``gate_o``. ``ub_fault_mgr`` takes ``group_i`` (the group
source) and ``rearm_block_i``, and reports ``group_trip_event_o`` and
``rearm_group_o``. ``ub_tuner`` takes ``follower_i`` and then works as in a
locked mode. ``ub_capture`` takes ``y`` as source 3.
