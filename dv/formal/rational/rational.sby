[tasks]
bmc free
cover free
step moves
step_cover moves
second loads
second_cover loads

[options]
bmc: mode bmc
cover: mode cover
free: depth 48
step: mode bmc
step_cover: mode cover
moves: depth 49
second: mode bmc
second_cover: mode cover
loads: depth 67
timeout 900
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
free: read_slang -DUB_NO_ASSERT -DFORMAL -I include -G CASES=1 ub_pkg.sv ub_synth_pkg.sv sincos_blackbox.sv ub_divider.sv ub_phase_rotator.sv ub_ratio_nco.sv ub_rational_synth.sv rational_invariant.sv formal_slot_timer.sv rational_formal.sv --top rational_formal
moves: read_slang -DUB_NO_ASSERT -DFORMAL -I include -G SLOT_LENGTH=6 -G PREP_LENGTH=4 -G FIRST_P=3 -G FIRST_Q=5 -G LATER_P=7 -G LATER_Q=6 -G CASES=2 ub_pkg.sv ub_synth_pkg.sv sincos_blackbox.sv ub_divider.sv ub_phase_rotator.sv ub_ratio_nco.sv ub_rational_synth.sv rational_invariant.sv formal_slot_timer.sv rational_formal.sv --top rational_formal
loads: read_slang -DUB_NO_ASSERT -DFORMAL -I include -G SLOT_LENGTH=6 -G PREP_LENGTH=4 -G QUIET=1 -G NO_MOVES=1 -G FIRST_P=3 -G FIRST_Q=5 -G LATER_P=7 -G LATER_Q=6 -G CASES=4 ub_pkg.sv ub_synth_pkg.sv sincos_blackbox.sv ub_divider.sv ub_phase_rotator.sv ub_ratio_nco.sv ub_rational_synth.sv rational_invariant.sv formal_slot_timer.sv rational_formal.sv --top rational_formal
prep -top rational_formal

[files]
include/ub_assert.svh ../../../rtl/include/ub_assert.svh
ub_pkg.sv ../../../rtl/ub_pkg.sv
ub_synth_pkg.sv ../../../rtl/ub_synth_pkg.sv
ub_divider.sv ../../../rtl/ub_divider.sv
ub_phase_rotator.sv ../../../rtl/ub_phase_rotator.sv
ub_ratio_nco.sv ../../../rtl/ub_ratio_nco.sv
ub_rational_synth.sv ../../../rtl/ub_rational_synth.sv
formal_slot_timer.sv ../common/formal_slot_timer.sv
sincos_blackbox.sv
rational_invariant.sv
rational_formal.sv
