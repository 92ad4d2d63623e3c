[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DUB_NO_ASSERT -I include ub_pkg.sv ub_sync.sv ub_fault_mgr.sv formal_fault_mgr.sv --top formal_fault_mgr
prep -top formal_fault_mgr

[files]
include/ub_assert.svh ../../../rtl/include/ub_assert.svh
ub_pkg.sv ../../../rtl/ub_pkg.sv
ub_sync.sv ../../../rtl/ub_sync.sv
ub_fault_mgr.sv ../../../rtl/ub_fault_mgr.sv
formal_fault_mgr.sv
