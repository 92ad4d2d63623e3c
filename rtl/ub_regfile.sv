// APB4 register file with shadowed banks, status, capture, feedforward and pulse table windows
module ub_regfile
  import ub_pkg::*;
  import ub_reg_pkg::*;
#(
  parameter  int unsigned NUM_CHANNELS = 3,
  localparam int unsigned NUM_INPUTS   = 2 * NUM_CHANNELS + 1
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  // APB4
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
  // banks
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
  // status and events from units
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
  // capture windows
  output capture_read_t [NUM_CHANNELS-1:0]       capture_read_o,
  input  logic          [NUM_CHANNELS-1:0][31:0] capture_rdata_i,
  // feedforward
  output logic                                   ff_trigger_o,
  output ff_access_t    [NUM_CHANNELS-1:0]       ff_access_o,
  input  logic          [NUM_CHANNELS-1:0][31:0] ff_rdata_i,
  input  logic          [NUM_CHANNELS-1:0]       ff_refused_i,
  // pulse tables
  output pulse_access_t [NUM_CHANNELS-1:0]       pulse_access_o,
  input  logic          [NUM_CHANNELS-1:0][31:0] pulse_rdata_i,
  input  logic          [NUM_CHANNELS-1:0]       pulse_refused_i
);

  `include "ub_assert.svh"

  logic [             7:0]       chan_word;
  logic [NUM_CHANNELS-1:0]       chan_write;
  logic [NUM_CHANNELS-1:0]       chan_read;
  logic [NUM_CHANNELS-1:0]       chan_request;
  logic [NUM_CHANNELS-1:0][31:0] chan_rdata;
  logic [NUM_CHANNELS-1:0]       chan_hit;
  logic [NUM_CHANNELS-1:0]       chan_read_only;
  logic [NUM_CHANNELS-1:0]       chan_writable;
  logic [NUM_CHANNELS-1:0]       chan_ratio_valid;
  logic [NUM_CHANNELS-1:0]       chan_pending;
  logic [NUM_CHANNELS-1:0]       chan_tuner_load;
  logic [NUM_CHANNELS-1:0]       chan_irq;
  logic [NUM_CHANNELS-1:0]       chan_sel_shadow;
  logic [NUM_CHANNELS-1:0]       chan_pulse_shadow;

  for (genvar k = 0; k < NUM_CHANNELS; k++) begin : g_shadow_mode
    assign chan_sel_shadow[k]   = chan_shadow_o[k].mode == MODE_SEL;
    assign chan_pulse_shadow[k] = chan_shadow_o[k].pulse.enable;
  end

  // BUS, GLOBAL REGISTERS AND SHARED BANKS
  ub_regfile_core #(
    .NUM_CHANNELS(NUM_CHANNELS)
  ) u_core (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .psel_i             (psel_i),
    .penable_i          (penable_i),
    .pwrite_i           (pwrite_i),
    .paddr_i            (paddr_i),
    .pwdata_i           (pwdata_i),
    .pstrb_i            (pstrb_i),
    .pprot_i            (pprot_i),
    .prdata_o           (prdata_o),
    .pready_o           (pready_o),
    .pslverr_o          (pslverr_o),
    .irq_o              (irq_o),
    .timing_i           (timing_i),
    .ctrl_active_o      (ctrl_active_o),
    .ctrl_commit_o      (ctrl_commit_o),
    .synth_active_o     (synth_active_o),
    .synth_shadow_o     (synth_shadow_o),
    .synth_pending_o    (synth_pending_o),
    .synth_commit_o     (synth_commit_o),
    .synth_land_i       (synth_land_i),
    .hold_i             (hold_i),
    .chan_word_o        (chan_word),
    .chan_write_o       (chan_write),
    .chan_read_o        (chan_read),
    .chan_request_o     (chan_request),
    .chan_rdata_i       (chan_rdata),
    .chan_hit_i         (chan_hit),
    .chan_read_only_i   (chan_read_only),
    .chan_writable_i    (chan_writable),
    .chan_ratio_valid_i (chan_ratio_valid),
    .chan_pending_i     (chan_pending),
    .chan_tuner_load_i  (chan_tuner_load),
    .chan_irq_i         (chan_irq),
    .chan_sel_shadow_i  (chan_sel_shadow),
    .chan_pulse_shadow_i(chan_pulse_shadow),
    .pll_status_i       (pll_status_i),
    .pll_events_i       (pll_events_i),
    .rot_status_i       (rot_status_i),
    .dropout_count_i    (dropout_count_i),
    .overrange_i        (overrange_i),
    .tuner_load_o       (tuner_load_o),
    .tuner_load_value_o (tuner_load_value_o),
    .capture_read_o     (capture_read_o),
    .capture_rdata_i    (capture_rdata_i),
    .ff_trigger_o       (ff_trigger_o),
    .ff_access_o        (ff_access_o),
    .ff_rdata_i         (ff_rdata_i),
    .ff_refused_i       (ff_refused_i),
    .pulse_access_o     (pulse_access_o),
    .pulse_rdata_i      (pulse_rdata_i),
    .pulse_refused_i    (pulse_refused_i)
  );

  // CHANNELS
  for (genvar k = 0; k < NUM_CHANNELS; k++) begin : g_chan
    ub_regfile_bank_chan #(
      .CHANNEL(k)
    ) u_chan (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .word_i       (chan_word),
      .write_i      (chan_write[k]),
      .read_i       (chan_read[k]),
      .wdata_i      (pwdata_i),
      .rdata_o      (chan_rdata[k]),
      .hit_o        (chan_hit[k]),
      .read_only_o  (chan_read_only[k]),
      .writable_o   (chan_writable[k]),
      .ratio_valid_o(chan_ratio_valid[k]),
      .request_i    (chan_request[k]),
      .slot_last_i  (timing_i.slot_last),
      .land_i       (chan_land_i[k]),
      .refuse_i     (chan_refuse_i[k]),
      .active_o     (chan_active_o[k]),
      .shadow_o     (chan_shadow_o[k]),
      .pending_o    (chan_pending[k]),
      .commit_o     (chan_commit_o[k]),
      .load_req_o   (chan_load_req_o[k]),
      .status_i     (chan_status_i[k]),
      .events_i     (chan_events_i[k]),
      .cmd_o        (chan_cmd_o[k]),
      .tuner_load_o (chan_tuner_load[k]),
      .irq_o        (chan_irq[k])
    );
  end

  // ASSERTIONS
  `UB_ASSERT(a_chan_land_in_slot_last, |chan_land_i |-> timing_i.slot_last)
  `UB_ASSERT(a_chan_refuse_in_slot_last, |chan_refuse_i |-> timing_i.slot_last)
  `UB_ASSERT(a_no_land_in_hold,
             hold_i && ctrl_active_o.pll_enable |-> !synth_land_i && !(|chan_land_i))
  `UB_ASSERT(a_chan_active_at_boundary, !$past(timing_i.slot_last) |-> $stable(chan_active_o))

  // LEADER FIELD
  // The core refuses a leader outside the build. The checks sit here, where the
  // shadow and active banks of every channel are seen together.
`ifndef UB_NO_ASSERT
  for (genvar k = 0; k < NUM_CHANNELS; k++) begin : g_leader_check
    logic leader_refused;

    assign leader_refused = pready_o && pwrite_i && paddr_i[17:14] == CHAN_BASE[17:14]
                          && 32'(paddr_i[13:10]) == k && paddr_i[9:2] == REG_VS_CTRL[9:2]
                          && 32'(pwdata_i[VS_LEADER_LSB+:CHAN_INDEX_W]) >= NUM_CHANNELS;

    `UB_ASSERT(a_shadow_leader_in_build, 32'(chan_shadow_o[k].vs_leader) < NUM_CHANNELS)
    `UB_ASSERT(a_active_leader_in_build, 32'(chan_active_o[k].vs_leader) < NUM_CHANNELS)
    `UB_ASSERT(a_leader_write_in_build,
               chan_write[k] && chan_word == REG_VS_CTRL[9:2]
               |-> 32'(pwdata_i[VS_LEADER_LSB+:CHAN_INDEX_W]) < NUM_CHANNELS)
    `UB_ASSERT(a_leader_refused, leader_refused |-> pslverr_o)
    `UB_ASSERT(a_leader_refusal_keeps_shadow, leader_refused |=> $stable(chan_shadow_o[k]))
    `UB_COVER(c_leader_refused, leader_refused)
  end

  // SEL AND PULSED OPERATION
  for (genvar k = 0; k < NUM_CHANNELS; k++) begin : g_sel_pulse_check
    logic bank_write;
    logic sel_refused;
    logic pulse_refused;

    assign bank_write = pready_o && pwrite_i && paddr_i[17:14] == CHAN_BASE[17:14]
                      && 32'(paddr_i[13:10]) == k;
    assign sel_refused = bank_write && paddr_i[9:2] == REG_CH_CTRL[9:2]
                       && pwdata_i[CH_CTRL_MODE+:CH_CTRL_MODE_W] == MODE_SEL
                       && chan_shadow_o[k].pulse.enable;
    assign pulse_refused = bank_write && paddr_i[9:2] == REG_PULSE_CTRL[9:2]
                         && pwdata_i[PULSE_CTRL_ENABLE] && chan_shadow_o[k].mode == MODE_SEL;

    `UB_ASSERT(a_sel_refused, sel_refused |-> pslverr_o)
    `UB_ASSERT(a_pulse_refused, pulse_refused |-> pslverr_o)
    `UB_ASSERT(a_sel_pulse_refusal_keeps_shadow,
               sel_refused || pulse_refused |=> $stable(chan_shadow_o[k]))
    `UB_COVER(c_sel_refused, sel_refused)
    `UB_COVER(c_pulse_refused, pulse_refused)
  end
`endif

endmodule
