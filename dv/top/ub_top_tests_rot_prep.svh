  // CLOCK BUDGETS
  function automatic bit rot_prep_budget(input string name, output longint clocks);
    clocks = 0;
    case (name)
      "rot-prep": clocks = 10000;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic run_rot_prep_test(input string name, output bit known);
    known = 1'b1;
    case (name)
      "rot-prep": test_rot_prep();
      default: known = 1'b0;
    endcase
  endtask

  // SET-UP
  // Slot j is clocks 16j to 16j + 15 and its boundary is edge 16j - 1. Each
  // observed slot reads ROT_STATE, COMMIT, STATUS and PLL_FREQ_LO in clocks
  // 16j + 1 to 16j + 7, and its planned writes complete in 16j + 9 to 16j + 13.
  localparam logic [47:0] ROT_PREP_WORD = HOLD_IQ_FREQ_WORD;
  localparam logic [47:0] ROT_PREP_NEW_WORD = HOLD_IQ_FREQ_WORD + 48'h8_0010_0000;
  localparam real ROT_PREP_NEW_TURNS = 1.0 / 4096.0;  // excess of the new word per clock
  localparam int ROT_PREP_STEP = 32'h1000_0000;  // 1/16 turn of base phase
  localparam real ROT_PREP_STEP_TURNS = 1.0 / 16.0;
  localparam int ROT_PREP_CHANNEL = 1;  // channel of the ratio load
  // Sample 32j leaves the transmit lag in the DAC word of edge 16j + 9, which
  // the monitor sees in the next clock.
  localparam int ROT_PREP_DAC_LAG = TX_LAG_SAMPLES / 2 + 1;

  typedef struct {
    string what;
    int    base_count;  // steps of the running move, one per slot
    bit    load;        // ratio load committed in slot t = b + 1
    int    offset;      // synthesizer commit in slot b + offset, or t + offset after a load
    bit    start;       // the commit carries ROT_START
    int    count;       // the new move
    int    interval;
  } rot_prep_case_t;

  typedef struct {
    logic [17:0] addr;
    logic [31:0] data;
    string       what;
  } rot_prep_write_t;

  rot_prep_write_t rot_prep_plan[longint][$];
  logic [31:0] rot_prep_state[longint];
  logic [31:0] rot_prep_pending[longint];
  logic [31:0] rot_prep_status[longint];
  logic [31:0] rot_prep_word[longint];
  logic [31:0] rot_prep_expect_state[longint];
  logic [31:0] rot_prep_expect_pending[longint];
  logic [31:0] rot_prep_expect_status[longint];
  logic [31:0] rot_prep_expect_word[longint];
  bit          rot_prep_expect_step[longint];

  function automatic rot_prep_case_t rot_prep_case(input string what, input int base_count, input bit load,
                                                   input int offset, input bit start, input int count,
                                                   input int interval);
    rot_prep_case_t test_case;
    test_case.what = what;
    test_case.base_count = base_count;
    test_case.load = load;
    test_case.offset = offset;
    test_case.start = start;
    test_case.count = count;
    test_case.interval = interval;
    return test_case;
  endfunction

  function automatic void rot_prep_add(input longint slot, input logic [17:0] addr, input logic [31:0] data,
                                       input string what);
    rot_prep_write_t entry;
    entry.addr = addr;
    entry.data = data;
    entry.what = what;
    rot_prep_plan[slot].push_back(entry);
  endfunction

  // Channel loops run open on a constant setpoint, so the DAC of channel 0
  // carries the channel phase. The PLL stays disabled, so hold never acts.
  task automatic rot_prep_start();
    force_all_inputs(16'sd0);
    apb.write_ok(synth_addr(REG_ROT_STEP), 32'(ROT_PREP_STEP));
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      write_chan(ch, REG_KP_RE, 32'd1024);
      write_chan(ch, REG_SP_AMP, 32'd40000);
    end
    apb.write_ok(global_addr(REG_COMMIT), commit_all_channels());
    wait_commit_landed(commit_all_channels(), 400);
    record_dac = 1'b1;
  endtask

  // Every case starts from the word, an interval of 1 and channel 1 at 1/1.
  // Two slots pass after that commit, so the free boundary of a ratio load
  // back to 1/1 lies before the case.
  task automatic rot_prep_setup(input rot_prep_case_t test_case);
    logic [31:0] banks;
    banks = (32'h1 << COMMIT_SYNTH_BIT) | (32'h1 << (COMMIT_CHAN_BIT + ROT_PREP_CHANNEL));
    write_freq(ROT_PREP_WORD);
    apb.write_ok(synth_addr(REG_ROT_INTERVAL), 32'd1);
    write_chan(ROT_PREP_CHANNEL, REG_RATIO, ratio_word(1, 1, 0));
    apb.write_ok(global_addr(REG_COMMIT), banks);
    wait_commit_landed(banks, 400);
    wait_clocks(2 * SLOT_CLOCKS);
    if (test_case.load) write_chan(ROT_PREP_CHANNEL, REG_RATIO, ratio_word(3, 5, 0));
    expect_read(global_addr(REG_ROT_STATE), 32'h0, $sformatf("%s: no move before the case", test_case.what));
    apb.write_ok(global_addr(REG_STATUS), 32'h1F);
    expect_read(global_addr(REG_STATUS), 32'h0, $sformatf("%s: STATUS cleared", test_case.what));

    rot_prep_plan.delete();
    rot_prep_state.delete();
    rot_prep_pending.delete();
    rot_prep_status.delete();
    rot_prep_word.delete();
    rot_prep_expect_state.delete();
    rot_prep_expect_pending.delete();
    rot_prep_expect_status.delete();
    rot_prep_expect_word.delete();
    rot_prep_expect_step.delete();
  endtask

  // DAC VIEW
  // Phase of channel 0 in turns as the monitor sees it in clock c, from the
  // DAC word recorded at the edge before
  function automatic bit rot_prep_phase(input longint c, output real turns);
    real re;
    real im;
    if (!dac_log[0].exists(c - 1)) return 1'b0;
    ub_dac_model::phasor(dac_log[0][c-1].s0, dac_log[0][c-1].s1, LOOP_CARRIER_TURNS, 2 * (c - 1), re, im);
    turns = $atan2(im, re) / (2.0 * PI);
    return 1'b1;
  endfunction

  // Whole steps of channel 0 across boundary j, two clocks into each slot's samples
  function automatic int rot_prep_dac_steps(input longint slot);
    longint later;
    real turns_now;
    real turns_earlier;
    later = SLOT_CLOCKS * slot + ROT_PREP_DAC_LAG + 2;
    if (!rot_prep_phase(later, turns_now) || !rot_prep_phase(later - SLOT_CLOCKS, turns_earlier)) return -99;
    return int'($floor(wrap_half(turns_now - turns_earlier) / ROT_PREP_STEP_TURNS + 0.5));
  endfunction

  // Phase slope of channel 0 through slot j's samples, in units of the new word's excess
  function automatic real rot_prep_dac_slope(input longint slot);
    longint first;
    real turns_now;
    real turns_earlier;
    first = SLOT_CLOCKS * slot + ROT_PREP_DAC_LAG;
    if (!rot_prep_phase(first + SLOT_CLOCKS - 1, turns_now) || !rot_prep_phase(first, turns_earlier)) return -99.0;
    return wrap_half(turns_now - turns_earlier) / (real'(SLOT_CLOCKS - 1) * ROT_PREP_NEW_TURNS);
  endfunction

  // SLOT ENGINE
  task automatic rot_prep_observe(input longint slot);
    wait_clock(SLOT_CLOCKS * slot - 1);
    check(clock_count == SLOT_CLOCKS * slot - 1, $sformatf("slot %0d observed on time (clock %0d)", slot, clock_count));
    apb.read_ok(global_addr(REG_ROT_STATE), rot_prep_state[slot]);
    apb.read_ok(global_addr(REG_COMMIT), rot_prep_pending[slot]);
    apb.read_ok(global_addr(REG_STATUS), rot_prep_status[slot]);
    apb.read_ok(global_addr(REG_PLL_FREQ_LO), rot_prep_word[slot]);
  endtask

  task automatic rot_prep_apply(input longint slot);
    longint done;
    bit err;
    string text;
    text = "";
    if (rot_prep_plan.exists(slot)) begin
      for (int w = 0; w < rot_prep_plan[slot].size(); w++) begin
        apb.write(rot_prep_plan[slot][w].addr, rot_prep_plan[slot][w].data, err);
        #1;
        done = clock_count - 1;
        check(!err && done / SLOT_CLOCKS == slot,
              $sformatf("%s accepted in slot %0d (clock %0d, err %0d)", rot_prep_plan[slot][w].what, slot, done, err));
        text = {text, " ", rot_prep_plan[slot][w].what};
      end
    end
    note($sformatf("slot %0d: ROT_STATE %h COMMIT %h STATUS %h PLL_FREQ_LO %h, DAC %0d step(s)%s", slot,
                   rot_prep_state[slot], rot_prep_pending[slot], rot_prep_status[slot], rot_prep_word[slot],
                   rot_prep_dac_steps(slot - 1), (text.len() > 0) ? {", writes", text} : ""));
  endtask

  // EXPECTATIONS
  // Steps of a move from its start boundary, skipping the paused boundaries,
  // which do not count towards the interval. Returns the last step's boundary.
  function automatic longint rot_prep_steps(input longint start, input int count, input int interval,
                                            input bit paused[longint]);
    longint boundary;
    int counted;
    int steps;
    boundary = start;
    counted = 0;
    steps = 0;
    while (steps < count) begin
      boundary++;
      if (paused.exists(boundary)) continue;
      counted++;
      if (counted % ((interval == 0) ? 1 : interval) == 0) begin
        rot_prep_expect_step[boundary] = 1'b1;
        steps++;
      end
    end
    return boundary;
  endfunction

  // Every slot's expected registers from the preparation rule. A load
  // committed in slot t is prepared at t + 2 to t + 5 and lands at t + 5, and
  // t + 6 prepares nothing. A commit in slot s is taken at s + 2, or at t + 6
  // when s + 2 is a preparation boundary. A move start is refused there when
  // the running move's last step falls at or after it. Otherwise it is
  // prepared at four boundaries from s + 2, or from t + 7 when s + 2 is at or
  // before t + 6, and lands at the next one.
  task automatic rot_prep_model(input rot_prep_case_t test_case, input longint first, output longint last,
                                output longint landing, output bit refuse);
    longint b;
    longint t;
    longint s;
    longint take;
    longint prepare_from;
    longint base_last;
    longint new_last;
    int remaining;
    bit paused[longint];
    bit prepared;

    b = first + 6;
    t = test_case.load ? b + 1 : -1;
    s = (test_case.load ? t : b) + test_case.offset;
    take = s + 2;
    prepare_from = s + 2;
    if (test_case.load) begin
      for (longint j = t + 2; j <= t + 5; j++) paused[j] = 1'b1;
      if (take >= t + 2 && take < t + 6) take = t + 6;
      if (prepare_from >= t + 2 && prepare_from <= t + 6) prepare_from = t + 7;
    end

    base_last = rot_prep_steps(b, test_case.base_count, 1, paused);
    refuse = test_case.start && base_last >= take;
    prepared = test_case.start && !refuse;
    landing = prepared ? prepare_from + 4 : take;
    new_last = prepared ? rot_prep_steps(landing, test_case.count, test_case.interval, paused) : landing;
    last = ((new_last > base_last) ? new_last : base_last) + 2;
    note($sformatf("%s: b = %0d, %ss = %0d, last base step at %0d, commit taken at %0d, %s, lands at %0d",
                   test_case.what, b, test_case.load ? $sformatf("t = %0d, ", t) : "", s, base_last, take,
                   prepared ? $sformatf("prepared at %0d to %0d", prepare_from, prepare_from + 3) :
                              (refuse ? "start refused" : "no start"), landing));

    remaining = 0;
    for (longint j = first; j <= last; j++) begin
      if (j == b) remaining = test_case.base_count;
      else if (prepared && j == landing) remaining = test_case.count;
      else if (rot_prep_expect_step.exists(j)) remaining--;
      rot_prep_expect_state[j] = (32'(remaining) << 16) | 32'(remaining > 0);
      rot_prep_expect_pending[j] = '0;
      rot_prep_expect_pending[j][COMMIT_SYNTH_BIT] = (j > first && j < b) || (j > s && j < landing);
      rot_prep_expect_pending[j][COMMIT_CHAN_BIT+ROT_PREP_CHANNEL] = test_case.load && j > t && j < t + 5;
      rot_prep_expect_status[j] = '0;
      rot_prep_expect_status[j][STATUS_ROT_DONE] = j >= base_last;
      rot_prep_expect_status[j][STATUS_ROT_REFUSED] = refuse && j >= landing;
      rot_prep_expect_word[j] = (j >= landing) ? ROT_PREP_NEW_WORD[31:0] : ROT_PREP_WORD[31:0];
    end
  endtask

  // COMPARISON
  task automatic rot_prep_compare(input string what, input string name, input longint first, input longint last,
                                  ref logic [31:0] seen[longint], ref logic [31:0] expected[longint]);
    int wrong;
    wrong = 0;
    for (longint j = first; j <= last; j++) begin
      if (seen[j] !== expected[j]) begin
        wrong++;
        note($sformatf("%s: slot %0d %s %h, expected %h", what, j, name, seen[j], expected[j]));
      end
    end
    check(wrong == 0, $sformatf("%s: %s as expected in slots %0d to %0d (%0d wrong)", what, name, first, last, wrong));
  endtask

  task automatic rot_prep_check(input rot_prep_case_t test_case, input longint first, input longint s,
                                input longint last, input longint landing, input bit refuse);
    longint seen;
    int wrong_steps;
    int wrong_slope;
    int expected_steps;
    real slope;
    string what;
    what = test_case.what;

    // Landing and refusal
    seen = -1;
    for (longint j = s + 1; j <= last && seen < 0; j++) begin
      if (rot_prep_pending[j-1][COMMIT_SYNTH_BIT] && !rot_prep_pending[j][COMMIT_SYNTH_BIT]) seen = j;
    end
    check(seen == landing, $sformatf("%s: synthesizer bank lands at %0d (seen %0d)", what, landing, seen));
    check(rot_prep_status[landing][STATUS_ROT_REFUSED] == refuse && !rot_prep_status[landing-1][STATUS_ROT_REFUSED],
          $sformatf("%s: rot_refused %s at the landing (STATUS %h, then %h)", what, refuse ? "rises" : "stays clear",
                    rot_prep_status[landing-1], rot_prep_status[landing]));

    // Registers slot by slot
    rot_prep_compare(what, "ROT_STATE", first, last, rot_prep_state, rot_prep_expect_state);
    rot_prep_compare(what, "COMMIT", first, last, rot_prep_pending, rot_prep_expect_pending);
    rot_prep_compare(what, "STATUS", first, last, rot_prep_status, rot_prep_expect_status);
    rot_prep_compare(what, "PLL_FREQ_LO", first, last, rot_prep_word, rot_prep_expect_word);

    // Steps and word at the DAC
    wrong_steps = 0;
    wrong_slope = 0;
    for (longint j = first; j <= last; j++) begin
      expected_steps = rot_prep_expect_step.exists(j) ? 1 : 0;
      if (j > first && rot_prep_dac_steps(j) != expected_steps) begin
        wrong_steps++;
        note($sformatf("%s: boundary %0d DAC shows %0d step(s), expected %0d", what, j, rot_prep_dac_steps(j),
                       expected_steps));
      end
      slope = rot_prep_dac_slope(j);
      if (abs_real(slope - ((j >= landing) ? 1.0 : 0.0)) > 0.5) begin
        wrong_slope++;
        note($sformatf("%s: slot %0d DAC slope %.2f of the new word's excess, expected %0d", what, j, slope,
                       (j >= landing) ? 1 : 0));
      end
    end
    check(wrong_steps == 0, $sformatf("%s: DAC steps at the expected boundaries only (%0d wrong)", what, wrong_steps));
    check(wrong_slope == 0, $sformatf("%s: DAC runs on the new word from slot %0d (%0d wrong)", what, landing,
                                      wrong_slope));
  endtask

  // CASES
  // The running move of each case is committed in slot first and starts at
  // b = first + 6. The new word and the new move's fields are written in the
  // two slots after b.
  task automatic rot_prep_run(input rot_prep_case_t test_case);
    longint first;
    longint b;
    longint s;
    longint last;
    longint landing;
    bit refuse;

    note(test_case.what);
    rot_prep_setup(test_case);
    first = clock_count / SLOT_CLOCKS + 2;
    b = first + 6;
    s = b + (test_case.load ? 1 : 0) + test_case.offset;
    rot_prep_model(test_case, first, last, landing, refuse);

    rot_prep_add(first, synth_addr(REG_ROT_COUNT), 32'(test_case.base_count), "ROT_COUNT");
    rot_prep_add(first, synth_addr(REG_ROT_START), 32'h1, "ROT_START");
    rot_prep_add(first, global_addr(REG_COMMIT), 32'h1 << COMMIT_SYNTH_BIT, "move-COMMIT");
    rot_prep_add(b, synth_addr(REG_FREQ_LO), ROT_PREP_NEW_WORD[31:0], "FREQ_LO");
    rot_prep_add(b, synth_addr(REG_FREQ_HI), 32'(ROT_PREP_NEW_WORD[47:32]), "FREQ_HI");
    rot_prep_add(b, synth_addr(REG_ROT_COUNT), 32'(test_case.count), "ROT_COUNT");
    rot_prep_add(b + 1, synth_addr(REG_ROT_INTERVAL), 32'(test_case.interval), "ROT_INTERVAL");
    if (test_case.start) rot_prep_add(b + 1, synth_addr(REG_ROT_START), 32'h1, "ROT_START");
    if (test_case.load) begin
      rot_prep_add(b + 1, global_addr(REG_COMMIT), 32'h1 << (COMMIT_CHAN_BIT + ROT_PREP_CHANNEL), "load-COMMIT");
    end
    rot_prep_add(s, global_addr(REG_COMMIT), 32'h1 << COMMIT_SYNTH_BIT, "new-COMMIT");

    for (longint j = first; j <= last; j++) begin
      rot_prep_observe(j);
      rot_prep_apply(j);
    end
    wait_clocks(2 * SLOT_CLOCKS);
    rot_prep_check(test_case, first, s, last, landing, refuse);
  endtask

  task automatic test_rot_prep();
    rot_prep_case_t cases[$];
    rot_prep_start();

    // Start against a running move
    cases.push_back(rot_prep_case("start with the last step at s + 4", 5, 1'b0, 1, 1'b1, 7, 2));
    cases.push_back(rot_prep_case("start with the last step at s + 2", 5, 1'b0, 3, 1'b1, 7, 2));
    cases.push_back(rot_prep_case("start with the last step at s + 1", 5, 1'b0, 4, 1'b1, 7, 2));

    // Start or word commit behind a ratio load
    cases.push_back(rot_prep_case("start at t + 1, move paused past t + 6", 5, 1'b1, 1, 1'b1, 3, 1));
    cases.push_back(rot_prep_case("start at t + 1, last step at t + 6", 3, 1'b1, 1, 1'b1, 3, 1));
    for (int offset = 1; offset <= 6; offset++) begin
      if (offset == 2) continue;
      cases.push_back(rot_prep_case($sformatf("start at t + %0d, move ended at t + 1", offset), 2, 1'b1, offset, 1'b1,
                                    3, 1));
    end
    cases.push_back(rot_prep_case("word commit at t + 1, move paused past t + 6", 5, 1'b1, 1, 1'b0, 3, 1));

    foreach (cases[i]) rot_prep_run(cases[i]);
  endtask
