[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DUB_NO_ASSERT -I include ub_pkg.sv ub_ram_sp.sv ub_capture.sv formal_capture.sv --top formal_capture
prep -top formal_capture

[files]
include/ub_assert.svh ../../../rtl/include/ub_assert.svh
ub_pkg.sv ../../../rtl/ub_pkg.sv
ub_ram_sp.sv ../../../rtl/ub_ram_sp.sv
ub_capture.sv ../../../rtl/ub_capture.sv
formal_capture.sv
