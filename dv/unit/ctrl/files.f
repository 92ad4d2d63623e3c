+incdir+../../../rtl/include
../../../rtl/ub_pkg.sv
../../../rtl/ub_sincos_table_pkg.sv
../../../rtl/ub_sincos.sv
../../../rtl/ub_polar_to_iq.sv
../../../rtl/ub_setpoint_ramp.sv
../../../rtl/ub_ctrl_gain.sv
../../../rtl/ub_ctrl_iq.sv
../../../rtl/ub_ctrl_ap.sv
../../../rtl/ub_ctrl_sel.sv
../../../rtl/ub_chan_ctrl.sv
../../../rtl/ub_upconv.sv
tb_ub_chan_ctrl.sv
