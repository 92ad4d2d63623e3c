// Reference, PLL and synthesizer tests, included inside ub_top_tb

  // REFERENCE DETECTOR CHARACTERISTIC
  task automatic test_ref_sweep();
    localparam int STEPS = 360;
    localparam int FULL = 131071;
    int detector[STEPS];
    logic [31:0] value;
    int rising;
    int falling;
    int zero_at;
    int fall_at;
    real zero_deg;
    real delta;
    real expected;
    real scale;
    real power;
    int worst;

    plant_on = 1'b1;
    reference.amplitude = PLL_TEST_AMPLITUDE;
    reference.offset_hz = 0.0;
    start_synth(HOLD_IQ_FREQ_WORD);
    apb.write_ok(ctrl_addr(REG_CTRL), 32'h1);
    commit_and_wait(32'h1 << COMMIT_CTRL_BIT, 40);

    // Reference power is (I^2 + Q^2) / 2^4 with |z| = 4 A, within the image ripple
    wait_clocks(64);
    apb.read_ok(global_addr(REG_REF_POWER), value);
    power = real'(value);
    expected = (4.0 * PLL_TEST_AMPLITUDE) * (4.0 * PLL_TEST_AMPLITUDE) / 16.0;
    note($sformatf("REF_POWER %0d, expected %.0f", value, expected));
    check(power > 0.98 * expected && power < 1.02 * expected, "REF_POWER within 2%");
    apb.read_ok(global_addr(REG_PLL_STATE), value);
    check(value[PLL_STATE_ENABLED], "PLL_STATE.enabled");

    for (int s = 0; s < STEPS; s++) begin
      reference.jump(1.0);
      wait_clocks(44);
      apb.read_ok(global_addr(REG_PLL_DETECTOR), value);
      detector[s] = int'($signed(value[17:0]));
      check(value[31:18] == {14{value[17]}}, "PLL_DETECTOR sign extension");
    end

    rising = 0;
    falling = 0;
    zero_at = -1;
    fall_at = -1;
    for (int s = 0; s < STEPS; s++) begin
      int previous;
      previous = detector[(s + STEPS - 1) % STEPS];
      if (previous < 0 && detector[s] >= 0) begin
        rising++;
        zero_at = s;
      end
      if (previous >= 0 && detector[s] < 0) begin
        falling++;
        fall_at = s;
      end
    end
    note($sformatf("detector sweep: %0d rising and %0d falling zero crossings", rising, falling));
    check(rising == 1, "exactly one stable zero crossing");
    check(falling == 1, "exactly one sign change at the rails");
    if (rising != 1 || falling != 1) return;
    check(detector[fall_at] == -FULL && detector[(fall_at + STEPS - 1) % STEPS] == FULL,
          "the sign change away from zero jumps between the rails");
    check(abs_real(real'(detector[(zero_at + 180) % STEPS])) == real'(FULL), "no rest at 180 degrees");

    // Shape against the rule with the zero found by interpolation
    zero_deg = real'(zero_at) - real'(detector[zero_at]) /
               real'(detector[zero_at] - detector[(zero_at + STEPS - 1) % STEPS]);
    scale = 4.0 * PLL_TEST_AMPLITUDE;
    worst = 0;
    for (int s = 0; s < STEPS; s++) begin
      delta = wrap_deg(real'(s) - zero_deg);
      if (abs_real(abs_real(delta) - 90.0) < 1.5) continue;
      if (abs_real(delta) < 90.0) expected = scale * $sin(delta * PI / 180.0);
      else expected = (delta > 0.0) ? FULL : -FULL;
      if (abs_real(real'(detector[s]) - expected) > 0.005 * 131072.0) begin
        worst++;
        if (worst < 5) note($sformatf("detector %0d at %.1f degrees, rule gives %.0f", detector[s], delta, expected));
      end
    end
    check(worst == 0, $sformatf("%0d detector points off the rule by more than 0.5%% of full scale", worst));
  endtask

  // PLL LOCK AND CHANNEL PHASE RELATIONS
  typedef struct {
    int p;
    int q;
    int align;
    int sp_phase;
  } lock_channel_t;

  function automatic lock_channel_t lock_plan(input int ch);
    lock_channel_t plan;
    case (ch)
      0: plan = '{p: 1, q: 1, align: 0, sp_phase: 0};
      1: plan = '{p: 2, q: 1, align: 0, sp_phase: 40000};
      2: plan = '{p: 1, q: 5, align: 0, sp_phase: 90000};
      3: plan = '{p: 1, q: 5, align: 2, sp_phase: 90000};
      4: plan = '{p: 1, q: 1, align: 0, sp_phase: 200000};
      default: plan = '{p: 1, q: 5, align: 4, sp_phase: 10000};
    endcase
    return plan;
  endfunction

  // Phase of each channel's DAC against p/q of the unwrapped reference, with
  // the 18-sample transmit lag applied, in turns. The residual is folded by q
  // so that every allowed alignment maps to zero, and the offset is not.
  task automatic measure_relations(input longint from_clock, input int clocks,
                                   output real residual[NUM_CHANNELS], output real offset[NUM_CHANNELS]);
    real fold_re[NUM_CHANNELS];
    real fold_im[NUM_CHANNELS];
    real sum_re[NUM_CHANNELS];
    real sum_im[NUM_CHANNELS];
    real re;
    real im;
    real ref_turns;
    real angle;
    lock_channel_t plan;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      fold_re[ch] = 0.0;
      fold_im[ch] = 0.0;
      sum_re[ch] = 0.0;
      sum_im[ch] = 0.0;
    end
    wait_clock(from_clock);
    for (int c = 0; c < clocks; c++) begin
      @(negedge clk);
      ref_turns = reference.total_at(2 * (clock_count - 1) - TX_LAG_SAMPLES);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        plan = lock_plan(ch);
        ub_dac_model::phasor(dac_data[ch].s0, dac_data[ch].s1,
                             LOOP_CARRIER_TURNS * real'(plan.p) / real'(plan.q), 0, re, im);
        angle = $atan2(im, re) / (2.0 * PI)
                - wrap_turns(real'(plan.p) * ref_turns / real'(plan.q))
                - real'(plan.sp_phase) / 262144.0;
        sum_re[ch] += $cos(2.0 * PI * angle);
        sum_im[ch] += $sin(2.0 * PI * angle);
        fold_re[ch] += $cos(2.0 * PI * real'(plan.q) * angle);
        fold_im[ch] += $sin(2.0 * PI * real'(plan.q) * angle);
      end
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      residual[ch] = $atan2(fold_im[ch], fold_re[ch]) / (2.0 * PI);
      offset[ch] = $atan2(sum_im[ch], sum_re[ch]) / (2.0 * PI);
    end
  endtask

  function automatic real wrap_half(input real turns);
    return turns - $floor(turns + 0.5);
  endfunction

  task automatic test_pll_lock();
    logic [31:0] value;
    lock_channel_t plan;
    real residual[NUM_CHANNELS];
    real offset_before[NUM_CHANNELS];
    real offset_after[NUM_CHANNELS];
    real offset;
    real start_deg;
    real moved;
    real applied;
    real correction;
    real expected_correction;
    longint locked_at;
    longint lock_limit;

    plant_on = 1'b1;
    offset = ($urandom_range(1, 0) == 1) ? PLL_TEST_OFFSET_HZ : -PLL_TEST_OFFSET_HZ;
    start_deg = real'($urandom_range(359, 0));
    reference.amplitude = PLL_TEST_AMPLITUDE;
    reference.offset_hz = offset;
    reference.jump(start_deg);
    force_all_inputs(16'sd0);
    adc_forced[0] = 1'b0;
    note($sformatf("reference offset %.0f Hz, start phase %.0f degrees", offset, start_deg));

    write_freq(HOLD_IQ_FREQ_WORD);
    apb.write_ok(ctrl_addr(REG_PLL_KP), 32'(PLL_TEST_KP));
    apb.write_ok(ctrl_addr(REG_PLL_KI), 32'(PLL_TEST_KI));
    apb.write_ok(ctrl_addr(REG_PLL_CORR_LIMIT), 32'(PLL_TEST_CORR_LIMIT));
    apb.write_ok(ctrl_addr(REG_PLL_LOCK_THRESHOLD), 32'(PLL_TEST_THRESHOLD));
    apb.write_ok(ctrl_addr(REG_CTRL), 32'h1);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      plan = lock_plan(ch);
      write_chan(ch, REG_RATIO, ratio_word(plan.p, plan.q, plan.align));
      write_chan(ch, REG_KP_RE, 32'd1024);
      write_chan(ch, REG_SP_AMP, 32'd40000);
      write_chan(ch, REG_SP_PHASE, 32'(plan.sp_phase));
    end
    commit_and_wait(commit_all_channels() | 32'h3, 400);

    // Lock within the model's time plus the pipeline and the lock count
    wait_lock(locked_at);
    check(locked_at > 0, "PLL_STATE.locked within the model's lock time");
    apb.read_ok(global_addr(REG_PLL_STATE), value);
    check(value[PLL_STATE_ENABLED], "PLL_STATE.enabled");
    if (locked_at < 0) return;

    expect_read(global_addr(REG_STATUS), 32'h0, "no pll_unlock before the first lock");

    // Phase relation at every DAC
    measure_relations(clock_count + 400, 400, residual, offset_before);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      plan = lock_plan(ch);
      note($sformatf("channel %0d at %0d/%0d align %0d: folded residual %.5f turn, offset %.4f turn",
                     ch, plan.p, plan.q, plan.align, residual[ch], offset_before[ch]));
      check(abs_real(residual[ch]) < real'(plan.q) * 0.5 / 360.0,
            $sformatf("channel %0d holds its phase relation within 0.5 degree", ch));
    end

    // Two 1/5 channels on one base differ by their alignments
    for (int ch = 3; ch < NUM_CHANNELS; ch++) begin
      plan = lock_plan(ch);
      if (plan.q != 5) continue;
      moved = wrap_half(offset_before[ch] - offset_before[2] - real'(plan.align) / 5.0);
      check(abs_real(moved) < 0.5 / 360.0,
            $sformatf("channel %0d sits %0d/5 turn from channel 2, error %.5f turn", ch, plan.align, moved));
    end

    // A reload of the 1/5 channel with alignment 3 moves its DAC by 3/5 turn
    write_chan(2, REG_RATIO, ratio_word(1, 5, 3));
    commit_and_wait(32'h1 << (COMMIT_CHAN_BIT + 2), 300);
    measure_relations(clock_count + 200, 400, residual, offset_after);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      moved = wrap_half(offset_after[ch] - offset_before[ch] - ((ch == 2) ? 3.0 / 5.0 : 0.0));
      note($sformatf("channel %0d after the reload: offset %.4f turn", ch, offset_after[ch]));
      check(abs_real(moved) < 0.5 / 360.0,
            $sformatf("channel %0d offset after the alignment reload, error %.5f turn", ch, moved));
    end
    apb.read_ok(global_addr(REG_PLL_STATE), value);
    check(value[PLL_STATE_LOCKED], "still locked after the ratio load");

    // The applied word averages to the nominal word plus the reference
    // offset, while its proportional part moves with the detector noise.
    correction = 0.0;
    for (int r = 0; r < 128; r++) begin
      apb.read_ok(global_addr(REG_PLL_FREQ_LO), value);
      applied = real'(value);
      apb.read_ok(global_addr(REG_PLL_FREQ_HI), value);
      applied += real'(value[15:0]) * 4294967296.0;
      correction += (applied - real'(HOLD_IQ_FREQ_WORD)) / 128.0;
      wait_clocks($urandom_range(40, 20));
    end
    expected_correction = offset / SAMPLE_RATE * 281474976710656.0;
    note($sformatf("applied word correction %.0f, reference offset gives %.0f", correction, expected_correction));
    check(abs_real(correction - expected_correction) < 0.05 * abs_real(expected_correction),
          "PLL_FREQ holds the word plus the offset correction");


    // A jump of exactly half a turn must not rest: lock drops and returns,
    // and every channel comes back to one of its allowed relations.
    reference.jump(180.0);
    wait_clocks(40);
    apb.read_ok(global_addr(REG_PLL_STATE), value);
    check(!value[PLL_STATE_LOCKED], "lock drops after a half-turn jump");
    apb.read_ok(global_addr(REG_STATUS), value);
    check(value[STATUS_PLL_UNLOCK], "pll_unlock set when the lock falls");
    apb.write_ok(global_addr(REG_STATUS), 32'h1 << STATUS_PLL_UNLOCK);
    wait_lock(lock_limit);
    check(lock_limit > 0, "PLL locks again after a half-turn jump");
    if (lock_limit < 0) return;
    measure_relations(clock_count + 400, 400, residual, offset_after);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      plan = lock_plan(ch);
      if (ch == 2) plan.align = 3;
      note($sformatf("channel %0d after the jump: folded residual %.5f turn", ch, residual[ch]));
      check(abs_real(residual[ch]) < real'(plan.q) * 0.5 / 360.0,
            $sformatf("channel %0d holds an allowed relation after the jump", ch));
    end
  endtask

  // Polls PLL_STATE.locked, giving the lock clock or -1 after the model's time
  task automatic wait_lock(output longint locked_at);
    logic [31:0] value;
    longint limit;
    limit = clock_count + longint'(1.5 * real'(PLL_MODEL_LOCK_CLOCKS)) + 2000;
    locked_at = -1;
    while (clock_count < limit) begin
      apb.read_ok(global_addr(REG_PLL_STATE), value);
      if (value[PLL_STATE_LOCKED]) begin
        locked_at = clock_count;
        break;
      end
      wait_clocks(30);
    end
    note($sformatf("PLL locked at clock %0d, model needs %0d", locked_at, PLL_MODEL_LOCK_CLOCKS));
  endtask

  // GLOBAL ROTATOR
  // Phase of each channel's DAC against the bench carrier at p/q of the word, turns
  task automatic measure_offsets(input int clocks, output real offset[NUM_CHANNELS]);
    real sum_re[NUM_CHANNELS];
    real sum_im[NUM_CHANNELS];
    real re;
    real im;
    lock_channel_t plan;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      sum_re[ch] = 0.0;
      sum_im[ch] = 0.0;
    end
    for (int c = 0; c < clocks; c++) begin
      @(negedge clk);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        plan = lock_plan(ch);
        ub_dac_model::phasor(dac_data[ch].s0, dac_data[ch].s1,
                             LOOP_CARRIER_TURNS * real'(plan.p) / real'(plan.q), 2 * (clock_count - 1), re, im);
        sum_re[ch] += re;
        sum_im[ch] += im;
      end
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) offset[ch] = $atan2(sum_im[ch], sum_re[ch]) / (2.0 * PI);
  endtask

  // ROT_STATE is polled every three clocks from the commit on. Busy rises at
  // the start boundary and each step lowers the count interval slots later.
  task automatic check_step_timing(input int count, input int interval, input string what);
    logic [31:0] value;
    longint seen;
    longint previous;
    longint start_seen;
    longint start_before;
    int steps;
    int remaining;
    int slots;
    slots = (interval == 0) ? 1 : interval;
    steps = (count < 0) ? -count : count;
    previous = clock_count;
    start_seen = -1;
    remaining = steps;
    for (int poll = 0; poll < 200 * slots && remaining > steps - 4; poll++) begin
      @(negedge clk);
      seen = clock_count + 2;
      apb.read_ok(global_addr(REG_ROT_STATE), value);
      if (start_seen < 0 && value[0]) begin
        start_seen = seen;
        start_before = previous;
      end
      if (start_seen >= 0 && int'(value[31:16]) < remaining) begin
        remaining = int'(value[31:16]);
        // The step lands at edge start + 16 slots (steps - remaining) - 1.
        check(seen >= start_before + 16 * slots * (steps - remaining) - 1 &&
              previous < start_seen + 16 * slots * (steps - remaining),
              $sformatf("%s: step %0d seen between clocks %0d and %0d, start between %0d and %0d",
                        what, steps - remaining, previous, seen, start_before, start_seen));
      end
      previous = seen;
    end
    check(start_seen >= 0 && remaining <= steps - 4, $sformatf("%s: steps seen in ROT_STATE", what));
  endtask

  task automatic run_move(input int count, input int step, input int interval, input string what,
                          input bit try_restart);
    logic [31:0] value;
    real start_offset[NUM_CHANNELS];
    real end_offset[NUM_CHANNELS];
    real expected;
    real moved;
    lock_channel_t plan;
    int remaining_seen;
    longint landed;

    measure_offsets(200, start_offset);
    apb.write_ok(global_addr(REG_STATUS), 32'h1F);
    apb.write_ok(synth_addr(REG_ROT_STEP), 32'(step));
    apb.write_ok(synth_addr(REG_ROT_COUNT), 32'(count));
    apb.write_ok(synth_addr(REG_ROT_INTERVAL), 32'(interval));
    apb.write_ok(synth_addr(REG_ROT_START), 32'h1);
    apb.write_ok(global_addr(REG_COMMIT), 32'h1 << COMMIT_SYNTH_BIT);
    if (count != 0) check_step_timing(count, interval, what);
    wait_commit_landed(32'h1 << COMMIT_SYNTH_BIT, 300);
    landed = clock_count;
    expect_read(synth_addr(REG_ROT_START), 32'h0, "ROT_START clears once its commit has landed");
    apb.read_ok(global_addr(REG_ROT_STATE), value);
    note($sformatf("%s: ROT_STATE %h after the first steps", what, value));
    if (count != 0) begin
      check(value[0] == 1'b1, $sformatf("%s: busy during the move", what));
      remaining_seen = value[31:16];
      check(remaining_seen < (count < 0 ? -count : count) && remaining_seen > 0,
            $sformatf("%s: %0d steps remaining after the timed steps", what, remaining_seen));
    end

    // A second start during the move is refused and the move carries on
    // with the step and count it latched.
    if (try_restart) begin
      apb.write_ok(synth_addr(REG_ROT_STEP), 32'(2 * step));
      apb.write_ok(synth_addr(REG_ROT_COUNT), 32'd1);
      apb.write_ok(synth_addr(REG_ROT_START), 32'h1);
      commit_and_wait(32'h1 << COMMIT_SYNTH_BIT, 300);
      apb.read_ok(global_addr(REG_STATUS), value);
      check(value[STATUS_ROT_REFUSED], $sformatf("%s: rot_refused for a start during the move", what));
      apb.read_ok(global_addr(REG_ROT_STATE), value);
      check(value[0] == 1'b1, $sformatf("%s: the running move continues", what));
    end

    // Wait for the end of the move
    wait_clock(landed + 16 * (interval == 0 ? 1 : interval) * ((count < 0 ? -count : count) + 2));
    apb.read_ok(global_addr(REG_ROT_STATE), value);
    check(value == 32'h0, $sformatf("%s: ROT_STATE %h after the move", what, value));
    apb.read_ok(global_addr(REG_STATUS), value);
    check(value[STATUS_ROT_DONE], $sformatf("%s: rot_done", what));
    measure_offsets(200, end_offset);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      plan = lock_plan(ch);
      expected = real'(count) * real'(step) * 65536.0 / 281474976710656.0 * real'(plan.p) / real'(plan.q);
      moved = wrap_half(end_offset[ch] - start_offset[ch] - expected);
      note($sformatf("%s: channel %0d moved %.5f turn, expected %.5f", what, ch,
                     wrap_half(end_offset[ch] - start_offset[ch]), wrap_half(expected)));
      check(abs_real(moved) < 0.05 / 360.0, $sformatf("%s: channel %0d phase after the move", what, ch));
    end
  endtask

  task automatic test_rotator();
    lock_channel_t plan;
    logic [31:0] value;
    plant_on = 1'b1;
    force_all_inputs(16'sd0);
    write_freq(HOLD_IQ_FREQ_WORD);
    apb.write_ok(global_addr(REG_IRQ_ENABLE), 32'h1 << STATUS_ROT_DONE);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      plan = lock_plan(ch);
      write_chan(ch, REG_RATIO, ratio_word(plan.p, plan.q, plan.align));
      write_chan(ch, REG_KP_RE, 32'd1024);
      write_chan(ch, REG_SP_AMP, 32'd40000);
      write_chan(ch, REG_SP_PHASE, 32'(plan.sp_phase));
    end
    commit_and_wait(commit_all_channels() | 32'h2, 400);
    wait_clocks(100);

    // 30 steps of about a degree of base phase, one every two slots
    run_move(30, 11930465, 2, "forward move", 1'b1);
    check(irq === 1'b1, "irq_o from rot_done");
    // 10 steps back, an interval of zero acting as one
    run_move(-10, 20000000, 0, "backward move", 1'b0);
    // A count of zero is done at the start
    apb.write_ok(global_addr(REG_STATUS), 32'h1F);
    apb.write_ok(synth_addr(REG_ROT_COUNT), 32'd0);
    apb.write_ok(synth_addr(REG_ROT_START), 32'h1);
    commit_and_wait(32'h1 << COMMIT_SYNTH_BIT, 300);
    wait_clocks(4);
    apb.read_ok(global_addr(REG_STATUS), value);
    check(value[STATUS_ROT_DONE], "rot_done at the start of a move of zero steps");
  endtask

  // WORD CHANGE PAST THE RATIO CHECK
  // Ratios load under a small word, then the word rises so that p F passes
  // 2^47 q. The channel phases must stay exact modulo 2^48. Each DAC must stay
  // coherent at p/q of the word, and a 31/2 channel must keep half the phase of
  // the 31/1 or 1/1 channel up to the two allowed offsets.
  task automatic overflow_offsets(input real word_turns, input int p[3], input int q[3],
                                  output real offset[3], output real coherence[3]);
    real sum_re[3];
    real sum_im[3];
    real sum_abs[3];
    real re;
    real im;
    for (int ch = 0; ch < 3; ch++) begin
      sum_re[ch] = 0.0;
      sum_im[ch] = 0.0;
      sum_abs[ch] = 0.0;
    end
    for (int c = 0; c < 400; c++) begin
      @(negedge clk);
      for (int ch = 0; ch < 3; ch++) begin
        ub_dac_model::phasor(dac_data[ch].s0, dac_data[ch].s1,
                             wrap_turns(word_turns * real'(p[ch]) / real'(q[ch])), 2 * (clock_count - 1), re, im);
        sum_re[ch] += re;
        sum_im[ch] += im;
        sum_abs[ch] += hypot(re, im);
      end
    end
    for (int ch = 0; ch < 3; ch++) begin
      offset[ch] = $atan2(sum_im[ch], sum_re[ch]) / (2.0 * PI);
      coherence[ch] = hypot(sum_re[ch], sum_im[ch]) / sum_abs[ch];
    end
  endtask

  task automatic overflow_case(input logic [47:0] small_word, input logic [47:0] large_word,
                               input int p[3], input int q[3], input int align[3],
                               input int reference_channel, input int half_channel);
    localparam int PHASE_STEP = 50000;
    real offset[3];
    real coherence[3];
    real relation;
    logic [47:0] word;
    logic [31:0] banks;
    banks = (32'h7 << COMMIT_CHAN_BIT) | (32'h1 << COMMIT_SYNTH_BIT);
    write_freq(small_word);
    for (int ch = 0; ch < 3; ch++) begin
      write_chan(ch, REG_RATIO, ratio_word(p[ch], q[ch], align[ch]));
      write_chan(ch, REG_KP_RE, 32'd1024);
      write_chan(ch, REG_SP_AMP, 32'd40000);
      write_chan(ch, REG_SP_PHASE, 32'(PHASE_STEP * ch));
    end
    commit_and_wait(banks, 400);
    for (int ch = 0; ch < 3; ch++) begin
      expect_read(chan_addr(ch, REG_CH_STATUS), 32'h0, $sformatf("%0d/%0d loads under the small word", p[ch], q[ch]));
    end

    for (int step = 0; step < 2; step++) begin
      word = (step == 0) ? small_word : large_word;
      if (step == 1) begin
        write_freq(large_word);
        commit_and_wait(32'h1 << COMMIT_SYNTH_BIT, 400);
      end
      wait_clocks(200);
      overflow_offsets(real'(word) / 281474976710656.0, p, q, offset, coherence);
      for (int ch = 0; ch < 3; ch++) begin
        check(coherence[ch] > 0.99, $sformatf("channel %0d at %0d/%0d coherent at p/q of word %h (%.4f)",
                                              ch, p[ch], q[ch], word, coherence[ch]));
      end
      relation = offset[half_channel] - real'(PHASE_STEP * half_channel) / 262144.0
                 - real'(p[half_channel]) / real'(q[half_channel]) / real'(p[reference_channel])
                   * (offset[reference_channel] - real'(PHASE_STEP * reference_channel) / 262144.0);
      relation = wrap_half(2.0 * relation);
      note($sformatf("word %h: %0d/%0d against %0d/%0d, folded relation %.5f turn", word,
                     p[half_channel], q[half_channel], p[reference_channel], q[reference_channel], relation));
      check(abs_real(relation) < 2.0 * 0.2 / 360.0,
            $sformatf("%0d/%0d keeps its relation after word %h", p[half_channel], q[half_channel], word));
    end
    for (int ch = 0; ch < 3; ch++) begin
      expect_read(chan_addr(ch, REG_CH_STATUS), 32'h0, "no ratio refusal for a later word change");
    end
  endtask

  task automatic test_word_overflow();
    plant_on = 1'b1;
    force_all_inputs(16'sd0);
    // p F / q reaches about 2.2 turns per sample
    overflow_case(48'h0100_0000_0000, HOLD_IQ_FREQ_WORD, '{1, 31, 3}, '{1, 2, 1}, '{0, 1, 0}, 0, 1);
    // p F / q reaches 15.25 turns per sample, the largest a 31/1 ratio can see
    overflow_case(48'h0100_0000_0000, 48'(longint'(15.25 / 31.0 * 281474976710656.0)),
                  '{1, 31, 31}, '{1, 1, 2}, '{0, 0, 1}, 1, 2);
  endtask
