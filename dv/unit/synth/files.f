+incdir+../../../rtl/include
../../../rtl/ub_pkg.sv
../../../rtl/ub_synth_pkg.sv
../../../rtl/ub_sincos_table_pkg.sv
../../../rtl/ub_sincos.sv
../../../rtl/ub_timer.sv
../../../rtl/ub_divider.sv
../../../rtl/ub_phase_rotator.sv
../../../rtl/ub_ratio_nco.sv
../../../rtl/ub_rational_synth.sv
../../formal/rational/rational_invariant.sv
tb_synth.sv
