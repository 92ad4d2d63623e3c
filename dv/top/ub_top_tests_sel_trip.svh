// Self-excited mode tests, trip group

  function automatic bit sel_trip_budget(input string name, output longint clocks);
    clocks = 0;
    case (name)
      "sel-trip":        clocks = 32000;
      "sel-trip-commit": clocks = 40000;
      "sel-dropout":     clocks = 90000;
      "sel-capture":     clocks = 26000;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic run_sel_trip_test(input string name, output bit known);
    known = 1'b1;
    case (name)
      "sel-trip":        test_sel_trip();
      "sel-trip-commit": test_sel_trip_commit();
      "sel-dropout":     test_sel_dropout();
      "sel-capture":     test_sel_capture();
      default: known = 1'b0;
    endcase
  endtask

  // SELF-EXCITED SET-UP
  // The bench cavity resonates 30 kHz above the channel frequency, so the
  // oscillation turns at baseband and every SEL_FREQ reading has a known value.
  localparam real SEL_TRIP_DETUNE_HZ = 30000.0;
  localparam real SEL_TRIP_DETUNE_FREQ = SEL_TRIP_DETUNE_HZ / (SAMPLE_RATE / 8.0) * 4294967296.0;
  localparam int SEL_TRIP_MIN_AMP = 4000;
  localparam int SEL_TRIP_AVG_LOG2 = 4;
  // Loop delay of (23 + 2 L) / 8 frames for a DAC latency L of about 60 clocks
  localparam int SEL_TRIP_DELAY = 18 * 256;
  localparam int SEL_TRIP_RAMP_STEP = 200;
  localparam int SEL_TRIP_SETTLE_CLOCKS = 2400;
  localparam int SEL_TRIP_EMPTY_CLOCKS = 1500;  // about 12 time constants of the bench cavity
  localparam int SEL_TRIP_CAL_AMP = 40000;
  localparam int SEL_TRIP_CAL_PHASE = 50000;
  localparam int SEL_TRIP_CAL_EDGES = 64;
  localparam int SEL_TRIP_LATENCY_IQ = 32;
  localparam int SEL_TRIP_LATENCY_SEL = 64;
  localparam int SEL_TRIP_CAPTURE_LATENCY = CAPTURE_LATENCY_DRIVE_AP;
  localparam int SEL_TRIP_VALID_WINDOW = 60;  // clocks after a trip before a ring-down window can complete
  localparam int SEL_TRIP_RING_CLOCKS = 900;
  localparam real SEL_TRIP_RING_TOLERANCE = 0.02;
  // The oscillation sits at the resonance, pulled by what is left of the loop
  // phase error after SEL_PHASE and SEL_DELAY.
  localparam real SEL_TRIP_PULL_TOLERANCE = 0.2;
  localparam real SEL_TRIP_WORD_TOLERANCE = 8.0;  // drive LSB outside the two bits a capture word drops

  real sel_trip_rot_re[NUM_CHANNELS];  // rotation from the DAC phasor to the drive
  real sel_trip_rot_im[NUM_CHANNELS];
  int  sel_trip_dac_offset;  // edges from 4m to the first DAC word of the drive of frame m

  // The model's loop-phase offset for the bench plant
  function automatic int sel_trip_phase();
    return SEL_PHASE_WORD;
  endfunction

  function automatic logic [1:0] sel_trip_mode(input logic [31:0] state);
    return {state[CH_STATE_MODE_HIGH], state[CH_STATE_MODE]};
  endfunction

  function automatic string sel_trip_mode_name(input logic [1:0] mode);
    case (mode)
      MODE_IQ: return "I/Q";
      MODE_AP: return "A/P";
      MODE_SEL: return "SEL";
      default: return "reserved";
    endcase
  endfunction

  function automatic real sel_trip_hz(input real freq);
    return freq * SAMPLE_RATE / 8.0 / 4294967296.0;
  endfunction

  task automatic sel_trip_read_freq(input int unsigned ch, output real freq);
    logic [31:0] value;
    read_chan(ch, REG_SEL_FREQ, value);
    freq = real'($signed(value));
  endtask

  task automatic sel_trip_write_sel(input int unsigned ch);
    write_chan(ch, REG_SEL_PHASE, 32'(sel_trip_phase()));
    write_chan(ch, REG_SEL_DELAY, 32'(SEL_TRIP_DELAY));
    write_chan(ch, REG_SEL_MIN_AMP, 32'(SEL_TRIP_MIN_AMP));
    write_chan(ch, REG_SEL_AVG_LOG2, 32'(SEL_TRIP_AVG_LOG2));
  endtask

  // DRIVE FROM THE DAC
  function automatic void sel_trip_drive(input int unsigned ch, input longint load_edge, output real re,
                                         output real im);
    real dac_re;
    real dac_im;
    dac_drive(ch, load_edge, dac_re, dac_im);
    re = dac_re * sel_trip_rot_re[ch] - dac_im * sel_trip_rot_im[ch];
    im = dac_re * sel_trip_rot_im[ch] + dac_im * sel_trip_rot_re[ch];
  endfunction

  // The channel phase against the bench carrier is fixed by the landing slot of
  // the word, so it is taken from an I/Q drive of known value. With KP of one,
  // no integrator and a zero cavity input the drive is the setpoint itself.
  task automatic sel_trip_calibrate();
    logic [31:0] banks;
    logic [31:0] value;
    longint from;
    real expected_re;
    real expected_im;
    real drive_re;
    real drive_im;
    real sum_re;
    real sum_im;
    real re;
    real im;
    real norm;
    real angle0;
    banks = commit_all_channels();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      write_chan(ch, REG_CH_CTRL, 32'(MODE_IQ));
      write_chan(ch, REG_KP_RE, 32'd1024);
      write_chan(ch, REG_KP_IM, 32'd0);
      write_chan(ch, REG_KI_RE, 32'd0);
      write_chan(ch, REG_KI_IM, 32'd0);
      write_chan(ch, REG_SP_AMP, 32'(SEL_TRIP_CAL_AMP));
      write_chan(ch, REG_SP_PHASE, 32'(SEL_TRIP_CAL_PHASE));
      write_chan(ch, REG_RAMP_AMP_STEP, 32'd0);
      write_chan(ch, REG_RAMP_PHASE_STEP, 32'd0);
    end
    commit_and_wait(banks, 40);
    wait_clocks(200);
    clear_records();
    record_dac = 1'b1;
    from = clock_count + 4;
    wait_clocks(SEL_TRIP_CAL_EDGES + 8);
    record_dac = 1'b0;

    expected_re = $floor(real'(SEL_TRIP_CAL_AMP) * $cos(2.0 * PI * real'(SEL_TRIP_CAL_PHASE) / 262144.0) / CORDIC_GAIN + 0.5);
    expected_im = $floor(real'(SEL_TRIP_CAL_AMP) * $sin(2.0 * PI * real'(SEL_TRIP_CAL_PHASE) / 262144.0) / CORDIC_GAIN + 0.5);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      read_chan(ch, REG_DRIVE_I, value);
      drive_re = sign18(value);
      read_chan(ch, REG_DRIVE_Q, value);
      drive_im = sign18(value);
      check(abs_real(drive_re - expected_re) <= 2.0 && abs_real(drive_im - expected_im) <= 2.0,
            $sformatf("channel %0d calibration drive %.0f %.0f, setpoint gives %.0f %.0f", ch, drive_re, drive_im,
                      expected_re, expected_im));
      sum_re = 0.0;
      sum_im = 0.0;
      for (longint e = from; e < from + SEL_TRIP_CAL_EDGES; e++) begin
        dac_drive(ch, e, re, im);
        sum_re += re / real'(SEL_TRIP_CAL_EDGES);
        sum_im += im / real'(SEL_TRIP_CAL_EDGES);
      end
      norm = sum_re * sum_re + sum_im * sum_im;
      sel_trip_rot_re[ch] = (expected_re * sum_re + expected_im * sum_im) / norm;
      sel_trip_rot_im[ch] = (expected_im * sum_re - expected_re * sum_im) / norm;
      check(abs_real(hypot(sel_trip_rot_re[ch], sel_trip_rot_im[ch]) - 1.0) < 0.005,
            $sformatf("channel %0d DAC amplitude %.0f for a drive of %.0f", ch, $sqrt(norm),
                      hypot(expected_re, expected_im)));
      if (ch == 0) angle0 = $atan2(sel_trip_rot_im[0], sel_trip_rot_re[0]);
      check(abs_real(wrap_deg(($atan2(sel_trip_rot_im[ch], sel_trip_rot_re[ch]) - angle0) * 180.0 / PI)) < 0.05,
            $sformatf("channel %0d carrier phase %.3f degrees from channel 0 at 1/1", ch,
                      wrap_deg(($atan2(sel_trip_rot_im[ch], sel_trip_rot_re[ch]) - angle0) * 180.0 / PI)));
    end
    note($sformatf("channel carrier %.3f degrees from the bench carrier, drive of %.0f reads %.1f at the DAC",
                   angle0 * 180.0 / PI, hypot(expected_re, expected_im), $sqrt(norm)));
  endtask

  // SEL LOOPS FROM A FRESH START
  // Every channel is calibrated with its cavity input held at zero, tripped,
  // given its loop while tripped, and re-armed on an empty cavity, so each SEL
  // loop starts fresh. Channels from `count` on stay idle.
  task automatic sel_trip_start(input int unsigned count, input bit collapse, input bit freeze_capture);
    logic [31:0] banks;
    longint done;
    plant_on = 1'b0;
    banks = commit_all_channels();
    start_synth(HOLD_IQ_FREQ_WORD);
    if (collapse) begin
      for (int ch = 0; ch < count; ch++) begin
        write_chan(ch, REG_COLLAPSE_THRESHOLD, 32'(TRIP_COLLAPSE_THRESHOLD));
        write_chan(ch, REG_COLLAPSE_FRAMES, 32'(TRIP_COLLAPSE_FRAMES));
      end
    end

    // A frozen buffer keeps the capture event out of CH_STATUS in the trip checks.
    if (freeze_capture) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        apb.write_ok(chan_addr(ch, REG_CAPTURE_CMD), 32'h1 << CAPTURE_CMD_TRIGGER);
      end
      wait_clocks(8);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        expect_read(chan_addr(ch, REG_CH_STATUS), 32'h1 << CH_STATUS_CAPTURE_FROZEN,
                    $sformatf("channel %0d capture frozen by the host", ch));
        apb.write_ok(chan_addr(ch, REG_CH_STATUS), 32'h1 << CH_STATUS_CAPTURE_FROZEN);
      end
    end

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      adc_force_word[1+2*ch] = '0;
      adc_forced[1+2*ch] = 1'b1;
      if (ch < count) cavity[ch].set_detune(SEL_TRIP_DETUNE_HZ);
    end
    plant_on = 1'b1;
    sel_trip_calibrate();

    for (int ch = 0; ch < NUM_CHANNELS; ch++) interlocks.open_chain(ch, $urandom_range(12499, 1));
    wait_clocks(16);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      expect_tripped(ch, 1'b1, $sformatf("channel %0d tripped for the SEL start", ch));
      if (ch < count) begin
        write_loop_gains(ch);
        write_chan(ch, REG_RAMP_AMP_STEP, 32'(SEL_TRIP_RAMP_STEP));
        sel_trip_write_sel(ch);
        write_chan(ch, REG_CH_CTRL, 32'(MODE_SEL));
      end else begin
        write_chan(ch, REG_SP_AMP, 32'd0);
        write_chan(ch, REG_KP_RE, 32'd0);
      end
    end
    commit_and_wait(banks, 40);
    wait_clocks(SEL_TRIP_EMPTY_CLOCKS);

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      adc_forced[1+2*ch] = 1'b0;
      interlocks.close_chain(ch, $urandom_range(12499, 1));
    end
    wait_clocks(8);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) rearm(ch, done);
    wait_clocks(REARM_WINDOW);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      expect_tripped(ch, 1'b0, $sformatf("channel %0d re-armed for the SEL start", ch));
      apb.write_ok(chan_addr(ch, REG_CH_STATUS), 32'h3F);
    end
    wait_clocks(SEL_TRIP_SETTLE_CLOCKS);
    for (int ch = 0; ch < count; ch++) sel_trip_expect_running(ch, collapse, $sformatf("channel %0d after the SEL start", ch));
  endtask

  task automatic sel_trip_expect_running(input int unsigned ch, input bit established, input string what);
    logic [31:0] state;
    logic [31:0] amp;
    real freq;
    read_chan(ch, REG_CH_STATE, state);
    read_chan(ch, REG_CAV_AMP, amp);
    sel_trip_read_freq(ch, freq);
    note($sformatf("%s: CH_STATE %h, CAV_AMP %0d, SEL_FREQ %.0f (%.0f Hz)", what, state, amp[17:0], freq,
                   sel_trip_hz(freq)));
    check(!state[CH_STATE_TRIPPED] && sel_trip_mode(state) == MODE_SEL && state[CH_STATE_SEL_VALID]
            && state[CH_STATE_ESTABLISHED] == established,
          $sformatf("%s: CH_STATE %h, expected SEL running with a valid estimate, established %0d", what, state,
                    established));
    check(real'(amp[17:0]) > 0.98 * real'(HOLD_IQ_SP_AMP) && real'(amp[17:0]) < 1.02 * real'(HOLD_IQ_SP_AMP),
          $sformatf("%s: CAV_AMP %0d, setpoint %0d", what, amp[17:0], HOLD_IQ_SP_AMP));
    check(abs_real(freq - SEL_TRIP_DETUNE_FREQ) < SEL_TRIP_PULL_TOLERANCE * SEL_TRIP_DETUNE_FREQ,
          $sformatf("%s: SEL_FREQ %.0f Hz, resonance %.0f Hz above the channel", what, sel_trip_hz(freq),
                    SEL_TRIP_DETUNE_HZ));
  endtask

  // FRESH RESTART CHECKS
  // R is the clock that ends with the edge clearing the trip. The first new
  // drive is that of the first frame whose vector-sum output (I/Q mode), or its
  // detector output otherwise, comes after R, but the ramped setpoint takes its
  // first step only at the edge ending c + 2, c the first clock after R in loop
  // frame phase 0. A frame reads the step 4 clocks after that edge at its sum
  // detector output, or 9 clocks after it at its sum output, where the
  // polar-to-I/Q conversion lies between. With no field the drives before the
  // frame that first uses the step are zero, so this frame gives the first
  // nonzero DAC word.
  function automatic longint sel_trip_ramp_frame(input logic [1:0] mode, input longint rearm_clock);
    longint step_edge;
    step_edge = loop_phase0_after(rearm_clock) + 2;
    if (mode == MODE_IQ) return (step_edge + 9 - SUM_OUT_CLOCK) / 4;
    return (step_edge + 4 - SUM_DETECTOR_CLOCK) / 4;
  endfunction

  function automatic longint sel_trip_new_frame(input logic [1:0] mode, input longint rearm_clock);
    if (mode == MODE_IQ) return (rearm_clock - SUM_OUT_CLOCK) / 4 + 1;
    return (rearm_clock - SUM_DETECTOR_CLOCK) / 4 + 1;
  endfunction

  // First nonzero DAC words of A/P and SEL restarts that wait for the DAC
  // offset of the SEL drive, which the capture finds
  longint sel_trip_pending_frame[$];
  longint sel_trip_pending_edge[$];
  string  sel_trip_pending_what[$];

  function automatic void sel_trip_check_offset(input longint frame, input longint resumed, input string what);
    check(resumed == 4 * frame + sel_trip_dac_offset,
          $sformatf("%s: first nonzero DAC word at edge %0d, the drive of frame %0d reaches the DAC at edge %0d", what,
                    resumed, frame, 4 * frame + sel_trip_dac_offset));
  endfunction

  // The DAC stays zero to the presentation of the first ramped drive and shows
  // it within the latency limit, at the DAC offset of the SEL drive outside
  // I/Q mode.
  task automatic sel_trip_first_drive(input int unsigned ch, input logic [1:0] mode, input longint zero_from,
                                      input longint rearm_done, input string what);
    longint new_frame;
    longint first_frame;
    longint first_drive;
    longint limit;
    longint resumed;
    int nonzero;
    new_frame = sel_trip_new_frame(mode, rearm_done + 1);
    first_frame = sel_trip_ramp_frame(mode, rearm_done + 1);
    if (mode == MODE_IQ) begin
      first_drive = 4 * first_frame + DRIVE_CLOCK_IQ;
      limit = 4 * first_frame + 3 + SEL_TRIP_LATENCY_IQ;
    end else begin
      first_drive = 4 * first_frame + DRIVE_CLOCK_AP;
      limit = 4 * first_frame + 3 + SEL_TRIP_LATENCY_SEL;
    end
    check(first_frame >= new_frame, $sformatf("%s: first ramped frame %0d before the first new drive %0d", what,
                                              first_frame, new_frame));
    nonzero = 0;
    resumed = -1;
    for (longint e = zero_from; e <= limit; e++) begin
      if (!dac_log[ch].exists(e)) begin
        check(1'b0, $sformatf("%s: no DAC record at edge %0d", what, e));
        return;
      end
      if (e <= first_drive + 1 && dac_log[ch][e] !== '0) nonzero++;
      if (e > first_drive + 1 && resumed < 0 && dac_log[ch][e] !== '0) resumed = e;
    end
    note($sformatf("%s: re-arm in clock %0d, first new drive from frame %0d, first ramped drive from frame %0d presented in clock %0d, DAC back at edge %0d",
                   what, rearm_done, new_frame, first_frame, first_drive, resumed));
    check(nonzero == 0, $sformatf("%s: %0d nonzero DAC words from edge %0d to the first ramped drive in clock %0d",
                                  what, nonzero, zero_from, first_drive));
    check(resumed > 0, $sformatf("%s: DAC still zero at edge %0d, the latency limit for frame %0d", what, limit,
                                 first_frame));
    if (mode == MODE_IQ || resumed < 0) return;
    if (sel_trip_dac_offset >= 0) begin
      sel_trip_check_offset(first_frame, resumed, what);
    end else begin
      sel_trip_pending_frame.push_back(first_frame);
      sel_trip_pending_edge.push_back(resumed);
      sel_trip_pending_what.push_back(what);
    end
  endtask

  // With the cavity input at zero no frame is live, so every drive after the
  // re-arm keeps the fresh phase SEL_PHASE at the channel frequency.
  task automatic sel_trip_fresh_phase(input int unsigned ch, input longint rearm_done, input string what);
    longint first;
    real re;
    real im;
    real sum_re;
    real sum_im;
    real magnitude;
    real angle;
    real tolerance;
    real worst;
    real target;
    int bad;
    first = -1;
    for (longint e = rearm_done - 4; e <= rearm_done + 200; e++) begin
      if (dac_log[ch].exists(e) && dac_log[ch][e] !== '0) begin
        first = e;
        break;
      end
    end
    check(first >= 0, $sformatf("%s: no drive within 200 clocks of the re-arm", what));
    if (first < 0) return;
    target = phase18_to_deg(real'(sel_trip_phase()));
    bad = 0;
    worst = 0.0;
    for (int k = 0; k < RAMP_CHECK_FRAMES; k++) begin
      sum_re = 0.0;
      sum_im = 0.0;
      for (int word = 0; word < FRAME_CLOCKS; word++) begin
        if (!dac_log[ch].exists(first + FRAME_CLOCKS * k + word)) begin
          check(1'b0, $sformatf("%s: DAC record ends in frame %0d", what, k));
          return;
        end
        sel_trip_drive(ch, first + FRAME_CLOCKS * k + word, re, im);
        sum_re += re / real'(FRAME_CLOCKS);
        sum_im += im / real'(FRAME_CLOCKS);
      end
      magnitude = hypot(sum_re, sum_im);
      angle = wrap_deg($atan2(sum_im, sum_re) * 180.0 / PI - target);
      tolerance = 0.2 + 12.0 / max_real(magnitude, 1.0) * 180.0 / PI;
      worst = max_real(worst, abs_real(angle));
      if (abs_real(angle) > tolerance) begin
        bad++;
        if (bad <= 4) note($sformatf("%s: frame %0d drive %.0f at %.2f degrees from SEL_PHASE", what, k, magnitude, angle));
      end
    end
    note($sformatf("%s: drive phase at the DAC within %.3f degrees of SEL_PHASE over %0d frames", what, worst,
                   RAMP_CHECK_FRAMES));
    check(bad == 0, $sformatf("%s: %0d of %0d frames with the DAC phase off SEL_PHASE", what, bad, RAMP_CHECK_FRAMES));
  endtask

  // The ramp changes the drive every frame and a frame lasts two reads, so
  // of two I/Q pairs two clocks apart in the frame one belongs to one drive.
  task automatic sel_trip_register_phase(input int unsigned ch, input string what);
    logic [31:0] value;
    real drive_re[2];
    real drive_im[2];
    real angle[2];
    real tolerance[2];
    bit ok;
    for (int pair = 0; pair < 2; pair++) begin
      if (pair == 1) wait_clocks(2);
      read_chan(ch, REG_DRIVE_I, value);
      drive_re[pair] = sign18(value);
      read_chan(ch, REG_DRIVE_Q, value);
      drive_im[pair] = sign18(value);
      angle[pair] = wrap_deg($atan2(drive_im[pair], drive_re[pair]) * 180.0 / PI
                             - phase18_to_deg(real'(sel_trip_phase())));
      tolerance[pair] = 0.05 + 2.0 / max_real(hypot(drive_re[pair], drive_im[pair]), 1.0) * 180.0 / PI;
    end
    ok = 1'b0;
    for (int pair = 0; pair < 2; pair++) begin
      if (hypot(drive_re[pair], drive_im[pair]) > 100.0 && abs_real(angle[pair]) < tolerance[pair]) ok = 1'b1;
    end
    check(ok, $sformatf("%s: DRIVE_I/DRIVE_Q pairs %.0f %.0f and %.0f %.0f at %.3f and %.3f degrees from SEL_PHASE",
                        what, drive_re[0], drive_im[0], drive_re[1], drive_im[1], angle[0], angle[1]));
  endtask

  // TRACKER AROUND A TRIP
  task automatic sel_trip_poll(input int unsigned ch, input logic [9:0] offset, input int unsigned parity,
                               input int reads);
    logic [31:0] value;
    longint done;
    poll_times.delete();
    poll_values.delete();
    align_reads(parity);
    repeat (reads) begin
      timed_read(chan_addr(ch, offset), value, done);
      poll_times.push_back(done);
      poll_values.push_back(value);
    end
  endtask

  // CH_STATE reads polled across the trip: the estimate stays valid up to the
  // clock after the latch edge and is cleared from the next one on.
  function automatic void sel_trip_valid_edge(input longint trip_time, input string what);
    int ahead;
    int behind;
    int early;
    int late;
    ahead = 0;
    behind = 0;
    early = 0;
    late = 0;
    for (int i = 0; i < poll_times.size(); i++) begin
      if (poll_times[i] <= trip_time + 1) begin
        ahead++;
        if (!poll_values[i][CH_STATE_SEL_VALID]) early++;
      end else if (poll_times[i] <= trip_time + SEL_TRIP_VALID_WINDOW) begin
        behind++;
        if (poll_values[i][CH_STATE_SEL_VALID] || !poll_values[i][CH_STATE_TRIPPED]) late++;
      end
    end
    check(ahead > 0 && behind > 0 && early == 0 && late == 0,
          $sformatf("%s: sel_valid clear in %0d of %0d reads up to clock %0d and set or untripped in %0d of %0d reads after it",
                    what, early, ahead, trip_time + 1, late, behind));
  endfunction

  // The field rings down at the cavity's own offset while the channel stays
  // tripped, so windows complete again, and the estimate clears once the
  // field is no longer live. SEL_FREQ keeps the last window. The first window
  // after the clear still holds frames from before the trip, which the
  // detector pipeline delivers after it, so it lies between the oscillation
  // offset and the resonance. Every later window sees the free ring-down.
  task automatic sel_trip_ring_down(input int unsigned ch, input longint trip_time, input real oscillation,
                                    input string what);
    logic [31:0] state;
    longint done;
    longint rise;
    longint fall;
    int later;
    int off;
    int untripped;
    real freq;
    real first_freq;
    real low;
    real high;
    real worst;
    rise = -1;
    fall = -1;
    later = 0;
    off = 0;
    untripped = 0;
    worst = 0.0;
    first_freq = 0.0;
    low = min_real(oscillation, SEL_TRIP_DETUNE_FREQ) - SEL_TRIP_RING_TOLERANCE * SEL_TRIP_DETUNE_FREQ;
    high = max_real(oscillation, SEL_TRIP_DETUNE_FREQ) + SEL_TRIP_RING_TOLERANCE * SEL_TRIP_DETUNE_FREQ;
    while (clock_count < trip_time + SEL_TRIP_RING_CLOCKS) begin
      timed_read(chan_addr(ch, REG_CH_STATE), state, done);
      sel_trip_read_freq(ch, freq);
      if (!state[CH_STATE_TRIPPED]) untripped++;
      if (state[CH_STATE_SEL_VALID] && fall < 0) begin
        if (rise < 0) begin
          rise = done;
          first_freq = freq;
        end else if (freq != first_freq || later > 0) begin
          later++;
          worst = max_real(worst, abs_real(freq - SEL_TRIP_DETUNE_FREQ) / SEL_TRIP_DETUNE_FREQ);
          if (abs_real(freq - SEL_TRIP_DETUNE_FREQ) > SEL_TRIP_RING_TOLERANCE * SEL_TRIP_DETUNE_FREQ) off++;
        end
      end else if (rise >= 0 && fall < 0) begin
        fall = done;
      end
      wait_clocks(6);
    end
    sel_trip_read_freq(ch, freq);
    note($sformatf("%s: ring-down estimate valid from clock %0d to %0d (trip in %0d), first window %.0f Hz after an oscillation at %.0f Hz, later windows within %.2f%% of the resonance, SEL_FREQ kept at %.0f Hz",
                   what, rise, fall, trip_time, sel_trip_hz(first_freq), sel_trip_hz(oscillation), 100.0 * worst,
                   sel_trip_hz(freq)));
    check(untripped == 0, $sformatf("%s: channel read untripped %0d times in the ring-down", what, untripped));
    check(rise > trip_time + SEL_TRIP_VALID_WINDOW,
          $sformatf("%s: no valid ring-down estimate while tripped (first valid read in clock %0d)", what, rise));
    check(first_freq >= low && first_freq <= high,
          $sformatf("%s: first window after the trip %.0f Hz, outside %.0f to %.0f Hz", what, sel_trip_hz(first_freq),
                    sel_trip_hz(low), sel_trip_hz(high)));
    check(later > 0 && off == 0,
          $sformatf("%s: %0d of %0d readings of later ring-down windows off the resonance by more than %.0f%%", what,
                    off, later, 100.0 * SEL_TRIP_RING_TOLERANCE));
    check(fall > rise, $sformatf("%s: estimate still valid %0d clocks after the trip with the cavity empty", what,
                                 SEL_TRIP_RING_CLOCKS));
    check(abs_real(freq - SEL_TRIP_DETUNE_FREQ) < SEL_TRIP_RING_TOLERANCE * SEL_TRIP_DETUNE_FREQ,
          $sformatf("%s: SEL_FREQ %.0f Hz after the clear, the ring-down gave the resonance", what, sel_trip_hz(freq)));
  endtask

  // TRIP OF A RUNNING SEL CHANNEL
  // Interlock (source 0), collapse (1) or forward power (2). After the trip
  // the cavity input is held at zero for the re-arm, so the restart shows the
  // ramp from zero and the fresh phase, and is then released to close the loop.
  task automatic sel_trip_case(input int unsigned ch, input int source);
    logic [31:0] value;
    longint start;
    longint frame;
    longint readable;
    longint zero_from;
    longint trip_time;
    longint rearm_done;
    real oscillation;
    trip_cause_e cause;
    string what;
    case (source)
      0: what = $sformatf("SEL interlock trip of channel %0d", ch);
      1: what = $sformatf("SEL collapse trip of channel %0d", ch);
      default: what = $sformatf("SEL forward trip of channel %0d", ch);
    endcase
    read_chan(ch, REG_CH_STATE, value);
    check(value[CH_STATE_SEL_VALID] && sel_trip_mode(value) == MODE_SEL,
          $sformatf("%s: CH_STATE %h before the trip", what, value));
    sel_trip_read_freq(ch, oscillation);
    clear_records();
    record_dac = 1'b1;
    case (source)
      0: begin
        cause = CAUSE_INTERLOCK;
        start = clock_count + 100;
        frame = start / 4;
        fork
          drop_interlock(ch, start, $urandom_range(12499, 1));
          begin
            wait_clock(start - 24);
            sel_trip_poll(ch, REG_CH_STATE, $urandom_range(1, 0), 32);
          end
        join
        read_trip_time(ch, trip_time);
        check(trip_time >= start && trip_time <= start + TRIP_LATENCY_LIMIT - 1,
              $sformatf("%s: TRIP_TIME %0d, start edge %0d", what, trip_time, start));
        sel_trip_valid_edge(trip_time, what);
        zero_from = start + TRIP_LATENCY_LIMIT - 1;
      end
      1: begin
        cause = CAUSE_COLLAPSE;
        frame = (clock_count + 100) / 4;
        remove_cavity_input(ch, frame);
        poll_register(ch, REG_CAV_AMP, cavity_phase % 2);
        readable = completing_clock(1'b1, TRIP_COLLAPSE_THRESHOLD, TRIP_COLLAPSE_FRAMES, cavity_phase, what);
        read_trip_time(ch, trip_time);
        check(trip_time > 4 * frame && trip_time <= readable + TRIP_LATENCY_LIMIT - 2,
              $sformatf("%s: TRIP_TIME %0d, condition readable in clock %0d", what, trip_time, readable));
        zero_from = readable + TRIP_LATENCY_LIMIT - 2;
      end
      default: begin
        cause = CAUSE_FORWARD;
        frame = (clock_count + 100) / 4;
        scale_forward(ch, frame, TRIP_FORWARD_FAULT);
        sel_trip_poll(ch, REG_FWD_AMP, forward_phase % 2, 24);
        readable = completing_clock(1'b0, forward_threshold[ch], 1, forward_phase, what);
        read_trip_time(ch, trip_time);
        check(trip_time > 4 * frame && trip_time <= readable + TRIP_LATENCY_LIMIT - 2,
              $sformatf("%s: TRIP_TIME %0d, condition readable in clock %0d", what, trip_time, readable));
        zero_from = readable + TRIP_LATENCY_LIMIT - 2;
      end
    endcase

    // A ring-down window cannot complete this soon after the trip. The collapse
    // holds the cavity input at zero, so no window completes at all.
    read_chan(ch, REG_CH_STATE, value);
    check(!value[CH_STATE_SEL_VALID] && (source == 1 || clock_count < trip_time + SEL_TRIP_VALID_WINDOW),
          $sformatf("%s: CH_STATE %h in clock %0d, trip in %0d, expected sel_valid clear", what, value, clock_count,
                    trip_time));
    expect_cause(ch, cause, 4'(cause), what);
    expect_state(ch, 1'b1, 1'b0, what);
    expect_read(chan_addr(ch, REG_CH_STATUS), 32'h1 << CH_STATUS_TRIP, $sformatf("%s: CH_STATUS", what));
    check(trip[ch] === 1'b1 && irq === 1'b1, $sformatf("%s: trip_o %b irq_o %b", what, trip[ch], irq));
    expect_drive_zero(ch, what);
    if (source != 1) sel_trip_ring_down(ch, trip_time, oscillation, what);

    // Re-arm on a zero cavity input
    case (source)
      0: interlocks.close_chain(ch, $urandom_range(12499, 1));
      2: forward_scale[ch] = 1.0;
      default: ;
    endcase
    adc_force_word[1+2*ch] = '0;
    adc_forced[1+2*ch] = 1'b1;
    wait_clocks(SEL_TRIP_EMPTY_CLOCKS - SEL_TRIP_RING_CLOCKS);
    apb.write_ok(chan_addr(ch, REG_CH_STATUS), 32'h3F);
    rearm(ch, rearm_done);
    wait_clocks(REARM_WINDOW);
    expect_state(ch, 1'b0, 1'b0, $sformatf("%s, re-armed", what));
    expect_read(chan_addr(ch, REG_CH_STATUS), 32'h0, $sformatf("%s: re-arm accepted", what));
    expect_cause(ch, cause, 4'(cause), $sformatf("%s, kept after the re-arm", what));
    wait_clocks(48);
    sel_trip_register_phase(ch, $sformatf("%s, after the re-arm", what));
    wait_clock(rearm_done + FRAME_CLOCKS * RAMP_CHECK_FRAMES + 100);
    record_dac = 1'b0;
    check_trip_record(ch, zero_from, rearm_done, trip_time, 1'b1, what);
    sel_trip_first_drive(ch, MODE_SEL, zero_from, rearm_done, what);
    open_loop_model(1'b1, real'(SEL_TRIP_RAMP_STEP), 0.0, real'(HOLD_IQ_SP_AMP), 0.0);
    check_open_loop(ch, rearm_done, 1'b1, what);
    sel_trip_fresh_phase(ch, rearm_done, what);
    check_others(ch, 4 * frame, rearm_done + 100, what);

    // The loop closes on the cavity again.
    adc_forced[1+2*ch] = 1'b0;
    wait_clocks(SEL_TRIP_SETTLE_CLOCKS);
    sel_trip_expect_running(ch, 1'b1, $sformatf("%s, closed again", what));
  endtask

  task automatic test_sel_trip();
    longint trip_time;
    sel_trip_dac_offset = -1;
    sel_trip_start(NUM_CHANNELS, 1'b1, 1'b1);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      apb.write_ok(chan_addr(ch, REG_CH_IRQ_ENABLE), 32'h1 << CH_STATUS_TRIP);
      expect_cause(ch, CAUSE_INTERLOCK, 4'(CAUSE_INTERLOCK), $sformatf("channel %0d, trip of the SEL start", ch));
    end
    wait_clocks(4);
    check(trip === '0 && irq === 1'b0, "trip_o and irq_o low before the SEL trips");
    readable_phase(0, REG_CAV_AMP, cavity_phase);
    readable_phase(0, REG_FWD_AMP, forward_phase);
    set_forward_limits(NUM_CHANNELS);

    sel_trip_case(0, 0);
    sel_trip_case(1, 1);
    sel_trip_case(2, 2);
    for (int ch = 3; ch < NUM_CHANNELS; ch++) begin
      expect_state(ch, 1'b0, 1'b1, $sformatf("untouched channel %0d", ch));
      expect_read(chan_addr(ch, REG_CH_STATUS), 32'h0, $sformatf("CH_STATUS of untouched channel %0d", ch));
      sel_trip_expect_running(ch, 1'b1, $sformatf("untouched channel %0d", ch));
    end
    sel_trip_check_pending();
  endtask

  // TRIP ON THE COPY EDGE OF A COMMIT INTO OR OUT OF SEL
  task automatic sel_trip_copy_case(input logic [1:0] mode, input int latch_offset);
    logic [31:0] value;
    logic [31:0] amp;
    logic [1:0] old_mode;
    longint copy_edge;
    longint start;
    longint trip_time;
    longint rearm_done;
    string what;
    read_chan(0, REG_CH_STATE, value);
    old_mode = sel_trip_mode(value);
    what = $sformatf("trip on the commit from %s to %s", sel_trip_mode_name(old_mode), sel_trip_mode_name(mode));
    write_chan(0, REG_CH_CTRL, 32'(mode));
    clear_records();
    record_dac = 1'b1;
    trip_on_copy(0, 32'h1 << COMMIT_CHAN_BIT, latch_offset, copy_edge, start);
    expect_copy_trip(0, copy_edge, what, trip_time);
    read_chan(0, REG_CH_STATE, value);
    check(sel_trip_mode(value) == mode && !value[CH_STATE_SEL_VALID] && clock_count < trip_time + SEL_TRIP_VALID_WINDOW,
          $sformatf("%s: CH_STATE %h in clock %0d, expected mode %s and sel_valid clear", what, value, clock_count,
                    sel_trip_mode_name(mode)));

    remove_cavity_input(0, (clock_count + 8) / 4);
    wait_clocks(60);
    expect_drive_zero(0, what);
    interlocks.close_chain(0, $urandom_range(12499, 1));
    wait_clocks(16);
    rearm(0, rearm_done);
    wait_clock(rearm_done + FRAME_CLOCKS * RAMP_CHECK_FRAMES + 100);
    record_dac = 1'b0;
    read_chan(0, REG_CH_STATE, value);
    check(!value[CH_STATE_TRIPPED] && sel_trip_mode(value) == mode,
          $sformatf("%s: CH_STATE %h after the re-arm", what, value));
    check_trip_record(0, start + TRIP_LATENCY_LIMIT - 1, rearm_done, trip_time, 1'b0, what);
    sel_trip_first_drive(0, mode, start + TRIP_LATENCY_LIMIT - 1, rearm_done, what);
    open_loop_model(mode != MODE_IQ, real'(SEL_TRIP_RAMP_STEP), 0.0, real'(HOLD_IQ_SP_AMP), real'(HOLD_IQ_SP_PHASE));
    check_open_loop(0, rearm_done, mode != MODE_IQ, what);
    if (mode == MODE_SEL) sel_trip_fresh_phase(0, rearm_done, what);

    // The committed mode closes the loop on the cavity from an empty start, as
    // the integrators wound up in the open loop above. The A/P loop stays open,
    // because its phase loop at these gains does not start on an empty cavity.
    if (mode == MODE_AP) return;
    drop_interlock(0, clock_count + 8, $urandom_range(12499, 1));
    adc_forced[1] = 1'b0;
    wait_clocks(SEL_TRIP_EMPTY_CLOCKS);
    interlocks.close_chain(0, $urandom_range(12499, 1));
    wait_cavity_empty(0);
    rearm(0, rearm_done);
    apb.write_ok(chan_addr(0, REG_CH_STATUS), 32'h3F);
    wait_clocks(SEL_TRIP_SETTLE_CLOCKS);
    if (mode == MODE_SEL) begin
      sel_trip_expect_running(0, 1'b1, $sformatf("%s, closed again", what));
    end else begin
      read_chan(0, REG_CH_STATE, value);
      read_chan(0, REG_CAV_AMP, amp);
      note($sformatf("%s, closed again: CH_STATE %h, CAV_AMP %0d", what, value, amp[17:0]));
      check(!value[CH_STATE_TRIPPED] && value[CH_STATE_ESTABLISHED] && sel_trip_mode(value) == mode,
            $sformatf("%s, closed again: CH_STATE %h", what, value));
      check(real'(amp[17:0]) > 0.98 * real'(HOLD_IQ_SP_AMP) && real'(amp[17:0]) < 1.02 * real'(HOLD_IQ_SP_AMP),
            $sformatf("%s, closed again: CAV_AMP %0d, setpoint %0d", what, amp[17:0], HOLD_IQ_SP_AMP));
    end
  endtask

  // The SEL ramp from zero on a full cavity would trip again on collapse, so
  // the re-arm waits for the field to decay.
  task automatic sel_trip_measure_latch(output int offset);
    longint start;
    longint trip_time;
    longint done;
    start = clock_count + 40;
    drop_interlock(0, start, $urandom_range(12499, 1));
    wait_clocks(16);
    read_trip_time(0, trip_time);
    offset = int'(trip_time - start);
    note($sformatf("interlock latch %0d edges after the start edge", offset));
    check(offset >= 0 && offset < TRIP_LATENCY_LIMIT, $sformatf("interlock latch offset %0d", offset));
    interlocks.close_chain(0, $urandom_range(12499, 1));
    wait_clocks(8);
    wait_cavity_empty(0);
    rearm(0, done);
    wait_clocks(4);
    expect_tripped(0, 1'b0, "re-armed after the latch measurement");
    apb.write_ok(chan_addr(0, REG_CH_STATUS), 32'h3F);
  endtask

  task automatic test_sel_trip_commit();
    int latch_offset;
    sel_trip_dac_offset = -1;
    sel_trip_start(1, 1'b1, 1'b1);
    sel_trip_measure_latch(latch_offset);
    wait_clocks(SEL_TRIP_SETTLE_CLOCKS);
    sel_trip_expect_running(0, 1'b1, "SEL after the latch measurement");
    sel_trip_copy_case(MODE_AP, latch_offset);
    sel_trip_copy_case(MODE_SEL, latch_offset);
    sel_trip_copy_case(MODE_IQ, latch_offset);
    sel_trip_copy_case(MODE_SEL, latch_offset);
    sel_trip_check_pending();
  endtask

  // REFERENCE DROPOUT IN SEL
  // Hold freezes the word, so the channel frequency moves by no more than the
  // held word error (HELD_WORD_LIMIT_HZ). SEL takes the drive phase from the
  // cavity in every frame and only its delay term lags a frequency step, by
  // up to two windows and the loop delay, about 50 frames. That is under 1.2
  // degrees of loop phase for the held word, a gain loss below 0.03%, so the
  // field stays in the noise band it had before the loss with 0.5% of margin.
  // The re-lock moves the word by more, so the band after the return gets 2%.
  localparam longint SEL_DROP_LENGTH = 16000;  // 200 us
  localparam int SEL_DROP_STATS_CLOCKS = 2000;
  localparam int SEL_DROP_POLL_CLOCKS = 200;
  localparam real SEL_DROP_HOLD_MARGIN = 0.005;
  localparam real SEL_DROP_RELOCK_MARGIN = 0.02;
  localparam real SEL_DROP_FREQ_NOISE_HZ = 300.0;

  function automatic void sel_drop_band(input longint from, input longint to, output real mean, output real peak,
                                        output int frames);
    real sum;
    sum = 0.0;
    frames = 0;
    for (longint k = from + (3 - from % 4 + 4) % 4; k < to; k += 4) begin
      if (env_amp.exists(k)) begin
        sum += env_amp[k];
        frames++;
      end
    end
    mean = (frames > 0) ? sum / real'(frames) : 0.0;
    peak = 0.0;
    for (longint k = from + (3 - from % 4 + 4) % 4; k < to; k += 4) begin
      if (env_amp.exists(k)) peak = max_real(peak, abs_real(env_amp[k] - mean));
    end
  endfunction

  function automatic void sel_drop_check_band(input longint from, input longint to, input real mean, input real bound,
                                              input string what);
    real worst;
    int frames;
    int outside;
    worst = 0.0;
    frames = 0;
    outside = 0;
    for (longint k = from + (3 - from % 4 + 4) % 4; k < to; k += 4) begin
      if (!env_amp.exists(k)) continue;
      frames++;
      worst = max_real(worst, abs_real(env_amp[k] - mean));
      if (abs_real(env_amp[k] - mean) > bound) outside++;
    end
    note($sformatf("%s: field within %.2f%% of its mean before the loss over %0d frames, bound %.2f%%", what,
                   100.0 * worst / mean, frames, 100.0 * bound / mean));
    check(frames >= (to - from) / 4 - 1 && outside == 0,
          $sformatf("%s: %0d of %0d frames outside the band of %.2f%%, worst %.2f%%", what, outside, frames,
                    100.0 * bound / mean, 100.0 * worst / mean));
  endfunction

  task automatic test_sel_dropout();
    logic [31:0] banks;
    logic [31:0] value;
    logic [31:0] amp;
    logic [31:0] pll_state;
    longint seen;
    longint hold_end;
    longint locked_seen;
    longint stats_from;
    real freq_before;
    real freq;
    real mean;
    real peak;
    real freq_limit;
    int frames;
    int polls;
    int bad;
    void'($urandom(32'd4343));
    dropout_start(0.0, 1'b0);
    apb.write_ok(global_addr(REG_IRQ_ENABLE), 32'h0);

    // Idle channels and empty cavities, then SEL on channel 0 at 1/1
    banks = commit_all_channels();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      write_chan(ch, REG_SP_AMP, 32'd0);
      write_chan(ch, REG_KP_RE, 32'd0);
    end
    commit_and_wait(banks, 40);
    wait_clocks(SEL_TRIP_EMPTY_CLOCKS);
    for (int i = 1; i < NUM_INPUTS; i++) adc_forced[i] = 1'b0;
    cavity[0].set_detune(SEL_TRIP_DETUNE_HZ);
    write_loop_gains(0);
    write_chan(0, REG_RAMP_AMP_STEP, 32'(SEL_TRIP_RAMP_STEP));
    write_chan(0, REG_COLLAPSE_THRESHOLD, 32'(TRIP_COLLAPSE_THRESHOLD));
    write_chan(0, REG_COLLAPSE_FRAMES, 32'(TRIP_COLLAPSE_FRAMES));
    sel_trip_write_sel(0);
    write_chan(0, REG_CH_CTRL, 32'(MODE_SEL));
    commit_and_wait(32'h1 << COMMIT_CHAN_BIT, 40);
    wait_clocks(SEL_TRIP_SETTLE_CLOCKS);
    sel_trip_expect_running(0, 1'b1, "SEL with the PLL locked");
    set_forward_limits(1);
    apb.write_ok(chan_addr(0, REG_CH_STATUS), 32'h3F);

    // Qualified lock and the field's band before the loss
    wait_clocks(4 * DROP_QUALIFY + 16 * (DROP_HISTORY + 4));
    apb.read_ok(global_addr(REG_PLL_STATE), value);
    check(value[3:0] == 4'b1101, $sformatf("PLL_STATE %h before the loss, expected locked, present, enabled", value));
    sel_trip_read_freq(0, freq_before);
    apb.write_ok(global_addr(REG_STATUS), 32'h1F);
    record_envelope = 1'b1;
    stats_channel = 0;
    stats_from = clock_count;
    wait_clocks(SEL_DROP_STATS_CLOCKS);
    sel_drop_band(stats_from, clock_count, mean, peak, frames);
    note($sformatf("field %.1f before the loss, peak deviation %.2f%% over %0d frames, SEL_FREQ %.0f Hz", mean,
                   100.0 * peak / mean, frames, sel_trip_hz(freq_before)));
    check(frames > SEL_DROP_STATS_CLOCKS / 4 - 2 && peak < 0.01 * mean,
          $sformatf("field settled before the loss: peak deviation %.2f%% over %0d frames", 100.0 * peak / mean, frames));

    // Loss
    drop_clock = clock_count + 8;
    drop_return = drop_clock + SEL_DROP_LENGTH;
    reference.dropout(2 * drop_clock, 2 * SEL_DROP_LENGTH);
    wait_pll_state(PLL_STATE_HOLD, 1'b1, drop_clock + ENTRY_LIMIT + 40, seen, value);
    check(seen >= drop_clock, $sformatf("hold read back in clock %0d, source silent from clock %0d", seen, drop_clock));

    // The loop keeps running through the hold.
    freq_limit = (HELD_WORD_LIMIT_HZ + SEL_DROP_FREQ_NOISE_HZ) / (SAMPLE_RATE / 8.0) * 4294967296.0;
    polls = 0;
    bad = 0;
    while (clock_count < drop_return - SEL_DROP_POLL_CLOCKS) begin
      read_chan(0, REG_CH_STATE, value);
      read_chan(0, REG_CAV_AMP, amp);
      sel_trip_read_freq(0, freq);
      apb.read_ok(global_addr(REG_PLL_STATE), pll_state);
      polls++;
      if (value[CH_STATE_TRIPPED] || sel_trip_mode(value) != MODE_SEL || !value[CH_STATE_SEL_VALID]
          || !pll_state[PLL_STATE_HOLD] || trip[0] !== 1'b0
          || abs_real(real'(amp[17:0]) - real'(HOLD_IQ_SP_AMP)) > 0.02 * real'(HOLD_IQ_SP_AMP)
          || abs_real(freq - freq_before) > freq_limit) begin
        bad++;
        if (bad <= 4) begin
          note($sformatf("in hold at clock %0d: CH_STATE %h, PLL_STATE %h, CAV_AMP %0d, SEL_FREQ %.0f Hz", clock_count,
                         value, pll_state, amp[17:0], sel_trip_hz(freq)));
        end
      end
      wait_clocks(SEL_DROP_POLL_CLOCKS);
    end
    check(polls > 10 && bad == 0,
          $sformatf("%0d of %0d reads in hold without SEL running at the setpoint and SEL_FREQ within %.0f Hz of %.0f Hz",
                    bad, polls, sel_trip_hz(freq_limit), sel_trip_hz(freq_before)));

    // Return and re-lock
    wait_pll_state(PLL_STATE_HOLD, 1'b0, drop_return + 4 * drop_debounce + RETURN_SLACK + 40, hold_end, value);
    check(hold_end > drop_return, $sformatf("hold ends in clock %0d, source back in clock %0d", hold_end, drop_return));
    sel_drop_check_band(drop_clock, hold_end, mean, peak + SEL_DROP_HOLD_MARGIN * mean, "through the hold");
    wait_pll_state(PLL_STATE_LOCKED, 1'b1, clock_count + RELOCK_LIMIT, locked_seen, value);
    check(locked_seen > 0, $sformatf("PLL locked again within %0d clocks of the return", RELOCK_LIMIT));
    note($sformatf("reference back in clock %0d, hold low by %0d, locked by %0d", drop_return, hold_end, locked_seen));
    wait_clocks(SEL_DROP_STATS_CLOCKS);
    sel_drop_check_band(hold_end, clock_count, mean, peak + SEL_DROP_RELOCK_MARGIN * mean, "through the re-lock");
    record_envelope = 1'b0;

    expect_read(chan_addr(0, REG_CH_STATUS), 32'h0, "CH_STATUS without a trip after the dropout");
    expect_read(chan_addr(0, REG_TRIP_CAUSE), 32'h0, "TRIP_CAUSE without a trip after the dropout");
    apb.read_ok(global_addr(REG_STATUS), value);
    check(value[STATUS_REF_LOSS] && value[STATUS_REF_RETURN], $sformatf("STATUS %h shows the loss and the return", value));
    sel_trip_expect_running(0, 1'b1, "SEL after the dropout");
    sel_trip_read_freq(0, freq);
    check(abs_real(freq - freq_before) < freq_limit,
          $sformatf("SEL_FREQ %.0f Hz after the dropout, %.0f Hz before", sel_trip_hz(freq), sel_trip_hz(freq_before)));
  endtask

  // CAPTURE OF THE SEL DRIVE
  // Each case re-arms the buffer of channel 0 on the drive source, triggers at
  // the write edge of a placed frame (phase 1) or around it, and checks the
  // pointer and every word. The SEL drive has no model, so each word is
  // compared with the drive read back from the DAC, at one offset between
  // frame and DAC that the first case finds and every later case must share.
  function automatic bit sel_capture_word_ok(input int unsigned ch, input longint frame, input int offset,
                                             input logic [31:0] word);
    real re;
    real im;
    real low_re;
    real low_im;
    low_re = 4.0 * real'($signed(word[15:0]));
    low_im = 4.0 * real'($signed(word[31:16]));
    for (int j = 0; j < FRAME_CLOCKS; j++) begin
      if (!dac_log[ch].exists(4 * frame + offset + j)) return 1'b0;
      sel_trip_drive(ch, 4 * frame + offset + j, re, im);
      if (re < low_re - SEL_TRIP_WORD_TOLERANCE || re > low_re + 3.0 + SEL_TRIP_WORD_TOLERANCE) return 1'b0;
      if (im < low_im - SEL_TRIP_WORD_TOLERANCE || im > low_im + 3.0 + SEL_TRIP_WORD_TOLERANCE) return 1'b0;
    end
    return 1'b1;
  endfunction

  // A drive presented before the trip keeps its value in the record, but the
  // trip zeroes the DAC before it gets there. Such a word is compared with the
  // last two written frames that reached the DAC, extrapolated, within half a
  // percent of the drive for the turn of the phasor and the noise.
  function automatic bit sel_capture_hidden_ok(input int unsigned ch, input longint frame, input longint step,
                                               input int offset, input longint hidden_from, input logic [31:0] word,
                                               output real expected_re, output real expected_im);
    real re;
    real im;
    real sum_re[2];
    real sum_im[2];
    real tolerance;
    longint shown;
    longint gap;
    shown = frame;
    while (4 * shown + offset + FRAME_CLOCKS - 1 >= hidden_from) shown -= step;
    gap = (frame - shown) / step;
    for (int back = 0; back < 2; back++) begin
      sum_re[back] = 0.0;
      sum_im[back] = 0.0;
      for (int j = 0; j < FRAME_CLOCKS; j++) begin
        if (!dac_log[ch].exists(4 * (shown - back * step) + offset + j)) return 1'b0;
        sel_trip_drive(ch, 4 * (shown - back * step) + offset + j, re, im);
        sum_re[back] += re / real'(FRAME_CLOCKS);
        sum_im[back] += im / real'(FRAME_CLOCKS);
      end
    end
    expected_re = sum_re[0] + real'(gap) * (sum_re[0] - sum_re[1]);
    expected_im = sum_im[0] + real'(gap) * (sum_im[0] - sum_im[1]);
    tolerance = 0.005 * real'(gap) * hypot(sum_re[0], sum_im[0]) + 40.0;
    return abs_real(4.0 * real'($signed(word[15:0])) + 1.5 - expected_re) < tolerance
        && abs_real(4.0 * real'($signed(word[31:16])) + 1.5 - expected_im) < tolerance;
  endfunction

  function automatic string sel_capture_word_text(input int unsigned ch, input longint frame, input int offset,
                                                  input logic [31:0] word);
    real re;
    real im;
    if (frame < 0) return $sformatf("I %0d Q %0d, expected the zero word", $signed(word[15:0]), $signed(word[31:16]));
    if (!dac_log[ch].exists(4 * frame + offset)) return $sformatf("frame %0d outside the DAC record", frame);
    sel_trip_drive(ch, 4 * frame + offset, re, im);
    return $sformatf("I %0d Q %0d, frame %0d drive at the DAC %.1f %.1f", $signed(word[15:0]), $signed(word[31:16]),
                     frame, re / 4.0, im / 4.0);
  endfunction

  task automatic sel_capture_find_offset(input int unsigned ch, input longint frames[$], input logic [31:0] words[$],
                                         input string what);
    int found;
    int best;
    int hits;
    int used;
    found = 0;
    best = 0;
    used = 0;
    for (int a = 0; a < frames.size(); a++) if (frames[a] >= 0) used++;
    for (int offset = DRIVE_CLOCK_AP - 8; offset <= 4 + 3 + SEL_TRIP_LATENCY_SEL + 8; offset++) begin
      hits = 0;
      for (int a = 0; a < frames.size(); a++) begin
        if (frames[a] >= 0 && sel_capture_word_ok(ch, frames[a], offset, words[a])) hits++;
      end
      if (hits > best) best = hits;
      if (hits == used) begin
        found++;
        sel_trip_dac_offset = offset;
      end
    end
    check(used >= 8 && found == 1,
          $sformatf("%s: %0d DAC offsets fit all %0d drive words (best fits %0d)", what, found, used, best));
    if (found != 1) begin
      sel_trip_dac_offset = -1;
      return;
    end
    note($sformatf("%s: the drive of frame m reaches the DAC at edge 4m + %0d, latency %0d clocks", what,
                   sel_trip_dac_offset, sel_trip_dac_offset - 3));
    check(sel_trip_dac_offset - 3 <= SEL_TRIP_LATENCY_SEL,
          $sformatf("%s: SEL drive latency %0d clocks at the DAC, limit %0d", what, sel_trip_dac_offset - 3,
                    SEL_TRIP_LATENCY_SEL));
  endtask

  function automatic string sel_capture_magnitudes(input logic [31:0] words[$], input int from, input int count);
    string text;
    text = "";
    for (int a = from; a < from + count && a < words.size(); a++) begin
      text = {text, $sformatf("%s%.0f", (a == from) ? "" : " ", 4.0 * hypot(real'($signed(words[a][15:0])),
                                                                             real'($signed(words[a][31:16]))))};
    end
    return text;
  endfunction

  task automatic sel_capture_check_record(input int unsigned ch, input longint frames[$], input int post,
                                          input longint step, input longint hidden_from, input longint resume,
                                          input string what);
    logic [31:0] words[$];
    logic [31:0] value;
    int pointer;
    int expected_pointer;
    int trigger_address;
    int bad;
    int hidden;
    int ramped;
    bit ok;
    bit word_ok[$];
    real measured;
    real expected;
    real expected_re;
    real expected_im;
    expected_pointer = frames.size() - 1;
    trigger_address = expected_pointer - post;
    capture_read_pointer(ch, pointer);
    check(pointer == expected_pointer,
          $sformatf("%s: CAPTURE_POINTER %0d, expected %0d (trigger frame %0d at address %0d and %0d counted words)", what,
                    pointer, expected_pointer, frames[trigger_address], trigger_address, post));
    for (int a = 0; a <= expected_pointer; a++) begin
      capture_window_read(ch, a, value);
      words.push_back(value);
    end
    if (sel_trip_dac_offset < 0) sel_capture_find_offset(ch, frames, words, what);
    if (sel_trip_dac_offset < 0) return;
    bad = 0;
    hidden = 0;
    for (int a = 0; a <= expected_pointer; a++) begin
      if (frames[a] < 0) begin
        ok = (words[a] === 32'h0);
      end else if (4 * frames[a] + sel_trip_dac_offset + FRAME_CLOCKS - 1 >= hidden_from && frames[a] < resume) begin
        ok = sel_capture_hidden_ok(ch, frames[a], step, sel_trip_dac_offset, hidden_from, words[a], expected_re,
                                   expected_im);
        hidden++;
        if (!ok && bad < 4) begin
          note($sformatf("%s: address %0d: I %0d Q %0d, frame %0d hidden at the DAC, extrapolated %.1f %.1f", what, a,
                         $signed(words[a][15:0]), $signed(words[a][31:16]), frames[a], expected_re / 4.0,
                         expected_im / 4.0));
        end
      end else begin
        ok = sel_capture_word_ok(ch, frames[a], sel_trip_dac_offset, words[a]);
        if (!ok && bad < 4) begin
          note($sformatf("%s: address %0d: %s", what, a, sel_capture_word_text(ch, frames[a], sel_trip_dac_offset,
                                                                             words[a])));
        end
      end
      word_ok.push_back(ok);
      if (!ok) bad++;
    end
    check(bad == 0, $sformatf("%s: %0d of %0d words from address 0 differ from the drive (%0d extrapolated)", what, bad,
                              expected_pointer + 1, hidden));

    // With no field the first ramped drive is AP_KP_AMP RAMP_AMP_STEP / 2^10 at
    // SEL_PHASE, never zero, and each later frame adds one ramp step.
    for (int a = 0; a <= expected_pointer; a++) begin
      if (frames[a] >= resume) begin
        check(words[a] !== 32'h0,
              $sformatf("%s: first ramped drive word, frame %0d at address %0d, is zero, the words from it have magnitudes %s",
                        what, frames[a], a, sel_capture_magnitudes(words, a, 4)));
        break;
      end
    end
    open_loop_model(1'b1, real'(SEL_TRIP_RAMP_STEP), 0.0, real'(HOLD_IQ_SP_AMP), 0.0);
    bad = 0;
    ramped = 0;
    for (int a = 0; a <= expected_pointer; a++) begin
      if (frames[a] < resume || frames[a] - resume >= RAMP_CHECK_FRAMES) continue;
      ramped++;
      measured = hypot(4.0 * real'($signed(words[a][15:0])) + 1.5, 4.0 * real'($signed(words[a][31:16])) + 1.5);
      expected = hypot(model_drive_re[frames[a]-resume], model_drive_im[frames[a]-resume]);
      if (abs_real(measured - expected) > 0.01 * expected + RAMP_TOLERANCE_LSB) begin
        bad++;
        if (bad <= 4) begin
          note($sformatf("%s: address %0d: frame %0d drive %.0f, ramp from frame %0d gives %.0f", what, a, frames[a],
                         measured, resume, expected));
        end
      end
    end
    if (ramped > 0) begin
      note($sformatf("%s: %0d words from the first ramped frame %0d checked against the ramp from zero", what, ramped,
                     resume));
    end
    check(bad == 0, $sformatf("%s: %0d of %0d words from frame %0d off the ramp from zero", what, bad, ramped, resume));
    if (pointer - post >= 0 && pointer - post <= expected_pointer) begin
      check(word_ok[pointer-post] && (frames[trigger_address] < 0) == (words[pointer-post] === 32'h0),
            $sformatf("%s: word at CAPTURE_POINTER - %0d (address %0d) is not the trigger frame %0d", what, post,
                      pointer - post, frames[trigger_address]));
    end else begin
      check(1'b0, $sformatf("%s: CAPTURE_POINTER - %0d is address %0d, outside the %0d words written since the re-arm",
                            what, post, pointer - post, expected_pointer + 1));
    end
    note($sformatf("%s: trigger frame %0d at address %0d, pointer %0d", what, frames[trigger_address], trigger_address,
                   pointer));
  endtask

  localparam int SEL_CAPTURE_EMPTY_CLOCKS = 64;  // detector outputs after this see only the zero input

  // A trip case places the latch at `phase` clocks after a presentation and,
  // for a rearm_phase of 0 or more, re-arms the channel that many clocks before
  // a sum detector output while the count runs.
  task automatic sel_capture_case(input int unsigned ch, input int decim_log2, input int post, input bit by_trip,
                                  input int phase, input int rearm_phase, input longint latch_offset);
    longint step;
    longint rearm_clock;
    longint first;
    longint planned;
    longint trigger;
    longint trigger_frame;
    longint freeze_edge;
    longint channel_rearm;
    longint resume;
    longint done;
    longint seen;
    bit exact;
    longint frames[$];
    int zero_words;
    int new_drives;
    logic [31:0] value;
    string what;
    step = longint'(1) << decim_log2;
    what = $sformatf("SEL drive, decimation 2^%0d, post %0d", decim_log2, post);
    if (!by_trip) what = $sformatf("%s, host trigger %0d clocks after a presentation", what, phase);
    else what = $sformatf("%s, trip %0d clocks after a presentation", what, phase);
    if (by_trip && rearm_phase < 0) what = {what, ", no re-arm"};
    if (by_trip && rearm_phase >= 0) what = $sformatf("%s, re-arm %0d clocks before a detector output", what, rearm_phase);
    write_chan(ch, REG_CAPTURE_CTRL, capture_ctrl(CAPTURE_DRIVE, decim_log2, post));
    commit_and_wait(32'h1 << (COMMIT_CHAN_BIT + ch), 40);
    clear_records();
    record_dac = 1'b1;
    capture_rearm_clear(ch, SEL_TRIP_CAPTURE_LATENCY, rearm_clock);
    first = capture_first_frame(SEL_TRIP_CAPTURE_LATENCY, rearm_clock);
    planned = capture_write_edge(SEL_TRIP_CAPTURE_LATENCY, first + CAPTURE_LEAD_WORDS * step) - 1 + phase;

    if (by_trip) begin
      check(clock_count < planned - latch_offset - 1, $sformatf("%s: trip planned for clock %0d too late", what, planned));
      capture_trip_at(ch, planned, latch_offset, trigger);
    end else begin
      check(clock_count < planned - 3, $sformatf("%s: trigger planned for clock %0d too late", what, planned));
      wait_clock(planned - 3);
      timed_write(chan_addr(ch, REG_CAPTURE_CMD), 32'h1 << CAPTURE_CMD_TRIGGER, done);
      trigger = done + 1;
    end
    check(trigger == planned, $sformatf("%s: trigger acts in clock %0d, planned %0d", what, trigger, planned));
    trigger_frame = capture_trigger_frame(SEL_TRIP_CAPTURE_LATENCY, first, decim_log2, trigger);
    freeze_edge = (post == 0) ? trigger : capture_write_edge(SEL_TRIP_CAPTURE_LATENCY, trigger_frame + post * step);

    // The cavity input goes to zero for the re-arm, so that the amplitude loop
    // sees no field. The new drives are zero up to the first frame that uses
    // the first ramp step, and follow the ramp from there.
    resume = trigger_frame + post * step + 1;
    if (by_trip && rearm_phase >= 0) begin
      adc_force_word[1+2*ch] = '0;
      adc_forced[1+2*ch] = 1'b1;
      interlocks.close_chain(ch, 0);
      wait_clocks(SEL_CAPTURE_EMPTY_CLOCKS);
      channel_rearm = clock_count + 8;
      while ((channel_rearm - SUM_DETECTOR_CLOCK + rearm_phase) % 4 != 0) channel_rearm++;
      check(channel_rearm + 4 * step < freeze_edge,
            $sformatf("%s: re-arm planned for clock %0d, freeze edge %0d", what, channel_rearm, freeze_edge));
      wait_clock(channel_rearm - 3);
      rearm(ch, done);
      check(done + 1 == channel_rearm, $sformatf("%s: REARM completed in clock %0d, planned %0d", what, done,
                                                 channel_rearm - 1));
      channel_rearm = done + 1;
      expect_tripped(ch, 1'b0, $sformatf("%s: re-armed", what));
      resume = sel_trip_ramp_frame(MODE_SEL, channel_rearm);
    end

    // Drives presented up to the latch clock and from the first ramped drive on
    // keep their values, and every frame between has a zero word.
    zero_words = 0;
    new_drives = 0;
    for (longint m = first; m <= trigger_frame + post * step; m += step) begin
      frames.push_back((by_trip && capture_write_edge(SEL_TRIP_CAPTURE_LATENCY, m) - 1 > trigger && m < resume) ? -1 : m);
      if (frames[frames.size()-1] < 0) zero_words++;
      if (by_trip && m >= resume) new_drives++;
    end
    check(!by_trip || rearm_phase < 0 || (zero_words > 0 && new_drives > 0),
          $sformatf("%s: the count spans %0d zero words and %0d new drives", what, zero_words, new_drives));
    capture_wait_frozen(ch, freeze_edge + 200, seen, exact);
    if (seen < 0) return;
    capture_check_freeze(freeze_edge, seen, exact, what);
    if (by_trip && rearm_phase < 0) expect_tripped(ch, 1'b1, $sformatf("%s: tripped at the freeze", what));
    wait_clocks(4 + SEL_TRIP_LATENCY_SEL);
    record_dac = 1'b0;
    sel_capture_check_record(ch, frames, post, step, by_trip ? trigger - latch_offset : longint'(1) << 40, resume, what);
    if (by_trip && rearm_phase >= 0) sel_trip_first_drive(ch, MODE_SEL, channel_rearm, channel_rearm - 1, what);
    read_chan(ch, REG_CH_STATE, value);
    if (value[CH_STATE_TRIPPED]) capture_trip_release(ch);
    adc_forced[1+2*ch] = 1'b0;
  endtask

  // The DAC offset of the SEL drive is the one at which the DAC matches the
  // captured drive words of a host capture on channel 0. The latency is the
  // same for every channel and for A/P drives, so it places the first ramped
  // drive of every A/P and SEL restart of the test. The buffer is left frozen
  // and its status cleared, as the trip checks found it.
  task automatic sel_trip_check_pending();
    sel_trip_dac_offset = -1;
    sel_capture_case(0, 0, 20, 1'b0, 1, -1, 0);
    apb.write_ok(chan_addr(0, REG_CH_STATUS), 32'h1 << CH_STATUS_CAPTURE_FROZEN);
    check(sel_trip_pending_frame.size() > 0, "A/P or SEL restarts to place at the DAC offset");
    if (sel_trip_dac_offset < 0) return;
    foreach (sel_trip_pending_frame[i]) begin
      sel_trip_check_offset(sel_trip_pending_frame[i], sel_trip_pending_edge[i], sel_trip_pending_what[i]);
    end
  endtask

  // FRAME IDENTITY FROM A PHASE STEP
  // The cases above fit the DAC offset, which would also absorb a latency off
  // by whole frames. Here the cavity input is a fixed tone from the bench, the
  // amplitude loop is proportional only and the tracker reads near zero, so
  // every drive is the same apart from a ripple of a few LSB from the folded
  // image, until the tone steps its phase at the first sample of frame k. The
  // DDC output of frame k takes about 3 degrees of the step, so the first word
  // more than half a degree or 1% away from the first one is that of frame k,
  // and its address follows from the latency alone.
  localparam real SEL_STEP_TONE_AMP = 8000.0;
  localparam real SEL_STEP_TURNS = 0.1;
  localparam int SEL_STEP_SP_AMP = 60000;
  localparam int SEL_STEP_LEAD_FRAMES = 16;  // frames from the first written frame to the step
  localparam int SEL_STEP_CASES = 4;
  localparam real SEL_STEP_DETECT_DEG = 0.5;
  localparam real SEL_STEP_STEADY_HZ = 200.0;

  bit     sel_step_tone_on;
  real    sel_step_tone_turns;
  longint sel_step_from;  // first sample with the stepped phase

  always @(posedge clk) begin
    longint n;
    real phase;
    #1;
    if (sel_step_tone_on) begin
      n = 2 * clock_count;
      for (int s = 0; s < 2; s++) begin
        phase = LOOP_CARRIER_TURNS * real'(n + s) + sel_step_tone_turns + ((n + s >= sel_step_from) ? SEL_STEP_TURNS : 0.0);
        if (s == 0) adc_force_word[1][15:0] = sat16(SEL_STEP_TONE_AMP * $cos(2.0 * PI * wrap_turns(phase)));
        else adc_force_word[1][31:16] = sat16(SEL_STEP_TONE_AMP * $cos(2.0 * PI * wrap_turns(phase)));
      end
    end
  end

  function automatic bit sel_step_moved(input logic [31:0] reference_word, input logic [31:0] word);
    real ref_re;
    real ref_im;
    real re;
    real im;
    ref_re = real'($signed(reference_word[15:0]));
    ref_im = real'($signed(reference_word[31:16]));
    re = real'($signed(word[15:0]));
    im = real'($signed(word[31:16]));
    return abs_real(wrap_deg(($atan2(im, re) - $atan2(ref_im, ref_re)) * 180.0 / PI)) > SEL_STEP_DETECT_DEG
        || abs_real(hypot(re, im) - hypot(ref_re, ref_im)) > 0.01 * hypot(ref_re, ref_im);
  endfunction

  task automatic sel_step_setup();
    real freq;
    sel_step_tone_turns = 0.0;
    sel_step_from = longint'(1) << 40;
    sel_step_tone_on = 1'b1;
    adc_forced[1] = 1'b1;
    write_chan(0, REG_AP_KP_AMP, 32'd1024);
    write_chan(0, REG_AP_KI_AMP, 32'd0);
    write_chan(0, REG_RAMP_AMP_STEP, 32'd0);
    write_chan(0, REG_SP_AMP, 32'(SEL_STEP_SP_AMP));
    commit_and_wait(32'h1 << COMMIT_CHAN_BIT, 40);
    wait_clocks(600);
    sel_trip_read_freq(0, freq);
    check(abs_real(sel_trip_hz(freq)) < SEL_STEP_STEADY_HZ, $sformatf("SEL_FREQ %.1f Hz on a steady tone", sel_trip_hz(freq)));
  endtask

  task automatic sel_step_case(input int decim_log2, input int post, input int phase, input int step_offset);
    longint step;
    longint rearm_clock;
    longint first;
    longint step_frame;
    longint planned;
    longint trigger;
    longint trigger_frame;
    longint freeze_edge;
    longint seen;
    longint done;
    bit exact;
    logic [31:0] value;
    logic [31:0] reference_word;
    int pointer;
    int expected_pointer;
    int changed_at;
    int expected_at;
    string what;
    step = longint'(1) << decim_log2;
    what = $sformatf("SEL drive on a tone, decimation 2^%0d, post %0d, trigger %0d clocks after a presentation, step %0d frames after a write",
                     decim_log2, post, phase, step_offset);
    write_chan(0, REG_CAPTURE_CTRL, capture_ctrl(CAPTURE_DRIVE, decim_log2, post));
    commit_and_wait(32'h1 << COMMIT_CHAN_BIT, 40);
    sel_step_tone_turns = wrap_turns(sel_step_tone_turns + SEL_STEP_TURNS);
    sel_step_from = longint'(1) << 40;
    wait_clocks(600);
    capture_rearm_clear(0, SEL_TRIP_CAPTURE_LATENCY, rearm_clock);
    first = capture_first_frame(SEL_TRIP_CAPTURE_LATENCY, rearm_clock);
    step_frame = first + SEL_STEP_LEAD_FRAMES * step + step_offset;
    check(clock_count < 4 * step_frame - 4, $sformatf("%s: step planned for frame %0d too late", what, step_frame));
    sel_step_from = 8 * step_frame;
    planned = capture_write_edge(SEL_TRIP_CAPTURE_LATENCY, first + (SEL_STEP_LEAD_FRAMES + 8) * step) - 1 + phase;
    wait_clock(planned - 3);
    timed_write(chan_addr(0, REG_CAPTURE_CMD), 32'h1 << CAPTURE_CMD_TRIGGER, done);
    trigger = done + 1;
    check(trigger == planned, $sformatf("%s: trigger acts in clock %0d, planned %0d", what, trigger, planned));
    trigger_frame = capture_trigger_frame(SEL_TRIP_CAPTURE_LATENCY, first, decim_log2, trigger);
    freeze_edge = (post == 0) ? trigger : capture_write_edge(SEL_TRIP_CAPTURE_LATENCY, trigger_frame + post * step);
    capture_wait_frozen(0, freeze_edge + 200, seen, exact);
    if (seen < 0) return;
    capture_check_freeze(freeze_edge, seen, exact, what);

    expected_pointer = int'((trigger_frame - first) / step) + post;
    capture_read_pointer(0, pointer);
    check(pointer == expected_pointer, $sformatf("%s: CAPTURE_POINTER %0d, expected %0d", what, pointer, expected_pointer));
    expected_at = int'((step_frame - first + step - 1) / step);
    changed_at = -1;
    capture_window_read(0, 0, reference_word);
    for (int a = 1; a <= expected_pointer; a++) begin
      capture_window_read(0, a, value);
      if (changed_at < 0 && sel_step_moved(reference_word, value)) changed_at = a;
    end
    note($sformatf("%s: first written frame %0d, step at frame %0d, first changed word at address %0d, expected %0d", what,
                   first, step_frame, changed_at, expected_at));
    check(reference_word != 32'h0 && changed_at == expected_at,
          $sformatf("%s: first word changed by the step at address %0d, the latency of %0d clocks puts it at %0d", what,
                    changed_at, SEL_TRIP_CAPTURE_LATENCY, expected_at));
  endtask

  localparam int SEL_CAPTURE_HOST_CASES = 6;
  localparam int SEL_CAPTURE_TRIP_CASES = 4;

  task automatic test_sel_capture();
    int host_decim[SEL_CAPTURE_HOST_CASES] = '{0, 0, 2, 2, 0, 2};
    int host_post[SEL_CAPTURE_HOST_CASES] = '{20, 7, 6, 3, 0, 0};
    int host_phase[SEL_CAPTURE_HOST_CASES] = '{1, 0, 1, 0, 1, 0};
    int trip_decim[SEL_CAPTURE_TRIP_CASES] = '{0, 0, 2, 2};
    int trip_post[SEL_CAPTURE_TRIP_CASES] = '{44, 24, 16, 3};
    int trip_phase[SEL_CAPTURE_TRIP_CASES] = '{1, 2, 0, 3};
    int trip_rearm[SEL_CAPTURE_TRIP_CASES] = '{0, -1, 1, -1};
    int step_decim[SEL_STEP_CASES] = '{0, 0, 2, 2};
    int step_post[SEL_STEP_CASES] = '{5, 0, 3, 2};
    int step_phase[SEL_STEP_CASES] = '{1, 0, 1, 0};
    int step_offset[SEL_STEP_CASES] = '{0, 0, 0, 1};
    longint latch_offset;
    sel_trip_dac_offset = -1;
    sel_trip_start(1, 1'b0, 1'b0);
    for (int i = 0; i < SEL_CAPTURE_HOST_CASES; i++) begin
      sel_capture_case(0, host_decim[i], host_post[i], 1'b0, host_phase[i], -1, 0);
    end
    capture_latch_offset(latch_offset);
    for (int i = 0; i < SEL_CAPTURE_TRIP_CASES; i++) begin
      wait_clocks(SEL_TRIP_SETTLE_CLOCKS / 2);
      sel_capture_case(0, trip_decim[i], trip_post[i], 1'b1, trip_phase[i], trip_rearm[i], latch_offset);
    end
    check(sel_trip_dac_offset >= 0, "the DAC offset of the SEL drive was found");
    sel_step_setup();
    for (int i = 0; i < SEL_STEP_CASES; i++) begin
      sel_step_case(step_decim[i], step_post[i], step_phase[i], step_offset[i]);
    end
    capture_check_window_reads("every window read");
  endtask
