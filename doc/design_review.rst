Design review
=============

The table below holds every failing case found in the design reviews and in
the verification of the block, with its severity, the fix (or the reason there
is none) and what covers it. The cases are concrete and timed to the
clock: operations meeting on the same state, limits and budgets, errors and
mode changes in mid-operation. Target names are the make targets of the
repository.

Severity is high for a case that breaks a requirement in normal operation
(lost lock or alignment, a runaway loop, a timing or latency budget that cannot
close), medium for a case that needs a rare combination of events or costs a
budget we can recover elsewhere, low for a case that misses a bound of the
specification for a moment at a change of mode, with no loss of lock,
protection or data, and note for a constraint with nothing to fix.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 6 7 29 29 29

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - DR-1
     - high
     - The reference is lost (or never comes up) while the committed
       ``MON_HIGH`` is above the real reference power. Return is never
       declared, and the corrected threshold, a trim or a PLL disable sat in
       one global bank that waited for hold to end. Only a reset got the block
       out.
     - The global settings were split. The control bank (PLL enable, loop
       gains, monitor, trims) lands at the next slot boundary in any hold
       state. Only the synthesizer bank and channel commits that change a
       ratio wait for the end of hold, and hold acts only while the PLL is
       enabled.
     - ``test-regfile`` commits the control bank in hold with the PLL
       enabled and sees it land, holds the synthesizer bank until hold ends,
       and defers nothing once the PLL is disabled. ``test-monitor`` holds
       off the return while ``MON_HIGH`` is above the reference power and
       returns once it is corrected. ``test-top-dropout-edge-small`` sets
       ``MON_HIGH`` above the real reference, corrects it during hold and sees
       the return, and disables the PLL in hold.
   * - DR-2
     - high
     - A 1/5 channel of a 23.06 MHz base runs at 4.612 MHz. Its mixing image
       at -9.224 MHz is only about 10 dB down after the CIC, which puts about
       33% amplitude ripple on every cavity and forward sample. The
       floating-point model shows the same ripple, so a comparison against the
       model alone would pass.
     - Three complex compensator taps per input, programmed by the host to
       correct the CIC droop and to place a zero on the folded image. The
       compensator keeps its 4-clock stage.
     - ``test-ddc`` runs a 4.612 MHz carrier with taps (1, 0, 0) and
       requires the ripple the model predicts, then with image-nulling taps
       requires a steady output against the ideal value.
   * - DR-3
     - high
     - A channel commit changes the ratio from 1/1 to 2/1 together with new
       loop-phase gains. The gains took effect at a frame boundary and the NCO
       load some slots later (500 us later during hold), so the loop ran with a
       loop phase that did not match its carrier and could run away.
     - Commits land only on slot boundaries. A channel commit that changes the
       ratio or alignment lands whole on the boundary where the NCO load takes
       effect.
     - ``test-regfile`` copies a ratio-changing channel bank only on the
       land strobe and a same-ratio commit at the next boundary.
       ``test-synth`` checks that each channel runs the ratio of its landed
       bank from the land boundary and compares every sample with the exact
       model. ``test-top-pll-lock-small`` and ``-large`` reload one channel's
       alignment under lock and check that only that channel moves.
   * - DR-4
     - high
     - A ratio load while the PLL changes ``F`` every slot needs the new
       ``S``, the load phase and possibly a rotator quotient inside one
       16-clock slot. That is 110 to 163 quotient steps, 7 to 11 dependent
       steps per clock, which does not close at 80 MHz.
     - Before a load or a rotator start the synthesizer keeps the applied
       ``F`` and pauses the rotator for up to 8 slots, and spreads the
       divisions over them. The divider does at most 4 quotient steps per
       clock.
     - ``test-synth`` runs 10 million clocks of random loads, moves and
       word changes against the exact model and fails if the word is kept
       outside hold for longer than a preparation (4 slots, as the
       specification gives). ``formal-rational`` checks the
       invariant at a 4-bit phase to a depth of 48 clocks with free stimulus
       and of 67 clocks for a second load with fixed ratios. The divider rate
       at 80 MHz is checked by slow-corner synthesis of both builds
       (``make synth``) and by the layout of ``ub_ratio_nco`` at both corners
       (``make pnr-ub_ratio_nco``), which meet the clock, not by a test.
   * - DR-5
     - high
     - Two CORDIC iterations per clock need two dependent 20-bit add/subtracts
       in one clock, which fails at the slow corner. With one iteration per
       clock and an upconverter that waited for a frame boundary, the
       amplitude/phase latency came to 69 clocks against a limit of 64.
     - The vectoring CORDIC runs 14 iterations at one per clock (15 clocks).
       Polar to I/Q is a ``ub_sincos`` lookup and a 3-stage amplitude multiply
       (8 clocks), and the upconverter applies a drive when it arrives.
     - ``test-top-latency-small`` and ``-large`` measure both modes
       against 32 and 64 clocks and require the large build to equal the small
       one. ``test-ddc`` checks the DDC timing and ``test-ctrl`` the controller
       and polar to I/Q latency.
   * - DR-6
     - high
     - A running channel trips and its field decays below the collapse
       threshold. The field had been established, so the collapse still counts
       as an active source and every re-arm is refused for good.
     - A trip clears the established flag. Re-arm looks only at the interlock
       input and the forward amplitude.
     - ``test-fault`` clears the established flag with a trip, re-arms
       after a collapse, and refuses re-arm only for a low interlock or a high
       forward amplitude. ``formal-trip`` proves that a trip falls only on a
       re-arm with the interlock high and the forward amplitude within its
       threshold. ``test-top-trip-rearm-small`` and ``-large`` re-arm after a
       collapse with the cavity still empty and expect the re-arm to be
       accepted.
   * - DR-7
     - medium
     - The pickup rings down for several frames before loss is declared, and
       the loop filter takes those frames in. The plan restored ``F`` but let
       changes through only while hold was low, so the NCOs kept the corrupted
       word for the whole dropout. A 1 kHz error over 500 us is half a turn,
       which slips a 1/5 channel by 72 degrees at re-lock.
     - Hold entry is one update at the first slot boundary after loss. It
       switches ``P``, ``B`` and every channel to a consistent set of word and
       steps saved ``HOLD_HISTORY`` slots earlier, and everything stays frozen
       until return.
     - ``test-pll`` checks that the integrator freezes in hold and is
       restored at the entry boundary from ``HOLD_HISTORY`` slots back.
       ``test-synth`` checks that hold entry switches to the word saved that
       many slots before and that nothing moves until return. ``test-pll``
       also runs reference frames in flight when hold rises or falls and
       checks that none of them changes the integrator.
       ``test-top-dropouts-1-small`` to ``-5-small`` run 50 dropouts at
       1/1, 2/1 and 1/5 and require every channel back within 1 degree of
       its relation.
   * - DR-8
     - medium
     - A trip and a commit switching I/Q to amplitude/phase mode land in the
       same clock. The bumpless load wrote a 0.8 FS drive into the integrator
       after the trip had cleared it, so the first drive after re-arm was
       0.8 FS into an empty cavity.
     - While tripped, integrators and ramps are held at zero on every clock,
       and this overrides a bumpless load. Both modes restart from zero after
       re-arm.
     - ``test-ctrl`` trips the channel in the clock of a commit to
       amplitude/phase mode, and requires zero integrators while tripped and
       after re-arm, a ramp from zero and a zero DAC word.
       ``test-top-trip-mode-small`` and ``-large`` trip on the copy edge of a
       mode switch in both directions and check the zero drive and the
       open-loop start after re-arm.
   * - DR-9
     - medium
     - An I/Q-mode channel's phase setpoint is moved by 180 degrees. Ramping I
       and Q separately passes through zero field and can trip the collapse
       detector.
     - Setpoints are amplitude and phase in both modes. They ramp the shorter
       way round and are turned into I/Q off the critical path.
     - ``test-ctrl`` moves the phase by half a turn and requires the
       setpoint magnitude to stay within 0.1% and the move to go the negative
       way. ``test-top-ramp-small`` and ``-large`` repeat it in the closed
       loop.
   * - DR-10
     - medium
     - After a switch from amplitude/phase to I/Q mode the first I/Q drives
       reach the upconverter while older amplitude/phase drives are still in
       the deeper pipeline, so for about three frames there are two drives per
       frame.
     - Every drive carries the tag of the mode that produced it, and drives of
       the old mode are dropped.
     - ``test-ctrl`` checks the mode tag of every drive against the mode
       of its frame and the drive step at both switches.
       ``test-top-mode-switch-small`` and ``-large`` and
       ``test-top-hold-ap-small`` and ``-large`` check the DAC step across
       switches under load.
   * - DR-11
     - medium
     - The large build is about 350,000 to 450,000 cells. A synthesizer that
       holds every channel's NCO and sine generators is about 75,000 cells,
       too large to lay out as one unit.
     - Each channel's ratio NCO and sine generators are placed in its
       ``ub_channel``. The layout runs unit by unit from one configuration and
       SDC.
     - The RTL has this structure (``ub_channel`` holds
       ``ub_ratio_nco`` and its two ``ub_sincos``). ``make pnr`` lays out the
       units one at a time, and every unit routes with no DRC violation, no
       negative slack at either corner and a netlist within the cell limit of
       one layout (Timing at the slow corner, section Layout).
       ``make equiv`` proves each routed unit equal to its RTL.
   * - DR-12
     - medium
     - About 14 million top-level clocks (10 million for the ratio test and 50
       dropouts) take one to two hours in an event-driven simulator, against a
       ten-minute test target.
     - The ratio test runs on the synthesizer bench. Long top-level runs are
       compiled and split across seeds, and every test has a clock budget in
       the test plan.
     - ``test-synth`` runs the 10 million clock ratio test as a
       compiled Verilator run and a short run in the simulator. Every
       top-level test has a clock budget in the test plan.
   * - DR-13
     - note
     - The trip path (two synchronizer flops, fault latch, DAC gate) uses all
       4 clocks of its budget.
     - Nothing to fix. No register may be added on that path, and a test must
       measure it at the limit.
     - ``test-fault`` measures the interlock path at the limit (trip
       latched by start edge + 2, DAC at zero from start edge + 3) and the
       internal sources. ``formal-trip`` proves the interlock latency and that
       a trip holds until re-arm. ``test-top-trip-small`` and ``-large``
       measure every source at the ports, with the interlock edge on either
       side of the clock.
   * - DR-14
     - high
     - A second reference loss during re-lock freezes a frequency word that
       is still moving, because the history reaches back only a few slots.
       A subharmonic channel then loses its alignment.
     - History sets are saved only after ``|D|`` has stayed within
       ``PLL_LOCK_THRESHOLD`` for ``HOLD_QUALIFY`` frames, and hold restores
       the last saved set.
     - ``test-pll`` checks that the integrator and the word are restored
       from the same saved set, chosen by the synthesizer's rule.
       ``test-synth`` loses the
       reference during re-lock and checks the word restored.
       ``test-top-dropout-spark-small`` and ``-large`` lose the reference a
       second time while the PLL is still about 120 degrees off and require
       the held word from the settled loop and every channel, the 1/5 one
       included, back on its relation.
   * - DR-15
     - high
     - Hold entered just after a ratio change restores steps that were
       computed for the old ratio.
     - A ratio load discards every history set saved before the load began,
       for all channels, so the sets left hold only steps of the new ratio.
     - ``test-synth`` enters hold after ratio loads and compares every
       sample with the exact model, which keeps only steps of the new
       ratio. ``test-top-dropout-ratio-small`` enters hold within three
       slots of 2/5 and 3/4 loads and checks the new ratio's steps in hold
       and the exact relation after return.
   * - DR-16
     - medium
     - Shadow writes while a commit is pending can mix new settings into a
       ratio load that is already being prepared.
     - A shadow write to a pending bank is refused with ``pslverr_o``. The
       one exception is the clock of the copy, where the write is accepted and
       lands after the copy.
     - ``test-regfile`` refuses a shadow write to a pending bank with
       ``pslverr_o``, accepts one in the copy clock and checks every active
       bank against its model on every clock. ``formal-commit`` proves the
       copy atomic and the shadow writable only outside a pending commit or
       in its copy clock. ``test-top-apb-small`` and ``-large`` repeat both
       writes at the ports.
   * - DR-17
     - medium
     - A commit that changes only the frequency word repeats the last rotator
       move.
     - ``ROT_START`` clears itself, a move latches its parameters when it
       starts, and every other synthesizer commit leaves the rotator alone.
     - ``test-regfile`` checks that ``ROT_START`` reads zero once its
       commit has landed and that no other field moves with it.
       ``test-synth`` latches a move only on a commit with ``ROT_START``,
       counts its steps and refuses a start during a move.
       ``test-top-rotator-small`` and ``-large`` run moves, a refused second
       start and ``rot_done`` at the ports.
   * - DR-18
     - high
     - In amplitude/phase mode a clamped phase integrator stalls the loop after
       the phase has moved far enough in one direction.
     - The phase integrator and the phase output wrap modulo a full turn.
       Clamps act on the amplitude only.
     - ``test-ctrl`` moves the amplitude/phase setpoint past half a
       turn, where a clamped signed integrator would stop, and compares
       integrators and drives with the model, which wraps modulo a turn.
       ``test-ctrl-phase-wrap`` closes the loop through a cavity with a path
       shift of 0 and 170 degrees, moves the setpoint by 120 degrees five
       times forward and seven times back with the limits at half scale, and
       requires the cavity phase within 0.5 degree of each setpoint.
   * - DR-19
     - medium
     - With a resonant phase difference near 180 degrees, averaging wrapped
       phases gives a mean near zero, and the tuner detunes the cavity.
     - Each frame's error (difference minus setpoint) is wrapped before the
       average.
     - ``test-top-tuner-half-turn-small`` and ``-large`` hold the phase
       difference wobbling across 180 degrees with the setpoint there and
       require no step.
   * - DR-20
     - medium
     - ``MON_LOW`` is set above ``MON_HIGH`` and a steady reference lies
       between them. Loss is declared, every frame counts towards return,
       and the next frame declares loss again, so the PLL sits in hold almost
       all the time, with an interrupt pair every ``MON_DEBOUNCE`` + 1
       frames.
     - A loss needs a power below ``MON_LOW`` and not above ``MON_HIGH``.
       Thresholds set the wrong way round then give no hysteresis, but a
       steady reference never cycles.
     - ``test-monitor`` draws inverted thresholds at random.
       ``test-top-dropout-edge-small`` inverts the thresholds around a locked
       reference and requires no loss, no hold and an unchanged
       ``DROPOUT_COUNT``, then recovers a full dropout under them.
   * - DR-21
     - medium
     - A channel trips and its field decays. The tuner keeps averaging the
       meaningless phase of the empty cavity, and after the re-arm its stale
       decision steps a tuned cavity away from resonance.
     - A forward frame seen while tripped or below ``TUNER_MIN_AMP`` clears
       the averaging window and the decision.
     - ``test-tuner`` sees no pulse from errors taken during a stop.
       ``test-top-tuner-stop-small`` and ``-large`` trip and re-arm a tuned
       cavity and require no step.
   * - DR-22
     - note
     - After a re-arm with nothing written, ``CAPTURE_POINTER`` at the freeze
       depended on whether the trigger came in the re-arm write or later.
     - The pointer is the address before the next write, so it reads 4095
       after a reset or re-arm with nothing written, in either order.
     - ``test-top-capture-host-small`` and ``-large`` freeze in both orders
       under source 3.
   * - DR-23
     - note
     - A reference frame reaches the PLL in clock t, the monitor decides on
       its power at t + 6 and its loop filter update is at t + 7. The budget
       has no slack, and one more register on the power path would let the
       frame that declares a loss update the integrator.
     - Nothing to fix. No register may be added on that path without moving
       the filter update.
     - The assertions ``a_power_before_update`` and ``a_loss_frame_frozen``
       (``ub_ref_pll``) and ``a_absent_on_decision`` (``ub_llrf``) run in
       every simulation. ``test-pll`` runs the monitor on the PLL's own power
       and checks the integrator across the loss frame.
   * - DR-24
     - high
     - The host writes the first word and sets ``CTRL.pll_enable`` in one
       commit. The reference power stays near zero until the word applies, so
       hold rises when the control bank lands and defers the synthesizer bank
       for ever.
     - Hold acts only once the reference has been present in a clock with
       the PLL enabled, since the PLL was last enabled. Before that an absent
       reference only freezes the loop filter.
     - ``test-monitor`` checks the arming. ``test-top-dropout-reset-small``
       starts with word, ratios, monitor and PLL enable in one commit, and
       ``test-top-dropout-edge-small`` re-enables the PLL while the
       reference is away.
   * - DR-25
     - medium
     - The specification left the latency of each capture source free. A test
       could not name the word written for the trigger frame, so a post count
       one word long or short in every case passed the capture tests.
     - The specification gives the write edge of each source and counts the
       words written at edges after the trigger clock (Capture, sections
       Source latency and Counted words).
     - ``test-top-capture-latency-small`` and ``-large`` trigger every source
       at decimations 2^0 and 2^2, by host and by trip, on and one clock
       before a write edge. They require the trigger frame's word at
       ``CAPTURE_POINTER - CAPTURE_POST_COUNT`` and exactly the post count
       after it, and fail with any latency one clock or one frame off or a
       post count one word off.
   * - DR-26
     - medium
     - ``TUNER_STEPS`` could not be set, so the host could not align it with
       the motor at a reference mark. A load that replaced the count outright
       would lose a step counted at the load edge.
     - A write loads the count one clock after it completes, through a
       register that keeps the bus ports off every channel's step counter. A
       step counted at the load edge is added to the written value. Partial
       strobes are refused as for every register.
     - ``test-tuner`` loads in the counting clock, the clock before and the
       clock after, up and down, and wraps from 0x7FFFFFFF up and from
       0x80000000 down. ``test-regfile`` checks the load strobe, its value and
       refused partial writes. ``test-top-apb-small`` and ``-large`` load and
       read back through the bus. The assertions ``a_load_plus_step`` and
       ``a_count_on_step`` (``ub_tuner``) run in every simulation.
   * - DR-27
     - medium
     - The capture source is the drive and the channel trips. A trip stops the
       drive stream, so the post count does not advance while the channel
       stays tripped. ``capture_frozen`` never rises, and after the re-arm the
       new drives fill the rest of the count and overwrite the oldest words.
     - While the channel is tripped, and after the re-arm until the first new
       drive, the drive source offers a zero word in the drive clock of every
       frame. A count started by a trip thus ends while the channel is
       tripped, and the record holds one word per frame. With the fix of
       DR-28 no drive formed before the trip is presented after it, so every
       drive after the trip ends the fill.
     - The assertions ``a_capture_drive_in_slot``,
       ``a_capture_drive_every_frame`` and ``a_capture_fill_zero``
       (``ub_channel``) run in every simulation. A simulation probe outside the
       suite, on both builds and without the fix of DR-28, tripped channels
       in I/Q mode, in amplitude/phase mode and with a switch to
       amplitude/phase while tripped. Each buffer froze 24 frames after the
       trip with the channel tripped and held zeros for the frames after the
       trip, after drives that matched the model (I/Q mode) or were non-zero
       (amplitude/phase mode). After a capture re-arm and a channel re-arm it
       held zeros up to the first new drive and the model's drives from it,
       one word every 4 clocks. The same probe failed on the design before
       the fix. ``test-top-capture-drive-trip-small`` and ``-large`` trip in
       every phase against the drive clock in both modes and at two
       decimations, and check the zero fill, a count that ends while tripped,
       a count running through the re-arm and a post count of 0.
   * - DR-28
     - medium
     - A trip of one or two clocks is followed at once by a re-arm. The trip
       cleared neither the loops' output registers, nor the amplitude/phase
       conversion, nor the upconverter's products. The DAC showed the last
       drive before the trip for up to 3 clocks after the re-arm, and a drive
       formed before the trip could still be presented up to 8 clocks after
       it, although recovery must ramp from zero.
     - A trip clears the valid bits of every drive in flight: the loops' output
       valids, the conversion's valid pipeline (drives and setpoints) and a
       3-bit flag that holds the DAC register at zero until the products
       behind the upconverter's input register are refilled. The wide data
       registers are left alone, and the path from the trip to the DAC
       register keeps its single gate, so DR-13 still holds. The DAC and the
       drive record are zero from the trip to the first drive formed from a
       frame after the re-arm.
     - ``test-ctrl`` trips for one clock with the re-arm in the next, in every
       frame phase of I/Q mode and in six clocks of amplitude/phase mode, some
       with a drive in the conversion. It checks that no drive is presented
       and the DAC stays at zero from the trip until the first new drive
       reaches it, and that the integrators start from zero. It failed with
       108 errors on the design before the fix. The assertions
       ``a_trip_drops_drive`` (``ub_ctrl_iq``, ``ub_ctrl_ap``),
       ``a_trip_drops_drives`` (``ub_chan_ctrl``), ``a_valid_latency``
       (``ub_polar_to_iq``) and ``a_trip_flushes_products`` (``ub_upconv``)
       run in every simulation. ``test-top-trip-rearm-small`` and ``-large``
       drop the interlock for one clock and re-arm in the latch clock, in
       each frame phase of both modes with the cavity input removed. They
       check the DAC at zero up to the first new drive and the drives after
       it against a ramp from zero. The small build failed 20 checks on the
       design before the fix.
   * - DR-29
     - medium
     - One commit raises ``TUNER_CTRL.enable`` and brings a new
       ``TUNER_SETPOINT``, and its copy clock is the clock of a forward frame.
       That frame's error is formed with the old setpoint, but the window
       logic runs a clock behind the error, saw the enable high and took the
       frame as the first of the first window. The first window thus averaged
       one stale error, which gave a step inside the deadband or a first step
       one window late, and it took its length from the bank of the clock
       after the frame. A deadband landing up to four clocks after a window's
       last frame also applied to that window's decision, and a frame that
       came in the last clock of a trip was taken as a clear one.
     - A frame uses the active bank of the clock in which its forward detector
       output comes. The enable and trip of that clock are registered with the
       error, and a frame that came with the enable low is left out. Each
       window samples ``avg_log2`` and ``TUNER_DEADBAND`` in the clock of its
       first frame. The specification gives this rule and the outcome of
       a commit while the tuner is enabled, where a new setpoint or minimum
       amplitude applies from the next frame and a new length or deadband from
       the next window, with two rows in the table of requests that meet.
     - ``test-top-tuner-deadband-enable-small`` and ``-large`` failed 19 of 481
       and 34 of 804 checks on the design before the fix.
       ``test-tuner`` lands the enable with a new setpoint in a forward frame's
       copy clock for windows of 1, 4 and 16 frames, a deadband in the clock of
       a window's first frame, a setpoint in mid-window and a frame in the last
       clock of a trip, and it failed with 7 errors on the design before the
       fix. The assertions ``a_window_frame_enabled``,
       ``a_window_frame_untripped``, ``a_window_bank_of_first_frame`` and
       ``a_frame_gap`` (``ub_tuner``) run in every simulation.
   * - SEL-1
     - medium
     - In SEL at +2 kHz with q = 5 the host changes the alignment from 0 to 2.
       The carrier phase jumps by 2/5 turn at the landing, the tracker window
       that was not cleared reads -5.8 kHz, the tuner steps the wrong way for
       two windows, and a cavity 8 kHz off can read +0.2 kHz and set
       ``sel_in_window``. A change from 1/1 to 2/1 at a 33 MHz base puts the
       cavity 33 MHz off the carrier, outside the DDC band, and the field
       collapses.
     - A channel commit that changes the ratio or the alignment is refused
       while the active or the shadow mode is SEL, so also in the commit that
       leaves SEL. The register file refuses it at the next slot boundary
       whatever the hold state, sets ``ratio_refused`` and keeps the active
       bank. It never raises the load request, so the synthesizer neither
       prepares the load nor keeps its word for it. The host changes the ratio
       in a locked mode.
     - ``test-top-sel-ratio-refuse-small`` and ``-large`` refuse the three
       forms and the alignment change from 0 to 2 at q = 5 at the next
       boundary, with the DAC relation unchanged and no ratio load pending,
       land same-ratio commits into and out of SEL, and refuse one during a
       reference dropout. ``test-regfile`` checks the three forms, also in
       hold, against its register model and that the load request never
       rises. The assertions ``a_no_load_in_sel``, ``a_sel_refuse_no_copy``
       and ``a_sel_refuse_keeps_active`` (``ub_regfile_bank_chan``) run in
       every simulation.
   * - SEL-2
     - medium
     - After reset the estimate is 0, so with no field ``sel_in_window`` is
       already set. The host enters SEL on a cavity 200 kHz off and hands over
       at once, because the window stays cleared until the field rises and the
       bit still reads 1. Waiting for an edge instead hangs when the cavity
       starts inside the window.
     - An estimate-valid bit is cleared by reset and by every window clear and
       set by each completed window. ``sel_in_window`` requires it, the valid
       bit is readable in ``CH_STATE``, and the SEL tuner decides only on a new
       estimate. ``sel_in_window`` is also low outside SEL, so the estimate
       near zero of a locked mode does not keep setting its status bit. It
       falls with the valid bit at every clear and is held low in the clock
       of a mode change, because the valid bit shows the locked mode's
       estimate until the edge after the copy, and that estimate would
       otherwise raise it, its status bit and ``irq_o`` in the clock of a
       change into SEL.
     - ``test-top-sel-window-poll-small`` and ``-large`` poll ``CH_STATE``
       from the clock after the copy edge on a cavity 200 kHz off and inside
       the window, and require the valid and in-window edges at the
       specified clocks. They failed in the clock after the copy on a design
       that raised ``sel_in_window`` in the clock of a change into SEL.
       ``test-freq-track`` checks the valid bit and ``sel_in_window`` clock by
       clock against the tracker rules, and failed 547 checks after trips and
       empty frames on a design whose ``sel_in_window`` fell one edge after
       the valid bit. ``test-tuner`` decides once per completed window. The
       assertions
       ``a_no_in_window_at_mode_change``, ``a_in_window_needs_valid`` and
       ``a_valid_from_window`` (``ub_freq_track``) run in every simulation.
   * - SEL-3
     - low
     - An amplitude/phase channel holds a cavity 30 degrees off resonance.
       Entering SEL makes the first drive the cavity phase plus
       ``SEL_PHASE``, a 30-degree step, 52% of the drive vector, against the
       bound of a bumpless switch.
     - The loop-phase offset starts at the phase of the last drive minus the
       cavity phase and moves to ``SEL_PHASE`` by at most
       ``RAMP_PHASE_STEP`` per frame, so the first SEL drive continues the
       last drive of the old mode.
     - ``test-top-sel-entry-iq`` and ``sel-entry-ap`` (both builds) enter SEL
       from each locked mode with the cavity 30 degrees off resonance and keep
       the drive step within the bumpless bound. ``test-ctrl`` switches
       between SEL and both locked modes, once 27 degrees off resonance, and
       checks every SEL drive phase against its own model of the rules. The
       assertion ``a_offset_step_bound`` (``ub_ctrl_sel``) runs in every
       simulation.
   * - DR-30
     - medium
     - A channel is left in I/Q mode with no field after reset. Its tracker
       runs in every mode and, with noise above ``SEL_MIN_AMP``, completes
       windows of random phase steps. SEL is entered, and the delay term turns
       the stale estimate into a random loop phase until the first SEL window
       completes. The field fell from 3,259 to 672 during the start, and the
       time to 90% spread by channel up to past the model's time plus 10%.
     - The delay term is zero while the valid bit is clear. A mode change
       clears it, so SEL runs without the delay term until its own first
       window completes.
     - ``test-top-sel-start-up-small``, ``sel-start-down-large`` and
       ``sel-detune-step`` (both builds) failed on the design before the fix.
   * - DR-31
     - medium
     - A channel in I/Q mode forms drives of zero, so a first commit into SEL
       on an empty cavity is an entry, not a fresh start. Its offset started
       from the last drive's phase minus the phase of the noise, and with a
       ramp step of 64 SEL ran off resonance for about 5,000 clocks with the
       estimate swinging by 300 kHz.
     - An entry frame that is not live has no cavity phase to continue from
       and takes ``SEL_PHASE`` for the offset and the held phase, as a fresh
       frame does.
     - ``test-ctrl`` enters SEL on frames that are not live and checks
       ``SEL_PHASE``, and ``test-top-sel-start-up`` and ``sel-start-down``
       start from an empty cavity in I/Q mode.
   * - DR-32
     - medium
     - With the vector-sum stage a bank lands in the clock in which the I/Q
       loop reads its measurement. The frame measured in the clock before
       still clamps its drive and writes its integrators after that edge, so
       it took the old gains with the new ``OUT_LIMIT`` and ``INT_LIMIT``. A
       limit lowered from full scale to 40,000 clamped a drive of -85,933 of
       that frame to -40,000. The controller bench's checker, written from
       the pipeline, agreed with it.
     - The I/Q loop copies ``KI`` and ``OUT_LIMIT`` in loop phase 0 and
       ``INT_LIMIT`` in phase 2, and passes both limits through a second copy
       a frame later, so every part of a frame uses the bank of the clock that
       reads its measurement.
     - ``test-ctrl`` takes every field of a frame's bank from that clock and
       commits limits and gains in loop phase 3 while the drive is clamped
       and the integrators wind.
   * - DR-33
     - medium
     - The amplitude/phase loop took its gains two clocks after the detector
       output and its limits six and eight clocks after it, and SEL read
       ``SEL_MIN_AMP`` four clocks after its other fields, so a bank landing
       between those clocks ran one frame on two banks. With an amplitude
       error of 20,000 and a phase error of 24,000, a landing that raised
       ``AP_KI_PHASE`` from 0 to 2,048 reached the phase integrator of the
       frame before it, and the phase error carried into every later frame.
       In SEL a landing that lowered ``OUT_LIMIT`` from 90,000 to 50,000
       clamped the three frames before it to the new limit.
     - Every field that an amplitude/phase or SEL frame uses comes from the
       bank active in clock ``4m + 31``, where SEL reads its offset fields.
       The loop samples the fields there and carries copies to the
       multiplies and the clamps. The first frame of a new mode runs on the
       bank before the commit, and the specification says so.
     - ``test-ctrl`` lands a bank at every slot across amplitude/phase and
       SEL frames in flight, and ``test-top-bank-split-small`` and
       ``-large`` check every captured drive against the model run with one
       bank per frame, with mixed-bank expectations shown to fail.
   * - AFF-1
     - high
     - One-frame entries, length 1,000, advance 4 and smoothing, triggered
       every 1,006 frames. Entry 999 learns from the error of entry 1,004, and
       its smoothing, multiply, leak, clamp and write end about three frames
       after the last observation frame. A channel that already reads idle
       then accepts a trigger, plays two old entries and then the swapped
       table, and its learner writes into the half being played. A host write
       in the gap is lost at the swap.
     - Every pulse ends with a fixed tail of 8 frames in which the learning
       ends, and a trigger in any phase of a pulse, the tail included, is
       refused. The specification gives the shortest trigger period. The last
       learning write comes in the second tail frame.
     - ``test-top-ff-period`` (both builds) triggers at the shortest period
       and one frame below it. ``test-ff-table`` triggers at the period, one
       frame before it and in the tail's last clock. ``a_pulse_length`` and
       ``a_active_half_read_only`` (``ub_ff_table``) run in every simulation.
   * - AFF-2
     - high
     - After reset both halves are zero. The host writes a 1,000-entry table
       into the active half and commits a length of 500 with learning. After
       one learned pulse the other half is active, entries 500 to 999 read
       zero, and a later length of 1,000 plays zeros where the host had
       written a table.
     - Host writes land in both halves. Entries at and above the length are
       neither learned nor kept equal, so a host that lengthens the pulse must
       write or clear the added entries first, as the specification says.
     - ``test-top-ff-host-table`` (both builds) writes 1,000 entries, learns
       with a length of 500 and reads every written entry from both halves.
   * - AFF-3
     - high
     - The clear after reset writes one entry per frame in the host slot for
       2,048 frames. A window read 100 frames in either stalls the APB port
       for about 97 us or stops the clear, against fixed wait states in every
       state.
     - The clear writes in the three pulse slots, three words per frame, and
       leaves the host slot to the host. Reads while busy return zero, and the
       clear ends within 683 frames.
     - ``test-top-ff-reset-clear`` (both builds) reads the window during the
       clear at 6 wait states and refuses triggers until busy falls.
       ``test-ff-table`` reads all 2,048 words after every clear.
       ``a_clear_covers_table`` (``ub_ff_table``) runs in every simulation.
   * - AFF-4
     - high
     - At entry 400 of a learning pulse a commit clears ``FF_ENABLE`` and
       stops the pulse. None of the drop causes applies, so the half-written
       other half swaps in and a later enable plays a mix. A ratio or
       alignment change landing in I/Q mode mid-pulse is learned as clean in
       the same way.
     - Every stop before the normal end drops the pulse. Disable and ratio
       change have cause bits of their own.
     - ``test-top-ff-disable`` and ``ff-ratio`` (both builds) land each mid-
       pulse and check the cause, the dropped event, that nothing is pending
       and that the table is unchanged. ``test-ff-table`` raises every cause
       in every pulse phase.
   * - AFF-5
     - medium
     - The host reads entry k's I word in the frame before a swap and its Q
       word in the frame after it, and gets the two halves of different
       tables.
     - Reading the I word latches the Q word from the same RAM read, and the
       Q word read of that entry returns the latch.
     - ``test-top-ff-swap-read`` (both builds) reads across a swap.
       ``test-ff-table`` checks 428 reads paired across swaps.
   * - AFF-6
     - medium
     - A leak by arithmetic shift with 8 fraction bits and ``FF_LEAK`` 10
       never moves entries from 0 to +1,023 LSB, always moves negative ones
       and biases a noisy table about 2 drive LSB high.
     - The leak term is rounded with halves away from zero, and the table has
       14 fraction bits, as many as the largest ``FF_LEAK``.
     - ``test-top-ff-leak`` (both builds) checks every entry of small positive
       and negative values and exact halves after one learned pulse at leak 10
       and 14. ``test-ff-table`` runs every leak from 0 to 14.
   * - AFF-7
     - medium
     - Beam loading needs more drive than the output clamp allows.
       Anti-windup holds the integrator, but every pulse still adds the gain
       times the error to the table up to ``FF_LIMIT``, and when the beam
       drops the cavity is overdriven for many pulses.
     - The controller passes per-frame clamp flags, kept per entry until its
       update, and an update does not move a component further in the
       direction in which its drive was clamped.
     - ``test-top-ff-clamp`` (both builds) keeps the table within the model's
       range with the rule (largest entry 4,356 at most against 50,528 in
       the model without it) and recovers within the model's bound.
       ``test-ff-table`` checks 882 clamp-flag holds bit-exact.
   * - AFF-8
     - medium
     - The collapse trip counts 20 frames. A spark 5 frames before the end of
       observation becomes a trip about 15 frames after a swap at the pulse
       end, so the table has learned the collapse and kicks at the end of the
       next pulse after re-arm.
     - A clean pulse leaves its half pending, and the swap is applied when
       the next trigger is accepted. A trip, hold, mode change, disable, clear
       or ratio change before then drops the pending half.
     - ``test-top-ff-collapse-late`` (both builds) declares the collapse trip
       after the pulse end and checks that the next pulse plays the old table.
       ``test-top-ff-trip`` trips in the accepting clock and after a swap.
   * - VS-1
     - high
     - A group of two cavities, each pickup scaled for the sum, the leader in
       I/Q mode with the sum at setpoint A. The host commits SEL, whose
       amplitude path used the own cavity, so the measurement halves, the
       error steps by A/2 and the loop drives every cavity to twice its field.
       On the handover back to I/Q mode the phase setpoint was loaded from the
       own cavity while the sum includes a follower still off resonance, and
       the output goes to its clamp.
     - In a group the SEL amplitude loop takes the amplitude of the sum, and
       the ramped phase setpoint is loaded from the phase of the sum. Only the
       drive-phase tracking, the frequency tracker and the ``SEL_MIN_AMP`` test
       stay on the own cavity, whose detector output the controller holds one
       clock to meet the sum's.
     - ``test-top-vs-sel`` (both builds) builds a group whose leader pickup
       reads half the sum, turned 30 degrees, enters SEL from both locked
       modes and hands over to both, with every drive step within the mode
       switch bound and every member's field within 2% of ``SP_AMP``.
       ``test-ctrl`` gives the own cavity and the sum different values in SEL
       and checks which one each path reads.
   * - VS-2
     - high
     - Channel 1 is tripped and the host commits it as a follower of a
       standalone, running channel 0. No trip event occurs, so channel 0 is
       not tripped, but its trip gate ORs channel 1's trip and holds its DAC
       at zero. Its integrator winds to the clamp, and when channel 1 is
       re-armed the DAC steps to the clamped drive with no leader re-arm,
       ramp, cause, timestamp or capture freeze. The same happens when a
       follower trips in the clock before its membership lands.
     - The leader's group source is a level, high while any current follower
       is tripped. Followers keep an event source, so they can be re-armed one
       at a time, and the leader's re-arm is refused while a follower is
       tripped.
     - ``test-top-vs-join-tripped`` (both builds) commits a tripped channel as
       a follower and sees the leader latch with cause group at the first
       clock of the membership, and repeats it with the follower's trip on the
       copy edge. ``test-top-vs-rearm`` re-arms the leader first (refused,
       ``rearm_group`` set) and then the followers and the leader.
       ``formal-group`` proves the leader's trip and DAC zero and the refused
       re-arm at two channels with the membership free.
   * - VS-3
     - medium
     - Large build, a group of six, each cavity's taps scaled by 1/6 so that
       the sum fits. A member at -20 dBFS gives about 2,180 LSB at the DDC
       output, and rounding alone moves its phase by up to 0.019 degree, which
       with the detector's own error exceeds the 0.02 degree of the
       requirements. Trips, tuner, capture and readback all lose about 2.6
       bits.
     - The taps carry only the relative calibration. ``ub_vsum`` adds the
       members at full width and applies the leader bank's ``VS_SHIFT`` (0 to
       3, rounded half up) before saturating, in the same registered stage.
     - ``test-top-vs-detector`` (both builds) checks a follower's own stream
       with calibration taps to 0.02% of full scale and 0.02 degree, at six
       levels from 0.11 to 0.95 of full scale. It runs with no synthesizer
       word, so every carrier stands at its alignment phase and the inputs are
       constant words. A running carrier is checked only to the 10% of
       ``vs-loop``.
       ``test-top-vs-shift`` checks shifts 0 to 3 with exact halves and the
       saturation boundaries, and the overflow event, on the captured sum.
   * - PUL-1
     - high
     - Flat tops rise above the collapse threshold, so the first pulse set the
       established flag and nothing in pulsed operation cleared it. A host
       that then left pulsed operation from idle started the CW loop from zero
       field with the flag set, and the collapse source tripped after
       ``COLLAPSE_FRAMES``, long before the ramp filled the cavity. A change
       to SEL, leaving during a fill or a decay, and every follower of a
       leader that leaves pulsed operation did the same.
     - The established flag is not used in pulsed operation and is held clear
       there, and the first clock after the channel leaves pulsed operation or
       a group clears it. Until it is next set, a frame above the threshold
       sets it only once the controller's ramp has reached ``SP_AMP``
       (DR-34).
     - ``test-top-pulse-trip`` (both builds) leaves pulsed operation from
       idle, in a fill, on a flat top and in both decays, starts CW with no
       trip and times the flag against the ramp (DR-34), and reads
       ``CH_STATE.established`` as 0 on every flat top. ``test-fault`` checks
       the flag on entry to and exit from pulsed operation and a group.
   * - PUL-2
     - high
     - With the pulse length in a bank field apart from the table, a table of
       12 segments swapped in with a commit of the new length let a trigger
       between the two landings play the new table without its last two
       segments, or the old half with two segments it never held. No order of
       host writes avoided it.
     - The length belongs to the table: every segment has a ``last`` flag and
       the half swaps whole at an accepted trigger. Both halves are cleared
       after reset, and a duration of zero, which only the clear leaves, ends
       a pulse.
     - ``test-top-pulse-swap`` (both builds) writes and swaps a table of a new
       length during every running pulse at the shortest period and checks
       that every pulse plays exactly one table whole. ``test-pulse-seq``
       checks zero-duration ends, ``last`` and segment 63 against the integer
       model, and ``formal-pulse`` proves the active half steady from an
       accepted trigger to the end of its pulse.
   * - PUL-3
     - medium
     - With the pulse capture option on, pulse 1 froze the buffer, and a spark
       in a later pulse, before the host had read and re-armed it, tripped
       the channel with no post-mortem record.
     - A pulse freeze holds only until a capture re-arm or a trip. A trip
       restarts writing, freezes on its own count and sets
       ``CH_STATUS.capture_replaced``. Trip and host freezes hold until
       re-arm.
     - ``test-top-pulse-capture`` (both builds) captures one whole pulse and
       then trips a later one, and checks the replaced record and the status
       bit. ``test-capture`` and ``formal-capture`` cover the freeze rules.
   * - PUL-4
     - medium
     - ``PULSE_DELAY`` 0, a swap pending and a trigger accepted late in a
       frame: the two reads of segment 0 and its output register did not
       fit before the next frame boundary, so segment 0 started a frame
       late for some arrival phases or came from the old half.
     - Segment 0 starts ``PULSE_DELAY`` + 1 frames after the trigger's frame
       boundary. The fixed frame holds the swap and the first read whatever
       the arrival phase.
     - ``test-top-pulse-latency`` (both builds) times the first frame of
       segment 0 and the first DAC word for each of the four arrival phases,
       ``PULSE_DELAY`` 0 and 1,000, in every channel. ``test-pulse-seq``
       checks every swap at a trigger against the integer model.
   * - PUL-5
     - medium
     - A spark collapsed the field 10 frames before the end of a flagged flat
       top with a collapse count of 20. The first unflagged decay frame reset
       the run, no trip was declared, and the feedforward half that learned
       the collapse swapped in at the next trigger.
     - A run starts only in a flagged frame, with the flags lined up with the
       detector sample of their frame, and a started run completes through
       unflagged frames unless the amplitude recovers. A normal decay never
       starts a run.
     - ``test-top-pulse-trip`` (both builds) collapses the field late in a
       flagged segment and sees the trip in the decay, trips a pulse that
       never fills on its flagged frames, and runs normal decays, idle and
       the delay without a trip. ``test-fault`` checks the alignment and the
       run rules.
   * - DR-34
     - medium
     - A host left pulsed operation while an unflagged decay played, with the
       field still above the collapse threshold. The CW loop started from
       zero, the field was above the threshold in the first CW frame, so the
       established flag was set at once, and the decay then tripped the
       channel on collapse.
     - After the channel leaves pulsed operation or a group, and until the
       established flag is next set, a cavity detector output above the
       threshold sets the flag only if the ramped amplitude equalled the
       active ``SP_AMP`` in the clock before it. The setpoint ramp registers
       that compare for the fault manager (``amp_settled_o``). A loop that
       takes over a fill or a decaying field then counts no collapse run
       while its ramp brings the field up, and a channel that holds its
       field, which never crosses the threshold from below, is protected once
       the ramp has settled. An accepted re-arm of a tripped channel ends the
       wait, except a re-arm in the clock of leaving.
     - ``test-top-pulse-trip`` (both builds) leaves pulsed operation from
       idle, in the fill, on the flat top and in both decays. In the
       unflagged decay the field falls through the threshold while the ramp
       climbs. It reads ``CH_STATE`` and ``CAV_AMP`` in turn from the landing
       and checks that there is no trip, that the flag reads clear up to the
       detector output two clocks after the step that brings the ramp to
       ``SP_AMP``, as the table and ``RAMP_AMP_STEP`` give that step, and that
       it reads set from a frame later. ``test-fault`` checks the wait clock
       by clock against its reference: no set while the ramp is unsettled, a
       set by a settled frame, the end of the wait at a re-arm and none at a
       re-arm in the clock of leaving. ``formal-trip`` proves that in the wait
       only a settled frame or a re-arm sets the flag and that such a frame
       does set it. ``test-ctrl`` checks ``amp_settled_o`` in every clock
       against the ramp, which it checks against its model.
   * - DR-35
     - medium
     - A commit that changed ``CH_CTRL.mode`` and ``avg_log2`` from 2 to 3
       landed inside a tuner window. The mode-change strobe came in the clock
       of a forward frame and restarted the window, so that frame was the
       first of the new window, but the window fields were latched only for a
       frame that came with the count already at zero. The new window ran
       four frames on the old length and its first pulse rose 16 clocks early.
       A new ``TUNER_DEADBAND`` applied a window late in the same way, so a
       deadband raised from 100 to 200 against an error of 150 still stepped.
       A change of the follower role or of pulsed operation did the same.
     - The fields are also latched for a forward frame whose clock restarts
       the window, which covers the strobe and the enable, the only restarts
       that can come in the clock of a frame.
     - ``test-tuner`` lands the strobe of each kind and the enable in each
       clock of a frame with new fields and checks the first pulse against
       its window model. ``test-top-tuner-mode-fields``, ``-pulsed`` and
       ``-follower`` (both builds) change the mode, pulsed operation and the
       role inside a window with a new ``avg_log2`` or ``TUNER_DEADBAND`` and
       time the first step. ``a_window_bank_of_first_frame`` (``ub_tuner``)
       runs in every simulation.
   * - DR-36
     - note
     - A pulsed channel with ``PULSE_DELAY`` D of 1 to 3 and an
       ``FF_DELAY`` of 0 to D plays its first feedforward entries while the
       loop is held. The DAC stayed zero in those frames and carried the
       right entries from segment 0, but ``a_table_i_in_sum`` and
       ``a_table_q_in_sum`` (``ub_ctrl_iq``) failed, because they compared
       the sum's table component with the table value without the hold that
       zeroes it.
     - Both assertions expect zero after a clock of hold or of another mode.
       No other assertion rests on the table staying idle while the loop is
       held.
     - ``test-top-pulse-ff-early`` (both builds) runs D of 1 to 3 with every
       ``FF_DELAY`` from 0 to D + 2 and checks every DAC word of segment 0.
   * - DR-37
     - medium
     - A host left pulsed operation while a segment and a feedforward pulse
       played in I/Q mode. The mode-change strobe stopped the feedforward
       pulse, but the loop was neither held nor in another mode, so the sum
       still took the table's I component of that clock. The first drive
       after the landing added ``T_k,I`` to an integrator that the load had
       given it already, a step of about ``T_k,I``. The end of an RF pulse
       past which a feedforward pulse still played took the component in the
       same way, though the hold dropped that drive.
     - The table gives its stop to the controller (``stop_o``), and the sum
       drops the component taken in the clock of any stop.
     - ``test-top-pulse-ff-exit`` (both builds) leaves pulsed operation with a
       table playing and checks the drive after the landing. ``test-ff-table``
       checks ``stop_o`` in every clock against its model, with every cause
       in every pulse phase.
   * - DR-38
     - medium
     - In the same case the switch loads both I/Q integrators, but the loop
       stays in I/Q mode and its frames in flight run on. The frame whose I
       write fell in the landing clock lost that write to the load, and its Q
       write two clocks later, formed from an integrator read before the load,
       replaced the Q load, so once the table stopped the Q drive stepped by
       the whole ``T_k,Q``. The load also took the drive presented before that
       frame's, although that frame's drive reached the DAC after it, so
       where the table entry changed between the two frames the first drive
       after the load stepped by the difference of two entries.
     - The load takes the drive of the frame in flight, and that frame's Q
       write is dropped too, so every frame that reads its integrators after
       the landing reads the last drive before it in both components.
     - ``test-top-pulse-ff-exit`` (both builds) leaves pulsed operation in
       each loop frame of a slot with the table ending on the first and on
       the second frame of an entry, and bounds the step of both components
       at the DAC. ``test-ctrl`` requires the load to be the drive of the
       frame in flight and the first frame after the landing to read it in
       both components. ``a_switch_loads_next_drive`` and
       ``a_switch_q_load_kept`` (``ub_ctrl_iq``) run in every simulation.
   * - DR-39
     - medium
     - The specification said that a move start committed in slot s is
       prepared at s + 2 to s + 5, with a running move paused there. A start
       committed while a move ran whose last step fell at s + 2 or later was
       instead landed at s + 2 and refused, with no pause. The boundary after
       a preparation, where no new preparation begins, was not stated, so a
       start committed in slot t + 4 behind a ratio load of slot t was
       expected at t + 10 and landed at t + 11.
     - No change to the design, which never holds a running move or a new
       word for a start that will be refused. The specification states both
       rules under Channel phase.
     - ``test-top-rot-prep-small`` and ``-large`` run eleven cases against a
       running move and behind a ratio load and check every slot's
       ``ROT_STATE``, ``COMMIT``, ``STATUS`` and word, and the steps and word
       at the DAC. M128 and M129 are killed by it.
   * - DR-40
     - medium
     - The specification did not say whether a tuner decision still in its
       pipeline survives a mode, role or pulsed-operation change or the
       enable going low. A host that changes mode just after a window ends
       could not tell whether the motor would step once more. It also said
       that a forward frame in a commit's copy clock uses the old bank, but no
       forward frame comes in a copy clock.
     - No change to the design. The specification states that a change or
       an enable low in clock c + 4 or earlier leaves the window without a
       decision and that no pulse starts in a clock that shows either, and it
       gives the forward frames' clocks instead of the copy-clock case.
     - ``test-tuner`` moves a mode change, a role change and the enable low
       through every clock from c - 4 to c + 10 of a deciding window, with a
       step and a turn, and checks every pulse start, turn and
       ``TUNER_STEPS`` value and the next window.
       ``test-top-tuner-pulse-copy`` (both builds) checks the decision in
       flight at the ports for a mode change and a disable.
   * - DR-41
     - medium
     - The specification said that no tuner pulse starts in a clock that
       shows a mode change or the enable low, but never tied the clock in
       which a pulse starts to the clock in which ``tuner_step_o`` first
       shows it, nor named the ``TUNER_PULSE`` that a pulse started in a copy
       clock takes. Read as the first clock that shows the pulse, the rule
       forbids the pulse that the design shows in the landing clock of a mode
       change (large build, width 2, interval 5, mode change at edge 5471,
       pulse from clock 5472).
     - No change to the design. A pulse or direction change that starts in a
       clock shows from the next, a first one starts in clock c + 5, and each
       start takes its width and the interval after it from the bank of its
       clock, so a pulse started in a copy clock keeps the earlier
       ``TUNER_PULSE``. The SEL decision clock is given the same way.
     - ``test-top-tuner-pulse-start``, ``tuner-pulse-copy`` and
       ``tuner-pulse-width`` (both builds) compare both ports in every clock
       with a model of these rules, with starts in and around the copy clock
       of a mode change, a disable and a new ``TUNER_PULSE``.
       ``test-top-sel-tuner-start`` pins the SEL start to clock 4m + 39.
   * - DR-42
     - medium
     - The specification placed the tuner's amplitude stop in the clock of
       the latest cavity amplitude and the PLL's disable in the clock that
       shows ``pll_enable`` low. The design registers both: a raised
       ``TUNER_MIN_AMP`` landing in clock L still lets a pulse start in L, and
       after a disable landing in clock 16j the word of slot j + 1 still
       carries the correction read in clock 16j. ``tuner-amp-start`` failed 12
       of 299 checks and ``pll-freq-read`` 2 of 19 on both builds against
       that wording.
     - No change to the design, whose behaviour meets the requirements. The
       specification states the registered amplitude test (a cavity frame
       whose output comes in clock 4n + 34 stops starts from clock 4n + 36, a
       new ``TUNER_MIN_AMP`` from the clock after its landing clock) and the
       clock of the correction that a slot's word takes.
     - ``test-top-tuner-amp-start``, ``tuner-trip-start`` and
       ``pll-freq-read`` (both builds) hold the stops and the word to those
       clocks.
   * - DR-43
     - medium
     - Several rules named clocks loosely. "Copy clock" and "the clock a bank
       lands" were used without a definition, the bank landing clock of a
       synthesizer commit was not stated, the rule for a ``COMMIT`` completing
       in the last clock of a slot read as if it held for every bank, and the
       table of vector-sum requests said that a trigger on a follower is
       always refused, while the trigger rules ignore it in a channel whose
       feedforward is disabled, as the design does.
     - No change to the design. The specification defines the copy edge,
       copy clock, landing clock and trip clock and uses them throughout,
       gives the landing at slot s + 2 of a synthesizer commit made in slot
       s, limits the last-clock rule to the banks that copy at the next
       boundary and gives both cases of the follower trigger.
     - ``test-top-commit-edge-control``, ``-synth``, ``-channel``,
       ``-again``, ``-race`` and ``-move``, ``ratio-load-edge``,
       ``ratio-refused-edge`` and ``vs-ff-disabled`` (both builds) time every
       landing, refusal and trigger to its clock.

Sources
-------

Most rows come from reviews, in which the reviewers worked concrete cases
through a plan or the specification. Every failing case found there led to a
change of the plan or the specification that removes it.

- DR-1 to DR-13 come from the review of the architecture plan before any RTL
  was written, by reviewers who had only the requirements and the plan, and
  DR-14 to DR-19 from a second pass over the revised plan.
- DR-20 to DR-24 come from a review of the specification's rules for the
  reference monitor, capture and tuner when those units were built (DR-24
  through the dropout tests), and DR-25 to DR-27 from a review of the capture
  source latencies and the loadable step count.
- SEL-1 to SEL-3 come from a review of the self-excited mode before its
  design, by one reviewer who had the requirements, the plan and the released
  specification.
- AFF-1 to AFF-8, VS-1 to VS-3 and PUL-1 to PUL-5 come from reviews of
  adaptive feedforward, vector-sum control and pulsed operation before their
  design, each by one reviewer who had the requirements and the plan.

The other rows come from the verification of the design. DR-28 came from a
probe of a short trip, DR-29 from a failing top-level tuner test, DR-30 from
failing top-level SEL tests and DR-31 from a case that a SEL test avoided by
its settings. DR-32 came from mutant M78, which survived the controller bench,
DR-33 from a case listed among the known issues of release 1.3 and DR-34 from
a failing top-level pulse test. DR-35 came from a tuner assertion that failed
in random runs, DR-36 from controller assertions that failed on a legal pulsed
feedforward case, and DR-37 and DR-38 from a check of the other assertions on
that case. DR-39 came from a slot-by-slot probe of the specification's
preparation rule, and DR-40 from a case that the tuner bench avoided. DR-41
came from a port-level case of a tuner pulse at a copy edge, DR-42 from the
top-level tests that pin the amplitude stop and the applied word, and DR-43
from a reading of the specification's clock terms and from the
``commit-edge`` tests.

The feature reviews also worked through the cases below and found no fault
in them.

- For adaptive feedforward, the span of 1,024 entries from one to 128 frames,
  four RAM slots per frame at one-frame entries, one three-stage multiplier
  for the complex gain in a four-clock frame, the unchanged I/Q latency with
  the table value in the integrator term, and the room for the drive word and
  the plan's 8 fraction bits in each half of a 64-bit entry (AFF-6 gives the
  table 14 fraction bits).
- For vector-sum control, the membership rule with invalid and out-of-build
  values and two groups at once, a follower's trip latch reaching the
  leader's DAC in clock 4 through the OR, re-arming the followers first,
  feedforward refusing triggers on followers and dropping pulses on a group
  trip, the leader's oscillator taken from its next phase, hold, ratio and
  rotator changes reaching the whole group through the leader's oscillator,
  the sign of a saturated error, the amplitude/phase latency and the register
  file and layout unit sizes.
- For pulsed operation, two sequencer reads and two host clocks per frame with
  one-frame segments back to back, the two-word segment and the 256 x 64 RAM,
  the table window in the address map, the feedback latencies and the 4-clock
  trip path, SEL refused together with pulsed operation, feedforward taking
  only the sequencer's triggers and dropping at the end of an RF pulse, a
  trigger in the clock of a trip, a swap during a running pulse, a reference
  hold and a mode change in mid-pulse, followers taking the leader's segment
  flags, and a held frame between pulses at the shortest period.
