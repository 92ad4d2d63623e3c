+incdir+../../../rtl/include
../../../rtl/ub_pkg.sv
../../../rtl/ub_ram_sp.sv
tb_ub_ram_sp.sv
