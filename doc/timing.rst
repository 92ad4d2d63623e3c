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
   * - ``ub_llrf_small`` release
     - 375,354
     - 6,828,426
     - 2.34
     - 0.847
     - 0.0
     - ``drive_turn_q`` to ``u_polar_to_iq.u_sincos.lookup_q[5]`` in
       channel 2
   * - ``ub_llrf_large`` release
     - 695,461
     - 12,886,223
     - 1.99
     - 0.348
     - 0.0
     - ``u_nco.u_sincos_odd.sincos_o[8]`` to
       ``u_fwd_ddc.u_mixer.g_lane[1].u_cos.partial_q[1][21]`` in channel 2

The release rows add the trip flush of the controller and upconverter, the
capture drive fill, the tuner's bank timing and the registered load of
``TUNER_STEPS``, and come from the same targets on the tree of release 1.0.

The units that the changes touched, each synthesized as its own top with the
setting (``make synth-unit-<top>``, under 15 s each). The first four rows were
taken before the changes to the controller, the register file and the
compensator, the last three after them.

.. list-table::
   :header-rows: 1

   * - top
     - cells
     - estimate slack
     - netlist slack
     - worst netlist path
   * - ``ub_channel``
     - 97,212
     - 2.36
     - 0.617
     - ``u_fwd_ddc.u_comp.tap_q[31]`` to ``u_sin_im.partial_q[2][25]``
   * - ``ub_rational_synth_large``
     - 16,172
     - 19,594
     - 255,812
     - 46.3
     - 4.462
     - 0.298
     - 5.377
     - 0.174
   * - ``ub_ratio_nco``
     - 17,995
     - 2.71
     - 2.834
     - ``u_sincos_odd.lookup_q`` to ``u_sincos_odd.partial_q``
   * - ``ub_upconv``
     - 6,487
     - 2.70
     - 2.800
     - ``cos_product_q`` to ``sum_q``
   * - ``ub_sincos``
     - 3,810
     - 2.54
     - 2.954
     - ``lookup_q`` to ``partial_q``
   * - ``ub_chan_ctrl``
     - 14,302
     - 2.51
     - 2.492
     - ``u_gain.g_lane[0].value_q`` to ``u_gain.g_lane[0].partial_low_q``
   * - ``ub_regfile_large``
     - 39,212
     - 2.52
     - 2.450
     - ``rst_ni`` to ``capture_read_o``, port to port
   * - ``ub_ddc``
     - 18,984
     - 2.58
     - 2.158
     - ``u_cic_cos.first_q`` to ``u_cic_cos.first_x3_q``

Before its changes ``ub_regfile_large`` took 40,971 cells and 754,784 um², with
an estimate slack of 2.11 ns and a netlist slack of 1.744 ns on the path from
``paddr_i`` to ``prdata_o``. It now takes 735,617 um².

The other units were not synthesized again on their own, so their earlier
per-unit figures are not repeated here.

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
  then starts from two registers, as it does for ``term_q``.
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

Failing paths
-------------

No path fails in either build, by the estimate or by the netlist. The closest
ones are:

- The lookup of the polar to I/Q conversion, from the selected drive or
  setpoint to ``u_sincos.lookup_q``, with 0.847 ns in the small build of
  release 1.0 (0.669 ns before). In the large build its slack moved by about
  0.5 ns when only the register file changed, so it is the first path to
  watch.
- In the large build of release 1.0 the latest netlist path runs from the
  ratio NCO's sine output into a mixer product of the forward DDC, with
  0.348 ns.
- In the large build the estimate's latest path is the register file's read
  path from ``address_q`` to ``prdata_o``. It meets the clock with 1.76 ns to
  spare but misses the aimed budget by up to 0.74 ns, so synthesis gives up
  part of the aim there. Selecting the read data in the setup clock and
  registering them would close that gap, but every value that the
  specification ties to the access clock would then need a rule of its own.
- In the small build the estimate's latest path runs from the data output of
  a capture RAM macro to ``u_capture.read_data_q``. It meets the clock with
  2.33 ns to spare and misses the aimed budget by 0.17 ns.
- The compensator's partial products, which failed before, are no longer
  among the ten latest netlist paths of either build.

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
integrators take the bumpless load, as before. Both components of an I/Q
frame are clamped to the integrator limit of its phase 2, so a bank that lands
between their updates acts from the next frame. A trip now stops every frame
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

Layout
------

Both builds (375,000 and 696,000 cells) and the channel (97,000 cells) are
too large to lay out whole, so we lay out every unit of the block on its own.
``make pnr`` synthesizes each unit at the slow corner and takes its netlist
through the stock OpenROAD flow scripts for ``ihp-sg13g2`` to GDS, with the
one configuration ``syn/config.mk`` and the one SDC ``syn/ub_llrf.sdc``.
``make pnr-<unit>`` runs one unit. The run is outside CI.

Each unit is laid out at the parameters of the small build, except the
register file, which is laid out at those of the large build through its
wrapper ``ub_regfile_large``. Only the rational synthesizer differs between
the builds beyond that, so it is laid out twice, with the three channels of
the small build and with the six of the large build through its wrapper
``ub_rational_synth_large``. The ratio NCO is laid out as channel 0. The capture unit is synthesized with
``UB_SRAM_MACROS``, so it holds its two SRAM macros.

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
     - both loops, the shared gain multiplies and the polar to I/Q conversion
   * - ``ub_upconv``
     - the upconverter and DAC register of one channel
   * - ``ub_tuner``
     - the tuner controller of one channel
   * - ``ub_fault_mgr``
     - interlock synchronizer, trip sources and re-arm of one channel
   * - ``ub_regfile_large``
     - the register file of the large build (six channels)
   * - ``ub_capture``
     - the capture buffer of one channel with its two SRAM macros

The glue that holds these units is not laid out: ``ub_channel``,
``ub_llrf``, the timer ``ub_timer``, the limit switch synchronizers of
``ub_llrf`` (``ub_sync``) and the build tops ``ub_llrf_small`` and
``ub_llrf_large``. The interlock synchronizer belongs to the fault manager
and is laid out with it. The channel and the builds are past the 40,000
cells that we lay out in one piece, and the rest is a timer, a few registers
and the wiring between units. The paths between units are timed only by the whole-build synthesis
above. In every unit run the port budgets of the SDC stand for the other
side of those paths.

Flow
~~~~

- The netlist is synthesized for layout as for ``make synth``, and the same
  run writes its inner stages for the equivalence check. The flow takes the
  netlist as its own synthesis result.
- The floorplan aims at 40% of the core for cells and keeps the core 20 um
  inside the die, because the power ring needs that room. Placement aims at
  a density of 0.60. Only plain fill cells are placed.
- Per-unit settings are read from ``syn/layout/<unit>.mk`` where one exists.
  The capture unit places its macros, halo and macro grid there. The
  reference monitor and the large register file have more port bits than
  every second track of the die edge can hold, so their pins take every
  track, and the register file also puts them on Metal4 and Metal5.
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

``make pnr`` took 34 minutes on four threads of an eight-core machine that
was running other work at the same time. Every unit passed. Every net was
routed, the router reported no DRC violation, and the total negative setup
and hold slack was zero at both corners in every unit. The table gives the
cells of the synthesized netlist and of the layout, which adds port buffers,
the clock tree and repair, the cell area of the layout (macros included) and
its share of the core, and the worst slack in ns.

.. list-table:: Layout of each unit (``make pnr``)
   :header-rows: 1

   * - unit
     - netlist cells
     - layout cells
     - area (um²)
     - core used (%)
     - setup, slow
     - hold, slow
     - setup, fast
     - hold, fast
   * - ``ub_frontend``
     - 3,060
     - 3,446
     - 44,703
     - 44.0
     - 5.371
     - 0.214
     - 7.584
     - 0.185
   * - ``ub_ddc``
     - 18,984
     - 21,683
     - 297,892
     - 44.1
     - 4.702
     - 0.253
     - 7.315
     - 0.181
   * - ``ub_cordic_vec``
     - 5,364
     - 6,482
     - 100,890
     - 45.7
     - 5.481
     - 0.239
     - 7.799
     - 0.191
   * - ``ub_ref_pll``
     - 10,472
     - 12,828
     - 191,042
     - 46.5
     - 4.764
     - 0.187
     - 5.487
     - 0.175
   * - ``ub_ref_monitor``
     - 452
     - 672
     - 8,150
     - 56.6
     - 3.824
     - 0.545
     - 5.099
     - 0.205
   * - ``ub_rational_synth``
     - 16,139
     - 19,856
     - 257,371
     - 46.6
     - 4.652
     - 0.271
     - 5.443
     - 0.176
   * - ``ub_ratio_nco``
     - 17,995
     - 21,567
     - 292,971
     - 45.9
     - 4.763
     - 0.241
     - 5.833
     - 0.169
   * - ``ub_chan_ctrl``
     - 14,252
     - 16,657
     - 227,548
     - 44.9
     - 4.168
     - 0.210
     - 5.331
     - 0.184
   * - ``ub_upconv``
     - 6,472
     - 7,314
     - 95,570
     - 43.9
     - 5.023
     - 0.209
     - 7.877
     - 0.191
   * - ``ub_tuner``
     - 1,736
     - 2,281
     - 32,255
     - 49.2
     - 4.829
     - 0.232
     - 5.612
     - 0.192
   * - ``ub_fault_mgr``
     - 625
     - 1,074
     - 13,628
     - 58.5
     - 4.115
     - 0.211
     - 5.219
     - 0.191
   * - ``ub_regfile_large``
     - 39,284
     - 63,393
     - 958,607
     - 52.1
     - 2.015
     - 0.416
     - 4.391
     - 0.184
   * - ``ub_capture``
     - 577
     - 1,165
     - 531,060
     - 90.9
     - 3.399
     - 0.166
     - 5.085
     - 0.199

The capture unit uses 91% of its core because the two SRAM macros fill most
of it. The register file of the large build is the largest unit, with 39,284
netlist cells against the 40,000 that one layout may hold, and it has the
least setup slack (2.015 ns at the slow corner). The least hold slack is
0.166 ns (``ub_capture``, slow corner), a little under the margin that hold
repair aims at. The rows of ``ub_regfile_large`` and
``ub_rational_synth_large`` come from ``make pnr-ub_regfile_large`` and
``make pnr-ub_rational_synth_large``, run again after the rest, once the
register file top had gained its tuner load ports and the six-channel
synthesizer its own top.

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
from clock to data. Hold repair added 191 buffers, most of them in front of
the macro inputs, whose hold time is up to 0.85 ns at the slow corner.

The kit's KLayout DRC deck is not part of ``make pnr``. One run of it on the
capture layout, without its extra and density rules, flagged 512 off-grid
Metal1 pins, all inside the kit's own SRAM macro. LVS was not run.
