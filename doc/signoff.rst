Gate-level sign-off
===================

We sign off the netlists with three checks, all outside CI:

- ``make equiv`` proves the routed netlist of every laid-out unit equal to
  its RTL, and then shows on a planted difference that the proof can fail.
- ``make gate-sim`` runs two tests of the top-level testbench on the
  synthesized netlist of the small build.
- ``make gate-xcheck`` releases the synthesized netlist of each build from
  reset after starting every register and memory at an unknown value, and
  fails on any unknown or floating output.

The commands of the equivalence checker and the simulator are in
``tools/equivalence.mk``, and the targets in ``dv/gate/gate.mk``. The gate
checks read the netlists that ``make synth-ub_llrf_small`` and
``make synth-ub_llrf_large`` leave in ``build/syn``, so those run first.

Equivalence of the routed units
-------------------------------

Every unit that ``make pnr`` lays out on its own is checked by
``make equiv-<unit>``. The reference is written from the RTL as synthesis
reads it, with the assertions dropped. The candidate is the router's netlist
(``build/pnr/<unit>/final.v``), and the stages of the synthesis run whose
netlist the router got guide the search. The capture unit is read with
``UB_SRAM_MACROS`` defined, and its two SRAM macros are compared at their pins
in both designs.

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

``make gate-sim`` runs the ``latency`` and ``pll-lock`` tests of
``dv/top/ub_top_tb.sv`` on ``build/syn/ub_llrf_small/ub_llrf_small.v``. The
standard cells run from the kit's Verilog models without their specify
blocks, and the SRAM macros from the kit's functional models. Every register
and memory starts unknown. The bench is the RTL bench unchanged, because it
reads the design only through its ports, so every check of the RTL runs. The
latency test must also measure the same I/Q and A/P latencies as the RTL of
the same build (``make test-top-latency-small`` runs first).

Reset from unknown state
------------------------

``make gate-xcheck`` runs ``dv/gate/ub_gate_xcheck_tb.sv`` on the synthesized
netlists of both builds. Reset is low from time 0 and is released after one
clock, the shortest reset the specification allows. Every input is known from
the start. The converters deliver new random words at every clock, and no
interlock or limit switch is open.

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
only these reads show it. The capture windows are not read, because capture
words never written since power-up are unknown.

Faults were planted by hand in copies of the netlists to see the check fail.
A DAC output pin left unconnected failed at once in both builds, and a status
bit of the small build without its reset failed in the register reads.

Results
-------

Run times are wall-clock on a machine shared with other jobs, with three
threads, and each simulation time includes its compile. The netlists came from
``make synth-ub_llrf_small`` (30 s) and ``make synth-ub_llrf_large`` (41 s).
The large build's simulation took 0.9 GB of memory.

.. list-table::
   :header-rows: 1

   * - check
     - target
     - result
     - run time
   * - routed units
     - ``make equiv``
     - 14 of 14 units proved
     - 4 min 46 s
   * - planted difference
     - ``make equiv-probe``
     - not equivalent, as required
     - 1 s
   * - ``latency``, small build
     - ``make gate-sim``
     - passed, 29 and 49 clocks as in RTL
     - 4 s
   * - ``pll-lock``, small build
     - ``make gate-sim``
     - passed
     - 6 s
   * - small build from unknown state
     - ``make gate-xcheck``
     - passed, 5,252 clocks checked
     - 4 s
   * - large build from unknown state
     - ``make gate-xcheck``
     - passed, 6,020 clocks checked
     - 5 s

Each unit of ``make equiv``, with the cell instances of its routed netlist
(the SRAM macros included) and the checker's run time:

.. list-table::
   :header-rows: 1

   * - unit
     - routed cells
     - run time
     - result
   * - ``ub_frontend``
     - 3,446
     - 4 s
     - proved
   * - ``ub_ddc``
     - 21,683
     - 26 s
     - proved
   * - ``ub_cordic_vec``
     - 6,482
     - 3 s
     - proved
   * - ``ub_ref_pll``
     - 12,828
     - 14 s
     - proved
   * - ``ub_ref_monitor``
     - 672
     - under 1 s
     - proved
   * - ``ub_rational_synth``
     - 19,856
     - 47 s
     - proved
   * - ``ub_rational_synth_large``
     - 19,594
     - 48 s
     - proved
   * - ``ub_ratio_nco``
     - 21,565
     - 47 s
     - proved
   * - ``ub_chan_ctrl``
     - 16,650
     - 61 s
     - proved
   * - ``ub_upconv``
     - 7,314
     - 5 s
     - proved
   * - ``ub_tuner``
     - 2,281
     - 1 s
     - proved
   * - ``ub_fault_mgr``
     - 1,074
     - under 1 s
     - proved
   * - ``ub_capture``
     - 1,165
     - 1 s
     - proved, SRAM macros compared at their pins
   * - ``ub_regfile_large``
     - 63,364
     - 25 s
     - proved

Limits
------

- The glue that is not laid out on its own (``ub_channel``, ``ub_llrf`` with
  its timer and synchronizers, and the register file of the small build) is
  covered only by the gate-level tests, not by a proof.
- Each unit is laid out and proved with the parameters of its own top. The
  ratio NCO is proved as channel 0 only, and the other channel numbers are
  not proved.
- A proof of the whole small build's synthesized netlist (about 350,000
  cells) was tried by hand. It stayed undecided after 31 minutes without the
  reset named in the job, and after 50 minutes with it.
- The gate-level tests and the reset check run without timing. Setup and
  hold are left to static timing of the layout.
