// Umbriel-LLRF top level, parameterized by the channel count
module ub_llrf
  import ub_pkg::*;
  import ub_synth_pkg::*;
#(
    parameter  int unsigned NUM_CHANNELS = 3,
    localparam int unsigned NUM_INPUTS   = 2 * NUM_CHANNELS + 1
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // CONVERTERS
    input  sample_pair_t [  NUM_INPUTS-1:0]      adc_data_i,
    output sample_pair_t [NUM_CHANNELS-1:0]      dac_data_o,
    // INTERLOCKS AND TUNERS
    input  logic         [NUM_CHANNELS-1:0]      interlock_ni,
    output logic         [NUM_CHANNELS-1:0]      trip_o,
    output logic         [NUM_CHANNELS-1:0]      tuner_step_o,
    output logic         [NUM_CHANNELS-1:0]      tuner_dir_o,
    input  logic         [NUM_CHANNELS-1:0][1:0] tuner_limit_ni,
    // APB4
    input  logic                                 psel_i,
    input  logic                                 penable_i,
    input  logic                                 pwrite_i,
    input  logic         [            17:0]      paddr_i,
    input  logic         [            31:0]      pwdata_i,
    input  logic         [             3:0]      pstrb_i,
    input  logic         [             2:0]      pprot_i,
    output logic         [            31:0]      prdata_o,
    output logic                                 pready_o,
    output logic                                 pslverr_o,
    output logic                                 irq_o,
    // FEEDFORWARD
    input  logic                                 ff_trigger_i     // asynchronous
);

  `include "ub_assert.svh"

  // BUILD CHECK
  if (NUM_CHANNELS != 3 && NUM_CHANNELS != 6) begin : g_bad_channel_count
    $error("ub_llrf: NUM_CHANNELS must be 3 or 6, not %0d", NUM_CHANNELS);
  end

  // TIMER
  timing_t timing;
  timing_t loop_timing;

  ub_timer u_timer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .timing_o     (timing),
      .loop_timing_o(loop_timing)
  );

  // REGISTER FILE
  ctrl_bank_t                             ctrl_active;
  synth_bank_t                            synth_shadow;
  logic                                   synth_pending;
  logic                                   synth_land;
  chan_bank_t    [NUM_CHANNELS-1:0]       chan_active;
  chan_bank_t    [NUM_CHANNELS-1:0]       chan_shadow;
  logic          [NUM_CHANNELS-1:0]       chan_commit;
  logic          [NUM_CHANNELS-1:0]       chan_load_req;
  logic          [NUM_CHANNELS-1:0]       chan_land;
  logic          [NUM_CHANNELS-1:0]       chan_refuse;
  pll_status_t                            pll_status;
  pll_events_t                            pll_events;
  rot_status_t                            rot_status;
  logic          [  NUM_INPUTS-1:0]       overrange;
  chan_status_t  [NUM_CHANNELS-1:0]       chan_status;
  chan_events_t  [NUM_CHANNELS-1:0]       chan_events;
  chan_cmd_t     [NUM_CHANNELS-1:0]       chan_cmd;
  logic          [NUM_CHANNELS-1:0]       tuner_load;
  logic signed   [            31:0]       tuner_load_value;
  capture_read_t [NUM_CHANNELS-1:0]       capture_read;
  logic          [NUM_CHANNELS-1:0][31:0] capture_rdata;
  logic                                   hold;
  logic          [            31:0]       dropout_count;
  logic                                   ff_soft_trigger;
  ff_access_t    [NUM_CHANNELS-1:0]       ff_access;
  logic          [NUM_CHANNELS-1:0][31:0] ff_rdata;
  logic          [NUM_CHANNELS-1:0]       ff_refused;
  pulse_access_t [NUM_CHANNELS-1:0]       pulse_access;
  logic          [NUM_CHANNELS-1:0][31:0] pulse_rdata;
  logic          [NUM_CHANNELS-1:0]       pulse_refused;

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
      .timing_i          (timing),
      .ctrl_active_o     (ctrl_active),
      .ctrl_commit_o     (),
      .synth_active_o    (),
      .synth_shadow_o    (synth_shadow),
      .synth_pending_o   (synth_pending),
      .synth_commit_o    (),
      .synth_land_i      (synth_land),
      .chan_active_o     (chan_active),
      .chan_shadow_o     (chan_shadow),
      .chan_commit_o     (chan_commit),
      .chan_load_req_o   (chan_load_req),
      .chan_land_i       (chan_land),
      .chan_refuse_i     (chan_refuse),
      .hold_i            (hold),
      .pll_status_i      (pll_status),
      .pll_events_i      (pll_events),
      .rot_status_i      (rot_status),
      .dropout_count_i   (dropout_count),
      .overrange_i       (overrange),
      .chan_status_i     (chan_status),
      .chan_events_i     (chan_events),
      .chan_cmd_o        (chan_cmd),
      .tuner_load_o      (tuner_load),
      .tuner_load_value_o(tuner_load_value),
      .capture_read_o    (capture_read),
      .capture_rdata_i   (capture_rdata),
      .ff_trigger_o      (ff_soft_trigger),
      .ff_access_o       (ff_access),
      .ff_rdata_i        (ff_rdata),
      .ff_refused_i      (ff_refused),
      .pulse_access_o    (pulse_access),
      .pulse_rdata_i     (pulse_rdata),
      .pulse_refused_i   (pulse_refused)
  );

  // REFERENCE PATH
  sample_pair_t ref_data;
  logic         ref_overrange;
  sincos_pair_t ref_carrier;
  iq_t          ref_iq;
  logic         ref_valid;

  ub_frontend u_ref_frontend (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .adc_i            (adc_data_i[0]),
      .trim_i           (ctrl_active.fe_trim[0]),
      .data_o           (ref_data),
      .overrange_o      (),
      .overrange_event_o(ref_overrange)
  );

  ub_ddc u_ref_ddc (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .timing_i (timing),
      .data_i   (ref_data),
      .carrier_i(ref_carrier),
      .taps_i   (ctrl_active.ref_taps),
      .iq_o     (ref_iq),
      .valid_o  (ref_valid)
  );

  assign overrange[0] = ref_overrange;

  // REFERENCE PLL
  logic signed [    ACC_W-1:0] freq_corr;
  logic                        pll_qualified;
  logic                        pll_locked;
  logic                        pll_unlock;
  logic signed [         17:0] pll_detector;
  logic        [         31:0] ref_power;
  logic                        history_save;
  logic                        hold_entry;
  logic        [HISTORY_W-1:0] restore_index;
  logic                        restore_valid;

  logic                        ref_power_valid;
  logic                        ref_absent;
  logic                        ref_present;
  logic                        ref_loss;
  logic                        ref_return;

  ub_ref_pll u_ref_pll (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .timing_i       (timing),
      .ctrl_i         (ctrl_active),
      .ref_iq_i       (ref_iq),
      .ref_valid_i    (ref_valid),
      .hold_i         (ref_absent),
      .history_save_i (history_save),
      .hold_entry_i   (hold_entry),
      .restore_index_i(restore_index),
      .restore_valid_i(restore_valid),
      .freq_corr_o    (freq_corr),
      .qualified_o    (pll_qualified),
      .locked_o       (pll_locked),
      .unlock_o       (pll_unlock),
      .detector_o     (pll_detector),
      .ref_power_o    (ref_power),
      .power_valid_o  (ref_power_valid)
  );

  // REFERENCE MONITOR
  ub_ref_monitor u_ref_monitor (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctrl_i         (ctrl_active),
      .power_i        (ref_power),
      .power_valid_i  (ref_power_valid),
      .present_o      (ref_present),
      .absent_o       (ref_absent),
      .hold_o         (hold),
      .loss_o         (ref_loss),
      .return_o       (ref_return),
      .dropout_count_o(dropout_count)
  );

  // RATIONAL SYNTHESIZER
  synth_bus_t             synth_bus;
  logic       [ACC_W-1:0] freq_applied;
  logic                   rot_done;
  logic                   rot_refused;

  ub_rational_synth #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_synth (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .timing_i       (timing),
      .ctrl_i         (ctrl_active),
      .synth_shadow_i (synth_shadow),
      .synth_pending_i(synth_pending),
      .synth_land_o   (synth_land),
      .chan_load_req_i(chan_load_req),
      .chan_land_o    (chan_land),
      .chan_refuse_i  (chan_refuse),
      .freq_corr_i    (freq_corr),
      .hold_i         (hold),
      .qualified_i    (pll_qualified),
      .history_save_o (history_save),
      .hold_entry_o   (hold_entry),
      .restore_index_o(restore_index),
      .restore_valid_o(restore_valid),
      .ref_carrier_o  (ref_carrier),
      .synth_bus_o    (synth_bus),
      .freq_applied_o (freq_applied),
      .rot_status_o   (rot_status),
      .rot_done_o     (rot_done),
      .rot_refused_o  (rot_refused)
  );

  // PLL STATUS
  assign pll_status.locked       = pll_locked;
  assign pll_status.hold         = hold;
  assign pll_status.ref_present  = ref_present;
  assign pll_status.freq_applied = freq_applied;
  assign pll_status.detector     = pll_detector;
  assign pll_status.ref_power    = ref_power;

  assign pll_events.unlock       = pll_unlock;
  assign pll_events.ref_loss     = ref_loss;
  assign pll_events.ref_return   = ref_return;
  assign pll_events.rot_done     = rot_done;
  assign pll_events.rot_refused  = rot_refused;

  // FEEDFORWARD TRIGGER
  // The input's rising edge and the software trigger meet in one register,
  // so both reach every channel in the same clock and a pair seen together
  // is one trigger.
  logic trigger_level;
  logic trigger_level_q;
  logic trigger_edge;
  logic ff_trigger_q;

  ub_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_trigger_sync (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .async_i(ff_trigger_i),
      .sync_o (trigger_level)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trigger_level_q <= 1'b0;
      ff_trigger_q    <= 1'b0;
    end else begin
      trigger_level_q <= trigger_level;
      ff_trigger_q    <= trigger_edge || ff_soft_trigger;
    end
  end

  assign trigger_edge = trigger_level && !trigger_level_q;

  // VECTOR SUM
  logic           [NUM_CHANNELS-1:0][CHAN_INDEX_W-1:0] vs_leader;
  logic           [NUM_CHANNELS-1:0][  VS_SHIFT_W-1:0] vs_shift;
  iq_t            [NUM_CHANNELS-1:0]                   cav_iq;
  logic           [NUM_CHANNELS-1:0]                   cav_valid;
  iq_t            [NUM_CHANNELS-1:0]                   sum_iq;
  logic                                                sum_valid;
  logic           [NUM_CHANNELS-1:0]                   vs_overflow;
  carrier_phase_t [NUM_CHANNELS-1:0]                   phase_next;
  carrier_phase_t [NUM_CHANNELS-1:0]                   carrier_phase;
  vs_role_e       [NUM_CHANNELS-1:0]                   vs_role;
  logic           [NUM_CHANNELS-1:0]                   chan_trip_event;
  logic           [NUM_CHANNELS-1:0]                   group_trip;
  logic           [NUM_CHANNELS-1:0]                   rearm_block;
  logic           [NUM_CHANNELS-1:0]                   vs_gate;
  pulse_flags_t   [NUM_CHANNELS-1:0]                   pulse_own;
  pulse_flags_t   [NUM_CHANNELS-1:0]                   pulse_group;

  always_comb begin
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      vs_leader[k] = chan_active[k].vs_leader;
      vs_shift[k]  = chan_active[k].vs_shift;
    end
  end

  // Every DDC of the build presents its frame in the same clock
  ub_vsum #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_vsum (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .leader_i       (vs_leader),
      .shift_i        (vs_shift),
      .cav_iq_i       (cav_iq),
      .cav_valid_i    (cav_valid[0]),
      .sum_iq_o       (sum_iq),
      .sum_valid_o    (sum_valid),
      .overflow_o     (vs_overflow),
      .phase_next_i   (phase_next),
      .carrier_phase_o(carrier_phase),
      .role_o         (vs_role),
      .trip_i         (trip_o),
      .trip_event_i   (chan_trip_event),
      .group_trip_o   (group_trip),
      .rearm_block_o  (rearm_block),
      .gate_o         (vs_gate),
      .pulse_i        (pulse_own),
      .pulse_o        (pulse_group)
  );

  // CHANNELS
  for (genvar k = 0; k < NUM_CHANNELS; k++) begin : g_channel
    logic       [1:0] chan_overrange;
    logic             chan_rearm_refused;
    logic             chan_capture_frozen;
    logic             chan_sel_in_window;
    logic             chan_group_trip;
    logic             chan_rearm_group;
    ff_events_t       chan_ff_events;
    pulse_events_t    chan_pulse_events;
    logic             chan_capture_replaced;
    logic       [1:0] limit_n;

    ub_channel #(
        .CHANNEL(k)
    ) u_channel (
        .clk_i                 (clk_i),
        .rst_ni                (rst_ni),
        .timing_i              (timing),
        .loop_timing_i         (loop_timing),
        .cav_adc_i             (adc_data_i[1+2*k]),
        .fwd_adc_i             (adc_data_i[2+2*k]),
        .cav_trim_i            (ctrl_active.fe_trim[1+2*k]),
        .fwd_trim_i            (ctrl_active.fe_trim[2+2*k]),
        .bank_i                (chan_active[k]),
        .commit_i              (chan_commit[k]),
        .ratio_shadow_i        (chan_shadow[k].ratio),
        .synth_bus_i           (synth_bus),
        .interlock_ni          (interlock_ni[k]),
        .hold_i                (hold),
        .rearm_i               (chan_cmd[k].rearm),
        .capture_trigger_i     (chan_cmd[k].capture_trigger),
        .capture_rearm_i       (chan_cmd[k].capture_rearm),
        .capture_read_i        (capture_read[k]),
        .capture_rdata_o       (capture_rdata[k]),
        .capture_frozen_event_o(chan_capture_frozen),
        .tuner_limit_ni        (limit_n),
        .tuner_load_i          (tuner_load[k]),
        .tuner_load_value_i    (tuner_load_value),
        .tuner_step_o          (tuner_step_o[k]),
        .tuner_dir_o           (tuner_dir_o[k]),
        .trip_o                (trip_o[k]),
        .trip_event_o          (chan_trip_event[k]),
        .rearm_refused_o       (chan_rearm_refused),
        .sel_in_window_event_o (chan_sel_in_window),
        .dac_o                 (dac_data_o[k]),
        .overrange_o           (chan_overrange),
        .refuse_o              (chan_refuse[k]),
        .status_o              (chan_status[k]),
        .ff_trigger_i          (ff_trigger_q),
        .ff_clear_i            (chan_cmd[k].ff_clear),
        .ff_access_i           (ff_access[k]),
        .ff_rdata_o            (ff_rdata[k]),
        .ff_refused_o          (ff_refused[k]),
        .ff_events_o           (chan_ff_events),
        .pulse_swap_i          (chan_cmd[k].pulse_swap),
        .pulse_access_i        (pulse_access[k]),
        .pulse_rdata_o         (pulse_rdata[k]),
        .pulse_refused_o       (pulse_refused[k]),
        .pulse_events_o        (chan_pulse_events),
        .capture_replaced_o    (chan_capture_replaced),
        .cav_iq_o              (cav_iq[k]),
        .cav_valid_o           (cav_valid[k]),
        .sum_iq_i              (sum_iq[k]),
        .sum_valid_i           (sum_valid),
        .phase_next_o          (phase_next[k]),
        .carrier_phase_i       (carrier_phase[k]),
        .role_i                (vs_role[k]),
        .group_trip_i          (group_trip[k]),
        .rearm_block_i         (rearm_block[k]),
        .gate_i                (vs_gate[k]),
        .group_trip_event_o    (chan_group_trip),
        .rearm_group_o         (chan_rearm_group),
        .pulse_o               (pulse_own[k]),
        .pulse_i               (pulse_group[k])
    );

    assign overrange[1+2*k] = chan_overrange[0];
    assign overrange[2+2*k] = chan_overrange[1];

    // LIMIT SWITCHES
    ub_sync #(
        .WIDTH      (2),
        .RESET_VALUE(2'b11)
    ) u_limit_sync (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .async_i(tuner_limit_ni[k]),
        .sync_o (limit_n)
    );

    always_comb begin
      chan_events[k]                  = '0;
      chan_events[k].tuner_limit      = !(&limit_n);
      chan_events[k].trip             = chan_trip_event[k];
      chan_events[k].rearm_refused    = chan_rearm_refused;
      chan_events[k].capture_frozen   = chan_capture_frozen;
      chan_events[k].sel_in_window    = chan_sel_in_window;
      chan_events[k].ff               = chan_ff_events;
      chan_events[k].vs_overflow      = vs_overflow[k];
      chan_events[k].group_trip       = chan_group_trip;
      chan_events[k].rearm_group      = chan_rearm_group;
      chan_events[k].pulse            = chan_pulse_events;
      chan_events[k].capture_replaced = chan_capture_replaced;
    end
  end

  // ASSERTIONS
  // The monitor decides in the clock the PLL presents a frame's power. A register between
  // them would let the frame that declares a loss update the loop filter.
  `UB_ASSERT(a_absent_on_decision, $rose(ref_absent) |-> $past(ref_power_valid))

  // Trigger path from the pin, two edges to the seen edge and one more to the channels
  `UB_RESET_AGE(reset_age)

  `UB_ASSERT(a_trigger_edge_latency, reset_age >= 5'd3 |-> trigger_edge == ($past(ff_trigger_i, 2)
                                     && !$past(ff_trigger_i, 3)))
  `UB_ASSERT(a_trigger_clock, ff_trigger_q == $past(trigger_edge || ff_soft_trigger))
  `UB_COVER(c_trigger_both_sources, trigger_edge && ff_soft_trigger)
  `UB_COVER(c_trigger_input, trigger_edge)
  `UB_COVER(c_trigger_software, ff_soft_trigger)

  // GROUP TRIPS
  // A follower's interlock sample low at edge s zeroes its leader's DAC from
  // edge s + 3, the fourth edge, and the leader's latch holds it there until
  // its re-arm. Membership is that of the sample.
`ifndef UB_NO_ASSERT
  `UB_ASSERT(a_ddcs_together, cav_valid == '0 || cav_valid == '1)

  for (genvar k = 0; k < NUM_CHANNELS; k++) begin : g_group_check
    `UB_ASSERT(a_follower_dac_zero, reset_age >= 5'd1 && $past(vs_role[k] == VS_FOLLOWER) |->
               dac_data_o[k] == '0)
    `UB_ASSERT(a_tripped_dac_zero, reset_age >= 5'd1 && $past(trip_o[k]) |-> dac_data_o[k] == '0)

    for (genvar j = 0; j < NUM_CHANNELS; j++) begin : g_follower
      if (j != k) begin : g_other
        logic follows;

        assign follows = (vs_role[j] == VS_FOLLOWER) && (vs_leader[j] == CHAN_INDEX_W'(k));

        `UB_ASSERT(a_follower_interlock_zeroes_leader, !interlock_ni[j] && follows |->
                   ##4 dac_data_o[k] == '0 && trip_o[k])
        `UB_COVER(c_follower_interlock, !interlock_ni[j] && follows && !trip_o[k])
      end
    end
  end
`endif

endmodule
