// Proof harness: reference PLL, monitor, synthesizer and one ratio NCO at reduced widths
module hold_formal
  import ub_pkg::*;
  import ub_synth_pkg::*;
#(
  parameter int unsigned W           = 4,  // phase width
  parameter int unsigned SLOT_LENGTH = 8,
  parameter int unsigned PREP_LENGTH = 3,
  parameter bit          NCO_ADVANCE = 1'b1  // check the channel phase advance
) (
  input logic               clk_i,
  input logic               rst_ni,
  input ctrl_bank_t         ctrl_i,       // lands at slot boundaries
  input iq_t                ref_iq_i,
  input logic               ref_valid_i,  // taken only in the last clock of a frame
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
  localparam int unsigned FLIGHT = 8;  // ref_valid_i to the first clock that shows its update
  localparam int unsigned SETTLE = 4;  // boundary to the first clock whose increment is all new
  localparam int unsigned POWER_DELAY = 6;  // ref_valid_i to the power of the same frame

  typedef logic [W-1:0] phase_t;
  typedef logic [RATIO_W-1:0] rem_t;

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

  // REGISTER FILE
  // The control bank lands at slot boundaries. Synthesizer and ratio shadows change only
  // while not pending.
  ctrl_bank_t  ctrl_q;
  synth_bank_t synth_shadow_q;
  logic        synth_pending_q;
  ratio_t      chan_shadow_q;
  ratio_t      chan_active_q;
  logic        chan_pending_q;
  logic        synth_land;
  logic [0:0]  chan_land;
  logic        refuse;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q          <= '0;
      synth_shadow_q  <= '0;
      synth_pending_q <= 1'b0;
      chan_shadow_q   <= '{p: 5'd1, q: 5'd1, align: 5'd0};
      chan_active_q   <= '{p: 5'd1, q: 5'd1, align: 5'd0};
      chan_pending_q  <= 1'b0;
    end else begin
      if (timing.slot_last) begin
        ctrl_q <= ctrl_i;
      end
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

  always @(*) begin
    assume (ratio_i.p != '0 && ratio_i.p <= 5'(TOP_Q));
    assume (ratio_i.q != '0 && ratio_i.q <= 5'(TOP_Q));
    assume (ratio_i.align < ratio_i.q);
  end

  // DEVICE
  logic signed [ACC_W-1:0] freq_corr;
  logic                    qualified;
  logic                    locked;
  logic signed [17:0]      detector;
  logic [31:0]             ref_power;
  logic                    power_valid;
  logic                    present;
  logic                    absent;
  logic                    hold;
  logic                    loss;
  logic                    history_save;
  logic                    hold_entry;
  logic [HISTORY_W-1:0]    restore_index;
  logic                    restore_valid;
  synth_bus_t              synth_bus;
  sincos_pair_t            ref_carrier;
  sincos_pair_t            carrier;
  nco_phase_t              phase;
  logic [ACC_W-1:0]        freq_applied;
  rot_status_t             rot_status;
  logic                    rot_done;
  logic                    rot_refused;

  ub_ref_pll u_pll (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .timing_i       (timing),
    .ctrl_i         (ctrl_q),
    .ref_iq_i       (ref_iq_i),
    .ref_valid_i    (ref_valid_i && timing.frame_last),
    .hold_i         (absent),
    .history_save_i (history_save),
    .hold_entry_i   (hold_entry),
    .restore_index_i(restore_index),
    .restore_valid_i(restore_valid),
    .freq_corr_o    (freq_corr),
    .qualified_o    (qualified),
    .locked_o       (locked),
    .unlock_o       (),
    .detector_o     (detector),
    .ref_power_o    (ref_power),
    .power_valid_o  (power_valid)
  );

  ub_ref_monitor u_monitor (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ctrl_i         (ctrl_q),
    .power_i        (ref_power),
    .power_valid_i  (power_valid),
    .present_o      (present),
    .absent_o       (absent),
    .hold_o         (hold),
    .loss_o         (loss),
    .return_o       (),
    .dropout_count_o()
  );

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
    .ctrl_i         (ctrl_q),
    .synth_shadow_i (synth_shadow_q),
    .synth_pending_i(synth_pending_q),
    .synth_land_o   (synth_land),
    .chan_load_req_i(chan_pending_q && (chan_shadow_q != chan_active_q)),
    .chan_land_o    (chan_land),
    .chan_refuse_i  (refuse),
    .freq_corr_i    (freq_corr),
    .hold_i         (hold),
    .qualified_i    (qualified),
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

  // The applied word stays below half a turn, as the host must keep it
  always @(*) begin
    assume (freq_applied < ACC_W'(1 << (W - 1)));
  end

  // HOLD AS THE SPECIFICATION TELLS IT
  // Entry is the first slot boundary with hold asserted and return the first boundary
  // without it, so held_q covers the clocks from just after entry to the return clock. The
  // loop filter freezes whenever the reference is absent with the PLL enabled, held or not.
  logic                          pll_absent;
  logic                          pll_hold;
  logic                          entry;
  logic                          held_q;
  logic [FLIGHT-1:0]             absent_seen_q;  // bit k: pll_absent k + 1 clocks ago
  logic [SETTLE-1:0]             held_past_q;    // bit k: held_q k + 1 clocks ago
  logic [FLIGHT-1:0]             arrived_q;      // bit k: a frame arrived k + 1 clocks ago
  logic [FLIGHT-POWER_DELAY-1:0] loss_seen_q;    // bit k: loss declared k + 1 clocks ago

  assign pll_absent = absent && ctrl_q.pll_enable;
  assign pll_hold   = hold && ctrl_q.pll_enable;
  assign entry      = timing.slot_last && pll_hold && !held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q        <= 1'b0;
      absent_seen_q <= '0;
      held_past_q   <= '0;
      arrived_q     <= '0;
      loss_seen_q   <= '0;
    end else begin
      if (timing.slot_last) begin
        held_q <= pll_hold;
      end
      absent_seen_q <= {absent_seen_q[FLIGHT-2:0], pll_absent};
      held_past_q   <= {held_past_q[SETTLE-2:0], held_q};
      arrived_q     <= {arrived_q[FLIGHT-2:0], ref_valid_i && timing.frame_last};
      loss_seen_q   <= {loss_seen_q[FLIGHT-POWER_DELAY-2:0], loss};
    end
  end

  // PREVIOUS VALUES
  logic signed [40:0]      integ;
  phase_t                  pll_even;
  phase_t                  pll_odd;
  phase_t                  base_even;
  phase_t                  base_odd;
  phase_t                  theta_even;
  phase_t                  theta_odd;

  // The integrator and P have no port, so they are read inside the units
  assign integ      = u_pll.integ;
  assign pll_even   = u_synth.pll_even_q;
  assign pll_odd    = u_synth.pll_odd_q;
  assign base_even  = synth_bus.base_even[W-1:0];
  assign base_odd   = synth_bus.base_odd[W-1:0];
  assign theta_even = phase.theta_even[W-1:0];
  assign theta_odd  = phase.theta_odd[W-1:0];

  logic                    was_enabled_q;
  logic                    was_entry_q;
  logic signed [40:0]      integ_q;
  logic signed [ACC_W-1:0] corr_q;
  logic [ACC_W-1:0]        word_q;
  rot_status_t             rot_status_q;
  ratio_t                  ratio_q;
  phase_t                  pll_even_q;
  phase_t                  pll_odd_q;
  phase_t                  base_even_q;
  phase_t                  base_odd_q;
  phase_t                  theta_even_q;
  phase_t                  theta_odd_q;
  rem_t                    rem_even_q;
  rem_t                    rem_odd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      was_enabled_q <= 1'b0;
      was_entry_q   <= 1'b0;
      integ_q       <= '0;
      corr_q        <= '0;
      word_q        <= '0;
      rot_status_q  <= '0;
      ratio_q       <= '0;
      pll_even_q    <= '0;
      pll_odd_q     <= '0;
      base_even_q   <= '0;
      base_odd_q    <= '0;
      theta_even_q  <= '0;
      theta_odd_q   <= '0;
      rem_even_q    <= '0;
      rem_odd_q     <= '0;
    end else begin
      was_enabled_q <= ctrl_q.pll_enable;
      was_entry_q   <= entry;
      integ_q       <= integ;
      corr_q        <= freq_corr;
      word_q        <= freq_applied;
      rot_status_q  <= rot_status;
      ratio_q       <= phase.ratio;
      pll_even_q    <= pll_even;
      pll_odd_q     <= pll_odd;
      base_even_q   <= base_even;
      base_odd_q    <= base_odd;
      theta_even_q  <= theta_even;
      theta_odd_q   <= theta_odd;
      rem_even_q    <= phase.rem_even;
      rem_odd_q     <= phase.rem_odd;
    end
  end

  // PER-CLOCK ADVANCES
  // The channel phase advances by a quotient and a remainder below q, taken here with the
  // borrow of a remainder that wrapped. Their pair is q theta + r advanced modulo q 2^W.
  phase_t pll_even_step;
  phase_t pll_odd_step;
  phase_t base_even_step;
  phase_t base_odd_step;
  phase_t global_phase;
  logic   borrow_even;
  logic   borrow_odd;
  phase_t theta_even_step;
  phase_t theta_odd_step;
  rem_t   rem_even_step;
  rem_t   rem_odd_step;

  assign pll_even_step   = pll_even - pll_even_q;
  assign pll_odd_step    = pll_odd - pll_odd_q;
  assign base_even_step  = base_even - base_even_q;
  assign base_odd_step   = base_odd - base_odd_q;
  assign global_phase    = base_even - pll_even;
  assign borrow_even     = phase.rem_even < rem_even_q;
  assign borrow_odd      = phase.rem_odd < rem_odd_q;
  assign theta_even_step = theta_even - theta_even_q - phase_t'(borrow_even);
  assign theta_odd_step  = theta_odd - theta_odd_q - phase_t'(borrow_odd);
  assign rem_even_step   = phase.rem_even - rem_even_q + (borrow_even ? phase.ratio.q : '0);
  assign rem_odd_step    = phase.rem_odd - rem_odd_q + (borrow_odd ? phase.ratio.q : '0);

  logic   steps_valid_q;
  phase_t pll_even_step_q;
  phase_t pll_odd_step_q;
  phase_t base_even_step_q;
  phase_t base_odd_step_q;
  phase_t global_phase_q;
  phase_t theta_even_step_q;
  phase_t theta_odd_step_q;
  rem_t   rem_even_step_q;
  rem_t   rem_odd_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      steps_valid_q      <= 1'b0;
      pll_even_step_q    <= '0;
      pll_odd_step_q     <= '0;
      base_even_step_q   <= '0;
      base_odd_step_q    <= '0;
      global_phase_q     <= '0;
      theta_even_step_q  <= '0;
      theta_odd_step_q   <= '0;
      rem_even_step_q    <= '0;
      rem_odd_step_q     <= '0;
    end else begin
      steps_valid_q      <= 1'b1;
      pll_even_step_q    <= pll_even_step;
      pll_odd_step_q     <= pll_odd_step;
      base_even_step_q   <= base_even_step;
      base_odd_step_q    <= base_odd_step;
      global_phase_q     <= global_phase;
      theta_even_step_q  <= theta_even_step;
      theta_odd_step_q   <= theta_odd_step;
      rem_even_step_q    <= rem_even_step;
      rem_odd_step_q     <= rem_odd_step;
    end
  end

  // PROPERTIES
  logic settled;

  assign settled = held_past_q[SETTLE-1] && steps_valid_q;

  always @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      // The power of a frame is judged POWER_DELAY clocks after it arrives and its update
      // shows FLIGHT clocks after it arrives.
      assert (power_valid == arrived_q[POWER_DELAY-1]);

      // The integrator and the correction move only by the entry restore, by a disable or by a
      // frame whose whole flight saw the reference present and whose own power did not declare
      // a loss.
      if ((integ != integ_q) || (freq_corr != corr_q)) begin
        assert (!was_enabled_q || was_entry_q || (absent_seen_q == '0));
        assert (!was_enabled_q || was_entry_q || !loss_seen_q[FLIGHT-POWER_DELAY-1]);
        assert (!was_enabled_q || was_entry_q || arrived_q[FLIGHT-1]);
      end

      // No lock is shown while the reference is absent or the PLL is disabled
      if (absent || !ctrl_q.pll_enable) begin
        assert (!locked);
      end

      // Word, rotator and ratio are still from entry to return
      if (held_past_q[0]) begin
        assert (freq_applied == word_q);
        assert (rot_status == rot_status_q);
        assert (phase.ratio == ratio_q);
      end
      if (held_q) begin
        assert (rot_status == rot_status_q);
      end

      // Nothing lands, starts or finishes in hold
      if (held_q || pll_hold) begin
        assert (!synth_land);
        assert (chan_land == '0);
        assert (!refuse);
        assert (!rot_done);
        assert (!rot_refused);
      end
      if (pll_hold) begin
        assert (!history_save);
      end

      // The accumulators advance by the held steps
      if (settled) begin
        assert (pll_even_step == pll_even_step_q);
        assert (pll_odd_step == pll_odd_step_q);
        assert (base_even_step == base_even_step_q);
        assert (base_odd_step == base_odd_step_q);
        assert (global_phase == global_phase_q);
      end
      if (settled && NCO_ADVANCE) begin
        assert (theta_even_step == theta_even_step_q);
        assert (theta_odd_step == theta_odd_step_q);
        assert (rem_even_step == rem_even_step_q);
        assert (rem_odd_step == rem_odd_step_q);
      end
    end
  end

  // REACH
  // Each cover shows that the bounded run holds a trace of one case the properties must meet.
  logic restored_q;
  logic returned_q;
  logic update_after_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restored_q     <= 1'b0;
      returned_q     <= 1'b0;
      update_after_q <= 1'b0;
    end else begin
      if (entry && restore_valid) begin
        restored_q <= 1'b1;
      end
      if (restored_q && held_q && timing.slot_last && !pll_hold) begin
        returned_q <= 1'b1;
      end
      if (returned_q && (integ != integ_q)) begin
        update_after_q <= 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      cover (restored_q && settled && (integ != '0));
      cover (entry && (synth_bus.prep || rot_status.busy));
      cover (arrived_q[FLIGHT-1] && (absent_seen_q != '0) && !pll_absent && ctrl_q.pll_enable);
      cover (update_after_q);
    end
  end

endmodule
