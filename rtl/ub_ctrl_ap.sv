// Amplitude and phase proportional-integral loop with a wrapping phase
module ub_ctrl_ap
  import ub_pkg::*;
(
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic                        trip_i,
  input  logic                        active_i,           // amplitude/phase mode selected
  input  logic                        sel_active_i,       // SEL selected, amplitude path only
  input  logic                        switch_i,           // first clock of a new mode
  input  logic        [          1:0] phase_i,            // frame phase, from a register
  input  polar_t                      setpoint_i,
  input  polar_t                      cav_polar_i,
  input  logic                        cav_polar_valid_i,
  input  logic signed [   GAIN_W-1:0] kp_amp_i,
  input  logic signed [   GAIN_W-1:0] kp_phase_i,
  input  logic signed [   GAIN_W-1:0] ki_amp_i,
  input  logic signed [   GAIN_W-1:0] ki_phase_i,
  input  logic        [     IQ_W-2:0] int_limit_i,
  input  logic        [     IQ_W-2:0] out_limit_i,
  input  polar_t                      load_i,             // taken while the mode is not selected
  input  logic        [  PHASE_W-1:0] sel_phase_i,        // SEL drive phase of the latest frame
  output logic signed [   GAIN_W-1:0] gain_a_o,           // operands of the shared multiplies
  output logic signed [       IQ_W:0] value_a_o,
  output logic signed [   GAIN_W-1:0] gain_b_o,
  output logic signed [       IQ_W:0] value_b_o,
  input  logic signed [GAIN_W+IQ_W:0] product_a_i,        // three edges after the operands
  input  logic signed [GAIN_W+IQ_W:0] product_b_i,
  output polar_t                      drive_o,
  output logic                        sel_o,              // the drive is a SEL drive
  output logic                        valid_o
);

`include "ub_assert.svh"

  // The error of a frame is registered at the end of phase 2 and multiplied
  // in phases 0 (Kp) and 1 (Ki) of the next frame. Lane A carries the
  // amplitude, lane B the phase.
  localparam logic [1:0] CAV_PHASE = 2'd2;
  localparam logic [1:0] SAMPLE_PHASE = 2'd2;  // bank of the frame, four clocks earlier
  localparam int unsigned LATENCY = 7;
  localparam int unsigned PHASE_WRITE = 5;  // run flag of the phase integrator write
  localparam int unsigned AMP_WRITE = 7;

  localparam int unsigned ERROR_W = AMP_W + 1;
  localparam int unsigned PRODUCT_W = GAIN_W + ERROR_W;
  localparam int unsigned KP_FRAC_W = 10;
  localparam int unsigned FRAC_W = 16;
  localparam int unsigned INT_W = AMP_W + FRAC_W + 1;  // signed, biased by half an LSB
  localparam int unsigned PHASE_INT_W = PHASE_W + FRAC_W;  // wraps
  localparam int unsigned RAW_W = PRODUCT_W + FRAC_W - KP_FRAC_W + 1;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam logic [FRAC_W-1:0] HALF = FRAC_W'(2 ** (FRAC_W - 1));

  `UB_STATIC_ASSERT(s_lane_width, ERROR_W == IQ_W + 1)

  // FRAME PIPELINE FLAGS
  // A frame runs when it enters in amplitude/phase mode or SEL, and a trip stops every
  // frame in flight, so none updates an integrator or presents a drive from data older
  // than a re-arm. A mode switch stops them too, so that no frame of the old mode
  // writes an integrator after the bumpless load.
  logic [  AMP_WRITE:0] run_q;
  logic [PHASE_WRITE:0] sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
      sel_q <= '0;
    end else if (trip_i || switch_i) begin
      run_q <= '0;
      sel_q <= '0;
    end else begin
      run_q <= {run_q[AMP_WRITE-1:0], cav_polar_valid_i && (active_i || sel_active_i)};
      sel_q <= {sel_q[PHASE_WRITE-1:0], cav_polar_valid_i && sel_active_i};
    end
  end

  // BANK OF A FRAME
  // A frame takes every field in the phase 2 before its detector output
  // (clock 4m + 31), where SEL samples its own, and a landing in the twelve
  // clocks after that reaches only later frames. Three frames are in flight at
  // once, so the fields move on in every phase 2: the gains are read from the
  // second copy and the limits from the third.
  typedef struct packed {
    logic signed [GAIN_W-1:0] kp_amp;
    logic signed [GAIN_W-1:0] kp_phase;
    logic signed [GAIN_W-1:0] ki_amp;
    logic signed [GAIN_W-1:0] ki_phase;
    logic [IQ_W-2:0]          int_limit;
    logic [IQ_W-2:0]          out_limit;
  } frame_bank_t;

  typedef struct packed {
    logic [IQ_W-2:0] int_limit;
    logic [IQ_W-2:0] out_limit;
  } frame_limits_t;

  frame_bank_t   bank_in;
  frame_bank_t   sampled_q;   // clocks 4m + 32 to 4m + 35
  frame_bank_t   gains_q;     // clocks 4m + 36 to 4m + 39
  frame_limits_t limits_q;    // clocks 4m + 40 to 4m + 43

  assign bank_in = '{
      kp_amp: kp_amp_i,
      kp_phase: kp_phase_i,
      ki_amp: ki_amp_i,
      ki_phase: ki_phase_i,
      int_limit: int_limit_i,
      out_limit: out_limit_i
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sampled_q <= '0;
      gains_q   <= '0;
      limits_q  <= '0;
    end else if (phase_i == SAMPLE_PHASE) begin
      sampled_q          <= bank_in;
      gains_q            <= sampled_q;
      limits_q.int_limit <= gains_q.int_limit;
      limits_q.out_limit <= gains_q.out_limit;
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

  // MULTIPLY OPERANDS
  // Only phases 0 and 1 count, the others repeat them
  assign gain_a_o  = phase_i[0] ? gains_q.ki_amp : gains_q.kp_amp;
  assign gain_b_o  = phase_i[0] ? gains_q.ki_phase : gains_q.kp_phase;
  assign value_a_o = amp_error_q;
  assign value_b_o = phase_error_q;

  // INTEGRATOR ADD
  // The proportional products arrive in phase 3 and the integral ones in phase 0
  logic signed [      INT_W-1:0] amp_integrator_q;
  logic        [PHASE_INT_W-1:0] phase_integrator_q;
  logic signed [      RAW_W-1:0] amp_raw_q;
  logic        [PHASE_INT_W-1:0] phase_raw_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amp_raw_q   <= '0;
      phase_raw_q <= '0;
    end else begin
      amp_raw_q   <= (RAW_W'(product_a_i) <<< (FRAC_W - KP_FRAC_W)) + RAW_W'(amp_integrator_q);
      phase_raw_q <= PHASE_INT_W'(product_b_i <<< (FRAC_W - KP_FRAC_W)) + phase_integrator_q;
    end
  end

  // OUTPUT CLAMP
  // Amplitude only, between zero and the output limit; the phase wraps
  logic [AMP_W-1:0] amp_drive;
  logic             above;
  logic             below;
  logic [RAW_W-1:0] out_bound;

  assign out_bound = RAW_W'({limits_q.out_limit, HALF});
  assign above     = amp_raw_q > $signed(out_bound);
  assign below     = amp_raw_q < $signed(RAW_W'(HALF));

  always_comb begin
    if (above) begin
      amp_drive = AMP_W'(limits_q.out_limit);
    end else if (below) begin
      amp_drive = '0;
    end else begin
      amp_drive = amp_raw_q[FRAC_W+:AMP_W];
    end
  end

  // The SEL phase is selected in the fifth clock before this one and changes
  // again in the clock before it, so it is held here for one clock
  logic [PHASE_W-1:0] sel_phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_phase_q <= '0;
    end else begin
      sel_phase_q <= sel_phase_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drive_o <= '0;
      sel_o   <= 1'b0;
      valid_o <= 1'b0;
    end else begin
      valid_o <= run_q[PHASE_WRITE] && !trip_i;
      sel_o   <= sel_q[PHASE_WRITE];
      if (sel_q[PHASE_WRITE]) begin
        drive_o.phase <= sel_phase_q;
      end else begin
        drive_o.phase <= phase_raw_q[FRAC_W+:PHASE_W];
      end
      if (trip_i) begin
        drive_o.amp <= '0;
      end else begin
        drive_o.amp <= amp_drive;
      end
    end
  end

  // INTEGRATOR UPDATE
  // In the clamp clock lane A holds the amplitude increment, which is gated
  // there as in the I/Q loop
  logic signed [PRODUCT_W-1:0] amp_gated;
  logic signed [PRODUCT_W-1:0] amp_gated_q;
  logic signed [    SUM_W-1:0] amp_sum_q;
  logic signed [    INT_W-1:0] amp_next;
  logic signed [    INT_W-1:0] int_bound;

  assign int_bound = $signed(INT_W'({limits_q.int_limit, HALF}));

  always_comb begin
    amp_gated = product_a_i;
    if (above && !product_a_i[PRODUCT_W-1] && product_a_i != '0) begin
      amp_gated = '0;
    end
    if (below && product_a_i[PRODUCT_W-1]) begin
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

  // The phase increment is registered off the shared product and added a
  // clock later, in phase 1. The integrator is next read in phase 3.
  logic [PHASE_INT_W-1:0] phase_increment_q;
  logic                   phase_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_increment_q <= '0;
      phase_write_q     <= 1'b0;
    end else begin
      phase_increment_q <= PHASE_INT_W'(product_b_i);
      phase_write_q     <= run_q[PHASE_WRITE] && active_i && !trip_i;
    end
  end

  // Trip wins over the bumpless load, and the load over an update. SEL runs
  // the amplitude integrator only, and the phase integrator follows the drive
  // there as in I/Q mode. Every switch loads both, which a switch from I/Q
  // mode did already in the clock before it.
  logic amp_load;
  logic phase_load;

  assign amp_load   = (!active_i && !sel_active_i) || switch_i;
  assign phase_load = !active_i || switch_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amp_integrator_q <= $signed(INT_W'(HALF));
    end else if (trip_i) begin
      amp_integrator_q <= $signed(INT_W'(HALF));
    end else if (amp_load) begin
      amp_integrator_q <= $signed(INT_W'({load_i.amp, HALF}));
    end else if (run_q[AMP_WRITE]) begin
      amp_integrator_q <= amp_next;
    end
  end

  // The lower half of the wrapping add is formed a clock ahead, from the next
  // integrator and the product as it arrives, and the write adds only the upper
  // half, because the whole-build netlist built the full add as one ripple
  // chain that missed the clock.
  localparam int unsigned PHASE_LOW_W = PHASE_INT_W / 2;
  localparam int unsigned PHASE_HIGH_W = PHASE_INT_W - PHASE_LOW_W;

  logic [ PHASE_INT_W-1:0] phase_integrator_d;
  logic [ PHASE_INT_W-1:0] phase_sum;
  logic [   PHASE_LOW_W:0] phase_low_ahead;
  logic [ PHASE_LOW_W-1:0] phase_low_q;
  logic                    phase_carry_q;
  logic [PHASE_HIGH_W-1:0] phase_high;

  assign phase_high = phase_integrator_q[PHASE_INT_W-1:PHASE_LOW_W]
                    + phase_increment_q[PHASE_INT_W-1:PHASE_LOW_W] + PHASE_HIGH_W'(phase_carry_q);
  assign phase_sum  = {phase_high, phase_low_q};

  always_comb begin
    if (trip_i) begin
      phase_integrator_d = PHASE_INT_W'(HALF);
    end else if (phase_load) begin
      phase_integrator_d = {load_i.phase, HALF};
    end else if (phase_write_q) begin
      phase_integrator_d = phase_sum;
    end else begin
      phase_integrator_d = phase_integrator_q;
    end
  end

  assign phase_low_ahead = {1'b0, phase_integrator_d[PHASE_LOW_W-1:0]}
                         + {1'b0, product_b_i[PHASE_LOW_W-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_integrator_q <= PHASE_INT_W'(HALF);
      phase_low_q        <= PHASE_LOW_W'(HALF);
      phase_carry_q      <= 1'b0;
    end else begin
      phase_integrator_q <= phase_integrator_d;
      phase_low_q        <= phase_low_ahead[PHASE_LOW_W-1:0];
      phase_carry_q      <= phase_low_ahead[PHASE_LOW_W];
    end
  end

  // ASSERTIONS
  `UB_RESET_AGE(reset_age)

  `UB_ASSERT_KNOWN(a_valid_known, cav_polar_valid_i)
  `UB_ASSERT(a_phase_sum, phase_sum == phase_integrator_q + phase_increment_q)
  `UB_ASSERT(a_phase_low_ahead, {phase_carry_q, phase_low_q}
                                == {1'b0, phase_integrator_q[PHASE_LOW_W-1:0]}
                                 + {1'b0, phase_increment_q[PHASE_LOW_W-1:0]})
  `UB_ASSERT(a_input_known, cav_polar_valid_i |-> !$isunknown(cav_polar_i))
  `UB_ASSERT(a_cav_phase, cav_polar_valid_i |-> phase_i == CAV_PHASE)
  `UB_ASSERT(a_one_frame_apart, cav_polar_valid_i |-> !$past(cav_polar_valid_i, 1) && !$past
                                (cav_polar_valid_i, 2) && !$past(cav_polar_valid_i, 3))
  `UB_ASSERT(a_amp_clamped, valid_o |-> drive_o.amp <= AMP_W'($past(limits_q.out_limit)))

  // Each copy holds the fields of the phase 2 that began its frame: the gains
  // where the multiplies take them, the limits where the clamps do
  `UB_ASSERT(a_proportional_bank, reset_age >= 5'd7 && phase_i == 2'd0
                                  |-> gains_q.kp_amp == $past(kp_amp_i, 6)
                                  && gains_q.kp_phase == $past(kp_phase_i, 6))
  `UB_ASSERT(a_integral_bank, reset_age >= 5'd8 && phase_i == 2'd1
                              |-> gains_q.ki_amp == $past(ki_amp_i, 7)
                              && gains_q.ki_phase == $past(ki_phase_i, 7))
  `UB_ASSERT(a_limit_bank, reset_age >= 5'd11 && phase_i == 2'd0
                           |-> limits_q.out_limit == $past(out_limit_i, 10)
                           && limits_q.int_limit == $past(int_limit_i, 10))
  `UB_ASSERT(a_limits_held_to_write, reset_age >= 5'd1 && phase_i != 2'd3 |-> $stable(limits_q))
  `UB_ASSERT(a_sample_with_frame, cav_polar_valid_i |-> phase_i == SAMPLE_PHASE)
  `UB_ASSERT(a_amp_integrator_positive, amp_integrator_q >= 0)
  `UB_ASSERT(a_trip_clears_integrator,
             $past(trip_i)
             |-> amp_integrator_q == INT_W'(HALF) && phase_integrator_q == PHASE_INT_W'(HALF))
  `UB_ASSERT(a_trip_drops_drive, $past(trip_i) |-> !valid_o)
  `UB_ASSERT(a_write_phases,
             (!run_q[PHASE_WRITE] || phase_i == 2'd0) && (!run_q[AMP_WRITE] || phase_i == 2'd2))
  `UB_ASSERT(a_valid_latency, valid_o |-> $past(cav_polar_valid_i, LATENCY))
  `UB_ASSERT(a_phase_write_phase, phase_write_q |-> phase_i == 2'd1)
  `UB_ASSERT(a_one_mode, !(active_i && sel_active_i))
  `UB_ASSERT(a_sel_frame_runs, sel_q != '0 |-> (run_q[PHASE_WRITE:0] & sel_q) == sel_q)
  `UB_ASSERT(a_sel_no_phase_write, phase_write_q |-> !sel_active_i)
  `UB_ASSERT(a_sel_drive_tagged, valid_o |-> sel_o == $past(sel_active_i, LATENCY))
  `UB_ASSERT(a_sel_drive_phase, valid_o && sel_o |-> drive_o.phase == $past(sel_phase_i, 2))
  `UB_ASSERT(a_switch_stops_frames, $past(switch_i) |-> run_q[AMP_WRITE:1] == '0)
  `UB_COVER(c_sel_drive, valid_o && sel_o)

endmodule
