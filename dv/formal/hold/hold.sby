[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 64
cover: mode cover
cover: depth 40
timeout 900
vcd_sim on

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove: read_slang -DUB_NO_ASSERT -DFORMAL -I include -G NCO_ADVANCE=0 ub_pkg.sv ub_synth_pkg.sv sincos_blackbox.sv pll_mult_blackbox.sv ub_divider.sv ub_phase_rotator.sv ub_ratio_nco.sv ub_rational_synth.sv ub_pll_filter.sv ub_ref_pll.sv ub_ref_monitor.sv formal_slot_timer.sv hold_formal.sv --top hold_formal
~prove: read_slang -DUB_NO_ASSERT -DFORMAL -I include ub_pkg.sv ub_synth_pkg.sv sincos_blackbox.sv pll_mult_blackbox.sv ub_divider.sv ub_phase_rotator.sv ub_ratio_nco.sv ub_rational_synth.sv ub_pll_filter.sv ub_ref_pll.sv ub_ref_monitor.sv formal_slot_timer.sv hold_formal.sv --top hold_formal
prep -top hold_formal
setundef -undriven -anyseq

[files]
include/ub_assert.svh ../../../rtl/include/ub_assert.svh
ub_pkg.sv ../../../rtl/ub_pkg.sv
ub_synth_pkg.sv ../../../rtl/ub_synth_pkg.sv
ub_divider.sv ../../../rtl/ub_divider.sv
ub_phase_rotator.sv ../../../rtl/ub_phase_rotator.sv
ub_ratio_nco.sv ../../../rtl/ub_ratio_nco.sv
ub_rational_synth.sv ../../../rtl/ub_rational_synth.sv
ub_pll_filter.sv ../../../rtl/ub_pll_filter.sv
ub_ref_pll.sv ../../../rtl/ub_ref_pll.sv
ub_ref_monitor.sv ../../../rtl/ub_ref_monitor.sv
formal_slot_timer.sv ../common/formal_slot_timer.sv
sincos_blackbox.sv ../rational/sincos_blackbox.sv
pll_mult_blackbox.sv
hold_formal.sv
