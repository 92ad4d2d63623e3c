// Free-running frame, slot and timestamp counter
module ub_timer
  import ub_pkg::*;
(
  input  logic    clk_i,
  input  logic    rst_ni,
  output timing_t timing_o
);

`include "ub_assert.svh"

  logic [63:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + 64'd1;
    end
  end

  assign timing_o.timestamp   = count_q;
  assign timing_o.slot_phase  = count_q[3:0];
  assign timing_o.frame_phase = count_q[1:0];
  assign timing_o.frame_last  = &count_q[1:0];
  assign timing_o.slot_last   = &count_q[3:0];

  // ASSERTIONS
  `UB_ASSERT(a_count_steps, $past(rst_ni) |-> count_q == $past(count_q) + 64'd1)
  `UB_ASSERT(a_slot_holds_frame, timing_o.slot_last |-> timing_o.frame_last)

endmodule
