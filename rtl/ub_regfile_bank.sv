// Shadow and active copy of one register bank with its commit handshake
module ub_regfile_bank #(
  parameter int unsigned WIDTH = 8,
  parameter logic [WIDTH-1:0] RESET_VALUE = '0,
  // Bits that clear in the shadow at the copy edge and in the active bank one edge later
  parameter logic [WIDTH-1:0] SELF_CLEAR = '0
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             write_i,       // host write of the whole shadow
  input  logic [WIDTH-1:0] write_data_i,
  input  logic             request_i,     // COMMIT names this bank
  input  logic             boundary_i,    // the edge ending this clock may copy
  input  logic             refuse_i,      // drop the request without a copy
  output logic [WIDTH-1:0] shadow_o,
  output logic [WIDTH-1:0] active_o,
  output logic             pending_o,
  output logic             copy_o,        // the edge ending this clock copies
  output logic             writable_o,
  output logic             commit_o       // first clock showing the new active bank
);

`include "ub_assert.svh"

  logic [WIDTH-1:0] shadow_d;
  logic [WIDTH-1:0] shadow_q;
  logic [WIDTH-1:0] active_d;
  logic [WIDTH-1:0] active_q;
  logic             pending_d;
  logic             pending_q;
  logic             commit_q;
  logic             copy;
  logic             drop;
  logic             write_accept;

  // HANDSHAKE
  assign copy         = pending_q & boundary_i;
  assign drop         = pending_q & refuse_i & ~boundary_i;
  assign writable_o   = ~pending_q | copy;
  assign write_accept = write_i & writable_o;

  // A request while pending has no effect, so a COMMIT in the copy clock does not re-arm.
  always_comb begin
    if (pending_q) begin
      pending_d = ~(copy | drop);
    end else begin
      pending_d = request_i;
    end
  end

  // SHADOW AND ACTIVE
  always_comb begin
    shadow_d = shadow_q;
    if (write_accept) begin
      shadow_d = write_data_i;
    end else if (copy) begin
      shadow_d = shadow_q & ~SELF_CLEAR;
    end
  end

  always_comb begin
    active_d = active_q;
    if (copy) begin
      active_d = shadow_q;
    end else if (commit_q) begin
      active_d = active_q & ~SELF_CLEAR;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q  <= RESET_VALUE;
      active_q  <= RESET_VALUE;
      pending_q <= 1'b0;
      commit_q  <= 1'b0;
    end else begin
      shadow_q  <= shadow_d;
      active_q  <= active_d;
      pending_q <= pending_d;
      commit_q  <= copy;
    end
  end

  assign shadow_o  = shadow_q;
  assign active_o  = active_q;
  assign pending_o = pending_q;
  assign copy_o    = copy;
  assign commit_o  = commit_q;

  // ASSERTIONS
  // The same properties are proved on a small bank in the commit proof.
  `UB_ASSERT(a_copy_whole, $past(copy) |-> active_q == $past(shadow_q))
  `UB_ASSERT(a_only_at_copy, !$past(copy) |-> (active_q & ~SELF_CLEAR) == $past
                             (active_q & ~SELF_CLEAR))
  `UB_ASSERT(a_self_clear_after_commit, !$past(copy) && $past(commit_q)
                                        |-> (active_q & SELF_CLEAR) == '0)
  `UB_ASSERT(a_self_clear_stable, !$past(copy) && !$past(commit_q)
                                  |-> (active_q & SELF_CLEAR) == $past(active_q & SELF_CLEAR))
  `UB_ASSERT(a_copy_needs_pending, copy |-> pending_q)
  `UB_ASSERT(a_pending_from_request, pending_q && !$past(pending_q) |-> $past(request_i))
  `UB_ASSERT(a_request_sets_pending, !$past(pending_q) && $past(request_i) |-> pending_q)
  `UB_ASSERT(a_copy_clears_pending, $past(copy) |-> !pending_q)
  `UB_ASSERT(a_shadow_frozen, $past(pending_q) && !$past(copy) |-> shadow_q == $past(shadow_q))
  `UB_ASSERT(a_shadow_takes_write, $past(write_accept) |-> shadow_q == $past(write_data_i))
  `UB_ASSERT(a_shadow_self_clear, $past(copy) && !$past(write_accept)
                                  |-> (shadow_q & SELF_CLEAR) == '0)
  `UB_ASSERT(a_commit_strobe, commit_q == $past(copy))
  `UB_ASSERT_KNOWN(a_active_known, active_q)
  `UB_COVER(c_copy, copy)
  `UB_COVER(c_write_in_copy_clock, copy && write_i)
  `UB_COVER(c_drop, drop)

endmodule
