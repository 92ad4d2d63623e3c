+incdir+../../rtl/include
../../rtl/ub_pkg.sv
../../rtl/ub_reg_pkg.sv
../../rtl/ub_synth_pkg.sv
../../rtl/ub_rx_pkg.sv
../../rtl/ub_cordic_atan_pkg.sv
../../rtl/ub_sincos_table_pkg.sv
