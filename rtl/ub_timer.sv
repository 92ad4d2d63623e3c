// Free-running frame, slot and timestamp counter
module ub_timer
  import ub_pkg::*;
(
  input  logic    clk_i,
  input  logic    rst_ni,
  output timing_t timing_o,
  output timing_t loop_timing_o  // timing of the clock before
);

`include "ub_assert.svh"

  logic [63:0] count_q;
  logic [63:0] loop_count_q;

  // The loop copy resets to all ones, so clock 0 shows frame phase 3 and slot phase 15
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q      <= '0;
      loop_count_q <= '1;
    end else begin
      count_q      <= count_q + 64'd1;
      loop_count_q <= count_q;
    end
  end

  assign timing_o.timestamp   = count_q;
  assign timing_o.slot_phase  = count_q[3:0];
  assign timing_o.frame_phase = count_q[1:0];
  assign timing_o.frame_last  = &count_q[1:0];
  assign timing_o.slot_last   = &count_q[3:0];

  assign loop_timing_o.timestamp   = loop_count_q;
  assign loop_timing_o.slot_phase  = loop_count_q[3:0];
  assign loop_timing_o.frame_phase = loop_count_q[1:0];
  assign loop_timing_o.frame_last  = &loop_count_q[1:0];
  assign loop_timing_o.slot_last   = &loop_count_q[3:0];

  // ASSERTIONS
  `UB_ASSERT(a_count_steps, $past(rst_ni) |-> count_q == $past(count_q) + 64'd1)
  `UB_ASSERT(a_slot_holds_frame, timing_o.slot_last |-> timing_o.frame_last)
  `UB_ASSERT(a_loop_one_behind, loop_count_q == count_q - 64'd1)
  `UB_ASSERT(a_loop_frame_phase, loop_timing_o.frame_phase == timing_o.frame_phase - 2'd1)
  `UB_ASSERT(a_loop_slot_holds_frame, loop_timing_o.slot_last |-> loop_timing_o.frame_last)
  `UB_ASSERT(a_loop_frame_last, loop_timing_o.frame_last == (timing_o.frame_phase == 2'd0))

endmodule
