// Drive phase of the self-excited loop
module ub_ctrl_sel
  import ub_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          trip_i,
  input  logic                          active_i,           // SEL selected
  input  logic                          switch_i,           // first clock of a new mode
  input  logic                          formed_i,           // a frame enters the loop of its mode
  input  logic        [            1:0] phase_i,            // frame phase, from a register
  input  logic signed [ SEL_FREQ_W-1:0] freq_i,
  input  logic        [SEL_DELAY_W-1:0] delay_i,
  input  logic        [    PHASE_W-1:0] target_i,           // SEL_PHASE
  input  logic        [    PHASE_W-1:0] step_i,             // RAMP_PHASE_STEP, 0 jumps
  input  logic        [      AMP_W-1:0] min_amp_i,
  input  polar_t                        cav_polar_i,        // own cavity
  input  logic                          cav_polar_valid_i,
  input  logic        [    PHASE_W-1:0] drive_phase_i,      // latest drive detector output
  output logic        [    PHASE_W-1:0] phase_o,            // up(m), from the select clock on
  output logic                          ramp_load_o
);

`include "ub_assert.svh"

  // Frame m is read in phase 2 (clock 4m + 35). Its bank values, the live
  // threshold among them, and the frequency are sampled in the phase 2
  // before, the delay term and the offset ramp fill the three clocks between,
  // and the drive phase is selected in phase 3 (clock 4m + 36).
  localparam logic [1:0] SAMPLE_PHASE = 2'd2;
  localparam int unsigned DELAY_LOW_W = SEL_DELAY_W / 2;
  localparam int unsigned PARTIAL_W = SEL_FREQ_W + DELAY_LOW_W + 1;
  localparam int unsigned DELAY_SHIFT = 22;
  localparam int unsigned DELAY_DROP_W = DELAY_SHIFT - DELAY_LOW_W;
  localparam int unsigned DELAY_SUM_W = DELAY_DROP_W + PHASE_W;
  localparam int unsigned PRODUCT_W = SEL_FREQ_W + SEL_DELAY_W;

  `UB_STATIC_ASSERT(s_delay_slices, 2 * DELAY_LOW_W == SEL_DELAY_W && SEL_DELAY_W % 4 == 0)
  `UB_STATIC_ASSERT(s_delay_sum_bits, DELAY_SUM_W <= PARTIAL_W)

  // SAMPLE
  logic signed [ SEL_FREQ_W-1:0] freq_q;
  logic        [SEL_DELAY_W-1:0] delay_q;
  logic        [    PHASE_W-1:0] target_q;
  logic        [    PHASE_W-1:0] step_q;
  logic        [      AMP_W-1:0] min_amp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freq_q    <= '0;
      delay_q   <= '0;
      target_q  <= '0;
      step_q    <= '0;
      min_amp_q <= '0;
    end else if (phase_i == SAMPLE_PHASE) begin
      freq_q    <= freq_i;
      delay_q   <= delay_i;
      target_q  <= target_i;
      step_q    <= step_i;
      min_amp_q <= min_amp_i;
    end
  end

  // DELAY TERM
  // Four slice products of the delay, then their sum. Only bits 22 to 39 of
  // the full product are kept, so the low pair of slices enters the sum
  // shifted down by its own width, which floors exactly like the full product
  // would. The bits below the term only carry into it. Slices of four bits
  // keep the multiply clock short in the whole-build netlist.
  localparam int unsigned SLICE_W = SEL_DELAY_W / 4;
  localparam int unsigned SLICE_PRODUCT_W = SEL_FREQ_W + SLICE_W + 1;

  logic signed [SLICE_PRODUCT_W-1:0] slice_q[4];
  logic signed [      PARTIAL_W-1:0] pair_low;
  logic        [    DELAY_SUM_W-1:0] pair_high;
  logic        [    DELAY_SUM_W-1:0] delay_sum;
  logic        [        PHASE_W-1:0] delay_term_q;
  logic                              unused_delay_fraction;

  assign pair_low  = PARTIAL_W'(slice_q[0]) + (PARTIAL_W'(slice_q[1]) <<< SLICE_W);
  assign pair_high = DELAY_SUM_W'(slice_q[2]) + (DELAY_SUM_W'(slice_q[3]) << SLICE_W);
  assign delay_sum = pair_high + DELAY_SUM_W'(pair_low >>> DELAY_LOW_W);
  assign unused_delay_fraction = ^delay_sum[DELAY_DROP_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < 4; k++) begin
        slice_q[k] <= '0;
      end
      delay_term_q <= '0;
    end else begin
      for (int k = 0; k < 4; k++) begin
        slice_q[k] <= freq_q * $signed({1'b0, delay_q[k*SLICE_W+:SLICE_W]});
      end
      delay_term_q <= delay_sum[DELAY_DROP_W+:PHASE_W];
    end
  end

  // OFFSET RAMP
  // The difference is taken in the select clock of the frame before, from the
  // offset that frame settles on, and clamped in the clock after
  logic        [PHASE_W-1:0] offset_q;
  logic        [PHASE_W-1:0] offset_next;
  logic signed [PHASE_W-1:0] diff_q;
  logic signed [PHASE_W-1:0] move_q;
  logic signed [PHASE_W-1:0] move;
  logic signed [  PHASE_W:0] diff_wide;
  logic signed [  PHASE_W:0] limit;

  assign diff_wide = (PHASE_W + 1)'(diff_q);
  assign limit     = $signed((PHASE_W + 1)'(step_q));

  always_comb begin
    if (step_q == '0) begin
      move = diff_q;
    end else if (diff_wide > limit) begin
      move = PHASE_W'(limit);
    end else if (diff_wide < -limit) begin
      move = PHASE_W'(-limit);
    end else begin
      move = diff_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_q <= '0;
      move_q <= '0;
    end else begin
      diff_q <= $signed(target_q - offset_next);
      move_q <= move;
    end
  end

  // SUMS AHEAD OF THE FRAME
  // One for each way the frame can start, so that the detector output meets
  // a single add
  logic [PHASE_W-1:0] entry_phase_q;  // p_drive
  logic [PHASE_W-1:0] stepped_q;  // o(m - 1) moved once
  logic [PHASE_W-1:0] offset_sum_q;  // o + d
  logic [PHASE_W-1:0] fresh_sum_q;  // SEL_PHASE + d
  logic [PHASE_W-1:0] entry_sum_q;  // p_drive + d

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stepped_q    <= '0;
      offset_sum_q <= '0;
      fresh_sum_q  <= '0;
      entry_sum_q  <= '0;
    end else begin
      stepped_q    <= offset_q + PHASE_W'(move_q);
      offset_sum_q <= offset_q + PHASE_W'(move_q) + delay_term_q;
      fresh_sum_q  <= target_q + delay_term_q;
      entry_sum_q  <= entry_phase_q + delay_term_q;
    end
  end

  // The phase of the drive detector output is taken up to and in the clock of
  // the switch, as the amplitude/phase integrators take it, and kept in SEL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_phase_q <= '0;
    end else if (!active_i || switch_i) begin
      entry_phase_q <= drive_phase_i;
    end
  end

  // FRESH AND ENTRY
  // An entry frame without field has no cavity phase to continue from, so it
  // starts like a fresh one
  logic fresh_q;
  logic entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b1;
      entry_q <= 1'b0;
    end else if (trip_i) begin
      fresh_q <= 1'b1;
      entry_q <= 1'b0;
    end else begin
      if (formed_i) begin
        fresh_q <= 1'b0;
      end
      if (!active_i || (cav_polar_valid_i && !switch_i)) begin
        entry_q <= 1'b0;
      end else if (switch_i) begin
        entry_q <= 1'b1;
      end
    end
  end

  // FRAME
  logic               live;
  logic               frame_q;
  logic               live_q;
  logic               frame_fresh_q;
  logic               frame_entry_q;
  logic [PHASE_W-1:0] frame_target_q;
  logic [PHASE_W-1:0] frame_step_q;
  logic [PHASE_W-1:0] live_sum_q;  // phi + o + d
  logic [PHASE_W-1:0] entry_offset_q;  // p_drive - phi

  assign live        = cav_polar_i.amp > min_amp_q;
  assign ramp_load_o = cav_polar_valid_i && active_i && live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q <= 1'b0;
    end else begin
      frame_q <= cav_polar_valid_i && active_i && !trip_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q         <= 1'b0;
      frame_fresh_q  <= 1'b0;
      frame_entry_q  <= 1'b0;
      frame_target_q <= '0;
      frame_step_q   <= '0;
      live_sum_q     <= '0;
      entry_offset_q <= '0;
    end else if (cav_polar_valid_i) begin
      live_q         <= live;
      frame_fresh_q  <= fresh_q || (entry_q && !live);
      frame_entry_q  <= entry_q && !fresh_q && live;
      frame_target_q <= target_q;
      frame_step_q   <= step_q;
      live_sum_q     <= cav_polar_i.phase + (fresh_q ? fresh_sum_q : offset_sum_q);
      entry_offset_q <= entry_phase_q - cav_polar_i.phase;
    end
  end

  // SELECT
  logic [PHASE_W-1:0] held;
  logic [PHASE_W-1:0] phase_next;

  always_comb begin
    if (frame_fresh_q) begin
      held        = frame_target_q;
      offset_next = frame_target_q;
    end else if (frame_entry_q) begin
      held        = entry_phase_q;
      offset_next = entry_offset_q;
    end else begin
      held        = phase_o;
      offset_next = stepped_q;
    end
    if (!frame_q) begin
      offset_next = offset_q;
    end
  end

  always_comb begin
    if (!live_q) begin
      phase_next = held;
    end else if (frame_entry_q) begin
      phase_next = entry_sum_q;
    end else begin
      phase_next = live_sum_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q <= '0;
      phase_o  <= '0;
    end else if (trip_i) begin
      offset_q <= '0;
      phase_o  <= '0;
    end else if (frame_q) begin
      offset_q <= offset_next;
      phase_o  <= phase_next;
    end
  end

  // ASSERTIONS
  `UB_RESET_AGE(reset_age)

`ifndef UB_NO_ASSERT
  logic signed [PHASE_W:0] move_wide;
  logic signed [PHASE_W:0] offset_move;
  logic signed [PHASE_W:0] frame_limit;

  assign move_wide   = (PHASE_W + 1)'(move_q);
  assign offset_move = (PHASE_W + 1)'($signed(offset_next - offset_q));
  assign frame_limit = $signed({1'b0, frame_step_q});
`endif

  `UB_ASSERT_KNOWN(a_frame_known, frame_q)
  `UB_ASSERT(a_frame_phase, cav_polar_valid_i |-> phase_i == SAMPLE_PHASE)
  `UB_ASSERT(a_select_phase, frame_q |-> phase_i == SAMPLE_PHASE + 2'd1)
  `UB_ASSERT(a_frame_bank, reset_age >= 5'd4 && cav_polar_valid_i
                           |-> min_amp_q == $past(min_amp_i, 4) && target_q == $past(target_i, 4)
                           && step_q == $past(step_i, 4) && delay_q == $past(delay_i, 4))
  `UB_ASSERT(a_delay_term, reset_age >= 5'd3 |-> delay_term_q == PHASE_W'((PRODUCT_W'($past
                           (freq_q, 2)) * $signed({1'b0, $past(delay_q, 2)})) >>> DELAY_SHIFT))
  `UB_ASSERT_KNOWN(a_delay_fraction_known, unused_delay_fraction)
  // The move is registered from the step of the clock before
  `UB_ASSERT(a_move_bound, reset_age >= 5'd1 && $past(step_q) != '0
                           |-> move_wide <= $past(limit) && move_wide >= -$past(limit))
  `UB_ASSERT(a_offset_step_bound,
             frame_q && !frame_fresh_q && !frame_entry_q && frame_step_q != '0
             |-> offset_move <= frame_limit && offset_move >= -frame_limit)
  `UB_ASSERT(a_fresh_offset, frame_q && frame_fresh_q |-> offset_next == frame_target_q)
  `UB_ASSERT(a_held_only_not_live,
             frame_q && live_q |-> phase_next == (frame_entry_q ? entry_sum_q : live_sum_q))
  `UB_ASSERT(a_not_live_holds, frame_q && !live_q |-> phase_next == held)
  `UB_ASSERT(a_entry_not_fresh, !(frame_fresh_q && frame_entry_q))
  `UB_ASSERT(a_trip_clears, $past(trip_i)
                            |-> fresh_q && !entry_q && !frame_q && offset_q == '0 && phase_o == '0)
  `UB_ASSERT(a_ramp_load_in_sel, ramp_load_o |-> active_i && cav_polar_valid_i)
  `UB_COVER(c_not_live_frame, frame_q && !live_q && !frame_fresh_q)
  `UB_COVER(c_offset_reaches_target,
            frame_q && !frame_fresh_q && !frame_entry_q && offset_q != frame_target_q
            && offset_next == frame_target_q && frame_step_q != '0)
  `UB_COVER(c_entry_frame, frame_q && frame_entry_q)
  `UB_COVER(c_fresh_live_frame, frame_q && frame_fresh_q && live_q)

endmodule
