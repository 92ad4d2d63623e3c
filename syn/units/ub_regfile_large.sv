// Register file of the large build, as a synthesis top of its own
module ub_regfile_large
  import ub_pkg::*;
#(
    localparam int unsigned NUM_CHANNELS = 6,
    localparam int unsigned NUM_INPUTS   = 13
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   psel_i,
    input  logic                                   penable_i,
    input  logic                                   pwrite_i,
    input  logic          [            17:0]       paddr_i,
    input  logic          [            31:0]       pwdata_i,
    input  logic          [             3:0]       pstrb_i,
    input  logic          [             2:0]       pprot_i,
    output logic          [            31:0]       prdata_o,
    output logic                                   pready_o,
    output logic                                   pslverr_o,
    output logic                                   irq_o,
    input  timing_t                                timing_i,
    output ctrl_bank_t                             ctrl_active_o,
    output logic                                   ctrl_commit_o,
    output synth_bank_t                            synth_active_o,
    output synth_bank_t                            synth_shadow_o,
    output logic                                   synth_pending_o,
    output logic                                   synth_commit_o,
    input  logic                                   synth_land_i,
    output chan_bank_t    [NUM_CHANNELS-1:0]       chan_active_o,
    output chan_bank_t    [NUM_CHANNELS-1:0]       chan_shadow_o,
    output logic          [NUM_CHANNELS-1:0]       chan_commit_o,
    output logic          [NUM_CHANNELS-1:0]       chan_load_req_o,
    input  logic          [NUM_CHANNELS-1:0]       chan_land_i,
    input  logic          [NUM_CHANNELS-1:0]       chan_refuse_i,
    input  logic                                   hold_i,
    input  pll_status_t                            pll_status_i,
    input  pll_events_t                            pll_events_i,
    input  rot_status_t                            rot_status_i,
    input  logic          [            31:0]       dropout_count_i,
    input  logic          [  NUM_INPUTS-1:0]       overrange_i,
    input  chan_status_t  [NUM_CHANNELS-1:0]       chan_status_i,
    input  chan_events_t  [NUM_CHANNELS-1:0]       chan_events_i,
    output chan_cmd_t     [NUM_CHANNELS-1:0]       chan_cmd_o,
    output logic          [NUM_CHANNELS-1:0]       tuner_load_o,
    output logic signed   [            31:0]       tuner_load_value_o,
    output capture_read_t [NUM_CHANNELS-1:0]       capture_read_o,
    input  logic          [NUM_CHANNELS-1:0][31:0] capture_rdata_i
);

  `include "ub_assert.svh"

ub_regfile #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_regfile (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pwrite_i          (pwrite_i),
      .paddr_i           (paddr_i),
      .pwdata_i          (pwdata_i),
      .pstrb_i           (pstrb_i),
      .pprot_i           (pprot_i),
      .prdata_o          (prdata_o),
      .pready_o          (pready_o),
      .pslverr_o         (pslverr_o),
      .irq_o             (irq_o),
      .timing_i          (timing_i),
      .ctrl_active_o     (ctrl_active_o),
      .ctrl_commit_o     (ctrl_commit_o),
      .synth_active_o    (synth_active_o),
      .synth_shadow_o    (synth_shadow_o),
      .synth_pending_o   (synth_pending_o),
      .synth_commit_o    (synth_commit_o),
      .synth_land_i      (synth_land_i),
      .chan_active_o     (chan_active_o),
      .chan_shadow_o     (chan_shadow_o),
      .chan_commit_o     (chan_commit_o),
      .chan_load_req_o   (chan_load_req_o),
      .chan_land_i       (chan_land_i),
      .chan_refuse_i     (chan_refuse_i),
      .hold_i            (hold_i),
      .pll_status_i      (pll_status_i),
      .pll_events_i      (pll_events_i),
      .rot_status_i      (rot_status_i),
      .dropout_count_i   (dropout_count_i),
      .overrange_i       (overrange_i),
      .chan_status_i     (chan_status_i),
      .chan_events_i     (chan_events_i),
      .chan_cmd_o        (chan_cmd_o),
      .tuner_load_o      (tuner_load_o),
      .tuner_load_value_o(tuner_load_value_o),
      .capture_read_o    (capture_read_o),
      .capture_rdata_i   (capture_rdata_i)
  );

  `UB_STATIC_ASSERT(s_large_build, NUM_INPUTS == 2 * NUM_CHANNELS + 1)

endmodule
