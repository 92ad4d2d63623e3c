[tasks]
prove
prove_two
cover

[options]
prove: mode prove
prove: depth 8
prove_two: mode prove
prove_two: depth 8
cover: mode cover
cover: depth 44
timeout 1200

[engines]
smtbmc yices

[script]
prove: read_slang -DUB_NO_ASSERT -I include ub_pkg.sv ub_ram_sp.sv ub_pulse_seq.sv formal_slot_timer.sv formal_pulse_seq.sv --top formal_pulse_seq
prove_two: read_slang -DUB_NO_ASSERT -I include ub_pkg.sv ub_ram_sp.sv ub_pulse_seq.sv formal_slot_timer.sv formal_pulse_seq.sv --top formal_pulse_seq -G SEGMENTS=2
cover: read_slang -DUB_NO_ASSERT -DFORMAL_COVER -I include ub_pkg.sv ub_ram_sp.sv ub_pulse_seq.sv formal_slot_timer.sv formal_pulse_seq.sv --top formal_pulse_seq -G SEGMENTS=2
prep -top formal_pulse_seq

[files]
include/ub_assert.svh ../../../rtl/include/ub_assert.svh
ub_pkg.sv ../../../rtl/ub_pkg.sv
ub_ram_sp.sv ../../../rtl/ub_ram_sp.sv
ub_pulse_seq.sv ../../../rtl/ub_pulse_seq.sv
formal_slot_timer.sv ../common/formal_slot_timer.sv
formal_pulse_seq.sv
