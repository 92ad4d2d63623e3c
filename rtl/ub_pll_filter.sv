// Proportional-integral loop filter of the reference PLL, one update per frame
module ub_pll_filter
  import ub_pkg::*;
#(
  parameter int unsigned DETECTOR_W = 18,
  parameter int unsigned KP_SHIFT = 8,
  parameter int unsigned LIMIT_W = 40,
  localparam int unsigned INTEG_W = LIMIT_W + 1
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic                         enable_i,         // live pll_enable
  input  logic                         freeze_i,         // hold with the PLL enabled
  input  logic                         valid_i,          // new detector value and frame settings
  input  logic signed [DETECTOR_W-1:0] detector_i,
  input  logic signed [    GAIN_W-1:0] kp_i,
  input  logic signed [    GAIN_W-1:0] ki_i,
  input  logic        [   LIMIT_W-1:0] limit_i,          // word LSB
  input  logic                         frame_enable_i,   // pll_enable when the frame arrived
  input  logic                         restore_i,
  input  logic signed [   INTEG_W-1:0] restore_value_i,
  output logic signed [   INTEG_W-1:0] integ_o,
  output logic signed [     ACC_W-1:0] corr_o
);

`include "ub_assert.svh"

  localparam int unsigned PRODUCT_W = DETECTOR_W + GAIN_W;
  localparam int unsigned SUM_W = PRODUCT_W + KP_SHIFT + 1;
  localparam int unsigned LOW_W = SUM_W / 2;  // the sums take two clocks, low half first
  localparam int unsigned HIGH_W = SUM_W - LOW_W;
  localparam int unsigned MULT_LATENCY = 3;
  localparam int unsigned LOW_STAGE = MULT_LATENCY - 1;
  localparam int unsigned HIGH_STAGE = MULT_LATENCY;
  localparam int unsigned UPDATE_STAGE = MULT_LATENCY + 1;

  `UB_STATIC_ASSERT(s_sum_holds_integrator, SUM_W > INTEG_W)
  `UB_STATIC_ASSERT(s_corr_fits, ACC_W >= SUM_W)

  logic        [UPDATE_STAGE:0] stage_valid_q;  // bit s: frame s + 1 clocks in
  logic                         frame_enable_q;
  logic                         update_enable_q;
  logic signed [     SUM_W-1:0] limit_pos_q;
  logic signed [     SUM_W-1:0] limit_neg_q;
  logic signed [     SUM_W-1:0] update_pos_q;
  logic signed [     SUM_W-1:0] update_neg_q;
  logic signed [ PRODUCT_W-1:0] kp_product;
  logic signed [ PRODUCT_W-1:0] ki_product;
  logic signed [     SUM_W-1:0] kp_term;
  logic signed [     SUM_W-1:0] ki_term;
  logic signed [     SUM_W-1:0] integ_term;
  logic        [       LOW_W:0] corr_low_d;
  logic        [       LOW_W:0] integ_low_d;
  logic        [       LOW_W:0] corr_low_q;  // carry and low half
  logic        [       LOW_W:0] integ_low_q;
  logic        [    HIGH_W-1:0] kp_high_q;
  logic        [    HIGH_W-1:0] ki_high_q;
  logic signed [     SUM_W-1:0] corr_sum_q;
  logic signed [     SUM_W-1:0] integ_sum_q;
  logic                         step_up_q;
  logic                         step_down_q;
  logic                         step_up_low_q;
  logic                         step_down_low_q;
  logic signed [   INTEG_W-1:0] integ_d;
  logic signed [   INTEG_W-1:0] integ_q;
  logic signed [     SUM_W-1:0] corr_d;
  logic signed [     SUM_W-1:0] corr_q;
  logic                         update;
  logic                         windup;

  // FRAME PIPELINE
  // The settings of a frame are taken on arrival and copied once more before the
  // update, because the next frame arrives before this one is done.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q   <= '0;
      frame_enable_q  <= 1'b0;
      limit_pos_q     <= '0;
      limit_neg_q     <= '0;
      update_enable_q <= 1'b0;
      update_pos_q    <= '0;
      update_neg_q    <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[UPDATE_STAGE-1:0], valid_i};
      if (valid_i) begin
        frame_enable_q <= frame_enable_i;
        limit_pos_q    <= $signed({{(SUM_W - LIMIT_W) {1'b0}}, limit_i});
        limit_neg_q    <= -$signed({{(SUM_W - LIMIT_W) {1'b0}}, limit_i});
      end
      if (stage_valid_q[HIGH_STAGE]) begin
        update_enable_q <= frame_enable_q;
        update_pos_q    <= limit_pos_q;
        update_neg_q    <= limit_neg_q;
      end
    end
  end

  // GAIN MULTIPLIERS
  ub_pll_mult #(
    .A_W(DETECTOR_W),
    .B_W(GAIN_W)
  ) u_kp_mult (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .a_i      (detector_i),
    .b_i      (kp_i),
    .product_o(kp_product)
  );

  ub_pll_mult #(
    .A_W(DETECTOR_W),
    .B_W(GAIN_W)
  ) u_ki_mult (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .a_i      (detector_i),
    .b_i      (ki_i),
    .product_o(ki_product)
  );

  // PROPORTIONAL AND INTEGRAL SUMS
  assign kp_term     = SUM_W'(kp_product) <<< KP_SHIFT;
  assign ki_term     = SUM_W'(ki_product);
  assign integ_term  = SUM_W'(integ_q);
  assign corr_low_d  = {1'b0, kp_term[LOW_W-1:0]} + {1'b0, integ_term[LOW_W-1:0]};
  assign integ_low_d = {1'b0, ki_term[LOW_W-1:0]} + {1'b0, integ_term[LOW_W-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_low_q      <= '0;
      integ_low_q     <= '0;
      kp_high_q       <= '0;
      ki_high_q       <= '0;
      step_up_low_q   <= 1'b0;
      step_down_low_q <= 1'b0;
      corr_sum_q      <= '0;
      integ_sum_q     <= '0;
      step_up_q       <= 1'b0;
      step_down_q     <= 1'b0;
    end else begin
      if (stage_valid_q[LOW_STAGE]) begin
        corr_low_q      <= corr_low_d;
        integ_low_q     <= integ_low_d;
        kp_high_q       <= kp_term[SUM_W-1:LOW_W];
        ki_high_q       <= ki_term[SUM_W-1:LOW_W];
        step_up_low_q   <= ki_product > 0;
        step_down_low_q <= ki_product < 0;
      end

      // The integrator cannot move between the two halves, so its high half is read here.
      if (stage_valid_q[HIGH_STAGE]) begin
        corr_sum_q <= {
          kp_high_q + integ_term[SUM_W-1:LOW_W] + HIGH_W'(corr_low_q[LOW_W]), corr_low_q[LOW_W-1:0]
        };
        integ_sum_q <= {
          ki_high_q + integ_term[SUM_W-1:LOW_W] + HIGH_W'(integ_low_q[LOW_W]),
          integ_low_q[LOW_W-1:0]
        };
        step_up_q <= step_up_low_q;
        step_down_q <= step_down_low_q;
      end
    end
  end

  // CLAMP AND ANTI-WINDUP
  // The integrator may sit outside a limit that was lowered since it last moved, so the
  // held value is clamped as well.
  assign windup = (corr_sum_q > update_pos_q && step_up_q)
               || (corr_sum_q < update_neg_q && step_down_q);

  always_comb begin
    if (corr_sum_q > update_pos_q) begin
      corr_d = update_pos_q;
    end else if (corr_sum_q < update_neg_q) begin
      corr_d = update_neg_q;
    end else begin
      corr_d = corr_sum_q;
    end

    if (windup) begin
      if (SUM_W'(integ_q) > update_pos_q) begin
        integ_d = INTEG_W'(update_pos_q);
      end else if (SUM_W'(integ_q) < update_neg_q) begin
        integ_d = INTEG_W'(update_neg_q);
      end else begin
        integ_d = integ_q;
      end
    end else if (integ_sum_q > update_pos_q) begin
      integ_d = INTEG_W'(update_pos_q);
    end else if (integ_sum_q < update_neg_q) begin
      integ_d = INTEG_W'(update_neg_q);
    end else begin
      integ_d = INTEG_W'(integ_sum_q);
    end
  end

  // FILTER STATE
  assign update = stage_valid_q[UPDATE_STAGE] && update_enable_q && !freeze_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integ_q <= '0;
      corr_q  <= '0;
    end else if (!enable_i) begin
      integ_q <= '0;
      corr_q  <= '0;
    end else if (restore_i) begin
      integ_q <= restore_value_i;
      corr_q  <= SUM_W'(restore_value_i);
    end else if (update) begin
      integ_q <= integ_d;
      corr_q  <= corr_d;
    end
  end

  assign integ_o = integ_q;
  assign corr_o  = ACC_W'(corr_q);

  // ASSERTIONS
  `UB_ASSERT_KNOWN(a_valid_known, valid_i)
  `UB_ASSERT_KNOWN(a_freeze_known, freeze_i)
  `UB_ASSERT(a_frames_spaced, valid_i |-> stage_valid_q[UPDATE_STAGE-2:0] == '0)
  `UB_ASSERT(a_restore_in_freeze, restore_i |-> freeze_i)
  // Frames arrive in the last clock of a frame and restores come at slot ends, so a
  // restore never falls between the sums of a frame and its update.
  `UB_ASSERT(a_restore_between_frames,
             restore_i |-> !stage_valid_q[LOW_STAGE] && !stage_valid_q[HIGH_STAGE])
  `UB_ASSERT(a_freeze_holds_integrator, (enable_i && freeze_i && !restore_i) |=> $stable(integ_q))
  `UB_ASSERT(a_freeze_holds_corr, (enable_i && freeze_i && !restore_i) |=> $stable(corr_q))
  `UB_ASSERT(a_disable_clears, !enable_i |=> integ_q == '0 && corr_q == '0)
  `UB_ASSERT(a_corr_within_limit, !update || (corr_d <= update_pos_q && corr_d >= update_neg_q))
  `UB_ASSERT(a_integ_within_limit,
             !update || (SUM_W'(integ_d) <= update_pos_q && SUM_W'(integ_d) >= update_neg_q))
  `UB_COVER(c_windup, update && windup)
  `UB_COVER(c_corr_clamped, update && corr_d != corr_sum_q)

endmodule
