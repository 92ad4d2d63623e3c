  // CLOCK BUDGETS
  function automatic bit tuner_pulse_budget(input string name, output longint clocks);
    clocks = 0;
    case (name)
      "tuner-pulse-start": clocks = 2500;
      "tuner-pulse-copy":  clocks = 2500;
      "tuner-pulse-width": clocks = 2000;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic run_tuner_pulse_test(input string name, output bit known);
    known = 1'b1;
    case (name)
      "tuner-pulse-start": test_tuner_pulse_start();
      "tuner-pulse-copy":  test_tuner_pulse_copy();
      "tuner-pulse-width": test_tuner_pulse_width();
      default: known = 1'b0;
    endcase
  endtask

  // SET-UP
  // The held inputs and taps of the deadband test fix the detected phases of
  // one channel, and TUNER_SETPOINT places a steady error far outside the
  // deadband. The motor's travel is widened so that no switch stops a step.
  localparam int STEPPER_CHANNEL = NUM_CHANNELS - 1;
  localparam int STEPPER_DEADBAND = 100;
  localparam int STEPPER_FAR = 2000;
  localparam int STEPPER_TRAVEL = 100000;
  localparam longint STEPPER_FIRST_FRAME = 36;  // forward outputs come in clocks 4m + 36
  localparam int STEPPER_DECIDE = 4;            // from a window's last frame to the edge that decides
  localparam int STEPPER_LEAD = 24;             // room for a bank's shadow writes before its commit
  localparam int STEPPER_TAIL = 40;             // quiet clocks after a disable, above every interval
  localparam int STEPPER_NO_ERROR = 32'h8000_0000;  // no setpoint written yet

  typedef struct {
    bit enable;
    int avg_log2;
    int deadband;
    int width;
    int interval;
    int mode;
    int error;  // of every frame, placed by TUNER_SETPOINT
  } stepper_bank_t;

  stepper_bank_t stepper_shadow;
  longint        stepper_landing[$];  // boundaries, each with the bank active from it
  stepper_bank_t stepper_landed[$];
  bit            stepper_direction;   // direction of the last case's steps
  longint        stepper_checked;     // last clock compared with the model
  int            stepper_reads;

  function automatic stepper_bank_t stepper_bank(input int avg_log2, input int error, input int width, input int interval,
                                                 input int mode, input bit enable = 1'b1);
    stepper_bank_t bank;
    bank.enable = enable;
    bank.avg_log2 = avg_log2;
    bank.deadband = STEPPER_DEADBAND;
    bank.width = width;
    bank.interval = interval;
    bank.mode = mode;
    bank.error = error;
    return bank;
  endfunction

  function automatic stepper_bank_t stepper_disabled();
    stepper_bank_t bank;
    bank = stepper_shadow;
    bank.enable = 1'b0;
    return bank;
  endfunction

  function automatic int stepper_width(input stepper_bank_t bank);
    return (bank.width == 0) ? 1 : bank.width;
  endfunction

  function automatic int stepper_gap(input stepper_bank_t bank);
    return (bank.interval <= stepper_width(bank)) ? stepper_width(bank) + 1 : bank.interval;
  endfunction

  function automatic longint stepper_boundary(input longint earliest);
    return earliest + (SLOT_CLOCKS - earliest % SLOT_CLOCKS) % SLOT_CLOCKS;
  endfunction

  function automatic longint stepper_last_frame(input longint first_frame, input int avg_log2);
    return first_frame + FRAME_CLOCKS * ((longint'(1) << avg_log2) - 1);
  endfunction

  function automatic longint stepper_max(input longint a, input longint b);
    return (a > b) ? a : b;
  endfunction

  task automatic stepper_write(input logic [9:0] offset, input logic [31:0] value, input string what);
    bit err;
    apb.write(chan_addr(STEPPER_CHANNEL, offset), value, err);
    check(!err, $sformatf("%s: shadow write at %h refused", what, offset));
  endtask

  // Only the fields that differ are written, so a bank fits in the slot after
  // a landing. The writes wait for the last landing, because a shadow write
  // while its bank is pending is refused.
  task automatic stepper_stage(input stepper_bank_t bank, input string what);
    logic [31:0] setpoint;
    if (stepper_landing.size() > 0) wait_clock(stepper_landing[$]);
    if (bank.mode != stepper_shadow.mode) stepper_write(REG_CH_CTRL, 32'(bank.mode) << CH_CTRL_MODE, what);
    if (bank.enable != stepper_shadow.enable || bank.avg_log2 != stepper_shadow.avg_log2) begin
      stepper_write(REG_TUNER_CTRL, (32'(bank.enable) << TUNER_ENABLE_BIT) | (32'(bank.avg_log2) << TUNER_AVG_LSB),
                    what);
    end
    if (bank.deadband != stepper_shadow.deadband) stepper_write(REG_TUNER_DEADBAND, 32'(bank.deadband), what);
    if (bank.width != stepper_shadow.width || bank.interval != stepper_shadow.interval) begin
      stepper_write(REG_TUNER_PULSE, 32'(bank.width) | (32'(bank.interval) << TUNER_INTERVAL_LSB), what);
    end
    if (bank.error != stepper_shadow.error) begin
      setpoint = case_setpoint(STEPPER_CHANNEL, 1'b0, bank.error);
      case_check_errors(STEPPER_CHANNEL, 1'b0, bank.error, setpoint, what);
      stepper_write(REG_TUNER_SETPOINT, setpoint, what);
    end
    stepper_shadow = bank;
  endtask

  // The COMMIT write completes four clocks before the boundary, so the staged
  // bank is active from the boundary and its copy clock is the one before.
  task automatic stepper_commit(input longint boundary, input string what);
    check(boundary % SLOT_CLOCKS == 0 && clock_count < boundary - 5,
          $sformatf("%s: commit for boundary %0d staged by clock %0d", what, boundary, clock_count));
    ops_write_at(global_addr(REG_COMMIT), 32'h1 << (COMMIT_CHAN_BIT + STEPPER_CHANNEL), boundary - 4, what);
    stepper_landing.push_back(boundary);
    stepper_landed.push_back(stepper_shadow);
  endtask

  function automatic stepper_bank_t stepper_active(input longint clock);
    for (int i = stepper_landing.size() - 1; i > 0; i--) if (stepper_landing[i] <= clock) return stepper_landed[i];
    return stepper_landed[0];
  endfunction

  // PORT RECORD
  // Sampled in the middle of each clock, so each value is the one the clock shows.
  bit     stepper_recording;
  longint stepper_first_clock;
  logic   stepper_seen_step[longint];
  logic   stepper_seen_dir[longint];
  int     stepper_others_busy;  // clocks in which another channel's tuner outputs were not low

  always @(negedge clk) begin
    if (rst_n && stepper_recording) begin
      stepper_seen_step[clock_count] = tuner_step[STEPPER_CHANNEL];
      stepper_seen_dir[clock_count] = tuner_dir[STEPPER_CHANNEL];
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (ch != STEPPER_CHANNEL && (tuner_step[ch] !== 1'b0 || tuner_dir[ch] !== 1'b0)) stepper_others_busy++;
      end
    end
  end

  function automatic bit stepper_seen_rises(input longint clock);
    return stepper_seen_step.exists(clock) && stepper_seen_step.exists(clock - 1)
           && stepper_seen_step[clock] === 1'b1 && stepper_seen_step[clock-1] === 1'b0;
  endfunction

  function automatic int stepper_seen_width(input longint rise);
    int width;
    width = 0;
    while (stepper_seen_step.exists(rise + width) && stepper_seen_step[rise+width] === 1'b1) width++;
    return width;
  endfunction

  // First pulse rising in clocks first to last, or -1
  function automatic longint stepper_seen_rise(input longint first, input longint last);
    for (longint t = first; t <= last; t++) if (stepper_seen_rises(t)) return t;
    return -1;
  endfunction

  function automatic longint stepper_seen_turn(input longint first, input longint last);
    for (longint t = first; t <= last; t++) begin
      if (stepper_seen_dir.exists(t) && stepper_seen_dir.exists(t - 1)
          && stepper_seen_dir[t] !== stepper_seen_dir[t-1]) begin
        return t;
      end
    end
    return -1;
  endfunction

  function automatic string stepper_pulse_text(input longint rise);
    if (rise < 0) return "none";
    return $sformatf("clock %0d, width %0d, %s", rise, stepper_seen_width(rise), stepper_seen_dir[rise] ? "up" : "down");
  endfunction

  // A pulse first shown in clock s rose at edge s - 1 and is counted at edge
  // s + 1, so a read completing in clock s + 2 is the first to return it.
  function automatic int stepper_seen_count(input longint clock);
    int count;
    count = 0;
    for (longint t = stepper_first_clock + 1; t <= clock - 2; t++) begin
      if (stepper_seen_rises(t)) count += (stepper_seen_dir[t] === 1'b1) ? 1 : -1;
    end
    return count;
  endfunction

  // A read that completes in the given clock, or at once for -1
  task automatic stepper_read_steps(input longint clock, input string what);
    logic [31:0] value;
    longint done;
    int expected;
    if (clock >= 0) ops_wait_setup(clock, what);
    timed_read(chan_addr(STEPPER_CHANNEL, REG_TUNER_STEPS), value, done);
    if (clock >= 0) check(done == clock, $sformatf("%s: TUNER_STEPS read in clock %0d, planned %0d", what, done, clock));
    expected = stepper_seen_count(done);
    check($signed(value) == expected,
          $sformatf("%s: TUNER_STEPS %0d read in clock %0d, %0d from the pulses shown up to clock %0d", what,
                    $signed(value), done, expected, done - 2));
  endtask

  // SPECIFICATION MODEL
  // The tuner of the specification, clock by clock, for a steady error in
  // each bank and no stop condition. Clock t gives the values shown in t + 1.
  longint stepper_clock;
  int     stepper_window_count;
  int     stepper_window_log2;
  int     stepper_window_deadband;
  longint stepper_window_sum;
  int     stepper_decision;
  longint stepper_due_clock[$];  // first clock that may start on a decided window
  int     stepper_due_value[$];
  bit     stepper_direction_set;
  longint stepper_last_start;
  int     stepper_last_gap;
  longint stepper_high_until;
  logic   stepper_expect_step[longint];
  logic   stepper_expect_dir[longint];
  longint stepper_expect_rise[$];
  int     stepper_expect_width[$];
  bit     stepper_expect_up[$];
  longint stepper_expect_turn[$];

  function automatic void stepper_model_reset(input longint first);
    stepper_clock = first - 1;
    stepper_window_count = 0;
    stepper_window_sum = 0;
    stepper_decision = 0;
    stepper_due_clock.delete();
    stepper_due_value.delete();
    stepper_direction_set = 1'b0;
    stepper_last_start = -1;
    stepper_last_gap = 0;
    stepper_high_until = -1;
    stepper_expect_step[first] = 1'b0;
    stepper_expect_dir[first] = 1'b0;
  endfunction

  function automatic void stepper_model_to(input longint last);
    stepper_bank_t bank;
    stepper_bank_t previous;
    longint t;
    longint average;
    bit blocked;
    while (stepper_clock < last - 1) begin
      t = stepper_clock + 1;
      bank = stepper_active(t);
      previous = stepper_active(t - 1);

      // Enable low or a mode change shown in this clock
      blocked = !bank.enable || bank.mode != previous.mode;
      if (blocked) begin
        stepper_window_count = 0;
        stepper_window_sum = 0;
        stepper_decision = 0;
        stepper_due_clock.delete();
        stepper_due_value.delete();
      end
      while (stepper_due_clock.size() > 0 && stepper_due_clock[0] <= t) begin
        stepper_decision = stepper_due_value.pop_front();
        void'(stepper_due_clock.pop_front());
      end

      // Forward frame
      if (bank.enable && t >= STEPPER_FIRST_FRAME && t % FRAME_CLOCKS == 0) begin
        if (stepper_window_count == 0) begin
          stepper_window_log2 = bank.avg_log2;
          stepper_window_deadband = bank.deadband;
        end
        stepper_window_sum += bank.error;
        stepper_window_count++;
        if (stepper_window_count == (1 << stepper_window_log2)) begin
          average = stepper_window_sum >>> stepper_window_log2;
          stepper_due_clock.push_back(t + STEPPER_DECIDE + 1);
          stepper_due_value.push_back((average > stepper_window_deadband) ? 1
                                      : (average < -stepper_window_deadband) ? -1 : 0);
          stepper_window_count = 0;
          stepper_window_sum = 0;
        end
      end

      // Pulse or direction change
      if (!blocked && stepper_decision != 0
          && (stepper_last_start < 0 || t - stepper_last_start >= stepper_last_gap)) begin
        if ((stepper_decision > 0) != stepper_direction_set) begin
          stepper_direction_set = stepper_decision > 0;
          stepper_expect_turn.push_back(t + 1);
        end else begin
          stepper_high_until = t + stepper_width(bank);
          stepper_expect_rise.push_back(t + 1);
          stepper_expect_width.push_back(stepper_width(bank));
          stepper_expect_up.push_back(stepper_direction_set);
        end
        stepper_last_start = t;
        stepper_last_gap = stepper_gap(bank);
      end

      stepper_expect_step[t+1] = (t + 1 <= stepper_high_until);
      stepper_expect_dir[t+1] = stepper_direction_set;
      stepper_clock = t;
    end
  endfunction

  // SPAN CHECK
  // Every clock from the last span checked to now against the model, then
  // each pulse and direction change of the model against the ports
  task automatic stepper_compare(input string what);
    longint first;
    longint last;
    longint first_wrong;
    int missing;
    int wrong;
    int expected;
    int seen;
    longint rise;

    first = stepper_checked + 1;
    last = clock_count - 1;
    stepper_model_to(last);
    missing = 0;
    wrong = 0;
    first_wrong = -1;
    for (longint t = first; t <= last; t++) begin
      if (!stepper_seen_step.exists(t)) begin
        missing++;
      end else if (stepper_seen_step[t] !== stepper_expect_step[t] || stepper_seen_dir[t] !== stepper_expect_dir[t]) begin
        if (wrong == 0) first_wrong = t;
        wrong++;
      end
    end
    check(missing == 0, $sformatf("%s: %0d of clocks %0d to %0d not recorded", what, missing, first, last));
    check(wrong == 0,
          $sformatf("%s: tuner_step_o and tuner_dir_o differ from the specification in %0d of clocks %0d to %0d%s", what,
                    wrong, first, last, (first_wrong < 0) ? "" :
                    $sformatf(", first in clock %0d with %b and %b, expected %b and %b", first_wrong,
                              stepper_seen_step[first_wrong], stepper_seen_dir[first_wrong],
                              stepper_expect_step[first_wrong], stepper_expect_dir[first_wrong])));

    // Pulses
    expected = 0;
    foreach (stepper_expect_rise[i]) begin
      rise = stepper_expect_rise[i];
      if (rise < first || rise > last) continue;
      expected++;
      check(stepper_seen_rises(rise) && stepper_seen_width(rise) == stepper_expect_width[i]
              && stepper_seen_dir[rise] === stepper_expect_up[i],
            $sformatf("%s: pulse %s of width %0d from clock %0d, seen %s", what, stepper_expect_up[i] ? "up" : "down",
                      stepper_expect_width[i], rise,
                      stepper_seen_rises(rise) ? stepper_pulse_text(rise) : $sformatf("tuner_step_o %b",
                                                                                  stepper_seen_step[rise])));
    end
    seen = 0;
    for (longint t = first; t <= last; t++) if (stepper_seen_rises(t)) seen++;
    check(seen == expected, $sformatf("%s: %0d pulses rise in clocks %0d to %0d, %0d expected", what, seen, first, last,
                                      expected));

    // Direction changes
    expected = 0;
    foreach (stepper_expect_turn[i]) begin
      if (stepper_expect_turn[i] < first || stepper_expect_turn[i] > last) continue;
      expected++;
      check(stepper_seen_turn(stepper_expect_turn[i], stepper_expect_turn[i]) == stepper_expect_turn[i],
            $sformatf("%s: direction change in clock %0d not seen", what, stepper_expect_turn[i]));
    end
    seen = 0;
    for (longint t = first; t <= last; t++) if (stepper_seen_turn(t, t) == t) seen++;
    check(seen == expected, $sformatf("%s: %0d direction changes in clocks %0d to %0d, %0d expected", what, seen, first,
                                      last, expected));
    if (wrong != 0) stepper_show(first, last);
    stepper_checked = last;
  endtask

  // The pulses and direction changes of a span, seen and expected
  function automatic void stepper_show(input longint first, input longint last);
    string seen;
    string expected;
    seen = "";
    expected = "";
    for (longint t = first; t <= last; t++) begin
      if (stepper_seen_rises(t)) seen = {seen, $sformatf(" %0d/%0d", t, stepper_seen_width(t))};
      if (stepper_seen_turn(t, t) == t) seen = {seen, $sformatf(" dir@%0d", t)};
    end
    foreach (stepper_expect_rise[i]) begin
      if (stepper_expect_rise[i] >= first && stepper_expect_rise[i] <= last) begin
        expected = {expected, $sformatf(" %0d/%0d", stepper_expect_rise[i], stepper_expect_width[i])};
      end
    end
    foreach (stepper_expect_turn[i]) begin
      if (stepper_expect_turn[i] >= first && stepper_expect_turn[i] <= last) begin
        expected = {expected, $sformatf(" dir@%0d", stepper_expect_turn[i])};
      end
    end
    note($sformatf("clocks %0d to %0d, pulses as clock/width, seen:%s", first, last, seen));
    note($sformatf("clocks %0d to %0d, pulses as clock/width, expected:%s", first, last, expected));
  endfunction

  // SET-UP AND END
  task automatic stepper_setup();
    int cav_values[$];
    int fwd_values[$];
    int ch;
    stepper_bank_t bank;

    ch = STEPPER_CHANNEL;
    stepper_first_clock = clock_count;
    stepper_recording = 1'b1;
    stepper_checked = stepper_first_clock;
    stepper_seen_step[stepper_first_clock] = tuner_step[ch];
    stepper_seen_dir[stepper_first_clock] = tuner_dir[ch];
    stepper_model_reset(stepper_first_clock);
    stepper_direction = 1'b0;
    stepper_reads = 0;
    bank = stepper_bank(0, STEPPER_NO_ERROR, 0, 0, 0, 1'b0);
    bank.deadband = 0;
    stepper_shadow = bank;
    stepper_landing.push_back(0);
    stepper_landed.push_back(bank);

    // The bench's tuner monitor expects one width and interval, so only this record runs.
    case_hold_inputs();
    tuner_monitor_on = 1'b0;
    motors.set_limits(ch, -STEPPER_TRAVEL, STEPPER_TRAVEL);
    case_write_tap(ch, REG_CAV_TAP, 0, EDGE_CAV_TAP[ch][0], EDGE_CAV_TAP[ch][1]);
    case_write_tap(ch, REG_FWD_TAP, 0, EDGE_FWD_TAP[ch][0], EDGE_FWD_TAP[ch][1]);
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
    stepper_read_steps(-1, $sformatf("channel %0d after reset", ch));
    stepper_compare($sformatf("channel %0d before the tuner is enabled", ch));
  endtask

  task automatic stepper_finish();
    logic [31:0] value;
    int ch;
    ch = STEPPER_CHANNEL;
    wait_clocks(STEPPER_TAIL);
    stepper_compare($sformatf("channel %0d at the end", ch));
    stepper_read_steps(-1, $sformatf("channel %0d at the end", ch));
    check(motors.position[ch] == stepper_seen_count(clock_count + 2),
          $sformatf("channel %0d: motor at %0d after the pulses seen, which count %0d", ch, motors.position[ch],
                    stepper_seen_count(clock_count + 2)));
    check(stepper_others_busy == 0,
          $sformatf("%0d clocks with tuner outputs high on a channel whose tuner is off", stepper_others_busy));
    read_chan(ch, REG_CH_STATE, value);
    check(!value[CH_STATE_TUNER_MOVING] && !value[CH_STATE_TRIPPED],
          $sformatf("channel %0d: CH_STATE %h after the last disable", ch, value));
    note($sformatf("channel %0d: %0d pulses and %0d direction changes expected from clock %0d to %0d", ch,
                   stepper_expect_rise.size(), stepper_expect_turn.size(), stepper_first_clock, stepper_checked));
  endtask

  task automatic stepper_expect_mode(input int mode, input string what);
    logic [31:0] value;
    read_chan(STEPPER_CHANNEL, REG_CH_STATE, value);
    check({value[CH_STATE_MODE_HIGH], value[CH_STATE_MODE]} == 2'(mode) && !value[CH_STATE_TRIPPED],
          $sformatf("%s: CH_STATE %h, expected mode %0d, not tripped", what, value, mode));
  endtask

  // Disable at the first boundary from earliest on, then quiet clocks
  task automatic stepper_disable(input longint earliest, input string what);
    longint boundary;
    stepper_stage(stepper_disabled(), what);
    boundary = stepper_boundary(stepper_max(earliest, clock_count + STEPPER_LEAD));
    stepper_commit(boundary, {what, ", disable"});
    wait_clock(boundary + STEPPER_TAIL);
  endtask

  // FIRST PULSE
  // The tuner is enabled at boundary B, so the first window starts with the
  // frame of clock B and its last frame comes in clock c = B + 4 (2^avg_log2 - 1).
  // The first pulse shows from clock c + 6. When the error asks for the other
  // direction, tuner_dir_o changes there and the first pulse shows one
  // interval later. TUNER_STEPS is read in the clock of the first pulse's
  // counting edge and in the clock after the second pulse's.
  task automatic stepper_first_case(input int avg_log2, input int error, input int width, input int interval);
    stepper_bank_t bank;
    longint enable;
    longint last_frame;
    longint turn;
    longint first;
    longint second;
    longint seen;
    int gap;
    bit up;
    string what;

    up = error > 0;
    bank = stepper_bank(avg_log2, error, width, interval, stepper_shadow.mode);
    gap = stepper_gap(bank);
    what = $sformatf("2^%0d frames, error %0d, width %0d, interval %0d", avg_log2, error, width, interval);
    stepper_stage(bank, what);
    enable = stepper_boundary(clock_count + STEPPER_LEAD);
    stepper_commit(enable, what);
    last_frame = stepper_last_frame(enable, avg_log2);
    turn = (up != stepper_direction) ? last_frame + 6 : -1;
    first = last_frame + 6 + ((turn >= 0) ? gap : 0);
    second = first + gap;

    stepper_read_steps(first + 1, $sformatf("%s, first pulse counted at the edge ending this clock", what));
    stepper_read_steps(second + 2, $sformatf("%s, second pulse counted at the edge before", what));
    stepper_disable(second + gap, what);

    seen = stepper_seen_rise(enable, second + gap);
    check(seen == first && stepper_seen_width(seen) == stepper_width(bank) && stepper_seen_dir[seen] === up,
          $sformatf("%s: first pulse %s, expected clock %0d (last frame in clock %0d), width %0d, %s", what,
                    stepper_pulse_text(seen), first, last_frame, stepper_width(bank), up ? "up" : "down"));
    seen = stepper_seen_rise(first + 1, second + gap);
    check(seen == second && stepper_seen_width(seen) == stepper_width(bank),
          $sformatf("%s: second pulse %s, expected clock %0d", what, stepper_pulse_text(seen), second));
    seen = stepper_seen_turn(enable, first);
    check(seen == turn, $sformatf("%s: direction change in clock %0d, expected %0d", what, seen, turn));
    note($sformatf("%s: enabled from clock %0d, last frame %0d, direction change %0d, first pulse %s", what, enable,
                   last_frame, turn, stepper_pulse_text(stepper_seen_rise(enable, second))));
    stepper_compare(what);
    stepper_read_steps(-1, $sformatf("%s, after the disable", what));
    stepper_direction = up;
  endtask

  task automatic test_tuner_pulse_start();
    stepper_setup();
    stepper_first_case(0, -STEPPER_FAR, 3, 10);
    stepper_first_case(2, STEPPER_FAR, 2, 7);
    stepper_first_case(1, -1500, 0, 0);
    stepper_first_case(3, 900, 5, 3);
    stepper_first_case(2, STEPPER_FAR, 4, 12);
    stepper_first_case(0, -STEPPER_FAR, 1, 2);
    stepper_first_case(5, -800, 2, 9);
    stepper_first_case(4, 1200, 6, 6);
    stepper_finish();
  endtask

  // COPY CLOCK
  // The tuner is enabled at boundary B and starts every interval from clock
  // c + 5. The next bank lands at the first boundary whose copy clock E holds
  // a start, or holds none, with at least one pulse before it.
  function automatic longint stepper_copy_boundary(input longint enable, input longint start, input int gap,
                                                   input bit in_copy);
    longint copy;
    for (int n = 1; n < 64; n++) begin
      copy = enable + SLOT_CLOCKS * n - 1;
      if (copy >= start + gap && (((copy - start) % gap) == 0) == in_copy) return copy + 1;
    end
    return -1;
  endfunction

  // A pulse that starts in E shows from E + 1 at its full width. A pulse
  // that started earlier runs to its full width. The window whose last frame
  // comes in clock E - 3 decides nothing, so no pulse follows from the old
  // decision. After a mode change the first window of the new bank starts
  // with the frame of clock E + 1, and its first pulse starts in its clock
  // c + 5 or one interval after the last start, whichever is later.
  task automatic stepper_copy_case(input string change, input int avg_log2, input int error, input int width,
                                   input int interval, input bit in_copy, input int new_mode = -1,
                                   input int new_log2 = 0);
    stepper_bank_t bank;
    stepper_bank_t after;
    longint enable;
    longint start;
    longint boundary;
    longint copy;
    longint last_start;
    longint next_start;
    longint quiet_last;
    longint seen;
    int gap;
    bit turn;
    string what;

    bank = stepper_bank(avg_log2, error, width, interval, stepper_shadow.mode);
    gap = stepper_gap(bank);
    turn = (error > 0) != stepper_direction;
    what = $sformatf("%s, 2^%0d frames, error %0d, width %0d, interval %0d, %s", change, avg_log2, error, width,
                     interval, in_copy ? "a start in the copy clock" : "no start in the copy clock");
    stepper_stage(bank, what);
    enable = stepper_boundary(clock_count + STEPPER_LEAD);
    stepper_commit(enable, what);
    start = stepper_last_frame(enable, avg_log2) + STEPPER_DECIDE + 1 + (turn ? gap : 0);
    boundary = stepper_copy_boundary(enable, start, gap, in_copy);
    check(boundary > 0, $sformatf("%s: no boundary found", what));
    copy = boundary - 1;
    last_start = start + gap * ((copy - start) / gap);
    after = bank;
    if (new_mode < 0) begin
      after.enable = 1'b0;
    end else begin
      check(new_mode != bank.mode, $sformatf("%s: mode %0d already active", what, new_mode));
      after.mode = new_mode;
      after.avg_log2 = new_log2;
    end

    wait_clock(enable);
    stepper_stage(after, what);
    stepper_commit(boundary, what);
    if (in_copy) begin
      stepper_read_steps(copy + 2 + stepper_reads % 2, $sformatf("%s, the copy clock's pulse counted at edge %0d", what,
                                                                 copy + 2));
      stepper_reads++;
    end

    if (after.enable) begin
      next_start = stepper_max(stepper_last_frame(boundary, after.avg_log2) + STEPPER_DECIDE + 1, last_start + gap);
      quiet_last = next_start;
      stepper_disable(next_start + 1 + 2 * stepper_gap(after), what);
    end else begin
      wait_clock(copy + STEPPER_TAIL);
      quiet_last = clock_count - 1;
    end

    // Around the copy clock
    if (in_copy) begin
      check(stepper_seen_rises(copy + 1) && stepper_seen_width(copy + 1) == stepper_width(bank),
            $sformatf("%s: copy clock %0d, pulse %s, expected from clock %0d at width %0d", what, copy,
                      stepper_pulse_text(stepper_seen_rise(copy + 1, copy + 1)), copy + 1, stepper_width(bank)));
    end else begin
      check(!stepper_seen_rises(copy + 1), $sformatf("%s: copy clock %0d, a pulse rises in clock %0d", what, copy,
                                                     copy + 1));
      seen = stepper_seen_rise(last_start + 1, copy + 1);
      check(seen == last_start + 1 && stepper_seen_width(seen) == stepper_width(bank),
            $sformatf("%s: last pulse before the copy clock %0d: %s, expected from clock %0d at width %0d", what, copy,
                      stepper_pulse_text(seen), last_start + 1, stepper_width(bank)));
    end
    seen = stepper_seen_rise(copy + 2, quiet_last);
    check(seen == -1, $sformatf("%s: pulse %s after the copy clock %0d, none expected up to clock %0d", what,
                                stepper_pulse_text(seen), copy, quiet_last));
    check(stepper_seen_turn(copy + 1, clock_count - 1) == -1,
          $sformatf("%s: tuner_dir_o changed after the copy clock %0d", what, copy));
    if (after.enable) begin
      seen = stepper_seen_rise(copy + 2, next_start + 1);
      check(seen == next_start + 1 && stepper_seen_width(seen) == stepper_width(after),
            $sformatf("%s: first pulse of the new bank %s, expected clock %0d at width %0d", what,
                      stepper_pulse_text(seen), next_start + 1, stepper_width(after)));
      stepper_expect_mode(after.mode, what);
    end
    note($sformatf("%s: enabled from clock %0d, copy clock %0d, last start before it %0d, next pulse %s", what, enable,
                   copy, last_start, stepper_pulse_text(stepper_seen_rise(copy + 1, clock_count - 1))));
    stepper_compare(what);
    stepper_read_steps(-1, $sformatf("%s, at the end", what));
    stepper_direction = error > 0;
  endtask

  task automatic test_tuner_pulse_copy();
    stepper_setup();

    // Mode changes
    stepper_copy_case("I/Q to A/P", 0, -STEPPER_FAR, 1, 2, 1'b1, 1, 2);
    stepper_copy_case("A/P to I/Q", 2, STEPPER_FAR, 2, 5, 1'b1, 0, 0);
    stepper_copy_case("I/Q to A/P, next start one interval on", 0, STEPPER_FAR, 3, 14, 1'b1, 1, 0);
    stepper_copy_case("A/P to I/Q", 1, -STEPPER_FAR, 2, 4, 1'b0, 0, 1);

    // Enable low
    stepper_copy_case("enable low", 0, -STEPPER_FAR, 1, 2, 1'b1);
    stepper_copy_case("enable low", 1, STEPPER_FAR, 2, 5, 1'b1);
    stepper_copy_case("enable low, pulse running", 0, STEPPER_FAR, 3, 8, 1'b0);
    stepper_copy_case("enable low", 0, -STEPPER_FAR, 6, 9, 1'b1);
    stepper_copy_case("enable low", 0, -STEPPER_FAR, 2, 4, 1'b0);
    stepper_finish();
  endtask

  // NEW TUNER_PULSE
  // A pulse takes its width, and a pulse or direction change the interval
  // that follows it, from the active bank of the clock in which it starts.
  // The new TUNER_PULSE lands at a boundary whose copy clock E holds a start
  // (that pulse keeps the old width and the old interval follows it), or
  // holds none (the next start takes the new width and interval). With a
  // direction change the first start is the change.
  task automatic stepper_width_case(input int avg_log2, input int error, input int width, input int interval,
                                    input int new_width, input int new_interval, input bit in_copy, input int slots);
    stepper_bank_t bank;
    stepper_bank_t after;
    longint enable;
    longint start;
    longint boundary;
    longint copy;
    longint last_start;
    longint next;
    longint seen;
    int gap;
    bit turn;
    string what;

    bank = stepper_bank(avg_log2, error, width, interval, stepper_shadow.mode);
    gap = stepper_gap(bank);
    turn = (error > 0) != stepper_direction;
    what = $sformatf("2^%0d frames, error %0d, width %0d and interval %0d to %0d and %0d, %s%s", avg_log2, error, width,
                     interval, new_width, new_interval,
                     in_copy ? "a start in the copy clock" : "no start in the copy clock",
                     turn ? ", direction change first" : "");
    stepper_stage(bank, what);
    enable = stepper_boundary(clock_count + STEPPER_LEAD);
    stepper_commit(enable, what);
    start = stepper_last_frame(enable, avg_log2) + STEPPER_DECIDE + 1;
    boundary = -1;
    for (int n = slots; n < slots + 64 && boundary < 0; n++) begin
      copy = enable + SLOT_CLOCKS * n - 1;
      if (copy >= start && (((copy - start) % gap) == 0) == in_copy) boundary = copy + 1;
    end
    check(boundary > 0, $sformatf("%s: no boundary found", what));
    copy = boundary - 1;
    last_start = start + gap * ((copy - start) / gap);
    after = bank;
    after.width = new_width;
    after.interval = new_interval;

    wait_clock(enable);
    stepper_stage(after, what);
    stepper_commit(boundary, what);
    next = last_start + gap;
    if (in_copy) begin
      stepper_read_steps(copy + 2 + stepper_reads % 2, $sformatf("%s, the copy clock's pulse counted at edge %0d", what,
                                                                 copy + 2));
      stepper_reads++;
    end
    stepper_disable(next + 1 + 2 * stepper_gap(after), what);

    if (in_copy) begin
      check(stepper_seen_rises(copy + 1) && stepper_seen_width(copy + 1) == stepper_width(bank),
            $sformatf("%s: copy clock %0d, pulse %s, expected from clock %0d at the old width %0d", what, copy,
                      stepper_pulse_text(stepper_seen_rise(copy + 1, copy + 1)), copy + 1, stepper_width(bank)));
    end else begin
      check(!stepper_seen_rises(copy + 1), $sformatf("%s: copy clock %0d, a pulse rises in clock %0d", what, copy,
                                                     copy + 1));
    end
    if (turn && last_start == start) begin
      check(stepper_seen_turn(start + 1, start + 1) == start + 1,
            $sformatf("%s: no direction change in clock %0d, before the copy clock %0d", what, start + 1, copy));
    end
    seen = stepper_seen_rise(copy + 2, next + 1);
    check(seen == next + 1 && stepper_seen_width(seen) == stepper_width(after),
          $sformatf("%s: first start after the copy clock %0d: %s, expected clock %0d at the new width %0d", what, copy,
                    stepper_pulse_text(seen), next + 1, stepper_width(after)));
    seen = stepper_seen_rise(next + 2, next + 1 + stepper_gap(after));
    check(seen == next + 1 + stepper_gap(after) && stepper_seen_width(seen) == stepper_width(after),
          $sformatf("%s: the pulse after: %s, expected clock %0d at width %0d", what, stepper_pulse_text(seen),
                    next + 1 + stepper_gap(after), stepper_width(after)));
    note($sformatf("%s: enabled from clock %0d, copy clock %0d, last start before it %0d, next pulse %s", what, enable,
                   copy, last_start, stepper_pulse_text(stepper_seen_rise(copy + 1, clock_count - 1))));
    stepper_compare(what);
    stepper_read_steps(-1, $sformatf("%s, at the end", what));
    stepper_direction = error > 0;
  endtask

  // A new setpoint reverses the error while the tuner steps, and the
  // direction change waits for the interval after the last pulse. It starts
  // in the copy clock of a new TUNER_PULSE, so the old interval follows it
  // and the first pulse in the new direction has the new width.
  task automatic stepper_turn_in_copy(input int error, input int width, input int interval, input int new_width,
                                      input int new_interval);
    stepper_bank_t bank;
    stepper_bank_t after;
    longint enable;
    longint reverse;
    longint boundary;
    longint copy;
    longint first;
    longint seen;
    int gap;
    string what;

    bank = stepper_bank(0, error, width, interval, stepper_shadow.mode);
    gap = stepper_gap(bank);
    what = $sformatf("error %0d to %0d, width %0d and interval %0d to %0d and %0d, direction change in the copy clock",
                     error, -error, width, interval, new_width, new_interval);
    check((error > 0) == stepper_direction, $sformatf("%s: starts in the set direction", what));
    stepper_stage(bank, what);
    enable = stepper_boundary(clock_count + STEPPER_LEAD);
    stepper_commit(enable, what);

    // The last start before the reversal is one interval before the copy clock,
    // and the reversed window decides before it.
    first = enable + STEPPER_DECIDE + 1;
    boundary = -1;
    for (int k = 1; k < 64 && boundary < 0; k++) begin
      copy = first + gap * (k + 1);
      reverse = copy + 1 - SLOT_CLOCKS;
      if ((copy + 1) % SLOT_CLOCKS == 0 && reverse >= enable + SLOT_CLOCKS
          && reverse + STEPPER_DECIDE + 1 > first + gap * k && reverse + STEPPER_DECIDE + 1 <= copy) begin
        boundary = copy + 1;
      end
    end
    check(boundary > 0, $sformatf("%s: no copy clock one interval after the last start before a reversal", what));

    wait_clock(enable);
    after = bank;
    after.error = -error;
    stepper_stage(after, what);
    stepper_commit(reverse, what);
    wait_clock(reverse);
    after.width = new_width;
    after.interval = new_interval;
    stepper_stage(after, what);
    stepper_commit(boundary, what);
    stepper_disable(copy + gap + 1 + 2 * stepper_gap(after), what);

    seen = stepper_seen_turn(enable, copy + gap);
    check(seen == copy + 1, $sformatf("%s: direction change in clock %0d, expected %0d (copy clock %0d)", what, seen,
                                      copy + 1, copy));
    seen = stepper_seen_rise(copy + 1, copy + gap + 1);
    check(seen == copy + gap + 1 && stepper_seen_width(seen) == stepper_width(after)
            && stepper_seen_dir[seen] === !stepper_direction,
          $sformatf("%s: first pulse after the change %s, expected clock %0d at the new width %0d", what,
                    stepper_pulse_text(seen), copy + gap + 1, stepper_width(after)));
    seen = stepper_seen_rise(copy + gap + 2, copy + gap + 1 + stepper_gap(after));
    check(seen == copy + gap + 1 + stepper_gap(after),
          $sformatf("%s: second pulse %s, expected clock %0d", what, stepper_pulse_text(seen),
                    copy + gap + 1 + stepper_gap(after)));
    note($sformatf("%s: enabled from clock %0d, reversed from %0d, copy clock %0d, first pulse %s", what, enable, reverse,
                   copy, stepper_pulse_text(stepper_seen_rise(copy + 1, clock_count - 1))));
    stepper_compare(what);
    stepper_read_steps(-1, $sformatf("%s, at the end", what));
    stepper_direction = !stepper_direction;
  endtask

  task automatic test_tuner_pulse_width();
    stepper_setup();
    stepper_width_case(0, -STEPPER_FAR, 2, 6, 4, 9, 1'b1, 1);
    stepper_width_case(0, -STEPPER_FAR, 3, 11, 1, 4, 1'b0, 1);
    stepper_width_case(0, -STEPPER_FAR, 3, 10, 7, 7, 1'b0, 2);
    stepper_width_case(0, STEPPER_FAR, 2, 20, 5, 12, 1'b0, 1);
    stepper_turn_in_copy(STEPPER_FAR, 2, 13, 3, 6);
    stepper_width_case(2, -STEPPER_FAR, 1, 2, 6, 0, 1'b1, 1);
    stepper_finish();
  endtask
