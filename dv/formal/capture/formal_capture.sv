// Capture freeze of ub_capture at a small address width, with free sources, commands and reads
module formal_capture
  import ub_pkg::*;
#(
  parameter int unsigned ADDR_W = 3
) (
  input logic                   clk_i,
  input logic                   rst_ni,
  input capture_source_e        source_i,
  input logic       [      3:0] decim_log2_i,
  input logic       [ADDR_W-1:0] post_count_i,
  input iq_t                    cav_iq_i,
  input logic                   cav_valid_i,
  input iq_t                    fwd_iq_i,
  input logic                   fwd_valid_i,
  input iq_t                    drive_iq_i,
  input logic                   drive_valid_i,
  input iq_t                    sum_iq_i,
  input logic                   sum_valid_i,
  input logic                   trip_event_i,
  input logic                   trigger_i,
  input logic                   rearm_i,
  input logic                   read_req_i,
  input logic       [ADDR_W-1:0] read_addr_i,
  input logic       [ADDR_W-1:0] watch_addr_i
);

  logic [      31:0] read_data;
  logic              frozen;
  logic              frozen_event;
  logic [ADDR_W-1:0] pointer;

  ub_capture #(
    .ADDR_W(ADDR_W)
  ) dut (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .source_i      (source_i),
    .decim_log2_i  (decim_log2_i),
    .post_count_i  (post_count_i),
    .cav_iq_i      (cav_iq_i),
    .cav_valid_i   (cav_valid_i),
    .fwd_iq_i      (fwd_iq_i),
    .fwd_valid_i   (fwd_valid_i),
    .drive_iq_i    (drive_iq_i),
    .drive_valid_i (drive_valid_i),
    .sum_iq_i      (sum_iq_i),
    .sum_valid_i   (sum_valid_i),
    .trip_event_i  (trip_event_i),
    .trigger_i     (trigger_i),
    .rearm_i       (rearm_i),
    .read_req_i    (read_req_i),
    .read_addr_i   (read_addr_i),
    .read_data_o   (read_data),
    .frozen_o      (frozen),
    .frozen_event_o(frozen_event),
    .pointer_o     (pointer)
  );

  // The flops start anywhere, so the first clock is spent in reset.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // The register file starts a window read at most every other clock, and
  // the watched address is one free constant.
  logic              past_read_req_q;
  logic [ADDR_W-1:0] past_watch_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_read_req_q <= 1'b0;
    end else begin
      past_read_req_q <= read_req_i;
    end
  end

  always_ff @(posedge clk_i) begin
    past_watch_addr_q <= watch_addr_i;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (watch_addr_i == past_watch_addr_q);
    end
    assume (!(read_req_i && past_read_req_q));
  end

  // WATCHED WORD
  // A read of the watched address returns its data two clocks after the
  // request. The first such read in a frozen period is kept, and every later
  // one in the same period must return the same word.
  logic [ 1:0] watch_read_q;
  logic        kept_valid_q;
  logic [31:0] kept_q;
  logic        past_frozen_q;
  logic        past_rearm_q;
  logic [ADDR_W-1:0] past_pointer_q;
  logic        past_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_read_q   <= '0;
      kept_valid_q   <= 1'b0;
      kept_q         <= '0;
      past_frozen_q  <= 1'b0;
      past_rearm_q   <= 1'b0;
      past_pointer_q <= '0;
      past_event_q   <= 1'b0;
    end else begin
      watch_read_q   <= {watch_read_q[0], read_req_i && read_addr_i == watch_addr_i};
      past_frozen_q  <= frozen;
      past_rearm_q   <= rearm_i;
      past_pointer_q <= pointer;
      past_event_q   <= frozen_event;
      if (!frozen) begin
        kept_valid_q <= 1'b0;
      end else if (watch_read_q[1] && past_frozen_q && !kept_valid_q) begin
        kept_valid_q <= 1'b1;
        kept_q       <= read_data;
      end
    end
  end

  // PROPERTIES
  // a frozen word reads back unchanged for as long as the buffer stays frozen
  a_frozen_word_kept :
  assert property (@(posedge clk_i)
    !rst_ni || !(frozen && past_frozen_q && watch_read_q[1] && kept_valid_q) || read_data == kept_q);

  // the freeze holds through every clock without a re-arm
  a_frozen_until_rearm :
  assert property (@(posedge clk_i) !rst_ni || !past_frozen_q || past_rearm_q || frozen);

  // and the pointer with it
  a_pointer_held :
  assert property (@(posedge clk_i) !rst_ni || !past_frozen_q || past_rearm_q || pointer == past_pointer_q);

  // the freeze event is raised in exactly the clocks whose edge freezes the buffer
  a_event_freezes :
  assert property (@(posedge clk_i) !rst_ni || !past_event_q || frozen);

  a_freeze_has_event :
  assert property (@(posedge clk_i) !rst_ni || !frozen || past_frozen_q || past_event_q);

  // reachability
  c_kept_word_read_again :
  cover property (@(posedge clk_i) rst_ni && frozen && past_frozen_q && watch_read_q[1] && kept_valid_q);
  c_counted_freeze :
  cover property (@(posedge clk_i) rst_ni && frozen_event && post_count_i == ADDR_W'(3) && !trigger_i && !trip_event_i);
  c_rearm_after_freeze :
  cover property (@(posedge clk_i) rst_ni && past_frozen_q && !frozen);

endmodule
