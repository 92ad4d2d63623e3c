[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 120
prove: mode prove

[engines]
bmc: smtbmc yices
prove: abc pdr

[script]
read_slang -DUB_NO_ASSERT -DFORMAL -I include ub_pkg.sv ub_synth_pkg.sv sincos_blackbox.sv ub_timer.sv ub_divider.sv ub_phase_rotator.sv ub_ratio_nco.sv ub_rational_synth.sv rational_invariant.sv rational_formal.sv --top rational_formal
prep -top rational_formal

[files]
include/ub_assert.svh ../../../rtl/include/ub_assert.svh
ub_pkg.sv ../../../rtl/ub_pkg.sv
ub_synth_pkg.sv ../../../rtl/ub_synth_pkg.sv
ub_timer.sv ../../../rtl/ub_timer.sv
ub_divider.sv ../../../rtl/ub_divider.sv
ub_phase_rotator.sv ../../../rtl/ub_phase_rotator.sv
ub_ratio_nco.sv ../../../rtl/ub_ratio_nco.sv
ub_rational_synth.sv ../../../rtl/ub_rational_synth.sv
sincos_blackbox.sv
rational_invariant.sv
rational_formal.sv
