+incdir+../../../rtl/include
+incdir+../common
../../../rtl/ub_pkg.sv
../../../rtl/ub_ram_sp.sv
../../../rtl/ub_capture.sv
tb_ub_capture.sv
