  // MAP FIGURES
  localparam longint      COMMIT_EDGE_SLOT = 16;
  localparam int          COMMIT_EDGE_CONTROL = 0;
  localparam int          COMMIT_EDGE_SYNTH = 1;
  localparam int          COMMIT_EDGE_CHANNEL = 2;
  localparam logic [31:0] COMMIT_EDGE_PENDING_CONTROL = 32'h1;
  localparam logic [31:0] COMMIT_EDGE_PENDING_SYNTH = 32'h2;
  localparam int          COMMIT_EDGE_PENDING_CHANNEL = 8;   // bit of channel 0
  localparam logic [31:0] COMMIT_EDGE_PLL_ENABLED = 32'h8;   // PLL_STATE
  localparam logic [31:0] COMMIT_EDGE_MODE_BITS = 32'h44;    // CH_STATE, mode bit 1 at 6 and bit 0 at 2
  localparam logic [31:0] COMMIT_EDGE_ROT_DONE = 32'h8;      // STATUS
  localparam logic [31:0] COMMIT_EDGE_ROT_REFUSED = 32'h10;
  localparam logic [31:0] COMMIT_EDGE_ROT_BUSY = 32'h1;      // ROT_STATE, steps remaining in [31:16]

  // STIMULUS
  localparam logic [47:0] COMMIT_EDGE_WORD = HOLD_IQ_FREQ_WORD;
  // The second word differs in both halves, so PLL_FREQ_LO shows it, and by
  // about 1/256 turn per sample, so the DAC phase shows it from one word on.
  localparam logic [47:0] COMMIT_EDGE_WORD_STEP = 48'h0100_8000_0000;
  localparam logic [31:0] COMMIT_EDGE_ROT_STEP = 32'h1000_0000;  // 1/16 turn of base phase
  localparam int          COMMIT_EDGE_RUNNING_COUNT = 4;
  localparam int          COMMIT_EDGE_NEW_COUNT = 2;
  localparam real         COMMIT_EDGE_FLAT_TURNS = 1.0 / 1024.0;
  localparam real         COMMIT_EDGE_MIN_DAC = 4000.0;  // the constant drive gives about 12,000

  int unsigned commit_edge_checks_at_start;

  // Channel 0 runs at 1/1 on a constant drive, so its DAC phase follows the
  // base phase. A word or step that lands at boundary edge e applies from
  // sample 2e + 2 and reaches the DAC with the transmit lag.
  longint      commit_edge_dac_at[$];    // boundary edge
  logic [47:0] commit_edge_dac_turn[$];  // step of the base phase there
  logic [47:0] commit_edge_dac_word[$];  // word applied from there
  logic [47:0] commit_edge_dac_first_word;

  // CLOCK BUDGETS
  function automatic bit commit_edge_budget(input string name, output longint clocks);
    clocks = 0;
    case (name)
      "commit-edge-control": clocks = 4000;
      "commit-edge-synth":   clocks = 8000;
      "commit-edge-channel": clocks = 4000;
      "commit-edge-again":   clocks = 2000;
      "commit-edge-race":    clocks = 1500;
      "commit-edge-move":    clocks = 14000;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic run_commit_edge_test(input string name, output bit known);
    known = 1'b1;
    case (name)
      "commit-edge-control": test_commit_edge_phases(COMMIT_EDGE_CONTROL);
      "commit-edge-synth":   test_commit_edge_phases(COMMIT_EDGE_SYNTH);
      "commit-edge-channel": test_commit_edge_phases(COMMIT_EDGE_CHANNEL);
      "commit-edge-again":   test_commit_edge_again();
      "commit-edge-race":    test_commit_edge_race();
      "commit-edge-move":    test_commit_edge_move();
      default: known = 1'b0;
    endcase
  endtask

  // BANKS
  function automatic int unsigned commit_edge_channel();
    return NUM_CHANNELS - 1;
  endfunction

  function automatic string commit_edge_bank_name(input int bank);
    case (bank)
      COMMIT_EDGE_CONTROL: return "control bank";
      COMMIT_EDGE_SYNTH:   return "synthesizer bank";
      default:             return $sformatf("channel %0d bank", commit_edge_channel());
    endcase
  endfunction

  function automatic logic [31:0] commit_edge_bit(input int bank);
    case (bank)
      COMMIT_EDGE_CONTROL: return COMMIT_EDGE_PENDING_CONTROL;
      COMMIT_EDGE_SYNTH:   return COMMIT_EDGE_PENDING_SYNTH;
      default:             return 32'h1 << (COMMIT_EDGE_PENDING_CHANNEL + commit_edge_channel());
    endcase
  endfunction

  // Edge that copies the bank for a COMMIT write completing in the given
  // clock. The synthesizer takes a commit of slot s at the boundary of slot
  // s + 2, and the other banks copy at the next boundary after the edge that
  // sets the pending bit.
  function automatic longint commit_edge_landing(input int bank, input longint commit_clock);
    longint slot;
    slot = commit_clock / COMMIT_EDGE_SLOT;
    if (bank == COMMIT_EDGE_SYNTH) return COMMIT_EDGE_SLOT * (slot + 2) - 1;
    if (commit_clock % COMMIT_EDGE_SLOT == COMMIT_EDGE_SLOT - 1) return commit_clock + COMMIT_EDGE_SLOT;
    return COMMIT_EDGE_SLOT * (slot + 1) - 1;
  endfunction

  function automatic logic [47:0] commit_edge_word(input bit setting);
    return setting ? COMMIT_EDGE_WORD + COMMIT_EDGE_WORD_STEP : COMMIT_EDGE_WORD;
  endfunction

  // Register that a shadow write of the test changes
  function automatic logic [17:0] commit_edge_shadow_addr(input int bank);
    case (bank)
      COMMIT_EDGE_CONTROL: return ctrl_addr(REG_CTRL);
      COMMIT_EDGE_SYNTH:   return synth_addr(REG_FREQ_LO);
      default:             return chan_addr(commit_edge_channel(), REG_CH_CTRL);
    endcase
  endfunction

  function automatic logic [31:0] commit_edge_shadow_value(input int bank, input bit setting);
    logic [47:0] word;
    word = commit_edge_word(setting);
    return (bank == COMMIT_EDGE_SYNTH) ? word[31:0] : 32'(setting);
  endfunction

  // Register that shows the active value
  function automatic logic [17:0] commit_edge_effect_addr(input int bank);
    case (bank)
      COMMIT_EDGE_CONTROL: return global_addr(REG_PLL_STATE);
      COMMIT_EDGE_SYNTH:   return global_addr(REG_PLL_FREQ_LO);
      default:             return chan_addr(commit_edge_channel(), REG_CH_STATE);
    endcase
  endfunction

  function automatic logic [31:0] commit_edge_effect_mask(input int bank);
    case (bank)
      COMMIT_EDGE_CONTROL: return COMMIT_EDGE_PLL_ENABLED;
      COMMIT_EDGE_SYNTH:   return 32'hFFFF_FFFF;
      default:             return COMMIT_EDGE_MODE_BITS;
    endcase
  endfunction

  function automatic logic [31:0] commit_edge_effect_value(input int bank, input bit setting);
    logic [47:0] word;
    word = commit_edge_word(setting);
    case (bank)
      COMMIT_EDGE_CONTROL: return setting ? COMMIT_EDGE_PLL_ENABLED : 32'h0;
      COMMIT_EDGE_SYNTH:   return word[31:0];
      default:             return setting ? 32'h4 : 32'h0;
    endcase
  endfunction

  // The PLL stays disabled in the synthesizer tests, so the applied word is
  // the nominal one.
  task automatic commit_edge_set_shadow(input int bank, input bit setting);
    case (bank)
      COMMIT_EDGE_CONTROL: apb.write_ok(ctrl_addr(REG_CTRL), 32'(setting));
      COMMIT_EDGE_SYNTH:   write_freq(commit_edge_word(setting));
      default:             write_chan(commit_edge_channel(), REG_CH_CTRL, 32'(setting));
    endcase
  endtask

  // Commits a setting outside the timed passes and reads it back as active
  task automatic commit_edge_settle(input int bank, input bit setting, input string what);
    logic [31:0] value;
    commit_edge_set_shadow(bank, setting);
    apb.write_ok(global_addr(REG_COMMIT), commit_edge_bit(bank));
    wait_commit_landed(commit_edge_bit(bank), 60);
    apb.read_ok(commit_edge_effect_addr(bank), value);
    check(((value ^ commit_edge_effect_value(bank, setting)) & commit_edge_effect_mask(bank)) == 0,
          $sformatf("%s: %s active with setting %0d (read %h)", what, commit_edge_bank_name(bank), setting, value));
  endtask

  // First slot that starts at least the given number of clocks from now
  function automatic longint commit_edge_slot_ahead(input longint clocks);
    return (clock_count + clocks + COMMIT_EDGE_SLOT - 1) / COMMIT_EDGE_SLOT;
  endfunction

  // EXPECTED VIEWS
  // A view is a register, the bits a case predicts and their value in every
  // clock. A change at edge e shows from clock e + 1. The changes of a sticky
  // view set bits.
  string       commit_edge_view_name[$];
  logic [17:0] commit_edge_view_addr[$];
  logic [31:0] commit_edge_view_mask[$];
  logic [31:0] commit_edge_view_start[$];
  bit          commit_edge_view_sticky[$];
  int          commit_edge_change_view[$];
  longint      commit_edge_change_at[$];
  logic [31:0] commit_edge_change_value[$];

  function automatic int commit_edge_add_view(input string name, input logic [17:0] addr, input logic [31:0] mask,
                                              input logic [31:0] start, input bit sticky = 1'b0);
    commit_edge_view_sticky.push_back(sticky);
    commit_edge_view_name.push_back(name);
    commit_edge_view_addr.push_back(addr);
    commit_edge_view_mask.push_back(mask);
    commit_edge_view_start.push_back(start);
    return commit_edge_view_name.size() - 1;
  endfunction

  function automatic void commit_edge_change(input int view, input longint at, input logic [31:0] value);
    commit_edge_change_view.push_back(view);
    commit_edge_change_at.push_back(at);
    commit_edge_change_value.push_back(value);
  endfunction

  // Of two changes at one edge, the later one added wins.
  function automatic logic [31:0] commit_edge_expected(input int view, input longint clock);
    logic [31:0] value;
    longint latest;
    value = commit_edge_view_start[view];
    latest = -1;
    foreach (commit_edge_change_view[i]) begin
      if (commit_edge_change_view[i] != view || commit_edge_change_at[i] >= clock) continue;
      if (commit_edge_view_sticky[view]) begin
        value |= commit_edge_change_value[i];
      end else if (commit_edge_change_at[i] >= latest) begin
        value = commit_edge_change_value[i];
        latest = commit_edge_change_at[i];
      end
    end
    return value;
  endfunction

  // ACCESS PLAN
  typedef struct {
    longint      clock;   // clock in which the access phase completes
    bit          write;
    logic [17:0] addr;
    logic [31:0] data;
    bit          refuse;  // a write answered with pslverr
    int          view;    // a read checked against this view
    string       what;
  } commit_edge_access_t;

  commit_edge_access_t commit_edge_plan[$];
  int          commit_edge_seen_view[$];
  longint      commit_edge_seen_clock[$];
  logic [31:0] commit_edge_seen_value[$];

  function automatic void commit_edge_begin();
    commit_edge_view_name.delete();
    commit_edge_view_addr.delete();
    commit_edge_view_mask.delete();
    commit_edge_view_start.delete();
    commit_edge_view_sticky.delete();
    commit_edge_change_view.delete();
    commit_edge_change_at.delete();
    commit_edge_change_value.delete();
    commit_edge_plan.delete();
    commit_edge_dac_at.delete();
    commit_edge_dac_turn.delete();
    commit_edge_dac_word.delete();
  endfunction

  // A transfer holds the bus in its setup clock and its access clock.
  function automatic bit commit_edge_free(input longint clock);
    foreach (commit_edge_plan[i]) begin
      if (commit_edge_plan[i].clock > clock - 2 && commit_edge_plan[i].clock < clock + 2) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void commit_edge_add(input commit_edge_access_t access);
    int position;
    check(commit_edge_free(access.clock),
          $sformatf("plan: %s in clock %0d collides with another access", access.what, access.clock));
    position = 0;
    while (position < commit_edge_plan.size() && commit_edge_plan[position].clock < access.clock) position++;
    commit_edge_plan.insert(position, access);
  endfunction

  function automatic void commit_edge_write(input longint clock, input logic [17:0] addr, input logic [31:0] data,
                                            input bit refuse, input string what);
    commit_edge_access_t access;
    access.clock = clock;
    access.write = 1'b1;
    access.addr = addr;
    access.data = data;
    access.refuse = refuse;
    access.view = -1;
    access.what = what;
    commit_edge_add(access);
  endfunction

  function automatic void commit_edge_read(input longint clock, input int view);
    commit_edge_access_t access;
    access.clock = clock;
    access.write = 1'b0;
    access.addr = commit_edge_view_addr[view];
    access.data = '0;
    access.refuse = 1'b0;
    access.view = view;
    access.what = commit_edge_view_name[view];
    commit_edge_add(access);
  endfunction

  // Reads every other clock from first to last wherever the bus is free
  function automatic void commit_edge_poll(input int view, input longint first, input longint last);
    for (longint clock = first; clock <= last; clock += 2) begin
      if (commit_edge_free(clock)) commit_edge_read(clock, view);
    end
  endfunction

  // Returns in the high half of clock done - 1, where the next transfer has
  // its setup phase.
  task automatic commit_edge_wait_setup(input longint done);
    #1;
    while (clock_count < done - 1 || clk !== 1'b1) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic commit_edge_run(input string what);
    commit_edge_access_t access;
    logic [31:0] value;
    logic [31:0] expected;
    logic [31:0] mask;
    bit err;
    longint done;
    int late;
    int wrong[];
    int reads[];
    longint first_read[];
    longint last_read[];

    wrong = new[commit_edge_view_name.size()];
    reads = new[commit_edge_view_name.size()];
    first_read = new[commit_edge_view_name.size()];
    last_read = new[commit_edge_view_name.size()];
    commit_edge_seen_view.delete();
    commit_edge_seen_clock.delete();
    commit_edge_seen_value.delete();
    late = 0;

    foreach (commit_edge_plan[i]) begin
      access = commit_edge_plan[i];
      commit_edge_wait_setup(access.clock);
      apb.transfer(access.write, access.addr, access.data, access.write ? 4'hF : 4'h0, value, err);
      #1;
      done = clock_count - 1;
      if (done != access.clock) begin
        late++;
        note($sformatf("%s: %s planned for clock %0d completed in clock %0d", what, access.what, access.clock, done));
      end

      if (access.write) begin
        check(err == access.refuse,
              $sformatf("%s: %s <- %h in clock %0d answered %s, expected %s", what, access.what, access.data, done,
                        err ? "pslverr" : "ok", access.refuse ? "pslverr" : "ok"));
        continue;
      end

      commit_edge_seen_view.push_back(access.view);
      commit_edge_seen_clock.push_back(done);
      commit_edge_seen_value.push_back(value);
      mask = commit_edge_view_mask[access.view];
      expected = commit_edge_expected(access.view, done);
      if (reads[access.view] == 0) first_read[access.view] = done;
      last_read[access.view] = done;
      reads[access.view]++;
      if (err || ((value ^ expected) & mask) != 0) begin
        wrong[access.view]++;
        note($sformatf("%s: clock %0d %s read %h%s, expected %h in bits %h", what, done, access.what, value,
                       err ? " with pslverr" : "", expected & mask, mask));
      end
    end

    check(late == 0, $sformatf("%s: %0d accesses completed in their planned clocks (%0d late)", what,
                               commit_edge_plan.size(), late));
    foreach (wrong[view]) begin
      if (reads[view] == 0) continue;
      check(wrong[view] == 0, $sformatf("%s: %s as expected in %0d reads from clock %0d to %0d (%0d wrong)", what,
                                        commit_edge_view_name[view], reads[view], first_read[view], last_read[view],
                                        wrong[view]));
    end
  endtask

  // DAC OF CHANNEL 0
  function automatic longint commit_edge_dac_word_of(input longint at);
    return (2 * (at + 1) + TX_LAG_SAMPLES) / 2;
  endfunction

  function automatic void commit_edge_dac_event(input longint at, input logic [47:0] word, input logic [47:0] turn);
    commit_edge_dac_at.push_back(at);
    commit_edge_dac_word.push_back(word);
    commit_edge_dac_turn.push_back(turn);
  endfunction

  // Largest phase deviation in turns of the DAC words loaded at edges first
  // to last from the base phase the events give, with every event moved by
  // shift words. Each word is demodulated with the increment of its own pair.
  function automatic real commit_edge_dac_spread(input longint first, input longint last, input int shift,
                                                 output bit complete);
    logic [47:0] base;
    logic [47:0] word;
    real omega;
    real angle;
    real older;
    real newer;
    real quadrature;
    real re;
    real im;
    real turns;
    real first_turns;
    real spread;

    complete = 1'b1;
    base = '0;
    word = commit_edge_dac_first_word;
    spread = 0.0;
    first_turns = 0.0;
    for (longint at = first; at <= last; at++) begin
      if (at > first) base += word;
      foreach (commit_edge_dac_at[i]) begin
        if (commit_edge_dac_word_of(commit_edge_dac_at[i]) + shift == at) begin
          word = commit_edge_dac_word[i];
          base += commit_edge_dac_turn[i];
        end
      end
      if (at > first) base += word;
      if (!dac_log[0].exists(at)) begin
        complete = 1'b0;
        return 1.0;
      end
      older = real'(dac_log[0][at].s0);
      newer = real'(dac_log[0][at].s1);
      omega = 2.0 * PI * real'(word) / 281474976710656.0;
      quadrature = (older * $cos(omega) - newer) / $sin(omega);
      angle = -2.0 * PI * real'(base) / 281474976710656.0;
      re = older * $cos(angle) - quadrature * $sin(angle);
      im = older * $sin(angle) + quadrature * $cos(angle);
      if (hypot(re, im) < COMMIT_EDGE_MIN_DAC) complete = 1'b0;
      turns = $atan2(im, re) / (2.0 * PI);
      if (at == first) first_turns = turns;
      spread = max_real(spread, abs_real(wrap_half(turns - first_turns)));
    end
    return spread;
  endfunction

  task automatic commit_edge_check_dac(input string what, input longint first, input longint last);
    real spread[3];
    bit complete[3];
    wait_clock(last + 2);
    for (int shift = -1; shift <= 1; shift++) begin
      spread[shift+1] = commit_edge_dac_spread(first, last, shift, complete[shift+1]);
    end
    check(complete[1] && spread[1] < COMMIT_EDGE_FLAT_TURNS,
          $sformatf("%s: DAC words of edges %0d to %0d follow the landings (spread %.6f turn, amplitude %s)", what,
                    first, last, spread[1], complete[1] ? "kept" : "lost or words missing"));
    check(spread[0] > COMMIT_EDGE_FLAT_TURNS && spread[2] > COMMIT_EDGE_FLAT_TURNS,
          $sformatf("%s: one DAC word earlier or later does not fit (spread %.6f and %.6f turn)", what, spread[0],
                    spread[2]));
  endtask

  // SET-UP
  // Every input is held at zero, so channel 0 drives its setpoint through a
  // unity gain and the PLL never sees a reference.
  task automatic commit_edge_start();
    logic [31:0] banks;
    logic [31:0] value;
    longint done;
    commit_edge_checks_at_start = check_count;
    force_all_inputs(16'sd0);
    write_chan(0, REG_KP_RE, 32'd1024);
    write_chan(0, REG_SP_AMP, 32'd40000);
    write_freq(COMMIT_EDGE_WORD);
    apb.write_ok(synth_addr(REG_ROT_STEP), COMMIT_EDGE_ROT_STEP);
    apb.write_ok(synth_addr(REG_ROT_INTERVAL), 32'd1);
    banks = COMMIT_EDGE_PENDING_SYNTH | (32'h1 << COMMIT_EDGE_PENDING_CHANNEL);
    apb.write_ok(global_addr(REG_COMMIT), banks);
    wait_commit_landed(banks, 400);
    record_dac = 1'b1;
    timed_read(global_addr(REG_TIMESTAMP_LO), value, done);
    check(value == done[31:0], $sformatf("TIMESTAMP_LO reads %0d in clock %0d", value, done));
  endtask

  task automatic commit_edge_finish(input string name);
    note($sformatf("%s: %0d checks", name, check_count - commit_edge_checks_at_start));
  endtask

  // EVERY SLOT PHASE
  // Offsets from the COMMIT write of what each pass saw: 1 for the pending
  // bit or the new active value, 0 for neither.
  bit commit_edge_pending_at[longint];
  bit commit_edge_effect_at[longint];

  // Four passes per phase read COMMIT or the active value in even or odd
  // clocks from the write, each committing the opposite setting.
  task automatic commit_edge_phase_pass(input int bank, input int phase, input int pass, input bit setting);
    longint commit_clock;
    longint landing;
    int pending;
    int effect;
    int parity;
    string what;

    parity = pass % 2;
    commit_edge_set_shadow(bank, setting);
    commit_clock = COMMIT_EDGE_SLOT * commit_edge_slot_ahead(8) + phase;
    landing = commit_edge_landing(bank, commit_clock);
    what = $sformatf("%s, phase %0d, pass %0d", commit_edge_bank_name(bank), phase, pass);

    commit_edge_begin();
    pending = commit_edge_add_view("COMMIT", global_addr(REG_COMMIT), 32'hFFFF_FFFF, 32'h0);
    commit_edge_change(pending, commit_clock, commit_edge_bit(bank));
    commit_edge_change(pending, landing, 32'h0);
    effect = commit_edge_add_view("active value", commit_edge_effect_addr(bank), commit_edge_effect_mask(bank),
                                  commit_edge_effect_value(bank, !setting));
    commit_edge_change(effect, landing, commit_edge_effect_value(bank, setting));
    commit_edge_write(commit_clock, global_addr(REG_COMMIT), commit_edge_bit(bank), 1'b0, "COMMIT");
    commit_edge_poll((pass < 2) ? pending : effect, commit_clock - 4 - parity, landing + 5);
    commit_edge_run(what);

    foreach (commit_edge_seen_view[i]) begin
      longint offset;
      logic [31:0] value;
      offset = commit_edge_seen_clock[i] - commit_clock;
      value = commit_edge_seen_value[i];
      if (commit_edge_seen_view[i] == pending) begin
        commit_edge_pending_at[offset] = (value & commit_edge_bit(bank)) != 0;
      end else begin
        commit_edge_effect_at[offset] = ((value ^ commit_edge_effect_value(bank, setting))
                                         & commit_edge_effect_mask(bank)) == 0;
      end
    end

    if (bank == COMMIT_EDGE_SYNTH) begin
      commit_edge_dac_first_word = commit_edge_word(!setting);
      commit_edge_dac_event(landing, commit_edge_word(setting), '0);
      commit_edge_check_dac(what, commit_edge_dac_word_of(landing) - 8, commit_edge_dac_word_of(landing) + 24);
    end
  endtask

  // First offset from the write, at or after 2, at which a map holds the value
  function automatic longint commit_edge_first(ref bit seen[longint], input bit value);
    for (longint offset = 2; offset <= 48; offset++) begin
      if (seen.exists(offset) && seen[offset] == value) return offset;
    end
    return -1;
  endfunction

  task automatic commit_edge_phase(input int bank, input int phase, inout bit setting);
    longint landing;
    longint set_seen;
    longint clear_seen;
    longint effect_seen;
    string what;

    commit_edge_pending_at.delete();
    commit_edge_effect_at.delete();
    for (int pass = 0; pass < 4; pass++) begin
      setting = !setting;
      commit_edge_phase_pass(bank, phase, pass, setting);
    end

    // The first read after a write completes two clocks later, so clock
    // w + 1 is never seen.
    landing = commit_edge_landing(bank, phase) - phase;
    what = $sformatf("%s, COMMIT completing in clock w at slot phase %0d", commit_edge_bank_name(bank), phase);
    set_seen = commit_edge_first(commit_edge_pending_at, 1'b1);
    clear_seen = commit_edge_first(commit_edge_pending_at, 1'b0);
    effect_seen = commit_edge_first(commit_edge_effect_at, 1'b1);
    note($sformatf("%s: copy expected at edge w + %0d, pending seen %s, clear from w + %0d, active from w + %0d",
                   what, landing, (set_seen < 0) ? "in no read" : $sformatf("from w + %0d", set_seen), clear_seen,
                   effect_seen));
    check(commit_edge_pending_at.exists(-2) && !commit_edge_pending_at[-2],
          $sformatf("%s: not pending in clock w - 2", what));
    if (landing >= 2) begin
      check(set_seen == 2, $sformatf("%s: pending bit first seen in clock w + 2 (seen w + %0d)", what, set_seen));
    end
    check(clear_seen - 1 == landing,
          $sformatf("%s: pending until clock w + %0d, the copy clock (seen clear from w + %0d)", what, landing,
                    clear_seen));
    check(effect_seen - 1 == landing,
          $sformatf("%s: new active value from clock w + %0d (seen from w + %0d)", what, landing + 1, effect_seen));
    if (phase == COMMIT_EDGE_SLOT - 1) begin
      check(landing == COMMIT_EDGE_SLOT && clear_seen - 1 == COMMIT_EDGE_SLOT && effect_seen - 1 == COMMIT_EDGE_SLOT,
            $sformatf("%s: a commit in the last clock of a slot copies at edge w + 16 (seen at w + %0d and w + %0d)",
                      what, clear_seen - 1, effect_seen - 1));
    end
  endtask

  task automatic test_commit_edge_phases(input int bank);
    bit setting;
    commit_edge_start();
    setting = 1'b0;
    for (int phase = 0; phase < COMMIT_EDGE_SLOT; phase++) commit_edge_phase(bank, phase, setting);
    commit_edge_settle(bank, 1'b0, "commit-edge");
    commit_edge_finish($sformatf("commit-edge, %s", commit_edge_bank_name(bank)));
  endtask

  // COMMIT AGAIN
  // A second COMMIT of the bank either in its copy clock or while it is
  // pending. Either way the bank copies once and is not pending after the
  // copy, so a shadow write four clocks later is accepted and stays in the
  // shadow through the next two boundaries.
  task automatic commit_edge_again_pass(input int bank, input bit in_copy_clock, input int parity, inout bit setting);
    longint commit_clock;
    longint second_clock;
    longint landing;
    int pending;
    int effect;
    int shadow;
    string what;

    setting = !setting;
    commit_edge_set_shadow(bank, setting);
    commit_clock = COMMIT_EDGE_SLOT * commit_edge_slot_ahead(8) + 5;
    landing = commit_edge_landing(bank, commit_clock);
    if (in_copy_clock) second_clock = landing;
    else second_clock = commit_clock + ((bank == COMMIT_EDGE_SYNTH) ? COMMIT_EDGE_SLOT : 2);
    what = $sformatf("%s, second COMMIT %s, pass %0d", commit_edge_bank_name(bank),
                     in_copy_clock ? "in the copy clock" : "while pending", parity);

    commit_edge_begin();
    pending = commit_edge_add_view("COMMIT", global_addr(REG_COMMIT), 32'hFFFF_FFFF, 32'h0);
    commit_edge_change(pending, commit_clock, commit_edge_bit(bank));
    commit_edge_change(pending, landing, 32'h0);
    effect = commit_edge_add_view("active value", commit_edge_effect_addr(bank), commit_edge_effect_mask(bank),
                                  commit_edge_effect_value(bank, !setting));
    commit_edge_change(effect, landing, commit_edge_effect_value(bank, setting));
    shadow = commit_edge_add_view("shadow", commit_edge_shadow_addr(bank), 32'hFFFF_FFFF,
                                  commit_edge_shadow_value(bank, setting));
    commit_edge_change(shadow, landing + 4, commit_edge_shadow_value(bank, !setting));

    commit_edge_write(commit_clock, global_addr(REG_COMMIT), commit_edge_bit(bank), 1'b0, "first COMMIT");
    commit_edge_write(second_clock, global_addr(REG_COMMIT), commit_edge_bit(bank), 1'b0, "second COMMIT");
    commit_edge_write(landing + 4, commit_edge_shadow_addr(bank), commit_edge_shadow_value(bank, !setting), 1'b0,
                      "shadow write after the copy");
    commit_edge_read(landing + 8, shadow);
    commit_edge_read(landing + 11, effect);
    commit_edge_read(landing + 18, effect);
    commit_edge_read(landing + 34, effect);
    commit_edge_read(landing + 38, shadow);
    commit_edge_poll(pending, commit_clock - 4 - parity, landing + 40);
    commit_edge_run(what);
  endtask

  task automatic test_commit_edge_again();
    bit setting;
    commit_edge_start();
    for (int bank = COMMIT_EDGE_CONTROL; bank <= COMMIT_EDGE_CHANNEL; bank++) begin
      setting = 1'b0;
      for (int variant = 0; variant < 2; variant++) begin
        for (int parity = 0; parity < 2; parity++) commit_edge_again_pass(bank, variant == 0, parity, setting);
      end
      commit_edge_settle(bank, 1'b0, "commit-edge-again");
    end
    commit_edge_finish("commit-edge-again");
  endtask

  // SHADOW WRITE AGAINST THE COPY
  // The racing write carries the setting that is active before the commit,
  // so a copy that took it would leave the active value unchanged.
  task automatic commit_edge_race_pass(input int bank, input bit in_copy_clock, inout bit setting);
    longint commit_clock;
    longint landing;
    longint racing_clock;
    longint later;
    int pending;
    int effect;
    int shadow;
    logic [31:0] value;
    string what;

    setting = !setting;
    commit_edge_set_shadow(bank, setting);
    commit_clock = COMMIT_EDGE_SLOT * commit_edge_slot_ahead(8) + 5;
    landing = commit_edge_landing(bank, commit_clock);
    racing_clock = in_copy_clock ? landing : landing - 1;
    later = in_copy_clock ? landing + 2 : landing + 1;
    what = $sformatf("%s, shadow write in clock %s", commit_edge_bank_name(bank),
                     in_copy_clock ? "L, the copy clock" : "L - 1");

    commit_edge_begin();
    pending = commit_edge_add_view("COMMIT", global_addr(REG_COMMIT), 32'hFFFF_FFFF, 32'h0);
    commit_edge_change(pending, commit_clock, commit_edge_bit(bank));
    commit_edge_change(pending, landing, 32'h0);
    effect = commit_edge_add_view("active value", commit_edge_effect_addr(bank), commit_edge_effect_mask(bank),
                                  commit_edge_effect_value(bank, !setting));
    commit_edge_change(effect, landing, commit_edge_effect_value(bank, setting));
    shadow = commit_edge_add_view("shadow", commit_edge_shadow_addr(bank), 32'hFFFF_FFFF,
                                  commit_edge_shadow_value(bank, setting));
    if (in_copy_clock) commit_edge_change(shadow, landing, commit_edge_shadow_value(bank, !setting));

    commit_edge_read(commit_clock - 2, effect);
    commit_edge_write(commit_clock, global_addr(REG_COMMIT), commit_edge_bit(bank), 1'b0, "COMMIT");
    commit_edge_read(commit_clock + 2, pending);
    commit_edge_read(racing_clock - 3, effect);
    commit_edge_write(racing_clock, commit_edge_shadow_addr(bank), commit_edge_shadow_value(bank, !setting),
                      !in_copy_clock, "shadow write");
    commit_edge_read(later, effect);
    commit_edge_read(later + 2, shadow);
    commit_edge_read(later + 4, pending);
    commit_edge_read(later + 16, effect);
    commit_edge_read(later + 18, pending);
    commit_edge_read(later + 32, effect);
    commit_edge_read(later + 34, shadow);
    commit_edge_run(what);

    // An accepted racing write waits in the shadow for the next commit.
    if (in_copy_clock) begin
      apb.write_ok(global_addr(REG_COMMIT), commit_edge_bit(bank));
      wait_commit_landed(commit_edge_bit(bank), 60);
      apb.read_ok(commit_edge_effect_addr(bank), value);
      check(((value ^ commit_edge_effect_value(bank, !setting)) & commit_edge_effect_mask(bank)) == 0,
            $sformatf("%s: a later COMMIT lands the racing value (read %h)", what, value));
      setting = !setting;
    end
  endtask

  task automatic test_commit_edge_race();
    bit setting;
    commit_edge_start();
    for (int bank = COMMIT_EDGE_CONTROL; bank <= COMMIT_EDGE_CHANNEL; bank++) begin
      setting = 1'b0;
      commit_edge_race_pass(bank, 1'b0, setting);
      commit_edge_race_pass(bank, 1'b1, setting);
      commit_edge_settle(bank, 1'b0, "commit-edge-race");
    end
    commit_edge_finish("commit-edge-race");
  endtask

  // MOVE START
  // Variants: 0 a start in the last clock of slot s with no move running,
  // 1 the same start one clock later, in the first clock of slot s + 1, and
  // 2 to 4 a start in the last clock of slot s against a running move whose
  // last step falls at s + 3, s + 2 and s + 1.
  function automatic void commit_edge_move_steps(input int state, input int status, input longint start,
                                                 input int count);
    commit_edge_change(state, start, (32'(count) << 16) | ((count > 0) ? COMMIT_EDGE_ROT_BUSY : 32'h0));
    for (int step = 1; step <= count; step++) begin
      commit_edge_change(state, start + COMMIT_EDGE_SLOT * step,
                         (32'(count - step) << 16) | ((count - step > 0) ? COMMIT_EDGE_ROT_BUSY : 32'h0));
      commit_edge_dac_event(start + COMMIT_EDGE_SLOT * step, COMMIT_EDGE_WORD, 48'(COMMIT_EDGE_ROT_STEP) << 16);
    end
    commit_edge_change(status, start + COMMIT_EDGE_SLOT * count, COMMIT_EDGE_ROT_DONE);
  endfunction

  task automatic commit_edge_move_pass(input int variant, input int pass);
    longint first_clock;
    longint running_landing;
    longint commit_clock;
    longint landing;
    longint last;
    longint slot;
    bit refused;
    int pending;
    int state;
    int status;
    int start;
    int view;
    string what;
    string names[5];

    names = '{"start in the last clock of slot s", "start in the first clock of slot s + 1",
              "start in the last clock of slot s, running move's last step at s + 3",
              "start in the last clock of slot s, running move's last step at s + 2",
              "start in the last clock of slot s, running move's last step at s + 1"};
    what = $sformatf("%s, pass %0d", names[variant], pass);
    apb.write_ok(global_addr(REG_STATUS), COMMIT_EDGE_ROT_DONE | COMMIT_EDGE_ROT_REFUSED);
    apb.write_ok(synth_addr(REG_ROT_COUNT),
                 32'((variant >= 2) ? COMMIT_EDGE_RUNNING_COUNT : COMMIT_EDGE_NEW_COUNT));
    apb.write_ok(synth_addr(REG_ROT_START), 32'h1);

    commit_edge_begin();
    commit_edge_dac_first_word = COMMIT_EDGE_WORD;
    pending = commit_edge_add_view("COMMIT", global_addr(REG_COMMIT), 32'hFFFF_FFFF, 32'h0);
    state = commit_edge_add_view("ROT_STATE", global_addr(REG_ROT_STATE), 32'hFFFF_FFFF, 32'h0);
    status = commit_edge_add_view("STATUS", global_addr(REG_STATUS), COMMIT_EDGE_ROT_DONE | COMMIT_EDGE_ROT_REFUSED,
                                  32'h0, 1'b1);
    start = commit_edge_add_view("ROT_START", synth_addr(REG_ROT_START), 32'h1, 32'h1);

    // A running move is committed in slot s0 and, prepared at s0 + 2 to
    // s0 + 5, starts at s0 + 6.
    slot = commit_edge_slot_ahead(16);
    first_clock = COMMIT_EDGE_SLOT * slot + 3;
    if (variant >= 2) begin
      running_landing = COMMIT_EDGE_SLOT * (slot + 6) - 1;
      commit_edge_write(first_clock, global_addr(REG_COMMIT), COMMIT_EDGE_PENDING_SYNTH, 1'b0, "running move COMMIT");
      commit_edge_change(pending, first_clock, COMMIT_EDGE_PENDING_SYNTH);
      commit_edge_change(pending, running_landing, 32'h0);
      commit_edge_change(start, running_landing, 32'h0);
      commit_edge_move_steps(state, status, running_landing, COMMIT_EDGE_RUNNING_COUNT);
      commit_edge_write(running_landing + 6, synth_addr(REG_ROT_COUNT), 32'(COMMIT_EDGE_NEW_COUNT), 1'b0,
                        "ROT_COUNT");
      commit_edge_write(running_landing + 8, synth_addr(REG_ROT_START), 32'h1, 1'b0, "ROT_START");
      commit_edge_change(start, running_landing + 8, 32'h1);
      // Slot b + 4 takes the running move's last step.
      slot = (running_landing + 1) / COMMIT_EDGE_SLOT + COMMIT_EDGE_RUNNING_COUNT - (5 - variant);
      commit_clock = COMMIT_EDGE_SLOT * slot + COMMIT_EDGE_SLOT - 1;
    end else begin
      commit_clock = COMMIT_EDGE_SLOT * slot + COMMIT_EDGE_SLOT - 1 + variant;
      first_clock = commit_clock;
    end

    // The first boundary that can take a commit of slot s is that of s + 2.
    // A start is refused there when the running move's last step falls at or
    // after it, and is otherwise prepared at s + 2 to s + 5 and lands at s + 6.
    slot = commit_clock / COMMIT_EDGE_SLOT;
    refused = (variant == 2 || variant == 3);
    landing = COMMIT_EDGE_SLOT * (slot + (refused ? 2 : 6)) - 1;
    commit_edge_write(commit_clock, global_addr(REG_COMMIT), COMMIT_EDGE_PENDING_SYNTH, 1'b0, "move start COMMIT");
    commit_edge_change(pending, commit_clock, COMMIT_EDGE_PENDING_SYNTH);
    commit_edge_change(pending, landing, 32'h0);
    commit_edge_change(start, landing, 32'h0);
    if (refused) begin
      commit_edge_change(status, landing, COMMIT_EDGE_ROT_REFUSED);
      last = COMMIT_EDGE_SLOT * (slot + 4) + 8;
    end else begin
      commit_edge_move_steps(state, status, landing, COMMIT_EDGE_NEW_COUNT);
      last = landing + COMMIT_EDGE_SLOT * COMMIT_EDGE_NEW_COUNT + 8;
    end

    view = (pass < 2) ? pending : (pass < 4) ? state : (pass < 6) ? status : start;
    commit_edge_poll(view, first_clock - 6 - (pass % 2), last);
    commit_edge_run(what);
    commit_edge_check_dac(what, first_clock, commit_edge_dac_word_of(last) + 4);
  endtask

  task automatic test_commit_edge_move();
    commit_edge_start();
    for (int variant = 0; variant < 5; variant++) begin
      for (int pass = 0; pass < 8; pass++) commit_edge_move_pass(variant, pass);
    end
    commit_edge_finish("commit-edge-move");
  endtask
