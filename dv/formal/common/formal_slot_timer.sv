// Frame and slot timer with a short slot, for the proof harnesses
module formal_slot_timer
  import ub_pkg::*;
#(
  parameter int unsigned SLOT_LENGTH = 8
) (
  input  logic    clk_i,
  input  logic    rst_ni,
  output timing_t timing_o
);

  logic [3:0] slot_count_q;
  logic [1:0] frame_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_count_q  <= '0;
      frame_count_q <= '0;
    end else begin
      slot_count_q  <= (slot_count_q == 4'(SLOT_LENGTH - 1)) ? '0 : slot_count_q + 4'd1;
      frame_count_q <= frame_count_q + 2'd1;
    end
  end

  always_comb begin
    timing_o             = '0;
    timing_o.slot_phase  = slot_count_q;
    timing_o.slot_last   = (slot_count_q == 4'(SLOT_LENGTH - 1));
    timing_o.frame_phase = frame_count_q;
    timing_o.frame_last  = (frame_count_q == 2'd3);
  end

endmodule
