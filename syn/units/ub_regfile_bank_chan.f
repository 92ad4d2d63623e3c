+incdir+../../rtl/include
../../rtl/ub_pkg.sv
../../rtl/ub_reg_pkg.sv
../../rtl/ub_regfile_bank.sv
../../rtl/ub_regfile_bank_chan.sv
// Read only for the SRAM switch that every synthesis run defines
../../rtl/ub_ram_sp.sv
