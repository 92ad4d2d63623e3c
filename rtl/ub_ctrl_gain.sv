// Two gain multiplies that the loops of a channel share over the frame
module ub_ctrl_gain
  import ub_pkg::*;
(
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic signed [   GAIN_W-1:0] gain_a_i,
  input  logic signed [       IQ_W:0] value_a_i,
  input  logic signed [   GAIN_W-1:0] gain_b_i,
  input  logic signed [       IQ_W:0] value_b_i,
  output logic signed [GAIN_W+IQ_W:0] product_a_o,  // three edges after the operands
  output logic signed [GAIN_W+IQ_W:0] product_b_o
);

`include "ub_assert.svh"

  localparam int unsigned VALUE_W = IQ_W + 1;
  localparam int unsigned SLICE_W = 6;  // the top slice holds the other seven bits
  localparam int unsigned PARTIAL_W = GAIN_W + VALUE_W - 2 * SLICE_W;
  localparam int unsigned PRODUCT_W = GAIN_W + VALUE_W;
  localparam int unsigned LANES = 2;

  logic signed [   GAIN_W-1:0] gain     [LANES];
  logic signed [  VALUE_W-1:0] value    [LANES];
  logic signed [PRODUCT_W-1:0] product_q[LANES];

  assign gain[0]  = gain_a_i;
  assign gain[1]  = gain_b_i;
  assign value[0] = value_a_i;
  assign value[1] = value_b_i;

  // OPERANDS, PARTIAL PRODUCTS, SUM
  // The operands are registered first, so the selection in front of them and
  // the bank ports stay out of the multiply clock. The value is cut into three
  // slices, so each partial product is a 16 by 7 multiply.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic signed [   GAIN_W-1:0] gain_q;
    logic signed [  VALUE_W-1:0] value_q;
    logic signed [PARTIAL_W-1:0] partial_low_q;
    logic signed [PARTIAL_W-1:0] partial_mid_q;
    logic signed [PARTIAL_W-1:0] partial_high_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        gain_q          <= '0;
        value_q         <= '0;
        partial_low_q   <= '0;
        partial_mid_q   <= '0;
        partial_high_q  <= '0;
        product_q[lane] <= '0;
      end else begin
        gain_q          <= gain[lane];
        value_q         <= value[lane];
        partial_low_q   <= gain_q * $signed({1'b0, value_q[SLICE_W-1:0]});
        partial_mid_q   <= gain_q * $signed({1'b0, value_q[2*SLICE_W-1:SLICE_W]});
        partial_high_q  <= gain_q * $signed(value_q[VALUE_W-1:2*SLICE_W]);
        product_q[lane] <= (PRODUCT_W'(partial_high_q) <<< (2 * SLICE_W))
                         + (PRODUCT_W'(partial_mid_q) <<< SLICE_W) + PRODUCT_W'(partial_low_q);
      end
    end
  end

  assign product_a_o = product_q[0];
  assign product_b_o = product_q[1];

  // ASSERTIONS
  `UB_RESET_AGE(reset_age)
  `UB_ASSERT(a_product_a, reset_age >= 5'd3 |-> product_a_o == PRODUCT_W'($past(gain_a_i, 3)
                          ) * PRODUCT_W'($past(value_a_i, 3)))
  `UB_ASSERT(a_product_b, reset_age >= 5'd3 |-> product_b_o == PRODUCT_W'($past(gain_b_i, 3)
                          ) * PRODUCT_W'($past(value_b_i, 3)))

endmodule
