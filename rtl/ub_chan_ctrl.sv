// Channel feedback controller with ramped setpoints and bumpless mode switches
module ub_chan_ctrl
  import ub_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  timing_t                      timing_i,          // loop timing
  input  chan_bank_t                   bank_i,
  input  logic                         commit_i,
  input  logic                         mode_change_i,     // new mode, role or pulsed operation
  input  logic                         trip_i,
  input  logic                         follower_i,
  // PULSE SEQUENCER
  input  logic                         pulsed_i,          // in pulsed operation, level
  input  logic                         pulse_hold_i,      // the sequencer holds the loop
  input  logic                         playing_i,
  input  pulse_setpoint_t              segment_i,
  input  iq_t                          cav_iq_i,          // vector-sum output y
  input  logic                         cav_iq_valid_i,
  input  polar_t                       cav_polar_i,       // detector output of y
  input  logic                         cav_polar_valid_i,
  input  polar_t                       own_polar_i,       // detector output of the own cavity
  input  logic                         own_polar_valid_i,
  input  polar_t                       drive_polar_i,
  input  logic                         drive_polar_valid_i,
  input  logic signed [SEL_FREQ_W-1:0] sel_freq_i,
  input  logic                         sel_valid_i,
  output drive_t                       drive_o,
  output logic                         drive_valid_o,
  output logic                         amp_settled_o,     // ramp amplitude at SP_AMP a clock ago
  // FEEDFORWARD TABLE
  input  ff_value_t                    ff_value_i,
  input  logic                         ff_stop_i,         // the table stops its pulse
  output ff_error_t                    ff_error_o,
  output logic                         ff_error_valid_o,  // clock 4m + 21
  output ff_clamp_t                    ff_clamp_o,
  output logic                         ff_clamp_valid_o   // clock 4m + 29
);

`include "ub_assert.svh"

  localparam int unsigned POLAR_TO_IQ_LATENCY = 8;
  localparam logic [1:0] CAV_IQ_PHASE = 2'd3;
  localparam logic [1:0] CAV_POLAR_PHASE = 2'd2;
  localparam logic [1:0] OWN_POLAR_PHASE = 2'd1;
  localparam logic [1:0] LANDING_PHASE = 2'd3;  // slot boundary of the true timing

  // The setpoint conversion uses this frame phase, which the drive conversion
  // of the amplitude/phase loop never does
  localparam logic [1:0] SETPOINT_PHASE = 2'd3;
  localparam logic [1:0] AP_DRIVE_PHASE = 2'd1;

  // Frame phases in which the loops present their drives
  localparam logic [1:0] IQ_OUTPUT_PHASE = 2'd0;
  localparam logic [1:0] CONVERTED_OUTPUT_PHASE = AP_DRIVE_PHASE + 2'(POLAR_TO_IQ_LATENCY);

  logic iq_active;
  logic ap_active;
  logic sel_active;

  assign iq_active  = (bank_i.mode == MODE_IQ);
  assign ap_active  = (bank_i.mode == MODE_AP);
  assign sel_active = (bank_i.mode == MODE_SEL);

  // HOLD
  // A follower's loop, and a pulsed one outside its segments, is held exactly
  // as a tripped one, without tripping the channel
  logic hold;

  assign hold = trip_i || follower_i || pulse_hold_i;

  // OWN CAVITY
  // Held one clock, so SEL reads it together with the detector output of the sum
  polar_t own_polar_q;
  logic   own_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_polar_q <= '0;
      own_valid_q <= 1'b0;
    end else begin
      own_valid_q <= own_polar_valid_i;
      if (own_polar_valid_i) begin
        own_polar_q <= own_polar_i;
      end
    end
  end

  // FRAME PHASE
  // A local copy, so the multiply schedule of the loops starts from a register.
  // It resets to the loop phase that clock 0 shows.
  localparam logic [1:0] RESET_PHASE = 2'd3;

  logic [1:0] phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= RESET_PHASE;
    end else begin
      phase_q <= timing_i.frame_phase + 2'd1;
    end
  end

  // SETPOINT RAMP
  // In SEL the phase takes the phase of the sum in live frames and holds
  // otherwise. In pulsed operation the playing segment replaces the bank's
  // target and steps.
  polar_t target;
  polar_t ramp;
  logic   ramp_update;
  logic   ramp_load;

  assign target.amp   = bank_i.sp_amp;
  assign target.phase = bank_i.sp_phase;

  ub_setpoint_ramp u_ramp (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .timing_i          (timing_i),
    .trip_i            (hold),
    .target_i          (target),
    .amp_step_i        (bank_i.ramp_amp_step),
    .phase_step_i      (bank_i.ramp_phase_step),
    .phase_hold_i      (sel_active),
    .phase_load_i      (ramp_load),
    .phase_load_value_i(cav_polar_i.phase),
    .playing_i         (playing_i),
    .segment_i         (segment_i),
    .ramp_o            (ramp),
    .update_o          (ramp_update),
    .amp_settled_o     (amp_settled_o)
  );

  // POLAR TO I/Q
  // Shared by the setpoint in I/Q mode and the drive in amplitude/phase mode and SEL
  polar_t ap_drive;
  logic   ap_drive_sel;
  logic   ap_drive_valid;
  polar_t convert_polar;
  logic   convert_valid;
  logic   setpoint_request;
  iq_t    convert_iq;
  iq_t    convert_next_iq;
  logic   convert_done;

  // The input is chosen by a register of the frame phase in which an A/P drive
  // can arrive, not by the drive's valid, whose fan-out made the lookup clock
  // behind it too long. In the other clocks of that phase nothing is converted.
  // The setpoint request comes from a register too, so it stays low in reset and
  // in clock 0, where the loop timing already shows phase 3. The converter takes
  // no two requests in consecutive clocks, and clock 0 would only convert the
  // zero ramp of reset.
  logic drive_turn_q;
  logic setpoint_turn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drive_turn_q    <= 1'b0;
      setpoint_turn_q <= 1'b0;
    end else begin
      drive_turn_q    <= (timing_i.frame_phase + 2'd1 == AP_DRIVE_PHASE);
      setpoint_turn_q <= (timing_i.frame_phase + 2'd1 == SETPOINT_PHASE);
    end
  end

  assign setpoint_request = setpoint_turn_q;
  assign convert_valid    = ap_drive_valid || setpoint_request;
  assign convert_polar    = drive_turn_q ? ap_drive : ramp;

  ub_polar_to_iq u_polar_to_iq (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .polar_i  (convert_polar),
    .valid_i  (convert_valid),
    .flush_i  (hold),
    .iq_o     (convert_iq),
    .valid_o  (convert_done),
    .iq_next_o(convert_next_iq)
  );

  // A hold drops every conversion in flight, drives and setpoints alike, so
  // nothing computed before it lands after the re-arm. A drive keeps the mode
  // its frame entered in. The setpoint is taken from the converter a clock
  // before its output register, the clock before a sum arrives, so the sum of
  // that clock already meets the new setpoint.
  logic [POLAR_TO_IQ_LATENCY-1:0] convert_drive_q;  // the conversion is a drive
  logic [POLAR_TO_IQ_LATENCY-1:0] convert_sel_q;  // and a SEL drive
  logic [POLAR_TO_IQ_LATENCY-2:0] convert_setpoint_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      convert_drive_q    <= '0;
      convert_sel_q      <= '0;
      convert_setpoint_q <= '0;
    end else if (hold) begin
      convert_drive_q    <= '0;
      convert_sel_q      <= '0;
      convert_setpoint_q <= '0;
    end else begin
      convert_drive_q <= {convert_drive_q[POLAR_TO_IQ_LATENCY-2:0], ap_drive_valid};
      convert_sel_q <= {convert_sel_q[POLAR_TO_IQ_LATENCY-2:0], ap_drive_valid && ap_drive_sel};
      convert_setpoint_q <= {
        convert_setpoint_q[POLAR_TO_IQ_LATENCY-3:0], setpoint_request && !ap_drive_valid
      };
    end
  end

  // SETPOINT IN I/Q
  iq_t setpoint_iq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setpoint_iq_q <= '0;
    end else if (hold) begin
      setpoint_iq_q <= '0;
    end else if (convert_setpoint_q[POLAR_TO_IQ_LATENCY-2]) begin
      setpoint_iq_q <= convert_next_iq;
    end
  end

  // LATEST DRIVE IN POLAR FORM
  polar_t drive_polar_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drive_polar_q <= '0;
    end else if (hold) begin
      drive_polar_q <= '0;
    end else if (drive_polar_valid_i) begin
      drive_polar_q <= drive_polar_i;
    end
  end

  // SHARED GAIN MULTIPLIES
  // Only the selected mode's loop uses them. A frame of the other mode still
  // in the pipeline after a switch gets wrong products, but its drive is dropped
  // below and its integrators take the bumpless load.
  localparam int unsigned PRODUCT_W = GAIN_W + IQ_W + 1;

  logic signed [   GAIN_W-1:0] iq_gain_a;
  logic signed [   GAIN_W-1:0] iq_gain_b;
  logic signed [       IQ_W:0] iq_value_a;
  logic signed [       IQ_W:0] iq_value_b;
  logic signed [   GAIN_W-1:0] ap_gain_a;
  logic signed [   GAIN_W-1:0] ap_gain_b;
  logic signed [       IQ_W:0] ap_value_a;
  logic signed [       IQ_W:0] ap_value_b;
  logic signed [   GAIN_W-1:0] gain_a;
  logic signed [   GAIN_W-1:0] gain_b;
  logic signed [       IQ_W:0] value_a;
  logic signed [       IQ_W:0] value_b;
  logic signed [PRODUCT_W-1:0] product_a;
  logic signed [PRODUCT_W-1:0] product_b;

  assign gain_a  = iq_active ? iq_gain_a : ap_gain_a;
  assign gain_b  = iq_active ? iq_gain_b : ap_gain_b;
  assign value_a = iq_active ? iq_value_a : ap_value_a;
  assign value_b = iq_active ? iq_value_b : ap_value_b;

  ub_ctrl_gain u_gain (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .gain_a_i   (gain_a),
    .value_a_i  (value_a),
    .gain_b_i   (gain_b),
    .value_b_i  (value_b),
    .product_a_o(product_a),
    .product_b_o(product_b)
  );

  // I/Q LOOP
  iq_t  iq_drive;
  logic iq_drive_valid;

  ub_ctrl_iq u_ctrl_iq (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .trip_i        (hold),
    .active_i      (iq_active),
    .switch_i      (mode_change_i),
    .phase_i       (phase_q),
    .setpoint_i    (setpoint_iq_q),
    .cav_iq_i      (cav_iq_i),
    .cav_iq_valid_i(cav_iq_valid_i),
    .kp_re_i       (bank_i.kp_re),
    .kp_im_i       (bank_i.kp_im),
    .ki_re_i       (bank_i.ki_re),
    .ki_im_i       (bank_i.ki_im),
    .int_limit_i   (bank_i.int_limit),
    .out_limit_i   (bank_i.out_limit),
    .load_i        (drive_o.iq),
    .ff_value_i    (ff_value_i),
    .ff_stop_i     (ff_stop_i),
    .gain_a_o      (iq_gain_a),
    .value_a_o     (iq_value_a),
    .gain_b_o      (iq_gain_b),
    .value_b_o     (iq_value_b),
    .product_a_i   (product_a),
    .product_b_i   (product_b),
    .drive_o       (iq_drive),
    .valid_o       (iq_drive_valid),
    .error_o       (ff_error_o),
    .error_valid_o (ff_error_valid_o),
    .clamp_o       (ff_clamp_o)
  );

  assign ff_clamp_valid_o = iq_drive_valid;

  // SEL PHASE
  // A frame of any mode that enters its loop ends the fresh start after a hold.
  // The drive phase and the live test take the own cavity.
  logic [PHASE_W-1:0] sel_phase;
  logic               frame_formed;

  assign frame_formed = !hold && ((cav_iq_valid_i && iq_active)
                                 || (cav_polar_valid_i && (ap_active || sel_active)));

  // The delay term rests on a valid estimate only, never on one left over from
  // another mode or from noise before the field rose
  logic signed [SEL_FREQ_W-1:0] sel_delay_freq;

  assign sel_delay_freq = sel_valid_i ? sel_freq_i : '0;

  ub_ctrl_sel u_ctrl_sel (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .trip_i           (hold),
    .active_i         (sel_active),
    .switch_i         (mode_change_i),
    .formed_i         (frame_formed),
    .phase_i          (phase_q),
    .freq_i           (sel_delay_freq),
    .delay_i          (bank_i.sel_delay),
    .target_i         (bank_i.sel_phase),
    .step_i           (bank_i.ramp_phase_step),
    .min_amp_i        (bank_i.sel_min_amp),
    .cav_polar_i      (own_polar_q),
    .cav_polar_valid_i(cav_polar_valid_i),
    .drive_phase_i    (drive_polar_q.phase),
    .phase_o          (sel_phase),
    .ramp_load_o      (ramp_load)
  );

  // AMPLITUDE/PHASE LOOP
  // In SEL it forms the drive amplitude from the sum
  ub_ctrl_ap u_ctrl_ap (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .trip_i           (hold),
    .active_i         (ap_active),
    .sel_active_i     (sel_active),
    .switch_i         (mode_change_i),
    .phase_i          (phase_q),
    .setpoint_i       (ramp),
    .cav_polar_i      (cav_polar_i),
    .cav_polar_valid_i(cav_polar_valid_i),
    .kp_amp_i         (bank_i.ap_kp_amp),
    .kp_phase_i       (bank_i.ap_kp_phase),
    .ki_amp_i         (bank_i.ap_ki_amp),
    .ki_phase_i       (bank_i.ap_ki_phase),
    .int_limit_i      (bank_i.int_limit),
    .out_limit_i      (bank_i.out_limit),
    .load_i           (drive_polar_q),
    .sel_phase_i      (sel_phase),
    .gain_a_o         (ap_gain_a),
    .value_a_o        (ap_value_a),
    .gain_b_o         (ap_gain_b),
    .value_b_o        (ap_value_b),
    .product_a_i      (product_a),
    .product_b_i      (product_b),
    .drive_o          (ap_drive),
    .sel_o            (ap_drive_sel),
    .valid_o          (ap_drive_valid)
  );

  // DRIVE OUTPUT
  // A drive of a mode other than the selected one is dropped here as in the
  // upconverter, so the held drive is the one on the DAC. The I/Q loop
  // delivers in phase 0 and the conversion in phase 1, so the two never meet.
  drive_t candidate;
  logic   candidate_valid;
  logic   accept;
  drive_t held_q;

  always_comb begin
    candidate       = '0;
    candidate_valid = 1'b0;
    if (iq_drive_valid) begin
      candidate.mode  = MODE_IQ;
      candidate.iq    = iq_drive;
      candidate_valid = 1'b1;
    end else if (convert_drive_q[POLAR_TO_IQ_LATENCY-1]) begin
      candidate.mode  = convert_sel_q[POLAR_TO_IQ_LATENCY-1] ? MODE_SEL : MODE_AP;
      candidate.iq    = convert_iq;
      candidate_valid = 1'b1;
    end
    if (hold) begin
      candidate.iq = '0;
    end
  end

  assign accept        = candidate_valid && (candidate.mode == bank_i.mode);
  assign drive_o       = accept ? candidate : held_q;
  assign drive_valid_o = accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (hold) begin
      held_q.mode <= bank_i.mode;
      held_q.iq   <= '0;
    end else begin
      held_q <= drive_o;
    end
  end

  // ASSERTIONS
  `UB_RESET_AGE(reset_age)

  `UB_ASSERT_KNOWN(a_commit_known, commit_i)
  `UB_ASSERT_KNOWN(a_trip_known, trip_i)
  `UB_ASSERT_KNOWN(a_follower_known, follower_i)
  `UB_ASSERT_KNOWN(a_drive_valid_known, drive_valid_o)
  `UB_ASSERT(a_cav_iq_frame, cav_iq_valid_i |-> timing_i.frame_phase == CAV_IQ_PHASE)
  `UB_ASSERT(a_cav_polar_frame, cav_polar_valid_i |-> timing_i.frame_phase == CAV_POLAR_PHASE)
  `UB_ASSERT(a_own_polar_frame, own_polar_valid_i |-> timing_i.frame_phase == OWN_POLAR_PHASE)
  `UB_ASSERT(a_own_with_sum, own_valid_q == cav_polar_valid_i)
  `UB_ASSERT(a_phase_copy, phase_q == timing_i.frame_phase)
  `UB_ASSERT(a_bank_landing, commit_i |-> timing_i.frame_phase == LANDING_PHASE)
  `UB_ASSERT(a_mode_on_commit, bank_i.mode != $past(bank_i.mode) |-> commit_i)
  `UB_ASSERT(a_one_conversion, !(ap_drive_valid && setpoint_request))
  `UB_ASSERT(a_drive_turn, ap_drive_valid |-> drive_turn_q)
  `UB_ASSERT(a_setpoint_turn, setpoint_request |-> !drive_turn_q)
  `UB_ASSERT(a_setpoint_phase, reset_age >= 5'd1 |-> setpoint_request
                                                   == (timing_i.frame_phase == SETPOINT_PHASE))
  `UB_ASSERT(a_conversion_tracked,
             reset_age >= 5'd1 |-> convert_done == (convert_drive_q[POLAR_TO_IQ_LATENCY-1]
                                                    || $past(convert_setpoint_q[POLAR_TO_IQ_LATENCY-2]
                                                             && !hold)))
  `UB_ASSERT(a_setpoint_of_conversion, reset_age >= 5'd1 && $past(convert_setpoint_q
                                       [POLAR_TO_IQ_LATENCY-2] && !hold)
                                       |-> setpoint_iq_q == convert_iq)
  `UB_ASSERT(a_iq_drive_phase, iq_drive_valid |-> timing_i.frame_phase == IQ_OUTPUT_PHASE)
  `UB_ASSERT(a_converted_drive_phase, convert_drive_q[POLAR_TO_IQ_LATENCY-1]
                                      |-> timing_i.frame_phase == CONVERTED_OUTPUT_PHASE)
  `UB_ASSERT(a_candidates_apart, !(iq_drive_valid && convert_drive_q[POLAR_TO_IQ_LATENCY-1]))
  `UB_ASSERT(a_one_drive_per_frame, drive_valid_o |-> !$past(drive_valid_o, 1) && !$past
                                    (drive_valid_o, 2) && !$past(drive_valid_o, 3))
  `UB_ASSERT(a_tripped_drive_zero, trip_i && $past(trip_i) |-> drive_o.iq == '0)
  `UB_ASSERT(a_trip_drops_drives, $past(trip_i) |-> !drive_valid_o && drive_o.iq == '0)
  `UB_ASSERT(a_ramp_zero_after_trip, $past(trip_i) |-> ramp == '0)
  `UB_ASSERT(a_follower_drive_zero, $past(follower_i) |-> !drive_valid_o && drive_o.iq == '0)
  `UB_ASSERT(a_follower_ramp_zero, $past(follower_i) |-> ramp == '0)

  // Held by the sequencer, between pulses or on a stopping cause
  `UB_ASSERT_KNOWN(a_pulse_known, {pulsed_i, pulse_hold_i, playing_i})
  `UB_ASSERT(a_pulse_hold_pulsed, pulse_hold_i |-> pulsed_i)
  `UB_ASSERT(a_pulse_hold_drive_zero, $past(pulse_hold_i) |-> !drive_valid_o && drive_o.iq == '0)
  `UB_ASSERT(a_pulse_hold_ramp_zero, $past(pulse_hold_i) |-> ramp == '0)
  `UB_ASSERT(a_pulse_hold_setpoint_zero, $past(pulse_hold_i) |-> setpoint_iq_q == '0)
  `UB_ASSERT(a_pulse_hold_no_conversion, $past(pulse_hold_i) |-> convert_drive_q == '0
                                         && convert_setpoint_q == '0)
  `UB_ASSERT(a_segment_at_frame_end, reset_age >= 5'd1 && $changed(segment_i)
                                     |-> $past(timing_i.frame_phase) == 2'd3)

  // A change of the follower role, or of a leader's pulsed operation, strobes
  // a mode change without a commit of this channel
  `UB_ASSERT(a_switch_on_commit, mode_change_i |-> commit_i || $changed(follower_i)
                                 || $changed(pulsed_i))
  `UB_ASSERT_KNOWN(a_mode_change_known, mode_change_i)
  `UB_ASSERT(a_mode_change_with_bank, reset_age >= 5'd1
                                      |-> mode_change_i == ($changed(bank_i.mode)
                                                            || $changed(follower_i)
                                                            || $changed(pulsed_i)))
  `UB_ASSERT(a_ff_error_phase, ff_error_valid_o |-> timing_i.frame_phase == 2'd0)
  `UB_ASSERT(a_ff_clamp_of_frame, ff_clamp_valid_o |-> $past(ff_error_valid_o, 8))
  `UB_ASSERT(a_ff_clamp_with_iq_drive, ff_clamp_valid_o |-> timing_i.frame_phase == 2'd0)
  `UB_ASSERT(a_sel_tag_is_drive, (convert_sel_q & ~convert_drive_q) == '0)
  `UB_ASSERT(a_sel_drives_tagged, drive_valid_o && sel_active |-> drive_o.mode == MODE_SEL)
  `UB_ASSERT(a_sel_drive_from_sel_frame, drive_valid_o && drive_o.mode == MODE_SEL |-> $past
                                         (ap_drive_valid && ap_drive_sel, POLAR_TO_IQ_LATENCY))
  `UB_ASSERT(a_drive_clock, drive_valid_o |-> timing_i.frame_phase
                            == ((drive_o.mode == MODE_IQ) ? IQ_OUTPUT_PHASE : CONVERTED_OUTPUT_PHASE))
  `UB_ASSERT(a_sel_one_drive_per_frame, drive_valid_o && drive_o.mode == MODE_SEL |-> !$past
                                        (drive_valid_o, 1) && !$past(drive_valid_o, 2) && !$past
                                        (drive_valid_o, 3))
  `UB_ASSERT(a_ramp_load_in_sel, ramp_load |-> sel_active)
  `UB_COVER(c_mode_switch, commit_i && bank_i.mode != $past(bank_i.mode))
  `UB_COVER(c_sel_entry_from_iq, mode_change_i && sel_active && $past(bank_i.mode) == MODE_IQ)
  `UB_COVER(c_sel_entry_from_ap, mode_change_i && sel_active && $past(bank_i.mode) == MODE_AP)
  `UB_COVER(c_sel_exit_to_iq, mode_change_i && iq_active && $past(bank_i.mode) == MODE_SEL)
  `UB_COVER(c_sel_exit_to_ap, mode_change_i && ap_active && $past(bank_i.mode) == MODE_SEL)
  `UB_COVER(c_ff_clamped, ff_clamp_valid_o && ff_clamp_o != '0)
  `UB_COVER(c_ramp_update, ramp_update)
  `UB_COVER(c_follower_entry, $rose(follower_i) && !trip_i)
  `UB_COVER(c_follower_exit, $fell(follower_i) && !trip_i)
  `UB_COVER(c_follower_exit_same_mode, $fell(follower_i) && !trip_i && $stable(bank_i.mode))
  `UB_COVER(c_mode_change_at_iq_input, mode_change_i && $changed(bank_i.mode) && cav_iq_valid_i)
  `UB_COVER(c_pulse_hold_entry, $rose(pulse_hold_i) && !trip_i && !follower_i)
  `UB_COVER(c_pulse_release, $fell(pulse_hold_i) && !trip_i && !follower_i)
  `UB_COVER(c_pulse_release_iq, $fell(pulse_hold_i) && !trip_i && iq_active)
  `UB_COVER(c_pulse_release_ap, $fell(pulse_hold_i) && !trip_i && ap_active)
  `UB_COVER(c_pulsed_entry, mode_change_i && $rose(pulsed_i))
  `UB_COVER(c_pulsed_exit_held, mode_change_i && $fell(pulsed_i) && $past(pulse_hold_i) && !hold)
  `UB_COVER(c_pulsed_exit_running, mode_change_i && $fell(pulsed_i) && !$past(hold) && !hold)
  `UB_COVER(c_pulse_stop_by_mode, mode_change_i && pulsed_i && playing_i && pulse_hold_i)

endmodule
