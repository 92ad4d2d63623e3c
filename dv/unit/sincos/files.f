+incdir+../../../rtl/include
../../../rtl/ub_pkg.sv
../../../rtl/ub_sincos_table_pkg.sv
../../../rtl/ub_sincos.sv
tb_ub_sincos.sv
