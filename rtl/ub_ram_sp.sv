// Single-port RAM with one clock of read latency, mapped to the kit's SRAM macros
module ub_ram_sp #(
    parameter int unsigned DEPTH  = 4096,
    parameter int unsigned ADDR_W = 12,
    parameter int unsigned DATA_W = 32
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              req_i,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [DATA_W-1:0] wdata_i,
    output logic [DATA_W-1:0] rdata_o
);

  `include "ub_assert.svh"

  `UB_STATIC_ASSERT(s_address_width, DEPTH == 2 ** ADDR_W)

`ifdef UB_SRAM_MACROS

  // MACRO MAPPING
  // Each geometry in use has its own mapping. Any other stops elaboration
  // instead of leaving the read data undriven.
  if (DEPTH == 4096 && DATA_W == 32) begin : g_4096x32
    localparam int unsigned HALF_W = 16;

    for (genvar half = 0; half < 2; half++) begin : g_half
      RM_IHPSG13_1P_4096x16_c3_bm_bist u_macro (
          .A_CLK      (clk_i),
          .A_MEN      (req_i),
          .A_WEN      (req_i && write_i),
          .A_REN      (req_i && !write_i),
          .A_ADDR     (addr_i),
          .A_DIN      (wdata_i[half*HALF_W+:HALF_W]),
          .A_DLY      (1'b1),
          .A_DOUT     (rdata_o[half*HALF_W+:HALF_W]),
          .A_BM       ({HALF_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end
  end else if (DEPTH == 2048 && DATA_W == 64) begin : g_2048x64
    RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (req_i),
        .A_WEN      (req_i && write_i),
        .A_REN      (req_i && !write_i),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata_o),
        .A_BM       ({DATA_W{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (DEPTH == 256 && DATA_W == 64) begin : g_256x64
    RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (req_i),
        .A_WEN      (req_i && write_i),
        .A_REN      (req_i && !write_i),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata_o),
        .A_BM       ({DATA_W{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else begin : g_no_macro
    $error("%m: no SRAM macro for %0d x %0d", DEPTH, DATA_W);
  end

`else

  // BEHAVIORAL MODEL
  // The array has no initial value, so a word read before its first write is
  // unknown in a four-state simulation, as the macro's would be.
  logic [DATA_W-1:0] mem_q[DEPTH];
  logic [DATA_W-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i && write_i) begin
      mem_q[addr_i] <= wdata_i;
    end
  end

  // Read data holds until the next read and is not reset, as the macro's
  // output latch behaves, so both views agree after a reset.
  always_ff @(posedge clk_i) begin
    if (req_i && !write_i) begin
      rdata_q <= mem_q[addr_i];
    end
  end

  assign rdata_o = rdata_q;

`endif

  // ASSERTIONS
  `UB_ASSERT_KNOWN(a_req_known, req_i)
  `UB_ASSERT(a_addr_known, req_i |-> !$isunknown({write_i, addr_i}))

endmodule
