  // CLOCK BUDGETS
  function automatic bit clock_pins_budget(input string name, output longint clocks);
    clocks = 0;
    case (name)
      "sel-tuner-start":    clocks = 4000;
      "tuner-trip-start":   clocks = 4500;
      "ff-stop-phase":      clocks = 40000;
      "pulse-period-phase": clocks = 12000;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic run_clock_pins_test(input string name, output bit known);
    known = 1'b1;
    case (name)
      "sel-tuner-start":    test_sel_tuner_start();
      "tuner-trip-start":   test_tuner_trip_start();
      "ff-stop-phase":      test_ff_stop_phase();
      "pulse-period-phase": test_pulse_period_phase();
      default: known = 1'b0;
    endcase
  endtask

  // TUNER PORT RECORD
  localparam int PIN_CHANNEL = NUM_CHANNELS - 1;
  localparam int PIN_TRAVEL = 100000;
  localparam int PIN_DEADBAND = 100;
  localparam int PIN_LEAD = 24;  // room for shadow writes before a commit
  localparam int PIN_TAIL = 40;  // quiet clocks after a disable, above every interval
  localparam int PIN_DECIDE = 5;  // from a phase window's last frame to the first clock that can start on it
  localparam longint PIN_OPEN = 64'sh7FFF_FFFF_FFFF_FFFF;  // stop whose end is not known yet

  // Sampled in the middle of each clock, so each value is the one the clock shows
  bit     pin_recording;
  longint pin_first_clock;
  logic   pin_step_seen[longint];
  logic   pin_dir_seen[longint];
  int     pin_others_busy;  // clocks with tuner outputs not low on another channel
  bit     pin_direction;    // tuner_dir_o after the last case

  always @(negedge clk) begin
    if (rst_n && pin_recording) begin
      pin_step_seen[clock_count] = tuner_step[PIN_CHANNEL];
      pin_dir_seen[clock_count] = tuner_dir[PIN_CHANNEL];
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (ch != PIN_CHANNEL && (tuner_step[ch] !== 1'b0 || tuner_dir[ch] !== 1'b0)) pin_others_busy++;
      end
    end
  end

  function automatic bit pin_rises(input longint clock);
    return pin_step_seen.exists(clock) && pin_step_seen.exists(clock - 1) && pin_step_seen[clock] === 1'b1
           && pin_step_seen[clock-1] === 1'b0;
  endfunction

  function automatic bit pin_turns(input longint clock);
    return pin_dir_seen.exists(clock) && pin_dir_seen.exists(clock - 1)
           && pin_dir_seen[clock] !== pin_dir_seen[clock-1];
  endfunction

  function automatic int pin_width_seen(input longint rise);
    int width;
    width = 0;
    while (pin_step_seen.exists(rise + width) && pin_step_seen[rise+width] === 1'b1) width++;
    return width;
  endfunction

  function automatic longint pin_next_rise(input longint first, input longint last);
    for (longint t = first; t <= last; t++) if (pin_rises(t)) return t;
    return -1;
  endfunction

  function automatic longint pin_next_turn(input longint first, input longint last);
    for (longint t = first; t <= last; t++) if (pin_turns(t)) return t;
    return -1;
  endfunction

  function automatic string pin_pulse_text(input longint rise);
    if (rise < 0) return "none";
    return $sformatf("clock %0d, width %0d, %s", rise, pin_width_seen(rise), pin_dir_seen[rise] ? "up" : "down");
  endfunction

  // A pulse first shown in clock s is counted at edge s + 1, so a read
  // completing in clock s + 2 is the first to return it.
  function automatic int pin_count_seen(input longint clock);
    int count;
    count = 0;
    for (longint t = pin_first_clock + 1; t <= clock - 2; t++) begin
      if (pin_rises(t)) count += (pin_dir_seen[t] === 1'b1) ? 1 : -1;
    end
    return count;
  endfunction

  task automatic pin_read_steps(input string what);
    logic [31:0] value;
    longint done;
    timed_read(chan_addr(PIN_CHANNEL, REG_TUNER_STEPS), value, done);
    check($signed(value) == pin_count_seen(done),
          $sformatf("%s: TUNER_STEPS %0d in clock %0d, %0d from the pulses shown", what, $signed(value), done,
                    pin_count_seen(done)));
  endtask

  // SPECIFICATION MODEL
  // Starts of pulses and direction changes clock by clock. A case places each
  // decision from the first clock that can start on it, and the stop spans,
  // in which nothing starts and the decision is cleared. Clock t gives the
  // values shown in t + 1.
  longint pin_decide_from[$];
  int     pin_decide_value[$];
  longint pin_stop_first[$];
  longint pin_stop_last[$];
  longint pin_pulse_from[$];  // TUNER_PULSE landings
  int     pin_pulse_width[$];
  int     pin_pulse_gap[$];
  longint pin_model_clock;
  int     pin_decision;
  bit     pin_dir_set;
  longint pin_last_start;
  int     pin_last_gap;
  longint pin_high_until;
  longint pin_checked;
  logic   pin_step_expected[longint];
  logic   pin_dir_expected[longint];
  longint pin_rise_expected[$];
  int     pin_width_expected[$];
  bit     pin_up_expected[$];
  longint pin_turn_expected[$];

  function automatic void pin_model_reset(input longint first);
    pin_decide_from.delete();
    pin_decide_value.delete();
    pin_stop_first.delete();
    pin_stop_last.delete();
    pin_pulse_from.delete();
    pin_pulse_width.delete();
    pin_pulse_gap.delete();
    pin_model_clock = first - 1;
    pin_decision = 0;
    pin_dir_set = 1'b0;
    pin_last_start = -1;
    pin_last_gap = 0;
    pin_high_until = -1;
    pin_step_expected[first] = 1'b0;
    pin_dir_expected[first] = 1'b0;
  endfunction

  function automatic void pin_decide(input longint from, input int value);
    int i;
    i = 0;
    while (i < pin_decide_from.size() && pin_decide_from[i] <= from) i++;
    pin_decide_from.insert(i, from);
    pin_decide_value.insert(i, value);
  endfunction

  function automatic void pin_stop(input longint first, input longint last);
    pin_stop_first.push_back(first);
    pin_stop_last.push_back(last);
  endfunction

  function automatic void pin_stop_end(input longint last);
    foreach (pin_stop_last[i]) if (pin_stop_last[i] == PIN_OPEN) pin_stop_last[i] = last;
  endfunction

  function automatic int pin_width_of(input int width);
    return (width == 0) ? 1 : width;
  endfunction

  function automatic int pin_gap_of(input int width, input int interval);
    return (interval <= pin_width_of(width)) ? pin_width_of(width) + 1 : interval;
  endfunction

  function automatic void pin_tuner_pulse(input longint from, input int width, input int interval);
    pin_pulse_from.push_back(from);
    pin_pulse_width.push_back(pin_width_of(width));
    pin_pulse_gap.push_back(pin_gap_of(width, interval));
  endfunction

  function automatic bit pin_stopped(input longint clock);
    foreach (pin_stop_first[i]) if (clock >= pin_stop_first[i] && clock <= pin_stop_last[i]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int pin_pulse_index(input longint clock);
    for (int i = pin_pulse_from.size() - 1; i > 0; i--) if (pin_pulse_from[i] <= clock) return i;
    return 0;
  endfunction

  function automatic void pin_model_to(input longint last);
    longint t;
    int k;
    bit stopped;
    while (pin_model_clock < last - 1) begin
      t = pin_model_clock + 1;
      while (pin_decide_from.size() > 0 && pin_decide_from[0] <= t) begin
        pin_decision = pin_decide_value.pop_front();
        void'(pin_decide_from.pop_front());
      end
      stopped = pin_stopped(t);
      if (stopped) pin_decision = 0;

      // Pulse or direction change
      if (!stopped && pin_decision != 0 && (pin_last_start < 0 || t - pin_last_start >= pin_last_gap)) begin
        k = pin_pulse_index(t);
        if ((pin_decision > 0) != pin_dir_set) begin
          pin_dir_set = pin_decision > 0;
          pin_turn_expected.push_back(t + 1);
        end else begin
          pin_high_until = t + pin_pulse_width[k];
          pin_rise_expected.push_back(t + 1);
          pin_width_expected.push_back(pin_pulse_width[k]);
          pin_up_expected.push_back(pin_dir_set);
        end
        pin_last_start = t;
        pin_last_gap = pin_pulse_gap[k];
      end

      pin_step_expected[t+1] = t + 1 <= pin_high_until;
      pin_dir_expected[t+1] = pin_dir_set;
      pin_model_clock = t;
    end
  endfunction

  // SPAN CHECK
  // Every clock since the last check against the model, then each of the
  // model's pulses and direction changes against the ports
  task automatic pin_compare(input string what);
    longint first;
    longint last;
    longint first_wrong;
    int missing;
    int wrong;
    int expected;
    int seen;
    string text;

    first = pin_checked + 1;
    last = clock_count - 1;
    pin_model_to(last);
    missing = 0;
    wrong = 0;
    first_wrong = -1;
    for (longint t = first; t <= last; t++) begin
      if (!pin_step_seen.exists(t)) begin
        missing++;
      end else if (pin_step_seen[t] !== pin_step_expected[t] || pin_dir_seen[t] !== pin_dir_expected[t]) begin
        if (wrong == 0) first_wrong = t;
        wrong++;
      end
    end
    check(missing == 0, $sformatf("%s: %0d of clocks %0d to %0d not recorded", what, missing, first, last));
    check(wrong == 0,
          $sformatf("%s: tuner_step_o and tuner_dir_o differ from the specification in %0d of clocks %0d to %0d%s",
                    what, wrong, first, last, (first_wrong < 0) ? "" :
                    $sformatf(", first in clock %0d with %b and %b, expected %b and %b", first_wrong,
                              pin_step_seen[first_wrong], pin_dir_seen[first_wrong], pin_step_expected[first_wrong],
                              pin_dir_expected[first_wrong])));

    // Pulses
    expected = 0;
    foreach (pin_rise_expected[i]) begin
      if (pin_rise_expected[i] < first || pin_rise_expected[i] > last) continue;
      expected++;
      check(pin_rises(pin_rise_expected[i]) && pin_width_seen(pin_rise_expected[i]) == pin_width_expected[i]
              && pin_dir_seen[pin_rise_expected[i]] === pin_up_expected[i],
            $sformatf("%s: pulse %s of width %0d from clock %0d, seen %s", what, pin_up_expected[i] ? "up" : "down",
                      pin_width_expected[i], pin_rise_expected[i],
                      pin_rises(pin_rise_expected[i]) ? pin_pulse_text(pin_rise_expected[i]) : "no rise"));
    end
    seen = 0;
    for (longint t = first; t <= last; t++) if (pin_rises(t)) seen++;
    check(seen == expected, $sformatf("%s: %0d pulses rise in clocks %0d to %0d, %0d expected", what, seen, first, last,
                                      expected));

    // Direction changes
    expected = 0;
    foreach (pin_turn_expected[i]) begin
      if (pin_turn_expected[i] < first || pin_turn_expected[i] > last) continue;
      expected++;
      check(pin_turns(pin_turn_expected[i]),
            $sformatf("%s: no direction change in clock %0d", what, pin_turn_expected[i]));
    end
    seen = 0;
    for (longint t = first; t <= last; t++) if (pin_turns(t)) seen++;
    check(seen == expected, $sformatf("%s: %0d direction changes in clocks %0d to %0d, %0d expected", what, seen, first,
                                      last, expected));

    if (wrong != 0) begin
      text = "";
      for (longint t = first; t <= last; t++) begin
        if (pin_rises(t)) text = {text, $sformatf(" %0d/%0d", t, pin_width_seen(t))};
        if (pin_turns(t)) text = {text, $sformatf(" dir@%0d", t)};
      end
      note($sformatf("%s: seen as clock/width:%s", what, text));
      text = "";
      foreach (pin_rise_expected[i]) begin
        if (pin_rise_expected[i] >= first && pin_rise_expected[i] <= last) begin
          text = {text, $sformatf(" %0d/%0d", pin_rise_expected[i], pin_width_expected[i])};
        end
      end
      foreach (pin_turn_expected[i]) begin
        if (pin_turn_expected[i] >= first && pin_turn_expected[i] <= last) begin
          text = {text, $sformatf(" dir@%0d", pin_turn_expected[i])};
        end
      end
      note($sformatf("%s: expected as clock/width:%s", what, text));
    end
    pin_checked = last;
  endtask

  // BANKS OF THE TUNER CHANNEL
  longint pin_landing;  // boundary of the last commit, pending before it

  function automatic longint pin_boundary(input longint earliest);
    return earliest + (SLOT_CLOCKS - earliest % SLOT_CLOCKS) % SLOT_CLOCKS;
  endfunction

  function automatic longint pin_max(input longint a, input longint b);
    return (a > b) ? a : b;
  endfunction

  // A shadow write waits for the last landing, because it is refused while its bank is pending.
  task automatic pin_write(input logic [9:0] offset, input logic [31:0] value, input string what);
    bit err;
    if (clock_count < pin_landing) wait_clock(pin_landing);
    apb.write(chan_addr(PIN_CHANNEL, offset), value, err);
    check(!err, $sformatf("%s: shadow write of %h refused", what, offset));
  endtask

  // The COMMIT write completes four clocks before the boundary, so the bank is active from it.
  task automatic pin_commit(input longint boundary, input string what);
    check(boundary % SLOT_CLOCKS == 0, $sformatf("%s: clock %0d is no slot boundary", what, boundary));
    ops_write_at(global_addr(REG_COMMIT), 32'h1 << (COMMIT_CHAN_BIT + PIN_CHANNEL), boundary - 4, what);
    pin_landing = boundary;
  endtask

  task automatic pin_start_record();
    pin_first_clock = clock_count;
    pin_checked = clock_count;
    pin_step_seen[clock_count] = tuner_step[PIN_CHANNEL];
    pin_dir_seen[clock_count] = tuner_dir[PIN_CHANNEL];
    pin_recording = 1'b1;
    pin_others_busy = 0;
    pin_direction = 1'b0;
    pin_model_reset(clock_count);
    pin_tuner_pulse(clock_count, 0, 0);
    pin_stop(clock_count, PIN_OPEN);
  endtask

  task automatic pin_disable(input longint earliest, input string what);
    longint boundary;
    pin_write(REG_TUNER_CTRL, 32'h0, what);
    boundary = pin_boundary(pin_max(earliest, clock_count + PIN_LEAD));
    pin_stop(boundary, PIN_OPEN);
    pin_commit(boundary, {what, ", disable"});
    wait_clock(boundary + PIN_TAIL);
  endtask

  task automatic pin_finish(input string what);
    logic [31:0] value;
    wait_clocks(PIN_TAIL);
    pin_compare($sformatf("%s, end", what));
    pin_read_steps($sformatf("%s, end", what));
    check(motors.position[PIN_CHANNEL] == pin_count_seen(clock_count + 2),
          $sformatf("%s: motor at %0d after the pulses seen, which count %0d", what, motors.position[PIN_CHANNEL],
                    pin_count_seen(clock_count + 2)));
    check(pin_others_busy == 0,
          $sformatf("%s: %0d clocks with tuner outputs not low on a channel whose tuner is off", what,
                    pin_others_busy));
    read_chan(PIN_CHANNEL, REG_CH_STATE, value);
    check(!value[CH_STATE_TUNER_MOVING] && !value[CH_STATE_TRIPPED],
          $sformatf("%s: CH_STATE %h after the last disable", what, value));
    note($sformatf("%s: %0d pulses and %0d direction changes expected from clock %0d to %0d", what,
                   pin_rise_expected.size(), pin_turn_expected.size(), pin_first_clock, pin_checked));
    pin_recording = 1'b0;
  endtask

  // The start that a case pins: a pulse rising in clock shown at its full
  // width, or a direction change there
  task automatic pin_expect_start(input longint shown, input bit turn, input bit up, input int width,
                                  input string what);
    if (turn) begin
      check(pin_turns(shown) && pin_dir_seen[shown] === up,
            $sformatf("%s: direction change to %s expected in clock %0d, first seen in clock %0d", what,
                      up ? "up" : "down", shown, pin_next_turn(shown - 8, shown + 8)));
    end else begin
      check(pin_rises(shown) && pin_width_seen(shown) == pin_width_of(width) && pin_dir_seen[shown] === up,
            $sformatf("%s: pulse %s of width %0d expected from clock %0d, seen %s", what, up ? "up" : "down",
                      pin_width_of(width), shown, pin_pulse_text(pin_next_rise(shown - 8, shown + 8))));
    end
  endtask

  task automatic pin_expect_quiet(input longint first, input longint last, input string what);
    longint rise;
    longint turn;
    rise = pin_next_rise(first, last);
    turn = pin_next_turn(first, last);
    check(rise < 0 && turn < 0,
          $sformatf("%s: nothing may start from clock %0d to %0d, seen pulse %s and direction change in clock %0d",
                    what, first, last, pin_pulse_text(rise), turn));
  endtask

  // 1. TUNER IN SELF-EXCITED MODE
  // A tone at an offset from the bench carrier on the pickup of the last
  // channel turns its cavity phasor, and no drive reaches the cavity. Each
  // case enters SEL with the tuner enabled at boundary B. The mode change
  // clears the tracker at the edge ending B, so the first window of 2^n
  // differences ends with the frame m whose detector output comes in clock
  // 4m + 34 = B + 2 + 4 2^n. SEL_FREQ and sel_valid change at the edge ending
  // 4m + 36 and the tuner decides at the edge ending 4m + 37, so the first
  // pulse or direction change starts in 4m + 38 and shows from 4m + 39. The
  // case leaves SEL and disables the tuner in one commit.
  // Between the cases SEL_MIN_AMP is at its largest, so no frame is live and
  // SEL_FREQ keeps the last estimate until the next SEL window completes.
  localparam int PIN_SEL_DEADBAND = 4000000;  // SEL_FREQ units, about 19 kHz
  localparam int PIN_SEL_SETTLE = 120;        // clocks for the DDC to settle on a new tone
  localparam int PIN_SEL_NOT_LIVE = 32'h3_FFFF;

  task automatic pin_sel_setup();
    logic [31:0] bank;
    bank = 32'h1 << (COMMIT_CHAN_BIT + PIN_CHANNEL);
    plant_on = 1'b0;
    start_synth(HOLD_IQ_FREQ_WORD);
    sel_host_write_taps(PIN_CHANNEL);
    write_chan(PIN_CHANNEL, REG_SEL_MIN_AMP, 32'(PIN_SEL_NOT_LIVE));
    write_chan(PIN_CHANNEL, REG_SEL_TUNER_DEADBAND, 32'(PIN_SEL_DEADBAND));
    commit_and_wait(bank, 40);
    motors.set_limits(PIN_CHANNEL, -PIN_TRAVEL, PIN_TRAVEL);
    pickup_tone[PIN_CHANNEL] = SEL_HOST_TONE;
    pickup_tone_hz[PIN_CHANNEL] = 0.0;
    drive_gain = 0.0;
    plant_on = 1'b1;
    wait_clocks(200);
    pin_start_record();
  endtask

  // Two reads either side of the edge ending 4m + 36, of CH_STATE or of SEL_FREQ
  task automatic pin_sel_case(input int avg_log2, input real offset_hz, input int width, input int interval,
                              input bit odd_reads, input bit read_freq);
    logic [31:0] value;
    logic [31:0] held;
    longint enable;
    longint done;
    longint start;
    longint leave;
    longint read_clock;
    int gap;
    bit up;
    bit turn;
    bit valid;
    real tone;
    string what;

    up = offset_hz > 0.0;
    turn = up != pin_direction;
    gap = pin_gap_of(width, interval);
    tone = sel_host_freq_units(offset_hz);
    what = $sformatf("SEL, window of 2^%0d, tone %.0f kHz, width %0d, interval %0d", avg_log2, offset_hz / 1.0e3, width,
                     interval);
    pickup_tone_hz[PIN_CHANNEL] = offset_hz;
    wait_clocks(PIN_SEL_SETTLE);
    read_chan(PIN_CHANNEL, REG_SEL_FREQ, held);
    read_chan(PIN_CHANNEL, REG_CH_STATE, value);
    check(!value[CH_STATE_SEL_VALID], $sformatf("%s: CH_STATE %h with no frame live", what, value));

    // Into SEL with the tuner enabled
    pin_write(REG_CH_CTRL, 32'(MODE_SEL) << CH_CTRL_MODE, what);
    pin_write(REG_SEL_MIN_AMP, 32'(SEL_HOST_MIN_AMP), what);
    pin_write(REG_TUNER_CTRL, 32'h1 << TUNER_ENABLE_BIT, what);
    pin_write(REG_SEL_AVG_LOG2, 32'(avg_log2), what);
    pin_write(REG_TUNER_PULSE, 32'(width) | (32'(interval) << TUNER_INTERVAL_LSB), what);
    enable = pin_boundary(clock_count + PIN_LEAD);
    pin_stop_end(enable - 1);
    pin_tuner_pulse(enable, width, interval);
    pin_commit(enable, what);
    done = enable + 4 + 4 * (longint'(1) << avg_log2);
    start = done + 2;
    pin_decide(start, up ? 1 : -1);

    // The tracker's outputs either side of the edge ending 4m + 36
    for (int r = 0; r < 2; r++) begin
      read_clock = done - (odd_reads ? 1 : 0) + 2 * r;
      valid = read_clock > done;
      if (read_freq) begin
        sel_host_read_at(chan_addr(PIN_CHANNEL, REG_SEL_FREQ), read_clock, value);
        check(valid ? abs_real(real'($signed(value)) - tone) <= sel_host_freq_tolerance(avg_log2) : value == held,
              $sformatf("%s: SEL_FREQ %0d in clock %0d, expected %s (last frame's clock 4m + 36 is %0d)", what,
                        $signed(value), read_clock, valid ? $sformatf("the tone, %.0f", tone)
                                                          : $sformatf("the held %0d", $signed(held)), done));
      end else begin
        sel_host_read_at(chan_addr(PIN_CHANNEL, REG_CH_STATE), read_clock, value);
        check(value[CH_STATE_SEL_VALID] == valid && {value[CH_STATE_MODE_HIGH], value[CH_STATE_MODE]} == 2'(MODE_SEL),
              $sformatf("%s: CH_STATE %h in clock %0d, expected SEL with sel_valid %0d (clock 4m + 36 is %0d)", what,
                        value, read_clock, valid, done));
      end
    end
    read_chan(PIN_CHANNEL, REG_SEL_FREQ, value);
    check(abs_real(real'($signed(value)) - tone) <= sel_host_freq_tolerance(avg_log2)
            && abs_real(real'($signed(value))) > real'(PIN_SEL_DEADBAND),
          $sformatf("%s: SEL_FREQ %0d, tone %.0f, SEL_TUNER_DEADBAND %0d", what, $signed(value), tone,
                    PIN_SEL_DEADBAND));

    // Out of SEL with the tuner disabled
    pin_write(REG_CH_CTRL, 32'(MODE_IQ) << CH_CTRL_MODE, what);
    pin_write(REG_TUNER_CTRL, 32'h0, what);
    pin_write(REG_SEL_MIN_AMP, 32'(PIN_SEL_NOT_LIVE), what);
    leave = pin_boundary(pin_max(start + (turn ? gap : 0) + 2 * gap + 8, clock_count + PIN_LEAD));
    pin_stop(leave, PIN_OPEN);
    pin_commit(leave, {what, ", back to I/Q"});
    wait_clock(leave + PIN_TAIL);

    pin_expect_quiet(enable, start, what);
    pin_expect_start(start + 1, turn, up, width, what);
    if (turn) pin_expect_start(start + 1 + gap, 1'b0, up, width, {what, ", after the direction change"});
    note($sformatf("%s: SEL from clock %0d, last frame's clock 4m + 36 is %0d, first %s %s", what, enable, done,
                   turn ? "direction change in clock" : "pulse",
                   turn ? $sformatf("%0d", pin_next_turn(enable, leave))
                        : pin_pulse_text(pin_next_rise(enable, leave))));
    pin_compare(what);
    pin_read_steps(what);
    pin_direction = up;
  endtask

  task automatic test_sel_tuner_start();
    pin_sel_setup();
    pin_sel_case(2, -200.0e3, 3, 10, 1'b0, 1'b0);
    pin_sel_case(0, 150.0e3, 2, 7, 1'b1, 1'b0);
    pin_sel_case(3, 250.0e3, 0, 0, 1'b0, 1'b1);
    pin_sel_case(1, -300.0e3, 5, 3, 1'b1, 1'b1);
    pin_sel_case(4, -120.0e3, 1, 12, 1'b0, 1'b0);
    pin_sel_case(2, 400.0e3, 4, 9, 1'b1, 1'b0);
    pin_sel_case(5, 80.0e3, 6, 6, 1'b0, 1'b1);
    pin_sel_case(0, -500.0e3, 2, 2, 1'b1, 1'b1);
    pin_finish("sel-tuner-start");
  endtask

  // 2. TUNER STOPS
  // Held inputs fix the detected phases of the last channel, and
  // TUNER_SETPOINT places a steady error far outside the deadband. The tuner
  // is enabled at boundary B, so the first window's last frame comes in
  // clock c = B + 4 (2^n - 1) and starts follow from clock c + 5 every
  // interval, the first one a direction change when the error asks for the
  // other direction.
  int pin_amp;  // detected cavity amplitude of the held inputs

  task automatic pin_hold_setup();
    int cav_values[$];
    int fwd_values[$];
    logic [31:0] value;
    int ch;

    ch = PIN_CHANNEL;
    case_hold_inputs();
    tuner_monitor_on = 1'b0;
    motors.set_limits(ch, -PIN_TRAVEL, PIN_TRAVEL);
    case_write_tap(ch, REG_CAV_TAP, 0, EDGE_CAV_TAP[ch][0], EDGE_CAV_TAP[ch][1]);
    case_write_tap(ch, REG_FWD_TAP, 0, EDGE_FWD_TAP[ch][0], EDGE_FWD_TAP[ch][1]);
    write_chan(ch, REG_TUNER_DEADBAND, 32'(PIN_DEADBAND));
    commit_and_wait(32'h1 << (COMMIT_CHAN_BIT + ch), 40);
    wait_clocks(300);

    case_read_phases(ch, 12, cav_values, fwd_values);
    check(cav_values.size() == 1 && fwd_values.size() == 1,
          $sformatf("channel %0d: held inputs give %0d cavity and %0d forward phases", ch, cav_values.size(),
                    fwd_values.size()));
    check(model_distance(real'(cav_values[0]), EDGE_CAV_MODEL[ch]) <= TUNER_PHASE_TOLERANCE
            && model_distance(real'(fwd_values[0]), EDGE_FWD_MODEL[ch]) <= TUNER_PHASE_TOLERANCE,
          $sformatf("channel %0d: CAV_PHASE %0d and FWD_PHASE %0d, model %.1f and %.1f", ch, cav_values[0],
                    fwd_values[0], EDGE_CAV_MODEL[ch], EDGE_FWD_MODEL[ch]));
    case_cav[ch][0] = cav_values[0];
    case_cav[ch][1] = cav_values[0];
    case_fwd[ch] = fwd_values[0];
    read_chan(ch, REG_CAV_AMP, value);
    pin_amp = int'(value[17:0]);
    for (int i = 0; i < 8; i++) begin
      read_chan(ch, REG_CAV_AMP, value);
      check(int'(value[17:0]) == pin_amp, $sformatf("channel %0d: CAV_AMP %0d, then %0d", ch, pin_amp, value[17:0]));
      wait_clocks(1 + i % 3);
    end
    check(pin_amp > 1000, $sformatf("channel %0d: CAV_AMP %0d of the held inputs", ch, pin_amp));
    pin_start_record();
  endtask

  task automatic pin_enable(input int avg_log2, input int error, input int width, input int interval,
                            input string what, output longint enable, output longint first);
    logic [31:0] setpoint;
    setpoint = case_setpoint(PIN_CHANNEL, 1'b0, error);
    case_check_errors(PIN_CHANNEL, 1'b0, error, setpoint, what);
    pin_write(REG_TUNER_SETPOINT, setpoint, what);
    pin_write(REG_TUNER_PULSE, 32'(width) | (32'(interval) << TUNER_INTERVAL_LSB), what);
    pin_write(REG_TUNER_CTRL, (32'h1 << TUNER_ENABLE_BIT) | (32'(avg_log2) << TUNER_AVG_LSB), what);
    enable = pin_boundary(clock_count + PIN_LEAD);
    pin_stop_end(enable - 1);
    pin_tuner_pulse(enable, width, interval);
    pin_commit(enable, what);
    first = enable + FRAME_CLOCKS * ((longint'(1) << avg_log2) - 1) + PIN_DECIDE;
    pin_decide(first, (error > 0) ? 1 : -1);
  endtask

  // First clock that can start on the window whose first frame is the first
  // forward frame (clocks 4m + 36) after the clock given
  function automatic longint pin_window_after(input longint clock, input int avg_log2);
    longint frame;
    frame = clock + 1 + (FRAME_CLOCKS - (clock + 1) % FRAME_CLOCKS) % FRAME_CLOCKS;
    return frame + FRAME_CLOCKS * ((longint'(1) << avg_log2) - 1) + PIN_DECIDE;
  endfunction

  // The interlock falls so that start `index` falls in the trip clock L (the
  // clock that ends with the latch edge, start edge + 2), or in L + 1 with
  // after_trip. The one in L shows from L + 1 at its full width, and the one
  // in L + 1 never starts. The channel is tripped from L + 1 to the re-arm
  // clock R, and the next window starts with the first forward frame after R.
  task automatic pin_trip_case(input int avg_log2, input int error, input int width, input int interval,
                               input int index, input bit after_trip, input int rearm_phase);
    longint enable;
    longint first;
    longint start;
    longint trip_clock;
    longint trip_time;
    longint rearm;
    longint resumed;
    longint done;
    int gap;
    bit up;
    bit turn;
    bit pinned_turn;
    bit resumed_turn;
    string what;

    up = error > 0;
    turn = up != pin_direction;
    gap = pin_gap_of(width, interval);
    pinned_turn = turn && index == 0;
    what = $sformatf("trip, 2^%0d frames, error %0d, width %0d, interval %0d, %s %0d in clock L%s, R at phase %0d",
                     avg_log2, error, width, interval, pinned_turn ? "direction change" : "start", index,
                     after_trip ? " + 1" : "", rearm_phase);
    pin_enable(avg_log2, error, width, interval, what, enable, first);
    start = first + longint'(index) * gap;
    trip_clock = after_trip ? start - 1 : start;

    // Trip, then re-arm
    drop_interlock(PIN_CHANNEL, trip_clock - 2, $urandom_range(12499, 1));
    wait_clock(trip_clock + 12);
    interlocks.close_chain(PIN_CHANNEL, $urandom_range(12499, 1));
    read_trip_time(PIN_CHANNEL, trip_time);
    check(trip_time == trip_clock, $sformatf("%s: TRIP_TIME %0d, planned trip clock %0d", what, trip_time, trip_clock));
    expect_cause(PIN_CHANNEL, CAUSE_INTERLOCK, CAUSE_INTERLOCK, what);
    rearm = trip_clock + 32;
    while (rearm % FRAME_CLOCKS != rearm_phase) rearm++;
    ops_write_at(chan_addr(PIN_CHANNEL, REG_REARM), 32'h1 << REARM_BIT, rearm - 1, what);
    pin_stop(trip_clock + 1, rearm);
    resumed = pin_window_after(rearm, avg_log2);
    pin_decide(resumed, up ? 1 : -1);
    resumed_turn = pinned_turn && after_trip;
    expect_tripped(PIN_CHANNEL, 1'b0, {what, ", re-armed"});
    pin_disable(resumed + (resumed_turn ? gap : 0) + 2 * gap + 8, what);

    if (after_trip) begin
      pin_expect_quiet(trip_clock + 2, resumed, what);
    end else begin
      pin_expect_start(trip_clock + 1, pinned_turn, up, width, {what, ", started in the trip clock"});
      pin_expect_quiet(trip_clock + 2, resumed, what);
    end
    pin_expect_start(resumed + 1, resumed_turn, up, width, {what, ", first start after the re-arm"});
    note($sformatf("%s: enabled from clock %0d, trip clock %0d, re-armed in %0d, first start after it in %0d, %s", what,
                   enable, trip_clock, rearm, resumed, pin_pulse_text(pin_next_rise(rearm, clock_count - 1))));
    pin_compare(what);
    pin_read_steps(what);
    pin_direction = up;
  endtask

  // TUNER_MIN_AMP above the held amplitude lands at boundary S. Clock S is the
  // first to fail the amplitude test, so starts stop from S + 1, and a start
  // in the copy clock S - 1 or in S itself shows from the next clock at its
  // full width. TUNER_MIN_AMP equal to the amplitude lands at boundary A, and
  // the next window starts with the forward frame of clock A, the first that
  // is not below it.
  task automatic pin_amp_case(input int avg_log2, input int error, input int width, input int interval,
                              input bit in_copy);
    longint enable;
    longint first;
    longint stop;
    longint restore;
    longint resumed;
    longint start;
    int gap;
    int index;
    bit up;
    bit turn;
    string what;

    up = error > 0;
    turn = up != pin_direction;
    gap = pin_gap_of(width, interval);
    what = $sformatf("TUNER_MIN_AMP, 2^%0d frames, error %0d, width %0d, interval %0d, %s", avg_log2, error, width,
                     interval, in_copy ? "a start in the copy clock" : "a start in the landing clock");
    pin_enable(avg_log2, error, width, interval, what, enable, first);
    stop = -1;
    for (longint boundary = pin_boundary(enable + PIN_LEAD); stop < 0 && boundary < enable + 64 * SLOT_CLOCKS;
         boundary += SLOT_CLOCKS) begin
      start = in_copy ? boundary - 1 : boundary;
      if (start >= first && (start - first) % gap == 0) stop = boundary;
    end
    check(stop > 0, $sformatf("%s: no boundary meets a start", what));
    index = int'((start - first) / gap);

    pin_write(REG_TUNER_MIN_AMP, 32'(pin_amp + 1), what);
    pin_stop(stop + 1, PIN_OPEN);
    pin_commit(stop, {what, ", above the amplitude"});
    pin_write(REG_TUNER_MIN_AMP, 32'(pin_amp), what);
    restore = pin_boundary(clock_count + PIN_LEAD);
    pin_stop_end(restore);
    pin_commit(restore, {what, ", at the amplitude"});
    resumed = restore + FRAME_CLOCKS * ((longint'(1) << avg_log2) - 1) + PIN_DECIDE;
    pin_decide(resumed, up ? 1 : -1);
    pin_disable(resumed + 2 * gap + 8, what);

    if (in_copy) begin
      pin_expect_start(stop, turn && index == 0, up, width, {what, ", started in the copy clock"});
      pin_expect_quiet(stop + 1, resumed, what);
    end else begin
      pin_expect_start(stop + 1, turn && index == 0, up, width, {what, ", started in the landing clock"});
      pin_expect_quiet(stop + 2, resumed, what);
    end
    pin_expect_start(resumed + 1, 1'b0, up, width, {what, ", first start at the amplitude"});
    note($sformatf("%s: enabled from clock %0d, start %0d in clock %0d, stop from %0d to %0d, then %s", what, enable,
                   index, start, stop + 1, restore, pin_pulse_text(pin_next_rise(stop + 2, clock_count - 1))));
    pin_compare(what);
    pin_read_steps(what);
    pin_direction = up;
  endtask

  task automatic test_tuner_trip_start();
    pin_hold_setup();
    pin_trip_case(0, -2000, 3, 10, 2, 1'b0, 3);
    pin_trip_case(1, -2000, 2, 7, 3, 1'b1, 0);
    pin_trip_case(0, 2000, 4, 9, 0, 1'b0, 1);
    pin_trip_case(2, -1500, 1, 5, 0, 1'b1, 2);
    pin_trip_case(0, 1800, 6, 6, 0, 1'b0, 0);
    pin_trip_case(3, 1800, 0, 0, 4, 1'b1, 3);
    pin_trip_case(1, 2000, 5, 13, 1, 1'b0, 2);
    pin_trip_case(0, 900, 2, 3, 5, 1'b1, 1);
    pin_amp_case(0, -2000, 3, 7, 1'b1);
    pin_amp_case(1, -2000, 2, 9, 1'b0);
    pin_amp_case(0, 2000, 5, 11, 1'b1);
    pin_amp_case(2, 1200, 1, 7, 1'b0);
    pin_finish("tuner-trip-start");
  endtask

  // 3. FEEDFORWARD STOP
  // Inputs at zero and zero loop gains, so the I/Q drive of a frame is the
  // table value exactly, and no synthesizer word, so the channel phase is
  // floor(a 2^48 / q). The ratio 1/8 with alignment a holds the carrier at
  // a / 8 turn, where the words of I alone, of I and Q and of neither differ.
  // Loop frame m takes T_I in clock 4m + 24 and T_Q in clock 4m + 26, and a
  // component taken in or after the clock that sees the stop is not added.
  localparam int PIN_FF_DELAY = 2;
  localparam int PIN_FF_LOW = 20000;   // drive LSB, smallest table component
  localparam int PIN_FF_HIGH = 90000;  // largest, so that no DAC word saturates
  localparam real PIN_FF_TOLERANCE = 2.0;  // DAC LSB: sine and cosine 2 LSB off, and the rounding

  longint pin_ff_i[];  // drive LSB of each entry
  longint pin_ff_q[];
  int     pin_ff_align;
  int     pin_ff_pulses;

  function automatic longint pin_ff_component();
    longint magnitude;
    magnitude = longint'(PIN_FF_LOW) + longint'($urandom_range(PIN_FF_HIGH - PIN_FF_LOW, 0));
    return ($urandom_range(1, 0) == 1) ? magnitude : -magnitude;
  endfunction

  task automatic pin_ff_table(input int length, input string what);
    pin_ff_i = new[length];
    pin_ff_q = new[length];
    for (int k = 0; k < length; k++) begin
      pin_ff_i[k] = pin_ff_component();
      pin_ff_q[k] = pin_ff_component();
      ff_host_write_entry(PIN_CHANNEL, k, pin_ff_i[k] * FF_HOST_UNIT, pin_ff_q[k] * FF_HOST_UNIT, what);
    end
  endtask

  task automatic pin_ff_carrier(input int align, input string what);
    logic [31:0] value;
    write_chan(PIN_CHANNEL, REG_RATIO, ratio_word(1, 8, align));
    commit_and_wait(32'h1 << (COMMIT_CHAN_BIT + PIN_CHANNEL), 400);
    read_chan(PIN_CHANNEL, REG_CH_STATUS, value);
    check(!value[CH_STATUS_RATIO_REFUSED], $sformatf("%s: ratio 1/8 with alignment %0d refused", what, align));
    pin_ff_align = align;
  endtask

  function automatic real pin_ff_word(input longint value_i, input longint value_q);
    real angle;
    angle = 2.0 * PI * real'(pin_ff_align) / 8.0;
    return (real'(value_i) * $cos(angle) - real'(value_q) * $sin(angle)) * 131071.0 / 524288.0;
  endfunction

  // Every DAC word of the pulse, from before pulse frame 0 to after its tail,
  // with the stop seen in clock stop (-1 for none)
  task automatic pin_ff_check_dac(input longint accept, input ff_bank_t cfg, input longint stop, input longint cut,
                                  input string what);
    longint m0;
    longint m;
    longint f;
    longint k;
    longint delay;
    longint play;
    longint value_i;
    longint value_q;
    longint first_edge;
    longint last_edge;
    real expected;
    real seen;
    real other;
    int bad;
    int full;
    int alone;
    string shown;

    m0 = ff_frame0(accept);
    delay = longint'(cfg.delay);
    play = longint'(cfg.length) << cfg.entry_log2;
    first_edge = ff_dac_edge(m0) - 8;
    last_edge = ff_dac_edge(m0 + ff_pulse_frames(cfg)) + 8;
    wait_clock(last_edge + 2);
    bad = 0;
    full = 0;
    alone = 0;
    for (longint e = first_edge; e <= last_edge; e++) begin
      if (!dac_log[PIN_CHANNEL].exists(e)) begin
        check(1'b0, $sformatf("%s: no DAC record at edge %0d", what, e));
        return;
      end
      m = ff_dac_frame(e);
      f = m - m0;
      value_i = 0;
      value_q = 0;
      if (f >= delay && f < delay + play) begin
        k = (f - delay) >> cfg.entry_log2;
        if (stop < 0 || 4 * m + 24 < stop) value_i = pin_ff_i[k];
        if (stop < 0 || 4 * m + 26 < stop) value_q = pin_ff_q[k];
      end
      if (e == ff_dac_edge(m)) begin
        if (value_i != 0 && value_q != 0) full++;
        if (value_i != 0 && value_q == 0) alone++;
      end
      expected = pin_ff_word(value_i, value_q);
      for (int s = 0; s < 2; s++) begin
        seen = real'((s == 0) ? dac_log[PIN_CHANNEL][e].s0 : dac_log[PIN_CHANNEL][e].s1);
        if (abs_real(seen - expected) > PIN_FF_TOLERANCE) begin
          if (bad < 4) begin
            note($sformatf("%s: DAC edge %0d (pulse frame %0d) sample %0d is %0.0f, expected %0.1f", what, e, f, s,
                           seen, expected));
          end
          bad++;
        end
      end
    end
    check(bad == 0, $sformatf("%s: %0d DAC samples off between edges %0d and %0d", what, bad, first_edge, last_edge));

    // The cut frame, against the words of the other outcomes
    if (cut >= 0) begin
      m = m0 + delay + cut;
      k = cut >> cfg.entry_log2;
      value_i = (4 * m + 24 < stop) ? pin_ff_i[k] : 0;
      value_q = (4 * m + 26 < stop) ? pin_ff_q[k] : 0;
      expected = pin_ff_word(value_i, value_q);
      seen = real'(dac_log[PIN_CHANNEL][ff_dac_edge(m)].s0);
      shown = (value_q != 0) ? "I and Q" : (value_i != 0) ? "I alone" : "neither";
      other = pin_ff_word(pin_ff_i[k], 0);
      check(abs_real(seen - expected) <= PIN_FF_TOLERANCE,
            $sformatf({"%s: stop in clock %0d = 4m + %0d of frame m = %0d: expected %s (DAC %0.1f), seen %0.0f, ",
                       "where I and Q give %0.1f, I alone %0.1f and neither 0"}, what, stop, stop - 4 * m, m, shown,
                      expected, seen, pin_ff_word(pin_ff_i[k], pin_ff_q[k]), other));
    end
    note($sformatf("%s: accepted in clock %0d, DAC edges %0d to %0d, %0d frames with I and Q, %0d with I alone", what,
                   accept, first_edge, last_edge, full, alone));
  endtask

  task automatic pin_ff_whole(input ff_bank_t cfg, input string what);
    longint accept;
    ff_host_clear_events(PIN_CHANNEL);
    ff_host_soft_trigger(accept);
    pin_ff_pulses++;
    wait_clock(ff_host_end_clock(accept, cfg) + 16);
    ff_host_expect_state(PIN_CHANNEL, FF_IDLE, 1'b0, 1'b0, 1'b0, what);
    ff_host_expect_cause(PIN_CHANNEL, 32'h0, what);
    ff_host_expect_events(PIN_CHANNEL, 1'b0, 1'b0, 1'b0, what);
    ff_host_expect_count(PIN_CHANNEL, pin_ff_pulses, 0, what);
    pin_ff_check_dac(accept, cfg, -1, -1, what);
  endtask

  // The FF_CMD write completes in the clock before the command clock, which
  // sees the stop. The clear then runs, so the table is written again.
  task automatic pin_ff_clear_case(input ff_bank_t cfg, input int cut, input int phase);
    longint accept;
    longint m;
    longint stop;
    string what;
    what = $sformatf("clear in clock 4m + %0d of pulse frame %0d, %0d frames per entry, carrier at %0d/8 turn",
                     24 + phase, cfg.delay + cut, 1 << cfg.entry_log2, pin_ff_align);
    ff_host_clear_events(PIN_CHANNEL);
    ff_host_soft_trigger(accept);
    pin_ff_pulses++;
    m = ff_frame0(accept) + longint'(cfg.delay) + cut;
    stop = 4 * m + 24 + phase;
    ff_host_write_at(chan_addr(PIN_CHANNEL, REG_FF_CMD), 32'h1 << FF_CMD_CLEAR, stop - 1, what);
    ff_host_state_at(PIN_CHANNEL, stop + 1, FF_IDLE, 1'b0, 1'b0, 1'b1, what);
    wait_clock(ff_host_end_clock(accept, cfg) + 16);
    ff_host_expect_cause(PIN_CHANNEL, 32'h1 << FF_CAUSE_CLEAR, what);
    ff_host_expect_events(PIN_CHANNEL, 1'b0, 1'b1, 1'b0, what);
    ff_host_expect_count(PIN_CHANNEL, pin_ff_pulses, 0, what);
    pin_ff_check_dac(accept, cfg, stop, cut, what);
    ff_host_wait_idle(stop, what);
    pin_ff_table(cfg.length, what);
  endtask

  // The bank without enable is first shown in boundary clock B, which is
  // clock 4m + 24 of frame m = B / 4 - 6, so a disable always drops both
  // components of that frame. The trigger is placed so that m is the given
  // pulse frame, and with several frames per entry the cut frame takes each
  // place in its entry. FF_STATE is read in B - 1 and B + 1, or in B and B + 2.
  task automatic pin_ff_disable_case(input ff_bank_t cfg, input int cut, input int accept_phase, input bit late_reads);
    longint boundary;
    longint accept;
    longint m;
    longint m0;
    longint read_clock;
    string what;
    what = $sformatf("disable at pulse frame %0d (place %0d of its entry), %0d frames per entry, carrier at %0d/8 turn",
                     cfg.delay + cut, cut % (1 << cfg.entry_log2), 1 << cfg.entry_log2, pin_ff_align);
    ff_host_clear_events(PIN_CHANNEL);
    ff_host_write_reg(chan_addr(PIN_CHANNEL, REG_FF_CTRL), 32'h0, what);
    boundary = pin_boundary(clock_count + 4 * (longint'(cfg.delay) + cut) + 64);
    m = boundary / 4 - 6;
    m0 = m - longint'(cfg.delay) - cut;
    accept = 4 * m0 + 17 + accept_phase;
    check(ff_frame0(accept) == m0 && 4 * m + 24 == boundary,
          $sformatf("%s: trigger in clock %0d for frame %0d", what, accept, m0));
    ff_host_write_at(global_addr(REG_FF_TRIGGER), 32'h1 << FF_TRIGGER_BIT, accept - 2, what);
    pin_ff_pulses++;
    ff_host_write_at(global_addr(REG_COMMIT), 32'h1 << (COMMIT_CHAN_BIT + PIN_CHANNEL), boundary - 4, what);
    for (int r = 0; r < 2; r++) begin
      read_clock = boundary - (late_reads ? 0 : 1) + 2 * r;
      ff_host_state_at(PIN_CHANNEL, read_clock, (read_clock <= boundary) ? FF_PLAY : FF_IDLE, 1'b0, 1'b0, 1'b0, what);
    end
    wait_clock(ff_host_end_clock(accept, cfg) + 16);
    ff_host_expect_cause(PIN_CHANNEL, 32'h1 << FF_CAUSE_DISABLE, what);
    ff_host_expect_events(PIN_CHANNEL, 1'b0, 1'b1, 1'b0, what);
    ff_host_expect_count(PIN_CHANNEL, pin_ff_pulses, 0, what);
    pin_ff_check_dac(accept, cfg, boundary, cut, what);
    ff_host_write_reg(chan_addr(PIN_CHANNEL, REG_FF_CTRL), 32'h1 << FF_CTRL_ENABLE, what);
    commit_and_wait(32'h1 << (COMMIT_CHAN_BIT + PIN_CHANNEL), 400);
  endtask

  task automatic test_ff_stop_phase();
    ff_bank_t cfg;

    ff_host_start();
    pin_ff_pulses = 0;

    // One frame per entry, carrier at 1/8 turn
    pin_ff_carrier(1, "eighth turn");
    cfg = ff_host_config(1'b1, 1'b0, 1'b0, 0, 24, PIN_FF_DELAY, 0, 0);
    ff_host_apply(PIN_CHANNEL, cfg, "one frame per entry");
    pin_ff_table(cfg.length, "one frame per entry");
    pin_ff_whole(cfg, "whole pulse, one frame per entry");
    for (int phase = 0; phase < 4; phase++) pin_ff_clear_case(cfg, 6 + 3 * phase, phase);
    pin_ff_disable_case(cfg, 10, 1, 1'b0);
    pin_ff_whole(cfg, "whole pulse after the disable");

    // Four frames per entry, carrier at 3/8 turn
    pin_ff_carrier(3, "three eighths of a turn");
    cfg = ff_host_config(1'b1, 1'b0, 1'b0, 2, 12, PIN_FF_DELAY, 0, 0);
    ff_host_apply(PIN_CHANNEL, cfg, "four frames per entry");
    pin_ff_whole(cfg, "whole pulse, four frames per entry");
    for (int phase = 0; phase < 4; phase++) pin_ff_clear_case(cfg, 16 + 4 * phase + (phase + 1) % 4, phase);
    for (int place = 0; place < 4; place++) pin_ff_disable_case(cfg, 20 + place, place, place % 2);
    pin_ff_whole(cfg, "whole pulse after the disables");
  endtask

  // 4. PULSE TRIGGER PERIOD
  // Every channel in pulsed operation. The first trigger is accepted in clock
  // t1 at each frame phase, and the second comes 4 N - 4 to 4 N clocks later
  // in accepting-clock terms. One 4 (N - 1) clocks or less after t1 is
  // refused and one 4 N or more after it is accepted. Between the two, the
  // pulse timing decides: the running pulse is idle from clock E + 1, with
  // E = S0 + 4 sum(d) - 1, S0 = b + 4 D + 5 and b the first clock at or after
  // t1 with frame phase 0. PULSE_STATE of one channel is read in t2 + 1, and
  // in t2 - 1 when the second trigger comes from the input.
  localparam int PIN_PERIOD_LEAD = 24;

  int pin_period_delay;
  int pin_period_durations[$];
  bit pin_period_half;
  int pin_period_count;
  int pin_period_cases;

  function automatic pulse_table_t pin_period_table(input int durations[$]);
    pulse_table_t segments;
    foreach (durations[k]) begin
      segments.push_back(pulse_segment(20000 + 3000 * k, 40000 * k, 0, 0, durations[k], 1'b0, 1'b0,
                                       k == durations.size() - 1));
    end
    return segments;
  endfunction

  function automatic int pin_period_frames();
    int frames;
    frames = 0;
    foreach (pin_period_durations[k]) frames += pin_period_durations[k];
    return frames;
  endfunction

  function automatic longint pin_period_s0(input longint t);
    longint b;
    b = t + (FRAME_CLOCKS - t % FRAME_CLOCKS) % FRAME_CLOCKS;
    return b + FRAME_CLOCKS * pin_period_delay + 5;
  endfunction

  function automatic longint pin_period_end(input longint t);
    return pin_period_s0(t) + FRAME_CLOCKS * pin_period_frames() - 1;
  endfunction

  // PULSE_STATE in a clock after the accepting clock t of a pulse
  function automatic logic [31:0] pin_period_state(input longint t, input longint clock);
    longint segment_start;
    segment_start = pin_period_s0(t);
    if (clock < segment_start) return pulse_state_word(PULSE_DELAY, 0, pin_period_half, 1'b1, 1'b0, 1'b0);
    foreach (pin_period_durations[k]) begin
      segment_start += FRAME_CLOCKS * pin_period_durations[k];
      if (clock < segment_start) return pulse_state_word(PULSE_SEGMENT, k, pin_period_half, 1'b1, 1'b0, 1'b0);
    end
    return pulse_state_word(PULSE_IDLE, pin_period_durations.size() - 1, pin_period_half, 1'b1, 1'b0, 1'b0);
  endfunction

  // The first configuration fills half 1 and swaps it in with the first
  // trigger. Each later one fills the other half, commands the swap and
  // commits the new PULSE_DELAY, so its first trigger swaps.
  task automatic pin_period_config(input int delay, input int durations[$], input bit first, input string what);
    longint command;
    if (first) begin
      pulse_open_start(1'b0, delay, pin_period_table(durations), what);
      pin_period_half = 1'b1;
    end else begin
      pin_period_half = !pin_period_half;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        pulse_write_table(ch, pin_period_half, pin_period_table(durations), what);
        pulse_swap(ch, command);
        pulse_write_bank(ch, 1'b1, 1'b0, delay);
      end
      commit_and_wait(pulse_commit_bits(pulse_all_channels()), 60);
    end
    pin_period_delay = delay;
    pin_period_durations = durations;
  endtask

  task automatic pin_period_case(input int phase, input int offset, input bit input_first);
    logic [31:0] early;
    logic [31:0] late;
    logic [31:0] expected;
    logic [17:0] state_addr;
    longint t1;
    longint t2;
    longint e1;
    longint last;
    int frames;
    int observer;
    bit accepted;
    string what;

    frames = pin_period_delay + pin_period_frames() + 2;
    t1 = clock_count + PIN_PERIOD_LEAD;
    while (t1 % FRAME_CLOCKS != phase) t1++;
    t2 = t1 + 4 * frames + offset;
    e1 = pin_period_end(t1);
    accepted = (offset <= -4) ? 1'b0 : (offset >= 0) ? 1'b1 : t2 >= e1 + 1;
    check(accepted == (t2 >= e1 + 1),
          $sformatf("pulse timing gives clock %0d as the last of a pulse accepted in %0d, period %0d frames", e1, t1,
                    frames));
    observer = pin_period_cases % NUM_CHANNELS;
    state_addr = chan_addr(observer, REG_PULSE_STATE);
    what = $sformatf("N = %0d (PULSE_DELAY %0d), first trigger at phase %0d, second 4 N %s %0d clocks after, %s first",
                     frames, pin_period_delay, phase, (offset < 0) ? "-" : "+", (offset < 0) ? -offset : offset,
                     input_first ? "input" : "software");

    if (input_first) begin
      fork
        ff_trigger_pulse(t1 - PULSE_INPUT_TO_ACCEPT, 2);
      join_none
      ops_write_at(global_addr(REG_FF_TRIGGER), 32'h1 << FF_TRIGGER_BIT, t2 - 2, what);
      pulse_read_at(state_addr, t2 + 1, late);
    end else begin
      ops_write_at(global_addr(REG_FF_TRIGGER), 32'h1 << FF_TRIGGER_BIT, t1 - 2, what);
      fork
        ff_trigger_pulse(t2 - PULSE_INPUT_TO_ACCEPT, 2);
      join_none
      pulse_read_pair(state_addr, t2 - 1, early, late);
      expected = pin_period_state(t1, t2 - 1);
      check(early === expected, $sformatf("%s: channel %0d PULSE_STATE %h in clock %0d, expected %h (E = %0d)", what,
                                          observer, early, t2 - 1, expected, e1));
    end
    expected = accepted ? pin_period_state(t2, t2 + 1) : pin_period_state(t1, t2 + 1);
    check(late === expected,
          $sformatf("%s: second trigger %s in clock %0d (E = %0d), channel %0d PULSE_STATE %h in %0d, expected %h", what,
                    accepted ? "accepted" : "refused", t2, e1, observer, late, t2 + 1, expected));

    last = accepted ? pin_period_end(t2) : e1;
    wait_clock(last + 8);
    pin_period_count += accepted ? 2 : 1;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      pulse_expect_count(ch, pin_period_count, what);
      pulse_expect_events(ch, 1'b1, 1'b0, !accepted, what);
      pulse_expect_state(ch, pin_period_state(accepted ? t2 : t1, last + 1), what);
      pulse_clear_events(ch);
    end
    pin_period_cases++;
  endtask

  task automatic pin_period_sweep(input string what);
    for (int phase = 0; phase < 4; phase++) begin
      for (int offset = -4; offset <= 0; offset++) pin_period_case(phase, offset, (phase + offset) % 2 == 0);
    end
    note($sformatf("%s: %0d cases so far, PULSE_COUNT %0d", what, pin_period_cases, pin_period_count));
  endtask

  task automatic test_pulse_period_phase();
    pin_period_count = 0;
    pin_period_cases = 0;
    pin_period_config(1, '{3, 2}, 1'b1, "segments of 3 and 2 frames, PULSE_DELAY 1");
    pin_period_sweep("N = 8");
    pin_period_config(0, '{1}, 1'b0, "one segment of 1 frame, PULSE_DELAY 0");
    pin_period_sweep("N = 3");
    pin_period_config(5, '{2, 1, 1}, 1'b0, "segments of 2, 1 and 1 frames, PULSE_DELAY 5");
    pin_period_sweep("N = 11");
  endtask
