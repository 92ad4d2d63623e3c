+incdir+../../build/model
+incdir+../tb
+incdir+.
../tb/ub_tb_pkg.sv
../tb/ub_apb_if.sv
../tb/ub_interlock_model.sv
../tb/ub_motor_model.sv
ub_top_tb.sv
