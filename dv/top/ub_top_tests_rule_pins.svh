  // CLOCK BUDGETS
  function automatic bit rule_pins_budget(input string name, output longint clocks);
    clocks = 0;
    case (name)
      "tuner-amp-start":    clocks = 5000;
      "ratio-load-edge":    clocks = 14000;
      "ramp-first-step":    clocks = 1000;
      "ratio-refused-edge": clocks = 3000;
      "vs-ff-disabled":     clocks = 5500;
      "pll-freq-read":      clocks = 12000;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic run_rule_pins_test(input string name, output bit known);
    known = 1'b1;
    case (name)
      "tuner-amp-start":    test_pin_tuner_amp();
      "ratio-load-edge":    test_pin_ratio_load();
      "ramp-first-step":    test_pin_ramp();
      "ratio-refused-edge": test_pin_ratio_refused();
      "vs-ff-disabled":     test_pin_ff_follower();
      "pll-freq-read":      test_pin_pll_freq();
      default: known = 1'b0;
    endcase
  endtask

  // COMMON
  int unsigned rule_checks_at_start;
  int          rule_late;  // planned accesses that completed in another clock

  task automatic rule_start();
    rule_checks_at_start = check_count;
    rule_late = 0;
  endtask

  task automatic rule_finish(input string name);
    check(rule_late == 0, $sformatf("%s: every planned access completed in its clock (%0d late)", name, rule_late));
    note($sformatf("%s: %0d checks", name, check_count - rule_checks_at_start));
  endtask

  task automatic rule_read_at(input logic [17:0] addr, input longint clock, output logic [31:0] value,
                             input string what);
    longint done;
    commit_edge_wait_setup(clock);
    timed_read(addr, value, done);
    if (done != clock) begin
      rule_late++;
      note($sformatf("%s: read of %h planned for clock %0d completed in clock %0d", what, addr, clock, done));
    end
  endtask

  task automatic rule_write_at(input logic [17:0] addr, input logic [31:0] data, input longint clock,
                              input string what);
    longint done;
    commit_edge_wait_setup(clock);
    timed_write(addr, data, done);
    if (done != clock) begin
      rule_late++;
      note($sformatf("%s: write of %h planned for clock %0d completed in clock %0d", what, addr, clock, done));
    end
  endtask

  // TUNER AMPLITUDE STOP
  // The held inputs of the tuner-pulse tests fix the phases of the last
  // channel. With no frequency word and one cavity tap, a frame's amplitude is
  // the held amplitude times the CIC share of its samples that carry the word,
  // so switching the word off and on places every frame against TUNER_MIN_AMP.
  localparam int  RULE_AMP_CAVITY_CLOCK = 34;
  localparam int  RULE_AMP_FRAME_LAG = 2;   // cavity output clock to the first clock it stops
  localparam int  RULE_AMP_COMMIT_LAG = 1;  // landing clock to the first clock it stops
  localparam real RULE_AMP_RUN = 0.83;     // TUNER_MIN_AMP against the held amplitude
  localparam real RULE_AMP_HIGH = 1.25;
  localparam real RULE_AMP_MARGIN = 0.02;  // least distance of a frame's amplitude from a threshold
  localparam int  RULE_AMP_READS = 8;

  real    rule_amp_full;
  int     rule_amp_run;
  int     rule_amp_high;
  longint rule_word_edge[$];  // the held cavity word is off or on from these edges
  bit     rule_word_on[$];
  longint rule_min_landing[$];
  int     rule_min_landed[$];
  bit     rule_direction;     // tuner_dir_o at the start of a case

  // Coefficient of z^-k in (1 + z^-1 + ... + z^-7)^3
  function automatic int rule_cic_tap(input int k);
    int count;
    count = 0;
    for (int a = 0; a < 8; a++) begin
      for (int b = 0; b < 8; b++) if (k - a - b >= 0 && k - a - b < 8) count++;
    end
    return count;
  endfunction

  function automatic bit rule_word_on_at(input longint at_edge);
    bit on;
    on = 1'b1;
    foreach (rule_word_edge[i]) if (rule_word_edge[i] <= at_edge) on = rule_word_on[i];
    return on;
  endfunction

  // Cavity amplitude of frame m, sample n in the ADC word of edge n / 2
  function automatic real rule_frame_amp(input longint m);
    real share;
    longint n;
    share = 0.0;
    for (int k = 0; k < 22; k++) begin
      n = 8 * m + 7 - k;
      if (rule_word_on_at(n / 2)) share += real'(rule_cic_tap(k)) / 512.0;
    end
    return share * rule_amp_full;
  endfunction

  function automatic int rule_min_active(input longint clock);
    for (int i = rule_min_landing.size() - 1; i > 0; i--) if (rule_min_landing[i] <= clock) return rule_min_landed[i];
    return rule_min_landed[0];
  endfunction

  // Clock t fails the amplitude test: the latest cavity frame, whose output
  // came in an earlier clock, is below the TUNER_MIN_AMP of clock t
  function automatic bit rule_amp_fails(input longint t);
    if (t - 1 < RULE_AMP_CAVITY_CLOCK) return 1'b0;
    return rule_frame_amp((t - 1 - RULE_AMP_CAVITY_CLOCK) / FRAME_CLOCKS) < real'(rule_min_active(t));
  endfunction

  // Least distance of a frame's amplitude from its threshold, over the held amplitude
  function automatic real rule_amp_closest(input longint first, input longint last);
    real closest;
    real amp;
    longint t;
    closest = 1.0e9;
    for (t = first; t <= last; t++) begin
      if (t < RULE_AMP_CAVITY_CLOCK || (t - RULE_AMP_CAVITY_CLOCK) % FRAME_CLOCKS != 0) continue;
      amp = rule_frame_amp((t - RULE_AMP_CAVITY_CLOCK) / FRAME_CLOCKS);
      closest = min_real(closest, abs_real(amp - real'(rule_min_active(t))));
    end
    return closest / rule_amp_full;
  endfunction

  task automatic rule_word_at(input longint at_edge, input bit on);
    wait_clock(at_edge - 1);
    @(posedge clk);
    #1;
    adc_force_word[1+2*STEPPER_CHANNEL] = on ? {16'(EDGE_CAV_WORD), 16'(EDGE_CAV_WORD)} : '0;
  endtask

  task automatic rule_word_later(input longint at_edge, input bit on, input string what);
    check(clock_count < at_edge - 2, $sformatf("%s: cavity word change at edge %0d planned in clock %0d", what, at_edge,
                                            clock_count));
    rule_word_edge.push_back(at_edge);
    rule_word_on.push_back(on);
    fork
      rule_word_at(at_edge, on);
    join_none
  endtask

  // TUNER_MIN_AMP with the stepper bank
  task automatic rule_tuner_commit(input longint boundary, input int min_amp, input string what);
    if (min_amp != rule_min_landed[$]) stepper_write(REG_TUNER_MIN_AMP, 32'(min_amp), what);
    stepper_commit(boundary, what);
    rule_min_landing.push_back(boundary);
    rule_min_landed.push_back(min_amp);
  endtask

  // SPECIFICATION MODEL WITH THE STOP
  // From a clock with the tuner disabled and no pulse running. Clock t gives
  // the values shown in t + 1.
  logic   rule_expect_step[longint];
  logic   rule_expect_dir[longint];
  longint rule_expect_rise[$];
  int     rule_expect_width[$];
  longint rule_expect_turn[$];

  function automatic void rule_tuner_model(input longint first, input longint last, input bit direction);
    stepper_bank_t bank;
    stepper_bank_t previous;
    longint due_clock[$];
    int     due_value[$];
    longint sum;
    longint average;
    longint last_start;
    longint high_until;
    int count;
    int window_log2;
    int window_deadband;
    int decision;
    int last_gap;
    bit low;
    bit stopped;
    bit cleared;
    bit dir;

    rule_expect_step.delete();
    rule_expect_dir.delete();
    rule_expect_rise.delete();
    rule_expect_width.delete();
    rule_expect_turn.delete();
    count = 0;
    sum = 0;
    window_log2 = 0;
    window_deadband = 0;
    decision = 0;
    last_start = -1;
    last_gap = 0;
    high_until = -1;
    dir = direction;
    rule_expect_step[first] = 1'b0;
    rule_expect_dir[first] = dir;

    for (longint t = first; t < last; t++) begin
      bank = stepper_active(t);
      previous = stepper_active(t - 1);
      low = rule_amp_fails(t);
      stopped = rule_amp_fails(t - 1);

      // Enable low or a mode change shown in this clock
      cleared = !bank.enable || bank.mode != previous.mode;
      if (cleared) begin
        count = 0;
        sum = 0;
        decision = 0;
        due_clock.delete();
        due_value.delete();
      end
      while (due_clock.size() > 0 && due_clock[0] <= t) begin
        decision = due_value.pop_front();
        void'(due_clock.pop_front());
      end

      // Pulse or direction change
      if (!cleared && !stopped && decision != 0 && (last_start < 0 || t - last_start >= last_gap)) begin
        if ((decision > 0) != dir) begin
          dir = decision > 0;
          rule_expect_turn.push_back(t + 1);
        end else begin
          high_until = t + stepper_width(bank);
          rule_expect_rise.push_back(t + 1);
          rule_expect_width.push_back(stepper_width(bank));
        end
        last_start = t;
        last_gap = stepper_gap(bank);
      end

      // Forward frame, clearing the decision from the next clock
      if (bank.enable && t >= STEPPER_FIRST_FRAME && t % FRAME_CLOCKS == 0) begin
        if (low) begin
          count = 0;
          sum = 0;
          decision = 0;
          due_clock.delete();
          due_value.delete();
        end else begin
          if (count == 0) begin
            window_log2 = bank.avg_log2;
            window_deadband = bank.deadband;
          end
          sum += bank.error;
          count++;
          if (count == (1 << window_log2)) begin
            average = sum >>> window_log2;
            due_clock.push_back(t + STEPPER_DECIDE + 1);
            due_value.push_back((average > window_deadband) ? 1 : (average < -window_deadband) ? -1 : 0);
            count = 0;
            sum = 0;
          end
        end
      end

      rule_expect_step[t+1] = (t + 1 <= high_until);
      rule_expect_dir[t+1] = dir;
    end
  endfunction

  // Expected and seen starts, as the clock that shows them
  function automatic longint rule_model_start(input longint first, input longint last, input bit turn);
    if (turn) begin
      foreach (rule_expect_turn[i]) if (rule_expect_turn[i] >= first && rule_expect_turn[i] <= last) return rule_expect_turn[i];
    end else begin
      foreach (rule_expect_rise[i]) if (rule_expect_rise[i] >= first && rule_expect_rise[i] <= last) return rule_expect_rise[i];
    end
    return -1;
  endfunction

  function automatic longint rule_seen_start(input longint first, input longint last);
    longint rise;
    longint turn;
    rise = stepper_seen_rise(first, last);
    turn = stepper_seen_turn(first, last);
    if (rise < 0) return turn;
    if (turn < 0) return rise;
    return (rise < turn) ? rise : turn;
  endfunction

  function automatic longint rule_model_any(input longint first, input longint last);
    longint rise;
    longint turn;
    rise = rule_model_start(first, last, 1'b0);
    turn = rule_model_start(first, last, 1'b1);
    if (rise < 0) return turn;
    if (turn < 0) return rise;
    return (rise < turn) ? rise : turn;
  endfunction

  task automatic rule_tuner_compare(input longint first, input longint last, input string what);
    longint first_wrong;
    int missing;
    int wrong;
    string seen;
    string expected;
    missing = 0;
    wrong = 0;
    first_wrong = -1;
    for (longint t = first + 1; t <= last; t++) begin
      if (!stepper_seen_step.exists(t)) begin
        missing++;
      end else if (stepper_seen_step[t] !== rule_expect_step[t] || stepper_seen_dir[t] !== rule_expect_dir[t]) begin
        if (wrong == 0) first_wrong = t;
        wrong++;
      end
    end
    check(missing == 0 && wrong == 0,
          $sformatf("%s: tuner_step_o and tuner_dir_o as specified in clocks %0d to %0d (%0d missing, %0d wrong%s)",
                    what, first + 1, last, missing, wrong, (first_wrong < 0) ? "" :
                    $sformatf(", first in clock %0d with %b and %b, expected %b and %b", first_wrong,
                              stepper_seen_step[first_wrong], stepper_seen_dir[first_wrong],
                              rule_expect_step[first_wrong], rule_expect_dir[first_wrong])));
    if (wrong == 0) return;
    seen = "";
    expected = "";
    for (longint t = first + 1; t <= last; t++) begin
      if (stepper_seen_rises(t)) seen = {seen, $sformatf(" %0d/%0d", t, stepper_seen_width(t))};
      if (stepper_seen_turn(t, t) == t) seen = {seen, $sformatf(" dir@%0d", t)};
    end
    foreach (rule_expect_rise[i]) expected = {expected, $sformatf(" %0d/%0d", rule_expect_rise[i], rule_expect_width[i])};
    foreach (rule_expect_turn[i]) expected = {expected, $sformatf(" dir@%0d", rule_expect_turn[i])};
    note($sformatf("%s: pulses as clock/width, seen:%s", what, seen));
    note($sformatf("%s: pulses as clock/width, expected:%s", what, expected));
  endtask

  // CASES
  // The first clock S that the stop holds lies offset clocks after a pulse
  // start or direction change P. Offset 1 lets P show from S at its full
  // width, and offsets 0 and -1 block it. The stop is the cavity word off from
  // edge S - 36, whose frame's output comes in clock S - 2, or TUNER_MIN_AMP
  // raised by a commit whose landing clock is S - 1.
  task automatic rule_amp_case(input bit by_commit, input bit turn, input int offset, input int avg_log2,
                              input int width, input int interval, input int low_frames);
    stepper_bank_t bank;
    longint first;
    longint enable;
    longint reverse;
    longint start;
    longint stop;
    longint restore;
    longint next;
    longint seen;
    longint candidate;
    int error;
    int gap;
    bit planned;
    string what;

    what = $sformatf("%s, %s, stop from clock S = P%s, 2^%0d frames, width %0d, interval %0d",
                     by_commit ? "TUNER_MIN_AMP commit" : "cavity word off",
                     turn ? "direction change in clock P" : "pulse start in clock P",
                     (offset == 0) ? "" : $sformatf(" %s %0d", (offset > 0) ? "+" : "-", (offset > 0) ? offset : -offset),
                     avg_log2, width, interval);
    first = clock_count;
    error = rule_direction ? STEPPER_FAR : -STEPPER_FAR;
    bank = stepper_bank(avg_log2, error, width, interval, stepper_shadow.mode);
    gap = stepper_gap(bank);
    stepper_stage(bank, what);
    enable = stepper_boundary(clock_count + STEPPER_LEAD);
    stepper_commit(enable, what);

    // Start P
    planned = 1'b0;
    start = -1;
    reverse = -1;
    if (!turn) begin
      rule_tuner_model(first, enable + 60 * gap + 400, rule_direction);
      foreach (rule_expect_rise[i]) begin
        candidate = rule_expect_rise[i] - 1;
        if (planned || i == 0 || candidate < clock_count + 60) continue;
        if (by_commit ? ((candidate + offset - RULE_AMP_COMMIT_LAG) % SLOT_CLOCKS == 0
                         && candidate + offset - RULE_AMP_COMMIT_LAG >= enable + SLOT_CLOCKS)
                      : ((candidate + offset - RULE_AMP_FRAME_LAG - RULE_AMP_CAVITY_CLOCK) % FRAME_CLOCKS == 0)) begin
          start = candidate;
          planned = 1'b1;
        end
      end
    end else begin
      bank.error = -error;
      for (int n = 3; n < 40 && !planned; n++) begin
        reverse = enable + SLOT_CLOCKS * n;
        stepper_landing.push_back(reverse);
        stepper_landed.push_back(bank);
        rule_tuner_model(first, reverse + 200, rule_direction);
        candidate = rule_model_start(reverse, reverse + 200, 1'b1) - 1;
        void'(stepper_landing.pop_back());
        void'(stepper_landed.pop_back());
        if (candidate < 0) continue;
        if (by_commit ? ((candidate + offset - RULE_AMP_COMMIT_LAG) % SLOT_CLOCKS == 0
                         && candidate + offset - RULE_AMP_COMMIT_LAG >= reverse + SLOT_CLOCKS)
                      : ((candidate + offset - RULE_AMP_FRAME_LAG - RULE_AMP_CAVITY_CLOCK) % FRAME_CLOCKS == 0)) begin
          start = candidate;
          planned = 1'b1;
        end
      end
    end
    check(planned, $sformatf("%s: no start found for the stop", what));
    if (!planned) return;
    stop = start + offset;

    // Stop and reversal. The word changes are scheduled first, because the
    // reversal's commit waits for its clock.
    if (!by_commit) begin
      restore = stop - RULE_AMP_FRAME_LAG - RULE_AMP_CAVITY_CLOCK + FRAME_CLOCKS * low_frames;
      rule_word_later(stop - RULE_AMP_FRAME_LAG - RULE_AMP_CAVITY_CLOCK, 1'b0, what);
      rule_word_later(restore, 1'b1, what);
    end
    if (turn) begin
      wait_clock(enable);
      stepper_stage(bank, what);
      rule_tuner_commit(reverse, rule_min_landed[$], what);
    end
    if (by_commit) begin
      stepper_stage(bank, what);
      rule_tuner_commit(stop - RULE_AMP_COMMIT_LAG, rule_amp_high, what);
      restore = stop - RULE_AMP_COMMIT_LAG + 2 * SLOT_CLOCKS;
      wait_clock(stop);
      stepper_stage(bank, what);
      rule_tuner_commit(restore, rule_amp_run, what);
    end
    check(rule_amp_closest(first, restore + 200) >= RULE_AMP_MARGIN,
          $sformatf("%s: every frame's amplitude at least %.0f%% from TUNER_MIN_AMP (%.3f)", what,
                    100.0 * RULE_AMP_MARGIN, rule_amp_closest(first, restore + 200)));

    // Restart from a new window
    rule_tuner_model(first, restore + 400, rule_direction);
    next = rule_model_any(stop + 1, restore + 400);
    check(next > restore, $sformatf("%s: the model starts again in clock %0d, after the stop", what, next));
    stepper_disable(next + 2 * gap + 1, what);
    rule_tuner_model(first, clock_count - 1, rule_direction);
    rule_tuner_compare(first, clock_count - 1, what);

    // Around S
    if (offset > 0) begin
      if (turn) begin
        check(stepper_seen_turn(stop, stop) == stop,
              $sformatf("%s: direction change started in clock %0d shows from clock %0d", what, start, stop));
      end else begin
        check(stepper_seen_rises(stop) && stepper_seen_width(stop) == stepper_width(bank),
              $sformatf("%s: pulse started in clock %0d shows from clock %0d at width %0d, seen %s", what, start, stop,
                        stepper_width(bank), stepper_pulse_text(stepper_seen_rise(stop, stop))));
      end
      seen = rule_seen_start(stop + 1, next - 1);
    end else begin
      seen = rule_seen_start(start + 1, next - 1);
    end
    check(seen < 0, $sformatf("%s: %s in clock %0d, none expected from the stop in clock %0d to clock %0d", what,
                              stepper_seen_rises(seen) ? "pulse" : "direction change", seen, stop, next - 1));
    check(rule_seen_start(next, next) == next,
          $sformatf("%s: first start after the stop shows in clock %0d, seen %0d", what, next,
                    rule_seen_start(stop + 1, clock_count - 1)));
    note($sformatf("%s: enabled from clock %0d%s, start P in clock %0d, stop from clock %0d, restored %s %0d, next start shows in clock %0d",
                   what, enable, turn ? $sformatf(", reversed from %0d", reverse) : "", start, stop,
                   by_commit ? "from clock" : "at edge", restore, next));
    rule_direction = tuner_dir[STEPPER_CHANNEL];
  endtask

  task automatic test_pin_tuner_amp();
    logic [31:0] value;
    real amp;
    int ch;

    rule_start();
    ch = STEPPER_CHANNEL;
    rule_min_landing.push_back(0);
    rule_min_landed.push_back(0);
    stepper_setup();

    // Held amplitude and thresholds
    rule_amp_full = 0.0;
    for (int i = 0; i < RULE_AMP_READS; i++) begin
      read_chan(ch, REG_CAV_AMP, value);
      amp = real'(value[17:0]);
      if (i > 0) check(abs_real(amp - rule_amp_full) <= 2.0,
                       $sformatf("channel %0d: CAV_AMP %0.0f, first read %0.0f", ch, amp, rule_amp_full));
      else rule_amp_full = amp;
      wait_clocks(3);
    end
    rule_amp_run = int'(RULE_AMP_RUN * rule_amp_full);
    rule_amp_high = int'(RULE_AMP_HIGH * rule_amp_full);
    note($sformatf("channel %0d: cavity amplitude %0.0f, TUNER_MIN_AMP %0d and %0d", ch, rule_amp_full, rule_amp_run,
                   rule_amp_high));
    stepper_stage(stepper_shadow, "set-up");
    rule_tuner_commit(stepper_boundary(clock_count + STEPPER_LEAD), rule_amp_run, "set-up");
    wait_clock(stepper_landing[$] + 8);
    rule_direction = tuner_dir[ch];

    // Cavity word off
    rule_amp_case(1'b0, 1'b0, 1, 0, 2, 5, 2);
    rule_amp_case(1'b0, 1'b0, 0, 1, 3, 7, 3);
    rule_amp_case(1'b0, 1'b0, -1, 2, 1, 9, 2);
    rule_amp_case(1'b0, 1'b1, 1, 0, 2, 7, 3);
    rule_amp_case(1'b0, 1'b1, 0, 0, 1, 9, 2);
    rule_amp_case(1'b0, 1'b1, -1, 1, 4, 11, 4);

    // TUNER_MIN_AMP commit
    rule_amp_case(1'b1, 1'b0, 1, 1, 3, 7, 0);
    rule_amp_case(1'b1, 1'b0, 0, 0, 2, 5, 0);
    rule_amp_case(1'b1, 1'b0, -1, 2, 4, 9, 0);
    rule_amp_case(1'b1, 1'b1, 1, 0, 2, 13, 0);
    rule_amp_case(1'b1, 1'b1, 0, 0, 3, 15, 0);
    rule_amp_case(1'b1, 1'b1, -1, 1, 1, 13, 0);

    // Counts and the other channels
    stepper_read_steps(-1, $sformatf("channel %0d at the end", ch));
    check(motors.position[ch] == stepper_seen_count(clock_count + 2),
          $sformatf("channel %0d: motor at %0d after the pulses seen, which count %0d", ch, motors.position[ch],
                    stepper_seen_count(clock_count + 2)));
    check(stepper_others_busy == 0,
          $sformatf("%0d clocks with tuner outputs high on a channel whose tuner is off", stepper_others_busy));
    rule_finish("tuner-amp-start");
  endtask

  // RATIO LOADS
  // With the inputs at zero and a constant drive, two channels at one ratio
  // and alignment load the same DAC words. Channel 0 stays at ratio X and
  // channel 1 at Y, so each word of the last channel must equal one of theirs.
  // A landing at copy edge E reaches the DAC word of edge E + 10.
  localparam int RULE_RATIO_DAC_LAG = 10;
  localparam int RULE_RATIO_SPAN = 24;        // DAC words checked on each side of a landing
  localparam int RULE_RATIO_PREPARED = 5;     // a load of slot s lands at the boundary of s + 5
  localparam int RULE_RATIO_SP_AMP = 40000;
  localparam logic [47:0] RULE_RATIO_WORD = HOLD_IQ_FREQ_WORD;

  logic [31:0] rule_ratio_x;
  logic [31:0] rule_ratio_y;
  bit          rule_ratio_at_y;  // active ratio of the last channel

  function automatic int rule_ratio_channel();
    return NUM_CHANNELS - 1;
  endfunction

  function automatic logic [31:0] rule_chan_bit(input int ch);
    return 32'h1 << (COMMIT_CHAN_BIT + ch);
  endfunction

  function automatic string rule_ratio_text(input logic [31:0] ratio);
    return $sformatf("%0d/%0d alignment %0d", ratio[RATIO_P_LSB+:5], ratio[RATIO_Q_LSB+:5], ratio[RATIO_ALIGN_LSB+:5]);
  endfunction

  // p F >= 2^47 q
  function automatic bit rule_ratio_over(input logic [31:0] ratio, input logic [47:0] word);
    return 64'(ratio[RATIO_P_LSB+:5]) * 64'(word) >= (64'(ratio[RATIO_Q_LSB+:5]) << 47);
  endfunction

  task automatic rule_ratio_start();
    logic [31:0] banks;
    force_all_inputs(16'sd0);
    write_freq(RULE_RATIO_WORD);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      write_chan(ch, REG_KP_RE, 32'd1024);
      write_chan(ch, REG_SP_AMP, 32'(RULE_RATIO_SP_AMP));
    end
    banks = (32'h1 << COMMIT_SYNTH_BIT) | commit_all_channels();
    apb.write_ok(global_addr(REG_COMMIT), banks);
    wait_commit_landed(banks, 400);
    record_dac = 1'b1;
  endtask

  // References
  task automatic rule_ratio_refs(input logic [31:0] x, input logic [31:0] y);
    logic [31:0] banks;
    rule_ratio_x = x;
    rule_ratio_y = y;
    check(!rule_ratio_over(x, RULE_RATIO_WORD) && !rule_ratio_over(y, RULE_RATIO_WORD),
          $sformatf("ratios %s and %s valid for the word", rule_ratio_text(x), rule_ratio_text(y)));
    write_chan(0, REG_RATIO, x);
    write_chan(1, REG_RATIO, y);
    write_chan(rule_ratio_channel(), REG_RATIO, x);
    banks = rule_chan_bit(0) | rule_chan_bit(1) | rule_chan_bit(rule_ratio_channel());
    apb.write_ok(global_addr(REG_COMMIT), banks);
    wait_commit_landed(banks, 400);
    rule_ratio_at_y = 1'b0;
    wait_clocks(2 * SLOT_CLOCKS);
  endtask

  // DAC words against the references
  task automatic rule_ratio_check_dac(input longint copy, input bit at_y_before, input bit at_y_after,
                                     input string what);
    longint landing_word;
    longint first_wrong;
    int source;
    int missing;
    int wrong;
    int ch;
    ch = rule_ratio_channel();
    landing_word = copy + RULE_RATIO_DAC_LAG;
    wait_clock(landing_word + RULE_RATIO_SPAN + 2);
    missing = 0;
    wrong = 0;
    first_wrong = -1;
    for (longint e = landing_word - RULE_RATIO_SPAN; e < landing_word + RULE_RATIO_SPAN; e++) begin
      source = (e < landing_word) ? int'(at_y_before) : int'(at_y_after);
      if (!dac_log[ch].exists(e) || !dac_log[source].exists(e)) begin
        missing++;
      end else if (dac_log[ch][e] !== dac_log[source][e]) begin
        if (wrong == 0) first_wrong = e;
        wrong++;
      end
    end
    check(missing == 0 && wrong == 0,
          $sformatf("%s: channel %0d DAC words of edges %0d to %0d equal those of %s before edge %0d and of %s from it (%0d missing, %0d wrong%s)",
                    what, ch, landing_word - RULE_RATIO_SPAN, landing_word + RULE_RATIO_SPAN - 1,
                    rule_ratio_text(at_y_before ? rule_ratio_y : rule_ratio_x), landing_word,
                    rule_ratio_text(at_y_after ? rule_ratio_y : rule_ratio_x), missing, wrong,
                    (first_wrong < 0) ? "" : $sformatf(", first at edge %0d", first_wrong)));
    if (at_y_before != at_y_after && missing == 0) begin
      check(dac_log[0][landing_word-1] !== dac_log[1][landing_word-1] && dac_log[0][landing_word] !== dac_log[1][landing_word],
            $sformatf("%s: the two references differ in the DAC words of edges %0d and %0d", what, landing_word - 1,
                      landing_word));
    end
  endtask

  // Load with its COMMIT at a slot phase, polling COMMIT (view 0) or CH_STATE
  task automatic rule_load_pass(input int phase, input int view, input int parity, input string label);
    logic [31:0] bank_bit;
    longint commit_clock;
    longint copy;
    int pending;
    int state;
    int status;
    int ch;
    bit to_y;
    string what;

    ch = rule_ratio_channel();
    bank_bit = rule_chan_bit(ch);
    to_y = !rule_ratio_at_y;
    write_chan(ch, REG_RATIO, to_y ? rule_ratio_y : rule_ratio_x);
    commit_clock = SLOT_CLOCKS * commit_edge_slot_ahead(8) + phase;
    copy = SLOT_CLOCKS * (commit_clock / SLOT_CLOCKS + RULE_RATIO_PREPARED) - 1;
    what = $sformatf("%s, load to %s, COMMIT at slot phase %0d, %s in %s clocks", label,
                     rule_ratio_text(to_y ? rule_ratio_y : rule_ratio_x), phase, (view == 0) ? "COMMIT" : "CH_STATE",
                     ((commit_clock + parity) % 2 == 0) ? "even" : "odd");

    commit_edge_begin();
    pending = commit_edge_add_view("COMMIT", global_addr(REG_COMMIT), bank_bit, 32'h0);
    commit_edge_change(pending, commit_clock, bank_bit);
    commit_edge_change(pending, copy, 32'h0);
    state = commit_edge_add_view("CH_STATE.ratio load pending", chan_addr(ch, REG_CH_STATE),
                                 32'h1 << CH_STATE_RATIO_PENDING, 32'h0);
    commit_edge_change(state, commit_clock, 32'h1 << CH_STATE_RATIO_PENDING);
    commit_edge_change(state, copy, 32'h0);
    status = commit_edge_add_view("CH_STATUS.ratio_refused", chan_addr(ch, REG_CH_STATUS),
                                  32'h1 << CH_STATUS_RATIO_REFUSED, 32'h0, 1'b1);
    commit_edge_write(commit_clock, global_addr(REG_COMMIT), bank_bit, 1'b0, "COMMIT");
    commit_edge_poll((view == 0) ? pending : state, commit_clock - 4 - parity, copy + 5);
    commit_edge_read(copy + 8, status);
    commit_edge_read(copy + 10, (view == 0) ? state : pending);
    commit_edge_run(what);
    rule_ratio_at_y = to_y;
    rule_ratio_check_dac(copy, !to_y, to_y, what);
  endtask

  task automatic test_pin_ratio_load();
    rule_start();
    rule_ratio_start();

    // Ratio and alignment change together
    rule_ratio_refs(ratio_word(1, 2, 1), ratio_word(3, 4, 2));
    for (int phase = 0; phase < SLOT_CLOCKS; phase++) begin
      for (int pass = 0; pass < 4; pass++) rule_load_pass(phase, pass / 2, pass % 2, "p/q and alignment");
    end

    // Alignment alone
    rule_ratio_refs(ratio_word(2, 3, 0), ratio_word(2, 3, 2));
    for (int phase = 0; phase < SLOT_CLOCKS; phase++) begin
      rule_load_pass(phase, (phase / 2) % 2, phase % 2, "alignment");
    end
    rule_finish("ratio-load-edge");
  endtask

  // RATIO REFUSALS
  // With SEL in the shadow, a COMMIT in the last clock of slot s sets its
  // pending bit at the boundary of s + 1, so the refusal is at s + 2.
  localparam int RULE_REFUSE_SEL = 0;
  localparam int RULE_REFUSE_WORD = 1;
  localparam logic [31:0] RULE_RATIO_OVER = 32'h0000_040F;  // 15/4, 15 F against 2^47 4

  task automatic rule_refuse_pass(input int kind, input int phase, input int view, input int parity);
    logic [31:0] bank_bit;
    logic [31:0] value;
    longint commit_clock;
    longint copy;
    longint slot;
    int pending;
    int state;
    int status;
    int mode;
    int ch;
    string what;

    ch = rule_ratio_channel();
    bank_bit = rule_chan_bit(ch);
    commit_clock = SLOT_CLOCKS * commit_edge_slot_ahead(8) + phase;
    slot = commit_clock / SLOT_CLOCKS;
    if (kind == RULE_REFUSE_SEL) copy = SLOT_CLOCKS * (slot + ((phase == SLOT_CLOCKS - 1) ? 2 : 1)) - 1;
    else copy = SLOT_CLOCKS * (slot + RULE_RATIO_PREPARED) - 1;
    what = $sformatf("%s, COMMIT at slot phase %0d, %s in %s clocks",
                     (kind == RULE_REFUSE_SEL) ? $sformatf("SEL in the shadow, ratio %s", rule_ratio_text(rule_ratio_y))
                                              : $sformatf("ratio %s over the word limit", rule_ratio_text(RULE_RATIO_OVER)),
                     phase, (view == 0) ? "CH_STATUS" : "COMMIT", ((commit_clock + parity) % 2 == 0) ? "even" : "odd");

    commit_edge_begin();
    status = commit_edge_add_view("CH_STATUS.ratio_refused", chan_addr(ch, REG_CH_STATUS),
                                  32'h1 << CH_STATUS_RATIO_REFUSED, 32'h0, 1'b1);
    commit_edge_change(status, copy, 32'h1 << CH_STATUS_RATIO_REFUSED);
    pending = commit_edge_add_view("COMMIT", global_addr(REG_COMMIT), bank_bit, 32'h0);
    commit_edge_change(pending, commit_clock, bank_bit);
    commit_edge_change(pending, copy, 32'h0);
    mode = commit_edge_add_view("CH_STATE active mode", chan_addr(ch, REG_CH_STATE),
                                (32'h1 << CH_STATE_MODE) | (32'h1 << CH_STATE_MODE_HIGH), 32'h0);
    state = commit_edge_add_view("CH_STATE.ratio load pending", chan_addr(ch, REG_CH_STATE),
                                 32'h1 << CH_STATE_RATIO_PENDING, 32'h0);
    if (kind == RULE_REFUSE_WORD) begin
      commit_edge_change(state, commit_clock, 32'h1 << CH_STATE_RATIO_PENDING);
      commit_edge_change(state, copy, 32'h0);
    end
    commit_edge_write(commit_clock, global_addr(REG_COMMIT), bank_bit, 1'b0, "COMMIT");
    commit_edge_poll((view == 0) ? status : pending, commit_clock - 4 - parity, copy + 5);
    commit_edge_read(copy + 8, (view == 0) ? pending : status);
    commit_edge_read(copy + 10, mode);
    if (kind == RULE_REFUSE_WORD) commit_edge_read(copy + 12, state);
    commit_edge_run(what);
    rule_ratio_check_dac(copy, 1'b0, 1'b0, what);

    apb.write_ok(chan_addr(ch, REG_CH_STATUS), 32'h1 << CH_STATUS_RATIO_REFUSED);
    read_chan(ch, REG_CH_STATUS, value);
    check(!value[CH_STATUS_RATIO_REFUSED], $sformatf("%s: ratio_refused cleared (CH_STATUS %h)", what, value));
  endtask

  task automatic test_pin_ratio_refused();
    int ch;
    rule_start();
    ch = rule_ratio_channel();
    rule_ratio_start();
    rule_ratio_refs(ratio_word(1, 2, 0), ratio_word(3, 4, 1));
    check(rule_ratio_over(RULE_RATIO_OVER, RULE_RATIO_WORD),
          $sformatf("ratio %s is over the word limit", rule_ratio_text(RULE_RATIO_OVER)));

    // Valid loads
    rule_load_pass(5, 0, 0, "valid load");
    rule_load_pass(15, 1, 1, "valid load");

    // SEL in the shadow mode
    write_chan(ch, REG_CH_CTRL, 32'h2 << CH_CTRL_MODE);
    write_chan(ch, REG_RATIO, rule_ratio_y);
    for (int i = 0; i < 2; i++) begin
      for (int pass = 0; pass < 4; pass++) rule_refuse_pass(RULE_REFUSE_SEL, (i == 0) ? 5 : 15, pass / 2, pass % 2);
    end
    write_chan(ch, REG_CH_CTRL, 32'h0);
    write_chan(ch, REG_RATIO, rule_ratio_x);

    // Word limit
    write_chan(ch, REG_RATIO, RULE_RATIO_OVER);
    for (int i = 0; i < 2; i++) begin
      for (int pass = 0; pass < 4; pass++) rule_refuse_pass(RULE_REFUSE_WORD, (i == 0) ? 5 : 15, pass / 2, pass % 2);
    end
    write_chan(ch, REG_RATIO, rule_ratio_x);
    rule_finish("ratio-refused-edge");
  endtask

  // RAMP FIRST STEP
  // Without a synthesizer word every DAC sample is the drive's I scaled by
  // (2^17 - 1) / 2^19. With the inputs at zero and unit gains, the I/Q drive
  // is the ramped setpoint and the A/P drive its amplitude at phase 0, once a
  // re-arm has cleared the phase integrator. A step at edge X reaches the DAC
  // word of edge X + 22 in I/Q mode and X + 23 in A/P mode (Pulse timing).
  localparam int RULE_RAMP_IQ_LAG = 22;
  localparam int RULE_RAMP_AP_LAG = 23;
  localparam int RULE_RAMP_AP_CHANNEL = 1;
  localparam int RULE_RAMP_TOLERANCE = 2;  // DAC LSB, from the sine table and the roundings
  localparam int RULE_RAMP_SPACING = 2;    // slots between landings

  typedef struct {
    int amp;
    int amp_step;
    int phase;
    int phase_step;
  } rule_ramp_bank_t;

  longint         rule_ramp_landing[$];
  rule_ramp_bank_t rule_ramp_banks[$];
  int             rule_ramp_amp[longint];
  int             rule_ramp_phase[longint];

  function automatic rule_ramp_bank_t rule_ramp_bank(input int amp, input int amp_step, input int phase,
                                                   input int phase_step);
    rule_ramp_bank_t bank;
    bank.amp = amp;
    bank.amp_step = amp_step;
    bank.phase = phase;
    bank.phase_step = phase_step;
    return bank;
  endfunction

  function automatic rule_ramp_bank_t rule_ramp_active(input longint clock);
    for (int i = rule_ramp_landing.size() - 1; i > 0; i--) if (rule_ramp_landing[i] <= clock) return rule_ramp_banks[i];
    return rule_ramp_banks[0];
  endfunction

  function automatic int rule_ramp_move(input int value, input int target, input int step);
    if (step == 0 || (target - value <= step && value - target <= step)) return target;
    return (target > value) ? value + step : value - step;
  endfunction

  // The shorter way round, half a turn negative
  function automatic int rule_ramp_turn(input int value, input int target, input int step);
    int difference;
    difference = phase_wrap(longint'(target) - value);
    if (step == 0 || (difference <= step && -difference <= step)) return target;
    return (value + ((difference > 0) ? step : -step) + 262144) % 262144;
  endfunction

  // Ramp at every step edge X, with the bank of clock X + shift
  function automatic void rule_ramp_model(input longint first, input longint last, input int shift);
    rule_ramp_bank_t bank;
    int amp;
    int phase;
    rule_ramp_amp.delete();
    rule_ramp_phase.delete();
    amp = rule_ramp_banks[0].amp;
    phase = rule_ramp_banks[0].phase;
    for (longint x = first; x <= last; x++) begin
      if (x % FRAME_CLOCKS != FRAME_CLOCKS - 1) continue;
      bank = rule_ramp_active(x + shift);
      amp = rule_ramp_move(amp, bank.amp, bank.amp_step);
      phase = rule_ramp_turn(phase, bank.phase, bank.phase_step);
      rule_ramp_amp[x] = amp;
      rule_ramp_phase[x] = phase;
    end
  endfunction

  function automatic real rule_ramp_dac(input bit ap_mode, input int amp, input int phase);
    real drive_i;
    if (ap_mode) drive_i = $floor(real'(amp) / CORDIC_GAIN + 0.5);
    else drive_i = $floor(real'(amp) * $cos(2.0 * PI * real'(phase) / 262144.0) / CORDIC_GAIN + 0.5);
    return drive_i * 131071.0 / 524288.0;
  endfunction

  // DAC words off the model
  function automatic int rule_ramp_misses(input int ch, input bit ap_mode, input longint first, input longint last,
                                         input int lag, output longint first_miss, output string text);
    longint x;
    real expected;
    int misses;
    misses = 0;
    first_miss = -1;
    text = "";
    for (longint e = first; e <= last; e++) begin
      x = FRAME_CLOCKS * ((e - lag - (FRAME_CLOCKS - 1)) / FRAME_CLOCKS) + FRAME_CLOCKS - 1;
      if (!rule_ramp_amp.exists(x) || !dac_log[ch].exists(e)) begin
        misses++;
        if (first_miss < 0) begin
          first_miss = e;
          text = "no word or model value";
        end
        continue;
      end
      expected = rule_ramp_dac(ap_mode, rule_ramp_amp[x], rule_ramp_phase[x]);
      if (abs_real(real'(dac_log[ch][e].s0) - expected) > RULE_RAMP_TOLERANCE
          || abs_real(real'(dac_log[ch][e].s1) - expected) > RULE_RAMP_TOLERANCE) begin
        misses++;
        if (first_miss < 0) begin
          first_miss = e;
          text = $sformatf("%0d and %0d, expected %.1f from the ramp of edge %0d (amplitude %0d, phase %0d)",
                           dac_log[ch][e].s0, dac_log[ch][e].s1, expected, x, rule_ramp_amp[x], rule_ramp_phase[x]);
        end
      end
    end
    return misses;
  endfunction

  task automatic rule_ramp_check(input int ch, input bit ap_mode, input longint first, input longint last);
    longint first_miss;
    string text;
    string what;
    int lag;
    int misses;
    int early;
    int late;
    int word_early;
    int word_late;

    lag = ap_mode ? RULE_RAMP_AP_LAG : RULE_RAMP_IQ_LAG;
    what = $sformatf("channel %0d in %s mode", ch, ap_mode ? "A/P" : "I/Q");
    rule_ramp_model(first - lag - 8, last, 0);
    misses = rule_ramp_misses(ch, ap_mode, first, last, lag, first_miss, text);
    check(misses == 0, $sformatf("%s: DAC words of edges %0d to %0d follow the ramp, each step at edge 4k + 3 and the first towards a bank landing in clock 16j at edge 16j + 3, in the word of edge X + %0d (%0d wrong%s)",
                                 what, first, last, lag, misses,
                                 (first_miss < 0) ? "" : $sformatf(", first at edge %0d: %s", first_miss, text)));
    word_early = rule_ramp_misses(ch, ap_mode, first, last, lag - 1, first_miss, text);
    word_late = rule_ramp_misses(ch, ap_mode, first, last, lag + 1, first_miss, text);
    rule_ramp_model(first - lag - 8, last, 1);
    early = rule_ramp_misses(ch, ap_mode, first, last, lag, first_miss, text);
    rule_ramp_model(first - lag - 8, last, -FRAME_CLOCKS);
    late = rule_ramp_misses(ch, ap_mode, first, last, lag, first_miss, text);
    note($sformatf("%s: %0d DAC words on the model, misses with the lag one edge shorter %0d, longer %0d, first steps at the copy edge %0d, one step late %0d",
                   what, last - first + 1 - misses, word_early, word_late, early, late));
    check(word_early > 0 && word_late > 0 && early > 0 && late > 0,
          $sformatf("%s: the words do not fit a DAC lag one edge shorter or longer (%0d and %0d misses), nor a first step of each bank at its copy edge or one step late (%0d and %0d)",
                    what, word_early, word_late, early, late));
  endtask

  task automatic rule_ramp_land(input rule_ramp_bank_t bank, input longint boundary);
    logic [31:0] banks;
    banks = rule_chan_bit(0) | rule_chan_bit(RULE_RAMP_AP_CHANNEL);
    if (rule_ramp_landing.size() > 0) wait_clock(rule_ramp_landing[$]);
    for (int ch = 0; ch <= RULE_RAMP_AP_CHANNEL; ch++) begin
      write_chan(ch, REG_SP_AMP, 32'(bank.amp));
      write_chan(ch, REG_RAMP_AMP_STEP, 32'(bank.amp_step));
      write_chan(ch, REG_SP_PHASE, 32'(bank.phase));
      write_chan(ch, REG_RAMP_PHASE_STEP, 32'(bank.phase_step));
    end
    check(clock_count < boundary - 6, $sformatf("ramp bank for clock %0d written by clock %0d", boundary, clock_count));
    commit_at(banks, boundary);
    rule_ramp_landing.push_back(boundary);
    rule_ramp_banks.push_back(bank);
  endtask

  task automatic test_pin_ramp();
    logic [31:0] value;
    logic [31:0] banks;
    longint rearm_done;
    longint boundary;
    longint first;
    int ch;

    rule_start();
    force_all_inputs(16'sd0);
    ch = RULE_RAMP_AP_CHANNEL;
    banks = rule_chan_bit(0) | rule_chan_bit(ch);
    write_chan(0, REG_KP_RE, 32'd1024);
    write_chan(ch, REG_CH_CTRL, 32'h1 << CH_CTRL_MODE);
    write_chan(ch, REG_AP_KP_AMP, 32'd1024);
    apb.write_ok(global_addr(REG_COMMIT), banks);
    wait_commit_landed(banks, 40);

    // Trip and re-arm of the A/P channel
    drop_interlock(ch, clock_count + 4, 3000);
    wait_clocks(20);
    interlocks.close_chain(ch, 0);
    wait_clocks(8);
    rearm(ch, rearm_done);
    wait_clocks(4);
    expect_tripped(ch, 1'b0, "A/P channel after its re-arm");
    read_chan(ch, REG_CH_STATE, value);
    check(value[CH_STATE_MODE] && !value[CH_STATE_MODE_HIGH], $sformatf("channel %0d in A/P mode (CH_STATE %h)", ch, value));
    record_dac = 1'b1;

    // Landings
    boundary = stepper_boundary(clock_count + 40);
    rule_ramp_land(rule_ramp_bank(30000, 0, 0, 0), boundary);
    boundary += 6 * SLOT_CLOCKS;
    first = boundary - 40;
    rule_ramp_land(rule_ramp_bank(80000, 700, 0, 0), boundary);
    boundary += RULE_RAMP_SPACING * SLOT_CLOCKS;
    rule_ramp_land(rule_ramp_bank(33000, 1100, 0, 0), boundary);
    boundary += RULE_RAMP_SPACING * SLOT_CLOCKS;
    rule_ramp_land(rule_ramp_bank(60000, 0, 0, 0), boundary);
    boundary += RULE_RAMP_SPACING * SLOT_CLOCKS;
    rule_ramp_land(rule_ramp_bank(58000, 500, 0, 0), boundary);
    boundary += 3 * SLOT_CLOCKS;
    rule_ramp_land(rule_ramp_bank(58000, 500, 30000, 4000), boundary);
    boundary += RULE_RAMP_SPACING * SLOT_CLOCKS;
    rule_ramp_land(rule_ramp_bank(58000, 500, 0, 2500), boundary);
    wait_clock(boundary + 6 * SLOT_CLOCKS);

    rule_ramp_check(0, 1'b0, first, boundary + 5 * SLOT_CLOCKS);
    rule_ramp_check(ch, 1'b1, first, boundary + 5 * SLOT_CLOCKS);
    expect_tripped(0, 1'b0, "I/Q channel at the end");
    expect_tripped(ch, 1'b0, "A/P channel at the end");
    rule_finish("ramp-first-step");
  endtask

  // FEEDFORWARD TRIGGER ON A FOLLOWER
  // The standalone channel 2 accepts every trigger, which shows that each
  // one arrived. A refusal in the accepting clock t sets ff_refused at the
  // edge ending t.
  localparam int RULE_FF_LEADER = 0;
  localparam int RULE_FF_FOLLOWER = 1;
  localparam int RULE_FF_CONTROL = 2;
  localparam int RULE_FF_SPACING = 64;  // clocks between triggers, above the control's pulse of 10 frames

  int rule_ff_triggers;
  bit rule_ff_enabled;  // active FF_CTRL.enable of the follower

  task automatic rule_ff_status(input longint clock, input bit refused, input string what);
    logic [31:0] value;
    rule_read_at(chan_addr(RULE_FF_FOLLOWER, REG_CH_STATUS), clock, value, what);
    check(value[CH_STATUS_FF_REFUSED] == refused,
          $sformatf("%s: follower ff_refused %0d in clock %0d, expected %0d (CH_STATUS %h)", what,
                    value[CH_STATUS_FF_REFUSED], clock, refused, value));
  endtask

  // Trigger decided in clock t
  task automatic rule_ff_trigger(input bit by_input, input longint t, input longint reads[$], input bit refused,
                                input string what);
    logic [31:0] value;
    string text;
    text = $sformatf("%s trigger decided in clock %0d, %s, follower enable %0d", by_input ? "input" : "register", t,
                     what, rule_ff_enabled);
    if (by_input) begin
      check(clock_count < t - 4, $sformatf("%s: planned in clock %0d", text, clock_count));
      fork
        ff_trigger_pulse(t - 3, 2);
      join_none
    end else begin
      rule_write_at(global_addr(REG_FF_TRIGGER), 32'h1 << FF_TRIGGER_BIT, t - 2, text);
    end
    foreach (reads[i]) rule_ff_status(reads[i], refused && reads[i] > t, text);
    rule_ff_triggers++;

    wait_clock(t + 12);
    read_chan(RULE_FF_FOLLOWER, REG_FF_COUNT, value);
    check(value == 0, $sformatf("%s: follower FF_COUNT %h", text, value));
    read_chan(RULE_FF_FOLLOWER, REG_FF_STATE, value);
    check(value[FF_STATE_LSB+:FF_STATE_W] == 0, $sformatf("%s: follower FF_STATE %h, idle expected", text, value));
    read_chan(RULE_FF_CONTROL, REG_FF_COUNT, value);
    check(value[FF_COUNT_PULSES_LSB+:16] == 16'(rule_ff_triggers),
          $sformatf("%s: control channel counts %0d accepted triggers, %0d given", text, value[FF_COUNT_PULSES_LSB+:16],
                    rule_ff_triggers));
    if (refused) begin
      apb.write_ok(chan_addr(RULE_FF_FOLLOWER, REG_CH_STATUS), 32'h1 << CH_STATUS_FF_REFUSED);
      read_chan(RULE_FF_FOLLOWER, REG_CH_STATUS, value);
      check(!value[CH_STATUS_FF_REFUSED], $sformatf("%s: ff_refused cleared (CH_STATUS %h)", text, value));
    end
  endtask

  // Trigger against a landing of FF_CTRL.enable
  task automatic rule_ff_landing(input bit by_input, input bit enable, input bit at_copy);
    longint boundary;
    longint t;
    bit refused;
    string what;
    boundary = stepper_boundary(clock_count + RULE_FF_SPACING);
    write_chan(RULE_FF_FOLLOWER, REG_FF_CTRL, 32'(enable) << FF_CTRL_ENABLE);
    rule_write_at(global_addr(REG_COMMIT), rule_chan_bit(RULE_FF_FOLLOWER), boundary - 8, "FF_CTRL commit");
    t = at_copy ? boundary - 1 : boundary;
    refused = at_copy ? rule_ff_enabled : enable;
    what = $sformatf("enable %0d landing in clock %0d, %s clock", enable, boundary, at_copy ? "copy" : "landing");
    if (at_copy) begin
      rule_ff_trigger(by_input, t, '{t + 1, t + 3}, refused, what);
      rule_ff_enabled = enable;
    end else begin
      rule_ff_enabled = enable;
      rule_ff_trigger(by_input, t, '{t, t + 2}, refused, what);
    end
  endtask

  task automatic rule_ff_source(input bit by_input);
    longint t;

    // Enable clear
    t = clock_count + RULE_FF_SPACING;
    rule_ff_trigger(by_input, t, '{t + 1, t + 3}, 1'b0, "steady");
    rule_ff_landing(by_input, 1'b1, 1'b1);

    // Enable set
    t = clock_count + RULE_FF_SPACING;
    rule_ff_trigger(by_input, t, '{t, t + 2}, 1'b1, "steady");
    t = clock_count + RULE_FF_SPACING;
    rule_ff_trigger(by_input, t, '{t + 1, t + 3}, 1'b1, "steady");
    rule_ff_landing(by_input, 1'b0, 1'b1);

    // Landings against the landing clock
    rule_ff_landing(by_input, 1'b1, 1'b0);
    rule_ff_landing(by_input, 1'b0, 1'b0);
  endtask

  task automatic test_pin_ff_follower();
    logic [31:0] value;
    logic [31:0] banks;
    rule_start();
    ff_host_start();
    write_chan(RULE_FF_FOLLOWER, REG_VS_CTRL, vsum_ctrl_word(RULE_FF_LEADER, 0));
    write_chan(RULE_FF_CONTROL, REG_FF_CTRL, 32'h1 << FF_CTRL_ENABLE);
    banks = rule_chan_bit(RULE_FF_FOLLOWER) | rule_chan_bit(RULE_FF_CONTROL);
    apb.write_ok(global_addr(REG_COMMIT), banks);
    wait_commit_landed(banks, 40);
    read_chan(RULE_FF_FOLLOWER, REG_CH_STATE, value);
    check(value[CH_STATE_ROLE_LSB+:CH_STATE_ROLE_W] == VS_FOLLOWER,
          $sformatf("channel %0d is a follower of channel %0d (CH_STATE %h)", RULE_FF_FOLLOWER, RULE_FF_LEADER, value));
    rule_ff_triggers = 0;
    rule_ff_enabled = 1'b0;

    rule_ff_source(1'b1);
    rule_ff_source(1'b0);

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      read_chan(ch, REG_CH_STATUS, value);
      check(!value[CH_STATUS_FF_REFUSED] && !value[CH_STATUS_FF_DROPPED],
            $sformatf("channel %0d: no feedforward refusal or drop at the end (CH_STATUS %h)", ch, value));
    end
    rule_finish("vs-ff-disabled");
  endtask

  // APPLIED WORD
  // The reference runs at exactly RULE_FREQ_LOCK_HIGH 2^32 per sample, so the
  // locked word stays within 2^31 of it and its high half follows from its
  // low half. The noise moves it across that value, so a high half latched
  // from the wrong slot shows.
  localparam logic [47:0] RULE_FREQ_WORD_A = HOLD_IQ_FREQ_WORD;
  localparam logic [47:0] RULE_FREQ_WORD_B = HOLD_IQ_FREQ_WORD + 48'h0001_0000_1234;
  localparam longint      RULE_FREQ_LOCK_HIGH = 9445;      // the reference word over 2^32
  localparam int          RULE_FREQ_SLOTS = 40;            // slots per pass of the enabled PLL
  localparam int          RULE_FREQ_PAIR_SLOTS = 64;

  localparam int RULE_FREQ_LOW = 0;
  localparam int RULE_FREQ_HIGH = 1;
  localparam int RULE_FREQ_WRITE = 2;  // the pass's one write

  longint      rule_freq_clock[$];
  int          rule_freq_kind[$];
  logic [31:0] rule_freq_value[$];
  logic [17:0] rule_freq_write_addr;
  logic [31:0] rule_freq_write_data;

  function automatic void rule_freq_plan(input longint clock, input int kind);
    rule_freq_clock.push_back(clock);
    rule_freq_kind.push_back(kind);
  endfunction

  function automatic void rule_freq_begin();
    rule_freq_clock.delete();
    rule_freq_kind.delete();
  endfunction

  task automatic rule_freq_run(input string what);
    logic [31:0] value;
    rule_freq_value.delete();
    foreach (rule_freq_clock[i]) begin
      value = '0;
      case (rule_freq_kind[i])
        RULE_FREQ_LOW:  rule_read_at(global_addr(REG_PLL_FREQ_LO), rule_freq_clock[i], value, what);
        RULE_FREQ_HIGH: rule_read_at(global_addr(REG_PLL_FREQ_HI), rule_freq_clock[i], value, what);
        default:       rule_write_at(rule_freq_write_addr, rule_freq_write_data, rule_freq_clock[i], what);
      endcase
      rule_freq_value.push_back(value);
    end
  endtask

  // PLL disabled: passes 0 and 1 read every other clock, 2 and 3 pairs from
  // the copy clock and the landing clock
  task automatic rule_freq_disabled_pass(input logic [47:0] from_word, input logic [47:0] to_word, input int pass);
    logic [47:0] word;
    longint commit_clock;
    longint copy;
    longint last_low;
    int wrong;
    string what;

    write_freq(to_word);
    commit_clock = SLOT_CLOCKS * commit_edge_slot_ahead(8) + 7;
    copy = SLOT_CLOCKS * (commit_clock / SLOT_CLOCKS + 2) - 1;
    what = $sformatf("PLL disabled, word %h to %h landing in clock %0d, %s", from_word, to_word, copy + 1,
                     (pass < 2) ? $sformatf("PLL_FREQ_LO in %s clocks", ((copy + pass) % 2 == 0) ? "odd" : "even")
                                : $sformatf("PLL_FREQ_LO in clock %0d then PLL_FREQ_HI", copy + pass - 2));
    rule_freq_begin();
    if (pass < 2) begin
      for (longint c = commit_clock + 3 + pass; c <= copy + 2 * SLOT_CLOCKS; c += 2) rule_freq_plan(c, RULE_FREQ_LOW);
    end else begin
      for (longint c = commit_clock + 4; c < copy - 8; c += 4) begin
        rule_freq_plan(c, RULE_FREQ_LOW);
        rule_freq_plan(c + 2, RULE_FREQ_HIGH);
      end
      rule_freq_plan(copy + pass - 2, RULE_FREQ_LOW);
      rule_freq_plan(copy + pass, RULE_FREQ_HIGH);
      for (longint c = copy + 8; c < copy + 2 * SLOT_CLOCKS; c += 4) begin
        rule_freq_plan(c, RULE_FREQ_LOW);
        rule_freq_plan(c + 2, RULE_FREQ_HIGH);
      end
    end
    rule_write_at(global_addr(REG_COMMIT), 32'h1 << COMMIT_SYNTH_BIT, commit_clock, what);
    rule_freq_run(what);

    wrong = 0;
    last_low = -1;
    foreach (rule_freq_clock[i]) begin
      if ((rule_freq_kind[i] == RULE_FREQ_HIGH)) begin
        word = (last_low > copy) ? to_word : from_word;
        if (rule_freq_value[i] !== 32'(word[47:32])) begin
          wrong++;
          note($sformatf("%s: PLL_FREQ_HI %h in clock %0d after PLL_FREQ_LO in clock %0d, expected %h", what,
                         rule_freq_value[i], rule_freq_clock[i], last_low, word[47:32]));
        end
      end else begin
        last_low = rule_freq_clock[i];
        word = (rule_freq_clock[i] > copy) ? to_word : from_word;
        if (rule_freq_value[i] !== word[31:0]) begin
          wrong++;
          note($sformatf("%s: PLL_FREQ_LO %h in clock %0d, expected %h", what, rule_freq_value[i], rule_freq_clock[i],
                         word[31:0]));
        end
      end
    end
    check(wrong == 0, $sformatf("%s: %0d reads from clock %0d to %0d return FREQ of their slot (%0d wrong)", what,
                                rule_freq_clock.size(), rule_freq_clock[0], rule_freq_clock[$], wrong));
  endtask

  // PLL enabled, one word per slot
  task automatic rule_freq_hold_pass(input int parity, input string label);
    longint first;
    longint slot;
    longint previous_slot;
    logic [31:0] previous;
    int changes;
    int neighbours;
    int wrong;
    string what;

    first = SLOT_CLOCKS * commit_edge_slot_ahead(4);
    what = $sformatf("%s, PLL_FREQ_LO in %s clocks of slots %0d to %0d", label, (parity == 0) ? "even" : "odd",
                     first / SLOT_CLOCKS, first / SLOT_CLOCKS + RULE_FREQ_SLOTS - 1);
    rule_freq_begin();
    for (longint c = first + parity; c < first + RULE_FREQ_SLOTS * SLOT_CLOCKS; c += 2) rule_freq_plan(c, RULE_FREQ_LOW);
    rule_freq_run(what);

    wrong = 0;
    changes = 0;
    neighbours = 0;
    previous_slot = -1;
    foreach (rule_freq_clock[i]) begin
      slot = rule_freq_clock[i] / SLOT_CLOCKS;
      if (slot == previous_slot && rule_freq_value[i] !== previous) begin
        wrong++;
        note($sformatf("%s: PLL_FREQ_LO %h in clock %0d, %h earlier in slot %0d", what, rule_freq_value[i],
                       rule_freq_clock[i], previous, slot));
      end
      if (slot == previous_slot + 1) begin
        neighbours++;
        if (rule_freq_value[i] !== previous) changes++;
      end
      previous_slot = slot;
      previous = rule_freq_value[i];
    end
    note($sformatf("%s: %0d reads, the word changes at %0d of %0d slot boundaries", what, rule_freq_clock.size(),
                   changes, neighbours));
    check(wrong == 0, $sformatf("%s: every read of a slot returns one word (%0d differ)", what, wrong));
    check(changes * 2 >= neighbours,
          $sformatf("%s: the word changes between slots at %0d of %0d boundaries", what, changes, neighbours));
  endtask

  // The correction stays at its limit while the phase error is large, so the
  // locking passes wait for the word to move.
  task automatic rule_freq_moving();
    logic [31:0] value;
    logic [31:0] previous;
    longint limit;
    longint slot;
    bit moving;
    limit = clock_count + longint'(1.5 * real'(PLL_MODEL_LOCK_CLOCKS));
    slot = commit_edge_slot_ahead(4);
    rule_read_at(global_addr(REG_PLL_FREQ_LO), SLOT_CLOCKS * slot + 8, previous, "applied word");
    moving = 1'b0;
    while (!moving && clock_count < limit) begin
      slot++;
      rule_read_at(global_addr(REG_PLL_FREQ_LO), SLOT_CLOCKS * slot + 8, value, "applied word");
      moving = value !== previous;
      previous = value;
    end
    note($sformatf("applied word moves from slot to slot from clock %0d", clock_count));
    check(moving, "the applied word moves from slot to slot while the PLL locks");
  endtask

  function automatic logic [31:0] rule_freq_high_of(input logic [31:0] low);
    return 32'((low[31] == 1'b1) ? RULE_FREQ_LOCK_HIGH - 1 : RULE_FREQ_LOCK_HIGH);
  endfunction

  // Locked, pairs from the last clock of a slot and the third of the next
  task automatic rule_freq_pair_pass();
    logic [31:0] low;
    int wrong;
    int straddles;
    longint first;
    string what;

    first = SLOT_CLOCKS * commit_edge_slot_ahead(4);
    what = $sformatf("locked, PLL_FREQ_LO and PLL_FREQ_HI across the boundaries of slots %0d to %0d",
                     first / SLOT_CLOCKS, first / SLOT_CLOCKS + RULE_FREQ_PAIR_SLOTS);
    rule_freq_begin();
    for (int j = 0; j < RULE_FREQ_PAIR_SLOTS; j++) begin
      rule_freq_plan(first + SLOT_CLOCKS * j + 15, RULE_FREQ_LOW);
      rule_freq_plan(first + SLOT_CLOCKS * j + 17, RULE_FREQ_HIGH);
      rule_freq_plan(first + SLOT_CLOCKS * j + 19, RULE_FREQ_LOW);
      rule_freq_plan(first + SLOT_CLOCKS * j + 21, RULE_FREQ_HIGH);
    end
    rule_freq_run(what);

    wrong = 0;
    straddles = 0;
    for (int i = 0; i + 1 < rule_freq_clock.size(); i += 2) begin
      low = rule_freq_value[i];
      if (rule_freq_value[i+1] !== rule_freq_high_of(low)) begin
        wrong++;
        note($sformatf("%s: PLL_FREQ_LO %h in clock %0d and PLL_FREQ_HI %h in clock %0d, expected %h", what, low,
                       rule_freq_clock[i], rule_freq_value[i+1], rule_freq_clock[i+1], rule_freq_high_of(low)));
      end
      if (i % 4 == 0 && rule_freq_high_of(low) != rule_freq_high_of(rule_freq_value[i+2])) straddles++;
    end
    note($sformatf("%s: the high half differs between neighbouring slots at %0d of %0d boundaries", what, straddles,
                   RULE_FREQ_PAIR_SLOTS));
    check(wrong == 0, $sformatf("%s: %0d pairs give one word within 2^31 of the locked word (%0d wrong)", what,
                                rule_freq_clock.size() / 2, wrong));
    check(straddles > 0,
          $sformatf("%s: the high half changes across %0d of %0d slot boundaries read", what, straddles,
                    RULE_FREQ_PAIR_SLOTS));
  endtask

  // PLL disabled from landing clock 16j: slot j applies the correction of
  // clock 16 (j - 1) and slot j + 1 that of clock 16j, the last before it
  // clears, so FREQ follows from clock 16 (j + 2).
  task automatic rule_freq_disable_pass(input logic [47:0] word, input int parity);
    longint boundary;
    int wrong;
    string what;
    string text;
    apb.write_ok(ctrl_addr(REG_CTRL), 32'h0);
    boundary = stepper_boundary(clock_count + 3 * SLOT_CLOCKS);
    what = $sformatf("PLL disabled from clock %0d, PLL_FREQ_LO in %s clocks", boundary,
                     (parity == 0) ? "even" : "odd");
    rule_freq_begin();
    rule_freq_write_addr = global_addr(REG_COMMIT);
    rule_freq_write_data = 32'h1 << COMMIT_CTRL_BIT;
    for (longint c = boundary - 2 * SLOT_CLOCKS + parity; c < boundary + 3 * SLOT_CLOCKS; c += 2) begin
      if (c == boundary - 4) rule_freq_plan(c, RULE_FREQ_WRITE);
      else if (c < boundary - 5 || c > boundary - 3) rule_freq_plan(c, RULE_FREQ_LOW);
    end
    if (parity != 0) rule_freq_plan(boundary - 4, RULE_FREQ_WRITE);
    rule_freq_plan(boundary + 3 * SLOT_CLOCKS + 1, RULE_FREQ_HIGH);
    rule_freq_sort();
    rule_freq_run(what);

    wrong = 0;
    foreach (rule_freq_clock[i]) begin
      if (rule_freq_kind[i] == RULE_FREQ_HIGH) begin
        if (rule_freq_value[i] !== 32'(word[47:32])) begin
          wrong++;
          note($sformatf("%s: PLL_FREQ_HI %h, expected %h", what, rule_freq_value[i], word[47:32]));
        end
      end else if (rule_freq_kind[i] == RULE_FREQ_LOW
                   && (rule_freq_value[i] === word[31:0]) != (rule_freq_clock[i] >= boundary + 2 * SLOT_CLOCKS)) begin
        wrong++;
        note($sformatf("%s: PLL_FREQ_LO %h in clock %0d, FREQ %h %s", what, rule_freq_value[i], rule_freq_clock[i],
                       word[31:0], (rule_freq_clock[i] >= boundary + 2 * SLOT_CLOCKS) ? "expected" : "not expected yet"));
      end
    end
    text = "";
    foreach (rule_freq_clock[i]) begin
      if (rule_freq_kind[i] == RULE_FREQ_LOW && (i == 0 || rule_freq_clock[i] / SLOT_CLOCKS != rule_freq_clock[i-1] / SLOT_CLOCKS
                                                || rule_freq_value[i] !== rule_freq_value[i-1])) begin
        text = {text, $sformatf(" %0d:%h", rule_freq_clock[i], rule_freq_value[i])};
      end
    end
    note($sformatf("%s: PLL_FREQ_LO by clock, at each slot's first read and each change:%s", what, text));
    check(wrong == 0, $sformatf("%s: the word is FREQ from clock %0d on and not before (%0d wrong)", what,
                                boundary + 2 * SLOT_CLOCKS, wrong));
  endtask

  // Plan in clock order
  function automatic void rule_freq_sort();
    longint clock;
    int kind;
    for (int i = 1; i < rule_freq_clock.size(); i++) begin
      for (int j = i; j > 0 && rule_freq_clock[j-1] > rule_freq_clock[j]; j--) begin
        clock = rule_freq_clock[j];
        kind = rule_freq_kind[j];
        rule_freq_clock[j] = rule_freq_clock[j-1];
        rule_freq_kind[j] = rule_freq_kind[j-1];
        rule_freq_clock[j-1] = clock;
        rule_freq_kind[j-1] = kind;
      end
    end
  endfunction

  task automatic rule_freq_enable();
    apb.write_ok(ctrl_addr(REG_CTRL), 32'h1 << CTRL_PLL_ENABLE);
    apb.write_ok(global_addr(REG_COMMIT), 32'h1 << COMMIT_CTRL_BIT);
    wait_commit_landed(32'h1 << COMMIT_CTRL_BIT, 40);
  endtask

  task automatic test_pin_pll_freq();
    logic [47:0] word;
    longint locked_at;
    rule_start();

    // Disabled
    force_all_inputs(16'sd0);
    start_synth(RULE_FREQ_WORD_A);
    rule_freq_disabled_pass(RULE_FREQ_WORD_A, RULE_FREQ_WORD_B, 0);
    rule_freq_disabled_pass(RULE_FREQ_WORD_B, RULE_FREQ_WORD_A, 1);
    rule_freq_disabled_pass(RULE_FREQ_WORD_A, RULE_FREQ_WORD_B, 2);
    rule_freq_disabled_pass(RULE_FREQ_WORD_B, RULE_FREQ_WORD_A, 3);

    // Enabled and locking, from a word 350 Hz below the reference
    plant_on = 1'b1;
    reference = new(real'(RULE_FREQ_LOCK_HIGH) / 65536.0, PLL_TEST_AMPLITUDE);
    reference.jump(real'($urandom_range(359, 0)));
    adc_forced[0] = 1'b0;
    word = (48'(RULE_FREQ_LOCK_HIGH) << 32) - 48'(longint'(PLL_TEST_OFFSET_HZ / SAMPLE_RATE * 281474976710656.0));
    write_freq(word);
    apb.write_ok(ctrl_addr(REG_PLL_KP), 32'(PLL_TEST_KP));
    apb.write_ok(ctrl_addr(REG_PLL_KI), 32'(PLL_TEST_KI));
    apb.write_ok(ctrl_addr(REG_PLL_CORR_LIMIT), 32'(PLL_TEST_CORR_LIMIT));
    apb.write_ok(ctrl_addr(REG_PLL_LOCK_THRESHOLD), 32'(PLL_TEST_THRESHOLD));
    apb.write_ok(global_addr(REG_COMMIT), 32'h1 << COMMIT_SYNTH_BIT);
    wait_commit_landed(32'h1 << COMMIT_SYNTH_BIT, 60);
    rule_freq_enable();
    rule_freq_moving();
    rule_freq_hold_pass(0, "locking");
    rule_freq_hold_pass(1, "locking");
    wait_lock(locked_at);
    check(locked_at > 0, "PLL_STATE.locked");
    rule_freq_hold_pass(1, "locked");
    rule_freq_hold_pass(0, "locked");
    rule_freq_pair_pass();

    // Disabled again, twice
    rule_freq_disable_pass(word, 0);
    rule_freq_enable();
    wait_clocks(40 * SLOT_CLOCKS);
    rule_freq_disable_pass(word, 1);
    rule_finish("pll-freq-read");
  endtask
