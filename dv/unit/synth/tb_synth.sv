// Rational synthesizer and ratio NCOs against an exact integer model
module tb_synth;

  import ub_pkg::*;
  import ub_synth_pkg::*;

  localparam int unsigned NUM_CHANNELS = 3;
  localparam longint unsigned TURN = 64'd1 << ACC_W;
  localparam longint unsigned MASK = TURN - 64'd1;
  localparam longint unsigned HALF = 64'd1 << (ACC_W - 1);
  localparam longint unsigned NOMINAL = 64'd40532396646334;  // 23.06 MHz at 160 MS/s
  localparam int unsigned RING = 16;  // slots of per-slot records
  localparam int unsigned STALL_SLOTS = 64;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  timing_t timing;

  ub_timer u_timer (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .timing_o(timing)
  );

  // STIMULUS
  ctrl_bank_t                     ctrl;
  synth_bank_t                    synth_shadow;
  synth_bank_t                    synth_active;
  logic                           synth_pending;
  ratio_t                         chan_shadow [NUM_CHANNELS];
  ratio_t                         chan_active [NUM_CHANNELS];
  logic        [NUM_CHANNELS-1:0] chan_pending;
  logic        [NUM_CHANNELS-1:0] chan_load_req;
  logic signed [       ACC_W-1:0] freq_corr;
  logic                           hold;
  logic                           qualified;

  always_comb begin
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      chan_load_req[k] = chan_pending[k] && (chan_shadow[k] != chan_active[k]);
    end
  end

  // DEVICE
  logic                    synth_land;
  logic [NUM_CHANNELS-1:0] chan_land;
  logic                    history_save;
  logic                    hold_entry;
  logic [HISTORY_W-1:0]    restore_index;
  logic                    restore_valid;
  sincos_pair_t            ref_carrier;
  synth_bus_t              synth_bus;
  logic [ACC_W-1:0]        freq_applied;
  rot_status_t             rot_status;
  logic                    rot_done;
  logic                    rot_refused;
  logic [NUM_CHANNELS-1:0] refuse;
  sincos_pair_t            carrier    [NUM_CHANNELS];
  nco_phase_t              phase      [NUM_CHANNELS];

  ub_rational_synth #(
    .NUM_CHANNELS(NUM_CHANNELS)
  ) u_synth (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .timing_i       (timing),
    .ctrl_i         (ctrl),
    .synth_shadow_i (synth_shadow),
    .synth_pending_i(synth_pending),
    .synth_land_o   (synth_land),
    .chan_load_req_i(chan_load_req),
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

  // Each NCO's next phase comes back through a register, as the vector sum
  // selects it for a channel that is not a follower.
  for (genvar k = 0; k < NUM_CHANNELS; k++) begin : g_nco
    carrier_phase_t phase_next;
    carrier_phase_t carrier_phase_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        carrier_phase_q <= '0;
      end else begin
        carrier_phase_q <= phase_next;
      end
    end

    ub_ratio_nco #(
      .CHANNEL(k)
    ) u_nco (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .timing_i       (timing),
      .synth_bus_i    (synth_bus),
      .ratio_shadow_i (chan_shadow[k]),
      .refuse_o       (refuse[k]),
      .phase_next_o   (phase_next),
      .carrier_phase_i(carrier_phase_q),
      .carrier_o      (carrier[k]),
      .phase_o        (phase[k])
    );

    // The carrier must be exactly the pair that the channel's own phase gives
    sincos_pair_t own_carrier;

    ub_sincos u_own_even (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .phase_i (phase[k].theta_even[ACC_W-1-:TRIG_PHASE_W]),
      .sincos_o(own_carrier.s0)
    );

    ub_sincos u_own_odd (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .phase_i (phase[k].theta_odd[ACC_W-1-:TRIG_PHASE_W]),
      .sincos_o(own_carrier.s1)
    );

    always @(posedge clk) begin
      if (rst_n && carrier[k] != own_carrier) begin
        fail($sformatf("channel %0d carrier %h, own phase gives %h", k, carrier[k], own_carrier));
      end
    end
  end

  bind ub_ratio_nco rational_invariant #(
    .PHASE_WIDTH(PHASE_WIDTH)
  ) u_invariant (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .synth_bus_i(synth_bus_i),
    .phase_i    (phase_o)
  );

  // CHECK HELPERS
  int unsigned errors;

  task automatic fail(input string message);
    errors++;
    $error("clock %0d: %s", timing.timestamp, message);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endtask

  function automatic longint unsigned mod_pos(input longint signed value, input int unsigned m);
    longint signed r;
    r = value % longint'(m);
    if (r < 0) begin
      r += longint'(m);
    end
    return longint'(r);
  endfunction

  // Exact channel phase and remainder of one sample
  function automatic void exact_phase(input ratio_t ratio, input longint unsigned base,
                                      input longint signed wraps, output longint unsigned theta,
                                      output longint unsigned rem);
    longint unsigned numerator;
    numerator = longint'(ratio.p) * ((mod_pos(wraps, ratio.q) << ACC_W) + base) +
                (longint'(ratio.align) << ACC_W);
    theta = (numerator / longint'(ratio.q)) & MASK;
    rem   = numerator % longint'(ratio.q);
  endfunction

  // MODEL STATE
  longint unsigned model_base;   // B of the newest modelled sample
  longint signed   model_wraps;  // W, not reduced
  longint unsigned model_pll;
  longint unsigned slot_word[RING];
  longint signed   slot_step[RING];
  ratio_t          slot_ratio[RING][NUM_CHANNELS];
  logic            slot_saved[RING];  // indexed by boundary, boundary b ends slot b - 1
  longint signed   rot_latched;
  int unsigned     move_steps;
  int unsigned     move_count;
  int unsigned     move_interval;
  int unsigned     move_elapsed;

  function automatic void advance(input longint unsigned word, input longint signed step);
    longint signed next;
    next = longint'(model_base) + longint'(word) + step;
    while (next >= longint'(TURN)) begin
      next -= longint'(TURN);
      model_wraps++;
    end
    while (next < 0) begin
      next += longint'(TURN);
      model_wraps--;
    end
    model_base = longint'(next);
    model_pll  = (model_pll + word) & MASK;
  endfunction

  // HOLD HISTORY MODEL
  longint unsigned history[HISTORY_DEPTH];
  int unsigned     history_valid;
  int unsigned     history_run;
  logic            held;
  logic            qualified_before;

  // COUNTS
  int unsigned loads_done;
  int unsigned loads_refused;
  int unsigned loads_near_step;
  int unsigned moves_up;
  int unsigned moves_down;
  int unsigned starts_refused;
  int unsigned steps_seen;
  int unsigned hold_entries;
  int unsigned restores;
  int unsigned deep_restores;
  int unsigned relock_losses;
  int unsigned holds_after_load;
  int unsigned holds_after_refusal;
  int unsigned entries_after_disable;
  longint unsigned samples_checked;
  int unsigned frozen_run;
  int unsigned max_frozen_run;

  // BOUNDARY RECORD
  typedef enum logic [1:0] {
    KIND_NORMAL,
    KIND_ENTRY,
    KIND_HELD
  } boundary_kind_e;

  boundary_kind_e  boundary_kind;
  longint unsigned plan_corr;
  longint unsigned plan_shadow_freq;
  longint unsigned plan_active_freq;
  longint unsigned expected_word;
  longint unsigned restore_word;
  longint unsigned word_before;
  logic            save_due;
  logic            load_landed;
  logic            move_done_due;
  logic [15:0]     remaining_before;
  longint unsigned last_land_slot;
  longint unsigned last_refuse_slot;
  logic            disabled_since_save;
  longint unsigned return_slot;      // first slot after the return boundary
  longint unsigned synth_land_slot;  // first slot after the latest synthesizer landing
  logic            directed;
  longint unsigned stall_clocks;

  always @(posedge clk) begin
    longint unsigned c;
    longint unsigned slot;
    longint unsigned theta;
    longint unsigned rem;
    longint unsigned word;
    int unsigned     index;
    int unsigned     prep_saves;

    if (rst_n) begin
      c    = timing.timestamp;
      slot = c >> 4;

      // FIRST CLOCK OF A SLOT: RESULT OF THE BOUNDARY
      if (timing.slot_phase == 4'd0) begin
        slot_word[slot % RING] = freq_applied;
        slot_step[slot % RING] = 0;
        for (int k = 0; k < NUM_CHANNELS; k++) begin
          slot_ratio[slot % RING][k] = chan_active[k];
        end

        if (c != 0) begin
          // Rotator step
          if (remaining_before != 0 && rot_status.remaining == remaining_before - 16'd1) begin
            slot_step[slot % RING] = rot_latched;
            steps_seen++;
            move_steps++;
            if (boundary_kind != KIND_NORMAL) begin
              fail("rotator stepped at a hold boundary");
            end
            if (move_elapsed + 1 < move_interval) begin
              fail("rotator step before its interval");
            end
            move_elapsed = 0;
          end else if (rot_status.busy && boundary_kind == KIND_NORMAL) begin
            move_elapsed++;
          end
          if (move_done_due && move_steps != move_count) begin
            fail($sformatf("move done after %0d of %0d steps", move_steps, move_count));
          end

          // Word rule
          unique case (boundary_kind)
            KIND_ENTRY: begin
              frozen_run = 0;
              if (freq_applied != restore_word) begin
                fail($sformatf("hold entry word %h, expected %h", freq_applied, restore_word));
              end
            end
            KIND_HELD: begin
              if (freq_applied != word_before) begin
                fail("word changed in hold");
              end
            end
            default: begin
              if (freq_applied == expected_word) begin
                frozen_run = 0;
              end else if (freq_applied == word_before) begin
                frozen_run++;
                if (frozen_run > max_frozen_run) begin
                  max_frozen_run = frozen_run;
                end
                if (frozen_run > PREP_SLOTS) begin
                  fail("word held for too many slots");
                end
              end else begin
                fail($sformatf("word %h is neither the new word %h nor the held %h",
                               freq_applied, expected_word, word_before));
              end
            end
          endcase

          // History: the applied set enters it, and a landed load keeps only the sets saved
          // at the boundaries of its preparation
          if (save_due) begin
            for (int i = HISTORY_DEPTH - 1; i > 0; i--) begin
              history[i] = history[i-1];
            end
            history[0] = freq_applied;
            if (history_valid < HISTORY_DEPTH) history_valid++;
            if (history_run < HISTORY_DEPTH) history_run++;
          end
          if (load_landed) begin
            prep_saves = 0;
            for (int b = 0; b < PREP_SLOTS; b++) begin
              if (slot_saved[(slot - b) % RING]) begin
                prep_saves++;
              end
            end
            if (history_valid > prep_saves) history_valid = prep_saves;
            if (history_run > prep_saves) history_run = prep_saves;
          end
        end

        // Plan of the coming boundary, sampled where the device samples it
        plan_corr        = longint'(freq_corr);
        plan_shadow_freq = synth_shadow.freq;
        plan_active_freq = synth_active.freq;
      end

      if (qualified && !qualified_before) begin
        history_run = 0;
      end
      qualified_before = qualified;
      if (!ctrl.pll_enable) begin
        history_valid = 0;
        history_run   = 0;
        disabled_since_save = 1'b1;
      end else if (timing.slot_phase == 4'd0 && save_due) begin
        disabled_since_save = 1'b0;
      end

      // SAMPLES OF THIS CLOCK, TWO CLOCKS BEHIND THE TIMER
      if (c >= 2) begin
        slot = (c - 2) >> 4;
        word = slot_word[slot % RING];
        advance(word, (((c - 2) & 15) == 0) ? slot_step[slot % RING] : 0);
        if (synth_bus.base_even != model_base) begin
          fail($sformatf("B %h, model %h", synth_bus.base_even, model_base));
        end
        if (u_synth.pll_even_q != model_pll) begin
          fail("P differs from the model");
        end
        for (int q = 2; q <= MAX_DENOMINATOR; q++) begin
          if (longint'(synth_bus.wrap[q]) != mod_pos(model_wraps, q)) begin
            fail($sformatf("wrap counter %0d holds %0d, model %0d", q, synth_bus.wrap[q],
                           mod_pos(model_wraps, q)));
          end
        end
        for (int k = 0; k < NUM_CHANNELS; k++) begin
          if (phase[k].ratio != slot_ratio[slot % RING][k]) begin
            fail($sformatf("channel %0d runs ratio %h, expected %h", k, phase[k].ratio,
                           slot_ratio[slot % RING][k]));
          end
          exact_phase(slot_ratio[slot % RING][k], model_base, model_wraps, theta, rem);
          if (phase[k].theta_even != theta || phase[k].rem_even != rem) begin
            fail($sformatf("channel %0d even sample: %h r%0d, model %h r%0d", k,
                           phase[k].theta_even, phase[k].rem_even, theta, rem));
          end
        end
        advance(word, 0);
        if (synth_bus.base_odd != model_base || u_synth.pll_odd_q != model_pll) begin
          fail("odd B or P differs from the model");
        end
        for (int k = 0; k < NUM_CHANNELS; k++) begin
          exact_phase(slot_ratio[slot % RING][k], model_base, model_wraps, theta, rem);
          if (phase[k].theta_odd != theta || phase[k].rem_odd != rem) begin
            fail($sformatf("channel %0d odd sample: %h r%0d, model %h r%0d", k,
                           phase[k].theta_odd, phase[k].rem_odd, theta, rem));
          end
        end
        samples_checked += 2;
      end

      // STROBES
      slot = c >> 4;
      if (!timing.slot_last && (synth_land || chan_land != '0 || refuse != '0 || rot_refused ||
                                history_save || hold_entry)) begin
        fail("strobe outside the last clock of a slot");
      end
      if (synth_land && !synth_pending) begin
        fail("synthesizer land without a pending commit");
      end

      // LAST CLOCK OF A SLOT: THE BOUNDARY
      if (timing.slot_last) begin
        word_before   = freq_applied;
        expected_word = ((synth_land ? plan_shadow_freq : plan_active_freq) + plan_corr) & MASK;
        save_due      = ctrl.pll_enable && !hold && qualified;
        load_landed   = (chan_land != '0);
        move_done_due = rot_done;

        if (!held && hold && ctrl.pll_enable) begin
          held          = 1'b1;
          boundary_kind = KIND_ENTRY;
          hold_entries++;
          if (history_valid == 0) begin
            restore_word = freq_applied;
          end else begin
            index = (history_run > ctrl.hold_history) ? ctrl.hold_history : 0;
            restore_word = history[index];
            restores++;
            if (index > 0) begin
              deep_restores++;
            end
          end
          if (disabled_since_save) begin
            entries_after_disable++;
          end
          if (slot + 1 - last_refuse_slot <= 3 && history_valid > PREP_SLOTS) begin
            holds_after_refusal++;
          end
          if (slot + 1 - last_land_slot <= 3) begin
            holds_after_load++;
          end
        end else if (held) begin
          boundary_kind = KIND_HELD;
          if (!(hold && ctrl.pll_enable)) begin
            held = 1'b0;
            return_slot = slot + 1;
          end
        end else begin
          boundary_kind = KIND_NORMAL;
        end
        slot_saved[(slot + 1) % RING] = save_due;
        if (history_save != save_due) begin
          fail($sformatf("history save %0b, expected %0b", history_save, save_due));
        end
        if (hold_entry != (boundary_kind == KIND_ENTRY)) begin
          fail($sformatf("hold entry strobe %0b at a boundary of kind %s", hold_entry,
                         boundary_kind.name()));
        end
        if (boundary_kind == KIND_ENTRY) begin
          if (restore_valid != (history_valid != 0)) begin
            fail($sformatf("restore valid %0b with %0d sets kept", restore_valid, history_valid));
          end else if (restore_valid && restore_index != index) begin
            fail($sformatf("restore index %0d, expected %0d", restore_index, index));
          end
        end
        if (boundary_kind != KIND_NORMAL && (synth_land || chan_land != '0 || refuse != '0 ||
                                             rot_refused)) begin
          fail("land strobe in hold");
        end

        // Synthesizer commit
        if (synth_land) begin
          synth_land_slot = slot + 1;
          if (synth_shadow.rot_start) begin
            if (rot_refused) begin
              starts_refused++;
              if (!rot_status.busy) begin
                fail("start refused while the rotator is idle");
              end
            end else begin
              if (rot_status.busy) begin
                fail("start accepted during a move");
              end
              rot_latched = longint'(synth_shadow.rot_step) << ROT_SHIFT;
              move_count  = (synth_shadow.rot_count < 0) ? -int'(synth_shadow.rot_count) :
                                                           int'(synth_shadow.rot_count);
              move_interval = (synth_shadow.rot_interval == 0) ? 1 : synth_shadow.rot_interval;
              move_steps    = 0;
              move_elapsed  = 0;
              if (rot_done != (move_count == 0)) begin
                fail("done event at a start");
              end
              if (synth_shadow.rot_count < 0) begin
                rot_latched = -rot_latched;
                moves_down++;
              end else if (synth_shadow.rot_count > 0) begin
                moves_up++;
              end
            end
          end else if (rot_refused) begin
            fail("refusal without a start");
          end
          synth_shadow = '{freq: synth_shadow.freq, rot_step: synth_shadow.rot_step,
                           rot_count: synth_shadow.rot_count,
                           rot_interval: synth_shadow.rot_interval, rot_start: 1'b0};
          synth_active = synth_shadow;
          synth_pending          = 1'b0;
        end else if (rot_refused) begin
          fail("refusal without a land");
        end

        // Channel commits
        for (int k = 0; k < NUM_CHANNELS; k++) begin
          if (refuse[k] && chan_land[k]) begin
            fail("land strobe raised for a refused load");
          end
          if (chan_land[k] || refuse[k]) begin
            logic too_fast;
            if (!chan_load_req[k]) begin
              fail("land or refusal without a load request");
            end
            too_fast = (longint'(chan_shadow[k].p) * freq_applied) >=
                       (longint'(chan_shadow[k].q) << (ACC_W - 1));
            if (too_fast != refuse[k]) begin
              fail($sformatf("channel %0d refusal %0b, expected %0b", k, refuse[k], too_fast));
            end
            if (refuse[k]) begin
              loads_refused++;
              last_refuse_slot = slot + 1;
            end else begin
              chan_active[k] = chan_shadow[k];
              loads_done++;
              last_land_slot = slot + 1;
              if (rot_status.busy) begin
                loads_near_step++;
              end
            end
            chan_pending[k] = 1'b0;
          end else if (chan_pending[k] && !chan_load_req[k]) begin
            chan_pending[k] = 1'b0;
          end
        end
      end
      remaining_before = rot_status.remaining;
    end
  end

  // STIMULUS GENERATION
  typedef enum logic [2:0] {
    HOLD_UNQUALIFIED,
    HOLD_QUALIFIED,
    HOLD_LOST,
    HOLD_RELOCK
  } hold_phase_e;

  hold_phase_e hold_phase;
  int unsigned hold_timer;
  logic        relock_loss;

  int          move_size;
  logic [31:0] move_step;
  int unsigned move_interval_draw;
  longint unsigned freq_draw;

  function automatic int unsigned pick(input int unsigned low, input int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  task automatic commit_ratio(input int k, input int unsigned p, input int unsigned q,
                              input int unsigned a);
    chan_shadow[k].p     = RATIO_W'(p);
    chan_shadow[k].q     = RATIO_W'(q);
    chan_shadow[k].align = RATIO_W'(a);
    chan_pending[k]      = 1'b1;
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      // PLL correction, new every frame
      if (timing.frame_phase == 2'd1) begin
        freq_corr <= freq_corr + ACC_W'(longint'($signed($urandom % 65536)) - 32768);
      end

      // The directed cases drive hold and commits themselves
      if (!directed) begin
        // Channel 2 ratio changes, channels 0 and 1 stay at 1/5 and 2/1
        if (!chan_pending[2] && ($urandom % 1500) == 0) begin
          int unsigned q;
          q = pick(1, 31);
          if (($urandom % 8) == 0) begin
            commit_ratio(2, chan_active[2].p, chan_active[2].q, chan_active[2].align);
          end else if (($urandom % 2) == 0) begin
            commit_ratio(2, pick(1, 31), q, pick(0, q - 1));
          end else begin
            commit_ratio(2, pick(1, 3), q, pick(0, q - 1));
          end
        end

        // Frequency commits and rotator moves
        if (!synth_pending && ($urandom % 2500) == 0) begin
          freq_draw    = NOMINAL + longint'($urandom % 1000000) * 64'd1000;
          synth_shadow = '{freq: ACC_W'(freq_draw),
                           rot_step: synth_shadow.rot_step, rot_count: synth_shadow.rot_count,
                           rot_interval: synth_shadow.rot_interval, rot_start: 1'b0};
          synth_pending     = 1'b1;
        end else if (!synth_pending && ($urandom % (rot_status.busy ? 800 : 3000)) == 0) begin
          // Random values are drawn into variables first, because the simulator can call
          // $urandom once per word of a wide struct expression.
          move_size     = int'(pick(0, 12));
          move_size     = (($urandom % 2) == 0) ? move_size : -move_size;
          move_step     = $urandom;
          move_interval_draw = pick(0, 4);
          synth_shadow  = '{freq: synth_shadow.freq, rot_step: move_step, rot_count: 16'(move_size),
                            rot_interval: 16'(move_interval_draw), rot_start: 1'b1};
          synth_pending = 1'b1;
        end

        // A ratio change right before a loss
        if (hold_phase == HOLD_QUALIFIED && loads_done != 0 &&
            (timing.timestamp >> 4 == last_land_slot + 1 ||
             timing.timestamp >> 4 == last_refuse_slot + 1) && ($urandom % 2) == 0) begin
          hold_timer = 0;
        end

        // Reference loss and return
        if (timing.slot_phase == 4'(pick(0, 15))) begin
          if (hold_timer != 0) begin
            hold_timer--;
          end
        end
        if (hold_timer == 0) begin
          unique case (hold_phase)
            HOLD_UNQUALIFIED: begin
              // A disabled PLL never qualifies, and some losses come before qualification
              if (!ctrl.pll_enable) begin
              end else if (($urandom % 4) == 0) begin
                hold       <= 1'b1;
                hold_phase <= HOLD_LOST;
                hold_timer = pick(1, 30);
              end else begin
                qualified  <= 1'b1;
                hold_phase <= HOLD_QUALIFIED;
                hold_timer = pick(5, 300);
              end
            end
            HOLD_QUALIFIED: begin
              qualified  <= 1'b0;
              hold       <= 1'b1;
              hold_phase <= HOLD_LOST;
              hold_timer = pick(1, 60);
            end
            HOLD_LOST: begin
              hold <= 1'b0;
              // With HOLD_QUALIFY at zero the PLL qualifies as soon as it returns
              if (ctrl.pll_enable && ($urandom % 4) == 0) begin
                qualified  <= 1'b1;
                hold_phase <= HOLD_QUALIFIED;
                hold_timer = pick(1, 12);
              end else begin
                hold_phase <= HOLD_RELOCK;
                relock_loss = ($urandom % 3) == 0;
                hold_timer = relock_loss ? pick(1, 8) : pick(20, 200);
              end
            end
            default: begin
              if (relock_loss) begin
                hold       <= 1'b1;
                hold_phase <= HOLD_LOST;
                hold_timer = pick(1, 30);
                relock_losses++;
              end else begin
                hold_phase <= HOLD_UNQUALIFIED;
                hold_timer = pick(5, 100);
              end
            end
          endcase
        end

        // Occasional PLL disable, which ends the hold action
        if (($urandom % 50000) == 0) begin
          ctrl.pll_enable <= 1'b0;
          qualified       <= 1'b0;
          if (hold_phase == HOLD_QUALIFIED) begin
            hold_phase <= HOLD_UNQUALIFIED;
            hold_timer = pick(5, 100);
          end
        end else if (!ctrl.pll_enable && ($urandom % 5000) == 0) begin
          ctrl.pll_enable <= 1'b1;
        end
        if (hold_phase == HOLD_UNQUALIFIED && timing.slot_phase == 4'd5 && ($urandom % 500) == 0) begin
          ctrl.hold_history <= 3'($urandom);
        end
      end
    end
  end

  // DIRECTED HOLD CASES
  // Each case raises hold at a chosen point of a move, a preparation or a landing, and
  // checks the rules of the specification's table of meeting requests on top of the model.
  task automatic at_phase(input int unsigned phase);
    @(negedge clk iff timing.slot_phase == 4'(phase));
  endtask

  task automatic wait_landed();
    int unsigned guard;
    guard = 0;
    while (synth_pending || chan_pending != '0) begin
      @(negedge clk);
      guard++;
      if (guard > STALL_SLOTS * 16) $fatal(1, "directed commit did not land");
    end
  endtask

  task automatic qualify(input int unsigned slots);
    qualified <= 1'b1;
    repeat (slots) at_phase(15);
  endtask

  // hold from mid-slot for a number of boundaries, released mid-slot
  task automatic hold_for(input int unsigned boundaries);
    hold      <= 1'b1;
    qualified <= 1'b0;
    repeat (boundaries) at_phase(15);
    at_phase(6);
    hold <= 1'b0;
  endtask

  task automatic commit_word(input longint unsigned word);
    synth_shadow = '{freq: ACC_W'(word), rot_step: synth_shadow.rot_step,
                     rot_count: synth_shadow.rot_count, rot_interval: synth_shadow.rot_interval,
                     rot_start: 1'b0};
    synth_pending = 1'b1;
  endtask

  task automatic directed_move();
    logic [15:0] remaining;
    int unsigned slots;
    int unsigned expected_slots;
    synth_shadow = '{freq: synth_shadow.freq, rot_step: 32'h0003_1000, rot_count: 16'sd6,
                     rot_interval: 16'd2, rot_start: 1'b1};
    synth_pending = 1'b1;
    wait_landed();
    while (rot_status.remaining > 16'd4) @(negedge clk);
    at_phase(7);
    if (!rot_status.busy) fail("directed move: not running at the hold");
    remaining = rot_status.remaining;
    // the boundaries from entry to return neither step nor count towards the interval
    expected_slots = 1 + 2 * remaining - move_elapsed;
    hold_for(6);
    if (rot_status.remaining != remaining) fail("directed move: stepped during hold");
    slots = 0;
    while (rot_status.busy && slots <= expected_slots) begin
      at_phase(0);
      slots++;
    end
    if (slots != expected_slots) begin
      fail($sformatf("directed move: last step %0d boundaries from return, expected %0d", slots,
                     expected_slots));
    end
    $display("directed: hold in a move kept %0d steps, last step %0d boundaries from return",
             remaining, slots);
  endtask

  task automatic directed_preparation();
    commit_ratio(2, 5, 7, 3);
    @(negedge clk iff synth_bus.prep);
    at_phase(15);
    at_phase(9);
    if (!synth_bus.prep) fail("directed preparation: not preparing at the hold");
    hold_for(4);
    if (chan_active[2] != ratio_t'{p: 5'd1, q: 5'd3, align: 5'd1}) begin
      fail("directed preparation: ratio changed during hold");
    end
    wait_landed();
    if (last_land_slot <= return_slot || last_land_slot > return_slot + 1 + 8) begin
      fail($sformatf("directed preparation: landed %0d slots after return",
                     last_land_slot - return_slot));
    end
    $display("directed: hold in a preparation, load landed %0d slots after return",
             last_land_slot - return_slot);
  endtask

  task automatic directed_word_landing();
    at_phase(14);
    commit_word(NOMINAL + 64'd777000);
    // the plan in slot phase 0 takes the commit, so the next boundary would land it
    at_phase(0);
    at_phase(14);
    if (!u_synth.plan_land_q) fail("directed landing: no landing planned");
    hold      <= 1'b1;
    qualified <= 1'b0;
    at_phase(0);
    if (!synth_pending) fail("directed landing: landed on the entry boundary");
    repeat (3) at_phase(15);
    at_phase(6);
    hold <= 1'b0;
    wait_landed();
    if (synth_land_slot != return_slot + 1) begin
      fail($sformatf("directed landing: word landed %0d slots after return",
                     synth_land_slot - return_slot));
    end
    $display("directed: hold on a word landing, landed %0d slot after return",
             synth_land_slot - return_slot);
  endtask

  task automatic directed_load_landing();
    commit_ratio(2, 1, 3, 1);
    @(negedge clk iff u_synth.plan_target_q);
    at_phase(14);
    hold      <= 1'b1;
    qualified <= 1'b0;
    at_phase(0);
    if (!chan_pending[2]) fail("directed load landing: landed on the entry boundary");
    repeat (3) at_phase(15);
    at_phase(6);
    hold <= 1'b0;
    wait_landed();
    if (last_land_slot <= return_slot || last_land_slot > return_slot + 1 + 8) begin
      fail($sformatf("directed load landing: landed %0d slots after return",
                     last_land_slot - return_slot));
    end
    $display("directed: hold on a load landing, landed %0d slots after return",
             last_land_slot - return_slot);
  endtask

  task automatic run_directed();
    wait_landed();
    qualify(12);
    directed_word_landing();
    qualify(12);
    directed_load_landing();
    qualify(12);
    directed_preparation();
    qualify(12);
    directed_move();
    qualified <= 1'b0;
    hold_phase = HOLD_UNQUALIFIED;
    hold_timer = 50;
  endtask

  // WATCHDOG
  // A pending commit must land within STALL_SLOTS slots unless the reference is held.
  always @(posedge clk) begin
    if (rst_n) begin
      if ((synth_pending || chan_pending != '0) && !(hold && ctrl.pll_enable)) begin
        stall_clocks++;
        if (stall_clocks > STALL_SLOTS * 16) begin
          $fatal(1, "a pending commit has not landed in %0d slots", STALL_SLOTS);
        end
      end else begin
        stall_clocks = 0;
      end
    end
  end

  // MAIN
  longint unsigned clocks;
  int unsigned     seed;

  initial begin
    if (!$value$plusargs("clocks=%d", clocks)) begin
      clocks = 200000;
    end
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end

    rst_n         = 1'b0;
    errors        = 0;
    ctrl          = '0;
    ctrl.pll_enable   = 1'b1;
    ctrl.hold_history = 3'd2;
    synth_shadow  = '{freq: '0, rot_step: '0, rot_count: '0, rot_interval: 16'd1, rot_start: 1'b0};
    synth_active  = synth_shadow;
    synth_pending = 1'b0;
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      chan_shadow[k] = '{p: 5'd1, q: 5'd1, align: 5'd0};
      chan_active[k] = chan_shadow[k];
    end
    chan_pending  = '0;
    freq_corr     = '0;
    hold          = 1'b0;
    qualified     = 1'b0;
    model_base    = 0;
    model_wraps   = 0;
    model_pll     = 0;
    rot_latched   = 0;
    history_valid = 0;
    history_run   = 0;
    held          = 1'b0;
    boundary_kind = KIND_NORMAL;
    expected_word = 0;
    restore_word  = 0;
    plan_corr     = 0;
    plan_shadow_freq = 0;
    plan_active_freq = 0;
    save_due      = 1'b0;
    load_landed   = 1'b0;
    move_done_due = 1'b0;
    move_steps    = 0;
    move_count    = 0;
    move_interval = 1;
    move_elapsed  = 0;
    samples_checked = 0;
    loads_done = 0;
    loads_refused = 0;
    loads_near_step = 0;
    moves_up = 0;
    moves_down = 0;
    starts_refused = 0;
    steps_seen = 0;
    hold_entries = 0;
    restores = 0;
    deep_restores = 0;
    relock_losses = 0;
    holds_after_load = 0;
    holds_after_refusal = 0;
    entries_after_disable = 0;
    word_before   = 0;
    remaining_before = 0;
    qualified_before = 1'b0;
    frozen_run    = 0;
    max_frozen_run = 0;
    last_land_slot = 0;
    last_refuse_slot = 0;
    disabled_since_save = 1'b0;
    stall_clocks  = 0;
    return_slot   = 0;
    synth_land_slot = 0;
    directed      = 1'b1;
    hold_phase    = HOLD_UNQUALIFIED;
    hold_timer    = 50;
    relock_loss   = 1'b0;
    for (int i = 0; i < HISTORY_DEPTH; i++) begin
      history[i] = 0;
    end
    for (int i = 0; i < RING; i++) begin
      slot_word[i]  = 0;
      slot_step[i]  = 0;
      slot_saved[i] = 1'b0;
      for (int k = 0; k < NUM_CHANNELS; k++) begin
        slot_ratio[i][k] = chan_active[k];
      end
    end

    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // Starting configuration
    @(negedge clk);
    synth_shadow = '{freq: ACC_W'(NOMINAL), rot_step: '0, rot_count: '0, rot_interval: 16'd1,
                     rot_start: 1'b0};
    synth_pending     = 1'b1;
    commit_ratio(0, 1, 5, 0);
    commit_ratio(1, 2, 1, 0);
    commit_ratio(2, 3, 7, 2);
    run_directed();
    directed = 1'b0;

    while (timing.timestamp < clocks) begin
      @(posedge clk);
    end

    $display("clocks %0d, samples checked per channel %0d", clocks, samples_checked);
    $display("loads %0d, refused %0d, during a move %0d", loads_done, loads_refused, loads_near_step);
    $display("moves up %0d, down %0d, starts refused %0d, steps %0d", moves_up, moves_down,
             starts_refused, steps_seen);
    $display("hold entries %0d, restores %0d, deeper than newest %0d, after a load %0d, losses in re-lock %0d",
             hold_entries, restores, deep_restores, holds_after_load, relock_losses);
    $display("hold entries after a refused load %0d, after a disable with no new set %0d",
             holds_after_refusal, entries_after_disable);
    $display("longest held word outside hold %0d slots", max_frozen_run);

    // Short runs from the simulator must still see loads and holds, long runs every case
    if (loads_done < 1 || hold_entries < 1 || steps_seen < 1) begin
      fail("a required case did not occur");
    end
    if (clocks >= 1000000 &&
        (loads_done < 3 || loads_refused < 1 || moves_up < 1 || moves_down < 1 ||
         starts_refused < 1 || hold_entries < 3 || restores < 1 || deep_restores < 1 ||
         relock_losses < 1 || holds_after_load < 1 || loads_near_step < 1 ||
         holds_after_refusal < 1 || entries_after_disable < 1)) begin
      fail("a required case did not occur");
    end
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish(0);
  end

endmodule
