// Feedforward tests: host

  // SET-UP
  localparam longint FF_HOST_UNIT = 64'sd16384;  // table LSB per drive LSB
  localparam longint FF_HOST_BOUND = 64'sd131071 * 64'sd16384;  // FF_LIMIT at reset, in table LSB
  localparam int FF_HOST_WAITS = 6;
  localparam real FF_HOST_DRIVE_MAX = 131071.0;  // OUT_LIMIT at reset
  // The open-loop DAC word is I (2^17 - 1) / 2^19 at carrier phase 0. The sine and
  // cosine may be 2 LSB off, and the drive may round either way.
  localparam real FF_HOST_DAC_TOLERANCE = 2.0;
  localparam int FF_HOST_POLL_CLOCKS = 32;
  localparam logic [31:0] FF_HOST_EVENT_BITS = 32'h7 << CH_STATUS_FF_LEARNED;
  localparam int FF_HOST_ADD_I_CLOCK = 25;  // the controller adds the I value of loop frame m in clock 4m + 25

  typedef longint ff_host_values_t[];

  function automatic bit ff_host_budget(input string name, output longint budget);
    budget = 0;
    case (name)
      "ff-period":        budget = 36000;
      "ff-host-table":    budget = 62000;
      "ff-reset-clear":   budget = 7000;
      "ff-disable":       budget = 21000;
      "ff-ratio":         budget = 21000;
      "ff-swap-read":     budget = 8000;
      "ff-leak":          budget = 11000;
      "ff-fields":        budget = 1500;
      "ff-err-limit":     budget = 6000;
      "ff-clear-mid":     budget = 19000;
      "ff-reset-mid":     budget = 13000;
      "ff-both-triggers": budget = 5000;
      "ff-commit":        budget = 6000;
      "ff-write-refused": budget = 8000;
      "ff-throughput":    budget = 36000;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic run_ff_host_test(input string name, output bit known);
    known = 1'b1;
    case (name)
      "ff-period":        test_ff_host_period();
      "ff-host-table":    test_ff_host_table();
      "ff-reset-clear":   test_ff_host_reset_clear();
      "ff-disable":       test_ff_host_disable();
      "ff-ratio":         test_ff_host_ratio();
      "ff-swap-read":     test_ff_host_swap_read();
      "ff-leak":          test_ff_host_leak();
      "ff-fields":        test_ff_host_fields();
      "ff-err-limit":     test_ff_host_err_limit();
      "ff-clear-mid":     test_ff_host_clear_mid();
      "ff-reset-mid":     test_ff_host_reset_mid();
      "ff-both-triggers": test_ff_host_both_triggers();
      "ff-commit":        test_ff_host_commit();
      "ff-write-refused": test_ff_host_write_refused();
      "ff-throughput":    test_ff_host_throughput();
      default: known = 1'b0;
    endcase
  endtask

  // CONFIGURATION
  function automatic ff_bank_t ff_host_config(input bit enable, input bit learn, input bit smooth, input int log2,
                                              input int length, input int delay, input int advance, input int leak);
    ff_bank_t cfg;
    cfg = ff_bank_reset();
    cfg.enable = enable;
    cfg.learn = learn;
    cfg.smooth = smooth;
    cfg.entry_log2 = 3'(log2);
    cfg.length = 11'(length);
    cfg.delay = 16'(delay);
    cfg.advance = 6'(advance);
    cfg.leak = 4'(leak);
    return cfg;
  endfunction

  // First clock of pulse frame f
  function automatic longint ff_host_frame_clock(input longint accept, input longint frame);
    return ff_frame_clock(ff_frame0(accept), frame);
  endfunction

  // First idle clock after the pulse
  function automatic longint ff_host_end_clock(input longint accept, input ff_bank_t cfg);
    return ff_host_frame_clock(accept, ff_pulse_frames(cfg));
  endfunction

  function automatic logic [31:0] ff_host_state_word(input int state, input bit active, input bit pending,
                                                     input bit busy);
    return 32'(state) | (32'(active) << FF_STATE_ACTIVE_HALF) | (32'(pending) << FF_STATE_PENDING)
           | (32'(busy) << FF_STATE_BUSY);
  endfunction

  function automatic logic [31:0] ff_host_events(input bit learned, input bit dropped, input bit refused);
    return (32'(learned) << CH_STATUS_FF_LEARNED) | (32'(dropped) << CH_STATUS_FF_DROPPED)
           | (32'(refused) << CH_STATUS_FF_REFUSED);
  endfunction

  // TABLE CONTENTS
  // Neighbouring entries differ by 37 steps, so a missed or repeated entry shows in the DAC.
  function automatic ff_host_values_t ff_host_ramp_values(input int count, input int step);
    ff_host_values_t values;
    values = new[count];
    for (int k = 0; k < count; k++) values[k] = longint'((37 * k) % 1001 - 500) * longint'(step) * FF_HOST_UNIT;
    return values;
  endfunction

  function automatic longint ff_host_random_value(input longint bound);
    longint span;
    span = 2 * bound + 1;
    return ((longint'($urandom) << 16) ^ longint'($urandom)) % span - bound;
  endfunction

  function automatic ff_host_values_t ff_host_random_values(input int count, input longint bound);
    ff_host_values_t values;
    values = new[count];
    for (int k = 0; k < count; k++) values[k] = ff_host_random_value(bound);
    return values;
  endfunction

  function automatic ff_host_values_t ff_host_negated(input ff_host_values_t values);
    ff_host_values_t result;
    result = new[values.size()];
    foreach (values[k]) result[k] = -values[k];
    return result;
  endfunction

  // LEARNING LAW WITH ZERO ERROR
  // With the cavity inputs at zero and a zero setpoint the loop error is zero, so
  // an update is the leak alone, clamped to FF_LIMIT.
  function automatic longint ff_host_leak_term(input longint value, input int leak);
    if (leak == 0) return 0;
    return (value + (64'sd1 <<< (leak - 1)) - ((value < 0) ? 64'sd1 : 64'sd0)) >>> leak;
  endfunction

  function automatic longint ff_host_learned(input longint value, input int leak, input int limit);
    longint bound;
    longint x;
    bound = longint'(limit) * FF_HOST_UNIT;
    x = value - ff_host_leak_term(value, leak);
    if (x > bound) x = bound;
    if (x < -bound) x = -bound;
    return x;
  endfunction

  // Entries at and above the length are not learned
  function automatic ff_host_values_t ff_host_learn_all(input ff_host_values_t values, input ff_bank_t cfg);
    ff_host_values_t result;
    result = new[values.size()];
    foreach (values[k]) result[k] = (k < cfg.length) ? ff_host_learned(values[k], cfg.leak, cfg.limit) : values[k];
    return result;
  endfunction

  // ACCESSES AT A GIVEN CLOCK
  // Returns in the high half of clock target, so an access started next has its setup phase there.
  task automatic ff_host_wait_high(input longint target, input string what);
    #1;
    while (!(clk === 1'b1 && clock_count == target) && clock_count <= target) begin
      @(posedge clk);
      #1;
    end
    check(clk === 1'b1 && clock_count == target, $sformatf("%s: clock %0d had passed", what, target));
  endtask

  task automatic ff_host_write_at(input logic [17:0] addr, input logic [31:0] data, input longint done,
                                  input string what);
    logic [31:0] unused;
    bit err;
    ff_host_wait_high(done - 1, what);
    apb.transfer(1'b1, addr, data, 4'hF, unused, err);
    check(!err, $sformatf("%s: write %h <- %h refused", what, addr, data));
  endtask

  task automatic ff_host_read_at(input logic [17:0] addr, input longint done, output logic [31:0] value,
                                 input string what);
    bit err;
    ff_host_wait_high(done - 1, what);
    apb.read(addr, value, err);
    check(!err, $sformatf("%s: read %h refused", what, addr));
  endtask

  // Edge edge_clock is s, so the accepting clock is s + 3.
  task automatic ff_host_pulse_input(input longint edge_clock);
    check(clock_count < edge_clock, $sformatf("trigger input: clock %0d had passed", edge_clock));
    ff_trigger_pulse(edge_clock, 2);
  endtask

  // Software trigger, accepted or refused in clock accept = w + 2
  task automatic ff_host_soft_trigger(output longint accept);
    longint done;
    timed_write(global_addr(REG_FF_TRIGGER), 32'h1 << FF_TRIGGER_BIT, done);
    accept = done + 2;
  endtask

  // TABLE WINDOW
  // The register tests reach the window by address through these two.
  function automatic logic [17:0] ff_host_entry_addr(input int ch, input int entry, input bit q_word);
    return ff_window_addr(ch, entry, q_word);
  endfunction

  task automatic ff_host_window(input bit write, input logic [17:0] addr, input logic [31:0] data,
                                input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                                output int unsigned waits);
    @(negedge clk);
    apb.psel <= 1'b1;
    apb.penable <= 1'b0;
    apb.pwrite <= write;
    apb.paddr <= addr;
    apb.pwdata <= write ? data : 32'($urandom);
    apb.pstrb <= write ? strb : 4'h0;
    apb.pprot <= 3'($urandom);
    @(negedge clk);
    apb.penable <= 1'b1;
    apb.complete_access(addr, rdata, err);
    waits = apb.last_wait_states;
  endtask

  task automatic ff_host_window_read(input int ch, input int entry, input bit q_word, output longint value,
                                     input string what);
    logic [31:0] data;
    bit err;
    int unsigned waits;
    longint access;
    longint done;
    ff_window_transfer(1'b0, ch, entry, q_word, 32'h0, 4'h0, data, err, waits, access, done);
    check(!err && waits == FF_HOST_WAITS,
          $sformatf("%s: %s read of entry %0d on channel %0d: err %0d after %0d wait states", what,
                    q_word ? "Q" : "I", entry, ch, err, waits));
    value = longint'($signed(data));
  endtask

  task automatic ff_host_window_write(input int ch, input int entry, input bit q_word, input longint value,
                                      input logic [3:0] strb, input bit refused, input string what);
    logic [31:0] unused;
    bit err;
    int unsigned waits;
    longint access;
    longint done;
    ff_window_transfer(1'b1, ch, entry, q_word, 32'(value), strb, unused, err, waits, access, done);
    check(err == refused && waits == FF_HOST_WAITS,
          $sformatf("%s: %s write of entry %0d on channel %0d: err %0d after %0d wait states, expected err %0d",
                    what, q_word ? "Q" : "I", entry, ch, err, waits, refused));
  endtask

  task automatic ff_host_write_entry(input int ch, input int entry, input longint value_i, input longint value_q,
                                     input string what);
    ff_host_window_write(ch, entry, 1'b0, value_i, 4'hF, 1'b0, what);
    ff_host_window_write(ch, entry, 1'b1, value_q, 4'hF, 1'b0, what);
  endtask

  task automatic ff_host_expect_entry(input int ch, input int entry, input longint value_i, input longint value_q,
                                      input string what);
    longint read_i;
    longint read_q;
    ff_host_window_read(ch, entry, 1'b0, read_i, what);
    ff_host_window_read(ch, entry, 1'b1, read_q, what);
    check(read_i == value_i && read_q == value_q,
          $sformatf("%s: entry %0d on channel %0d reads (%0d, %0d), expected (%0d, %0d)", what, entry, ch, read_i,
                    read_q, value_i, value_q));
  endtask

  task automatic ff_host_write_table(input int ch, input ff_host_values_t values_i, input ff_host_values_t values_q,
                                     input string what);
    foreach (values_i[k]) ff_host_write_entry(ch, k, values_i[k], values_q[k], what);
  endtask

  // Reads entries first to first + count - 1, I word first, and reports the first mismatches
  task automatic ff_host_check_table(input int ch, input ff_host_values_t values_i, input ff_host_values_t values_q,
                                     input int first, input int count, input string what);
    logic [31:0] data;
    bit err;
    int unsigned waits;
    int bad;
    int slow;
    longint access;
    longint done;
    longint expected;
    bad = 0;
    slow = 0;
    for (int k = first; k < first + count; k++) begin
      for (int word = 0; word < 2; word++) begin
        ff_window_transfer(1'b0, ch, k, word == 1, 32'h0, 4'h0, data, err, waits, access, done);
        expected = (word == 0) ? values_i[k] : values_q[k];
        if (waits != FF_HOST_WAITS || err) slow++;
        if (err || longint'($signed(data)) != expected) begin
          if (bad < 4) begin
            note($sformatf("%s: entry %0d %s reads %0d err %0d, expected %0d", what, k, (word == 0) ? "I" : "Q",
                           $signed(data), err, expected));
          end
          bad++;
        end
      end
    end
    check(bad == 0 && slow == 0,
          $sformatf("%s: %0d wrong and %0d slow or refused reads in entries %0d to %0d of channel %0d", what, bad, slow,
                    first, first + count - 1, ch));
  endtask

  // REGISTERS
  task automatic ff_host_write_reg(input logic [17:0] addr, input logic [31:0] data, input string what);
    bit err;
    apb.write(addr, data, err);
    check(!err, $sformatf("%s: write %h <- %h refused", what, addr, data));
  endtask

  task automatic ff_host_write_config(input int ch, input ff_bank_t cfg, input string what);
    ff_host_write_reg(chan_addr(ch, REG_FF_CTRL), 32'({cfg.smooth, cfg.learn, cfg.enable}), what);
    ff_host_write_reg(chan_addr(ch, REG_FF_ENTRY_LOG2), 32'(cfg.entry_log2), what);
    ff_host_write_reg(chan_addr(ch, REG_FF_LENGTH), 32'(cfg.length), what);
    ff_host_write_reg(chan_addr(ch, REG_FF_DELAY), 32'(cfg.delay), what);
    ff_host_write_reg(chan_addr(ch, REG_FF_ADVANCE), 32'(cfg.advance), what);
    ff_host_write_reg(chan_addr(ch, REG_FF_GAIN_RE), 32'(signed'(cfg.gain_re)), what);
    ff_host_write_reg(chan_addr(ch, REG_FF_GAIN_IM), 32'(signed'(cfg.gain_im)), what);
    ff_host_write_reg(chan_addr(ch, REG_FF_LEAK), 32'(cfg.leak), what);
    ff_host_write_reg(chan_addr(ch, REG_FF_LIMIT), 32'(cfg.limit), what);
    ff_host_write_reg(chan_addr(ch, REG_FF_ERR_LIMIT), 32'(cfg.err_limit), what);
  endtask

  task automatic ff_host_apply(input int ch, input ff_bank_t cfg, input string what);
    ff_host_write_config(ch, cfg, what);
    commit_and_wait(32'h1 << (COMMIT_CHAN_BIT + ch), 400);
  endtask

  task automatic ff_host_expect_state(input int ch, input int state, input bit active, input bit pending,
                                      input bit busy, input string what);
    expect_read(chan_addr(ch, REG_FF_STATE), ff_host_state_word(state, active, pending, busy),
                $sformatf("%s: FF_STATE", what));
  endtask

  task automatic ff_host_state_at(input int ch, input longint done, input int state, input bit active,
                                  input bit pending, input bit busy, input string what);
    logic [31:0] value;
    ff_host_read_at(chan_addr(ch, REG_FF_STATE), done, value, what);
    check(value === ff_host_state_word(state, active, pending, busy),
          $sformatf("%s: FF_STATE %h in clock %0d, expected %h", what, value, done,
                    ff_host_state_word(state, active, pending, busy)));
  endtask

  task automatic ff_host_expect_count(input int ch, input int pulses, input int learned, input string what);
    expect_read(chan_addr(ch, REG_FF_COUNT), (32'(learned) << FF_COUNT_LEARNED_LSB) | 32'(pulses),
                $sformatf("%s: FF_COUNT", what));
  endtask

  task automatic ff_host_expect_cause(input int ch, input logic [31:0] cause, input string what);
    expect_read(chan_addr(ch, REG_FF_CAUSE), cause, $sformatf("%s: FF_CAUSE", what));
  endtask

  task automatic ff_host_expect_events(input int ch, input bit learned, input bit dropped, input bit refused,
                                       input string what);
    logic [31:0] value;
    read_chan(ch, REG_CH_STATUS, value);
    check((value & FF_HOST_EVENT_BITS) == ff_host_events(learned, dropped, refused),
          $sformatf("%s: CH_STATUS %h, expected feedforward bits %h", what, value,
                    ff_host_events(learned, dropped, refused)));
  endtask

  task automatic ff_host_clear_events(input int ch);
    apb.write_ok(chan_addr(ch, REG_CH_STATUS), FF_HOST_EVENT_BITS);
  endtask

  // Polls FF_STATE of every channel until busy falls, which must be within
  // FF_CLEAR_FRAMES frames of clock start. Near the limit the read lands on it exactly.
  task automatic ff_host_wait_idle(input longint start, input string what);
    logic [31:0] value;
    longint done;
    longint limit;
    longint next;
    limit = start + 4 * FF_CLEAR_FRAMES;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      forever begin
        timed_read(chan_addr(ch, REG_FF_STATE), value, done);
        if (!value[FF_STATE_BUSY]) break;
        if (done >= limit) begin
          check(1'b0, $sformatf("%s: channel %0d still busy in clock %0d, limit %0d", what, ch, done, limit));
          return;
        end
        next = done + FF_HOST_POLL_CLOCKS;
        if (next > limit) next = limit;
        if (next > clock_count + 1) ff_host_wait_high(next - 1, what);
      end
    end
    note($sformatf("%s: every channel idle by clock %0d", what, clock_count));
  endtask

  task automatic ff_host_start();
    plant_on = 1'b0;
    force_all_inputs(16'sd0);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) dac_log[ch].delete();
    record_dac = 1'b1;
    ff_host_wait_idle(0, "clear after reset");
  endtask

  // DAC OF A PULSE
  // The carrier phase stays 0 without a synthesizer word, so every DAC sample is the
  // drive I scaled by (2^17 - 1) / 2^19, with the sign of the carrier (polarity 0
  // compares magnitudes). Entry k fills the DAC words of loop frames m0 + D + k n
  // to m0 + D + (k + 1) n - 1, from edge 4 m + 33. A pulse stopped at the edge
  // ending clock stop adds no I value to a frame whose I sum comes later (clock 4 m + 25).
  task automatic ff_host_check_dac(input int ch, input longint accept, input ff_bank_t cfg,
                                   input ff_host_values_t values_i, input longint stop, input int polarity,
                                   input string what);
    longint m0;
    longint first_edge;
    longint last_edge;
    longint m;
    longint f;
    longint k;
    longint delay;
    longint play_frames;
    real drive;
    real expected;
    real seen[2];
    int bad;
    int played;
    m0 = ff_frame0(accept);
    delay = longint'(cfg.delay);
    play_frames = longint'(cfg.length) << cfg.entry_log2;
    first_edge = ff_dac_edge(m0 + delay) - 8;
    last_edge = ff_dac_edge(m0 + delay + play_frames) + 8;
    bad = 0;
    played = 0;
    for (longint e = first_edge; e <= last_edge; e++) begin
      if (!dac_log[ch].exists(e)) begin
        check(1'b0, $sformatf("%s: no DAC record at edge %0d", what, e));
        return;
      end
      m = ff_dac_frame(e);
      f = m - m0;
      drive = 0.0;
      if (f >= delay && f < delay + play_frames && (stop < 0 || 4 * m + FF_HOST_ADD_I_CLOCK <= stop)) begin
        k = (f - delay) >> cfg.entry_log2;
        drive = real'(values_i[k]) / real'(FF_HOST_UNIT);
        if (drive > FF_HOST_DRIVE_MAX) drive = FF_HOST_DRIVE_MAX;
        if (drive < -FF_HOST_DRIVE_MAX) drive = -FF_HOST_DRIVE_MAX;
        played++;
      end
      expected = drive * 131071.0 / 524288.0;
      seen[0] = real'(dac_log[ch][e].s0);
      seen[1] = real'(dac_log[ch][e].s1);
      for (int s = 0; s < 2; s++) begin
        if (polarity == 0) begin
          if (abs_real(abs_real(seen[s]) - abs_real(expected)) > FF_HOST_DAC_TOLERANCE) bad++;
        end else if (abs_real(seen[s] - real'(polarity) * expected) > FF_HOST_DAC_TOLERANCE) begin
          if (bad < 4) begin
            note($sformatf("%s: DAC edge %0d (frame %0d of the pulse) sample %0d is %0.0f, expected %0.1f", what, e,
                           f, s, seen[s], real'(polarity) * expected));
          end
          bad++;
        end
      end
    end
    note($sformatf("%s: accepted in clock %0d, DAC edges %0d to %0d, %0d with a table value", what, accept,
                   first_edge, last_edge, played));
    check(bad == 0, $sformatf("%s: %0d DAC samples off the table between edges %0d and %0d", what, bad, first_edge,
                              last_edge));
  endtask

  // Channels outside the mask keep a zero DAC
  task automatic ff_host_check_quiet(input logic [MAX_CHANNELS-1:0] active, input longint from_edge,
                                     input longint to_edge, input string what);
    int loud;
    loud = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (active[ch]) continue;
      for (longint e = from_edge; e <= to_edge; e++) begin
        if (dac_log[ch].exists(e) && dac_log[ch][e] !== '0) loud++;
      end
    end
    check(loud == 0, $sformatf("%s: %0d nonzero DAC words on channels without feedforward", what, loud));
  endtask

  // 1. SHORTEST TRIGGER PERIOD
  task automatic test_ff_host_period();
    localparam int CH = 0;
    localparam int LENGTH = 1000;
    ff_bank_t cfg;
    ff_host_values_t table_i;
    ff_host_values_t table_q;
    ff_host_values_t once_i;
    ff_host_values_t once_q;
    ff_host_values_t twice_i;
    longint frames;
    longint accept[3];
    longint end_clock[3];
    longint refused_accept;
    longint start;
    logic [31:0] value;

    ff_host_start();
    table_i = ff_host_ramp_values(LENGTH, 256);
    table_q = ff_host_random_values(LENGTH, 64'sd1 << 30);
    ff_host_write_table(CH, table_i, table_q, "period table");
    cfg = ff_host_config(1'b1, 1'b1, 1'b1, 0, LENGTH, 3, 4, 1);
    ff_host_apply(CH, cfg, "period fields");
    frames = ff_pulse_frames(cfg);
    once_i = ff_host_learn_all(table_i, cfg);
    once_q = ff_host_learn_all(table_q, cfg);
    twice_i = ff_host_learn_all(once_i, cfg);

    // FIRST PULSE
    // The input rises at an edge of loop frame phase 1, so the pulse is accepted
    // in a clock of loop frame phase 0 and the next one lands on the first idle clock.
    start = ((clock_count + 40) / 4) * 4 + 1 + LOOP_LAG;
    ff_host_pulse_input(start);
    accept[0] = start + 3;
    end_clock[0] = ff_host_end_clock(accept[0], cfg);
    check(end_clock[0] == accept[0] + 4 * frames, "first idle clock is N frames after the accepting clock");
    wait_clock(ff_host_frame_clock(accept[0], cfg.delay + 20));
    ff_host_expect_state(CH, FF_PLAY, 1'b0, 1'b0, 1'b0, "first pulse in play");
    ff_host_expect_count(CH, 1, 0, "first pulse");
    wait_clock(ff_host_frame_clock(accept[0], cfg.delay + 900));
    ff_host_expect_entry(CH, 0, table_i[0], table_q[0], "learned entry hidden before the swap");
    ff_host_expect_entry(CH, 500, table_i[500], table_q[500], "learned entry hidden before the swap");

    // SECOND PULSE EXACTLY N FRAMES LATER
    accept[1] = accept[0] + 4 * frames;
    fork
      ff_host_pulse_input(start + 4 * frames);
      begin
        ff_host_state_at(CH, end_clock[0], FF_IDLE, 1'b0, 1'b1, 1'b0, "first idle clock");
        ff_host_state_at(CH, end_clock[0] + 2, FF_DELAY, 1'b1, 1'b0, 1'b0, "swap at the shortest period");
        ff_host_read_at(chan_addr(CH, REG_FF_COUNT), end_clock[0] + 4, value, "count after the swap");
        check(value == 32'h0001_0002, $sformatf("FF_COUNT %h after the second trigger, expected 00010002", value));
      end
    join
    ff_host_expect_events(CH, 1'b1, 1'b0, 1'b0, "learned first pulse");
    ff_host_clear_events(CH);
    ff_host_expect_entry(CH, 0, once_i[0], once_q[0], "learned entry after the swap");
    ff_host_expect_entry(CH, 999, once_i[999], once_q[999], "learned entry after the swap");

    // A TRIGGER ONE FRAME EARLY, THEN ONE ON TIME
    end_clock[1] = ff_host_end_clock(accept[1], cfg);
    refused_accept = end_clock[1] - 4;
    accept[2] = end_clock[1];
    fork
      begin
        ff_host_write_at(global_addr(REG_FF_TRIGGER), 32'h1, refused_accept - 2, "early software trigger");
        ff_host_read_at(chan_addr(CH, REG_FF_COUNT), refused_accept + 1, value, "count after the early trigger");
        check(value == 32'h0001_0002, $sformatf("FF_COUNT %h after the refused trigger, expected 00010002", value));
        ff_host_state_at(CH, end_clock[1] - 1, FF_TAIL, 1'b1, 1'b0, 1'b0, "last tail clock");
        ff_host_state_at(CH, end_clock[1] + 1, FF_DELAY, 1'b0, 1'b0, 1'b0, "second swap");
      end
      ff_host_pulse_input(accept[2] - 3);
    join
    ff_host_expect_events(CH, 1'b1, 1'b0, 1'b1, "refused trigger");
    ff_host_expect_count(CH, 3, 2, "third pulse");
    ff_host_expect_cause(CH, 32'h0, "third pulse");
    end_clock[2] = ff_host_end_clock(accept[2], cfg);
    wait_clock(end_clock[2] + 40);
    ff_host_expect_state(CH, FF_IDLE, 1'b0, 1'b1, 1'b0, "after the third pulse");
    ff_host_expect_count(CH, 3, 3, "after the third pulse");

    ff_host_check_dac(CH, accept[0], cfg, table_i, -1, 1, "first pulse");
    ff_host_check_dac(CH, accept[1], cfg, once_i, -1, 1, "second pulse, early trigger refused");
    ff_host_check_dac(CH, accept[2], cfg, twice_i, -1, 1, "third pulse");
    ff_host_check_quiet(1 << CH, 4 * ff_frame0(accept[0]), end_clock[2], "period");
  endtask

  // 2. HOST WRITES LAND IN BOTH HALVES
  task automatic test_ff_host_table();
    localparam int CH = NUM_CHANNELS - 1;
    localparam int WRITTEN = 1000;
    localparam int PLAYED = 500;
    ff_bank_t cfg;
    ff_host_values_t table_i;
    ff_host_values_t table_q;
    longint accept;

    ff_host_start();
    table_i = ff_host_random_values(WRITTEN, FF_HOST_BOUND);
    table_q = ff_host_random_values(WRITTEN, FF_HOST_BOUND);
    table_i[0] = FF_HOST_BOUND;
    table_q[0] = -FF_HOST_BOUND;
    for (int k = PLAYED; k < WRITTEN; k++) begin
      table_i[k] = longint'($signed(32'($urandom)));
      table_q[k] = longint'($signed(32'($urandom)));
    end
    table_i[PLAYED] = -64'sd2147483648;
    table_q[PLAYED] = 64'sd2147483647;
    ff_host_write_table(CH, table_i, table_q, "table of 1,000 entries");
    cfg = ff_host_config(1'b1, 1'b1, 1'b0, 0, PLAYED, 0, 0, 0);
    ff_host_apply(CH, cfg, "length 500 without leak");

    // LEARNED PULSE
    ff_host_soft_trigger(accept);
    wait_clock(ff_host_end_clock(accept, cfg) + 8);
    ff_host_expect_state(CH, FF_IDLE, 1'b0, 1'b1, 1'b0, "after the learned pulse");
    ff_host_expect_count(CH, 1, 1, "after the learned pulse");
    ff_host_check_dac(CH, accept, cfg, table_i, -1, 1, "learned pulse");
    foreach (table_i[k]) begin
      if (k < 2 || k == PLAYED - 1 || k == PLAYED || k == PLAYED + 1 || k == WRITTEN - 1) begin
        ff_host_expect_entry(CH, k, table_i[k], table_q[k], "before the swap");
      end
    end

    // FIRST SWAP
    ff_host_soft_trigger(accept);
    wait_clock(ff_host_end_clock(accept, cfg) + 8);
    ff_host_expect_state(CH, FF_IDLE, 1'b1, 1'b1, 1'b0, "after the first swap");
    ff_host_check_table(CH, table_i, table_q, 0, WRITTEN, "half 1 after the first swap");

    // SECOND SWAP
    ff_host_soft_trigger(accept);
    wait_clock(ff_host_end_clock(accept, cfg) + 8);
    ff_host_expect_state(CH, FF_IDLE, 1'b0, 1'b1, 1'b0, "after the second swap");
    ff_host_expect_count(CH, 3, 3, "after the second swap");
    ff_host_check_table(CH, table_i, table_q, 0, WRITTEN, "half 0 after the second swap");
  endtask

  // 3. CLEAR AFTER RESET
  task automatic test_ff_host_reset_clear();
    localparam int CH = 0;
    logic [31:0] value;
    longint read_i;
    longint access;
    longint done;
    longint accept;
    longint count_before;
    bit err;
    int unsigned waits;
    int refused;
    bit use_input;

    // First access: setup in clock 0, completion in clock 1
    check(clock_count == 0, "reset-clear test starts in clock 0");
    apb.read(chan_addr(CH, REG_FF_STATE), value, err);
    check(!err && value === ff_host_state_word(FF_IDLE, 1'b0, 1'b0, 1'b1),
          $sformatf("FF_STATE %h in clock 1, expected busy", value));
    ff_host_window_read(CH, 0, 1'b0, read_i, "first window read");
    check(read_i == 0, $sformatf("window read %0d during the clear", read_i));
    for (int ch = 0; ch < NUM_CHANNELS; ch++) ff_host_expect_state(ch, FF_IDLE, 1'b0, 1'b0, 1'b1, "after release");
    plant_on = 1'b0;
    force_all_inputs(16'sd0);
    ff_host_wait_idle(0, "first clear");
    for (int k = 0; k < 8; k++) begin
      ff_host_write_entry(CH, k, 64'sd1000 * (k + 1), -64'sd3000 * (k + 1), "before reset");
      ff_host_write_entry(NUM_CHANNELS - 1, k, 64'sd7 * (k + 1), 64'sd11, "before reset");
    end
    ff_host_expect_entry(CH, 7, 64'sd8000, -64'sd24000, "before reset");

    // SECOND RESET
    apply_reset(3);
    ff_window_transfer(1'b0, CH, 0, 1'b0, 32'h0, 4'h0, value, err, waits, access, done);
    #1;
    check(!err && waits == FF_HOST_WAITS && value === 32'h0 && clock_count - 1 == 7,
          $sformatf("window read after release: %h err %0d after %0d wait states, completed in clock %0d", value,
                    err, waits, clock_count - 1));
    ff_host_expect_state(CH, FF_IDLE, 1'b0, 1'b0, 1'b1, "after the second release");
    ff_host_write_reg(chan_addr(CH, REG_FF_CTRL), 32'h1 << FF_CTRL_ENABLE, "enable during the clear");
    commit_and_wait(32'h1 << (COMMIT_CHAN_BIT + CH), 400);

    // TRIGGERS WHILE BUSY
    // A read that still shows busy after the accepting clock proves busy in that clock.
    refused = 0;
    use_input = 1'b0;
    forever begin
      if (use_input) begin
        ff_host_pulse_input(clock_count + 2);
        accept = clock_count + 1;
      end else begin
        ff_host_soft_trigger(accept);
      end
      use_input = !use_input;
      timed_read(chan_addr(CH, REG_FF_STATE), value, done);
      check(done >= accept, "FF_STATE read after the accepting clock");
      if (!value[FF_STATE_BUSY]) break;
      check(done < 4 * FF_CLEAR_FRAMES, $sformatf("busy in clock %0d", done));
      refused++;
      ff_host_expect_count(CH, 0, 0, $sformatf("trigger %0d while busy", refused));
      ff_host_expect_events(CH, 1'b0, 1'b0, 1'b1, $sformatf("trigger %0d while busy", refused));
      ff_host_clear_events(CH);
      ff_host_window_read(CH, refused % 8, refused % 2, read_i, "read while busy");
      check(read_i == 0, $sformatf("window read %0d while busy", read_i));
      if (done >= 4 * FF_CLEAR_FRAMES) break;
      wait_clocks(180);
    end
    note($sformatf("%0d triggers refused while busy, busy clear in clock %0d", refused, done));
    check(refused >= 8, $sformatf("only %0d triggers fell into the clear", refused));

    // FIRST TRIGGER AFTER THE CLEAR
    // A trigger close to the fall may have started a pulse of the default length.
    wait_clocks(4 * 20);
    read_chan(CH, REG_FF_COUNT, value);
    count_before = value[15:0];
    ff_host_clear_events(CH);
    ff_host_soft_trigger(accept);
    wait_clocks(8);
    ff_host_expect_count(CH, int'(count_before) + 1, 0, "trigger after the clear");
    ff_host_expect_events(CH, 1'b0, 1'b0, 1'b0, "trigger after the clear");
    for (int k = 0; k < 8; k++) begin
      ff_host_expect_entry(CH, k, 0, 0, "cleared by the reset");
      ff_host_expect_entry(NUM_CHANNELS - 1, k, 0, 0, "cleared by the reset");
    end
  endtask

  // 4. DISABLE IN MID-PULSE
  task automatic test_ff_host_disable();
    localparam int CH = 1;
    localparam int LENGTH = 500;
    ff_bank_t cfg;
    ff_host_values_t table_i;
    ff_host_values_t table_q;
    ff_host_values_t learned_i;
    ff_host_values_t learned_q;
    logic [31:0] bank;
    longint accept;
    longint boundary;
    longint m0;

    ff_host_start();
    bank = 32'h1 << (COMMIT_CHAN_BIT + CH);
    table_i = ff_host_ramp_values(LENGTH, 256);
    table_q = ff_host_random_values(LENGTH, 64'sd1 << 30);
    ff_host_write_table(CH, table_i, table_q, "disable table");
    cfg = ff_host_config(1'b1, 1'b1, 1'b0, 0, LENGTH, 2, 0, 1);
    ff_host_apply(CH, cfg, "learning pulse");
    learned_i = ff_host_learn_all(table_i, cfg);
    learned_q = ff_host_learn_all(table_q, cfg);

    // The bank without enable is first shown in clock boundary, near entry 400.
    ff_host_soft_trigger(accept);
    m0 = ff_frame0(accept);
    boundary = ((4 * (m0 + cfg.delay + 400) + FF_HOST_ADD_I_CLOCK + 15) / 16) * 16;
    ff_host_write_reg(chan_addr(CH, REG_FF_CTRL), 32'h1 << FF_CTRL_LEARN, "learn without enable");
    commit_at(bank, boundary);
    wait_clock(boundary + 2);
    ff_host_expect_state(CH, FF_IDLE, 1'b0, 1'b0, 1'b0, "stopped by the disable");
    ff_host_expect_cause(CH, 32'h1 << FF_CAUSE_DISABLE, "stopped by the disable");
    ff_host_expect_events(CH, 1'b0, 1'b1, 1'b0, "stopped by the disable");
    wait_clock(ff_host_end_clock(accept, cfg) + 40);
    ff_host_expect_state(CH, FF_IDLE, 1'b0, 1'b0, 1'b0, "where the pulse would have ended");
    ff_host_expect_count(CH, 1, 0, "where the pulse would have ended");
    ff_host_expect_cause(CH, 32'h1 << FF_CAUSE_DISABLE, "where the pulse would have ended");
    ff_host_check_dac(CH, accept, cfg, table_i, boundary, 1, "pulse disabled near entry 400");

    // The next pulse plays the unchanged table.
    ff_host_apply(CH, cfg, "enabled again");
    ff_host_clear_events(CH);
    ff_host_soft_trigger(accept);
    wait_clock(ff_host_end_clock(accept, cfg) + 8);
    ff_host_expect_state(CH, FF_IDLE, 1'b0, 1'b1, 1'b0, "pulse after the disable");
    ff_host_expect_count(CH, 2, 1, "pulse after the disable");
    ff_host_expect_cause(CH, 32'h0, "pulse after the disable");
    ff_host_expect_events(CH, 1'b1, 1'b0, 1'b0, "pulse after the disable");
    ff_host_check_dac(CH, accept, cfg, table_i, -1, 1, "pulse after the disable");

    // DISABLE IN THE CLOCK AFTER A SWAP
    // The trigger is accepted in the copy clock and samples the old bank, so the
    // swap applies and the pulse stops in the next clock.
    ff_host_clear_events(CH);
    ff_host_write_reg(chan_addr(CH, REG_FF_CTRL), 32'h1 << FF_CTRL_LEARN, "learn without enable");
    boundary = ((clock_count + 40) / 16 + 1) * 16;
    fork
      commit_at(bank, boundary);
      ff_host_pulse_input(boundary - 4);
    join
    accept = boundary - 1;
    wait_clock(ff_host_end_clock(accept, cfg) + 4);
    ff_host_expect_state(CH, FF_IDLE, 1'b1, 1'b0, 1'b0, "disabled in the clock after the swap");
    ff_host_expect_count(CH, 3, 1, "disabled in the clock after the swap");
    ff_host_expect_cause(CH, 32'h1 << FF_CAUSE_DISABLE, "disabled in the clock after the swap");
    ff_host_expect_events(CH, 1'b0, 1'b1, 1'b0, "disabled in the clock after the swap");
    ff_host_check_dac(CH, accept, cfg, table_i, boundary, 1, "pulse disabled after its swap");
    for (int k = 0; k < 4; k++) ff_host_expect_entry(CH, k, learned_i[k], learned_q[k], "swapped table stays active");
  endtask

  // 5. RATIO AND ALIGNMENT CHANGES IN MID-PULSE
  // With no synthesizer word the channel phase is floor(a 2^48 / q), so 1/2, 2/2
  // and alignment 0 keep the carrier at phase 0 and alignment 1 at q = 2 turns it by half.
  task automatic test_ff_host_ratio();
    localparam int CH = 0;
    localparam int LENGTH = 500;
    ff_bank_t cfg;
    ff_host_values_t table_i;
    ff_host_values_t table_q;
    logic [31:0] bank;
    longint accept;

    ff_host_start();
    bank = 32'h1 << (COMMIT_CHAN_BIT + CH);
    table_i = ff_host_ramp_values(LENGTH, 256);
    table_q = ff_host_random_values(LENGTH, 64'sd1 << 30);
    ff_host_write_table(CH, table_i, table_q, "ratio table");
    cfg = ff_host_config(1'b1, 1'b1, 1'b0, 0, LENGTH, 2, 0, 1);
    write_chan(CH, REG_RATIO, ratio_word(1, 2, 0));
    ff_host_apply(CH, cfg, "learning pulse at 1/2");

    // RATIO CHANGE
    ff_host_soft_trigger(accept);
    wait_clock(ff_host_frame_clock(accept, cfg.delay + 150));
    write_chan(CH, REG_RATIO, ratio_word(2, 2, 0));
    commit_and_wait(32'h1 << (COMMIT_CHAN_BIT + CH), 400);
    ff_host_expect_state(CH, FF_PLAY, 1'b0, 1'b0, 1'b0, "play goes on after the ratio change");
    ff_host_expect_cause(CH, 32'h1 << FF_CAUSE_RATIO, "ratio change in play");
    ff_host_expect_events(CH, 1'b0, 1'b1, 1'b0, "ratio change in play");
    wait_clock(ff_host_end_clock(accept, cfg) + 8);
    ff_host_expect_state(CH, FF_IDLE, 1'b0, 1'b0, 1'b0, "after the ratio change");
    ff_host_expect_count(CH, 1, 0, "after the ratio change");
    ff_host_expect_cause(CH, 32'h1 << FF_CAUSE_RATIO, "after the ratio change");
    ff_host_expect_events(CH, 1'b0, 1'b1, 1'b0, "after the ratio change");
    ff_host_check_dac(CH, accept, cfg, table_i, -1, 1, "pulse across the ratio change");

    // ALIGNMENT CHANGE
    ff_host_clear_events(CH);
    ff_host_soft_trigger(accept);
    wait_clocks(8);
    ff_host_expect_cause(CH, 32'h0, "cause cleared by the next trigger");
    wait_clock(ff_host_frame_clock(accept, cfg.delay + 200));
    write_chan(CH, REG_RATIO, ratio_word(2, 2, 1));
    commit_and_wait(32'h1 << (COMMIT_CHAN_BIT + CH), 400);
    wait_clock(ff_host_end_clock(accept, cfg) + 8);
    ff_host_expect_state(CH, FF_IDLE, 1'b0, 1'b0, 1'b0, "after the alignment change");
    ff_host_expect_count(CH, 2, 0, "after the alignment change");
    ff_host_expect_cause(CH, 32'h1 << FF_CAUSE_RATIO, "after the alignment change");
    ff_host_expect_events(CH, 1'b0, 1'b1, 1'b0, "after the alignment change");
    ff_host_check_dac(CH, accept, cfg, table_i, -1, 0, "pulse across the alignment change");

    // The table is unchanged, and plays with the carrier turned by half.
    ff_host_clear_events(CH);
    ff_host_soft_trigger(accept);
    wait_clock(ff_host_end_clock(accept, cfg) + 8);
    ff_host_expect_state(CH, FF_IDLE, 1'b0, 1'b1, 1'b0, "clean pulse at alignment 1");
    ff_host_expect_count(CH, 3, 1, "clean pulse at alignment 1");
    ff_host_expect_events(CH, 1'b1, 1'b0, 1'b0, "clean pulse at alignment 1");
    ff_host_check_dac(CH, accept, cfg, table_i, -1, -1, "unchanged table at alignment 1");
    read_chan(CH, REG_CH_STATUS, bank);
    check(!bank[CH_STATUS_RATIO_REFUSED], "no ratio load refused");
  endtask

  // 6. WINDOW READS ACROSS A SWAP
  task automatic test_ff_host_swap_read();
    localparam int CH = 0;
    localparam int COUNT = 16;
    ff_bank_t cfg;
    ff_host_values_t table_i[5];
    ff_host_values_t table_q[5];
    longint accept;
    longint setup;
    longint access;
    longint done;
    longint value;
    logic [31:0] data;
    bit err;
    int unsigned waits;

    ff_host_start();
    cfg = ff_host_config(1'b1, 1'b1, 1'b0, 0, 8, 0, 0, 1);
    table_i[0] = ff_host_ramp_values(COUNT, 256);
    table_q[0] = ff_host_random_values(COUNT, 64'sd1 << 30);
    for (int generation = 1; generation < 5; generation++) begin
      table_i[generation] = ff_host_learn_all(table_i[generation-1], cfg);
      table_q[generation] = ff_host_learn_all(table_q[generation-1], cfg);
    end
    ff_host_write_table(CH, table_i[0], table_q[0], "swap table");
    ff_host_apply(CH, cfg, "eight entries");
    ff_host_soft_trigger(accept);
    wait_clock(ff_host_end_clock(accept, cfg) + 4);
    ff_host_expect_state(CH, FF_IDLE, 1'b0, 1'b1, 1'b0, "first half pending");

    // I READ COMPLETING IN THE CLOCK BEFORE THE SWAP
    // The read completes in clock setup + 7 and the input makes that clock r, so
    // the trigger is accepted, and the half swaps, at the edge after it.
    setup = clock_count + 12;
    fork
      begin
        ff_host_wait_high(setup, "I read before the swap");
        ff_window_transfer(1'b0, CH, 3, 1'b0, 32'h0, 4'h0, data, err, waits, access, done);
      end
      ff_host_pulse_input(setup + 5);
    join
    accept = setup + 8;
    check(!err && waits == FF_HOST_WAITS && longint'($signed(data)) == table_i[0][3],
          $sformatf("I read before the swap: %0d err %0d after %0d wait states, expected %0d", $signed(data), err,
                    waits, table_i[0][3]));
    ff_host_window_read(CH, 3, 1'b1, value, "Q read after the swap");
    check(value == table_q[0][3], $sformatf("Q word after the swap %0d, expected the latched %0d", value,
                                            table_q[0][3]));
    ff_host_expect_state(CH, FF_PLAY, 1'b1, 1'b0, 1'b0, "after the timed swap");
    ff_host_window_read(CH, 5, 1'b1, value, "Q read of another entry");
    check(value == table_q[1][5], $sformatf("Q word of entry 5 %0d, expected %0d of the new half", value,
                                            table_q[1][5]));
    ff_host_expect_entry(CH, 3, table_i[1][3], table_q[1][3], "entry 3 read again");
    ff_host_expect_entry(CH, 12, table_i[0][12], table_q[0][12], "entry beyond the length");
    wait_clock(ff_host_end_clock(accept, cfg) + 4);

    // I READ IN THE FRAME BEFORE A SOFTWARE TRIGGER
    ff_host_window_read(CH, 6, 1'b0, value, "I read before the second swap");
    check(value == table_i[1][6], $sformatf("I word %0d before the second swap, expected %0d", value,
                                            table_i[1][6]));
    ff_host_soft_trigger(accept);
    wait_clocks(2);
    ff_host_window_read(CH, 6, 1'b1, value, "Q read after the second swap");
    check(value == table_q[1][6], $sformatf("Q word %0d after the second swap, expected the latched %0d", value,
                                            table_q[1][6]));
    ff_host_window_read(CH, 7, 1'b1, value, "Q read of another entry");
    check(value == table_q[2][7], $sformatf("Q word of entry 7 %0d, expected %0d", value, table_q[2][7]));
    ff_host_expect_state(CH, FF_PLAY, 1'b0, 1'b0, 1'b0, "after the second swap");
    wait_clock(ff_host_end_clock(accept, cfg) + 4);

    // LATCH DROPPED BY AN ACCEPTED WRITE
    ff_host_window_read(CH, 2, 1'b0, value, "I read before the third swap");
    check(value == table_i[2][2], $sformatf("I word %0d, expected %0d", value, table_i[2][2]));
    ff_host_soft_trigger(accept);
    wait_clock(ff_host_end_clock(accept, cfg) + 4);
    ff_host_write_entry(CH, 12, 64'sd12, -64'sd12, "write that drops the latch");
    ff_host_window_read(CH, 2, 1'b1, value, "Q read after a write");
    check(value == table_q[3][2], $sformatf("Q word %0d after an accepted write, expected %0d from the RAM", value,
                                            table_q[3][2]));

    // LATCH DROPPED BY A CLEAR
    ff_host_window_read(CH, 4, 1'b0, value, "I read before the clear");
    check(value == table_i[3][4], $sformatf("I word %0d, expected %0d", value, table_i[3][4]));
    timed_write(chan_addr(CH, REG_FF_CMD), 32'h1 << FF_CMD_CLEAR, accept);
    ff_host_window_read(CH, 4, 1'b1, value, "Q read while busy");
    check(value == 0, $sformatf("Q word %0d while busy", value));
    ff_host_wait_idle(accept + 2, "clear command");
    ff_host_window_read(CH, 4, 1'b1, value, "Q read after the clear");
    check(value == 0, $sformatf("Q word %0d after the clear, expected 0 from the RAM", value));
  endtask

  // 7. LEAK ROUNDING
  // Magnitudes around every multiple of half a leak step, small ones and random
  // ones, with both signs in I and Q
  function automatic ff_host_values_t ff_host_leak_values(input int leak, input int count);
    ff_host_values_t values;
    longint half;
    longint magnitudes[$];
    half = 64'sd1 <<< (leak - 1);
    for (int multiple = 0; multiple <= 6; multiple++) begin
      magnitudes.push_back(multiple * half - 1);
      magnitudes.push_back(multiple * half);
      magnitudes.push_back(multiple * half + 1);
    end
    magnitudes[0] = 2;
    magnitudes.push_back(1023);
    magnitudes.push_back(1001 * half);
    magnitudes.push_back(1001 * half + 1);
    magnitudes.push_back(1001 * half - 1);
    while (magnitudes.size() < count) magnitudes.push_back(longint'($urandom_range(4 * int'(half), 1)));
    values = new[count];
    for (int k = 0; k < count; k++) values[k] = (k % 2 == 0) ? magnitudes[k] : -magnitudes[k];
    return values;
  endfunction

  task automatic test_ff_host_leak();
    localparam int CH = NUM_CHANNELS - 1;
    localparam int COUNT = 64;
    ff_bank_t cfg;
    ff_host_values_t table_i;
    ff_host_values_t table_q;
    longint accept;

    ff_host_start();

    // LEAK 10
    table_i = ff_host_leak_values(10, COUNT);
    table_q = ff_host_negated(table_i);
    ff_host_write_table(CH, table_i, table_q, "leak 10 table");
    cfg = ff_host_config(1'b1, 1'b1, 1'b0, 0, COUNT, 0, 0, 10);
    ff_host_apply(CH, cfg, "leak 10");
    ff_host_soft_trigger(accept);
    wait_clock(ff_host_end_clock(accept, cfg) + 4);
    ff_host_expect_count(CH, 1, 1, "leak 10 pulse");
    cfg.leak = 14;
    ff_host_apply(CH, cfg, "leak 14");
    ff_host_soft_trigger(accept);
    cfg.leak = 10;
    ff_host_check_table(CH, ff_host_learn_all(table_i, cfg), ff_host_learn_all(table_q, cfg), 0, COUNT,
                        "leak 10 learned");
    cfg.leak = 14;
    wait_clock(ff_host_end_clock(accept, cfg) + 4);

    // LEAK 14
    // The new table goes into both halves, over the pending one.
    table_i = ff_host_leak_values(14, COUNT);
    table_q = ff_host_negated(table_i);
    ff_host_write_table(CH, table_i, table_q, "leak 14 table");
    ff_host_soft_trigger(accept);
    ff_host_check_table(CH, table_i, table_q, 0, 4, "host table swapped in");
    wait_clock(ff_host_end_clock(accept, cfg) + 4);
    ff_host_expect_count(CH, 3, 3, "leak 14 pulse");
    cfg.learn = 1'b0;
    ff_host_apply(CH, cfg, "play only");
    ff_host_soft_trigger(accept);
    ff_host_check_table(CH, ff_host_learn_all(table_i, cfg), ff_host_learn_all(table_q, cfg), 0, COUNT,
                        "leak 14 learned");
    wait_clock(ff_host_end_clock(accept, cfg) + 4);
    ff_host_expect_state(CH, FF_IDLE, 1'b1, 1'b0, 1'b0, "after the play-only pulse");
    ff_host_expect_count(CH, 4, 3, "after the play-only pulse");
  endtask

  // 8. FIELD RANGES
  task automatic ff_host_refuse_field(input int ch, input logic [9:0] offset, input logic [31:0] data,
                                      input logic [3:0] strb, input logic [31:0] kept, input string what);
    logic [31:0] unused;
    bit err;
    apb.transfer(1'b1, chan_addr(ch, offset), data, strb, unused, err);
    check(err, $sformatf("%s: write of %h with strobes %h not refused", what, data, strb));
    expect_read(chan_addr(ch, offset), kept, $sformatf("%s: shadow after the refused %h", what, data));
  endtask

  task automatic ff_host_accept_field(input int ch, input logic [9:0] offset, input logic [31:0] data,
                                      input logic [31:0] read_back, input string what);
    ff_host_write_reg(chan_addr(ch, offset), data, what);
    expect_read(chan_addr(ch, offset), read_back, what);
  endtask

  task automatic test_ff_host_fields();
    int channels[2];
    int ch;
    channels[0] = 0;
    channels[1] = NUM_CHANNELS - 1;
    for (int index = 0; index < 2; index++) begin
      ch = channels[index];

      // RESET VALUES
      expect_read(chan_addr(ch, REG_FF_CTRL), 32'h0, "FF_CTRL reset");
      expect_read(chan_addr(ch, REG_FF_ENTRY_LOG2), 32'h0, "FF_ENTRY_LOG2 reset");
      expect_read(chan_addr(ch, REG_FF_LENGTH), 32'd1, "FF_LENGTH reset");
      expect_read(chan_addr(ch, REG_FF_LIMIT), 32'h1_FFFF, "FF_LIMIT reset");
      expect_read(chan_addr(ch, REG_FF_ERR_LIMIT), 32'h0, "FF_ERR_LIMIT reset");

      // RANGE-CHECKED FIELDS
      ff_host_accept_field(ch, REG_FF_ENTRY_LOG2, 32'd5, 32'd5, "FF_ENTRY_LOG2 5");
      ff_host_refuse_field(ch, REG_FF_ENTRY_LOG2, 32'd8, 4'hF, 32'd5, "FF_ENTRY_LOG2 8");
      ff_host_refuse_field(ch, REG_FF_ENTRY_LOG2, 32'h0000_0105, 4'hF, 32'd5, "FF_ENTRY_LOG2 high bits");
      ff_host_refuse_field(ch, REG_FF_ENTRY_LOG2, 32'h8000_0005, 4'hF, 32'd5, "FF_ENTRY_LOG2 bit 31");
      ff_host_refuse_field(ch, REG_FF_ENTRY_LOG2, 32'hFFFF_FFFF, 4'hF, 32'd5, "FF_ENTRY_LOG2 all ones");
      ff_host_refuse_field(ch, REG_FF_ENTRY_LOG2, 32'd3, 4'h1, 32'd5, "FF_ENTRY_LOG2 partial strobes");
      ff_host_accept_field(ch, REG_FF_ENTRY_LOG2, 32'd0, 32'd0, "FF_ENTRY_LOG2 0");
      ff_host_accept_field(ch, REG_FF_ENTRY_LOG2, 32'd7, 32'd7, "FF_ENTRY_LOG2 7");

      ff_host_accept_field(ch, REG_FF_LENGTH, 32'd777, 32'd777, "FF_LENGTH 777");
      ff_host_refuse_field(ch, REG_FF_LENGTH, 32'd0, 4'hF, 32'd777, "FF_LENGTH 0");
      ff_host_refuse_field(ch, REG_FF_LENGTH, 32'd1025, 4'hF, 32'd777, "FF_LENGTH 1025");
      ff_host_refuse_field(ch, REG_FF_LENGTH, 32'd2048, 4'hF, 32'd777, "FF_LENGTH 2048");
      ff_host_refuse_field(ch, REG_FF_LENGTH, 32'h0001_0001, 4'hF, 32'd777, "FF_LENGTH high bits");
      ff_host_refuse_field(ch, REG_FF_LENGTH, 32'hFFFF_FFFF, 4'hF, 32'd777, "FF_LENGTH all ones");
      ff_host_refuse_field(ch, REG_FF_LENGTH, 32'd10, 4'h3, 32'd777, "FF_LENGTH partial strobes");
      ff_host_accept_field(ch, REG_FF_LENGTH, 32'd1, 32'd1, "FF_LENGTH 1");
      ff_host_accept_field(ch, REG_FF_LENGTH, 32'd1024, 32'd1024, "FF_LENGTH 1024");

      ff_host_accept_field(ch, REG_FF_ADVANCE, 32'd33, 32'd33, "FF_ADVANCE 33");
      ff_host_refuse_field(ch, REG_FF_ADVANCE, 32'd64, 4'hF, 32'd33, "FF_ADVANCE 64");
      ff_host_refuse_field(ch, REG_FF_ADVANCE, 32'h0000_0045, 4'hF, 32'd33, "FF_ADVANCE high bits");
      ff_host_refuse_field(ch, REG_FF_ADVANCE, 32'hFFFF_FFC0, 4'hF, 32'd33, "FF_ADVANCE negative");
      ff_host_accept_field(ch, REG_FF_ADVANCE, 32'd0, 32'd0, "FF_ADVANCE 0");
      ff_host_accept_field(ch, REG_FF_ADVANCE, 32'd63, 32'd63, "FF_ADVANCE 63");

      ff_host_accept_field(ch, REG_FF_LEAK, 32'd9, 32'd9, "FF_LEAK 9");
      ff_host_refuse_field(ch, REG_FF_LEAK, 32'd15, 4'hF, 32'd9, "FF_LEAK 15");
      ff_host_refuse_field(ch, REG_FF_LEAK, 32'd16, 4'hF, 32'd9, "FF_LEAK 16");
      ff_host_refuse_field(ch, REG_FF_LEAK, 32'h0000_0013, 4'hF, 32'd9, "FF_LEAK high bits");
      ff_host_refuse_field(ch, REG_FF_LEAK, 32'd4, 4'h8, 32'd9, "FF_LEAK partial strobes");
      ff_host_accept_field(ch, REG_FF_LEAK, 32'd0, 32'd0, "FF_LEAK 0");
      ff_host_accept_field(ch, REG_FF_LEAK, 32'd14, 32'd14, "FF_LEAK 14");

      // WIDTHS AND SIGNS OF THE OTHER FIELDS
      ff_host_accept_field(ch, REG_FF_CTRL, 32'hFFFF_FFFF, 32'h7, "FF_CTRL width");
      ff_host_accept_field(ch, REG_FF_DELAY, 32'hFFFF_FFFF, 32'hFFFF, "FF_DELAY width");
      ff_host_accept_field(ch, REG_FF_GAIN_RE, 32'h0000_8000, 32'hFFFF_8000, "FF_GAIN_RE sign");
      ff_host_accept_field(ch, REG_FF_GAIN_RE, 32'hFFFF_7FFF, 32'h0000_7FFF, "FF_GAIN_RE positive");
      ff_host_accept_field(ch, REG_FF_GAIN_IM, 32'h0001_8001, 32'hFFFF_8001, "FF_GAIN_IM sign");
      ff_host_accept_field(ch, REG_FF_LIMIT, 32'hFFFF_FFFF, 32'h1_FFFF, "FF_LIMIT width");
      ff_host_accept_field(ch, REG_FF_LIMIT, 32'h0002_0005, 32'h5, "FF_LIMIT upper bits");
      ff_host_accept_field(ch, REG_FF_ERR_LIMIT, 32'hFFFF_FFFF, 32'h3_FFFF, "FF_ERR_LIMIT width");
      ff_host_refuse_field(ch, REG_FF_DELAY, 32'h1234, 4'h1, 32'hFFFF, "FF_DELAY partial strobes");

      // Refused range writes leave the other fields alone.
      expect_read(chan_addr(ch, REG_FF_ENTRY_LOG2), 32'd7, "FF_ENTRY_LOG2 kept");
      expect_read(chan_addr(ch, REG_FF_LENGTH), 32'd1024, "FF_LENGTH kept");
      expect_read(chan_addr(ch, REG_FF_ADVANCE), 32'd63, "FF_ADVANCE kept");
      expect_read(chan_addr(ch, REG_FF_LEAK), 32'd14, "FF_LEAK kept");

      // A commit of the extremes is accepted and a pending bank refuses range writes too.
      apb.write_ok(global_addr(REG_COMMIT), 32'h1 << (COMMIT_CHAN_BIT + ch));
      ff_host_refuse_field(ch, REG_FF_LEAK, 32'd3, 4'hF, 32'd14, "FF_LEAK while pending");
      wait_commit_landed(32'h1 << (COMMIT_CHAN_BIT + ch), 40);
    end

    // ACTION AND READ-ONLY REGISTERS
    // Writes of zero to the action bits act on nothing, so an enabled busy channel reports no refusal.
    expect_read(global_addr(REG_FF_TRIGGER), 32'h0, "FF_TRIGGER reads zero");
    ff_host_write_reg(global_addr(REG_FF_TRIGGER), 32'hFFFF_FFFE, "FF_TRIGGER without bit 0");
    ff_host_write_reg(chan_addr(0, REG_FF_CMD), 32'hFFFF_FFFE, "FF_CMD without bit 0");
    expect_read(chan_addr(0, REG_FF_CMD), 32'h0, "FF_CMD reads zero");
    ff_host_expect_events(0, 1'b0, 1'b0, 1'b0, "action writes without bit 0");
    ff_host_expect_count(0, 0, 0, "action writes without bit 0");
    expect_error(1'b1, chan_addr(0, REG_FF_STATE), 4'hF, "write to FF_STATE");
    expect_error(1'b1, chan_addr(0, REG_FF_COUNT), 4'hF, "write to FF_COUNT");
    expect_error(1'b1, chan_addr(0, REG_FF_CAUSE), 4'hF, "write to FF_CAUSE");
    expect_error(1'b1, global_addr(REG_FF_TRIGGER), 4'h7, "FF_TRIGGER partial strobes");
  endtask

  // 9. ERROR LIMIT
  // A setpoint with zero cavity inputs gives a constant loop error of about
  // 12,000 LSB in I, and the zero gains keep it out of the drive.
  task automatic test_ff_host_err_limit();
    localparam int CH = 0;
    localparam int LENGTH = 16;
    ff_bank_t cfg;
    ff_host_values_t table_i;
    ff_host_values_t table_q;
    longint accept;

    ff_host_start();
    table_i = ff_host_ramp_values(LENGTH, 256);
    table_q = ff_host_random_values(LENGTH, 64'sd1 << 30);
    ff_host_write_table(CH, table_i, table_q, "error-limit table");
    cfg = ff_host_config(1'b1, 1'b1, 1'b0, 1, LENGTH, 2, 2, 0);
    cfg.err_limit = 100;
    write_chan(CH, REG_SP_AMP, 32'd10000);
    ff_host_apply(CH, cfg, "error limit 100");

    // DROPPED
    ff_host_soft_trigger(accept);
    wait_clock(ff_host_frame_clock(accept, cfg.delay + 10 * 2));
    ff_host_expect_state(CH, FF_PLAY, 1'b0, 1'b0, 1'b0, "play goes on after the error limit");
    ff_host_expect_cause(CH, 32'h1 << FF_CAUSE_ERR_LIMIT, "error above the limit");
    wait_clock(ff_host_end_clock(accept, cfg) + 8);
    ff_host_expect_state(CH, FF_IDLE, 1'b0, 1'b0, 1'b0, "after the dropped pulse");
    ff_host_expect_count(CH, 1, 0, "after the dropped pulse");
    ff_host_expect_cause(CH, 32'h1 << FF_CAUSE_ERR_LIMIT, "after the dropped pulse");
    ff_host_expect_events(CH, 1'b0, 1'b1, 1'b0, "after the dropped pulse");
    ff_host_check_dac(CH, accept, cfg, table_i, -1, 1, "pulse dropped by the error limit");

    // NO LIMIT
    cfg.err_limit = 0;
    ff_host_apply(CH, cfg, "error limit 0");
    ff_host_clear_events(CH);
    ff_host_soft_trigger(accept);
    wait_clock(ff_host_end_clock(accept, cfg) + 8);
    ff_host_expect_state(CH, FF_IDLE, 1'b0, 1'b1, 1'b0, "no error limit");
    ff_host_expect_count(CH, 2, 1, "no error limit");
    ff_host_expect_cause(CH, 32'h0, "no error limit");
    ff_host_expect_events(CH, 1'b1, 1'b0, 1'b0, "no error limit");

    // LIMIT ABOVE THE ERROR
    cfg.err_limit = 32'h3_FFFF;
    ff_host_apply(CH, cfg, "error limit at full scale");
    ff_host_soft_trigger(accept);
    wait_clock(ff_host_end_clock(accept, cfg) + 8);
    ff_host_expect_state(CH, FF_IDLE, 1'b1, 1'b1, 1'b0, "limit at full scale");
    ff_host_expect_count(CH, 3, 2, "limit at full scale");
    ff_host_expect_cause(CH, 32'h0, "limit at full scale");
    ff_host_check_table(CH, table_i, table_q, 0, LENGTH, "learned with zero gain and no leak");
  endtask

  // 10. CLEAR COMMAND IN MID-PULSE
  task automatic ff_host_clear_in_play(input int ch, input ff_bank_t cfg, input ff_host_values_t table_i,
                                       input longint accept, input int entry, input int phase, input bit active,
                                       input int pulses, input int learned, input string what);
    longint command;
    longint probe;
    longint value;
    command = ff_host_frame_clock(accept, cfg.delay + entry) + 4 + phase;
    ff_host_write_at(chan_addr(ch, REG_FF_CMD), 32'h1 << FF_CMD_CLEAR, command - 1, what);
    ff_host_state_at(ch, command + 1, FF_IDLE, active, 1'b0, 1'b1, $sformatf("%s, clock after the command", what));
    ff_host_expect_cause(ch, 32'h1 << FF_CAUSE_CLEAR, what);
    ff_host_expect_events(ch, 1'b0, 1'b1, 1'b0, what);
    ff_host_window_read(ch, entry, 1'b0, value, what);
    check(value == 0, $sformatf("%s: window read %0d while busy", what, value));

    // Refused trigger and an ignored second command while busy
    ff_host_soft_trigger(probe);
    wait_clocks(2);
    ff_host_expect_count(ch, pulses, learned, $sformatf("%s, trigger while busy", what));
    ff_host_expect_events(ch, 1'b0, 1'b1, 1'b1, $sformatf("%s, trigger while busy", what));
    wait_clocks(4 * 300);
    apb.write_ok(chan_addr(ch, REG_FF_CMD), 32'h1 << FF_CMD_CLEAR);
    ff_host_wait_idle(command + 1, what);
    wait_clock(ff_host_end_clock(accept, cfg) + 4);
    ff_host_check_dac(ch, accept, cfg, table_i, command, 1, what);
  endtask

  task automatic test_ff_host_clear_mid();
    localparam int CH = NUM_CHANNELS - 1;
    localparam int LENGTH = 64;
    localparam int WRITTEN = 72;
    ff_bank_t cfg;
    ff_host_values_t table_i;
    ff_host_values_t table_q;
    ff_host_values_t zero;
    longint accept;
    longint command;

    ff_host_start();
    table_i = ff_host_ramp_values(WRITTEN, 256);
    table_q = ff_host_random_values(WRITTEN, 64'sd1 << 30);
    zero = new[WRITTEN];
    foreach (zero[k]) zero[k] = 0;
    ff_host_write_table(CH, table_i, table_q, "clear table");
    cfg = ff_host_config(1'b1, 1'b1, 1'b0, 0, LENGTH, 2, 0, 1);
    ff_host_apply(CH, cfg, "clear fields");
    ff_host_soft_trigger(accept);
    wait_clock(ff_host_end_clock(accept, cfg) + 4);
    ff_host_expect_state(CH, FF_IDLE, 1'b0, 1'b1, 1'b0, "pending before the clear");

    // Command clock of loop frame phase 3: the I sum of that frame comes after the stop edge.
    ff_host_clear_events(CH);
    ff_host_soft_trigger(accept);
    ff_host_clear_in_play(CH, cfg, ff_host_learn_all(table_i, cfg), accept, 30, 3, 1'b1, 2, 1,
                          "clear in a phase-3 clock");
    ff_host_check_table(CH, zero, zero, 0, WRITTEN, "after the clear in play");

    // TRIGGER IN THE COMMAND CLOCK
    ff_host_clear_events(CH);
    command = ((clock_count + 40) / 4) * 4 + 2;
    fork
      ff_host_write_at(chan_addr(CH, REG_FF_CMD), 32'h1 << FF_CMD_CLEAR, command - 1, "clear with a trigger");
      ff_host_pulse_input(command - 3);
    join
    ff_host_expect_state(CH, FF_IDLE, 1'b1, 1'b0, 1'b1, "trigger in the command clock");
    ff_host_expect_count(CH, 2, 1, "trigger in the command clock");
    ff_host_expect_events(CH, 1'b0, 1'b0, 1'b1, "trigger in the command clock");

    // The stopped pulse had returned to idle, so this clear is no cause of it.
    ff_host_expect_cause(CH, 32'h1 << FF_CAUSE_CLEAR, "clear while idle");
    ff_host_wait_idle(command + 1, "clear with a trigger");

    // Command clock of loop frame phase 0: the I sum of that frame is taken in it.
    ff_host_write_table(CH, table_i, table_q, "clear table again");
    ff_host_clear_events(CH);
    ff_host_soft_trigger(accept);
    ff_host_clear_in_play(CH, cfg, table_i, accept, 20, 0, 1'b1, 3, 1, "clear in a phase-0 clock");
    ff_host_check_table(CH, zero, zero, 0, WRITTEN, "after the second clear in play");
  endtask

  // 11. RESET IN MID-PULSE
  task automatic ff_host_reset_in_play(input int ch, input ff_bank_t cfg, input int entries,
                                       input bit window_first, input string what);
    logic [31:0] value;
    bit err;
    int unsigned waits;
    longint access;
    longint done;
    longint accept;
    int loud;

    ff_host_soft_trigger(accept);
    wait_clock(ff_host_frame_clock(accept, cfg.delay + 20) + 1);
    check(dac_log[ch].exists(clock_count - 3) && dac_log[ch][clock_count-3] !== '0,
          $sformatf("%s: table playing before the reset", what));
    apply_reset(2);
    for (int c = 0; c < NUM_CHANNELS; c++) dac_log[c].delete();

    // First access after release: setup in clock 0
    if (window_first) begin
      ff_window_transfer(1'b0, ch, 20, 1'b0, 32'h0, 4'h0, value, err, waits, access, done);
      check(!err && waits == FF_HOST_WAITS && value === 32'h0,
            $sformatf("%s: first window read %h err %0d after %0d wait states", what, value, err, waits));
      ff_host_expect_state(ch, FF_IDLE, 1'b0, 1'b0, 1'b1, what);
    end else begin
      apb.read(chan_addr(ch, REG_FF_STATE), value, err);
      #1;
      check(!err && clock_count - 1 == 1 && value === ff_host_state_word(FF_IDLE, 1'b0, 1'b0, 1'b1),
            $sformatf("%s: first read FF_STATE %h err %0d in clock %0d", what, value, err, clock_count - 1));
      ff_window_transfer(1'b0, ch, 20, 1'b1, 32'h0, 4'h0, value, err, waits, access, done);
      check(!err && waits == FF_HOST_WAITS && value === 32'h0,
            $sformatf("%s: window read %h err %0d after %0d wait states", what, value, err, waits));
    end
    ff_host_expect_count(ch, 0, 0, what);
    ff_host_expect_cause(ch, 32'h0, what);
    ff_host_expect_events(ch, 1'b0, 1'b0, 1'b0, what);
    expect_read(chan_addr(ch, REG_FF_CTRL), 32'h0, $sformatf("%s: FF_CTRL", what));

    // The old pulse would still play for 40 frames.
    wait_clock(4 * 80);
    loud = 0;
    for (longint e = 0; e < 4 * 80 - 2; e++) begin
      if (!dac_log[ch].exists(e) || dac_log[ch][e] !== '0) loud++;
    end
    check(loud == 0, $sformatf("%s: %0d DAC words not zero after the release", what, loud));
    ff_host_wait_idle(0, what);
    for (int k = 0; k < entries; k += 7) ff_host_expect_entry(ch, k, 0, 0, what);
  endtask

  task automatic test_ff_host_reset_mid();
    localparam int CH = 0;
    localparam int LENGTH = 64;
    ff_bank_t cfg;
    ff_host_values_t table_i;
    ff_host_values_t table_q;
    longint accept;

    ff_host_start();
    table_i = ff_host_ramp_values(LENGTH, 256);
    table_q = ff_host_random_values(LENGTH, 64'sd1 << 30);
    cfg = ff_host_config(1'b1, 1'b1, 1'b0, 0, LENGTH, 2, 0, 1);

    // Reset in the pulse after a swap, window read first
    ff_host_write_table(CH, table_i, table_q, "reset table");
    ff_host_apply(CH, cfg, "reset fields");
    ff_host_soft_trigger(accept);
    wait_clock(ff_host_end_clock(accept, cfg) + 4);
    ff_host_expect_state(CH, FF_IDLE, 1'b0, 1'b1, 1'b0, "pending before the reset");
    ff_host_reset_in_play(CH, cfg, LENGTH, 1'b1, "reset in play, window read first");

    // Register read first
    ff_host_write_table(CH, table_i, table_q, "reset table again");
    ff_host_apply(CH, cfg, "reset fields again");
    ff_host_reset_in_play(CH, cfg, LENGTH, 1'b0, "reset in play, register read first");
  endtask

  // 12. TWO TRIGGER SOURCES
  task automatic ff_host_trigger_pair(input int ch, input ff_bank_t cfg, input ff_host_values_t table_i,
                                      input int input_offset, input int pulses, input bit refused,
                                      input string what);
    longint write_done;
    longint accept;
    int lead;
    // The software trigger is seen in w + 1 and the input in s + 2. The first
    // trigger is accepted in a clock of loop frame phase 3.
    lead = (input_offset < 0) ? input_offset + 3 : 2;
    write_done = ((clock_count + 40) / 4) * 4 + (7 + LOOP_LAG - lead) % 4;
    accept = write_done + lead;
    ff_host_clear_events(ch);
    fork
      ff_host_write_at(global_addr(REG_FF_TRIGGER), 32'h1, write_done, what);
      ff_host_pulse_input(write_done + input_offset);
    join
    wait_clock(ff_host_end_clock(accept, cfg) + 4);
    ff_host_expect_count(ch, pulses, 0, what);
    ff_host_expect_events(ch, 1'b0, 1'b0, refused, what);
    ff_host_check_dac(ch, accept, cfg, table_i, -1, 1, what);
  endtask

  task automatic test_ff_host_both_triggers();
    localparam int CH = 1;
    ff_bank_t cfg;
    ff_host_values_t table_i;
    ff_host_values_t table_q;

    ff_host_start();
    table_i = ff_host_ramp_values(8, 256);
    table_q = ff_host_random_values(8, 64'sd1 << 30);
    ff_host_write_table(CH, table_i, table_q, "trigger table");
    cfg = ff_host_config(1'b1, 1'b0, 1'b0, 0, 8, 1, 0, 0);
    ff_host_apply(CH, cfg, "trigger fields");

    // A second trigger accepted one clock late would move the pulse by a frame.
    ff_host_trigger_pair(CH, cfg, table_i, -1, 1, 1'b0, "input and software trigger in one clock");
    ff_host_trigger_pair(CH, cfg, table_i, 0, 2, 1'b1, "input one clock after the software trigger");
    ff_host_trigger_pair(CH, cfg, table_i, -2, 3, 1'b1, "software trigger one clock after the input");
  endtask

  // 13. COMMITS AGAINST A PULSE
  task automatic test_ff_host_commit();
    localparam int CH = NUM_CHANNELS - 1;
    ff_bank_t first;
    ff_bank_t second;
    ff_host_values_t table_i;
    ff_host_values_t table_q;
    logic [31:0] bank;
    longint accept;
    longint boundary;

    ff_host_start();
    bank = 32'h1 << (COMMIT_CHAN_BIT + CH);
    table_i = ff_host_ramp_values(16, 256);
    table_q = ff_host_random_values(16, 64'sd1 << 30);
    ff_host_write_table(CH, table_i, table_q, "commit table");
    first = ff_host_config(1'b1, 1'b0, 1'b0, 1, 6, 4, 0, 0);
    second = ff_host_config(1'b1, 1'b0, 1'b0, 0, 10, 9, 1, 0);
    ff_host_apply(CH, first, "first fields");

    // COMMIT IN MID-PULSE
    ff_host_soft_trigger(accept);
    ff_host_write_config(CH, second, "second fields in play");
    commit_and_wait(32'h1 << (COMMIT_CHAN_BIT + CH), 400);
    check(clock_count < ff_host_frame_clock(accept, first.delay + 12), "second fields landed in play");
    wait_clock(ff_host_end_clock(accept, first) + 4);
    ff_host_expect_cause(CH, 32'h0, "commit of fields in play");
    ff_host_check_dac(CH, accept, first, table_i, -1, 1, "pulse keeps its fields");
    ff_host_soft_trigger(accept);
    wait_clock(ff_host_end_clock(accept, second) + 4);
    ff_host_check_dac(CH, accept, second, table_i, -1, 1, "next pulse takes the new fields");

    // COPY IN THE ACCEPTING CLOCK
    ff_host_write_config(CH, first, "first fields in the shadow");
    boundary = ((clock_count + 40) / 16 + 1) * 16;
    fork
      commit_at(bank, boundary);
      ff_host_pulse_input(boundary - 4);
    join
    accept = boundary - 1;
    wait_clock(ff_host_end_clock(accept, second) + 4);
    ff_host_check_dac(CH, accept, second, table_i, -1, 1, "trigger in the copy clock samples the old bank");
    ff_host_soft_trigger(accept);
    wait_clock(ff_host_end_clock(accept, first) + 4);
    ff_host_check_dac(CH, accept, first, table_i, -1, 1, "pulse after the copy");

    // COPY IN THE CLOCK BEFORE THE ACCEPTING CLOCK
    ff_host_write_config(CH, second, "second fields in the shadow");
    boundary = ((clock_count + 40) / 16 + 1) * 16;
    fork
      commit_at(bank, boundary);
      ff_host_pulse_input(boundary - 3);
    join
    accept = boundary;
    wait_clock(ff_host_end_clock(accept, second) + 4);
    ff_host_check_dac(CH, accept, second, table_i, -1, 1, "trigger after the copy clock");
    ff_host_expect_count(CH, 5, 0, "commit cases");
    ff_host_expect_events(CH, 1'b0, 1'b0, 1'b0, "commit cases");
  endtask

  // 14. REFUSED TABLE WRITES
  task automatic ff_host_write_against_trigger(input int ch, input ff_bank_t cfg, input int entry,
                                               input int offset, input bit write_refused, input int pulses,
                                               input int learned, input string what);
    longint setup;
    longint accept;
    longint value_i;
    longint value_q;
    value_i = 64'sd1000 + entry;
    value_q = -64'sd2000 - entry;
    ff_host_clear_events(ch);
    ff_host_window_write(ch, entry, 1'b0, value_i, 4'hF, 1'b0, what);
    setup = clock_count + 12;
    accept = setup + 1 + offset;  // offset from the first clock of the access phase
    fork
      begin
        ff_host_wait_high(setup, what);
        ff_host_window_write(ch, entry, 1'b1, value_q, 4'hF, write_refused, what);
      end
      ff_host_pulse_input(accept - 3);
    join
    ff_host_expect_count(ch, pulses, learned, what);
    ff_host_expect_events(ch, 1'b0, 1'b0, !write_refused && offset <= FF_HOST_WAITS, what);
    wait_clock(ff_host_end_clock(accept, cfg) + 4);
    if (write_refused) ff_host_expect_entry(ch, entry, 0, 0, what);
    else ff_host_expect_entry(ch, entry, value_i, value_q, what);
  endtask

  task automatic test_ff_host_write_refused();
    localparam int CH = 0;
    ff_bank_t cfg;
    ff_host_values_t table_i;
    ff_host_values_t table_q;
    longint accept;
    longint value;
    int phase_frames[4];
    int phase_states[4];

    // WHILE BUSY
    plant_on = 1'b0;
    force_all_inputs(16'sd0);
    ff_host_window_write(CH, 3, 1'b0, 64'sd555, 4'hF, 1'b1, "I write while busy");
    ff_host_window_write(CH, 3, 1'b1, 64'sd777, 4'hF, 1'b1, "Q write while busy");
    ff_host_window_write(CH, 3, 1'b1, 64'sd777, 4'h3, 1'b1, "partial Q write while busy");
    ff_host_expect_state(CH, FF_IDLE, 1'b0, 1'b0, 1'b1, "still busy after the writes");
    ff_host_start();
    ff_host_window_write(CH, 3, 1'b1, 64'sd999, 4'hF, 1'b0, "Q write after the clear");
    ff_host_expect_entry(CH, 3, 0, 999, "held I word after refused writes");

    // PARTIAL STROBES
    ff_host_window_write(CH, 4, 1'b0, 64'sd444, 4'hF, 1'b0, "I write");
    ff_host_window_write(CH, 4, 1'b1, 64'sd111, 4'h7, 1'b1, "partial Q write");
    ff_host_window_write(CH, 4, 1'b0, 64'sd222, 4'hE, 1'b1, "partial I write");
    ff_host_window_write(CH, 4, 1'b1, 64'sd333, 4'h0, 1'b1, "Q write without strobes");
    ff_host_expect_entry(CH, 4, 0, 0, "after partial writes");
    ff_host_window_write(CH, 4, 1'b1, -64'sd333, 4'hF, 1'b0, "full Q write");
    ff_host_expect_entry(CH, 4, 444, -333, "partial writes changed nothing");

    // DURING EACH PHASE OF A PULSE
    table_i = ff_host_ramp_values(16, 256);
    table_q = ff_host_random_values(16, 64'sd1 << 30);
    ff_host_write_table(CH, table_i, table_q, "phase table");
    cfg = ff_host_config(1'b1, 1'b1, 1'b0, 2, 16, 20, 3, 1);
    ff_host_apply(CH, cfg, "phase fields");
    ff_host_window_write(CH, 20, 1'b0, 64'sd2020, 4'hF, 1'b0, "held I word");
    phase_frames = '{10, 20 + 32, 20 + 64 + 8, 20 + 80 + 1};
    phase_states = '{FF_DELAY, FF_PLAY, FF_OBSERVE, FF_TAIL};
    ff_host_soft_trigger(accept);
    for (int phase = 0; phase < 4; phase++) begin
      ff_host_wait_high(ff_host_frame_clock(accept, phase_frames[phase]), "write in a pulse phase");
      ff_host_window_write(CH, 20, 1'b1, 64'sd4040 + phase, 4'hF, 1'b1, "Q write during a pulse");
      ff_host_window_write(CH, 20, 1'b0, 64'sd3030, 4'hF, 1'b1, "I write during a pulse");
      ff_host_expect_state(CH, phase_states[phase], 1'b0, 1'b0, 1'b0, "pulse phase");
    end
    wait_clock(ff_host_end_clock(accept, cfg) + 4);
    ff_host_expect_state(CH, FF_IDLE, 1'b0, 1'b1, 1'b0, "after the pulse");
    ff_host_window_read(CH, 20, 1'b1, value, "entry written during the pulse");
    check(value == 0, $sformatf("refused Q writes left %0d", value));
    ff_host_window_write(CH, 20, 1'b1, 64'sd5050, 4'hF, 1'b0, "Q write with a pending half");
    ff_host_expect_entry(CH, 20, 2020, 5050, "held I word across refused writes");

    // TRIGGER AGAINST A WRITE'S ACCESS PHASE
    cfg.learn = 1'b0;
    ff_host_apply(CH, cfg, "play only");
    ff_host_write_against_trigger(CH, cfg, 30, -1, 1'b1, 2, 1, "trigger in the setup phase");
    ff_host_write_against_trigger(CH, cfg, 31, 0, 1'b0, 2, 1, "trigger in the first access clock");
    ff_host_write_against_trigger(CH, cfg, 32, FF_HOST_WAITS, 1'b0, 2, 1, "trigger in the completing clock");
    ff_host_write_against_trigger(CH, cfg, 33, FF_HOST_WAITS + 1, 1'b0, 3, 1, "trigger after the completion");
  endtask

  // 15. WINDOW THROUGHPUT AT THE SHORTEST PERIOD
  task automatic test_ff_host_throughput();
    localparam int CH = 0;
    localparam int LENGTH = 1024;
    localparam int PULSES = 3;
    ff_bank_t cfg;
    ff_host_values_t table_i;
    ff_host_values_t table_q;
    longint frames;
    longint start;
    longint accept[PULSES];
    longint first_read;
    longint last_read;
    int reads;
    int bad;
    int slow;
    bit reading;

    ff_host_start();
    table_i = ff_host_ramp_values(LENGTH, 256);
    table_q = ff_host_random_values(LENGTH, FF_HOST_BOUND);
    ff_host_write_table(CH, table_i, table_q, "throughput table");
    cfg = ff_host_config(1'b1, 1'b1, 1'b0, 0, LENGTH, 0, 0, 0);
    ff_host_apply(CH, cfg, "full-length pulse");
    frames = ff_pulse_frames(cfg);

    // Learning without leak or error writes the same table into the other half,
    // so every read has one expected value whichever half it meets.
    start = ((clock_count + 40) / 4) * 4 + 2 + LOOP_LAG;
    for (int p = 0; p < PULSES; p++) accept[p] = start + 3 + 4 * frames * p;
    reads = 0;
    bad = 0;
    slow = 0;
    reading = 1'b1;
    fork
      begin
        for (int p = 0; p < PULSES; p++) ff_host_pulse_input(start + 4 * frames * p);
        wait_clock(ff_host_end_clock(accept[PULSES-1], cfg) + 4);
        reading = 1'b0;
      end
      begin
        logic [31:0] data;
        bit err;
        int unsigned waits;
        longint access;
        longint done;
        longint expected;
        int entry;
        bit q_word;
        first_read = clock_count;
        while (reading) begin
          entry = (reads / 2) % LENGTH;
          q_word = reads % 2;
          ff_window_transfer(1'b0, CH, entry, q_word, 32'h0, 4'h0, data, err, waits, access, done);
          expected = q_word ? table_q[entry] : table_i[entry];
          if (waits != FF_HOST_WAITS) slow++;
          if (err || longint'($signed(data)) != expected) begin
            if (bad < 4) note($sformatf("read %0d of entry %0d gave %0d err %0d, expected %0d", reads, entry,
                                        $signed(data), err, expected));
            bad++;
          end
          reads++;
        end
        last_read = clock_count;
      end
    join
    note($sformatf("%0d window reads in %0d clocks", reads, last_read - first_read));
    check(bad == 0 && slow == 0, $sformatf("%0d wrong and %0d slow window reads during the pulses", bad, slow));
    check(reads >= (last_read - first_read) / 8 - 1, $sformatf("%0d reads in %0d clocks is below one per 8 clocks",
                                                             reads, last_read - first_read));
    ff_host_expect_count(CH, PULSES, PULSES, "throughput pulses");
    ff_host_expect_events(CH, 1'b1, 1'b0, 1'b0, "throughput pulses");
    for (int p = 0; p < PULSES; p++) begin
      ff_host_check_dac(CH, accept[p], cfg, table_i, -1, 1, $sformatf("pulse %0d under window reads", p));
    end
  endtask
