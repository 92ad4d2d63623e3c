// Setpoint amplitude and phase moved towards the target once per frame
module ub_setpoint_ramp
  import ub_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  timing_t               timing_i,
  input  logic                  trip_i,
  input  polar_t                target_i,
  input  logic    [  AMP_W-1:0] amp_step_i,          // 0 follows the target at once
  input  logic    [PHASE_W-1:0] phase_step_i,
  input  logic                  phase_hold_i,        // the phase takes no step
  input  logic                  phase_load_i,        // and is loaded instead, in the step clock
  input  logic    [PHASE_W-1:0] phase_load_value_i,
  input  logic                  playing_i,           // a segment of a pulse plays
  input  pulse_setpoint_t       segment_i,           // its targets and steps
  output polar_t                ramp_o,
  output logic                  update_o,            // ramp_o changed at the edge before this clock
  output logic                  amp_settled_o        // ramp_o.amp was target_i.amp a clock ago
);

`include "ub_assert.svh"

  localparam int unsigned AMP_DIFF_W = AMP_W + 1;
  localparam int unsigned CLAMP_W = AMP_W + 2;

  // One step takes three clocks of the frame
  localparam logic [1:0] DIFF_PHASE = 2'd0;
  localparam logic [1:0] CLAMP_PHASE = 2'd1;
  localparam logic [1:0] APPLY_PHASE = 2'd2;

  logic signed [AMP_DIFF_W-1:0] amp_diff_q;
  logic signed [   PHASE_W-1:0] phase_diff_q;
  logic signed [AMP_DIFF_W-1:0] amp_move_q;
  logic signed [   PHASE_W-1:0] phase_move_q;
  polar_t                       ramp_q;
  logic                         update_q;

  // SOURCE
  // A frame takes the targets and steps of the segment that plays in its
  // first clock, and the bank's when none plays. The choice is kept for the
  // clamp, so a pulse that stops later in the frame cannot mix two sources.
  logic               from_segment_q;
  polar_t             target;
  logic [  AMP_W-1:0] amp_step;
  logic [PHASE_W-1:0] phase_step;

  assign target     = playing_i ? segment_i.target : target_i;
  assign amp_step   = from_segment_q ? segment_i.amp_step : amp_step_i;
  assign phase_step = from_segment_q ? segment_i.phase_step : phase_step_i;

  // DIFFERENCE
  // The phase difference wraps into [-2^17, 2^17), so half a turn moves negative
  logic signed [AMP_DIFF_W-1:0] amp_diff;
  logic signed [   PHASE_W-1:0] phase_diff;

  assign amp_diff   = $signed({1'b0, target.amp}) - $signed({1'b0, ramp_q.amp});
  assign phase_diff = $signed(target.phase - ramp_q.phase);

  // CLAMP
  logic signed [CLAMP_W-1:0] amp_limit;
  logic signed [CLAMP_W-1:0] phase_limit;
  logic signed [CLAMP_W-1:0] amp_wide;
  logic signed [CLAMP_W-1:0] phase_wide;
  logic signed [AMP_DIFF_W-1:0] amp_move;
  logic signed [   PHASE_W-1:0] phase_move;

  assign amp_limit   = $signed(CLAMP_W'(amp_step));
  assign phase_limit = $signed(CLAMP_W'(phase_step));
  assign amp_wide    = CLAMP_W'(amp_diff_q);
  assign phase_wide  = CLAMP_W'(phase_diff_q);

  always_comb begin
    if (amp_step == '0) begin
      amp_move = amp_diff_q;
    end else if (amp_wide > amp_limit) begin
      amp_move = AMP_DIFF_W'(amp_limit);
    end else if (amp_wide < -amp_limit) begin
      amp_move = AMP_DIFF_W'(-amp_limit);
    end else begin
      amp_move = amp_diff_q;
    end
  end

  always_comb begin
    if (phase_step == '0) begin
      phase_move = phase_diff_q;
    end else if (phase_wide > phase_limit) begin
      phase_move = PHASE_W'(phase_limit);
    end else if (phase_wide < -phase_limit) begin
      phase_move = PHASE_W'(-phase_limit);
    end else begin
      phase_move = phase_diff_q;
    end
  end

  // STEP
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amp_diff_q     <= '0;
      phase_diff_q   <= '0;
      amp_move_q     <= '0;
      phase_move_q   <= '0;
      ramp_q         <= '0;
      update_q       <= 1'b0;
      from_segment_q <= 1'b0;
    end else if (trip_i) begin
      amp_diff_q     <= '0;
      phase_diff_q   <= '0;
      amp_move_q     <= '0;
      phase_move_q   <= '0;
      ramp_q         <= '0;
      update_q       <= 1'b0;
      from_segment_q <= 1'b0;
    end else begin
      update_q <= 1'b0;
      unique case (timing_i.frame_phase)
        DIFF_PHASE: begin
          amp_diff_q     <= amp_diff;
          phase_diff_q   <= phase_diff;
          from_segment_q <= playing_i;
        end
        CLAMP_PHASE: begin
          amp_move_q   <= amp_move;
          phase_move_q <= phase_move;
        end
        APPLY_PHASE: begin
          ramp_q.amp <= AMP_W'(AMP_DIFF_W'(ramp_q.amp) + amp_move_q);
          if (phase_load_i) begin
            ramp_q.phase <= phase_load_value_i;
          end else if (!phase_hold_i) begin
            ramp_q.phase <= ramp_q.phase + PHASE_W'(phase_move_q);
          end
          update_q <= 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  // SETTLED AMPLITUDE
  // Registered, so the fault manager takes it from a flop
  logic amp_settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amp_settled_q <= 1'b0;
    end else begin
      amp_settled_q <= ramp_q.amp == target_i.amp;
    end
  end

  assign ramp_o        = ramp_q;
  assign update_o      = update_q;
  assign amp_settled_o = amp_settled_q;

  // ASSERTIONS
  `UB_ASSERT_KNOWN(a_ramp_known, ramp_q)
  `UB_ASSERT(a_update_in_frame, update_q |-> timing_i.frame_phase == APPLY_PHASE + 2'd1)
  `UB_ASSERT(a_trip_zero, $past(trip_i) |-> ramp_q == '0)
  `UB_ASSERT(a_amp_step_bounded, update_q && amp_step != '0 && !$past(trip_i) && $stable
                                 (amp_step) |-> ramp_q.amp - $past(ramp_q.amp)
                                 <= amp_step || $past(ramp_q.amp) - ramp_q.amp <= amp_step)
  `UB_ASSERT(a_load_in_step_clock,
             phase_load_i |-> phase_hold_i && timing_i.frame_phase == APPLY_PHASE)
  `UB_ASSERT(a_phase_held, update_q && !$past(trip_i) && $past(phase_hold_i) && !$past
                           (phase_load_i) |-> $stable(ramp_q.phase))
  `UB_ASSERT(a_phase_loaded, update_q && !$past(trip_i) && $past(phase_load_i)
                             |-> ramp_q.phase == $past(phase_load_value_i))

  // The source is chosen in the first clock of a frame and holds to its step
  `UB_ASSERT(a_source_at_frame_start, $past(rst_ni) && from_segment_q != $past(from_segment_q)
                                      |-> $past(timing_i.frame_phase) == DIFF_PHASE
                                      || $past(trip_i))
  `UB_ASSERT(a_source_of_first_clock, $past(rst_ni) && $past(timing_i.frame_phase == DIFF_PHASE
                                      && !trip_i) |-> from_segment_q == $past(playing_i))
  `UB_ASSERT(a_segment_steady_in_step, from_segment_q && timing_i.frame_phase inside {CLAMP_PHASE,
                                       APPLY_PHASE} |-> $stable(segment_i))
  `UB_ASSERT(a_segment_target_taken, $past(rst_ni) && $past(timing_i.frame_phase == DIFF_PHASE
                                     && !trip_i && playing_i) |-> amp_diff_q == $signed(
                                     {1'b0, $past(segment_i.target.amp)}) - $signed(
                                     {1'b0, $past(ramp_q.amp)}))
  `UB_ASSERT(a_amp_settled, $past(rst_ni) |-> amp_settled_q == ($past(ramp_q.amp) == $past(
                            target_i.amp)))
  `UB_COVER(c_phase_load, phase_load_i)
  `UB_COVER(c_segment_step, update_q && from_segment_q)
  `UB_COVER(c_segment_zero_steps, update_q && from_segment_q && segment_i.amp_step == '0
                                  && segment_i.phase_step == '0)
  `UB_COVER(c_source_to_segment, $rose(from_segment_q))
  `UB_COVER(c_source_to_bank, $fell(from_segment_q) && !$past(trip_i))
  `UB_COVER(c_amp_settles, $rose(amp_settled_q) && !$past(trip_i))
  `UB_COVER(c_phase_half_turn, update_q && phase_diff_q == -$signed(PHASE_W'(2 ** (PHASE_W - 1)))
            && phase_step != '0)

endmodule
