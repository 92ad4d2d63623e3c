// Vector-sum tests, trip group

  function automatic bit vs_trip_budget(input string name, output longint budget);
    int members;
    members = (NUM_CHANNELS == 6) ? 3 : 2;
    budget = 0;
    case (name)
      "vs-trip":         budget = 6000 + 8000 * members;
      "vs-trip-commit":  budget = 22000;
      "vs-rearm":        budget = 5000;
      "vs-join-tripped": budget = 10000;
      "vs-membership":   budget = 5500;
      "vs-capture":      budget = 6000;
      "vs-reset":        budget = 3000;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic run_vs_trip_test(input string name, output bit known);
    known = 1'b1;
    case (name)
      "vs-trip":         test_vs_trip();
      "vs-trip-commit":  test_vs_trip_commit();
      "vs-rearm":        test_vs_rearm();
      "vs-join-tripped": test_vs_join_tripped();
      "vs-membership":   test_vs_membership();
      "vs-capture":      test_vs_capture();
      "vs-reset":        test_vs_reset();
      default: known = 1'b0;
    endcase
  endtask

  // GROUP LAYOUT
  // The loop tests trip group A, led by channel 2 with follower 0, and in the
  // large build also follower 4. There group B (leader 5, follower 1) and
  // channel 3 run beside it and must stay untouched, as channel 1 does in the
  // small build.
  localparam int VS_TRIP_LEADER = 2;
  localparam int VS_TRIP_SETTLE_CLOCKS = 2400;
  localparam logic [31:0] VS_TRIP_STATUS_ALL = 32'hFFF;
  // Forced cavity word of the sum tests. With the frequency word at its reset
  // value of zero every channel phase stays zero, so z(m) = sat18(8 t0 Y), and
  // taps of -1, 0 and 1 give exactly -2^17, 0 and 2^17 - 1 whatever the
  // rounding inside the DDC.
  localparam int VS_TRIP_DC_WORD = 20000;
  localparam real VS_TRIP_AMP_TOLERANCE = 0.0002 * 131072.0;
  localparam real VS_TRIP_PHASE_TOLERANCE = 0.02 / 360.0 * 262144.0;
  localparam int VS_TRIP_STEADY_POST = 3;

  typedef struct {
    longint from_clock;            // first clock with these banks active
    int     leader[NUM_CHANNELS];
    int     shift[NUM_CHANNELS];
    int     tap_re[NUM_CHANNELS];  // cavity tap 0 in units of 2^16: -1, 0 or 1
    int     tap_im[NUM_CHANNELS];
  } vs_trip_setting_t;

  vs_trip_setting_t vs_trip_plan;          // membership of the loop tests
  vs_trip_setting_t vs_trip_history[$];    // committed sets of the sum tests, oldest first
  bit              vs_trip_dac_zero[NUM_CHANNELS];  // a follower, whose DAC words must be zero
  bit              vs_trip_expected[NUM_CHANNELS];  // a trip of the channel is planned
  int unsigned     vs_trip_watch_errors;
  longint          vs_trip_watch_clocks;
  longint          vs_trip_follower_clocks;
  logic [31:0]     vs_trip_cause_seen[NUM_CHANNELS];
  longint          vs_trip_time_seen[NUM_CHANNELS];

  // MEMBERSHIP MODEL
  function automatic vs_role_e vs_trip_role(input vs_trip_setting_t setting, input int ch);
    int leader;
    leader = setting.leader[ch];
    if (leader != ch) return (setting.leader[leader] == leader) ? VS_FOLLOWER : VS_INVALID;
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      if (k != ch && setting.leader[k] == ch) return VS_LEADER;
    end
    return VS_STANDALONE;
  endfunction

  function automatic int vs_trip_group(input vs_trip_setting_t setting, input int ch);
    return (vs_trip_role(setting, ch) == VS_FOLLOWER) ? setting.leader[ch] : ch;
  endfunction

  // The leader first, then its followers
  function automatic void vs_trip_members(input vs_trip_setting_t setting, input int leader, output int members[$]);
    members.delete();
    members.push_back(leader);
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      if (k != leader && vs_trip_group(setting, k) == leader) members.push_back(k);
    end
  endfunction

  function automatic vs_trip_setting_t vs_trip_standalone();
    vs_trip_setting_t setting;
    setting.from_clock = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      setting.leader[ch] = ch;
      setting.shift[ch] = 0;
      setting.tap_re[ch] = 1;
      setting.tap_im[ch] = 0;
    end
    return setting;
  endfunction

  // One character per channel, the row of the small build first
  function automatic int vs_trip_digit(input string small_row, input string large_row, input int ch);
    byte c;
    c = (NUM_CHANNELS == 6) ? large_row[ch] : small_row[ch];
    case (c)
      "+": return 1;
      "-": return -1;
      default: return int'(c) - 48;
    endcase
  endfunction

  function automatic void vs_trip_leaders(inout vs_trip_setting_t setting, input string small_row, input string large_row);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) setting.leader[ch] = vs_trip_digit(small_row, large_row, ch);
  endfunction

  function automatic void vs_trip_shifts(inout vs_trip_setting_t setting, input string small_row, input string large_row);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) setting.shift[ch] = vs_trip_digit(small_row, large_row, ch);
  endfunction

  // Rows of "+", "-" and "0" for the real and the imaginary part of tap 0
  function automatic void vs_trip_taps(inout vs_trip_setting_t setting, input string small_re, input string small_im,
                                       input string large_re, input string large_im);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      setting.tap_re[ch] = vs_trip_digit(small_re, large_re, ch);
      setting.tap_im[ch] = vs_trip_digit(small_im, large_im, ch);
    end
  endfunction

  function automatic vs_trip_setting_t vs_trip_layout();
    vs_trip_setting_t setting;
    setting = vs_trip_standalone();
    vs_trip_leaders(setting, "212", "252325");
    vs_trip_shifts(setting, "001", "001001");
    return setting;
  endfunction

  function automatic string vs_trip_role_name(input vs_role_e role);
    case (role)
      VS_STANDALONE: return "standalone";
      VS_LEADER: return "leader";
      VS_FOLLOWER: return "follower";
      default: return "invalid";
    endcase
  endfunction

  // REGISTER ACCESS
  function automatic logic [31:0] vs_trip_ctrl_word(input int leader, input int shift);
    return (32'(leader) << VS_LEADER_LSB) | (32'(shift) << VS_SHIFT_LSB);
  endfunction

  function automatic vs_role_e vs_trip_state_role(input logic [31:0] state);
    return vs_role_e'(state[CH_STATE_ROLE_LSB+:CH_STATE_ROLE_W]);
  endfunction

  task automatic vs_trip_expect_role(input int ch, input vs_role_e role, input string what);
    logic [31:0] value;
    read_chan(ch, REG_CH_STATE, value);
    check(vs_trip_state_role(value) == role,
          $sformatf("%s: channel %0d CH_STATE %h reads role %s, expected %s", what, ch, value,
                    vs_trip_role_name(vs_trip_state_role(value)), vs_trip_role_name(role)));
  endtask

  task automatic vs_trip_expect_roles(input vs_trip_setting_t setting, input string what);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) vs_trip_expect_role(ch, vs_trip_role(setting, ch), what);
  endtask

  task automatic vs_trip_expect_cause(input int ch, input logic [3:0] first, input logic [3:0] causes,
                                      input string what);
    expect_read(chan_addr(ch, REG_TRIP_CAUSE), (32'(causes) << TRIP_CAUSE_ALL_LSB) | 32'(first),
                $sformatf("%s: channel %0d TRIP_CAUSE", what, ch));
  endtask

  // TRIP_CAUSE and TRIP_TIME kept for a later comparison
  task automatic vs_trip_snapshot(input int ch);
    read_chan(ch, REG_TRIP_CAUSE, vs_trip_cause_seen[ch]);
    read_trip_time(ch, vs_trip_time_seen[ch]);
  endtask

  task automatic vs_trip_expect_kept(input int ch, input string what);
    logic [31:0] cause;
    longint trip_time;
    read_chan(ch, REG_TRIP_CAUSE, cause);
    read_trip_time(ch, trip_time);
    check(cause == vs_trip_cause_seen[ch] && trip_time == vs_trip_time_seen[ch],
          $sformatf("%s: channel %0d TRIP_CAUSE %h and TRIP_TIME %0d, were %h and %0d", what, ch, cause, trip_time,
                    vs_trip_cause_seen[ch], vs_trip_time_seen[ch]));
  endtask

  task automatic vs_trip_clear_status(input int members[$]);
    foreach (members[i]) apb.write_ok(chan_addr(members[i], REG_CH_STATUS), VS_TRIP_STATUS_ALL);
  endtask

  function automatic int vs_trip_boundary(input int lead);
    return int'(((clock_count + lead) / SLOT_CLOCKS + 1) * SLOT_CLOCKS);
  endfunction

  // Back-to-back reads of one register, the first completing in clock `at`.
  // A transfer sets up at the first falling edge after its call, so the call
  // is made in the first half of clock at - 1.
  task automatic vs_trip_placed_reads(input logic [17:0] addr, input longint at, output logic [31:0] first,
                                      output logic [31:0] second, input string what);
    longint done_first;
    longint done_second;
    #1;
    while (clock_count < at - 1 || clk !== 1'b1) begin
      @(posedge clk);
      #1;
    end
    check(clock_count == at - 1, $sformatf("%s: read planned for clock %0d set up in clock %0d", what, at, clock_count));
    timed_read(addr, first, done_first);
    timed_read(addr, second, done_second);
    check(done_first == at && done_second == at + 2,
          $sformatf("%s: reads completed in clocks %0d and %0d, planned %0d and %0d", what, done_first, done_second,
                    at, at + 2));
  endtask

  // FOLLOWER AND TRIP WATCH
  // Runs beside every test: the DAC words of a follower must be zero, and
  // trip_o must stay low on every channel whose trip is not planned.
  task automatic vs_trip_watch_error(input string what);
    vs_trip_watch_errors++;
    if (vs_trip_watch_errors <= 5) note(what);
  endtask

  task automatic vs_trip_watch();
    bit following;
    forever begin
      @(negedge clk);
      if (!rst_n) continue;
      vs_trip_watch_clocks++;
      following = 1'b0;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (vs_trip_dac_zero[ch]) begin
          following = 1'b1;
          if (dac_data[ch] !== '0) begin
            vs_trip_watch_error($sformatf("follower %0d: DAC word %h loaded at edge %0d", ch, dac_data[ch],
                                          clock_count - 1));
          end
        end
        if (!vs_trip_expected[ch] && trip[ch] !== 1'b0) begin
          vs_trip_watch_error($sformatf("channel %0d: trip_o high at edge %0d without a planned trip", ch,
                                        clock_count - 1));
        end
      end
      if (following) vs_trip_follower_clocks++;
    end
  endtask

  task automatic vs_trip_watch_start();
    vs_trip_watch_errors = 0;
    vs_trip_watch_clocks = 0;
    vs_trip_follower_clocks = 0;
    fork
      vs_trip_watch();
    join_none
  endtask

  function automatic void vs_trip_watch_report(input bit with_followers);
    note($sformatf("watch: %0d clocks, %0d of them with a follower, %0d faults", vs_trip_watch_clocks,
                   vs_trip_follower_clocks, vs_trip_watch_errors));
    check(vs_trip_watch_errors == 0 && vs_trip_watch_clocks > 0 && (!with_followers || vs_trip_follower_clocks > 0),
          $sformatf("%0d faults seen by the watch over %0d clocks: a follower's DAC word not zero or trip_o high without a planned trip",
                    vs_trip_watch_errors, vs_trip_watch_clocks));
  endfunction

  function automatic void vs_trip_watch_followers(input vs_trip_setting_t setting);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) vs_trip_dac_zero[ch] = vs_trip_role(setting, ch) == VS_FOLLOWER;
  endfunction

  // PLANT OF A GROUP
  // One amplifier per group. Each member's cavity takes 2^s / N of the
  // leader's DAC, so the shifted sum of a settled group equals the field of
  // one cavity driven alone, and the loop of the hold test applies unchanged.
  function automatic void vs_trip_set_plant(input vs_trip_setting_t setting);
    int group;
    int count;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      group = vs_trip_group(setting, ch);
      count = 0;
      for (int k = 0; k < NUM_CHANNELS; k++) if (vs_trip_group(setting, k) == group) count++;
      drive_source[ch] = group;
      drive_split[ch] = real'(1 << setting.shift[group]) / real'(count);
    end
  endfunction

  // At a landing: the bench follows the new membership, and a new follower is
  // watched from two clocks after it.
  task automatic vs_trip_land(input vs_trip_setting_t setting, input longint boundary);
    wait_clock(boundary);
    vs_trip_plan = setting;
    vs_trip_set_plant(setting);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (vs_trip_role(setting, ch) != VS_FOLLOWER) vs_trip_dac_zero[ch] = 1'b0;
    end
    wait_clocks(2);
    vs_trip_watch_followers(setting);
  endtask

  task automatic vs_trip_force_cavities(input int members[$], input bit forced);
    foreach (members[i]) begin
      adc_force_word[1+2*members[i]] = '0;
      adc_forced[1+2*members[i]] = forced;
    end
  endtask

  // CLOSED LOOPS OF THE GROUPS
  // As start_trip_loops, with the membership committed while the inputs are
  // still zero. Every buffer is frozen by the host, so only a case that
  // re-arms a capture sees it freeze on the trip.
  task automatic vs_trip_freeze_captures();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      apb.write_ok(chan_addr(ch, REG_CAPTURE_CMD), 32'h1 << CAPTURE_CMD_TRIGGER);
    end
    wait_clocks(8);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      expect_read(chan_addr(ch, REG_CH_STATUS), 32'h1 << CH_STATUS_CAPTURE_FROZEN,
                  $sformatf("channel %0d capture frozen by the host", ch));
      apb.write_ok(chan_addr(ch, REG_CH_STATUS), VS_TRIP_STATUS_ALL);
    end
  endtask

  task automatic vs_trip_expect_running(input string what);
    logic [31:0] value;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      expect_state(ch, 1'b0, 1'b1, $sformatf("%s: channel %0d", what, ch));
      expect_read(chan_addr(ch, REG_CH_STATUS), 32'h0, $sformatf("%s: channel %0d CH_STATUS", what, ch));
      if (vs_trip_role(vs_trip_plan, ch) == VS_FOLLOWER) continue;
      read_chan(ch, REG_VS_AMP, value);
      check(real'(value[17:0]) > 0.98 * real'(HOLD_IQ_SP_AMP) && real'(value[17:0]) < 1.02 * real'(HOLD_IQ_SP_AMP),
            $sformatf("%s: channel %0d VS_AMP %0d, setpoint %0d", what, ch, value[17:0], HOLD_IQ_SP_AMP));
    end
    vs_trip_expect_roles(vs_trip_plan, what);
  endtask

  task automatic vs_trip_start_loops(input vs_trip_setting_t plan);
    logic [31:0] banks;
    plant_on = 1'b0;
    vs_trip_plan = plan;
    banks = commit_all_channels();
    start_synth(HOLD_IQ_FREQ_WORD);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      write_chan(ch, REG_COLLAPSE_THRESHOLD, 32'(TRIP_COLLAPSE_THRESHOLD));
      write_chan(ch, REG_COLLAPSE_FRAMES, 32'(TRIP_COLLAPSE_FRAMES));
      write_chan(ch, REG_VS_CTRL, vs_trip_ctrl_word(plan.leader[ch], plan.shift[ch]));
      vs_trip_expected[ch] = 1'b0;
    end
    commit_and_wait(banks, 40);
    vs_trip_expect_roles(plan, "membership committed");
    vs_trip_freeze_captures();
    vs_trip_set_plant(plan);
    vs_trip_watch_followers(plan);
    vs_trip_watch_start();

    plant_on = 1'b1;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      write_loop_gains(ch);
      write_chan(ch, REG_RAMP_AMP_STEP, 32'(TRIP_RAMP_STEP));
    end
    commit_and_wait(banks, 40);
    wait_clocks(VS_TRIP_SETTLE_CLOCKS);
    vs_trip_expect_running("groups settled");
    check(trip === '0, "trip_o low before any trip");
  endtask

  // The same loops behind a locked PLL, as start_dropout_loops
  task automatic vs_trip_dropout_loops(input vs_trip_setting_t plan);
    logic [31:0] banks;
    dropout_start(0.0, 1'b0);
    apb.write_ok(global_addr(REG_IRQ_ENABLE), 32'h0);
    vs_trip_plan = plan;
    banks = commit_all_channels();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      write_chan(ch, REG_SP_AMP, 32'd0);
      write_chan(ch, REG_KP_RE, 32'd0);
      write_chan(ch, REG_COLLAPSE_THRESHOLD, 32'(TRIP_COLLAPSE_THRESHOLD));
      write_chan(ch, REG_COLLAPSE_FRAMES, 32'(TRIP_COLLAPSE_FRAMES));
      write_chan(ch, REG_VS_CTRL, vs_trip_ctrl_word(plan.leader[ch], plan.shift[ch]));
      vs_trip_expected[ch] = 1'b0;
    end
    commit_and_wait(banks, 40);
    vs_trip_expect_roles(plan, "membership committed behind the PLL");
    vs_trip_freeze_captures();
    wait_clocks(2000);

    vs_trip_set_plant(plan);
    vs_trip_watch_followers(plan);
    vs_trip_watch_start();
    for (int i = 1; i < NUM_INPUTS; i++) adc_forced[i] = 1'b0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      write_loop_gains(ch);
      write_chan(ch, REG_RATIO, ratio_word(1, 1, 0));
      write_chan(ch, REG_RAMP_AMP_STEP, 32'(TRIP_RAMP_STEP));
      drop_p[ch] = 1;
      drop_q[ch] = 1;
    end
    commit_and_wait(banks, 400);
    wait_clocks(VS_TRIP_SETTLE_CLOCKS);
    vs_trip_expect_running("groups settled behind the PLL");
  endtask

  // Interlock start edge to latch edge on any channel. The re-arm waits for an
  // empty cavity, so the ramp from zero meets no decaying field.
  task automatic vs_trip_measure_latch(input int ch, output int offset);
    longint start;
    longint trip_time;
    longint done;
    vs_trip_expected[ch] = 1'b1;
    start = clock_count + 40;
    drop_interlock(ch, start, $urandom_range(12499, 1));
    wait_clocks(16);
    read_trip_time(ch, trip_time);
    offset = int'(trip_time - start);
    note($sformatf("channel %0d: interlock latch %0d edges after the start edge", ch, offset));
    check(offset >= 0 && offset < TRIP_LATENCY_LIMIT, $sformatf("interlock latch offset %0d", offset));
    interlocks.close_chain(ch, $urandom_range(12499, 1));
    wait_clocks(8);
    wait_cavity_empty(ch);
    rearm(ch, done);
    wait_clocks(REARM_WINDOW);
    expect_tripped(ch, 1'b0, $sformatf("channel %0d re-armed after the latch measurement", ch));
    apb.write_ok(chan_addr(ch, REG_CH_STATUS), VS_TRIP_STATUS_ALL);
    vs_trip_expected[ch] = 1'b0;
  endtask

  // RECORD CHECKS
  // trip_o of a channel rises at the edge its TRIP_TIME names, stays high up
  // to its re-arm and falls after it.
  function automatic void vs_trip_check_line(input int ch, input longint trip_time, input longint rearm_done,
                                             input string what);
    longint rise;
    longint fall;
    int low;
    rise = -1;
    fall = -1;
    low = 0;
    for (longint e = trip_time - 40; e <= rearm_done && rise < 0; e++) begin
      if (trip_log.exists(e) && trip_log[e][ch] === 1'b1) rise = e;
    end
    for (longint e = (rise < 0) ? rearm_done : rise; e < rearm_done; e++) begin
      if (!trip_log.exists(e) || trip_log[e][ch] !== 1'b1) low++;
    end
    for (longint e = rearm_done; e <= rearm_done + REARM_WINDOW && fall < 0; e++) begin
      if (trip_log.exists(e) && trip_log[e][ch] === 1'b0) fall = e;
    end
    check(rise == trip_time && low == 0 && fall >= 0,
          $sformatf("%s: channel %0d trip_o up at edge %0d (TRIP_TIME %0d), low in %0d clocks before the re-arm in clock %0d, down at %0d",
                    what, ch, rise, trip_time, low, rearm_done, fall));
  endfunction

  function automatic void vs_trip_check_zero(input int ch, input longint from_edge, input longint to_edge,
                                             input string what);
    int nonzero;
    int missing;
    nonzero = 0;
    missing = 0;
    for (longint e = from_edge; e <= to_edge; e++) begin
      if (!dac_log[ch].exists(e)) missing++;
      else if (dac_log[ch][e] !== '0) nonzero++;
    end
    check(nonzero == 0 && missing == 0,
          $sformatf("%s: channel %0d has %0d nonzero DAC words between edges %0d and %0d (%0d not recorded)", what, ch,
                    nonzero, from_edge, to_edge, missing));
  endfunction

  // Every channel that drives outside the given group keeps its drive within
  // 5%, as check_others does for a single channel.
  function automatic void vs_trip_check_steady(input int group, input longint from_edge, input longint to_edge,
                                               input string what);
    real re;
    real im;
    real reference;
    real worst;
    int checked;
    checked = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (vs_trip_group(vs_trip_plan, ch) == group || vs_trip_role(vs_trip_plan, ch) == VS_FOLLOWER) continue;
      reference = 0.0;
      for (longint e = from_edge - 64; e < from_edge; e++) begin
        dac_drive(ch, e, re, im);
        reference += hypot(re, im) / 64.0;
      end
      worst = 0.0;
      for (longint e = from_edge; e <= to_edge; e++) begin
        dac_drive(ch, e, re, im);
        worst = max_real(worst, abs_real(hypot(re, im) - reference) / reference);
      end
      check(reference > 10000.0 && worst < 0.05,
            $sformatf("%s: untouched channel %0d drive %.0f moved by %.1f%%", what, ch, reference, 100.0 * worst));
      checked++;
    end
    check(checked > 0, $sformatf("%s: no untouched channel to compare", what));
  endfunction

  // Capture of the cavity source frozen by the trip with a post count of 0:
  // the last word is the frame written at or before the latch edge.
  task automatic vs_trip_expect_frozen(input int ch, input longint rearm_clock, input longint trip_time,
                                       input string what);
    int pointer;
    longint first;
    longint last;
    first = capture_first_frame(CAPTURE_LATENCY_DDC, rearm_clock);
    last = (trip_time - 3 - CAPTURE_LATENCY_DDC) / 4;
    capture_expect_frozen_state(ch, 1'b1, $sformatf("%s: channel %0d", what, ch));
    capture_read_pointer(ch, pointer);
    check(longint'(pointer) == last - first,
          $sformatf("%s: channel %0d CAPTURE_POINTER %0d, expected %0d (frames %0d to %0d since the re-arm in clock %0d)",
                    what, ch, pointer, last - first, first, last, rearm_clock));
  endtask

  // TRIP OF ONE MEMBER
  // The source starts on one member, every member latches one clock later
  // with the group source, the leader's DAC is zero from the source's start
  // edge + 3, and each member's buffer freezes on its own latch edge. The
  // first member also collects the group source, which the others raise
  // while it is tripped. Followers are re-armed first, then the leader.
  task automatic vs_trip_case(input int member, input int source, input bit in_hold);
    logic [31:0] value;
    logic [31:0] status[NUM_CHANNELS];
    int members[$];
    int leader;
    int ch;
    longint capture_rearm[NUM_CHANNELS];
    longint trip_time[NUM_CHANNELS];
    longint rearm_done[NUM_CHANNELS];
    longint start;
    longint frame;
    longint readable;
    longint zero_from;
    longint seen;
    longint done;
    trip_cause_e cause;
    string what;

    leader = vs_trip_group(vs_trip_plan, member);
    vs_trip_members(vs_trip_plan, leader, members);
    cause = ff_trip_cause_of(source);
    what = $sformatf("%s trip of %s %0d%s", ff_trip_source_name(source), (member == leader) ? "leader" : "follower",
                     member, in_hold ? " in hold" : "");
    foreach (members[i]) vs_trip_expected[members[i]] = 1'b1;
    if (in_hold) begin
      drop_clock = clock_count + 8;
      reference.dropout(2 * drop_clock, 2 * 200000);
      wait_pll_state(PLL_STATE_HOLD, 1'b1, drop_clock + ENTRY_LIMIT + 40, seen, value);
      check(seen > 0, $sformatf("%s: hold before the trip", what));
      wait_clocks(100);
    end

    // Buffers armed
    foreach (members[i]) begin
      timed_write(chan_addr(members[i], REG_CAPTURE_CMD), 32'h1 << CAPTURE_CMD_REARM, done);
      capture_rearm[members[i]] = done + 1;
    end
    wait_clocks(4);
    vs_trip_clear_status(members);
    foreach (members[i]) capture_expect_frozen_state(members[i], 1'b0, $sformatf("%s: re-armed buffer", what));
    clear_records();
    record_dac = 1'b1;

    // Source
    case (source)
      FF_TRIP_BY_INTERLOCK: begin
        start = clock_count + 100;
        drop_interlock(member, start, $urandom_range(12499, 1));
        wait_clock(start + 24);
        read_trip_time(member, trip_time[member]);
        check(trip_time[member] >= start && trip_time[member] <= start + TRIP_LATENCY_LIMIT - 1,
              $sformatf("%s: TRIP_TIME %0d, start edge %0d", what, trip_time[member], start));
        zero_from = start + TRIP_LATENCY_LIMIT - 1;
      end
      FF_TRIP_BY_COLLAPSE: begin
        frame = (clock_count + 100) / 4;
        start = 4 * frame;
        remove_cavity_input(member, frame);
        poll_register(member, REG_CAV_AMP, cavity_phase % 2);
        readable = completing_clock(1'b1, TRIP_COLLAPSE_THRESHOLD, TRIP_COLLAPSE_FRAMES, cavity_phase, what);
        read_trip_time(member, trip_time[member]);
        check(trip_time[member] > start && trip_time[member] <= readable + TRIP_LATENCY_LIMIT - 2,
              $sformatf("%s: TRIP_TIME %0d, condition readable in clock %0d", what, trip_time[member], readable));
        zero_from = readable + TRIP_LATENCY_LIMIT - 2;
      end
      default: begin
        frame = (clock_count + 100) / 4;
        start = 4 * frame;
        scale_forward(member, frame, TRIP_FORWARD_FAULT);
        poll_register(member, REG_FWD_AMP, forward_phase % 2);
        readable = completing_clock(1'b0, forward_threshold[member], 1, forward_phase, what);
        read_trip_time(member, trip_time[member]);
        check(trip_time[member] > start && trip_time[member] <= readable + TRIP_LATENCY_LIMIT - 2,
              $sformatf("%s: TRIP_TIME %0d, condition readable in clock %0d", what, trip_time[member], readable));
        zero_from = readable + TRIP_LATENCY_LIMIT - 2;
      end
    endcase

    // Every member
    foreach (members[i]) begin
      ch = members[i];
      status[ch] = (32'h1 << CH_STATUS_TRIP) | (32'h1 << CH_STATUS_CAPTURE_FROZEN);
      if (ch == member) begin
        vs_trip_expect_cause(ch, 4'(cause), 4'(cause) | 4'(CAUSE_GROUP), what);
      end else begin
        read_trip_time(ch, trip_time[ch]);
        check(trip_time[ch] == trip_time[member] + 1,
              $sformatf("%s: channel %0d TRIP_TIME %0d, the first member latched at %0d", what, ch, trip_time[ch],
                        trip_time[member]));
        vs_trip_expect_cause(ch, 4'(CAUSE_GROUP), 4'(CAUSE_GROUP), what);
        status[ch] |= 32'h1 << CH_STATUS_GROUP_TRIP;
      end
      expect_state(ch, 1'b1, 1'b0, $sformatf("%s: channel %0d", what, ch));
      check(trip[ch] === 1'b1, $sformatf("%s: channel %0d trip_o %b", what, ch, trip[ch]));
      expect_read(chan_addr(ch, REG_CH_STATUS), status[ch], $sformatf("%s: channel %0d CH_STATUS", what, ch));
      vs_trip_expect_frozen(ch, capture_rearm[ch], trip_time[ch], what);
    end
    expect_drive_zero(leader, what);
    if (in_hold) begin
      apb.read_ok(global_addr(REG_PLL_STATE), value);
      check(value[PLL_STATE_HOLD], $sformatf("%s: PLL_STATE %h, still in hold after the trip", what, value));
    end

    // Source gone, cavities empty, followers re-armed first
    case (source)
      FF_TRIP_BY_INTERLOCK: interlocks.close_chain(member, $urandom_range(12499, 1));
      FF_TRIP_BY_COLLAPSE: adc_forced[1+2*member] = 1'b0;
      default: forward_scale[member] = 1.0;
    endcase
    if (in_hold) begin
      end_dropout(clock_count + 4);
      wait_pll_state(PLL_STATE_HOLD, 1'b0, clock_count + 4 * DROP_DEBOUNCE + RETURN_SLACK + 40, seen, value);
      check(seen > 0, $sformatf("%s: hold ends after the return", what));
      foreach (members[i]) expect_tripped(members[i], 1'b1, $sformatf("%s, after the return", what));
    end
    wait_clocks(80);
    foreach (members[i]) wait_cavity_empty(members[i]);
    for (int i = 1; i < members.size(); i++) rearm(members[i], rearm_done[members[i]]);
    rearm(leader, rearm_done[leader]);
    wait_clocks(REARM_WINDOW);
    foreach (members[i]) begin
      ch = members[i];
      expect_state(ch, 1'b0, 1'b0, $sformatf("%s, re-armed: channel %0d", what, ch));
      expect_read(chan_addr(ch, REG_CH_STATUS), status[ch], $sformatf("%s, re-armed: channel %0d CH_STATUS", what, ch));
      if (ch == member) vs_trip_expect_cause(ch, 4'(cause), 4'(cause) | 4'(CAUSE_GROUP), $sformatf("%s, kept", what));
      else vs_trip_expect_cause(ch, 4'(CAUSE_GROUP), 4'(CAUSE_GROUP), $sformatf("%s, kept", what));
    end
    wait_clock(rearm_done[leader] + 110);
    record_dac = 1'b0;
    check_trip_record(leader, zero_from, rearm_done[leader], trip_time[leader], 1'b0, what);
    for (int i = 1; i < members.size(); i++) begin
      vs_trip_check_line(members[i], trip_time[members[i]], rearm_done[members[i]], what);
    end
    vs_trip_check_steady(leader, start, rearm_done[leader] + 100, what);
    vs_trip_clear_status(members);
    foreach (members[i]) vs_trip_expected[members[i]] = 1'b0;

    wait_clocks(TRIP_SETTLE_CLOCKS);
    foreach (members[i]) expect_state(members[i], 1'b0, 1'b1, $sformatf("%s, established again", what));
  endtask

  // Channels outside group A never tripped
  task automatic vs_trip_expect_untouched(input string what);
    longint trip_time;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (vs_trip_group(vs_trip_plan, ch) == VS_TRIP_LEADER) continue;
      expect_state(ch, 1'b0, 1'b1, $sformatf("%s: untouched channel %0d", what, ch));
      expect_read(chan_addr(ch, REG_CH_STATUS), 32'h0, $sformatf("%s: untouched channel %0d CH_STATUS", what, ch));
      expect_read(chan_addr(ch, REG_TRIP_CAUSE), 32'h0, $sformatf("%s: untouched channel %0d TRIP_CAUSE", what, ch));
      read_trip_time(ch, trip_time);
      check(trip_time == 0, $sformatf("%s: TRIP_TIME %0d on untouched channel %0d", what, trip_time, ch));
    end
  endtask

  task automatic test_vs_trip();
    int members[$];
    vs_trip_start_loops(vs_trip_layout());
    readable_phase(VS_TRIP_LEADER, REG_CAV_AMP, cavity_phase);
    readable_phase(VS_TRIP_LEADER, REG_FWD_AMP, forward_phase);
    set_forward_limits(NUM_CHANNELS);
    vs_trip_members(vs_trip_plan, VS_TRIP_LEADER, members);
    foreach (members[i]) begin
      for (int source = 0; source < FF_TRIP_SOURCES; source++) vs_trip_case(members[i], source, 1'b0);
    end
    vs_trip_expect_untouched("after every trip of group A");
    vs_trip_watch_report(1'b1);
  endtask

  // TRIP AND SETPOINT COMMIT IN ONE CLOCK, TRIP IN A DROPOUT
  // A follower's interlock latches on the copy edge of a commit of the
  // leader's setpoint and ramps. The leader trips one edge later, and after
  // the re-arm its open loop ramps to the committed values from zero.
  task automatic vs_trip_commit_case();
    logic [31:0] value;
    int members[$];
    int follower;
    int leader;
    int solo;
    int latch_offset;
    int new_amp;
    int new_phase;
    longint copy_edge;
    longint start;
    longint trip_time[NUM_CHANNELS];
    longint rearm_done[NUM_CHANNELS];
    real phase_error;
    string what;

    leader = VS_TRIP_LEADER;
    vs_trip_members(vs_trip_plan, leader, members);
    follower = members[1];
    solo = (NUM_CHANNELS == 6) ? 3 : 1;
    what = $sformatf("follower %0d latched on the copy edge of a setpoint commit of leader %0d", follower, leader);
    vs_trip_measure_latch(solo, latch_offset);

    new_amp = HOLD_IQ_SP_AMP * 6 / 10;
    new_phase = (HOLD_IQ_SP_PHASE + 30000) % 262144;
    write_chan(leader, REG_SP_AMP, 32'(new_amp));
    write_chan(leader, REG_SP_PHASE, 32'(new_phase));
    write_chan(leader, REG_RAMP_AMP_STEP, 32'd150);
    write_chan(leader, REG_RAMP_PHASE_STEP, 32'd200);
    foreach (members[i]) vs_trip_expected[members[i]] = 1'b1;
    vs_trip_clear_status(members);
    clear_records();
    record_dac = 1'b1;
    trip_on_copy(follower, 32'h1 << (COMMIT_CHAN_BIT + leader), latch_offset, copy_edge, start);
    expect_read(global_addr(REG_COMMIT), 32'h0, $sformatf("%s: commit landed", what));
    foreach (members[i]) read_trip_time(members[i], trip_time[members[i]]);
    check(trip_time[follower] == copy_edge,
          $sformatf("%s: follower TRIP_TIME %0d, copy edge %0d", what, trip_time[follower], copy_edge));
    vs_trip_expect_cause(follower, 4'(CAUSE_INTERLOCK), 4'(CAUSE_INTERLOCK) | 4'(CAUSE_GROUP), what);
    expect_read(chan_addr(follower, REG_CH_STATUS), 32'h1 << CH_STATUS_TRIP, $sformatf("%s: follower CH_STATUS", what));
    foreach (members[i]) begin
      expect_tripped(members[i], 1'b1, what);
      if (members[i] == follower) continue;
      check(trip_time[members[i]] == copy_edge + 1,
            $sformatf("%s: channel %0d TRIP_TIME %0d, copy edge %0d", what, members[i], trip_time[members[i]], copy_edge));
      vs_trip_expect_cause(members[i], 4'(CAUSE_GROUP), 4'(CAUSE_GROUP), what);
      expect_read(chan_addr(members[i], REG_CH_STATUS), (32'h1 << CH_STATUS_TRIP) | (32'h1 << CH_STATUS_GROUP_TRIP),
                  $sformatf("%s: channel %0d CH_STATUS", what, members[i]));
    end

    // Open loop after the re-arm, from zero to the committed values
    vs_trip_force_cavities(members, 1'b1);
    wait_clocks(60);
    expect_drive_zero(leader, what);
    interlocks.close_chain(follower, $urandom_range(12499, 1));
    wait_clocks(16);
    for (int i = 1; i < members.size(); i++) rearm(members[i], rearm_done[members[i]]);
    rearm(leader, rearm_done[leader]);
    wait_clock(rearm_done[leader] + FRAME_CLOCKS * RAMP_CHECK_FRAMES + 100);
    record_dac = 1'b0;
    foreach (members[i]) expect_tripped(members[i], 1'b0, $sformatf("%s, re-armed", what));
    check_trip_record(leader, start + TRIP_LATENCY_LIMIT - 1, rearm_done[leader], trip_time[leader], 1'b0, what);
    for (int i = 1; i < members.size(); i++) begin
      vs_trip_check_line(members[i], trip_time[members[i]], rearm_done[members[i]], what);
    end
    sel_trip_first_drive(leader, MODE_IQ, start + TRIP_LATENCY_LIMIT - 1, rearm_done[leader], what);
    open_loop_model(1'b0, 150.0, 200.0, real'(new_amp), real'(new_phase));
    check_open_loop(leader, rearm_done[leader], 1'b0, $sformatf("%s, re-armed", what));

    // Closed loop at the committed setpoint, from empty cavities
    drop_interlock(leader, clock_count + 8, $urandom_range(12499, 1));
    wait_clocks(1200);
    foreach (members[i]) expect_tripped(members[i], 1'b1, $sformatf("%s, tripped again", what));
    vs_trip_force_cavities(members, 1'b0);
    interlocks.close_chain(leader, $urandom_range(12499, 1));
    wait_clocks(80);
    foreach (members[i]) wait_cavity_empty(members[i]);
    for (int i = 1; i < members.size(); i++) rearm(members[i], rearm_done[members[i]]);
    rearm(leader, rearm_done[leader]);
    wait_clocks(REARM_WINDOW);
    vs_trip_clear_status(members);
    foreach (members[i]) vs_trip_expected[members[i]] = 1'b0;
    wait_clocks(2800);
    read_chan(leader, REG_VS_AMP, value);
    check(real'(value[17:0]) > 0.98 * real'(new_amp) && real'(value[17:0]) < 1.02 * real'(new_amp),
          $sformatf("%s: VS_AMP %0d at the committed setpoint %0d", what, value[17:0], new_amp));
    read_chan(leader, REG_VS_PHASE, value);
    phase_error = wrap_deg(phase18_to_deg(real'(value[17:0]) - real'(new_phase)));
    check(abs_real(phase_error) < 1.0, $sformatf("%s: VS_PHASE %0d off the committed %0d by %.2f degrees", what,
                                                 value[17:0], new_phase, phase_error));
    foreach (members[i]) expect_state(members[i], 1'b0, 1'b1, $sformatf("%s, closed again", what));
  endtask

  task automatic test_vs_trip_commit();
    int members[$];
    void'($urandom(32'd5151));
    vs_trip_dropout_loops(vs_trip_layout());
    readable_phase(VS_TRIP_LEADER, REG_CAV_AMP, cavity_phase);
    readable_phase(VS_TRIP_LEADER, REG_FWD_AMP, forward_phase);
    set_forward_limits(NUM_CHANNELS);
    vs_trip_members(vs_trip_plan, VS_TRIP_LEADER, members);
    vs_trip_case(members[members.size()-1], FF_TRIP_BY_COLLAPSE, 1'b1);
    vs_trip_commit_case();
    vs_trip_watch_report(1'b1);
  endtask

  // RE-ARM ORDER
  // The leader's re-arm is refused while a follower is tripped and changes
  // nothing else. Followers re-arm one at a time without tripping each other
  // again, and the leader's DAC stays zero until its own re-arm and the first
  // drive after it, which ramps from zero with the cavity inputs held at zero.
  task automatic vs_trip_refused_leader(input int leader, input int members[$], input string what);
    longint done;
    rearm(leader, done);
    wait_clocks(4);
    expect_read(chan_addr(leader, REG_CH_STATUS), (32'h1 << CH_STATUS_REARM_REFUSED) | (32'h1 << CH_STATUS_REARM_GROUP),
                $sformatf("%s: leader CH_STATUS", what));
    expect_tripped(leader, 1'b1, what);
    foreach (members[i]) begin
      vs_trip_expect_kept(members[i], what);
      if (members[i] != leader) begin
        expect_read(chan_addr(members[i], REG_CH_STATUS), 32'h0, $sformatf("%s: channel %0d CH_STATUS", what, members[i]));
      end
    end
    apb.write_ok(chan_addr(leader, REG_CH_STATUS), VS_TRIP_STATUS_ALL);
  endtask

  task automatic test_vs_rearm();
    int members[$];
    int leader;
    int first;
    longint start;
    longint trip_time[NUM_CHANNELS];
    longint rearm_done[NUM_CHANNELS];
    longint done;
    string what;

    vs_trip_start_loops(vs_trip_layout());
    leader = VS_TRIP_LEADER;
    vs_trip_members(vs_trip_plan, leader, members);
    first = members[1];
    foreach (members[i]) vs_trip_expected[members[i]] = 1'b1;
    clear_records();
    record_dac = 1'b1;
    start = clock_count + 100;
    drop_interlock(first, start, $urandom_range(12499, 1));
    wait_clock(start + 24);
    foreach (members[i]) read_trip_time(members[i], trip_time[members[i]]);
    check(trip_time[first] >= start && trip_time[first] <= start + TRIP_LATENCY_LIMIT - 1,
          $sformatf("follower %0d interlock: TRIP_TIME %0d, start edge %0d", first, trip_time[first], start));
    foreach (members[i]) begin
      expect_tripped(members[i], 1'b1, "group tripped by a follower's interlock");
      if (members[i] != first) begin
        check(trip_time[members[i]] == trip_time[first] + 1,
              $sformatf("channel %0d TRIP_TIME %0d, follower %0d latched at %0d", members[i], trip_time[members[i]],
                        first, trip_time[first]));
      end
    end

    // The follower's own source refuses its re-arm, without the group bit.
    vs_trip_clear_status(members);
    rearm(first, done);
    wait_clocks(4);
    expect_read(chan_addr(first, REG_CH_STATUS), 32'h1 << CH_STATUS_REARM_REFUSED,
                "follower re-armed with its interlock low: CH_STATUS");
    expect_tripped(first, 1'b1, "follower re-armed with its interlock low");
    interlocks.close_chain(first, $urandom_range(12499, 1));
    wait_clocks(80);
    vs_trip_force_cavities(members, 1'b1);
    vs_trip_clear_status(members);
    foreach (members[i]) vs_trip_snapshot(members[i]);

    // Leader first
    vs_trip_refused_leader(leader, members, "leader re-armed with every follower tripped");

    // Followers one at a time
    for (int i = 1; i < members.size(); i++) begin
      what = $sformatf("follower %0d re-armed", members[i]);
      rearm(members[i], rearm_done[members[i]]);
      wait_clocks(REARM_WINDOW);
      for (int k = 0; k < members.size(); k++) begin
        expect_tripped(members[k], k == 0 || k > i, $sformatf("%s: channel %0d", what, members[k]));
        expect_read(chan_addr(members[k], REG_CH_STATUS), 32'h0, $sformatf("%s: channel %0d CH_STATUS", what, members[k]));
        vs_trip_expect_kept(members[k], what);
      end
      wait_clocks(40);
      expect_tripped(members[i], 1'b0, $sformatf("%s, 40 clocks later", what));
      if (i < members.size() - 1) vs_trip_refused_leader(leader, members, $sformatf("%s: leader re-armed with a follower still tripped", what));
    end

    // Leader last
    what = "leader re-armed after its followers";
    rearm(leader, rearm_done[leader]);
    wait_clocks(REARM_WINDOW);
    foreach (members[i]) begin
      expect_tripped(members[i], 1'b0, $sformatf("%s: channel %0d", what, members[i]));
      expect_read(chan_addr(members[i], REG_CH_STATUS), 32'h0, $sformatf("%s: channel %0d CH_STATUS", what, members[i]));
      vs_trip_expect_kept(members[i], what);
    end
    wait_clock(rearm_done[leader] + FRAME_CLOCKS * RAMP_CHECK_FRAMES + 100);
    record_dac = 1'b0;
    check_trip_record(leader, start + TRIP_LATENCY_LIMIT - 1, rearm_done[leader], trip_time[leader], 1'b0, what);
    for (int i = 1; i < members.size(); i++) begin
      vs_trip_check_line(members[i], trip_time[members[i]], rearm_done[members[i]], what);
    end
    sel_trip_first_drive(leader, MODE_IQ, start + TRIP_LATENCY_LIMIT - 1, rearm_done[leader], what);
    open_loop_model(1'b0, real'(TRIP_RAMP_STEP), 0.0, real'(HOLD_IQ_SP_AMP), real'(HOLD_IQ_SP_PHASE));
    check_open_loop(leader, rearm_done[leader], 1'b0, what);
    vs_trip_check_steady(leader, start, rearm_done[leader] + 100, what);
    vs_trip_expect_untouched("after the re-arms");
    vs_trip_watch_report(1'b1);
  endtask

  // JOINING A GROUP WHILE TRIPPED
  // Channel 0 stands alone and trips, and is then committed as a follower of
  // the running channel 2 (in the large build already the leader of follower
  // 4). The leader's group source is high from the first clock of the new
  // membership, so it latches at that clock's edge and its gate holds the DAC
  // at zero from the same edge. Then channel 0 trips on the copy edge itself.
  task automatic test_vs_join_tripped();
    vs_trip_setting_t alone;
    vs_trip_setting_t joined;
    logic [31:0] banks;
    int members[$];
    int joiner;
    int leader;
    int latch_offset;
    longint start;
    longint boundary;
    longint copy_edge;
    longint joiner_time;
    longint trip_time[NUM_CHANNELS];
    longint rearm_done[NUM_CHANNELS];
    longint done;
    int nonzero;
    string what;

    joiner = 0;
    leader = VS_TRIP_LEADER;
    alone = vs_trip_layout();
    alone.leader[joiner] = joiner;
    if (NUM_CHANNELS == 3) alone.shift[leader] = 0;
    joined = alone;
    joined.leader[joiner] = leader;
    vs_trip_members(joined, leader, members);
    banks = 32'h1 << (COMMIT_CHAN_BIT + joiner);
    vs_trip_start_loops(alone);
    vs_trip_measure_latch(joiner, latch_offset);

    // Joiner tripped
    vs_trip_expected[joiner] = 1'b1;
    start = clock_count + 40;
    drop_interlock(joiner, start, $urandom_range(12499, 1));
    wait_clocks(24);
    read_trip_time(joiner, joiner_time);
    check(joiner_time >= start && joiner_time <= start + TRIP_LATENCY_LIMIT - 1,
          $sformatf("channel %0d interlock: TRIP_TIME %0d, start edge %0d", joiner, joiner_time, start));
    interlocks.close_chain(joiner, $urandom_range(12499, 1));
    wait_clocks(80);
    expect_tripped(joiner, 1'b1, "joiner tripped before its commit");

    // Membership lands
    what = $sformatf("tripped channel %0d committed as a follower of %0d", joiner, leader);
    foreach (members[i]) vs_trip_expected[members[i]] = 1'b1;
    vs_trip_clear_status(members);
    write_chan(joiner, REG_VS_CTRL, vs_trip_ctrl_word(leader, 0));
    clear_records();
    record_dac = 1'b1;
    boundary = vs_trip_boundary(40);
    fork
      commit_at(banks, boundary);
      vs_trip_land(joined, boundary);
    join
    wait_clocks(40);
    expect_read(global_addr(REG_COMMIT), 32'h0, $sformatf("%s: commit landed", what));
    vs_trip_expect_roles(joined, what);
    foreach (members[i]) read_trip_time(members[i], trip_time[members[i]]);
    check(trip_time[leader] == boundary,
          $sformatf("%s: leader TRIP_TIME %0d, membership from clock %0d", what, trip_time[leader], boundary));
    vs_trip_expect_cause(leader, 4'(CAUSE_GROUP), 4'(CAUSE_GROUP), what);
    check(trip_time[joiner] == joiner_time,
          $sformatf("%s: joiner TRIP_TIME %0d, was %0d", what, trip_time[joiner], joiner_time));
    vs_trip_expect_cause(joiner, 4'(CAUSE_INTERLOCK), 4'(CAUSE_INTERLOCK) | 4'(CAUSE_GROUP), what);
    expect_read(chan_addr(joiner, REG_CH_STATUS), 32'h0, $sformatf("%s: joiner CH_STATUS", what));
    foreach (members[i]) begin
      expect_tripped(members[i], 1'b1, what);
      if (members[i] == joiner) continue;
      expect_read(chan_addr(members[i], REG_CH_STATUS), (32'h1 << CH_STATUS_TRIP) | (32'h1 << CH_STATUS_GROUP_TRIP),
                  $sformatf("%s: channel %0d CH_STATUS", what, members[i]));
      if (members[i] == leader) continue;
      check(trip_time[members[i]] == boundary + 1,
            $sformatf("%s: follower %0d TRIP_TIME %0d, leader latched at %0d", what, members[i], trip_time[members[i]],
                      boundary));
      vs_trip_expect_cause(members[i], 4'(CAUSE_GROUP), 4'(CAUSE_GROUP), what);
    end
    check(dac_log[leader].exists(boundary - 1) && dac_log[leader][boundary-1] !== '0,
          $sformatf("%s: leader DAC still driving at edge %0d", what, boundary - 1));
    vs_trip_check_zero(leader, boundary, boundary + 32, what);

    // Joiner re-armed with its leader tripped: no drive anywhere
    what = $sformatf("channel %0d re-armed as a follower of tripped %0d", joiner, leader);
    vs_trip_force_cavities(members, 1'b1);
    rearm(joiner, rearm_done[joiner]);
    wait_clocks(REARM_WINDOW);
    expect_tripped(joiner, 1'b0, what);
    expect_read(chan_addr(joiner, REG_CH_STATUS), 32'h0, $sformatf("%s: CH_STATUS", what));
    expect_tripped(leader, 1'b1, $sformatf("%s: leader", what));
    wait_clocks(100);
    vs_trip_check_zero(leader, boundary, clock_count - 2, what);

    // Leader re-armed last: the drive ramps from zero
    for (int i = 1; i < members.size(); i++) begin
      if (members[i] != joiner) rearm(members[i], rearm_done[members[i]]);
    end
    rearm(leader, rearm_done[leader]);
    wait_clock(rearm_done[leader] + FRAME_CLOCKS * RAMP_CHECK_FRAMES + 100);
    record_dac = 1'b0;
    what = $sformatf("leader %0d re-armed after %0d joined tripped", leader, joiner);
    foreach (members[i]) expect_tripped(members[i], 1'b0, what);
    check_trip_record(leader, boundary, rearm_done[leader], trip_time[leader], 1'b0, what);
    sel_trip_first_drive(leader, MODE_IQ, boundary, rearm_done[leader], what);
    open_loop_model(1'b0, real'(TRIP_RAMP_STEP), 0.0, real'(HOLD_IQ_SP_AMP), real'(HOLD_IQ_SP_PHASE));
    check_open_loop(leader, rearm_done[leader], 1'b0, what);

    // Joiner alone again, every loop closed
    drop_interlock(leader, clock_count + 8, $urandom_range(12499, 1));
    wait_clocks(24);
    write_chan(joiner, REG_VS_CTRL, vs_trip_ctrl_word(joiner, 0));
    boundary = vs_trip_boundary(16);
    fork
      commit_at(banks, boundary);
      vs_trip_land(alone, boundary);
    join
    wait_clocks(8);
    vs_trip_expect_roles(alone, "joiner alone again");
    vs_trip_force_cavities(members, 1'b0);
    interlocks.close_chain(leader, $urandom_range(12499, 1));
    wait_clocks(80);
    foreach (members[i]) wait_cavity_empty(members[i]);
    for (int i = members.size() - 1; i >= 0; i--) rearm(members[i], done);
    wait_clocks(REARM_WINDOW);
    vs_trip_clear_status(members);
    foreach (members[i]) vs_trip_expected[members[i]] = 1'b0;
    wait_clocks(VS_TRIP_SETTLE_CLOCKS);
    vs_trip_expect_running("loops closed again");

    // TRIP LATCHED ON THE LANDING EDGE
    what = $sformatf("channel %0d latched on the edge where it joins %0d", joiner, leader);
    foreach (members[i]) vs_trip_expected[members[i]] = 1'b1;
    write_chan(joiner, REG_VS_CTRL, vs_trip_ctrl_word(leader, 0));
    clear_records();
    record_dac = 1'b1;
    boundary = ((clock_count + 112) / SLOT_CLOCKS) * SLOT_CLOCKS;
    copy_edge = boundary - 1;
    start = copy_edge - latch_offset;
    fork
      commit_at(banks, boundary);
      drop_interlock(joiner, start, $urandom_range(12499, 1));
      vs_trip_land(joined, boundary);
    join
    wait_clocks(24);
    expect_read(global_addr(REG_COMMIT), 32'h0, $sformatf("%s: commit landed", what));
    vs_trip_expect_roles(joined, what);
    foreach (members[i]) read_trip_time(members[i], trip_time[members[i]]);
    check(trip_time[joiner] == copy_edge, $sformatf("%s: joiner TRIP_TIME %0d, copy edge %0d", what,
                                                    trip_time[joiner], copy_edge));
    vs_trip_expect_cause(joiner, 4'(CAUSE_INTERLOCK), 4'(CAUSE_INTERLOCK) | 4'(CAUSE_GROUP), what);
    expect_read(chan_addr(joiner, REG_CH_STATUS), 32'h1 << CH_STATUS_TRIP, $sformatf("%s: joiner CH_STATUS", what));
    check(trip_time[leader] == copy_edge + 1, $sformatf("%s: leader TRIP_TIME %0d, copy edge %0d", what,
                                                        trip_time[leader], copy_edge));
    vs_trip_expect_cause(leader, 4'(CAUSE_GROUP), 4'(CAUSE_GROUP), what);
    foreach (members[i]) begin
      expect_tripped(members[i], 1'b1, what);
      if (members[i] == joiner) continue;
      expect_read(chan_addr(members[i], REG_CH_STATUS), (32'h1 << CH_STATUS_TRIP) | (32'h1 << CH_STATUS_GROUP_TRIP),
                  $sformatf("%s: channel %0d CH_STATUS", what, members[i]));
      if (members[i] == leader) continue;
      // The joiner's trip event of the copy clock is seen in the next clock
      // with that clock's membership, so it reaches the earlier follower then.
      check(trip_time[members[i]] == copy_edge + 1,
            $sformatf("%s: follower %0d TRIP_TIME %0d, copy edge %0d", what, members[i], trip_time[members[i]],
                      copy_edge));
      vs_trip_expect_cause(members[i], 4'(CAUSE_GROUP), 4'(CAUSE_GROUP), what);
    end
    check(dac_log[leader].exists(copy_edge) && dac_log[leader][copy_edge] !== '0,
          $sformatf("%s: leader DAC still driving at the copy edge %0d", what, copy_edge));
    nonzero = 0;
    for (longint e = copy_edge + 1; e <= copy_edge + 32; e++) if (dac_log[leader][e] !== '0) nonzero++;
    check(nonzero == 0, $sformatf("%s: %0d nonzero leader DAC words from edge %0d", what, nonzero, copy_edge + 1));

    interlocks.close_chain(joiner, $urandom_range(12499, 1));
    wait_clocks(80);
    foreach (members[i]) wait_cavity_empty(members[i]);
    for (int i = 1; i < members.size(); i++) rearm(members[i], rearm_done[members[i]]);
    rearm(leader, rearm_done[leader]);
    wait_clocks(REARM_WINDOW);
    foreach (members[i]) expect_tripped(members[i], 1'b0, $sformatf("%s, re-armed", what));
    wait_clock(rearm_done[leader] + 110);
    record_dac = 1'b0;
    check_trip_record(leader, copy_edge + 1, rearm_done[leader], trip_time[leader], 1'b0, what);
    for (int i = 1; i < members.size(); i++) begin
      vs_trip_check_line(members[i], trip_time[members[i]], rearm_done[members[i]], what);
    end
    vs_trip_check_steady(leader, start, rearm_done[leader] + 100, what);
    foreach (members[i]) vs_trip_expected[members[i]] = 1'b0;
    vs_trip_watch_report(1'b1);
  endtask

  // SUM MODEL
  // Membership and shifts are those of clock 4m + 19 and the taps those of
  // clock 4m + 9, each from the set committed last at or before it.
  localparam int VS_TRIP_TAP_CLOCK = 9;

  function automatic int vs_trip_setting_at(input longint clock);
    int index;
    index = 0;
    for (int i = 0; i < vs_trip_history.size(); i++) begin
      if (vs_trip_history[i].from_clock <= clock) index = i;
    end
    return index;
  endfunction

  function automatic int vs_trip_sat18(input longint value);
    if (value > 131071) return 131071;
    if (value < -131072) return -131072;
    return int'(value);
  endfunction

  function automatic void vs_trip_expected_sum(input int ch, input longint frame, output int re, output int im,
                                               output bit saturated);
    vs_trip_setting_t members;
    vs_trip_setting_t taps;
    longint w_re;
    longint w_im;
    longint r;
    int group;
    int s;
    members = vs_trip_history[vs_trip_setting_at(4 * frame + CAVITY_OUT_CLOCK)];
    taps = vs_trip_history[vs_trip_setting_at(4 * frame + VS_TRIP_TAP_CLOCK)];
    group = vs_trip_group(members, ch);
    w_re = 0;
    w_im = 0;
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      if (vs_trip_group(members, k) != group) continue;
      w_re += vs_trip_sat18(8 * longint'(taps.tap_re[k]) * VS_TRIP_DC_WORD);
      w_im += vs_trip_sat18(8 * longint'(taps.tap_im[k]) * VS_TRIP_DC_WORD);
    end
    s = members.shift[group];
    r = (s > 0) ? (longint'(1) << (s - 1)) : 0;
    re = vs_trip_sat18((w_re + r) >>> s);
    im = vs_trip_sat18((w_im + r) >>> s);
    saturated = (w_re + r) >>> s != longint'(re) || (w_im + r) >>> s != longint'(im);
  endfunction

  function automatic logic [31:0] vs_trip_word(input int re, input int im);
    logic [17:0] i18;
    logic [17:0] q18;
    i18 = 18'(re);
    q18 = 18'(im);
    return {q18[17:2], i18[17:2]};
  endfunction

  function automatic logic [31:0] vs_trip_expected_word(input int ch, input longint frame);
    int re;
    int im;
    bit saturated;
    vs_trip_expected_sum(ch, frame, re, im, saturated);
    return vs_trip_word(re, im);
  endfunction

  // FORCED CAVITY WORDS
  // Plant off, every cavity input at VS_TRIP_DC_WORD, every buffer on the sum
  // with the steady post count
  task automatic vs_trip_dc_start();
    logic [31:0] banks;
    plant_on = 1'b0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      adc_force_word[1+2*ch] = {16'(VS_TRIP_DC_WORD), 16'(VS_TRIP_DC_WORD)};
      adc_forced[1+2*ch] = 1'b1;
      vs_trip_dac_zero[ch] = 1'b0;
      vs_trip_expected[ch] = 1'b0;
    end
    vs_trip_history.delete();
    vs_trip_history.push_back(vs_trip_standalone());
    vs_trip_plan = vs_trip_standalone();
    vs_trip_watch_start();
    banks = commit_all_channels();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      write_chan(ch, REG_CAPTURE_CTRL, capture_ctrl(CAPTURE_SUM, 0, VS_TRIP_STEADY_POST));
    end
    commit_and_wait(banks, 40);
    wait_clocks(160);
  endtask

  // Shadow writes of every VS_CTRL and tap 0 that differ from the last set
  task automatic vs_trip_write(input vs_trip_setting_t setting, output logic [31:0] banks);
    vs_trip_setting_t last;
    last = vs_trip_history[vs_trip_history.size()-1];
    banks = '0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (setting.leader[ch] != last.leader[ch] || setting.shift[ch] != last.shift[ch]) begin
        write_chan(ch, REG_VS_CTRL, vs_trip_ctrl_word(setting.leader[ch], setting.shift[ch]));
        banks[COMMIT_CHAN_BIT+ch] = 1'b1;
      end
      if (setting.tap_re[ch] != last.tap_re[ch] || setting.tap_im[ch] != last.tap_im[ch]) begin
        write_chan(ch, REG_CAV_TAP, 32'(setting.tap_re[ch] * 65536));
        write_chan(ch, REG_CAV_TAP + 10'(TAP_IM_OFFSET), 32'(setting.tap_im[ch] * 65536));
        banks[COMMIT_CHAN_BIT+ch] = 1'b1;
      end
    end
  endtask

  // The commit lands at `boundary`, and the set counts from that clock on.
  task automatic vs_trip_commit(input vs_trip_setting_t setting, input logic [31:0] banks, input longint boundary);
    check(banks != 0 && clock_count < boundary - 6,
          $sformatf("commit %h planned for boundary %0d in clock %0d", banks, boundary, clock_count));
    setting.from_clock = boundary;
    vs_trip_history.push_back(setting);
    fork
      vs_trip_land(setting, boundary);
    join_none
    commit_at(banks, boundary);
  endtask

  task automatic vs_trip_apply(input vs_trip_setting_t setting, input string what);
    logic [31:0] banks;
    longint boundary;
    vs_trip_write(setting, banks);
    boundary = vs_trip_boundary(8);
    vs_trip_commit(setting, banks, boundary);
    wait_clock(boundary + 80);
    expect_read(global_addr(REG_COMMIT), 32'h0, $sformatf("%s: commit landed", what));
  endtask

  task automatic vs_trip_expect_detector(input int ch, input int re, input int im, input string what);
    logic [31:0] amp;
    logic [31:0] phase;
    real expected_amp;
    real expected_phase;
    real phase_error;
    read_chan(ch, REG_VS_AMP, amp);
    read_chan(ch, REG_VS_PHASE, phase);
    expected_amp = CORDIC_GAIN * hypot(real'(re), real'(im));
    check(abs_real(real'(amp[17:0]) - expected_amp) <= VS_TRIP_AMP_TOLERANCE,
          $sformatf("%s: channel %0d VS_AMP %0d, detector of the sum %0d %0d gives %.1f", what, ch, amp[17:0], re, im,
                    expected_amp));
    if (hypot(real'(re), real'(im)) < 16384.0) return;
    expected_phase = $atan2(real'(im), real'(re)) / (2.0 * PI) * 262144.0;
    phase_error = real'(phase[17:0]) - expected_phase;
    phase_error -= 262144.0 * $floor((phase_error + 131072.0) / 262144.0);
    check(abs_real(phase_error) <= VS_TRIP_PHASE_TOLERANCE,
          $sformatf("%s: channel %0d VS_PHASE %0d, detector of the sum %0d %0d gives %.1f", what, ch, phase[17:0], re,
                    im, expected_phase < 0.0 ? expected_phase + 262144.0 : expected_phase));
  endtask

  // Re-arm and trigger in one write: the words are the frames presented after
  // that clock, from address 0, and the pointer rests at the post count - 1.
  task automatic vs_trip_capture_now(input int ch, input string what);
    logic [31:0] value;
    longint done;
    longint trigger;
    longint first;
    longint seen;
    int pointer;
    int bad;
    bit exact;
    timed_write(chan_addr(ch, REG_CAPTURE_CMD), (32'h1 << CAPTURE_CMD_REARM) | (32'h1 << CAPTURE_CMD_TRIGGER), done);
    trigger = done + 1;
    first = capture_first_frame(CAPTURE_LATENCY_SUM, trigger);
    capture_wait_frozen(ch, trigger + 4 * (VS_TRIP_STEADY_POST + 2) + 40, seen, exact);
    capture_read_pointer(ch, pointer);
    check(pointer == VS_TRIP_STEADY_POST - 1,
          $sformatf("%s: channel %0d CAPTURE_POINTER %0d after a re-arm and trigger with a count of %0d", what, ch,
                    pointer, VS_TRIP_STEADY_POST));
    bad = 0;
    for (int a = 0; a < VS_TRIP_STEADY_POST; a++) begin
      capture_window_read(ch, a, value);
      if (value !== vs_trip_expected_word(ch, first + a)) begin
        bad++;
        note($sformatf("%s: channel %0d address %0d holds %h, frame %0d of the sum gives %h", what, ch, a, value,
                       first + a, vs_trip_expected_word(ch, first + a)));
      end
    end
    check(bad == 0, $sformatf("%s: channel %0d has %0d of %0d captured sum words off the model", what, ch, bad,
                              VS_TRIP_STEADY_POST));
    apb.write_ok(chan_addr(ch, REG_CH_STATUS), 32'h1 << CH_STATUS_CAPTURE_FROZEN);
  endtask

  // Roles, VS_AMP and VS_PHASE, and captured words of every channel under the
  // set committed last. A follower reads its leader's sum, word for word.
  task automatic vs_trip_expect_sums(input string what);
    vs_trip_setting_t setting;
    logic [31:0] amp[NUM_CHANNELS];
    logic [31:0] phase[NUM_CHANNELS];
    longint frame;
    int re;
    int im;
    int group;
    bit saturated;
    setting = vs_trip_history[vs_trip_history.size()-1];
    check(clock_count > setting.from_clock + 60, $sformatf("%s: sums checked %0d clocks after the landing", what,
                                                           clock_count - setting.from_clock));
    vs_trip_expect_roles(setting, what);
    frame = clock_count / 4;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      vs_trip_expected_sum(ch, frame, re, im, saturated);
      note($sformatf("%s: channel %0d, %s, sum %0d %0d", what, ch, vs_trip_role_name(vs_trip_role(setting, ch)), re, im));
      vs_trip_expect_detector(ch, re, im, what);
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      read_chan(ch, REG_VS_AMP, amp[ch]);
      read_chan(ch, REG_VS_PHASE, phase[ch]);
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      group = vs_trip_group(setting, ch);
      if (group == ch) continue;
      check(amp[ch] == amp[group] && phase[ch] == phase[group],
            $sformatf("%s: follower %0d VS_AMP %0d VS_PHASE %0d, leader %0d reads %0d %0d", what, ch, amp[ch],
                      phase[ch], group, amp[group], phase[group]));
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) vs_trip_capture_now(ch, what);
  endtask

  // One capture across a commit: the buffer re-armed before the landing and a
  // host trigger on the write edge of a written frame at least two frames
  // after every step, or one clock before it. Every word from address 0 is
  // compared with the sum of its frame.
  task automatic vs_trip_capture_across(input int ch, input vs_trip_setting_t setting, input int decim_log2,
                                        input int post, input bit early, input string what);
    logic [31:0] banks;
    logic [31:0] value;
    logic [31:0] expected;
    logic [31:0] previous;
    longint step;
    longint boundary;
    longint rearm_clock;
    longint first;
    longint target;
    longint planned;
    longint trigger;
    longint trigger_frame;
    longint freeze_edge;
    longint seen;
    longint done;
    longint frames[$];
    int pointer;
    int bad;
    int steps;
    bit exact;

    step = longint'(1) << decim_log2;
    what = $sformatf("%s, channel %0d, decimation 2^%0d, post %0d, trigger %s the write edge", what, ch, decim_log2,
                     post, early ? "one clock before" : "on");
    write_chan(ch, REG_CAPTURE_CTRL, capture_ctrl(CAPTURE_SUM, decim_log2, post));
    commit_and_wait(32'h1 << (COMMIT_CHAN_BIT + ch), 40);
    vs_trip_write(setting, banks);
    boundary = vs_trip_boundary(64);
    capture_rearm_clear(ch, CAPTURE_LATENCY_SUM, rearm_clock);
    vs_trip_commit(setting, banks, boundary);
    first = capture_first_frame(CAPTURE_LATENCY_SUM, rearm_clock);
    target = boundary / 4 + 1;
    target = first + ((target - first + step - 1) / step) * step;
    planned = capture_write_edge(CAPTURE_LATENCY_SUM, target) - longint'(early);
    check(clock_count < planned - 3, $sformatf("%s: trigger planned for clock %0d too late", what, planned));
    wait_clock(planned - 3);
    timed_write(chan_addr(ch, REG_CAPTURE_CMD), 32'h1 << CAPTURE_CMD_TRIGGER, done);
    trigger = done + 1;
    check(trigger == planned, $sformatf("%s: trigger acts in clock %0d, planned %0d", what, trigger, planned));

    trigger_frame = capture_trigger_frame(CAPTURE_LATENCY_SUM, first, decim_log2, trigger);
    for (longint m = first; m <= trigger_frame + post * step; m += step) frames.push_back(m);
    freeze_edge = (post == 0) ? trigger : capture_write_edge(CAPTURE_LATENCY_SUM, trigger_frame + post * step);
    capture_wait_frozen(ch, freeze_edge + 200, seen, exact);
    if (seen < 0) return;
    capture_check_freeze(freeze_edge, seen, exact, what);
    capture_read_pointer(ch, pointer);
    check(pointer == frames.size() - 1,
          $sformatf("%s: CAPTURE_POINTER %0d, expected %0d (frames %0d to %0d, trigger frame %0d)", what, pointer,
                    frames.size() - 1, first, frames[frames.size()-1], trigger_frame));
    bad = 0;
    steps = 0;
    foreach (frames[a]) begin
      capture_window_read(ch, a, value);
      expected = vs_trip_expected_word(ch, frames[a]);
      if (a > 0 && expected != previous) steps++;
      previous = expected;
      if (value !== expected) begin
        bad++;
        if (bad <= 4) note($sformatf("%s: address %0d holds %h, frame %0d of the sum gives %h", what, a, value,
                                     frames[a], expected));
      end
    end
    note($sformatf("%s: frames %0d to %0d from address 0, landing in clock %0d, %0d steps in the record", what, first,
                   frames[frames.size()-1], boundary, steps));
    check(steps > 0, $sformatf("%s: the sum does not step inside the record", what));
    check(bad == 0, $sformatf("%s: %0d of %0d words differ from the sums of their frames", what, bad, frames.size()));
    write_chan(ch, REG_CAPTURE_CTRL, capture_ctrl(CAPTURE_SUM, 0, VS_TRIP_STEADY_POST));
    commit_and_wait(32'h1 << (COMMIT_CHAN_BIT + ch), 40);
    apb.write_ok(chan_addr(ch, REG_CH_STATUS), VS_TRIP_STATUS_ALL);
  endtask

  // OVERFLOW OF THE SUM
  // The leader's flag rises at the edge ending clock 4m + 20 of the first
  // frame m that saturates. A read completing at `offset` clocks from that
  // edge must find it clear, and the read two clocks later set.
  task automatic vs_trip_overflow_case(input int leader, input vs_trip_setting_t setting, input int offset,
                                       input string what);
    logic [31:0] banks;
    logic [31:0] earlier;
    logic [31:0] later;
    longint boundary;
    longint frame;
    longint set_edge;
    int re;
    int im;
    bit saturated;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) apb.write_ok(chan_addr(ch, REG_CH_STATUS), VS_TRIP_STATUS_ALL);
    vs_trip_write(setting, banks);
    boundary = vs_trip_boundary(24);
    vs_trip_commit(setting, banks, boundary);
    frame = -1;
    for (longint m = boundary / 4 - 8; m < boundary / 4 + 8 && frame < 0; m++) begin
      vs_trip_expected_sum(leader, m, re, im, saturated);
      if (saturated) frame = m;
    end
    check(frame > 0, $sformatf("%s: no saturating frame in the model", what));
    set_edge = 4 * frame + SUM_OUT_CLOCK;
    vs_trip_placed_reads(chan_addr(leader, REG_CH_STATUS), set_edge + offset, earlier, later, what);
    check(!earlier[CH_STATUS_VS_OVERFLOW] && later[CH_STATUS_VS_OVERFLOW],
          $sformatf("%s: CH_STATUS %h in clock %0d and %h in clock %0d, first saturating frame %0d flags at edge %0d",
                    what, earlier, set_edge + offset, later, set_edge + offset + 2, frame, set_edge));
    wait_clock(boundary + 80);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      expect_read(chan_addr(ch, REG_CH_STATUS), (ch == leader) ? (32'h1 << CH_STATUS_VS_OVERFLOW) : 32'h0,
                  $sformatf("%s: channel %0d CH_STATUS", what, ch));
    end
  endtask

  task automatic test_vs_capture();
    vs_trip_setting_t setting;
    vs_trip_dc_start();
    vs_trip_expect_sums("every channel alone");

    // Group of three at shift 2, in the large build also a pair at shift 1
    // and a channel alone at shift 3
    setting = vs_trip_standalone();
    vs_trip_leaders(setting, "111", "111445");
    vs_trip_shifts(setting, "020", "020013");
    vs_trip_taps(setting, "+++", "0+0", "+++-0+", "0+00+-");
    vs_trip_apply(setting, "groups");
    vs_trip_expect_sums("groups");

    // Steps of the sum placed around the write edges
    setting.tap_re[0] = -1;
    vs_trip_capture_across(1, setting, 0, 5, 1'b0, "tap change on a follower, leader captured");
    setting.shift[1] = 3;
    vs_trip_capture_across(0, setting, 0, 3, 1'b1, "shift change of the leader, follower captured");
    setting.leader[2] = 2;
    setting.tap_im[1] = -1;
    vs_trip_capture_across(1, setting, 2, 2, 1'b0, "follower 2 leaves and the leader's tap changes");
    setting.leader[2] = 1;
    setting.shift[2] = 2;
    vs_trip_capture_across(2, setting, 2, 4, 1'b1, "channel 2 joins again");
    setting.tap_im[2] = 1;
    vs_trip_capture_across(0, setting, 0, 0, 1'b0, "tap change on a follower, post count 0");
    vs_trip_expect_sums("groups after the steps");

    // Saturated sum of a group at shift 0, flagged on the leader only
    setting.tap_re[0] = 1;
    setting.tap_im[0] = 0;
    setting.tap_re[1] = 1;
    setting.tap_im[1] = 0;
    setting.tap_re[2] = 0;
    setting.tap_im[2] = 0;
    setting.shift[1] = 1;
    vs_trip_apply(setting, "group at the edge of saturation");
    vs_trip_expect_sums("group at the edge of saturation");
    setting.shift[1] = 0;
    vs_trip_overflow_case(1, setting, 0, "shift 0 saturates the sum");
    vs_trip_expect_sums("saturated sum");
    setting.shift[1] = 1;
    vs_trip_apply(setting, "back to shift 1");
    setting.tap_re[2] = 1;
    vs_trip_overflow_case(1, setting, -1, "a third tap saturates the sum");

    // All six channels in one group
    if (NUM_CHANNELS == 6) begin
      vs_trip_leaders(setting, "333", "333333");
      vs_trip_shifts(setting, "000", "000300");
      vs_trip_taps(setting, "+++", "000", "++++++", "000000");
      vs_trip_apply(setting, "six in one group");
      vs_trip_expect_sums("six in one group");
      vs_trip_taps(setting, "+++", "000", "---+--", "+-++0-");
      vs_trip_capture_across(5, setting, 0, 4, 1'b0, "six taps change");
      vs_trip_expect_sums("six in one group after the change");
    end
    capture_check_window_reads("every window read");
    vs_trip_watch_report(1'b1);
  endtask

  // MEMBERSHIP
  task automatic vs_trip_refused_writes();
    logic [31:0] data;
    bit err;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      expect_read(chan_addr(ch, REG_VS_CTRL), 32'(ch), $sformatf("channel %0d VS_CTRL after reset", ch));
      vs_trip_expect_role(ch, VS_STANDALONE, "after reset");
      for (int leader = NUM_CHANNELS; leader < 8; leader++) begin
        data = $urandom;
        data[2:0] = 3'(leader);
        apb.write(chan_addr(ch, REG_VS_CTRL), data, err);
        check(err, $sformatf("channel %0d VS_CTRL write %h naming channel %0d: no pslverr", ch, data, leader));
        expect_read(chan_addr(ch, REG_VS_CTRL), 32'(ch), $sformatf("channel %0d VS_CTRL after the refused %h", ch, data));
      end
      data = $urandom;
      data[2:0] = 3'((ch + 1) % NUM_CHANNELS);
      apb.write(chan_addr(ch, REG_VS_CTRL), data, err);
      check(!err, $sformatf("channel %0d VS_CTRL write %h refused", ch, data));
      expect_read(chan_addr(ch, REG_VS_CTRL), vs_trip_ctrl_word((ch + 1) % NUM_CHANNELS, int'(data[5:4])),
                  $sformatf("channel %0d VS_CTRL after writing %h", ch, data));
      apb.write_ok(chan_addr(ch, REG_VS_CTRL), vs_trip_ctrl_word(ch, 0));
    end
  endtask

  // A landing read on both sides: CH_STATE in clocks boundary + offset and
  // two clocks later shows the old role and then the new one.
  task automatic vs_trip_role_change(input int ch, input vs_trip_setting_t setting, input int offset,
                                     input string what);
    logic [31:0] banks;
    logic [31:0] earlier;
    logic [31:0] later;
    vs_role_e old_role;
    vs_role_e new_role;
    longint boundary;
    old_role = vs_trip_role(vs_trip_history[vs_trip_history.size()-1], ch);
    new_role = vs_trip_role(setting, ch);
    vs_trip_write(setting, banks);
    boundary = vs_trip_boundary(24);
    vs_trip_commit(setting, banks, boundary);
    vs_trip_placed_reads(chan_addr(ch, REG_CH_STATE), boundary + offset, earlier, later, what);
    check(vs_trip_state_role(earlier) == old_role && vs_trip_state_role(later) == new_role,
          $sformatf("%s: channel %0d role %s in clock %0d and %s in clock %0d, landing in clock %0d, expected %s then %s",
                    what, ch, vs_trip_role_name(vs_trip_state_role(earlier)), boundary + offset,
                    vs_trip_role_name(vs_trip_state_role(later)), boundary + offset + 2, boundary,
                    vs_trip_role_name(old_role), vs_trip_role_name(new_role)));
    wait_clock(boundary + 80);
  endtask

  // A channel that stops following starts as after a re-arm. With its cavity
  // input at zero the drive is the open-loop ramp from zero, and the DAC stays
  // zero up to the first drive that uses the first ramp step. The role ends at
  // the landing edge, so R is the clock before the landing.
  task automatic vs_trip_restart_case(input int ch, input vs_trip_setting_t setting, input string what);
    logic [31:0] banks;
    longint boundary;
    clear_records();
    record_dac = 1'b1;
    vs_trip_write(setting, banks);
    boundary = vs_trip_boundary(48);
    vs_trip_commit(setting, banks, boundary);
    wait_clock(boundary + FRAME_CLOCKS * RAMP_CHECK_FRAMES + 120);
    record_dac = 1'b0;
    vs_trip_expect_roles(setting, what);
    vs_trip_check_zero(ch, boundary - 32, boundary, what);
    sel_trip_first_drive(ch, MODE_IQ, boundary - 32, boundary - 2, what);
    open_loop_model(1'b0, real'(TRIP_RAMP_STEP), 0.0, real'(HOLD_IQ_SP_AMP), real'(HOLD_IQ_SP_PHASE));
    check_open_loop(ch, boundary - 2, 1'b0, what);
  endtask

  task automatic test_vs_membership();
    vs_trip_setting_t setting;
    logic [31:0] banks;
    vs_trip_dc_start();
    vs_trip_refused_writes();

    // Group of three, in the large build beside a pair and a channel alone
    setting = vs_trip_standalone();
    vs_trip_leaders(setting, "111", "111445");
    vs_trip_shifts(setting, "020", "020013");
    vs_trip_taps(setting, "++0", "0+-", "++0-0+", "0+-0+-");
    vs_trip_apply(setting, "group of three");
    vs_trip_expect_sums("group of three");

    // Channel 2 names follower 0 and runs alone, as does channel 5 naming
    // follower 3 in the large build.
    vs_trip_leaders(setting, "110", "110443");
    vs_trip_shifts(setting, "011", "011011");
    vs_trip_apply(setting, "invalid chain");
    vs_trip_expect_sums("invalid chain");

    // Membership changes while the sums run
    vs_trip_leaders(setting, "222", "222445");
    vs_trip_shifts(setting, "002", "002013");
    vs_trip_capture_across(2, setting, 0, 3, 1'b0, "invalid channel 2 becomes the leader of three");
    vs_trip_expect_sums("led by channel 2");
    setting.leader[1] = 1;
    setting.tap_re[0] = -1;
    vs_trip_capture_across(0, setting, 0, 4, 1'b1, "channel 1 leaves while a follower's tap changes");
    vs_trip_expect_sums("channel 1 alone");
    setting.leader[1] = 2;
    vs_trip_role_change(1, setting, -1, "channel 1 joins again");
    setting.leader[1] = 1;
    vs_trip_role_change(1, setting, -2, "channel 1 leaves again");
    setting.leader[2] = 0;
    vs_trip_role_change(0, setting, -2, "leader 2 names follower 0");
    vs_trip_expect_sums("leader 2 names follower 0");

    // Loops on the bench carrier with the cavity inputs at zero
    start_synth(HOLD_IQ_FREQ_WORD);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) adc_force_word[1+2*ch] = '0;
    vs_trip_leaders(setting, "111", "111445");
    banks = commit_all_channels();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      write_loop_gains(ch);
      write_chan(ch, REG_RAMP_AMP_STEP, 32'(TRIP_RAMP_STEP));
      write_chan(ch, REG_VS_CTRL, vs_trip_ctrl_word(setting.leader[ch], 0));
      setting.shift[ch] = 0;
    end
    vs_trip_commit(setting, banks, vs_trip_boundary(8));
    wait_commit_landed(banks, 40);
    wait_clocks(200);
    vs_trip_expect_roles(setting, "loops with followers 0 and 2");

    // Follower 2 leaves, then leader 1 stops naming itself.
    setting.leader[2] = 2;
    vs_trip_restart_case(2, setting, "follower 2 leaves the group");
    setting.leader[1] = 0;
    vs_trip_restart_case(0, setting, "leader 1 names its follower 0");
    check(vs_trip_role(setting, 0) == VS_INVALID && vs_trip_role(setting, 1) == VS_INVALID,
          "the model makes channels 0 and 1 invalid");
    vs_trip_watch_report(1'b1);
  endtask

  // RESET
  // Reset lands in back-to-back traffic with groups active, and the first
  // access after the release completes in clock 1. Every channel then stands
  // alone with VS_SHIFT 0, so its sum is its own cavity DDC output, and its
  // sum detector output equals its cavity detector output.
  task automatic test_vs_reset();
    vs_trip_setting_t setting;
    logic [31:0] banks;
    logic [31:0] value;
    logic [31:0] cavity;
    logic [31:0] sum;
    bit err;
    bit stop;
    int nonzero;
    int apart;
    plant_on = 1'b0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      adc_force_word[1+2*ch] = {16'(4000 + 1700 * ch), 16'(4000 + 1700 * ch)};
      adc_forced[1+2*ch] = 1'b1;
      vs_trip_dac_zero[ch] = 1'b0;
      vs_trip_expected[ch] = 1'b0;
    end
    vs_trip_watch_start();
    setting = vs_trip_standalone();
    vs_trip_leaders(setting, "110", "414041");
    vs_trip_shifts(setting, "020", "010020");
    banks = commit_all_channels();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      write_chan(ch, REG_VS_CTRL, vs_trip_ctrl_word(setting.leader[ch], setting.shift[ch]));
    end
    commit_and_wait(banks, 40);
    vs_trip_watch_followers(setting);
    wait_clocks(200);
    vs_trip_expect_roles(setting, "before the reset");
    apart = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      read_chan(ch, REG_CAV_AMP, cavity);
      read_chan(ch, REG_VS_AMP, sum);
      if (cavity != sum) apart++;
    end
    check(apart > 0, "before the reset: no sum differs from its own cavity");

    // Reset in traffic
    stop = 1'b0;
    fork
      while (!stop) begin
        case ($urandom_range(4, 0))
          0: apb.read(chan_addr($urandom_range(NUM_CHANNELS - 1, 0), REG_VS_AMP), value, err);
          1: apb.read(chan_addr($urandom_range(NUM_CHANNELS - 1, 0), REG_CH_STATE), value, err);
          2: apb.write(chan_addr($urandom_range(NUM_CHANNELS - 1, 0), REG_VS_CTRL),
                       vs_trip_ctrl_word($urandom_range(NUM_CHANNELS - 1, 0), $urandom_range(3, 0)), err);
          3: apb.write(global_addr(REG_COMMIT), 32'h1 << (COMMIT_CHAN_BIT + $urandom_range(NUM_CHANNELS - 1, 0)), err);
          default: apb.read(chan_addr($urandom_range(NUM_CHANNELS - 1, 0), REG_VS_CTRL), value, err);
        endcase
      end
      begin
        wait_clocks($urandom_range(160, 60));
        #($urandom_range(12000, 500) * 1ps);
        rst_n = 1'b0;
        stop = 1'b1;
      end
    join
    for (int ch = 0; ch < NUM_CHANNELS; ch++) vs_trip_dac_zero[ch] = 1'b0;
    repeat (3) @(posedge clk);
    check(!apb.pready, "pready low in reset");
    #1;
    rst_n = 1'b1;
    check(clock_count == 0, "release is followed by clock 0");
    apb.read(chan_addr(NUM_CHANNELS - 1, REG_VS_CTRL), value, err);
    #1;
    check(!err && value == 32'(NUM_CHANNELS - 1) && clock_count - 1 == 1,
          $sformatf("VS_CTRL of channel %0d set up in clock 0: read %h err %0d in clock %0d", NUM_CHANNELS - 1, value,
                    err, clock_count - 1));

    // Every channel alone, every DAC zero
    nonzero = 0;
    fork
      repeat (300) begin
        @(negedge clk);
        for (int ch = 0; ch < NUM_CHANNELS; ch++) if (dac_data[ch] !== '0) nonzero++;
      end
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        expect_read(chan_addr(ch, REG_VS_CTRL), 32'(ch), $sformatf("channel %0d VS_CTRL after the reset", ch));
        read_chan(ch, REG_CH_STATE, value);
        check((value & ~(32'h1 << CH_STATE_SEL_VALID)) == 32'h0,
              $sformatf("channel %0d CH_STATE %h after the reset, sel_valid left out", ch, value));
        expect_read(chan_addr(ch, REG_CH_STATUS), 32'h0, $sformatf("channel %0d CH_STATUS after the reset", ch));
        expect_read(chan_addr(ch, REG_TRIP_CAUSE), 32'h0, $sformatf("channel %0d TRIP_CAUSE after the reset", ch));
      end
    join
    check(nonzero == 0, $sformatf("%0d nonzero DAC words in the 300 clocks after the reset", nonzero));
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      read_chan(ch, REG_CAV_AMP, cavity);
      read_chan(ch, REG_VS_AMP, sum);
      check(cavity == sum && cavity[17:0] > 18'd1000,
            $sformatf("channel %0d after the reset: VS_AMP %0d, CAV_AMP %0d", ch, sum[17:0], cavity[17:0]));
      read_chan(ch, REG_CAV_PHASE, cavity);
      read_chan(ch, REG_VS_PHASE, sum);
      check(cavity == sum, $sformatf("channel %0d after the reset: VS_PHASE %0d, CAV_PHASE %0d", ch, sum[17:0],
                                     cavity[17:0]));
    end
    vs_trip_watch_report(1'b1);
  endtask
