// Trip latency and hold of ub_fault_mgr, with free inputs at the full package widths
module formal_fault_mgr
  import ub_pkg::*;
(
  input logic                   clk_i,
  input logic                   rst_ni,
  input timing_t                timing_i,
  input logic                   interlock_ni,
  input chan_bank_t             bank_i,
  input logic       [AMP_W-1:0] cav_amp_i,
  input logic                   cav_valid_i,
  input logic       [AMP_W-1:0] fwd_amp_i,
  input logic                   fwd_valid_i,
  input logic                   group_i,
  input logic                   rearm_block_i,
  input pulse_flags_t           pulse_i,
  input logic                   leave_group_i,
  input logic                   ramp_settled_i,
  input logic                   rearm_i
);

  logic               trip;
  logic               established;
  trip_cause_e        first_cause;
  logic        [ 3:0] causes;
  logic        [63:0] trip_time;
  logic               trip_event;
  logic               group_trip_event;
  logic               rearm_refused;
  logic               rearm_group;

  ub_fault_mgr dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .timing_i       (timing_i),
    .interlock_ni   (interlock_ni),
    .collapse_threshold_i(bank_i.collapse_threshold),
    .collapse_frames_i   (bank_i.collapse_frames),
    .fwd_threshold_i     (bank_i.fwd_threshold),
    .fwd_frames_i        (bank_i.fwd_frames),
    .cav_amp_i      (cav_amp_i),
    .cav_valid_i    (cav_valid_i),
    .fwd_amp_i      (fwd_amp_i),
    .fwd_valid_i    (fwd_valid_i),
    .group_i        (group_i),
    .rearm_block_i  (rearm_block_i),
    .pulse_i        (pulse_i),
    .leave_group_i  (leave_group_i),
    .ramp_settled_i (ramp_settled_i),
    .rearm_i        (rearm_i),
    .trip_o         (trip),
    .established_o  (established),
    .first_cause_o  (first_cause),
    .causes_o       (causes),
    .trip_time_o    (trip_time),
    .trip_event_o   (trip_event),
    .group_trip_event_o(group_trip_event),
    .rearm_refused_o(rearm_refused),
    .rearm_group_o  (rearm_group)
  );

  // INTERLOCK HISTORY
  // low_q[0] holds the sample of the last edge, low_q[2] the one three edges back
  logic [2:0] low_q;
  logic       past_valid_q;
  logic       past_trip_q;
  logic       past_rearm_q;
  logic       past_sync_low_q;
  logic       fwd_over_q;  // latest forward frame over its threshold
  logic       past_fwd_over_q;
  logic       past_pulsed_q;
  logic       past_leave_q;
  logic       past_established_q;
  logic       was_pulsed_q;
  logic       wait_q;           // left pulsed operation or a group, flag not set since
  logic       past_wait_q;
  logic       past_settled_q;   // the last clock had a frame over with the ramp settled
  logic       past_unsettled_q;  // the last clock had a frame over with the ramp not settled
  logic       past_rearmed_q;   // the last clock re-armed a tripped channel
  logic       past_rearm_over_q;  // and had a CW frame over the threshold, not leaving
  logic       past_may_set_q;   // the last clock had a CW frame over that may set the flag
  logic       leaving;
  logic       cav_over;
  logic       rearmed;

  assign leaving  = (past_pulsed_q && !pulse_i.pulsed) || leave_group_i;
  assign cav_over = cav_valid_i && cav_amp_i > bank_i.collapse_threshold;
  assign rearmed  = trip && rearm_i && !rearm_refused;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q              <= '0;
      past_valid_q       <= 1'b0;
      past_trip_q        <= 1'b0;
      past_rearm_q       <= 1'b0;
      past_sync_low_q    <= 1'b0;
      fwd_over_q         <= 1'b0;
      past_fwd_over_q    <= 1'b0;
      past_pulsed_q      <= 1'b0;
      past_leave_q       <= 1'b0;
      past_established_q <= 1'b0;
      was_pulsed_q       <= 1'b0;
      wait_q             <= 1'b0;
      past_wait_q        <= 1'b0;
      past_settled_q     <= 1'b0;
      past_unsettled_q   <= 1'b0;
      past_rearmed_q     <= 1'b0;
      past_rearm_over_q  <= 1'b0;
      past_may_set_q     <= 1'b0;
    end else begin
      low_q              <= {low_q[1:0], !interlock_ni};
      past_valid_q       <= 1'b1;
      past_trip_q        <= trip;
      past_rearm_q       <= rearm_i;
      past_sync_low_q    <= low_q[1];
      past_fwd_over_q    <= fwd_over_q;
      past_pulsed_q      <= pulse_i.pulsed;
      past_leave_q       <= leave_group_i;
      past_established_q <= established;
      was_pulsed_q       <= was_pulsed_q || pulse_i.pulsed;
      wait_q             <= leaving || (wait_q && !established && !rearmed);
      past_wait_q        <= wait_q;
      past_settled_q     <= cav_over && ramp_settled_i;
      past_unsettled_q   <= cav_over && !ramp_settled_i;
      past_rearmed_q     <= rearmed;
      past_rearm_over_q  <= rearmed && cav_over && !leaving && !pulse_i.pulsed
                            && bank_i.collapse_threshold != '0;
      past_may_set_q     <= cav_over && (ramp_settled_i || !wait_q || rearmed) && !leaving
                            && !pulse_i.pulsed && bank_i.collapse_threshold != '0;
      if (fwd_valid_i) begin
        fwd_over_q <= fwd_amp_i > bank_i.fwd_threshold;
      end
    end
  end

  // The flops start anywhere, so the first clock is spent in reset.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // PROPERTIES
  // a low sample at edge n is latched by edge n + 2, seen here in the clock after it
  a_interlock_latency :
  assert property (@(posedge clk_i) !rst_ni || !low_q[2] || trip);

  // a trip stays set through every clock without a re-arm
  a_held_without_rearm :
  assert property (@(posedge clk_i) !rst_ni || !past_trip_q || past_rearm_q || trip);

  // and falls only on a re-arm with the synchronized interlock high and the
  // latest forward amplitude within its threshold
  a_falls_on_accepted_rearm :
  assert property (@(posedge clk_i)
    !rst_ni || !past_trip_q || trip || (past_rearm_q && !past_sync_low_q && !past_fwd_over_q));

  // nothing is tripped in the first clock after reset
  a_clear_after_reset :
  assert property (@(posedge clk_i) !rst_ni || past_valid_q || !trip);

  // the established flag reads clear in pulsed operation, and a CW start
  // after pulsed operation or a group finds it clear for at least one clock
  a_pulsed_not_established :
  assert property (@(posedge clk_i) !rst_ni || !pulse_i.pulsed || !established);

  a_left_not_established :
  assert property (@(posedge clk_i) !rst_ni || !(past_pulsed_q || past_leave_q) || !established);

  // after leaving, until the flag is next set or a tripped channel is re-armed,
  // only a frame over the threshold with the ramp settled in its clock sets it
  a_settled_after_leave :
  assert property (@(posedge clk_i)
    !rst_ni || !past_wait_q || past_established_q || !established || past_settled_q
    || past_rearmed_q);

  // a frame over the threshold in the clock of a re-arm sets it as in CW,
  // unless the re-arm meets a new trip, and it reads set outside pulsed operation
  a_rearm_sets_at_once :
  assert property (@(posedge clk_i)
    !rst_ni || !past_rearm_over_q || trip || pulse_i.pulsed || established);

  // and such a frame, or any CW frame over outside the wait, does set it unless
  // the channel trips. The model's wait ends a clock after the flag is set, so it
  // may only be longer than the design's.
  a_settled_sets :
  assert property (@(posedge clk_i)
    !rst_ni || !past_may_set_q || trip || pulse_i.pulsed || established);

  // reachability
  c_interlock_trip :
  cover property (@(posedge clk_i) rst_ni && low_q[2] && trip && !past_trip_q);
  c_rearm_accepted :
  cover property (@(posedge clk_i) rst_ni && past_trip_q && !trip);
  c_rearm_refused :
  cover property (@(posedge clk_i) rst_ni && past_trip_q && past_rearm_q && trip);
  c_pulsed_collapse_trip :
  cover property (@(posedge clk_i) rst_ni && pulse_i.pulsed && past_pulsed_q && !past_trip_q
                  && trip && causes == 4'b0010);
  c_established_after_pulsed :
  cover property (@(posedge clk_i) rst_ni && established && !past_established_q && was_pulsed_q);
  c_unsettled_after_leave :
  cover property (@(posedge clk_i) rst_ni && past_wait_q && past_unsettled_q && !past_trip_q
                  && !trip && !pulse_i.pulsed && bank_i.collapse_threshold != '0 && !established);
  c_settled_after_leave :
  cover property (@(posedge clk_i) rst_ni && past_wait_q && past_settled_q && established
                  && !past_established_q);
  c_rearm_ends_wait :
  cover property (@(posedge clk_i) rst_ni && past_wait_q && past_rearmed_q && past_unsettled_q
                  && established);

endmodule
