// Stand-in for the PLL multiplier, whose product is left free
module ub_pll_mult #(
  parameter int unsigned A_W = 18,
  parameter int unsigned B_W = 16
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic signed [    A_W-1:0] a_i,
  input  logic signed [    B_W-1:0] b_i,
  output logic signed [A_W+B_W-1:0] product_o  // driven by the proof flow with any value
);

endmodule
