  // CLOCK BUDGETS
  function automatic bit tuner_mode_budget(input string name, output longint clocks);
    clocks = 0;
    case (name)
      "tuner-mode-fields":   clocks = 3000;
      "tuner-mode-pulsed":   clocks = 2000;
      "tuner-mode-follower": clocks = 2000;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic run_tuner_mode_test(input string name, output bit known);
    known = 1'b1;
    case (name)
      "tuner-mode-fields":   test_tuner_mode_fields();
      "tuner-mode-pulsed":   test_tuner_mode_pulsed();
      "tuner-mode-follower": test_tuner_mode_follower();
      default: known = 1'b0;
    endcase
  endtask

  // SET-UP
  // Held inputs and taps of the deadband test fix the detected phases, and
  // TUNER_SETPOINT places the error. Every error is negative, so tuner_dir_o
  // stays at its reset level and no direction change delays a first pulse.
  localparam int MODE_CHANNEL = 1;
  localparam int MODE_LEADER = 0;
  localparam int MODE_WIDTH = 4;
  localparam int MODE_INTERVAL = 16;
  localparam int MODE_DECISION_CLOCKS = 6;  // from the clock of a window's last frame to its first pulse
  localparam int MODE_FAR_ERROR = -2000;
  localparam int MODE_NEAR_ERROR = -150;
  localparam int MODE_TABLE_FRAMES = 10;
  localparam int MODE_FLAG_TO_FRAME = OPS_TUNER_OUT - 1;  // segment clock 4n + 1 to its tuner frame

  typedef struct {
    int mode;
    int avg_log2;
    int deadband;
    int leader;
    bit pulsed;
  } mode_bank_t;

  mode_bank_t mode_shadow[NUM_CHANNELS];

  function automatic mode_bank_t mode_bank(input int mode, input int avg_log2, input int deadband,
                                           input int leader = MODE_CHANNEL, input bit pulsed = 1'b0);
    mode_bank_t bank;
    bank.mode = mode;
    bank.avg_log2 = avg_log2;
    bank.deadband = deadband;
    bank.leader = leader;
    bank.pulsed = pulsed;
    return bank;
  endfunction

  function automatic string mode_text(input int ch, input mode_bank_t bank);
    string text;
    text = $sformatf("%s, 2^%0d frames, deadband %0d", (bank.mode == 0) ? "I/Q" : "A/P", bank.avg_log2, bank.deadband);
    if (bank.leader != ch) text = {text, $sformatf(", follower of %0d", bank.leader)};
    if (bank.pulsed) text = {text, ", pulsed"};
    return text;
  endfunction

  // Only the fields that differ are written, so a change fits in the slot after a landing.
  task automatic mode_write(input int ch, input mode_bank_t bank);
    if (bank.mode != mode_shadow[ch].mode) write_chan(ch, REG_CH_CTRL, 32'(bank.mode) << CH_CTRL_MODE);
    if (bank.avg_log2 != mode_shadow[ch].avg_log2) begin
      write_chan(ch, REG_TUNER_CTRL, (32'h1 << TUNER_ENABLE_BIT) | (32'(bank.avg_log2) << TUNER_AVG_LSB));
    end
    if (bank.deadband != mode_shadow[ch].deadband) write_chan(ch, REG_TUNER_DEADBAND, 32'(bank.deadband));
    if (bank.leader != mode_shadow[ch].leader) write_chan(ch, REG_VS_CTRL, 32'(bank.leader) << VS_LEADER_LSB);
    if (bank.pulsed != mode_shadow[ch].pulsed) write_chan(ch, REG_PULSE_CTRL, 32'(bank.pulsed) << PULSE_CTRL_ENABLE);
    mode_shadow[ch] = bank;
  endtask

  task automatic mode_setpoint(input int ch, input int error, input string what);
    logic [31:0] setpoint;
    setpoint = case_setpoint(ch, 1'b0, error);
    case_check_errors(ch, 1'b0, error, setpoint, what);
    write_chan(ch, REG_TUNER_SETPOINT, setpoint);
  endtask

  task automatic mode_setup(input int ch);
    int cav_values[$];
    int fwd_values[$];

    case_hold_inputs();
    case_write_tap(ch, REG_CAV_TAP, 0, EDGE_CAV_TAP[ch][0], EDGE_CAV_TAP[ch][1]);
    case_write_tap(ch, REG_FWD_TAP, 0, EDGE_FWD_TAP[ch][0], EDGE_FWD_TAP[ch][1]);
    write_chan(ch, REG_TUNER_PULSE, 32'(MODE_WIDTH) | (32'(MODE_INTERVAL) << TUNER_INTERVAL_LSB));
    write_chan(ch, REG_TUNER_MIN_AMP, 32'd0);
    tuner_width_applied[ch] = MODE_WIDTH;
    tuner_interval_applied[ch] = MODE_INTERVAL;
    // The shadow starts from the reset values, except that an avg_log2 of -1
    // makes the first bank write TUNER_CTRL with the enable.
    mode_shadow[ch] = mode_bank(0, -1, 0, ch);
    commit_and_wait(32'h1 << (COMMIT_CHAN_BIT + ch), 40);
    wait_clocks(300);

    case_read_phases(ch, 12, cav_values, fwd_values);
    check(cav_values.size() == 1 && fwd_values.size() == 1,
          $sformatf("channel %0d: held inputs give %0d cavity and %0d forward phases", ch, cav_values.size(),
                    fwd_values.size()));
    check(model_distance(real'(cav_values[0]), EDGE_CAV_MODEL[ch]) <= TUNER_PHASE_TOLERANCE
            && model_distance(real'(fwd_values[0]), EDGE_FWD_MODEL[ch]) <= TUNER_PHASE_TOLERANCE,
          $sformatf("channel %0d: CAV_PHASE %0d and FWD_PHASE %0d, model %.1f and %.1f", ch, cav_values[0], fwd_values[0],
                    EDGE_CAV_MODEL[ch], EDGE_FWD_MODEL[ch]));
    case_cav[ch][0] = cav_values[0];
    case_cav[ch][1] = cav_values[0];
    case_fwd[ch] = fwd_values[0];
  endtask

  // WINDOW TIMING
  function automatic bit mode_steps(input int error, input int deadband);
    return (error < 0 ? -error : error) > deadband;
  endfunction

  // A window whose last frame comes in clock c gives its first pulse in clock
  // c + 6 when no interval, direction change or stop delays it.
  function automatic longint mode_first_pulse(input longint first_frame, input int avg_log2);
    return first_frame + FRAME_CLOCKS * ((longint'(1) << avg_log2) - 1) + MODE_DECISION_CLOCKS;
  endfunction

  // First slot boundary from earliest on where a landing, and with two slots
  // the landing a slot later, falls inside one window after its first frame
  function automatic longint mode_inside(input longint first_frame, input int frames, input longint earliest,
                                         input int slots);
    longint boundary;
    longint offset;
    boundary = earliest + (SLOT_CLOCKS - earliest % SLOT_CLOCKS) % SLOT_CLOCKS;
    for (int i = 0; i < 64; i++) begin
      offset = (boundary - first_frame) % (FRAME_CLOCKS * frames);
      if (boundary > first_frame && offset > 0
          && offset + SLOT_CLOCKS * (slots - 1) <= FRAME_CLOCKS * (frames - 1)) begin
        return boundary;
      end
      boundary += SLOT_CLOCKS;
    end
    return -1;
  endfunction

  // First pulse rising in clocks first to last, or -1
  function automatic longint mode_first_rise(input int ch, input longint first, input longint last);
    for (int i = 0; i < tuner_rises[ch].size(); i++) begin
      if (tuner_rises[ch][i] >= first && tuner_rises[ch][i] <= last) return tuner_rises[ch][i];
    end
    return -1;
  endfunction

  function automatic string mode_clock_text(input longint clock, input longint copy_edge);
    if (clock < 0) return "none";
    return $sformatf("clock %0d (copy edge + %0d)", clock, clock - copy_edge);
  endfunction

  // WINDOW RESTART
  // The re-arm write completes four clocks before the chosen slot phase. The
  // channel is tripped up to the clock after the write, so the first window
  // starts with the frame at that slot phase.
  task automatic mode_restart(input int ch, input mode_bank_t bank, input int slot_phase, output longint first_frame,
                              output longint rearm_clock, input string what);
    logic [31:0] value;
    longint w;
    longint done;

    interlocks.open_chain(ch, $urandom_range(12000, 100));
    wait_clocks(12);
    expect_tripped(ch, 1'b1, $sformatf("%s: interlock open", what));
    interlocks.close_chain(ch, $urandom_range(12000, 100));
    wait_clocks(8);
    w = clock_count + 8;
    w += (slot_phase - FRAME_CLOCKS - w % SLOT_CLOCKS + 2 * SLOT_CLOCKS) % SLOT_CLOCKS;
    ops_write_at(chan_addr(ch, REG_REARM), 32'h1 << REARM_BIT, w, $sformatf("%s: re-arm", what));
    first_frame = w + FRAME_CLOCKS;
    rearm_clock = w;
    expect_tripped(ch, 1'b0, $sformatf("%s: re-armed", what));

    // The group trip took the leader along, and it re-arms only after its follower.
    if (bank.leader != ch) begin
      rearm(bank.leader, done);
      read_chan(bank.leader, REG_CH_STATE, value);
      check(!value[CH_STATE_TRIPPED], $sformatf("%s: leader %0d CH_STATE %h after its re-arm", what, bank.leader, value));
    end
  endtask

  task automatic mode_expect_state(input int ch, input mode_bank_t bank, input string what);
    logic [31:0] value;
    int role;
    read_chan(ch, REG_CH_STATE, value);
    role = int'(value[CH_STATE_ROLE_LSB+:CH_STATE_ROLE_W]);
    check({value[CH_STATE_MODE_HIGH], value[CH_STATE_MODE]} == 2'(bank.mode) && role == (bank.leader != ch ? 2 : 0)
            && !value[CH_STATE_TRIPPED],
          $sformatf("%s: CH_STATE %h, expected mode %0d and role %0d, not tripped", what, value, bank.mode,
                    bank.leader != ch ? 2 : 0));
    case_poll(ch, 1'b0, what);
  endtask

  // CASES
  // The first window after a change starts with the frame of the clock that
  // shows it, and takes avg_log2 and TUNER_DEADBAND of the new bank there.
  task automatic mode_case(input string what, input int error, input int slot_phase, input mode_bank_t old_bank,
                           input bit two_commits, input mode_bank_t middle_bank, input mode_bank_t new_bank);
    int ch;
    logic [31:0] bits;
    longint first_frame;
    longint rearm_clock;
    longint landing;
    longint change;
    longint horizon;
    longint expected_before;
    longint expected;
    longint seen_before;
    longint seen;
    int frames;
    string path;

    ch = MODE_CHANNEL;
    bits = 32'h1 << (COMMIT_CHAN_BIT + ch);
    path = two_commits ? $sformatf("from %s by %s", mode_text(ch, old_bank), mode_text(ch, middle_bank))
                       : $sformatf("from %s", mode_text(ch, old_bank));
    note($sformatf("%s: error %0d, %s to %s", what, error, path, mode_text(ch, new_bank)));

    // Windows off the slot grid
    mode_setpoint(ch, error, what);
    mode_write(ch, old_bank);
    commit_and_wait(32'h1 << (COMMIT_CHAN_BIT + ch), 40);
    mode_restart(ch, old_bank, slot_phase, first_frame, rearm_clock, what);
    frames = 1 << old_bank.avg_log2;
    expected_before = mode_steps(error, old_bank.deadband) ? mode_first_pulse(first_frame, old_bank.avg_log2) : -1;
    landing = mode_inside(first_frame, frames, first_frame + FRAME_CLOCKS * frames + MODE_DECISION_CLOCKS + 2,
                          two_commits ? 2 : 1);
    if (landing < clock_count + 40) landing = mode_inside(first_frame, frames, clock_count + 40, two_commits ? 2 : 1);
    check(landing > 0, $sformatf("%s: no slot boundary inside a window of %0d frames", what, frames));

    // Middle bank and change
    if (two_commits) begin
      mode_write(ch, middle_bank);
      check(clock_count < landing - 6, $sformatf("%s: middle bank written by clock %0d, lands at %0d", what,
                                                 clock_count, landing));
      commit_at(bits, landing);
      wait_clock(landing);
      change = landing + SLOT_CLOCKS;
    end else begin
      change = landing;
    end
    mode_write(ch, new_bank);
    check(clock_count < change - 6, $sformatf("%s: change written by clock %0d, lands at %0d", what, clock_count, change));
    commit_at(bits, change);
    expected = mode_steps(error, new_bank.deadband) ? mode_first_pulse(change, new_bank.avg_log2) : -1;
    horizon = change + 2 * FRAME_CLOCKS * (longint'(1) << new_bank.avg_log2) + MODE_DECISION_CLOCKS;
    wait_clock(horizon + 2);

    // First pulses
    seen_before = mode_first_rise(ch, rearm_clock + 1, change - 1);
    seen = mode_first_rise(ch, change, horizon);
    check(seen_before == expected_before,
          $sformatf("%s: first pulse after the re-arm in clock %0d, expected %0d (windows from clock %0d)", what,
                    seen_before, expected_before, first_frame));
    check(seen == expected, $sformatf("%s: first pulse after the change landing in clock %0d: %s, expected %s", what,
                                      change, mode_clock_text(seen, change - 1), mode_clock_text(expected, change - 1)));
    path = two_commits ? $sformatf("middle bank landing in clock %0d, change in clock %0d", landing, change)
                       : $sformatf("change landing in clock %0d", change);
    note($sformatf("%s: windows from clock %0d, %s, first pulse %s, expected %s", what, first_frame, path,
                   mode_clock_text(seen, change - 1), mode_clock_text(expected, change - 1)));
    mode_expect_state(ch, new_bank, what);
  endtask

  // MODE AND FIELDS
  task automatic test_tuner_mode_fields();
    int ch;
    ch = MODE_CHANNEL;
    mode_setup(ch);

    mode_case("I/Q to A/P with 2^3 frames", MODE_FAR_ERROR, 8, mode_bank(0, 2, 100), 1'b0, mode_bank(0, 2, 100),
              mode_bank(1, 3, 100));
    mode_case("I/Q to A/P with 2^3 frames, in the last frame of a window", MODE_FAR_ERROR, 4, mode_bank(0, 2, 100),
              1'b0, mode_bank(0, 2, 100), mode_bank(1, 3, 100));
    mode_case("A/P to I/Q with deadband 200", MODE_NEAR_ERROR, 12, mode_bank(1, 2, 100), 1'b0, mode_bank(1, 2, 100),
              mode_bank(0, 2, 200));
    mode_case("I/Q to A/P with deadband 100", MODE_NEAR_ERROR, 8, mode_bank(0, 2, 200), 1'b0, mode_bank(0, 2, 200),
              mode_bank(1, 2, 100));
    mode_case("deadband 100 a slot before A/P to I/Q", MODE_NEAR_ERROR, 8, mode_bank(1, 3, 200), 1'b1,
              mode_bank(1, 3, 100), mode_bank(0, 3, 100));
    mode_case("deadband 200 a slot before I/Q to A/P", MODE_NEAR_ERROR, 12, mode_bank(0, 3, 100), 1'b1,
              mode_bank(0, 3, 200), mode_bank(1, 3, 200));
    tuner_check_counts(ch, $sformatf("channel %0d after the mode cases", ch));
  endtask

  // FOLLOWER ROLE
  task automatic test_tuner_mode_follower();
    int ch;
    ch = MODE_CHANNEL;
    mode_setup(ch);

    mode_case("deadband 100 a slot before joining", MODE_NEAR_ERROR, 8, mode_bank(0, 3, 200), 1'b1,
              mode_bank(0, 3, 100), mode_bank(0, 3, 100, MODE_LEADER));
    mode_case("joining with 2^3 frames", MODE_FAR_ERROR, 12, mode_bank(0, 2, 100), 1'b0, mode_bank(0, 2, 100),
              mode_bank(0, 3, 100, MODE_LEADER));
    mode_case("leaving with 2^3 frames", MODE_FAR_ERROR, 8, mode_bank(0, 2, 100, MODE_LEADER), 1'b0,
              mode_bank(0, 2, 100, MODE_LEADER), mode_bank(0, 3, 100));
    tuner_check_counts(ch, $sformatf("channel %0d after the follower cases", ch));
  endtask

  // PULSED OPERATION
  // After the entry only flagged frames count, so the first window is the
  // first eight of the pulse's ten. The two left over are cut off by the exit,
  // and the first window in CW starts with the frame of the change.
  task automatic test_tuner_mode_pulsed();
    int ch;
    logic [31:0] bits;
    logic [31:0] value;
    mode_bank_t old_bank;
    mode_bank_t entered;
    mode_bank_t left;
    pulse_segment_t segment;
    longint command_clock;
    longint first_frame;
    longint rearm_clock;
    longint change;
    longint trigger_write;
    longint accept;
    longint s0;
    longint flagged;
    longint leave;
    longint expected_before;
    longint expected;
    longint seen_before;
    longint seen;
    string what;

    ch = MODE_CHANNEL;
    bits = 32'h1 << (COMMIT_CHAN_BIT + ch);
    mode_setup(ch);
    pulse_wait_clear(ch);
    segment = pulse_segment(0, 0, 0, 0, MODE_TABLE_FRAMES, 1'b0, 1'b1, 1'b1);
    pulse_write_segment(ch, 1'b1, 0, segment, "tuner table");
    pulse_swap(ch, command_clock);

    // Entering
    what = "entering pulsed operation with 2^3 frames";
    old_bank = mode_bank(0, 2, 100);
    entered = mode_bank(0, 3, 100, ch, 1'b1);
    mode_setpoint(ch, MODE_FAR_ERROR, what);
    mode_write(ch, old_bank);
    commit_and_wait(32'h1 << (COMMIT_CHAN_BIT + ch), 40);
    mode_restart(ch, old_bank, 8, first_frame, rearm_clock, what);
    expected_before = mode_first_pulse(first_frame, old_bank.avg_log2);
    change = mode_inside(first_frame, 4, expected_before + 2, 1);
    check(change > 0, $sformatf("%s: no slot boundary inside a window", what));
    mode_write(ch, entered);
    check(clock_count < change - 6, $sformatf("%s: change written by clock %0d, lands at %0d", what, clock_count, change));
    commit_at(bits, change);

    // The trigger is accepted at slot phase 12, so S0 falls at slot phase 1 and
    // the pulses that follow rise at slot phase 6, clear of the next landing.
    trigger_write = change + 10;
    accept = trigger_write + 2;
    s0 = ops_frame_end(accept) + 5;
    ops_write_at(global_addr(REG_FF_TRIGGER), 32'h1 << FF_TRIGGER_BIT, trigger_write, what);
    flagged = s0 + MODE_FLAG_TO_FRAME;
    expected = mode_first_pulse(flagged, entered.avg_log2);
    wait_clock(expected + MODE_INTERVAL);
    pulse_expect_count(ch, 1, what);
    seen_before = mode_first_rise(ch, rearm_clock + 1, change - 1);
    seen = mode_first_rise(ch, change, expected + MODE_INTERVAL);
    check(seen_before == expected_before,
          $sformatf("%s: first pulse after the re-arm in clock %0d, expected %0d (windows from clock %0d)", what,
                    seen_before, expected_before, first_frame));
    check(seen == expected, $sformatf("%s: first pulse after the change landing in clock %0d: %s, expected %s (S0 %0d)",
                                      what, change, mode_clock_text(seen, change - 1), mode_clock_text(expected, change - 1),
                                      s0));
    note($sformatf("%s: change landing in clock %0d, S0 %0d, first flagged frame %0d, first pulse %s, expected %s", what,
                   change, s0, flagged, mode_clock_text(seen, change - 1), mode_clock_text(expected, change - 1)));

    // Leaving
    what = "leaving pulsed operation with 2^2 frames";
    left = mode_bank(0, 2, 100);
    read_chan(ch, REG_PULSE_STATE, value);
    check(value[PULSE_STATE_LSB+:PULSE_STATE_W] == 0, $sformatf("%s: PULSE_STATE %h, pulse not ended", what, value));
    read_chan(ch, REG_CH_STATUS, value);
    check(value[CH_STATUS_PULSE_ENDED] && !value[CH_STATUS_PULSE_STOPPED],
          $sformatf("%s: CH_STATUS %h, expected pulse_ended only", what, value));
    mode_write(ch, left);
    leave = clock_count + 40;
    leave += (SLOT_CLOCKS - leave % SLOT_CLOCKS) % SLOT_CLOCKS;
    check(leave > flagged + FRAME_CLOCKS * (MODE_TABLE_FRAMES - 1),
          $sformatf("%s: change landing in clock %0d before the last flagged frame", what, leave));
    commit_at(bits, leave);
    expected = mode_first_pulse(leave, left.avg_log2);
    wait_clock(leave + 2 * FRAME_CLOCKS * (1 << left.avg_log2) + MODE_DECISION_CLOCKS + 2);
    seen = mode_first_rise(ch, leave, leave + 2 * FRAME_CLOCKS * (1 << left.avg_log2) + MODE_DECISION_CLOCKS);
    check(seen == expected, $sformatf("%s: first pulse after the change landing in clock %0d: %s, expected %s", what,
                                      leave, mode_clock_text(seen, leave - 1), mode_clock_text(expected, leave - 1)));
    note($sformatf("%s: change landing in clock %0d, first pulse %s, expected %s", what, leave,
                   mode_clock_text(seen, leave - 1), mode_clock_text(expected, leave - 1)));
    mode_expect_state(ch, left, what);
    tuner_check_counts(ch, $sformatf("channel %0d after the pulsed cases", ch));
  endtask
