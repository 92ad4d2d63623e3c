module formal_regfile_bank #(
  parameter int unsigned WIDTH = 4,
  parameter logic [WIDTH-1:0] RESET_VALUE = 4'b0101,
  parameter logic [WIDTH-1:0] SELF_CLEAR = 4'b1000
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic             write_i,
  input logic [WIDTH-1:0] write_data_i,
  input logic             request_i,
  input logic             boundary_i,
  input logic             refuse_i
);

  logic [WIDTH-1:0] shadow;
  logic [WIDTH-1:0] active;
  logic             pending;
  logic             copy;
  logic             writable;
  logic             commit;

  ub_regfile_bank #(
    .WIDTH      (WIDTH),
    .RESET_VALUE(RESET_VALUE),
    .SELF_CLEAR (SELF_CLEAR)
  ) dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .write_i     (write_i),
    .write_data_i(write_data_i),
    .request_i   (request_i),
    .boundary_i  (boundary_i),
    .refuse_i    (refuse_i),
    .shadow_o    (shadow),
    .active_o    (active),
    .pending_o   (pending),
    .copy_o      (copy),
    .writable_o  (writable),
    .commit_o    (commit)
  );

  // PREVIOUS CLOCK
  logic             past_valid_q;
  logic [WIDTH-1:0] past_shadow_q;
  logic [WIDTH-1:0] past_active_q;
  logic             past_pending_q;
  logic             past_copy_q;
  logic             past_commit_q;
  logic             past_request_q;
  logic             past_write_q;
  logic [WIDTH-1:0] past_write_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q   <= 1'b0;
      past_shadow_q  <= '0;
      past_active_q  <= '0;
      past_pending_q <= 1'b0;
      past_copy_q    <= 1'b0;
      past_commit_q  <= 1'b0;
      past_request_q <= 1'b0;
      past_write_q   <= 1'b0;
      past_write_data_q <= '0;
    end else begin
      past_valid_q   <= 1'b1;
      past_shadow_q  <= shadow;
      past_active_q  <= active;
      past_pending_q <= pending;
      past_copy_q    <= copy;
      past_commit_q  <= commit;
      past_request_q <= request_i;
      past_write_q   <= write_i && writable;
      past_write_data_q <= write_data_i;
    end
  end

  // The flops start anywhere, so the first clock is spent in reset.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  logic checked;
  assign checked = rst_ni && past_valid_q;

  // PROPERTIES
  // the whole bank takes the shadow from before the copy edge
  a_copy_whole :
  assert property (@(posedge clk_i) !checked || !past_copy_q || active == past_shadow_q);

  // no active field moves at any other edge, apart from the self-clearing bits
  a_only_at_copy :
  assert property (@(posedge clk_i)
    !checked || past_copy_q || (active & ~SELF_CLEAR) == (past_active_q & ~SELF_CLEAR));

  // self-clearing bits fall one edge after the copy and stay put otherwise
  a_self_clear :
  assert property (@(posedge clk_i)
    !checked || past_copy_q || (past_commit_q ? (active & SELF_CLEAR) == '0
                                              : (active & SELF_CLEAR) == (past_active_q & SELF_CLEAR)));

  // a copy needs a pending request, and a request is consumed by its copy
  a_copy_needs_pending :
  assert property (@(posedge clk_i) !rst_ni || !copy || pending);
  a_pending_from_request :
  assert property (@(posedge clk_i) !checked || !pending || past_pending_q || past_request_q);
  a_request_sets_pending :
  assert property (@(posedge clk_i) !checked || past_pending_q || !past_request_q || pending);
  a_copy_clears_pending :
  assert property (@(posedge clk_i) !checked || !past_copy_q || !pending);

  // the shadow is frozen while pending, except in the copy clock
  a_shadow_frozen :
  assert property (@(posedge clk_i)
    !checked || !past_pending_q || past_copy_q || shadow == past_shadow_q);
  a_shadow_takes_write :
  assert property (@(posedge clk_i) !checked || !past_write_q || shadow == past_write_data_q);
  a_shadow_self_clear :
  assert property (@(posedge clk_i)
    !checked || !past_copy_q || past_write_q || (shadow & SELF_CLEAR) == '0);
  a_writable :
  assert property (@(posedge clk_i) !rst_ni || writable == (!pending || copy));

  // the commit strobe marks the first clock of the new bank
  a_commit_strobe :
  assert property (@(posedge clk_i) !checked || commit == past_copy_q);

  // reachability of the interesting cases
  c_write_in_copy :
  cover property (@(posedge clk_i) checked && past_copy_q && shadow != past_shadow_q);
  c_self_clear :
  cover property (@(posedge clk_i)
    checked && past_commit_q && !past_copy_q && (past_active_q & SELF_CLEAR) != '0);
  c_refuse :
  cover property (@(posedge clk_i) checked && past_pending_q && !past_copy_q && !pending);

endmodule
