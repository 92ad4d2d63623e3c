// Channel loop tests, included inside ub_top_tb

  // LOOP FRAME TIMING
  // Clocks after 4m in which the streams of frame m come. The controller and
  // its drive run on the loop frame, whose phase in clock c is (c - LOOP_LAG) mod 4.
  localparam int LOOP_LAG = 1;
  localparam int CAVITY_OUT_CLOCK = 19;  // cavity DDC output
  localparam int SUM_OUT_CLOCK = CAVITY_OUT_CLOCK + LOOP_LAG;  // vector-sum output y(m)
  localparam int SUM_DETECTOR_CLOCK = 35;  // detector output of y(m)
  localparam int DRIVE_CLOCK_IQ = 29;  // drive presented, I/Q mode
  localparam int DRIVE_CLOCK_AP = 50;  // amplitude/phase mode and SEL

  // First clock after clock r in which the loop frame phase is 0
  function automatic longint loop_phase0_after(input longint r);
    return 4 * ((r - LOOP_LAG) / 4 + 1) + LOOP_LAG;
  endfunction

  // LIMIT CHANGE UNDER DRIVE
  // A/P drive clamped at OUT_LIMIT, then the limit is lowered by a commit.
  task automatic test_limit_change();
    logic [31:0] value;
    real drive;
    real re;
    real im;
    longint landing;
    longint first_low;
    plant_on = 1'b0;
    force_all_inputs(16'sd0);
    start_synth(HOLD_IQ_FREQ_WORD);
    write_chan(0, REG_CH_CTRL, 32'h1);
    write_chan(0, REG_SP_AMP, 32'd100000);
    write_chan(0, REG_AP_KP_AMP, 32'd2048);
    write_chan(0, REG_AP_KI_AMP, 32'd8192);
    write_chan(0, REG_OUT_LIMIT, 32'd90000);
    write_chan(0, REG_INT_LIMIT, 32'd80000);
    commit_and_wait(32'h1 << COMMIT_CHAN_BIT, 40);
    wait_clocks(400);
    read_chan(0, REG_DRIVE_I, value);
    drive = sign18(value);
    read_chan(0, REG_DRIVE_Q, value);
    drive = hypot(drive, sign18(value));
    check(abs_real(drive * CORDIC_GAIN - 90000.0) < 100.0, $sformatf("drive %.0f clamped at 90000", drive * CORDIC_GAIN));

    write_chan(0, REG_OUT_LIMIT, 32'd20000);
    write_chan(0, REG_INT_LIMIT, 32'd10000);
    landing = ((clock_count + 40) / 16) * 16;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) dac_log[ch].delete();
    record_dac = 1'b1;
    commit_at(32'h1 << COMMIT_CHAN_BIT, landing);
    wait_clock(landing + 64);
    record_dac = 1'b0;

    // Every DAC word from the copy edge plus the I/Q latency on is within the new limit.
    first_low = -1;
    for (longint load_edge = landing - 8; load_edge < landing + 60; load_edge++) begin
      ub_dac_model::phasor(dac_log[0][load_edge].s0, dac_log[0][load_edge].s1, LOOP_CARRIER_TURNS,
                           2 * load_edge, re, im);
      drive = hypot(re, im) / DAC_SCALE * CORDIC_GAIN;
      if (first_low < 0 && drive < 20100.0) first_low = load_edge;
      if (load_edge >= landing + LATENCY_IQ_LIMIT) begin
        check(drive < 20100.0, $sformatf("DAC drive %.0f above the new limit at edge %0d", drive, load_edge));
      end
    end
    note($sformatf("limit copied at edge %0d, first DAC word within the new limit at edge %0d",
                   landing - 1, first_low));
    wait_clocks(200);
    read_chan(0, REG_DRIVE_I, value);
    drive = sign18(value);
    read_chan(0, REG_DRIVE_Q, value);
    drive = hypot(drive, sign18(value));
    check(abs_real(drive * CORDIC_GAIN - 20000.0) < 100.0, $sformatf("drive %.0f clamped at the new 20000", drive * CORDIC_GAIN));
  endtask

  // OPEN-LOOP LATENCY
  localparam longint STEP_FRAME = 150;
  localparam longint STEP_EDGE = 4 * STEP_FRAME + 3;
  localparam sample_t STEP_VALUE = 16'sd20000;

  task automatic latency_pass(input bit ap_mode, input bit with_step);
    apply_reset(4);
    plant_on = 1'b0;
    force_all_inputs(16'sd0);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) dac_log[ch].delete();
    start_synth(HOLD_IQ_FREQ_WORD);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (ap_mode) begin
        write_chan(ch, REG_CH_CTRL, 32'h1);
        write_chan(ch, REG_SP_AMP, 32'd20000);
        write_chan(ch, REG_AP_KP_AMP, 32'd1024);
      end else begin
        write_chan(ch, REG_KP_RE, 32'd8192);
      end
    end
    commit_and_wait(commit_all_channels(), 40);
    record_dac = 1'b1;

    // The step reaches the last sample of the frame first.
    wait_clock(STEP_EDGE - 1);
    @(posedge clk);
    #1;
    if (with_step) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) adc_force_word[1+2*ch] = {STEP_VALUE, 16'sd0};
    end
    @(posedge clk);
    #1;
    if (with_step) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) adc_force_word[1+2*ch] = {STEP_VALUE, STEP_VALUE};
    end
    wait_clock(STEP_EDGE + 100);
    record_dac = 1'b0;
  endtask

  task automatic measure_latency(input bit ap_mode, output int latency);
    sample_pair_t quiet[NUM_CHANNELS][longint];
    int first[NUM_CHANNELS];
    string mode_name;

    mode_name = ap_mode ? "A/P" : "I/Q";
    plant_on = 1'b0;
    latency_pass(ap_mode, 1'b0);
    quiet = dac_log;
    latency_pass(ap_mode, 1'b1);
    latency = -1;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      first[ch] = -1;
      for (longint load_edge = STEP_EDGE - 40; load_edge <= STEP_EDGE + 98; load_edge++) begin
        if (!quiet[ch].exists(load_edge) || !dac_log[ch].exists(load_edge)) begin
          check(1'b0, $sformatf("no DAC record at load_edge %0d", load_edge));
          break;
        end
        if (dac_log[ch][load_edge] !== quiet[ch][load_edge]) begin
          first[ch] = int'(load_edge - STEP_EDGE);
          break;
        end
      end
      if (!ap_mode) begin
        check(quiet[ch][STEP_EDGE] === '0, $sformatf("%s channel %0d DAC quiet before the step", mode_name, ch));
      end
      check(first[ch] > 0, $sformatf("%s channel %0d: DAC changed %0d clocks from the step load_edge",
                                     mode_name, ch, first[ch]));
      if (ch == 0) latency = first[ch];
      check(first[ch] == latency, $sformatf("%s channel %0d latency %0d, channel 0 has %0d",
                                            mode_name, ch, first[ch], latency));
    end
    note($sformatf("%s latency %0d clocks", mode_name, latency));
  endtask

  task automatic test_latency();
    int iq_latency;
    int ap_latency;
    int expected;
    string out_file;
    int fd;

    measure_latency(1'b0, iq_latency);
    measure_latency(1'b1, ap_latency);
    check(iq_latency <= int'(LATENCY_IQ_LIMIT), $sformatf("I/Q latency %0d over %0d", iq_latency, LATENCY_IQ_LIMIT));
    check(ap_latency <= int'(LATENCY_AP_LIMIT), $sformatf("A/P latency %0d over %0d", ap_latency, LATENCY_AP_LIMIT));

    // The other build's values, when given, must match exactly.
    if ($value$plusargs("expect_latency_iq=%d", expected)) begin
      check(iq_latency == expected, $sformatf("I/Q latency %0d, other build %0d", iq_latency, expected));
    end
    if ($value$plusargs("expect_latency_ap=%d", expected)) begin
      check(ap_latency == expected, $sformatf("A/P latency %0d, other build %0d", ap_latency, expected));
    end
    if ($value$plusargs("latency_out=%s", out_file)) begin
      fd = $fopen(out_file, "w");
      $fdisplay(fd, "%0d %0d", iq_latency, ap_latency);
      $fclose(fd);
    end
  endtask

  // FIELD HOLD
  task automatic test_hold(input bit ap_mode);
    logic [31:0] value;
    real rms;
    real field;
    real rms_low;
    real rms_high;
    real peak_low;
    real peak_high;
    real ref_amp;
    longint switch_clock;
    real proportional;
    int latency;
    string mode_name;
    string latency_arg;

    plant_on = 1'b1;
    stats_channel = 0;
    ref_start = LOOP_REF_START;
    ref_end = LOOP_REF_END;
    err_start = LOOP_ERR_START;
    err_end = LOOP_ERR_END;
    beam_phase_rel_deg = LOOP_BEAM_PHASE_DEG;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      beam_clock[ch] = LOOP_BEAM_CLOCK;
      beam_amp[ch] = LOOP_BEAM_AMP;
      detune_clock[ch] = LOOP_DETUNE_CLOCK;
      detune_hz[ch] = LOOP_DETUNE_HZ;
    end
    // The bound is 10% about the model at the latency that the latency test measured
    mode_name = ap_mode ? "A/P" : "I/Q";
    latency_arg = ap_mode ? "latency_ap" : "latency_iq";
    if (!$value$plusargs({latency_arg, "=%d"}, latency)) begin
      $fatal(1, "no measured %s latency given (+%s), run the latency test of this build first",
             mode_name, latency_arg);
    end
    if (ap_mode) begin
      if (latency < HOLD_AP_TABLE_FIRST || latency > HOLD_AP_TABLE_LAST) begin
        $fatal(1, "A/P latency %0d lies outside the model's table of %0d to %0d clocks", latency,
               HOLD_AP_TABLE_FIRST, HOLD_AP_TABLE_LAST);
      end
      rms_low = 0.9 * HOLD_AP_RMS_TABLE[latency - HOLD_AP_TABLE_FIRST];
      rms_high = 1.1 * HOLD_AP_RMS_TABLE[latency - HOLD_AP_TABLE_FIRST];
      peak_low = 0.9 * HOLD_AP_PEAK_TABLE[latency - HOLD_AP_TABLE_FIRST];
      peak_high = 1.1 * HOLD_AP_PEAK_TABLE[latency - HOLD_AP_TABLE_FIRST];
    end else begin
      if (latency < HOLD_IQ_TABLE_FIRST || latency > HOLD_IQ_TABLE_LAST) begin
        $fatal(1, "I/Q latency %0d lies outside the model's table of %0d to %0d clocks", latency,
               HOLD_IQ_TABLE_FIRST, HOLD_IQ_TABLE_LAST);
      end
      rms_low = 0.9 * HOLD_IQ_RMS_TABLE[latency - HOLD_IQ_TABLE_FIRST];
      rms_high = 1.1 * HOLD_IQ_RMS_TABLE[latency - HOLD_IQ_TABLE_FIRST];
      peak_low = 0.9 * HOLD_IQ_PEAK_TABLE[latency - HOLD_IQ_TABLE_FIRST];
      peak_high = 1.1 * HOLD_IQ_PEAK_TABLE[latency - HOLD_IQ_TABLE_FIRST];
    end
    note($sformatf("bounds from the model at the measured %s latency of %0d clocks", mode_name,
                   latency));
    ref_amp = ap_mode ? HOLD_AP_REF_AMP : HOLD_IQ_REF_AMP;
    switch_clock = HOLD_AP_SWITCH_CLOCK;

    start_synth(HOLD_IQ_FREQ_WORD);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) write_loop_gains(ch);
    commit_at(commit_all_channels(), LOOP_START_CLOCK);

    // Mode switch under load on every channel, watched at the DAC of channel 0
    if (ap_mode) begin
      record_envelope = 1'b1;
      wait_clock(switch_clock - 300);
      record_dac = 1'b1;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) write_chan(ch, REG_CH_CTRL, 32'h1);
      wait_clock(switch_clock - 40);
      proportional_term(1'b1, switch_clock - 12, proportional);
      commit_at(commit_all_channels(), switch_clock);
      wait_clock(switch_clock + 300);
      record_dac = 1'b0;
      record_envelope = 1'b0;
      check_bumpless(switch_clock, proportional);
    end

    wait_clock(LOOP_ERR_END + 8);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      rms = $sqrt(err_sum_sq[ch] / real'(err_frames[ch]));
      field = hypot(ref_re[ch], ref_im[ch]);
      note($sformatf("channel %0d: field %.1f (model %.1f), rms error %.1f in [%.1f, %.1f], peak %.1f in [%.1f, %.1f]",
                     ch, field, ref_amp, rms, rms_low, rms_high, err_peak[ch], peak_low, peak_high));
      check(err_frames[ch] == (LOOP_ERR_END - LOOP_ERR_START) / 4, "error window frame count");
      check(field > 0.99 * ref_amp && field < 1.01 * ref_amp,
            $sformatf("channel %0d settled field within 1%% of the model", ch));
      check(rms >= rms_low && rms <= rms_high,
            $sformatf("channel %0d closed-loop rms error within 10%% of the model", ch));
      check(err_peak[ch] >= peak_low && err_peak[ch] <= peak_high,
            $sformatf("channel %0d closed-loop peak error within 10%% of the model", ch));

      read_chan(ch, REG_CAV_AMP, value);
      check(real'(value[17:0]) > 0.98 * HOLD_IQ_SP_AMP && real'(value[17:0]) < 1.02 * HOLD_IQ_SP_AMP,
            $sformatf("channel %0d CAV_AMP %0d against setpoint %0d", ch, value[17:0], HOLD_IQ_SP_AMP));
      read_chan(ch, REG_CH_STATE, value);
      check(value[CH_STATE_MODE] == ap_mode, $sformatf("channel %0d active mode in CH_STATE", ch));
    end
  endtask

  // The largest change between DAC-derived drives across the switch must stay
  // within the proportional term of the new mode, taken from the detector
  // outputs just before the switch, plus 0.1% of full scale. The bound gets 10%
  // and 20 LSB more for the clocks between those reads and the switch.
  task automatic check_bumpless(input longint switch_clock, input real proportional);
    real re;
    real im;
    real last_re;
    real last_im;
    real jump;
    real worst;
    real worst_before;
    real bound;
    longint worst_edge;

    bound = 1.1 * proportional + 0.001 * 131072.0 + 20.0;
    worst = 0.0;
    worst_before = 0.0;
    worst_edge = -1;
    for (longint load_edge = switch_clock - 250; load_edge < switch_clock + 250; load_edge++) begin
      ub_dac_model::phasor(dac_log[0][load_edge].s0, dac_log[0][load_edge].s1, LOOP_CARRIER_TURNS,
                           2 * load_edge, re, im);
      re /= DAC_SCALE;
      im /= DAC_SCALE;
      if (load_edge > switch_clock - 250) begin
        jump = hypot(re - last_re, im - last_im);
        if (load_edge < switch_clock) worst_before = max_real(worst_before, jump);
        if (jump > worst) begin
          worst = jump;
          worst_edge = load_edge;
        end
      end
      last_re = re;
      last_im = im;
    end
    note($sformatf("mode switch: largest drive step %.1f at edge %0d, %.1f before the switch, bound %.1f",
                   worst, worst_edge, worst_before, bound));
    check(worst <= bound, "bumpless mode switch");
    check(worst_before < 0.001 * 131072.0, "settled I/Q drive before the switch");
  endtask

  // MODE SWITCH UNDER LOAD
  // Largest proportional term of the new mode over a few detector reads
  task automatic proportional_term(input bit to_ap, input longint until_clock, output real term);
    logic [31:0] value;
    real amp;
    real phase_rad;
    real error_amp;
    real error_phase;
    real setpoint_phase;
    real kp;
    term = 0.0;
    setpoint_phase = 2.0 * PI * real'(HOLD_IQ_SP_PHASE) / 262144.0;
    kp = hypot(real'(HOLD_IQ_KP_RE), real'(HOLD_IQ_KP_IM)) / 1024.0;
    while (clock_count < until_clock) begin
      read_chan(0, REG_CAV_AMP, value);
      amp = real'(value[17:0]);
      read_chan(0, REG_CAV_PHASE, value);
      phase_rad = 2.0 * PI * real'(value[17:0]) / 262144.0;
      if (to_ap) begin
        error_amp = real'(HOLD_IQ_SP_AMP) - amp;
        error_phase = wrap_deg((setpoint_phase - phase_rad) * 180.0 / PI) * PI / 180.0;
        term = max_real(term,
            hypot(real'(HOLD_AP_AP_KP_AMP) / 1024.0 * error_amp / CORDIC_GAIN,
                  real'(HOLD_AP_AP_KP_PHASE) / 1024.0 * error_phase * real'(HOLD_IQ_SP_AMP) / CORDIC_GAIN));
      end else begin
        term = max_real(term, kp / CORDIC_GAIN *
            hypot(real'(HOLD_IQ_SP_AMP) * $cos(setpoint_phase) - amp * $cos(phase_rad),
                  real'(HOLD_IQ_SP_AMP) * $sin(setpoint_phase) - amp * $sin(phase_rad)));
      end
    end
  endtask

  task automatic switch_mode(input bit to_ap, input longint switch_clock);
    logic [31:0] value;
    real proportional;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) dac_log[ch].delete();
    wait_clock(switch_clock - 300);
    record_dac = 1'b1;
    write_chan(0, REG_CH_CTRL, 32'(to_ap));
    wait_clock(switch_clock - 40);
    proportional_term(to_ap, switch_clock - 12, proportional);
    commit_at(32'h1 << COMMIT_CHAN_BIT, switch_clock);
    wait_clock(switch_clock + 300);
    record_dac = 1'b0;
    note($sformatf("switch to %s mode at clock %0d", to_ap ? "A/P" : "I/Q", switch_clock));
    check_bumpless(switch_clock, proportional);
    read_chan(0, REG_CH_STATE, value);
    check(value[CH_STATE_MODE] == to_ap, "active mode after the switch");
  endtask

  task automatic test_mode_switch();
    plant_on = 1'b1;
    start_synth(HOLD_IQ_FREQ_WORD);
    write_loop_gains(0);
    commit_at(32'h1 << COMMIT_CHAN_BIT, LOOP_START_CLOCK);
    switch_mode(1'b1, 3200);
    switch_mode(1'b0, 5200);
    switch_mode(1'b1, 6400);
  endtask

  // SETPOINT RAMP AND HALF-TURN PHASE MOVE
  // The field is compared with the model of the same loop, because a fast
  // phase ramp leaves a tracking error that dips the amplitude.
  task automatic test_ramp();
    real amp_low;
    real amp_high;
    real unwrapped;
    real lowest;
    real worst_back;
    real previous;
    real dip_model;
    longint reached;

    plant_on = 1'b1;
    record_envelope = 1'b1;
    start_synth(HOLD_IQ_FREQ_WORD);
    write_loop_gains(0);
    write_chan(0, REG_RAMP_AMP_STEP, RAMP_AMP_STEP);
    write_chan(0, REG_RAMP_PHASE_STEP, RAMP_PHASE_STEP);
    commit_at(32'h1 << COMMIT_CHAN_BIT, LOOP_START_CLOCK);

    // Amplitude ramp: rises without dips or overshoot, phase steady
    wait_clock(RAMP_MOVE_CLOCK - 100);
    previous = 0.0;
    reached = -1;
    for (longint k = LOOP_START_CLOCK + 3; k < RAMP_MOVE_CLOCK - 100; k += 4) begin
      check(env_amp[k] < 1.02 * RAMP_SETTLED, $sformatf("overshoot %.1f at clock %0d", env_amp[k], k));
      check(env_amp[k] > previous - 0.01 * RAMP_SETTLED,
            $sformatf("amplitude falls during the ramp at clock %0d", k));
      previous = max_real(previous, env_amp[k]);
      if (reached < 0 && env_amp[k] > 0.9 * RAMP_SETTLED) reached = k;
    end
    note($sformatf("amplitude ramp reached 90%% at clock %0d, model %0d to %0d", reached,
                   RAMP_REACH_LOW, RAMP_REACH_HIGH));
    check(reached >= RAMP_REACH_LOW - 40 && reached <= RAMP_REACH_HIGH + 40, "amplitude ramp duration");
    for (longint k = LOOP_START_CLOCK + 1003; k < RAMP_MOVE_CLOCK - 100; k += 4) begin
      check(abs_real(wrap_deg((env_phase[k] - env_phase[RAMP_MOVE_CLOCK - 101]) * 180.0 / PI)) < 1.5,
            $sformatf("phase moves during the amplitude ramp at clock %0d", k));
    end

    // Half-turn move: the negative way round, the field held as the model predicts
    write_chan(0, REG_SP_PHASE, (HOLD_IQ_SP_PHASE + 32'h2_0000) & 32'h3_FFFF);
    commit_at(32'h1 << COMMIT_CHAN_BIT, RAMP_MOVE_CLOCK);
    wait_clock(RAMP_END_CLOCK);
    amp_low = 1.0e9;
    amp_high = 0.0;
    unwrapped = 0.0;
    lowest = 0.0;
    worst_back = 0.0;
    for (longint k = RAMP_MOVE_CLOCK - 97; k < RAMP_END_CLOCK - 4; k += 4) begin
      amp_low = min_real(amp_low, env_amp[k]);
      amp_high = max_real(amp_high, env_amp[k]);
      unwrapped += wrap_deg((env_phase[k + 4] - env_phase[k]) * 180.0 / PI);
      lowest = min_real(lowest, unwrapped);
      worst_back = max_real(worst_back, unwrapped - lowest);
    end
    dip_model = RAMP_SETTLED - RAMP_AMP_MIN;
    note($sformatf("phase move %.2f degrees, amplitude %.1f to %.1f (model %.1f to %.1f), largest step back %.3f",
                   unwrapped, amp_low, amp_high, RAMP_AMP_MIN, RAMP_AMP_MAX, worst_back));
    check(unwrapped > -181.0 && unwrapped < -179.0, "half-turn move goes the negative way");
    check(worst_back < 0.5, "phase never moves back during the move");
    check(abs_real(amp_low - RAMP_AMP_MIN) <= 0.1 * dip_model + 0.005 * RAMP_SETTLED,
          "lowest field during the move within 10% of the model's dip");
    check(amp_high <= RAMP_AMP_MAX + 0.005 * RAMP_SETTLED, "no field rise during the move");
    record_envelope = 1'b0;
  endtask
