// Drive onto the carrier, trip gate and DAC output register
module ub_upconv
  import ub_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,
  input  drive_t       drive_i,
  input  logic         drive_valid_i,
  input  loop_mode_e   mode_i,
  input  sincos_pair_t carrier_i,
  input  logic         trip_i,
  output sample_pair_t dac_o
);

`include "ub_assert.svh"

  localparam int unsigned SLICE_W = TRIG_W / 3;  // carrier bits per slice product
  localparam int unsigned TOP_W = TRIG_W - 2 * SLICE_W;
  localparam int unsigned PARTIAL_W = IQ_W + TOP_W + 1;
  localparam int unsigned PRODUCT_W = IQ_W + TRIG_W;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned DROP_W = 19;
  localparam int unsigned LOWER_W = DROP_W - 1;  // lower product part, below the rounding bias
  localparam int unsigned UPPER_W = PRODUCT_W - LOWER_W;
  localparam int unsigned ROUNDED_W = SUM_W - DROP_W;
  localparam int unsigned SAMPLE_MAX = 2 ** (SAMPLE_W - 1) - 1;

  // DRIVE HOLD
  // A drive of the other mode is dropped, and a trip empties the hold so the
  // pipeline refills with zeros before re-arm
  logic accept;
  iq_t  held_q;
  iq_t  drive;

  assign accept = drive_valid_i && (drive_i.mode == mode_i);
  assign drive  = accept ? drive_i.iq : held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (trip_i) begin
      held_q <= '0;
    end else begin
      held_q <= drive;
    end
  end

  // INPUT REGISTER
  iq_t          drive_q;
  sincos_pair_t carrier_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drive_q   <= '0;
      carrier_q <= '0;
    end else begin
      drive_q   <= trip_i ? '0 : drive;
      carrier_q <= carrier_i;
    end
  end

  // STALE PRODUCTS
  // A trip marks the products behind the input register as stale until the
  // zeros from it reach the DAC register, which is held at zero until then.
  // Only these flags are cleared, not the wide product registers.
  localparam int unsigned STALE_DEPTH = UPCONV_DEPTH - 1;

  logic [STALE_DEPTH-1:0] stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= '0;
    end else if (trip_i) begin
      stale_q <= '1;
    end else begin
      stale_q <= {stale_q[STALE_DEPTH-2:0], 1'b0};
    end
  end

  // PER SAMPLE
  sample_t [1:0] sample;

  for (genvar slot = 0; slot < 2; slot++) begin : g_sample
    sincos_t                     trig;
    logic signed [PARTIAL_W-1:0] cos_low_q;
    logic signed [PARTIAL_W-1:0] cos_mid_q;
    logic signed [PARTIAL_W-1:0] cos_high_q;
    logic signed [PARTIAL_W-1:0] sin_low_q;
    logic signed [PARTIAL_W-1:0] sin_mid_q;
    logic signed [PARTIAL_W-1:0] sin_high_q;
    logic        [  LOWER_W-1:0] cos_lower_q;
    logic        [  LOWER_W-1:0] sin_lower_q;
    logic signed [  UPPER_W-1:0] cos_upper_q;
    logic signed [  UPPER_W-1:0] sin_upper_q;
    logic        [          1:0] cos_carry_q;
    logic        [          1:0] sin_carry_q;
    logic        [  LOWER_W+1:0] cos_lower_sum;
    logic        [  LOWER_W+1:0] sin_lower_sum;
    logic signed [  UPPER_W-1:0] cos_upper_sum;
    logic signed [  UPPER_W-1:0] sin_upper_sum;
    logic signed [          2:0] carry_term;
    logic signed [    SUM_W-1:0] sum_q;
    logic signed [ROUNDED_W-1:0] rounded;

    assign trig = (slot == 0) ? carrier_q.s0 : carrier_q.s1;

    // Lower product parts, with up to two carries out
    assign cos_lower_sum = (LOWER_W + 2)'(cos_low_q[LOWER_W-1:0])
                         + (LOWER_W + 2)'({cos_mid_q[LOWER_W-SLICE_W-1:0], SLICE_W'(0)})
                         + (LOWER_W + 2)'({cos_high_q[LOWER_W-2*SLICE_W-1:0], (2 * SLICE_W)'(0)});
    assign sin_lower_sum = (LOWER_W + 2)'(sin_low_q[LOWER_W-1:0])
                         + (LOWER_W + 2)'({sin_mid_q[LOWER_W-SLICE_W-1:0], SLICE_W'(0)})
                         + (LOWER_W + 2)'({sin_high_q[LOWER_W-2*SLICE_W-1:0], (2 * SLICE_W)'(0)});

    // Upper product parts, without the carries of the lower parts
    assign cos_upper_sum = UPPER_W'(cos_high_q >>> (LOWER_W - 2 * SLICE_W))
                         + UPPER_W'(cos_mid_q >>> (LOWER_W - SLICE_W)) + UPPER_W'(cos_low_q >>> LOWER_W);
    assign sin_upper_sum = UPPER_W'(sin_high_q >>> (LOWER_W - 2 * SLICE_W))
                         + UPPER_W'(sin_mid_q >>> (LOWER_W - SLICE_W)) + UPPER_W'(sin_low_q >>> LOWER_W);

    // The carries of both products join the rounding bias, which sits at the
    // lowest bit of the upper part
    assign carry_term = 3'sd1 + $signed({1'b0, cos_carry_q}) - $signed({1'b0, sin_carry_q});

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cos_low_q     <= '0;
        cos_mid_q     <= '0;
        cos_high_q    <= '0;
        sin_low_q     <= '0;
        sin_mid_q     <= '0;
        sin_high_q    <= '0;
        cos_lower_q   <= '0;
        sin_lower_q   <= '0;
        cos_upper_q   <= '0;
        sin_upper_q   <= '0;
        cos_carry_q   <= '0;
        sin_carry_q   <= '0;
        sum_q         <= '0;
      end else begin
        // Slice products, the two lower slices unsigned
        cos_low_q     <= drive_q.i * $signed({1'b0, trig.cos[SLICE_W-1:0]});
        cos_mid_q     <= drive_q.i * $signed({1'b0, trig.cos[2*SLICE_W-1:SLICE_W]});
        cos_high_q    <= drive_q.i * $signed(trig.cos[TRIG_W-1:2*SLICE_W]);
        sin_low_q     <= drive_q.q * $signed({1'b0, trig.sin[SLICE_W-1:0]});
        sin_mid_q     <= drive_q.q * $signed({1'b0, trig.sin[2*SLICE_W-1:SLICE_W]});
        sin_high_q    <= drive_q.q * $signed(trig.sin[TRIG_W-1:2*SLICE_W]);

        // Products in two parts. The upper part leaves out the carries of the
        // lower part, so that the two adds run side by side.
        cos_lower_q   <= cos_lower_sum[LOWER_W-1:0];
        sin_lower_q   <= sin_lower_sum[LOWER_W-1:0];
        cos_carry_q   <= cos_lower_sum[LOWER_W+:2];
        sin_carry_q   <= sin_lower_sum[LOWER_W+:2];
        cos_upper_q   <= cos_upper_sum;
        sin_upper_q   <= sin_upper_sum;

        // Difference with the half-LSB bias
        sum_q         <= SUM_W'($signed({cos_upper_q, cos_lower_q}))
                       - SUM_W'($signed({sin_upper_q, sin_lower_q}))
                       + (SUM_W'(carry_term) <<< LOWER_W);
      end
    end

    // The parts make up the whole product of the slices
    `UB_ASSERT(a_cos_parts, {cos_upper_sum, LOWER_W'(0)} + PRODUCT_W'(cos_lower_sum)
                            == PRODUCT_W'((PRODUCT_W'(cos_high_q) <<< (2 * SLICE_W))
                            + (PRODUCT_W'(cos_mid_q) <<< SLICE_W) + PRODUCT_W'(cos_low_q)))
    `UB_ASSERT(a_sin_parts, {sin_upper_sum, LOWER_W'(0)} + PRODUCT_W'(sin_lower_sum)
                            == PRODUCT_W'((PRODUCT_W'(sin_high_q) <<< (2 * SLICE_W))
                            + (PRODUCT_W'(sin_mid_q) <<< SLICE_W) + PRODUCT_W'(sin_low_q)))

    // Saturate to the converter word
    assign rounded = sum_q[SUM_W-1:DROP_W];

    always_comb begin
      if (rounded > $signed(ROUNDED_W'(SAMPLE_MAX))) begin
        sample[slot] = SAMPLE_W'(SAMPLE_MAX);
      end else if (rounded < -$signed(ROUNDED_W'(SAMPLE_MAX + 1))) begin
        sample[slot] = -SAMPLE_W'(SAMPLE_MAX) - SAMPLE_W'(1);
      end else begin
        sample[slot] = SAMPLE_W'(rounded);
      end
    end
  end

  // DAC REGISTER
  // The trip term must stay here with no register in front of it, because the
  // trip latency uses all four clocks of its budget
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dac_o <= '0;
    end else if (trip_i || stale_q[STALE_DEPTH-1]) begin
      dac_o <= '0;
    end else begin
      dac_o.s0 <= sample[0];
      dac_o.s1 <= sample[1];
    end
  end

  // ASSERTIONS
  `UB_STATIC_ASSERT(s_depth, UPCONV_DEPTH == 4)
  `UB_STATIC_ASSERT(s_slices, TOP_W >= SLICE_W)
  `UB_STATIC_ASSERT(s_lower, LOWER_W >= 2 * SLICE_W && LOWER_W < PARTIAL_W)
  `UB_ASSERT_KNOWN(a_valid_known, drive_valid_i)
  `UB_ASSERT_KNOWN(a_trip_known, trip_i)
  `UB_ASSERT(a_drive_known, drive_valid_i |-> !$isunknown(drive_i))
  `UB_ASSERT(a_trip_zeroes_dac, $past(trip_i) |-> dac_o == '0)
  `UB_ASSERT(a_one_drive_per_frame, accept |-> !$past(accept, 1) && !$past(accept, 2) && !$past
                                    (accept, 3))
  `UB_ASSERT(a_trip_empties_hold, $past(trip_i) |-> held_q == '0)
  `UB_ASSERT(a_trip_flushes_products, $past(trip_i, 2) || $past(trip_i, 3) || $past(trip_i, 4)
                                      |-> dac_o == '0)
  `UB_COVER(c_stale_products_dropped, stale_q[STALE_DEPTH-1] && !trip_i && sample != '0)
  `UB_COVER(c_drive_dropped, drive_valid_i && !accept)

endmodule
