+incdir+../../../rtl/include
../../../rtl/ub_pkg.sv
../../../rtl/ub_pll_mult.sv
../../../rtl/ub_pll_filter.sv
../../../rtl/ub_ref_pll.sv
tb_ub_ref_pll.sv
