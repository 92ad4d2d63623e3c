// Trip detection, cause and timestamp latch and re-arm for one channel
module ub_fault_mgr
  import ub_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  timing_t                 timing_i,
  input  logic                    interlock_ni,          // asynchronous
  input  logic        [AMP_W-1:0] collapse_threshold_i,
  input  logic        [     15:0] collapse_frames_i,
  input  logic        [AMP_W-1:0] fwd_threshold_i,
  input  logic        [     15:0] fwd_frames_i,
  input  logic        [AMP_W-1:0] cav_amp_i,             // cavity detector amplitude
  input  logic                    cav_valid_i,
  input  logic        [AMP_W-1:0] fwd_amp_i,             // forward detector amplitude
  input  logic                    fwd_valid_i,
  input  logic                    group_i,               // group source of ub_vsum
  input  logic                    rearm_block_i,         // a follower of this leader is tripped
  input  pulse_flags_t            pulse_i,               // own pulses, or the leader's
  input  logic                    leave_group_i,         // first clock after the follower role
  input  logic                    ramp_settled_i,        // ramped amplitude was SP_AMP a clock ago
  input  logic                    rearm_i,
  output logic                    trip_o,
  output logic                    established_o,
  output trip_cause_e             first_cause_o,
  output logic        [      3:0] causes_o,
  output logic        [     63:0] trip_time_o,
  output logic                    trip_event_o,
  output logic                    group_trip_event_o,
  output logic                    rearm_refused_o,
  output logic                    rearm_group_o
);

`include "ub_assert.svh"

  localparam int unsigned RUN_W = $bits(collapse_frames_i);
  localparam int unsigned CAUSE_W = $bits(trip_cause_e);

  typedef logic [RUN_W-1:0] run_t;

  // INTERLOCK SYNCHRONIZER
  // Resets high, so a channel is not tripped by the synchronizer's own reset value
  logic interlock_n_sync;
  logic interlock_low;

  ub_sync #(
    .WIDTH      (1),
    .RESET_VALUE(1'b1)
  ) u_interlock_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .async_i(interlock_ni),
    .sync_o (interlock_n_sync)
  );

  assign interlock_low = !interlock_n_sync;

  // TRIP AND ESTABLISHED STATE
  logic trip_q;
  logic trip_d;
  logic established_q;

  // FRAME RUNS
  // A run counter holds one more than the qualifying frames so far, so the
  // frame in hand completes the run when the counter reaches the frame count.
  // This keeps the last compare free of arithmetic, and a count of zero acts as one.
  localparam run_t RUN_START = run_t'(1);

  // PULSE FLAGS
  // The collapse flag of the segment playing in clock 4n + 1 belongs to the
  // cavity detector output of clock 4n + 34. The flag is taken in every clock
  // 4n + 1 and shifted once per frame, so the last stage holds it from clock
  // 4n + 34 to the end of that frame.
  localparam logic [1:0] FLAG_PHASE = 2'd1;
  localparam int unsigned FLAG_STAGES = (PULSE_COLLAPSE_LAG - 1) / FRAME_CLOCKS + 1;

  logic                   pulsed;
  logic                   pulsed_q;
  logic                   pulsed_change;
  logic                   pulsed_left;
  logic [FLAG_STAGES-1:0] collapse_flags_q;
  logic                   collapse_flag;

  assign pulsed        = pulse_i.pulsed;
  assign pulsed_change = pulsed != pulsed_q;
  assign pulsed_left   = pulsed_q && !pulsed;
  assign collapse_flag = collapse_flags_q[FLAG_STAGES-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulsed_q         <= 1'b0;
      collapse_flags_q <= '0;
    end else begin
      pulsed_q <= pulsed;
      if (timing_i.frame_phase == FLAG_PHASE) begin
        collapse_flags_q <= {collapse_flags_q[FLAG_STAGES-2:0], pulse_i.playing && pulse_i.collapse};
      end
    end
  end

  // COLLAPSE DETECTION
  // In CW a frame counts once the field is established. In pulsed operation a
  // run starts on a flagged frame and goes on through unflagged ones. A change
  // into or out of pulsed operation drops the run before the frame of its
  // clock is judged.
  logic cav_below;
  logic cav_above;
  run_t collapse_run;
  logic collapse_started;
  logic collapse_armed;
  logic collapse_count;
  logic collapse_last;
  logic collapse_hit;
  run_t collapse_run_q;

  assign cav_below        = cav_amp_i < collapse_threshold_i;
  assign cav_above        = cav_amp_i > collapse_threshold_i;
  assign collapse_run     = pulsed_change ? RUN_START : collapse_run_q;
  assign collapse_started = collapse_run != RUN_START;
  assign collapse_armed   = pulsed ? collapse_flag || collapse_started : established_q;
  assign collapse_count   = cav_valid_i && cav_below && collapse_armed;
  assign collapse_last    = collapse_run >= collapse_frames_i;
  assign collapse_hit     = collapse_count && collapse_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      collapse_run_q <= RUN_START;
    end else if (trip_d || !(pulsed || established_q)) begin
      collapse_run_q <= RUN_START;
    end else if (!cav_valid_i) begin
      collapse_run_q <= collapse_run;
    end else if (!collapse_count) begin
      collapse_run_q <= RUN_START;
    end else if (collapse_run != '1) begin
      collapse_run_q <= collapse_run + run_t'(1);
    end
  end

  // FORWARD DETECTION
  logic fwd_above;
  logic fwd_last;
  logic fwd_hit;
  logic fwd_above_q;  // latest forward frame over its threshold
  run_t fwd_run_q;

  assign fwd_above = fwd_amp_i > fwd_threshold_i;
  assign fwd_last  = fwd_run_q >= fwd_frames_i;
  assign fwd_hit   = fwd_valid_i && fwd_above && fwd_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_run_q   <= RUN_START;
      fwd_above_q <= 1'b0;
    end else if (fwd_valid_i) begin
      fwd_above_q <= fwd_above;
      if (!fwd_above) begin
        fwd_run_q <= RUN_START;
      end else if (fwd_run_q != '1) begin
        fwd_run_q <= fwd_run_q + run_t'(1);
      end
    end
  end

  // RE-ARM
  logic rearm_refused;
  logic rearm_accepted;
  logic rearm_group;

  assign rearm_group    = rearm_i && rearm_block_i;
  assign rearm_refused  = rearm_i && (interlock_low || fwd_above_q || rearm_block_i);
  assign rearm_accepted = rearm_i && !rearm_refused;

  // TRIP LATCH
  // A hit in the clock of an accepted re-arm starts a new trip with its own cause and time.
  // The group source is a level in a leader and a one-clock event in a follower, and both
  // are taken here as plain hits.
  logic [CAUSE_W-1:0] hits;
  logic               fresh;
  logic               trip_start;

  assign hits       = {group_i, fwd_hit, collapse_hit, interlock_low};
  assign fresh      = !trip_q || rearm_accepted;
  assign trip_start = (|hits) && fresh;
  assign trip_d     = (|hits) || (trip_q && !rearm_accepted);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trip_q <= 1'b0;
    end else begin
      trip_q <= trip_d;
    end
  end

  // The flag is unused in pulsed operation. It stays clear there, and leaving
  // pulsed operation or a group clears it over a set in the same clock, because
  // the CW loop then starts from whatever field is left. Until the flag is next
  // set, a frame above the threshold sets it only once the ramped amplitude has
  // reached SP_AMP, so a field that decays through the threshold while the ramp
  // climbs is not taken for a collapse. A re-arm of a tripped channel ends the
  // wait, unless it comes in the clock of leaving.
  logic leaving;
  logic rearmed;
  logic settle_wait;
  logic established_clear;
  logic established_set;
  logic settle_wait_q;  // left pulsed operation or a group, flag not set since

  assign leaving           = pulsed_left || leave_group_i;
  assign rearmed           = trip_q && rearm_accepted;
  assign settle_wait       = settle_wait_q && !rearmed;
  assign established_clear = trip_d || collapse_threshold_i == '0 || pulsed || leaving;
  assign established_set   = cav_valid_i && cav_above && (ramp_settled_i || !settle_wait);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      established_q <= 1'b0;
    end else if (established_clear) begin
      established_q <= 1'b0;
    end else if (established_set) begin
      established_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_wait_q <= 1'b0;
    end else if (leaving) begin
      settle_wait_q <= 1'b1;
    end else if (rearmed || (established_set && !established_clear)) begin
      settle_wait_q <= 1'b0;
    end
  end

  // CAUSE AND TIME
  // Simultaneous sources report the interlock first, then forward, collapse and group
  trip_cause_e               first_cause_q;
  trip_cause_e               first_cause_d;
  logic        [CAUSE_W-1:0] causes_q;
  logic        [       63:0] trip_time_q;

  always_comb begin
    if (hits[0]) begin
      first_cause_d = CAUSE_INTERLOCK;
    end else if (hits[2]) begin
      first_cause_d = CAUSE_FORWARD;
    end else if (hits[1]) begin
      first_cause_d = CAUSE_COLLAPSE;
    end else begin
      first_cause_d = CAUSE_GROUP;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_cause_q <= CAUSE_NONE;
      causes_q      <= '0;
      trip_time_q   <= '0;
    end else if (trip_start) begin
      first_cause_q <= first_cause_d;
      causes_q      <= hits;
      trip_time_q   <= timing_i.timestamp;
    end else if (trip_q) begin
      causes_q <= causes_q | hits;
    end
  end

  // OUTPUTS
  assign trip_o             = trip_q;
  assign established_o      = established_q && !pulsed;
  assign first_cause_o      = first_cause_q;
  assign causes_o           = causes_q;
  assign trip_time_o        = trip_time_q;
  assign trip_event_o       = trip_start;
  assign group_trip_event_o = trip_start && group_i;
  assign rearm_refused_o    = rearm_refused;
  assign rearm_group_o      = rearm_group;

  // ASSERTIONS
  // Free inputs can already be high at the edge that releases reset, where the
  // flops are still held, so next-clock checks of them start one clock later.
  `UB_RESET_AGE(reset_age)

  `UB_STATIC_ASSERT(s_fwd_frames_width, $bits(fwd_frames_i) == RUN_W)
  `UB_STATIC_ASSERT(s_cause_width, CAUSE_W == 4)
  `UB_STATIC_ASSERT(s_cause_interlock, CAUSE_INTERLOCK == 4'b0001)
  `UB_STATIC_ASSERT(s_cause_collapse, CAUSE_COLLAPSE == 4'b0010)
  `UB_STATIC_ASSERT(s_cause_forward, CAUSE_FORWARD == 4'b0100)
  `UB_STATIC_ASSERT(s_cause_group, CAUSE_GROUP == 4'b1000)
  `UB_STATIC_ASSERT(s_flag_stages, FLAG_STAGES >= 2)
  `UB_ASSERT_KNOWN(a_rearm_known, rearm_i)
  `UB_ASSERT_KNOWN(a_group_known, {group_i, rearm_block_i})
  `UB_ASSERT_KNOWN(a_pulse_known, {pulse_i, leave_group_i, ramp_settled_i})
  `UB_ASSERT_KNOWN(a_cav_valid_known, cav_valid_i)
  `UB_ASSERT_KNOWN(a_fwd_valid_known, fwd_valid_i)
  `UB_ASSERT_KNOWN(a_trip_known, trip_q)
  `UB_ASSERT_KNOWN(a_limits_known, {collapse_threshold_i, collapse_frames_i, fwd_threshold_i,
                                    fwd_frames_i})
  `UB_ASSERT(a_established_needs_threshold, established_q |-> $past(collapse_threshold_i) != '0)
  `UB_ASSERT(a_cav_known, cav_valid_i |-> !$isunknown(cav_amp_i))
  `UB_ASSERT(a_fwd_known, fwd_valid_i |-> !$isunknown(fwd_amp_i))

  // An interlock sample taken low at edge n is latched at edge n + 2
  `UB_ASSERT(a_interlock_latency, reset_age != 0 && !interlock_ni |-> ##3 trip_q)
  `UB_ASSERT(a_sync_latency, interlock_low |=> trip_q)
  `UB_ASSERT(a_collapse_latency, collapse_hit |=> trip_q)
  `UB_ASSERT(a_forward_latency, fwd_hit |=> trip_q)
  `UB_ASSERT(a_group_latency, reset_age != 0 && group_i |=> trip_q)

  // Held until an accepted re-arm
  `UB_ASSERT(a_trip_held, trip_q && !rearm_i |=> trip_q)
  `UB_ASSERT(a_refused_rearm_holds, trip_q && rearm_refused |=> trip_q)
  `UB_ASSERT(a_trip_has_source, $rose(trip_q) |-> $past(|hits))
  `UB_ASSERT(a_rearm_exclusive, !(rearm_refused && rearm_accepted))
  `UB_ASSERT(a_blocked_rearm_holds, trip_q && rearm_group |=> trip_q)

  // Cause bookkeeping
  `UB_ASSERT(a_first_in_causes, trip_q |-> (causes_q & first_cause_q) != '0)
  `UB_ASSERT(a_first_one_hot, trip_q |-> $onehot(first_cause_q))
  `UB_ASSERT(a_not_established_tripped, trip_q |-> !established_q)
  `UB_ASSERT(a_collapse_needs_established, collapse_hit && !pulsed |-> established_q)
  `UB_ASSERT(a_runs_start_at_one, collapse_run_q != '0 && fwd_run_q != '0)

  // Pulsed operation
  `UB_ASSERT(a_pulsed_not_established, pulsed |-> !established_o)
  `UB_ASSERT(a_pulsed_clears_established, pulsed |=> !established_q)
  `UB_ASSERT(a_leaving_clears_established, leaving |=> !established_q)
  `UB_ASSERT(a_leaving_starts_wait, reset_age != 0 && leaving |=> settle_wait_q)
  `UB_ASSERT(a_wait_not_established, settle_wait_q |-> !established_q)
  `UB_ASSERT(a_wait_needs_settled, settle_wait && !ramp_settled_i |=> !established_q)
  `UB_ASSERT(a_wait_ends_on_set_or_rearm, settle_wait_q |=> settle_wait_q || established_q
             || $past(rearmed))
  `UB_ASSERT(a_pulsed_run_starts_flagged, pulsed && collapse_count && !collapse_started |->
             collapse_flag)
  `UB_ASSERT(a_pulsed_change_ends_run, pulsed_change && !collapse_count |=>
             collapse_run_q == RUN_START)
  `UB_ASSERT(a_unflagged_low_frame_idle, pulsed && cav_valid_i && !collapse_armed |=>
             collapse_run_q == RUN_START)
  `UB_ASSERT(a_flag_shift_phase, timing_i.frame_phase != FLAG_PHASE |=> $stable(collapse_flags_q))

  `UB_COVER(c_interlock_trip, trip_start && hits[0])
  `UB_COVER(c_collapse_trip, trip_start && hits[1])
  `UB_COVER(c_forward_trip, trip_start && hits[2])
  `UB_COVER(c_cause_added, trip_q && !fresh && (hits & ~causes_q) != '0)
  `UB_COVER(c_rearm_refused, trip_q && rearm_refused)
  `UB_COVER(c_rearm_accepted, trip_q && rearm_accepted)
  `UB_COVER(c_retrip_at_rearm, trip_q && rearm_accepted && (|hits))
  `UB_COVER(c_group_trip, trip_start && hits[3])
  `UB_COVER(c_group_rearm_refused, trip_q && rearm_group)
  `UB_COVER(c_group_cause_added, trip_q && !fresh && hits[3] && !causes_q[3])
  `UB_COVER(c_pulsed_collapse_trip, pulsed && trip_start && hits[1])
  `UB_COVER(c_run_done_unflagged, pulsed && collapse_hit && !collapse_flag && collapse_started)
  `UB_COVER(c_unflagged_decay, pulsed && cav_valid_i && cav_below && !collapse_armed)
  `UB_COVER(c_change_ends_run, pulsed_change && collapse_run_q != RUN_START)
  `UB_COVER(c_leave_beats_set, leaving && cav_valid_i && cav_above && !trip_d
            && collapse_threshold_i != '0)
  `UB_COVER(c_wait_unsettled_above, settle_wait && cav_valid_i && cav_above && !ramp_settled_i
            && !established_clear)
  `UB_COVER(c_wait_settled_sets, settle_wait && established_set && !established_clear)
  `UB_COVER(c_wait_ended_by_rearm, settle_wait_q && rearmed && !leaving)
  `UB_COVER(c_rearm_meets_leaving, rearmed && leaving)

endmodule
