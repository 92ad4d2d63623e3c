// Dropout tests, included inside ub_top_tb

  // DROPOUT SET-UP
  localparam real DROP_POWER = PLL_TEST_AMPLITUDE * PLL_TEST_AMPLITUDE;  // REF_POWER of the source, (4 A)^2 / 2^4
  localparam int DROP_DEBOUNCE = 16;
  localparam int DROP_QUALIFY = 64;
  localparam int DROP_HISTORY = 2;
  localparam int DROPOUTS_PER_GROUP = 10;
  localparam longint DROP_LONGEST = 40000;  // 500 us
  localparam longint DROP_SHORTEST = 400;
  localparam longint RELOCK_LIMIT = 32000;  // 400 us
  localparam real RELOCK_TOLERANCE = 1.0 / 360.0;  // turns of channel phase
  localparam real RETURN_OFFSET_HZ = 300.0;
  localparam real REFERENCE_OFFSET_MAX_HZ = 600.0;
  localparam real AMBIGUOUS_TURNS = 0.2 / 360.0;  // a return this close to half a turn may go either way
  localparam real HOLD_STEP_TOLERANCE = 0.2 / 360.0;
  // A qualified set carries a proportional term of at most PLL_KP PLL_LOCK_THRESHOLD 2^8 word LSB, and the
  // integrator adds its own noise. A word saved while pulling sits near the correction limit instead.
  localparam real HELD_WORD_LIMIT_HZ = real'(PLL_TEST_KP) * real'(PLL_TEST_THRESHOLD) * 256.0 * SAMPLE_RATE
                                       / 281474976710656.0 + 100.0;
  localparam int TRACK_CLOCKS = 32;
  localparam int CONFIRM_CLOCKS = 2048;
  localparam int ENTRY_LIMIT = 96;  // clocks from the first silent sample to hold read back
  localparam int RETURN_SLACK = 96;  // clocks past the debounce for the CIC, the monitor and the boundary
  localparam int LAND_LIMIT = 9 * 16 + 8;  // preparation of up to 8 slots, the boundary and the poll

  int          drop_p[NUM_CHANNELS];
  int          drop_align[NUM_CHANNELS];
  int          drop_q[NUM_CHANNELS];
  int          drop_setpoint_phase[NUM_CHANNELS];
  int          drop_debounce;
  real         drop_relation_before[NUM_CHANNELS];  // channel relations before the loss, turns
  real         drop_coherence[NUM_CHANNELS];
  longint      drop_clock;
  longint      drop_return;
  longint      drop_hold_fall;
  longint      drop_entry_seen;  // completion clock of the first read that showed hold
  logic [31:0] drop_count_before;
  int          drop_losses;
  real         drop_slowest_us;
  real         drop_worst_deg;
  real         drop_worst_hold_deg;
  real         drop_worst_word_hz;
  string       drop_slowest_what;
  string       drop_worst_what;

  function automatic bit dropout_budget(input string name, output longint clocks);
    clocks = 0;
    if (name.len() > 9 && name.substr(0, 8) == "dropouts-") begin
      clocks = 800000;
      return 1'b1;
    end
    case (name)
      "dropout-half":   clocks = 180000;
      "dropout-spark":  clocks = 90000;
      "dropout-ratio":  clocks = 100000;
      "dropout-ramp":   clocks = 25000;
      "dropout-trip":   clocks = 50000;
      "dropout-commit": clocks = 70000;
      "dropout-edge":   clocks = 80000;
      "dropout-reset":  clocks = 110000;
      "dropout-rotator": clocks = 50000;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic run_dropout_test(input string name, output bit known);
    known = 1'b1;
    if (name.len() > 9 && name.substr(0, 8) == "dropouts-") begin
      test_dropouts(name.substr(9, name.len() - 1).atoi());
      return;
    end
    case (name)
      "dropout-half":   test_dropout_half();
      "dropout-spark":  test_dropout_spark();
      "dropout-ratio":  test_dropout_ratio();
      "dropout-ramp":   test_dropout_ramp();
      "dropout-trip":   test_dropout_trip();
      "dropout-commit": test_dropout_commit();
      "dropout-edge":   test_dropout_edge();
      "dropout-reset":  test_dropout_reset();
      "dropout-rotator": test_dropout_rotator();
      default: known = 1'b0;
    endcase
  endtask

  // CHANNEL RELATIONS
  // Phase of each DAC against p/q of the source's unwrapped phase through the
  // transmit lag, less the setpoint phase, in turns. The coherence is the
  // length of the mean unit phasor, near 1 when the channel runs at p/q.
  task automatic drop_sample_relations(input int clocks, output real relation[NUM_CHANNELS]);
    real sum_re[NUM_CHANNELS];
    real sum_im[NUM_CHANNELS];
    real re;
    real im;
    real ref_turns;
    real angle;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      sum_re[ch] = 0.0;
      sum_im[ch] = 0.0;
    end
    for (int c = 0; c < clocks; c++) begin
      @(negedge clk);
      ref_turns = reference.total_at(2 * (clock_count - 1) - TX_LAG_SAMPLES);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        ub_dac_model::phasor(dac_data[ch].s0, dac_data[ch].s1,
                             LOOP_CARRIER_TURNS * real'(drop_p[ch]) / real'(drop_q[ch]), 0, re, im);
        angle = $atan2(im, re) / (2.0 * PI)
                - wrap_turns(real'(drop_p[ch]) * ref_turns / real'(drop_q[ch]))
                - real'(drop_setpoint_phase[ch]) / 262144.0;
        sum_re[ch] += $cos(2.0 * PI * angle);
        sum_im[ch] += $sin(2.0 * PI * angle);
      end
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      relation[ch] = $atan2(sum_im[ch], sum_re[ch]) / (2.0 * PI);
      drop_coherence[ch] = hypot(sum_re[ch], sum_im[ch]) / real'(clocks);
    end
  endtask

  // Relation error of a channel once P has moved by m whole turns against the source
  function automatic real relation_error(input int ch, input real relation, input int m);
    return wrap_half(relation - drop_relation_before[ch] - real'(drop_p[ch] * m) / real'(drop_q[ch]));
  endfunction

  function automatic real random_unit();
    return real'($urandom_range(1000000, 0)) / 1000000.0;
  endfunction

  // HOST ACCESS
  task automatic write_monitor(input real low, input real high, input int debounce);
    apb.write_ok(ctrl_addr(REG_MON_LOW), 32'(longint'(low)));
    apb.write_ok(ctrl_addr(REG_MON_HIGH), 32'(longint'(high)));
    apb.write_ok(ctrl_addr(REG_MON_DEBOUNCE), 32'(debounce));
    drop_debounce = debounce;
  endtask

  task automatic commit_ctrl_now(input string what);
    longint start;
    longint done;
    logic [31:0] value;
    timed_write(global_addr(REG_COMMIT), 32'h1 << COMMIT_CTRL_BIT, start);
    do begin
      timed_read(global_addr(REG_COMMIT), value, done);
    end while (value[COMMIT_CTRL_BIT] && done < start + 40);
    check(!value[COMMIT_CTRL_BIT] && done <= start + 16 + 4,
          $sformatf("%s: control bank landed %0d clocks after its commit", what, done - start));
  endtask

  // Reads PLL_STATE until the bit has the level, giving the completion clock or -1
  task automatic wait_pll_state(input int bit_index, input bit level, input longint limit_clock,
                                output longint seen, output logic [31:0] value);
    longint done;
    seen = -1;
    while (clock_count < limit_clock) begin
      timed_read(global_addr(REG_PLL_STATE), value, done);
      if (value[bit_index] == level) begin
        seen = done;
        break;
      end
    end
  endtask

  task automatic read_pll_freq(output longint word);
    logic [31:0] low;
    logic [31:0] high;
    apb.read_ok(global_addr(REG_PLL_FREQ_LO), low);
    apb.read_ok(global_addr(REG_PLL_FREQ_HI), high);
    word = longint'({high[15:0], low});
  endtask

  // The reference comes back on its own phase line from the given clock on
  function automatic void end_dropout(input longint at_clock);
    reference.dropout_until = 2 * at_clock;
  endfunction

  // LOCKED START
  // The pll-lock set-up with the monitor, constant drives on every channel and
  // the cavity and forward inputs at zero. The word applies first, or in the
  // same commit as the PLL enable when together is set. A reference that has
  // never been tracked is never held, so hold must stay low through the start.
  task automatic dropout_start(input real offset_hz, input bit together);
    lock_channel_t plan;
    longint locked_at;
    logic [31:0] value;
    logic [31:0] banks;
    int held;
    plant_on = 1'b1;
    reference.amplitude = PLL_TEST_AMPLITUDE;
    reference.offset_hz = offset_hz;
    reference.jump(real'($urandom_range(359, 0)));
    force_all_inputs(16'sd0);
    adc_forced[0] = 1'b0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      plan = lock_plan(ch);
      drop_p[ch] = plan.p;
      drop_align[ch] = plan.align;
      drop_q[ch] = plan.q;
      drop_setpoint_phase[ch] = plan.sp_phase;
    end
    drop_slowest_us = 0.0;
    drop_worst_deg = 0.0;
    drop_worst_hold_deg = 0.0;
    drop_worst_word_hz = 0.0;
    drop_slowest_what = "none";
    drop_worst_what = "none";
    drop_losses = 0;

    write_freq(HOLD_IQ_FREQ_WORD);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      write_chan(ch, REG_RATIO, ratio_word(drop_p[ch], drop_q[ch], drop_align[ch]));
      write_chan(ch, REG_KP_RE, 32'd1024);
      write_chan(ch, REG_SP_AMP, 32'd40000);
      write_chan(ch, REG_SP_PHASE, 32'(drop_setpoint_phase[ch]));
    end
    banks = commit_all_channels() | (32'h1 << COMMIT_SYNTH_BIT);
    if (!together) begin
      commit_and_wait(banks, 400);
      banks = 32'h0;
    end

    apb.write_ok(ctrl_addr(REG_PLL_KP), 32'(PLL_TEST_KP));
    apb.write_ok(ctrl_addr(REG_PLL_KI), 32'(PLL_TEST_KI));
    apb.write_ok(ctrl_addr(REG_PLL_CORR_LIMIT), 32'(PLL_TEST_CORR_LIMIT));
    apb.write_ok(ctrl_addr(REG_PLL_LOCK_THRESHOLD), 32'(PLL_TEST_THRESHOLD));
    write_monitor(0.25 * DROP_POWER, 0.5 * DROP_POWER, DROP_DEBOUNCE);
    apb.write_ok(ctrl_addr(REG_HOLD_HISTORY), 32'(DROP_HISTORY));
    apb.write_ok(ctrl_addr(REG_HOLD_QUALIFY), 32'(DROP_QUALIFY));
    apb.write_ok(ctrl_addr(REG_CTRL), 32'h1);
    apb.write_ok(global_addr(REG_IRQ_ENABLE), (32'h1 << STATUS_REF_LOSS) | (32'h1 << STATUS_REF_RETURN));
    banks |= 32'h1 << COMMIT_CTRL_BIT;
    apb.write_ok(global_addr(REG_COMMIT), banks);
    held = 0;
    repeat (100) begin
      apb.read_ok(global_addr(REG_PLL_STATE), value);
      if (value[PLL_STATE_HOLD]) held++;
    end
    check(held == 0, $sformatf("%0d reads show hold while starting on a reference never tracked", held));
    expect_read(global_addr(REG_COMMIT), 32'h0, "every start-up commit landed");
    wait_lock(locked_at);
    check(locked_at > 0, "PLL locks before the first dropout");
    apb.read_ok(global_addr(REG_REF_POWER), value);
    check(real'(value) > 0.9 * DROP_POWER && real'(value) < 1.1 * DROP_POWER,
          $sformatf("REF_POWER %0d against %.0f for the source", value, DROP_POWER));
    apb.read_ok(global_addr(REG_PLL_STATE), value);
    check(value[PLL_STATE_REF_PRESENT] && !value[PLL_STATE_HOLD],
          $sformatf("PLL_STATE %h: reference present and no hold once locked", value));
    // The first arrival after reset is neither a loss nor a return.
    apb.read_ok(global_addr(REG_STATUS), value);
    check(!value[STATUS_REF_LOSS] && !value[STATUS_REF_RETURN],
          $sformatf("STATUS %h: no ref_loss or ref_return for the first arrival", value));
    expect_read(global_addr(REG_DROPOUT_COUNT), 32'h0, "DROPOUT_COUNT before any loss");
  endtask

  // LOSS
  // The loop is locked and qualified, and the relations are taken as the
  // ones every re-lock must come back to.
  task automatic hold_prepare(input string what);
    logic [31:0] value;
    wait_clocks(4 * DROP_QUALIFY + 16 * (DROP_HISTORY + 4));
    apb.read_ok(global_addr(REG_PLL_STATE), value);
    check(value[3:0] == 4'b1101, $sformatf("%s: PLL_STATE %h before the loss, expected locked, present, enabled",
                                           what, value));
    drop_sample_relations(400, drop_relation_before);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      check(abs_real(wrap_half(real'(drop_q[ch]) * drop_relation_before[ch]
                               - real'(drop_p[ch]) * drop_relation_before[0])) < real'(drop_q[ch]) * 0.5 / 360.0,
            $sformatf("%s: channel %0d at %0d/%0d on an allowed relation before the loss", what, ch,
                      drop_p[ch], drop_q[ch]));
    end
    apb.read_ok(global_addr(REG_DROPOUT_COUNT), drop_count_before);
    apb.write_ok(global_addr(REG_STATUS), 32'h1F);
    wait_clocks(2);
    check(irq === 1'b0, $sformatf("%s: irq_o low with STATUS clear", what));
  endtask

  // The source falls silent from a sample in the next few clocks. Hold must be
  // read back within ENTRY_LIMIT clocks, with the loss flagged and counted.
  task automatic hold_drop(input longint length, input string what);
    logic [31:0] value;
    logic [31:0] status;
    longint seen;
    drop_clock = clock_count + 8;
    drop_return = drop_clock + length;
    reference.dropout(2 * drop_clock, 2 * length);
    drop_losses++;
    wait_pll_state(PLL_STATE_HOLD, 1'b1, drop_clock + ENTRY_LIMIT + 40, seen, value);
    drop_entry_seen = seen;
    check(seen >= drop_clock && seen <= drop_clock + ENTRY_LIMIT,
          $sformatf("%s: hold read back in clock %0d, source silent from clock %0d", what, seen, drop_clock));
    check(!value[PLL_STATE_LOCKED] && !value[PLL_STATE_REF_PRESENT] && value[PLL_STATE_ENABLED],
          $sformatf("%s: PLL_STATE %h in clock %0d, the first read showing hold, expected not locked, no reference, enabled (source silent from clock %0d)",
                    what, value, seen, drop_clock));
    apb.read_ok(global_addr(REG_PLL_STATE), value);
    check(!value[PLL_STATE_LOCKED] && value[PLL_STATE_HOLD],
          $sformatf("%s: PLL_STATE %h on the next read in hold", what, value));
    apb.read_ok(global_addr(REG_STATUS), status);
    check(status[STATUS_REF_LOSS] && status[STATUS_PLL_UNLOCK] && !status[STATUS_REF_RETURN],
          $sformatf("%s: STATUS %h after the loss, expected ref_loss and pll_unlock", what, status));
    check(irq === 1'b1, $sformatf("%s: irq_o from ref_loss", what));
    expect_read(global_addr(REG_DROPOUT_COUNT), drop_count_before + 1, $sformatf("%s: DROPOUT_COUNT", what));
    apb.read_ok(global_addr(REG_REF_POWER), value);
    check(real'(value) < 0.25 * DROP_POWER, $sformatf("%s: REF_POWER %0d in hold", what, value));
    apb.write_ok(global_addr(REG_STATUS), 32'h1F);
    wait_clocks(2);
    check(irq === 1'b0, $sformatf("%s: irq_o low after the STATUS clear", what));
  endtask

  // RETURN
  // Channel 0 runs at 1/1, so its relation gives the drift of P against the
  // source's own continuation. The source comes back at jump turns from the
  // phase that P reaches at the return, and offset_change Hz away from its old
  // frequency. Every channel must follow channel 0 at p/q during the hold. A
  // fresh channel has just loaded a ratio, so its relation before the loss is
  // taken from the hold instead.
  task automatic hold_return(input real jump, input real offset_change, input int fresh_channel,
                             input string what);
    real relation_early[NUM_CHANNELS];
    real relation_late[NUM_CHANNELS];
    real coherence_late[NUM_CHANNELS];
    bit have_early;
    real early_center;
    real late_center;
    real drift;
    real rate;
    real target;
    real error;
    have_early = (drop_return - clock_count > 1200);
    if (have_early) begin
      wait_clocks(64);
      early_center = real'(clock_count) + 64.0;
      drop_sample_relations(128, relation_early);
    end
    check(clock_count < drop_return - 24 - 128, $sformatf("%s: no room for the hold measurement", what));
    wait_clock(drop_return - 24 - 128);
    late_center = real'(clock_count) + 64.0;
    drop_sample_relations(128, relation_late);
    coherence_late = drop_coherence;
    drift = wrap_half(relation_late[0] - drop_relation_before[0]);
    rate = have_early ? wrap_half(relation_late[0] - relation_early[0]) / (late_center - early_center) : 0.0;
    drop_worst_hold_deg = max_real(drop_worst_hold_deg, abs_real(360.0 * drift));
    if (have_early) begin
      drop_worst_word_hz = max_real(drop_worst_word_hz, abs_real(rate * 80.0e6));
      check(abs_real(rate * 80.0e6) < HELD_WORD_LIMIT_HZ,
            $sformatf("%s: held word %.1f Hz off the source before the loss", what, rate * 80.0e6));
    end
    for (int ch = 1; ch < NUM_CHANNELS; ch++) begin
      check(coherence_late[ch] > 0.99, $sformatf("%s: channel %0d coherent at %0d/%0d in hold (%.4f)", what, ch,
                                              drop_p[ch], drop_q[ch], coherence_late[ch]));
      if (ch == fresh_channel) begin
        if (have_early) begin
          error = wrap_half(relation_late[ch] - relation_early[ch] - real'(drop_p[ch]) / real'(drop_q[ch]) * (relation_late[0] - relation_early[0]));
          check(abs_real(error) < HOLD_STEP_TOLERANCE,
                $sformatf("%s: channel %0d runs at %0d/%0d of channel 0 in hold, error %.4f degree", what, ch,
                          drop_p[ch], drop_q[ch], 360.0 * error));
        end
        drop_relation_before[ch] = relation_late[ch] - real'(drop_p[ch]) / real'(drop_q[ch]) * drift;
      end else begin
        error = wrap_half(relation_late[ch] - drop_relation_before[ch] - real'(drop_p[ch]) / real'(drop_q[ch]) * drift);
        check(abs_real(error) < HOLD_STEP_TOLERANCE,
              $sformatf("%s: channel %0d follows channel 0 at %0d/%0d in hold, error %.4f degree", what, ch,
                        drop_p[ch], drop_q[ch], 360.0 * error));
      end
    end
    drift += rate * (real'(drop_return) - late_center);
    target = reference.total_at(2 * drop_return) + drift + jump;
    reference.restart(2 * drop_return, target, reference.offset_hz + offset_change);
    note($sformatf("%s: P drifted %.3f degree in hold (held word %.1f Hz off), source back %.3f degree from it, %.1f Hz",
                   what, 360.0 * drift, rate * 80.0e6, 360.0 * jump, offset_change));
  endtask

  // Hold falls no earlier than the debounce allows and soon after it, the
  // return is flagged, and the PLL locks within the re-lock limit.
  task automatic drop_watch_return(input string what, output longint lock_seen);
    logic [31:0] value;
    logic [31:0] status;
    longint done;
    longint earliest;
    longint latest;
    int early;
    earliest = drop_return + 4 * (drop_debounce - 1);
    latest = drop_return + 4 * drop_debounce + RETURN_SLACK;
    drop_hold_fall = -1;
    early = 0;
    while (clock_count < latest + 40) begin
      timed_read(global_addr(REG_PLL_STATE), value, done);
      if (!value[PLL_STATE_HOLD]) begin
        drop_hold_fall = done;
        break;
      end
      if (value[PLL_STATE_REF_PRESENT]) early++;
    end
    check(drop_hold_fall >= earliest && drop_hold_fall <= latest,
          $sformatf("%s: hold fell by clock %0d, source back in clock %0d, debounce %0d frames", what,
                    drop_hold_fall, drop_return, drop_debounce));
    check(early == 0, $sformatf("%s: ref_present read high %0d times while hold was still set", what, early));
    check(value[PLL_STATE_REF_PRESENT] && value[PLL_STATE_ENABLED],
          $sformatf("%s: PLL_STATE %h after the return", what, value));
    apb.read_ok(global_addr(REG_STATUS), status);
    check(status[STATUS_REF_RETURN], $sformatf("%s: STATUS %h after the return, expected ref_return", what, status));
    check(irq === 1'b1, $sformatf("%s: irq_o from ref_return", what));
    expect_read(global_addr(REG_DROPOUT_COUNT), drop_count_before + 1,
                $sformatf("%s: DROPOUT_COUNT unchanged by the return", what));
    apb.write_ok(global_addr(REG_STATUS), 32'h1F);
    lock_seen = -1;
    while (clock_count < drop_return + RELOCK_LIMIT) begin
      apb.read_ok(global_addr(REG_PLL_STATE), value);
      if (value[PLL_STATE_LOCKED]) begin
        lock_seen = clock_count;
        break;
      end
      wait_clocks(32);
    end
    check(lock_seen > 0, $sformatf("%s: PLL_STATE.locked within 400 us of the return", what));
  endtask

  // RE-LOCK
  // Channel 0's relation is unwrapped window by window from start_relation0, its
  // value at the return, so m counts the whole turns P has moved against the
  // source. The channel phase follows P by exactly p/q, so channel k must land
  // at its relation before the loss plus p m / q. P acquires the shorter way,
  // so m is zero, and a return within AMBIGUOUS_TURNS of half a turn may also
  // land at alternative_m. The re-lock time runs from the return to the first
  // window from which every channel stays within a degree.
  task automatic relock_track(input real start_relation0, input bit has_alternative, input int alternative_m,
                              input string what, output real relock_us, output real residual_deg);
    real relation[NUM_CHANNELS];
    real unwrapped;
    real worst;
    longint settled_since;
    longint window_start;
    longint lock_seen;
    int m;
    int worst_ch;
    bit settled;
    unwrapped = start_relation0;
    settled_since = -1;
    fork
      drop_watch_return(what, lock_seen);
      begin
        forever begin
          window_start = clock_count;
          drop_sample_relations(TRACK_CLOCKS, relation);
          unwrapped += wrap_half(relation[0] - unwrapped);
          m = int'($floor(unwrapped - drop_relation_before[0] + 0.5));
          settled = (window_start >= drop_return);
          for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
            if (abs_real(relation_error(ch, relation[ch], m)) >= RELOCK_TOLERANCE) settled = 1'b0;
          end
          if (!settled) settled_since = -1;
          else if (settled_since < 0) settled_since = window_start;
          if (settled_since >= 0 && clock_count - settled_since >= CONFIRM_CLOCKS) break;
          if (clock_count > drop_return + RELOCK_LIMIT + CONFIRM_CLOCKS) break;
        end
      end
    join

    drop_sample_relations(400, relation);
    unwrapped += wrap_half(relation[0] - unwrapped);
    m = int'($floor(unwrapped - drop_relation_before[0] + 0.5));
    worst = 0.0;
    worst_ch = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (abs_real(relation_error(ch, relation[ch], m)) > worst) begin
        worst = abs_real(relation_error(ch, relation[ch], m));
        worst_ch = ch;
      end
    end
    residual_deg = 360.0 * worst;
    relock_us = (settled_since < 0) ? 1.0e9 : real'(settled_since - drop_return) * CLOCK_PERIOD_NS / 1000.0;
    note($sformatf("%s: re-lock in %.1f us, P moved %0d turns against the source, worst residual %.3f degree on channel %0d",
                   what, relock_us, m, residual_deg, worst_ch));
    check(settled_since >= 0 && settled_since - drop_return <= RELOCK_LIMIT,
          $sformatf("%s: every channel within a degree of its relation within 400 us of the return", what));
    check(m == 0 || (has_alternative && m == alternative_m),
          $sformatf("%s: P moved %0d turns against the source, expected the shorter way", what, m));
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      check(abs_real(relation_error(ch, relation[ch], m)) < RELOCK_TOLERANCE,
            $sformatf("%s: channel %0d at %0d/%0d lands %.3f degree from its relation", what, ch, drop_p[ch],
                      drop_q[ch], 360.0 * relation_error(ch, relation[ch], m)));
      if (drop_q[ch] > 1) begin
        check(abs_real(wrap_half(relation[ch] - drop_relation_before[ch] - real'(drop_p[ch] * m) / real'(drop_q[ch])
                                 - 1.0 / real'(drop_q[ch]))) > 0.5 / real'(drop_q[ch]) - RELOCK_TOLERANCE
              && abs_real(wrap_half(relation[ch] - drop_relation_before[ch] - real'(drop_p[ch] * m) / real'(drop_q[ch])
                                    + 1.0 / real'(drop_q[ch]))) > 0.5 / real'(drop_q[ch]) - RELOCK_TOLERANCE,
              $sformatf("%s: channel %0d did not slip by 1/%0d turn", what, ch, drop_q[ch]));
      end
    end
    if (relock_us > drop_slowest_us) begin
      drop_slowest_us = relock_us;
      drop_slowest_what = what;
    end
    if (residual_deg > drop_worst_deg) begin
      drop_worst_deg = residual_deg;
      drop_worst_what = $sformatf("%s, channel %0d", what, worst_ch);
    end
  endtask

  // One dropout of the given length with the source coming back jump turns
  // from the hold phase
  task automatic one_dropout(input string what, input longint length, input real jump, input real offset_change);
    real relock_us;
    real residual_deg;
    bit has_alternative;
    note($sformatf("%s: %.1f us, back %.3f degree from the hold phase, %.1f Hz", what,
                   real'(length) * CLOCK_PERIOD_NS / 1000.0, 360.0 * jump, offset_change));
    hold_prepare(what);
    hold_drop(length, what);
    hold_return(jump, offset_change, -1, what);
    has_alternative = abs_real(abs_real(jump) - 0.5) < AMBIGUOUS_TURNS;
    relock_track(drop_relation_before[0] - jump, has_alternative, (jump < 0.0) ? 1 : -1, what, relock_us, residual_deg);
  endtask

  task automatic drop_summary(input string name);
    note($sformatf("DROPOUT RESULT %s: %0d dropouts, slowest re-lock %.1f us (%s), worst residual %.3f degree (%s), largest hold drift %.3f degree, held word up to %.1f Hz off, make test-top-%s-%s",
                   name, drop_losses, drop_slowest_us, drop_slowest_what, drop_worst_deg, drop_worst_what,
                   drop_worst_hold_deg, drop_worst_word_hz, name, BUILD_NAME));
  endtask

  // A random return phase in [-0.5, 0.5) turn that keeps clear of half a turn
  function automatic real random_jump();
    real jump;
    do begin
      jump = random_unit() - 0.5;
    end while (abs_real(jump) > 0.5 - AMBIGUOUS_TURNS);
    return jump;
  endfunction

  // FIFTY DROPOUTS
  // Ten per group, each group on its own seed. The first return of a group is
  // exactly half a turn from the hold phase, the second within a degree of
  // it, the third and fourth at +300 and -300 Hz, the fifth after 500 us.
  task automatic test_dropouts(input int group);
    int seed;
    real offset;
    real jump;
    real offset_change;
    longint length;
    string what;
    if (!$value$plusargs("dropout_seed=%d", seed)) seed = group;
    void'($urandom(32'(seed) * 32'd7919 + 32'd17));
    offset = real'($urandom_range(300, 0)) - 150.0;
    note($sformatf("dropout group %0d, seed %0d, reference offset %.0f Hz", group, seed, offset));
    dropout_start(offset, 1'b0);
    for (int i = 0; i < DROPOUTS_PER_GROUP; i++) begin
      length = (i == 4) ? DROP_LONGEST : longint'($urandom_range(32'(DROP_LONGEST), 32'(DROP_SHORTEST)));
      case (i)
        0: jump = -0.5;
        1: jump = (2.0 * random_unit() - 1.0) / 360.0;
        default: jump = random_jump();
      endcase
      case (i)
        2: offset_change = RETURN_OFFSET_HZ;
        3: offset_change = -RETURN_OFFSET_HZ;
        default: offset_change = RETURN_OFFSET_HZ * (2.0 * random_unit() - 1.0);
      endcase
      if (abs_real(reference.offset_hz + offset_change) > REFERENCE_OFFSET_MAX_HZ) offset_change = -offset_change;
      what = $sformatf("dropout %0d.%0d", group, i);
      one_dropout(what, length, jump, offset_change);
    end
    drop_summary($sformatf("dropouts-%0d", group));
  endtask

  // HALF-TURN RETURN ON EITHER BUILD
  task automatic test_dropout_half();
    void'($urandom(32'd4242));
    dropout_start(real'($urandom_range(300, 0)) - 150.0, 1'b0);
    one_dropout("half-turn return", longint'($urandom_range(32'(DROP_LONGEST), 20000)), -0.5,
                RETURN_OFFSET_HZ * (2.0 * random_unit() - 1.0));
    one_dropout("return within a degree", longint'($urandom_range(32'(DROP_LONGEST), 20000)),
                (2.0 * random_unit() - 1.0) / 360.0, RETURN_OFFSET_HZ * (2.0 * random_unit() - 1.0));
    one_dropout("return just short of half a turn", 8000, 0.5 - 1.0 / 360.0, 0.0);
    drop_summary("dropout-half");
  endtask

  // SECOND LOSS DURING A RE-LOCK
  // The source comes back 150 degrees from the hold phase and P pulls at the
  // correction limit. A second loss of 400 us meets P far from the source, and
  // the source then returns on its own phase line. Hold must restore a word
  // from the settled loop before the first loss, so P stays where it was and
  // acquires the shorter way, and every channel keeps its relation.
  task automatic test_dropout_spark();
    localparam int SPARK_DELAY = 400;
    localparam longint SECOND_LENGTH = 32000;
    real relation[NUM_CHANNELS];
    real relation_early[NUM_CHANNELS];
    real unwrapped;
    real jump;
    real remaining;
    real rate;
    real worst;
    longint seen;
    longint lock_seen;
    longint window_start;
    longint settled_since;
    longint spark_clock;
    longint window_early;
    logic [31:0] value;
    bit second_back;
    bit settled;
    int m;
    void'($urandom(32'd777));
    dropout_start(0.0, 1'b0);
    jump = (($urandom_range(1, 0) == 1) ? 150.0 : -150.0) / 360.0;
    hold_prepare("first loss");
    hold_drop(4000, "first loss");
    hold_return(jump, 0.0, -1, "first loss");

    unwrapped = drop_relation_before[0] - jump;
    remaining = -jump;
    second_back = 1'b0;
    settled_since = -1;
    spark_clock = -1;
    fork
      begin
        wait_pll_state(PLL_STATE_HOLD, 1'b0, drop_return + 4 * DROP_DEBOUNCE + RETURN_SLACK, seen, value);
        check(seen > 0, "first return: hold falls");
        wait_clocks(SPARK_DELAY);
        spark_clock = clock_count + 4;
        remaining = unwrapped - drop_relation_before[0];
        note($sformatf("second loss in clock %0d with P %.1f degree from the source", spark_clock,
                       360.0 * remaining));
        check(abs_real(remaining) > 60.0 / 360.0, "P still far from the source at the second loss");
        drop_count_before = drop_count_before + 1;
        reference.dropout(2 * spark_clock, 2 * SECOND_LENGTH);
        drop_clock = spark_clock;
        drop_return = spark_clock + SECOND_LENGTH;
        drop_losses++;
        wait_pll_state(PLL_STATE_HOLD, 1'b1, spark_clock + ENTRY_LIMIT + 40, seen, value);
        check(seen >= spark_clock && seen <= spark_clock + ENTRY_LIMIT,
              $sformatf("second loss: hold read back in clock %0d", seen));
        expect_read(global_addr(REG_DROPOUT_COUNT), drop_count_before + 1, "second loss: DROPOUT_COUNT");
        apb.write_ok(global_addr(REG_STATUS), 32'h1F);
        wait_clock(drop_return - 8);
        second_back = 1'b1;
        drop_watch_return("second return", lock_seen);
      end
      begin
        forever begin
          window_start = clock_count;
          drop_sample_relations(TRACK_CLOCKS, relation);
          unwrapped += wrap_half(relation[0] - unwrapped);
          if (spark_clock > 0 && window_start >= spark_clock + 400 && window_start < spark_clock + 400 + TRACK_CLOCKS) begin
            relation_early = relation;
            window_early = window_start;
          end
          if (spark_clock > 0 && window_start >= drop_return - 600 && window_start < drop_return - 600 + TRACK_CLOCKS) begin
            rate = wrap_half(relation[0] - relation_early[0]) / real'(window_start - window_early);
            note($sformatf("second hold: P moves %.2f Hz against the source", rate * 80.0e6));
            check(abs_real(rate * 80.0e6) < HELD_WORD_LIMIT_HZ,
                  "second hold restores a word from the settled loop, not the pulling one");
          end
          m = int'($floor(unwrapped - drop_relation_before[0] + 0.5));
          settled = second_back && window_start >= drop_return;
          for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
            if (abs_real(relation_error(ch, relation[ch], m)) >= RELOCK_TOLERANCE) settled = 1'b0;
          end
          if (!settled) settled_since = -1;
          else if (settled_since < 0) settled_since = window_start;
          if (settled_since >= 0 && clock_count - settled_since >= CONFIRM_CLOCKS) break;
          if (second_back && clock_count > drop_return + RELOCK_LIMIT + CONFIRM_CLOCKS) break;
        end
      end
    join

    drop_sample_relations(400, relation);
    unwrapped += wrap_half(relation[0] - unwrapped);
    m = int'($floor(unwrapped - drop_relation_before[0] + 0.5));
    note($sformatf("second return: re-lock in %.1f us, P moved %0d turns against the source",
                   real'(settled_since - drop_return) * CLOCK_PERIOD_NS / 1000.0, m));
    check(settled_since >= 0 && settled_since - drop_return <= RELOCK_LIMIT,
          "second return: every channel within a degree of its relation within 400 us");
    check(m == 0, $sformatf("second return: P moved %0d turns, expected the shorter way", m));
    worst = 0.0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      worst = max_real(worst, abs_real(relation_error(ch, relation[ch], m)));
      note($sformatf("second return: channel %0d at %0d/%0d, %.3f degree from its relation", ch, drop_p[ch],
                     drop_q[ch], 360.0 * relation_error(ch, relation[ch], m)));
      check(abs_real(relation_error(ch, relation[ch], m)) < RELOCK_TOLERANCE,
            $sformatf("second return: channel %0d at %0d/%0d keeps its alignment", ch, drop_p[ch], drop_q[ch]));
    end
    note($sformatf("DROPOUT RESULT dropout-spark: worst residual %.3f degree, make test-top-dropout-spark-%s",
                   360.0 * worst, BUILD_NAME));
  endtask

  // HOLD JUST AFTER A RATIO CHANGE
  // Channel 2 loads a new ratio and the source falls silent as the load lands,
  // so hold starts within three slots. The channel must run the new ratio's
  // steps in hold, sit on the exact relation q theta = p P (mod a turn) and
  // keep it through the re-lock. A third load is committed as the source falls
  // silent, so hold meets its preparation: it stays pending through the hold
  // and lands after the return on the exact relation.
  task automatic test_dropout_ratio();
    localparam int CHANNEL = 2;
    int new_p[2];
    int new_q[2];
    int new_align[2];
    int delays[2];
    logic [31:0] value;
    longint commit_done;
    longint done;
    longint previous;
    longint land;
    longint seen;
    real relock_us;
    real residual_deg;
    real fold;
    real jump;
    string what;
    new_p = '{2, 3};
    new_q = '{5, 4};
    new_align = '{1, 0};
    delays = '{0, 16};
    void'($urandom(32'd5151));
    dropout_start(real'($urandom_range(300, 0)) - 150.0, 1'b0);
    for (int c = 0; c < 2; c++) begin
      what = $sformatf("hold after the load of %0d/%0d", new_p[c], new_q[c]);
      hold_prepare(what);
      write_chan(CHANNEL, REG_RATIO, ratio_word(new_p[c], new_q[c], new_align[c]));
      timed_write(global_addr(REG_COMMIT), 32'h1 << (COMMIT_CHAN_BIT + CHANNEL), commit_done);
      previous = commit_done;
      land = -1;
      while (clock_count < commit_done + 400) begin
        timed_read(global_addr(REG_COMMIT), value, done);
        if (!value[COMMIT_CHAN_BIT+CHANNEL]) begin
          land = done;
          break;
        end
        previous = done;
      end
      check(land > 0, $sformatf("%s: the load lands", what));
      // The landing boundary lies between the last two reads.
      wait_clocks(delays[c]);
      drop_p[CHANNEL] = new_p[c];
      drop_q[CHANNEL] = new_q[c];
      hold_drop(8000, what);
      note($sformatf("%s: landed between clocks %0d and %0d, source silent from %0d, hold read in %0d", what,
                     previous, land, drop_clock, drop_entry_seen));
      // Both are slot boundaries, so hold starts within three slots of the landing.
      check(drop_entry_seen > 0 && drop_entry_seen - previous < 4 * 16,
            $sformatf("%s: hold entry within three slots of the landing", what));
      expect_read(chan_addr(CHANNEL, REG_CH_STATUS), 32'h0, $sformatf("%s: no ratio refusal", what));
      jump = random_jump();
      hold_return(jump, 0.0, CHANNEL, what);
      fold = wrap_half(real'(new_q[c]) * drop_relation_before[CHANNEL] - real'(new_p[c]) * drop_relation_before[0]);
      check(abs_real(fold) < real'(new_q[c]) * 0.2 / 360.0,
            $sformatf("%s: q theta = p P in hold, off by %.4f degree of channel phase", what,
                      360.0 * fold / real'(new_q[c])));
      relock_track(drop_relation_before[0] - jump, 1'b0, 0, what, relock_us, residual_deg);
    end

    what = "load of 4/5 met by hold";
    hold_prepare(what);
    write_chan(CHANNEL, REG_RATIO, ratio_word(4, 5, 2));
    apb.write_ok(global_addr(REG_COMMIT), 32'h1 << (COMMIT_CHAN_BIT + CHANNEL));
    hold_drop(6000, what);
    wait_clocks(400);
    expect_read(global_addr(REG_COMMIT), 32'h1 << (COMMIT_CHAN_BIT + CHANNEL), $sformatf("%s: pending in hold", what));
    hold_return(0.0, 0.0, -1, what);
    wait_commit_landed(32'h1 << (COMMIT_CHAN_BIT + CHANNEL), 4 * DROP_DEBOUNCE + RETURN_SLACK + LAND_LIMIT);
    check(clock_count > drop_return + 4 * (DROP_DEBOUNCE - 1), $sformatf("%s: lands after the return", what));
    wait_clocks(4000);
    drop_p[CHANNEL] = 4;
    drop_q[CHANNEL] = 5;
    drop_sample_relations(400, drop_relation_before);
    fold = wrap_half(5.0 * drop_relation_before[CHANNEL] - 4.0 * drop_relation_before[0]);
    check(drop_coherence[CHANNEL] > 0.99 && abs_real(fold) < 5.0 * 0.5 / 360.0,
          $sformatf("%s: channel %0d runs 4/5 on the exact relation after the return, fold %.4f degree", what,
                    CHANNEL, 360.0 * fold / 5.0));
    expect_read(chan_addr(CHANNEL, REG_CH_STATUS), 32'h0, $sformatf("%s: no ratio refusal", what));
    drop_summary("dropout-ratio");
  endtask

  // DROPOUT DURING A SETPOINT RAMP
  // The ramp test's loop with the PLL locked to a source at the nominal
  // frequency. A dropout of 20 us in mid-ramp must leave the amplitude ramp as
  // the model has it: no dip, no overshoot, 90% reached when the model reaches
  // it within 10 frames, phase steady.
  task automatic test_dropout_ramp();
    localparam longint RAMP_DROP_AFTER = 800;
    localparam longint RAMP_DROP_LENGTH = 1600;
    longint locked_at;
    longint start;
    longint shift;
    longint reached;
    longint seen;
    logic [31:0] value;
    real previous;
    void'($urandom(32'd3131));
    dropout_start(0.0, 1'b0);

    // Channel 0 drive off and its cavity empty before the ramp, as after reset
    write_chan(0, REG_SP_AMP, 32'd0);
    write_chan(0, REG_SP_PHASE, 32'd0);
    write_chan(0, REG_KP_RE, 32'd0);
    commit_and_wait(32'h1 << COMMIT_CHAN_BIT, 40);
    wait_clocks(2000);
    record_envelope = 1'b1;
    stats_channel = 0;
    adc_forced[1] = 1'b0;
    adc_forced[2] = 1'b0;
    write_loop_gains(0);
    write_chan(0, REG_RAMP_AMP_STEP, RAMP_AMP_STEP);
    write_chan(0, REG_RAMP_PHASE_STEP, RAMP_PHASE_STEP);
    start = (clock_count + 200) / 16 * 16;
    shift = start - LOOP_START_CLOCK;
    commit_at(32'h1 << COMMIT_CHAN_BIT, start);
    wait_clock(start + RAMP_DROP_AFTER);
    drop_clock = clock_count + 2;
    reference.dropout(2 * drop_clock, 2 * RAMP_DROP_LENGTH);
    wait_pll_state(PLL_STATE_HOLD, 1'b1, drop_clock + ENTRY_LIMIT + 40, seen, value);
    check(seen > 0, "hold during the ramp");
    wait_pll_state(PLL_STATE_HOLD, 1'b0, drop_clock + RAMP_DROP_LENGTH + 4 * DROP_DEBOUNCE + RETURN_SLACK, seen,
                   value);
    check(seen > drop_clock + RAMP_DROP_LENGTH, "hold ends after the return");
    wait_clock(RAMP_MOVE_CLOCK - 100 + shift);
    previous = 0.0;
    reached = -1;
    for (longint k = start + 3; k < RAMP_MOVE_CLOCK - 100 + shift; k += 4) begin
      check(env_amp[k] < 1.02 * RAMP_SETTLED, $sformatf("overshoot %.1f at clock %0d", env_amp[k], k));
      check(env_amp[k] > previous - 0.01 * RAMP_SETTLED,
            $sformatf("amplitude falls during the ramp at clock %0d", k));
      previous = max_real(previous, env_amp[k]);
      if (reached < 0 && env_amp[k] > 0.9 * RAMP_SETTLED) reached = k;
    end
    note($sformatf("amplitude ramp with a dropout reached 90%% at clock %0d, model %0d to %0d", reached - shift,
                   RAMP_REACH_LOW, RAMP_REACH_HIGH));
    check(reached - shift >= RAMP_REACH_LOW - 40 && reached - shift <= RAMP_REACH_HIGH + 40,
          "amplitude ramp duration with a dropout");
    for (longint k = start + 1003; k < RAMP_MOVE_CLOCK - 100 + shift; k += 4) begin
      check(abs_real(wrap_deg((env_phase[k] - env_phase[RAMP_MOVE_CLOCK - 101 + shift]) * 180.0 / PI)) < 1.5,
            $sformatf("phase moves during the amplitude ramp at clock %0d", k));
    end
    read_chan(0, REG_CAV_AMP, value);
    check(real'(value[17:0]) > 0.98 * HOLD_IQ_SP_AMP && real'(value[17:0]) < 1.02 * HOLD_IQ_SP_AMP,
          $sformatf("CAV_AMP %0d at the end of the ramp, setpoint %0d", value[17:0], HOLD_IQ_SP_AMP));
    record_envelope = 1'b0;
  endtask

  // TRIPS DURING A DROPOUT
  // Closed loops on every channel with the PLL locked, then a dropout in which
  // channel 0 trips on its interlock, channel 1 on collapse and channel 2 on
  // forward power. Each trip zeroes the DAC from the start edge + 3 and
  // latches its cause and time while hold lasts. After the return the channel
  // re-arms and its field ramps up again.
  task automatic start_dropout_loops();
    logic [31:0] banks;
    longint locked_at;
    dropout_start(0.0, 1'b0);
    apb.write_ok(global_addr(REG_IRQ_ENABLE), 32'h0);
    banks = '0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      write_chan(ch, REG_SP_AMP, 32'd0);
      write_chan(ch, REG_KP_RE, 32'd0);
      write_chan(ch, REG_COLLAPSE_THRESHOLD, 32'(TRIP_COLLAPSE_THRESHOLD));
      write_chan(ch, REG_COLLAPSE_FRAMES, 32'(TRIP_COLLAPSE_FRAMES));
      banks[COMMIT_CHAN_BIT+ch] = 1'b1;
    end
    commit_and_wait(banks, 40);
    wait_clocks(2000);
    for (int i = 1; i < NUM_INPUTS; i++) adc_forced[i] = 1'b0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      write_loop_gains(ch);
      write_chan(ch, REG_RATIO, ratio_word(1, 1, 0));
      write_chan(ch, REG_RAMP_AMP_STEP, 32'(TRIP_RAMP_STEP));
      write_chan(ch, REG_CH_IRQ_ENABLE, 32'h1 << CH_STATUS_TRIP);
      drop_p[ch] = 1;
      drop_q[ch] = 1;
    end
    commit_and_wait(banks, 400);
  endtask

  task automatic trip_in_dropout(input int unsigned ch, input int source);
    logic [31:0] value;
    longint seen;
    longint start;
    longint frame;
    longint readable;
    longint zero_from;
    longint trip_time;
    longint rearm_done;
    trip_cause_e cause;
    string what;
    what = $sformatf("%s trip of channel %0d in a dropout",
                     (source == 0) ? "interlock" : (source == 1) ? "collapse" : "forward", ch);
    drop_clock = clock_count + 8;
    reference.dropout(2 * drop_clock, 2 * 200000);
    wait_pll_state(PLL_STATE_HOLD, 1'b1, drop_clock + ENTRY_LIMIT + 40, seen, value);
    check(seen > 0, $sformatf("%s: hold", what));
    clear_records();
    record_dac = 1'b1;
    wait_clocks(200);
    case (source)
      0: begin
        cause = CAUSE_INTERLOCK;
        start = clock_count + 100;
        frame = start / 4;
        drop_interlock(ch, start, $urandom_range(12499, 1));
        wait_clock(start + 24);
        read_trip_time(ch, trip_time);
        check(trip_time >= start && trip_time <= start + TRIP_LATENCY_LIMIT - 1,
              $sformatf("%s: TRIP_TIME %0d, start edge %0d", what, trip_time, start));
        zero_from = start + TRIP_LATENCY_LIMIT - 1;
      end
      1: begin
        cause = CAUSE_COLLAPSE;
        frame = (clock_count + 100) / 4;
        remove_cavity_input(ch, frame);
        poll_register(ch, REG_CAV_AMP, cavity_phase % 2);
        readable = completing_clock(1'b1, TRIP_COLLAPSE_THRESHOLD, TRIP_COLLAPSE_FRAMES, cavity_phase, what);
        read_trip_time(ch, trip_time);
        check(trip_time > 4 * frame && trip_time <= readable + TRIP_LATENCY_LIMIT - 2,
              $sformatf("%s: TRIP_TIME %0d, condition readable in clock %0d", what, trip_time, readable));
        zero_from = readable + TRIP_LATENCY_LIMIT - 2;
      end
      default: begin
        cause = CAUSE_FORWARD;
        frame = (clock_count + 100) / 4;
        scale_forward(ch, frame, TRIP_FORWARD_FAULT);
        poll_register(ch, REG_FWD_AMP, forward_phase % 2);
        readable = completing_clock(1'b0, forward_threshold[ch], 1, forward_phase, what);
        read_trip_time(ch, trip_time);
        check(trip_time > 4 * frame && trip_time <= readable + TRIP_LATENCY_LIMIT - 2,
              $sformatf("%s: TRIP_TIME %0d, condition readable in clock %0d", what, trip_time, readable));
        zero_from = readable + TRIP_LATENCY_LIMIT - 2;
      end
    endcase
    expect_cause(ch, cause, 4'(cause), what);
    expect_state(ch, 1'b1, 1'b0, what);
    read_chan(ch, REG_CH_STATUS, value);
    check(value[CH_STATUS_TRIP], $sformatf("%s: CH_STATUS %h shows the trip", what, value));
    check(trip[ch] === 1'b1 && irq === 1'b1, $sformatf("%s: trip_o %b irq_o %b", what, trip[ch], irq));
    expect_drive_zero(ch, what);
    apb.read_ok(global_addr(REG_PLL_STATE), value);
    check(value[PLL_STATE_HOLD], $sformatf("%s: still in hold after the trip", what));

    // Source gone, reference back, then the re-arm
    case (source)
      0: interlocks.close_chain(ch, $urandom_range(12499, 1));
      1: adc_forced[1+2*ch] = 1'b0;
      default: forward_scale[ch] = 1.0;
    endcase
    wait_clocks(200);
    end_dropout(clock_count + 4);
    wait_pll_state(PLL_STATE_HOLD, 1'b0, clock_count + 4 * DROP_DEBOUNCE + RETURN_SLACK + 40, seen, value);
    check(seen > 0, $sformatf("%s: hold ends after the return", what));
    expect_tripped(ch, 1'b1, $sformatf("%s, after the return", what));
    wait_cavity_empty(ch);
    rearm(ch, rearm_done);
    wait_clocks(REARM_WINDOW);
    expect_state(ch, 1'b0, 1'b0, $sformatf("%s, re-armed after the return", what));
    expect_cause(ch, cause, 4'(cause), $sformatf("%s, kept after the re-arm", what));
    wait_clock(rearm_done + 110);
    record_dac = 1'b0;
    check_trip_record(ch, zero_from, rearm_done, trip_time, 1'b1, what);
    check_others(ch, 4 * frame, rearm_done + 100, what);
    apb.write_ok(chan_addr(ch, REG_CH_STATUS), 32'h1F);

    // The field ramps up from zero and is established again.
    wait_clocks(2 * TRIP_SETTLE_CLOCKS);
    expect_state(ch, 1'b0, 1'b1, $sformatf("%s, established again after the ramp", what));
    read_chan(ch, REG_CAV_AMP, value);
    check(real'(value[17:0]) > 0.98 * HOLD_IQ_SP_AMP && real'(value[17:0]) < 1.02 * HOLD_IQ_SP_AMP,
          $sformatf("%s: CAV_AMP %0d after the ramp, setpoint %0d", what, value[17:0], HOLD_IQ_SP_AMP));
  endtask

  task automatic test_dropout_trip();
    void'($urandom(32'd2929));
    start_dropout_loops();
    wait_clocks(2400);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      expect_state(ch, 1'b0, 1'b1, $sformatf("channel %0d settled", ch));
    end
    check(trip === '0 && irq === 1'b0, "trip_o and irq_o low before any trip");
    readable_phase(0, REG_CAV_AMP, cavity_phase);
    readable_phase(0, REG_FWD_AMP, forward_phase);
    set_forward_limits(NUM_CHANNELS);
    trip_in_dropout(0, 0);
    trip_in_dropout(1, 1);
    trip_in_dropout(2, 2);
  endtask

  // COMMITS DURING HOLD
  // The control bank lands at once, and its new debounce sets the return. A
  // synthesizer commit and a ratio change stay pending through the hold, a
  // shadow write to either bank is refused, the applied word stays frozen,
  // and both land at the first load boundary after the return.
  task automatic test_dropout_commit();
    localparam int CHANNEL = 2;
    localparam int NEW_DEBOUNCE = 64;
    logic [31:0] value;
    logic [31:0] pending;
    logic [47:0] new_word;
    longint word_before;
    longint word_after;
    longint done;
    longint last_held;
    longint land;
    longint first_clear;
    longint lock_seen;
    longint hold_fall;
    real relation[NUM_CHANNELS];
    real fold;
    real average;
    bit err;
    void'($urandom(32'd6161));
    dropout_start(real'($urandom_range(300, 0)) - 150.0, 1'b0);
    hold_prepare("commits in hold");
    hold_drop(12000, "commits in hold");

    apb.write_ok(ctrl_addr(REG_MON_DEBOUNCE), 32'(NEW_DEBOUNCE));
    commit_ctrl_now("control commit in hold");
    drop_debounce = NEW_DEBOUNCE;

    new_word = HOLD_IQ_FREQ_WORD + 48'(longint'(100.0 / SAMPLE_RATE * 281474976710656.0));
    read_pll_freq(word_before);
    write_freq(new_word);
    write_chan(CHANNEL, REG_RATIO, ratio_word(2, 5, 1));
    pending = (32'h1 << COMMIT_SYNTH_BIT) | (32'h1 << (COMMIT_CHAN_BIT + CHANNEL));
    apb.write_ok(global_addr(REG_COMMIT), pending);
    wait_clocks(600);
    expect_read(global_addr(REG_COMMIT), pending, "synthesizer and ratio commits pending in hold");
    read_chan(CHANNEL, REG_CH_STATE, value);
    check(value[CH_STATE_RATIO_PENDING], $sformatf("CH_STATE %h shows the ratio load pending in hold", value));
    apb.write(synth_addr(REG_FREQ_LO), 32'h1234_5678, err);
    check(err, "shadow write to the pending synthesizer bank refused");
    expect_read(synth_addr(REG_FREQ_LO), new_word[31:0], "synthesizer shadow kept");
    apb.write(chan_addr(CHANNEL, REG_RATIO), ratio_word(1, 3, 0), err);
    check(err, "shadow write to the pending channel bank refused");
    expect_read(chan_addr(CHANNEL, REG_RATIO), ratio_word(2, 5, 1), "channel shadow kept");
    read_pll_freq(word_after);
    check(word_after == word_before, $sformatf("applied word frozen in hold: %h then %h", word_before, word_after));

    // Return on the source's own phase line, with the commits watched
    wait_clock(drop_return - 200);
    end_dropout(drop_return);
    hold_fall = -1;
    land = -1;
    first_clear = -1;
    last_held = -1;
    while (clock_count < drop_return + 4 * NEW_DEBOUNCE + RETURN_SLACK + LAND_LIMIT + 40 && land < 0) begin
      timed_read(global_addr(REG_PLL_STATE), value, done);
      if (value[PLL_STATE_HOLD]) last_held = done;
      else if (hold_fall < 0) hold_fall = done;
      timed_read(global_addr(REG_COMMIT), value, done);
      if (first_clear < 0 && (value & pending) != pending) first_clear = done;
      if ((value & pending) == 0) land = done;
    end
    note($sformatf("return in clock %0d: hold last read in clock %0d, clear in %0d, first commit landed by %0d, both by %0d",
                   drop_return, last_held, hold_fall, first_clear, land));
    check(hold_fall >= drop_return + 4 * (NEW_DEBOUNCE - 1) && hold_fall <= drop_return + 4 * NEW_DEBOUNCE + RETURN_SLACK,
          $sformatf("hold falls after the committed debounce of %0d frames", NEW_DEBOUNCE));
    check(first_clear > last_held && hold_fall > 0, "pending commits land only after hold falls");
    check(land > 0 && land <= hold_fall + LAND_LIMIT, "pending commits land at the first load boundary after return");
    apb.read_ok(global_addr(REG_STATUS), value);
    check(value[STATUS_REF_RETURN], "ref_return after the return");
    apb.write_ok(global_addr(REG_STATUS), 32'h1F);

    // The new ratio sits on the exact relation once the PLL has locked again.
    lock_seen = -1;
    while (clock_count < drop_return + RELOCK_LIMIT) begin
      apb.read_ok(global_addr(REG_PLL_STATE), value);
      if (value[PLL_STATE_LOCKED]) begin
        lock_seen = clock_count;
        break;
      end
      wait_clocks(32);
    end
    check(lock_seen > 0, "locked again after the return");
    drop_p[CHANNEL] = 2;
    drop_q[CHANNEL] = 5;
    wait_clocks(400);
    drop_sample_relations(400, relation);
    fold = wrap_half(5.0 * relation[CHANNEL] - 2.0 * relation[0]);
    check(drop_coherence[CHANNEL] > 0.99 && abs_real(fold) < 5.0 * 0.5 / 360.0,
          $sformatf("channel %0d runs the new 2/5 ratio on the exact relation, fold %.4f degree", CHANNEL,
                    360.0 * fold / 5.0));
    expect_read(synth_addr(REG_FREQ_LO), new_word[31:0], "new word in the synthesizer bank");
    // The proportional term moves the applied word with the detector noise, so it is averaged.
    average = 0.0;
    repeat (64) begin
      read_pll_freq(word_after);
      average += (real'(word_after) - real'(HOLD_IQ_FREQ_WORD)) / 64.0 * SAMPLE_RATE / 281474976710656.0;
      wait_clocks($urandom_range(40, 20));
    end
    note($sformatf("applied word after the return: %.1f Hz from the old nominal word, source at %.1f Hz",
                   average, reference.offset_hz));
    check(abs_real(average - reference.offset_hz) < 20.0, "applied word tracks the source again");
  endtask

  // ROTATOR MOVE THROUGH A HOLD
  // A move of 30 one-degree steps, one every 4 slots, meets a dropout after
  // about ten steps. The move pauses in hold, ROT_STATE keeps its count, and
  // after the return the rest of the move runs. Every channel ends p/q of the
  // whole move away from its relation before the loss.
  task automatic test_dropout_rotator();
    localparam int STEPS = 30;
    localparam int STEP = 11930465;
    localparam int INTERVAL = 4;
    logic [31:0] value;
    logic [31:0] held;
    real step_turns;
    real jump;
    real relock_us;
    real residual_deg;
    int done_steps;
    void'($urandom(32'd7373));
    dropout_start(real'($urandom_range(300, 0)) - 150.0, 1'b0);
    hold_prepare("rotator move through a hold");
    step_turns = real'(STEP) * 65536.0 / 281474976710656.0;
    apb.write_ok(synth_addr(REG_ROT_STEP), 32'(STEP));
    apb.write_ok(synth_addr(REG_ROT_COUNT), 32'(STEPS));
    apb.write_ok(synth_addr(REG_ROT_INTERVAL), 32'(INTERVAL));
    apb.write_ok(synth_addr(REG_ROT_START), 32'h1);
    commit_and_wait(32'h1 << COMMIT_SYNTH_BIT, 300);
    do begin
      apb.read_ok(global_addr(REG_ROT_STATE), value);
    end while (value[0] && int'(value[31:16]) > STEPS - 10);
    hold_drop(6000, "rotator move through a hold");
    wait_clocks(64);
    apb.read_ok(global_addr(REG_ROT_STATE), held);
    wait_clocks(2000);
    expect_read(global_addr(REG_ROT_STATE), held, "move paused in hold");
    check(held[0] && int'(held[31:16]) > 0, $sformatf("ROT_STATE %h shows a paused move", held));
    done_steps = STEPS - int'(held[31:16]);
    note($sformatf("move paused after %0d of %0d steps", done_steps, STEPS));

    // B leads P by the steps done, so the relations take them in before the
    // hold phase of P is measured, and the rest of the move after it.
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      drop_relation_before[ch] += real'(drop_p[ch]) / real'(drop_q[ch]) * step_turns * real'(done_steps);
    end
    jump = random_jump();
    hold_return(jump, 0.0, -1, "rotator move through a hold");
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      drop_relation_before[ch] += real'(drop_p[ch]) / real'(drop_q[ch]) * step_turns * real'(STEPS - done_steps);
    end
    relock_track(drop_relation_before[0] - step_turns * real'(STEPS - done_steps) - jump, 1'b0, 0,
                 "rotator move through a hold", relock_us, residual_deg);
    expect_read(global_addr(REG_ROT_STATE), 32'h0, "move complete after the return");
    apb.read_ok(global_addr(REG_STATUS), value);
    check(value[STATUS_ROT_DONE], "rot_done once the move completes");
    drop_summary("dropout-rotator");
  endtask

  // EDGE CASES
  // Gaps of two clocks at each frame of a slot, the last two with a debounce
  // of 0, which acts as 1. A loss and a return within one slot are not a hold
  // entry, which the ports cannot show, so the bench requires the flags, the
  // count, a short hold and unmoved channels, and that one gap falls within a slot.
  task automatic short_losses();
    logic [31:0] value;
    logic [31:0] status;
    logic [31:0] count;
    longint done;
    longint from;
    real relation_before[NUM_CHANNELS];
    real relation[NUM_CHANNELS];
    longint first_held;
    longint last_held;
    int within_slot;
    int locked_in_hold;
    within_slot = 0;
    locked_in_hold = 0;
    write_monitor(0.8 * DROP_POWER, 0.9 * DROP_POWER, 1);
    commit_ctrl_now("monitor for short losses");
    for (int position = 0; position < 4; position++) begin
      if (position == 2) begin
        write_monitor(0.8 * DROP_POWER, 0.9 * DROP_POWER, 0);
        commit_ctrl_now("debounce of 0");
      end
      wait_clocks(2000);
      drop_sample_relations(200, relation_before);
      apb.read_ok(global_addr(REG_DROPOUT_COUNT), drop_count_before);
      apb.write_ok(global_addr(REG_STATUS), 32'h1F);
      from = (clock_count + 40) / 16 * 16 + 4 * position;
      reference.dropout(2 * from, 4);
      first_held = -1;
      last_held = -1;
      while (clock_count < from + 200) begin
        timed_read(global_addr(REG_PLL_STATE), value, done);
        if (value[PLL_STATE_HOLD]) begin
          if (first_held < 0) first_held = done;
          last_held = done;
          if (value[PLL_STATE_LOCKED]) locked_in_hold++;
        end
      end
      apb.read_ok(global_addr(REG_STATUS), status);
      apb.read_ok(global_addr(REG_DROPOUT_COUNT), count);
      note($sformatf("gap of 2 clocks at slot clock %0d: STATUS %h, DROPOUT_COUNT %0d to %0d, hold read from clock %0d to %0d",
                     4 * position, status, drop_count_before, count, first_held, last_held));
      check(status[STATUS_REF_LOSS] && status[STATUS_REF_RETURN],
            "a gap of two clocks below MON_LOW is declared as a loss and a return");
      check(count == drop_count_before + 1, "DROPOUT_COUNT counts the short loss once");
      check(first_held > 0 && last_held - first_held < 4 * 8,
            "hold is read back only while the reference is declared absent");
      // Hold between two reads that share a slot lies within that slot.
      if (first_held > 0 && (first_held - 3) / 16 == (last_held + 3) / 16) within_slot++;
      check(!value[PLL_STATE_HOLD] && value[PLL_STATE_REF_PRESENT], "short loss over");
      wait_clocks(2000);
      drop_sample_relations(200, relation);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        check(abs_real(wrap_half(relation[ch] - relation_before[ch])) < 0.5 / 360.0,
              $sformatf("channel %0d unmoved by a gap of 2 clocks", ch));
      end
    end
    check(within_slot > 0, "a loss and a return within one slot among the four gaps");
    check(locked_in_hold == 0, $sformatf("%0d reads in short losses show locked with hold", locked_in_hold));
    apb.write_ok(global_addr(REG_STATUS), 32'h1F);
    write_monitor(0.25 * DROP_POWER, 0.5 * DROP_POWER, DROP_DEBOUNCE);
    commit_ctrl_now("monitor back");
  endtask

  // DR-1: a return threshold above the real reference power keeps the hold
  // until a control commit corrects it during the hold.
  task automatic monitor_high_case();
    logic [31:0] value;
    longint seen;
    longint lock_seen;
    real relock_us;
    real residual_deg;
    write_monitor(0.25 * DROP_POWER, 2.0 * DROP_POWER, DROP_DEBOUNCE);
    commit_ctrl_now("MON_HIGH above the reference");
    hold_prepare("MON_HIGH above the reference");
    hold_drop(2000, "MON_HIGH above the reference");
    hold_return(0.0, 0.0, -1, "MON_HIGH above the reference");
    wait_clock(drop_return + 4 * DROP_DEBOUNCE + RETURN_SLACK + 400);
    apb.read_ok(global_addr(REG_PLL_STATE), value);
    check(value[PLL_STATE_HOLD] && !value[PLL_STATE_REF_PRESENT],
          $sformatf("PLL_STATE %h: no return below MON_HIGH", value));
    apb.read_ok(global_addr(REG_REF_POWER), value);
    check(real'(value) > 0.9 * DROP_POWER, $sformatf("REF_POWER %0d with the source back", value));
    write_monitor(0.25 * DROP_POWER, 0.5 * DROP_POWER, DROP_DEBOUNCE);
    commit_ctrl_now("MON_HIGH corrected in hold");
    drop_return = clock_count;
    relock_track(drop_relation_before[0], 1'b0, 0, "MON_HIGH corrected in hold", relock_us, residual_deg);
  endtask

  // Disabling the PLL in hold ends the hold, lets a pending synthesizer commit
  // land and runs the synthesizer open loop on the nominal word.
  task automatic disable_in_hold();
    logic [31:0] value;
    logic [47:0] new_word;
    longint seen;
    longint locked_at;
    real start_phase;
    real end_phase;
    real re;
    real im;
    real sum_re;
    real sum_im;
    real turns;
    int held;
    hold_prepare("PLL disabled in hold");
    hold_drop(60000, "PLL disabled in hold");
    new_word = HOLD_IQ_FREQ_WORD - 48'(longint'(500.0 / SAMPLE_RATE * 281474976710656.0));
    write_freq(new_word);
    apb.write_ok(global_addr(REG_COMMIT), 32'h1 << COMMIT_SYNTH_BIT);
    wait_clocks(300);
    expect_read(global_addr(REG_COMMIT), 32'h1 << COMMIT_SYNTH_BIT, "synthesizer commit pending in hold");
    apb.write_ok(ctrl_addr(REG_CTRL), 32'h0);
    commit_ctrl_now("PLL disable in hold");
    wait_pll_state(PLL_STATE_HOLD, 1'b0, clock_count + 40, seen, value);
    check(seen > 0 && !value[PLL_STATE_ENABLED], $sformatf("PLL_STATE %h: no hold once disabled", value));
    wait_commit_landed(32'h1 << COMMIT_SYNTH_BIT, LAND_LIMIT);

    // Channel 0 at the new nominal word: its phase against that carrier stays put.
    turns = real'(new_word) / 281474976710656.0;
    for (int w = 0; w < 2; w++) begin
      wait_clocks(w == 0 ? 100 : 2000);
      sum_re = 0.0;
      sum_im = 0.0;
      repeat (200) begin
        @(negedge clk);
        ub_dac_model::phasor(dac_data[0].s0, dac_data[0].s1, turns, 2 * (clock_count - 1), re, im);
        sum_re += re;
        sum_im += im;
      end
      if (w == 0) start_phase = $atan2(sum_im, sum_re);
      else end_phase = $atan2(sum_im, sum_re);
    end
    note($sformatf("PLL disabled: channel 0 moved %.4f degree against the nominal word in 2200 clocks",
                   wrap_deg((end_phase - start_phase) * 180.0 / PI)));
    check(abs_real(wrap_deg((end_phase - start_phase) * 180.0 / PI)) < 0.05,
          "synthesizer runs open loop on the nominal word once disabled");

    // PLL on again with the reference still away: no hold until it has been
    // seen, so a synthesizer commit lands as usual.
    apb.write_ok(ctrl_addr(REG_CTRL), 32'h1);
    commit_ctrl_now("PLL enabled again in the dropout");
    held = 0;
    repeat (100) begin
      apb.read_ok(global_addr(REG_PLL_STATE), value);
      if (value[PLL_STATE_HOLD] || value[PLL_STATE_REF_PRESENT] || !value[PLL_STATE_ENABLED]) held++;
    end
    check(held == 0, $sformatf("%0d reads show hold or a reference after a re-enable in the dropout", held));
    write_freq(HOLD_IQ_FREQ_WORD);
    commit_and_wait(32'h1 << COMMIT_SYNTH_BIT, LAND_LIMIT);

    // Reference back
    end_dropout(clock_count + 4);
    wait_lock(locked_at);
    check(locked_at > 0, "PLL locks again after the disable");
  endtask

  // The reference never comes back. Hold stays, the word stays frozen and
  // every channel keeps running at p/q of the held word.
  task automatic never_returns();
    logic [31:0] value;
    longint word_before;
    longint word_after;
    real relation_start[NUM_CHANNELS];
    real relation_end[NUM_CHANNELS];
    real error;
    int left;
    hold_prepare("reference never returns");
    hold_drop(10000000, "reference never returns");
    wait_clocks(64);
    read_pll_freq(word_before);
    drop_sample_relations(200, relation_start);
    left = 0;
    for (int poll = 0; poll < 40; poll++) begin
      wait_clocks(500);
      apb.read_ok(global_addr(REG_PLL_STATE), value);
      if (!value[PLL_STATE_HOLD] || value[PLL_STATE_REF_PRESENT] || value[PLL_STATE_LOCKED]) left++;
    end
    check(left == 0, $sformatf("hold held without a reference, %0d reads left it", left));
    read_pll_freq(word_after);
    check(word_after == word_before,
          $sformatf("applied word frozen while the reference stays away: %h then %h", word_before, word_after));
    drop_sample_relations(200, relation_end);
    for (int ch = 1; ch < NUM_CHANNELS; ch++) begin
      error = wrap_half(relation_end[ch] - relation_start[ch]
                        - real'(drop_p[ch]) / real'(drop_q[ch]) * wrap_half(relation_end[0] - relation_start[0]));
      check(drop_coherence[ch] > 0.99 && abs_real(error) < HOLD_STEP_TOLERANCE,
            $sformatf("channel %0d keeps p/q of channel 0 in a long hold, error %.4f degree", ch, 360.0 * error));
    end
    note($sformatf("reference never returns: P moved %.3f degree against the source's continuation in 20,000 clocks",
                   360.0 * wrap_half(relation_end[0] - relation_start[0])));
  endtask

  // MON_LOW set above MON_HIGH around a locked source. A steady reference
  // between them must never be lost, so the loop stays locked and out of hold.
  // A real dropout under the same thresholds is still declared and recovered.
  task automatic inverted_thresholds();
    logic [31:0] value;
    logic [31:0] status;
    logic [31:0] count_before;
    logic [31:0] count_after;
    logic [31:0] power;
    longint start;
    int reads;
    int held;
    int absent;
    int unlocked;
    write_monitor(1.2 * DROP_POWER, 0.5 * DROP_POWER, DROP_DEBOUNCE);
    commit_ctrl_now("MON_LOW above MON_HIGH");
    apb.read_ok(global_addr(REG_DROPOUT_COUNT), count_before);
    apb.write_ok(global_addr(REG_STATUS), 32'h1F);
    apb.read_ok(global_addr(REG_REF_POWER), power);
    start = clock_count;
    reads = 0;
    held = 0;
    absent = 0;
    unlocked = 0;
    while (clock_count < start + 40 * 4 * (DROP_DEBOUNCE + 1)) begin
      apb.read_ok(global_addr(REG_PLL_STATE), value);
      reads++;
      if (value[PLL_STATE_HOLD]) held++;
      if (!value[PLL_STATE_REF_PRESENT]) absent++;
      if (!value[PLL_STATE_LOCKED]) unlocked++;
    end
    apb.read_ok(global_addr(REG_DROPOUT_COUNT), count_after);
    apb.read_ok(global_addr(REG_STATUS), status);
    note($sformatf("REF_POWER %0d between MON_HIGH %0d and MON_LOW %0d: DROPOUT_COUNT %0d to %0d, of %0d reads %0d in hold, %0d absent, %0d unlocked",
                   power, longint'(0.5 * DROP_POWER), longint'(1.2 * DROP_POWER), count_before, count_after, reads,
                   held, absent, unlocked));
    check(real'(power) > 0.5 * DROP_POWER && real'(power) < 1.2 * DROP_POWER,
          "REF_POWER lies between the inverted thresholds");
    check(count_after == count_before, "a steady source between inverted thresholds declares no loss");
    check(held == 0 && absent == 0, "a steady source between inverted thresholds is never absent or held");
    check(unlocked == 0, "the PLL stays locked with inverted thresholds");
    check(!status[STATUS_REF_LOSS] && !status[STATUS_REF_RETURN] && !status[STATUS_PLL_UNLOCK],
          $sformatf("STATUS %h: no loss, return or unlock with inverted thresholds", status));
    one_dropout("dropout with MON_LOW above MON_HIGH", 4000, 0.0, 0.0);
    write_monitor(0.25 * DROP_POWER, 0.5 * DROP_POWER, DROP_DEBOUNCE);
    commit_ctrl_now("monitor back after inverted thresholds");
  endtask

  task automatic test_dropout_edge();
    void'($urandom(32'd8383));
    dropout_start(real'($urandom_range(300, 0)) - 150.0, 1'b0);
    inverted_thresholds();
    short_losses();
    monitor_high_case();
    disable_in_hold();
    never_returns();
  endtask

  // RESET IN A DROPOUT
  // A reset in hold with APB traffic running, an access in the first clock
  // after the release, reset values, then a locked start and a full dropout.
  task automatic test_dropout_reset();
    logic [31:0] value;
    longint done;
    bit err;
    real relock_us;
    real residual_deg;
    void'($urandom(32'd9494));
    dropout_start(real'($urandom_range(300, 0)) - 150.0, 1'b0);
    hold_prepare("reset in hold");
    hold_drop(30000, "reset in hold");
    wait_clocks(1000);
    // The traffic stops at the transfer that the reset abandons.
    fork
      begin
        while (rst_n === 1'b1) begin
          apb.write(chan_addr(0, REG_SP_PHASE), $urandom, err);
          if (rst_n === 1'b1) apb.read(global_addr(REG_PLL_STATE), value, err);
        end
      end
      begin
        wait_clocks($urandom_range(40, 10));
        apply_reset($urandom_range(4, 2));
      end
    join
    timed_read(global_addr(REG_ID), value, done);
    check(value == ID_VALUE && done == 1, $sformatf("ID read %h completed in clock %0d after the release", value, done));
    expect_read(global_addr(REG_PLL_STATE), 32'h0, "PLL_STATE reset in a dropout");
    expect_read(global_addr(REG_DROPOUT_COUNT), 32'h0, "DROPOUT_COUNT reset");
    expect_read(global_addr(REG_STATUS), 32'h0, "STATUS reset");
    expect_read(global_addr(REG_COMMIT), 32'h0, "COMMIT reset");
    expect_read(ctrl_addr(REG_CTRL), 32'h0, "CTRL reset");
    expect_read(chan_addr(0, REG_SP_PHASE), 32'h0, "SP_PHASE reset after traffic");
    check(irq === 1'b0 && dac_data === '0, "irq_o and DAC low after the reset");

    // The source comes back on its phase line in the new clock count.
    reference.dropout(0, 0);
    dropout_start(reference.offset_hz, 1'b1);
    one_dropout("dropout after the reset", 20000, random_jump(), 0.0);
    drop_summary("dropout-reset");
  endtask
