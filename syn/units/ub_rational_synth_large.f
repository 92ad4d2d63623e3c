+incdir+../../rtl/include
../../rtl/ub_pkg.sv
../../rtl/ub_synth_pkg.sv
../../rtl/ub_sincos_table_pkg.sv
../../rtl/ub_phase_rotator.sv
../../rtl/ub_sincos.sv
../../rtl/ub_rational_synth.sv
ub_rational_synth_large.sv
