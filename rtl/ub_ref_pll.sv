// Reference PLL phase detector, loop filter, lock status and integrator history
module ub_ref_pll
  import ub_pkg::*;
  import ub_synth_pkg::HISTORY_W;
  import ub_synth_pkg::HISTORY_DEPTH;
(
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  timing_t                     timing_i,
  input  ctrl_bank_t                  ctrl_i,
  input  iq_t                         ref_iq_i,
  input  logic                        ref_valid_i,
  input  logic                        hold_i,           // reference absent
  input  logic                        history_save_i,   // the synthesizer saves a set
  input  logic                        hold_entry_i,     // the synthesizer restores a set
  input  logic        [HISTORY_W-1:0] restore_index_i,
  input  logic                        restore_valid_i,
  output logic signed [    ACC_W-1:0] freq_corr_o,
  output logic                        qualified_o,
  output logic                        locked_o,
  output logic                        unlock_o,
  output logic signed [         17:0] detector_o,
  output logic        [         31:0] ref_power_o,
  output logic                        power_valid_o     // ref_power_o shows a new frame
);

`include "ub_assert.svh"

  localparam int unsigned DETECTOR_W = 18;
  localparam int unsigned KP_SHIFT = 8;  // PLL_KP and PLL_CORR_LIMIT count 2^8 word LSB
  localparam int unsigned CORR_LIMIT_W = 32;  // PLL_CORR_LIMIT
  localparam int unsigned LIMIT_W = CORR_LIMIT_W + KP_SHIFT;
  localparam int unsigned INTEG_W = LIMIT_W + 1;
  localparam int unsigned LOCK_FRAMES = 256;
  localparam int unsigned LOCK_COUNT_W = $clog2(LOCK_FRAMES + 1);
  localparam int unsigned QUALIFY_W = 16;  // HOLD_QUALIFY
  localparam int unsigned SQUARE_W = 2 * IQ_W;
  localparam int unsigned POWER_SHIFT = 4;
  localparam int unsigned POWER_W = 32;
  localparam int unsigned SQUARE_LATENCY = 3;
  localparam int unsigned FLIGHT_CLOCKS = 7;  // frame arrival to the clock before its update
  localparam int unsigned FLIGHT_W = $clog2(FLIGHT_CLOCKS + 1);
  localparam logic signed [DETECTOR_W-1:0] DETECTOR_RAIL = 2 ** (DETECTOR_W - 1) - 1;

  `UB_STATIC_ASSERT(s_power_fits, SQUARE_W - POWER_SHIFT <= POWER_W)
  `UB_STATIC_ASSERT(s_detector_width, DETECTOR_W == IQ_W)

  // FRAME INPUT
  iq_t                          iq_q;
  logic                         frame_valid_q;
  logic                         frame_enable_q;
  logic signed [    GAIN_W-1:0] kp_q;
  logic signed [    GAIN_W-1:0] ki_q;
  logic        [   LIMIT_W-1:0] limit_q;
  logic        [DETECTOR_W-1:0] threshold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iq_q           <= '0;
      frame_valid_q  <= 1'b0;
      frame_enable_q <= 1'b0;
      kp_q           <= '0;
      ki_q           <= '0;
      limit_q        <= '0;
      threshold_q    <= '0;
    end else begin
      frame_valid_q <= ref_valid_i;
      if (ref_valid_i) begin
        iq_q           <= ref_iq_i;
        frame_enable_q <= ctrl_i.pll_enable;
        kp_q           <= ctrl_i.pll_kp;
        ki_q           <= ctrl_i.pll_ki;
        limit_q        <= {ctrl_i.pll_corr_limit, KP_SHIFT'(0)};
        threshold_q    <= ctrl_i.pll_lock_threshold;
      end
    end
  end

  // PHASE DETECTOR
  // The in-phase arm decides the sign at the unstable point, so the loop never rests
  // at half a turn.
  logic signed [DETECTOR_W-1:0] detector_d;
  logic signed [DETECTOR_W-1:0] detector_q;
  logic                         detector_valid_q;
  logic                         in_phase_positive_q;

  always_comb begin
    if (iq_q.i >= 0) begin
      detector_d = iq_q.q;
    end else if (iq_q.q >= 0) begin
      detector_d = DETECTOR_RAIL;
    end else begin
      detector_d = -DETECTOR_RAIL;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      detector_q          <= '0;
      detector_valid_q    <= 1'b0;
      in_phase_positive_q <= 1'b0;
    end else begin
      detector_valid_q <= frame_valid_q;
      if (frame_valid_q) begin
        detector_q          <= detector_d;
        in_phase_positive_q <= iq_q.i > 0;
      end
    end
  end

  assign detector_o = detector_q;

  // LOOP FILTER
  logic                       active;
  logic                       freeze;
  logic                       filter_freeze;
  logic                       restore;
  logic signed [ INTEG_W-1:0] restore_value;
  logic signed [ INTEG_W-1:0] integ;
  logic        [FLIGHT_W-1:0] quiet_q;  // clocks since freeze was last high

  assign active = ctrl_i.pll_enable && !hold_i;
  assign freeze = ctrl_i.pll_enable && hold_i;

  // A frame in flight at any clock of a hold may carry a detector value taken without a
  // reference, so updates stay frozen until a whole flight has passed clear of the hold.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= FLIGHT_W'(FLIGHT_CLOCKS);
    end else if (freeze) begin
      quiet_q <= '0;
    end else if (quiet_q != FLIGHT_W'(FLIGHT_CLOCKS)) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  assign filter_freeze = freeze || (quiet_q != FLIGHT_W'(FLIGHT_CLOCKS));

  ub_pll_filter #(
    .DETECTOR_W(DETECTOR_W),
    .KP_SHIFT  (KP_SHIFT),
    .LIMIT_W   (LIMIT_W)
  ) u_filter (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .enable_i       (ctrl_i.pll_enable),
    .freeze_i       (filter_freeze),
    .valid_i        (detector_valid_q),
    .detector_i     (detector_q),
    .kp_i           (kp_q),
    .ki_i           (ki_q),
    .limit_i        (limit_q),
    .frame_enable_i (frame_enable_q),
    .restore_i      (restore),
    .restore_value_i(restore_value),
    .integ_o        (integ),
    .corr_o         (freq_corr_o)
  );

  // LOCK AND QUALIFICATION
  logic [  DETECTOR_W-1:0] magnitude;
  logic                    error_small;
  logic [LOCK_COUNT_W-1:0] lock_count_d;
  logic [LOCK_COUNT_W-1:0] lock_count_q;
  logic                    locked_q;
  logic [   QUALIFY_W-1:0] qualify_count_d;
  logic [   QUALIFY_W-1:0] qualify_count_q;
  logic                    qualified_q;

  assign magnitude   = detector_q < 0 ? unsigned'(-detector_q) : unsigned'(detector_q);
  assign error_small = magnitude <= threshold_q;

  always_comb begin
    lock_count_d    = lock_count_q;
    qualify_count_d = qualify_count_q;
    if (!active) begin
      lock_count_d    = '0;
      qualify_count_d = '0;
    end else if (detector_valid_q) begin
      if (!error_small || !in_phase_positive_q) begin
        lock_count_d = '0;
      end else if (lock_count_q != LOCK_COUNT_W'(LOCK_FRAMES)) begin
        lock_count_d = lock_count_q + 1'b1;
      end
      if (!error_small) begin
        qualify_count_d = '0;
      end else if (qualify_count_q != '1) begin
        qualify_count_d = qualify_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_count_q    <= '0;
      locked_q        <= 1'b0;
      qualify_count_q <= '0;
      qualified_q     <= 1'b0;
    end else begin
      lock_count_q    <= lock_count_d;
      locked_q        <= locked_o;
      qualify_count_q <= qualify_count_d;
      qualified_q     <= active && qualify_count_d >= ctrl_i.hold_qualify;
    end
  end

  // Lock reads clear from the first clock of hold or disable, so its fall follows at once.
  assign locked_o    = (lock_count_q == LOCK_COUNT_W'(LOCK_FRAMES)) && active;
  assign unlock_o    = locked_q && !locked_o;
  assign qualified_o = qualified_q;

  // HOLD HISTORY
  // The synthesizer decides when a set is saved and which one a hold entry restores, and
  // saves its word and steps in the same clock, so only the integrator is kept here.
  logic signed [INTEG_W-1:0] history_q[HISTORY_DEPTH];

  assign restore       = hold_entry_i && restore_valid_i;
  assign restore_value = history_q[restore_index_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < HISTORY_DEPTH; k++) begin
        history_q[k] <= '0;
      end
    end else if (history_save_i) begin
      history_q[0] <= integ;
      for (int unsigned k = 1; k < HISTORY_DEPTH; k++) begin
        history_q[k] <= history_q[k-1];
      end
    end
  end

  // REFERENCE POWER
  // The sum of squares takes two clocks, low half first.
  localparam int unsigned POWER_LOW_W = SQUARE_W / 2;
  localparam int unsigned POWER_HIGH_W = SQUARE_W - POWER_LOW_W;

  logic signed [    SQUARE_W-1:0] i_square;
  logic signed [    SQUARE_W-1:0] q_square;
  logic        [SQUARE_LATENCY:0] power_valid_q;
  logic        [   POWER_LOW_W:0] power_low_d;
  logic        [   POWER_LOW_W:0] power_low_q;  // carry and low half
  logic        [POWER_HIGH_W-1:0] i_high_q;
  logic        [POWER_HIGH_W-1:0] q_high_q;
  logic        [    SQUARE_W-1:0] power_sum;  // at most 2^35
  logic        [     POWER_W-1:0] power_q;
  logic                           power_new_q;

  ub_pll_mult #(
    .A_W(IQ_W),
    .B_W(IQ_W)
  ) u_i_square (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .a_i      (iq_q.i),
    .b_i      (iq_q.i),
    .product_o(i_square)
  );

  ub_pll_mult #(
    .A_W(IQ_W),
    .B_W(IQ_W)
  ) u_q_square (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .a_i      (iq_q.q),
    .b_i      (iq_q.q),
    .product_o(q_square)
  );

  assign power_low_d = {1'b0, i_square[POWER_LOW_W-1:0]} + {1'b0, q_square[POWER_LOW_W-1:0]};
  assign power_sum = {
    i_high_q + q_high_q + POWER_HIGH_W'(power_low_q[POWER_LOW_W]), power_low_q[POWER_LOW_W-1:0]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_valid_q <= '0;
      power_low_q   <= '0;
      i_high_q      <= '0;
      q_high_q      <= '0;
      power_q       <= '0;
      power_new_q   <= 1'b0;
    end else begin
      power_new_q   <= power_valid_q[SQUARE_LATENCY];
      power_valid_q <= {power_valid_q[SQUARE_LATENCY-1:0], frame_valid_q};
      if (power_valid_q[SQUARE_LATENCY-1]) begin
        power_low_q <= power_low_d;
        i_high_q    <= i_square[SQUARE_W-1:POWER_LOW_W];
        q_high_q    <= q_square[SQUARE_W-1:POWER_LOW_W];
      end
      if (power_valid_q[SQUARE_LATENCY]) begin
        power_q <= POWER_W'(power_sum >> POWER_SHIFT);
      end
    end
  end

  assign ref_power_o   = power_q;
  assign power_valid_o = power_new_q;

  // ASSERTIONS
  `UB_ASSERT_KNOWN(a_ref_valid_known, ref_valid_i)
  `UB_ASSERT_KNOWN(a_hold_known, hold_i)
  `UB_ASSERT(a_ref_valid_frame_last, ref_valid_i |-> timing_i.frame_last)
  `UB_ASSERT(a_ref_iq_known, ref_valid_i |-> !$isunknown(ref_iq_i))
  `UB_ASSERT(a_unlock_on_fall, unlock_o |-> !locked_o && $past(locked_o))
  `UB_ASSERT(a_no_lock_in_hold, !active |-> !locked_o ##1 !qualified_o)
  `UB_ASSERT_KNOWN(a_history_known, {history_save_i, hold_entry_i, restore_valid_i})
  `UB_ASSERT(a_save_qualified, history_save_i |-> timing_i.slot_last && qualified_q && active)
  `UB_ASSERT(a_entry_in_hold, hold_entry_i |-> timing_i.slot_last && freeze)
  `UB_ASSERT(a_restore_at_boundary, restore |-> timing_i.slot_last && hold_i)
  `UB_ASSERT(a_hold_freezes_integrator, (freeze && !restore) |=> $stable(integ))
  `UB_ASSERT(a_hold_freezes_corr, (freeze && !restore) |=> $stable(freq_corr_o))
  // Track-and-hold: apart from the restore at the entry boundary, the integrator and the
  // correction change only for a frame whose whole flight saw no hold.
  `UB_RESET_AGE(reset_age)
  `UB_ASSERT(a_hold_flight_clear,
             ((reset_age >= 5'd8) && ctrl_i.pll_enable && $past(ctrl_i.pll_enable) &&
              !$past(restore) && ($changed(integ) || $changed(freq_corr_o))) |->
             !$past(freeze, 1) && !$past(freeze, 2) && !$past(freeze, 3) && !$past(freeze, 4) &&
             !$past(freeze, 5) && !$past(freeze, 6) && !$past(freeze, 7) && !$past(freeze, 8))
  `UB_ASSERT(a_hold_restore_sets_corr, restore |=> freq_corr_o == ACC_W'($past(restore_value)))
  `UB_ASSERT(a_power_valid_spacing, power_valid_o |=> !power_valid_o)
  `UB_ASSERT(a_square_non_negative, i_square >= 0 && q_square >= 0)
  `UB_COVER(c_locked, locked_o)
  `UB_COVER(c_unlock, unlock_o)
  `UB_COVER(c_restore_newest, restore && restore_index_i == '0)
  `UB_COVER(c_restore_older, restore && restore_index_i != '0)
  `UB_COVER(c_entry_without_history, hold_entry_i && !restore_valid_i)

`ifndef UB_NO_ASSERT
  // LOSS FRAME
  // The power path and the filter take every frame in order, so a count at the
  // end of each names the frame of a power decision and of a filter update.
  // The monitor declares a loss on a frame's power, and the hold that follows
  // must freeze that same frame's update, so every power decision has to come
  // at least a clock before the update of its frame. No register may be added
  // on the power path without moving the filter update as well.
  localparam int unsigned TRACK_W = 3;

  logic               update_stage;
  logic [TRACK_W-1:0] decided_q;  // frames whose power has been shown
  logic [TRACK_W-1:0] updated_q;  // frames that have reached the filter update
  logic               decided_last_q;  // power_valid_o in the clock before
  logic               hold_last_q;
  logic               loss_seen;  // a loss was declared in the clock before
  logic               loss_pending_q;
  logic [TRACK_W-1:0] loss_frame_q;
  logic [TRACK_W-1:0] loss_frame;
  logic               loss_update;

  assign update_stage = u_filter.stage_valid_q[u_filter.UPDATE_STAGE];
  assign loss_seen    = hold_i && !hold_last_q && decided_last_q;
  assign loss_frame   = loss_seen ? decided_q - 1'b1 : loss_frame_q;
  assign loss_update  = update_stage && (loss_seen || loss_pending_q) && (updated_q == loss_frame);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_q      <= '0;
      updated_q      <= '0;
      decided_last_q <= 1'b0;
      hold_last_q    <= 1'b1;
      loss_pending_q <= 1'b0;
      loss_frame_q   <= '0;
    end else begin
      decided_last_q <= power_valid_o;
      hold_last_q    <= hold_i;
      if (power_valid_o) begin
        decided_q <= decided_q + 1'b1;
      end
      if (update_stage) begin
        updated_q <= updated_q + 1'b1;
      end
      if (loss_update) begin
        loss_pending_q <= 1'b0;
      end else if (loss_seen) begin
        loss_pending_q <= 1'b1;
        loss_frame_q   <= loss_frame;
      end
    end
  end

  `UB_ASSERT(a_power_before_update, update_stage |-> decided_q != updated_q)
  `UB_ASSERT(a_loss_frame_frozen, loss_update && ctrl_i.pll_enable && !restore |=>
             $stable(integ) && $stable(freq_corr_o))
  `UB_COVER(c_loss_frame_update, loss_update && ctrl_i.pll_enable)
`endif

endmodule
