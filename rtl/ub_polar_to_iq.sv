// Amplitude and phase to I/Q with the detector gain divided out
module ub_polar_to_iq
  import ub_pkg::*;
(
  input  logic   clk_i,
  input  logic   rst_ni,
  input  polar_t polar_i,
  input  logic   valid_i,  // never in two clocks in a row
  input  logic   flush_i,  // drops every conversion in flight
  output iq_t    iq_o,
  output logic   valid_o,
  output iq_t    iq_next_o  // the word iq_o takes at the next edge
);

`include "ub_assert.svh"

  localparam int unsigned LATENCY = 8;

  // 2^37 / (G (2^17 - 1)), so the trigonometric amplitude and the gain fold into one constant
  localparam int unsigned INVERSE_GAIN = 1273511;
  localparam int unsigned INVERSE_GAIN_W = 21;
  localparam int unsigned SCALE_DROP_W = 16;
  localparam int unsigned SCALED_W = AMP_W + INVERSE_GAIN_W - SCALE_DROP_W + 1;  // signed
  localparam int unsigned PRODUCT_DROP_W = 21;
  localparam int unsigned AMP_SLICE_W = AMP_W / 3;
  localparam int unsigned AMP_TOP_W = AMP_W - 2 * AMP_SLICE_W;
  localparam int unsigned TRIG_SLICE_W = TRIG_W / 3;
  localparam int unsigned SCALED_LOW_W = SCALED_W / 2;
  localparam int unsigned AMP_PARTIAL_W = AMP_TOP_W + INVERSE_GAIN_W;
  localparam int unsigned LOW_PARTIAL_W = SCALED_LOW_W + TRIG_SLICE_W;  // unsigned
  localparam int unsigned TRIG_PARTIAL_W = SCALED_W - SCALED_LOW_W + TRIG_SLICE_W;
  localparam int unsigned PAIR_W = TRIG_PARTIAL_W + LOW_PARTIAL_W;
  localparam int unsigned PRODUCT_W = SCALED_W + TRIG_W;
  localparam int unsigned IQ_MAX = 2 ** (IQ_W - 1) - 1;

  // VALID PIPELINE
  // A flush clears only the valid bits. The data registers run on, and the
  // sine turn below takes no part in the output once its valid is gone.
  logic [LATENCY-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[LATENCY-1];

  // SINE AND COSINE
  sincos_t sincos;

  ub_sincos u_sincos (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .phase_i ({polar_i.phase, {(TRIG_PHASE_W - PHASE_W) {1'b0}}}),
    .sincos_o(sincos)
  );

  // AMPLITUDE SCALING
  // Runs beside the lookup and is ready in the clock the lookup is. The
  // amplitude is registered first, because the select in front of this unit
  // leaves the first clock short, and then scaled in three slices.
  logic [AMP_W-1:0] amp_q;
  logic [AMP_PARTIAL_W-1:0] amp_low_q;
  logic [AMP_PARTIAL_W-1:0] amp_mid_q;
  logic [AMP_PARTIAL_W-1:0] amp_high_q;
  logic signed [SCALED_W-1:0] scaled_q;
  logic [AMP_W+INVERSE_GAIN_W-1:0] scaled_sum;

  assign scaled_sum = ((AMP_W + INVERSE_GAIN_W)'(amp_high_q) << (2 * AMP_SLICE_W))
                    + ((AMP_W + INVERSE_GAIN_W)'(amp_mid_q) << AMP_SLICE_W)
                    + (AMP_W + INVERSE_GAIN_W)'(amp_low_q)
                    + (AMP_W + INVERSE_GAIN_W)'(2 ** (SCALE_DROP_W - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amp_q      <= '0;
      amp_low_q  <= '0;
      amp_mid_q  <= '0;
      amp_high_q <= '0;
      scaled_q   <= '0;
    end else begin
      amp_q      <= polar_i.amp;
      amp_low_q  <= amp_q[AMP_SLICE_W-1:0] * INVERSE_GAIN_W'(INVERSE_GAIN);
      amp_mid_q  <= amp_q[2*AMP_SLICE_W-1:AMP_SLICE_W] * INVERSE_GAIN_W'(INVERSE_GAIN);
      amp_high_q <= amp_q[AMP_W-1:2*AMP_SLICE_W] * INVERSE_GAIN_W'(INVERSE_GAIN);
      scaled_q   <= $signed({1'b0, scaled_sum[SCALE_DROP_W+:SCALED_W-1]});
    end
  end

  // OPERANDS
  // One multiply serves both components, the cosine in the clock after the
  // lookup and the sine in the clock after that. The trigonometric operand is
  // chosen into a register of its own and the scaled amplitude holds in one
  // register through both clocks, so the multiply starts from flops only. The
  // select has a flop of its own to keep it off the valid bit's fan-out.
  logic signed [TRIG_W-1:0] sine_q;
  logic signed [TRIG_W-1:0] trig_q;
  logic signed [SCALED_W-1:0] scaled_operand_q;
  logic sine_turn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sine_q           <= '0;
      trig_q           <= '0;
      scaled_operand_q <= '0;
      sine_turn_q      <= 1'b0;
    end else begin
      sine_q      <= sincos.sin;
      sine_turn_q <= valid_q[SINCOS_LATENCY-1];
      trig_q      <= sine_turn_q ? sine_q : sincos.cos;
      if (!valid_q[SINCOS_LATENCY]) begin
        scaled_operand_q <= scaled_q;
      end
    end
  end

  // COMPONENT PRODUCTS
  // The trigonometric operand is cut into three 6-bit slices and the scaled
  // amplitude into two halves. Every partial product fits 18 bits, and the
  // two unsigned low-half products fill exactly the bits below a high-half
  // product, so each pair joins into one word and the sum still takes four.
  logic signed [              SCALED_LOW_W:0] scaled_low;
  logic signed [   SCALED_W-SCALED_LOW_W-1:0] scaled_high;
  logic signed [              TRIG_SLICE_W:0] trig_low;
  logic signed [              TRIG_SLICE_W:0] trig_mid;
  logic signed [            TRIG_SLICE_W-1:0] trig_high;
  logic        [           LOW_PARTIAL_W-1:0] low_low_q;
  logic        [           LOW_PARTIAL_W-1:0] low_mid_q;
  logic signed [          TRIG_PARTIAL_W-1:0] low_high_q;
  logic signed [          TRIG_PARTIAL_W-1:0] high_low_q;
  logic signed [          TRIG_PARTIAL_W-1:0] high_mid_q;
  logic signed [          TRIG_PARTIAL_W-1:0] high_high_q;
  logic signed [                  PAIR_W-1:0] outer_pair;
  logic signed [                  PAIR_W-1:0] inner_pair;
  logic signed [               PRODUCT_W-1:0] product_q;
  logic signed [               PRODUCT_W-1:0] product_total;
  logic signed [PRODUCT_W-PRODUCT_DROP_W-1:0] rounded;
  logic signed [                    IQ_W-1:0] component;
  logic signed [                    IQ_W-1:0] cosine_part_q;

  assign scaled_low  = $signed({1'b0, scaled_operand_q[SCALED_LOW_W-1:0]});
  assign scaled_high = scaled_operand_q[SCALED_W-1:SCALED_LOW_W];
  assign trig_low    = $signed({1'b0, trig_q[TRIG_SLICE_W-1:0]});
  assign trig_mid    = $signed({1'b0, trig_q[2*TRIG_SLICE_W-1:TRIG_SLICE_W]});
  assign trig_high   = trig_q[TRIG_W-1:2*TRIG_SLICE_W];

  assign outer_pair = {high_mid_q, low_low_q};
  assign inner_pair = {high_high_q, low_mid_q};

  assign product_total = PRODUCT_W'(outer_pair)
                       + (PRODUCT_W'(inner_pair) <<< TRIG_SLICE_W)
                       + (PRODUCT_W'(low_high_q) <<< (2 * TRIG_SLICE_W))
                       + (PRODUCT_W'(high_low_q) <<< SCALED_LOW_W)
                       + PRODUCT_W'(2 ** (PRODUCT_DROP_W - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_low_q   <= '0;
      low_mid_q   <= '0;
      low_high_q  <= '0;
      high_low_q  <= '0;
      high_mid_q  <= '0;
      high_high_q <= '0;
      product_q   <= '0;
    end else begin
      low_low_q   <= scaled_operand_q[SCALED_LOW_W-1:0] * trig_q[TRIG_SLICE_W-1:0];
      low_mid_q   <= scaled_operand_q[SCALED_LOW_W-1:0] * trig_q[2*TRIG_SLICE_W-1:TRIG_SLICE_W];
      low_high_q  <= scaled_low * trig_high;
      high_low_q  <= scaled_high * trig_low;
      high_mid_q  <= scaled_high * trig_mid;
      high_high_q <= scaled_high * trig_high;
      product_q   <= product_total;
    end
  end

  // Saturate to the 18-bit range
  assign rounded = product_q[PRODUCT_W-1:PRODUCT_DROP_W];

  always_comb begin
    if (rounded > $signed((PRODUCT_W - PRODUCT_DROP_W)'(IQ_MAX))) begin
      component = IQ_W'(IQ_MAX);
    end else if (rounded < -$signed((PRODUCT_W - PRODUCT_DROP_W)'(IQ_MAX + 1))) begin
      component = -IQ_W'(IQ_MAX) - IQ_W'(1);
    end else begin
      component = IQ_W'(rounded);
    end
  end

  // The I part waits one clock for the Q part
  assign iq_next_o.i = cosine_part_q;
  assign iq_next_o.q = component;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cosine_part_q <= '0;
      iq_o          <= '0;
    end else begin
      cosine_part_q <= component;
      iq_o          <= iq_next_o;
    end
  end

  // ASSERTIONS
  `UB_RESET_AGE(reset_age)

`ifndef UB_NO_ASSERT
  logic [LATENCY-1:0] flush_history_q;  // flushes of the last LATENCY clocks

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_history_q <= '0;
    end else begin
      flush_history_q <= {flush_history_q[LATENCY-2:0], flush_i};
    end
  end
`endif

  `UB_STATIC_ASSERT(s_trig_latency, SINCOS_LATENCY == 3)
  `UB_STATIC_ASSERT(s_trig_slices, TRIG_W == 3 * TRIG_SLICE_W)
  `UB_ASSERT_KNOWN(a_valid_known, valid_i)
  `UB_ASSERT(a_valid_spaced, valid_i |-> !$past(valid_i))
  `UB_ASSERT(a_input_known, valid_i |-> !$isunknown(polar_i))
  `UB_ASSERT(a_output_known, valid_o |-> !$isunknown(iq_o))
  `UB_ASSERT(a_valid_latency, (reset_age >= 5'(LATENCY))
                              |-> valid_o == ($past(valid_i, LATENCY) && flush_history_q == '0))
  `UB_ASSERT(a_zero_amplitude, (reset_age >= 5'(LATENCY)) && valid_o && $past(polar_i.amp, LATENCY)
                               == '0 |-> iq_o == '0)
  `UB_ASSERT(a_sine_turn, reset_age >= 5'd1 && valid_q[SINCOS_LATENCY] |-> sine_turn_q)
  `UB_ASSERT(a_next_word, reset_age >= 5'd1 |-> iq_o == $past(iq_next_o))
  `UB_ASSERT(a_cosine_operand, reset_age >= 5'd1 && valid_q[SINCOS_LATENCY]
                               |-> trig_q == $past(sincos.cos))
  `UB_ASSERT(a_sine_operand, reset_age >= 5'd2 && valid_q[SINCOS_LATENCY+1]
                             |-> trig_q == $past(sincos.sin, 2))
  `UB_ASSERT(a_exact_product, reset_age >= 5'd2 |-> product_q == $past(PRODUCT_W'(scaled_operand_q)
             * PRODUCT_W'(trig_q) + PRODUCT_W'(2 ** (PRODUCT_DROP_W - 1)), 2))
  `UB_ASSERT(a_amplitude_operand, reset_age >= 5'd1 && valid_q[SINCOS_LATENCY+1]
                                  |-> scaled_operand_q == $past(scaled_operand_q))
  `UB_COVER(c_flush_drops, flush_i && valid_q != '0)

endmodule
