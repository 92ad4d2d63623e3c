+incdir+../../../rtl/include
+incdir+../common
../../../rtl/ub_pkg.sv
../../../rtl/ub_ram_sp.sv
../../../rtl/ub_pll_mult.sv
../../../rtl/ub_ff_learn.sv
../../../rtl/ub_ff_table.sv
tb_ub_ff_table.sv
