// I/Q proportional-integral loop with complex gains and anti-windup
module ub_ctrl_iq
  import ub_pkg::*;
(
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic                        trip_i,
  input  logic                        active_i,        // I/Q mode selected
  input  logic                        switch_i,        // first clock of a new mode or role
  input  logic        [          1:0] phase_i,         // frame phase, from a register
  input  iq_t                         setpoint_i,
  input  iq_t                         cav_iq_i,
  input  logic                        cav_iq_valid_i,
  input  logic signed [   GAIN_W-1:0] kp_re_i,
  input  logic signed [   GAIN_W-1:0] kp_im_i,
  input  logic signed [   GAIN_W-1:0] ki_re_i,
  input  logic signed [   GAIN_W-1:0] ki_im_i,
  input  logic        [     IQ_W-2:0] int_limit_i,
  input  logic        [     IQ_W-2:0] out_limit_i,
  input  iq_t                         load_i,          // taken while the mode is not selected
  input  ff_value_t                   ff_value_i,      // frame m in clocks 4m + 24 to 4m + 27
  input  logic                        ff_stop_i,       // no table value from the next clock
  output logic signed [   GAIN_W-1:0] gain_a_o,        // operands of the shared multiplies
  output logic signed [       IQ_W:0] value_a_o,
  output logic signed [   GAIN_W-1:0] gain_b_o,
  output logic signed [       IQ_W:0] value_b_o,
  input  logic signed [GAIN_W+IQ_W:0] product_a_i,     // three edges after the operands
  input  logic signed [GAIN_W+IQ_W:0] product_b_i,
  output iq_t                         drive_o,
  output logic                        valid_o,
  output ff_error_t                   error_o,
  output logic                        error_valid_o,
  output ff_clamp_t                   clamp_o          // with valid_o
);

`include "ub_assert.svh"

  // The error of a frame is registered at the end of phase 3 and multiplied
  // in the four phases after it: Kp e and Ki e for I, then for Q. I and Q
  // then pass one shared term, sum, clamp and integrator path two clocks apart.
  localparam logic [1:0] CAV_PHASE = 2'd3;
  localparam int unsigned LATENCY = 9;
  localparam int unsigned I_WRITE = 7;  // run flag of the I integrator write
  localparam int unsigned Q_WRITE = 9;

  localparam int unsigned ERROR_W = IQ_W + 1;
  localparam int unsigned PRODUCT_W = GAIN_W + ERROR_W;
  localparam int unsigned TERM_W = PRODUCT_W + 1;
  localparam int unsigned KP_FRAC_W = 10;
  localparam int unsigned FRAC_W = 16;  // integrator fraction, exact for Ki e
  localparam int unsigned INT_W = IQ_W + FRAC_W;  // integrator, biased by half an LSB
  localparam int unsigned RAW_W = TERM_W + FRAC_W - KP_FRAC_W + 1;
  localparam int unsigned SUM_W = TERM_W + 1;
  localparam int unsigned FF_SHIFT = FRAC_W - FF_FRAC_W;  // table LSB to integrator LSB
  localparam logic [FRAC_W-1:0] HALF = FRAC_W'(2 ** (FRAC_W - 1));

  // FRAME PIPELINE FLAGS
  // A frame runs when it enters in I/Q mode, and a trip stops every frame
  // in flight, so none updates an integrator or presents a drive from data
  // older than a re-arm. A switch within I/Q mode falls in the clock of an I
  // write, which the load replaces, and that frame read its Q integrator
  // before the load, so its Q write is dropped too.
  logic [Q_WRITE:0] run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
    end else if (trip_i) begin
      run_q <= '0;
    end else begin
      run_q <= {run_q[Q_WRITE-1:I_WRITE+1], run_q[I_WRITE] && !switch_i, run_q[I_WRITE-1:0],
                cav_iq_valid_i && active_i};
    end
  end

  // ERROR
  // The I part subtracts the products of e_q, so e_q is also kept negated for
  // them and the term needs no subtract. Neither component reaches -2^18, so
  // the negation is exact.
  ff_error_t                 error_q;
  logic signed [ERROR_W-1:0] q_negated_q;
  logic                      error_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q       <= '0;
      q_negated_q   <= '0;
      error_valid_q <= 1'b0;
    end else begin
      error_valid_q <= cav_iq_valid_i;
      if (cav_iq_valid_i) begin
        error_q.i   <= ERROR_W'(setpoint_i.i) - ERROR_W'(cav_iq_i.i);
        error_q.q   <= ERROR_W'(setpoint_i.q) - ERROR_W'(cav_iq_i.q);
        q_negated_q <= ERROR_W'(cav_iq_i.q) - ERROR_W'(setpoint_i.q);
      end
    end
  end

  assign error_o       = error_q;
  assign error_valid_o = error_valid_q;

  // BANK OF A FRAME
  // A bank lands in phase 3, the clock that reads a measurement, and the frame
  // of that measurement is the first to use it. The frame before still clamps
  // after the landing, so its output limit passes to a second copy in phase 0.
  logic signed [GAIN_W-1:0] ki_re_q;
  logic signed [GAIN_W-1:0] ki_im_q;
  logic        [  IQ_W-2:0] frame_out_limit_q;  // taken with the Ki copy
  logic        [  IQ_W-2:0] out_limit_q;        // a frame later, for the clamps

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ki_re_q           <= '0;
      ki_im_q           <= '0;
      frame_out_limit_q <= '0;
      out_limit_q       <= '0;
    end else if (phase_i == 2'd0) begin
      ki_re_q           <= ki_re_i;
      ki_im_q           <= ki_im_i;
      frame_out_limit_q <= out_limit_i;
      out_limit_q       <= frame_out_limit_q;
    end
  end

  // MULTIPLY OPERANDS
  // Phases 0 and 1 take Kp and Ki against (e_i, -e_q), phases 2 and 3 against (e_q, e_i)
  assign gain_a_o  = phase_i[0] ? ki_re_q : kp_re_i;
  assign gain_b_o  = phase_i[0] ? ki_im_q : kp_im_i;
  assign value_a_o = phase_i[1] ? error_q.q : error_q.i;
  assign value_b_o = phase_i[1] ? error_q.i : q_negated_q;

  // TERM
  // The products of phases 0 and 1 arrive in phases 3 and 0 and are the I
  // parts, the others the Q parts. The upper half is registered without the
  // carry of the lower half, which the raw sum takes as one more bit and the
  // gating adds in the next clock, because the whole-build netlist built the
  // full add as one ripple chain that missed the clock. The upper half of
  // each product stays under 2^15 in size, so their sum never wraps.
  localparam int unsigned TERM_LOW_W = TERM_W / 2;
  localparam int unsigned TERM_HIGH_W = TERM_W - TERM_LOW_W;

  logic        [     TERM_W-1:0] addend_a;
  logic        [     TERM_W-1:0] addend_b;
  logic        [   TERM_LOW_W:0] term_low;
  logic        [ TERM_LOW_W-1:0] term_low_q;
  logic                          term_carry_q;
  logic signed [TERM_HIGH_W-1:0] term_high_q;  // without the carry of the lower half
  logic signed [     TERM_W-1:0] term_split;
  logic signed [     TERM_W-1:0] term;

  assign addend_a = TERM_W'(product_a_i);
  assign addend_b = TERM_W'(product_b_i);
  assign term_low = {1'b0, addend_a[TERM_LOW_W-1:0]} + {1'b0, addend_b[TERM_LOW_W-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_low_q   <= '0;
      term_carry_q <= 1'b0;
      term_high_q  <= '0;
    end else begin
      term_low_q   <= term_low[TERM_LOW_W-1:0];
      term_carry_q <= term_low[TERM_LOW_W];
      term_high_q  <= addend_a[TERM_W-1:TERM_LOW_W] + addend_b[TERM_W-1:TERM_LOW_W];
    end
  end

  assign term_split = {term_high_q, term_low_q};
  assign term       = {term_high_q + TERM_HIGH_W'(term_carry_q), term_low_q};

  // INTEGRATOR ADD
  // The term holds the proportional part of I in phase 0 and of Q in phase 2.
  // The integrator of the coming phase is chosen from the next state of both,
  // so the add starts from registers and sees a write of the clock before.
  // The table component is taken the same way. The table value of a frame
  // holds from phase 3 to phase 2, so I is taken at the edge ending phase 3
  // and Q at the edge ending phase 1. A stopping pulse zeroes the table value
  // at any edge, so the component is dropped in a clock that can stop a
  // pulse, and the sum never takes a value that the table has withdrawn.
  logic signed [INT_W-1:0] integrator_q      [2];
  logic signed [INT_W-1:0] integrator_d      [2];
  logic                    next_q_part;
  logic signed [INT_W-1:0] raw_integrator_q;
  logic signed [INT_W-1:0] held_integrator_q;
  logic signed [ FF_W-1:0] raw_table_q;
  logic signed [RAW_W-1:0] raw_q;

  // bit 1 of the next phase
  assign next_q_part = phase_i[1] ^ phase_i[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_integrator_q <= $signed(INT_W'(HALF));
      raw_table_q      <= '0;
    end else begin
      raw_integrator_q <= next_q_part ? integrator_d[1] : integrator_d[0];
      if (ff_stop_i || trip_i || !active_i) begin
        raw_table_q <= '0;
      end else begin
        raw_table_q <= next_q_part ? ff_value_i.q : ff_value_i.i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_q             <= '0;
      held_integrator_q <= '0;
    end else begin
      raw_q             <= (RAW_W'(term_split) <<< (FRAC_W - KP_FRAC_W))
                         + (RAW_W'(term_carry_q) <<< (TERM_LOW_W + FRAC_W - KP_FRAC_W))
                         + RAW_W'(raw_integrator_q) + (RAW_W'(raw_table_q) <<< FF_SHIFT);
      held_integrator_q <= raw_integrator_q;
    end
  end

  // OUTPUT CLAMP
  // In phases 1 and 3 the raw sum and the term hold the drive and the increment
  // of one component. The integrator and the sum carry half an LSB, so the
  // clamp bounds carry it too.
  logic signed [ IQ_W-1:0] drive;
  logic                    above;
  logic                    below;
  logic signed [ IQ_W-1:0] out_limit;
  logic signed [RAW_W-1:0] out_bound;
  logic signed [RAW_W-1:0] raw_lifted;

  assign out_limit  = $signed({1'b0, out_limit_q});
  assign out_bound  = $signed(RAW_W'({out_limit_q, HALF}));
  assign raw_lifted = raw_q + $signed(RAW_W'({out_limit_q, FRAC_W'(0)}));
  assign above      = raw_q > out_bound;
  assign below      = raw_lifted < $signed(RAW_W'(HALF));

  always_comb begin
    if (above) begin
      drive = out_limit;
    end else if (below) begin
      drive = -out_limit;
    end else begin
      drive = raw_q[FRAC_W+:IQ_W];
    end
  end

  logic signed [IQ_W-1:0] drive_i_q;
  logic                   above_i_q;
  logic                   below_i_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drive_i_q <= '0;
      above_i_q <= 1'b0;
      below_i_q <= 1'b0;
      drive_o   <= '0;
      clamp_o   <= '0;
      valid_o   <= 1'b0;
    end else begin
      valid_o <= run_q[I_WRITE] && !trip_i;
      if (phase_i == 2'd1) begin
        drive_i_q <= drive;
        above_i_q <= above;
        below_i_q <= below;
      end
      if (trip_i) begin
        drive_o <= '0;
        clamp_o <= '0;
      end else if (phase_i == 2'd3) begin
        drive_o.i      <= drive_i_q;
        drive_o.q      <= drive;
        clamp_o.i_high <= above_i_q;
        clamp_o.i_low  <= below_i_q;
        clamp_o.q_high <= above;
        clamp_o.q_low  <= below;
      end
    end
  end

  // INTEGRATOR UPDATE
  // Anti-windup drops an increment that pushes a clamped component further out.
  // The increment is gated in the clamp clock, so the integrator add starts
  // from a register.
  logic signed [TERM_W-1:0] gated;
  logic signed [TERM_W-1:0] gated_q;
  logic signed [ SUM_W-1:0] sum_q;
  logic signed [ SUM_W-1:0] sum_lifted;
  logic        [  IQ_W-2:0] frame_int_limit_q;
  logic        [  IQ_W-2:0] int_limit_q;
  logic signed [ INT_W-1:0] int_bound;
  logic signed [ INT_W-1:0] int_floor;
  logic signed [ INT_W-1:0] integrator_next;
  logic signed [  IQ_W-1:0] int_limit;

  always_comb begin
    gated = term;
    if (above && !term[TERM_W-1] && term != '0) begin
      gated = '0;
    end
    if (below && term[TERM_W-1]) begin
      gated = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gated_q <= '0;
      sum_q   <= '0;
    end else begin
      gated_q <= gated;
      sum_q   <= SUM_W'(held_integrator_q) + SUM_W'(gated_q);
    end
  end

  // A frame writes its integrators eight and ten clocks after its measurement,
  // past the next landing, so the limit taken in phase 2 waits a frame in a
  // second copy and both components are clamped to it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_int_limit_q <= '0;
      int_limit_q       <= '0;
    end else if (phase_i == 2'd2) begin
      frame_int_limit_q <= int_limit_i;
      int_limit_q       <= frame_int_limit_q;
    end
  end

  assign int_limit  = $signed({1'b0, int_limit_q});
  assign int_bound  = $signed({1'b0, int_limit_q, HALF});
  assign int_floor  = $signed({-int_limit, HALF});
  assign sum_lifted = sum_q + $signed(SUM_W'({int_limit_q, FRAC_W'(0)}));

  always_comb begin
    if (sum_q > SUM_W'(int_bound)) begin
      integrator_next = int_bound;
    end else if (sum_lifted < $signed(SUM_W'(HALF))) begin
      integrator_next = int_floor;
    end else begin
      integrator_next = INT_W'(sum_q);
    end
  end

  // Trip wins over the bumpless load, and the load over an update. A change of
  // the follower role loads as a switch into the same mode does. A switch that
  // keeps I/Q mode comes while the frame of its I write is in flight, and that
  // frame's drive, presented at the next edge, is the last before the load, so
  // the load takes it instead of the drive already presented.
  logic [1:0] write;
  iq_t        switch_load;

  assign write[0] = run_q[I_WRITE];
  assign write[1] = run_q[Q_WRITE];

  always_comb begin
    switch_load = load_i;
    if (active_i && run_q[I_WRITE]) begin
      switch_load.i = drive_i_q;
      switch_load.q = drive;
    end
  end

  for (genvar part = 0; part < 2; part++) begin : g_integrator
    logic signed [INT_W-1:0] integrator_load;

    assign integrator_load = (part == 0) ? $signed({switch_load.i, HALF})
                                         : $signed({switch_load.q, HALF});

    always_comb begin
      integrator_d[part] = integrator_q[part];
      if (trip_i) begin
        integrator_d[part] = $signed(INT_W'(HALF));
      end else if (!active_i || switch_i) begin
        integrator_d[part] = integrator_load;
      end else if (write[part]) begin
        integrator_d[part] = integrator_next;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        integrator_q[part] <= $signed(INT_W'(HALF));
      end else begin
        integrator_q[part] <= integrator_d[part];
      end
    end
  end

  // ASSERTIONS
  `UB_ASSERT_KNOWN(a_valid_known, cav_iq_valid_i)
  `UB_ASSERT(a_input_known, cav_iq_valid_i |-> !$isunknown(cav_iq_i) && !$isunknown(setpoint_i))
  `UB_ASSERT(a_cav_phase, cav_iq_valid_i |-> phase_i == CAV_PHASE)
  `UB_ASSERT(a_one_frame_apart, cav_iq_valid_i |-> !$past(cav_iq_valid_i, 1) && !$past
                                (cav_iq_valid_i, 2) && !$past(cav_iq_valid_i, 3))
  `UB_ASSERT(a_drive_clamped, valid_o |-> drive_o.i <= $past(out_limit) && drive_o.i >= -$past
                              (out_limit) && drive_o.q <= $past(out_limit) && drive_o.q >= -$past
                              (out_limit))
  `UB_ASSERT(a_trip_clears_integrator,
             $past(trip_i) |-> integrator_q[0] == INT_W'(HALF) && integrator_q[1] == INT_W'(HALF))
  `UB_ASSERT(a_trip_drops_drive, $past(trip_i) |-> !valid_o)
  `UB_ASSERT(a_one_write, !(write[0] && write[1]))
  `UB_ASSERT(a_switch_loads, $past(switch_i && !trip_i)
                             |-> integrator_q[0] == $signed({$past(switch_load.i), HALF})
                             && integrator_q[1] == $signed({$past(switch_load.q), HALF}))
  `UB_ASSERT(a_switch_loads_next_drive, switch_i && active_i && run_q[I_WRITE] && !trip_i
                                        |=> drive_o == $past(switch_load))
  `UB_ASSERT(a_write_phases, (!write[0] || phase_i == 2'd3) && (!write[1] || phase_i == 2'd1))
  `UB_ASSERT(a_switch_in_i_write_phase, switch_i |-> phase_i == 2'd3)
  `UB_ASSERT(a_switch_q_load_kept, switch_i && active_i && !trip_i ##1 active_i && !trip_i
                                   ##1 active_i && !trip_i
                                   |=> integrator_q[1] == $signed({$past(switch_load.q, 3), HALF}))
  `UB_ASSERT(a_valid_latency, valid_o |-> $past(cav_iq_valid_i, LATENCY))
  `UB_ASSERT(a_phase_steps, $past(rst_ni) |-> phase_i == $past(phase_i) + 2'd1)
  `UB_ASSERT(a_raw_integrator, raw_integrator_q == (phase_i[1] ? integrator_q[1] : integrator_q[0]))

  // Limits of the frame whose clamps and writes fall in this clock, taken in the
  // two clocks after its measurement
  `UB_RESET_AGE(reset_age)
  `UB_ASSERT(a_clamp_i_limit, reset_age >= 5'd8 && phase_i == 2'd1
                              |-> out_limit_q == $past(out_limit_i, 5))
  `UB_ASSERT(a_clamp_q_limit, reset_age >= 5'd8 && phase_i == 2'd3
                              |-> out_limit_q == $past(out_limit_i, 7))
  `UB_ASSERT(a_write_i_limit, reset_age >= 5'd8 && phase_i == 2'd3
                              |-> int_limit_q == $past(int_limit_i, 5))
  `UB_ASSERT(a_write_q_limit, reset_age >= 5'd8 && phase_i == 2'd1
                              |-> int_limit_q == $past(int_limit_i, 7))

  `UB_ASSERT(a_term_sum, reset_age >= 5'd1
                         |-> term == TERM_W'($past(product_a_i)) + TERM_W'($past(product_b_i)))
  `UB_ASSERT(a_term_split, RAW_W'(term_split) + (RAW_W'(term_carry_q) <<< TERM_LOW_W)
                           == RAW_W'(term))
  `UB_ASSERT(a_q_negated, q_negated_q == -error_q.q)
  `UB_STATIC_ASSERT(s_error_width, FF_ERROR_W == ERROR_W)
  `UB_STATIC_ASSERT(s_table_fraction, FF_FRAC_W <= FRAC_W)
  `UB_STATIC_ASSERT(s_table_fits, FF_W + FF_SHIFT < RAW_W)

  // The sum takes the table value of its own clock. Outside the edge that
  // ends phase 2 the value can only fall to zero. In pulsed operation the
  // table plays on through frames in which the loop is held, and the sum then
  // takes no table value.
  `UB_ASSERT(a_table_steady, phase_i != 2'd3 && $changed(ff_value_i) |-> ff_value_i == '0)
  `UB_ASSERT(a_table_i_in_sum, phase_i == 2'd0
                               |-> raw_table_q == ($past(trip_i || !active_i) ? '0 : ff_value_i.i))
  `UB_ASSERT(a_table_q_in_sum, phase_i == 2'd2
                               |-> raw_table_q == ($past(trip_i || !active_i) ? '0 : ff_value_i.q))

  // Loop error, once per frame at phase 0
  `UB_ASSERT_KNOWN(a_error_valid_known, error_valid_o)
  `UB_ASSERT(a_error_phase, error_valid_o |-> phase_i == 2'd0)
  `UB_ASSERT(a_error_after_input, error_valid_o == $past(cav_iq_valid_i))
  `UB_ASSERT(a_error_one_clock, error_valid_o |=> !error_valid_o)

  // Clamp flags agree with the clamp of the same sum
  `UB_ASSERT(a_clamp_one_side, !(above && below))
  `UB_ASSERT(a_clamp_high_limits, above |-> drive == out_limit)
  `UB_ASSERT(a_clamp_low_limits, below |-> drive == -out_limit)
  `UB_ASSERT(a_clamp_with_drive, valid_o |-> clamp_o.q_high == $past(above)
                                 && clamp_o.q_low == $past(below)
                                 && clamp_o.i_high == $past(above, 3)
                                 && clamp_o.i_low == $past(below, 3))
  `UB_COVER(c_table_in_sum, valid_o && raw_table_q != '0)
  `UB_COVER(c_clamp_high, valid_o && clamp_o.i_high)
  `UB_COVER(c_clamp_low, valid_o && clamp_o.q_low)

endmodule
