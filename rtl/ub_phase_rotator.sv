// Global phase rotator stepping the base accumulator at slot boundaries
module ub_phase_rotator
  import ub_pkg::*;
#(
  parameter int unsigned PHASE_WIDTH = ACC_W,
  parameter int unsigned STEP_SHIFT  = 16  // ROT_STEP unit in base-phase LSB, as a shift
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    start_i,      // last clock of a slot, a move starts at its edge
  input  logic [            31:0] step_i,
  input  logic signed [     15:0] count_i,
  input  logic [            15:0] interval_i,
  input  logic                    advance_i,    // last clock of a slot, the move may run at its edge
  output logic                    step_due_o,   // the next advance applies a step
  output logic                    negative_o,   // latched step direction
  output logic [PHASE_WIDTH-1:0]  magnitude_o,  // latched step size in base-phase LSB
  output rot_status_t             status_o,
  output logic                    done_o        // one clock, its edge applies the last step
);

`include "ub_assert.svh"

  localparam int unsigned SCALED_W = 32 + STEP_SHIFT;

  logic                   busy_q;
  logic [15:0]            remaining_q;
  logic [15:0]            interval_q;
  logic [15:0]            elapsed_q;  // slots since the last step or the start
  logic                   negative_q;
  logic [PHASE_WIDTH-1:0] magnitude_q;

  logic [15:0]            interval_start;
  logic [15:0]            count_magnitude;
  logic [SCALED_W-1:0]    step_scaled;
  logic                   step_now;

  assign interval_start  = (interval_i == '0) ? 16'd1 : interval_i;
  assign count_magnitude = count_i[15] ? 16'(-count_i) : 16'(count_i);
  assign step_scaled     = SCALED_W'(step_i) << STEP_SHIFT;
  assign step_due_o      = busy_q && (elapsed_q + 16'd1 >= interval_q);
  assign step_now        = advance_i && step_due_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      remaining_q <= '0;
      interval_q  <= 16'd1;
      elapsed_q   <= '0;
      negative_q  <= 1'b0;
      magnitude_q <= '0;
    end else if (start_i && !busy_q) begin
      busy_q      <= (count_magnitude != '0);
      remaining_q <= count_magnitude;
      interval_q  <= interval_start;
      elapsed_q   <= '0;
      negative_q  <= count_i[15];
      magnitude_q <= PHASE_WIDTH'(step_scaled);
    end else if (step_now) begin
      busy_q      <= (remaining_q != 16'd1);
      remaining_q <= remaining_q - 16'd1;
      elapsed_q   <= '0;
    end else if (advance_i && busy_q) begin
      elapsed_q <= elapsed_q + 16'd1;
    end
  end

  assign negative_o         = negative_q;
  assign magnitude_o        = magnitude_q;
  assign status_o.busy      = busy_q;
  assign status_o.remaining = remaining_q;
  assign done_o             = (step_now && (remaining_q == 16'd1)) ||
                              (start_i && !busy_q && (count_magnitude == '0));

  // ASSERTIONS
  `UB_ASSERT(a_busy_has_steps, busy_q |-> (remaining_q != '0))
  `UB_ASSERT(a_idle_no_steps, !busy_q |-> (remaining_q == '0))
  `UB_ASSERT(a_no_start_while_busy, (start_i && busy_q) |=> $stable(magnitude_q))
  `UB_ASSERT(a_elapsed_below_interval, busy_q |-> (elapsed_q < interval_q))
  `UB_ASSERT(a_paused_holds, (!advance_i && !start_i) |=> $stable(remaining_q) && $stable(elapsed_q))

endmodule
