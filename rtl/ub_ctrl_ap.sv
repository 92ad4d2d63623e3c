// Amplitude and phase proportional-integral loop with a wrapping phase
module ub_ctrl_ap
  import ub_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     trip_i,
  input  logic                     active_i,           // amplitude/phase mode selected
  input  polar_t                   setpoint_i,
  input  polar_t                   cav_polar_i,
  input  logic                     cav_polar_valid_i,
  input  logic signed [GAIN_W-1:0] kp_amp_i,
  input  logic signed [GAIN_W-1:0] kp_phase_i,
  input  logic signed [GAIN_W-1:0] ki_amp_i,
  input  logic signed [GAIN_W-1:0] ki_phase_i,
  input  logic        [  IQ_W-2:0] int_limit_i,
  input  logic        [  IQ_W-2:0] out_limit_i,
  input  polar_t                   load_i,             // taken while the mode is not selected
  output polar_t                   drive_o,
  output logic                     valid_o
);

`include "ub_assert.svh"

  // Same stages as the I/Q loop, the complex sum stage only delays
  localparam int unsigned LATENCY = 6;
  localparam int unsigned INTEGRATOR_STAGES = 2;

  localparam int unsigned ERROR_W = AMP_W + 1;
  localparam int unsigned ERROR_LOW_W = 10;
  localparam int unsigned PARTIAL_W = GAIN_W + ERROR_LOW_W + 1;
  localparam int unsigned PRODUCT_W = GAIN_W + ERROR_W;
  localparam int unsigned KP_FRAC_W = 10;
  localparam int unsigned FRAC_W = 16;
  localparam int unsigned INT_W = AMP_W + FRAC_W + 1;  // signed, biased by half an LSB
  localparam int unsigned PHASE_INT_W = PHASE_W + FRAC_W;  // wraps
  localparam int unsigned RAW_W = PRODUCT_W + FRAC_W - KP_FRAC_W + 1;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam logic [FRAC_W-1:0] HALF = FRAC_W'(2 ** (FRAC_W - 1));

  localparam int unsigned KP_AMP = 0;
  localparam int unsigned KP_PHASE = 1;
  localparam int unsigned KI_AMP = 2;
  localparam int unsigned KI_PHASE = 3;
  localparam int unsigned NUM_PRODUCTS = 4;

  // FRAME PIPELINE FLAGS
  logic [LATENCY+INTEGRATOR_STAGES-2:0] run_q;
  logic [                  LATENCY-1:0] tripped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q     <= '0;
      tripped_q <= '0;
    end else begin
      run_q     <= {run_q[LATENCY+INTEGRATOR_STAGES-3:0], cav_polar_valid_i && active_i};
      tripped_q <= {tripped_q[LATENCY-2:0], trip_i};
    end
  end

  // ERROR
  // The phase error is the wrapped difference, read as signed
  logic signed [ERROR_W-1:0] amp_error_q;
  logic signed [ERROR_W-1:0] phase_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amp_error_q   <= '0;
      phase_error_q <= '0;
    end else if (cav_polar_valid_i) begin
      amp_error_q   <= $signed({1'b0, setpoint_i.amp}) - $signed({1'b0, cav_polar_i.amp});
      phase_error_q <= ERROR_W'($signed(setpoint_i.phase - cav_polar_i.phase));
    end
  end

  // PRODUCTS
  logic signed [   GAIN_W-1:0] gain        [NUM_PRODUCTS];
  logic signed [  ERROR_W-1:0] operand     [NUM_PRODUCTS];
  logic signed [PRODUCT_W-1:0] product_q   [NUM_PRODUCTS];
  logic signed [PRODUCT_W-1:0] product_d1_q[NUM_PRODUCTS];

  assign gain[KP_AMP]      = kp_amp_i;
  assign gain[KP_PHASE]    = kp_phase_i;
  assign gain[KI_AMP]      = ki_amp_i;
  assign gain[KI_PHASE]    = ki_phase_i;
  assign operand[KP_AMP]   = amp_error_q;
  assign operand[KP_PHASE] = phase_error_q;
  assign operand[KI_AMP]   = amp_error_q;
  assign operand[KI_PHASE] = phase_error_q;

  for (genvar index = 0; index < NUM_PRODUCTS; index++) begin : g_product
    logic signed [PARTIAL_W-1:0] partial_low_q;
    logic signed [PARTIAL_W-1:0] partial_high_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        partial_low_q       <= '0;
        partial_high_q      <= '0;
        product_q[index]    <= '0;
        product_d1_q[index] <= '0;
      end else begin
        partial_low_q <= gain[index] * $signed({1'b0, operand[index][ERROR_LOW_W-1:0]});
        partial_high_q <= gain[index] * $signed(operand[index][ERROR_W-1:ERROR_LOW_W]);
        product_q[index]    <= (PRODUCT_W'(partial_high_q) <<< ERROR_LOW_W)
                             + PRODUCT_W'(partial_low_q);
        product_d1_q[index] <= product_q[index];
      end
    end
  end

  // INTEGRATOR ADD
  logic signed [      INT_W-1:0] amp_integrator_q;
  logic        [PHASE_INT_W-1:0] phase_integrator_q;
  logic signed [      RAW_W-1:0] amp_raw_q;
  logic        [PHASE_INT_W-1:0] phase_raw_q;
  logic signed [  PRODUCT_W-1:0] amp_increment_q;
  logic signed [  PRODUCT_W-1:0] phase_increment_q;
  logic signed [  PRODUCT_W-1:0] phase_increment_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amp_raw_q              <= '0;
      phase_raw_q            <= '0;
      amp_increment_q        <= '0;
      phase_increment_q      <= '0;
      phase_increment_hold_q <= '0;
    end else begin
      amp_raw_q <= (RAW_W'(product_d1_q[KP_AMP]) <<< (FRAC_W - KP_FRAC_W))
                 + RAW_W'(amp_integrator_q);
      phase_raw_q <= PHASE_INT_W'(product_d1_q[KP_PHASE] <<< (FRAC_W - KP_FRAC_W))
                   + phase_integrator_q;
      amp_increment_q <= product_d1_q[KI_AMP];
      phase_increment_q <= product_d1_q[KI_PHASE];
      phase_increment_hold_q <= phase_increment_q;
    end
  end

  // OUTPUT CLAMP
  // Amplitude only, between zero and the output limit; the phase wraps
  logic [AMP_W-1:0] amp_drive;
  logic             above;
  logic             below;
  logic [RAW_W-1:0] out_bound;

  assign out_bound = RAW_W'({out_limit_i, HALF});
  assign above     = amp_raw_q > $signed(out_bound);
  assign below     = amp_raw_q < $signed(RAW_W'(HALF));

  always_comb begin
    if (above) begin
      amp_drive = AMP_W'(out_limit_i);
    end else if (below) begin
      amp_drive = '0;
    end else begin
      amp_drive = amp_raw_q[FRAC_W+:AMP_W];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drive_o <= '0;
      valid_o <= 1'b0;
    end else begin
      valid_o       <= run_q[LATENCY-2];
      drive_o.phase <= phase_raw_q[FRAC_W+:PHASE_W];
      if (trip_i || tripped_q[LATENCY-2]) begin
        drive_o.amp <= '0;
      end else begin
        drive_o.amp <= amp_drive;
      end
    end
  end

  // INTEGRATOR UPDATE
  // The increment is gated in the clamp clock, as in the I/Q loop
  logic signed [PRODUCT_W-1:0] amp_gated;
  logic signed [PRODUCT_W-1:0] amp_gated_q;
  logic signed [    SUM_W-1:0] amp_sum_q;
  logic signed [    INT_W-1:0] amp_next;
  logic signed [    INT_W-1:0] int_bound;

  assign int_bound = $signed(INT_W'({int_limit_i, HALF}));

  always_comb begin
    amp_gated = amp_increment_q;
    if (above && !amp_increment_q[PRODUCT_W-1] && amp_increment_q != '0) begin
      amp_gated = '0;
    end
    if (below && amp_increment_q[PRODUCT_W-1]) begin
      amp_gated = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amp_gated_q <= '0;
      amp_sum_q   <= '0;
    end else begin
      amp_gated_q <= amp_gated;
      amp_sum_q   <= SUM_W'(amp_integrator_q) + SUM_W'(amp_gated_q);
    end
  end

  always_comb begin
    if (amp_sum_q > SUM_W'(int_bound)) begin
      amp_next = int_bound;
    end else if (amp_sum_q < $signed(SUM_W'(HALF))) begin
      amp_next = $signed(INT_W'(HALF));
    end else begin
      amp_next = INT_W'(amp_sum_q);
    end
  end

  // Trip wins over the bumpless load, and the load over an update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amp_integrator_q   <= $signed(INT_W'(HALF));
      phase_integrator_q <= PHASE_INT_W'(HALF);
    end else if (trip_i) begin
      amp_integrator_q   <= $signed(INT_W'(HALF));
      phase_integrator_q <= PHASE_INT_W'(HALF);
    end else if (!active_i) begin
      amp_integrator_q   <= $signed(INT_W'({load_i.amp, HALF}));
      phase_integrator_q <= {load_i.phase, HALF};
    end else begin
      if (run_q[LATENCY+INTEGRATOR_STAGES-2]) begin
        amp_integrator_q <= amp_next;
      end
      if (run_q[LATENCY]) begin
        phase_integrator_q <= phase_integrator_q + PHASE_INT_W'(phase_increment_hold_q);
      end
    end
  end

  // ASSERTIONS
  `UB_ASSERT_KNOWN(a_valid_known, cav_polar_valid_i)
  `UB_ASSERT(a_input_known, cav_polar_valid_i |-> !$isunknown(cav_polar_i))
  `UB_ASSERT(a_one_frame_apart, cav_polar_valid_i |-> !$past(cav_polar_valid_i, 1) && !$past
                                (cav_polar_valid_i, 2) && !$past(cav_polar_valid_i, 3))
  `UB_ASSERT(a_amp_clamped, valid_o |-> drive_o.amp <= AMP_W'($past(out_limit_i)))
  `UB_ASSERT(a_amp_integrator_positive, amp_integrator_q >= 0)
  `UB_ASSERT(a_trip_clears_integrator,
             $past(trip_i)
             |-> amp_integrator_q == INT_W'(HALF) && phase_integrator_q == PHASE_INT_W'(HALF))

endmodule
