Timing at the slow corner
=========================

The block runs on one clock of 80 MHz (12.5 ns). We synthesize every unit as
its own top at the slow corner of IHP SG13G2 (1.08 V, 125 C) with the
technology LEF, and registers keep their own polarity. Every unit is
constrained by the shared ``syn/ub_llrf.sdc``:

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

Synthesis reports two figures, and they differ by more than a nanosecond on
most units:

- The estimate slack counts the wires, the clock tree and the port buffers
  that layout will add. Synthesis sizes the netlist against it and trades any
  time left over for area, so a unit whose estimate just meets is as small as
  it can be and no faster.
- The netlist slack is static timing of the synthesized netlist with an ideal
  clock, wires by fan-out and no buffering. The make targets print it and fail
  when it is negative.

Because of the trade for area, a unit whose estimate meets with a few tens of
picoseconds to spare shows a netlist slack of -0.4 to -1.5 ns spread over many
unrelated paths. A netlist slack that is positive means that even the smallest
netlist meets the clock (front end, detector, sine and cosine). A missed
estimate is a real failure and names one path to fix first.

Results
-------

Area is the cell area in um². Slacks are in ns. Each row comes from
``make synth-unit-<top>`` (``make synth-units`` runs them all, one after the
other, on four threads each).

.. list-table::
   :header-rows: 1

   * - top
     - cells
     - area
     - estimate slack
     - netlist slack
     - worst netlist path
   * - ``ub_llrf_small``
     - 387,296
     - 5,320,762
     - -0.66
     - -2.907
     - ``u_nco.rot_q`` to ``u_nco.rot_plus_q[47]`` in channel 1 (the estimate
       names ``u_nco.u_divider.carry_q`` to ``shift_q[59]``)
   * - ``ub_channel``
     - 108,726
     - 1,477,390
     - -0.06
     - -1.821
     - ``u_nco.rot_q[0]`` to ``u_nco.rot_plus_q[47]``
   * - ``ub_rational_synth``
     - 15,691
     - 220,137
     - 0.14
     - -0.985
     - ``synth_shadow_i[0]`` to ``freq_next_q[47]``
   * - ``ub_ref_pll``
     - 10,398
     - 165,840
     - 0.25
     - -0.244
     - ``u_i_square.low_pair_q[11]`` to ``u_i_square.product_q[35]``
   * - ``ub_regfile_large``
     - 39,553
     - 735,097
     - 0.02
     - -0.010
     - ``synth_land_i`` to a channel shadow register
   * - ``ub_frontend``
     - 3,120
     - 41,525
     - 2.13
     - 3.298
     - ``gain_q[8]`` to the gain multiply
   * - ``ub_ratio_nco``
     - 17,498
     - 245,990
     - 0.14
     - -1.159
     - ``new_rot_mag_rem_q[1]`` to ``new_rot_q[47]``
   * - ``ub_ddc``
     - 17,844
     - 255,045
     - 0.07
     - -2.079
     - ``carrier_i`` to a mixer partial product
   * - ``ub_cordic_vec``
     - 5,379
     - 89,204
     - 2.43
     - 3.056
     - ``stage_q[7]`` to ``stage_q[8]``
   * - ``ub_chan_ctrl``
     - 29,960
     - 406,787
     - 0.05
     - -1.543
     - ``u_ctrl_iq.integrator_q`` to ``u_ctrl_iq.sum_q``
   * - ``ub_upconv``
     - 6,227
     - 82,392
     - 0.57
     - -0.396
     - ``carrier_q`` to a slice product
   * - ``ub_sincos``
     - 3,822
     - 43,944
     - 0.11
     - 0.140
     - ``phase_i`` to the table register

``ub_regfile_large`` is a thin wrapper in ``syn/units/`` that fixes
``NUM_CHANNELS`` to 6, because the synthesis script takes no parameters.
Each run takes under a minute, and the small build whole takes about
25 seconds.

Failing paths
-------------

The first runs above found the worst paths in the ratio NCO: the rotator
update (``rot_q`` to ``rot_plus_q``), the rotator preparation
(``new_rot_mag_rem_q`` to ``new_rot_q``), the 48-bit adds fed straight from
the synthesizer bus, and the divider's 60-bit product sum in front of its
quotient rounds. We then changed the NCO and the divider without changing a
phase, a land strobe or the divider's schedule:

- ``rot_plus_q`` is loaded from a precomputed value in the clock that loads
  ``rot_q``, instead of adding one every clock;
- the rotator result, the doubled step and the odd-sample load value are added
  in two 24-bit halves over two clocks, which adds one preparation state and
  still leaves about 10 clocks of margin in the preparation;
- at the boundary clock the NCO only registers the operands chosen by the bus
  command, and the phase accumulators add them in the next clock;
- the divider keeps its product in carry-save form, adds it within 4-bit
  groups, and keeps the quotient together with the quotient plus one, so no
  carry runs through the rounds.

.. list-table:: After the NCO and divider changes
   :header-rows: 1

   * - top
     - cells
     - estimate slack
     - netlist slack
     - worst netlist path
     - target
   * - ``ub_channel``
     - 109,574
     - 0.45
     - -1.232
     - ``u_nco.rem_even_q[0]`` to ``u_nco.theta_even_q[47]``
     - ``make synth-unit-ub_channel``
   * - ``ub_llrf_small``
     - 393,828
     - -0.21
     - -2.267
     - ``u_nco.rem_odd_q[0]`` to ``u_nco.theta_odd_q[47]`` in channel 1
     - ``make synth-ub_llrf_small``
   * - ``ub_llrf_large``
     - 738,114
     - -0.15
     - -3.504
     - ``u_nco.ratio_q`` to ``u_nco.theta_odd_q[47]`` in channel 5
     - ``make synth-ub_llrf_large``

The per-unit table above was taken before these changes. What still fails in
the NCO is the 48-bit phase accumulator itself: the remainder carry and the
step add of ``theta_even_q`` and ``theta_odd_q`` share one clock, and the
sample phase must be exact in every clock. Spreading that add needs the
increment one clock earlier on the synthesizer bus. The divider's
``successor_q`` misses by about 0.6 ns. The whole builds also carry many
smaller misses spread over the controller and register file, which is the
pattern the trade for area leaves. We list the miss in the known issues.

The DDC mixer multiplies the carrier straight from its input port, so in the
unit run the port delay and the first partial product share one clock. In the
channel run the carrier comes from a register of the NCO, and no mixer path
is negative.

Controller path
---------------

The controller, the polar to I/Q conversion and the upconverter meet the
estimate, and the estimate of no larger run names one of their paths. Two
stages were rebalanced without changing a result bit or a latency:

- the anti-windup gate now acts in the clamp clock, so the integrator add
  (``sum_q`` in the I/Q loop, ``amp_sum_q`` in the amplitude/phase loop)
  starts from a register instead of a zero test and a gate;
- the amplitude times sine and cosine product of ``ub_polar_to_iq`` is formed
  as four quarter products, summed in the clock that follows.

In whole small build runs before and after these changes, the controller's
negative netlist endpoints fell from 291 to 70 and its worst netlist slack
rose from -2.7 ns to -0.8 ns. The rest are spread over the gain multiplies
and integrators, in the pattern that the trade for area leaves.

The gain multiplies no longer take their gains straight from ``bank_i`` (see
below). Each operand is registered in the phase of the frame that uses it, so
a commit still applies from the frame in which the bank lands.

Channel controller area
~~~~~~~~~~~~~~~~~~~~~~~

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
and 64 clocks and are equal in both builds. The worst netlist path, which the
estimate names as well, now runs from an operand register of the shared
multiplies (``u_gain.g_lane[0].value_q``) to a partial product.
