// Proof harness: one ratio NCO on the synthesizer at reduced widths, with free stimulus
module rational_formal
  import ub_pkg::*;
  import ub_synth_pkg::*;
#(
  parameter int unsigned W            = 4,  // phase width
  parameter int unsigned SLOT_LENGTH  = 8,
  parameter int unsigned PREP_LENGTH  = 3,     // the divisions of a preparation need 21 clocks
  parameter bit          QUIET        = 1'b0,  // no hold, PLL correction or history
  parameter bit          NO_MOVES     = 1'b0,  // no rotator move starts
  parameter int unsigned FIRST_P      = 0,     // p and q of the first load, 0 leaves them free
  parameter int unsigned FIRST_Q      = 0,
  parameter int unsigned LATER_P      = 0,     // p and q of every later load
  parameter int unsigned LATER_Q      = 0,
  parameter bit [2:0]    CASES        = 3'b001 // covers: second load, step under a load, word
) (
  input logic               clk_i,
  input logic               rst_ni,
  input logic               pll_enable_i,
  input logic [2:0]         hold_history_i,
  input logic               hold_i,
  input logic               qualified_i,
  input logic [W-3:0]       freq_corr_i,
  input logic               synth_commit_i,
  input logic [W-3:0]       freq_i,
  input logic [7:0]         rot_step_i,
  input logic signed [2:0]  rot_count_i,
  input logic [1:0]         rot_interval_i,
  input logic               rot_start_i,
  input logic               chan_commit_i,
  input ratio_t             ratio_i
);

  localparam int unsigned TOP_Q = 7;

  // RESET AT THE START
  logic started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always @(*) begin
    assume (rst_ni == started_q);
  end

  // SHORT SLOT TIMER
  timing_t timing;

  formal_slot_timer #(
    .SLOT_LENGTH(SLOT_LENGTH)
  ) u_timer (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .timing_o(timing)
  );

  // REGISTER FILE: shadows change only while not pending
  ctrl_bank_t  ctrl;
  synth_bank_t synth_shadow_q;
  logic        synth_pending_q;
  ratio_t      chan_shadow_q;
  ratio_t      chan_active_q;
  logic        chan_pending_q;
  logic        synth_land;
  logic [0:0]  chan_land;
  logic        refuse;

  always_comb begin
    ctrl              = '0;
    ctrl.pll_enable   = pll_enable_i;
    ctrl.hold_history = hold_history_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      synth_shadow_q  <= '0;
      synth_pending_q <= 1'b0;
      chan_shadow_q   <= '{p: 5'd1, q: 5'd1, align: 5'd0};
      chan_active_q   <= '{p: 5'd1, q: 5'd1, align: 5'd0};
      chan_pending_q  <= 1'b0;
    end else begin
      if (synth_land) begin
        synth_pending_q          <= 1'b0;
        synth_shadow_q.rot_start <= 1'b0;
      end else if (!synth_pending_q && synth_commit_i) begin
        synth_pending_q             <= 1'b1;
        synth_shadow_q.freq         <= ACC_W'(freq_i);
        synth_shadow_q.rot_step     <= 32'(rot_step_i);
        synth_shadow_q.rot_count    <= 16'(rot_count_i);
        synth_shadow_q.rot_interval <= 16'(rot_interval_i);
        synth_shadow_q.rot_start    <= rot_start_i;
      end
      if (chan_land[0] || refuse) begin
        chan_pending_q <= 1'b0;
        if (!refuse) begin
          chan_active_q <= chan_shadow_q;
        end
      end else if (chan_pending_q && timing.slot_last && (chan_shadow_q == chan_active_q)) begin
        chan_pending_q <= 1'b0;
      end else if (!chan_pending_q && chan_commit_i) begin
        chan_pending_q <= 1'b1;
        chan_shadow_q  <= ratio_i;
      end
    end
  end

  // STIMULUS OF THE DEEP TASKS
  // The deep tasks leave out what the free task has already covered, so that the solver
  // reaches a second load or a rotator step under a loaded ratio.
  if (QUIET) begin : g_quiet
    always @(*) begin
      assume (!hold_i);
      assume (!pll_enable_i);
      assume (!qualified_i);
      assume (freq_corr_i == '0);
    end
  end

  if (NO_MOVES) begin : g_no_moves
    always @(*) begin
      assume (!rot_start_i);
    end
  end

  if (FIRST_P != 0) begin : g_fixed_ratios
    always @(*) begin
      if (chan_active_q == ratio_t'{p: 5'd1, q: 5'd1, align: 5'd0}) begin
        assume ((ratio_i.p == 5'(FIRST_P)) && (ratio_i.q == 5'(FIRST_Q)));
      end else begin
        assume ((ratio_i.p == 5'(LATER_P)) && (ratio_i.q == 5'(LATER_Q)));
      end
    end
  end

  // Ratios the register file accepts, within the reduced denominators
  always @(*) begin
    assume (ratio_i.p != '0 && ratio_i.p <= 5'(TOP_Q));
    assume (ratio_i.q != '0 && ratio_i.q <= 5'(TOP_Q));
    assume (ratio_i.align < ratio_i.q);
  end

  // DEVICE
  synth_bus_t   synth_bus;
  nco_phase_t   phase;
  sincos_pair_t ref_carrier;
  sincos_pair_t carrier;
  logic [ACC_W-1:0] freq_applied;
  rot_status_t  rot_status;
  logic         rot_done;
  logic         rot_refused;
  logic         history_save;
  logic         hold_entry;
  logic [HISTORY_W-1:0] restore_index;
  logic         restore_valid;

  ub_rational_synth #(
    .NUM_CHANNELS(1),
    .PHASE_WIDTH (W),
    .TOP_Q       (TOP_Q),
    .STEP_SHIFT  (0),
    .SLOT_LENGTH (SLOT_LENGTH),
    .PREP_LENGTH (PREP_LENGTH)
  ) u_synth (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .timing_i       (timing),
    .ctrl_i         (ctrl),
    .synth_shadow_i (synth_shadow_q),
    .synth_pending_i(synth_pending_q),
    .synth_land_o   (synth_land),
    .chan_load_req_i(chan_pending_q && (chan_shadow_q != chan_active_q)),
    .chan_land_o    (chan_land),
    .chan_refuse_i  (refuse),
    .freq_corr_i    (ACC_W'(freq_corr_i)),
    .hold_i         (hold_i),
    .qualified_i    (qualified_i),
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

  carrier_phase_t phase_next;
  carrier_phase_t carrier_phase_q;

  ub_ratio_nco #(
    .CHANNEL    (0),
    .PHASE_WIDTH(W)
  ) u_nco (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .timing_i       (timing),
    .synth_bus_i    (synth_bus),
    .ratio_shadow_i (chan_shadow_q),
    .refuse_o       (refuse),
    .phase_next_o   (phase_next),
    .carrier_phase_i(carrier_phase_q),
    .carrier_o      (carrier),
    .phase_o        (phase)
  );

  // The channel's own phase, one clock on, as the vector sum gives a leader
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carrier_phase_q <= '0;
    end else begin
      carrier_phase_q <= phase_next;
    end
  end

  // PROPERTY
  rational_invariant #(
    .PHASE_WIDTH(W),
    .MAX_RATIO  (TOP_Q)
  ) u_invariant (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .synth_bus_i(synth_bus),
    .phase_i    (phase)
  );

  // The applied word stays below half a turn, as the host must keep it
  always @(*) begin
    assert (freq_applied < ACC_W'(1 << (W - 1)));
  end

  // REACH
  // Each cover task shows that its proof holds a trace of the cases chosen in CASES: a ratio
  // load followed by a new word, a rotator step under a loaded ratio, and a second load. A
  // step or a load counts once the invariant has been checked for FOLLOW clocks after it
  // reaches the channel phase.
  localparam int unsigned FOLLOW = 2;

  logic [1:0]       loads_q;
  logic             word_changed_q;
  logic [ACC_W-1:0] word_before_q;
  logic [2:0]       after_step_q;
  logic [2:0]       after_second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loads_q        <= '0;
      word_changed_q <= 1'b0;
      word_before_q  <= '0;
      after_step_q   <= '0;
      after_second_q <= '0;
    end else begin
      word_before_q <= freq_applied;
      if (chan_land[0] && !refuse && (loads_q != 2'd3)) begin
        loads_q <= loads_q + 2'd1;
      end
      if ((freq_applied != word_before_q) && (loads_q != '0)) begin
        word_changed_q <= 1'b1;
      end
      if (synth_bus.cmd.step && (phase.ratio != ratio_t'{p: 5'd1, q: 5'd1, align: 5'd0})) begin
        after_step_q <= 3'd1;
      end else if ((after_step_q != '0) && (after_step_q != 3'd7)) begin
        after_step_q <= after_step_q + 3'd1;
      end
      if (chan_land[0] && !refuse && (loads_q == 2'd1)) begin
        after_second_q <= 3'd1;
      end else if ((after_second_q != '0) && (after_second_q != 3'd7)) begin
        after_second_q <= after_second_q + 3'd1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (CASES[0]) begin
        cover (word_changed_q);
      end
      if (CASES[1]) begin
        cover (after_step_q == 3'(2 + FOLLOW));
      end
      if (CASES[2]) begin
        cover (after_second_q == 3'(3 + FOLLOW));
      end
    end
  end

endmodule
