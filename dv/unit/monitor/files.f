+incdir+../../../rtl/include
../../../rtl/ub_pkg.sv
../../../rtl/ub_ref_monitor.sv
tb_ub_ref_monitor.sv
