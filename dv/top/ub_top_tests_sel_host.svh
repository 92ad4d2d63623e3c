// Self-excited mode host and register tests, included inside ub_top_tb

  // SET-UP
  localparam real SEL_HOST_FRAME_RATE = SAMPLE_RATE / 8.0;
  localparam real SEL_HOST_PHASE_ERROR = 73.0;  // 0.1 degree per frame: detector, image ripple and noise
  localparam real SEL_HOST_TONE = 12000.0;
  localparam int SEL_HOST_MIN_AMP = 1000;
  localparam int SEL_HOST_DRIVE_AMP = 40000;
  localparam real SEL_HOST_RELATION_DEG = 0.5;
  localparam longint SEL_HOST_AVG_START = 1200;
  localparam int SEL_HOST_SETTLE_CLOCKS = 8000;
  // Self-excited loop on the 10 kHz test cavity. SEL_PHASE undoes the drive to
  // detector rotation at resonance, the 20-sample lag of the carrier, and
  // SEL_DELAY is about 17.5 frames of loop delay.
  localparam real SEL_HOST_HALF_BW_HZ = 10000.0;
  localparam real SEL_HOST_DETUNE_HZ = 50000.0;
  localparam int SEL_HOST_SP_AMP = 30000;
  localparam int SEL_HOST_KP_AMP = 2048;
  localparam int SEL_HOST_KI_AMP = 80;
  localparam int SEL_HOST_DELAY = 4480;
  localparam int SEL_HOST_LOOP_MIN_AMP = 500;

  function automatic bit sel_host_budget(input string name, output longint clocks);
    clocks = 0;
    case (name)
      "sel-ratio-refuse":  clocks = 16000;
      "sel-mode-reserved": clocks = 3000;
      "sel-window-poll":   clocks = 4000;
      "sel-min-amp":       clocks = 5000;
      "sel-avg":           clocks = SEL_HOST_AVG_START + 4 * (1 << 15) + 2000;
      "sel-reset":         clocks = 2 * SEL_HOST_SETTLE_CLOCKS + 3000;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic run_sel_host_test(input string name, output bit known);
    known = 1'b1;
    case (name)
      "sel-ratio-refuse":  test_sel_host_ratio_refuse();
      "sel-mode-reserved": test_sel_host_mode_reserved();
      "sel-window-poll":   test_sel_host_window_poll();
      "sel-min-amp":       test_sel_host_min_amp();
      "sel-avg":           test_sel_host_avg();
      "sel-reset":         test_sel_host_reset();
      default: known = 1'b0;
    endcase
  endtask

  bit     sel_host_irq_watch;  // records the first clock with irq_o high
  longint sel_host_irq_first;

  initial begin
    sel_host_irq_watch = 1'b0;
    sel_host_irq_first = -1;
  end

  always @(negedge clk) begin
    if (rst_n && sel_host_irq_watch && sel_host_irq_first < 0 && irq === 1'b1) begin
      sel_host_irq_first = clock_count;
    end
  end

  function automatic int sel_host_mode_of(input logic [31:0] state);
    return int'({state[CH_STATE_MODE_HIGH], state[CH_STATE_MODE]});
  endfunction

  // SEL_FREQ of a tone at an offset from the channel frequency, 2^-32 turn per frame
  function automatic real sel_host_freq_units(input real offset_hz);
    return offset_hz / SEL_HOST_FRAME_RATE * 4294967296.0;
  endfunction

  // The end phases of a window of 2^n differences each carry the per-frame error.
  function automatic real sel_host_freq_tolerance(input int n);
    return (2.0 * SEL_HOST_PHASE_ERROR + 1.0) * 16384.0 / real'(longint'(1) << n) + 1.0;
  endfunction

  // First clock that shows valid after a clear at the copy edge of the slot
  // boundary that starts clock boundary. The first frame whose detector output
  // (clock 4m + 34) follows the copy edge is m0 = boundary / 4 - 8, and the
  // window ending with frame m0 + 2^n completes at the edge ending 4m + 36.
  function automatic longint sel_host_first_valid(input longint boundary, input int n);
    return boundary + 4 * (longint'(1) << n) + 5;
  endfunction

  function automatic longint sel_host_next_boundary(input int lead);
    return ((clock_count + lead) / SLOT_CLOCKS + 1) * SLOT_CLOCKS;
  endfunction

  task automatic sel_host_write_taps(input int ch);
    write_chan(ch, REG_CAV_TAP + 10'h00, 32'(LOOP_TAP_RE_0));
    write_chan(ch, REG_CAV_TAP + 10'h04, 32'(LOOP_TAP_IM_0));
    write_chan(ch, REG_CAV_TAP + 10'h08, 32'(LOOP_TAP_RE_1));
    write_chan(ch, REG_CAV_TAP + 10'h0C, 32'(LOOP_TAP_IM_1));
    write_chan(ch, REG_CAV_TAP + 10'h10, 32'(LOOP_TAP_RE_2));
    write_chan(ch, REG_CAV_TAP + 10'h14, 32'(LOOP_TAP_IM_2));
  endtask

  task automatic sel_host_commit(input int ch, input string what);
    logic [31:0] bank;
    logic [31:0] value;
    bank = 32'h1 << (COMMIT_CHAN_BIT + ch);
    commit_and_wait(bank, 400);
    read_chan(ch, REG_CH_STATUS, value);
    check(!value[CH_STATUS_RATIO_REFUSED], $sformatf("%s: ratio_refused set", what));
  endtask

  // ACCESSES IN A GIVEN CLOCK
  // Returns in the high half of clock done_clock - 1, so the transfer started
  // next has its setup phase there and completes in done_clock.
  task automatic sel_host_wait_setup(input longint done_clock, input string what);
    #1;
    while (!(clk === 1'b1 && clock_count == done_clock - 1) && clock_count < done_clock) begin
      @(posedge clk);
      #1;
    end
    check(clk === 1'b1 && clock_count == done_clock - 1,
          $sformatf("%s: too late for an access completing in clock %0d", what, done_clock));
  endtask

  task automatic sel_host_read_at(input logic [17:0] addr, input longint done_clock, output logic [31:0] value);
    longint done;
    sel_host_wait_setup(done_clock, $sformatf("read %h", addr));
    timed_read(addr, value, done);
    check(done == done_clock, $sformatf("read %h completed in clock %0d, planned %0d", addr, done, done_clock));
  endtask

  task automatic sel_host_write_at(input logic [17:0] addr, input logic [31:0] data, input longint done_clock,
                                   output bit err);
    logic [31:0] unused;
    sel_host_wait_setup(done_clock, $sformatf("write %h", addr));
    apb.transfer(1'b1, addr, data, 4'hF, unused, err);
    #1;
    check(clock_count - 1 == done_clock,
          $sformatf("write %h completed in clock %0d, planned %0d", addr, clock_count - 1, done_clock));
  endtask

  // DAC PHASE RELATION
  // Mean phase of the channel's DAC words against a carrier, in turns, with
  // the mean amplitude and the length of the mean unit phasor
  task automatic sel_host_relation(input int ch, input real carrier, input int clocks, output real relation,
                                   output real amplitude, output real coherence);
    real sum_re;
    real sum_im;
    real sum_amp;
    real re;
    real im;
    real magnitude;
    sum_re = 0.0;
    sum_im = 0.0;
    sum_amp = 0.0;
    for (int c = 0; c < clocks; c++) begin
      @(negedge clk);
      ub_dac_model::phasor(dac_data[ch].s0, dac_data[ch].s1, carrier, 2 * (clock_count - 1), re, im);
      magnitude = hypot(re, im);
      sum_amp += magnitude;
      if (magnitude > 0.0) begin
        sum_re += re / magnitude;
        sum_im += im / magnitude;
      end
    end
    relation = $atan2(sum_im, sum_re) / (2.0 * PI);
    amplitude = sum_amp / real'(clocks);
    coherence = hypot(sum_re, sum_im) / real'(clocks);
  endtask

  // The DAC must keep the relation and amplitude measured before, or move by shift_turns.
  task automatic sel_host_expect_relation(input int ch, input real carrier, input real relation_before,
                                          input real amplitude_before, input real shift_turns, input string what);
    real relation;
    real amplitude;
    real coherence;
    real error_deg;
    wait_clocks(48);
    sel_host_relation(ch, carrier, 64, relation, amplitude, coherence);
    error_deg = wrap_deg(360.0 * (relation - relation_before - shift_turns));
    note($sformatf("%s: DAC relation %.2f deg (before %.2f, shift %.2f), amplitude %.1f (before %.1f)", what,
                   360.0 * relation, 360.0 * relation_before, 360.0 * shift_turns, amplitude, amplitude_before));
    check(coherence > 0.999, $sformatf("%s: DAC coherence %.4f at the channel carrier", what, coherence));
    check(abs_real(error_deg) < SEL_HOST_RELATION_DEG,
          $sformatf("%s: DAC relation off by %.2f deg", what, error_deg));
    check(abs_real(amplitude - amplitude_before) < 0.01 * amplitude_before,
          $sformatf("%s: DAC amplitude %.1f, before %.1f", what, amplitude, amplitude_before));
  endtask

  // TIMED CHANNEL COMMIT
  // The COMMIT write completes in clock B - 7 and reads follow back to back
  // from B - 5 to B + 5, where B starts the slot after the next boundary.
  // A refused commit clears its pending bit at that boundary and sets
  // ratio_refused, and the active mode stays. CH_STATE bit 5 never rises.
  task automatic sel_host_timed_commit(input int ch, input bit refused, input int mode_before, input int mode_after,
                                       input string what);
    logic [31:0] bank;
    logic [31:0] state_before;
    logic [31:0] status_before;
    logic [31:0] commit_before;
    logic [31:0] commit_after;
    logic [31:0] status_after;
    logic [31:0] state_after;
    longint boundary;
    bit err;
    bank = 32'h1 << (COMMIT_CHAN_BIT + ch);
    apb.write_ok(chan_addr(ch, REG_CH_STATUS), 32'h1 << CH_STATUS_RATIO_REFUSED);
    boundary = sel_host_next_boundary(12);
    sel_host_write_at(global_addr(REG_COMMIT), bank, boundary - 7, err);
    check(!err, $sformatf("%s: COMMIT refused", what));
    sel_host_read_at(chan_addr(ch, REG_CH_STATE), boundary - 5, state_before);
    sel_host_read_at(chan_addr(ch, REG_CH_STATUS), boundary - 3, status_before);
    sel_host_read_at(global_addr(REG_COMMIT), boundary - 1, commit_before);
    sel_host_read_at(global_addr(REG_COMMIT), boundary + 1, commit_after);
    sel_host_read_at(chan_addr(ch, REG_CH_STATUS), boundary + 3, status_after);
    sel_host_read_at(chan_addr(ch, REG_CH_STATE), boundary + 5, state_after);
    note($sformatf("%s: boundary %0d, CH_STATE %h -> %h, CH_STATUS %h -> %h, COMMIT %h -> %h", what, boundary,
                   state_before, state_after, status_before, status_after, commit_before, commit_after));
    check(sel_host_mode_of(state_before) == mode_before,
          $sformatf("%s: active mode %0d before the boundary, expected %0d", what, sel_host_mode_of(state_before),
                    mode_before));
    check(!state_before[CH_STATE_RATIO_PENDING] && !state_after[CH_STATE_RATIO_PENDING],
          $sformatf("%s: CH_STATE bit 5 (ratio load pending) set, CH_STATE %h then %h", what, state_before, state_after));
    check(!status_before[CH_STATUS_RATIO_REFUSED], $sformatf("%s: ratio_refused before the boundary", what));
    check((commit_before & bank) != 0, $sformatf("%s: not pending in clock %0d", what, boundary - 1));
    check((commit_after & bank) == 0, $sformatf("%s: still pending in clock %0d, after the boundary", what,
                                                boundary + 1));
    check(status_after[CH_STATUS_RATIO_REFUSED] == refused,
          $sformatf("%s: ratio_refused %0d after the boundary, expected %0d", what, status_after[CH_STATUS_RATIO_REFUSED],
                    refused));
    check(sel_host_mode_of(state_after) == mode_after,
          $sformatf("%s: active mode %0d after the boundary, expected %0d", what, sel_host_mode_of(state_after),
                    mode_after));
    if (refused) check(irq === 1'b1, $sformatf("%s: irq_o from ratio_refused", what));
    apb.write_ok(chan_addr(ch, REG_CH_STATUS), 32'h1 << CH_STATUS_RATIO_REFUSED);
  endtask

  // 1. RATIO AND ALIGNMENT COMMITS AGAINST SEL
  // The cavity inputs are zero, so the drive is constant in every mode: the
  // I/Q drive is the setpoint, and SEL holds SEL_PHASE (0) with the amplitude
  // it took from the last drive. An alignment change of a at q = 5 turns the
  // DAC by a / 5 turn, and a refused one must leave it where it was.
  task automatic test_sel_host_ratio_refuse();
    localparam int CH = 0;
    localparam int SP_PHASE = 30000;
    localparam real SP_TURNS = SP_PHASE / 262144.0;
    real carrier;
    real amplitude_setpoint;
    real exit_shift;
    real exit_amplitude;
    real relation;
    real amplitude;
    real coherence;
    real relation_iq;
    real amplitude_iq;
    real relation_sel;
    real amplitude_sel;
    logic [31:0] value;
    logic [31:0] bank;
    bit pending_seen;

    plant_on = 1'b0;
    force_all_inputs(16'sd0);
    start_synth(HOLD_IQ_FREQ_WORD);
    bank = 32'h1 << (COMMIT_CHAN_BIT + CH);
    carrier = LOOP_CARRIER_TURNS * 2.0 / 5.0;
    apb.write_ok(chan_addr(CH, REG_CH_IRQ_ENABLE), 32'h1 << CH_STATUS_RATIO_REFUSED);
    write_chan(CH, REG_RATIO, ratio_word(2, 5, 0));
    write_chan(CH, REG_KP_RE, 32'd1024);
    write_chan(CH, REG_SP_AMP, 32'(SEL_HOST_DRIVE_AMP));
    write_chan(CH, REG_SP_PHASE, 32'(SP_PHASE));
    sel_host_commit(CH, "I/Q at 2/5");
    expect_read(chan_addr(CH, REG_CH_STATUS), 32'h0, "2/5 loads in I/Q mode");
    wait_clocks(64);
    sel_host_relation(CH, carrier, 64, relation_iq, amplitude_iq, coherence);
    note($sformatf("I/Q at 2/5: DAC relation %.2f deg, amplitude %.1f, coherence %.4f", 360.0 * relation_iq,
                   amplitude_iq, coherence));
    check(coherence > 0.999, $sformatf("I/Q at 2/5: DAC coherence %.4f", coherence));
    check(abs_real(amplitude_iq - real'(SEL_HOST_DRIVE_AMP) / CORDIC_GAIN * DAC_SCALE)
            < 0.02 * real'(SEL_HOST_DRIVE_AMP) / CORDIC_GAIN * DAC_SCALE,
          $sformatf("I/Q at 2/5: DAC amplitude %.1f for a drive of %0d", amplitude_iq, SEL_HOST_DRIVE_AMP));
    amplitude_setpoint = amplitude_iq;

    // Same-ratio commit into SEL. The entry frame is not live, so the drive
    // takes the SEL_PHASE of the old bank and turns by -SP_PHASE.
    write_chan(CH, REG_CH_CTRL, 32'(MODE_SEL));
    sel_host_timed_commit(CH, 1'b0, MODE_IQ, MODE_SEL, "same-ratio commit into SEL");
    sel_host_expect_relation(CH, carrier, relation_iq, amplitude_iq, -SP_TURNS, "SEL entry with zero field");
    sel_host_relation(CH, carrier, 64, relation_sel, amplitude_sel, coherence);

    // SEL active and in the shadow, alignment 0 to 2 at q = 5
    write_chan(CH, REG_RATIO, ratio_word(2, 5, 2));
    sel_host_timed_commit(CH, 1'b1, MODE_SEL, MODE_SEL, "SEL at q = 5, alignment 0 to 2");
    sel_host_expect_relation(CH, carrier, relation_sel, amplitude_sel, 0.0, "refused alignment in SEL");
    expect_read(chan_addr(CH, REG_RATIO), ratio_word(2, 5, 2), "shadow keeps the refused alignment");

    // SEL active and in the shadow, p from 2 to 3
    write_chan(CH, REG_RATIO, ratio_word(3, 5, 0));
    sel_host_timed_commit(CH, 1'b1, MODE_SEL, MODE_SEL, "SEL, ratio 2/5 to 3/5");
    sel_host_expect_relation(CH, carrier, relation_sel, amplitude_sel, 0.0, "refused ratio in SEL");

    // The commit that leaves SEL
    write_chan(CH, REG_CH_CTRL, 32'(MODE_IQ));
    write_chan(CH, REG_RATIO, ratio_word(2, 5, 2));
    sel_host_timed_commit(CH, 1'b1, MODE_SEL, MODE_SEL, "leaving SEL with alignment 2");
    sel_host_expect_relation(CH, carrier, relation_sel, amplitude_sel, 0.0, "refused exit from SEL");

    // Leaving SEL on the active ratio lands. The I/Q integrator takes the SEL
    // drive, and no SEL frame was live, so the ramped phase setpoint still
    // holds SP_PHASE. The drive is the setpoint of the first I/Q run plus the
    // SEL drive, which lie SP_PHASE apart.
    write_chan(CH, REG_RATIO, ratio_word(2, 5, 0));
    sel_host_timed_commit(CH, 1'b0, MODE_SEL, MODE_IQ, "same-ratio commit out of SEL");
    wait_clocks(48);
    sel_host_relation(CH, carrier, 64, relation_iq, amplitude_iq, coherence);
    exit_shift = $atan2(amplitude_setpoint * $sin(2.0 * PI * SP_TURNS),
                        amplitude_sel + amplitude_setpoint * $cos(2.0 * PI * SP_TURNS)) / (2.0 * PI);
    exit_amplitude = hypot(amplitude_sel + amplitude_setpoint * $cos(2.0 * PI * SP_TURNS),
                           amplitude_setpoint * $sin(2.0 * PI * SP_TURNS));
    note($sformatf("SEL to I/Q: DAC relation %.2f deg (SEL %.2f, shift %.2f), amplitude %.1f (expected %.1f)",
                   360.0 * relation_iq, 360.0 * relation_sel, 360.0 * exit_shift, amplitude_iq, exit_amplitude));
    check(coherence > 0.999, $sformatf("SEL to I/Q: DAC coherence %.4f", coherence));
    check(abs_real(wrap_deg(360.0 * (relation_iq - relation_sel - exit_shift))) < SEL_HOST_RELATION_DEG,
          $sformatf("SEL to I/Q: DAC relation %.2f deg, expected %.2f deg from %.2f deg in SEL", 360.0 * relation_iq,
                    360.0 * (relation_sel + exit_shift), 360.0 * relation_sel));
    check(abs_real(amplitude_iq - exit_amplitude) < 0.01 * exit_amplitude,
          $sformatf("SEL to I/Q: DAC amplitude %.1f, expected %.1f", amplitude_iq, exit_amplitude));

    // SEL in the shadow only, with a new alignment and setpoint
    write_chan(CH, REG_CH_CTRL, 32'(MODE_SEL));
    write_chan(CH, REG_RATIO, ratio_word(2, 5, 2));
    write_chan(CH, REG_SP_AMP, 32'(SEL_HOST_DRIVE_AMP / 2));
    sel_host_timed_commit(CH, 1'b1, MODE_IQ, MODE_IQ, "entering SEL with alignment 2");
    sel_host_expect_relation(CH, carrier, relation_iq, amplitude_iq, 0.0, "refused entry into SEL");

    // A locked mode still loads an alignment change
    write_chan(CH, REG_CH_CTRL, 32'(MODE_IQ));
    write_chan(CH, REG_SP_AMP, 32'(SEL_HOST_DRIVE_AMP));
    apb.write_ok(global_addr(REG_COMMIT), bank);
    pending_seen = 1'b0;
    repeat (200) begin
      read_chan(CH, REG_CH_STATE, value);
      if (value[CH_STATE_RATIO_PENDING]) pending_seen = 1'b1;
      apb.read_ok(global_addr(REG_COMMIT), value);
      if ((value & bank) == 0) break;
    end
    check((value & bank) == 0, "I/Q alignment change landed");
    check(pending_seen, "CH_STATE bit 5 shows the ratio load in I/Q mode");
    expect_read(chan_addr(CH, REG_CH_STATUS), 32'h0, "I/Q alignment change not refused");
    sel_host_expect_relation(CH, carrier, relation_iq, amplitude_iq, 2.0 / 5.0, "I/Q alignment 0 to 2");

    // and a ratio change
    write_chan(CH, REG_RATIO, ratio_word(3, 5, 2));
    sel_host_commit(CH, "I/Q ratio 3/5");
    expect_read(chan_addr(CH, REG_CH_STATUS), 32'h0, "I/Q ratio change not refused");
    wait_clocks(48);
    sel_host_relation(CH, LOOP_CARRIER_TURNS * 3.0 / 5.0, 64, relation, amplitude, coherence);
    check(coherence > 0.999, $sformatf("I/Q at 3/5: DAC coherence %.4f at the new carrier", coherence));

    sel_host_hold_refusal();
  endtask

  // Channel 0 runs SEL at 3/5 and channel 1 I/Q at 1/1. In hold the SEL
  // channel's alignment change is refused at the next boundary, while the
  // I/Q channel's ratio change waits for the return.
  task automatic sel_host_hold_refusal();
    logic [31:0] value;
    logic [31:0] load_bank;
    longint seen;
    longint locked_at;
    real relation;
    real amplitude;
    real coherence;
    real carrier;

    carrier = LOOP_CARRIER_TURNS * 3.0 / 5.0;
    load_bank = 32'h1 << (COMMIT_CHAN_BIT + 1);
    plant_on = 1'b1;
    reference.amplitude = PLL_TEST_AMPLITUDE;
    adc_forced[0] = 1'b0;
    apb.write_ok(ctrl_addr(REG_PLL_KP), 32'(PLL_TEST_KP));
    apb.write_ok(ctrl_addr(REG_PLL_KI), 32'(PLL_TEST_KI));
    apb.write_ok(ctrl_addr(REG_PLL_CORR_LIMIT), 32'(PLL_TEST_CORR_LIMIT));
    apb.write_ok(ctrl_addr(REG_PLL_LOCK_THRESHOLD), 32'(PLL_TEST_THRESHOLD));
    write_monitor(0.25 * DROP_POWER, 0.5 * DROP_POWER, DROP_DEBOUNCE);
    apb.write_ok(ctrl_addr(REG_CTRL), 32'h1 << CTRL_PLL_ENABLE);
    apb.write_ok(global_addr(REG_COMMIT), 32'h1 << COMMIT_CTRL_BIT);
    wait_lock(locked_at);
    check(locked_at > 0, "PLL locks before the dropout");

    write_chan(0, REG_CH_CTRL, 32'(MODE_SEL));
    sel_host_commit(0, "SEL at 3/5");
    write_chan(1, REG_KP_RE, 32'd1024);
    write_chan(1, REG_SP_AMP, 32'(SEL_HOST_DRIVE_AMP));
    sel_host_commit(1, "I/Q at 1/1");

    // Dropout
    reference.dropout(2 * (clock_count + 8), 2 * 4000);
    wait_pll_state(PLL_STATE_HOLD, 1'b1, clock_count + 300, seen, value);
    check(seen > 0, $sformatf("hold entered, PLL_STATE %h", value));
    wait_clocks(48);
    sel_host_relation(0, carrier, 64, relation, amplitude, coherence);
    check(coherence > 0.999, $sformatf("SEL in hold: DAC coherence %.4f", coherence));

    write_chan(1, REG_RATIO, ratio_word(1, 2, 0));
    apb.write_ok(global_addr(REG_COMMIT), load_bank);
    write_chan(0, REG_RATIO, ratio_word(3, 5, 4));
    sel_host_timed_commit(0, 1'b1, MODE_SEL, MODE_SEL, "SEL alignment change in hold");
    sel_host_expect_relation(0, carrier, relation, amplitude, 0.0, "refused alignment in hold");
    apb.read_ok(global_addr(REG_PLL_STATE), value);
    check(value[PLL_STATE_HOLD], $sformatf("PLL_STATE %h: still in hold after the refusal", value));
    apb.read_ok(global_addr(REG_COMMIT), value);
    check((value & load_bank) != 0, $sformatf("COMMIT %h: I/Q ratio change deferred in hold", value));
    read_chan(1, REG_CH_STATE, value);
    check(value[CH_STATE_RATIO_PENDING], $sformatf("CH_STATE %h: I/Q ratio load pending in hold", value));
    read_chan(1, REG_CH_STATUS, value);
    check(!value[CH_STATUS_RATIO_REFUSED], "I/Q ratio change not refused in hold");

    // Return
    end_dropout(clock_count + 8);
    wait_pll_state(PLL_STATE_HOLD, 1'b0, clock_count + 1000, seen, value);
    check(seen > 0, $sformatf("hold left, PLL_STATE %h", value));
    wait_commit_landed(load_bank, 600);
    read_chan(1, REG_CH_STATUS, value);
    check(!value[CH_STATUS_RATIO_REFUSED], "I/Q ratio change lands after the return");
    read_chan(0, REG_CH_STATE, value);
    check(sel_host_mode_of(value) == MODE_SEL, $sformatf("CH_STATE %h: channel 0 still in SEL", value));
  endtask

  // 2. RESERVED MODE VALUE
  task automatic sel_host_expect_ctrl_write(input int ch, input logic [31:0] data, input logic [3:0] strb,
                                            input bit refused, input logic [31:0] readback, input string what);
    logic [31:0] unused;
    bit err;
    apb.transfer(1'b1, chan_addr(ch, REG_CH_CTRL), data, strb, unused, err);
    check(err == refused, $sformatf("channel %0d %s: CH_CTRL write %h strobes %h gave pslverr %0d", ch, what, data,
                                    strb, err));
    expect_read(chan_addr(ch, REG_CH_CTRL), readback, $sformatf("channel %0d %s: CH_CTRL", ch, what));
  endtask

  task automatic test_sel_host_mode_reserved();
    logic [31:0] value;
    logic [31:0] bank;
    longint boundary;
    bit err;

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      expect_read(chan_addr(ch, REG_CH_CTRL), 32'h0, $sformatf("channel %0d CH_CTRL reset", ch));
      for (int mode = 0; mode < 3; mode++) begin
        sel_host_expect_ctrl_write(ch, 32'(mode), 4'hF, 1'b0, 32'(mode), $sformatf("mode %0d", mode));
      end
      sel_host_expect_ctrl_write(ch, 32'h3, 4'hF, 1'b1, 32'h2, "mode 3");
      sel_host_expect_ctrl_write(ch, 32'hFFFF_FFFF, 4'hF, 1'b1, 32'h2, "all ones");
      sel_host_expect_ctrl_write(ch, 32'hFFFF_FFFD, 4'hF, 1'b0, 32'h1, "mode 1 with unused bits set");
      sel_host_expect_ctrl_write(ch, 32'h7, 4'hF, 1'b1, 32'h1, "mode 3 with an unused bit");
      sel_host_expect_ctrl_write(ch, 32'h2, 4'h1, 1'b1, 32'h1, "mode 2 on one strobe");
      sel_host_expect_ctrl_write(ch, 32'h3, 4'h1, 1'b1, 32'h1, "mode 3 on one strobe");
      sel_host_expect_ctrl_write(ch, 32'h2, 4'h7, 1'b1, 32'h1, "mode 2 on three strobes");
      sel_host_expect_ctrl_write(ch, 32'h2, 4'h0, 1'b1, 32'h1, "mode 2 without strobes");
      sel_host_expect_ctrl_write(ch, 32'(ch % 3), 4'hF, 1'b0, 32'(ch % 3), "mode of the commit");
    end

    // Every channel commits its mode, a refused mode 3 changes nothing active
    bank = commit_all_channels();
    commit_and_wait(bank, 40);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      apb.write(chan_addr(ch, REG_CH_CTRL), 32'h3, err);
      check(err, $sformatf("channel %0d: mode 3 refused before the commit", ch));
    end
    commit_and_wait(bank, 40);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      read_chan(ch, REG_CH_STATE, value);
      check(sel_host_mode_of(value) == ch % 3,
            $sformatf("channel %0d: CH_STATE %h, active mode %0d, expected %0d", ch, value, sel_host_mode_of(value),
                      ch % 3));
      expect_read(chan_addr(ch, REG_CH_CTRL), 32'(ch % 3), $sformatf("channel %0d CH_CTRL after the commits", ch));
    end

    // Mode 3 in the copy clock is still refused.
    bank = 32'h1 << COMMIT_CHAN_BIT;
    write_chan(0, REG_CH_CTRL, 32'(MODE_AP));
    boundary = sel_host_next_boundary(12);
    sel_host_write_at(global_addr(REG_COMMIT), bank, boundary - 3, err);
    check(!err, "commit before the copy-clock write");
    sel_host_write_at(chan_addr(0, REG_CH_CTRL), 32'h3, boundary - 1, err);
    check(err, "mode 3 written in the copy clock is refused");
    expect_read(chan_addr(0, REG_CH_CTRL), 32'(MODE_AP), "shadow after mode 3 in the copy clock");
    read_chan(0, REG_CH_STATE, value);
    check(sel_host_mode_of(value) == MODE_AP, $sformatf("CH_STATE %h: amplitude/phase mode landed", value));

    // and mode 2 in the copy clock is accepted, the active bank taking the old value.
    boundary = sel_host_next_boundary(12);
    sel_host_write_at(global_addr(REG_COMMIT), bank, boundary - 3, err);
    check(!err, "commit before the second copy-clock write");
    sel_host_write_at(chan_addr(0, REG_CH_CTRL), 32'(MODE_SEL), boundary - 1, err);
    check(!err, "mode 2 written in the copy clock is accepted");
    expect_read(chan_addr(0, REG_CH_CTRL), 32'(MODE_SEL), "shadow holds mode 2 from the copy clock");
    read_chan(0, REG_CH_STATE, value);
    check(sel_host_mode_of(value) == MODE_AP, $sformatf("CH_STATE %h: active mode from before the write", value));
    sel_host_commit(0, "mode 2");
    read_chan(0, REG_CH_STATE, value);
    check(sel_host_mode_of(value) == MODE_SEL, $sformatf("CH_STATE %h: SEL active", value));

    // Narrow strobes on the new bank words
    apb.transfer(1'b1, chan_addr(0, REG_SEL_WINDOW), 32'h1234_5678, 4'h3, value, err);
    check(err, "SEL_WINDOW on two strobes refused");
    expect_read(chan_addr(0, REG_SEL_WINDOW), 32'h0, "SEL_WINDOW after the refused write");
    write_chan(0, REG_SEL_WINDOW, 32'h1234_5678);
    expect_read(chan_addr(0, REG_SEL_WINDOW), 32'h1234_5678, "SEL_WINDOW on four strobes");
  endtask

  // 3. SEL_IN_WINDOW AROUND A MODE CHANGE
  // Reads in turn CH_STATE, SEL_FREQ and CH_STATUS every two clocks around a
  // mode change of channel ch at boundary B, with CH_STATE also read at the
  // probe clocks. The tracker clears at the copy edge, so valid and
  // sel_in_window read 0 from B + 1 until the first window completes, and
  // SEL_FREQ keeps its value.
  task automatic sel_host_window_case(input int ch, input int n, input int mode_before, input int mode_after,
                                      input real expected, input bit in_before, input bit in_after,
                                      input longint probes[$], input bit watch_irq, input string what);
    localparam logic [9:0] ROTATION[3] = '{REG_CH_STATUS, REG_SEL_FREQ, REG_CH_STATE};
    logic [31:0] value;
    logic [31:0] frozen;
    logic [9:0] offset;
    longint boundary;
    longint first_valid;
    longint plan[$];
    logic [9:0] plan_reg[$];
    longint done;
    longint d;
    bit have_frozen;
    bit err;
    int wrong;

    apb.write_ok(chan_addr(ch, REG_CH_STATUS), 32'h1 << CH_STATUS_SEL_IN_WINDOW);
    boundary = sel_host_next_boundary(12);
    first_valid = sel_host_first_valid(boundary, n);
    for (d = boundary - 3; d <= first_valid - 6; d += 2) begin
      plan.push_back(d);
      plan_reg.push_back(ROTATION[((d - boundary + 3) / 2) % 3]);
    end
    foreach (probes[i]) begin
      plan.push_back(first_valid + probes[i]);
      plan_reg.push_back(REG_CH_STATE);
    end
    for (d = plan[$] + 2; d <= first_valid + 24; d += 2) begin
      plan.push_back(d);
      plan_reg.push_back(ROTATION[((d - plan[0]) / 2) % 3]);
    end

    sel_host_irq_first = -1;
    sel_host_irq_watch = watch_irq;
    sel_host_write_at(global_addr(REG_COMMIT), 32'h1 << (COMMIT_CHAN_BIT + ch), boundary - 5, err);
    check(!err, $sformatf("%s: COMMIT refused", what));
    have_frozen = 1'b0;
    wrong = 0;
    foreach (plan[i]) begin
      done = plan[i];
      offset = plan_reg[i];
      sel_host_read_at(chan_addr(ch, offset), done, value);
      if (offset == REG_CH_STATE) begin
        bit valid;
        bit in_window;
        valid = done <= boundary || done >= first_valid;
        in_window = (done <= boundary) ? in_before : (done > first_valid && in_after);
        if (sel_host_mode_of(value) != ((done >= boundary) ? mode_after : mode_before)
            || value[CH_STATE_SEL_VALID] != valid || value[CH_STATE_SEL_IN_WINDOW] != in_window) begin
          wrong++;
          check(1'b0, $sformatf("%s: CH_STATE %h in clock %0d (B = %0d, first window %0d), expected mode %0d valid %0d in_window %0d",
                                what, value, done, boundary, first_valid, (done >= boundary) ? mode_after : mode_before,
                                valid, in_window));
        end
      end else if (offset == REG_SEL_FREQ) begin
        if (abs_real(real'($signed(value)) - expected) > sel_host_freq_tolerance(n)) begin
          wrong++;
          check(1'b0, $sformatf("%s: SEL_FREQ %0d in clock %0d, tone %.0f", what, $signed(value), done, expected));
        end
        if (done >= boundary && done < first_valid) begin
          if (!have_frozen) frozen = value;
          have_frozen = 1'b1;
          if (value != frozen) begin
            wrong++;
            check(1'b0, $sformatf("%s: SEL_FREQ %0d in clock %0d moved from %0d during the clear", what,
                                  $signed(value), done, $signed(frozen)));
          end
        end
      end else begin
        if (value[CH_STATUS_SEL_IN_WINDOW] != (done > first_valid && in_after)) begin
          wrong++;
          check(1'b0, $sformatf("%s: CH_STATUS %h in clock %0d (first window %0d)", what, value, done, first_valid));
        end
      end
    end
    check(wrong == 0 && plan.size() > 20, $sformatf("%s: %0d reads from clock %0d to %0d, %0d wrong", what,
                                                   plan.size(), plan[0], plan[$], wrong));
    if (watch_irq) begin
      check(sel_host_irq_first == (in_after ? first_valid + 1 : -1),
            $sformatf("%s: irq_o first high in clock %0d, expected %0d", what, sel_host_irq_first,
                      in_after ? first_valid + 1 : -1));
    end
    sel_host_irq_watch = 1'b0;
    note($sformatf("%s: boundary %0d, first window shown in clock %0d, %0d reads", what, boundary, first_valid,
                   plan.size()));
  endtask

  task automatic test_sel_host_window_poll();
    localparam int N = 4;
    localparam real OFFSET_HZ = 200.0e3;
    real expected;
    real window_inside;
    logic [31:0] value;
    longint probes[$];

    // Zero field after reset
    plant_on = 1'b0;
    repeat (100) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        read_chan(ch, REG_CH_STATE, value);
        check(!value[CH_STATE_SEL_VALID] && !value[CH_STATE_SEL_IN_WINDOW],
              $sformatf("channel %0d with zero field: CH_STATE %h", ch, value));
      end
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      expect_read(chan_addr(ch, REG_SEL_FREQ), 32'h0, $sformatf("channel %0d SEL_FREQ with zero field", ch));
      expect_read(chan_addr(ch, REG_CH_STATUS), 32'h0, $sformatf("channel %0d CH_STATUS with zero field", ch));
    end

    // Tones 200 kHz above on channel 0 and below on channel 1, no drive
    expected = sel_host_freq_units(OFFSET_HZ);
    window_inside = 1.5 * expected;
    start_synth(HOLD_IQ_FREQ_WORD);
    for (int ch = 0; ch < 2; ch++) begin
      sel_host_write_taps(ch);
      write_chan(ch, REG_SEL_AVG_LOG2, 32'(N));
      write_chan(ch, REG_SEL_MIN_AMP, 32'(SEL_HOST_MIN_AMP));
      write_chan(ch, REG_SEL_WINDOW, 32'(longint'((ch == 0) ? 0.5 * expected : window_inside)));
      pickup_tone[ch] = SEL_HOST_TONE;
      pickup_tone_hz[ch] = (ch == 0) ? OFFSET_HZ : -OFFSET_HZ;
    end
    commit_and_wait(32'h3 << COMMIT_CHAN_BIT, 40);
    drive_gain = 0.0;
    plant_on = 1'b1;
    wait_clocks(600);

    // The tracker runs in I/Q mode, and sel_in_window stays low there.
    read_chan(0, REG_CH_STATE, value);
    check(value[CH_STATE_SEL_VALID] && !value[CH_STATE_SEL_IN_WINDOW],
          $sformatf("200 kHz above, window at 100 kHz, I/Q mode: CH_STATE %h", value));
    read_chan(0, REG_SEL_FREQ, value);
    check(abs_real(real'($signed(value)) - expected) <= sel_host_freq_tolerance(N),
          $sformatf("200 kHz above: SEL_FREQ %0d, tone %.0f", $signed(value), expected));
    read_chan(1, REG_CH_STATE, value);
    check(value[CH_STATE_SEL_VALID] && !value[CH_STATE_SEL_IN_WINDOW],
          $sformatf("200 kHz below, window at 300 kHz, I/Q mode: CH_STATE %h", value));
    read_chan(1, REG_SEL_FREQ, value);
    check(abs_real(real'($signed(value)) + expected) <= sel_host_freq_tolerance(N),
          $sformatf("200 kHz below: SEL_FREQ %0d, tone %.0f", $signed(value), -expected));
    expect_read(chan_addr(1, REG_CH_STATUS), 32'h0, "200 kHz below, I/Q mode: CH_STATUS");

    // Into SEL outside the window
    write_chan(0, REG_CH_CTRL, 32'(MODE_SEL));
    probes = '{-1, 1};
    sel_host_window_case(0, N, MODE_IQ, MODE_SEL, expected, 1'b0, 1'b0, probes, 1'b1,
                         "I/Q to SEL, 200 kHz above, window at 100 kHz");

    // Into SEL with the I/Q estimate inside the window, with the interrupt
    apb.write_ok(chan_addr(1, REG_CH_IRQ_ENABLE), 32'h1 << CH_STATUS_SEL_IN_WINDOW);
    write_chan(1, REG_CH_CTRL, 32'(MODE_SEL));
    probes = '{-2, 0, 2};
    sel_host_window_case(1, N, MODE_IQ, MODE_SEL, -expected, 1'b0, 1'b1, probes, 1'b1,
                         "I/Q to SEL, 200 kHz below, window at 300 kHz");
    check(irq === 1'b1, "irq_o from sel_in_window");
    apb.write_ok(chan_addr(1, REG_CH_STATUS), 32'h1 << CH_STATUS_SEL_IN_WINDOW);
    wait_clocks(2);
    check(irq === 1'b0, "irq_o low after the sel_in_window clear");

    // Out of SEL from inside the window
    write_chan(1, REG_CH_CTRL, 32'(MODE_IQ));
    probes = '{-1, 1};
    sel_host_window_case(1, N, MODE_SEL, MODE_IQ, -expected, 1'b1, 1'b0, probes, 1'b1,
                         "SEL to I/Q, 200 kHz below, window at 300 kHz");
  endtask

  // 4. SEL_MIN_AMP AT THE AMPLITUDE
  // With no synthesizer word the carrier phase is zero, so a constant cavity
  // word w gives the DDC output 8 w and a constant detector output, whose
  // phase differences are exactly zero. SEL_WINDOW stays 0, so a valid zero
  // estimate is just inside it. Even channels run SEL, the others a locked
  // mode, which keeps sel_in_window low.
  function automatic int sel_host_min_amp_mode(input int ch);
    if (ch % 2 == 0) return MODE_SEL;
    return (ch % 4 == 1) ? MODE_IQ : MODE_AP;
  endfunction

  task automatic sel_host_expect_tracker(input int ch, input bit valid, input string what);
    logic [31:0] value;
    bit in_window;
    in_window = valid && sel_host_min_amp_mode(ch) == MODE_SEL;
    read_chan(ch, REG_CH_STATE, value);
    check(value[CH_STATE_SEL_VALID] == valid && value[CH_STATE_SEL_IN_WINDOW] == in_window
            && sel_host_mode_of(value) == sel_host_min_amp_mode(ch),
          $sformatf("channel %0d %s: CH_STATE %h, expected valid %0d, sel_in_window %0d, mode %0d", ch, what, value,
                    valid, in_window, sel_host_min_amp_mode(ch)));
  endtask

  task automatic test_sel_host_min_amp();
    localparam int N = 2;
    localparam int WORDS[6] = '{1000, 1234, 3001, 777, 2500, 4097};
    logic [31:0] value;
    logic [31:0] bank;
    logic [31:0] early;
    logic [31:0] late;
    int amp[NUM_CHANNELS];
    int phase[NUM_CHANNELS];
    longint boundary;
    longint first_valid;
    bit err;

    plant_on = 1'b0;
    force_all_inputs(16'sd0);
    bank = commit_all_channels();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      write_chan(ch, REG_SEL_AVG_LOG2, 32'(N));
      write_chan(ch, REG_CH_CTRL, 32'(sel_host_min_amp_mode(ch)));
      write_chan(ch, REG_CH_IRQ_ENABLE, 32'h1 << CH_STATUS_SEL_IN_WINDOW);
    end
    commit_and_wait(bank, 40);

    // Zero input at SEL_MIN_AMP = 0
    wait_clocks(100);
    repeat (20) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) sel_host_expect_tracker(ch, 1'b0, "zero input at SEL_MIN_AMP 0");
    end
    expect_read(chan_addr(0, REG_CAV_AMP), 32'h0, "CAV_AMP of a zero input");

    // Constant words, live at SEL_MIN_AMP = 0
    for (int ch = 0; ch < NUM_CHANNELS; ch++) adc_force_word[1+2*ch] = {16'(WORDS[ch]), 16'(WORDS[ch])};
    wait_clocks(200);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      read_chan(ch, REG_CAV_AMP, value);
      amp[ch] = int'(value);
      read_chan(ch, REG_CAV_PHASE, value);
      phase[ch] = int'(value);
      for (int i = 0; i < 6; i++) begin
        read_chan(ch, REG_CAV_AMP, value);
        check(int'(value) == amp[ch], $sformatf("channel %0d: CAV_AMP %0d then %0d", ch, amp[ch], value));
        read_chan(ch, REG_CAV_PHASE, value);
        check(int'(value) == phase[ch], $sformatf("channel %0d: CAV_PHASE %0d then %0d", ch, phase[ch], value));
      end
      note($sformatf("channel %0d: word %0d, CAV_AMP %0d, model %.1f", ch, WORDS[ch], amp[ch],
                     CORDIC_GAIN * 8.0 * real'(WORDS[ch])));
      check(abs_real(real'(amp[ch]) - CORDIC_GAIN * 8.0 * real'(WORDS[ch])) < 27.0,
            $sformatf("channel %0d: CAV_AMP %0d for a word of %0d", ch, amp[ch], WORDS[ch]));
      sel_host_expect_tracker(ch, 1'b1, "live at SEL_MIN_AMP 0");
      expect_read(chan_addr(ch, REG_SEL_FREQ), 32'h0, $sformatf("channel %0d: SEL_FREQ of a still phasor", ch));
      expect_read(chan_addr(ch, REG_CH_STATUS), 32'(sel_host_min_amp_mode(ch) == MODE_SEL) << CH_STATUS_SEL_IN_WINDOW,
                  $sformatf("channel %0d live: CH_STATUS", ch));
    end
    check(irq === 1'b1, "irq_o from sel_in_window at SEL_WINDOW 0");

    // SEL_MIN_AMP at the amplitude
    for (int ch = 0; ch < NUM_CHANNELS; ch++) write_chan(ch, REG_SEL_MIN_AMP, 32'(amp[ch]));
    boundary = sel_host_next_boundary(12);
    sel_host_write_at(global_addr(REG_COMMIT), bank, boundary - 5, err);
    wait_clock(boundary + 8);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) apb.write_ok(chan_addr(ch, REG_CH_STATUS), 32'h1 << CH_STATUS_SEL_IN_WINDOW);
    wait_clocks(2);
    check(irq === 1'b0, "irq_o low once sel_in_window is cleared");
    while (clock_count < boundary + 40 * (4 << N)) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) sel_host_expect_tracker(ch, 1'b0, $sformatf("at SEL_MIN_AMP %0d", amp[ch]));
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      expect_read(chan_addr(ch, REG_SEL_FREQ), 32'h0, $sformatf("channel %0d: SEL_FREQ kept", ch));
      expect_read(chan_addr(ch, REG_CH_STATUS), 32'h0, $sformatf("channel %0d: no sel_in_window while not live", ch));
    end

    // One LSB below the amplitude. The first frame after the boundary is live
    // and starts the window, so channel 0 shows valid from the clock the
    // tracker's timing gives.
    for (int ch = 0; ch < NUM_CHANNELS; ch++) write_chan(ch, REG_SEL_MIN_AMP, 32'(amp[ch] - 1));
    boundary = sel_host_next_boundary(12);
    sel_host_write_at(global_addr(REG_COMMIT), bank, boundary - 5, err);
    first_valid = sel_host_first_valid(boundary, N);
    sel_host_read_at(chan_addr(0, REG_CH_STATE), first_valid - 1, early);
    sel_host_read_at(chan_addr(0, REG_CH_STATE), first_valid + 1, late);
    check(!early[CH_STATE_SEL_VALID] && late[CH_STATE_SEL_VALID] && late[CH_STATE_SEL_IN_WINDOW],
          $sformatf("channel 0, SEL_MIN_AMP one below the amplitude: CH_STATE %h in clock %0d and %h in clock %0d",
                    early, first_valid - 1, late, first_valid + 1));
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      sel_host_expect_tracker(ch, 1'b1, "at SEL_MIN_AMP one below the amplitude");
      expect_read(chan_addr(ch, REG_SEL_FREQ), 32'h0, $sformatf("channel %0d: SEL_FREQ of the new window", ch));
      expect_read(chan_addr(ch, REG_CH_STATUS), 32'(sel_host_min_amp_mode(ch) == MODE_SEL) << CH_STATUS_SEL_IN_WINDOW,
                  $sformatf("channel %0d live again: CH_STATUS", ch));
    end
    check(irq === 1'b1, "irq_o from sel_in_window once live again");
  endtask

  // 5. WINDOW LENGTHS
  // A tone at offset f turns f / 20 MHz per frame, so SEL_FREQ is
  // 2^32 f / 20 MHz within the end phases' error divided by the window.
  // Channel 0 runs single differences, each compared with the CAV_PHASE
  // readings, and one channel runs the longest window of 2^15.
  localparam int SEL_HOST_AVG_LOG2[6] = '{0, 15, 14, 7, 1, 13};
  localparam real SEL_HOST_AVG_HZ[6] = '{137.5e3, -200.0e3, 412.3e3, -51.0e3, 950.0e3, 3.3e3};

  // CAV_PHASE and SEL_FREQ of channel 0 in turn, so each is read once a frame
  // in a fixed clock of it
  task automatic sel_host_single_differences();
    localparam int PAIRS = 64;
    logic [31:0] value;
    int phases[$];
    int estimates[$];
    int matched;
    int best;
    int best_shift;
    longint sum;
    real tone;
    tone = sel_host_freq_units(SEL_HOST_AVG_HZ[0]);
    for (int i = 0; i < PAIRS; i++) begin
      read_chan(0, REG_CAV_PHASE, value);
      phases.push_back(int'(value[17:0]));
      read_chan(0, REG_SEL_FREQ, value);
      estimates.push_back(int'($signed(value)));
    end
    best = -1;
    best_shift = 0;
    for (int shift = -2; shift <= 3; shift++) begin
      matched = 0;
      for (int i = 2; i < PAIRS - 3; i++) begin
        if (longint'(estimates[i]) == 16384 * longint'(phase_wrap(longint'(phases[i+shift]) - phases[i+shift-1]))) begin
          matched++;
        end
      end
      if (matched > best) begin
        best = matched;
        best_shift = shift;
      end
    end
    note($sformatf("SEL_AVG_LOG2 0: %0d of %0d estimates are 2^14 times the difference of the CAV_PHASE readings %0d and %0d frames on",
                   best, PAIRS - 5, best_shift - 1, best_shift));
    check(best == PAIRS - 5, $sformatf("SEL_AVG_LOG2 0: only %0d of %0d estimates follow the CAV_PHASE readings", best,
                                       PAIRS - 5));
    sum = 0;
    foreach (estimates[i]) begin
      sum += estimates[i];
      check(estimates[i] % 16384 == 0, $sformatf("SEL_AVG_LOG2 0: SEL_FREQ %0d not a whole phase LSB", estimates[i]));
      check(abs_real(real'(estimates[i]) - tone) <= sel_host_freq_tolerance(0),
            $sformatf("SEL_AVG_LOG2 0: SEL_FREQ %0d, tone %.0f", estimates[i], tone));
    end
    note($sformatf("SEL_AVG_LOG2 0: mean SEL_FREQ %.0f, tone %.0f", real'(sum) / real'(PAIRS), tone));
  endtask

  task automatic test_sel_host_avg();
    logic [31:0] value;
    logic [31:0] bank;
    logic [31:0] state_early;
    logic [31:0] state_late;
    longint boundary;
    longint first_valid[NUM_CHANNELS];
    int order[$];
    bit pairs_done;
    bit err;
    int ch;
    real tone;

    bank = commit_all_channels();
    start_synth(HOLD_IQ_FREQ_WORD);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      sel_host_write_taps(c);
      write_chan(c, REG_SEL_AVG_LOG2, 32'(SEL_HOST_AVG_LOG2[c]));
      write_chan(c, REG_SEL_MIN_AMP, 32'(SEL_HOST_MIN_AMP));
      pickup_tone[c] = SEL_HOST_TONE;
      pickup_tone_hz[c] = SEL_HOST_AVG_HZ[c];
    end
    commit_and_wait(bank, 40);
    drive_gain = 0.0;
    plant_on = 1'b1;

    // Every channel enters SEL at one boundary, which clears its window.
    for (int c = 0; c < NUM_CHANNELS; c++) write_chan(c, REG_CH_CTRL, 32'(MODE_SEL));
    wait_clock(SEL_HOST_AVG_START - 40);
    boundary = sel_host_next_boundary(12);
    sel_host_write_at(global_addr(REG_COMMIT), bank, boundary - 5, err);
    check(!err, "SEL commit");
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      first_valid[c] = sel_host_first_valid(boundary, SEL_HOST_AVG_LOG2[c]);
      order.push_back(c);
    end
    order.sort() with (first_valid[item]);

    // Each first window read at the clocks before and after it shows
    pairs_done = 1'b0;
    foreach (order[i]) begin
      ch = order[i];
      if (!pairs_done && first_valid[ch] > clock_count + 400) begin
        sel_host_single_differences();
        pairs_done = 1'b1;
      end
      sel_host_read_at(chan_addr(ch, REG_CH_STATE), first_valid[ch] - 1, state_early);
      sel_host_read_at(chan_addr(ch, REG_CH_STATE), first_valid[ch] + 1, state_late);
      check(!state_early[CH_STATE_SEL_VALID] && state_late[CH_STATE_SEL_VALID],
            $sformatf("channel %0d, window of 2^%0d: CH_STATE %h in clock %0d and %h in clock %0d", ch,
                      SEL_HOST_AVG_LOG2[ch], state_early, first_valid[ch] - 1, state_late, first_valid[ch] + 1));
    end
    if (!pairs_done) sel_host_single_differences();

    // Estimates, the longest window still on its first
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      tone = sel_host_freq_units(SEL_HOST_AVG_HZ[c]);
      read_chan(c, REG_SEL_FREQ, value);
      note($sformatf("channel %0d, window of 2^%0d: SEL_FREQ %0d, tone %.0f at %.1f kHz, tolerance %.0f", c,
                     SEL_HOST_AVG_LOG2[c], $signed(value), tone, SEL_HOST_AVG_HZ[c] / 1.0e3,
                     sel_host_freq_tolerance(SEL_HOST_AVG_LOG2[c])));
      check(abs_real(real'($signed(value)) - tone) <= sel_host_freq_tolerance(SEL_HOST_AVG_LOG2[c]),
            $sformatf("channel %0d, window of 2^%0d: SEL_FREQ %0d, tone %.0f", c, SEL_HOST_AVG_LOG2[c], $signed(value),
                      tone));
    end
  endtask

  // 6. RESET IN SEL
  // Starts the self-excited loop from zero field on the 10 kHz cavity tuned
  // 50 kHz above the channel, and reads its state once settled.
  task automatic sel_host_start_loop(input int ch, output real freq, output int amp);
    logic [31:0] value;
    longint start;
    start = clock_count;
    plant_on = 1'b1;
    start_synth(HOLD_IQ_FREQ_WORD);
    sel_host_write_taps(ch);
    write_chan(ch, REG_SP_AMP, 32'(SEL_HOST_SP_AMP));
    write_chan(ch, REG_AP_KP_AMP, 32'(SEL_HOST_KP_AMP));
    write_chan(ch, REG_AP_KI_AMP, 32'(SEL_HOST_KI_AMP));
    write_chan(ch, REG_SEL_PHASE, 32'(int'(wrap_turns(-sel_host_loop_phase_turns()) * 262144.0)));
    write_chan(ch, REG_SEL_DELAY, 32'(SEL_HOST_DELAY));
    write_chan(ch, REG_SEL_MIN_AMP, 32'(SEL_HOST_LOOP_MIN_AMP));
    write_chan(ch, REG_SEL_AVG_LOG2, 32'd6);
    write_chan(ch, REG_CH_CTRL, 32'(MODE_SEL));
    sel_host_commit(ch, "SEL loop");
    wait_clock(start + SEL_HOST_SETTLE_CLOCKS);
    read_chan(ch, REG_CH_STATE, value);
    check(sel_host_mode_of(value) == MODE_SEL && value[CH_STATE_SEL_VALID] && !value[CH_STATE_TRIPPED],
          $sformatf("SEL loop: CH_STATE %h", value));
    read_chan(ch, REG_SEL_FREQ, value);
    freq = real'($signed(value)) * SEL_HOST_FRAME_RATE / 4294967296.0;
    read_chan(ch, REG_CAV_AMP, value);
    amp = int'(value);
    note($sformatf("SEL loop from clock %0d: oscillation %.0f Hz from the channel, cavity tuned %.0f Hz, CAV_AMP %0d",
                   start, freq, SEL_HOST_DETUNE_HZ, amp));
  endtask

  // Drive to detector rotation at resonance, turns
  function automatic real sel_host_loop_phase_turns();
    return -LOOP_CARRIER_TURNS * real'(TX_LAG_SAMPLES + 2);
  endfunction

  task automatic test_sel_host_reset();
    localparam int CH = 0;
    logic [31:0] value;
    longint done;
    real freq_before;
    real freq_after;
    int amp_before;
    int amp_after;
    int nonzero;
    bit err;

    cavity[CH] = new(LOOP_CARRIER_TURNS, SEL_HOST_HALF_BW_HZ);
    cavity[CH].set_detune(SEL_HOST_DETUNE_HZ);
    sel_host_start_loop(CH, freq_before, amp_before);
    check(abs_real(freq_before - SEL_HOST_DETUNE_HZ) < 0.3 * SEL_HOST_HALF_BW_HZ,
          $sformatf("SEL loop before the reset oscillates %.0f Hz off, cavity at %.0f Hz", freq_before,
                    SEL_HOST_DETUNE_HZ));
    check(amp_before > SEL_HOST_SP_AMP / 2, $sformatf("SEL loop before the reset: CAV_AMP %0d", amp_before));
    nonzero = 0;
    for (int c = 0; c < 64; c++) begin
      @(negedge clk);
      if (dac_data[CH].s0 != 0) nonzero++;
    end
    check(nonzero > 32, "DAC driven before the reset");

    // Reset off the clock grid, outputs checked in every clock of it
    #(3100ps);
    rst_n = 1'b0;
    #1;
    check(dac_data == '0, "dac_data_o zero once reset asserts");
    repeat (6) begin
      @(posedge clk);
      #1;
      check(dac_data == '0 && trip == '0 && irq === 1'b0,
            $sformatf("outputs in reset: dac %h, trip %b, irq %b", dac_data, trip, irq));
    end
    rst_n = 1'b1;

    // Setup phase in clock 0, completion in clock 1
    timed_read(chan_addr(CH, REG_SEL_FREQ), value, done);
    check(done == 1 && value == 32'h0, $sformatf("first access after the release: SEL_FREQ %h, completed in clock %0d",
                                                  value, done));
    read_chan(CH, REG_CH_STATE, value);
    check(value == 32'h0, $sformatf("CH_STATE %h right after the release", value));
    expect_read(chan_addr(CH, REG_CH_CTRL), 32'h0, "CH_CTRL back to reset");
    expect_read(chan_addr(CH, REG_SEL_PHASE), 32'h0, "SEL_PHASE back to reset");
    expect_read(chan_addr(CH, REG_SEL_DELAY), 32'h0, "SEL_DELAY back to reset");
    expect_read(chan_addr(CH, REG_SEL_MIN_AMP), 32'h0, "SEL_MIN_AMP back to reset");
    expect_read(chan_addr(CH, REG_SEL_AVG_LOG2), 32'h0, "SEL_AVG_LOG2 back to reset");
    expect_read(chan_addr(CH, REG_CH_STATUS), 32'h0, "CH_STATUS back to reset");
    apb.write(chan_addr(CH, REG_CH_CTRL), 32'h3, err);
    check(err, "mode 3 refused after the reset");
    for (int c = 0; c < 16; c++) begin
      @(negedge clk);
      check(dac_data[CH] == '0, $sformatf("DAC zero after the release, clock %0d", clock_count));
    end

    // The same loop restarts.
    sel_host_start_loop(CH, freq_after, amp_after);
    check(abs_real(freq_after - freq_before) < 0.02 * SEL_HOST_HALF_BW_HZ,
          $sformatf("restarted SEL loop oscillates %.0f Hz off, %.0f Hz before the reset", freq_after, freq_before));
    check(abs_real(real'(amp_after - amp_before)) < 0.05 * real'(amp_before),
          $sformatf("restarted SEL loop: CAV_AMP %0d, %0d before the reset", amp_after, amp_before));
  endtask
