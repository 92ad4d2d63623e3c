+incdir+../../../rtl/include
../../../rtl/ub_pkg.sv
../../../rtl/ub_reg_pkg.sv
../../../rtl/ub_regfile_bank.sv
../../../rtl/ub_regfile_bank_ctrl.sv
../../../rtl/ub_regfile_bank_synth.sv
../../../rtl/ub_regfile_bank_chan.sv
../../../rtl/ub_regfile_core.sv
../../../rtl/ub_regfile.sv
tb_ub_regfile.sv
