+incdir+../../rtl/include
../../rtl/ub_pkg.sv
../../rtl/ub_reg_pkg.sv
../../rtl/ub_regfile_bank.sv
../../rtl/ub_regfile_bank_ctrl.sv
../../rtl/ub_regfile_bank_synth.sv
../../rtl/ub_regfile_core.sv
// Read only for the SRAM switch that every synthesis run defines
../../rtl/ub_ram_sp.sv
ub_regfile_core_large.sv
