+incdir+../../../rtl/include
+incdir+../common
../../../rtl/ub_pkg.sv
../../../rtl/ub_tuner.sv
tb_ub_tuner.sv
