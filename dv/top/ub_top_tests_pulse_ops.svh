// Pulsed-operation tests: trips, feedforward, tuner, capture and groups

`include "pulse_ops_expect.svh"

  // CLOCK BUDGETS
  localparam int OPS_FRAMES = 226;  // frames of the table, checked against OPS_DURATION at the start
  localparam int OPS_PULSE_CLOCKS = 4 * OPS_PERIOD_FRAMES;
  localparam int OPS_EARLY_DURATION = 40;  // frames of the pulse-ff-early table
  localparam int OPS_EARLY_DELAY_COUNT = 3;
  localparam int OPS_EARLY_PULSES = 15;  // FF_DELAY 0 to D + 2 for D of 1 to 3
  localparam int OPS_EARLY_PULSE_CLOCKS = 4 * (3 + 2 + OPS_EARLY_DURATION) + 300;  // with its reads and commit
  localparam int OPS_EXIT_LANDINGS = 4;
  localparam int OPS_EXIT_LANDING_CLOCKS = 1500;  // commits, trigger, landing and status reads of six channels

  function automatic bit pulse_ops_budget(input string name, output longint budget);
    case (name)
      "pulse-trip":    budget = 1000 + 36 * 2 * OPS_PULSE_CLOCKS + 3 * 6000;
      "pulse-ff":      budget = OPS_FF_END_CLOCK + 4 * OPS_PULSE_CLOCKS + 2000;
      "pulse-ff-early": budget = 4 * FF_CLEAR_FRAMES + 2 * OPS_EARLY_PULSES * OPS_EARLY_PULSE_CLOCKS + 2000;
      "pulse-ff-exit": budget = 4 * FF_CLEAR_FRAMES + OPS_EXIT_LANDINGS * OPS_EXIT_LANDING_CLOCKS + 4000;
      "pulse-tuner":   budget = 2000 + 24 * OPS_PULSE_CLOCKS;
      "pulse-capture": budget = 2000 + 8 * OPS_PULSE_CLOCKS;
      "pulse-vs":      budget = OPS_VS_END_CLOCK + 10 * OPS_PULSE_CLOCKS + 2000;
      default: begin
        budget = 0;
        return 1'b0;
      end
    endcase
    return 1'b1;
  endfunction

  task automatic run_pulse_ops_test(input string name, output bit known);
    known = 1'b1;
    case (name)
      "pulse-trip":    test_pulse_trip();
      "pulse-ff":      test_pulse_ff();
      "pulse-ff-early": test_pulse_ff_early();
      "pulse-ff-exit": test_pulse_ff_exit();
      "pulse-tuner":   test_pulse_tuner();
      "pulse-capture": test_pulse_capture();
      "pulse-vs":      test_pulse_vs();
      default:         known = 1'b0;
    endcase
  endtask

  // PULSE TIMING
  // A trigger accepted in clock t ends its trigger frame in clock b, the first
  // clock at or after t with frame phase 0. Segment 0 starts in clock
  // S0 = b + 4 D + 5 and segment k after the durations before it.
  localparam int OPS_INPUT_TO_ACCEPT = 3;
  localparam int OPS_SOFT_TO_ACCEPT = 2;
  localparam int OPS_COLLAPSE_OUT = 34;  // detector output of frame n, flagged by the segment of clock 4n + 1
  localparam int OPS_TUNER_OUT = 36;  // forward detector output of tuner frame n
  localparam int OPS_FIRST_DRIVE = 16;  // no drive of a pulse reaches the DAC before edge S0 + 16
  localparam int OPS_DRIVE_BY = 48;  // the I/Q drive of the ramp's first steps is at the DAC by S0 + 48
  localparam int OPS_DRIVE_FLOOR = 200;  // drive LSB that counts as a drive at the DAC
  localparam real OPS_FORWARD_LIMIT = 2.2;  // threshold over the flat-top forward amplitude, as in CW
  localparam int OPS_REARM_WAIT = 600;  // clocks for the field to decay below an eighth of the threshold
  localparam real OPS_TOLERANCE = 0.1;  // against the model, as the feedforward and group targets give

  typedef struct {
    longint s;   // input edge
    longint t;   // accepting clock
    longint b;
    longint s0;
    longint e;   // last clock of the last segment
    int     delay;
  } ops_pulse_t;

  function automatic longint ops_frame_end(input longint c);
    return c + (FRAME_CLOCKS - c % FRAME_CLOCKS) % FRAME_CLOCKS;
  endfunction

  function automatic longint ops_segment_start(input longint s0, input int k);
    longint c;
    c = s0;
    for (int j = 0; j < k; j++) c += FRAME_CLOCKS * OPS_DURATION[j];
    return c;
  endfunction

  function automatic ops_pulse_t ops_schedule(input longint t, input int delay);
    ops_pulse_t p;
    p.t = t;
    p.s = t - OPS_INPUT_TO_ACCEPT;
    p.delay = delay;
    p.b = ops_frame_end(t);
    p.s0 = p.b + FRAME_CLOCKS * delay + 5;
    p.e = ops_segment_start(p.s0, OPS_SEGMENTS) - 1;
    return p;
  endfunction

  // Index of the segment that plays in clock c, or -1 outside the segments
  function automatic int ops_segment_at(input ops_pulse_t p, input longint c);
    if (c < p.s0 || c > p.e) return -1;
    for (int k = OPS_SEGMENTS - 1; k >= 0; k--) if (c >= ops_segment_start(p.s0, k)) return k;
    return -1;
  endfunction

  // The next input edge at frame phase 0 at least `lead` clocks ahead
  function automatic longint ops_next_edge(input longint lead);
    longint s;
    s = clock_count + lead;
    return s + (FRAME_CLOCKS - s % FRAME_CLOCKS) % FRAME_CLOCKS;
  endfunction

  // Input trigger met first at edge s, raised in the background
  task automatic ops_trigger_at(input longint s, output ops_pulse_t p, input int delay = OPS_DELAY);
    p = ops_schedule(s + OPS_INPUT_TO_ACCEPT, delay);
    fork
      ff_trigger_pulse(s, 4);
    join_none
  endtask

  // Waits until the first half of clock c - 1, where a transfer started now sets up
  // in clock c - 1 and a register access completes in clock c.
  task automatic ops_wait_setup(input longint c, input string what);
    check(clock_count < c - 1, $sformatf("%s: clock %0d already passed", what, c - 1));
    #1;
    while (clock_count < c - 1 || clk !== 1'b1) begin
      @(posedge clk);
      #1;
    end
  endtask

  // A register write that completes in clock w
  task automatic ops_write_at(input logic [17:0] addr, input logic [31:0] data, input longint w, input string what);
    longint done;
    ops_wait_setup(w, what);
    timed_write(addr, data, done);
    check(done == w, $sformatf("%s: write completed in clock %0d, planned %0d", what, done, w));
  endtask

  // TABLE AND STATE
  // The table with a flat-top amplitude per segment, and the collapse flag of the fill as given
  function automatic pulse_table_t ops_table(input int amps[OPS_SEGMENTS], input int phase, input bit fill_flag);
    pulse_table_t segments;
    for (int k = 0; k < OPS_SEGMENTS; k++) begin
      segments.push_back(pulse_segment(amps[k], phase, OPS_AMP_STEP[k], OPS_PHASE_STEP[k], OPS_DURATION[k],
                                    OPS_COLLAPSE[k] && (k > 0 || fill_flag), OPS_TUNER[k], OPS_LAST[k]));
    end
    return segments;
  endfunction

  function automatic pulse_table_t ops_channel_table();
    int amps[OPS_SEGMENTS];
    for (int k = 0; k < OPS_SEGMENTS; k++) amps[k] = OPS_AMP[k];
    return ops_table(amps, OPS_PHASE[0], 1'b1);
  endfunction

  // The shadow half of a channel, into which the table is written
  task automatic ops_write_shadow(input int ch, input pulse_table_t segments, input string what);
    pulse_state_t st;
    pulse_read_state(ch, st);
    pulse_write_table(ch, !st.active_half, segments, what);
  endtask

  // A negative segment, half or pending is not checked.
  task automatic ops_expect_state(input int ch, input int state, input int segment, input int half, input int pending,
                                  input string what);
    pulse_state_t st;
    pulse_read_state(ch, st);
    check(st.state == state && (segment < 0 || st.segment == segment) && (half < 0 || st.active_half == half)
          && (pending < 0 || st.pending == pending) && !st.busy,
          $sformatf("%s: channel %0d PULSE_STATE state %0d segment %0d half %0d valid %0d pending %0d busy %0d, expected state %0d segment %0d half %0d pending %0d",
                    what, ch, st.state, st.segment, st.active_half, st.valid, st.pending, st.busy, state, segment,
                    half, pending));
  endtask

  task automatic ops_read_count(input int ch, output longint count);
    logic [31:0] value;
    read_chan(ch, REG_PULSE_COUNT, value);
    count = longint'(value);
  endtask

  localparam logic [31:0] OPS_EVENT_BITS = 32'hF << CH_STATUS_PULSE_ENDED;

  // The pulse events and the trip bit of CH_STATUS
  task automatic ops_expect_events(input int ch, input bit tripped, input bit ended, input bit stopped,
                                   input bit refused, input string what);
    logic [31:0] value;
    read_chan(ch, REG_CH_STATUS, value);
    check(value[CH_STATUS_TRIP] == tripped && value[CH_STATUS_PULSE_ENDED] == ended
          && value[CH_STATUS_PULSE_STOPPED] == stopped && value[CH_STATUS_PULSE_REFUSED] == refused,
          $sformatf("%s: channel %0d CH_STATUS %h, expected trip %0d ended %0d stopped %0d refused %0d", what, ch, value,
                    tripped, ended, stopped, refused));
  endtask

  task automatic ops_clear_status(input int ch);
    apb.write_ok(chan_addr(ch, REG_CH_STATUS), 32'hFFFF);
  endtask

  task automatic ops_swap(input int ch);
    longint command_clock;
    pulse_swap(ch, command_clock);
  endtask

  function automatic logic [31:0] ops_ctrl(input bit enable, input bit capture);
    return (32'(enable) << PULSE_CTRL_ENABLE) | (32'(capture) << PULSE_CTRL_CAPTURE);
  endfunction

  // Busy falls at the edge ending clock 510, so a read completing in 511 sees it clear.
  task automatic ops_wait_clear(input int ch);
    pulse_state_t st;
    longint done;
    logic [31:0] value;
    do begin
      timed_read(chan_addr(ch, REG_PULSE_STATE), value, done);
    end while (value[PULSE_STATE_BUSY] && done < 600);
    check(!value[PULSE_STATE_BUSY] && done >= 511,
          $sformatf("channel %0d clear seen done in clock %0d (busy %0b), expected from clock 511", ch, done,
                    value[PULSE_STATE_BUSY]));
  endtask

  // PLANT RECORD
  // The field of every frame (sample 8m + 7, complete after clock 4m + 3) and the beam
  // of every channel, after each rising edge as the other monitors do
  ub_beam_pulses ops_beam;
  real           ops_beam_scale[NUM_CHANNELS];
  bit            ops_monitor_on;
  real           ops_env_re[NUM_CHANNELS][longint];
  real           ops_env_im[NUM_CHANNELS][longint];
  int            ops_position[NUM_CHANNELS][longint];  // motor position in every clock 4m + 36

  task automatic ops_monitor();
    longint k;
    real re;
    real im;
    forever begin
      @(posedge clk);
      #1;
      if (!ops_monitor_on || !rst_n) continue;
      k = clock_count;
      if (ops_beam != null) begin
        for (int ch = 0; ch < NUM_CHANNELS; ch++) beam_amp[ch] = ops_beam_scale[ch] * ops_beam.level(k);
      end
      if ((k - 1) % 4 == 3) begin
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          cavity[ch].envelope(2 * (k - 1) + 1, re, im);
          ops_env_re[ch][(k-4)/4] = re;
          ops_env_im[ch][(k-4)/4] = im;
        end
      end
      if (k % 4 == 0) begin
        for (int ch = 0; ch < NUM_CHANNELS; ch++) ops_position[ch][k] = motors.position[ch];
      end
    end
  endtask

  task automatic ops_start_monitor(input real beam_amplitude);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      ops_env_re[ch].delete();
      ops_env_im[ch].delete();
      ops_position[ch].delete();
      ops_beam_scale[ch] = 1.0;
      beam_clock[ch] = 0;
      beam_amp[ch] = 0.0;
    end
    ops_beam = new(beam_amplitude, OPS_BEAM_OFFSET, OPS_BEAM_WIDTH);
    ops_monitor_on = 1'b1;
    fork
      ops_monitor();
    join_none
  endtask

  // Field error of one pulse in the window after its beam against the mean field of its
  // reference window, for the sum of the given channels. Windows are counted from S0
  // over the frames whose field sample, clock 4m + 3, lies inside them.
  function automatic void ops_pulse_stats(input int channels[$], input longint s0, output real rms, output real peak,
                                          output real peak_amp, output real peak_phase);
    real ref_re;
    real ref_im;
    real re;
    real im;
    real dev;
    real sum_sq;
    int frames;
    ref_re = 0.0;
    ref_im = 0.0;
    frames = 0;
    for (longint m = (s0 + OPS_REF_START) / 4 - 1; 4 * m + 3 < s0 + OPS_REF_END; m++) begin
      if (4 * m + 3 < s0 + OPS_REF_START) continue;
      ops_sum_field(channels, m, re, im);
      ref_re += re;
      ref_im += im;
      frames++;
    end
    ref_re /= real'(frames);
    ref_im /= real'(frames);
    sum_sq = 0.0;
    frames = 0;
    peak = 0.0;
    peak_amp = 0.0;
    peak_phase = 0.0;
    for (longint m = (s0 + OPS_ERR_START) / 4 - 1; 4 * m + 3 < s0 + OPS_ERR_END; m++) begin
      if (4 * m + 3 < s0 + OPS_ERR_START) continue;
      ops_sum_field(channels, m, re, im);
      dev = hypot(re - ref_re, im - ref_im);
      sum_sq += dev * dev;
      peak = max_real(peak, dev);
      peak_amp = max_real(peak_amp, abs_real(hypot(re, im) - hypot(ref_re, ref_im)));
      peak_phase = max_real(peak_phase,
                            abs_real($atan2(im * ref_re - re * ref_im, re * ref_re + im * ref_im)) * 180.0 / PI);
      frames++;
    end
    rms = $sqrt(sum_sq / real'(frames));
  endfunction

  function automatic void ops_sum_field(input int channels[$], input longint m, output real re, output real im);
    re = 0.0;
    im = 0.0;
    foreach (channels[j]) begin
      if (!ops_env_re[channels[j]].exists(m)) begin
        check(1'b0, $sformatf("channel %0d: no field record of frame %0d", channels[j], m));
        continue;
      end
      re += ops_env_re[channels[j]][m];
      im += ops_env_im[channels[j]][m];
    end
  endfunction

  // The beam comes at a fixed angle from the mean field of the first pulse's reference
  // window, summed over the channels given, as the model places it. The NCO's phase
  // origin against the bench carrier depends on the synthesizer commit, so the angle is
  // taken from the bench's own field.
  task automatic ops_set_beam_phase(input int channels[$], input longint s0);
    real re;
    real im;
    real ref_re;
    real ref_im;
    wait_clock(s0 + OPS_REF_END + 4);
    ref_re = 0.0;
    ref_im = 0.0;
    for (longint m = (s0 + OPS_REF_START) / 4 - 1; 4 * m + 3 < s0 + OPS_REF_END; m++) begin
      if (4 * m + 3 < s0 + OPS_REF_START) continue;
      ops_sum_field(channels, m, re, im);
      ref_re += re;
      ref_im += im;
    end
    check(clock_count < s0 + OPS_BEAM_OFFSET - 2, $sformatf("beam phase set in clock %0d, beam from %0d", clock_count,
                                                            s0 + OPS_BEAM_OFFSET));
    foreach (channels[j]) beam_phase[channels[j]] = $atan2(ref_im, ref_re) + PI + OPS_BEAM_PHASE_DEG * PI / 180.0;
  endtask

  // DAC RECORD
  // Drive magnitude of the DAC word pair loaded at edge e
  function automatic real ops_dac_drive(input int ch, input longint e);
    real re;
    real im;
    if (!dac_log[ch].exists(e)) return -1.0;
    ub_dac_model::phasor(dac_log[ch][e].s0, dac_log[ch][e].s1, LOOP_CARRIER_TURNS, 2 * e, re, im);
    return hypot(re, im) / DAC_SCALE;
  endfunction

  // Every DAC word from edge `from` to edge `to` is zero
  function automatic void ops_expect_dac_zero(input int ch, input longint from, input longint to, input string what);
    int nonzero;
    int missing;
    longint first;
    nonzero = 0;
    missing = 0;
    first = -1;
    for (longint e = from; e <= to; e++) begin
      if (!dac_log[ch].exists(e)) missing++;
      else if (dac_log[ch][e] !== '0) begin
        if (first < 0) first = e;
        nonzero++;
      end
    end
    check(nonzero == 0 && missing == 0,
          $sformatf("%s: channel %0d has %0d nonzero DAC words (first at edge %0d) and %0d missing from edge %0d to %0d",
                    what, ch, nonzero, first, missing, from, to));
  endfunction

  // First DAC edge from `from` whose word carries a drive
  function automatic longint ops_first_drive(input int ch, input longint from, input longint to);
    for (longint e = from; e <= to; e++) begin
      if (dac_log[ch].exists(e) && dac_log[ch][e] !== '0 && ops_dac_drive(ch, e) > real'(OPS_DRIVE_FLOOR)) return e;
    end
    return -1;
  endfunction

  function automatic void ops_clear_dac();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) dac_log[ch].delete();
    trip_log.delete();
    irq_log.delete();
  endfunction

  // COMMON SET-UP
  // Every channel on its own cavity under the pulsed I/Q gains, in pulsed operation
  // with the table swapped in by the first trigger. The collapse source is armed
  // from the start, because in pulsed operation its established flag is unused.
  task automatic ops_write_channel(input int ch, input logic [31:0] pulse_ctrl, input int delay);
    write_chan(ch, REG_SP_AMP, 32'(OPS_AMP[2]));
    write_chan(ch, REG_SP_PHASE, 32'(OPS_PHASE[2]));
    write_chan(ch, REG_RAMP_AMP_STEP, 32'(TRIP_RAMP_STEP));
    write_chan(ch, REG_KP_RE, 32'(OPS_KP_RE));
    write_chan(ch, REG_KP_IM, 32'(OPS_KP_IM));
    write_chan(ch, REG_KI_RE, 32'(OPS_KI_RE));
    write_chan(ch, REG_KI_IM, 32'(OPS_KI_IM));
    write_chan(ch, REG_CAV_TAP + 10'h00, 32'(LOOP_TAP_RE_0));
    write_chan(ch, REG_CAV_TAP + 10'h04, 32'(LOOP_TAP_IM_0));
    write_chan(ch, REG_CAV_TAP + 10'h08, 32'(LOOP_TAP_RE_1));
    write_chan(ch, REG_CAV_TAP + 10'h0C, 32'(LOOP_TAP_IM_1));
    write_chan(ch, REG_CAV_TAP + 10'h10, 32'(LOOP_TAP_RE_2));
    write_chan(ch, REG_CAV_TAP + 10'h14, 32'(LOOP_TAP_IM_2));
    write_chan(ch, REG_COLLAPSE_THRESHOLD, 32'(OPS_COLLAPSE_THRESHOLD));
    write_chan(ch, REG_COLLAPSE_FRAMES, 32'(OPS_COLLAPSE_FRAMES));
    write_chan(ch, REG_PULSE_DELAY, 32'(delay));
    write_chan(ch, REG_PULSE_CTRL, pulse_ctrl);
  endtask

  task automatic ops_start(input logic [31:0] pulse_ctrl);
    int frames;
    frames = 0;
    for (int k = 0; k < OPS_SEGMENTS; k++) frames += OPS_DURATION[k];
    check(frames == OPS_FRAMES, $sformatf("table of %0d frames, the budgets take %0d", frames, OPS_FRAMES));
    plant_on = 1'b1;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) cavity[ch].set_detune(OPS_DETUNE_HZ);
    start_synth(HOLD_IQ_FREQ_WORD);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) ops_write_channel(ch, pulse_ctrl, OPS_DELAY);
    commit_and_wait(commit_all_channels(), 40);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      pulse_state_t st;
      ops_wait_clear(ch);
      pulse_read_state(ch, st);
      pulse_write_table(ch, !st.active_half, ops_channel_table(), "table");
      ops_swap(ch);
      ops_expect_state(ch, PULSE_IDLE, 0, st.active_half, 1'b1, "table swap commanded");
    end
  endtask

  // Forward thresholds at a multiple of the flat-top forward amplitude of pulse p,
  // read in the middle of its flat top
  task automatic ops_forward_limits(input ops_pulse_t p);
    logic [31:0] value;
    real sum;
    wait_clock(ops_segment_start(p.s0, 2) + 160);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      sum = 0.0;
      repeat (8) begin
        read_chan(ch, REG_FWD_AMP, value);
        sum += real'(value[17:0]);
      end
      forward_settled[ch] = sum / 8.0;
      read_chan(ch, REG_CH_STATE, value);
      check(!value[CH_STATE_ESTABLISHED] && !value[CH_STATE_TRIPPED],
            $sformatf("channel %0d CH_STATE %h in the flat top, the established flag must read 0", ch, value));
      forward_threshold[ch] = int'(OPS_FORWARD_LIMIT * forward_settled[ch]);
      check(forward_settled[ch] > 5000.0, $sformatf("channel %0d flat-top forward amplitude %.0f", ch,
                                                    forward_settled[ch]));
    end
    wait_clock(p.e + 8);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) write_chan(ch, REG_FWD_THRESHOLD, 32'(forward_threshold[ch]));
    commit_and_wait(commit_all_channels(), 40);
  endtask

  // A pulse that must run whole on every channel in `channels`: no trip, pulse_ended
  // only, idle after E with the last segment's index, and a drive at the DAC from
  // S0 + 16 on. The DAC is zero before, from edge zero_from when given.
  task automatic ops_clean_pulse(input logic [MAX_CHANNELS-1:0] channels, input longint zero_from, input string what,
                                 output ops_pulse_t p);
    longint first;
    ops_trigger_at(ops_next_edge(40), p);
    wait_clock(p.e + 4);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (!channels[ch]) continue;
      ops_expect_state(ch, PULSE_IDLE, OPS_SEGMENTS - 1, -1, 1'b0, $sformatf("%s, after E", what));
      ops_expect_events(ch, 1'b0, 1'b1, 1'b0, 1'b0, what);
      ops_clear_status(ch);
      ops_expect_dac_zero(ch, zero_from >= 0 ? zero_from : p.t, p.s0 + OPS_FIRST_DRIVE - 1, what);
      first = ops_first_drive(ch, p.s0 + OPS_FIRST_DRIVE, p.e);
      check(first >= p.s0 + OPS_FIRST_DRIVE && first <= p.s0 + OPS_DRIVE_BY,
            $sformatf("%s: channel %0d first drive at edge %0d, S0 %0d", what, ch, first, p.s0));
      ops_expect_dac_zero(ch, p.e + 1, p.e + 3, $sformatf("%s, after E", what));
    end
  endtask

  // PULSE-TRIP
  localparam int OPS_BY_INTERLOCK = 0;
  localparam int OPS_BY_FORWARD = 1;
  localparam int OPS_BY_COLLAPSE = 2;
  localparam int OPS_IN_FILL = 0;
  localparam int OPS_IN_TOP = 1;
  localparam int OPS_IN_DECAY = 2;
  localparam int OPS_IN_TAIL = 3;
  localparam int OPS_IN_DELAY = 4;
  localparam int OPS_IN_IDLE = 5;
  localparam int OPS_LONG_DELAY = 40;  // frames, so that a forward trip fits in the delay

  int ops_latch;  // interlock start edge to latch edge

  function automatic string ops_source_name(input int source);
    case (source)
      OPS_BY_INTERLOCK: return "interlock";
      OPS_BY_FORWARD:   return "forward power";
      default:          return "collapse";
    endcase
  endfunction

  function automatic string ops_place_name(input int place);
    case (place)
      OPS_IN_FILL:  return "the fill";
      OPS_IN_TOP:   return "the flat top";
      OPS_IN_DECAY: return "the flagged decay";
      OPS_IN_TAIL:  return "the unflagged decay";
      OPS_IN_DELAY: return "the delay";
      default:      return "idle";
    endcase
  endfunction

  function automatic trip_cause_e ops_cause(input int source);
    case (source)
      OPS_BY_INTERLOCK: return CAUSE_INTERLOCK;
      OPS_BY_FORWARD:   return CAUSE_FORWARD;
      default:          return CAUSE_COLLAPSE;
    endcase
  endfunction

  // Clock of the fault inside the pulse, a frame boundary for the plant changes
  function automatic longint ops_fault_clock(input ops_pulse_t p, input int place, input int source);
    // A collapse run of COLLAPSE_FRAMES must complete inside the segment named.
    if (source == OPS_BY_COLLAPSE && place == OPS_IN_DECAY) return ops_segment_start(p.s0, 3) - 4 * 30;
    case (place)
      OPS_IN_FILL:  return ops_segment_start(p.s0, 0) + 4 * 20;
      OPS_IN_TOP:   return ops_segment_start(p.s0, 2) + 4 * 20;
      OPS_IN_DECAY: return ops_segment_start(p.s0, 3) + 4 * 4;
      OPS_IN_TAIL:  return ops_segment_start(p.s0, 4) + 4 * 10;
      OPS_IN_DELAY: return p.b + 4 * 8;
      default:      return p.s0;
    endcase
  endfunction

  task automatic ops_fault_on(input int source, input int ch, input longint at);
    case (source)
      OPS_BY_INTERLOCK: drop_interlock(ch, at, $urandom_range(12499, 1));
      OPS_BY_FORWARD: begin
        wait_clock(at);
        forward_tone[ch] = forward_tone_for(2.0 * real'(forward_threshold[ch]) + forward_settled[ch]);
      end
      default: remove_cavity_input(ch, (at + 3) / 4);
    endcase
  endtask

  task automatic ops_fault_off(input int source, input int ch);
    case (source)
      OPS_BY_INTERLOCK: interlocks.close_chain(ch, $urandom_range(12499, 1));
      OPS_BY_FORWARD:   forward_tone[ch] = 0.0;
      default:          adc_forced[1+2*ch] = 1'b0;
    endcase
  endtask

  task automatic ops_rearm(input int ch, input string what);
    logic [31:0] value;
    longint done;
    repeat (OPS_REARM_WAIT / 8) begin
      read_chan(ch, REG_CAV_AMP, value);
      if (int'(value[17:0]) < OPS_COLLAPSE_THRESHOLD / 8) break;
      wait_clocks(8);
    end
    repeat (40) begin
      read_chan(ch, REG_FWD_AMP, value);
      if (int'(value[17:0]) <= forward_threshold[ch] || forward_threshold[ch] == 0) break;
    end
    rearm(ch, done);
    wait_clocks(REARM_WINDOW);
    expect_tripped(ch, 1'b0, $sformatf("%s, re-armed", what));
    ops_expect_state(ch, PULSE_IDLE, -1, -1, -1, $sformatf("%s, re-armed", what));
  endtask

  // Back-to-back reads of a detector register, long enough for a collapse run
  task automatic ops_poll(input int ch, input logic [9:0] offset, input int unsigned parity);
    logic [31:0] value;
    longint done;
    poll_times.delete();
    poll_values.delete();
    align_reads(parity);
    repeat (4 * OPS_COLLAPSE_FRAMES + 40) begin
      timed_read(chan_addr(ch, offset), value, done);
      poll_times.push_back(done);
      poll_values.push_back(value);
    end
  endtask

  // One trip from a source at one place of a pulse, or in idle, on one channel.
  // The channel then waits in idle with the DAC at zero until a clean pulse.
  task automatic ops_trip_case(input int source, input int ch, input int place);
    ops_pulse_t p;
    ops_pulse_t next;
    longint fault;
    longint trip_time;
    longint readable;
    longint zero_from;
    longint stop;
    int delay;
    bit running;
    string what;
    what = $sformatf("%s trip of channel %0d in %s", ops_source_name(source), ch, ops_place_name(place));
    delay = (place == OPS_IN_DELAY) ? OPS_LONG_DELAY : OPS_DELAY;
    if (delay != OPS_DELAY) begin
      write_chan(ch, REG_PULSE_DELAY, 32'(delay));
      commit_and_wait(32'h1 << (COMMIT_CHAN_BIT + ch), 40);
    end
    for (int k = 0; k < NUM_CHANNELS; k++) ops_clear_status(k);
    ops_clear_dac();
    record_dac = 1'b1;
    running = place != OPS_IN_IDLE;
    if (running) begin
      ops_trigger_at(ops_next_edge(40), p, delay);
      fault = ops_fault_clock(p, place, source);
    end else begin
      p = ops_schedule(clock_count + 40, delay);
      fault = clock_count + 40;
    end

    // Fault and the clock from which the DAC must be zero
    if (source == OPS_BY_INTERLOCK) begin
      ops_fault_on(source, ch, fault);
      zero_from = fault + TRIP_LATENCY_LIMIT - 1;
      wait_clock(fault + 24);
      read_trip_time(ch, trip_time);
      check(trip_time == fault + ops_latch, $sformatf("%s: TRIP_TIME %0d, start edge %0d, latch %0d later", what,
                                                      trip_time, fault, ops_latch));
    end else begin
      ops_fault_on(source, ch, fault);
      ops_poll(ch, source == OPS_BY_FORWARD ? REG_FWD_AMP : REG_CAV_AMP,
               (source == OPS_BY_FORWARD ? forward_phase : cavity_phase) % 2);
      if (source == OPS_BY_FORWARD) begin
        readable = completing_clock(1'b0, forward_threshold[ch], 1, forward_phase, what);
      end else begin
        readable = completing_clock(1'b1, OPS_COLLAPSE_THRESHOLD, OPS_COLLAPSE_FRAMES, cavity_phase, what);
      end
      zero_from = readable + TRIP_LATENCY_LIMIT - 2;
      read_trip_time(ch, trip_time);
      check(trip_time > fault && trip_time <= readable + TRIP_LATENCY_LIMIT - 2,
            $sformatf("%s: TRIP_TIME %0d, condition readable in clock %0d", what, trip_time, readable));
    end
    expect_cause(ch, ops_cause(source), ops_cause(source), what);
    expect_tripped(ch, 1'b1, what);

    // The pulse stops in the first tripped clock, with the index of the segment playing there.
    stop = trip_time + 1;
    if (running) begin
      check(stop > p.t && stop <= p.e, $sformatf("%s: first tripped clock %0d outside the pulse, t %0d, E %0d", what,
                                                 stop, p.t, p.e));
      case (place)
        OPS_IN_DELAY: check(stop < p.s0, $sformatf("%s: first tripped clock %0d not before S0 %0d", what, stop, p.s0));
        OPS_IN_FILL:  check(ops_segment_at(p, stop) == 0, $sformatf("%s: stopped in segment %0d", what, ops_segment_at(p, stop)));
        OPS_IN_TOP:   check(ops_segment_at(p, stop) == 2, $sformatf("%s: stopped in segment %0d", what, ops_segment_at(p, stop)));
        OPS_IN_DECAY: check(ops_segment_at(p, stop) == 3, $sformatf("%s: stopped in segment %0d", what, ops_segment_at(p, stop)));
        default:      check(ops_segment_at(p, stop) == 4, $sformatf("%s: stopped in segment %0d", what, ops_segment_at(p, stop)));
      endcase
      wait_clock(p.e + 8);
      ops_expect_state(ch, PULSE_IDLE, place == OPS_IN_DELAY ? 0 : ops_segment_at(p, stop), -1, 1'b0, what);
      ops_expect_events(ch, 1'b1, 1'b0, 1'b1, 1'b0, what);
      for (int k = 0; k < NUM_CHANNELS; k++) begin
        if (k == ch) continue;
        ops_expect_events(k, 1'b0, 1'b1, 1'b0, 1'b0, $sformatf("%s, other channel", what));
        ops_clear_status(k);
      end
    end else begin
      wait_clocks(40);
      ops_expect_state(ch, PULSE_IDLE, -1, -1, 1'b0, what);
      ops_expect_events(ch, 1'b1, 1'b0, 1'b0, 1'b0, what);
    end
    ops_fault_off(source, ch);
    ops_rearm(ch, what);
    if (delay != OPS_DELAY) begin
      write_chan(ch, REG_PULSE_DELAY, 32'(OPS_DELAY));
      commit_and_wait(32'h1 << (COMMIT_CHAN_BIT + ch), 40);
    end
    ops_clear_status(ch);
    wait_clocks(200);
    ops_expect_state(ch, PULSE_IDLE, -1, -1, 1'b0, $sformatf("%s, idle before the next trigger", what));

    // Idle with the DAC at zero from the trip to the next pulse, which plays whole
    ops_clean_pulse(commit_all_channels() >> COMMIT_CHAN_BIT, -1, $sformatf("%s, next pulse", what), next);
    ops_expect_dac_zero(ch, zero_from, next.s0 + OPS_FIRST_DRIVE - 1, $sformatf("%s, through the re-arm", what));
    record_dac = 1'b0;
    note($sformatf("%s: TRIP_TIME %0d (fault at %0d, S0 %0d, E %0d), DAC zero from edge %0d to the next pulse's S0 %0d",
                   what, trip_time, fault, p.s0, p.e, zero_from, next.s0));
  endtask

  // A pulse that never fills: the run starts with the first flagged frame of
  // segment 0, whose detector output comes in clock S0 + 33, and completes
  // COLLAPSE_FRAMES - 1 frames later.
  task automatic ops_never_fills(input int ch);
    ops_pulse_t p;
    ops_pulse_t next;
    longint output_clock;
    longint trip_time;
    string what;
    what = $sformatf("pulse that never fills on channel %0d", ch);
    for (int k = 0; k < NUM_CHANNELS; k++) ops_clear_status(k);
    ops_clear_dac();
    record_dac = 1'b1;
    adc_force_word[1+2*ch] = '0;
    adc_forced[1+2*ch] = 1'b1;
    ops_trigger_at(ops_next_edge(40), p);
    output_clock = p.s0 - 1 + OPS_COLLAPSE_OUT + 4 * (OPS_COLLAPSE_FRAMES - 1);
    wait_clock(output_clock + 40);
    read_trip_time(ch, trip_time);
    note($sformatf("%s: S0 %0d, completing detector output in clock %0d, TRIP_TIME %0d", what, p.s0, output_clock,
                   trip_time));
    check(trip_time >= output_clock - 1 && trip_time <= output_clock + TRIP_LATENCY_LIMIT - 2,
          $sformatf("%s: TRIP_TIME %0d, the run of %0d flagged frames completes with the output of clock %0d", what,
                    trip_time, OPS_COLLAPSE_FRAMES, output_clock));
    expect_cause(ch, CAUSE_COLLAPSE, CAUSE_COLLAPSE, what);
    check(ops_segment_at(p, trip_time + 1) == 0, $sformatf("%s: stopped in segment %0d", what,
                                                           ops_segment_at(p, trip_time + 1)));
    ops_expect_dac_zero(ch, trip_time + 1, trip_time + 40, what);
    wait_clock(p.e + 8);
    ops_expect_state(ch, PULSE_IDLE, 0, -1, 1'b0, what);
    ops_expect_events(ch, 1'b1, 1'b0, 1'b1, 1'b0, what);
    adc_forced[1+2*ch] = 1'b0;
    ops_rearm(ch, what);
    ops_clear_status(ch);
    ops_clean_pulse(commit_all_channels() >> COMMIT_CHAN_BIT, -1, $sformatf("%s, next pulse", what), next);
    ops_expect_dac_zero(ch, trip_time + 1, next.s0 + OPS_FIRST_DRIVE - 1, $sformatf("%s, through the re-arm", what));
    record_dac = 1'b0;
  endtask

  // Collapse late in the flagged decay: the run completes in the unflagged decay.
  task automatic ops_collapse_late(input int ch);
    ops_pulse_t p;
    ops_pulse_t next;
    longint fault;
    longint readable;
    longint trip_time;
    string what;
    what = $sformatf("collapse late in the flagged decay of channel %0d", ch);
    for (int k = 0; k < NUM_CHANNELS; k++) ops_clear_status(k);
    ops_clear_dac();
    record_dac = 1'b1;
    ops_trigger_at(ops_next_edge(40), p);
    fault = ops_segment_start(p.s0, 4) - 4 * 4;
    remove_cavity_input(ch, fault / 4);
    ops_poll(ch, REG_CAV_AMP, cavity_phase % 2);
    readable = completing_clock(1'b1, OPS_COLLAPSE_THRESHOLD, OPS_COLLAPSE_FRAMES, cavity_phase, what);
    wait_clock(p.e + 8);
    read_trip_time(ch, trip_time);
    note($sformatf("%s: input removed from clock %0d, unflagged decay from %0d, TRIP_TIME %0d, E %0d", what, fault,
                   ops_segment_start(p.s0, 4), trip_time, p.e));
    check(trip_time > ops_segment_start(p.s0, 4) + 4 * 8 && trip_time <= readable + TRIP_LATENCY_LIMIT - 2,
          $sformatf("%s: TRIP_TIME %0d, condition readable in clock %0d", what, trip_time, readable));
    expect_cause(ch, CAUSE_COLLAPSE, CAUSE_COLLAPSE, what);
    check(ops_segment_at(p, trip_time + 1) == 4, $sformatf("%s: stopped in segment %0d", what,
                                                           ops_segment_at(p, trip_time + 1)));
    ops_expect_state(ch, PULSE_IDLE, 4, -1, 1'b0, what);
    ops_expect_events(ch, 1'b1, 1'b0, 1'b1, 1'b0, what);
    adc_forced[1+2*ch] = 1'b0;
    ops_rearm(ch, what);
    ops_clear_status(ch);
    ops_clean_pulse(commit_all_channels() >> COMMIT_CHAN_BIT, -1, $sformatf("%s, next pulse", what), next);
    ops_expect_dac_zero(ch, trip_time + TRIP_LATENCY_LIMIT, next.s0 + OPS_FIRST_DRIVE - 1,
                        $sformatf("%s, through the re-arm", what));
    record_dac = 1'b0;
  endtask

  // No collapse run starts in idle or in the delay, where no segment flags a
  // frame, however long the detector reads below the threshold.
  task automatic ops_collapse_unflagged(input int ch);
    ops_pulse_t p;
    ops_pulse_t next;
    string what;
    what = $sformatf("cavity input of channel %0d removed in idle and in the delay", ch);
    for (int k = 0; k < NUM_CHANNELS; k++) ops_clear_status(k);
    remove_cavity_input(ch, (clock_count + 8) / 4);
    wait_clocks(4 * 3 * OPS_COLLAPSE_FRAMES);
    expect_tripped(ch, 1'b0, $sformatf("%s, idle", what));
    write_chan(ch, REG_PULSE_DELAY, 32'(OPS_LONG_DELAY));
    commit_and_wait(32'h1 << (COMMIT_CHAN_BIT + ch), 40);
    ops_trigger_at(ops_next_edge(40), p, OPS_LONG_DELAY);
    wait_clock(p.s0 - 8);
    expect_tripped(ch, 1'b0, $sformatf("%s, end of the delay", what));
    adc_forced[1+2*ch] = 1'b0;
    wait_clock(p.e + 8);
    expect_tripped(ch, 1'b0, $sformatf("%s, pulse after it", what));
    ops_expect_events(ch, 1'b0, 1'b1, 1'b0, 1'b0, what);
    write_chan(ch, REG_PULSE_DELAY, 32'(OPS_DELAY));
    commit_and_wait(32'h1 << (COMMIT_CHAN_BIT + ch), 40);
    for (int k = 0; k < NUM_CHANNELS; k++) ops_clear_status(k);
  endtask

  // LEAVING PULSED OPERATION
  // Ramped amplitude after the step at edge `last` of pulse p, zero before S0. The step at
  // edge 4n + 3 moves it towards the target of the segment playing in clock 4n + 1
  // by at most that segment's step.
  function automatic int ops_ramp_amp(input ops_pulse_t p, input longint last);
    int amp;
    int move;
    int k;
    amp = 0;
    for (longint e = p.s0 + 2; e <= last; e += FRAME_CLOCKS) begin
      k = ops_segment_at(p, e - 2);
      if (k < 0) continue;
      move = OPS_AMP[k] - amp;
      if (OPS_AMP_STEP[k] != 0 && move > OPS_AMP_STEP[k]) move = OPS_AMP_STEP[k];
      if (OPS_AMP_STEP[k] != 0 && move < -OPS_AMP_STEP[k]) move = -OPS_AMP_STEP[k];
      amp += move;
    end
    return amp;
  endfunction

  // The CW loop starts from zero field or from the field of a fill, a flat top or a
  // decay. Its ramp keeps the value of the last segment step before the landing
  // (zero from idle) and climbs by RAMP_AMP_STEP at edges landing + 3 + 4k. The
  // established flag may be set first by the detector output of the second clock
  // after the step that brings the ramp to SP_AMP, so it reads clear up to that
  // clock and set from a frame and a clock later. Until then no collapse run
  // counts, whatever the field does. The channel then goes back to pulsed operation.
  task automatic ops_leave(input int ch, input int place);
    ops_pulse_t p;
    logic [31:0] value;
    logic [31:0] field;
    logic [31:0] cause;
    longint boundary;
    longint settled;
    longint first_set;
    longint done;
    longint shown;
    longint last_clear;
    longint below_at;
    int ramp;
    int steps;
    int early;
    int late;
    int tripped;
    int field_above;
    int field_at_set;
    int field_min;
    string what;
    what = $sformatf("channel %0d leaves pulsed operation %s", ch,
                     place == OPS_IN_IDLE ? "from idle" : {"in ", ops_place_name(place)});
    ops_clear_status(ch);
    write_chan(ch, REG_PULSE_CTRL, ops_ctrl(1'b0, 1'b0));
    if (place == OPS_IN_IDLE) begin
      boundary = ((clock_count + 40) / SLOT_CLOCKS + 1) * SLOT_CLOCKS;
    end else begin
      ops_trigger_at(ops_next_edge(40), p);
      case (place)
        OPS_IN_FILL:  boundary = ops_segment_start(p.s0, 0) + 4 * 4;
        OPS_IN_TOP:   boundary = ops_segment_start(p.s0, 2) + 4 * 20;
        OPS_IN_DECAY: boundary = ops_segment_start(p.s0, 3) + 4 * 4;
        default:      boundary = ops_segment_start(p.s0, 4) + 4 * 12;
      endcase
      boundary = (boundary / SLOT_CLOCKS + 1) * SLOT_CLOCKS;
      check(boundary > p.s0 && boundary < p.e, $sformatf("%s: landing at clock %0d inside the pulse", what, boundary));
    end

    // Expected clocks of the established flag from the ramp
    ramp = (place == OPS_IN_IDLE) ? 0 : ops_ramp_amp(p, boundary - 1);
    steps = (OPS_AMP[2] - ramp + TRIP_RAMP_STEP - 1) / TRIP_RAMP_STEP;
    settled = boundary - 1 + FRAME_CLOCKS * steps;
    first_set = settled + 2;

    // CH_STATE and CAV_AMP read in turn from the landing until the flag must be set
    commit_at(32'h1 << (COMMIT_CHAN_BIT + ch), boundary);
    shown = -1;
    last_clear = -1;
    below_at = -1;
    early = 0;
    late = 0;
    tripped = 0;
    field_above = -1;
    field_at_set = -1;
    field_min = 1 << 18;
    done = clock_count;
    while (done < first_set + 4 * FRAME_CLOCKS) begin
      timed_read(chan_addr(ch, REG_CH_STATE), value, done);
      if (value[CH_STATE_TRIPPED]) tripped++;
      if (value[CH_STATE_ESTABLISHED] && done <= first_set) early++;
      if (!value[CH_STATE_ESTABLISHED] && done > first_set + FRAME_CLOCKS) late++;
      if (value[CH_STATE_ESTABLISHED] && shown < 0) shown = done;
      if (!value[CH_STATE_ESTABLISHED]) last_clear = done;
      timed_read(chan_addr(ch, REG_CAV_AMP), field, done);
      if (done < boundary) continue;
      if (field_above < 0) field_above = int'(field[17:0] > OPS_COLLAPSE_THRESHOLD);
      if (done <= settled && int'(field[17:0]) < field_min) field_min = int'(field[17:0]);
      if (done <= settled && field[17:0] < OPS_COLLAPSE_THRESHOLD && below_at < 0) below_at = done;
      if (done >= first_set && field_at_set < 0) field_at_set = int'(field[17:0]);
    end
    note($sformatf("%s: landing in clock %0d, ramp %0d, at SP_AMP %0d after edge %0d; established first read in clock %0d, last read clear in %0d; field %0s the threshold at the landing, %0s, %0d when it settled",
                   what, boundary, ramp, OPS_AMP[2], settled, shown, last_clear,
                   field_above == 1 ? "above" : "not above",
                   field_min == 1 << 18 ? "settled at the landing"
                   : $sformatf("lowest %0d while the ramp climbed%s", field_min,
                               below_at >= 0 ? $sformatf(", below it from clock %0d", below_at) : ""),
                   field_at_set));
    if (place == OPS_IN_TAIL) begin
      check(field_above == 1 && below_at >= 0,
            $sformatf("%s: the field must fall through the threshold while the ramp climbs", what));
    end
    check(tripped == 0, $sformatf("%s: %0d CH_STATE reads show a trip", what, tripped));
    check(early == 0, $sformatf("%s: %0d reads show the established flag before the detector output of clock %0d",
                                what, early, first_set));
    check(field_at_set > OPS_COLLAPSE_THRESHOLD,
          $sformatf("%s: field %0d when the ramp settled, threshold %0d", what, field_at_set, OPS_COLLAPSE_THRESHOLD));
    check(late == 0 && shown > first_set,
          $sformatf("%s: established first read in clock %0d, %0d reads clear after clock %0d", what, shown, late,
                    first_set + FRAME_CLOCKS));
    ops_expect_state(ch, PULSE_IDLE, -1, -1, 1'b0, what);
    ops_expect_events(ch, 1'b0, 1'b0, place != OPS_IN_IDLE, 1'b0, what);

    // CW runs on at the setpoint without a trip
    wait_clock(boundary + 3000);
    read_chan(ch, REG_TRIP_CAUSE, cause);
    expect_tripped(ch, 1'b0, $sformatf("%s, CW, TRIP_CAUSE %h", what, cause));
    read_chan(ch, REG_CAV_AMP, field);
    check(real'(field[17:0]) > 0.95 * real'(OPS_AMP[2]) && real'(field[17:0]) < 1.05 * real'(OPS_AMP[2]),
          $sformatf("%s: CW field %0d, setpoint %0d", what, field[17:0], OPS_AMP[2]));
    read_chan(ch, REG_CH_STATE, value);
    check(value[CH_STATE_ESTABLISHED] && !value[CH_STATE_TRIPPED], $sformatf("%s: CH_STATE %h in CW", what, value));

    // Back to pulsed operation: the loop is held and the field decays without a trip.
    write_chan(ch, REG_PULSE_CTRL, ops_ctrl(1'b1, 1'b0));
    commit_and_wait(32'h1 << (COMMIT_CHAN_BIT + ch), 40);
    wait_clocks(OPS_REARM_WAIT + 4 * 3 * OPS_COLLAPSE_FRAMES);
    expect_tripped(ch, 1'b0, $sformatf("%s, back in pulsed operation", what));
    read_chan(ch, REG_CH_STATE, value);
    check(!value[CH_STATE_ESTABLISHED], $sformatf("%s: CH_STATE %h shows the established flag in pulsed operation",
                                                  what, value));
    for (int k = 0; k < NUM_CHANNELS; k++) ops_clear_status(k);
  endtask

  // MEETING CASES
  // Trigger in the trip clock: accepted with its swap and count, stopped in the
  // next clock. A trigger while tripped is refused and leaves the swap pending.
  task automatic ops_meet_trip(input int ch);
    ops_pulse_t p;
    ops_pulse_t next;
    pulse_state_t state_before;
    pulse_state_t state_after;
    longint count_before;
    longint count_after;
    longint start;
    longint trip_time;
    string what;
    what = $sformatf("trigger in the trip clock of channel %0d", ch);
    for (int k = 0; k < NUM_CHANNELS; k++) ops_clear_status(k);
    pulse_read_state(ch, state_before);
    ops_write_shadow(ch, ops_channel_table(), what);
    ops_swap(ch);
    ops_read_count(ch, count_before);
    ops_clear_dac();
    record_dac = 1'b1;
    p = ops_schedule(ops_next_edge(60) + OPS_INPUT_TO_ACCEPT, OPS_DELAY);
    start = p.t - ops_latch;
    fork
      ops_trigger_at(p.s, p);
      drop_interlock(ch, start, $urandom_range(12499, 1));
    join
    wait_clock(p.e + 8);
    read_trip_time(ch, trip_time);
    ops_read_count(ch, count_after);
    pulse_read_state(ch, state_after);
    note($sformatf("%s: trip clock %0d, trigger accepted in clock %0d, PULSE_COUNT %0d to %0d, half %0d to %0d",
                   what, trip_time, p.t, count_before, count_after, state_before.active_half, state_after.active_half));
    check(trip_time == p.t, $sformatf("%s: TRIP_TIME %0d, accepting clock %0d", what, trip_time, p.t));
    check(count_after == count_before + 1, $sformatf("%s: PULSE_COUNT %0d after %0d", what, count_after, count_before));
    check(state_after.active_half != state_before.active_half && !state_after.pending && state_after.valid && state_after.state == PULSE_IDLE
          && state_after.segment == 0, $sformatf("%s: swap not applied or pulse not idle", what));
    ops_expect_events(ch, 1'b1, 1'b0, 1'b1, 1'b0, what);
    ops_expect_dac_zero(ch, p.t, p.e + 4, what);

    // Refused while tripped, the swap left pending
    ops_write_shadow(ch, ops_channel_table(), what);
    ops_swap(ch);
    ops_clear_status(ch);
    ops_trigger_at(ops_next_edge(40), next);
    wait_clock(next.e + 8);
    ops_read_count(ch, count_before);
    check(count_before == count_after, $sformatf("trigger while tripped: PULSE_COUNT %0d, was %0d", count_before,
                                                 count_after));
    ops_expect_state(ch, PULSE_IDLE, 0, state_after.active_half, 1'b1, "trigger while tripped");
    ops_expect_events(ch, 1'b0, 1'b0, 1'b0, 1'b1, "trigger while tripped");
    expect_tripped(ch, 1'b1, "trigger while tripped");
    interlocks.close_chain(ch, $urandom_range(12499, 1));
    ops_rearm(ch, what);
    ops_clear_status(ch);
    ops_clean_pulse(commit_all_channels() >> COMMIT_CHAN_BIT, -1, $sformatf("%s, next pulse", what), next);
    ops_expect_state(ch, PULSE_IDLE, OPS_SEGMENTS - 1, state_before.active_half, 1'b0, "swap applied by the next pulse");
    record_dac = 1'b0;
  endtask

  // Trip first seen in the last clock of segment 1, in the first clock of segment 2
  // and in clock E.
  task automatic ops_meet_segment(input int ch, input int first_seen);
    ops_pulse_t p;
    ops_pulse_t next;
    longint seen;
    longint trip_time;
    int segment;
    bit at_end;
    string what;
    for (int k = 0; k < NUM_CHANNELS; k++) ops_clear_status(k);
    ops_trigger_at(ops_next_edge(60), p);
    case (first_seen)
      0: seen = ops_segment_start(p.s0, 2) - 1;
      1: seen = ops_segment_start(p.s0, 2);
      default: seen = p.e;
    endcase
    at_end = seen == p.e;
    segment = ops_segment_at(p, seen);
    what = $sformatf("trip first seen in clock %0d of channel %0d, segment %0d starting in %0d", seen, ch, segment,
                     ops_segment_start(p.s0, segment));
    drop_interlock(ch, seen - 1 - ops_latch, $urandom_range(12499, 1));
    wait_clock(p.e + 8);
    read_trip_time(ch, trip_time);
    check(trip_time == seen - 1, $sformatf("%s: TRIP_TIME %0d", what, trip_time));
    ops_expect_state(ch, PULSE_IDLE, segment, -1, 1'b0, what);
    ops_expect_events(ch, 1'b1, 1'b0, 1'b1, 1'b0, what);
    note($sformatf("%s: PULSE_STATE segment %0d, pulse_stopped%s", what, segment, at_end ? " without pulse_ended" : ""));
    interlocks.close_chain(ch, $urandom_range(12499, 1));
    ops_rearm(ch, what);
    for (int k = 0; k < NUM_CHANNELS; k++) ops_clear_status(k);
  endtask

  // Trigger in the copy clock of a commit that clears PULSE_CTRL.enable, and of one
  // that changes PULSE_DELAY: both decided with the bank before the copy.
  task automatic ops_meet_commit(input int ch, input bit clear_enable);
    ops_pulse_t p;
    ops_pulse_t next;
    pulse_state_t st;
    logic [31:0] value;
    longint boundary;
    longint count_before;
    longint count_after;
    longint done;
    string what;
    what = clear_enable ? $sformatf("trigger in the copy clock of a commit clearing enable on channel %0d", ch)
                        : $sformatf("trigger in the copy clock of a commit of PULSE_DELAY %0d on channel %0d",
                                    OPS_LONG_DELAY, ch);
    for (int k = 0; k < NUM_CHANNELS; k++) ops_clear_status(k);
    ops_read_count(ch, count_before);
    if (clear_enable) write_chan(ch, REG_PULSE_CTRL, ops_ctrl(1'b0, 1'b0));
    else write_chan(ch, REG_PULSE_DELAY, 32'(OPS_LONG_DELAY));
    boundary = ((clock_count + 60) / SLOT_CLOCKS + 1) * SLOT_CLOCKS;
    p = ops_schedule(boundary - 1, OPS_DELAY);
    fork
      ops_trigger_at(p.s, p);
      commit_at(32'h1 << (COMMIT_CHAN_BIT + ch), boundary);
    join
    if (clear_enable) begin
      wait_clocks(40);
      ops_read_count(ch, count_after);
      check(count_after == count_before + 1, $sformatf("%s: PULSE_COUNT %0d after %0d", what, count_after,
                                                       count_before));
      ops_expect_state(ch, PULSE_IDLE, 0, -1, 1'b0, what);
      ops_expect_events(ch, 1'b0, 1'b0, 1'b1, 1'b0, what);
      wait_clock(boundary + 2000);
      read_chan(ch, REG_CAV_AMP, value);
      expect_tripped(ch, 1'b0, $sformatf("%s, CW", what));
      check(real'(value[17:0]) > 0.9 * real'(OPS_AMP[2]), $sformatf("%s: CW field %0d after the stop", what,
                                                                  value[17:0]));
      write_chan(ch, REG_PULSE_CTRL, ops_ctrl(1'b1, 1'b0));
      commit_and_wait(32'h1 << (COMMIT_CHAN_BIT + ch), 40);
      wait_clocks(OPS_REARM_WAIT);
      note($sformatf("%s: accepted in clock %0d and stopped, CW field %0d", what, p.t, value[17:0]));
    end else begin
      // The old delay holds for this pulse, the new one from the next trigger.
      timed_read(chan_addr(ch, REG_PULSE_STATE), value, done);
      while (done < p.s0 + 2) timed_read(chan_addr(ch, REG_PULSE_STATE), value, done);
      check(value[PULSE_STATE_LSB+:PULSE_STATE_W] == PULSE_SEGMENT,
            $sformatf("%s: PULSE_STATE %h in clock %0d, S0 with the old delay %0d", what, value, done, p.s0));
      wait_clock(p.e + 8);
      ops_expect_events(ch, 1'b0, 1'b1, 1'b0, 1'b0, what);
      ops_clear_status(ch);
      ops_trigger_at(ops_next_edge(40), next, OPS_LONG_DELAY);
      timed_read(chan_addr(ch, REG_PULSE_STATE), value, done);
      while (done < next.s0 - 8) timed_read(chan_addr(ch, REG_PULSE_STATE), value, done);
      check(value[PULSE_STATE_LSB+:PULSE_STATE_W] == PULSE_DELAY,
            $sformatf("%s: PULSE_STATE %h in clock %0d before S0 %0d of the new delay", what, value, done, next.s0));
      while (done < next.s0 + 2) timed_read(chan_addr(ch, REG_PULSE_STATE), value, done);
      check(value[PULSE_STATE_LSB+:PULSE_STATE_W] == PULSE_SEGMENT,
            $sformatf("%s: PULSE_STATE %h in clock %0d after S0 %0d of the new delay", what, value, done, next.s0));
      wait_clock(next.e + 8);
      write_chan(ch, REG_PULSE_DELAY, 32'(OPS_DELAY));
      commit_and_wait(32'h1 << (COMMIT_CHAN_BIT + ch), 40);
      note($sformatf("%s: S0 in clocks %0d and then %0d", what, p.s0, next.s0));
    end
    for (int k = 0; k < NUM_CHANNELS; k++) ops_clear_status(k);
  endtask

  // Trigger in the command clock of a swap command, with no swap pending (the
  // pulse plays the active half and the command pends) and with one pending (the
  // trigger swaps and the command has no effect)
  task automatic ops_meet_swap(input int ch, input bit pending);
    ops_pulse_t p;
    pulse_state_t state_before;
    pulse_state_t state_after;
    longint w;
    string what;
    what = $sformatf("trigger in the command clock of a swap command on channel %0d, %s", ch,
                     pending ? "swap pending" : "no swap pending");
    for (int k = 0; k < NUM_CHANNELS; k++) ops_clear_status(k);
    pulse_read_state(ch, state_before);
    if (pending) begin
      ops_write_shadow(ch, ops_channel_table(), what);
      ops_swap(ch);
      pulse_read_state(ch, state_before);
    end
    w = ops_next_edge(60) + 1;
    p = ops_schedule(w + 1, OPS_DELAY);
    fork
      ops_trigger_at(p.s, p);
      ops_write_at(chan_addr(ch, REG_PULSE_CMD), 32'h1 << PULSE_CMD_SWAP, w, what);
    join
    pulse_read_state(ch, state_after);
    check(state_after.state == PULSE_DELAY || state_after.state == PULSE_SEGMENT, $sformatf("%s: pulse not accepted", what));
    check(state_after.active_half == (pending ? !state_before.active_half : state_before.active_half) && state_after.pending == !pending,
          $sformatf("%s: active half %0d to %0d, pending %0d after", what, state_before.active_half, state_after.active_half,
                    state_after.pending));
    wait_clock(p.e + 8);
    ops_expect_events(ch, 1'b0, 1'b1, 1'b0, 1'b0, what);
    note($sformatf("%s: command clock %0d, trigger accepted in clock %0d, half %0d to %0d, pending %0d", what, w + 1,
                   p.t, state_before.active_half, state_after.active_half, state_after.pending));
    for (int k = 0; k < NUM_CHANNELS; k++) ops_clear_status(k);
  endtask

  // Trigger accepted in the first clock of the access phase of a landing write
  task automatic ops_meet_write(input int ch);
    pulse_table_t segments;
    pulse_segment_t segment;
    ops_pulse_t p;
    pulse_state_t state_before;
    pulse_state_t state_after;
    logic [31:0] rdata;
    bit err;
    int unsigned waits;
    longint done;
    longint a;
    bit half;
    string what;
    what = $sformatf("trigger in the first access clock of a landing write on channel %0d", ch);
    for (int k = 0; k < NUM_CHANNELS; k++) ops_clear_status(k);
    pulse_read_state(ch, state_before);
    half = !state_before.active_half;
    segments = ops_channel_table();
    segment = segments[3];
    segment.target.amp = segment.target.amp / 2;
    for (int word = 0; word < 3; word++) pulse_write_word(ch, half, 3, word, pulse_host_word(segment, word), what);

    // A transfer started in the first half of clock a - 1 sets up there and has its
    // first access clock in a.
    a = ops_next_edge(60) + 1;
    p = ops_schedule(a, OPS_DELAY);
    fork
      ops_trigger_at(p.s, p);
      begin
        ops_wait_setup(a, what);
        pulse_window_transfer(1'b1, ch, half, 3, 3, pulse_host_word(segment, 3), rdata, err, waits, done);
        check(!err && waits == PULSE_TABLE_WAIT_STATES && done == a + PULSE_TABLE_WAIT_STATES,
              $sformatf("%s: write error %0b after %0d wait states, completed in clock %0d, planned access from %0d",
                        what, err, waits, done, a));
      end
    join
    pulse_read_state(ch, state_after);
    check(state_after.active_half == state_before.active_half && !state_after.pending
          && (state_after.state == PULSE_DELAY || state_after.state == PULSE_SEGMENT),
          $sformatf("%s: PULSE_STATE half %0d pending %0d state %0d", what, state_after.active_half, state_after.pending, state_after.state));
    pulse_expect_segment(ch, half, 3, segment, what);
    wait_clock(p.e + 8);
    ops_expect_events(ch, 1'b0, 1'b1, 1'b0, 1'b0, what);
    note($sformatf("%s: access from clock %0d, trigger accepted in clock %0d, segment landed in half %0d", what, a, p.t,
                   half));
    pulse_write_segment(ch, half, 3, segments[3], what);
    for (int k = 0; k < NUM_CHANNELS; k++) ops_clear_status(k);
  endtask

  // Trigger in clock E, refused while the pulse ends, and in clock E + 1, accepted
  task automatic ops_meet_end(input int ch);
    ops_pulse_t p;
    ops_pulse_t next;
    longint count_before;
    longint count_after;
    longint w;
    string what;
    what = $sformatf("triggers in clocks E and E + 1 on channel %0d", ch);
    for (int k = 0; k < NUM_CHANNELS; k++) ops_clear_status(k);
    ops_trigger_at(ops_next_edge(40), p);
    wait_clock(p.s0);
    ops_read_count(ch, count_before);
    next = ops_schedule(p.e + 1, OPS_DELAY);
    w = p.e + 1 - OPS_SOFT_TO_ACCEPT;
    fork
      ff_trigger_pulse(p.e - OPS_INPUT_TO_ACCEPT, 1);
      ops_write_at(global_addr(REG_FF_TRIGGER), 32'h1 << FF_TRIGGER_BIT, w, what);
    join
    wait_clock(next.t + 2);
    ops_expect_state(ch, PULSE_DELAY, 0, -1, 1'b0, $sformatf("%s, second pulse", what));
    ops_read_count(ch, count_after);
    ops_expect_events(ch, 1'b0, 1'b1, 1'b0, 1'b1, what);
    check(count_after == count_before + 1, $sformatf("%s: PULSE_COUNT %0d after %0d", what, count_after, count_before));
    ops_clear_status(ch);
    wait_clock(next.e + 8);
    ops_expect_events(ch, 1'b0, 1'b1, 1'b0, 1'b0, $sformatf("%s, second pulse", what));
    note($sformatf("%s: E %0d, refused and then accepted in clock %0d", what, p.e, next.t));
    for (int k = 0; k < NUM_CHANNELS; k++) ops_clear_status(k);
  endtask

  // Triggers in clock 510, the last busy clock, and 511, with the bank and a swap
  // command written during the clear. The swap brings in half 1 as the clear left
  // it, so segment 0 reads a zero duration and the pulse ends at S0 - 1.
  task automatic ops_meet_clear();
    ops_pulse_t p;
    pulse_state_t st;
    longint count;
    string what;
    what = "triggers in clocks 510 and 511";
    check(clock_count < 300, $sformatf("%s: set-up starts in clock %0d", what, clock_count));
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      write_chan(ch, REG_PULSE_CTRL, ops_ctrl(1'b1, 1'b0));
      write_chan(ch, REG_PULSE_DELAY, 32'(OPS_DELAY));
    end
    commit_and_wait(commit_all_channels(), 40);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) ops_swap(ch);
    fork
      ff_trigger_pulse(510 - OPS_INPUT_TO_ACCEPT, 1);
      ops_write_at(global_addr(REG_FF_TRIGGER), 32'h1 << FF_TRIGGER_BIT, 511 - OPS_SOFT_TO_ACCEPT, what);
    join
    p = ops_schedule(511, OPS_DELAY);
    wait_clock(p.s0 + 8);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      ops_read_count(ch, count);
      pulse_read_state(ch, st);
      check(count == 1 && st.state == PULSE_IDLE && st.active_half && st.valid && !st.pending && st.segment == 0,
            $sformatf("%s: channel %0d PULSE_COUNT %0d, state %0d half %0d valid %0d pending %0d segment %0d", what, ch,
                      count, st.state, st.active_half, st.valid, st.pending, st.segment));
      ops_expect_events(ch, 1'b0, 1'b1, 1'b0, 1'b1, what);
      ops_clear_status(ch);
    end
    note($sformatf("%s: refused in 510, accepted in 511, segment 0 of the cleared half ends the pulse before S0 %0d",
                   what, p.s0));
  endtask

  task automatic test_pulse_trip();
    ops_pulse_t p;
    int sources[3];
    ops_meet_clear();
    ops_start(ops_ctrl(1'b1, 1'b0));
    ops_trigger_at(ops_next_edge(40), p);
    ops_forward_limits(p);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      expect_read(chan_addr(ch, REG_TRIP_CAUSE), 32'h0, "TRIP_CAUSE before any trip");
      ops_expect_events(ch, 1'b0, 1'b1, 1'b0, 1'b0, "first pulse");
      ops_clear_status(ch);
    end
    readable_phase(0, REG_CAV_AMP, cavity_phase);
    readable_phase(0, REG_FWD_AMP, forward_phase);
    measure_latch(0, ops_latch);
    for (int ch = 1; ch < NUM_CHANNELS; ch++) begin
      int offset;
      measure_latch(ch, offset);
      check(offset == ops_latch, $sformatf("channel %0d latch offset %0d, channel 0 %0d", ch, offset, ops_latch));
    end

    // Every source at every place, the collapse source only where a flag can start its run
    sources = '{OPS_BY_INTERLOCK, OPS_BY_FORWARD, OPS_BY_COLLAPSE};
    foreach (sources[j]) begin
      for (int place = OPS_IN_FILL; place <= OPS_IN_IDLE; place++) begin
        if (sources[j] == OPS_BY_COLLAPSE && place != OPS_IN_TOP && place != OPS_IN_DECAY) continue;
        ops_trip_case(sources[j], (j + place) % NUM_CHANNELS, place);
      end
    end
    ops_never_fills(1 % NUM_CHANNELS);
    ops_collapse_late(2 % NUM_CHANNELS);
    ops_collapse_unflagged(0);

    // Where requests meet
    ops_meet_trip(0);
    for (int seen = 0; seen < 3; seen++) ops_meet_segment(NUM_CHANNELS - 1, seen);
    ops_meet_commit(0, 1'b0);
    ops_meet_commit(1 % NUM_CHANNELS, 1'b1);
    ops_meet_swap(0, 1'b1);
    ops_meet_swap(0, 1'b0);
    ops_meet_write(2 % NUM_CHANNELS);
    ops_meet_end(0);

    // Leaving pulsed operation and starting CW
    ops_leave(0, OPS_IN_IDLE);
    ops_leave(1 % NUM_CHANNELS, OPS_IN_FILL);
    ops_leave(2 % NUM_CHANNELS, OPS_IN_DECAY);
    ops_leave(0, OPS_IN_TAIL);
    ops_leave(1 % NUM_CHANNELS, OPS_IN_TOP);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) expect_tripped(ch, 1'b0, "end of the test");
  endtask

  // PULSE-FF
  // Every channel learns its table over pulses with a beam on the flat top, as in
  // the CW learning test. Each feedforward pulse takes the trigger of its RF pulse.
  function automatic ff_bank_t ops_ff_bank();
    ff_bank_t bank;
    bank = ff_bank_reset();
    bank.enable = 1'b1;
    bank.learn = 1'b1;
    bank.entry_log2 = 3'(OPS_FF_ENTRY_LOG2);
    bank.length = 11'(OPS_FF_LENGTH);
    bank.delay = 16'(OPS_FF_DELAY);
    bank.advance = 6'(OPS_FF_ADVANCE);
    bank.gain_re = 16'(OPS_FF_GAIN_RE);
    bank.gain_im = 16'(OPS_FF_GAIN_IM);
    bank.limit = 17'h1_FFFF;
    return bank;
  endfunction

  task automatic test_pulse_ff();
    ops_pulse_t pulses[OPS_FF_PULSES];
    ops_pulse_t p;
    ops_pulse_t late;
    int channels[$];
    real rms[OPS_FF_PULSES];
    real peak[OPS_FF_PULSES];
    real peak_amp[OPS_FF_PULSES];
    real peak_phase[OPS_FF_PULSES];
    logic [31:0] value;
    logic [31:0] state_before;
    logic [31:0] state_after;
    pulse_table_t short_table;
    int last;

    ops_start_monitor(OPS_FF_BEAM_AMP);
    ops_start(ops_ctrl(1'b1, 1'b0));
    ff_setup(commit_all_channels() >> COMMIT_CHAN_BIT, ops_ff_bank());
    for (int ch = 0; ch < NUM_CHANNELS; ch++) ff_wait_idle(ch, 4 * FF_CLEAR_FRAMES);
    check(clock_count + 8 < OPS_FF_EDGES[0], $sformatf("set-up ran to clock %0d, first edge %0d", clock_count,
                                                       OPS_FF_EDGES[0]));
    for (int j = 0; j < OPS_FF_PULSES; j++) begin
      ops_trigger_at(OPS_FF_EDGES[j], pulses[j]);
      ops_beam.add(pulses[j].s0);
      if (j == 0) begin
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          channels = '{ch};
          ops_set_beam_phase(channels, pulses[0].s0);
        end
      end
      wait_clock(OPS_FF_EDGES[j] + 8);
    end
    wait_clock(OPS_FF_END_CLOCK);

    last = OPS_FF_PULSES - 1;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      channels = '{ch};
      for (int j = 0; j < OPS_FF_PULSES; j++) begin
        ops_pulse_stats(channels, pulses[j].s0, rms[j], peak[j], peak_amp[j], peak_phase[j]);
        check(abs_real(rms[j] - OPS_FF_RMS[j]) <= OPS_TOLERANCE * max_real(OPS_FF_RMS[j], OPS_FF_FLOOR[j]),
              $sformatf("channel %0d pulse %0d rms error %.1f, model %.1f, floor %.1f", ch, j + 1, rms[j], OPS_FF_RMS[j],
                        OPS_FF_FLOOR[j]));
      end
      note($sformatf({"pulse-ff channel %0d: rms %.0f, %.0f, %.0f and %.0f over pulses 1, 5, 10 and %0d (model %.0f to %.0f), ",
                      "peak amplitude %.1f to %.1f, peak phase %.3f to %.3f deg"},
                     ch, rms[0], rms[4], rms[9], rms[last], last + 1, OPS_FF_RMS[0], OPS_FF_RMS[last], peak_amp[0],
                     peak_amp[last], peak_phase[0], peak_phase[last]));
      check(peak_amp[last] <= OPS_FF_PEAK_RATIO * peak_amp[0],
            $sformatf("channel %0d peak amplitude error %.2f of the first pulse's (model %.2f)", ch,
                      peak_amp[last] / peak_amp[0], OPS_FF_PEAK_AMP[last] / OPS_FF_PEAK_AMP[0]));
      check(peak_phase[last] <= OPS_FF_PEAK_RATIO * peak_phase[0],
            $sformatf("channel %0d peak phase error %.2f of the first pulse's (model %.2f)", ch,
                      peak_phase[last] / peak_phase[0], OPS_FF_PEAK_PHASE[last] / OPS_FF_PEAK_PHASE[0]));
      ff_check_counts(ch, OPS_FF_PULSES, OPS_FF_PULSES, 1'b1, 1'((OPS_FF_PULSES - 1) % 2));
      ops_expect_events(ch, 1'b0, 1'b1, 1'b0, 1'b0, "pulse-ff after the learning pulses");
      ops_clear_status(ch);
    end

    // A trigger while the RF pulse runs, after its feedforward pulse has ended, is
    // refused by the sequencer and so by the feedforward table.
    ops_trigger_at(ops_next_edge(40), p);
    wait_clock(p.b + 4 * OPS_FF_PULSE_FRAMES + 16);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      read_chan(ch, REG_FF_STATE, value);
      check(value[FF_STATE_LSB+:FF_STATE_W] == FF_IDLE, $sformatf("channel %0d FF_STATE %h after its pulse", ch, value));
    end
    check(clock_count + 40 < p.e, "the RF pulse still runs for the refused trigger");
    ops_trigger_at(ops_next_edge(8), late);
    wait_clock(p.e + 8);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      read_chan(ch, REG_CH_STATUS, value);
      check(value[CH_STATUS_PULSE_REFUSED] && value[CH_STATUS_FF_REFUSED] && value[CH_STATUS_PULSE_ENDED]
            && !value[CH_STATUS_FF_DROPPED] && !value[CH_STATUS_PULSE_STOPPED],
            $sformatf("channel %0d trigger in clock %0d during the RF pulse: CH_STATUS %h", ch, late.t, value));
      read_chan(ch, REG_FF_COUNT, value);
      check(value[FF_COUNT_PULSES_LSB+:16] == 16'(OPS_FF_PULSES + 1),
            $sformatf("channel %0d FF_COUNT %h, %0d pulses expected", ch, value, OPS_FF_PULSES + 1));
      ops_clear_status(ch);
    end

    // A short RF pulse ends while its feedforward pulse plays: dropped with cause bit 7
    // in the clock of pulse_ended, and nothing left pending.
    short_table = ops_channel_table();
    short_table[0].last = 1'b1;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      pulse_state_t st;
      pulse_read_state(ch, st);
      pulse_write_segment(ch, !st.active_half, 0, short_table[0], "short table");
      ops_swap(ch);
    end
    ops_trigger_at(ops_next_edge(40), p);
    p.e = p.s0 + 4 * OPS_DURATION[0] - 1;
    vs_trip_placed_reads(chan_addr(0, REG_FF_STATE), p.e - 3, state_before, value, "FF_STATE before E");
    vs_trip_placed_reads(chan_addr(0, REG_FF_STATE), p.e + 2, state_after, value, "FF_STATE after E");
    check(state_before[FF_STATE_LSB+:FF_STATE_W] != FF_IDLE && state_after[FF_STATE_LSB+:FF_STATE_W] == FF_IDLE
          && !state_after[FF_STATE_PENDING],
          $sformatf("feedforward pulse past the RF pulse: FF_STATE %h before E %0d and %h after", state_before, p.e, state_after));
    wait_clock(p.e + 16);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      read_chan(ch, REG_FF_CAUSE, value);
      check(value == (32'h1 << FF_CAUSE_PULSE), $sformatf("channel %0d FF_CAUSE %h after a short RF pulse", ch, value));
      read_chan(ch, REG_CH_STATUS, value);
      check(value[CH_STATUS_FF_DROPPED] && value[CH_STATUS_PULSE_ENDED] && !value[CH_STATUS_FF_LEARNED],
            $sformatf("channel %0d CH_STATUS %h after a short RF pulse", ch, value));
      read_chan(ch, REG_FF_STATE, value);
      check(value[FF_STATE_LSB+:FF_STATE_W] == FF_IDLE && !value[FF_STATE_PENDING],
            $sformatf("channel %0d FF_STATE %h after the drop", ch, value));
    end
    note($sformatf("pulse-ff: RF pulse with E %0d drops its feedforward pulse, FF_STATE %h before and %h after E",
                   p.e, state_before, state_after));
  endtask

  // PULSE-FF-EARLY
  // An open loop with a zero setpoint and no cavity input forms zero drives, so each
  // DAC word shows only the table entry its frame adds. Feedforward delays from 0 to
  // PULSE_DELAY + 2 start the play while the loop is still held. Entries 4 and 5 lie past
  // FF_LENGTH and must never play.
  localparam int OPS_EARLY_ENTRY_LOG2 = 1;
  localparam int OPS_EARLY_LENGTH = 4;
  localparam int OPS_EARLY_ENTRIES = 6;
  localparam int OPS_EARLY_I [OPS_EARLY_ENTRIES] = '{12000, -7000, -20000, 9000, 30000, -30000};  // drive LSB
  localparam int OPS_EARLY_Q [OPS_EARLY_ENTRIES] = '{5000, 16000, -9000, -14000, 30000, 30000};
  localparam int OPS_EARLY_DELAYS [OPS_EARLY_DELAY_COUNT] = '{1, 2, 3};  // PULSE_DELAY

  typedef struct {
    longint s;
    longint t;
    longint m0;         // loop frame of feedforward pulse frame 0
    longint s0;
    longint e;
    longint first_run;  // first loop frame whose drive is formed in segment 0
    int     delay;
    int     ff_delay;
  } ops_early_pulse_t;

  function automatic pulse_table_t ops_early_table();
    pulse_table_t segments;
    segments.push_back(pulse_segment(0, 0, 0, 0, OPS_EARLY_DURATION, 1'b0, 1'b0, 1'b1));
    return segments;
  endfunction

  // Entry that the table adds to the drive of loop frame m, or -1
  function automatic int ops_early_entry(input ops_early_pulse_t p, input longint m);
    longint f;
    if (m < p.first_run || 4 * m + SUM_OUT_CLOCK > p.e) return -1;
    f = m - p.m0 - longint'(p.ff_delay);
    if (f < 0 || f >= (longint'(OPS_EARLY_LENGTH) << OPS_EARLY_ENTRY_LOG2)) return -1;
    return int'(f >> OPS_EARLY_ENTRY_LOG2);
  endfunction

  // The two delays committed, then one software trigger whose edge s has frame phase `phase`
  task automatic ops_early_pulse(input int delay, input int ff_delay, input int phase, inout int accepted,
                                 output ops_early_pulse_t p);
    string what;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      write_chan(ch, REG_PULSE_DELAY, 32'(delay));
      write_chan(ch, REG_FF_DELAY, 32'(ff_delay));
    end
    commit_and_wait(pulse_commit_bits(pulse_all_channels()), 60);

    pulse_trigger_soft(phase, p.s);
    p.t = pulse_accept(p.s);
    p.m0 = ff_frame0(p.t);
    p.s0 = pulse_s0(p.s, delay);
    p.e = pulse_end(p.s0, OPS_EARLY_DURATION);
    p.first_run = (p.s0 - SUM_OUT_CLOCK + FRAME_CLOCKS - 1) / FRAME_CLOCKS;
    p.delay = delay;
    p.ff_delay = ff_delay;
    accepted++;
    what = $sformatf("PULSE_DELAY %0d, FF_DELAY %0d, trigger accepted in clock %0d", delay, ff_delay, p.t);
    check(p.first_run == p.m0 + delay + 2,
          $sformatf("%s: first drive of segment 0 in pulse frame %0d, the rule gives D + 2", what, p.first_run - p.m0));

    wait_clock(p.e + 12);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      pulse_expect_events(ch, 1'b1, 1'b0, 1'b0, what);
      pulse_clear_events(ch);
      ff_check_counts(ch, accepted, 0, 1'b0, 1'b0);
    end
  endtask

  // Every DAC word of channel ch from edge `from` to E + 8 of the last pulse. With the
  // carrier at phase 0 each sample is I (2^17 - 1) / 2^19 and Q is not seen. With the
  // carrier running each word pair gives I and Q, after one rotation fitted to every
  // table word of the channel, because the bench does not fix the NCO's phase origin.
  task automatic ops_early_check(input int ch, input ops_early_pulse_t pulses[$], input longint from, input bit carrier,
                                 input string what, output real worst);
    longint first;
    longint last;
    longint e;
    int k;
    int bad;
    int words;
    real re;
    real im;
    real sum_re;
    real sum_im;
    real rotation;
    real expected;
    real error;
    real tolerance;
    real seen[2];

    rotation = 0.0;
    if (carrier) begin
      sum_re = 0.0;
      sum_im = 0.0;
      foreach (pulses[j]) begin
        for (e = pulses[j].t; e <= pulses[j].e + 8; e++) begin
          k = ops_early_entry(pulses[j], ff_dac_frame(e));
          if (k < 0 || !dac_log[ch].exists(e)) continue;
          pulse_dac_drive(ch, e, re, im);
          sum_re += re * real'(OPS_EARLY_I[k]) + im * real'(OPS_EARLY_Q[k]);
          sum_im += im * real'(OPS_EARLY_I[k]) - re * real'(OPS_EARLY_Q[k]);
        end
      end
      rotation = $atan2(sum_im, sum_re);
    end

    bad = 0;
    words = 0;
    worst = 0.0;
    foreach (pulses[j]) begin
      first = (j == 0) ? from : pulses[j-1].e + 9;
      last = pulses[j].e + 8;
      for (e = first; e <= last; e++) begin
        if (!dac_log[ch].exists(e)) begin
          check(1'b0, $sformatf("%s: channel %0d no DAC record at edge %0d", what, ch, e));
          return;
        end
        k = ops_early_entry(pulses[j], ff_dac_frame(e));
        if (k < 0) begin
          if (dac_log[ch][e] !== '0) begin
            bad++;
            if (bad <= 4) note($sformatf("%s: channel %0d DAC word %h at edge %0d (pulse %0d frame %0d), zero expected",
                                         what, ch, dac_log[ch][e], e, j, ff_dac_frame(e) - pulses[j].m0));
          end
          continue;
        end
        words++;
        if (!carrier) begin
          expected = real'(OPS_EARLY_I[k]) * DAC_SCALE;
          seen[0] = real'(dac_log[ch][e].s0);
          seen[1] = real'(dac_log[ch][e].s1);
          error = max_real(abs_real(seen[0] - expected), abs_real(seen[1] - expected));
          tolerance = FF_HOST_DAC_TOLERANCE;
        end else begin
          pulse_dac_drive(ch, e, re, im);
          seen[0] = re * $cos(rotation) + im * $sin(rotation);
          seen[1] = im * $cos(rotation) - re * $sin(rotation);
          error = hypot(seen[0] - real'(OPS_EARLY_I[k]), seen[1] - real'(OPS_EARLY_Q[k]));
          tolerance = 8.0 + 0.001 * hypot(real'(OPS_EARLY_I[k]), real'(OPS_EARLY_Q[k]));
        end
        worst = max_real(worst, error);
        if (!(error <= tolerance)) begin
          bad++;
          if (bad <= 4) note($sformatf("%s: channel %0d DAC edge %0d (pulse %0d frame %0d) entry %0d seen (%.1f, %.1f), expected %s",
                                       what, ch, e, j, ff_dac_frame(e) - pulses[j].m0, k, seen[0], seen[1],
                                       carrier ? $sformatf("(%0d, %0d)", OPS_EARLY_I[k], OPS_EARLY_Q[k])
                                               : $sformatf("%.1f in both samples", real'(OPS_EARLY_I[k]) * DAC_SCALE)));
        end
      end
    end
    check(bad == 0 && words > 0, $sformatf("%s: channel %0d %0d DAC words off the rule, %0d with a table entry", what, ch,
                                           bad, words));
    if (carrier) note($sformatf("%s: channel %0d fitted rotation %.2f deg, worst drive error %.1f LSB over %0d words",
                                what, ch, rotation * 180.0 / PI, worst, words));
  endtask

  // The first table word of every pulse on channel ch, as the DAC shows it
  function automatic void ops_early_report(input int ch, input ops_early_pulse_t pulses[$], input bit carrier,
                                           input string what);
    longint e;
    int k;
    real re;
    real im;
    foreach (pulses[j]) begin
      e = ff_dac_edge(pulses[j].first_run);
      k = ops_early_entry(pulses[j], pulses[j].first_run);
      if (!dac_log[ch].exists(e - 1) || !dac_log[ch].exists(e)) continue;
      if (carrier) begin
        pulse_dac_drive(ch, e, re, im);
        note($sformatf("%s: D %0d FF_DELAY %0d, channel %0d, edge %0d word %h after %h, entry %0d, drive magnitude %.0f for %.0f",
                       what, pulses[j].delay, pulses[j].ff_delay, ch, e, dac_log[ch][e], dac_log[ch][e-1], k,
                       hypot(re, im), k < 0 ? 0.0 : hypot(real'(OPS_EARLY_I[k]), real'(OPS_EARLY_Q[k]))));
      end else begin
        note($sformatf("%s: D %0d FF_DELAY %0d, channel %0d, edge %0d samples %0d and %0d after %h, entry %0d gives %.1f",
                       what, pulses[j].delay, pulses[j].ff_delay, ch, e, dac_log[ch][e].s0, dac_log[ch][e].s1,
                       dac_log[ch][e-1], k, k < 0 ? 0.0 : real'(OPS_EARLY_I[k]) * DAC_SCALE));
      end
    end
  endfunction

  // Every PULSE_DELAY with every FF_DELAY up to D + 2, the trigger writes turning through
  // the frame phases
  task automatic ops_early_pass(input bit carrier, inout int accepted);
    ops_early_pulse_t pulses[$];
    ops_early_pulse_t p;
    longint from;
    real worst;
    real worst_all;
    string what;
    what = carrier ? "carrier running" : "carrier at phase 0";
    for (int ch = 0; ch < NUM_CHANNELS; ch++) dac_log[ch].delete();
    record_dac = 1'b1;
    wait_clocks(2);
    from = clock_count;
    for (int d = 0; d < OPS_EARLY_DELAY_COUNT; d++) begin
      for (int ff_delay = 0; ff_delay <= OPS_EARLY_DELAYS[d] + 2; ff_delay++) begin
        ops_early_pulse(OPS_EARLY_DELAYS[d], ff_delay, pulses.size() % 4, accepted, p);
        pulses.push_back(p);
      end
    end
    record_dac = 1'b0;
    check(pulses.size() == OPS_EARLY_PULSES, $sformatf("%0d pulses, the budget takes %0d", pulses.size(),
                                                        OPS_EARLY_PULSES));
    worst_all = 0.0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      ops_early_check(ch, pulses, from, carrier, what, worst);
      worst_all = max_real(worst_all, worst);
    end
    ops_early_report(0, pulses, carrier, what);
    ops_early_report(NUM_CHANNELS - 1, pulses, carrier, what);
    note($sformatf("pulse-ff-early %s: %0d pulses on %0d channels, DAC edges %0d to %0d, worst error %.1f %s",
                   what, pulses.size(), NUM_CHANNELS, from, pulses[$].e + 8, worst_all,
                   carrier ? "drive LSB" : "DAC LSB"));
  endtask

  task automatic test_pulse_ff_early();
    ff_bank_t bank;
    int values_i[$];
    int values_q[$];
    int accepted;

    pulse_open_start(1'b0, OPS_EARLY_DELAYS[0], ops_early_table(), "early table", 1'b1, 1'b0);
    bank = ff_bank_reset();
    bank.enable = 1'b1;
    bank.entry_log2 = 3'(OPS_EARLY_ENTRY_LOG2);
    bank.length = 11'(OPS_EARLY_LENGTH);
    ff_setup(pulse_all_channels(), bank);
    for (int k = 0; k < OPS_EARLY_ENTRIES; k++) begin
      values_i.push_back(int'(longint'(OPS_EARLY_I[k]) * FF_HOST_UNIT));
      values_q.push_back(int'(longint'(OPS_EARLY_Q[k]) * FF_HOST_UNIT));
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      ff_wait_idle(ch, 4 * FF_CLEAR_FRAMES);
      ff_write_table(ch, 0, values_i, values_q);
    end

    accepted = 0;
    ops_early_pass(1'b0, accepted);
    start_synth(HOLD_IQ_FREQ_WORD);
    ops_early_pass(1'b1, accepted);
  endtask

  // PULSE-FF-EXIT
  // An open loop (Kp 1, no integral gain, no cavity input) at a fixed setpoint s plays
  // two-frame entries when a commit clears PULSE_CTRL.enable mid-segment. The table adds
  // Q to frame m in clock 4m + 27 and stops at the edge ending the landing clock L, so a
  // landing in clock 4 (m + 7) ends the table after frame m, whose drive still reaches
  // the DAC. Frame m + 1 is the first to read the integrators after the load, and they
  // hold the drive of the frame before it, s + T. Every later drive is s + (s + T) with
  // no table value. The four landings end the table on the first and on the second
  // frame of an entry in turn.
  localparam int OPS_EXIT_DELAY = 1;  // PULSE_DELAY
  localparam int OPS_EXIT_DURATION = 64;
  localparam int OPS_EXIT_FF_DELAY = OPS_EXIT_DELAY + 8;  // play from the seventh drive of segment 0
  localparam int OPS_EXIT_ENTRY_LOG2 = 1;
  localparam int OPS_EXIT_LENGTH = 16;
  localparam int OPS_EXIT_FIRST_FRAME = 12;  // play frame of the last table frame at the first landing
  localparam int OPS_EXIT_TABLE_LAG = 7;  // frames from the last table frame to the landing
  localparam int OPS_EXIT_AFTER = 20;  // frames checked after the last table frame
  localparam int OPS_EXIT_SP_AMP = 1000;
  localparam int OPS_EXIT_SP_PHASE = 30000;
  localparam int OPS_EXIT_I [OPS_EXIT_LENGTH] = '{12000, -9000, 15000, -6000, 21000, -13000, 7000, -18000,
                                                  10000, -4000, 24000, -11000, 5000, -16000, 19000, -8000};
  localparam int OPS_EXIT_Q [OPS_EXIT_LENGTH] = '{-7000, 14000, -11000, 5000, -20000, 9000, -15000, 12000,
                                                  -4500, 17000, -9500, 6000, -13500, 22000, -5500, 10500};

  typedef struct {
    longint s;
    longint t;
    longint m0;
    longint s0;
    longint e;
    longint landing;
    longint last_table;  // last loop frame whose drive carries a table value
    int     frame;       // its play frame
  } ops_exit_pulse_t;

  function automatic pulse_table_t ops_exit_table();
    pulse_table_t segments;
    segments.push_back(pulse_segment(OPS_EXIT_SP_AMP, OPS_EXIT_SP_PHASE, 0, 0, OPS_EXIT_DURATION, 1'b0, 1'b0, 1'b1));
    return segments;
  endfunction

  // Entry that the table adds to loop frame m while it plays, or -1
  function automatic int ops_exit_entry(input ops_exit_pulse_t p, input longint m);
    longint f;
    f = m - p.m0 - OPS_EXIT_FF_DELAY;
    if (f < 0 || f >= (longint'(OPS_EXIT_LENGTH) << OPS_EXIT_ENTRY_LOG2)) return -1;
    return int'(f >> OPS_EXIT_ENTRY_LOG2);
  endfunction

  // Drive of loop frame m from the setpoint, the table and the integrator load
  function automatic void ops_exit_drive(input ops_exit_pulse_t p, input longint m, output real re, output real im);
    real s_re;
    real s_im;
    int k;
    pulse_setpoint_iq(OPS_EXIT_SP_AMP, OPS_EXIT_SP_PHASE, s_re, s_im);
    k = ops_exit_entry(p, m <= p.last_table ? m : p.last_table);
    re = s_re;
    im = s_im;
    if (k >= 0) begin
      re += real'(OPS_EXIT_I[k]);
      im += real'(OPS_EXIT_Q[k]);
    end
    if (m > p.last_table) begin
      re += s_re;
      im += s_im;
    end
  endfunction

  // Frames checked in each landing: two with the setpoint alone, the play up to the
  // landing, and OPS_EXIT_AFTER frames of CW after it
  function automatic longint ops_exit_first(input ops_exit_pulse_t p);
    return p.m0 + OPS_EXIT_FF_DELAY - 2;
  endfunction

  function automatic longint ops_exit_last(input ops_exit_pulse_t p);
    return p.last_table + OPS_EXIT_AFTER;
  endfunction

  function automatic string ops_exit_name(input int index, input ops_exit_pulse_t p);
    string place;
    if (p.frame % (1 << OPS_EXIT_ENTRY_LOG2) == 0) place = "first";
    else place = "second";
    return $sformatf("landing %0d (table ends on the %s frame of entry %0d)", index, place,
                     p.frame >> OPS_EXIT_ENTRY_LOG2);
  endfunction

  // One landing. The trigger edge is chosen among four frames so that the last table
  // frame is play frame OPS_EXIT_FIRST_FRAME + index, which turns the landing through the
  // four frames of a slot. The shadow enable is cleared before the trigger.
  task automatic ops_exit_landing(input int index, output ops_exit_pulse_t p);
    longint base;
    longint s;
    longint last_table;
    string what;

    for (int ch = 0; ch < NUM_CHANNELS; ch++) pulse_write_bank(ch, 1'b1, 1'b0, OPS_EXIT_DELAY);
    commit_and_wait(pulse_commit_bits(pulse_all_channels()), 60);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      pulse_write_bank(ch, 1'b0, 1'b0, OPS_EXIT_DELAY);
      apb.write_ok(chan_addr(ch, REG_CH_STATUS), 32'hFFFF);
    end

    // Trigger edge whose last table frame lands on a slot boundary
    base = ((clock_count + 40) / SLOT_CLOCKS + 1) * SLOT_CLOCKS;
    p.s = -1;
    for (int q = 0; q < 4; q++) begin
      s = base + 4 * q + index % 4;
      last_table = ff_frame0(pulse_accept(s)) + OPS_EXIT_FF_DELAY + OPS_EXIT_FIRST_FRAME + index;
      if ((4 * (last_table + OPS_EXIT_TABLE_LAG)) % SLOT_CLOCKS == 0) p.s = s;
    end
    check(p.s >= 0, $sformatf("landing %0d: no trigger edge from clock %0d puts the landing on a slot boundary", index,
                              base));
    if (p.s < 0) return;
    wait_clock(p.s - 2);
    pulse_trigger_soft(index % 4, s);
    check(s == p.s, $sformatf("landing %0d: trigger edge %0d, planned %0d", index, s, p.s));
    p.t = pulse_accept(p.s);
    p.m0 = ff_frame0(p.t);
    p.s0 = pulse_s0(p.s, OPS_EXIT_DELAY);
    p.e = pulse_end(p.s0, OPS_EXIT_DURATION);
    p.frame = OPS_EXIT_FIRST_FRAME + index;
    p.last_table = p.m0 + OPS_EXIT_FF_DELAY + p.frame;
    p.landing = 4 * (p.last_table + OPS_EXIT_TABLE_LAG);
    what = $sformatf("%s in clock %0d, trigger accepted in clock %0d, S0 %0d, E %0d", ops_exit_name(index, p),
                     p.landing, p.t, p.s0, p.e);
    check(p.landing % SLOT_CLOCKS == 0 && p.landing > p.s0 + 4 * 8 && p.landing + 4 * 16 < p.e,
          $sformatf("%s: not a slot boundary in the middle of the segment", what));
    check(ops_exit_first(p) >= (p.s0 - SUM_OUT_CLOCK + FRAME_CLOCKS - 1) / FRAME_CLOCKS + 3,
          $sformatf("%s: the first frame checked comes before the setpoint reaches the drive", what));
    check(clock_count < p.landing - 6, $sformatf("%s: commit asked for in clock %0d", what, clock_count));
    commit_at(pulse_commit_bits(pulse_all_channels()), p.landing);
    wait_clock(ff_dac_edge(ops_exit_last(p)) + 8);

    // The RF pulse stopped, and the feedforward pulse with it by both causes
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      pulse_expect_events(ch, 1'b0, 1'b1, 1'b0, what);
      pulse_expect_state(ch, pulse_state_word(PULSE_IDLE, 0, 1'b1, 1'b1, 1'b0, 1'b0), what);
      ff_trip_pulses[ch]++;
      ff_trip_expect(ch, FF_CAUSE_W'((1 << FF_CAUSE_MODE) | (1 << FF_CAUSE_PULSE)), 3'b010, what);
    end
  endtask

  // Mean drive of loop frame m over its four DAC word pairs, rotated back by `rotation`
  function automatic void ops_exit_frame(input int ch, input longint m, input real rotation, output real re,
                                         output real im);
    real x_re;
    real x_im;
    re = 0.0;
    im = 0.0;
    for (longint e = ff_dac_edge(m); e < ff_dac_edge(m + 1); e++) begin
      pulse_dac_drive(ch, e, x_re, x_im);
      re += (x_re * $cos(rotation) + x_im * $sin(rotation)) / 4.0;
      im += (x_im * $cos(rotation) - x_re * $sin(rotation)) / 4.0;
    end
  endfunction

  // Every DAC word of every landing on channel ch against the rule, after one rotation
  // fitted to the words up to the landings, and the step from the last table frame to
  // the first drive after the load against the mode switch bound in each component
  task automatic ops_exit_check(input int ch, input ops_exit_pulse_t pulses[$], input bit report, output real worst,
                                output real worst_step);
    longint e;
    real re;
    real im;
    real expected_re;
    real expected_im;
    real seen_re;
    real seen_im;
    real sum_re;
    real sum_im;
    real rotation;
    real error;
    real tolerance;
    real before_re;
    real before_im;
    real after_re;
    real after_im;
    real step_re;
    real step_im;
    real term_re;
    real term_im;
    real bound_re;
    real bound_im;
    int bad;
    int words;
    string what;

    sum_re = 0.0;
    sum_im = 0.0;
    foreach (pulses[j]) begin
      for (e = ff_dac_edge(ops_exit_first(pulses[j])); e < ff_dac_edge(pulses[j].last_table + 1); e++) begin
        if (!dac_log[ch].exists(e)) continue;
        pulse_dac_drive(ch, e, re, im);
        ops_exit_drive(pulses[j], ff_dac_frame(e), expected_re, expected_im);
        sum_re += re * expected_re + im * expected_im;
        sum_im += im * expected_re - re * expected_im;
      end
    end
    rotation = $atan2(sum_im, sum_re);

    worst = 0.0;
    worst_step = 0.0;
    pulse_setpoint_iq(OPS_EXIT_SP_AMP, OPS_EXIT_SP_PHASE, term_re, term_im);
    bound_re = abs_real(term_re) + 0.001 * 131072.0;
    bound_im = abs_real(term_im) + 0.001 * 131072.0;
    foreach (pulses[j]) begin
      what = $sformatf("%s: channel %0d", ops_exit_name(j, pulses[j]), ch);
      bad = 0;
      words = 0;
      for (e = ff_dac_edge(ops_exit_first(pulses[j])); e < ff_dac_edge(ops_exit_last(pulses[j]) + 1); e++) begin
        if (!dac_log[ch].exists(e)) begin
          check(1'b0, $sformatf("%s: no DAC record at edge %0d", what, e));
          return;
        end
        pulse_dac_drive(ch, e, re, im);
        seen_re = re * $cos(rotation) + im * $sin(rotation);
        seen_im = im * $cos(rotation) - re * $sin(rotation);
        ops_exit_drive(pulses[j], ff_dac_frame(e), expected_re, expected_im);
        error = hypot(seen_re - expected_re, seen_im - expected_im);
        tolerance = 8.0 + 0.001 * hypot(expected_re, expected_im);
        worst = max_real(worst, error);
        words++;
        if (!(error <= tolerance)) begin
          bad++;
          if (bad <= 2) note($sformatf("%s: DAC edge %0d (frame %0d, last table frame %0d) seen (%.1f, %.1f), expected (%.1f, %.1f)",
                                       what, e, ff_dac_frame(e), pulses[j].last_table, seen_re, seen_im, expected_re,
                                       expected_im));
        end
      end
      check(bad == 0 && words > 0, $sformatf("%s: %0d of %0d DAC words off the rule", what, bad, words));

      // The proportional term of the first frame after the load is s, because no cavity
      // input leaves e = s.
      ops_exit_frame(ch, pulses[j].last_table, rotation, before_re, before_im);
      ops_exit_frame(ch, pulses[j].last_table + 1, rotation, after_re, after_im);
      step_re = after_re - before_re;
      step_im = after_im - before_im;
      worst_step = max_real(worst_step, max_real(abs_real(step_re) - abs_real(term_re),
                                                 abs_real(step_im) - abs_real(term_im)));
      check(abs_real(step_re) <= bound_re && abs_real(step_im) <= bound_im,
            $sformatf("%s: drive (%.1f, %.1f) after the load against (%.1f, %.1f) before, a step of (%.1f, %.1f) beyond the bound (%.1f, %.1f)",
                      what, after_re, after_im, before_re, before_im, step_re, step_im, bound_re, bound_im));
      if (report) begin
        note($sformatf("%s: frame %0d drive (%.1f, %.1f), first after the load (%.1f, %.1f), step (%.1f, %.1f), s (%.1f, %.1f)",
                       what, pulses[j].last_table, before_re, before_im, after_re, after_im, step_re, step_im, term_re,
                       term_im));
      end
    end
    note($sformatf("pulse-ff-exit: channel %0d rotation %.2f deg, worst drive error %.1f LSB", ch,
                   rotation * 180.0 / PI, worst));
  endtask

  task automatic test_pulse_ff_exit();
    ops_exit_pulse_t pulses[$];
    ops_exit_pulse_t p;
    ff_bank_t bank;
    int values_i[$];
    int values_q[$];
    real worst;
    real worst_all;
    real worst_step;
    real worst_step_all;

    pulse_open_start(1'b0, OPS_EXIT_DELAY, ops_exit_table(), "exit table");
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      write_chan(ch, REG_SP_AMP, 32'(OPS_EXIT_SP_AMP));
      write_chan(ch, REG_SP_PHASE, 32'(OPS_EXIT_SP_PHASE));
    end
    bank = ff_bank_reset();
    bank.enable = 1'b1;
    bank.entry_log2 = FF_LOG2_W'(OPS_EXIT_ENTRY_LOG2);
    bank.length = FF_LENGTH_W'(OPS_EXIT_LENGTH);
    bank.delay = FF_DELAY_W'(OPS_EXIT_FF_DELAY);
    ff_setup(pulse_all_channels(), bank);
    for (int k = 0; k < OPS_EXIT_LENGTH; k++) begin
      values_i.push_back(int'(longint'(OPS_EXIT_I[k]) * FF_HOST_UNIT));
      values_q.push_back(int'(longint'(OPS_EXIT_Q[k]) * FF_HOST_UNIT));
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      ff_wait_idle(ch, 4 * FF_CLEAR_FRAMES);
      ff_write_table(ch, 0, values_i, values_q);
    end
    ff_trip_reset_state();

    record_dac = 1'b1;
    for (int index = 0; index < OPS_EXIT_LANDINGS; index++) begin
      ops_exit_landing(index, p);
      if (p.s < 0) return;
      pulses.push_back(p);
    end
    record_dac = 1'b0;

    worst_all = 0.0;
    worst_step_all = 0.0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      ops_exit_check(ch, pulses, ch == 0 || ch == NUM_CHANNELS - 1, worst, worst_step);
      worst_all = max_real(worst_all, worst);
      worst_step_all = max_real(worst_step_all, worst_step);
    end
    note($sformatf("pulse-ff-exit: %0d landings on %0d channels, worst drive error %.1f LSB, step at most %.1f LSB beyond the proportional term",
                   pulses.size(), NUM_CHANNELS, worst_all, worst_step_all));
  endtask

  // PULSE-TUNER
  // Each cavity starts detuned and is coupled to its motor. Only the frames of the
  // tuner-flagged flat top enter the windows, and a window of 2^7 frames takes the
  // 90 flagged frames of one pulse and part of the next. So the first decision comes
  // with the forward detector output of flagged frame 128, in the second pulse.
  localparam int OPS_TUNER_AVG_LOG2 = 7;
  localparam int OPS_TUNER_PULSES = 20;
  localparam real OPS_TUNER_DEADBAND_DEG = 3.0;
  localparam int OPS_TUNER_WIDTH = 20;
  localparam int OPS_TUNER_INTERVAL = 800;
  localparam int OPS_TUNER_MIN_AMP = 20000;
  localparam int OPS_TUNER_DECISION_LAG = 8;  // clocks from the last frame's output to a visible decision

  // Flagged frames in order, each by the clock of its forward detector output
  function automatic void ops_flagged_clocks(input ops_pulse_t pulses[$], output longint clocks[$]);
    longint first;
    clocks.delete();
    foreach (pulses[j]) begin
      for (int k = 0; k < OPS_SEGMENTS; k++) begin
        if (!OPS_TUNER[k]) continue;
        first = ops_segment_start(pulses[j].s0, k);
        for (int f = 0; f < OPS_DURATION[k]; f++) clocks.push_back(first - 1 + 4 * f + OPS_TUNER_OUT);
      end
    end
  endfunction

  task automatic test_pulse_tuner();
    real base[6] = '{30000.0, -27000.0, 24000.0, -30000.0, 21000.0, -24000.0};
    ops_pulse_t pulses[$];
    ops_pulse_t p;
    longint flagged[$];
    longint decision[$];
    int expected_dir[$];
    int window;
    int size;
    int wrong;
    int between;
    int first_activity;
    real mean;
    real phase;
    longint rise;
    longint first_edge;
    string what;

    ops_start_monitor(0.0);
    ops_start(ops_ctrl(1'b1, 1'b0));
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      write_chan(ch, REG_FWD_TAP + 10'h00, 32'(LOOP_TAP_RE_0));
      write_chan(ch, REG_FWD_TAP + 10'h04, 32'(LOOP_TAP_IM_0));
      write_chan(ch, REG_FWD_TAP + 10'h08, 32'(LOOP_TAP_RE_1));
      write_chan(ch, REG_FWD_TAP + 10'h0C, 32'(LOOP_TAP_IM_1));
      write_chan(ch, REG_FWD_TAP + 10'h10, 32'(LOOP_TAP_RE_2));
      write_chan(ch, REG_FWD_TAP + 10'h14, 32'(LOOP_TAP_IM_2));
      tuner_write(ch, 1'b1, OPS_TUNER_AVG_LOG2, 0.0, OPS_TUNER_DEADBAND_DEG, OPS_TUNER_WIDTH, OPS_TUNER_INTERVAL,
                  OPS_TUNER_MIN_AMP);
      tuner_couple(ch, base[ch], TUNER_HZ_PER_STEP);
    end
    tuner_monitor_reset();
    commit_and_wait(commit_all_channels(), 40);
    first_edge = ops_next_edge(40);
    for (int j = 0; j < OPS_TUNER_PULSES; j++) begin
      ops_trigger_at(first_edge + j * OPS_PULSE_CLOCKS, p);
      pulses.push_back(p);
      wait_clock(p.e + 8);
    end
    wait_clock(p.e + 4 * OPS_PERIOD_FRAMES);
    ops_flagged_clocks(pulses, flagged);
    size = 1 << OPS_TUNER_AVG_LOG2;

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      what = $sformatf("pulse-tuner channel %0d detuned %.0f Hz", ch, base[ch]);

      // Decisions of the whole windows against the plant phase of each frame's motor position
      decision.delete();
      expected_dir.delete();
      for (window = 0; (window + 1) * size <= flagged.size(); window++) begin
        mean = 0.0;
        for (int f = window * size; f < (window + 1) * size; f++) begin
          mean += tuner_plant_phase_deg(ch, ops_position[ch][flagged[f] - flagged[f] % 4]) / real'(size);
        end
        decision.push_back(flagged[(window + 1) * size - 1]);
        if (mean > OPS_TUNER_DEADBAND_DEG + TUNER_PHASE_TOLERANCE_DEG) expected_dir.push_back(1);
        else if (mean < -OPS_TUNER_DEADBAND_DEG - TUNER_PHASE_TOLERANCE_DEG) expected_dir.push_back(-1);
        else if (abs_real(mean) < OPS_TUNER_DEADBAND_DEG - TUNER_PHASE_TOLERANCE_DEG) expected_dir.push_back(0);
        else expected_dir.push_back(2);
      end

      // Nothing before the first decision, and the first one shows within a few clocks
      first_activity = -1;
      if (tuner_rises[ch].size() > 0) first_activity = int'(tuner_rises[ch][0]);
      if (tuner_turns[ch].size() > 0 && (first_activity < 0 || tuner_turns[ch][0] < first_activity)) begin
        first_activity = int'(tuner_turns[ch][0]);
      end
      check(first_activity >= decision[0] && first_activity <= decision[0] + OPS_TUNER_DECISION_LAG,
            $sformatf("%s: first step or direction change in clock %0d, first window of %0d flagged frames ends with the output of clock %0d",
                      what, first_activity, size, decision[0]));

      // Every step between two decisions goes the way the earlier one says.
      wrong = 0;
      between = 0;
      for (int i = 0; i < tuner_rises[ch].size(); i++) begin
        rise = tuner_rises[ch][i];
        window = -1;
        foreach (decision[w]) if (decision[w] + OPS_TUNER_DECISION_LAG < rise) window = w;
        if (window < 0 || expected_dir[window] == 2) continue;
        if (expected_dir[window] == 0 || (expected_dir[window] > 0) != ops_step_up(ch, rise)) begin
          wrong++;
          if (wrong <= 4) note($sformatf("%s: step in clock %0d after window %0d, expected %0d", what, rise, window,
                                         expected_dir[window]));
        end
        for (int j = 0; j < pulses.size(); j++) begin
          if (rise > pulses[j].e && (j + 1 == pulses.size() || rise < pulses[j+1].s0)) between++;
        end
      end
      phase = tuner_plant_phase_deg(ch, motors.position[ch]);
      note($sformatf("%s: %0d windows, %0d steps up and %0d down (%0d between pulses), position %0d, plant phase %.2f deg, %0d steps against the window's decision",
                     what, decision.size(), tuner_ups[ch], tuner_downs[ch], between, motors.position[ch], phase, wrong));
      check(wrong == 0, $sformatf("%s: %0d steps in the wrong direction", what, wrong));
      check(between > 0, $sformatf("%s: no step between pulses on the last decision", what));
      check(abs_real(phase) <= OPS_TUNER_DEADBAND_DEG + TUNER_PHASE_TOLERANCE_DEG,
            $sformatf("%s: plant phase %.2f deg outside the deadband at the end", what, phase));
      check(expected_dir[expected_dir.size()-1] != 1 && expected_dir[expected_dir.size()-1] != -1,
            $sformatf("%s: the last window still asks for a step", what));
      tuner_check_counts(ch, what);
    end
  endtask

  // Direction of the step that rose in clock c, from the direction changes seen so far
  function automatic bit ops_step_up(input int ch, input longint c);
    int changes;
    changes = 0;
    for (int i = 0; i < tuner_turns[ch].size(); i++) if (tuner_turns[ch][i] <= c) changes++;
    return changes % 2 == 1;
  endfunction

  // PULSE-CAPTURE
  // Channel 0 captures its cavity DDC output from S0 of a pulse that takes the
  // capture option. The count covers the pulse and its decay, so the frozen buffer
  // holds the whole pulse, which is matched frame by frame against the model.
  localparam int OPS_CAPTURE_POST = 240;
  localparam real OPS_CAPTURE_TOLERANCE = 0.01;  // of the flat-top setpoint, with the noise floor below
  localparam real OPS_CAPTURE_FLOOR = 64.0;

  // Detector amplitude of a captured word, whose fields are bits 17:2 of the DDC output
  function automatic real ops_word_amp(input logic [31:0] word);
    real i;
    real q;
    vsum_word_iq(word, i, q);
    return CORDIC_GAIN * hypot(i, q);
  endfunction

  // A pulse capture: the trigger frame is the last frame written at or before edge
  // S0, the counted frames follow it, and the buffer freezes at the edge writing the last.
  task automatic ops_capture_pulse(input int ch, input ops_pulse_t p, input longint first_frame, input string what,
                                   output longint last_frame);
    logic [31:0] word;
    longint trigger_frame;
    longint freeze_edge;
    longint seen;
    bit exact;
    int pointer;
    int bad;
    real amp;
    real model;
    trigger_frame = (p.s0 - 3 - CAPTURE_LATENCY_DDC) / 4;
    last_frame = trigger_frame + OPS_CAPTURE_POST;
    freeze_edge = capture_write_edge(CAPTURE_LATENCY_DDC, last_frame);
    capture_wait_frozen(ch, freeze_edge + 40, seen, exact);
    capture_check_freeze(freeze_edge, seen, exact, what);
    capture_read_pointer(ch, pointer);
    check(pointer == int'((last_frame - first_frame) % CAPTURE_DEPTH),
          $sformatf("%s: CAPTURE_POINTER %0d, expected %0d for frame %0d", what, pointer,
                    (last_frame - first_frame) % CAPTURE_DEPTH, last_frame));
    bad = 0;
    for (longint m = trigger_frame; m <= last_frame; m++) begin
      capture_window_read(ch, int'((m - first_frame) % CAPTURE_DEPTH), word);
      amp = ops_word_amp(word);
      model = OPS_CAPTURE_AMP[m - ((p.s0 - 1) / 4 - OPS_CAPTURE_LEAD)];
      if (abs_real(amp - model) > OPS_CAPTURE_TOLERANCE * real'(OPS_AMP[2]) + OPS_CAPTURE_FLOOR) begin
        if (bad < 4) note($sformatf("%s: frame %0d (S0 frame %0d) amplitude %.0f, model %.0f", what, m, (p.s0 - 1) / 4,
                                    amp, model));
        bad++;
      end
    end
    check(bad == 0, $sformatf("%s: %0d of %0d captured frames off the model pulse", what, bad, OPS_CAPTURE_POST + 1));
    note($sformatf("%s: trigger frame %0d, %0d counted frames, frozen at edge %0d (seen in clock %0d), pointer %0d",
                   what, trigger_frame, OPS_CAPTURE_POST, freeze_edge, seen, pointer));
  endtask

  task automatic test_pulse_capture();
    ops_pulse_t p;
    longint rearm_clock;
    longint first_frame;
    longint last_frame;
    longint trip_time;
    longint trip_frame;
    longint freeze_edge;
    longint seen;
    logic [31:0] value;
    bit exact;
    int pointer;
    int latch;
    string what;

    ops_start(ops_ctrl(1'b1, 1'b0));
    write_chan(0, REG_PULSE_CTRL, ops_ctrl(1'b1, 1'b1));
    write_chan(0, REG_CAPTURE_CTRL, capture_ctrl(CAPTURE_CAVITY, 0, OPS_CAPTURE_POST));
    commit_and_wait(32'h1 << COMMIT_CHAN_BIT, 40);
    measure_latch(0, latch);
    capture_rearm_clear(0, CAPTURE_LATENCY_DDC, rearm_clock);
    first_frame = capture_first_frame(CAPTURE_LATENCY_DDC, rearm_clock);
    ops_clear_status(0);

    // One whole pulse in the buffer
    what = "pulse capture";
    ops_trigger_at(ops_next_edge(40), p);
    ops_capture_pulse(0, p, first_frame, what, last_frame);
    wait_clock(p.e + 8);
    read_chan(0, REG_CH_STATUS, value);
    check(value[CH_STATUS_CAPTURE_FROZEN] && !value[CH_STATUS_CAPTURE_REPLACED] && value[CH_STATUS_PULSE_ENDED],
          $sformatf("%s: CH_STATUS %h", what, value));
    ops_clear_status(0);

    // A later pulse finds the buffer frozen and leaves it. A trip in its flat top
    // re-arms the buffer and counts its own record from the trip clock.
    what = "trip holding a pulse freeze";
    ops_trigger_at(ops_next_edge(40), p);
    wait_clock(p.s0 + 40);
    capture_read_pointer(0, pointer);
    check(pointer == int'((last_frame - first_frame) % CAPTURE_DEPTH),
          $sformatf("%s: CAPTURE_POINTER %0d moved by the second pulse trigger", what, pointer));
    drop_interlock(0, ops_segment_start(p.s0, 2) + 4 * 30, $urandom_range(12499, 1));
    wait_clocks(8);
    read_trip_time(0, trip_time);
    // The re-arm drops the frame presented in the trip clock, so the count starts with the next.
    freeze_edge = capture_write_edge(CAPTURE_LATENCY_DDC,
                                     capture_first_frame(CAPTURE_LATENCY_DDC, trip_time) + OPS_CAPTURE_POST - 1);
    capture_wait_frozen(0, freeze_edge + 40, seen, exact);
    capture_check_freeze(freeze_edge, seen, exact, what);
    capture_read_pointer(0, pointer);
    check(pointer == OPS_CAPTURE_POST - 1, $sformatf("%s: CAPTURE_POINTER %0d after the trip's count from address 0",
                                                     what, pointer));
    read_chan(0, REG_CH_STATUS, value);
    check(value[CH_STATUS_CAPTURE_REPLACED] && value[CH_STATUS_CAPTURE_FROZEN] && value[CH_STATUS_TRIP]
          && value[CH_STATUS_PULSE_STOPPED], $sformatf("%s: CH_STATUS %h", what, value));
    capture_window_read(0, 0, value);
    check(ops_word_amp(value) > 0.8 * real'(OPS_AMP[2]),
          $sformatf("%s: first word after the trip %.0f, the flat top was %0d", what, ops_word_amp(value), OPS_AMP[2]));
    note($sformatf("%s: TRIP_TIME %0d, trip record frozen at edge %0d with pointer %0d, capture_replaced", what,
                   trip_time, freeze_edge, pointer));
    interlocks.close_chain(0, $urandom_range(12499, 1));
    wait_clock(p.e + 8);
    ops_rearm(0, what);
    ops_clear_status(0);

    // A trip while a pulse count runs restarts the count as a trip count.
    what = "trip during a pulse count";
    capture_rearm_clear(0, CAPTURE_LATENCY_DDC, rearm_clock);
    first_frame = capture_first_frame(CAPTURE_LATENCY_DDC, rearm_clock);
    ops_trigger_at(ops_next_edge(40), p);
    drop_interlock(0, ops_segment_start(p.s0, 2) + 4 * 10, $urandom_range(12499, 1));
    wait_clocks(8);
    read_trip_time(0, trip_time);
    trip_frame = (trip_time - 3 - CAPTURE_LATENCY_DDC) / 4;
    freeze_edge = capture_write_edge(CAPTURE_LATENCY_DDC, trip_frame + OPS_CAPTURE_POST);
    capture_wait_frozen(0, freeze_edge + 40, seen, exact);
    capture_check_freeze(freeze_edge, seen, exact, what);
    capture_read_pointer(0, pointer);
    check(pointer == int'((trip_frame + OPS_CAPTURE_POST - first_frame) % CAPTURE_DEPTH),
          $sformatf("%s: CAPTURE_POINTER %0d, expected %0d for the count from trip frame %0d", what, pointer,
                    (trip_frame + OPS_CAPTURE_POST - first_frame) % CAPTURE_DEPTH, trip_frame));
    read_chan(0, REG_CH_STATUS, value);
    check(value[CH_STATUS_CAPTURE_REPLACED] && value[CH_STATUS_CAPTURE_FROZEN],
          $sformatf("%s: CH_STATUS %h", what, value));
    note($sformatf("%s: TRIP_TIME %0d, trip frame %0d, frozen at edge %0d with pointer %0d, capture_replaced", what,
                   trip_time, trip_frame, freeze_edge, pointer));
    interlocks.close_chain(0, $urandom_range(12499, 1));
    wait_clock(p.e + 8);
    ops_rearm(0, what);
  endtask

  // PULSE-VS
  // The groups of the vector-sum loop test on their shared amplifiers, each leader
  // in pulsed operation. The fill carries no collapse flag here, because each
  // member's own threshold is set from its flat top after the first pulse.
  task automatic ops_group_start(input int groups);
    int amps[OPS_SEGMENTS];
    int leader;
    logic [31:0] banks;
    plant_on = 1'b1;
    start_synth(HOLD_IQ_FREQ_WORD);
    banks = vsum_group_banks(groups);
    for (int g = 0; g < groups; g++) begin
      vsum_plant_group(g);
      vsum_write_group(g);
      leader = VSUM_GROUP_LEADER[g];
      write_chan(leader, REG_PULSE_DELAY, 32'(OPS_DELAY));
      write_chan(leader, REG_PULSE_CTRL, ops_ctrl(1'b1, 1'b0));
      for (int j = 0; j < VSUM_MEMBERS; j++) write_chan(VSUM_GROUP_CHANNEL[g][j], REG_COLLAPSE_FRAMES, OPS_COLLAPSE_FRAMES);
    end
    commit_and_wait(banks, 40);
    for (int g = 0; g < groups; g++) begin
      pulse_state_t st;
      leader = VSUM_GROUP_LEADER[g];
      for (int k = 0; k < OPS_SEGMENTS; k++) amps[k] = OPS_VS_AMP[g][k];
      ops_wait_clear(leader);
      pulse_read_state(leader, st);
      pulse_write_table(leader, !st.active_half, ops_table(amps, OPS_VS_PHASE[g], 1'b0), "group table");
      ops_swap(leader);
    end
  endtask

  // LEADER'S PULSED OPERATION OFF AND ON
  // The leader's enable is committed off in idle and on again while the group stands, and
  // the followers leave and enter pulsed operation with it. Off, the leader starts as after
  // a re-arm whose R is the copy clock: its DAC is zero through edge R + 13, and with no
  // ramp step the frame whose vector-sum output comes in clock R + 13 takes the whole
  // setpoint to the DAC at edge R + 26. Each member's established flag then waits for its
  // own field. A follower's ramp is held at zero and its SP_AMP is 0, so its flag needs
  // only the field.
  localparam int OPS_GROUP_FILL = 1200;  // clocks of established and field reads after the landing
  localparam int OPS_GROUP_CW = 3000;  // clocks from the landing to the CW checks

  task automatic ops_group_enable(input int threshold[NUM_CHANNELS]);
    ops_pulse_t p;
    int leader;
    int members[$];
    int ch;
    int tripped;
    int quiet;
    int early[NUM_CHANNELS];
    int late[NUM_CHANNELS];
    longint set_at[NUM_CHANNELS];
    longint above_at[NUM_CHANNELS];
    longint count_before;
    longint count;
    longint boundary;
    longint done;
    longint from;
    longint first;
    logic [31:0] value;
    logic [31:0] field;
    real setpoint_drive;
    real drive;
    string what;

    leader = VSUM_GROUP_LEADER[0];
    for (int j = 0; j < VSUM_MEMBERS; j++) members.push_back(VSUM_GROUP_CHANNEL[0][j]);
    setpoint_drive = real'(VSUM_SP_AMP[0]) / CORDIC_GAIN;
    ops_read_count(leader, count_before);
    ops_clear_dac();
    record_dac = 1'b1;
    from = clock_count + 2;

    // Off in idle
    what = $sformatf("leader %0d pulsed operation off in idle", leader);
    write_chan(leader, REG_PULSE_CTRL, ops_ctrl(1'b0, 1'b0));
    boundary = ((clock_count + 40) / SLOT_CLOCKS + 1) * SLOT_CLOCKS;
    commit_at(32'h1 << (COMMIT_CHAN_BIT + leader), boundary);
    foreach (members[j]) begin
      set_at[members[j]] = -1;
      above_at[members[j]] = -1;
      early[members[j]] = 0;
      late[members[j]] = 0;
    end
    tripped = 0;
    done = clock_count;
    while (done < boundary + OPS_GROUP_FILL) begin
      foreach (members[j]) begin
        ch = members[j];
        timed_read(chan_addr(ch, REG_CH_STATE), value, done);
        if (value[CH_STATE_TRIPPED]) tripped++;
        if (value[CH_STATE_ESTABLISHED] && set_at[ch] < 0) set_at[ch] = done;
        if (!value[CH_STATE_ESTABLISHED] && above_at[ch] >= 0 && done > above_at[ch] + FRAME_CLOCKS + 2) late[ch]++;
        timed_read(chan_addr(ch, REG_CAV_AMP), field, done);
        if (value[CH_STATE_ESTABLISHED] && int'(field[17:0]) <= threshold[ch]) early[ch]++;
        if (int'(field[17:0]) > threshold[ch] && above_at[ch] < 0) above_at[ch] = done;
      end
    end
    check(tripped == 0, $sformatf("%s: %0d CH_STATE reads show a trip", what, tripped));
    foreach (members[j]) begin
      ch = members[j];
      note($sformatf("%s: landing in clock %0d, channel %0d field first read above %0d in clock %0d, established first read in clock %0d",
                     what, boundary, ch, threshold[ch], above_at[ch], set_at[ch]));
      check(early[ch] == 0 && late[ch] == 0 && set_at[ch] > boundary && above_at[ch] > boundary,
            $sformatf("%s: channel %0d established first read in clock %0d, field above %0d from clock %0d, landing %0d; %0d reads set before the field, %0d clear over a frame after it",
                      what, ch, set_at[ch], threshold[ch], above_at[ch], boundary, early[ch], late[ch]));
    end

    // The leader's DAC from the landing
    ops_expect_dac_zero(leader, from, boundary + 12, what);
    for (longint e = boundary + 13; e <= boundary + 28; e++) begin
      drive = ops_dac_drive(leader, e);
      check(e <= boundary + 24 ? drive >= 0.0 && drive < 0.5 * setpoint_drive : drive > 0.5 * setpoint_drive,
            $sformatf("%s: leader drive %.0f at edge %0d, landing %0d, whole setpoint %.0f", what, drive, e, boundary,
                      setpoint_drive));
    end

    // A trigger in CW is ignored by every member, and the leader's drive runs on through it.
    ops_trigger_at(ops_next_edge(40), p);
    wait_clock(p.e + 8);
    quiet = 0;
    for (longint e = p.t; e <= p.e + 4; e++) if (ops_dac_drive(leader, e) <= real'(OPS_DRIVE_FLOOR)) quiet++;
    check(quiet == 0, $sformatf("%s: %0d leader DAC words without a drive from the ignored trigger's clock %0d to %0d",
                                what, quiet, p.t, p.e + 4));
    ops_read_count(leader, count);
    check(count == count_before, $sformatf("%s: leader PULSE_COUNT %0d, %0d before", what, count, count_before));
    ops_expect_state(leader, PULSE_IDLE, -1, -1, 1'b0, what);
    foreach (members[j]) ops_expect_events(members[j], 1'b0, 1'b0, 1'b0, 1'b0, $sformatf("%s, trigger ignored", what));

    // CW on the group's sum
    wait_clock(boundary + OPS_GROUP_CW);
    foreach (members[j]) begin
      ch = members[j];
      read_chan(ch, REG_VS_AMP, field);
      check(real'(field[17:0]) > 0.95 * real'(VSUM_SP_AMP[0]) && real'(field[17:0]) < 1.05 * real'(VSUM_SP_AMP[0]),
            $sformatf("%s: channel %0d VS_AMP %0d in CW, setpoint %0d", what, ch, field[17:0], VSUM_SP_AMP[0]));
      expect_state(ch, 1'b0, 1'b1, $sformatf("%s, CW", what));
      vsum_expect_role(ch, ch == leader ? VS_LEADER : VS_FOLLOWER, what);
    end

    // On again: every member held with the flag clear, and the field decays without a trip.
    what = $sformatf("leader %0d pulsed operation on again", leader);
    write_chan(leader, REG_PULSE_CTRL, ops_ctrl(1'b1, 1'b0));
    boundary = ((clock_count + 40) / SLOT_CLOCKS + 1) * SLOT_CLOCKS;
    commit_at(32'h1 << (COMMIT_CHAN_BIT + leader), boundary);
    wait_clock(boundary + 1);
    foreach (members[j]) expect_state(members[j], 1'b0, 1'b0, $sformatf("%s, first reads", what));
    wait_clocks(OPS_REARM_WAIT + 4 * 3 * OPS_COLLAPSE_FRAMES);
    foreach (members[j]) begin
      ch = members[j];
      expect_state(ch, 1'b0, 1'b0, $sformatf("%s, field decayed", what));
      read_chan(ch, REG_CAV_AMP, field);
      check(int'(field[17:0]) < threshold[ch], $sformatf("%s: channel %0d field %0d after the decay, threshold %0d", what,
                                                         ch, field[17:0], threshold[ch]));
      ops_expect_events(ch, 1'b0, 1'b0, 1'b0, 1'b0, what);
    end
    ops_expect_state(leader, PULSE_IDLE, -1, -1, 1'b0, what);
    for (longint e = boundary - 4; e < boundary; e++) begin
      check(ops_dac_drive(leader, e) > real'(OPS_DRIVE_FLOOR),
            $sformatf("%s: leader drive %.0f at edge %0d before the landing", what, ops_dac_drive(leader, e), e));
    end

    // The next pulse of the group plays whole with the flags clear on its flat top.
    what = $sformatf("group 0 pulse after leader %0d pulsed operation on again", leader);
    ops_trigger_at(ops_next_edge(40), p);
    wait_clock(ops_segment_start(p.s0, 2) + 160);
    foreach (members[j]) begin
      ch = members[j];
      read_chan(ch, REG_CAV_AMP, field);
      read_chan(ch, REG_CH_STATE, value);
      check(!value[CH_STATE_ESTABLISHED] && !value[CH_STATE_TRIPPED] && int'(field[17:0]) > threshold[ch],
            $sformatf("%s: channel %0d CH_STATE %h with the field %0d on the flat top, threshold %0d", what, ch, value,
                      field[17:0], threshold[ch]));
    end
    wait_clock(p.e + 4);
    ops_expect_state(leader, PULSE_IDLE, OPS_SEGMENTS - 1, -1, 1'b0, what);
    ops_expect_events(leader, 1'b0, 1'b1, 1'b0, 1'b0, what);
    ops_read_count(leader, count);
    check(count == count_before + 1, $sformatf("%s: leader PULSE_COUNT %0d, %0d before the enable fell", what, count,
                                               count_before));
    ops_expect_dac_zero(leader, boundary, p.s0 + OPS_FIRST_DRIVE - 1, what);
    first = ops_first_drive(leader, p.s0 + OPS_FIRST_DRIVE, p.e);
    check(first >= p.s0 + OPS_FIRST_DRIVE && first <= p.s0 + OPS_DRIVE_BY,
          $sformatf("%s: leader first drive at edge %0d, S0 %0d", what, first, p.s0));
    ops_expect_dac_zero(leader, p.e + 1, p.e + 3, what);
    foreach (members[j]) begin
      ch = members[j];
      if (ch == leader) continue;
      ops_expect_events(ch, 1'b0, 1'b0, 1'b0, 1'b0, what);
      ops_read_count(ch, count);
      check(count == 0, $sformatf("%s: follower %0d PULSE_COUNT %0d", what, ch, count));
      ops_expect_dac_zero(ch, from, p.e + 3, $sformatf("%s, follower", what));
    end
    record_dac = 1'b0;
    foreach (members[j]) ops_clear_status(members[j]);
  endtask

  // LEAVING A GROUP IN PULSED OPERATION
  // A follower whose own enable is set leaves the group in the leader's idle. It is in its
  // own pulsed operation from the landing, held with the established flag clear. The table
  // written while it followed is not valid until a swap, so the next trigger is refused
  // and the one after a swap command plays it.
  task automatic ops_group_leave(input int ch, input int threshold[NUM_CHANNELS]);
    ops_pulse_t p;
    pulse_state_t st;
    pulse_table_t segments;
    int leader;
    int amps[OPS_SEGMENTS];
    longint boundary;
    longint from;
    longint first;
    longint count;
    longint leader_count;
    logic [31:0] value;
    logic [31:0] field;
    string what;

    leader = VSUM_GROUP_LEADER[0];
    what = $sformatf("follower %0d leaves group 0 with its own enable set", ch);
    for (int k = 0; k < OPS_SEGMENTS; k++) amps[k] = OPS_VS_AMP[0][k];
    segments = ops_table(amps, OPS_VS_PHASE[0], 1'b0);
    for (int j = 0; j < VSUM_MEMBERS; j++) ops_clear_status(VSUM_GROUP_CHANNEL[0][j]);

    // Table into the shadow half while the channel follows
    pulse_read_state(ch, st);
    check(st.active_half == 1'b0 && !st.valid && !st.pending,
          $sformatf("%s: PULSE_STATE half %0d valid %0d pending %0d before the table", what, st.active_half, st.valid,
                    st.pending));
    pulse_write_table(ch, 1'b1, segments, $sformatf("%s, table", what));
    foreach (segments[k]) pulse_expect_segment(ch, 1'b1, k, segments[k], $sformatf("%s, table", what));

    // Own bank: standalone, pulsed, with the pulsed gains
    write_chan(ch, REG_KP_RE, 32'(OPS_KP_RE));
    write_chan(ch, REG_KP_IM, 32'(OPS_KP_IM));
    write_chan(ch, REG_KI_RE, 32'(OPS_KI_RE));
    write_chan(ch, REG_KI_IM, 32'(OPS_KI_IM));
    write_chan(ch, REG_PULSE_DELAY, 32'(OPS_DELAY));
    write_chan(ch, REG_PULSE_CTRL, ops_ctrl(1'b1, 1'b0));
    write_chan(ch, REG_VS_CTRL, vsum_ctrl_word(ch, 0));
    ops_clear_dac();
    record_dac = 1'b1;
    from = clock_count + 2;
    boundary = ((clock_count + 40) / SLOT_CLOCKS + 1) * SLOT_CLOCKS;
    commit_at(32'h1 << (COMMIT_CHAN_BIT + ch), boundary);
    wait_clock(boundary + 1);
    expect_state(ch, 1'b0, 1'b0, what);
    vsum_expect_role(ch, VS_STANDALONE, what);
    vsum_expect_role(leader, VS_LEADER, what);
    pulse_read_state(ch, st);
    check(st.state == PULSE_IDLE && st.active_half == 1'b0 && !st.valid && !st.pending && !st.busy,
          $sformatf("%s: PULSE_STATE state %0d half %0d valid %0d pending %0d busy %0d at the landing", what, st.state,
                    st.active_half, st.valid, st.pending, st.busy));
    ops_expect_events(ch, 1'b0, 1'b0, 1'b0, 1'b0, what);

    // No valid table and no swap pending: refused, while the leader plays its pulse
    ops_read_count(leader, leader_count);
    ops_trigger_at(ops_next_edge(40), p);
    wait_clock(ops_segment_start(p.s0, 2) + 160);
    read_chan(ch, REG_CAV_AMP, field);
    read_chan(ch, REG_CH_STATE, value);
    check(!value[CH_STATE_ESTABLISHED] && !value[CH_STATE_TRIPPED] && int'(field[17:0]) > threshold[ch],
          $sformatf("%s: CH_STATE %h with the field %0d in the leader's flat top, threshold %0d", what, value,
                    field[17:0], threshold[ch]));
    ops_expect_state(ch, PULSE_IDLE, -1, 0, 1'b0, $sformatf("%s, trigger refused", what));
    wait_clock(p.e + 4);
    ops_expect_events(ch, 1'b0, 1'b0, 1'b0, 1'b1, $sformatf("%s, trigger refused", what));
    ops_read_count(ch, count);
    check(count == 0, $sformatf("%s: PULSE_COUNT %0d after the refused trigger", what, count));
    ops_expect_events(leader, 1'b0, 1'b1, 1'b0, 1'b0, $sformatf("%s, leader", what));
    ops_read_count(leader, count);
    check(count == leader_count + 1, $sformatf("%s: leader PULSE_COUNT %0d, %0d before", what, count, leader_count));
    expect_tripped(VSUM_GROUP_CHANNEL[0][1], 1'b0, $sformatf("%s, remaining follower", what));

    // Swap commanded: the next trigger swaps the table in and plays it
    ops_clear_status(ch);
    ops_swap(ch);
    ops_expect_state(ch, PULSE_IDLE, -1, 0, 1'b1, $sformatf("%s, swap commanded", what));
    ops_trigger_at(ops_next_edge(40), p);
    wait_clock(ops_segment_start(p.s0, 2) + 160);
    ops_expect_state(ch, PULSE_SEGMENT, 2, 1, 1'b0, $sformatf("%s, own pulse", what));
    read_chan(ch, REG_CAV_AMP, field);
    read_chan(ch, REG_CH_STATE, value);
    check(!value[CH_STATE_ESTABLISHED] && !value[CH_STATE_TRIPPED] && int'(field[17:0]) > threshold[ch],
          $sformatf("%s: CH_STATE %h with the field %0d on its own flat top, threshold %0d", what, value, field[17:0],
                    threshold[ch]));
    wait_clock(p.e + 4);
    pulse_read_state(ch, st);
    check(st.state == PULSE_IDLE && st.segment == OPS_SEGMENTS - 1 && st.active_half == 1'b1 && st.valid
          && !st.pending && !st.busy,
          $sformatf("%s: PULSE_STATE state %0d segment %0d half %0d valid %0d pending %0d busy %0d after its pulse", what,
                    st.state, st.segment, st.active_half, st.valid, st.pending, st.busy));
    ops_expect_events(ch, 1'b0, 1'b1, 1'b0, 1'b0, $sformatf("%s, own pulse", what));
    ops_read_count(ch, count);
    check(count == 1, $sformatf("%s: PULSE_COUNT %0d after its own pulse", what, count));
    ops_expect_dac_zero(ch, from, p.s0 + OPS_FIRST_DRIVE - 1, what);
    first = ops_first_drive(ch, p.s0 + OPS_FIRST_DRIVE, p.e);
    check(first >= p.s0 + OPS_FIRST_DRIVE && first <= p.s0 + OPS_DRIVE_BY,
          $sformatf("%s: first drive of its own pulse at edge %0d, S0 %0d", what, first, p.s0));
    ops_expect_dac_zero(ch, p.e + 1, p.e + 3, $sformatf("%s, after E", what));
    expect_state(ch, 1'b0, 1'b0, $sformatf("%s, after its own pulse", what));
    record_dac = 1'b0;
    note($sformatf("%s: trigger refused without a valid table, then its own pulse from S0 %0d, first drive at edge %0d",
                   what, p.s0, first));
  endtask

  task automatic test_pulse_vs();
    ops_pulse_t pulses[OPS_VS_PULSES];
    ops_pulse_t p;
    int groups;
    int channels[$];
    int leader;
    int follower;
    int threshold[NUM_CHANNELS];
    real rms;
    real peak;
    real peak_amp;
    real peak_phase;
    logic [31:0] value;
    logic [31:0] banks;
    longint trip_time;
    longint leader_time;
    longint count;
    string what;

    groups = vsum_groups();
    ops_start_monitor(1.0);
    for (int g = 0; g < groups; g++) begin
      for (int j = 0; j < VSUM_MEMBERS; j++) begin
        ops_beam_scale[VSUM_GROUP_CHANNEL[g][j]] = OPS_VS_BEAM_AMP[g][j];
      end
    end
    ops_group_start(groups);
    check(clock_count + 8 < OPS_VS_EDGES[0], $sformatf("set-up ran to clock %0d, first edge %0d", clock_count,
                                                       OPS_VS_EDGES[0]));
    for (int j = 0; j < OPS_VS_PULSES; j++) begin
      ops_trigger_at(OPS_VS_EDGES[j], pulses[j]);
      ops_beam.add(pulses[j].s0);
      if (j == 0) begin
        for (int g = 0; g < groups; g++) begin
          channels.delete();
          for (int k = 0; k < VSUM_MEMBERS; k++) channels.push_back(VSUM_GROUP_CHANNEL[g][k]);
          ops_set_beam_phase(channels, pulses[0].s0);
        end

        // Collapse thresholds at the ratio of the table's flat top to each member's own field
        wait_clock(ops_segment_start(pulses[0].s0, 2) + 200);
        banks = '0;
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          read_chan(ch, REG_CAV_AMP, value);
          threshold[ch] = int'(real'(value[17:0]) * real'(OPS_COLLAPSE_THRESHOLD) / real'(OPS_AMP[2]));
          check(threshold[ch] > 1000, $sformatf("channel %0d flat-top field %0d", ch, value[17:0]));
          write_chan(ch, REG_COLLAPSE_THRESHOLD, 32'(threshold[ch]));
          banks[COMMIT_CHAN_BIT+ch] = 1'b1;
        end
        wait_clock(pulses[0].e + 8);
        commit_and_wait(banks, 40);
      end
      wait_clock(OPS_VS_EDGES[j] + 8);
    end
    wait_clock(OPS_VS_END_CLOCK);

    for (int g = 0; g < groups; g++) begin
      channels.delete();
      for (int j = 0; j < VSUM_MEMBERS; j++) channels.push_back(VSUM_GROUP_CHANNEL[g][j]);
      leader = VSUM_GROUP_LEADER[g];
      for (int j = 0; j < OPS_VS_PULSES; j++) begin
        ops_pulse_stats(channels, pulses[j].s0, rms, peak, peak_amp, peak_phase);
        check(abs_real(rms - OPS_VS_RMS[g][j]) <= OPS_TOLERANCE * OPS_VS_RMS[g][j],
              $sformatf("group %0d pulse %0d flat-top rms error %.1f, model %.1f", g, j + 1, rms, OPS_VS_RMS[g][j]));
        check(abs_real(peak - OPS_VS_PEAK[g][j]) <= OPS_TOLERANCE * OPS_VS_PEAK[g][j],
              $sformatf("group %0d pulse %0d flat-top peak error %.1f, model %.1f", g, j + 1, peak, OPS_VS_PEAK[g][j]));
        if (j == OPS_VS_PULSES - 1) begin
          note($sformatf("pulse-vs group %0d (leader %0d): flat-top rms %.1f peak %.1f, model %.1f and %.1f", g, leader,
                         rms, peak, OPS_VS_RMS[g][j], OPS_VS_PEAK[g][j]));
        end
      end
      ops_expect_events(leader, 1'b0, 1'b1, 1'b0, 1'b0, $sformatf("group %0d leader", g));
      for (int j = 0; j < VSUM_MEMBERS; j++) begin
        if (VSUM_GROUP_CHANNEL[g][j] == leader) continue;
        follower = VSUM_GROUP_CHANNEL[g][j];
        expect_tripped(follower, 1'b0, $sformatf("group %0d follower %0d after the pulses", g, follower));
        ops_read_count(follower, count);
        check(count == 0, $sformatf("follower %0d PULSE_COUNT %0d", follower, count));
        ops_expect_events(follower, 1'b0, 1'b0, 1'b0, 1'b0, $sformatf("group %0d follower", g));
      end
      ops_read_count(leader, count);
      check(count == OPS_VS_PULSES, $sformatf("leader %0d PULSE_COUNT %0d", leader, count));
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) ops_clear_status(ch);

    // A follower's collapse in its leader's flat top trips the group and stops the pulse.
    follower = VSUM_GROUP_CHANNEL[0][1];
    leader = VSUM_GROUP_LEADER[0];
    what = $sformatf("collapse of follower %0d in the flat top of leader %0d", follower, leader);
    ops_trigger_at(ops_next_edge(40), p);
    remove_cavity_input(follower, (ops_segment_start(p.s0, 2) + 4 * 10) / 4);
    wait_clock(p.e + 8);
    read_trip_time(follower, trip_time);
    read_trip_time(leader, leader_time);
    expect_cause(follower, CAUSE_COLLAPSE, CAUSE_COLLAPSE | CAUSE_GROUP, what);
    expect_cause(leader, CAUSE_GROUP, CAUSE_GROUP, what);
    check(leader_time == trip_time + 1 && ops_segment_at(p, leader_time + 1) == 2,
          $sformatf("%s: follower TRIP_TIME %0d, leader %0d, flat top from %0d", what, trip_time, leader_time,
                    ops_segment_start(p.s0, 2)));
    ops_expect_events(leader, 1'b1, 1'b0, 1'b1, 1'b0, what);
    ops_expect_state(leader, PULSE_IDLE, 2, -1, 1'b0, what);
    for (int g = 1; g < groups; g++) begin
      expect_tripped(VSUM_GROUP_LEADER[g], 1'b0, $sformatf("%s, leader of group %0d", what, g));
      ops_expect_events(VSUM_GROUP_LEADER[g], 1'b0, 1'b1, 1'b0, 1'b0, $sformatf("%s, leader of group %0d", what, g));
    end
    note($sformatf("%s: follower trips at %0d, the leader at %0d and its pulse stops in segment 2", what, trip_time,
                   leader_time));

    // Group 0 re-armed, followers first, with the follower's pickup back
    adc_forced[1+2*follower] = 1'b0;
    for (int j = 0; j < VSUM_MEMBERS; j++) begin
      if (VSUM_GROUP_CHANNEL[0][j] != leader) ops_rearm(VSUM_GROUP_CHANNEL[0][j], what);
    end
    ops_rearm(leader, what);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) ops_clear_status(ch);

    ops_group_enable(threshold);
    ops_group_leave(VSUM_GROUP_CHANNEL[0][2], threshold);
  endtask
