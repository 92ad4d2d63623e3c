Timing at the slow corner
=========================

The block runs on one clock of 80 MHz (12.5 ns). We synthesize every build
and unit at the slow corner of IHP SG13G2 (1.08 V, 125 C) with the technology
LEF, and registers keep their own polarity. Every run is constrained by the
shared ``syn/ub_llrf.sdc``:

- clock ``clk_i`` at 12.5 ns with 0.25 ns of setup uncertainty;
- a quarter of the period (3.125 ns) of external delay on every input and
  every output, as if the neighbouring unit launched and captured on the
  same edge;
- inputs driven by ``sg13g2_buf_4`` and outputs loaded with 20 fF.

A quarter of the period is a fair budget at a unit boundary, because most
units register their outputs and the wire between two units takes most of it.
Inside a whole build these paths run register to register, so the whole-build
run is the final judge.

Two slack figures
-----------------

Synthesis reports two figures:

- The estimate slack counts the wires, the clock tree and the port buffers
  that layout will add. Synthesis sizes the netlist against it.
- The netlist slack is static timing of the synthesized netlist with an ideal
  clock, wires by fan-out and no repair. The make targets print it and fail
  when it is negative.

Synthesis trades any time that the estimate leaves over for area. Left to do
so, it built the 48-bit accumulators, the slice multiplies and the controller
sums as ripple chains that the estimate passed and the netlist missed by up
to 3.1 ns, with several hundred failing endpoints in each build. The synthesis
script therefore aims at 80% of the period and lengthens register-to-register
paths by a tenth (the setting is in ``tools/synth.tcl``). A smaller aim gave
the same netlist, and a derate alone or a looser aim left the large build
further behind. Together with the changes to the ratio NCO, the divider, the
upconverter and the lookup, the setting costs 1.3% of area in the small build
and 1.2% in the large one.

The aim also shortens the budget of the paths from a register to an output
port. The register file's read path from its registered address to
``prdata_o`` cannot reach the aimed budget, and it is the latest path of the
large build's estimate, but it meets the clock. Of the register file's
inputs, only the access strobes (``psel_i``, ``penable_i``) and ``rst_ni``
still pass from port to port, each through a few gates into ``pready_o``,
``pslverr_o`` and ``prdata_o``.

Results
-------

Area is the cell area in um². Slacks are in ns. "Before" is the design
without any of the changes of the next section and without the synthesis
setting. "Setting" adds the setting and the changes to the ratio NCO, the
divider, the upconverter and the lookup. "After" adds the changes to the
controller, the register file and the compensator, and the units added to the
design between the two runs. Each whole-build row comes from
``make synth-ub_llrf_small`` or ``make synth-ub_llrf_large``, which took about
half a minute and one to two minutes on eight threads of a loaded machine.

.. list-table::
   :header-rows: 1

   * - build
     - cells
     - area
     - estimate slack
     - netlist slack
     - total negative slack
     - worst netlist path
   * - ``ub_llrf_small`` before
     - 360,534
     - 6,628,172
     - -0.16
     - -2.780
     - -637.3
     - ``u_nco.rem_even_q[0]`` to ``u_nco.theta_even_q[47]`` in channel 2
   * - ``ub_llrf_small`` setting
     - 367,652
     - 6,714,991
     - 1.07
     - -0.131
     - -0.7
     - ``u_cav_ddc.u_comp.tap_q[31]`` to ``u_sin_im.partial_q[2][25]`` in
       channel 1
   * - ``ub_llrf_small`` after
     - 374,967
     - 6,821,830
     - 2.33
     - 0.669
     - 0.0
     - ``drive_turn_q`` to ``u_polar_to_iq.u_sincos.lookup_q[62]`` in
       channel 2
   * - ``ub_llrf_large`` before
     - 667,513
     - 12,502,275
     - -0.73
     - -3.114
     - -2,179.5
     - ``u_nco.rem_even_q[0]`` to ``u_nco.theta_even_q[47]`` in channel 0
   * - ``ub_llrf_large`` setting
     - 680,060
     - 12,647,816
     - -0.55
     - -0.625
     - -12.9
     - ``u_ctrl.phase_q[1]`` to ``u_ctrl_iq.raw_q[41]`` in channel 0
   * - ``ub_llrf_large`` after
     - 696,142
     - 12,887,211
     - 1.76
     - 0.293
     - 0.0
     - ``u_ramp.ramp_q[18]`` to ``u_polar_to_iq.u_sincos.lookup_q[62]`` in
       channel 4
   * - ``ub_llrf_small`` release 1.1
     - 390,017
     - 7,056,484
     - 2.35
     - 0.643
     - 0.0
     - ``drive_turn_q`` to ``u_polar_to_iq.u_sincos.lookup_q[5]`` in
       channel 0
   * - ``ub_llrf_large`` release 1.1
     - 726,640
     - 13,356,075
     - 1.59
     - 0.105
     - 0.0
     - ``u_polar_to_iq.valid_q[3]`` to ``u_polar_to_iq.high_high_q[19]`` in
       channel 4
   * - ``ub_llrf_small`` release 1.2
     - 435,330
     - 9,225,345
     - 2.03
     - 0.436
     - 0.0
     - ``u_synth.pll_odd_q[29]`` to ``u_synth.u_sincos_odd.lookup_q[64]``
   * - ``ub_llrf_large`` release 1.2
     - 817,838
     - 17,702,815
     - 0.96
     - 0.061
     - 0.0
     - ``u_polar_to_iq.valid_q[3]`` to ``u_polar_to_iq.high_high_q[19]`` in
       channel 0
   * - ``ub_llrf_small`` release 1.3
     - 444,091
     - 9,338,596
     - 2.08
     - 0.215
     - 0.0
     - ``u_ctrl.drive_turn_q`` to ``u_polar_to_iq.u_sincos.lookup_q[52]`` in
       channel 0
   * - ``ub_llrf_large`` release 1.3
     - 838,002
     - 17,967,699
     - 0.65
     - -0.046
     - -0.046
     - ``u_polar_to_iq.scaled_operand_q[3]`` to ``u_polar_to_iq.low_high_q[20]``
       in channel 3
   * - ``ub_llrf_small`` release 1.3.1
     - 450,318
     - 9,452,220
     - 2.00
     - 0.702
     - 0.0
     - ``rst_ni`` to ``u_ff_table.position_q[16]`` in channel 2
   * - ``ub_llrf_large`` release 1.3.1
     - 850,211
     - 18,163,504
     - 0.69
     - 0.287
     - 0.0
     - ``u_ref_pll.limit_q[8]`` to ``u_ref_pll.u_filter.limit_neg_q[39]``
   * - ``ub_llrf_small`` release 1.4
     - 458,759
     - 9,857,858
     - 2.11
     - 0.694
     - 0.0
     - ``u_cav_ddc.u_cic_cos.history_q[2][0]`` to
       ``u_cav_ddc.u_cic_cos.oldest_q[29]`` in channel 0
   * - ``ub_llrf_large`` release 1.4
     - 865,877
     - 18,983,305
     - 0.50
     - 0.305
     - 0.0
     - ``u_ref_ddc.u_cic_cos.history_q[2][0]`` to
       ``u_ref_ddc.u_cic_cos.oldest_q[29]``
   * - ``ub_llrf_small`` release 1.4.1
     - 457,049
     - 9,849,134
     - 1.97
     - 0.212
     - 0.0
     - ``u_synth.pll_even_q[29]`` to ``u_synth.u_sincos_even.lookup_q[69]``
   * - ``ub_llrf_large`` release 1.4.1
     - 863,490
     - 18,969,609
     - 0.33
     - 0.204
     - 0.0
     - ``u_ctrl.drive_turn_q`` to ``u_polar_to_iq.u_sincos.lookup_q[11]`` in
       channel 2

The release 1.1 rows add the self-excited mode (the frequency tracker, the
controller's SEL path, the tuner's SEL mode and the new registers) and the
split register file to release 1.0. Both come from one run of ``make synth``,
which took 29 s for the small build and 58 s for the large one on eight
threads while three layouts ran. The builds hold 46,106 and 85,322 registers.
Against release 1.0 the small build grew by 3.9% in cells and 3.3% in area,
and the large one by 4.5% and 3.6%.

The release 1.2 rows add adaptive feedforward: a feedforward table in every
channel (``ub_ff_table``) with its 2,048 x 64 SRAM macro and learning
pipeline, the table value in the I/Q sum, the trigger and the feedforward
registers. Both come from one run of ``make synth``, which took 42 s for the
small build and 76 s for the large one on eight threads of a shared machine.
The builds hold 52,886 and 98,876 registers. Against release 1.1 the small
build grew by 11.6% in cells and 30.7% in area, and the large one by 12.6%
and 32.5%. Most of the new area is in the macros, which take 1,474,901 um² in
the small build and 2,949,802 um² in the large one. Without them the area
grew by 9.8% and 10.5%.

Every unit of ``make synth-units`` other than the small build was
synthesized again for release 1.2, each as its own top with the setting
(``make synth-unit-<top>``), one at a time on four threads. The whole group
took under a minute. Units whose RTL did not change gave the figures of
release 1.1.

.. list-table::
   :header-rows: 1

   * - top
     - cells
     - estimate slack
     - netlist slack
     - worst netlist path
   * - ``ub_channel``
     - 118,730
     - 2.07
     - 0.969
     - ``timing_i`` to ``u_ff_table.u_learn.u_mult_re.part_q``, port to
       register
   * - ``ub_frontend``
     - 3,060
     - 2.59
     - 3.442
     - ``gain_q`` to ``g_gain[0].u_mult.partial_q``
   * - ``ub_ddc``
     - 18,984
     - 2.58
     - 2.158
     - ``u_cic_cos.first_q`` to ``u_cic_cos.first_x3_q``
   * - ``ub_cordic_vec``
     - 5,364
     - 2.56
     - 2.897
     - ``stage_q[10]`` to ``stage_q[11]``
   * - ``ub_ref_pll``
     - 10,472
     - 2.53
     - 2.343
     - ``kp_q`` to ``u_filter.u_kp_mult.part_q``
   * - ``ub_rational_synth``
     - 16,139
     - 2.58
     - 2.705
     - ``u_rotator.magnitude_q`` to ``pre_step_q``
   * - ``ub_ratio_nco``
     - 17,995
     - 2.71
     - 2.834
     - ``u_sincos_odd.lookup_q`` to ``u_sincos_odd.partial_q``
   * - ``ub_sincos``
     - 3,810
     - 2.54
     - 2.954
     - ``lookup_q`` to ``partial_q``
   * - ``ub_chan_ctrl``
     - 18,403
     - 2.55
     - 2.538
     - ``u_ctrl_ap.phase_integrator_q`` to itself
   * - ``ub_upconv``
     - 6,438
     - 2.52
     - 2.614
     - ``carrier_q`` to ``g_sample[0].cos_mid_q``
   * - ``ub_freq_track``
     - 1,143
     - 2.54
     - 3.108
     - ``cav_polar_i`` to ``index_q``, port to register
   * - ``ub_ff_table``
     - 12,396
     - 2.12
     - 2.471
     - ``error_valid_i`` to ``u_learn.g_average[0].sum_q``, port to register
   * - ``ub_regfile_large``
     - 51,957
     - 2.51
     - 1.549
     - ``rst_ni`` to ``capture_read_o``, port to port
   * - ``ub_regfile_core_large``
     - 7,983
     - 2.51
     - 2.322
     - ``rst_ni`` to ``chan_request_o``, port to port
   * - ``ub_regfile_bank_chan``
     - 7,153
     - 2.52
     - 3.824
     - ``word_i`` to ``irq_o``, port to port

In release 1.0 ``ub_chan_ctrl`` took 14,302 cells and ``ub_regfile_large``
39,212, and in release 1.1 18,104 and 45,917. The register file is split
into a core (``ub_regfile_core``) and one bank per channel
(``ub_regfile_bank_chan``), for the reason given under Layout below.

Changes for timing
------------------

None of these changes moves a phase, a carrier, a land or refuse strobe, a
divider schedule or a latency:

- The ratio NCO forms the whole increment of each phase accumulator in the
  clock before the add: at a boundary the two steps, the rotator quotient and
  the remainder carry, otherwise the doubled step. The remainder wrap of the
  next update is also found a clock ahead, from the next remainder and the
  next increment remainder, so each accumulator is one 48-bit add with a
  registered carry in. Assertions check that the registered wrap equals the
  wrap of the remainders in every clock without a load.
- The divider divides each round of four dividend bits in two radix-4 steps
  against one to four times the divisor, with three times the divisor loaded
  beside the product. The digit carry lowers the limits of the second step
  instead of being added to its trial. The round digit (0 to 16) then picks
  the quotient or its successor as the upper part of both new words. In
  small-build runs without the synthesis setting, the worst netlist path into
  ``successor_q`` went from -1.42 ns to +2.38 ns.
- The upconverter multiplies the drive by three 6-bit slices of the carrier
  instead of two 9-bit ones.
- The sine and cosine lookup mirrors the table index by complementing it when
  the fraction is nonzero and negating it otherwise, so the OR of the
  fraction only selects between two values.
- The polar to I/Q conversion scales the amplitude in three 6-bit slices,
  because the mode select in front of it takes a quarter of that clock in the
  large build.
- The I/Q loop registers the integrator that the next add takes, chosen by the
  next frame phase from the next state of both integrators, so a write, a
  trip or a load in the clock before is already in it. The add into ``raw_q``
  then starts from registers, as the term add does.
- The amplitude/phase loop registers the phase increment off the shared gain
  product and adds it one clock later, in phase 1. The phase integrator is
  next read in phase 3, and a trip or a load in phase 0 or 1 still wins.
- The register file registers the address, the direction, the strobe check
  and the ``COMMIT`` data check in the APB setup phase, which APB4 holds
  through the access phase. The decode, the error and the read select then
  start from registers, while the data read are still those of the access
  clock. ``TIMESTAMP_LO``, the sticky status, the high-word latches, the
  window reads and ``pslverr_o`` therefore read as before, with zero wait
  states for registers.
- ``pwdata_i`` reached ``prdata_o`` only through the read enable, which took
  the write error behind a select on ``pwrite_i``. A read now fails on its
  address alone and the ``COMMIT`` check comes from a register, so that path
  is gone. An access phase without its own setup phase completes at once
  with ``pslverr_o``, as the specification now states.
- The compensator slices the DDC input, which is held for the frame, and
  multiplies it by the tap, which changes every clock. The tap then meets
  25-bit partial products instead of 28-bit ones, and the sum after them
  takes four instead of three. Two slices still lose bits below the sum, so
  the rounding is unchanged in kind, and ``make test-ddc`` passes with the
  same bounds. This costs 0.8% to 0.9% of area in each build.
- The controller chooses the input of the polar to I/Q conversion by a
  register of the frame phase in which an amplitude/phase drive can arrive,
  instead of by that drive's valid. The valid fans out to the loop and the
  drive output, and in the large build its buffers left the lookup clock
  behind the select 0.14 ns short. Nothing is converted in the other clocks
  of that phase.

Release 1.3.1 adds a register stage to the polar to I/Q conversion. The
trigonometric operand is chosen into a register of its own and the amplitude
is registered before it is scaled, so the multiply and the scaling start from
flops. The stage adds one clock to the amplitude/phase and SEL drive, which
the specification gives as 51 clocks. The other changes of release 1.3.1 move
no clock:

- The conversion cuts the trigonometric operand into three 6-bit slices
  instead of two 9-bit halves, so each of its six partial products takes a
  12-bit half of the scaled amplitude and a 6-bit slice and fits 18 bits. The
  two unsigned products of the low amplitude half fill exactly the bits below
  two products of the high half, so each pair is joined into one word and the
  sum after them still takes four words. An assertion checks in every clock that the product register
  holds the full product with its rounding constant, so the rounding and the
  saturation are unchanged.
- The frequency tracker registers the shift of the window sum beside
  ``step_log2_q``, in the clock of the frame step, so the shift and the low
  add start from flops.
- The shared gain multiplies cut the value into three slices (6, 6 and 7
  bits) instead of two, so each partial product is a 16 by 7 multiply. The
  product sum takes three words, and the products stay three edges after the
  operands.
- The I/Q loop also keeps the Q error negated, in the clock that registers
  the error, and hands it to the multiply for the I part, so the term is a
  plain sum and needs no subtract. Only the lower half of the term is added
  in full. The upper half is registered without the carry out of the lower
  half, and the raw sum takes that carry as one more bit, while the gating of
  the integrator increment adds it in the next clock. The upper half of each
  product is under 2^15 in size, so the sum of the upper halves never wraps.
- The amplitude/phase loop forms the lower half of the phase integrator add
  a clock ahead, from the integrator's next value and the product as it
  arrives, so the write in phase 1 adds only the upper half with a
  registered carry. Every register holds the same value in every clock as
  before.

The controller bench dumps every loop output, integrator and drive of its
run. ``make test-ctrl`` and ``make test-ctrl-phase-wrap`` wrote the same
dumps, byte for byte, with the RTL before and after these changes. Both
benches compare the conversion with a floating-point model within 3 LSB, so
the dumps, not the bounds, show that it is unchanged.

Release 1.3
-----------

The release 1.3 rows add the vector sum (``ub_vsum`` with its six summing
trees and the oscillator selection), the four-stream detector schedule, the
loop timing, the second limit copies of the I/Q loop (DR-32) and the new
registers. Both come from ``make synth-ub_llrf_small`` and
``make synth-ub_llrf_large`` on the final RTL, run on a machine shared with
layout, coverage and mutant jobs.

The large build missed the clock at the slow corner in the netlist by
0.046 ns, on one endpoint, and release 1.3 listed it as a known issue. Its
history in that release, with each run on the RTL of its time:

- The first run after the vector sum gave -0.481 ns on the polar to I/Q
  conversion of channel 0, from ``u_polar_to_iq.valid_q[3]`` through its
  fan-out buffers and the operand selects into ``low_high_q[20]``, the path
  that had 0.061 ns at release 1.2.
- The conversion now takes the scaled amplitude from one register that holds
  through the sine clock and gives the trigonometric select a flop of its
  own. The next run gave +0.310 ns in the large build, the best figure of
  this release, with the CIC stages of the DDC as the latest paths.
- DR-32 then added the second limit copies to the I/Q loop, and the next run
  gave -0.422 ns, now on the SEL delay multiply (``u_ctrl_sel.freq_q`` to
  ``partial_high_q``) and -0.208 ns on the I/Q term add, which the netlist
  had built as one ripple chain of 35 bits.
- The delay multiply now takes four 4-bit slices of the delay and the term
  add is split at its middle with both carries of the upper half formed
  beside the lower one. The last run gave -0.046 ns, back on the polar to
  I/Q conversion (``scaled_operand_q[3]`` to ``low_high_q[20]`` in channel
  3), with the next endpoint at +0.078 ns.

After two attempts at this figure the miss was listed as it stood, at
-0.046 ns. The same conversion had 4.5 ns of setup slack in the routed
``ub_chan_ctrl`` at the slow corner (``make pnr-ub_chan_ctrl``), so the
whole-build netlist builds these multiplies with much less speed than the
unit run. Taking the cosine from the lookup's last adder into a register
of its own would remove the remaining select from the multiply clock.

The estimate of the layout meets the clock in both builds, by 2.08 ns in the
small and 0.65 ns in the large one. In the large build its latest paths are
the register file's read path from ``u_core.address_q`` to ``prdata_o``,
which misses the aimed budget by 1.85 ns (1.54 ns at release 1.2), the
interrupt path from a channel's detector output (``u_detector.polar_q``) to
``u_core.irq_q``, and a feedforward table macro's output. In the small
build they are the feedforward table macro's output to ``rdata_q`` and the
read path.

Closing release 1.3.1
---------------------

The release 1.3.1 rows add the register stage of the polar to I/Q
conversion and the changes of the previous section. Both come from
``make synth-ub_llrf_small`` and ``make synth-ub_llrf_large`` on the final
RTL, on four threads of an eight-core machine shared with simulation and
layout jobs. The builds hold 54,871 and 102,844 registers. Both builds meet
the clock in the netlist, the small one by 0.702 ns and the large one by
0.287 ns, and no endpoint of either has less than +0.1 ns.

The large build moves a great deal with small changes of the RTL, because
synthesis sizes every path against its estimate and not against the netlist.
A change in one unit moved paths in units that it does not touch by up to a
nanosecond, and adders of 34 bits and more came out as ripple chains in one
run and not in the next. An add that is split in one clock with both sums of
the upper part formed beside the lower part did not hold either, because
synthesis joined the parts into one chain again where the estimate left time.
Only a register between the parts held. Each run lists its ten latest
endpoints. The figures of other paths below come from the netlist of the
same run, timed again by synthesis outside the make targets with the same
SDC and with the paths from ``rst_ni`` left out. The history of the figure,
with each run on the RTL of its time:

- On the RTL with the new register stage, ``make synth-ub_llrf_large`` gave
  +0.053 ns on the conversion's multiply (``scaled_operand_q[20]`` to
  ``high_low_q[19]`` in channel 2) and +0.061 ns on the frequency tracker's
  low add (``step_log2_q[1]`` to ``carry_q`` in channel 2), and
  ``make synth-ub_llrf_small`` gave +0.189 ns.
- With the trigonometric operand in three slices and the tracker's shift
  registered, both paths had over 3 ns, but the large build fell to
  -0.933 ns on the I/Q term add (``subtract_q`` to ``term_q[34]`` in channel
  1), with -0.588 ns on the phase integrator and -0.210 ns on a partial
  product of the shared gain multiplies. The small build gave +0.452 ns.
  Runs with only one of the two changes gave -0.547 ns and -0.287 ns, on the
  gain multiplies and the term add.
- The gain multiplies then took three value slices, the I/Q loop the negated
  Q error, and the term add and the phase integrator add were each split in
  three parts in one clock. The large build gave -0.268 ns on the phase
  integrator (``phase_integrator_q[1]`` to ``phase_integrator_q[33]`` in
  channel 2) and -0.007 ns on the term add, both again one ripple chain. The
  gain multiplies had 2.6 ns. The small build gave +0.594 ns.
- The term add then left the carry of its upper half to the next clock and
  the phase integrator formed its lower half a clock ahead, as described
  above. That run gave +0.095 ns in the large build and +0.733 ns in the
  small one. The term add had 6.0 ns, the phase integrator 5.1 ns and its
  lower half 1.1 ns, the gain multiplies 1.5 ns, the conversion's multiply
  3.7 ns and its sum 2.3 ns, and the tracker's add 3.1 ns, each the least
  slack over the six channels of the large build. The raw sum of the I/Q
  loop, which now takes the carry of the term, had 0.63 ns. The one endpoint
  under +0.1 ns was the pulse counter of the feedforward table,
  ``u_ff_table.pulses_q[15]`` in channel 2, which ``rst_ni`` reached through
  the reset buffers and the table's accept logic ahead of a 16-bit ripple
  increment (+0.095 ns).
- The feedforward table then formed its pulse and learned counter
  increments a clock ahead, so an accepted trigger only loads the register.
  No count moves in two clocks in a row, and assertions check that the
  prepared value is the count plus one whenever it is taken. This is the
  final run: +0.287 ns in the large build, on the reference PLL's limit
  compare (``u_ref_pll.limit_q[8]`` to ``u_ref_pll.u_filter.limit_neg_q[39]``),
  and +0.702 ns in the small one, on the feedforward table's position
  counter from ``rst_ni``. The CIC stages of the DDCs follow at +0.305 ns and
  +0.726 ns.

The estimate meets the clock in both builds, by 2.00 ns in the small and
0.69 ns in the large one. Its latest paths are the feedforward table
macro's output and the register file's read path, as in release 1.3.

Release 1.4
-----------

The release 1.4 rows add pulsed operation: the pulse sequencer of every
channel (``ub_pulse_seq``) with its 256 x 64 table macro, the pulsed source
of the controller and the setpoint ramp, the pulse rules of the fault
manager, the tuner, the capture unit, the feedforward table and the vector
sum, and the new registers. Both come from ``make synth-ub_llrf_small`` and
``make synth-ub_llrf_large`` on the final RTL, on four threads of an
eight-core machine shared with simulation, layout and mutant jobs, and took
50 s and 83 s. The builds hold 56,509 and 106,121 registers. Against release
1.3.1 the small build grew by 1.9% in cells and 4.3% in area, and the large
one by 1.8% and 4.5%. The pulse table macros take 279,542 um² in the small
build and 559,083 um² in the large one. Without them the area grew by 1.3%
and 1.4%.

Two changes for timing were already in the RTL of the first run. We have no
run of this release without them, so their effect is not measured here:

- The feedforward learning registers the operands of its two gain
  multiplies a clock ahead, so the multiplies start from flops instead of
  from the select by frame phase. Ahead of the last phase the registers take
  the smoothed error as it is written. An assertion checks in every clock
  that the registers hold the operands that the select gave, so the products
  come in the same clocks as before.
- The register file leaves ``rst_ni`` out of its read, write and window
  request terms. Reset reaches them through ``armed_q``, which it clears, and
  only ``pready_o`` still takes the port, so the reset net of the whole
  build no longer drives those terms as data.

The first run met the clock in both builds, the small one by 0.701 ns and
the large one by 0.039 ns. The large build's latest endpoint was the
upconverter's product sum (``u_upconv.g_sample[1].sin_mid_q[1]`` to
``sin_product_q[35]`` in channel 5), which synthesis had built as one ripple
chain through the three slice products. The next was the SEL delay multiply
(``u_ctrl_sel.freq_q[1]`` to ``slice_q[3][27]`` in channel 0) at 0.102 ns.
The upconverter did not change in this release, and in release 1.3.1 it was
not among the ten latest endpoints of the large build.

The upconverter now adds each product in two parts, in the same clock as
before. The lower 18 bits of the three slice products are added with up to
two carries out, which are registered apart, and the upper part is added
without them. The difference stage takes both carries together with the
rounding bias, which sits at the lowest bit of the upper part, so it stays
one add of three words. ``sum_q`` holds the same value in every clock, and
the DAC register still loads ``UPCONV_DEPTH`` edges after the drive and the
carrier. Assertions check in every clock that the parts make up the full
product. ``make test-ctrl`` and ``make test-ctrl-phase-wrap``, whose dumps
hold every DAC word, wrote the same dumps, byte for byte, with the RTL
before and after the change. The carries cost 24 registers in the small
build and 48 in the large one, and the change 0.02% and 0.07% of area.

This is the final run: +0.305 ns in the large build, on the CIC stages of
the DDCs (``u_ref_ddc.u_cic_cos.history_q[2][0]`` to ``oldest_q[29]``), and
+0.694 ns in the small one, on the cavity DDC's CIC stage in channel 0. No
endpoint of either build has less than +0.1 ns. We timed the large build's
netlist again with synthesis outside the make targets, with the same SDC
and with the paths from ``rst_ni`` left out. Its upconverters had 0.87 ns on
the slice products, over 3 ns on the product parts and 1.86 ns on the
difference. The SEL delay multiply had 0.43 ns, and the feedforward
learning 0.35 ns on its entry sums and over 3 ns on its multiplies.

The estimate meets the clock in both builds, by 2.11 ns in the small and
0.50 ns in the large one. Its latest paths are the feedforward table
macro's output in the small build and the register file's read path in the
large one.

The ten latest endpoints of each build's netlist in the final runs of
release 1.4, as ``paths.txt`` of each run lists them:

.. list-table:: Latest netlist paths of ``ub_llrf_small`` (``make synth-ub_llrf_small``)
   :header-rows: 1

   * - endpoint
     - startpoint
     - slack (ns)
   * - ``u_cav_ddc.u_cic_cos.oldest_q[29]`` in channel 0
     - ``u_cav_ddc.u_cic_cos.history_q[2][0]``
     - 0.694
   * - ``u_ref_ddc.u_cic_cos.oldest_q[29]``
     - ``u_ref_ddc.u_cic_cos.history_q[2][0]``
     - 0.700
   * - ``u_ref_ddc.u_cic_sin.oldest_q[29]``
     - ``u_ref_ddc.u_cic_sin.history_q[2][0]``
     - 0.700
   * - ``u_cav_ddc.u_cic_cos.oldest_q[29]`` in channel 2
     - ``u_cav_ddc.u_cic_cos.history_q[2][0]``
     - 0.700
   * - ``u_cav_ddc.u_cic_sin.oldest_q[29]`` in channel 2
     - ``u_cav_ddc.u_cic_sin.history_q[2][0]``
     - 0.700
   * - ``u_fwd_ddc.u_cic_cos.oldest_q[29]`` in channel 2
     - ``u_fwd_ddc.u_cic_cos.history_q[2][0]``
     - 0.700
   * - ``u_fwd_ddc.u_cic_sin.oldest_q[29]`` in channel 2
     - ``u_fwd_ddc.u_cic_sin.history_q[2][0]``
     - 0.700
   * - ``u_cav_ddc.u_cic_cos.oldest_q[29]`` in channel 1
     - ``u_cav_ddc.u_cic_cos.history_q[2][0]``
     - 0.700
   * - ``u_cav_ddc.u_cic_sin.oldest_q[29]`` in channel 1
     - ``u_cav_ddc.u_cic_sin.history_q[2][0]``
     - 0.700
   * - ``u_cav_ddc.u_cic_sin.oldest_q[29]`` in channel 0
     - ``u_cav_ddc.u_cic_sin.history_q[2][0]``
     - 0.700

.. list-table:: Latest netlist paths of ``ub_llrf_large`` (``make synth-ub_llrf_large``)
   :header-rows: 1

   * - endpoint
     - startpoint
     - slack (ns)
   * - ``u_ref_ddc.u_cic_cos.oldest_q[29]``
     - ``u_ref_ddc.u_cic_cos.history_q[2][0]``
     - 0.305
   * - ``u_cav_ddc.u_cic_cos.oldest_q[29]`` in channel 5
     - ``u_cav_ddc.u_cic_cos.history_q[2][0]``
     - 0.305
   * - ``u_cav_ddc.u_cic_sin.oldest_q[29]`` in channel 4
     - ``u_cav_ddc.u_cic_sin.history_q[2][0]``
     - 0.305
   * - ``u_cav_ddc.u_cic_cos.oldest_q[29]`` in channel 3
     - ``u_cav_ddc.u_cic_cos.history_q[2][0]``
     - 0.305
   * - ``u_cav_ddc.u_cic_cos.oldest_q[29]`` in channel 1
     - ``u_cav_ddc.u_cic_cos.history_q[2][0]``
     - 0.305
   * - ``u_cav_ddc.u_cic_cos.oldest_q[29]`` in channel 2
     - ``u_cav_ddc.u_cic_cos.history_q[2][0]``
     - 0.305
   * - ``u_fwd_ddc.u_cic_sin.oldest_q[29]`` in channel 4
     - ``u_fwd_ddc.u_cic_sin.history_q[2][0]``
     - 0.305
   * - ``u_fwd_ddc.u_cic_sin.oldest_q[29]`` in channel 3
     - ``u_fwd_ddc.u_cic_sin.history_q[2][0]``
     - 0.305
   * - ``u_fwd_ddc.u_cic_cos.oldest_q[29]`` in channel 0
     - ``u_fwd_ddc.u_cic_cos.history_q[2][0]``
     - 0.305
   * - ``u_cav_ddc.u_cic_cos.oldest_q[29]`` in channel 0
     - ``u_cav_ddc.u_cic_cos.history_q[2][0]``
     - 0.310

Release 1.4.1
-------------

The release 1.4.1 rows hold the mends of the tuner's window latch, the table's
stop output to the I/Q sum and the I/Q loop's load on a switch that keeps I/Q
mode. They come from ``make synth`` on the final RTL, on eight threads of a
machine shared with layout and simulation jobs, in 29 s for both builds
together. Against release 1.4 the small build has 0.4% fewer cells and the
large one 0.3% fewer, and the area changed by less than 0.1% in each. None
of the changed RTL lies on the latest paths, which now run
into the first stage of a sine and cosine lookup, from the synthesizer's
reference phase in the small build (+0.212 ns) and from the conversion's phase
register in channel 2 of the large build (+0.204 ns). No endpoint of either
build has less than +0.2 ns. An earlier run of this release, on the RTL before
the I/Q loop's load change, gave -0.190 ns in the small build, on the lookup
of channel 1's odd carrier from the vector sum's selected phase
(``u_vsum.carrier_q[61]`` to ``u_nco.u_sincos_odd.lookup_q[48]``), a path
whose RTL has not changed since release 1.3. In the final run that endpoint is
not among the ten latest of the small build, so its slack is at least the
tenth's, +0.490 ns. The whole-build netlist thus moves by close to a
nanosecond on paths that a change does not touch, and that lookup stage is
where it has often moved to. We did not split the lookup, because the final
run meets the clock, and a split in ``ub_sincos`` would mean laying out the
ratio NCO, both rational synthesizers and the channel controller again.

The estimate meets the clock by 1.97 ns in the small build and 0.33 ns in the
large one, each the estimate's slack against the aimed 10 ns plus the 2.5 ns
that the aim leaves. Its latest paths are the feedforward table macro's
output in the small build and the register file's read path in the large
one, as in release 1.4.

Release 1.4.2
-------------

Release 1.4.2 changes no RTL apart from one comment in ``ub_chan_ctrl.sv``.
``make synth`` on it, on eight threads of an otherwise idle machine in 41 s,
gave the cells, area, estimate and netlist slack of the release 1.4.1 rows
for both builds, so those rows stand for release 1.4.2 as well.

``make synth-unit-ub_regfile_large`` on the same RTL gives 54,106 cells,
12,979 of them registers, and +2.621 ns of netlist slack at the slow corner,
from ``rst_ni`` to ``pslverr_o``, port to port. The latest path of its layout
estimate is the read path from the registered address to ``prdata_o``.

Release 1.4.3
-------------

Release 1.4.3 changes no RTL. ``make synth`` on it, on eight threads of a
machine shared with simulation jobs, in 40 s, gave the cells, area, estimate
and netlist slack of the release 1.4.1 rows for both builds (+0.212 ns and
+0.204 ns at the slow corner, estimate 1.97 ns and 0.33 ns), so those rows
stand for release 1.4.3 as well. No unit was laid out again.

Channel controller area
-----------------------

Only one loop runs at a time and every gain product is needed once per
frame, so the two loops now share two multiplies (``ub_ctrl_gain``) instead of
carrying twelve. The I/Q loop uses both in the four phases after its error is
registered, Kp and Ki against the I part in phases 0 and 1 and then against
the Q part in phases 2 and 3. I and Q then pass one term, sum, clamp and
integrator path two clocks apart. The amplitude/phase loop uses the two
multiplies in phases 0 and 1 of the next frame, one for the amplitude and one
for the phase, so that both products take the same bank. The polar to I/Q
conversion forms its cosine and sine products on one multiply in two
consecutive clocks, which its two requests per frame (phases 1 and 3) allow.

The equations, rounding, clamps, anti-windup, phase wrap and bumpless switch
are unchanged. A frame of the old mode that is still being multiplied after a
mode switch gets the new mode's products, but its drive is dropped and its
integrators take the bumpless load, as before. Since release 1.3 a bank lands
in loop phase 3, the clock in which the I/Q loop reads a measurement, and the
frame of that measurement is the first to use it. The I/Q loop copies the
integral gains and the output limit in phase 0 and the integrator limit in
phase 2, and passes both limits through a second copy a frame later, because
the frame before a landing still clamps and writes its integrators after it. A trip now stops every frame
in flight, so no integrator update after a re-arm comes from data older than
the re-arm, and both modes restart from exactly zero in any phase of the
frame.

.. list-table:: ``ub_chan_ctrl`` before and after sharing the multiplies
   :header-rows: 1

   * - figure
     - before
     - after
     - target
   * - cells
     - 29,960
     - 14,148
     - ``make synth-unit-ub_chan_ctrl``
   * - area (um²)
     - 406,787
     - 199,545
     - same
   * - registers
     - 2,898
     - 1,614
     - same
   * - estimate slack (ns)
     - 0.05
     - 0.03
     - same
   * - netlist slack (ns)
     - -1.543
     - -1.414
     - same
   * - total negative netlist slack (ns)
     - -92.5
     - -24.8
     - same
   * - latency, I/Q mode (clocks)
     - 26
     - 29
     - ``make test-top-latency-small test-top-latency-large``
   * - latency, amplitude/phase mode (clocks)
     - 47
     - 49
     - same

The I/Q latency grows by the operand register and by the two clocks that the
Q part trails the I part. The amplitude/phase latency grows by one clock in
the loop and one in the conversion. Both stay within the specification's 32
and 64 clocks and are equal in both builds. These unit figures were taken
before the synthesis setting above was added. The worst netlist path, which the
estimate names as well, now runs from an operand register of the shared
multiplies (``u_gain.g_lane[0].value_q``) to a partial product.

In releases 1.1 and 1.2 ``make test-top-latency-small`` and
``make test-top-latency-large`` still measure 29 and 49 clocks.

Layout
------

Both builds (435,000 and 818,000 cells) and the channel (119,000 cells) are
too large to lay out whole, so we lay out every unit of the block on its own.
``make pnr`` synthesizes each unit at the slow corner and takes its netlist
through the stock OpenROAD flow scripts for ``ihp-sg13g2`` to GDS, with the
one configuration ``syn/config.mk`` and the one SDC ``syn/ub_llrf.sdc``.
``make pnr-<unit>`` runs one unit. The run is outside CI.

Each unit is laid out at the parameters of the small build, except the core
of the register file, which is laid out at those of the large build through
its wrapper ``ub_regfile_core_large``. The large build's whole register file
(``ub_regfile_large``) synthesizes to 54,106 cells at release 1.4.2
(``make synth-unit-ub_regfile_large``), past the 40,000 cells that one layout
takes. It is kept as a synthesis unit, and its core and channel bank are laid
out instead. The channel bank ``ub_regfile_bank_chan`` is the same in every
channel of both builds except for its ``CHANNEL`` parameter, which sets only
the reset value of the three ``VS_LEADER`` flops, so it is laid out once, as
channel 0. ``ub_vsum`` is laid out at its default of six channels, the large
build's. Only the
rational synthesizer differs between the builds beyond that, so it is laid
out twice, with the three channels of the small build and with the six of the
large build through its wrapper ``ub_rational_synth_large``. The ratio NCO is
laid out as channel 0. The capture unit, the feedforward table and the pulse
sequencer are synthesized with ``UB_SRAM_MACROS``, so they hold their SRAM
macros, two 4,096 x 16, one 2,048 x 64 and one 256 x 64.

.. list-table::
   :header-rows: 1

   * - unit
     - contents
   * - ``ub_frontend``
     - offset and gain trim and overrange flags of one input
   * - ``ub_ddc``
     - mixer, CIC and compensator of one input
   * - ``ub_cordic_vec``
     - the vectoring CORDIC of one channel
   * - ``ub_ref_pll``
     - reference PLL detector, filter and lock status
   * - ``ub_ref_monitor``
     - reference loss and return, hold qualification
   * - ``ub_rational_synth``
     - 48-bit accumulators, wrap counters, dividers and rotator for three
       channels
   * - ``ub_rational_synth_large``
     - the same for the six channels of the large build
   * - ``ub_ratio_nco``
     - the p/q phase and sine and cosine of one channel
   * - ``ub_chan_ctrl``
     - both loops with the feedforward value in the I/Q sum, the self-excited
       path, the shared gain multiplies and the polar to I/Q conversion
   * - ``ub_upconv``
     - the upconverter and DAC register of one channel
   * - ``ub_tuner``
     - the tuner controller of one channel
   * - ``ub_fault_mgr``
     - interlock synchronizer, trip sources and re-arm of one channel
   * - ``ub_freq_track``
     - the frequency estimate of one channel for the self-excited mode
   * - ``ub_regfile_bank_chan``
     - the bank and local registers of one channel
   * - ``ub_regfile_core_large``
     - APB decode, global registers, control and synthesizer banks of the
       large build's register file
   * - ``ub_capture``
     - the capture buffer of one channel with its two SRAM macros
   * - ``ub_ff_table``
     - the feedforward table of one channel with its SRAM macro, pulse
       control and learning pipeline
   * - ``ub_pulse_seq``
     - the pulse sequencer of one channel with its 256 x 64 table macro,
       trigger acceptance, delay, segment sequencing and table window
   * - ``ub_vsum``
     - group membership, the summing stage, the oscillator selection and the
       group trip routing of all six channels of the large build

The glue that holds these units is not laid out: ``ub_channel``,
``ub_llrf``, the timer ``ub_timer``, the limit switch synchronizers of
``ub_llrf`` (``ub_sync``), the register file top ``ub_regfile`` of each
build, the core of the small build's register file and the build tops
``ub_llrf_small`` and ``ub_llrf_large``. The interlock synchronizer belongs
to the fault manager and is laid out with it. The channel and the builds are
past the 40,000 cells that we lay out in one piece, and the rest is a timer,
a few registers and the wiring between units. The paths between units are
timed only by the whole-build synthesis above. In every unit run the port
budgets of the SDC stand for the other side of those paths.

Flow
~~~~

- The netlist is synthesized for layout as for ``make synth``, and the same
  run writes its inner stages for the equivalence check. The flow takes the
  netlist as its own synthesis result.
- The floorplan aims at 40% of the core for cells and keeps the core 20 um
  inside the die, because the power ring needs that room. Placement aims at
  a density of 0.60. Only plain fill cells are placed.
- Per-unit settings are read from ``syn/layout/<unit>.mk`` where one exists.
  The capture unit, the feedforward table and the pulse sequencer set their
  die, halo and macro there, and share the scripts that place the macros
  along the top of the core, cut the rows around them and build their supply
  grid (``syn/layout/sram_*.tcl``). ``UB_SRAM`` names the macro whose LEF,
  Liberty and GDS the flow reads. The reference monitor has 778 port bits,
  more than every second track of the die edge can hold, so its pins take
  every track.
- Hold repair aims at a margin of 0.2 ns at both corners.
- The reset net has no buffers before placement, so until then only data pins
  are timed. A hook after the netlist is read
  (``syn/layout/reset_untimed.tcl``) leaves the reset pins of registers out
  of timing, and a hook before the clock tree
  (``syn/layout/reset_timing.tcl``) takes that exception back. From there on,
  and at sign-off, the reset is timed from ``rst_ni`` with the input delays
  of the SDC like any other input.
- The exception is kept out of the SDC, because synthesis, given it, built a
  different netlist of each build, and its self-check then proved fewer of
  the steps from the design to that netlist.

A unit passes when every net is routed, the router reports no DRC
violation, its netlist has at most 40,000 cells, and no setup or hold slack
is negative at the slow or the fast corner at 12.5 ns. Slack at sign-off
comes from the extracted parasitics of the routed layout, with the separate
minimum and maximum delays of the SDC on every port. The hook
``syn/layout/signoff.tcl`` writes the figures, and ``syn/layout_report.py``
prints the table below at the end of ``make pnr``. It fails on a missing
report, a missing figure or a line that it cannot read.

Results
~~~~~~~

For release 1.3 we laid out ``ub_vsum`` and every unit whose RTL or ports
changed since release 1.2: the ratio NCO (next phase out, selected phase in),
the channel controller, the tuner, the fault manager, the frequency tracker
(whose bank port grew by the ``VS_CTRL`` fields), the channel bank and core
of the register file, and the capture unit. Each unit ran as
``make pnr-<unit>``, one after another on four threads of an eight-core
machine that was also running mutant, formal and coverage jobs. Each took
between 2 and 5 minutes. The channel controller ran three times, because its
RTL changed twice after the first run (DR-32 and two slack changes), and its
row is that of the last run. ``make pnr`` itself was not run.

The other nine units (``ub_frontend``, ``ub_ddc``, ``ub_cordic_vec``,
``ub_ref_pll``, ``ub_ref_monitor``, ``ub_rational_synth``,
``ub_rational_synth_large``, ``ub_upconv`` and ``ub_ff_table``) were not laid
out again, and their rows are carried from releases 1.1 and 1.2. Their source
files are unchanged since release 1.2, except ``rtl/ub_pkg.sv``, which gained
types and constants and one value of ``stream_e`` and widened
``chan_bank_t`` and the trip cause. No port of these units uses a type whose
width changed; this was checked by reading their port lists, and they were
not synthesized again to compare netlists.

Every unit passed. Every net was routed, the router reported no DRC
violation, and the total negative setup and hold slack was zero at both
corners in every unit. The table gives the release of each row, the cells of
the synthesized netlist and of the layout, which adds port buffers, the clock
tree and repair, the cell area of the layout (macros included) and its share
of the core, and the worst slack in ns. Each row of release 1.3 or later is
the one that ``make pnr-<unit>`` printed at its end.

For release 1.3.1 the channel controller, the frequency tracker and the
feedforward table changed among the units that are laid out, so they were
laid out again on the final RTL with ``make pnr-ub_chan_ctrl``,
``make pnr-ub_freq_track`` and ``make pnr-ub_ff_table``. The fault manager
did not change and was laid out again with ``make pnr-ub_fault_mgr`` only for
the equivalence probe. The channel controller ran twice, and its last run on
the final RTL gave the same routed netlist, byte for byte, as the first. All
four passed: every net was routed, the router reported no DRC violation, and
no setup or hold slack was negative at either corner. The channel
controller's netlist grew by 1,072 cells over its release 1.3 layout, with
the register stage of the conversion, the bank copies of the amplitude/phase
and SEL loops and the changes for timing together. The rows of the other
fourteen units are carried from earlier releases, and their RTL did not
change in release 1.3.1.

For release 1.4 we laid out the new pulse sequencer and every unit whose RTL
or ports changed since release 1.3.1: the channel controller with its
setpoint ramp, the upconverter, the tuner, the fault manager, the frequency
tracker (whose bank port grew by the pulse fields), the channel bank and core
of the register file, the capture unit, the feedforward table and the vector
sum. Each ran once, as ``make pnr-<unit>`` on its final RTL, one or two at a
time on four threads each of an eight-core machine that was also running
simulation, mutant and coverage jobs. All twelve passed: every net was
routed, the router reported no DRC violation, and no setup or hold slack was
negative at either corner. The rows of the other seven units are carried
from earlier releases. Their source files are unchanged since release 1.3.1,
and ``rtl/ub_pkg.sv`` only gained constants and types and new fields in
``chan_bank_t``, the channel status and events and the feedforward trip
cause, none of which is a port type of these seven. ``make pnr`` itself was
not run.

For release 1.4.1 the tuner, the channel controller and the feedforward
table changed among the units that are laid out, the last two in their ports
(the table's ``stop_o`` and the controller's ``ff_stop_i``, which replaces
``ff_clear_i``). Each was laid out again once on its final RTL with
``make pnr-<unit>``, on four threads of an eight-core machine that was also
running simulation jobs, in 1 to 3 minutes. The fault manager did not change
and was laid out again only for the equivalence probe, with the figures of
its release 1.4 row. All four passed: every net was routed, the router
reported no DRC violation, and no setup or hold slack was negative at either
corner. The rows of the other sixteen units are carried from earlier
releases, and ``rtl/ub_pkg.sv`` did not change in release 1.4.1.

For release 1.4.2 only a comment of ``ub_chan_ctrl.sv`` changed among the
sources of the laid-out units. The channel controller was laid out again with
``make pnr-ub_chan_ctrl`` and passed with the figures of its release 1.4.1
run in every column of the table. The fault manager was laid out again only
for the equivalence probe and passed with the figures of its row. The other
rows are carried.

.. list-table:: Layout of each unit (``make pnr-<unit>``)
   :header-rows: 1

   * - unit
     - from
     - netlist cells
     - layout cells
     - area (um²)
     - core used (%)
     - setup, slow
     - hold, slow
     - setup, fast
     - hold, fast
   * - ``ub_frontend``
     - 1.1
     - 3,060
     - 3,446
     - 44,703
     - 44.0
     - 5.371
     - 0.214
     - 7.584
     - 0.185
   * - ``ub_ddc``
     - 1.1
     - 18,984
     - 21,683
     - 297,892
     - 44.1
     - 4.702
     - 0.253
     - 7.315
     - 0.181
   * - ``ub_cordic_vec``
     - 1.1
     - 5,364
     - 6,482
     - 100,890
     - 45.7
     - 5.481
     - 0.239
     - 7.799
     - 0.191
   * - ``ub_ref_pll``
     - 1.1
     - 10,472
     - 12,828
     - 191,042
     - 46.5
     - 4.764
     - 0.187
     - 5.487
     - 0.175
   * - ``ub_ref_monitor``
     - 1.1
     - 452
     - 672
     - 8,150
     - 56.6
     - 3.824
     - 0.545
     - 5.099
     - 0.205
   * - ``ub_rational_synth``
     - 1.1
     - 16,139
     - 19,856
     - 257,371
     - 46.6
     - 4.652
     - 0.271
     - 5.443
     - 0.176
   * - ``ub_rational_synth_large``
     - 1.1
     - 16,172
     - 19,594
     - 255,812
     - 46.3
     - 4.462
     - 0.298
     - 5.377
     - 0.174
   * - ``ub_ratio_nco``
     - 1.3
     - 18,248
     - 21,751
     - 293,129
     - 45.9
     - 4.010
     - 0.281
     - 5.829
     - 0.173
   * - ``ub_chan_ctrl``
     - 1.4.2
     - 20,112
     - 23,759
     - 334,944
     - 45.2
     - 4.528
     - 0.208
     - 5.401
     - 0.181
   * - ``ub_upconv``
     - 1.4
     - 6,541
     - 7,290
     - 96,270
     - 43.6
     - 5.302
     - 0.222
     - 8.216
     - 0.190
   * - ``ub_tuner``
     - 1.4.1
     - 2,049
     - 2,718
     - 37,712
     - 49.9
     - 4.513
     - 0.225
     - 5.388
     - 0.197
   * - ``ub_fault_mgr``
     - 1.4
     - 697
     - 1,142
     - 14,851
     - 57.1
     - 4.091
     - 0.210
     - 5.196
     - 0.194
   * - ``ub_freq_track``
     - 1.4
     - 1,163
     - 1,528
     - 20,759
     - 49.3
     - 4.054
     - 0.251
     - 5.203
     - 0.198
   * - ``ub_regfile_bank_chan``
     - 1.4
     - 7,534
     - 13,253
     - 191,573
     - 54.1
     - 2.718
     - 0.264
     - 4.656
     - 0.160
   * - ``ub_regfile_core_large``
     - 1.4
     - 8,452
     - 13,795
     - 196,819
     - 53.9
     - 3.512
     - 0.237
     - 4.953
     - 0.171
   * - ``ub_capture``
     - 1.4
     - 646
     - 1,285
     - 532,069
     - 91.1
     - 3.313
     - 0.192
     - 5.243
     - 0.193
   * - ``ub_ff_table``
     - 1.4.1
     - 12,231
     - 15,466
     - 728,393
     - 72.0
     - 3.047
     - 0.218
     - 4.907
     - 0.172
   * - ``ub_pulse_seq``
     - 1.4
     - 1,732
     - 3,014
     - 137,706
     - 49.2
     - 5.152
     - 0.222
     - 5.644
     - 0.184
   * - ``ub_vsum``
     - 1.4
     - 11,708
     - 13,718
     - 145,918
     - 45.2
     - 3.001
     - 0.248
     - 4.769
     - 0.167

The capture unit and the feedforward table use most of their cores because
their SRAM macros fill them. The largest netlist is that of ``ub_chan_ctrl``
with 20,112 cells, and ``ub_ddc`` comes next with 18,984, well inside the
40,000 cells that one layout may hold. ``ub_vsum`` has 11,708 cells for six
channels, most of them in the six summing trees. The least setup slack is
2.718 ns at the slow corner and 4.656 ns at the fast corner, both in
``ub_regfile_bank_chan``. The least hold slack is 0.187 ns at the slow corner
(``ub_ref_pll``) and 0.160 ns at the fast corner (``ub_regfile_bank_chan``),
under the margin that hold repair aims at but positive.

Capture layout
~~~~~~~~~~~~~~

``ub_capture`` is laid out with its two SRAM macros on a die of 893.76 by
729.54 um (``syn/layout/ub_capture.mk``). The macros sit side by side along
the top of the core with their pins facing down, and the logic takes the 14
rows below them. A 10 um halo keeps cells clear of the macro pins. Every port
is on the bottom edge, because no wire can cross a macro below Metal5. Metal5
stripes join the macros' ``VDD!``, ``VDDARRAY!`` and ``VSS!`` pins on Metal4
to the TopMetal1 stripes of the core grid. The latest path at the slow corner
runs from the macro output to ``read_data_q``, because the macro takes 8.9 ns
from clock to data. Hold repair added 215 buffers, 64 of them in front of
the macro inputs, whose hold time is up to 0.85 ns at the slow corner.

Feedforward table layout
~~~~~~~~~~~~~~~~~~~~~~~~

``ub_ff_table`` is laid out with its 2,048 x 64 macro (784.48 by 626.7 um)
on a die of 827.52 by 1,330.56 um (``syn/layout/ub_ff_table.mk``). The macro
spans the top of the core with its pins facing down, and the learning
pipeline takes the rows below it, where its cells use 46% of the area. The
halo, the ports on the bottom edge and the macro grid are those of the
capture unit. The latest path at the slow corner runs from the macro output
to ``fetched_q``, because this macro takes about 9.0 ns from clock to data.

Pulse sequencer layout
~~~~~~~~~~~~~~~~~~~~~~

``ub_pulse_seq`` is laid out with its 256 x 64 macro (784.48 by 118.78 um) on
a die of 827.52 by 400.68 um (``syn/layout/ub_pulse_seq.mk``). The macro
spans the top of the core with its pins facing down, and the sequencer and
the table window take the rows below it. The halo, the ports on the bottom
edge and the macro grid are those of the capture unit. The latest path at the
slow corner runs from ``bank_i`` to ``accept_o`` through logic only, within
the port budgets of the SDC. Hold repair added 600 buffers, a fifth of the
layout's cells, 56 of them in front of the macro inputs.

DRC and LVS
~~~~~~~~~~~

The kit's KLayout DRC deck is not part of ``make pnr``. One run of it on the
capture layout of release 1.0, without its extra and density rules, flagged
512 off-grid Metal1 pins, all inside the kit's own SRAM macro. It was not run
for any later release, and LVS was not run for any release.
