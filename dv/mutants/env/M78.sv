// I/Q loop against its mutant, with banks landing only in loop frame phase 3
module mutant_env
  import ub_pkg::*;
(
  input logic                        clk_i,
  input logic                        rst_ni,
  input logic                        trip_i,
  input logic                        active_i,
  input logic                        switch_i,
  input iq_t                         setpoint_i,
  input iq_t                         cav_iq_i,
  input logic                        cav_iq_valid_i,
  input logic signed [   GAIN_W-1:0] kp_re_i,
  input logic signed [   GAIN_W-1:0] kp_im_i,
  input logic signed [   GAIN_W-1:0] ki_re_i,
  input logic signed [   GAIN_W-1:0] ki_im_i,
  input logic        [     IQ_W-2:0] int_limit_i,
  input logic        [     IQ_W-2:0] out_limit_i,
  input iq_t                         load_i,
  input ff_value_t                   ff_value_i,
  input logic                        ff_stop_i,
  input logic signed [GAIN_W+IQ_W:0] product_a_i,
  input logic signed [GAIN_W+IQ_W:0] product_b_i
);

  // LOOP FRAME PHASE
  // As the controller's copy: phase 3 in the first clock after reset, then counting
  logic [1:0] phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= 2'd3;
    end else begin
      phase_q <= phase_q + 2'd1;
    end
  end

  // ENVIRONMENT
  // Reset in the first clock. A bank lands in a clock of loop frame phase 3
  // only, as ub_chan_ctrl asserts (a_bank_landing), so the integral gains and
  // the output limit hold in every other clock.
  logic started_q;
  logic signed [GAIN_W-1:0] ki_re_q;
  logic signed [GAIN_W-1:0] ki_im_q;
  logic [IQ_W-2:0]          out_limit_q;

  always_ff @(posedge clk_i) begin
    started_q   <= 1'b1;
    ki_re_q     <= ki_re_i;
    ki_im_q     <= ki_im_i;
    out_limit_q <= out_limit_i;
  end

  initial started_q = 1'b0;

  always @(*) begin
    assume (rst_ni == started_q);
    if (started_q && phase_q != 2'd3) begin
      assume (ki_re_i == ki_re_q && ki_im_i == ki_im_q && out_limit_i == out_limit_q);
    end
  end

  // BOTH DESIGNS
  typedef struct packed {
    logic signed [GAIN_W-1:0] gain_a;
    logic signed [IQ_W:0]     value_a;
    logic signed [GAIN_W-1:0] gain_b;
    logic signed [IQ_W:0]     value_b;
    iq_t                      drive;
    logic                     valid;
    ff_error_t                error;
    logic                     error_valid;
    ff_clamp_t                clamp;
  } outputs_t;

  outputs_t gold;
  outputs_t gate;

  ub_ctrl_iq u_gold (
    .clk_i, .rst_ni, .trip_i, .active_i, .switch_i, .phase_i(phase_q), .setpoint_i, .cav_iq_i,
    .cav_iq_valid_i, .kp_re_i, .kp_im_i, .ki_re_i, .ki_im_i, .int_limit_i, .out_limit_i, .load_i,
    .ff_value_i, .ff_stop_i, .gain_a_o(gold.gain_a), .value_a_o(gold.value_a), .gain_b_o(gold.gain_b),
    .value_b_o(gold.value_b), .product_a_i, .product_b_i, .drive_o(gold.drive), .valid_o(gold.valid),
    .error_o(gold.error), .error_valid_o(gold.error_valid), .clamp_o(gold.clamp)
  );

  ub_ctrl_iq_mutant u_gate (
    .clk_i, .rst_ni, .trip_i, .active_i, .switch_i, .phase_i(phase_q), .setpoint_i, .cav_iq_i,
    .cav_iq_valid_i, .kp_re_i, .kp_im_i, .ki_re_i, .ki_im_i, .int_limit_i, .out_limit_i, .load_i,
    .ff_value_i, .ff_stop_i, .gain_a_o(gate.gain_a), .value_a_o(gate.value_a), .gain_b_o(gate.gain_b),
    .value_b_o(gate.value_b), .product_a_i, .product_b_i, .drive_o(gate.drive), .valid_o(gate.valid),
    .error_o(gate.error), .error_valid_o(gate.error_valid), .clamp_o(gate.clamp)
  );

  // Every output of the two designs is the same in every clock
  always @(*) begin
    if (started_q) begin
      assert (gold == gate);
    end
  end

endmodule
