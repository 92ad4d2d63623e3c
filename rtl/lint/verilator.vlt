`verilator_config

// Shared packages hold constants for every unit, the testbenches and the
// register header, so a build that leaves some of them unread is expected.
lint_off -rule UNUSEDPARAM -file "*rtl/ub_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/ub_reg_pkg.sv"

// An output that a unit leaves open is connected by name to nothing, on
// purpose, so the open pin stays visible. Missing pins are still refused.
lint_off -rule PINCONNECTEMPTY

// Every unit takes the whole timing and bank buses and reads only the fields
// it needs. A bus that a unit does not read at all is still reported.
lint_off -rule UNUSEDSIGNAL -file "*rtl/*.sv" -match "Bits of signal are not used: 'timing_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/*.sv" -match "Bits of signal are not used: 'ctrl_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/*.sv" -match "Bits of signal are not used: 'bank_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/*.sv" -match "Bits of signal are not used: 'synth_bus_i'*"

// Rounded and truncated results keep only the bits above the rounding point
// (and, for the odd-sample base phase, below the wrap). The dropped bits are
// left unloaded on purpose, and synthesis removes their logic.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ub_upconv.sv" -match "Bits of signal are not used: 'sum_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ub_ctrl_ap.sv" -match "Bits of signal are not used: 'phase_raw_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ub_ctrl_ap.sv" -match "Bits of signal are not used: 'phase_increment_hold_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ub_polar_to_iq.sv" -match "Bits of signal are not used: 'scaled_sum'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ub_polar_to_iq.sv" -match "Bits of signal are not used: 'product_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ub_sincos.sv" -match "Bits of signal are not used: 'sum'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ub_rational_synth.sv" -match "Bits of signal are not used: 'base_odd_sum'*"

// The channel reads its NCO's phases only to check the selected carrier
// phase against them, so the ratio and remainders stay unloaded.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ub_channel.sv" -match "Bits of signal are not used: 'nco_phase'*"
