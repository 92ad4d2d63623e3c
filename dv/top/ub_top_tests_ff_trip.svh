// Feedforward tests: trip

  function automatic bit ff_trip_budget(input string name, output longint budget);
    budget = 0;
    case (name)
      "ff-trip":          budget = 36000;
      "ff-collapse-late": budget = 8000;
      "ff-mode":          budget = 10000;
      "ff-dropout":       budget = 60000;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic run_ff_trip_test(input string name, output bit known);
    known = 1'b1;
    case (name)
      "ff-trip":          test_ff_trip();
      "ff-collapse-late": test_ff_collapse_late();
      "ff-mode":          test_ff_mode();
      "ff-dropout":       test_ff_dropout();
      default: known = 1'b0;
    endcase
  endtask

  // PULSE AND PLANT SET-UP
  // Loop gains stay at zero, so the drive is the table value alone during play
  // and zero at every other time. The setpoint only feeds the learned error.
  localparam int FF_TRIP_LOG2 = 4;
  localparam int FF_TRIP_LENGTH = 8;
  localparam int FF_TRIP_DELAY = 6;
  localparam int FF_TRIP_ADVANCE = 2;
  localparam int FF_TRIP_GAIN = 1024;  // a quarter of the error per pulse
  localparam int FF_TRIP_SP_AMP = 40000;
  localparam real FF_TRIP_CAVITY = 20000.0;  // detector amplitude of the cavity tone
  localparam int FF_TRIP_COLLAPSE_THRESHOLD = 8000;
  localparam int FF_TRIP_LATE_FRAMES = 20;
  localparam real FF_TRIP_FORWARD = 4000.0;
  localparam real FF_TRIP_FORWARD_FAULT = 30000.0;
  localparam int FF_TRIP_FORWARD_THRESHOLD = 15000;
  localparam int FF_TRIP_POLL_READS = 40;
  localparam int FF_TRIP_TAIL_CLOCKS = 48;  // edges checked after the end of a pulse
  localparam int FF_TRIP_IDLE_LIMIT = 4 * FF_CLEAR_FRAMES + 64;
  localparam real FF_TRIP_DAC_LSB = 16.0;  // drive LSB for the rounding of the DAC words
  localparam real FF_TRIP_DAC_RELATIVE = 0.003;
  localparam logic [31:0] FF_TRIP_STATUS_ALL = 32'h1FF;

  localparam int FF_TRIP_BY_INTERLOCK = 0;
  localparam int FF_TRIP_BY_COLLAPSE = 1;
  localparam int FF_TRIP_BY_FORWARD = 2;
  localparam int FF_TRIP_SOURCES = 3;

  // Bench state of every channel's feedforward, kept from the rules alone
  bit     ff_trip_half[NUM_CHANNELS];
  bit     ff_trip_pending[NUM_CHANNELS];
  int     ff_trip_pulses[NUM_CHANNELS];
  int     ff_trip_learned[NUM_CHANNELS];
  // Edges from the start of each source to its latch edge
  longint ff_trip_latch[FF_TRIP_SOURCES];
  bit     ff_trip_latch_known[FF_TRIP_SOURCES];
  longint ff_trip_last_m0;   // frame 0 of the latest pulse from rest
  longint ff_trip_last_end;  // its first idle clock

  function automatic void ff_trip_reset_state();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      ff_trip_half[ch] = 1'b0;
      ff_trip_pending[ch] = 1'b0;
      ff_trip_pulses[ch] = 0;
      ff_trip_learned[ch] = 0;
    end
  endfunction

  function automatic ff_bank_t ff_trip_bank(input bit learn);
    ff_bank_t bank;
    bank = ff_bank_reset();
    bank.enable = 1'b1;
    bank.learn = learn;
    bank.entry_log2 = FF_TRIP_LOG2;
    bank.length = FF_TRIP_LENGTH;
    bank.delay = FF_TRIP_DELAY;
    bank.advance = FF_TRIP_ADVANCE;
    bank.gain_re = 16'(FF_TRIP_GAIN);
    return bank;
  endfunction

  // Each value carries a quarter LSB below the drive resolution, which the
  // rounding of the drive must remove.
  function automatic int ff_trip_word(input real drive);
    return 16384 * int'($floor(drive + 0.5)) + 4096;
  endfunction

  // Entry k turns by 40 degrees and grows by 4000 drive LSB from the one before.
  task automatic ff_trip_table(input int unsigned ch, output int values_i[$], output int values_q[$]);
    real magnitude;
    real angle;
    values_i.delete();
    values_q.delete();
    for (int k = 0; k < FF_TRIP_LENGTH; k++) begin
      magnitude = 6000.0 + 4000.0 * real'(k);
      angle = 2.0 * PI * (40.0 * real'(k) + 70.0 * real'(ch)) / 360.0;
      values_i.push_back(ff_trip_word(magnitude * $cos(angle)));
      values_q.push_back(ff_trip_word(magnitude * $sin(angle)));
    end
  endtask

  function automatic string ff_trip_source_name(input int source);
    case (source)
      FF_TRIP_BY_INTERLOCK: return "interlock";
      FF_TRIP_BY_COLLAPSE: return "collapse";
      default: return "forward";
    endcase
  endfunction

  function automatic trip_cause_e ff_trip_cause_of(input int source);
    case (source)
      FF_TRIP_BY_INTERLOCK: return CAUSE_INTERLOCK;
      FF_TRIP_BY_COLLAPSE: return CAUSE_COLLAPSE;
      default: return CAUSE_FORWARD;
    endcase
  endfunction

  function automatic longint ff_trip_end(input longint m0, input ff_bank_t bank);
    return ff_frame_clock(m0, ff_pulse_frames(bank));
  endfunction

  function automatic longint ff_trip_play_end(input longint m0, input ff_bank_t bank);
    return ff_dac_edge(m0 + longint'(bank.delay) + longint'(bank.length) * (longint'(1) << bank.entry_log2));
  endfunction

  // DRIVE EXPECTED AT THE DAC
  // Entry k is in the DAC word of loop frame m0 + D + k n, first at edge
  // 4(m0 + D + k n) + 33, and the word holds until the next frame's.
  function automatic void ff_trip_expected(input longint m0, input ff_bank_t bank, input int values_i[$],
                                           input int values_q[$], input longint load_edge, output real re,
                                           output real im);
    longint frame;
    longint entry;
    frame = ff_dac_frame(load_edge) - m0;
    re = 0.0;
    im = 0.0;
    if (frame >= longint'(bank.delay)
        && frame < longint'(bank.delay) + longint'(bank.length) * (longint'(1) << bank.entry_log2)) begin
      entry = (frame - longint'(bank.delay)) >> bank.entry_log2;
      re = $floor(real'(values_i[entry]) / 16384.0 + 0.5);
      im = $floor(real'(values_q[entry]) / 16384.0 + 0.5);
    end
  endfunction

  // The words from first to keep_until follow the pulse from frame m0 on top of
  // the loop drive base, and the words from zero_from to last are zero. The
  // channel's rotation and DAC gain are fitted over the checked words. With
  // magnitude_only set, only magnitudes are compared, for a channel whose
  // carrier moves against the bench carrier.
  task automatic ff_trip_check_dac(input int unsigned ch, input longint m0, input ff_bank_t bank,
                                   input int values_i[$], input int values_q[$], input real base_re,
                                   input real base_im, input bit magnitude_only, input longint first,
                                   input longint keep_until, input longint zero_from, input longint last,
                                   input string what);
    real expected_re[$];
    real expected_im[$];
    real measured_re[$];
    real measured_im[$];
    longint edges[$];
    real re;
    real im;
    real num_re;
    real num_im;
    real num_abs;
    real den;
    real rot_re;
    real rot_im;
    real gain;
    real predicted;
    real error;
    real limit;
    real worst;
    int bad;
    int nonzero;
    int missing;
    int played;

    missing = 0;
    played = 0;
    for (longint e = first; e <= last && e <= keep_until; e++) begin
      if (!dac_log[ch].exists(e)) begin
        missing++;
        continue;
      end
      ff_trip_expected(m0, bank, values_i, values_q, e, re, im);
      if (re != 0.0 || im != 0.0) played++;
      expected_re.push_back(base_re + re);
      expected_im.push_back(base_im + im);
      ff_dac_drive(ch, e, re, im);
      measured_re.push_back(re);
      measured_im.push_back(im);
      edges.push_back(e);
    end

    // Fit
    num_re = 0.0;
    num_im = 0.0;
    num_abs = 0.0;
    den = 0.0;
    foreach (edges[i]) begin
      num_re += measured_re[i] * expected_re[i] + measured_im[i] * expected_im[i];
      num_im += measured_im[i] * expected_re[i] - measured_re[i] * expected_im[i];
      num_abs += hypot(measured_re[i], measured_im[i]) * hypot(expected_re[i], expected_im[i]);
      den += expected_re[i] * expected_re[i] + expected_im[i] * expected_im[i];
    end
    rot_re = (den > 0.0) ? num_re / den : 1.0;
    rot_im = (den > 0.0) ? num_im / den : 0.0;
    gain = (den > 0.0) ? num_abs / den : 1.0;
    if (den > 0.0) begin
      check(abs_real((magnitude_only ? gain : hypot(rot_re, rot_im)) - 1.0) < 0.02,
            $sformatf("%s: DAC gain %.4f against the drive", what, magnitude_only ? gain : hypot(rot_re, rot_im)));
    end

    // Table schedule
    bad = 0;
    worst = 0.0;
    foreach (edges[i]) begin
      limit = FF_TRIP_DAC_RELATIVE * hypot(expected_re[i], expected_im[i]) + FF_TRIP_DAC_LSB;
      if (magnitude_only) begin
        predicted = gain * hypot(expected_re[i], expected_im[i]);
        error = abs_real(hypot(measured_re[i], measured_im[i]) - predicted);
      end else begin
        error = hypot(measured_re[i] - (rot_re * expected_re[i] - rot_im * expected_im[i]),
                      measured_im[i] - (rot_re * expected_im[i] + rot_im * expected_re[i]));
      end
      worst = max_real(worst, error);
      if (error > limit) begin
        bad++;
        if (bad <= 4) begin
          note($sformatf("%s: DAC edge %0d drive %.0f %.0f (magnitude %.0f), expected %.0f %.0f (magnitude %.0f)",
                         what, edges[i], measured_re[i], measured_im[i], hypot(measured_re[i], measured_im[i]),
                         expected_re[i], expected_im[i], hypot(expected_re[i], expected_im[i])));
        end
      end
    end

    // Zero words
    nonzero = 0;
    for (longint e = (zero_from > first) ? zero_from : first; e <= last; e++) begin
      if (!dac_log[ch].exists(e)) begin
        missing++;
      end else if (dac_log[ch][e] !== '0) begin
        nonzero++;
        if (nonzero <= 4) note($sformatf("%s: DAC word %h at edge %0d, zero required", what, dac_log[ch][e], e));
      end
    end
    note($sformatf("%s: %0d DAC words from edge %0d against the pulse from frame %0d (%0d carry the table), worst error %.1f, zero from edge %0d to %0d",
                   what, edges.size(), first, m0, played, worst, zero_from, last));
    check(missing == 0, $sformatf("%s: %0d DAC words not recorded", what, missing));
    check(bad == 0, $sformatf("%s: %0d of %0d DAC words off the table schedule", what, bad, edges.size()));
    check(nonzero == 0, $sformatf("%s: %0d nonzero DAC words from edge %0d to %0d", what, nonzero, zero_from, last));
  endtask

  // STATE AFTER AN EVENT
  // The pulse is at rest. Events are CH_STATUS {ff_refused, ff_dropped, ff_learned}.
  task automatic ff_trip_expect(input int unsigned ch, input logic [FF_CAUSE_W-1:0] cause,
                                input logic [2:0] events, input string what);
    logic [31:0] state;
    logic [31:0] count;
    logic [31:0] cause_word;
    logic [31:0] status;
    read_chan(ch, REG_FF_STATE, state);
    read_chan(ch, REG_FF_COUNT, count);
    read_chan(ch, REG_FF_CAUSE, cause_word);
    read_chan(ch, REG_CH_STATUS, status);
    check(state[FF_STATE_LSB+:FF_STATE_W] == FF_IDLE && state[FF_STATE_ACTIVE_HALF] == ff_trip_half[ch]
            && state[FF_STATE_PENDING] == ff_trip_pending[ch] && !state[FF_STATE_BUSY],
          $sformatf("%s: FF_STATE %h, expected idle, active half %0d, pending %0d, not busy", what, state,
                    ff_trip_half[ch], ff_trip_pending[ch]));
    check(count[FF_COUNT_PULSES_LSB+:16] == 16'(ff_trip_pulses[ch])
            && count[FF_COUNT_LEARNED_LSB+:16] == 16'(ff_trip_learned[ch]),
          $sformatf("%s: FF_COUNT %h, expected %0d pulses and %0d learned", what, count, ff_trip_pulses[ch],
                    ff_trip_learned[ch]));
    check(cause_word == 32'(cause), $sformatf("%s: FF_CAUSE %h, expected %h", what, cause_word, cause));
    check(status[CH_STATUS_FF_LEARNED+:3] == events,
          $sformatf("%s: CH_STATUS %h, expected ff_refused, ff_dropped, ff_learned %b", what, status, events));
  endtask

  task automatic ff_trip_expect_tripped(input int unsigned ch, input int source, input bit tripped,
                                        input string what);
    logic [31:0] value;
    read_chan(ch, REG_CH_STATE, value);
    check(value[CH_STATE_TRIPPED] == tripped && trip[ch] === tripped,
          $sformatf("%s: CH_STATE %h and trip_o %b, expected tripped %0d", what, value, trip[ch], tripped));
    if (tripped) begin
      read_chan(ch, REG_TRIP_CAUSE, value);
      check(value[TRIP_CAUSE_FIRST_LSB+:TRIP_CAUSE_W] == TRIP_CAUSE_W'(ff_trip_cause_of(source)),
            $sformatf("%s: TRIP_CAUSE %h, expected a %s trip", what, value, ff_trip_source_name(source)));
    end
  endtask

  task automatic ff_trip_expect_table(input int unsigned ch, input int values_i[$], input int values_q[$],
                                      input string what);
    int read_i[$];
    int read_q[$];
    int bad;
    ff_read_table(ch, 0, FF_TRIP_LENGTH, read_i, read_q);
    bad = 0;
    for (int k = 0; k < FF_TRIP_LENGTH; k++) begin
      if (read_i[k] != values_i[k] || read_q[k] != values_q[k]) begin
        bad++;
        if (bad <= 4) begin
          note($sformatf("%s: entry %0d reads %0d %0d, expected %0d %0d", what, k, read_i[k], read_q[k],
                         values_i[k], values_q[k]));
        end
      end
    end
    check(bad == 0, $sformatf("%s: %0d of %0d table entries changed", what, bad, FF_TRIP_LENGTH));
  endtask

  // SOURCES
  // A source starts at edge start: the interlock input is low from the edge
  // before, a tone change reaches the ADC word that edge start registers.
  task automatic ff_trip_source_on(input int source, input int unsigned ch, input longint start);
    if (source == FF_TRIP_BY_INTERLOCK) begin
      drop_interlock(ch, start, $urandom_range(12499, 1));
      return;
    end
    check(clock_count < start, $sformatf("%s source start %0d already passed", ff_trip_source_name(source), start));
    wait_clock(start - 1);
    @(posedge clk);
    #1;
    if (source == FF_TRIP_BY_COLLAPSE) pickup_tone[ch] = 0.0;
    else forward_tone[ch] = forward_tone_for(FF_TRIP_FORWARD_FAULT);
  endtask

  task automatic ff_trip_source_off(input int source, input int unsigned ch);
    logic [31:0] value;
    case (source)
      FF_TRIP_BY_INTERLOCK: interlocks.close_chain(ch, $urandom_range(12499, 1));
      FF_TRIP_BY_COLLAPSE: pickup_tone[ch] = forward_tone_for(FF_TRIP_CAVITY);
      default: begin
        forward_tone[ch] = forward_tone_for(FF_TRIP_FORWARD);
        repeat (40) begin
          read_chan(ch, REG_FWD_AMP, value);
          if (int'(value[17:0]) <= FF_TRIP_FORWARD_THRESHOLD) break;
        end
        check(int'(value[17:0]) <= FF_TRIP_FORWARD_THRESHOLD,
              $sformatf("channel %0d forward amplitude %0d falls below its threshold", ch, value[17:0]));
      end
    endcase
    wait_clocks(8);
  endtask

  // The latch edge follows the start by a fixed number of edges, which the
  // trips in play and observation measure for the trips placed on a trigger.
  task automatic ff_trip_note_latch(input int source, input longint start, input longint trip_time,
                                    input string what);
    longint offset;
    offset = trip_time - start;
    note($sformatf("%s: latch edge %0d, %0d edges after the source started", what, trip_time, offset));
    if (ff_trip_latch_known[source]) begin
      check(offset == ff_trip_latch[source],
            $sformatf("%s: latch %0d edges after the start, earlier %0d", what, offset, ff_trip_latch[source]));
    end
    ff_trip_latch[source] = offset;
    ff_trip_latch_known[source] = 1'b1;
  endtask

  task automatic ff_trip_rearm(input int unsigned ch, output longint done, input string what);
    rearm(ch, done);
    wait_clocks(4);
    ff_trip_expect_tripped(ch, 0, 1'b0, $sformatf("%s, re-armed", what));
    apb.write_ok(chan_addr(ch, REG_CH_STATUS), FF_TRIP_STATUS_ALL);
  endtask

  // START
  // Thresholds are committed with the inputs at zero, then the tones come up,
  // so that the collapse channel establishes its field as after a re-arm.
  // The drive never reaches the bench cavities.
  task automatic ff_trip_start(input int unsigned collapse_ch, input int collapse_frames,
                               input int forward_ch);
    logic [31:0] banks;
    logic [31:0] value;
    plant_on = 1'b0;
    drive_gain = 0.0;
    start_synth(HOLD_IQ_FREQ_WORD);
    banks = commit_all_channels();
    ff_trip_reset_state();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) write_chan(ch, REG_SP_AMP, 32'(FF_TRIP_SP_AMP));
    write_chan(collapse_ch, REG_COLLAPSE_THRESHOLD, 32'(FF_TRIP_COLLAPSE_THRESHOLD));
    write_chan(collapse_ch, REG_COLLAPSE_FRAMES, 32'(collapse_frames));
    if (forward_ch < NUM_CHANNELS) begin
      write_chan(forward_ch, REG_FWD_THRESHOLD, 32'(FF_TRIP_FORWARD_THRESHOLD));
      write_chan(forward_ch, REG_FWD_FRAMES, 32'd1);
      forward_tone[forward_ch] = forward_tone_for(FF_TRIP_FORWARD);
    end
    commit_and_wait(banks, 40);

    pickup_tone[collapse_ch] = forward_tone_for(FF_TRIP_CAVITY);
    plant_on = 1'b1;
    for (int source = 0; source < FF_TRIP_SOURCES; source++) ff_trip_latch_known[source] = 1'b0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) ff_wait_idle(ch, FF_TRIP_IDLE_LIMIT);
    read_chan(collapse_ch, REG_CH_STATE, value);
    check(!value[CH_STATE_TRIPPED] && value[CH_STATE_ESTABLISHED],
          $sformatf("channel %0d CH_STATE %h, expected the field established by the tone", collapse_ch, value));
    for (int ch = 0; ch < NUM_CHANNELS; ch++) apb.write_ok(chan_addr(ch, REG_CH_STATUS), FF_TRIP_STATUS_ALL);
  endtask

  // TRIGGERS
  // The input trigger is seen in clock s + 2 and the software trigger in
  // clock w + 1, so both are accepted in clock t = s + 3 = w + 2.
  task automatic ff_trip_trigger(input bit software, input longint t);
    longint w;
    check(clock_count < t - 6, $sformatf("accepting clock %0d too close to clock %0d", t, clock_count));
    if (software) begin
      wait_clock(t - 5);
      ff_trigger_soft(w);
      check(w == t - 2, $sformatf("software trigger completed in clock %0d, planned %0d", w, t - 2));
    end else begin
      ff_trigger_pulse(t - 3, 4);
    end
  endtask

  // PULSE FROM REST
  // No half is pending, so the active table plays whole.
  task automatic ff_trip_pulse(input int unsigned ch, input ff_bank_t bank, input bit software, input int values_i[$],
                               input int values_q[$], input string what, input real base_re = 0.0,
                               input bit magnitude_only = 1'b0);
    longint t;
    longint m0;
    longint end_clock;
    check(!ff_trip_pending[ch], $sformatf("%s: starts with a pending half", what));
    apb.write_ok(chan_addr(ch, REG_CH_STATUS), FF_TRIP_STATUS_ALL);
    clear_records();
    record_dac = 1'b1;
    t = clock_count + 16;
    ff_trip_trigger(software, t);
    m0 = ff_frame0(t);
    end_clock = ff_trip_end(m0, bank);
    ff_trip_last_m0 = m0;
    ff_trip_last_end = end_clock;
    wait_clock(end_clock + FF_TRIP_TAIL_CLOCKS);
    record_dac = 1'b0;
    ff_trip_check_dac(ch, m0, bank, values_i, values_q, base_re, 0.0, magnitude_only, ff_frame_clock(m0, 0),
                      end_clock + FF_TRIP_TAIL_CLOCKS - 2, end_clock + FF_TRIP_TAIL_CLOCKS,
                      end_clock + FF_TRIP_TAIL_CLOCKS - 2, what);
    ff_trip_pulses[ch]++;
    if (bank.learn) begin
      ff_trip_learned[ch]++;
      ff_trip_pending[ch] = 1'b1;
    end
    ff_trip_expect(ch, '0, bank.learn ? 3'b001 : 3'b000, what);
  endtask

  // TRIP IN PLAY OR OBSERVATION
  // The channel is re-armed while the pulse would still be playing, and the
  // DAC stays at zero up to the end that the pulse would have had.
  task automatic ff_trip_stop(input int source, input int unsigned ch, input bit observe, input int phase,
                              input int values_i[$], input int values_q[$]);
    ff_bank_t bank;
    longint t;
    longint m0;
    longint frame;
    longint start;
    longint readable;
    longint zero_from;
    longint keep_until;
    longint trip_time;
    longint rearm_done;
    longint end_clock;
    string what;
    bank = ff_trip_bank(1'b1);
    what = $sformatf("%s trip of channel %0d during %s", ff_trip_source_name(source), ch,
                     observe ? "observation" : "play");
    if (source == FF_TRIP_BY_INTERLOCK) what = $sformatf("%s, start edge in frame phase %0d", what, phase);
    check(!ff_trip_pending[ch], $sformatf("%s: starts with a pending half", what));
    apb.write_ok(chan_addr(ch, REG_CH_STATUS), FF_TRIP_STATUS_ALL);
    clear_records();
    record_dac = 1'b1;
    t = clock_count + 16;
    ff_trip_trigger(observe, t);
    m0 = ff_frame0(t);
    end_clock = ff_trip_end(m0, bank);
    if (observe) begin
      frame = m0 + FF_TRIP_DELAY + (FF_TRIP_LENGTH + (FF_TRIP_ADVANCE + 1) / 2) * (1 << FF_TRIP_LOG2);
    end else begin
      frame = m0 + FF_TRIP_DELAY + 3 * (1 << FF_TRIP_LOG2) + (1 << (FF_TRIP_LOG2 - 1));
    end

    // Source
    case (source)
      FF_TRIP_BY_INTERLOCK: begin
        start = 4 * frame + phase;
        ff_trip_source_on(source, ch, start);
        wait_clocks(8);
        zero_from = start + TRIP_LATENCY_LIMIT - 1;
      end
      FF_TRIP_BY_COLLAPSE: begin
        start = 4 * frame;
        ff_trip_source_on(source, ch, start);
        sel_trip_poll(ch, REG_CAV_AMP, cavity_phase % 2, FF_TRIP_POLL_READS);
        readable = completing_clock(1'b1, FF_TRIP_COLLAPSE_THRESHOLD, TRIP_COLLAPSE_FRAMES, cavity_phase, what);
        zero_from = readable + TRIP_LATENCY_LIMIT - 2;
      end
      default: begin
        start = 4 * frame;
        ff_trip_source_on(source, ch, start);
        sel_trip_poll(ch, REG_FWD_AMP, forward_phase % 2, FF_TRIP_POLL_READS);
        readable = completing_clock(1'b0, FF_TRIP_FORWARD_THRESHOLD, 1, forward_phase, what);
        zero_from = readable + TRIP_LATENCY_LIMIT - 2;
      end
    endcase
    keep_until = start - 1;
    read_trip_time(ch, trip_time);
    check(trip_time >= start && trip_time <= zero_from,
          $sformatf("%s: TRIP_TIME %0d, source from edge %0d, DAC zero required from %0d", what, trip_time, start,
                    zero_from));
    ff_trip_note_latch(source, start, trip_time, what);

    // Dropped at once
    ff_trip_pulses[ch]++;
    ff_trip_expect_tripped(ch, source, 1'b1, what);
    ff_trip_expect(ch, 7'(1 << FF_CAUSE_TRIP), 3'b010, what);

    ff_trip_source_off(source, ch);
    ff_trip_rearm(ch, rearm_done, what);
    if (!observe) begin
      check(rearm_done + 8 < ff_trip_play_end(m0, bank),
            $sformatf("%s: re-armed in clock %0d, after the play would have ended at edge %0d", what, rearm_done,
                      ff_trip_play_end(m0, bank)));
    end
    wait_clock(end_clock + FF_TRIP_TAIL_CLOCKS);
    record_dac = 1'b0;
    ff_trip_check_dac(ch, m0, bank, values_i, values_q, 0.0, 0.0, 1'b0, ff_frame_clock(m0, 0), keep_until, zero_from,
                      end_clock + FF_TRIP_TAIL_CLOCKS - 2, what);
    ff_trip_expect(ch, 7'(1 << FF_CAUSE_TRIP), 3'b000, $sformatf("%s, after the end the pulse would have had", what));
    ff_trip_expect_table(ch, values_i, values_q, what);
  endtask

  // TRIP IN THE ACCEPTING CLOCK
  // The channel shows the trip first in clock t, so its latch edge ends clock
  // t - 1. The trigger is refused and the pending half is dropped.
  task automatic ff_trip_refuse(input int source, input int unsigned ch, input bit software, input int values_i[$],
                                input int values_q[$]);
    ff_bank_t bank;
    longint start;
    longint t;
    longint m0;
    longint trip_time;
    longint rearm_done;
    longint end_clock;
    string what;
    bank = ff_trip_bank(1'b1);
    what = $sformatf("%s trip of channel %0d in the accepting clock", ff_trip_source_name(source), ch);
    check(ff_trip_pending[ch] && ff_trip_latch_known[source], $sformatf("%s: no pending half or latch offset", what));
    apb.write_ok(chan_addr(ch, REG_CH_STATUS), FF_TRIP_STATUS_ALL);
    clear_records();
    record_dac = 1'b1;
    start = 4 * ((clock_count + 40) / 4);
    if (source == FF_TRIP_BY_INTERLOCK) start += longint'($urandom_range(3, 0));
    t = start + ff_trip_latch[source] + 1;
    fork
      ff_trip_source_on(source, ch, start);
      ff_trip_trigger(software, t);
    join
    wait_clocks(16);
    read_trip_time(ch, trip_time);
    check(trip_time == t - 1, $sformatf("%s: TRIP_TIME %0d, planned %0d", what, trip_time, t - 1));
    m0 = ff_frame0(t);
    end_clock = ff_trip_end(m0, bank);

    ff_trip_pending[ch] = 1'b0;
    ff_trip_expect_tripped(ch, source, 1'b1, what);
    ff_trip_expect(ch, 7'(1 << FF_CAUSE_TRIP), 3'b110, what);
    ff_trip_source_off(source, ch);
    ff_trip_rearm(ch, rearm_done, what);
    wait_clock(end_clock + FF_TRIP_TAIL_CLOCKS);
    record_dac = 1'b0;
    ff_trip_check_dac(ch, m0, bank, values_i, values_q, 0.0, 0.0, 1'b0, t - 4, t - 5, t - 4,
                      end_clock + FF_TRIP_TAIL_CLOCKS - 2, what);
    ff_trip_expect(ch, 7'(1 << FF_CAUSE_TRIP), 3'b000, $sformatf("%s, later", what));
    ff_trip_expect_table(ch, values_i, values_q, what);
  endtask

  // TRIP IN THE CLOCK AFTER A SWAP
  // The latch edge ends the accepting clock, where the pending half swaps in.
  // The new pulse stops at once and the learned table stays active. It must
  // differ from the old one by the learning gain times the error, which is
  // the setpoint where no tone reaches the cavity input.
  task automatic ff_trip_swap(input int source, input int unsigned ch, input bit software, input int values_i[$],
                              input int values_q[$], output int learned_i[$], output int learned_q[$]);
    ff_bank_t bank;
    longint start;
    longint t;
    longint m0;
    longint trip_time;
    longint rearm_done;
    longint end_clock;
    real step_re;
    real step_im;
    real model;
    int bad;
    int far;
    string what;
    bank = ff_trip_bank(1'b1);
    what = $sformatf("%s trip of channel %0d in the clock after a swap", ff_trip_source_name(source), ch);
    check(ff_trip_pending[ch] && ff_trip_latch_known[source], $sformatf("%s: no pending half or latch offset", what));
    apb.write_ok(chan_addr(ch, REG_CH_STATUS), FF_TRIP_STATUS_ALL);
    clear_records();
    record_dac = 1'b1;
    start = 4 * ((clock_count + 40) / 4);
    if (source == FF_TRIP_BY_INTERLOCK) start += longint'($urandom_range(3, 0));
    t = start + ff_trip_latch[source];
    fork
      ff_trip_source_on(source, ch, start);
      ff_trip_trigger(software, t);
    join
    wait_clocks(16);
    read_trip_time(ch, trip_time);
    check(trip_time == t, $sformatf("%s: TRIP_TIME %0d, planned %0d", what, trip_time, t));
    m0 = ff_frame0(t);
    end_clock = ff_trip_end(m0, bank);

    ff_trip_pending[ch] = 1'b0;
    ff_trip_half[ch] = !ff_trip_half[ch];
    ff_trip_pulses[ch]++;
    ff_trip_expect_tripped(ch, source, 1'b1, what);
    ff_trip_expect(ch, 7'(1 << FF_CAUSE_TRIP), 3'b010, what);
    ff_trip_source_off(source, ch);
    ff_trip_rearm(ch, rearm_done, what);
    check(rearm_done + 8 < ff_trip_play_end(m0, bank),
          $sformatf("%s: re-armed in clock %0d, after the play would have ended at edge %0d", what, rearm_done,
                    ff_trip_play_end(m0, bank)));
    wait_clock(end_clock + FF_TRIP_TAIL_CLOCKS);
    record_dac = 1'b0;
    ff_trip_check_dac(ch, m0, bank, values_i, values_q, 0.0, 0.0, 1'b0, t - 4, t - 5, t - 4,
                      end_clock + FF_TRIP_TAIL_CLOCKS - 2, what);
    ff_trip_expect(ch, 7'(1 << FF_CAUSE_TRIP), 3'b000, $sformatf("%s, later", what));

    // Learned half now active
    ff_read_table(ch, 0, FF_TRIP_LENGTH, learned_i, learned_q);
    model = real'(FF_TRIP_GAIN) / 4096.0 * real'(FF_TRIP_SP_AMP) / CORDIC_GAIN;
    bad = 0;
    far = 0;
    for (int k = 0; k < FF_TRIP_LENGTH; k++) begin
      step_re = (real'(learned_i[k]) - real'(values_i[k])) / 16384.0;
      step_im = (real'(learned_q[k]) - real'(values_q[k])) / 16384.0;
      if (hypot(step_re, step_im) < 0.25 * model) bad++;
      if (source != FF_TRIP_BY_COLLAPSE && hypot(step_re - model, step_im) > 0.01 * model + FF_TRIP_DAC_LSB) begin
        far++;
        if (far <= 4) begin
          note($sformatf("%s: entry %0d learned a step of %.0f %.0f, the error gives %.0f 0", what, k, step_re,
                         step_im, model));
        end
      end
    end
    check(bad == 0, $sformatf("%s: %0d of %0d entries read the old table after the swap", what, bad, FF_TRIP_LENGTH));
    check(far == 0, $sformatf("%s: %0d of %0d learned entries off the gain times the error", what, far, FF_TRIP_LENGTH));
  endtask

  // ONE SOURCE ON ITS OWN CHANNEL
  task automatic ff_trip_source_run(input int source, input int unsigned ch);
    int values_i[$];
    int values_q[$];
    int learned_i[$];
    int learned_q[$];
    string what;
    what = $sformatf("%s trips on channel %0d", ff_trip_source_name(source), ch);
    ff_trip_table(ch, values_i, values_q);
    ff_write_table(ch, 0, values_i, values_q);
    ff_setup(32'h1 << ch, ff_trip_bank(1'b1));

    if (source == FF_TRIP_BY_INTERLOCK) begin
      for (int phase = 0; phase < 4; phase++) ff_trip_stop(source, ch, 1'b0, phase, values_i, values_q);
    end else begin
      ff_trip_stop(source, ch, 1'b0, 0, values_i, values_q);
    end
    ff_trip_stop(source, ch, 1'b1, 0, values_i, values_q);
    ff_trip_pulse(ch, ff_trip_bank(1'b1), 1'b0, values_i, values_q, $sformatf("%s, learning pulse", what));
    ff_trip_refuse(source, ch, source == FF_TRIP_BY_COLLAPSE, values_i, values_q);
    ff_trip_pulse(ch, ff_trip_bank(1'b1), 1'b1, values_i, values_q,
                  $sformatf("%s, first pulse after the refused trigger", what));
    ff_trip_swap(source, ch, source != FF_TRIP_BY_COLLAPSE, values_i, values_q, learned_i, learned_q);
    ff_setup(32'h1 << ch, ff_trip_bank(1'b0));
    ff_trip_pulse(ch, ff_trip_bank(1'b0), 1'b0, learned_i, learned_q,
                  $sformatf("%s, first pulse after the stopped swap", what));

    write_chan(ch, REG_FF_CTRL, 32'h0);
    commit_and_wait(32'h1 << (COMMIT_CHAN_BIT + ch), 40);
  endtask

  task automatic test_ff_trip();
    ff_trip_start(FF_TRIP_BY_COLLAPSE, TRIP_COLLAPSE_FRAMES, FF_TRIP_BY_FORWARD);
    readable_phase(FF_TRIP_BY_COLLAPSE, REG_CAV_AMP, cavity_phase);
    readable_phase(FF_TRIP_BY_FORWARD, REG_FWD_AMP, forward_phase);
    for (int source = 0; source < FF_TRIP_SOURCES; source++) ff_trip_source_run(source, source);

    // Idle channels of the large build ignore every trigger.
    for (int ch = FF_TRIP_SOURCES; ch < NUM_CHANNELS; ch++) begin
      ff_trip_expect(ch, '0, 3'b000, $sformatf("channel %0d, never enabled", ch));
    end
  endtask

  // COLLAPSE DECLARED AFTER THE END OF A CLEAN PULSE
  // The tone stops two frames before the end of observation and the collapse
  // needs FF_TRIP_LATE_FRAMES frames, so the pulse ends clean with its half
  // pending and the trip drops that half before the next trigger.
  task automatic test_ff_collapse_late();
    ff_bank_t bank;
    logic [31:0] value;
    longint t;
    longint m0;
    longint spark;
    longint end_clock;
    longint seen;
    longint trip_time;
    longint rearm_done;
    int values_i[$];
    int values_q[$];
    string what;
    what = "collapse after the end of a clean pulse";
    ff_trip_start(0, FF_TRIP_LATE_FRAMES, NUM_CHANNELS);
    bank = ff_trip_bank(1'b1);
    ff_trip_table(0, values_i, values_q);
    ff_write_table(0, 0, values_i, values_q);
    ff_setup(32'h1, bank);

    clear_records();
    record_dac = 1'b1;
    t = clock_count + 16;
    ff_trip_trigger(1'b1, t);
    m0 = ff_frame0(t);
    end_clock = ff_trip_end(m0, bank);
    spark = 4 * (m0 + FF_TRIP_DELAY + (FF_TRIP_LENGTH + FF_TRIP_ADVANCE + 1) * (1 << FF_TRIP_LOG2) - 2);
    ff_trip_source_on(FF_TRIP_BY_COLLAPSE, 0, spark);

    // Clean end, still not tripped
    wait_clock(end_clock);
    ff_trip_pulses[0]++;
    ff_trip_learned[0]++;
    ff_trip_pending[0] = 1'b1;
    ff_trip_expect(0, '0, 3'b001, $sformatf("%s, at the end of the pulse", what));
    read_chan(0, REG_CH_STATE, value);
    seen = clock_count;
    check(!value[CH_STATE_TRIPPED], $sformatf("%s: tripped by clock %0d, before the pulse ended clean", what, seen));

    // Trip
    repeat (200) begin
      read_chan(0, REG_CH_STATE, value);
      if (value[CH_STATE_TRIPPED]) break;
    end
    read_trip_time(0, trip_time);
    note($sformatf("%s: tone stopped at edge %0d, pulse idle from clock %0d, TRIP_TIME %0d", what, spark,
                   end_clock, trip_time));
    check(trip_time >= end_clock && trip_time < seen + 400,
          $sformatf("%s: TRIP_TIME %0d, the pulse ended in clock %0d", what, trip_time, end_clock - 1));
    ff_trip_pending[0] = 1'b0;
    ff_trip_expect_tripped(0, FF_TRIP_BY_COLLAPSE, 1'b1, what);
    ff_trip_expect(0, 7'(1 << FF_CAUSE_TRIP), 3'b011, what);
    ff_trip_expect_table(0, values_i, values_q, what);
    record_dac = 1'b0;
    ff_trip_check_dac(0, m0, bank, values_i, values_q, 0.0, 0.0, 1'b0, ff_frame_clock(m0, 0), end_clock + 32,
                      end_clock + 33, end_clock + 32, $sformatf("%s, pulse", what));

    // Re-arm, no swap at the next trigger
    ff_trip_source_off(FF_TRIP_BY_COLLAPSE, 0);
    ff_trip_rearm(0, rearm_done, what);
    ff_trip_pulse(0, bank, 1'b0, values_i, values_q, $sformatf("%s, next pulse", what));
  endtask

  // MODE CHANGES
  // Channel 0 runs I/Q mode, channel 1 amplitude/phase mode and channel 2
  // SEL, all with zero gains and zero inputs. Entries 2 to 5 of channel 0
  // are equal, so the drive is steady across the mode switches placed in
  // them, and entries 6 and 7 are large, so a table still playing after the
  // return to I/Q mode would show.
  function automatic void ff_trip_mode_table(output int values_i[$], output int values_q[$]);
    real magnitude;
    real angle;
    values_i.delete();
    values_q.delete();
    for (int k = 0; k < FF_TRIP_LENGTH; k++) begin
      case (k)
        0: begin magnitude = 8000.0; angle = 100.0; end
        1: begin magnitude = 16000.0; angle = 200.0; end
        6: begin magnitude = 50000.0; angle = 250.0; end
        7: begin magnitude = 60000.0; angle = 320.0; end
        default: begin magnitude = 30000.0; angle = 20.0; end
      endcase
      values_i.push_back(ff_trip_word(magnitude * $cos(angle * PI / 180.0)));
      values_q.push_back(ff_trip_word(magnitude * $sin(angle * PI / 180.0)));
    end
  endfunction

  // Largest change between the drives of consecutive DAC words
  function automatic real ff_trip_mode_step(input int unsigned ch, input longint from, input longint to,
                                       output longint at);
    real re;
    real im;
    real last_re;
    real last_im;
    real worst;
    worst = 0.0;
    at = -1;
    ff_dac_drive(ch, from, last_re, last_im);
    for (longint e = from + 1; e <= to; e++) begin
      ff_dac_drive(ch, e, re, im);
      if (hypot(re - last_re, im - last_im) > worst) begin
        worst = hypot(re - last_re, im - last_im);
        at = e;
      end
      last_re = re;
      last_im = im;
    end
    return worst;
  endfunction

  task automatic test_ff_mode();
    ff_bank_t bank;
    logic [31:0] banks;
    logic [31:0] value;
    longint t;
    longint m0;
    longint end_clock;
    longint first;
    longint switch_ap;
    longint switch_iq;
    longint at;
    longint rearm_done;
    real bound;
    real step;
    real held_re;
    real held_im;
    real re;
    real im;
    real worst;
    int mode_i[$];
    int mode_q[$];
    int values_i[$];
    int values_q[$];
    int empty[$];
    string what;

    plant_on = 1'b0;
    force_all_inputs(16'sd0);
    start_synth(HOLD_IQ_FREQ_WORD);
    banks = commit_all_channels();
    ff_trip_reset_state();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) write_chan(ch, REG_SP_AMP, 32'(FF_TRIP_SP_AMP));
    write_chan(1, REG_CH_CTRL, 32'(MODE_AP));
    write_chan(2, REG_CH_CTRL, 32'(MODE_SEL));
    commit_and_wait(banks, 40);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) ff_wait_idle(ch, FF_TRIP_IDLE_LIMIT);
    ff_trip_mode_table(mode_i, mode_q);
    ff_write_table(0, 0, mode_i, mode_q);
    for (int ch = 1; ch < 3; ch++) begin
      ff_trip_table(ch, values_i, values_q);
      ff_write_table(ch, 0, values_i, values_q);
    end
    ff_setup(32'h6, ff_trip_bank(1'b1));
    ff_setup(32'h1, ff_trip_bank(1'b0));

    // REFUSED IN AMPLITUDE/PHASE MODE AND SEL
    ff_trip_pulse(0, ff_trip_bank(1'b0), 1'b0, mode_i, mode_q, "I/Q channel beside A/P and SEL");
    for (int ch = 1; ch < 3; ch++) begin
      what = $sformatf("trigger in %s mode", (ch == 1) ? "A/P" : "SEL");
      ff_trip_expect(ch, '0, 3'b100, what);
      first = ff_frame_clock(ff_trip_last_m0, 0);
      ff_trip_check_dac(ch, ff_trip_last_m0, ff_trip_bank(1'b1), empty, empty, 0.0, 0.0, 1'b0, first, first - 1, first,
                        ff_trip_last_end + FF_TRIP_TAIL_CLOCKS - 2, what);
    end

    // SWITCH TO A/P MID-PULSE AND BACK
    what = "switch to A/P during play";
    bank = ff_trip_bank(1'b1);
    ff_setup(32'h1, bank);
    for (int ch = 0; ch < 3; ch++) apb.write_ok(chan_addr(ch, REG_CH_STATUS), FF_TRIP_STATUS_ALL);
    clear_records();
    record_dac = 1'b1;
    t = clock_count + 16;
    ff_trip_trigger(1'b1, t);
    m0 = ff_frame0(t);
    end_clock = ff_trip_end(m0, bank);
    switch_ap = ((ff_dac_edge(m0 + FF_TRIP_DELAY + 2 * (1 << FF_TRIP_LOG2)) + 16 + SLOT_CLOCKS - 1)
                 / SLOT_CLOCKS) * SLOT_CLOCKS;
    switch_iq = switch_ap + 6 * SLOT_CLOCKS;
    write_chan(0, REG_CH_CTRL, 32'(MODE_AP));
    commit_at(32'h1 << COMMIT_CHAN_BIT, switch_ap);
    wait_clock(switch_ap + 8);
    ff_trip_pulses[0]++;
    ff_trip_expect(0, 7'(1 << FF_CAUSE_MODE), 3'b010, what);
    apb.write_ok(chan_addr(0, REG_CH_STATUS), FF_TRIP_STATUS_ALL);
    read_chan(0, REG_CH_STATE, value);
    check(value[CH_STATE_MODE] && !value[CH_STATE_MODE_HIGH], $sformatf("%s: CH_STATE %h, expected A/P", what, value));
    write_chan(0, REG_CH_CTRL, 32'(MODE_IQ));
    commit_at(32'h1 << COMMIT_CHAN_BIT, switch_iq);
    wait_clock(end_clock + FF_TRIP_TAIL_CLOCKS);
    record_dac = 1'b0;
    ff_trip_expect(0, 7'(1 << FF_CAUSE_MODE), 3'b000, $sformatf("%s, after the end the pulse would have had", what));
    ff_trip_expect_table(0, mode_i, mode_q, what);
    for (int ch = 1; ch < 3; ch++) begin
      ff_trip_expect(ch, '0, 3'b100, $sformatf("%s, trigger on channel %0d", what, ch));
      first = ff_frame_clock(m0, 0);
      ff_trip_check_dac(ch, m0, bank, empty, empty, 0.0, 0.0, 1'b0, first, first - 1, first,
                        end_clock + FF_TRIP_TAIL_CLOCKS - 2, $sformatf("%s, channel %0d", what, ch));
    end

    // The table plays up to the switch. Every gain is zero, so the new
    // mode's proportional term is zero and the bound is 0.1% of full scale,
    // with the margin of the mode-switch test.
    ff_trip_check_dac(0, m0, bank, mode_i, mode_q, 0.0, 0.0, 1'b0, ff_frame_clock(m0, 0), switch_ap - 1,
                      end_clock + FF_TRIP_TAIL_CLOCKS, switch_ap - 1, what);
    bound = 1.1 * 0.0 + 0.001 * 131072.0 + 20.0;
    ff_dac_drive(0, switch_ap - 1, held_re, held_im);
    step = ff_trip_mode_step(0, switch_ap - 16, switch_iq - 1, at);
    note($sformatf("%s: drive %.0f before the switch, largest step %.1f at edge %0d, bound %.1f", what,
                   hypot(held_re, held_im), step, at, bound));
    check(step <= bound, $sformatf("%s: drive step %.1f at edge %0d above the mode-switch bound %.1f", what, step, at,
                                   bound));
    step = ff_trip_mode_step(0, switch_iq - 16, switch_iq + 120, at);
    note($sformatf("switch back to I/Q: largest step %.1f at edge %0d, bound %.1f", step, at, bound));
    check(step <= bound, $sformatf("switch back to I/Q: drive step %.1f at edge %0d above the bound %.1f", step, at,
                                   bound));
    worst = 0.0;
    for (longint e = switch_iq + 120; e <= end_clock + FF_TRIP_TAIL_CLOCKS - 2; e++) begin
      ff_dac_drive(0, e, re, im);
      worst = max_real(worst, hypot(re - held_re, im - held_im));
    end
    note($sformatf("I/Q mode after the stop: drive within %.1f of the last table drive up to edge %0d", worst,
                   end_clock + FF_TRIP_TAIL_CLOCKS - 2));
    check(worst <= 2.0 * bound,
          $sformatf("I/Q mode after the stop: drive %.1f away from the last table drive, the table still plays", worst));

    // A trip clears the integrators the switches loaded, then the old table
    // plays from a trigger without a swap.
    drop_interlock(0, clock_count + 16, $urandom_range(12499, 1));
    wait_clocks(16);
    ff_trip_source_off(FF_TRIP_BY_INTERLOCK, 0);
    ff_trip_rearm(0, rearm_done, what);
    wait_clocks(64);
    ff_trip_pulse(0, bank, 1'b0, mode_i, mode_q, "I/Q pulse after the mode switches");
    for (int ch = 1; ch < 3; ch++) begin
      ff_trip_expect(ch, '0, 3'b100, $sformatf("trigger on channel %0d after the mode switches", ch));
    end
  endtask

  // REFERENCE DROPOUT DURING A LEARNING PULSE
  // The dropout set-up drives every channel with its setpoint (KP of one, zero
  // inputs). Channel 0 has a setpoint phase of zero and a table of real
  // values, so the table changes only the drive amplitude and the channel
  // relations stay measurable. Hold must not stop the play but must drop the
  // learned half.
  localparam int FF_TRIP_DROP_LOG2 = 4;
  localparam int FF_TRIP_DROP_LENGTH = 16;
  localparam longint FF_TRIP_DROP_CLOCKS = 8000;

  function automatic ff_bank_t ff_trip_drop_bank();
    ff_bank_t bank;
    bank = ff_trip_bank(1'b1);
    bank.length = FF_TRIP_DROP_LENGTH;
    bank.entry_log2 = FF_TRIP_DROP_LOG2;
    bank.advance = 0;
    return bank;
  endfunction

  task automatic test_ff_dropout();
    ff_bank_t bank;
    longint t;
    longint m0;
    longint end_clock;
    longint play_end;
    real base;
    real jump;
    real offset_change;
    real relock_us;
    real residual_deg;
    int values_i[$];
    int values_q[$];
    string what;
    void'($urandom(32'd6161));
    what = "dropout during a learning pulse";
    dropout_start(0.0, 1'b0);
    ff_trip_reset_state();
    bank = ff_trip_drop_bank();
    for (int k = 0; k < FF_TRIP_DROP_LENGTH; k++) begin
      values_i.push_back(ff_trip_word(3000.0 * real'(k + 1)));
      values_q.push_back(ff_trip_word(0.0));
    end
    ff_wait_idle(0, FF_TRIP_IDLE_LIMIT);
    ff_write_table(0, 0, values_i, values_q);
    ff_setup(32'h1, bank);
    base = 40000.0 / CORDIC_GAIN;

    // Loss during play
    jump = random_jump();
    offset_change = RETURN_OFFSET_HZ * (2.0 * random_unit() - 1.0);
    hold_prepare(what);
    apb.write_ok(chan_addr(0, REG_CH_STATUS), FF_TRIP_STATUS_ALL);
    clear_records();
    record_dac = 1'b1;
    t = clock_count + 16;
    ff_trip_trigger(1'b1, t);
    m0 = ff_frame0(t);
    end_clock = ff_trip_end(m0, bank);
    play_end = ff_trip_play_end(m0, bank);
    wait_clock(ff_dac_edge(m0 + FF_TRIP_DELAY + 2 * (1 << FF_TRIP_DROP_LOG2)));
    hold_drop(FF_TRIP_DROP_CLOCKS, what);
    check(drop_entry_seen + 8 * (1 << FF_TRIP_DROP_LOG2) < play_end,
          $sformatf("%s: hold read back in clock %0d, play ends at edge %0d", what, drop_entry_seen, play_end));
    wait_clock(end_clock + FF_TRIP_TAIL_CLOCKS);
    record_dac = 1'b0;
    ff_trip_pulses[0]++;
    ff_trip_expect(0, 7'(1 << FF_CAUSE_HOLD), 3'b010, what);
    ff_trip_check_dac(0, m0, bank, values_i, values_q, base, 0.0, 1'b1, ff_frame_clock(m0, 0),
                      end_clock + FF_TRIP_TAIL_CLOCKS - 2, end_clock + FF_TRIP_TAIL_CLOCKS,
                      end_clock + FF_TRIP_TAIL_CLOCKS - 2, what);
    note($sformatf("%s: %0d DAC words of play after hold was read back in clock %0d", what,
                   play_end - drop_entry_seen - 1, drop_entry_seen));
    ff_trip_expect_table(0, values_i, values_q, what);

    // Return and re-lock as for any dropout
    hold_return(jump, offset_change, -1, what);
    relock_track(drop_relation_before[0] - jump, abs_real(abs_real(jump) - 0.5) < AMBIGUOUS_TURNS,
                 (jump < 0.0) ? 1 : -1, what, relock_us, residual_deg);
    ff_trip_pulse(0, bank, 1'b0, values_i, values_q, "pulse after the re-lock", base, 1'b1);
  endtask
