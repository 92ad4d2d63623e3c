// One RF channel from its two ADC inputs to its DAC output
module ub_channel
  import ub_pkg::*;
  import ub_synth_pkg::*;
#(
    parameter int unsigned CHANNEL = 0
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  timing_t              timing_i,
    input  timing_t              loop_timing_i,           // one clock behind timing_i
    input  sample_pair_t         cav_adc_i,
    input  sample_pair_t         fwd_adc_i,
    input  fe_trim_t             cav_trim_i,
    input  fe_trim_t             fwd_trim_i,
    input  chan_bank_t           bank_i,
    input  logic                 commit_i,
    input  ratio_t               ratio_shadow_i,
    input  synth_bus_t           synth_bus_i,
    input  logic                 interlock_ni,
    input  logic                 hold_i,                  // reference monitor hold
    input  logic                 rearm_i,
    input  logic                 capture_trigger_i,
    input  logic                 capture_rearm_i,
    input  capture_read_t        capture_read_i,
    output logic          [31:0] capture_rdata_o,
    output logic                 capture_frozen_event_o,
    input  logic          [ 1:0] tuner_limit_ni,          // synchronized, 0 lower, 1 upper
    input  logic                 tuner_load_i,
    input  logic signed   [31:0] tuner_load_value_i,
    output logic                 tuner_step_o,
    output logic                 tuner_dir_o,
    output logic                 trip_o,
    output logic                 trip_event_o,
    output logic                 rearm_refused_o,
    output logic                 sel_in_window_event_o,
    output sample_pair_t         dac_o,
    output logic          [ 1:0] overrange_o,             // cavity, forward
    output logic                 refuse_o,
    output chan_status_t         status_o,
    // FEEDFORWARD
    input  logic                 ff_trigger_i,            // accepting clock, every channel at once
    input  logic                 ff_clear_i,
    input  ff_access_t           ff_access_i,
    output logic          [31:0] ff_rdata_o,
    output logic                 ff_refused_o,
    output ff_events_t           ff_events_o,
    // PULSED OPERATION
    input  logic                 pulse_swap_i,            // command clock
    input  pulse_access_t        pulse_access_i,
    output logic          [31:0] pulse_rdata_o,
    output logic                 pulse_refused_o,
    output pulse_events_t        pulse_events_o,
    output logic                 capture_replaced_o,
    // VECTOR SUM
    output iq_t                  cav_iq_o,                // own cavity, clock 4m + 19
    output logic                 cav_valid_o,
    input  iq_t                  sum_iq_i,                // group sum, clock 4m + 20
    input  logic                 sum_valid_i,
    output carrier_phase_t       phase_next_o,
    input  carrier_phase_t       carrier_phase_i,
    input  vs_role_e             role_i,
    input  logic                 group_trip_i,
    input  logic                 rearm_block_i,
    input  logic                 gate_i,                  // upconverter trip gate
    output logic                 group_trip_event_o,
    output logic                 rearm_group_o,
    output pulse_flags_t         pulse_o,                 // own pulses
    input  pulse_flags_t         pulse_i                  // own pulses, or the leader's
);

  `include "ub_assert.svh"

  // ACTIVE BANK CHANGES
  // Each strobe is high in the first clock that shows the new value. The
  // ratio register resets to the register file's reset ratio, so reset
  // itself raises no strobe. Becoming or ceasing to be a follower, and
  // entering or leaving pulsed operation, count as a mode change, and both
  // can come from another channel's commit. A follower is in pulsed operation
  // while its leader is, and ub_vsum hands it the leader's level.
  localparam ratio_t RESET_RATIO = '{
      align: ub_reg_pkg::RATIO_RESET[ub_reg_pkg::RATIO_ALIGN_LSB+:RATIO_W],
      q: ub_reg_pkg::RATIO_RESET[ub_reg_pkg::RATIO_Q_LSB+:RATIO_W],
      p: ub_reg_pkg::RATIO_RESET[ub_reg_pkg::RATIO_P_LSB+:RATIO_W]
  };

  loop_mode_e mode_q;
  ratio_t     ratio_q;
  logic       follower;
  logic       follower_q;
  logic       pulsed;
  logic       pulsed_q;
  logic       iq_mode;
  logic       bank_mode_change;
  logic       role_change;
  logic       pulsed_change;
  logic       mode_change;
  logic       ratio_change;
  logic       leave_group;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q     <= MODE_IQ;
      ratio_q    <= RESET_RATIO;
      follower_q <= 1'b0;
      pulsed_q   <= 1'b0;
    end else begin
      mode_q     <= bank_i.mode;
      ratio_q    <= bank_i.ratio;
      follower_q <= follower;
      pulsed_q   <= pulsed;
    end
  end

  assign follower         = role_i == VS_FOLLOWER;
  assign pulsed           = pulse_i.pulsed;
  assign iq_mode          = bank_i.mode == MODE_IQ;
  assign bank_mode_change = bank_i.mode != mode_q;
  assign role_change      = follower != follower_q;
  assign pulsed_change    = pulsed != pulsed_q;
  assign mode_change      = bank_mode_change || role_change || pulsed_change;
  assign ratio_change     = bank_i.ratio != ratio_q;
  assign leave_group      = follower_q && !follower;

  // FRONT ENDS
  sample_pair_t cav_data;
  sample_pair_t fwd_data;

  ub_frontend u_cav_frontend (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .adc_i            (cav_adc_i),
      .trim_i           (cav_trim_i),
      .data_o           (cav_data),
      .overrange_o      (),
      .overrange_event_o(overrange_o[0])
  );

  ub_frontend u_fwd_frontend (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .adc_i            (fwd_adc_i),
      .trim_i           (fwd_trim_i),
      .data_o           (fwd_data),
      .overrange_o      (),
      .overrange_event_o(overrange_o[1])
  );

  // RATIO NCO
  sincos_pair_t carrier;
  nco_phase_t   nco_phase;

  ub_ratio_nco #(
      .CHANNEL(CHANNEL)
  ) u_nco (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .timing_i       (timing_i),
      .synth_bus_i    (synth_bus_i),
      .ratio_shadow_i (ratio_shadow_i),
      .refuse_o       (refuse_o),
      .phase_next_o   (phase_next_o),
      .carrier_phase_i(carrier_phase_i),
      .carrier_o      (carrier),
      .phase_o        (nco_phase)
  );

  // DDCS
  iq_t  cav_iq;
  logic cav_valid;
  iq_t  fwd_iq;
  logic fwd_valid;

  ub_ddc u_cav_ddc (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .timing_i (timing_i),
      .data_i   (cav_data),
      .carrier_i(carrier),
      .taps_i   (bank_i.cav_taps),
      .iq_o     (cav_iq),
      .valid_o  (cav_valid)
  );

  ub_ddc u_fwd_ddc (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .timing_i (timing_i),
      .data_i   (fwd_data),
      .carrier_i(carrier),
      .taps_i   (bank_i.fwd_taps),
      .iq_o     (fwd_iq),
      .valid_o  (fwd_valid)
  );

  assign cav_iq_o    = cav_iq;
  assign cav_valid_o = cav_valid;

  // DETECTOR SCHEDULE
  // One CORDIC serves four streams in consecutive clocks: the own cavity as
  // its DDC output appears, the group sum a clock later, then the forward
  // sample and the drive. The forward DDC holds its output for the frame. The
  // drive turn is the clock in which a converted drive is presented, so in
  // amplitude/phase mode and SEL it takes that drive, and in I/Q mode the one
  // held from the clock before.
  drive_t  drive;
  logic    drive_valid;
  logic    forward_wait_q;
  logic    forward_turn_q;
  logic    drive_turn_q;
  iq_t     detector_iq;
  stream_e detector_stream;
  logic    detector_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_wait_q <= 1'b0;
      forward_turn_q <= 1'b0;
      drive_turn_q   <= 1'b0;
    end else begin
      forward_wait_q <= fwd_valid;
      forward_turn_q <= forward_wait_q;
      drive_turn_q   <= forward_turn_q;
    end
  end

  always_comb begin
    detector_valid = cav_valid || sum_valid_i || forward_turn_q || drive_turn_q;
    if (cav_valid) begin
      detector_iq     = cav_iq;
      detector_stream = STREAM_CAVITY;
    end else if (sum_valid_i) begin
      detector_iq     = sum_iq_i;
      detector_stream = STREAM_SUM;
    end else if (forward_turn_q) begin
      detector_iq     = fwd_iq;
      detector_stream = STREAM_FORWARD;
    end else begin
      detector_iq     = drive.iq;
      detector_stream = STREAM_DRIVE;
    end
  end

  polar_t  polar;
  stream_e polar_stream;
  logic    polar_valid;

  ub_cordic_vec u_detector (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .iq_i    (detector_iq),
      .stream_i(detector_stream),
      .valid_i (detector_valid),
      .polar_o (polar),
      .stream_o(polar_stream),
      .valid_o (polar_valid)
  );

  logic cav_polar_valid;
  logic sum_polar_valid;
  logic fwd_polar_valid;
  logic drive_polar_valid;

  assign cav_polar_valid   = polar_valid && (polar_stream == STREAM_CAVITY);
  assign sum_polar_valid   = polar_valid && (polar_stream == STREAM_SUM);
  assign fwd_polar_valid   = polar_valid && (polar_stream == STREAM_FORWARD);
  assign drive_polar_valid = polar_valid && (polar_stream == STREAM_DRIVE);

  // FAULT MANAGER
  logic               trip;
  logic               established;
  trip_cause_e        first_cause;
  logic        [ 3:0] causes;
  logic        [63:0] trip_time;
  logic               trip_event;
  logic               amp_settled;

  ub_fault_mgr u_fault (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .timing_i            (timing_i),
      .interlock_ni        (interlock_ni),
      .collapse_threshold_i(bank_i.collapse_threshold),
      .collapse_frames_i   (bank_i.collapse_frames),
      .fwd_threshold_i     (bank_i.fwd_threshold),
      .fwd_frames_i        (bank_i.fwd_frames),
      .cav_amp_i           (polar.amp),
      .cav_valid_i         (cav_polar_valid),
      .fwd_amp_i           (polar.amp),
      .fwd_valid_i         (fwd_polar_valid),
      .rearm_i             (rearm_i),
      .group_i             (group_trip_i),
      .rearm_block_i       (rearm_block_i),
      .pulse_i             (pulse_i),
      .leave_group_i       (leave_group),
      .ramp_settled_i      (amp_settled),
      .trip_o              (trip),
      .established_o       (established),
      .first_cause_o       (first_cause),
      .causes_o            (causes),
      .trip_time_o         (trip_time),
      .trip_event_o        (trip_event),
      .rearm_refused_o     (rearm_refused_o),
      .group_trip_event_o  (group_trip_event_o),
      .rearm_group_o       (rearm_group_o)
  );

  assign trip_o       = trip;
  assign trip_event_o = trip_event;

  // FREQUENCY TRACKER
  logic signed [SEL_FREQ_W-1:0] sel_freq;
  logic                         sel_valid;
  logic                         sel_done;
  logic                         sel_in_window;

  ub_freq_track u_freq_track (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .bank_i           (bank_i),
      .mode_change_i    (bank_mode_change),
      .cav_polar_i      (polar),
      .cav_valid_i      (cav_polar_valid),
      .trip_event_i     (trip_event),
      .freq_o           (sel_freq),
      .valid_o          (sel_valid),
      .done_o           (sel_done),
      .in_window_o      (sel_in_window),
      .in_window_event_o(sel_in_window_event_o)
  );

  // PULSE SEQUENCER
  // It takes the trigger of the feedforward table, and holds the loop of a
  // pulsed channel outside the segments of its pulses
  logic            pulse_accept;
  logic            pulse_end;
  logic            pulse_hold;
  logic            pulse_playing;
  pulse_setpoint_t pulse_segment;
  pulse_status_t   pulse_status;

  ub_pulse_seq u_pulse_seq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .timing_i     (loop_timing_i),
      .bank_i       (bank_i.pulse),
      .follower_i   (follower),
      .mode_change_i(mode_change),
      .trip_i       (trip),
      .trigger_i    (ff_trigger_i),
      .swap_i       (pulse_swap_i),
      .accept_o     (pulse_accept),
      .end_o        (pulse_end),
      .hold_o       (pulse_hold),
      .playing_o    (pulse_playing),
      .segment_o    (pulse_segment),
      .flags_o      (pulse_o),
      .access_i     (pulse_access_i),
      .rdata_o      (pulse_rdata_o),
      .refused_o    (pulse_refused_o),
      .status_o     (pulse_status),
      .events_o     (pulse_events_o)
  );

  // CONTROLLER
  ff_value_t ff_value;
  logic      ff_stop;
  ff_error_t ff_error;
  logic      ff_error_valid;
  ff_clamp_t ff_clamp;
  logic      ff_clamp_valid;

  ub_chan_ctrl u_ctrl (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .timing_i           (loop_timing_i),
      .bank_i             (bank_i),
      .commit_i           (commit_i),
      .mode_change_i      (mode_change),
      .trip_i             (trip),
      .follower_i         (follower),
      .pulsed_i           (pulsed),
      .pulse_hold_i       (pulse_hold),
      .playing_i          (pulse_playing),
      .segment_i          (pulse_segment),
      .cav_iq_i           (sum_iq_i),
      .cav_iq_valid_i     (sum_valid_i),
      .cav_polar_i        (polar),
      .cav_polar_valid_i  (sum_polar_valid),
      .own_polar_i        (polar),
      .own_polar_valid_i  (cav_polar_valid),
      .drive_polar_i      (polar),
      .drive_polar_valid_i(drive_polar_valid),
      .sel_freq_i         (sel_freq),
      .sel_valid_i        (sel_valid),
      .drive_o            (drive),
      .drive_valid_o      (drive_valid),
      .amp_settled_o      (amp_settled),
      .ff_value_i         (ff_value),
      .ff_stop_i          (ff_stop),
      .ff_error_o         (ff_error),
      .ff_error_valid_o   (ff_error_valid),
      .ff_clamp_o         (ff_clamp),
      .ff_clamp_valid_o   (ff_clamp_valid)
  );

  // FEEDFORWARD TABLE
  ff_status_t ff_status;

  ub_ff_table u_ff_table (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .timing_i      (loop_timing_i),
      .bank_i        (bank_i.ff),
      .iq_mode_i     (iq_mode && !follower),
      .mode_change_i (mode_change),
      .ratio_change_i(ratio_change),
      .pulsed_i      (pulsed),
      .pulse_accept_i(pulse_accept),
      .pulse_end_i   (pulse_end),
      .trip_i        (trip),
      .hold_i        (hold_i),
      .trigger_i     (ff_trigger_i),
      .clear_i       (ff_clear_i),
      .error_i       (ff_error),
      .error_valid_i (ff_error_valid),
      .clamp_i       (ff_clamp),
      .clamp_valid_i (ff_clamp_valid),
      .value_o       (ff_value),
      .stop_o        (ff_stop),
      .access_i      (ff_access_i),
      .rdata_o       (ff_rdata_o),
      .refused_o     (ff_refused_o),
      .status_o      (ff_status),
      .events_o      (ff_events_o)
  );

  // UPCONVERTER
  // The vector sum gates a follower, and a leader while a follower is
  // tripped. The sequencer's hold gates it in every held clock.
  ub_upconv u_upconv (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .drive_i      (drive),
      .drive_valid_i(drive_valid),
      .mode_i       (bank_i.mode),
      .carrier_i    (carrier),
      .trip_i       (trip || gate_i || pulse_hold),
      .dac_o        (dac_o)
  );

  // CAPTURE
  // A trip empties the controller and the upconverter, and a follower's
  // controller, or a pulsed one outside its segments, is held the same way.
  // From the first held clock to the first drive after it the drive source
  // still offers one word per frame in the drive clock of the active mode,
  // and that word is zero.
  localparam logic [1:0] IQ_DRIVE_PHASE = 2'd0;
  localparam logic [1:0] CONVERTED_DRIVE_PHASE = 2'd1;  // amplitude/phase and SEL

  logic                      drive_hold;
  logic                      drive_slot;
  logic                      drive_gap_q;  // no drive since the last held clock
  iq_t                       capture_drive_iq;
  logic                      capture_drive_valid;
  logic                      capture_frozen;
  logic [CAPTURE_ADDR_W-1:0] capture_pointer;

  assign drive_hold = trip || follower || pulse_hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drive_gap_q <= 1'b0;
    end else if (drive_hold) begin
      drive_gap_q <= 1'b1;
    end else if (drive_valid) begin
      drive_gap_q <= 1'b0;
    end
  end

  assign drive_slot          = loop_timing_i.frame_phase
                             == (iq_mode ? IQ_DRIVE_PHASE : CONVERTED_DRIVE_PHASE);
  assign capture_drive_valid = drive_valid || ((drive_hold || drive_gap_q) && drive_slot);
  assign capture_drive_iq    = drive_hold ? '0 : drive.iq;

  ub_capture u_capture (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .source_i       (bank_i.capture_source),
      .decim_log2_i   (bank_i.capture_decim_log2),
      .post_count_i   (bank_i.capture_post_count),
      .cav_iq_i       (cav_iq),
      .cav_valid_i    (cav_valid),
      .fwd_iq_i       (fwd_iq),
      .fwd_valid_i    (fwd_valid),
      .drive_iq_i     (capture_drive_iq),
      .drive_valid_i  (capture_drive_valid),
      .sum_iq_i       (sum_iq_i),
      .sum_valid_i    (sum_valid_i),
      .trip_event_i   (trip_event),
      .trigger_i      (capture_trigger_i),
      .pulse_trigger_i(pulse_i.capture),
      .rearm_i        (capture_rearm_i),
      .read_req_i     (capture_read_i.req),
      .read_addr_i    (capture_read_i.addr),
      .read_data_o    (capture_rdata_o),
      .frozen_o       (capture_frozen),
      .frozen_event_o (capture_frozen_event_o),
      .replaced_o     (capture_replaced_o),
      .pointer_o      (capture_pointer)
  );

  // TUNER
  logic               tuner_moving;
  logic signed [31:0] tuner_steps;

  ub_tuner u_tuner (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .timing_i     (timing_i),
      .bank_i       (bank_i),
      .pulse_i      (pulse_i),
      .mode_change_i(mode_change),
      .follower_i   (follower),
      .cav_polar_i  (polar),
      .cav_valid_i  (cav_polar_valid),
      .fwd_phase_i  (polar.phase),
      .fwd_valid_i  (fwd_polar_valid),
      .sel_freq_i   (sel_freq),
      .sel_valid_i  (sel_valid),
      .sel_done_i   (sel_done),
      .trip_i       (trip),
      .limit_ni     (tuner_limit_ni),
      .load_i       (tuner_load_i),
      .load_value_i (tuner_load_value_i),
      .step_o       (tuner_step_o),
      .dir_o        (tuner_dir_o),
      .moving_o     (tuner_moving),
      .steps_o      (tuner_steps)
  );

  // READBACK
  polar_t cav_polar_q;
  polar_t sum_polar_q;
  polar_t fwd_polar_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cav_polar_q <= '0;
      sum_polar_q <= '0;
      fwd_polar_q <= '0;
    end else begin
      if (cav_polar_valid) begin
        cav_polar_q <= polar;
      end
      if (sum_polar_valid) begin
        sum_polar_q <= polar;
      end
      if (fwd_polar_valid) begin
        fwd_polar_q <= polar;
      end
    end
  end

  always_comb begin
    status_o                 = '0;
    status_o.cavity          = cav_polar_q;
    status_o.forward         = fwd_polar_q;
    status_o.drive           = drive.iq;
    status_o.tripped         = trip;
    status_o.established     = established;
    status_o.first_cause     = first_cause;
    status_o.causes          = causes;
    status_o.trip_time       = trip_time;
    status_o.capture_frozen  = capture_frozen;
    status_o.capture_pointer = capture_pointer;
    status_o.tuner_steps     = tuner_steps;
    status_o.tuner_moving    = tuner_moving;
    status_o.sel_freq        = sel_freq;
    status_o.sel_valid       = sel_valid;
    status_o.sel_in_window   = sel_in_window;
    status_o.ff              = ff_status;
    status_o.vsum            = sum_polar_q;
    status_o.vs_role         = role_i;
    status_o.pulse           = pulse_status;
  end

  // ASSERTIONS
  localparam int unsigned TOP_LSB = ACC_W - TRIG_PHASE_W;

  `UB_RESET_AGE(reset_age)

  `UB_ASSERT(a_ddcs_aligned, cav_valid == fwd_valid)
  `UB_ASSERT(a_sum_after_cavity, reset_age >= 5'd1 |-> sum_valid_i == $past(cav_valid))
  `UB_ASSERT(a_detector_slots_apart, $onehot0({cav_valid, sum_valid_i, forward_turn_q, drive_turn_q}))
  `UB_ASSERT(a_forward_held, forward_turn_q |-> fwd_iq == $past(fwd_iq, 2))
  `UB_ASSERT(a_sum_in_loop_frame, sum_valid_i |-> loop_timing_i.frame_phase == 2'd3)
  `UB_ASSERT(a_drive_in_slot, drive_valid |-> drive_slot)
  `UB_ASSERT(a_capture_drive_in_slot, capture_drive_valid |-> drive_slot)
  `UB_ASSERT(a_capture_drive_every_frame, (drive_hold || drive_gap_q) && drive_slot |-> capture_drive_valid)
  `UB_ASSERT(a_drive_turn_phase, drive_turn_q |-> loop_timing_i.frame_phase == CONVERTED_DRIVE_PHASE)

  // Words of one mode come a frame apart. A change from a converted drive to
  // I/Q brings the drive clock forward, and the capture skips that word.
  `UB_ASSERT(a_capture_drive_apart, capture_drive_valid |-> !$past(capture_drive_valid, 1)
                                    && !$past(capture_drive_valid, 2))
  `UB_ASSERT(a_capture_drive_closer_on_switch, capture_drive_valid && $past(capture_drive_valid, 3)
                                               |-> $past(bank_mode_change) && iq_mode)
  `UB_ASSERT(a_capture_fill_zero, capture_drive_valid && (drive_hold || (drive_gap_q && !drive_valid))
                                  |-> capture_drive_iq == '0)
  `UB_ASSERT(a_mode_change_one_clock, mode_change |=> !mode_change)
  `UB_ASSERT(a_ratio_change_one_clock, ratio_change |=> !ratio_change)
  `UB_ASSERT(a_mode_change_on_commit, bank_mode_change |-> commit_i)
  `UB_ASSERT(a_role_change_at_boundary, role_change |-> loop_timing_i.slot_last)
  `UB_ASSERT(a_ratio_change_on_commit, ratio_change |-> commit_i)
  `UB_ASSERT(a_follower_gated, follower |-> gate_i)
  `UB_ASSERT(a_pulsed_change_at_boundary, pulsed_change |-> loop_timing_i.slot_last)
  `UB_ASSERT(a_pulsed_own_or_leader, !follower |-> pulsed == pulse_o.pulsed)
  `UB_ASSERT(a_leave_group_one_clock, leave_group |=> !leave_group)
  `UB_ASSERT(a_pulse_hold_dac_zero, reset_age >= 5'd1 && $past(pulse_hold) |-> dac_o == '0)
  `UB_ASSERT(a_pulse_hold_capture_zero, capture_drive_valid && pulse_hold
                                       |-> capture_drive_iq == '0)

  // A channel that was not a follower in the clock before looks up its own phase
  `UB_ASSERT(a_own_carrier, reset_age >= 5'd1 && $past(!follower) |->
             carrier_phase_i.even == nco_phase.theta_even[ACC_W-1:TOP_LSB]
             && carrier_phase_i.odd == nco_phase.theta_odd[ACC_W-1:TOP_LSB])

  `UB_COVER(c_capture_drive_filled, capture_drive_valid && !drive_valid)
  `UB_COVER(c_drive_after_gap, drive_gap_q && !trip && drive_valid)
  `UB_COVER(c_follower_drive_filled, follower && !trip && capture_drive_valid)
  `UB_COVER(c_capture_drive_closer_on_switch, capture_drive_valid && $past(capture_drive_valid, 3))
  `UB_COVER(c_role_change, role_change && !commit_i)
  `UB_COVER(c_pulsed_change_in_follower, pulsed_change && follower && !role_change)
  `UB_COVER(c_pulse_hold_drive_filled, pulse_hold && !trip && !follower && capture_drive_valid)
  `UB_COVER(c_leave_group_pulsed, leave_group && pulsed)

endmodule
