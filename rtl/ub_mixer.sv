// Two-sample mixer, each sample times the cosine and sine of its carrier
module ub_mixer
  import ub_pkg::*;
  import ub_rx_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,
  input  sample_pair_t data_i,
  input  sincos_pair_t carrier_i,
  input  logic         last_i,     // data_i holds the last pair of a frame
  output mix_iq_sums_t data_o,
  output logic         last_o
);

`include "ub_assert.svh"

  localparam int unsigned LANES = 2;
  localparam int unsigned PRODUCT_W = SAMPLE_W + TRIG_W;
  localparam int unsigned SHIFT = TRIG_W - 1 - MIX_FRAC_W;
  localparam logic signed [PRODUCT_W-1:0] ROUND = PRODUCT_W'(1) <<< (SHIFT - 1);

  sample_t sample [LANES];
  sincos_t carrier[LANES];

  assign sample[0]  = data_i.s0;
  assign sample[1]  = data_i.s1;
  assign carrier[0] = carrier_i.s0;
  assign carrier[1] = carrier_i.s1;

  // PRODUCTS
  logic signed [PRODUCT_W-1:0] cos_product[LANES];
  logic signed [PRODUCT_W-1:0] sin_product[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    ub_rx_mult #(
      .A_W    (SAMPLE_W),
      .B_W    (TRIG_W),
      .SLICE_W(6)
    ) u_cos (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_i      (sample[lane]),
      .b_i      (carrier[lane].cos),
      .addend_i (ROUND),
      .product_o(cos_product[lane])
    );

    ub_rx_mult #(
      .A_W    (SAMPLE_W),
      .B_W    (TRIG_W),
      .SLICE_W(6)
    ) u_sin (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_i      (sample[lane]),
      .b_i      (carrier[lane].sin),
      .addend_i (ROUND),
      .product_o(sin_product[lane])
    );
  end

  // SCALE AND PAIR SUMS
  mix_t cos_scaled[LANES];
  mix_t sin_scaled[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_scale
    assign cos_scaled[lane] = $signed(cos_product[lane][PRODUCT_W-1:SHIFT]);
    assign sin_scaled[lane] = $signed(sin_product[lane][PRODUCT_W-1:SHIFT]);
  end

  function automatic mix_sums_t pair_sums(input mix_t older, input mix_t newer);
    mix_sums_t sums;
    mix_sum_t  s0;
    mix_sum_t  s1;
    s0            = mix_sum_t'(older);
    s1            = mix_sum_t'(newer);
    sums.sum      = s0 + s1;
    sums.sum_x3   = (s0 <<< 1) + s0 + (s1 <<< 1) + s1;
    sums.older_x2 = (s0 <<< 1) + s1;
    sums.older_x3 = (s0 <<< 1) + s0 + s1;
    return sums;
  endfunction

  mix_iq_sums_t data_q;

  always_ff @(posedge clk_i) begin
    data_q.cos <= pair_sums(cos_scaled[0], cos_scaled[1]);
    data_q.sin <= pair_sums(sin_scaled[0], sin_scaled[1]);
  end

  assign data_o = data_q;

  // FRAME MARKER
  logic [MIXER_DEPTH-1:0] last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
    end else begin
      last_q <= {last_q[MIXER_DEPTH-2:0], last_i};
    end
  end

  assign last_o = last_q[MIXER_DEPTH-1];

  // ASSERTIONS
  `UB_RESET_AGE(reset_age)
  `UB_STATIC_ASSERT(s_width, PRODUCT_W - SHIFT == MIX_W)

  `UB_ASSERT(a_last_delay, (reset_age >= 5'(MIXER_DEPTH)) |-> last_o == $past(last_i, MIXER_DEPTH))
  `UB_ASSERT(a_cos_tripled, data_o.cos.sum_x3 == (data_o.cos.sum <<< 1) + data_o.cos.sum)
  `UB_ASSERT(a_sin_tripled, data_o.sin.sum_x3 == (data_o.sin.sum <<< 1) + data_o.sin.sum)

endmodule
