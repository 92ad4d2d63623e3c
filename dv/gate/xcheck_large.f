+define+UB_BUILD_LARGE
+incdir+../tb
-F packages.f
../tb/ub_tb_pkg.sv
../tb/ub_apb_if.sv
ub_gate_xcheck_tb.sv
