// PLL and base accumulators, wrap counters, slot scheduler, rotator and hold history
module ub_rational_synth
  import ub_pkg::*;
  import ub_synth_pkg::*;
#(
  parameter int unsigned NUM_CHANNELS = 3,
  parameter int unsigned PHASE_WIDTH  = ACC_W,            // reduced only for proofs
  parameter int unsigned TOP_Q        = MAX_DENOMINATOR,  // largest denominator with a wrap counter
  parameter int unsigned STEP_SHIFT   = ROT_SHIFT,
  parameter int unsigned SLOT_LENGTH  = SLOT_CLOCKS,      // reduced only for proofs
  parameter int unsigned PREP_LENGTH  = PREP_SLOTS        // reduced only for proofs
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  timing_t                        timing_i,
  input  ctrl_bank_t                     ctrl_i,
  input  synth_bank_t                    synth_shadow_i,
  input  logic                           synth_pending_i,
  output logic                           synth_land_o,
  input  logic        [NUM_CHANNELS-1:0] chan_load_req_i,
  output logic        [NUM_CHANNELS-1:0] chan_land_o,
  input  logic        [NUM_CHANNELS-1:0] chan_refuse_i,
  input  logic signed [       ACC_W-1:0] freq_corr_i,
  input  logic                           hold_i,
  input  logic                           qualified_i,
  output logic                           history_save_o,   // last clock of a slot, a set is saved
  output logic                           hold_entry_o,     // last clock of a slot, hold entry
  output logic        [   HISTORY_W-1:0] restore_index_o,  // set a hold entry restores
  output logic                           restore_valid_o,  // a set is kept for the entry
  output sincos_pair_t                   ref_carrier_o,
  output synth_bus_t                     synth_bus_o,
  output logic        [       ACC_W-1:0] freq_applied_o,
  output rot_status_t                    rot_status_o,
  output logic                           rot_done_o,
  output logic                           rot_refused_o
);

`include "ub_assert.svh"

  localparam int unsigned W = PHASE_WIDTH;
  localparam int unsigned BASE_INC_W = W + 3;  // signed boundary increment of B
  localparam int unsigned COUNT_W = HISTORY_W + 1;
  localparam int unsigned PREP_W = $clog2(PREP_LENGTH + 1);
  localparam int unsigned PREP_SAMPLES = 2 * SLOT_LENGTH * PREP_LENGTH;  // held-word samples

  typedef logic [W-1:0] phase_t;
  typedef logic signed [BASE_INC_W-1:0] base_inc_t;

  // SLOT PHASES
  logic plan_clock;
  logic snap_clock;
  logic boundary_clock;
  logic update_clock;
  logic pll_hold;

  assign plan_clock     = (timing_i.slot_phase == 4'd0);
  assign update_clock   = (timing_i.slot_phase == 4'd1);
  assign snap_clock     = (timing_i.slot_phase == 4'd2);
  assign boundary_clock = timing_i.slot_last;
  assign pll_hold       = hold_i && ctrl_i.pll_enable;

  // STATE
  logic                    held_q;
  logic [PREP_W-1:0]       prep_left_q;
  logic                    prep_first_q;  // first slot of a preparation, before the snapshot
  logic                    prep_start_q;  // the preparation serves a pending move start
  logic                    start_ready_q;
  logic                    cooldown_q;    // the latest boundary ended a preparation
  logic [NUM_CHANNELS-1:0] load_mask_q;

  logic plan_word_q;
  logic plan_land_q;
  logic plan_start_q;
  logic plan_refuse_q;
  logic plan_step_q;
  logic plan_target_q;

  phase_t nominal_q;
  phase_t freq_cur_q;
  phase_t freq_next_q;

  // ROTATOR
  logic        rot_start;
  logic        rot_advance;
  logic        rot_step_due;
  logic        rot_negative;
  phase_t      rot_magnitude;
  rot_status_t rot_status;
  logic        rot_busy;

  ub_phase_rotator #(
    .PHASE_WIDTH(W),
    .STEP_SHIFT (STEP_SHIFT)
  ) u_rotator (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .start_i    (rot_start),
    .step_i     (synth_shadow_i.rot_step),
    .count_i    (synth_shadow_i.rot_count),
    .interval_i (synth_shadow_i.rot_interval),
    .advance_i  (rot_advance),
    .step_due_o (rot_step_due),
    .negative_o (rot_negative),
    .magnitude_o(rot_magnitude),
    .status_o   (rot_status),
    .done_o     (rot_done_o)
  );

  assign rot_busy     = rot_status.busy;
  assign rot_status_o = rot_status;

  // PLAN FOR THE COMING BOUNDARY
  logic start_wanted;
  logic land_now;
  logic prep_now;
  logic any_load_req;

  assign start_wanted = synth_pending_i && synth_shadow_i.rot_start && !rot_busy;
  assign any_load_req = |chan_load_req_i;
  assign land_now     = synth_pending_i && (!start_wanted || start_ready_q);
  // One ordinary boundary follows every preparation, so the word is never held for more
  // than PREP_SLOTS slots in a row.
  assign prep_now     = !land_now && !cooldown_q && (start_wanted || any_load_req);

  phase_t freq_base;

  assign freq_base = land_now ? phase_t'(synth_shadow_i.freq) : nominal_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_word_q   <= 1'b0;
      plan_land_q   <= 1'b0;
      plan_start_q  <= 1'b0;
      plan_refuse_q <= 1'b0;
      plan_step_q   <= 1'b0;
      plan_target_q <= 1'b0;
      freq_next_q   <= '0;
    end else if (plan_clock) begin
      plan_word_q   <= 1'b0;
      plan_land_q   <= 1'b0;
      plan_start_q  <= 1'b0;
      plan_refuse_q <= 1'b0;
      plan_step_q   <= 1'b0;
      plan_target_q <= 1'b0;
      freq_next_q   <= freq_cur_q;
      if (held_q) begin
        // frozen
      end else if (prep_left_q != '0) begin
        plan_target_q <= (prep_left_q == PREP_W'(1));
      end else if (!prep_now) begin
        plan_word_q   <= 1'b1;
        plan_land_q   <= land_now;
        plan_start_q  <= land_now && start_wanted;
        plan_refuse_q <= land_now && synth_shadow_i.rot_start && rot_busy;
        plan_step_q   <= rot_step_due;
        freq_next_q   <= freq_base + phase_t'(freq_corr_i);
      end
    end
  end

  // BOUNDARY DECISION
  logic   hold_entry;
  logic   hold_leave;
  logic [NUM_CHANNELS-1:0] land_offer;  // loads due at this boundary, before refusals
  logic   normal_boundary;
  logic   have_set;
  logic   save_now;
  logic   land_ok;
  phase_t freq_new;
  phase_t history_freq[HISTORY_DEPTH];
  logic [HISTORY_W-1:0] restore_index_q;

  assign hold_entry      = boundary_clock && !held_q && pll_hold;
  assign hold_leave      = boundary_clock && held_q && !pll_hold;
  assign normal_boundary = boundary_clock && !held_q && !pll_hold;
  assign land_ok         = normal_boundary;
  assign save_now        = boundary_clock && !pll_hold && qualified_i && ctrl_i.pll_enable;

  always_comb begin
    freq_new = freq_cur_q;
    if (hold_entry && have_set) begin
      freq_new = history_freq[restore_index_q];
    end else if (normal_boundary && plan_word_q) begin
      freq_new = freq_next_q;
    end
  end

  // The NCOs decide refusals from the offer, and a refused load raises no land strobe.
  assign synth_land_o  = land_ok && plan_land_q;
  assign land_offer    = (land_ok && plan_target_q) ? load_mask_q : '0;
  assign chan_land_o   = land_offer & ~chan_refuse_i;
  assign rot_start     = land_ok && plan_start_q;
  assign rot_advance   = land_ok && plan_word_q && !plan_start_q;
  assign rot_refused_o = land_ok && plan_land_q && plan_refuse_q;

  boundary_cmd_t cmd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q        <= 1'b0;
      prep_left_q   <= '0;
      prep_first_q  <= 1'b0;
      prep_start_q  <= 1'b0;
      start_ready_q <= 1'b0;
      cooldown_q    <= 1'b0;
      load_mask_q   <= '0;
      nominal_q     <= '0;
      freq_cur_q    <= '0;
      cmd_q         <= '0;
    end else begin
      cmd_q <= '0;
      if (boundary_clock) begin
        cooldown_q <= normal_boundary && plan_target_q;
      end
      if (snap_clock) begin
        prep_first_q <= 1'b0;
      end
      if (plan_clock && !held_q && (prep_left_q == '0) && prep_now) begin
        prep_left_q  <= PREP_W'(PREP_LENGTH);
        prep_first_q <= 1'b1;
        prep_start_q <= start_wanted;
        load_mask_q  <= chan_load_req_i;
      end

      if (hold_entry) begin
        held_q        <= 1'b1;
        prep_left_q   <= '0;
        prep_start_q  <= 1'b0;
        start_ready_q <= 1'b0;
        load_mask_q   <= '0;
        freq_cur_q    <= freq_new;
        cmd_q.restore <= have_set;
      end else if (hold_leave) begin
        held_q     <= 1'b0;
        cmd_q.save <= save_now;
      end else if (normal_boundary) begin
        freq_cur_q  <= freq_new;
        cmd_q.word  <= plan_word_q;
        cmd_q.step  <= plan_word_q && plan_step_q && !plan_start_q;
        cmd_q.save  <= save_now;
        cmd_q.target <= plan_target_q;
        if (prep_left_q != '0) begin
          prep_left_q <= prep_left_q - PREP_W'(1);
        end
        if (plan_target_q) begin
          load_mask_q   <= '0;
          prep_start_q  <= 1'b0;
          start_ready_q <= prep_start_q;
        end
        if (plan_land_q) begin
          nominal_q     <= phase_t'(synth_shadow_i.freq);
          start_ready_q <= 1'b0;
        end
      end
    end
  end

  // HOLD HISTORY
  // Every unit keeps its own copy of the sets and follows the counts kept here, so the
  // integrator, the word and the steps of a restore always come from one boundary.
  logic [COUNT_W-1:0] valid_q;        // sets kept
  logic [COUNT_W-1:0] run_q;          // kept sets saved since qualified_i last rose
  logic [COUNT_W-1:0] prep_saves_q;   // sets saved since the preparation began
  logic               qualified_q;
  logic [COUNT_W-1:0] valid_d;
  logic [COUNT_W-1:0] run_d;
  logic [COUNT_W-1:0] prep_saves_d;
  logic [COUNT_W-1:0] run_base;
  logic               load_landed;
  logic [HISTORY_W-1:0] restore_index_d;

  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(HISTORY_DEPTH);

  assign run_base    = (qualified_i && !qualified_q) ? '0 : run_q;
  assign load_landed = normal_boundary && plan_target_q && ((load_mask_q & ~chan_refuse_i) != '0);

  always_comb begin
    valid_d      = valid_q;
    run_d        = run_base;
    prep_saves_d = prep_saves_q;
    if (plan_clock && !held_q && (prep_left_q == '0) && prep_now) begin
      prep_saves_d = '0;
    end
    if (save_now) begin
      valid_d      = (valid_q == FULL) ? FULL : valid_q + 1'b1;
      run_d        = (run_base == FULL) ? FULL : run_base + 1'b1;
      prep_saves_d = (prep_saves_q == FULL) ? FULL : prep_saves_q + 1'b1;
    end
    // A landed load keeps only the sets of the held word, for which the new steps exist.
    // A refused load changes no step, so it keeps them all.
    if (load_landed) begin
      if (valid_d > prep_saves_d) begin
        valid_d = prep_saves_d;
      end
      if (run_d > prep_saves_d) begin
        run_d = prep_saves_d;
      end
    end
    if (!ctrl_i.pll_enable) begin
      valid_d = '0;
      run_d   = '0;
    end
    restore_index_d = (run_d > COUNT_W'(ctrl_i.hold_history)) ? ctrl_i.hold_history : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q         <= '0;
      run_q           <= '0;
      prep_saves_q    <= '0;
      qualified_q     <= 1'b0;
      restore_index_q <= '0;
      for (int i = 0; i < HISTORY_DEPTH; i++) begin
        history_freq[i] <= '0;
      end
    end else begin
      valid_q         <= valid_d;
      run_q           <= run_d;
      prep_saves_q    <= prep_saves_d;
      qualified_q     <= qualified_i;
      // The NCOs stage their restore steps from this index, so it stays still in hold.
      if (!held_q) begin
        restore_index_q <= restore_index_d;
      end
      if (save_now) begin
        history_freq[0] <= freq_new;
        for (int i = 1; i < HISTORY_DEPTH; i++) begin
          history_freq[i] <= history_freq[i-1];
        end
      end
    end
  end

  assign have_set        = (valid_q != '0);
  assign history_save_o  = save_now;
  assign hold_entry_o    = hold_entry;
  assign restore_index_o = restore_index_q;
  assign restore_valid_o = have_set;

  // ACCUMULATOR INCREMENTS
  // The accumulators run two clocks behind the slot timer, so the boundary update falls in
  // slot phase 1 and its increments are formed in phase 0 from values fixed at the boundary.
  phase_t              freq_acc_q;  // word of the samples the accumulators are producing
  logic signed [W+1:0] rot_signed;
  logic signed [W+1:0] pre_step_q;  // freq_acc + D, ready before the boundary
  phase_t              pll_inc_even_q;
  phase_t              pll_inc_odd_q;
  base_inc_t           base_inc_even_q;
  base_inc_t           base_inc_odd_q;

  assign rot_signed = rot_negative ? -$signed({2'b00, rot_magnitude}) : $signed({2'b00, rot_magnitude});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freq_acc_q      <= '0;
      pre_step_q      <= '0;
      pll_inc_even_q  <= '0;
      pll_inc_odd_q   <= '0;
      base_inc_even_q <= '0;
      base_inc_odd_q  <= '0;
    end else begin
      pre_step_q <= $signed({2'b00, freq_acc_q}) + rot_signed;
      if (plan_clock) begin
        pll_inc_even_q <= freq_acc_q + freq_cur_q;
        pll_inc_odd_q  <= freq_cur_q << 1;
        if (cmd_q.step) begin
          base_inc_even_q <= base_inc_t'(pre_step_q) + base_inc_t'({1'b0, freq_cur_q});
          base_inc_odd_q  <= base_inc_t'({1'b0, freq_cur_q, 1'b0}) + base_inc_t'(rot_signed);
        end else begin
          base_inc_even_q <= base_inc_t'({1'b0, freq_acc_q}) + base_inc_t'({1'b0, freq_cur_q});
          base_inc_odd_q  <= base_inc_t'({1'b0, freq_cur_q, 1'b0});
        end
      end
      if (update_clock) begin
        freq_acc_q <= freq_cur_q;
      end
    end
  end

  // ACCUMULATORS
  phase_t          pll_even_q;
  phase_t          pll_odd_q;
  phase_t          base_even_q;
  phase_t          base_odd_q;
  base_inc_t       base_even_sum;
  base_inc_t       base_odd_sum;
  logic signed [2:0] wrap_delta;
  wrap_bank_t      wrap_q;

  always_comb begin
    if (update_clock) begin
      base_even_sum = base_inc_t'({1'b0, base_even_q}) + base_inc_even_q;
      base_odd_sum  = base_inc_t'({1'b0, base_odd_q}) + base_inc_odd_q;
    end else begin
      base_even_sum = base_inc_t'({1'b0, base_even_q}) + base_inc_t'({1'b0, freq_acc_q, 1'b0});
      base_odd_sum  = base_inc_t'({1'b0, base_odd_q}) + base_inc_t'({1'b0, freq_acc_q, 1'b0});
    end
    wrap_delta = base_even_sum[W+2:W];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pll_even_q  <= '0;
      pll_odd_q   <= '0;
      base_even_q <= '0;
      base_odd_q  <= '0;
    end else begin
      if (update_clock) begin
        pll_even_q <= pll_even_q + pll_inc_even_q;
        pll_odd_q  <= pll_odd_q + pll_inc_odd_q;
      end else begin
        pll_even_q <= pll_even_q + (freq_acc_q << 1);
        pll_odd_q  <= pll_odd_q + (freq_acc_q << 1);
      end
      base_even_q <= base_even_sum[W-1:0];
      base_odd_q  <= base_odd_sum[W-1:0];
    end
  end

  // WRAP COUNTERS
  for (genvar q = 2; q <= MAX_DENOMINATOR; q++) begin : g_wrap
    if (q <= TOP_Q) begin : g_counter
      logic signed [WRAP_W+1:0] moved;

      assign moved = $signed({2'b00, wrap_q[q]}) + (WRAP_W + 2)'(wrap_delta);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          wrap_q[q] <= '0;
        end else if (moved < 0) begin
          wrap_q[q] <= WRAP_W'(moved + q);
        end else if (moved >= q) begin
          wrap_q[q] <= WRAP_W'(moved - q);
        end else begin
          wrap_q[q] <= WRAP_W'(moved);
        end
      end
    end else begin : g_absent
      assign wrap_q[q] = '0;
    end
  end

  // PREPARATION SNAPSHOT
  logic [LOAD_BASE_W-1:0] load_base_q;
  wrap_bank_t             load_wrap_q;
  logic                   prep_go_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_base_q <= '0;
      load_wrap_q <= '0;
      prep_go_q   <= 1'b0;
    end else begin
      prep_go_q <= snap_clock && prep_first_q;
      if (snap_clock && prep_first_q) begin
        load_base_q <= LOAD_BASE_W'(base_even_q) +
                       LOAD_BASE_W'(freq_cur_q) * LOAD_BASE_W'(PREP_SAMPLES);
        load_wrap_q <= wrap_q;
      end
    end
  end

  // CARRIER OF THE PLL PHASE
  logic [TRIG_PHASE_W-1:0] pll_even_top;
  logic [TRIG_PHASE_W-1:0] pll_odd_top;

  if (W >= TRIG_PHASE_W) begin : g_top_bits
    assign pll_even_top = pll_even_q[W-1-:TRIG_PHASE_W];
    assign pll_odd_top  = pll_odd_q[W-1-:TRIG_PHASE_W];
  end else begin : g_pad_bits
    assign pll_even_top = {pll_even_q, {(TRIG_PHASE_W - W) {1'b0}}};
    assign pll_odd_top  = {pll_odd_q, {(TRIG_PHASE_W - W) {1'b0}}};
  end

  ub_sincos u_sincos_even (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .phase_i (pll_even_top),
    .sincos_o(ref_carrier_o.s0)
  );

  ub_sincos u_sincos_odd (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .phase_i (pll_odd_top),
    .sincos_o(ref_carrier_o.s1)
  );

  // BUS TO THE RATIO NCOS
  always_comb begin
    synth_bus_o               = '0;
    synth_bus_o.base_even     = ACC_W'(base_even_q);
    synth_bus_o.base_odd      = ACC_W'(base_odd_q);
    synth_bus_o.wrap          = wrap_q;
    synth_bus_o.freq_next     = ACC_W'(freq_next_q);
    synth_bus_o.cmd           = cmd_q;
    synth_bus_o.prep          = (prep_left_q != '0);
    synth_bus_o.prep_go       = prep_go_q;
    synth_bus_o.load_mask     = MAX_CHANNELS'(load_mask_q);
    synth_bus_o.land          = MAX_CHANNELS'(land_offer);
    synth_bus_o.load_base     = load_base_q;
    synth_bus_o.load_wrap     = load_wrap_q;
    synth_bus_o.restore_index = restore_index_q;
    if (prep_start_q) begin
      synth_bus_o.rot_negative  = synth_shadow_i.rot_count[15];
      synth_bus_o.rot_magnitude = ACC_W'(W'((ACC_W + 32)'(synth_shadow_i.rot_step) << STEP_SHIFT));
    end else if (rot_busy) begin
      synth_bus_o.rot_negative  = rot_negative;
      synth_bus_o.rot_magnitude = ACC_W'(rot_magnitude);
    end
  end

  assign freq_applied_o = ACC_W'(freq_cur_q);

  // ASSERTIONS
  `UB_STATIC_ASSERT(s_channels, (NUM_CHANNELS >= 1) && (NUM_CHANNELS <= MAX_CHANNELS))
  `UB_STATIC_ASSERT(s_width, (PHASE_WIDTH <= ACC_W) && (PHASE_WIDTH % 4 == 0))
  `UB_STATIC_ASSERT(s_slot_phases, SLOT_LENGTH >= 4)
  `UB_STATIC_ASSERT(s_prep_base_fits, PREP_SAMPLES <= (1 << PREP_SHIFT))
  `UB_ASSERT(a_synth_land_slot_last, synth_land_o |-> timing_i.slot_last)
  `UB_ASSERT(a_chan_land_slot_last, (chan_land_o != '0) |-> timing_i.slot_last)
  `UB_ASSERT(a_synth_land_pending, synth_land_o |-> synth_pending_i)
  `UB_ASSERT(a_chan_land_requested, (chan_land_o & ~chan_load_req_i) == '0)
  `UB_ASSERT(a_no_land_in_hold, pll_hold |-> (!synth_land_o && (chan_land_o == '0)))
  `UB_ASSERT(a_word_changes_at_boundary, !timing_i.slot_last |=> $stable(freq_cur_q))
  `UB_ASSERT(a_held_word_frozen, (held_q && $past(held_q)) |-> $stable(freq_cur_q))
  `UB_ASSERT(a_held_no_change, held_q |=>
             (!cmd_q.word && !cmd_q.step && !cmd_q.target && !cmd_q.restore) || $rose(held_q))
  `UB_ASSERT(a_held_rotator_paused, held_q |-> !rot_start && !rot_advance)
  `UB_ASSERT(a_prep_word_frozen, (prep_left_q != '0) && timing_i.slot_last |=>
             $stable(freq_cur_q) || $past(hold_entry))
  `UB_ASSERT(a_prep_no_steps, (prep_left_q != '0) |-> !rot_advance && !rot_start)
  `UB_ASSERT(a_prep_bounded, (prep_left_q <= PREP_W'(PREP_LENGTH)))
  `UB_ASSERT(a_history_order, (run_q <= valid_q) && (valid_q <= FULL))
  `UB_ASSERT(a_restore_index_kept, hold_entry_o && restore_valid_o |-> COUNT_W'(restore_index_o) < valid_q)
  `UB_ASSERT(a_save_outside_hold, history_save_o |-> timing_i.slot_last && !pll_hold)
  `UB_ASSERT(a_no_history_disabled, !ctrl_i.pll_enable |=> !restore_valid_o)
  `UB_ASSERT(a_refuse_with_offer, (chan_refuse_i & ~land_offer) == '0)
  `UB_ASSERT(a_land_accepted, (chan_land_o & chan_refuse_i) == '0)
  `UB_ASSERT(a_start_prepared, rot_start |-> start_ready_q)
  `UB_ASSERT_KNOWN(a_land_known, synth_land_o)
  `UB_ASSERT_KNOWN(a_chan_land_known, chan_land_o)
  `UB_ASSERT_KNOWN(a_history_known, {history_save_o, hold_entry_o, restore_valid_o})
  // Track-and-hold: from the entry boundary to the return boundary the word, the rotator,
  // every ratio command and the preparation stay still, and both accumulators advance by
  // twice the held word per clock once the entry has reached them.
  `UB_ASSERT(a_hold_word_frozen, held_q |=> $stable(freq_cur_q) && $stable(restore_index_q))
  `UB_ASSERT(a_hold_next_word_frozen, held_q && !$rose(held_q) |=> $stable(freq_next_q))
  `UB_ASSERT(a_hold_commands_idle, held_q && !$rose(held_q) |->
             !cmd_q.word && !cmd_q.step && !cmd_q.target && !cmd_q.restore)
  `UB_ASSERT(a_hold_no_preparation, held_q |->
             (prep_left_q == '0) && !prep_go_q && (load_mask_q == '0) && !prep_start_q)
  `UB_ASSERT(a_hold_no_land, (held_q || hold_entry) |->
             !synth_land_o && (land_offer == '0) && !rot_refused_o && !rot_start && !rot_advance)
  `UB_ASSERT(a_hold_rotator_frozen, held_q |=> $stable(rot_status) && $stable(rot_magnitude) &&
             $stable(rot_negative))
  `UB_ASSERT(a_hold_base_advance, held_q && $past(held_q, 3) |->
             (base_even_q == phase_t'($past(base_even_q) + (freq_cur_q << 1))) &&
             (base_odd_q == phase_t'($past(base_odd_q) + (freq_cur_q << 1))))
  `UB_ASSERT(a_hold_pll_advance, held_q && $past(held_q, 3) |->
             (pll_even_q == phase_t'($past(pll_even_q) + (freq_cur_q << 1))) &&
             (pll_odd_q == phase_t'($past(pll_odd_q) + (freq_cur_q << 1))))
  `UB_COVER(c_entry_in_preparation, hold_entry && (prep_left_q != '0))
  `UB_COVER(c_entry_in_move, hold_entry && rot_busy)
  `UB_COVER(c_entry_on_land, hold_entry && synth_pending_i && plan_word_q && plan_land_q)
  `UB_COVER(c_restore_older, hold_entry_o && restore_valid_o && (restore_index_o != '0))
  `UB_COVER(c_load_cut, load_landed && (valid_q > prep_saves_q))

endmodule
