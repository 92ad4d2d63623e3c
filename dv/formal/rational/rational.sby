# Bounded proof of 44 clocks from reset at a 4-bit phase, q up to 7, 8-clock slots and
# 3-slot preparations. The cover task shows a trace within the same depth in which a ratio
# load lands and the word changes after it.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 44
cover: mode cover
cover: depth 44
timeout 900

[engines]
smtbmc yices

[script]
read_slang -DUB_NO_ASSERT -DFORMAL -I include ub_pkg.sv ub_synth_pkg.sv sincos_blackbox.sv ub_divider.sv ub_phase_rotator.sv ub_ratio_nco.sv ub_rational_synth.sv rational_invariant.sv rational_formal.sv --top rational_formal
prep -top rational_formal

[files]
include/ub_assert.svh ../../../rtl/include/ub_assert.svh
ub_pkg.sv ../../../rtl/ub_pkg.sv
ub_synth_pkg.sv ../../../rtl/ub_synth_pkg.sv
ub_divider.sv ../../../rtl/ub_divider.sv
ub_phase_rotator.sv ../../../rtl/ub_phase_rotator.sv
ub_ratio_nco.sv ../../../rtl/ub_ratio_nco.sv
ub_rational_synth.sv ../../../rtl/ub_rational_synth.sv
sincos_blackbox.sv
rational_invariant.sv
rational_formal.sv
