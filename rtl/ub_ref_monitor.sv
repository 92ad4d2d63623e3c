// Reference power monitor that declares loss and return and drives hold
module ub_ref_monitor
  import ub_pkg::*;
(
  input  logic              clk_i,
  input  logic              rst_ni,
  input  ctrl_bank_t        ctrl_i,
  input  logic       [31:0] power_i,
  input  logic              power_valid_i,    // power_i shows a new frame in this clock
  output logic              present_o,
  output logic              absent_o,         // loop filter freeze while the PLL is enabled
  output logic              hold_o,
  output logic              loss_o,           // one clock, present_o falls at its edge
  output logic              return_o,         // one clock, present_o rises after a loss
  output logic       [31:0] dropout_count_o
);

`include "ub_assert.svh"

  localparam int unsigned RUN_W = 16;  // MON_DEBOUNCE
  localparam int unsigned COUNT_W = 32;  // DROPOUT_COUNT

  // FRAME DECISION
  logic             below;
  logic             above;
  logic [RUN_W-1:0] debounce;
  logic             run_done;
  logic             arrive;
  logic             lost_q;   // a loss was declared since reset
  logic             armed_q;  // present in some clock since the PLL was last enabled
  logic [RUN_W-1:0] run_q;
  logic             present_q;
  logic [COUNT_W-1:0] count_q;

  assign below    = power_i < ctrl_i.mon_low;
  assign above    = power_i > ctrl_i.mon_high;
  assign debounce = (ctrl_i.mon_debounce == '0) ? RUN_W'(1) : ctrl_i.mon_debounce;
  // The run counts the frame in hand, so it is compared one short of the debounce.
  assign run_done = run_q >= debounce - RUN_W'(1);
  // A power above MON_HIGH is never a loss, so thresholds set the wrong way round
  // lose their hysteresis but cannot cycle between loss and return.
  assign loss_o   = power_valid_i && present_q && below && !above;
  assign arrive   = power_valid_i && !present_q && above && run_done;
  // The reference that first arrives after reset was never lost, so it is not a return.
  assign return_o = arrive && lost_q;

  // HOLD ARMING
  // Until the reference has been seen with the PLL enabled, an absence only freezes the loop
  // filter. Hold would defer the first word, and without it the reference never shows.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
    end else if (!ctrl_i.pll_enable) begin
      armed_q <= 1'b0;
    end else if (present_q) begin
      armed_q <= 1'b1;
    end
  end

  // PRESENCE AND COUNTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_q <= 1'b0;
      lost_q    <= 1'b0;
      run_q     <= '0;
      count_q   <= '0;
    end else if (power_valid_i) begin
      if (loss_o) begin
        present_q <= 1'b0;
        lost_q    <= 1'b1;
        if (count_q != '1) begin
          count_q <= count_q + 1'b1;
        end
      end
      if (arrive) begin
        present_q <= 1'b1;
      end
      if (present_q || !above || arrive) begin
        run_q <= '0;
      end else if (run_q != '1) begin
        run_q <= run_q + 1'b1;
      end
    end
  end

  assign present_o       = present_q;
  assign absent_o        = !present_q;
  assign hold_o          = !present_q && ctrl_i.pll_enable && armed_q;
  assign dropout_count_o = count_q;

  // ASSERTIONS
  `UB_ASSERT_KNOWN(a_power_valid_known, power_valid_i)
  `UB_ASSERT(a_events_exclusive, !(loss_o && return_o))
  `UB_ASSERT(a_no_loss_above_high, loss_o |-> power_i <= ctrl_i.mon_high)
  `UB_ASSERT(a_loss_falls, loss_o |=> !present_o)
  `UB_ASSERT(a_return_rises, return_o |=> present_o)
  `UB_ASSERT(a_return_after_loss, return_o |-> lost_q && (count_q != '0))
  `UB_ASSERT(a_present_changes_on_event, $changed(present_o) |-> $past(loss_o || arrive))
  `UB_RESET_AGE(reset_age)
  `UB_ASSERT(a_count_on_loss, (reset_age != '0) && $changed(count_q) |->
             $past(loss_o) && count_q == $past(count_q) + 1'b1)
  `UB_ASSERT(a_run_only_while_absent, present_q |-> run_q == '0)
  `UB_ASSERT(a_hold_needs_enable, hold_o |-> ctrl_i.pll_enable && !present_o && armed_q)
  `UB_ASSERT(a_armed_by_presence, $rose(armed_q) |-> $past(present_q && ctrl_i.pll_enable))
  `UB_COVER(c_loss, loss_o)
  `UB_COVER(c_return, return_o)
  `UB_COVER(c_first_arrival, arrive && !lost_q)
  `UB_COVER(c_absent_unarmed, !present_q && ctrl_i.pll_enable && !armed_q)
  `UB_COVER(c_inverted_no_loss, power_valid_i && present_q && below && above)
  `UB_COVER(c_debounce_broken, power_valid_i && !present_q && !above && run_q != '0)

endmodule
