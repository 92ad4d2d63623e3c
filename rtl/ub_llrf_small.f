+incdir+include
ub_pkg.sv
ub_reg_pkg.sv
ub_synth_pkg.sv
ub_rx_pkg.sv
ub_cordic_atan_pkg.sv
ub_sincos_table_pkg.sv
ub_capture.sv
ub_chan_ctrl.sv
ub_channel.sv
ub_cic_decim.sv
ub_comp_fir.sv
ub_cordic_vec.sv
ub_ctrl_ap.sv
ub_ctrl_sel.sv
ub_ctrl_gain.sv
ub_ctrl_iq.sv
ub_ddc.sv
ub_divider.sv
ub_fault_mgr.sv
ub_ff_learn.sv
ub_ff_table.sv
ub_freq_track.sv
ub_frontend.sv
ub_mixer.sv
ub_phase_rotator.sv
ub_pll_filter.sv
ub_pll_mult.sv
ub_polar_to_iq.sv
ub_pulse_seq.sv
ub_ram_sp.sv
ub_ratio_nco.sv
ub_rational_synth.sv
ub_ref_monitor.sv
ub_ref_pll.sv
ub_regfile.sv
ub_regfile_bank.sv
ub_regfile_bank_chan.sv
ub_regfile_bank_ctrl.sv
ub_regfile_bank_synth.sv
ub_regfile_core.sv
ub_rx_mult.sv
ub_setpoint_ramp.sv
ub_sincos.sv
ub_sync.sv
ub_timer.sv
ub_tuner.sv
ub_upconv.sv
ub_vsum.sv
ub_llrf.sv
ub_llrf_small.sv
