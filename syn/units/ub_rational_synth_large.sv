// Rational synthesizer of the large build, as a synthesis top of its own
module ub_rational_synth_large
  import ub_pkg::*;
  import ub_synth_pkg::*;
#(
    localparam int unsigned NUM_CHANNELS = 6
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  timing_t                         timing_i,
    input  ctrl_bank_t                      ctrl_i,
    input  synth_bank_t                     synth_shadow_i,
    input  logic                            synth_pending_i,
    output logic                            synth_land_o,
    input  logic         [NUM_CHANNELS-1:0] chan_load_req_i,
    output logic         [NUM_CHANNELS-1:0] chan_land_o,
    input  logic         [NUM_CHANNELS-1:0] chan_refuse_i,
    input  logic signed  [       ACC_W-1:0] freq_corr_i,
    input  logic                            hold_i,
    input  logic                            qualified_i,
    output logic                            history_save_o,
    output logic                            hold_entry_o,
    output logic         [   HISTORY_W-1:0] restore_index_o,
    output logic                            restore_valid_o,
    output sincos_pair_t                    ref_carrier_o,
    output synth_bus_t                      synth_bus_o,
    output logic         [       ACC_W-1:0] freq_applied_o,
    output rot_status_t                     rot_status_o,
    output logic                            rot_done_o,
    output logic                            rot_refused_o
);

`include "ub_assert.svh"

  ub_rational_synth #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_synth (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .timing_i(timing_i),
      .ctrl_i(ctrl_i),
      .synth_shadow_i(synth_shadow_i),
      .synth_pending_i(synth_pending_i),
      .synth_land_o(synth_land_o),
      .chan_load_req_i(chan_load_req_i),
      .chan_land_o(chan_land_o),
      .chan_refuse_i(chan_refuse_i),
      .freq_corr_i(freq_corr_i),
      .hold_i(hold_i),
      .qualified_i(qualified_i),
      .history_save_o(history_save_o),
      .hold_entry_o(hold_entry_o),
      .restore_index_o(restore_index_o),
      .restore_valid_o(restore_valid_o),
      .ref_carrier_o(ref_carrier_o),
      .synth_bus_o(synth_bus_o),
      .freq_applied_o(freq_applied_o),
      .rot_status_o(rot_status_o),
      .rot_done_o(rot_done_o),
      .rot_refused_o(rot_refused_o)
  );

  `UB_STATIC_ASSERT(s_large_build, NUM_CHANNELS == MAX_CHANNELS)

endmodule
