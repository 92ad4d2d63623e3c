[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DUB_NO_ASSERT -I. ub_regfile_bank.sv formal_regfile_bank.sv --top formal_regfile_bank
prep -top formal_regfile_bank

[files]
../../../rtl/ub_regfile_bank.sv
../../../rtl/include/ub_assert.svh
formal_regfile_bank.sv
