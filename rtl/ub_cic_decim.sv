// Third-order CIC decimator by 8 for two samples per clock
module ub_cic_decim
  import ub_pkg::*;
  import ub_rx_pkg::*;
(
  input  logic      clk_i,
  input  logic      rst_ni,
  input  mix_sums_t data_i,
  input  logic      last_i,  // data_i holds the last pair of a frame
  output dec_t      data_o,  // held for the frame
  output logic      valid_o  // high in the first clock of a new data_o
);

`include "ub_assert.svh"

  typedef logic signed [CIC_W-1:0] acc_t;

  localparam acc_t ROUND = acc_t'(1) <<< (CIC_GROWTH_W - 1);

  // INTEGRATORS
  // Each clock brings two samples. A stage hands the next one the sum of its two outputs and
  // twice the older plus the newer, which is all that stage needs, so every add here has two
  // operands. The first stage keeps three times its state for the same reason. The sums wrap,
  // which the combs undo.
  acc_t first_q;  // at the newer sample
  acc_t first_x3_q;
  acc_t first_sum_q;
  acc_t first_older_x2_q;
  acc_t second_q;
  acc_t second_sum_q;
  acc_t third_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q          <= '0;
      first_x3_q       <= '0;
      first_sum_q      <= '0;
      first_older_x2_q <= '0;
      second_q         <= '0;
      second_sum_q     <= '0;
      third_q          <= '0;
    end else begin
      first_q          <= first_q + acc_t'(data_i.sum);
      first_x3_q       <= first_x3_q + acc_t'(data_i.sum_x3);
      first_sum_q      <= (first_q <<< 1) + acc_t'(data_i.older_x2);
      first_older_x2_q <= first_x3_q + acc_t'(data_i.older_x3);
      second_q         <= second_q + first_sum_q;
      second_sum_q     <= (second_q <<< 1) + first_older_x2_q;
      third_q          <= third_q + second_sum_q;
    end
  end

  // FRAME MARKER
  // The third integrator holds the frame's last sample CIC_DEPTH - 1 clocks after last_i.
  logic [CIC_DEPTH-2:0] last_q;
  logic                 comb_enable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
    end else begin
      last_q <= {last_q[CIC_DEPTH-3:0], last_i};
    end
  end

  assign comb_enable = last_q[CIC_DEPTH-2];

  // COMBS
  // The three combs reduce to x(m) - 3 x(m-1) + 3 x(m-2) - x(m-3). Everything but x(m) is
  // summed in the three clocks after a frame end, one add per clock, so only one add follows
  // the integrators.
  acc_t history_q[CIC_ORDER];  // third integrator at the last frame ends, newest first
  acc_t step_q;
  acc_t oldest_q;  // rounding constant minus the oldest frame end
  acc_t step_x3_q;
  acc_t older_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '{default: '0};
      step_q    <= '0;
      oldest_q  <= ROUND;
      step_x3_q <= '0;
      older_q   <= ROUND;
    end else begin
      if (comb_enable) begin
        history_q[0] <= third_q;
        history_q[1] <= history_q[0];
        history_q[2] <= history_q[1];
      end
      step_q    <= history_q[1] - history_q[0];
      oldest_q  <= ROUND - history_q[2];
      step_x3_q <= (step_q <<< 1) + step_q;
      older_q   <= step_x3_q + oldest_q;
    end
  end

  // NORMALIZED OUTPUT
  dec_t data_q;
  logic valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_q  <= '0;
      valid_q <= 1'b0;
    end else begin
      if (comb_enable) begin
        data_q <= dec_t'((third_q + older_q) >>> CIC_GROWTH_W);
      end
      valid_q <= comb_enable;
    end
  end

  assign data_o  = data_q;
  assign valid_o = valid_q;

  // ASSERTIONS
  `UB_RESET_AGE(reset_age)
  `UB_STATIC_ASSERT(s_order, CIC_ORDER == 3)
  `UB_STATIC_ASSERT(s_depth, CIC_DEPTH == 4)

  `UB_ASSERT(a_first_tripled, first_x3_q == (first_q <<< 1) + first_q)
  `UB_ASSERT(a_frame_gap, last_i |-> !$past(last_i) && !$past(last_i, 2) && !$past(last_i, 3))
  `UB_ASSERT(a_frame_period, (reset_age >= 5'(FRAME_CLOCKS)) && $past(last_i, FRAME_CLOCKS) |-> last_i)
  `UB_ASSERT(a_valid_delay, (reset_age >= 5'(CIC_DEPTH)) |-> valid_o == $past(last_i, CIC_DEPTH))
  `UB_ASSERT(a_output_held, !valid_o && $past(rst_ni) |-> $stable(data_o))

endmodule
