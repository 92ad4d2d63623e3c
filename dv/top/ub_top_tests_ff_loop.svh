// Feedforward tests: loop

  // FEEDFORWARD HELPERS
  function automatic ff_bank_t ff_bank_reset();
    chan_bank_t bank;
    bank = chan_bank_reset();
    return bank.ff;
  endfunction

  task automatic ff_write_bank(input int unsigned ch, input ff_bank_t bank);
    write_chan(ch, REG_FF_CTRL, 32'({bank.smooth, bank.learn, bank.enable}));
    write_chan(ch, REG_FF_ENTRY_LOG2, 32'(bank.entry_log2));
    write_chan(ch, REG_FF_LENGTH, 32'(bank.length));
    write_chan(ch, REG_FF_DELAY, 32'(bank.delay));
    write_chan(ch, REG_FF_ADVANCE, 32'(bank.advance));
    write_chan(ch, REG_FF_GAIN_RE, 32'(signed'(bank.gain_re)));
    write_chan(ch, REG_FF_GAIN_IM, 32'(signed'(bank.gain_im)));
    write_chan(ch, REG_FF_LEAK, 32'(bank.leak));
    write_chan(ch, REG_FF_LIMIT, 32'(bank.limit));
    write_chan(ch, REG_FF_ERR_LIMIT, 32'(bank.err_limit));
  endtask

  // Bit ch of channels selects channel ch
  task automatic ff_setup(input logic [31:0] channels, input ff_bank_t bank);
    logic [31:0] banks;
    banks = '0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (!channels[ch]) continue;
      ff_write_bank(ch, bank);
      banks[COMMIT_CHAN_BIT+ch] = 1'b1;
    end
    commit_and_wait(banks, 40);
  endtask

  function automatic logic [17:0] ff_window_addr(input int unsigned ch, input int unsigned entry, input bit q_word);
    return FF_TABLE_BASE + 18'(ch) * FF_TABLE_STRIDE + 18'(entry) * FF_TABLE_ENTRY_STRIDE + (q_word ? 18'd4 : 18'd0);
  endfunction

  // Table window transfer with the interface's edge discipline, which also returns the
  // wait states and the clocks of its access phase
  task automatic ff_window_transfer(input bit write, input int unsigned ch, input int unsigned entry,
                                    input bit q_word, input logic [31:0] wdata, input logic [3:0] strb,
                                    output logic [31:0] rdata, output bit err, output int unsigned waits,
                                    output longint first_access_clock, output longint done_clock);
    logic [17:0] addr;
    addr = ff_window_addr(ch, entry, q_word);
    @(negedge clk);
    apb.psel <= 1'b1;
    apb.penable <= 1'b0;
    apb.pwrite <= write;
    apb.paddr <= addr;
    apb.pwdata <= write ? wdata : 32'($urandom);
    apb.pstrb <= write ? strb : 4'h0;
    apb.pprot <= 3'($urandom);
    @(negedge clk);
    apb.penable <= 1'b1;
    first_access_clock = clock_count;
    apb.complete_access(addr, rdata, err);
    waits = apb.last_wait_states;
    done_clock = first_access_clock + waits;
  endtask

  task automatic ff_write_entry(input int unsigned ch, input int unsigned entry, input int value_i,
                                input int value_q);
    logic [31:0] unused;
    bit err;
    int unsigned waits;
    longint first;
    longint done;
    for (int part = 0; part < 2; part++) begin
      ff_window_transfer(1'b1, ch, entry, part == 1, part == 1 ? value_q : value_i, 4'hF, unused, err,
                         waits, first, done);
      check(!err && waits == FF_TABLE_WAIT_STATES,
            $sformatf("channel %0d table write of entry %0d word %0d: error %0b, %0d wait states", ch, entry,
                      part, err, waits));
    end
  endtask

  task automatic ff_read_entry(input int unsigned ch, input int unsigned entry, output int value_i,
                               output int value_q);
    logic [31:0] data[2];
    bit err;
    int unsigned waits;
    longint first;
    longint done;
    for (int part = 0; part < 2; part++) begin
      ff_window_transfer(1'b0, ch, entry, part == 1, '0, 4'h0, data[part], err, waits, first, done);
      check(!err && waits == FF_TABLE_WAIT_STATES,
            $sformatf("channel %0d table read of entry %0d word %0d: error %0b, %0d wait states", ch, entry,
                      part, err, waits));
    end
    value_i = int'(data[0]);
    value_q = int'(data[1]);
  endtask

  task automatic ff_write_table(input int unsigned ch, input int unsigned first, input int values_i[$],
                                input int values_q[$]);
    foreach (values_i[k]) ff_write_entry(ch, first + k, values_i[k], values_q[k]);
  endtask

  task automatic ff_read_table(input int unsigned ch, input int unsigned first, input int unsigned count,
                               output int values_i[$], output int values_q[$]);
    int value_i;
    int value_q;
    values_i.delete();
    values_q.delete();
    for (int unsigned k = 0; k < count; k++) begin
      ff_read_entry(ch, first + k, value_i, value_q);
      values_i.push_back(value_i);
      values_q.push_back(value_q);
    end
  endtask

  // The level rises at the falling edge in clock s, so edge s is the first edge at
  // which it meets setup.
  task automatic ff_trigger_pulse(input longint s, input int unsigned high_clocks);
    if (clock_count >= s) $fatal(1, "trigger edge %0d asked for in clock %0d", s, clock_count);
    wait_clock(s);
    ff_trigger = 1'b1;
    repeat (high_clocks) @(negedge clk);
    ff_trigger = 1'b0;
  endtask

  // The transfer's setup phase is the clock after that of this falling edge, and
  // its access phase completes one clock later with no wait states.
  task automatic ff_trigger_soft(output longint w);
    @(negedge clk);
    w = clock_count + 2;
    apb.write_ok(global_addr(REG_FF_TRIGGER), 32'h1 << FF_TRIGGER_BIT);
  endtask

  // PULSE TIMING
  // Loop frame m0 of a trigger accepted in clock t, whose vector-sum output
  // comes in the first clock at or after t with frame phase 0
  function automatic longint ff_frame0(input longint t);
    return (t + (SUM_OUT_CLOCK + 4 - t % 4) % 4 - SUM_OUT_CLOCK) / 4;
  endfunction

  // Pulse frame f of loop frame m0 spans the four clocks up to the vector-sum output of m0 + f.
  function automatic longint ff_frame_clock(input longint m0, input longint f);
    return 4 * (m0 + f) + SUM_OUT_CLOCK - (FRAME_CLOCKS - 1);
  endfunction

  // First DAC edge of the I/Q drive of loop frame m
  function automatic longint ff_dac_edge(input longint m);
    return 4 * m + DRIVE_CLOCK_IQ + UPCONV_DEPTH;
  endfunction

  // Loop frame whose drive the DAC word loaded at edge e carries
  function automatic longint ff_dac_frame(input longint e);
    return (e - DRIVE_CLOCK_IQ - UPCONV_DEPTH) >>> 2;
  endfunction

  function automatic longint ff_pulse_frames(input ff_bank_t bank);
    return longint'(bank.delay) + (longint'(bank.length) + longint'(bank.advance) + 1) * (longint'(1) << bank.entry_log2)
        + FF_TAIL_FRAMES;
  endfunction

  task automatic ff_read_state(input int unsigned ch, output ff_state_e state, output bit active_half,
                               output bit pending, output bit busy);
    logic [31:0] value;
    read_chan(ch, REG_FF_STATE, value);
    state = ff_state_e'(value[FF_STATE_LSB+:FF_STATE_W]);
    active_half = value[FF_STATE_ACTIVE_HALF];
    pending = value[FF_STATE_PENDING];
    busy = value[FF_STATE_BUSY];
  endtask

  task automatic ff_wait_idle(input int unsigned ch, input longint limit_clocks);
    ff_state_e state;
    bit active_half;
    bit pending;
    bit busy;
    longint start;
    start = clock_count;
    forever begin
      ff_read_state(ch, state, active_half, pending, busy);
      if (state == FF_IDLE && !busy) break;
      if (clock_count - start > limit_clocks) begin
        check(1'b0, $sformatf("channel %0d feedforward not idle after %0d clocks (state %0d, busy %0b)", ch,
                              limit_clocks, state, busy));
        break;
      end
    end
  endtask

  task automatic ff_clear(input int unsigned ch);
    ff_state_e state;
    bit active_half;
    bit pending;
    bit busy;
    longint command_clock;
    @(negedge clk);
    command_clock = clock_count + 3;
    write_chan(ch, REG_FF_CMD, 32'h1 << FF_CMD_CLEAR);
    forever begin
      ff_read_state(ch, state, active_half, pending, busy);
      if (!busy) break;
      if (clock_count > command_clock + 4 * FF_CLEAR_FRAMES + 8) break;
    end
    check(!busy, $sformatf("channel %0d clear still busy %0d frames after the command", ch, FF_CLEAR_FRAMES));
  endtask

  // Drive in LSB of the DAC word pair loaded at edge e, rotated back by the transmit lag
  function automatic void ff_dac_drive(input int unsigned ch, input longint e, output real re, output real im);
    real x_re;
    real x_im;
    real angle;
    ub_dac_model::phasor(dac_log[ch][e].s0, dac_log[ch][e].s1, LOOP_CARRIER_TURNS, 2 * e, x_re, x_im);
    angle = 2.0 * PI * wrap_turns(LOOP_CARRIER_TURNS * real'(TX_LAG_SAMPLES));
    re = (x_re * $cos(angle) - x_im * $sin(angle)) / DAC_SCALE;
    im = (x_re * $sin(angle) + x_im * $cos(angle)) / DAC_SCALE;
  endfunction

  // CLOCK BUDGETS
  function automatic bit ff_loop_budget(input string name, output longint budget);
    longint reads;
    reads = longint'(NUM_CHANNELS) * FF_LENGTH_LOOP * 2 * 12;
    case (name)
      "ff-latency":   budget = 2 * (FF_LAT_STEP_EDGE + 200) + 1000;
      "ff-trigger":   budget = FF_TRIG_FIRST_EDGE + 12 * FF_TRIG_SPACING + 4 * (FF_IMP_FRAMES[0] + FF_IMP_FRAMES[1]) + 2000;
      "ff-learn":     budget = FF_LEARN_END_CLOCK + reads + 500;
      "ff-learn-off": budget = FF_LEARN_OFF_END_CLOCK + reads + 500;
      "ff-stability": budget = FF_STAB_END_CLOCK + reads + 500;
      "ff-clamp":     budget = FF_CLAMP_END_CLOCK + reads + 500;
      default: begin
        budget = 0;
        return 1'b0;
      end
    endcase
    return 1'b1;
  endfunction

  task automatic run_ff_loop_test(input string name, output bit known);
    known = 1'b1;
    case (name)
      "ff-latency":   test_ff_latency();
      "ff-trigger":   test_ff_trigger();
      "ff-learn":     test_ff_learn();
      "ff-learn-off": test_ff_learn_off();
      "ff-stability": test_ff_stability();
      "ff-clamp":     test_ff_clamp();
      default:        known = 1'b0;
    endcase
  endtask

  // OPEN-LOOP LATENCY WITH A TABLE PLAYING
  task automatic ff_latency_pass(input bit with_step);
    ff_bank_t bank;
    int values_i[$];
    int values_q[$];
    apply_reset(4);
    plant_on = 1'b0;
    force_all_inputs(16'sd0);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) dac_log[ch].delete();
    start_synth(HOLD_IQ_FREQ_WORD);
    bank = ff_bank_reset();
    bank.enable = 1'b1;
    bank.entry_log2 = FF_LAT_ENTRY_LOG2;
    bank.length = FF_LAT_LENGTH;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      write_chan(ch, REG_KP_RE, 32'd8192);
      ff_write_bank(ch, bank);
    end
    commit_and_wait(commit_all_channels(), 40);

    // Same table in every entry, written once the reset clear is done
    for (int k = 0; k < FF_LAT_LENGTH; k++) begin
      values_i.push_back(FF_LAT_ENTRY_I);
      values_q.push_back(FF_LAT_ENTRY_Q);
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      ff_wait_idle(ch, 4 * FF_CLEAR_FRAMES);
      ff_write_table(ch, 0, values_i, values_q);
    end
    record_dac = 1'b1;
    ff_trigger_pulse(FF_LAT_EDGE, 4);

    wait_clock(FF_LAT_STEP_EDGE - 1);
    @(posedge clk);
    #1;
    if (with_step) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) adc_force_word[1+2*ch] = {STEP_VALUE, 16'sd0};
    end
    @(posedge clk);
    #1;
    if (with_step) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) adc_force_word[1+2*ch] = {STEP_VALUE, STEP_VALUE};
    end
    wait_clock(FF_LAT_STEP_EDGE + 100);
    record_dac = 1'b0;
  endtask

  task automatic test_ff_latency();
    sample_pair_t quiet[NUM_CHANNELS][longint];
    int measured;
    int latency;
    int first;
    real re;
    real im;
    real table_drive;

    if (!$value$plusargs("latency_iq=%d", measured)) begin
      $fatal(1, "no measured I/Q latency given (+latency_iq), run the latency test of this build first");
    end
    ff_latency_pass(1'b0);
    quiet = dac_log;
    ff_latency_pass(1'b1);
    table_drive = hypot(real'(FF_LAT_ENTRY_I), real'(FF_LAT_ENTRY_Q)) / real'(1 << FF_FRAC_W);
    latency = -1;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      first = -1;
      for (longint load_edge = FF_LAT_STEP_EDGE - 40; load_edge <= FF_LAT_STEP_EDGE + 98; load_edge++) begin
        if (!quiet[ch].exists(load_edge) || !dac_log[ch].exists(load_edge)) begin
          check(1'b0, $sformatf("no DAC record at edge %0d", load_edge));
          break;
        end
        if (dac_log[ch][load_edge] !== quiet[ch][load_edge]) begin
          first = int'(load_edge - FF_LAT_STEP_EDGE);
          break;
        end
      end

      // The table plays through the step
      dac_log[ch] = quiet[ch];
      ff_dac_drive(ch, FF_LAT_STEP_EDGE, re, im);
      check(abs_real(hypot(re, im) - table_drive) < 0.005 * table_drive + 8.0,
            $sformatf("channel %0d drive %.0f at the step, table %.0f", ch, hypot(re, im), table_drive));
      if (ch == 0) latency = first;
      check(first == latency, $sformatf("channel %0d latency %0d, channel 0 has %0d", ch, first, latency));
    end
    note($sformatf("I/Q latency with the table playing %0d clocks, latency test %0d, model %0d", latency,
                   measured, FF_LATENCY_IQ));
    check(latency == measured, "I/Q latency unchanged by the table");
    check(latency == FF_LATENCY_IQ, "I/Q latency as the trigger timing of the model");
    check(latency > 0 && latency <= int'(LATENCY_IQ_LIMIT), $sformatf("I/Q latency within %0d", LATENCY_IQ_LIMIT));
  endtask

  // TRIGGER TO DAC AND ENTRY TIMING
  // With the loop gains at zero and the inputs quiet, the drive is the table value,
  // so the DAC words show which entry plays. Entry values differ in magnitude.
  function automatic real ff_entry_drive(input int value_i, input int value_q);
    return hypot(real'(value_i), real'(value_q)) / real'(1 << FF_FRAC_W);
  endfunction

  function automatic bit ff_drive_is(input int unsigned ch, input longint e, input real expected);
    real re;
    real im;
    if (!dac_log[ch].exists(e)) return 1'b0;
    if (expected == 0.0) return dac_log[ch][e] === '0;
    ff_dac_drive(ch, e, re, im);
    return abs_real(hypot(re, im) - expected) < 0.005 * expected + 8.0;
  endfunction

  // Every DAC word from edge from to edge to is zero or the expected entry
  task automatic ff_check_span(input string what, input longint from, input longint to, input real expected);
    real re;
    real im;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      for (longint e = from; e < to; e++) begin
        if (!dac_log[ch].exists(e)) begin
          check(1'b0, $sformatf("%s: no DAC record of channel %0d at edge %0d", what, ch, e));
          break;
        end
        if (!ff_drive_is(ch, e, expected)) begin
          ff_dac_drive(ch, e, re, im);
          check(1'b0, $sformatf("%s: channel %0d DAC word at edge %0d carries drive %.0f (%.0f, %.0f), not %.0f",
                                what, ch, e, hypot(re, im), re, im, expected));
          break;
        end
      end
    end
  endtask

  task automatic ff_trigger_bank(input int log2, input int delay, input int length);
    ff_bank_t bank;
    bank = ff_bank_reset();
    bank.enable = 1'b1;
    bank.entry_log2 = 3'(log2);
    bank.delay = 16'(delay);
    bank.length = 11'(length);
    ff_setup(commit_all_channels() >> COMMIT_CHAN_BIT, bank);
  endtask

  task automatic test_ff_trigger();
    int values_i[$];
    int values_q[$];
    longint s;
    longint w;
    longint start;
    longint dac;
    real drive[2];
    int checks;

    plant_on = 1'b0;
    force_all_inputs(16'sd0);
    record_dac = 1'b1;
    start_synth(HOLD_IQ_FREQ_WORD);
    ff_trigger_bank(0, 0, 2);
    for (int k = 0; k < 2; k++) begin
      values_i.push_back(FF_TRIG_ENTRY_I[k]);
      values_q.push_back(FF_TRIG_ENTRY_Q[k]);
      drive[k] = ff_entry_drive(FF_TRIG_ENTRY_I[k], FF_TRIG_ENTRY_Q[k]);
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      ff_wait_idle(ch, 4 * FF_CLEAR_FRAMES);
      ff_write_table(ch, 0, values_i, values_q);
    end

    // Input edge at every frame phase
    start = FF_TRIG_FIRST_EDGE;
    for (int phase = 0; phase < 4; phase++) begin
      s = start + FF_TRIG_SPACING * phase + phase;
      ff_trigger_pulse(s, 4);
      wait_clock(s + FF_TRIGGER_TO_DAC[phase] + 12);
      dac = s + FF_TRIGGER_TO_DAC[phase];
      note($sformatf("input edge at %0d (phase %0d): entry 0 expected at DAC edge %0d", s, phase, dac));
      ff_check_span($sformatf("input trigger phase %0d, before entry 0", phase), s, dac, 0.0);
      ff_check_span($sformatf("input trigger phase %0d, entry 0", phase), dac, dac + 4, drive[0]);
      ff_check_span($sformatf("input trigger phase %0d, entry 1", phase), dac + 4, dac + 8, drive[1]);
    end

    // Software trigger completing at every frame phase
    start = FF_TRIG_FIRST_EDGE + 5 * FF_TRIG_SPACING;
    start -= start % 4;
    for (int phase = 0; phase < 4; phase++) begin
      wait_clock(start + FF_TRIG_SPACING * phase + phase - 3);
      ff_trigger_soft(w);
      check(w % 4 == phase, $sformatf("software trigger completed in clock %0d, phase %0d wanted", w, phase));
      dac = w + FF_SOFT_TO_DAC[w % 4];
      wait_clock(dac + 12);
      note($sformatf("software trigger completed in clock %0d: entry 0 expected at DAC edge %0d", w, dac));
      ff_check_span($sformatf("software trigger phase %0d, before entry 0", phase), w - 4, dac, 0.0);
      ff_check_span($sformatf("software trigger phase %0d, entry 0", phase), dac, dac + 4, drive[0]);
      ff_check_span($sformatf("software trigger phase %0d, entry 1", phase), dac + 4, dac + 8, drive[1]);
    end

    // Impulse tables with a delay at the smallest and largest entry
    start = clock_count + 200;
    for (int c = 0; c < FF_IMP_CASES; c++) begin
      values_i.delete();
      values_q.delete();
      for (int k = 0; k < FF_IMP_LENGTH[c]; k++) begin
        values_i.push_back(FF_IMP_I[c][k]);
        values_q.push_back(FF_IMP_Q[c][k]);
      end
      ff_trigger_bank(FF_IMP_LOG2[c], FF_IMP_DELAY[c], FF_IMP_LENGTH[c]);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) ff_write_table(ch, 0, values_i, values_q);
      start = clock_count + 40;
      s = start - start % 4 + FF_IMP_PHASE[c];
      ff_trigger_pulse(s, 4);
      wait_clock(s + FF_IMP_START[c][FF_IMP_LENGTH[c]] + 20);
      note($sformatf("impulse table %0d: 2^%0d frames per entry, delay %0d, input edge at %0d", c, FF_IMP_LOG2[c],
                     FF_IMP_DELAY[c], s));
      ff_check_span($sformatf("impulse %0d delay", c), s, s + FF_IMP_START[c][0], 0.0);
      for (int k = 0; k < FF_IMP_LENGTH[c]; k++) begin
        ff_check_span($sformatf("impulse %0d entry %0d", c, k), s + FF_IMP_START[c][k], s + FF_IMP_START[c][k+1],
                      ff_entry_drive(FF_IMP_I[c][k], FF_IMP_Q[c][k]));
      end
      ff_check_span($sformatf("impulse %0d after play", c), s + FF_IMP_START[c][FF_IMP_LENGTH[c]],
                    s + FF_IMP_START[c][FF_IMP_LENGTH[c]] + 16, 0.0);
      ff_wait_idle(0, 4 * FF_IMP_FRAMES[c]);
    end
    record_dac = 1'b0;
  endtask

  // BEAM PULSES AND FIELD RECORD
  ub_beam_pulses ff_beam;
  bit            ff_monitor_on;
  real           ff_env_re[NUM_CHANNELS][longint];
  real           ff_env_im[NUM_CHANNELS][longint];

  // Runs after every rising edge. The plant of clock k reads the beam at its falling
  // edge, and the envelope at sample 2k + 1 of frame clock k = 4m + 3 is complete by
  // the next rising edge.
  task automatic ff_monitor();
    longint k;
    real re;
    real im;
    forever begin
      @(posedge clk);
      #1;
      if (!ff_monitor_on || !rst_n) continue;
      k = clock_count;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) beam_amp[ch] = ff_beam.level(k);
      if ((k - 1) % 4 == 3) begin
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          cavity[ch].envelope(2 * (k - 1) + 1, re, im);
          ff_env_re[ch][k-1] = re;
          ff_env_im[ch][k-1] = im;
        end
      end
    end
  endtask

  // Fills the cavities at the hold test's gains, then sets the feedforward bank
  task automatic ff_loop_start(input ff_bank_t bank, input int out_limit, input real amplitude);
    plant_on = 1'b1;
    ref_start = FF_REF_START;
    ref_end = FF_REF_END;
    err_start = -1;
    err_end = -1;
    beam_phase_rel_deg = FF_BEAM_PHASE_DEG;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      beam_clock[ch] = 0;
      beam_amp[ch] = 0.0;
    end
    ff_beam = new(amplitude, FF_BEAM_OFFSET, FF_BEAM_WIDTH);
    ff_monitor_on = 1'b1;
    fork
      ff_monitor();
    join_none

    start_synth(HOLD_IQ_FREQ_WORD);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      write_loop_gains(ch);
      write_chan(ch, REG_OUT_LIMIT, out_limit);
    end
    commit_at(commit_all_channels(), LOOP_START_CLOCK);
    wait_commit_landed(commit_all_channels(), 40);
    ff_setup(commit_all_channels() >> COMMIT_CHAN_BIT, bank);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) ff_wait_idle(ch, 4 * FF_CLEAR_FRAMES);
  endtask

  function automatic ff_bank_t ff_loop_bank(input bit learn, input bit smooth, input int leak, input int limit);
    ff_bank_t bank;
    bank = ff_bank_reset();
    bank.enable = 1'b1;
    bank.learn = learn;
    bank.smooth = smooth;
    bank.entry_log2 = FF_ENTRY_LOG2_LOOP;
    bank.length = FF_LENGTH_LOOP;
    bank.delay = FF_DELAY_LOOP;
    bank.advance = FF_ADVANCE_LOOP;
    bank.gain_re = 16'(FF_GAIN_RE_LOOP);
    bank.gain_im = 16'(FF_GAIN_IM_LOOP);
    bank.leak = 4'(leak);
    bank.limit = 17'(limit);
    return bank;
  endfunction

  // Pulses first to last - 1 of a train, each with its beam when beam_on says so
  task automatic ff_pulses(input longint edges[$], input bit beam_on[$], input int first, input int last);
    for (int j = first; j < last; j++) begin
      if (beam_on[j]) ff_beam.add(edges[j] + FF_SYNC_TO_ACCEPT);
      ff_trigger_pulse(edges[j], 4);
    end
  endtask

  // Field error in the beam window of the pulse accepted in clock t, against the
  // field of the reference window
  function automatic void ff_window_stats(input int unsigned ch, input longint t, output real rms,
                                          output real peak_amp, output real peak_phase);
    longint first;
    longint last;
    real ref_amp;
    real re;
    real im;
    real angle;
    real sum_sq;
    int frames;
    first = t + FF_BEAM_OFFSET;
    last = first + FF_BEAM_WIDTH + FF_WINDOW_POST;
    ref_amp = hypot(ref_re[ch], ref_im[ch]);
    sum_sq = 0.0;
    frames = 0;
    peak_amp = 0.0;
    peak_phase = 0.0;
    for (longint k = first; k < last; k++) begin
      if (k % 4 != 3) continue;
      if (!ff_env_re[ch].exists(k)) begin
        check(1'b0, $sformatf("channel %0d: no field record at clock %0d", ch, k));
        continue;
      end
      re = ff_env_re[ch][k];
      im = ff_env_im[ch][k];
      sum_sq += (re - ref_re[ch]) ** 2 + (im - ref_im[ch]) ** 2;
      frames++;
      peak_amp = max_real(peak_amp, abs_real(hypot(re, im) - ref_amp));
      angle = $atan2(im * ref_re[ch] - re * ref_im[ch], re * ref_re[ch] + im * ref_im[ch]);
      peak_phase = max_real(peak_phase, abs_real(angle) * 180.0 / PI);
    end
    rms = frames > 0 ? $sqrt(sum_sq / real'(frames)) : 0.0;
  endfunction

  // The model's beam-free error is the least tolerance
  function automatic bit ff_near_model(input real value, input real model, input real floor);
    return abs_real(value - model) <= FF_LEARN_RMS_TOLERANCE * max_real(model, floor);
  endfunction

  // Table entries between the model's low and high rows, widened by a tolerance of the
  // largest model entry
  task automatic ff_check_table(input int unsigned ch, input int low_i[$], input int low_q[$], input int high_i[$],
                                input int high_q[$], input int entries[$], input real tolerance, input string what,
                                output int read_i[$], output int read_q[$]);
    int value_i;
    int value_q;
    real scale_i;
    real scale_q;
    int bad;
    int k;
    scale_i = 0.0;
    scale_q = 0.0;
    foreach (low_i[n]) begin
      scale_i = max_real(scale_i, max_real(abs_real(real'(low_i[n])), abs_real(real'(high_i[n]))));
      scale_q = max_real(scale_q, max_real(abs_real(real'(low_q[n])), abs_real(real'(high_q[n]))));
    end
    read_i.delete();
    read_q.delete();
    bad = 0;
    foreach (entries[n]) begin
      k = entries[n];
      ff_read_entry(ch, k, value_i, value_q);
      read_i.push_back(value_i);
      read_q.push_back(value_q);
      if (real'(value_i) < real'(low_i[k]) - tolerance * scale_i
          || real'(value_i) > real'(high_i[k]) + tolerance * scale_i
          || real'(value_q) < real'(low_q[k]) - tolerance * scale_q
          || real'(value_q) > real'(high_q[k]) + tolerance * scale_q) begin
        if (bad < 4) begin
          note($sformatf("%s: channel %0d entry %0d reads (%.0f, %.0f), model (%.0f..%.0f, %.0f..%.0f) drive LSB", what,
                         ch, k, real'(value_i) / 16384.0, real'(value_q) / 16384.0, real'(low_i[k]) / 16384.0,
                         real'(high_i[k]) / 16384.0, real'(low_q[k]) / 16384.0, real'(high_q[k]) / 16384.0));
        end
        bad++;
      end
    end
    check(bad == 0, $sformatf("%s: channel %0d, %0d of %0d entries outside the model by more than %.0f%% of its largest",
                              what, ch, bad, entries.size(), 100.0 * tolerance));
  endtask

  function automatic void ff_all_entries(output int entries[$]);
    entries.delete();
    for (int k = 0; k < FF_LENGTH_LOOP; k++) entries.push_back(k);
  endfunction

  task automatic ff_check_counts(input int unsigned ch, input int pulses, input int learned, input bit pending,
                                 input bit active_half);
    logic [31:0] value;
    read_chan(ch, REG_FF_COUNT, value);
    check(value[FF_COUNT_PULSES_LSB+:16] == 16'(pulses) && value[FF_COUNT_LEARNED_LSB+:16] == 16'(learned),
          $sformatf("channel %0d FF_COUNT %0d pulses, %0d learned, expected %0d and %0d", ch,
                    value[FF_COUNT_PULSES_LSB+:16], value[FF_COUNT_LEARNED_LSB+:16], pulses, learned));
    read_chan(ch, REG_FF_CAUSE, value);
    check(value == 0, $sformatf("channel %0d FF_CAUSE %h", ch, value));
    read_chan(ch, REG_FF_STATE, value);
    check(value[FF_STATE_LSB+:FF_STATE_W] == FF_IDLE && value[FF_STATE_PENDING] == pending
          && value[FF_STATE_ACTIVE_HALF] == active_half && !value[FF_STATE_BUSY],
          $sformatf("channel %0d FF_STATE %h, pending %0b and half %0b expected", ch, value, pending, active_half));
    read_chan(ch, REG_CH_STATUS, value);
    check(value[CH_STATUS_FF_LEARNED] == (learned > 0) && !value[CH_STATUS_FF_DROPPED] && !value[CH_STATUS_FF_REFUSED],
          $sformatf("channel %0d CH_STATUS %h", ch, value));
  endtask

  // LEARNING
  task automatic test_ff_learn();
    longint edges[$];
    bit beam_on[$];
    int model_i[$];
    int model_q[$];
    int entries[$];
    int read_i[$];
    int read_q[$];
    real rms[FF_LEARN_PULSES];
    real peak_amp[FF_LEARN_PULSES];
    real peak_phase[FF_LEARN_PULSES];
    int last;

    foreach (FF_LEARN_EDGES[j]) begin
      edges.push_back(FF_LEARN_EDGES[j]);
      beam_on.push_back(FF_LEARN_BEAM_ON[j]);
    end
    ff_loop_start(ff_loop_bank(1'b1, 1'b0, 0, FF_LEARN_LIMIT), FF_LEARN_OUT_LIMIT, FF_LEARN_BEAM_AMP);
    ff_pulses(edges, beam_on, 0, FF_LEARN_PULSES);
    wait_clock(FF_LEARN_END_CLOCK);

    last = FF_LEARN_PULSES - 1;
    foreach (FF_LEARN_TABLE_I[k]) begin
      model_i.push_back(FF_LEARN_TABLE_I[k]);
      model_q.push_back(FF_LEARN_TABLE_Q[k]);
    end
    ff_all_entries(entries);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      for (int j = 0; j < FF_LEARN_PULSES; j++) begin
        ff_window_stats(ch, edges[j] + FF_SYNC_TO_ACCEPT, rms[j], peak_amp[j], peak_phase[j]);
        check(ff_near_model(rms[j], FF_LEARN_RMS[j], FF_LEARN_FLOOR[j]),
              $sformatf("channel %0d pulse %0d rms error %.1f, model %.1f, floor %.1f", ch, j + 1, rms[j],
                        FF_LEARN_RMS[j], FF_LEARN_FLOOR[j]));
      end
      note($sformatf({"channel %0d: rms %.0f, %.0f, %.0f, %.0f, %.0f, %.0f (model %.0f, %.0f), ",
                      "peak amplitude %.1f to %.1f, peak phase %.3f to %.3f deg"},
                     ch, rms[0], rms[1], rms[2], rms[5], rms[10], rms[last], FF_LEARN_RMS[0], FF_LEARN_RMS[last],
                     peak_amp[0], peak_amp[last], peak_phase[0], peak_phase[last]));
      check(peak_amp[last] <= FF_LEARN_PEAK_RATIO * peak_amp[0],
            $sformatf("channel %0d peak amplitude error %.2f of the first pulse's (model %.2f)", ch,
                      peak_amp[last] / peak_amp[0], FF_LEARN_PEAK_AMP[last] / FF_LEARN_PEAK_AMP[0]));
      check(peak_phase[last] <= FF_LEARN_PEAK_RATIO * peak_phase[0],
            $sformatf("channel %0d peak phase error %.2f of the first pulse's (model %.2f)", ch,
                      peak_phase[last] / peak_phase[0], FF_LEARN_PEAK_PHASE[last] / FF_LEARN_PEAK_PHASE[0]));
      ff_check_counts(ch, FF_LEARN_PULSES, FF_LEARN_PULSES, 1'b1, 1'((FF_LEARN_PULSES - 1) % 2));
      ff_check_table(ch, model_i, model_q, model_i, model_q, entries, FF_LEARN_RMS_TOLERANCE, "learned table", read_i,
                     read_q);
    end
  endtask

  task automatic test_ff_learn_off();
    longint edges[$];
    bit beam_on[$];
    int model_i[$];
    int model_q[$];
    int entries[$];
    int read_i[$];
    int read_q[$];
    real rms[FF_LEARN_OFF_PULSES];
    real peak_amp[FF_LEARN_OFF_PULSES];
    real peak_phase[FF_LEARN_OFF_PULSES];
    real low;
    int last;

    foreach (FF_LEARN_OFF_EDGES[j]) begin
      edges.push_back(FF_LEARN_OFF_EDGES[j]);
      beam_on.push_back(FF_LEARN_OFF_BEAM_ON[j]);
    end
    ff_loop_start(ff_loop_bank(1'b0, 1'b0, 0, FF_LEARN_OFF_LIMIT), FF_LEARN_OFF_OUT_LIMIT, FF_LEARN_OFF_BEAM_AMP);
    ff_pulses(edges, beam_on, 0, FF_LEARN_OFF_PULSES);
    wait_clock(FF_LEARN_OFF_END_CLOCK);

    last = FF_LEARN_OFF_PULSES - 1;
    low = 1.0 - FF_LEARN_OFF_MARGIN;
    check(FF_LEARN_OFF_RMS[last] >= low * FF_LEARN_OFF_RMS[0]
          && FF_LEARN_OFF_PEAK_AMP[last] >= low * FF_LEARN_OFF_PEAK_AMP[0]
          && FF_LEARN_OFF_PEAK_PHASE[last] >= low * FF_LEARN_OFF_PEAK_PHASE[0],
          "model pulses without learning stay within the margin");
    foreach (FF_LEARN_OFF_TABLE_I[k]) begin
      model_i.push_back(FF_LEARN_OFF_TABLE_I[k]);
      model_q.push_back(FF_LEARN_OFF_TABLE_Q[k]);
    end
    ff_all_entries(entries);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      for (int j = 0; j < FF_LEARN_OFF_PULSES; j++) begin
        ff_window_stats(ch, edges[j] + FF_SYNC_TO_ACCEPT, rms[j], peak_amp[j], peak_phase[j]);
        check(ff_near_model(rms[j], FF_LEARN_OFF_RMS[j], FF_LEARN_FLOOR[j]),
              $sformatf("channel %0d pulse %0d rms error %.1f, model %.1f", ch, j + 1, rms[j], FF_LEARN_OFF_RMS[j]));
      end
      note($sformatf({"channel %0d without learning: pulse %0d against pulse 1 rms %.3f, peak amplitude %.3f, ",
                      "peak phase %.3f (model %.3f, %.3f, %.3f)"},
                     ch, last + 1, rms[last] / rms[0], peak_amp[last] / peak_amp[0], peak_phase[last] / peak_phase[0],
                     FF_LEARN_OFF_RMS[last] / FF_LEARN_OFF_RMS[0], FF_LEARN_OFF_PEAK_AMP[last] / FF_LEARN_OFF_PEAK_AMP[0],
                     FF_LEARN_OFF_PEAK_PHASE[last] / FF_LEARN_OFF_PEAK_PHASE[0]));
      check(rms[last] >= low * rms[0] && peak_amp[last] >= low * peak_amp[0] && peak_phase[last] >= low * peak_phase[0],
            $sformatf("channel %0d: no improvement beyond %.0f%% without learning", ch, 100.0 * FF_LEARN_OFF_MARGIN));
      ff_check_counts(ch, FF_LEARN_OFF_PULSES, 0, 1'b0, 1'b0);
      ff_check_table(ch, model_i, model_q, model_i, model_q, entries, 0.0, "table without learning", read_i, read_q);
    end
  endtask

  // LONG RUN WITH LEAK AND SMOOTHING
  task automatic test_ff_stability();
    longint edges[$];
    bit beam_on[$];
    int model_i[$];
    int model_q[$];
    int entries[$];
    int read_i[$];
    int read_q[$];
    real rms[FF_STAB_PULSES];
    real peak_amp;
    real peak_phase;
    real worst;
    int worst_pulse;
    int last;
    int limit;

    foreach (FF_STAB_EDGES[j]) begin
      edges.push_back(FF_STAB_EDGES[j]);
      beam_on.push_back(FF_STAB_BEAM_ON[j]);
    end
    ff_loop_start(ff_loop_bank(1'b1, FF_STAB_SMOOTH, FF_STAB_LEAK, FF_STAB_LIMIT), FF_STAB_OUT_LIMIT, FF_STAB_BEAM_AMP);
    ff_pulses(edges, beam_on, 0, FF_STAB_PULSES);
    wait_clock(FF_STAB_END_CLOCK);

    last = FF_STAB_PULSES - 1;
    limit = FF_STAB_LIMIT << FF_FRAC_W;
    foreach (FF_STAB_TABLE_I[k]) begin
      model_i.push_back(FF_STAB_TABLE_I[k]);
      model_q.push_back(FF_STAB_TABLE_Q[k]);
    end
    ff_all_entries(entries);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      worst = 0.0;
      worst_pulse = -1;
      for (int j = 0; j < FF_STAB_PULSES; j++) begin
        ff_window_stats(ch, edges[j] + FF_SYNC_TO_ACCEPT, rms[j], peak_amp, peak_phase);
        if (j > FF_STAB_REFERENCE && rms[j] > worst) begin
          worst = rms[j];
          worst_pulse = j;
        end
      end
      note($sformatf({"channel %0d: rms %.0f at pulse 1, %.1f at pulse %0d (model %.1f), ",
                      "largest after it %.1f at pulse %0d, %.1f at pulse %0d (model %.1f)"},
                     ch, rms[0], rms[FF_STAB_REFERENCE], FF_STAB_REFERENCE + 1, FF_STAB_RMS[FF_STAB_REFERENCE], worst,
                     worst_pulse + 1, rms[last], last + 1, FF_STAB_RMS[last]));
      check(worst <= (1.0 + FF_STAB_RISE) * rms[FF_STAB_REFERENCE],
            $sformatf("channel %0d error rises to %.3f of pulse %0d's (model %.3f)", ch,
                      worst / rms[FF_STAB_REFERENCE], FF_STAB_REFERENCE + 1, FF_STAB_MODEL_RISE));
      check(ff_near_model(rms[FF_STAB_REFERENCE], FF_STAB_RMS[FF_STAB_REFERENCE], 0.0)
            && ff_near_model(rms[last], FF_STAB_RMS[last], 0.0),
            $sformatf("channel %0d rms error of pulses %0d and %0d near the model", ch, FF_STAB_REFERENCE + 1, last + 1));
      ff_check_counts(ch, FF_STAB_PULSES, FF_STAB_PULSES, 1'b1, 1'((FF_STAB_PULSES - 1) % 2));
      ff_check_table(ch, model_i, model_q, model_i, model_q, entries, FF_LEARN_RMS_TOLERANCE, "table after the long run",
                     read_i, read_q);
      foreach (read_i[k]) begin
        check(read_i[k] >= -limit && read_i[k] <= limit && read_q[k] >= -limit && read_q[k] <= limit,
              $sformatf("channel %0d entry %0d (%0d, %0d) within FF_LIMIT %0d", ch, k, read_i[k], read_q[k], FF_STAB_LIMIT));
      end
    end
  endtask

  // CLAMPED DRIVE
  // The beam asks for more I drive than OUT_LIMIT, so the entries under the beam must
  // not grow in that direction. The table played after the last beam pulse is read
  // in the gap before the next trigger, channel 0 whole and the others at every other entry.
  task automatic test_ff_clamp();
    longint edges[$];
    bit beam_on[$];
    int low_i[$];
    int low_q[$];
    int high_i[$];
    int high_q[$];
    int entries[$];
    int read_i[$];
    int read_q[$];
    real rms[FF_CLAMP_PULSES];
    real peak_amp[FF_CLAMP_PULSES];
    real peak_phase;
    real model_high;
    real read_high;
    real scale;
    int quiet;

    foreach (FF_CLAMP_EDGES[j]) begin
      edges.push_back(FF_CLAMP_EDGES[j]);
      beam_on.push_back(FF_CLAMP_BEAM_ON[j]);
    end
    quiet = FF_CLAMP_QUIET;
    ff_loop_start(ff_loop_bank(1'b1, FF_CLAMP_SMOOTH, FF_CLAMP_LEAK, FF_CLAMP_LIMIT), FF_CLAMP_OUT_LIMIT,
                  FF_CLAMP_BEAM_AMP);
    ff_pulses(edges, beam_on, 0, quiet + 1);

    foreach (FF_CLAMP_HELD_I[k]) begin
      low_i.push_back(FF_CLAMP_HELD_LOW_I[k]);
      low_q.push_back(FF_CLAMP_HELD_LOW_Q[k]);
      high_i.push_back(FF_CLAMP_HELD_HIGH_I[k]);
      high_q.push_back(FF_CLAMP_HELD_HIGH_Q[k]);
    end
    model_high = 0.0;
    scale = 0.0;
    foreach (high_i[k]) begin
      model_high = max_real(model_high, real'(high_i[k]));
      scale = max_real(scale, max_real(abs_real(real'(low_i[k])), abs_real(real'(high_i[k]))));
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      entries.delete();
      for (int k = 0; k < FF_LENGTH_LOOP; k += (ch == 0) ? 1 : 2) entries.push_back(k);
      ff_check_table(ch, low_i, low_q, high_i, high_q, entries, FF_LEARN_RMS_TOLERANCE, "table after the beam pulses",
                     read_i, read_q);
      read_high = 0.0;
      foreach (read_i[n]) read_high = max_real(read_high, real'(read_i[n]));
      note($sformatf("channel %0d: largest I entry %.0f drive LSB, model up to %.0f, model without the clamp flags %.0f",
                     ch, read_high / 16384.0, model_high / 16384.0, FF_CLAMP_WOUND_I_MAX));
      check(read_high <= model_high + FF_LEARN_RMS_TOLERANCE * scale,
            $sformatf("channel %0d I entries held under the clamped drive", ch));
    end
    check(clock_count + 8 < edges[quiet + 1], $sformatf("table reads ran into the trigger at edge %0d", edges[quiet + 1]));
    ff_pulses(edges, beam_on, quiet + 1, FF_CLAMP_PULSES);
    wait_clock(FF_CLAMP_END_CLOCK);

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      for (int j = 0; j < FF_CLAMP_PULSES; j++) begin
        ff_window_stats(ch, edges[j] + FF_SYNC_TO_ACCEPT, rms[j], peak_amp[j], peak_phase);
        check(ff_near_model(rms[j], FF_CLAMP_RMS[j], FF_CLAMP_FLOOR[j]),
              $sformatf("channel %0d pulse %0d rms error %.1f, model %.1f", ch, j + 1, rms[j], FF_CLAMP_RMS[j]));
        if (j >= quiet) begin
          check(peak_amp[j] <= (1.0 + FF_LEARN_RMS_TOLERANCE) * max_real(FF_CLAMP_PEAK_AMP[j], FF_CLAMP_FLOOR_PEAK[j]),
                $sformatf("channel %0d pulse %0d after the beam: peak amplitude error %.1f, model %.1f", ch, j + 1,
                          peak_amp[j], FF_CLAMP_PEAK_AMP[j]));
        end
      end
      note($sformatf({"channel %0d: rms %.0f under the last beam pulse, %.0f in the first pulse without beam, ",
                      "%.0f at pulse %0d (bound %.0f), model %.0f, %.0f, %.0f"},
                     ch, rms[quiet - 1], rms[quiet], rms[FF_CLAMP_RECOVER], FF_CLAMP_RECOVER + 1, FF_CLAMP_RECOVER_BOUND,
                     FF_CLAMP_RMS[quiet - 1], FF_CLAMP_RMS[quiet], FF_CLAMP_RMS[FF_CLAMP_RECOVER]));
      check(rms[FF_CLAMP_RECOVER] <= FF_CLAMP_RECOVER_BOUND,
            $sformatf("channel %0d error back within %.0f by pulse %0d", ch, FF_CLAMP_RECOVER_BOUND, FF_CLAMP_RECOVER + 1));
      ff_check_counts(ch, FF_CLAMP_PULSES, FF_CLAMP_PULSES, 1'b1, 1'((FF_CLAMP_PULSES - 1) % 2));
    end
  endtask
