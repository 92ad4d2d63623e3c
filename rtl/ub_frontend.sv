// Converter input register, offset and gain trim, saturation and overrange flags
module ub_frontend
  import ub_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,
  input  sample_pair_t adc_i,
  input  fe_trim_t     trim_i,
  output sample_pair_t data_o,
  output flag_pair_t   overrange_o,
  output logic         overrange_event_o
);

`include "ub_assert.svh"

  localparam int unsigned LANES = 2;
  localparam int unsigned DIFF_W = SAMPLE_W + 1;
  localparam int unsigned TRIM_GAIN_W = $bits(trim_i.gain);
  localparam int unsigned OPERAND_W = TRIM_GAIN_W + 1;  // unsigned gain as a signed operand
  localparam int unsigned PRODUCT_W = DIFF_W + OPERAND_W;
  localparam int unsigned GAIN_SHIFT = 15;  // 0x8000 is unity
  localparam int unsigned MULT_DEPTH = 2;
  localparam int unsigned SCALED_W = PRODUCT_W - GAIN_SHIFT;
  localparam logic signed [PRODUCT_W-1:0] ROUND = PRODUCT_W'(1) <<< (GAIN_SHIFT - 1);
  localparam sample_t SAMPLE_MAX = sample_t'(2 ** (SAMPLE_W - 1) - 1);
  localparam sample_t SAMPLE_MIN = sample_t'(-(2 ** (SAMPLE_W - 1)));

  // ADC INPUT REGISTER
  sample_pair_t adc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adc_q <= '0;
    end else begin
      adc_q <= adc_i;
    end
  end

  sample_t             adc_sample[LANES];
  logic    [LANES-1:0] adc_rail;

  assign adc_sample[0] = adc_q.s0;
  assign adc_sample[1] = adc_q.s1;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_rail
    assign adc_rail[lane] = adc_sample[lane] == SAMPLE_MAX || adc_sample[lane] == SAMPLE_MIN;
  end

  // PIPELINE FILL
  // Outputs and flags stay zero until the first word taken after reset reaches the output,
  // so the unreset multiplier registers never raise a flag.
  logic [FRONTEND_DEPTH-1:0] live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      live_q <= {live_q[FRONTEND_DEPTH-2:0], 1'b1};
    end
  end

  // OFFSET
  logic signed [     DIFF_W-1:0] diff_q [       LANES];
  logic        [TRIM_GAIN_W-1:0] gain_q;

  // Rail flags travel beside the offset and the multiply
  logic        [      LANES-1:0] rail_q [MULT_DEPTH+1];

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < LANES; lane++) begin
      diff_q[lane]    <= DIFF_W'(adc_sample[lane]) - DIFF_W'(trim_i.offset);
      rail_q[0][lane] <= adc_rail[lane];
    end
    for (int stage = 1; stage <= MULT_DEPTH; stage++) begin
      rail_q[stage] <= rail_q[stage-1];
    end
    gain_q <= trim_i.gain;
  end

  // GAIN
  logic signed [PRODUCT_W-1:0] product[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_gain
    ub_rx_mult #(
      .A_W    (DIFF_W),
      .B_W    (OPERAND_W),
      .SLICE_W(6)
    ) u_mult (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_i      (diff_q[lane]),
      .b_i      ($signed({1'b0, gain_q})),
      .addend_i (ROUND),
      .product_o(product[lane])
    );
  end

  // SATURATION
  sample_t data_d[LANES];
  logic    flag_d[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_saturate
    logic signed [SCALED_W-1:0] scaled;
    logic                       high;
    logic                       low;

    assign scaled = product[lane][PRODUCT_W-1:GAIN_SHIFT];
    assign high   = scaled > SCALED_W'(SAMPLE_MAX);
    assign low    = scaled < SCALED_W'(SAMPLE_MIN);
    assign data_d[lane] = high ? SAMPLE_MAX : low ? SAMPLE_MIN : sample_t'(scaled);
    assign flag_d[lane] = high || low || rail_q[MULT_DEPTH][lane];
  end

  sample_pair_t data_q;
  flag_pair_t   overrange_q;
  logic         event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_q      <= '0;
      overrange_q <= '0;
      event_q     <= 1'b0;
    end else if (live_q[FRONTEND_DEPTH-1]) begin
      data_q.s0      <= data_d[0];
      data_q.s1      <= data_d[1];
      overrange_q.s0 <= flag_d[0];
      overrange_q.s1 <= flag_d[1];
      event_q        <= flag_d[0] || flag_d[1];
    end
  end

  assign data_o            = data_q;
  assign overrange_o       = overrange_q;
  assign overrange_event_o = event_q;

  // ASSERTIONS
  `UB_RESET_AGE(reset_age)
  `UB_STATIC_ASSERT(s_depth, FRONTEND_DEPTH == 4)

  `UB_ASSERT(a_event_is_either_flag, overrange_event_o == (overrange_o.s0 || overrange_o.s1))
  `UB_ASSERT(a_rail_flagged_s0, (reset_age >= 5'(FRONTEND_DEPTH)) && $past(adc_rail[0], FRONTEND_DEPTH)
                                |-> overrange_o.s0)
  `UB_ASSERT(a_rail_flagged_s1, (reset_age >= 5'(FRONTEND_DEPTH)) && $past(adc_rail[1], FRONTEND_DEPTH)
                                |-> overrange_o.s1)
  `UB_ASSERT(a_quiet_before_fill, !live_q[FRONTEND_DEPTH-1] |=> data_o == '0 && overrange_o == '0)
  `UB_ASSERT_KNOWN(a_known, {data_o, overrange_o, overrange_event_o})

endmodule
