// Learning law of the feedforward table, one entry update per frame
module ub_ff_learn
  import ub_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [1:0] phase_i,  // frame phase, from a register
    input ff_bank_t bank_i,  // fields held for the pulse
    input logic start_i,  // pulse accepted
    input logic stop_i,  // drops every update in flight
    input logic step_i,  // phase 0, the error of an entry frame arrives
    input logic step_play_i,  // the frame played its entry
    input logic [FF_LENGTH_W-1:0] step_entry_i,
    input logic step_first_i,  // first frame of its entry
    input logic step_last_i,  // last frame of its entry
    input ff_error_t error_i,
    input logic error_valid_i,
    input ff_clamp_t clamp_i,
    input logic clamp_valid_i,
    output logic read_o,  // phase 1, active half
    output logic [FF_ENTRY_W-1:0] read_entry_o,
    input ff_value_t table_i,  // phase 2, the word of the read
    output logic write_o,  // phase 2, other half
    output logic [FF_ENTRY_W-1:0] write_entry_o,
    output ff_value_t write_data_o,
    output logic err_limit_o  // phase 3
);

  `include "ub_assert.svh"

  localparam logic [1:0] ERROR_PHASE = 2'd0;
  localparam logic [1:0] READ_PHASE = 2'd1;
  localparam logic [1:0] WRITE_PHASE = 2'd2;
  localparam logic [1:0] LAST_PHASE = 2'd3;

  localparam int unsigned ERROR_W = FF_ERROR_W;
  localparam int unsigned SUM_W = ERROR_W + 2 ** FF_LOG2_W - 1;
  localparam int unsigned SMOOTH_W = ERROR_W + 2;
  localparam int unsigned PRODUCT_W = ERROR_W + GAIN_W;
  localparam int unsigned TERM_W = PRODUCT_W + 1;
  localparam int unsigned BASE_W = FF_W + 1;
  localparam int unsigned X_W = TERM_W + 3;  // base plus four times the term
  localparam int unsigned LEAK_HALF_W = FF_MAX_LEAK;
  // When entry k is updated, the flags of entries k to k + A + 1 are held
  localparam int unsigned RING_DEPTH = 2 ** FF_ADVANCE_W + 1;
  localparam int unsigned RING_W = $clog2(RING_DEPTH);
  localparam int unsigned PARTS = 2;  // I, then Q

  typedef logic [RING_W-1:0] place_t;
  typedef logic signed [ERROR_W-1:0] error_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [BASE_W-1:0] base_t;
  typedef logic signed [X_W-1:0] x_t;
  typedef logic signed [FF_W-1:0] entry_t;

  typedef struct packed {
    logic   play;
    logic   first;
    place_t place;
  } clamp_step_t;

  function automatic place_t place_next(place_t index);
    return (index == place_t'(RING_DEPTH - 1)) ? '0 : index + place_t'(1);
  endfunction

  // UPDATE ISSUE
  // Entry k is updated once the average of entry k + A + 1 is complete, so
  // the smoothing window is full whether it is used or not.
  logic                   past_advance;
  logic                   issue;
  logic [FF_LENGTH_W-1:0] update_entry;

  assign past_advance = step_entry_i > FF_LENGTH_W'(bank_i.advance);
  assign issue = step_i && step_last_i && bank_i.learn && past_advance;
  assign update_entry = step_entry_i - FF_LENGTH_W'(bank_i.advance) - FF_LENGTH_W'(1);

  // UPDATE PIPELINE
  // One stage per frame, moved on at the end of the error phase
  logic   [           2:0] valid_q;
  logic   [FF_ENTRY_W-1:0] entry_q       [3];
  place_t                  issue_place_q;
  place_t                  place_q       [2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      issue_place_q <= '0;
      for (int unsigned stage = 0; stage < 3; stage++) begin
        entry_q[stage] <= '0;
      end
      place_q[0] <= '0;
      place_q[1] <= '0;
    end else if (stop_i || start_i) begin
      valid_q <= '0;
      if (start_i) begin
        issue_place_q <= '0;
      end
    end else if (phase_i == ERROR_PHASE) begin
      valid_q    <= {valid_q[1:0], issue};
      entry_q[1] <= entry_q[0];
      entry_q[2] <= entry_q[1];
      place_q[1]  <= place_q[0];
      if (issue) begin
        entry_q[0]    <= FF_ENTRY_W'(update_entry);
        place_q[0]    <= issue_place_q;
        issue_place_q <= place_next(issue_place_q);
      end
    end
  end

  assign read_o        = valid_q[0] && phase_i == READ_PHASE;
  assign read_entry_o  = entry_q[0];
  assign write_o       = valid_q[2] && phase_i == WRITE_PHASE;
  assign write_entry_o = entry_q[2];

  // CLAMP FLAG RING
  // The flags of a drive arrive two frames after its error. Each entry ORs
  // the flags of its play frames into its own ring place, which its first
  // frame overwrites, so the ring needs no reset.
  place_t      step_place_q;
  clamp_step_t clamp_step_q [         2];
  ff_clamp_t   ring_q       [RING_DEPTH];
  ff_clamp_t   arrived;
  ff_clamp_t   ring_read;
  ff_clamp_t   flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_place_q    <= '0;
      clamp_step_q[0] <= '0;
      clamp_step_q[1] <= '0;
    end else if (stop_i || start_i) begin
      clamp_step_q[0].play <= 1'b0;
      clamp_step_q[1].play <= 1'b0;
      if (start_i) begin
        step_place_q <= '0;
      end
    end else if (phase_i == ERROR_PHASE) begin
      clamp_step_q[0] <= '{play: step_i && step_play_i, first: step_first_i, place: step_place_q};
      clamp_step_q[1] <= clamp_step_q[0];
      if (step_i && step_last_i) begin
        step_place_q <= place_next(step_place_q);
      end
    end
  end

  assign arrived = clamp_valid_i ? clamp_i : '0;

  // The depth is not a power of two, so places are decoded one by one and
  // no index can pass the end.
  for (genvar place = 0; place < RING_DEPTH; place++) begin : g_ring
    logic hit;

    assign hit = clamp_step_q[1].play && clamp_step_q[1].place == place_t'(place);

    always_ff @(posedge clk_i) begin
      if (phase_i == ERROR_PHASE && hit) begin
        ring_q[place] <= (clamp_step_q[1].first ? '0 : ring_q[place]) | arrived;
      end
    end
  end

  always_comb begin
    ring_read = '0;
    for (int unsigned place = 0; place < RING_DEPTH; place++) begin
      if (place_q[1] == place_t'(place)) begin
        ring_read = ring_q[place];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q <= '0;
    end else if (phase_i == ERROR_PHASE && valid_q[1]) begin
      flags_q <= ring_read;
    end
  end

  // ENTRY AVERAGES
  // Sums run in the error phase, the average of a finished entry joins the
  // window in the read phase and the error of the update is formed in the
  // write phase. Entry 0 also stands in for entry -1.
  error_t error_part[PARTS];
  error_t smoothed_q[PARTS];
  error_t smoothed_d[PARTS];  // written in the write phase
  logic done_q;
  logic done_first_q;

  assign error_part[0] = error_i.i;
  assign error_part[1] = error_i.q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q       <= 1'b0;
      done_first_q <= 1'b0;
    end else if (phase_i == ERROR_PHASE) begin
      done_q       <= step_i && step_last_i;
      done_first_q <= step_entry_i == '0;
    end
  end

  for (genvar part = 0; part < PARTS; part++) begin : g_average
    sum_t sum_q;
    sum_t added;
    error_t average;
    error_t newest_q;
    error_t middle_q;
    error_t oldest_q;
    logic signed [SMOOTH_W-1:0] window_sum;

    assign added = error_valid_i ? sum_t'(error_part[part]) : sum_t'(0);
    assign average = error_t'(sum_q >>> bank_i.entry_log2);
    assign window_sum = SMOOTH_W'(oldest_q) + (SMOOTH_W'(middle_q) <<< 1) + SMOOTH_W'(newest_q);
    assign smoothed_d[part] = bank_i.smooth ? error_t'(window_sum >>> 2) : middle_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sum_q <= '0;
        newest_q <= '0;
        middle_q <= '0;
        oldest_q <= '0;
        smoothed_q[part] <= '0;
      end else begin
        if (phase_i == ERROR_PHASE && step_i) begin
          sum_q <= (step_first_i ? sum_t'(0) : sum_q) + added;
        end

        if (phase_i == READ_PHASE && done_q) begin
          newest_q <= average;
          middle_q <= done_first_q ? average : newest_q;
          oldest_q <= middle_q;
        end

        if (phase_i == WRITE_PHASE) begin
          smoothed_q[part] <= smoothed_d[part];
        end
      end
    end
  end

  // ERROR LIMIT
  logic signed [ERROR_W:0] err_bound;
  logic                    err_check;
  logic        [PARTS-1:0] err_above;

  assign err_bound = $signed({2'b00, bank_i.err_limit});

  for (genvar part = 0; part < PARTS; part++) begin : g_err_limit
    logic signed [ERROR_W:0] smoothed;

    assign smoothed = (ERROR_W + 1)'(smoothed_q[part]);
    assign err_above[part] = smoothed > err_bound || smoothed < -err_bound;
  end
  assign err_check   = valid_q[0] && phase_i == LAST_PHASE && bank_i.err_limit != '0;
  assign err_limit_o = err_check && err_above != '0;

  // GAIN MULTIPLIES
  // The error is multiplied in the last phase for I and in the error phase
  // for Q, against FF_GAIN_RE in one multiplier and FF_GAIN_IM in the other.
  // The products come three clocks later, in phases 2 and 3.
  error_t                      value_re_q;
  error_t                      value_im_q;
  logic signed [PRODUCT_W-1:0] product_re;
  logic signed [PRODUCT_W-1:0] product_im;
  logic signed [   TERM_W-1:0] term_q     [PARTS];

  // The operands are registered a clock ahead, so the multiplies start from
  // flops. The select by frame phase came through long buffer trees and left
  // the large build's multiplies short. Ahead of the last phase the operands
  // take the smoothed error as it is written.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_re_q <= '0;
      value_im_q <= '0;
    end else begin
      unique case (phase_i)
        WRITE_PHASE: begin
          value_re_q <= smoothed_d[0];
          value_im_q <= smoothed_d[1];
        end
        LAST_PHASE: begin
          value_re_q <= smoothed_q[1];
          value_im_q <= smoothed_q[0];
        end
        default: begin
          value_re_q <= smoothed_q[0];
          value_im_q <= smoothed_q[1];
        end
      endcase
    end
  end

  ub_pll_mult #(
      .A_W(ERROR_W),
      .B_W(GAIN_W)
  ) u_mult_re (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_i      (value_re_q),
      .b_i      (bank_i.gain_re),
      .product_o(product_re)
  );

  ub_pll_mult #(
      .A_W(ERROR_W),
      .B_W(GAIN_W)
  ) u_mult_im (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_i      (value_im_q),
      .b_i      (bank_i.gain_im),
      .product_o(product_im)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_q[0] <= '0;
      term_q[1] <= '0;
    end else if (phase_i == WRITE_PHASE) begin
      term_q[0] <= TERM_W'(product_re) - TERM_W'(product_im);
    end else if (phase_i == LAST_PHASE) begin
      term_q[1] <= TERM_W'(product_re) + TERM_W'(product_im);
    end
  end

  // LEAK, INCREMENT AND CLAMPS
  // The entry read in phase 1 is registered in phase 2. Its rounding bias is
  // added in phase 3 and shifted in phase 0, the leak is taken off in phase 1
  // and the increment joins in phase 3 for I and phase 0 for Q. Both clamps
  // use comparisons made side by side in the following phase 1.
  logic   [LEAK_HALF_W-1:0] leak_half;
  x_t                       limit_bound;
  entry_t                   table_part  [PARTS];
  entry_t                   result_q    [PARTS];

  assign leak_half = (bank_i.leak == '0) ? '0 : LEAK_HALF_W'(1) << (bank_i.leak - FF_LEAK_W'(1));
  assign limit_bound = $signed(X_W'({bank_i.limit, FF_FRAC_W'(0)}));
  assign table_part[0] = table_i.i;
  assign table_part[1] = table_i.q;

  for (genvar part = 0; part < PARTS; part++) begin : g_update
    localparam logic [1:0] SUM_PHASE = (part == 0) ? LAST_PHASE : ERROR_PHASE;

    entry_t table_q;
    entry_t table_held_q;
    base_t  biased_q;
    base_t  leak_q;
    base_t  base_q;
    x_t     x_q;
    logic   high;
    logic   low;
    logic   hold;
    x_t     held;
    x_t     x_limited;
    x_t     held_limited;

    assign high = (part == 0) ? flags_q.i_high : flags_q.q_high;
    assign low  = (part == 0) ? flags_q.i_low : flags_q.q_low;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        table_q      <= '0;
        table_held_q <= '0;
        biased_q     <= '0;
        leak_q       <= '0;
        base_q       <= '0;
        x_q          <= '0;
      end else begin
        if (phase_i == WRITE_PHASE && valid_q[0]) begin
          table_q <= table_part[part];
        end

        if (phase_i == LAST_PHASE) begin
          biased_q <= base_t'(table_q) + base_t'(leak_half) - base_t'(table_q[FF_W-1]);
        end

        if (phase_i == ERROR_PHASE) begin
          if (bank_i.leak == '0) begin
            leak_q <= '0;
          end else begin
            leak_q <= biased_q >>> bank_i.leak;
          end
        end

        if (phase_i == READ_PHASE) begin
          base_q       <= base_t'(table_q) - leak_q;
          table_held_q <= table_q;
        end

        if (phase_i == SUM_PHASE) begin
          x_q <= x_t'(base_q) + (x_t'(term_q[part]) <<< 2);
        end
      end
    end

    assign hold = (high && x_q > x_t'(table_held_q)) || (low && x_q < x_t'(table_held_q));
    assign held = x_t'(table_held_q);

    always_comb begin
      if (x_q > limit_bound) begin
        x_limited = limit_bound;
      end else if (x_q < -limit_bound) begin
        x_limited = -limit_bound;
      end else begin
        x_limited = x_q;
      end
    end

    always_comb begin
      if (held > limit_bound) begin
        held_limited = limit_bound;
      end else if (held < -limit_bound) begin
        held_limited = -limit_bound;
      end else begin
        held_limited = held;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        result_q[part] <= '0;
      end else if (phase_i == READ_PHASE) begin
        result_q[part] <= entry_t'(hold ? held_limited : x_limited);
      end
    end

    `UB_ASSERT(
        a_result_in_limit,
        write_o |-> x_t'(result_q[part]) <= limit_bound && x_t'(result_q[part]) >= -limit_bound)

`ifndef UB_NO_ASSERT
    entry_t leak_mask;
    logic   exact_half;

    assign leak_mask  = (entry_t'(leak_half) <<< 1) - entry_t'(1);
    assign exact_half = (table_q & leak_mask) == entry_t'(leak_half);

    `UB_COVER(c_leak_exact_half,
              phase_i == LAST_PHASE && valid_q[0] && bank_i.leak != '0 && exact_half)
`endif
    `UB_COVER(c_hold_high, phase_i == READ_PHASE && valid_q[2] && hold && high && x_q > held)
    `UB_COVER(c_hold_low, phase_i == READ_PHASE && valid_q[2] && hold && low && x_q < held)
    `UB_COVER(c_limit_high, phase_i == READ_PHASE && valid_q[2] && !hold && x_q > limit_bound)
    `UB_COVER(c_limit_low, phase_i == READ_PHASE && valid_q[2] && !hold && x_q < -limit_bound)
  end

  assign write_data_o.i = result_q[0];
  assign write_data_o.q = result_q[1];

  // ASSERTIONS
  `UB_ASSERT(a_step_phase, step_i |-> phase_i == ERROR_PHASE)
  `UB_ASSERT(a_error_phase, error_valid_i |-> phase_i == ERROR_PHASE)
  `UB_ASSERT(a_clamp_phase, clamp_valid_i |-> phase_i == ERROR_PHASE)
  `UB_ASSERT(a_phase_steps, $past(rst_ni) |-> phase_i == $past(phase_i) + 2'd1)
  `UB_ASSERT(a_operands, value_re_q == (phase_i == ERROR_PHASE ? smoothed_q[1] : smoothed_q[0])
                        && value_im_q == (phase_i == ERROR_PHASE ? smoothed_q[0] : smoothed_q[1]))
  `UB_ASSERT(a_one_update_per_frame, phase_i != ERROR_PHASE |=> $stable(valid_q) || $past
                                     (stop_i || start_i))
  `UB_ASSERT(a_update_in_range, issue |-> update_entry < FF_LENGTH_W'(bank_i.length))
  `UB_ASSERT(a_write_known, write_o |-> !$isunknown(write_data_o) && !$isunknown(write_entry_o))
  `UB_ASSERT(a_stop_drops_updates, $past(stop_i) |-> valid_q == '0)
  `UB_ASSERT_KNOWN(a_err_limit_known, err_limit_o)
  `UB_COVER(c_err_limit, err_limit_o)
  `UB_COVER(c_smooth_update, write_o && bank_i.smooth)

endmodule
