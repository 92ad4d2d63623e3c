// Assertion macros shared by every module
`ifndef UB_ASSERT_SVH
`define UB_ASSERT_SVH

// Synthesis and the formal flow define UB_NO_ASSERT or SYNTHESIS and see none of these.
`ifdef SYNTHESIS
`define UB_NO_ASSERT
`endif

`ifndef UB_NO_ASSERT

// Concurrent property, disabled while reset is asserted
`define UB_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Property checked once when the register leaves an unknown state after reset
`define UB_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"sig`");

// Clocks since reset release, saturating at 31. An assertion that looks back
// N clocks checks (name >= N), because a short reset in between would make
// $past(rst_ni, N) alone pass over it.
`define UB_RESET_AGE(name, clk = clk_i, rst_n = rst_ni) \
  logic [4:0] name; \
  always_ff @(posedge clk or negedge rst_n) begin \
    if (!(rst_n)) begin \
      name <= '0; \
    end else if (name != 5'd31) begin \
      name <= name + 5'd1; \
    end \
  end

// Cover point
`define UB_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

// Elaboration-time check
`define UB_STATIC_ASSERT(name, cond) \
  if (!(cond)) begin : name \
    $error("%m: static check %s failed", `"name`"); \
  end

`else

`define UB_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define UB_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define UB_RESET_AGE(name, clk = clk_i, rst_n = rst_ni)
`define UB_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define UB_STATIC_ASSERT(name, cond) \
  if (!(cond)) begin : name \
    $error("%m: static check %s failed", `"name`"); \
  end

`endif

`endif
