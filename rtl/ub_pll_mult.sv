// Signed multiplier in three register stages, four partial products on the second operand
module ub_pll_mult #(
  parameter int unsigned A_W = 18,
  parameter int unsigned B_W = 16
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic signed [    A_W-1:0] a_i,       // driven from a register
  input  logic signed [    B_W-1:0] b_i,       // driven from a register
  output logic signed [A_W+B_W-1:0] product_o  // three edges after the operands
);

`include "ub_assert.svh"

  localparam int unsigned CHUNK_W = (B_W + 3) / 4;
  localparam int unsigned TOP_W = B_W - 3 * CHUNK_W;  // signed top chunk
  localparam int unsigned PART_W = A_W + CHUNK_W + 1;
  localparam int unsigned PAIR_W = PART_W + CHUNK_W + 1;
  localparam int unsigned PRODUCT_W = A_W + B_W;

  `UB_STATIC_ASSERT(s_top_chunk, TOP_W > 0 && TOP_W <= CHUNK_W)

  logic signed [   PART_W-1:0] part_d   [4];
  logic signed [   PART_W-1:0] part_q   [4];
  logic signed [   PAIR_W-1:0] low_pair_q;
  logic signed [   PAIR_W-1:0] high_pair_q;
  logic signed [PRODUCT_W-1:0] product_q;

  // PARTIAL PRODUCTS
  for (genvar k = 0; k < 3; k++) begin : g_unsigned_chunk
    assign part_d[k] = PART_W'(a_i) * PART_W'($signed({1'b0, b_i[k*CHUNK_W+:CHUNK_W]}));
  end
  assign part_d[3] = PART_W'(a_i) * PART_W'($signed(b_i[B_W-1:3*CHUNK_W]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < 4; k++) begin
        part_q[k] <= '0;
      end
      low_pair_q  <= '0;
      high_pair_q <= '0;
      product_q   <= '0;
    end else begin
      for (int unsigned k = 0; k < 4; k++) begin
        part_q[k] <= part_d[k];
      end

      // PAIRS
      low_pair_q  <= PAIR_W'(part_q[0]) + (PAIR_W'(part_q[1]) <<< CHUNK_W);
      high_pair_q <= PAIR_W'(part_q[2]) + (PAIR_W'(part_q[3]) <<< CHUNK_W);

      // SUM
      product_q   <= PRODUCT_W'(low_pair_q) + (PRODUCT_W'(high_pair_q) <<< (2 * CHUNK_W));
    end
  end

  assign product_o = product_q;

  // ASSERTIONS
  // The operands of a product were taken three edges earlier, so the check waits for three
  // edges out of reset.
  `UB_ASSERT(a_product, $past(rst_ni, 3) && $past(rst_ni, 2) && $past(rst_ni, 1)
                        |-> product_q == PRODUCT_W'($past(a_i, 3)) * PRODUCT_W'($past(b_i, 3)))

endmodule
