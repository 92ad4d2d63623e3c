+incdir+../../../rtl/include
../../../rtl/ub_pkg.sv
../../../rtl/ub_rx_pkg.sv
../../../rtl/ub_cordic_atan_pkg.sv
../../../rtl/ub_timer.sv
../../../rtl/ub_rx_mult.sv
../../../rtl/ub_frontend.sv
../../../rtl/ub_mixer.sv
../../../rtl/ub_cic_decim.sv
../../../rtl/ub_comp_fir.sv
../../../rtl/ub_ddc.sv
../../../rtl/ub_cordic_vec.sv
tb_ddc.sv
