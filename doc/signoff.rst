Gate-level sign-off
===================

We sign off the netlists with three checks, all outside CI:

- ``make equiv`` proves the routed netlist of every laid-out unit equal to
  its RTL, and then shows on a planted difference that the proof can fail.
- ``make gate-sim`` runs eight tests of the top-level testbench on the
  synthesized netlists of both builds.
- ``make gate-xcheck`` releases the synthesized netlist of each build from
  reset after starting every register and memory at an unknown value, and
  fails on any unknown or floating output.

The commands of the equivalence checker and the simulator are in
``tools/equivalence.mk``, and the targets in ``dv/gate/gate.mk``. The gate
checks read the netlists that ``make synth`` leaves in ``build/syn``, so it
runs first.

Equivalence of the routed units
-------------------------------

Every unit that ``make pnr`` lays out on its own is checked by
``make equiv-<unit>``. The reference is written from the RTL as synthesis
reads it, with the assertions dropped. The candidate is the router's netlist
(``build/pnr/<unit>/final.v``), and the stages of the synthesis run whose
netlist the router got guide the search. The capture unit, the feedforward
table and the pulse sequencer are read with ``UB_SRAM_MACROS`` defined, and
their SRAM macros (two in the capture unit, one in each of the others) are
compared at their pins in both designs.

The proof claims that the netlist can replace the RTL, with one clock
(``clk_i``):

- Every power-up state of the netlist behaves as some power-up state of the
  RTL, from the first clock and without a reset.
- Registers are not paired one to one, because synthesis drops register bits
  that are constant or never read.
- An unknown value in the RTL must be matched by the netlist for every value
  it can take.
- Pulses on the clock and reset nets are guarded on a best-effort basis only,
  and no clock crossing is signed off. The asynchronous inputs behind the
  two-flop synchronizers (``interlock_ni``, ``tuner_limit_ni``) are proved as
  if they were synchronous.

Only an equivalent verdict with exit 0 passes. A difference, an undecided
run, a refused input or a run past the limit fails, and ``make equiv`` lists
every unit with its verdict. A failed unit also lists the sources that
changed since its layout's synthesis run, because a layout of older RTL cannot
be proved against the RTL of today.

The routed netlists hold the clock tree, repair buffers, hold delay cells and
tie cells, all of which the checker reads by their Liberty functions. The
router writes no fill cells into them.

``make equiv-probe`` shows that the check can fail. Once ``ub_fault_mgr`` is
proved, it changes one NAND2 of the routed netlist into a NOR2 in a copy, and
passes only on a not-equivalent verdict.

Gate-level tests
----------------

``make gate-sim`` runs the ``latency``, ``pll-lock``, ``sel-latency``,
``ff-latency``, ``ff-trigger``, ``vs-latency``, ``vs-trip`` and
``pulse-latency`` tests of ``dv/top/ub_top_tb.sv`` on
``build/syn/ub_llrf_small/ub_llrf_small.v`` and
``build/syn/ub_llrf_large/ub_llrf_large.v``, one target per test and build
(``make gate-sim-<test>-<build>``). The standard cells run from the kit's
Verilog models without their specify blocks, and the SRAM macros from the
kit's functional models. Every register and memory starts unknown. The bench
is the RTL bench unchanged, because it reads the design only through its
ports, so every check of the RTL runs.

The latency tests must also measure the latencies that the RTL of the same
build measured. ``make gate-sim-latency-<build>`` first runs
``make test-top-latency-<build>`` and requires its I/Q and A/P figures, and
``make gate-sim-sel-latency-<build>`` first runs
``make test-top-sel-latency-<build>`` and requires its SEL figure. The
feedforward latency test checks that a playing table keeps the I/Q latency,
so ``make gate-sim-ff-latency-<build>`` also runs
``make test-top-latency-<build>`` first and takes its figures, as the RTL
test does. ``make gate-sim-vs-latency-<build>`` first runs
``make test-top-vs-latency-<build>`` and requires its I/Q, A/P and SEL
figures in every group configuration. The pulse latency test checks that
the loops keep their latencies inside a pulse, so
``make gate-sim-pulse-latency-<build>`` also runs
``make test-top-latency-<build>`` first and takes its figures, as the RTL
test does. A missing or unreadable RTL figure fails the gate test.
``make gate-sim`` runs every target even after one fails and lists each
one's result.

Reset from unknown state
------------------------

``make gate-xcheck`` runs ``dv/gate/ub_gate_xcheck_tb.sv`` on the synthesized
netlists of both builds. Reset is low from time 0 and is released after one
clock, the shortest reset the specification allows. Every input is known from
the start. The converters deliver new random words at every clock, no
interlock or limit switch is open, and the feedforward trigger input toggles
now and then.

Just before the release the bench checks the reset values of the specification
(``dac_data_o`` zero, ``trip_o``, the tuner outputs, ``irq_o`` and
``pready_o`` low). From the release on it samples every output at each
falling edge and fails on any X or Z bit of ``dac_data_o``, ``trip_o``,
``tuner_step_o``, ``tuner_dir_o``, ``irq_o``, ``prdata_o``, ``pready_o`` and
``pslverr_o``.

The bench first runs 4,096 clocks with the bus idle. That is 256 update slots
and 64 times the A/P loop latency limit, so every pipeline from an input to a
port has been refilled many times over, and every slot-driven update has run
at its reset setting. It then reads every word of the global registers, both
global banks and each channel's bank and local registers once (576 reads on
the small build, 960 on the large one), and keeps checking the ports. An
unknown register can hide behind an interrupt enable that resets to zero, so
only these reads show it. The feedforward registers lie among the words
read. The capture windows are not read, because capture words never written
since power-up are unknown. The feedforward table windows are not read
either, although the clear that follows reset leaves every entry zero within
683 frames, and neither are the pulse table windows, which the clear after
reset leaves zero by clock 511.

For release 1.0, faults were planted by hand in copies of the netlists to
see the check fail. A DAC output pin left unconnected failed at once in both
builds, and a status bit of the small build without its reset failed in the
register reads. No fault was planted for release 1.1 or 1.2.

Results
-------

These results are those of release 1.3, which adds vector-sum control.
Every target ran with ``BUILD=build/rel`` on a machine shared with coverage
and mutant jobs, with three simulator threads, and each simulation time
includes its compile. The netlists came from ``make synth-ub_llrf_small`` and
``make synth-ub_llrf_large`` on the final RTL except the capture unit's
select (below). The large build's netlist of that release missed the slow
corner by 0.046 ns (``doc/timing.rst``). The gate-level runs are without
timing and do not depend on it.

``make equiv`` itself was not run, because it also checks the nine units that
were not laid out again (``doc/timing.rst``). We ran ``make equiv-<unit>``
for each of the nine units laid out for release 1.3, after its last layout,
and then ``make equiv-probe``. The RTL of the other nine did not change, so
their proofs of release 1.1 and 1.2 still stand.

The capture unit's source select lost an empty default arm after the
gate-level runs, when coverage showed that no source value reaches it. The
capture unit was laid out and proved again after that change. The build
netlists of the gate-level runs were synthesized before it; the arm assigned
nothing, and the builds were not synthesized again to show that they are
unchanged.

.. list-table::
   :header-rows: 1

   * - check
     - target
     - result
     - run time
   * - routed units
     - ``make equiv-<unit>``
     - 9 of 9 units laid out for release 1.3 proved
     - under 1 s to 62 s each
   * - routed units, release 1.3.1
     - ``make equiv-ub_chan_ctrl``, ``make equiv-ub_freq_track``,
       ``make equiv-ub_ff_table``, ``make equiv-ub_fault_mgr``
     - 4 of 4 units laid out for release 1.3.1 proved
     - 52 s, 3 s, 7 s and 1 s
   * - planted difference
     - ``make equiv-probe``
     - not equivalent, as required
     - 2 s
   * - routed units, release 1.4
     - ``make equiv-<unit>``
     - 12 of 12 units laid out for release 1.4 proved
     - 1 s to 44 s each
   * - planted difference, release 1.4
     - ``make equiv-probe``
     - not equivalent, as required
     - 55 s
   * - seven tests, small build
     - ``make gate-sim-<test>-small``
     - passed; 30 and 51 clocks in ``latency``, 51 in ``sel-latency``, 30
       with the table playing, and 30 / 51 / 51 in every group configuration
       of ``vs-latency``, as in RTL
     - 4 to 13 s each
   * - seven tests, large build
     - ``make gate-sim-<test>-large``
     - passed, the same figures
     - 11 to 19 s each
   * - small build from unknown state
     - ``make gate-xcheck``
     - passed, 5,252 clocks checked
     - 4 s
   * - large build from unknown state
     - ``make gate-xcheck``
     - passed, 6,020 clocks checked
     - 7 s
   * - eight tests, small build, release 1.4
     - ``make gate-sim-<test>-small``
     - passed; the figures of release 1.3, and in ``pulse-latency`` 30 and
       51 clocks inside a pulse and the clocks of segment 0 and of the first
       DAC word of RTL for all 32 triggers
     - 10 to 34 s each
   * - eight tests, large build, release 1.4
     - ``make gate-sim-<test>-large``
     - passed, the same figures
     - 19 to 44 s each
   * - small build from unknown state, release 1.4
     - ``make gate-xcheck``
     - passed, 5,252 clocks checked
     - 6 s
   * - large build from unknown state, release 1.4
     - ``make gate-xcheck``
     - passed, 6,020 clocks checked
     - 10 s
   * - routed units, release 1.4.1
     - ``make equiv-ub_tuner``, ``make equiv-ub_chan_ctrl``,
       ``make equiv-ub_ff_table``, ``make equiv-ub_fault_mgr``
     - 4 of 4 units laid out for release 1.4.1 proved
     - under 1 s, 8 s, 11 s and under 1 s
   * - planted difference, release 1.4.1
     - ``make equiv-probe``
     - not equivalent, as required
     - 14 s
   * - eight tests, small build, release 1.4.1
     - ``make gate-sim-<test>-small``
     - passed, the figures of release 1.4
     - 2 to 13 s each
   * - eight tests, large build, release 1.4.1
     - ``make gate-sim-<test>-large``
     - passed, the same figures
     - 3 to 19 s each
   * - small build from unknown state, release 1.4.1
     - ``make gate-xcheck``
     - passed, 5,252 clocks checked
     - 2 s
   * - large build from unknown state, release 1.4.1
     - ``make gate-xcheck``
     - passed, 6,020 clocks checked
     - 4 s

The gate-level ``vs-trip`` test passed 274 checks on the small build and 566
on the large one, with every member's interlock, collapse and forward source
zeroing its leader's DAC at the clock the RTL gives. The reset check read 576
register words of the small build and 960 of the large one and none returned
an unknown bit.

For release 1.3.1 the channel controller, the frequency tracker and the
feedforward table changed among the units that are laid out, so they were
laid out again (see "Timing at the slow corner", section Layout) and proved
again after their layouts on the final RTL, with ``make equiv-ub_chan_ctrl``,
``make equiv-ub_freq_track`` and ``make equiv-ub_ff_table``. The fault
manager did not change, and it was laid out and proved again only so that
``make equiv-probe`` could run on this release's flow. All four were proved
equivalent, and the probe was found not equivalent as required. The
gate-level tests and the reset check ran on the netlists of the final
``make synth`` run, which hold the register stage of the conversion, and
gave the figures of the table, the same as in RTL. The gate-level
``vs-trip`` test passed the same 274 and 566 checks as at release 1.3.

For release 1.4 the eight gate-level tests and the reset check ran with
``BUILD=build/timing`` on the netlists of the final ``make synth`` runs,
which hold the pulse sequencers and the changes for timing of this release
(see "Timing at the slow corner"). The machine was shared with layout,
coverage and mutant jobs, and the simulator ran on three threads. All
sixteen targets of ``make gate-sim`` and both reset checks passed. The
latency tests gave 30 and 51 clocks, 51 for SEL and 30 / 51 / 51 in every
group configuration, the same as in RTL. ``pulse-latency`` played 32 pulses
in each build, from the input and from software, in I/Q and
amplitude/phase mode, with ``PULSE_DELAY`` 0 and 1,000 and eight from each
frame phase. Each started segment 0 and gave its first DAC word in the
same clocks as ``make test-top-pulse-latency-<build>`` in RTL, and the
loops kept 30 and 51 clocks inside the pulse, in 648 checks on the small
build and 1,113 on the large one. ``vs-trip`` passed the same 274 and 566
checks as before. The reset check read 576 register words of the small
build and 960 of the large one, the pulse registers among them, and none
returned an unknown bit.

For release 1.4 the twelve units that were laid out again (see "Timing at
the slow corner", section Layout) were proved with ``make equiv-<unit>``
after their layouts on the final RTL, with ``BUILD=build/layout``, and then
``make equiv-probe`` ran on the new fault manager. All twelve were proved
equivalent, the pulse sequencer with its 256 x 64 macro compared at its pins,
and the probe was found not equivalent as required. ``make equiv`` itself
was not run. The other seven units did not change, so their proofs of
earlier releases still stand.

For release 1.4.1 the tuner, the channel controller and the feedforward
table were proved with ``make equiv-<unit>`` after their layouts on their
final RTL, and the fault manager, laid out again for the purpose, was proved
before ``make equiv-probe`` ran on it. All four were proved equivalent, the
feedforward table with its macro compared at its pins, and the probe was
found not equivalent as required. The eight gate-level tests and the reset
check ran on the netlists of the final ``make synth`` run of this release,
with three simulator threads on a machine shared with simulation jobs. All
sixteen targets of ``make gate-sim`` and both reset checks passed with the
figures of release 1.4: 30 and 51 clocks in ``latency``, 51 in
``sel-latency``, 30 / 51 / 51 in every group configuration, 274 and 566
checks in ``vs-trip``, and 648 and 1,113 in ``pulse-latency``, with every
segment 0 and first DAC word in the clocks of RTL. ``make equiv`` itself was
not run, and the other fifteen units keep their proofs of earlier releases.

For release 1.4.2, whose RTL differs from release 1.4.1 in one comment of
``ub_chan_ctrl.sv``, the channel controller's new layout was proved
equivalent with ``make equiv-ub_chan_ctrl`` in 22 s, and the fault manager,
laid out again for the purpose, was proved before ``make equiv-probe`` found
its planted difference not equivalent. ``make gate-sim`` and
``make gate-xcheck`` ran on the netlists of this release's ``make synth`` on
an otherwise idle machine. All sixteen gate-level targets and both reset
checks passed with the figures of release 1.4.1, and the reset checks covered
5,252 and 6,020 clocks. ``make equiv`` itself was not run, and the other
seventeen units keep their proofs of earlier releases.

Release 1.4.3 has the RTL of release 1.4.2, so no unit was laid out again and
no equivalence run was made, and every unit keeps its proof of an earlier
release. ``make gate-sim`` and ``make gate-xcheck`` ran on the netlists of
this release's ``make synth`` on a machine shared with simulation jobs. All
sixteen gate-level targets and both reset checks passed with the figures of
release 1.4.1, and the reset checks covered 5,252 and 6,020 clocks.

Each unit with the cell instances of its routed netlist (the SRAM macros
included) and the checker's run time, from ``make equiv-<unit>``. Rows of
earlier releases are carried from those releases. The routed netlist leaves
out the antenna diodes that the router placed, so a unit with diodes has
fewer cells here than in the layout table, up to 18 in
``ub_regfile_core_large``.

.. list-table::
   :header-rows: 1

   * - unit
     - from
     - routed cells
     - run time
     - result
   * - ``ub_frontend``
     - 1.1
     - 3,446
     - 4 s
     - proved
   * - ``ub_ddc``
     - 1.1
     - 21,683
     - 20 s
     - proved
   * - ``ub_cordic_vec``
     - 1.1
     - 6,482
     - 1 s
     - proved
   * - ``ub_ref_pll``
     - 1.1
     - 12,828
     - 5 s
     - proved
   * - ``ub_ref_monitor``
     - 1.1
     - 672
     - 1 s
     - proved
   * - ``ub_rational_synth``
     - 1.1
     - 19,856
     - 14 s
     - proved
   * - ``ub_rational_synth_large``
     - 1.1
     - 19,594
     - 14 s
     - proved
   * - ``ub_ratio_nco``
     - 1.3
     - 21,751
     - 61 s
     - proved
   * - ``ub_chan_ctrl``
     - 1.4.1
     - 23,743
     - 8 s
     - proved
   * - ``ub_upconv``
     - 1.4
     - 7,290
     - 9 s
     - proved
   * - ``ub_tuner``
     - 1.4.1
     - 2,718
     - under 1 s
     - proved
   * - ``ub_fault_mgr``
     - 1.4
     - 1,142
     - 1 s
     - proved
   * - ``ub_freq_track``
     - 1.4
     - 1,528
     - 1 s
     - proved
   * - ``ub_regfile_bank_chan``
     - 1.4
     - 13,251
     - 8 s
     - proved
   * - ``ub_regfile_core_large``
     - 1.4
     - 13,777
     - 7 s
     - proved
   * - ``ub_capture``
     - 1.4
     - 1,285
     - 2 s
     - proved, SRAM macros compared at their pins
   * - ``ub_ff_table``
     - 1.4.1
     - 15,458
     - 11 s
     - proved, SRAM macro compared at its pins
   * - ``ub_pulse_seq``
     - 1.4
     - 3,012
     - 2 s
     - proved, SRAM macro compared at its pins
   * - ``ub_vsum``
     - 1.4
     - 13,718
     - 7 s
     - proved

The channel controller took 8 s, against 44 s at release 1.4, 52 s at
release 1.3.1, 55 s at release 1.3, 108 s at release 1.2 and 16 s at release
1.1, each on a machine that was also running other jobs.

Limits
------

- The glue that is not laid out on its own (``ub_channel``, ``ub_llrf`` with
  its timer, its synchronizers and the edge detector of ``ff_trigger_i``,
  the register file top ``ub_regfile`` of each build and the core of the
  small build's register file) is covered only by the gate-level tests, not
  by a proof.
- Each unit is laid out and proved with the parameters of its own top. The
  ratio NCO is proved as channel 0 only, and the other channel numbers are
  not proved. The channel bank of the register file is proved as channel 0;
  its ``CHANNEL`` parameter sets only the reset value of ``VS_LEADER``, and
  the other values are not proved. The feedforward table has no parameters,
  so its one proof stands for every channel of both builds. The pulse
  sequencer keeps its default parameters in every channel of both builds, so
  its one proof stands for all of them as well. ``ub_vsum`` is
  proved at six channels, the large build's, and not at three.
- A proof of the whole small build's synthesized netlist was tried by hand
  for release 1.0 (about 350,000 cells then). It stayed undecided after 31
  minutes without the reset named in the job, and after 50 minutes with it.
  It was not tried again for release 1.1 or 1.2.
- The gate-level tests and the reset check run without timing. Setup and
  hold are left to static timing of the layout.
