[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12
timeout 300

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DUB_NO_ASSERT -I include ub_pkg.sv ub_sync.sv ub_fault_mgr.sv ub_vsum.sv ub_upconv.sv formal_group.sv --top formal_group
prep -top formal_group
prove: cutpoint -noscopeinfo t:$mul

[files]
include/ub_assert.svh ../../../rtl/include/ub_assert.svh
ub_pkg.sv ../../../rtl/ub_pkg.sv
ub_sync.sv ../../../rtl/ub_sync.sv
ub_fault_mgr.sv ../../../rtl/ub_fault_mgr.sv
ub_vsum.sv ../../../rtl/ub_vsum.sv
ub_upconv.sv ../../../rtl/ub_upconv.sv
formal_group.sv
