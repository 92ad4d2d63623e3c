+incdir+../../../rtl/include
../../../rtl/ub_pkg.sv
../../../rtl/ub_sync.sv
../../../rtl/ub_fault_mgr.sv
../../../rtl/ub_upconv.sv
tb_ub_fault_mgr.sv
