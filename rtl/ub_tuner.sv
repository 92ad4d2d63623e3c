// Cavity tuner of one channel, stepping the motor on its phase or frequency error
module ub_tuner
  import ub_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  timing_t                      timing_i,
    input  chan_bank_t                   bank_i,
    input  pulse_flags_t                 pulse_i,        // own pulses, or the leader's
    input  logic                         mode_change_i,  // new mode, follower role or pulsed operation
    input  logic                         follower_i,     // vector-sum follower, always driven
    input  polar_t                       cav_polar_i,
    input  logic                         cav_valid_i,
    input  logic        [   PHASE_W-1:0] fwd_phase_i,
    input  logic                         fwd_valid_i,
    input  logic signed [SEL_FREQ_W-1:0] sel_freq_i,
    input  logic                         sel_valid_i,
    input  logic                         sel_done_i,
    input  logic                         trip_i,
    input  logic        [           1:0] limit_ni,       // synchronized, 0 lower, 1 upper
    input  logic                         load_i,
    input  logic signed [          31:0] load_value_i,
    output logic                         step_o,
    output logic                         dir_o,
    output logic                         moving_o,
    output logic signed [          31:0] steps_o
);

  `include "ub_assert.svh"

  localparam int unsigned LOG2_W = 4;
  localparam int unsigned MAX_LOG2 = 2 ** LOG2_W - 1;
  localparam int unsigned SUM_W = PHASE_W + MAX_LOG2;
  localparam int unsigned PULSE_W = 16;
  localparam int unsigned PERIOD_W = PULSE_W + 1;
  localparam int unsigned LOWER = 0;
  localparam int unsigned UPPER = 1;

  typedef logic signed [PHASE_W-1:0] error_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [MAX_LOG2-1:0] frame_index_t;
  typedef logic [PERIOD_W-1:0] period_t;

  logic enable;
  logic sel_mode;

  // A follower is driven through its leader's amplifier, so its own phase
  // difference holds whatever the mode says
  assign enable   = bank_i.tuner_enable;
  assign sel_mode = (bank_i.mode == MODE_SEL) && !follower_i;

  // PULSE FLAGS
  // The tuner flag of the segment playing in clock 4n + 1 belongs to the
  // frame whose cavity detector output comes in clock 4n + 34 and forward
  // output in clock 4n + 36. The flag is taken in every clock 4n + 1 and
  // shifted once per frame, so the last stage holds it for both.
  localparam logic [1:0] FLAG_PHASE = 2'd1;
  localparam int unsigned FLAG_STAGES = (PULSE_TUNER_LAG - 1) / FRAME_CLOCKS + 1;

  logic [FLAG_STAGES-1:0] tuner_flags_q;
  logic                   frame_flagged;

  assign frame_flagged = tuner_flags_q[FLAG_STAGES-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tuner_flags_q <= '0;
    end else if (timing_i.frame_phase == FLAG_PHASE) begin
      tuner_flags_q <= {tuner_flags_q[FLAG_STAGES-2:0], pulse_i.playing && pulse_i.tuner};
    end
  end

  // PHASE ERROR
  // The forward detector output follows the cavity one of the same frame by
  // two clocks. A frame uses the active bank of the clock its forward value
  // comes in. Its enable and trip are registered with its error, because a bank
  // copied or a trip changing at that clock's edge would otherwise let a frame
  // formed with the old setpoint, or while tripped, into the next window.
  logic   [PHASE_W-1:0] cav_phase_q;
  logic   [  AMP_W-1:0] cav_amp_q;
  error_t               error_q;
  logic                 error_valid_q;
  logic                 error_enable_q;
  logic                 error_trip_q;
  logic                 error_pulsed_q;
  logic                 error_flagged_q;
  logic   [  AMP_W-1:0] flagged_amp_q;  // cavity of the latest flagged frame

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cav_phase_q <= '0;
      cav_amp_q   <= '0;
    end else if (cav_valid_i) begin
      cav_phase_q <= cav_polar_i.phase;
      cav_amp_q   <= cav_polar_i.amp;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flagged_amp_q <= '0;
    end else if (cav_valid_i && frame_flagged) begin
      flagged_amp_q <= cav_polar_i.amp;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q         <= '0;
      error_valid_q   <= 1'b0;
      error_enable_q  <= 1'b0;
      error_trip_q    <= 1'b0;
      error_pulsed_q  <= 1'b0;
      error_flagged_q <= 1'b0;
    end else begin
      error_valid_q <= fwd_valid_i;
      if (fwd_valid_i) begin
        error_q         <= error_t'(cav_phase_q - fwd_phase_i - bank_i.tuner_setpoint);
        error_enable_q  <= enable;
        error_trip_q    <= trip_i;
        error_pulsed_q  <= pulse_i.pulsed;
        error_flagged_q <= frame_flagged;
      end
    end
  end

  // STOPPED FRAMES
  // The phase of a tripped or empty cavity means nothing, so a frame seen while
  // tripped or below the minimum amplitude restarts the window and clears the
  // decision. The amplitude check of the frame's own cavity value is ready in
  // the clock of its error. In pulsed operation only flagged frames count, and
  // an unflagged one stops the tuner only while tripped, so the decay between
  // pulses leaves the window alone.
  logic amp_ok_q;
  logic frame_counts;
  logic stopped;

  assign frame_counts = !error_pulsed_q || error_flagged_q;
  assign stopped      = error_valid_q && (error_trip_q || (frame_counts && !amp_ok_q));

  // AVERAGING WINDOW
  // A window takes its length and deadband from the bank of its first frame.
  // The sum is split into a low part, added in the clock after the error, and
  // a high part, added in the clock after that, so neither carry chain spans
  // the whole sum. Frames are four clocks apart, so the halves never overlap.
  localparam int unsigned LOW_W = PHASE_W - 1;
  localparam int unsigned HIGH_W = SUM_W - LOW_W;

  typedef logic [LOW_W-1:0] low_t;
  typedef logic [HIGH_W-1:0] high_t;

  frame_index_t               frame_index_q;
  logic         [ LOG2_W-1:0] window_log2_q;
  logic         [PHASE_W-1:0] window_deadband_q;
  logic                       frame_enabled;
  logic                       first_frame;
  logic                       window_last;
  logic         [    LOW_W:0] low_next;
  low_t                       low_q;
  logic                       carry_q;
  logic                       negative_q;
  logic                       high_valid_q;
  logic                       high_first_q;
  logic                       high_last_q;
  logic         [ LOG2_W-1:0] high_shift_q;
  high_t                      high_next;
  high_t                      high_q;
  sum_t                       window_sum_q;
  logic         [ LOG2_W-1:0] window_shift_q;
  logic                       window_done_q;

  assign frame_enabled = enable && error_enable_q && !sel_mode && !mode_change_i;
  assign first_frame   = frame_index_q == '0;
  assign window_last   = frame_index_q == frame_index_t'((1 << window_log2_q) - 1);
  assign low_next      = {1'b0, first_frame ? low_t'(0) : low_q} + {1'b0, error_q[LOW_W-1:0]};

  // A frame in a clock that restarts the window is the first of the next one.
  // A decision reads its deadband before the next window's first frame lands.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_log2_q     <= '0;
      window_deadband_q <= '0;
    end else if (fwd_valid_i && (first_frame || !frame_enabled)) begin
      window_log2_q     <= bank_i.tuner_avg_log2;
      window_deadband_q <= bank_i.tuner_deadband;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_index_q <= '0;
      low_q         <= '0;
      carry_q       <= 1'b0;
      negative_q    <= 1'b0;
      high_valid_q  <= 1'b0;
      high_first_q  <= 1'b0;
      high_last_q   <= 1'b0;
      high_shift_q  <= '0;
    end else begin
      high_valid_q <= 1'b0;
      if (!frame_enabled || stopped) begin
        frame_index_q <= '0;
      end else if (error_valid_q && frame_counts) begin
        low_q         <= low_next[LOW_W-1:0];
        carry_q       <= low_next[LOW_W];
        negative_q    <= error_q[PHASE_W-1];
        high_valid_q  <= 1'b1;
        high_first_q  <= first_frame;
        high_last_q   <= window_last;
        high_shift_q  <= window_log2_q;
        frame_index_q <= window_last ? '0 : frame_index_q + frame_index_t'(1);
      end
    end
  end

  // The high part adds the sign extension of the error and the low carry.
  assign high_next = (high_first_q ? high_t'(0) : high_q) + {HIGH_W{negative_q}} + high_t'(carry_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_q         <= '0;
      window_sum_q   <= '0;
      window_shift_q <= '0;
      window_done_q  <= 1'b0;
    end else begin
      window_done_q <= 1'b0;
      if (high_valid_q && !mode_change_i) begin
        high_q <= high_next;
        if (high_last_q) begin
          window_sum_q   <= {high_next, low_q};
          window_shift_q <= high_shift_q;
          window_done_q  <= enable && !mode_change_i;
        end
      end
    end
  end

  // DEADBAND
  // The average is floor(sum / 2^avg_log2), which always fits the error width.
  error_t               average_q;
  logic                 average_valid_q;
  logic   [PHASE_W-1:0] average_magnitude;
  logic                 request_q;
  logic                 request_up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      average_q       <= '0;
      average_valid_q <= 1'b0;
    end else begin
      average_valid_q <= window_done_q && enable && !mode_change_i;
      if (window_done_q) begin
        average_q <= error_t'(window_sum_q >>> window_shift_q);
      end
    end
  end

  assign average_magnitude = average_q[PHASE_W-1] ? PHASE_W'(-average_q) : PHASE_W'(average_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q    <= 1'b0;
      request_up_q <= 1'b0;
    end else if (!enable || stopped || sel_mode || mode_change_i) begin
      request_q <= 1'b0;
    end else if (average_valid_q) begin
      request_q    <= average_magnitude > window_deadband_q;
      request_up_q <= !average_q[PHASE_W-1];
    end
  end

  // SEL DECISION
  // Taken in the clock of the tracker's done strobe, which is the first to
  // show the new estimate, against the whole 32-bit magnitude. A tracker
  // clear acts in the clock it shows, before the register follows it, and
  // leaving SEL clears it through the mode test.
  logic sel_outside;
  logic sel_clear;
  logic sel_request_q;
  logic sel_request_up_q;

  assign sel_outside = !magnitude_within(sel_freq_i, bank_i.sel_tuner_deadband);
  assign sel_clear   = !enable || trip_i || !sel_mode || !sel_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_request_q    <= 1'b0;
      sel_request_up_q <= 1'b0;
    end else if (sel_clear) begin
      sel_request_q <= 1'b0;
    end else if (sel_done_i) begin
      sel_request_q    <= amp_ok_q && sel_outside;
      sel_request_up_q <= !sel_freq_i[SEL_FREQ_W-1];
    end
  end

  // STOP CONDITIONS
  // In pulsed operation the amplitude stop reads the latest flagged frame, so
  // the motor can still move between pulses on the last decision.
  logic request;
  logic request_up;
  logic limit_ahead;
  logic flagged_amp_ok_q;
  logic amp_stop;
  logic go;

  assign request    = sel_mode ? sel_request_q && !sel_clear : request_q && !mode_change_i;
  assign request_up = sel_mode ? sel_request_up_q : request_up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amp_ok_q         <= 1'b0;
      flagged_amp_ok_q <= 1'b0;
    end else begin
      amp_ok_q         <= cav_amp_q >= bank_i.tuner_min_amp;
      flagged_amp_ok_q <= flagged_amp_q >= bank_i.tuner_min_amp;
    end
  end

  assign limit_ahead = request_up ? !limit_ni[UPPER] : !limit_ni[LOWER];
  assign amp_stop    = pulse_i.pulsed ? !flagged_amp_ok_q : !amp_ok_q;
  assign go          = request && enable && !trip_i && !limit_ahead && !amp_stop;

  // STEP PULSES
  // Pulses run to their full width once started. The interval is counted
  // from one pulse start to the next, and from a direction change to the
  // first pulse, and is stretched to keep at least one low clock between pulses.
  logic    [PULSE_W-1:0] width;
  period_t               period;
  period_t               wait_q;
  logic    [PULSE_W-1:0] pulse_left_q;
  logic                  ready;
  logic                  turn;
  logic                  fire;
  logic                  step_q;
  logic                  dir_q;
  logic                  fired_q;

  assign width = (bank_i.tuner_pulse_width == '0) ? PULSE_W'(1) : bank_i.tuner_pulse_width;
  assign period = (PERIOD_W'(bank_i.tuner_interval) > PERIOD_W'(width))
                ? PERIOD_W'(bank_i.tuner_interval) : PERIOD_W'(width) + PERIOD_W'(1);
  assign ready = wait_q == '0;
  assign turn = go && ready && (request_up != dir_q);
  assign fire = go && ready && (request_up == dir_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q       <= '0;
      pulse_left_q <= '0;
      step_q       <= 1'b0;
      dir_q        <= 1'b0;
      fired_q      <= 1'b0;
    end else begin
      fired_q <= fire;

      if (turn || fire) begin
        wait_q <= period - PERIOD_W'(1);
      end else if (!ready) begin
        wait_q <= wait_q - PERIOD_W'(1);
      end

      if (turn) begin
        dir_q <= request_up;
      end

      if (fire) begin
        step_q       <= 1'b1;
        pulse_left_q <= width - PULSE_W'(1);
      end else if (pulse_left_q != '0) begin
        pulse_left_q <= pulse_left_q - PULSE_W'(1);
      end else begin
        step_q <= 1'b0;
      end
    end
  end

  // STEP COUNT
  // A step is counted two clocks after its pulse starts, before the direction
  // can turn. A host load in the same clock takes the written value plus that
  // step, so no step is lost.
  logic signed [31:0] steps_q;
  logic signed [31:0] count_base;
  logic signed [31:0] count_delta;
  logic               counted_q;

  assign count_base  = load_i ? load_value_i : steps_q;
  assign count_delta = !counted_q ? 32'sd0 : (dir_q ? 32'sd1 : -32'sd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_q <= 1'b0;
      steps_q   <= '0;
    end else begin
      counted_q <= fired_q;
      if (load_i || counted_q) begin
        steps_q <= count_base + count_delta;
      end
    end
  end

  assign step_o   = step_q;
  assign dir_o    = dir_q;
  assign moving_o = go || step_q;
  assign steps_o  = steps_q;

  // ASSERTIONS
  `UB_RESET_AGE(reset_age)

  `UB_ASSERT_KNOWN(a_step_known, {step_q, dir_q})
  `UB_ASSERT(a_dir_steady_in_pulse, step_q |-> $stable(dir_q))
  `UB_ASSERT(a_no_pulse_while_waiting, fire |-> !step_q)
  `UB_ASSERT(a_turn_between_pulses, turn |-> !step_q)
  `UB_ASSERT(a_no_step_towards_limit, fire |-> (dir_q ? limit_ni[UPPER] : limit_ni[LOWER]))
  `UB_ASSERT(a_no_step_when_tripped, fire |-> !trip_i)
  `UB_ASSERT_KNOWN(a_load_known, load_i)
  `UB_ASSERT_KNOWN(a_mode_change_known, mode_change_i)
  `UB_ASSERT(a_mode_change_with_bank, reset_age >= 5'd1 && mode_change_i |->
             $changed(bank_i.mode) || $changed(follower_i) || $changed(pulse_i.pulsed))
  `UB_ASSERT(a_pulsed_change_strobed, reset_age >= 5'd1 && $changed(pulse_i.pulsed) |->
             mode_change_i)
  `UB_ASSERT(a_follower_change_strobed, reset_age >= 5'd1 && $changed(follower_i) |-> mode_change_i)
  `UB_ASSERT(a_count_on_step, counted_q && !load_i |=> steps_q == $past(steps_q + count_delta))
  `UB_ASSERT(a_count_direction, counted_q |-> dir_q == $past(dir_q, 2))
  `UB_ASSERT(a_counts_apart, fired_q |-> !counted_q)
  `UB_ASSERT(a_load_plus_step, load_i |=> steps_q == $past(load_value_i + count_delta))
  `UB_ASSERT(a_count_held, !load_i && !counted_q |=> $stable(steps_q))
  `UB_ASSERT(a_stop_clears_decision, stopped |=> !request_q && frame_index_q == '0)
  `UB_ASSERT(a_stop_apart_from_average, stopped |-> !average_valid_q && !high_valid_q)
  `UB_ASSERT(a_forward_pairs_cavity, fwd_valid_i && reset_age >= 5'd2 |->
             $past(cav_valid_i, 2) && !$past(cav_valid_i) && !cav_valid_i)
  `UB_ASSERT(a_frame_gap, fwd_valid_i && reset_age >= 5'd3 |->
             !$past(fwd_valid_i) && !$past(fwd_valid_i, 2) && !$past(fwd_valid_i, 3))
  `UB_ASSERT(a_window_frame_enabled, high_valid_q |-> $past(fwd_valid_i && enable, 2))
  `UB_ASSERT(a_window_frame_untripped, high_valid_q |-> !$past(trip_i, 2))
  `UB_ASSERT(a_window_bank_of_first_frame,
             error_valid_q && first_frame && frame_enabled && !stopped |->
             window_log2_q == $past(bank_i.tuner_avg_log2)
             && window_deadband_q == $past(bank_i.tuner_deadband))
  `UB_ASSERT_KNOWN(a_sel_known, {sel_valid_i, sel_done_i})
  `UB_ASSERT(a_sel_done_valid, sel_done_i |-> sel_valid_i)
  `UB_ASSERT(a_sel_decision_at_done,
             $rose(sel_request_q) || $changed(sel_request_up_q) |-> $past(sel_done_i))
  `UB_ASSERT(a_sel_request_only_in_sel, !sel_mode && !mode_change_i |-> !sel_request_q)
  `UB_ASSERT(a_phase_request_not_in_sel, sel_mode && !mode_change_i |-> !request_q)
  `UB_ASSERT(a_sel_clear_stops, sel_mode && sel_clear |-> !go)
  `UB_ASSERT(a_mode_change_clears, mode_change_i |=> !request_q && !sel_request_q && frame_index_q == '0
             && !high_valid_q && !window_done_q && !average_valid_q)
  `UB_ASSERT(a_no_phase_window_in_sel, sel_mode |=> frame_index_q == '0 && !high_valid_q)
  `UB_STATIC_ASSERT(s_flag_stages, FLAG_STAGES >= 2)
  `UB_STATIC_ASSERT(s_cavity_same_stage,
                    (PULSE_COLLAPSE_LAG - 1) / FRAME_CLOCKS + 1 == FLAG_STAGES)
  `UB_ASSERT_KNOWN(a_pulse_known, pulse_i)
  `UB_ASSERT(a_flag_shift_phase, timing_i.frame_phase != FLAG_PHASE |=> $stable(tuner_flags_q))
  `UB_ASSERT(a_unflagged_frame_skipped, error_valid_q && !frame_counts && !error_trip_q |=>
             !high_valid_q && (frame_index_q == $past(frame_index_q) || frame_index_q == '0))
  `UB_ASSERT(a_unflagged_frame_keeps_decision,
             error_valid_q && !frame_counts && !error_trip_q && enable && !mode_change_i
             && !sel_mode && !average_valid_q |=> request_q == $past(request_q))
  `UB_ASSERT(a_pulsed_step_flagged_amp, fire && pulse_i.pulsed |-> flagged_amp_ok_q)
  `UB_COVER(c_unflagged_frame, error_valid_q && !frame_counts && frame_enabled
            && frame_index_q != '0)
  `UB_COVER(c_unflagged_low_amp, error_valid_q && !frame_counts && !amp_ok_q && request_q)
  `UB_COVER(c_pulsed_step, fire && pulse_i.pulsed)
  `UB_COVER(c_step_between_pulses, fire && pulse_i.pulsed && !pulse_i.playing)
  `UB_COVER(c_turn, turn)
  `UB_COVER(c_step_up, fire && dir_q)
  `UB_COVER(c_step_down, fire && !dir_q)
  `UB_COVER(c_stop_clears_request, stopped && request_q)
  `UB_COVER(c_frame_before_enable, error_valid_q && enable && !error_enable_q)
  `UB_COVER(c_load_meets_step_up, load_i && counted_q && dir_q)
  `UB_COVER(c_load_meets_step_down, load_i && counted_q && !dir_q)
  `UB_COVER(c_sel_step_up, sel_mode && fire && dir_q)
  `UB_COVER(c_sel_step_down, sel_mode && fire && !dir_q)
  `UB_COVER(c_sel_turn, sel_mode && turn)
  `UB_COVER(c_sel_done_low_amp, sel_done_i && !sel_clear && sel_request_q && !amp_ok_q)
  `UB_COVER(c_sel_cleared_by_tracker, sel_mode && enable && sel_request_q && !sel_valid_i)
  `UB_COVER(c_mode_change_clears_sel, mode_change_i && sel_request_q)
  `UB_COVER(c_mode_change_clears_phase, mode_change_i && request_q)
  `UB_COVER(c_follower_steps_in_sel, follower_i && bank_i.mode == MODE_SEL && fire)

endmodule
