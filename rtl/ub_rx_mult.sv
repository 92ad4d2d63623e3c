// Signed multiplier that registers slice products and then their sum
module ub_rx_mult #(
  parameter int unsigned A_W     = 16,
  parameter int unsigned B_W     = 18,
  parameter int unsigned SLICE_W = 6,
  parameter int unsigned DROP_W  = 0,                  // product bits below the output LSB
  parameter int unsigned SUM_W   = A_W + B_W - DROP_W
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic signed [  A_W-1:0] a_i,
  input  logic signed [  B_W-1:0] b_i,
  input  logic signed [SUM_W-1:0] addend_i,  // joins the sum one clock after a_i and b_i
  output logic signed [SUM_W-1:0] product_o
);

`include "ub_assert.svh"

  localparam int unsigned SLICES = (B_W + SLICE_W - 1) / SLICE_W;
  localparam int unsigned TOP_W = B_W - (SLICES - 1) * SLICE_W;
  localparam int unsigned PARTIAL_W = A_W + SLICE_W + 1;
  localparam int unsigned FULL_W = A_W + B_W;

  // SLICE PRODUCTS
  logic signed [PARTIAL_W-1:0] partial_q[SLICES];

  for (genvar k = 0; k < SLICES; k++) begin : g_slice
    logic signed [SLICE_W:0] slice;

    if (k == SLICES - 1) begin : g_top
      assign slice = (SLICE_W + 1)'($signed(b_i[B_W-1-:TOP_W]));
    end else begin : g_low
      assign slice = $signed({1'b0, b_i[k*SLICE_W+:SLICE_W]});
    end

    always_ff @(posedge clk_i) begin
      partial_q[k] <= PARTIAL_W'(a_i * slice);
    end
  end

  // SUM
  // Each slice product loses its bits below DROP_W before the sum, so the result can lie up to
  // SLICES - 1 below the floor of the exact product over 2^DROP_W.
  logic signed [SUM_W-1:0] sum;

  always_comb begin
    sum = addend_i;
    for (int k = 0; k < SLICES; k++) begin
      sum = sum + SUM_W'((FULL_W'(partial_q[k]) <<< (k * SLICE_W)) >>> DROP_W);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_o <= '0;
    end else begin
      product_o <= sum;
    end
  end

  // ASSERTIONS
  `UB_STATIC_ASSERT(s_top_slice, TOP_W >= 1 && TOP_W <= SLICE_W)
  `UB_STATIC_ASSERT(s_sum_width, SUM_W + DROP_W >= FULL_W)

`ifndef UB_NO_ASSERT
  // A behavioural copy of the pipeline. The sum may fall short of it by one LSB per slice
  // whose bits are dropped.
  typedef logic signed [FULL_W-1:0] full_t;

  localparam int SHORTFALL_LIMIT = DROP_W == 0 ? 0 : SLICES - 1;

  full_t exact_q;
  full_t expected_q;
  full_t shortfall;

  always_ff @(posedge clk_i) begin
    exact_q    <= (full_t'(a_i) * b_i) >>> DROP_W;
    expected_q <= exact_q + full_t'(addend_i);
  end

  assign shortfall = expected_q - full_t'(product_o);

  `UB_ASSERT(a_product, $past(rst_ni) |-> shortfall inside {[0 : full_t'(SHORTFALL_LIMIT)]})
`endif

endmodule
