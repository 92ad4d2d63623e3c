+incdir+../../../rtl/include
../../../rtl/ub_pkg.sv
../../../rtl/ub_synth_pkg.sv
../../../rtl/ub_sincos_table_pkg.sv
../../../rtl/ub_sincos.sv
../../../rtl/ub_phase_rotator.sv
../../../rtl/ub_rational_synth.sv
../../../rtl/ub_pll_mult.sv
../../../rtl/ub_pll_filter.sv
../../../rtl/ub_ref_pll.sv
../../../rtl/ub_ref_monitor.sv
tb_ub_ref_pll.sv
