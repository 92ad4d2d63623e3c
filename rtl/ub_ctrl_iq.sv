// I/Q proportional-integral loop with complex gains and anti-windup
module ub_ctrl_iq
  import ub_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     trip_i,
  input  logic                     active_i,        // I/Q mode selected
  input  iq_t                      setpoint_i,
  input  iq_t                      cav_iq_i,
  input  logic                     cav_iq_valid_i,
  input  logic signed [GAIN_W-1:0] kp_re_i,
  input  logic signed [GAIN_W-1:0] kp_im_i,
  input  logic signed [GAIN_W-1:0] ki_re_i,
  input  logic signed [GAIN_W-1:0] ki_im_i,
  input  logic        [  IQ_W-2:0] int_limit_i,
  input  logic        [  IQ_W-2:0] out_limit_i,
  input  iq_t                      load_i,          // taken while the mode is not selected
  output iq_t                      drive_o,
  output logic                     valid_o
);

`include "ub_assert.svh"

  // ERROR, three multiply stages, integrator add, clamp
  localparam int unsigned LATENCY = 6;
  localparam int unsigned INTEGRATOR_STAGES = 2;  // increment add, clamp

  localparam int unsigned ERROR_W = IQ_W + 1;
  localparam int unsigned ERROR_LOW_W = 10;
  localparam int unsigned PARTIAL_W = GAIN_W + ERROR_LOW_W + 1;
  localparam int unsigned PRODUCT_W = GAIN_W + ERROR_W;
  localparam int unsigned TERM_W = PRODUCT_W + 1;
  localparam int unsigned KP_FRAC_W = 10;
  localparam int unsigned FRAC_W = 16;  // integrator fraction, exact for Ki e
  localparam int unsigned INT_W = IQ_W + FRAC_W;  // integrator, biased by half an LSB
  localparam int unsigned RAW_W = TERM_W + FRAC_W - KP_FRAC_W + 1;
  localparam int unsigned SUM_W = TERM_W + 1;
  localparam logic [FRAC_W-1:0] HALF = FRAC_W'(2 ** (FRAC_W - 1));

  // Gain and error operand of each real product
  localparam int unsigned KP_RE_E_RE = 0;
  localparam int unsigned KP_IM_E_IM = 1;
  localparam int unsigned KP_RE_E_IM = 2;
  localparam int unsigned KP_IM_E_RE = 3;
  localparam int unsigned KI_RE_E_RE = 4;
  localparam int unsigned KI_IM_E_IM = 5;
  localparam int unsigned KI_RE_E_IM = 6;
  localparam int unsigned KI_IM_E_RE = 7;
  localparam int unsigned NUM_PRODUCTS = 8;

  typedef struct packed {
    logic signed [ERROR_W-1:0] q;
    logic signed [ERROR_W-1:0] i;
  } error_t;

  typedef struct packed {
    logic signed [TERM_W-1:0] q;
    logic signed [TERM_W-1:0] i;
  } term_t;

  // FRAME PIPELINE FLAGS
  // run: the frame entered in I/Q mode, tripped: it entered while tripped
  logic [LATENCY+INTEGRATOR_STAGES-2:0] run_q;
  logic [                  LATENCY-1:0] tripped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q     <= '0;
      tripped_q <= '0;
    end else begin
      run_q     <= {run_q[LATENCY+INTEGRATOR_STAGES-3:0], cav_iq_valid_i && active_i};
      tripped_q <= {tripped_q[LATENCY-2:0], trip_i};
    end
  end

  // ERROR
  error_t error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
    end else if (cav_iq_valid_i) begin
      error_q.i <= ERROR_W'(setpoint_i.i) - ERROR_W'(cav_iq_i.i);
      error_q.q <= ERROR_W'(setpoint_i.q) - ERROR_W'(cav_iq_i.q);
    end
  end

  // PRODUCTS
  logic signed [   GAIN_W-1:0] gain     [NUM_PRODUCTS];
  logic signed [  ERROR_W-1:0] operand  [NUM_PRODUCTS];
  logic signed [PRODUCT_W-1:0] product_q[NUM_PRODUCTS];

  assign gain[KP_RE_E_RE] = kp_re_i;
  assign gain[KP_IM_E_IM] = kp_im_i;
  assign gain[KP_RE_E_IM] = kp_re_i;
  assign gain[KP_IM_E_RE] = kp_im_i;
  assign gain[KI_RE_E_RE] = ki_re_i;
  assign gain[KI_IM_E_IM] = ki_im_i;
  assign gain[KI_RE_E_IM] = ki_re_i;
  assign gain[KI_IM_E_RE] = ki_im_i;

  assign operand[KP_RE_E_RE] = error_q.i;
  assign operand[KP_IM_E_IM] = error_q.q;
  assign operand[KP_RE_E_IM] = error_q.q;
  assign operand[KP_IM_E_RE] = error_q.i;
  assign operand[KI_RE_E_RE] = error_q.i;
  assign operand[KI_IM_E_IM] = error_q.q;
  assign operand[KI_RE_E_IM] = error_q.q;
  assign operand[KI_IM_E_RE] = error_q.i;

  for (genvar index = 0; index < NUM_PRODUCTS; index++) begin : g_product
    logic signed [PARTIAL_W-1:0] partial_low_q;
    logic signed [PARTIAL_W-1:0] partial_high_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        partial_low_q <= '0;
        partial_high_q <= '0;
        product_q[index] <= '0;
      end else begin
        partial_low_q <= gain[index] * $signed({1'b0, operand[index][ERROR_LOW_W-1:0]});
        partial_high_q <= gain[index] * $signed(operand[index][ERROR_W-1:ERROR_LOW_W]);
        product_q[index] <= (PRODUCT_W'(partial_high_q) <<< ERROR_LOW_W)
                          + PRODUCT_W'(partial_low_q);
      end
    end
  end

  // COMPLEX TERMS
  term_t proportional_q;
  term_t increment_q;
  term_t increment_delay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      proportional_q    <= '0;
      increment_q       <= '0;
      increment_delay_q <= '0;
    end else begin
      proportional_q.i  <= TERM_W'(product_q[KP_RE_E_RE]) - TERM_W'(product_q[KP_IM_E_IM]);
      proportional_q.q  <= TERM_W'(product_q[KP_RE_E_IM]) + TERM_W'(product_q[KP_IM_E_RE]);
      increment_q.i     <= TERM_W'(product_q[KI_RE_E_RE]) - TERM_W'(product_q[KI_IM_E_IM]);
      increment_q.q     <= TERM_W'(product_q[KI_RE_E_IM]) + TERM_W'(product_q[KI_IM_E_RE]);
      increment_delay_q <= increment_q;
    end
  end

  // INTEGRATOR ADD
  logic signed [INT_W-1:0] integrator_q[2];
  logic signed [RAW_W-1:0] raw_q       [2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_q <= '{default: '0};
    end else begin
      raw_q[0] <= (RAW_W'(proportional_q.i) <<< (FRAC_W - KP_FRAC_W)) + RAW_W'(integrator_q[0]);
      raw_q[1] <= (RAW_W'(proportional_q.q) <<< (FRAC_W - KP_FRAC_W)) + RAW_W'(integrator_q[1]);
    end
  end

  // OUTPUT CLAMP
  // The integrator and the sum carry half an LSB, so the clamp bounds carry it too
  logic signed [ IQ_W-1:0] drive     [2];
  logic        [      1:0] above;
  logic        [      1:0] below;
  logic signed [ IQ_W-1:0] out_limit;
  logic signed [RAW_W-1:0] out_bound;

  assign out_limit = $signed({1'b0, out_limit_i});
  assign out_bound = $signed(RAW_W'({out_limit_i, HALF}));

  for (genvar part = 0; part < 2; part++) begin : g_clamp
    logic signed [RAW_W-1:0] lifted;

    assign lifted      = raw_q[part] + $signed(RAW_W'({out_limit_i, FRAC_W'(0)}));
    assign above[part] = raw_q[part] > out_bound;
    assign below[part] = lifted < $signed(RAW_W'(HALF));

    always_comb begin
      if (above[part]) begin
        drive[part] = out_limit;
      end else if (below[part]) begin
        drive[part] = -out_limit;
      end else begin
        drive[part] = raw_q[part][FRAC_W+:IQ_W];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drive_o <= '0;
      valid_o <= 1'b0;
    end else begin
      valid_o <= run_q[LATENCY-2];
      if (trip_i || tripped_q[LATENCY-2]) begin
        drive_o <= '0;
      end else begin
        drive_o.i <= drive[0];
        drive_o.q <= drive[1];
      end
    end
  end

  // INTEGRATOR UPDATE
  // Anti-windup drops an increment that pushes a clamped component further out.
  // The increment is gated in the clamp clock, so the integrator add starts
  // from a register.
  logic signed [TERM_W-1:0] gated_q        [2];
  logic signed [ SUM_W-1:0] sum_q          [2];
  logic signed [ INT_W-1:0] int_bound;
  logic signed [ INT_W-1:0] int_floor;
  logic signed [ INT_W-1:0] integrator_next[2];
  logic signed [ INT_W-1:0] integrator_load[2];
  logic signed [  IQ_W-1:0] int_limit;

  assign int_limit = $signed({1'b0, int_limit_i});
  assign int_bound = $signed({1'b0, int_limit_i, HALF});
  assign int_floor = $signed({-int_limit, HALF});

  assign integrator_load[0] = $signed({load_i.i, HALF});
  assign integrator_load[1] = $signed({load_i.q, HALF});

  for (genvar part = 0; part < 2; part++) begin : g_integrator
    logic signed [TERM_W-1:0] increment;
    logic signed [TERM_W-1:0] gated;
    logic signed [ SUM_W-1:0] lifted;

    assign increment = (part == 0) ? increment_delay_q.i : increment_delay_q.q;

    always_comb begin
      gated = increment;
      if (above[part] && !increment[TERM_W-1] && increment != '0) begin
        gated = '0;
      end
      if (below[part] && increment[TERM_W-1]) begin
        gated = '0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        gated_q[part] <= '0;
        sum_q[part]   <= '0;
      end else begin
        gated_q[part] <= gated;
        sum_q[part]   <= SUM_W'(integrator_q[part]) + SUM_W'(gated_q[part]);
      end
    end

    assign lifted = sum_q[part] + $signed(SUM_W'({int_limit_i, FRAC_W'(0)}));

    always_comb begin
      if (sum_q[part] > SUM_W'(int_bound)) begin
        integrator_next[part] = int_bound;
      end else if (lifted < $signed(SUM_W'(HALF))) begin
        integrator_next[part] = int_floor;
      end else begin
        integrator_next[part] = INT_W'(sum_q[part]);
      end
    end

    // Trip wins over the bumpless load, and the load over an update
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        integrator_q[part] <= $signed(INT_W'(HALF));
      end else if (trip_i) begin
        integrator_q[part] <= $signed(INT_W'(HALF));
      end else if (!active_i) begin
        integrator_q[part] <= integrator_load[part];
      end else if (run_q[LATENCY+INTEGRATOR_STAGES-2]) begin
        integrator_q[part] <= integrator_next[part];
      end
    end
  end

  // ASSERTIONS
  `UB_ASSERT_KNOWN(a_valid_known, cav_iq_valid_i)
  `UB_ASSERT(a_input_known, cav_iq_valid_i |-> !$isunknown(cav_iq_i) && !$isunknown(setpoint_i))
  `UB_ASSERT(a_one_frame_apart, cav_iq_valid_i |-> !$past(cav_iq_valid_i, 1) && !$past
                                (cav_iq_valid_i, 2) && !$past(cav_iq_valid_i, 3))
  `UB_ASSERT(
    a_drive_clamped,
    valid_o |-> drive_o.i <= out_limit && drive_o.i >= -out_limit && drive_o.q <= out_limit && drive_o.q >= -out_limit)
  `UB_ASSERT(a_trip_clears_integrator,
             $past(trip_i) |-> integrator_q[0] == INT_W'(HALF) && integrator_q[1] == INT_W'(HALF))
  `UB_ASSERT(a_integrator_ready, run_q[LATENCY-3] |-> !run_q[LATENCY+INTEGRATOR_STAGES-2])

endmodule
