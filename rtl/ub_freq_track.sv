// Frequency of one cavity phasor, averaged over windows of frame-to-frame phase steps
module ub_freq_track
  import ub_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  chan_bank_t                   bank_i,
    input  logic                         mode_change_i,     // first clock of a new active mode
    input  polar_t                       cav_polar_i,
    input  logic                         cav_valid_i,
    input  logic                         trip_event_i,
    output logic signed [SEL_FREQ_W-1:0] freq_o,
    output logic                         valid_o,
    output logic                         done_o,
    output logic                         in_window_o,
    output logic                         in_window_event_o
);

  `include "ub_assert.svh"

  localparam int unsigned MAX_LOG2 = 2 ** SEL_AVG_W - 1;
  localparam int unsigned FREQ_SHIFT = SEL_FREQ_W - PHASE_W;  // phase LSB to estimate LSB
  localparam int unsigned SUM_W = SEL_FREQ_W + 1;
  localparam int unsigned LOW_W = 16;
  localparam int unsigned HIGH_W = SUM_W - LOW_W;

  typedef logic signed [PHASE_W-1:0] step_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [MAX_LOG2-1:0] index_t;
  typedef logic [SEL_AVG_W-1:0] log2_t;
  typedef logic [LOW_W-1:0] low_t;
  typedef logic [HIGH_W-1:0] high_t;
  typedef logic signed [SEL_FREQ_W-1:0] freq_t;

  // CLEAR SOURCES
  // A trip clears the front end in its own clock, so a frame of that clock
  // starts the next window, and drops the valid bit one edge later. A mode
  // change is seen in the clock after the copy edge.
  logic trip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trip_q <= 1'b0;
    end else begin
      trip_q <= trip_event_i;
    end
  end

  // FRAME STEP
  logic                 live;
  logic                 has_previous;
  logic                 step_frame;
  logic                 dead_frame;
  logic                 first_step;
  log2_t                step_log2;
  logic                 step_last;
  logic   [PHASE_W-1:0] previous_q;
  logic                 previous_valid_q;
  index_t               index_q;
  log2_t                window_log2_q;

  assign live         = cav_polar_i.amp > bank_i.sel_min_amp;
  assign has_previous = previous_valid_q && !trip_event_i && !mode_change_i;
  assign step_frame   = cav_valid_i && live && has_previous;
  assign dead_frame   = cav_valid_i && !live;
  assign first_step   = index_q == '0;
  assign step_log2    = first_step ? bank_i.sel_avg_log2 : window_log2_q;
  assign step_last    = index_q == index_t'((1 << step_log2) - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_q       <= '0;
      previous_valid_q <= 1'b0;
      index_q          <= '0;
      window_log2_q    <= '0;
    end else begin
      if (cav_valid_i) begin
        previous_q       <= cav_polar_i.phase;
        previous_valid_q <= live;
      end else if (trip_event_i || mode_change_i) begin
        previous_valid_q <= 1'b0;
      end

      if (trip_event_i || mode_change_i || dead_frame) begin
        index_q <= '0;
      end else if (step_frame) begin
        index_q <= step_last ? '0 : index_q + index_t'(1);
      end

      if (step_frame && first_step) begin
        window_log2_q <= bank_i.sel_avg_log2;
      end
    end
  end

  // The wrap to half a turn either way is the 18-bit difference read as signed.
  // The shift of the window sum is taken here as well, so that the scaling
  // in the next clock starts from flops.
  logic        half;
  logic  [3:0] step_shift;
  step_t       step_q;
  logic        step_valid_q;
  logic        step_first_q;
  logic        step_last_q;
  log2_t       step_log2_q;
  logic  [3:0] step_shift_q;
  logic        dead_valid_q;

  assign half       = step_log2 == log2_t'(MAX_LOG2);
  assign step_shift = half ? 4'd0 : 4'(FREQ_SHIFT) - 4'(step_log2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q       <= '0;
      step_valid_q <= 1'b0;
      step_first_q <= 1'b0;
      step_last_q  <= 1'b0;
      step_log2_q  <= '0;
      step_shift_q <= 4'(FREQ_SHIFT);
      dead_valid_q <= 1'b0;
    end else begin
      step_valid_q <= step_frame;
      dead_valid_q <= dead_frame;
      if (step_frame) begin
        step_q       <= step_t'(cav_polar_i.phase - previous_q);
        step_first_q <= first_step;
        step_last_q  <= step_last;
        step_log2_q  <= step_log2;
        step_shift_q <= step_shift;
      end
    end
  end

  // WINDOW SUM
  // Each step is scaled to the estimate LSB before it is added, so the sum of
  // a window of 2^n steps is the estimate for n up to 14. The longest window
  // adds the steps unscaled and halves the sum. The sum is split into a low
  // part, added in the clock after the step, and a high part, added in the
  // clock after that, so neither carry chain spans the whole sum.
  sum_t            term;
  logic  [LOW_W:0] low_next;
  low_t            low_q;
  logic            carry_q;
  high_t           term_high_q;
  logic            high_valid_q;
  logic            high_first_q;
  logic            high_last_q;
  log2_t           high_log2_q;
  logic            high_dead_q;

  assign term     = sum_t'(step_q) <<< step_shift_q;
  assign low_next = {1'b0, step_first_q ? low_t'(0) : low_q} + {1'b0, term[LOW_W-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q        <= '0;
      carry_q      <= 1'b0;
      term_high_q  <= '0;
      high_valid_q <= 1'b0;
      high_first_q <= 1'b0;
      high_last_q  <= 1'b0;
      high_log2_q  <= '0;
      high_dead_q  <= 1'b0;
    end else begin
      high_valid_q <= step_valid_q;
      high_dead_q  <= dead_valid_q;
      if (step_valid_q) begin
        low_q        <= low_next[LOW_W-1:0];
        carry_q      <= low_next[LOW_W];
        term_high_q  <= term[SUM_W-1:LOW_W];
        high_first_q <= step_first_q;
        high_last_q  <= step_last_q;
        high_log2_q  <= step_log2_q;
      end
    end
  end

  // ESTIMATE
  // A step still in the pipeline when a trip or mode change drops the valid
  // bit belongs to the cleared window, so its window never completes.
  high_t high_next;
  high_t high_q;
  sum_t  sum;
  freq_t result;
  logic  kill;
  logic  done;
  freq_t freq_q;
  logic  valid_q;
  logic  done_q;

  assign high_next = (high_first_q ? high_t'(0) : high_q) + term_high_q + high_t'(carry_q);
  assign sum       = {high_next, low_q};
  assign result    = (high_log2_q == log2_t'(MAX_LOG2)) ? freq_t'(sum >>> 1) : freq_t'(sum);
  assign kill      = trip_q || mode_change_i;
  assign done      = high_valid_q && high_last_q && !kill;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_q  <= '0;
      freq_q  <= '0;
      valid_q <= 1'b0;
      done_q  <= 1'b0;
    end else begin
      done_q <= done;
      if (high_valid_q) begin
        high_q <= high_next;
      end
      if (done) begin
        freq_q <= result;
      end
      if (kill || high_dead_q) begin
        valid_q <= 1'b0;
      end else if (done) begin
        valid_q <= 1'b1;
      end
    end
  end

  // IN-WINDOW FLAG
  // Raised in SEL only. In a locked mode the estimate sits near zero and
  // would keep setting the sticky status bit. In the clock of a clear the valid
  // bit still shows the estimate that the clear drops, so the flag falls with
  // the valid bit and a mode change never raises it from the old mode's estimate.
  logic fits;
  logic in_window;
  logic in_window_q;

  assign fits      = magnitude_within(freq_q, bank_i.sel_window);
  assign in_window = valid_q && !kill && !high_dead_q && (bank_i.mode == MODE_SEL) && fits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_window_q <= 1'b0;
    end else begin
      in_window_q <= in_window;
    end
  end

  assign freq_o            = freq_q;
  assign valid_o           = valid_q;
  assign done_o            = done_q;
  assign in_window_o       = in_window_q;
  assign in_window_event_o = in_window && !in_window_q;

  // ASSERTIONS
  `UB_RESET_AGE(reset_age)

  `UB_STATIC_ASSERT(s_freq_shift, FREQ_SHIFT == 14)
  `UB_STATIC_ASSERT(s_max_log2, MAX_LOG2 == 15)
  `UB_ASSERT_KNOWN(a_cav_valid_known, cav_valid_i)
  `UB_ASSERT_KNOWN(a_trip_event_known, trip_event_i)
  `UB_ASSERT_KNOWN(a_mode_change_known, mode_change_i)
  `UB_ASSERT(a_mode_change_with_bank, reset_age >= 5'd1 && mode_change_i |-> $changed(bank_i.mode))
  `UB_ASSERT_KNOWN(a_state_known, {valid_q, done_q, in_window_q})
  `UB_ASSERT(a_frames_apart, cav_valid_i && reset_age >= 5'd3 |->
             !$past(cav_valid_i) && !$past(cav_valid_i, 2) && !$past(cav_valid_i, 3))
  `UB_ASSERT(a_trip_clears, trip_event_i |-> ##2 !valid_q)
  `UB_ASSERT(a_trip_drops_previous, trip_event_i && !cav_valid_i |=> !previous_valid_q)
  `UB_ASSERT(a_mode_change_clears, mode_change_i |=> !valid_q && index_q == '0)
  `UB_ASSERT(a_dead_frame_clears, dead_frame |-> ##3 !valid_q)
  `UB_ASSERT(a_valid_from_window, $rose(valid_q) |-> done_q)
  `UB_ASSERT(a_done_shows_valid, done_q |-> valid_q)
  `UB_ASSERT(a_done_one_clock, done_q |=> !done_q)
  `UB_ASSERT(a_freq_at_done, reset_age >= 5'd1 && $changed(freq_q) |-> done_q)
  `UB_ASSERT(a_in_window_needs_valid, in_window_q |-> $past(valid_q))
  `UB_ASSERT(a_in_window_only_in_sel, in_window_q |-> $past(bank_i.mode) == MODE_SEL)
  `UB_ASSERT(a_no_in_window_at_mode_change, mode_change_i |=> !in_window_q)
  `UB_ASSERT(a_in_window_falls_with_valid, $fell(valid_q) |-> !in_window_q)
  `UB_ASSERT(a_step_shift, step_shift_q == ((step_log2_q == log2_t'(MAX_LOG2)) ? 4'd0
                                           : 4'(FREQ_SHIFT) - 4'(step_log2_q)))
  `UB_ASSERT(a_pipeline_apart, !(step_valid_q && high_valid_q) && !(step_valid_q && dead_valid_q))
  `UB_ASSERT(a_index_in_window, step_frame |-> {1'b0, index_q} < (MAX_LOG2 + 1)'(1 << step_log2))
  `UB_COVER(c_window_shortest, done && high_log2_q == '0)
  `UB_COVER(c_window_longest, done && high_log2_q == log2_t'(MAX_LOG2))
  `UB_COVER(c_clear_by_trip, trip_q && valid_q)
  `UB_COVER(c_clear_by_mode, mode_change_i && valid_q)
  `UB_COVER(c_clear_by_dead_frame, high_dead_q && valid_q)
  `UB_COVER(c_window_killed, high_valid_q && high_last_q && kill)
  `UB_COVER(c_trip_with_frame, trip_event_i && cav_valid_i && live)
  `UB_COVER(c_in_window_event, in_window_event_o)
  `UB_COVER(c_negative_full_scale, done && result == freq_t'({1'b1, {(SEL_FREQ_W - 1) {1'b0}}}))

endmodule
