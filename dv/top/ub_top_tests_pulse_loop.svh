// Pulsed operation tests: timing, loop, period, swaps and mode changes

  // CLOCK BUDGETS
  function automatic bit pulse_loop_budget(input string name, output longint budget);
    longint period;
    period = 4 * longint'(PULSE_PERIOD_FRAMES);
    case (name)
      "pulse-latency": budget = 4 * 3000 + 16 * (4 * longint'(PULSE_TIMING_LONG_DELAY) + 400) + 16 * 400 + 4000;
      "pulse-loop-iq",
      "pulse-loop-ap": budget = PULSE_LOOP_END_CLOCK + 8000;
      "pulse-period":  budget = PULSE_PERIOD_FIRST_EDGE + period * (PULSE_PERIOD_PULSES + 2) + 2000;
      "pulse-swap":    budget = PULSE_SWAP_FIRST_EDGE + 8 * 4 * 64 + 2000;
      "pulse-mode":    budget = 70000;
      default: begin
        budget = 0;
        return 1'b0;
      end
    endcase
    return 1'b1;
  endfunction

  task automatic run_pulse_loop_test(input string name, output bit known);
    known = 1'b1;
    case (name)
      "pulse-latency": test_pulse_latency();
      "pulse-loop-iq": test_pulse_loop(1'b0);
      "pulse-loop-ap": test_pulse_loop(1'b1);
      "pulse-period":  test_pulse_period();
      "pulse-swap":    test_pulse_swap();
      "pulse-mode":    test_pulse_mode();
      default:         known = 1'b0;
    endcase
  endtask

  // TABLES OF THE MODEL'S CASES
  function automatic pulse_table_t pulse_timing_table();
    pulse_table_t segments;
    for (int k = 0; k < PULSE_TIMING_TABLE_SEGMENTS; k++) begin
      segments.push_back(pulse_segment(PULSE_TIMING_TABLE_AMP[k], PULSE_TIMING_TABLE_PHASE[k], PULSE_TIMING_TABLE_AMP_STEP[k],
                                    PULSE_TIMING_TABLE_PHASE_STEP[k], PULSE_TIMING_TABLE_DURATION[k],
                                    PULSE_TIMING_TABLE_COLLAPSE[k], PULSE_TIMING_TABLE_TUNER[k],
                                    PULSE_TIMING_TABLE_LAST[k]));
    end
    return segments;
  endfunction

  function automatic pulse_table_t pulse_lat_table();
    pulse_table_t segments;
    for (int k = 0; k < PULSE_LAT_TABLE_SEGMENTS; k++) begin
      segments.push_back(pulse_segment(PULSE_LAT_TABLE_AMP[k], PULSE_LAT_TABLE_PHASE[k], PULSE_LAT_TABLE_AMP_STEP[k],
                                    PULSE_LAT_TABLE_PHASE_STEP[k], PULSE_LAT_TABLE_DURATION[k], PULSE_LAT_TABLE_COLLAPSE[k],
                                    PULSE_LAT_TABLE_TUNER[k], PULSE_LAT_TABLE_LAST[k]));
    end
    return segments;
  endfunction

  function automatic pulse_table_t pulse_loop_table();
    pulse_table_t segments;
    for (int k = 0; k < PULSE_LOOP_TABLE_SEGMENTS; k++) begin
      segments.push_back(pulse_segment(PULSE_LOOP_TABLE_AMP[k], PULSE_LOOP_TABLE_PHASE[k], PULSE_LOOP_TABLE_AMP_STEP[k],
                                    PULSE_LOOP_TABLE_PHASE_STEP[k], PULSE_LOOP_TABLE_DURATION[k],
                                    PULSE_LOOP_TABLE_COLLAPSE[k], PULSE_LOOP_TABLE_TUNER[k], PULSE_LOOP_TABLE_LAST[k]));
    end
    return segments;
  endfunction

  function automatic pulse_table_t pulse_open_table(input int index);
    pulse_table_t segments;
    if (index == 0) begin
      for (int k = 0; k < PULSE_OPEN_TABLE0_SEGMENTS; k++) begin
        segments.push_back(pulse_segment(PULSE_OPEN_TABLE0_AMP[k], PULSE_OPEN_TABLE0_PHASE[k], PULSE_OPEN_TABLE0_AMP_STEP[k],
                                      PULSE_OPEN_TABLE0_PHASE_STEP[k], PULSE_OPEN_TABLE0_DURATION[k],
                                      PULSE_OPEN_TABLE0_COLLAPSE[k], PULSE_OPEN_TABLE0_TUNER[k],
                                      PULSE_OPEN_TABLE0_LAST[k]));
      end
    end else if (index == 1) begin
      for (int k = 0; k < PULSE_OPEN_TABLE1_SEGMENTS; k++) begin
        segments.push_back(pulse_segment(PULSE_OPEN_TABLE1_AMP[k], PULSE_OPEN_TABLE1_PHASE[k], PULSE_OPEN_TABLE1_AMP_STEP[k],
                                      PULSE_OPEN_TABLE1_PHASE_STEP[k], PULSE_OPEN_TABLE1_DURATION[k],
                                      PULSE_OPEN_TABLE1_COLLAPSE[k], PULSE_OPEN_TABLE1_TUNER[k],
                                      PULSE_OPEN_TABLE1_LAST[k]));
      end
    end else begin
      for (int k = 0; k < PULSE_OPEN_TABLE2_SEGMENTS; k++) begin
        segments.push_back(pulse_segment(PULSE_OPEN_TABLE2_AMP[k], PULSE_OPEN_TABLE2_PHASE[k], PULSE_OPEN_TABLE2_AMP_STEP[k],
                                      PULSE_OPEN_TABLE2_PHASE_STEP[k], PULSE_OPEN_TABLE2_DURATION[k],
                                      PULSE_OPEN_TABLE2_COLLAPSE[k], PULSE_OPEN_TABLE2_TUNER[k],
                                      PULSE_OPEN_TABLE2_LAST[k]));
      end
    end
    return segments;
  endfunction

  function automatic pulse_table_t pulse_period_table();
    pulse_table_t segments;
    for (int k = 0; k < PULSE_PERIOD_TABLE_SEGMENTS; k++) begin
      segments.push_back(pulse_segment(PULSE_PERIOD_TABLE_AMP[k], PULSE_PERIOD_TABLE_PHASE[k], PULSE_PERIOD_TABLE_AMP_STEP[k],
                                    PULSE_PERIOD_TABLE_PHASE_STEP[k], PULSE_PERIOD_TABLE_DURATION[k],
                                    PULSE_PERIOD_TABLE_COLLAPSE[k], PULSE_PERIOD_TABLE_TUNER[k],
                                    PULSE_PERIOD_TABLE_LAST[k]));
    end
    return segments;
  endfunction

  function automatic pulse_table_t pulse_swap_table(input int index);
    pulse_table_t segments;
    for (int k = 0; k < PULSE_SWAP_COUNT[index]; k++) begin
      segments.push_back(pulse_segment(PULSE_SWAP_AMP[index][k], PULSE_SWAP_PHASE[index][k], PULSE_SWAP_AMP_STEP[index][k],
                                    PULSE_SWAP_PHASE_STEP[index][k], PULSE_SWAP_DURATION[index][k], 1'b0, 1'b0,
                                    PULSE_SWAP_LAST[index][k] != 0));
    end
    return segments;
  endfunction

  // Setpoints the DAC carries in one pulse of each case: the offsets from S0 of the first DAC edge
  // of the first frame formed and of E, and the setpoint of every frame from there
  typedef struct {
    int first;
    int last;
    int amps[$];
    int phases[$];
  } pulse_rows_t;

  function automatic pulse_rows_t pulse_timing_rows(input bit ap_mode);
    pulse_rows_t rows;
    rows.first = ap_mode ? PULSE_TIMING_OPEN_FIRST_AP[0] : PULSE_TIMING_OPEN_FIRST_IQ[0];
    rows.last = PULSE_TIMING_OPEN_END[0];
    for (int k = 0; k < (ap_mode ? PULSE_TIMING_OPEN_FRAMES_AP[0] : PULSE_TIMING_OPEN_FRAMES_IQ[0]); k++) begin
      rows.amps.push_back(ap_mode ? PULSE_TIMING_OPEN_SP_AMP_AP[0][k] : PULSE_TIMING_OPEN_SP_AMP_IQ[0][k]);
      rows.phases.push_back(ap_mode ? PULSE_TIMING_OPEN_SP_PHASE_AP[0][k] : PULSE_TIMING_OPEN_SP_PHASE_IQ[0][k]);
    end
    return rows;
  endfunction

  function automatic pulse_rows_t pulse_open_rows(input int index, input bit ap_mode);
    pulse_rows_t rows;
    rows.first = ap_mode ? PULSE_OPEN_FIRST_AP[index] : PULSE_OPEN_FIRST_IQ[index];
    rows.last = PULSE_OPEN_END[index];
    for (int k = 0; k < (ap_mode ? PULSE_OPEN_FRAMES_AP[index] : PULSE_OPEN_FRAMES_IQ[index]); k++) begin
      rows.amps.push_back(ap_mode ? PULSE_OPEN_SP_AMP_AP[index][k] : PULSE_OPEN_SP_AMP_IQ[index][k]);
      rows.phases.push_back(ap_mode ? PULSE_OPEN_SP_PHASE_AP[index][k] : PULSE_OPEN_SP_PHASE_IQ[index][k]);
    end
    return rows;
  endfunction

  function automatic pulse_rows_t pulse_period_rows();
    pulse_rows_t rows;
    rows.first = PULSE_PERIOD_OPEN_FIRST_IQ[0];
    rows.last = PULSE_PERIOD_OPEN_END[0];
    for (int k = 0; k < PULSE_PERIOD_OPEN_FRAMES_IQ[0]; k++) begin
      rows.amps.push_back(PULSE_PERIOD_OPEN_SP_AMP_IQ[0][k]);
      rows.phases.push_back(PULSE_PERIOD_OPEN_SP_PHASE_IQ[0][k]);
    end
    return rows;
  endfunction

  function automatic pulse_rows_t pulse_swap_rows(input int index);
    pulse_rows_t rows;
    rows.first = PULSE_SWAP_OPEN_FIRST_IQ[index];
    rows.last = PULSE_SWAP_OPEN_END[index];
    for (int k = 0; k < PULSE_SWAP_OPEN_FRAMES_IQ[index]; k++) begin
      rows.amps.push_back(PULSE_SWAP_OPEN_SP_AMP_IQ[index][k]);
      rows.phases.push_back(PULSE_SWAP_OPEN_SP_PHASE_IQ[index][k]);
    end
    return rows;
  endfunction

  task automatic pulse_check_rows(input int unsigned ch, input longint t, input longint s0, input pulse_rows_t rows,
                                  input string what, output real worst, output real rotation);
    pulse_check_sequence(ch, t, s0 + rows.first, s0 + rows.last, rows.amps, rows.phases, what, worst, rotation);
  endtask

  // OPEN-LOOP SET-UP
  // With no cavity input, unity proportional gain and no integral gain, the I/Q drive of a
  // frame is the converted setpoint it takes: e = s - 0 and u = 1024 e / 2^10. In
  // amplitude/phase mode unity amplitude and phase gains give the setpoint's amplitude and
  // its phase less the detector phase of a zero input, a constant that the fitted rotation
  // takes up. The latency pass keeps the phase gain at zero, as the CW latency test does.
  // Every step of a ramp moves the drive by far more than the tolerance of a frame, so a
  // setpoint taken one frame early or late, or one step off, is seen.
  task automatic pulse_open_gains(input int unsigned ch, input bit ap_mode, input bit ap_phase = 1'b1);
    write_chan(ch, REG_CH_CTRL, 32'(ap_mode));
    write_chan(ch, REG_SP_AMP, 32'd0);
    write_chan(ch, REG_KP_RE, ap_mode ? 32'd0 : 32'd1024);
    write_chan(ch, REG_KP_IM, 32'd0);
    write_chan(ch, REG_KI_RE, 32'd0);
    write_chan(ch, REG_KI_IM, 32'd0);
    write_chan(ch, REG_AP_KP_AMP, ap_mode ? 32'd1024 : 32'd0);
    write_chan(ch, REG_AP_KP_PHASE, (ap_mode && ap_phase) ? 32'd1024 : 32'd0);
    write_chan(ch, REG_AP_KI_AMP, 32'd0);
    write_chan(ch, REG_AP_KI_PHASE, 32'd0);
  endtask

  // Every channel in pulsed operation with the given delay and the table in half 1, swapped in.
  // Without the synthesizer the carrier stays at phase 0.
  task automatic pulse_open_start(input bit ap_mode, input int delay, input pulse_table_t segments, input string what,
                                  input bit ap_phase = 1'b1, input bit with_synth = 1'b1);
    longint command;
    plant_on = 1'b0;
    force_all_inputs(16'sd0);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) dac_log[ch].delete();
    trip_log.delete();
    irq_log.delete();
    if (with_synth) start_synth(HOLD_IQ_FREQ_WORD);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      pulse_open_gains(ch, ap_mode, ap_phase);
      pulse_write_bank(ch, 1'b1, 1'b0, delay);
    end
    commit_and_wait(pulse_commit_bits(pulse_all_channels()), 60);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      pulse_wait_clear(ch);
      pulse_write_table(ch, 1'b1, segments, what);
      pulse_swap(ch, command);
    end
  endtask

  // TRIGGER TO SEGMENT 0 AND FEEDBACK LATENCY
  task automatic pulse_latency_pass(input bit ap_mode, input bit with_step, output longint step_edge);
    longint s;
    longint s0;
    apply_reset(4);
    pulse_open_start(ap_mode, PULSE_LAT_DELAY, pulse_lat_table(), "latency table", 1'b0);
    record_dac = 1'b1;
    s = PULSE_TIMING_FIRST_EDGE;
    pulse_trigger_input(s);
    s0 = pulse_s0(s, PULSE_LAT_DELAY);
    step_edge = 4 * ((s0 + 4 * PULSE_LAT_STEP_FRAME) / 4) + 3;

    // The step reaches the last sample of the frame first.
    wait_clock(step_edge - 1);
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
    wait_clock(step_edge + 100);
    record_dac = 1'b0;
    check(step_edge + 100 < pulse_end(s0, PULSE_LAT_TABLE_DURATION[0]), "latency step and its response inside the pulse");
  endtask

  task automatic pulse_feedback_latency(input bit ap_mode, output int latency);
    sample_pair_t quiet[NUM_CHANNELS][longint];
    longint step_edge;
    int first;
    string mode_name;
    mode_name = ap_mode ? "A/P" : "I/Q";
    pulse_latency_pass(ap_mode, 1'b0, step_edge);
    quiet = dac_log;
    pulse_latency_pass(ap_mode, 1'b1, step_edge);
    latency = -1;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      first = -1;
      for (longint e = step_edge - 40; e <= step_edge + 98; e++) begin
        if (!quiet[ch].exists(e) || !dac_log[ch].exists(e)) begin
          check(1'b0, $sformatf("%s channel %0d: no DAC record at edge %0d", mode_name, ch, e));
          break;
        end
        if (dac_log[ch][e] !== quiet[ch][e]) begin
          first = int'(e - step_edge);
          break;
        end
      end
      check(quiet[ch].exists(step_edge) && quiet[ch][step_edge] !== '0,
            $sformatf("%s channel %0d: the pulse drives the DAC at the step", mode_name, ch));
      check(first > 0, $sformatf("%s channel %0d: DAC changed %0d clocks from the step edge", mode_name, ch, first));
      if (ch == 0) latency = first;
      check(first == latency, $sformatf("%s channel %0d latency in a pulse %0d, channel 0 has %0d", mode_name, ch, first,
                                        latency));
    end
  endtask

  // One pulse of the timing table: S0 by PULSE_STATE reads on one channel and E by irq_o, and
  // the DAC of every channel against the integer model from the accepting clock to past E
  task automatic pulse_timing_pulse(input bit ap_mode, input bit by_write, input int phase, input int delay, input int index,
                                    input bit early_read, input pulse_rows_t rows, inout real worst_all);
    logic [31:0] value0;
    logic [31:0] value1;
    logic [31:0] in_delay;
    logic [31:0] in_segment;
    longint s;
    longint t;
    longint s0;
    longint e_end;
    longint dac_first;
    int unsigned reader;
    real worst;
    real rotation;
    string what;

    reader = index % NUM_CHANNELS;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      pulse_clear_events(ch);
      write_chan(ch, REG_CH_IRQ_ENABLE, (ch == reader) ? (32'h1 << CH_STATUS_PULSE_ENDED) : 32'h0);
    end
    if (by_write) begin
      pulse_trigger_soft(phase, s);
    end else begin
      s = pulse_next_edge(phase, 8);
      pulse_trigger_input(s);
    end
    t = pulse_accept(s);
    s0 = pulse_s0(s, delay);
    e_end = s0 + rows.last;
    dac_first = s + (ap_mode ? PULSE_TIMING_DAC_AP[phase] : PULSE_TIMING_DAC_IQ[phase]) + 4 * longint'(delay);
    what = $sformatf("%s %s trigger, edge %0d (phase %0d), delay %0d", ap_mode ? "A/P" : "I/Q", by_write ? "software" : "input",
                     s, phase, delay);
    in_delay = pulse_state_word(PULSE_DELAY, 0, 1'b1, 1'b1, 1'b0, 1'b0);
    in_segment = pulse_state_word(PULSE_SEGMENT, 0, 1'b1, 1'b1, 1'b0, 1'b0);
    if (delay > 0) begin
      pulse_read_at(chan_addr(reader, REG_PULSE_STATE), t + 2 * delay, value0);
      check(value0 === in_delay, $sformatf("%s: PULSE_STATE %h in the delay", what, value0));
    end
    if (!early_read) begin
      pulse_read_pair(chan_addr(reader, REG_PULSE_STATE), s0 - 1, value0, value1);
      check(value0 === in_delay && value1 === in_segment,
            $sformatf("%s: channel %0d PULSE_STATE %h in clock S0 - 1 and %h in S0 + 1 (S0 %0d)", what, reader, value0,
                      value1, s0));
    end else begin
      pulse_read_pair(chan_addr(reader, REG_PULSE_STATE), s0 - 2, value0, value1);
      check(value0 === in_delay && value1 === in_segment,
            $sformatf("%s: channel %0d PULSE_STATE %h in clock S0 - 2 and %h in S0 (S0 %0d)", what, reader, value0, value1,
                      s0));
    end
    wait_clock(e_end + 12);

    // pulse_ended reaches irq_o at the edge ending E
    check(irq_log.exists(e_end - 1) && irq_log.exists(e_end) && irq_log[e_end - 1] === 1'b0 && irq_log[e_end] === 1'b1,
          $sformatf("%s: irq_o from pulse_ended of channel %0d at the edge ending E = %0d", what, reader, e_end));
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      check(dac_log[ch].exists(dac_first) && dac_log[ch][dac_first - 1] === '0 && dac_log[ch][dac_first] !== '0,
            $sformatf("%s: channel %0d first DAC word of segment 0 at edge %0d", what, ch, dac_first));
      pulse_check_rows(ch, t, s0, rows, what, worst, rotation);
      worst_all = max_real(worst_all, worst);
      pulse_expect_events(ch, 1'b1, 1'b0, 1'b0, what);
    end
    note($sformatf("%s: S0 %0d = s + %0d, first DAC word at edge s + %0d, E %0d, every channel", what, s0, s0 - s,
                   dac_first - s, e_end));
  endtask

  // Every frame phase from the input and by software. The state reads around S0 take the
  // other pair of clocks for the other source.
  task automatic pulse_timing_run(input bit ap_mode, input int delay, inout int index, inout int pulses,
                                  inout int seen[4], inout real worst);
    pulse_rows_t rows;
    rows = pulse_timing_rows(ap_mode);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) pulse_write_bank(ch, 1'b1, 1'b0, delay);
    commit_and_wait(pulse_commit_bits(pulse_all_channels()), 60);
    for (int source = 0; source < 2; source++) begin
      for (int phase = 0; phase < 4; phase++) begin
        pulse_timing_pulse(ap_mode, source == 1, phase, delay, index, (phase + source) % 2 == 1, rows, worst);
        seen[phase]++;
        index++;
        pulses++;
      end
    end
  endtask

  task automatic test_pulse_latency();
    int iq_latency;
    int ap_latency;
    int cw_iq;
    int cw_ap;
    int index;
    int pulses;
    int seen[4];
    real worst;

    if (!$value$plusargs("latency_iq=%d", cw_iq) || !$value$plusargs("latency_ap=%d", cw_ap) || cw_iq <= 0 || cw_ap <= 0) begin
      $fatal(1, "no measured CW latencies given (+latency_iq, +latency_ap), run the latency test of this build first");
    end

    // Feedback latency inside a long segment
    pulse_feedback_latency(1'b0, iq_latency);
    pulse_feedback_latency(1'b1, ap_latency);
    check(iq_latency == cw_iq, $sformatf("I/Q latency in a pulse %0d, CW %0d", iq_latency, cw_iq));
    check(ap_latency == cw_ap, $sformatf("A/P latency in a pulse %0d, CW %0d", ap_latency, cw_ap));
    check(iq_latency <= int'(LATENCY_IQ_LIMIT) && ap_latency <= int'(LATENCY_AP_LIMIT),
          $sformatf("latencies in a pulse within %0d and %0d", LATENCY_IQ_LIMIT, LATENCY_AP_LIMIT));

    // Trigger to segment 0 and to the DAC at every frame phase, from the input and by software
    apply_reset(4);
    pulse_open_start(1'b0, 0, pulse_timing_table(), "timing table");
    record_dac = 1'b1;
    index = 0;
    pulses = 0;
    seen = '{0, 0, 0, 0};
    worst = 0.0;
    pulse_timing_run(1'b0, 0, index, pulses, seen, worst);
    pulse_timing_run(1'b0, PULSE_TIMING_LONG_DELAY, index, pulses, seen, worst);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) pulse_open_gains(ch, 1'b1);
    commit_and_wait(pulse_commit_bits(pulse_all_channels()), 60);
    pulse_timing_run(1'b1, 0, index, pulses, seen, worst);
    pulse_timing_run(1'b1, PULSE_TIMING_LONG_DELAY, index, pulses, seen, worst);
    record_dac = 1'b0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) pulse_expect_count(ch, pulses, "timing pulses");
    note($sformatf({"pulse-latency: feedback latency in a pulse I/Q %0d (CW %0d), A/P %0d (CW %0d) clocks; ",
                    "%0d pulses (%0d, %0d, %0d and %0d at frame phases 0 to 3) with S0 and the first DAC word as the ",
                    "pulse timing table, worst drive error %.1f LSB"},
                   iq_latency, cw_iq, ap_latency, cw_ap, pulses, seen[0], seen[1], seen[2], seen[3], worst));
  endtask

  // CLOSED LOOP OVER WHOLE PULSES
  task automatic pulse_loop_closed(input bit ap_mode);
    pulse_table_t segments;
    longint edges[$];
    longint s0[$];
    longint ends[$];
    longint command;
    longint formed;
    real field;
    real rms;
    real peak;
    real decay;
    real end_field;
    real re;
    real im;
    real model_rms;
    real model_peak;
    real model_field;
    real model_decay;
    int frames;
    int latency;
    int row;
    int loud;
    string mode_name;
    string latency_arg;

    mode_name = ap_mode ? "A/P" : "I/Q";
    latency_arg = ap_mode ? "latency_ap" : "latency_iq";
    if (!$value$plusargs({latency_arg, "=%d"}, latency) || latency <= 0) begin
      $fatal(1, "no measured %s latency given, run the latency test of this build first", mode_name);
    end
    row = latency - (ap_mode ? PULSE_LOOP_TABLE_FIRST_AP : PULSE_LOOP_TABLE_FIRST_IQ);
    if (row < 0 || latency > (ap_mode ? PULSE_LOOP_TABLE_LAST_AP : PULSE_LOOP_TABLE_LAST_IQ)) begin
      $fatal(1, "%s latency %0d lies outside the model's table", mode_name, latency);
    end
    note($sformatf("bounds from the model at the measured %s latency of %0d clocks", mode_name, latency));

    plant_on = 1'b1;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      detune_clock[ch] = clock_count + 2;
      detune_hz[ch] = PULSE_DETUNE_HZ;
      dac_log[ch].delete();
    end
    pulse_monitor_start(PULSE_LOOP_BEAM_AMP, PULSE_LOOP_BEAM_OFFSET, PULSE_LOOP_BEAM_WIDTH, PULSE_BEAM_PHASE_DEG,
                        PULSE_LOOP_REF_START, PULSE_LOOP_REF_END);
    record_dac = 1'b1;
    start_synth(HOLD_IQ_FREQ_WORD);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      write_loop_gains(ch);
      write_chan(ch, REG_CH_CTRL, 32'(ap_mode));
      write_chan(ch, REG_KP_RE, 32'(PULSE_KP_RE));
      write_chan(ch, REG_KP_IM, 32'(PULSE_KP_IM));
      write_chan(ch, REG_KI_RE, 32'(PULSE_KI_RE));
      write_chan(ch, REG_KI_IM, 32'(PULSE_KI_IM));
      write_chan(ch, REG_AP_KP_AMP, 32'(PULSE_AP_KP_AMP));
      write_chan(ch, REG_AP_KP_PHASE, 32'(PULSE_AP_KP_PHASE));
      write_chan(ch, REG_AP_KI_AMP, 32'(PULSE_AP_KI));
      write_chan(ch, REG_AP_KI_PHASE, 32'(PULSE_AP_KI));
      if (ap_mode) begin
        write_chan(ch, REG_INT_LIMIT, 32'(PULSE_AP_LIMIT));
        write_chan(ch, REG_OUT_LIMIT, 32'(PULSE_AP_LIMIT));
      end
      pulse_write_bank(ch, 1'b1, 1'b0, PULSE_LOOP_DELAY);
    end
    commit_and_wait(pulse_commit_bits(pulse_all_channels()), 60);
    segments = pulse_loop_table();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      pulse_wait_clear(ch);
      pulse_write_table(ch, 1'b1, segments, "loop table");
      pulse_swap(ch, command);
    end

    // Fill, flat top with a beam step, decay
    for (int j = 0; j < PULSE_LOOP_PULSES; j++) begin
      edges.push_back(PULSE_LOOP_EDGES[j]);
      s0.push_back(pulse_s0(edges[j], PULSE_LOOP_DELAY));
      ends.push_back(pulse_end(s0[j], PULSE_LOOP_FRAMES));
      if (clock_count + 2 >= edges[j]) $fatal(1, "set-up ran into the trigger at edge %0d", edges[j]);
      pulse_beam_add(s0[j]);
      pulse_trigger_input(edges[j]);
    end
    wait_clock(PULSE_LOOP_END_CLOCK);
    record_dac = 1'b0;

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      for (int j = 0; j < PULSE_LOOP_PULSES; j++) begin
        pulse_window_stats(ch, s0[j], PULSE_LOOP_REF_START, PULSE_LOOP_REF_END, PULSE_LOOP_ERR_START, PULSE_LOOP_ERR_END,
                           field, rms, peak, frames);
        end_field = pulse_field_at(ch, ends[j], re, im);
        decay = pulse_field_at(ch, ends[j] + PULSE_LOOP_DECAY_CLOCKS, re, im) / end_field;
        model_rms = ap_mode ? PULSE_LOOP_RMS_AP[row][j] : PULSE_LOOP_RMS_IQ[row][j];
        model_peak = ap_mode ? PULSE_LOOP_PEAK_AP[row][j] : PULSE_LOOP_PEAK_IQ[row][j];
        model_field = ap_mode ? PULSE_LOOP_FIELD_AP[row][j] : PULSE_LOOP_FIELD_IQ[row][j];
        model_decay = ap_mode ? PULSE_LOOP_DECAY_AP[row][j] : PULSE_LOOP_DECAY_IQ[row][j];
        note($sformatf({"pulse-loop-%s: channel %0d pulse %0d flat top field %.1f (model %.1f), rms error %.1f (model %.1f), ",
                        "peak error %.1f (model %.1f), field after %0d clocks of decay %.4f of its end value (model %.4f)"},
                       ap_mode ? "ap" : "iq", ch, j + 1, field, model_field, rms, model_rms, peak, model_peak,
                       PULSE_LOOP_DECAY_CLOCKS, decay, model_decay));
        check(frames == (PULSE_LOOP_ERR_END - PULSE_LOOP_ERR_START) / 4,
              $sformatf("channel %0d pulse %0d: %0d frames in the error window", ch, j + 1, frames));
        check(abs_real(field - model_field) <= 0.01 * model_field,
              $sformatf("channel %0d pulse %0d flat-top field within 1%% of the model", ch, j + 1));
        check(abs_real(rms - model_rms) <= 0.1 * model_rms,
              $sformatf("channel %0d pulse %0d flat-top rms error within 10%% of the model", ch, j + 1));
        check(abs_real(peak - model_peak) <= 0.1 * model_peak,
              $sformatf("channel %0d pulse %0d flat-top peak error within 10%% of the model", ch, j + 1));
        check(end_field > 0.0 && abs_real(decay - model_decay) <= 0.02 * model_decay,
              $sformatf("channel %0d pulse %0d free decay after E", ch, j + 1));

        // Held loop: DAC zero from E + 1 until the first drive formed in the next pulse can reach it
        formed = (j + 1 < PULSE_LOOP_PULSES) ? pulse_s0(PULSE_LOOP_EDGES[j + 1], PULSE_LOOP_DELAY)
                                              : longint'(PULSE_LOOP_END_CLOCK) - 100;
        formed += (j + 1 < PULSE_LOOP_PULSES) ? (ap_mode ? latency - 30 : latency - 14) : 0;
        loud = 0;
        for (longint e = ends[j] + 1; e < formed; e++) begin
          if (!dac_log[ch].exists(e) || dac_log[ch][e] !== '0) loud++;
        end
        check(loud == 0, $sformatf("channel %0d: %0d DAC words not zero while the loop is held after pulse %0d (edges %0d to %0d)",
                                   ch, loud, j + 1, ends[j] + 1, formed - 1));
      end
      loud = 0;
      for (longint e = pulse_accept(edges[0]); e < s0[0] + (ap_mode ? latency - 30 : latency - 14); e++) begin
        if (!dac_log[ch].exists(e) || dac_log[ch][e] !== '0) loud++;
      end
      check(loud == 0, $sformatf("channel %0d: %0d DAC words not zero before the first pulse's first drive", ch, loud));
      pulse_expect_events(ch, 1'b1, 1'b0, 1'b0, "closed-loop pulses");
      pulse_expect_count(ch, PULSE_LOOP_PULSES, "closed-loop pulses");
      expect_state(ch, 1'b0, 1'b0, "closed-loop pulses, established reads 0 in pulsed operation");
    end
  endtask

  // Setpoint sequences in an open loop against the integer model: a table that ends on its
  // last flag, a table that ends on the cleared segment after it, that table again, and the
  // model's random table
  task automatic pulse_loop_open(input bit ap_mode);
    pulse_rows_t rows;
    longint s;
    longint s0;
    longint command;
    real worst;
    real worst_all;
    real rotation;
    int tables[4];
    string what;
    tables = '{0, 1, 1, 2};
    apply_reset(4);
    pulse_open_start(ap_mode, PULSE_OPEN_DELAY, pulse_open_table(0), "open-loop table 0");
    record_dac = 1'b1;
    worst_all = 0.0;
    for (int j = 0; j < 4; j++) begin
      if (j == 1 || j == 3) begin
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          pulse_write_table(ch, 1'(j == 3), pulse_open_table(tables[j]), $sformatf("open-loop table %0d", tables[j]));
          pulse_swap(ch, command);
        end
      end
      rows = pulse_open_rows(tables[j], ap_mode);
      s = pulse_next_edge(j % 4, 8);
      pulse_trigger_input(s);
      s0 = pulse_s0(s, PULSE_OPEN_DELAY);
      wait_clock(s0 + rows.last + 16);
      what = $sformatf("open-loop pulse %0d, table %0d", j + 1, tables[j]);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        pulse_check_rows(ch, pulse_accept(s), s0, rows, what, worst, rotation);
        worst_all = max_real(worst_all, worst);
      end
    end
    record_dac = 1'b0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      pulse_expect_state(ch, pulse_state_word(PULSE_IDLE, PULSE_OPEN_TABLE2_SEGMENTS - 1, 1'b1, 1'b1, 1'b0, 1'b0),
                         "after the open-loop pulses");
      pulse_expect_count(ch, 4, "open-loop pulses");
      pulse_expect_events(ch, 1'b1, 1'b0, 1'b0, "open-loop pulses");
    end
    note($sformatf("pulse-loop-%s: open-loop setpoints of 4 pulses of 3 tables, one random, as the integer model, %s %.1f LSB",
                   ap_mode ? "ap" : "iq", "worst drive error", worst_all));
  endtask

  task automatic test_pulse_loop(input bit ap_mode);
    pulse_loop_closed(ap_mode);
    pulse_loop_open(ap_mode);
  endtask

  // SHORTEST PERIOD
  task automatic test_pulse_period();
    pulse_rows_t rows;
    longint edges[$];
    longint early;
    longint last_s0;
    real worst;
    real worst_all;
    real rotation;
    real first_rotation[NUM_CHANNELS];
    real spread;
    real re;
    real im;
    real first_re;
    real first_im;
    real frame_re;
    real frame_im;
    real apart;
    int period;

    pulse_open_start(1'b0, PULSE_PERIOD_DELAY, pulse_period_table(), "period table");
    rows = pulse_period_rows();
    period = 4 * PULSE_PERIOD_FRAMES;

    // Edges of frame phase 2 leave no slack: each trigger is accepted in clock E + 1 of the
    // pulse before, the first clock in which it is idle.
    if (PULSE_PERIOD_FRAMES != PULSE_PERIOD_DELAY + pulse_frames(pulse_period_table()) + 2
        || pulse_accept(PULSE_PERIOD_FIRST_EDGE + period)
           != pulse_end(pulse_s0(PULSE_PERIOD_FIRST_EDGE, PULSE_PERIOD_DELAY), pulse_frames(pulse_period_table())) + 1) begin
      $fatal(1, "period of %0d frames from edge %0d is not the tightest shortest period", PULSE_PERIOD_FRAMES,
             PULSE_PERIOD_FIRST_EDGE);
    end
    record_dac = 1'b1;
    for (int j = 0; j < PULSE_PERIOD_PULSES; j++) begin
      edges.push_back(PULSE_PERIOD_FIRST_EDGE + longint'(period) * j);
      pulse_trigger_input(edges[j]);
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      pulse_expect_events(ch, 1'b1, 1'b0, 1'b0, "pulses at the shortest period");
      pulse_expect_count(ch, PULSE_PERIOD_PULSES, "pulses at the shortest period");
    end

    // One frame early
    early = edges[PULSE_PERIOD_PULSES - 1] + period - 4;
    if (clock_count + 2 >= early) $fatal(1, "status reads ran into the early trigger at edge %0d", early);
    pulse_trigger_input(early);
    last_s0 = pulse_s0(edges[PULSE_PERIOD_PULSES - 1], PULSE_PERIOD_DELAY);
    wait_clock(last_s0 + rows.last + 16);
    record_dac = 1'b0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      pulse_expect_events(ch, 1'b1, 1'b0, 1'b1, "trigger a frame before the shortest period");
      pulse_expect_count(ch, PULSE_PERIOD_PULSES, "trigger a frame before the shortest period");
      pulse_expect_state(ch, pulse_state_word(PULSE_IDLE, PULSE_PERIOD_TABLE_SEGMENTS - 1, 1'b1, 1'b1, 1'b0, 1'b0),
                         "after the last pulse");
    end

    // Every pulse's drive, the last one through the refused trigger, against the model, and
    // every frame's drive, the mean of its four DAC word pairs, against the first pulse's
    // within two DAC steps (8 drive LSB), one for the rounding of the words of each
    worst_all = 0.0;
    spread = 0.0;
    apart = 0.0;
    for (int j = 0; j < PULSE_PERIOD_PULSES; j++) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        pulse_check_rows(ch, pulse_accept(edges[j]), pulse_s0(edges[j], PULSE_PERIOD_DELAY), rows,
                         $sformatf("pulse %0d at the shortest period", j + 1), worst, rotation);
        worst_all = max_real(worst_all, worst);
        if (j == 0) first_rotation[ch] = rotation;
        spread = max_real(spread, abs_real(wrap_deg((rotation - first_rotation[ch]) * 180.0 / PI)));
        for (longint k = rows.first; k + 3 <= rows.last; k += 4) begin
          frame_re = 0.0;
          frame_im = 0.0;
          for (int w = 0; w < 4; w++) begin
            pulse_dac_drive(ch, pulse_s0(edges[j], PULSE_PERIOD_DELAY) + k + w, re, im);
            pulse_dac_drive(ch, pulse_s0(edges[0], PULSE_PERIOD_DELAY) + k + w, first_re, first_im);
            frame_re += (re - first_re) / 4.0;
            frame_im += (im - first_im) / 4.0;
          end
          apart = max_real(apart, hypot(frame_re, frame_im));
        end
      end
    end
    check(spread < 0.2, $sformatf("every pulse's drive sequence identical: rotation spread %.3f degrees", spread));
    check(apart <= 2.0 / DAC_SCALE, $sformatf("every pulse's drive within %.1f LSB of the first pulse's", apart));
    note($sformatf({"pulse-period: %0d pulses every %0d frames from frame phase %0d, each accepted in clock E + 1 of ",
                    "the one before, one a frame early refused; worst drive error %.1f LSB, rotation spread %.3f degrees, ",
                    "largest drive difference from the first pulse %.1f LSB"},
                   PULSE_PERIOD_PULSES, PULSE_PERIOD_FRAMES, PULSE_PERIOD_FIRST_EDGE % 4, worst_all, spread, apart));
  endtask

  // SWAPS DURING RUNNING PULSES
  // Channel 0 swaps the next table in during every pulse but the last, at the shortest period
  // of the table that plays, ending on table 0 again. The others keep table 0, so every
  // channel must play one table whole. Only channel 0 swaps, because writing a table in every
  // channel takes longer than the shortest period.
  task automatic test_pulse_swap();
    pulse_table_t tables[$];
    longint edges[$];
    longint command;
    logic [31:0] value;
    pulse_state_t state;
    bit half;
    int pulses;
    int plays[$];
    real worst;
    real worst_all;
    real rotation;

    for (int k = 0; k < PULSE_SWAP_TABLES; k++) begin
      tables.push_back(pulse_swap_table(k));
      if (PULSE_SWAP_PERIOD[k] < PULSE_SWAP_PERIOD[0]) $fatal(1, "table %0d is shorter than table 0", k);
    end
    pulse_open_start(1'b0, PULSE_SWAP_DELAY, tables[0], "swap table 0");
    pulses = PULSE_SWAP_TABLES + 1;
    for (int j = 0; j < pulses; j++) plays.push_back(j % PULSE_SWAP_TABLES);
    edges.push_back(PULSE_SWAP_FIRST_EDGE);
    for (int j = 1; j < pulses; j++) edges.push_back(edges[j - 1] + 4 * longint'(PULSE_SWAP_PERIOD[plays[j - 1]]));
    record_dac = 1'b1;
    fork
      for (int j = 0; j < pulses; j++) pulse_trigger_input(edges[j]);
    join_none

    for (int j = 0; j + 1 < pulses; j++) begin
      wait_clock(pulse_accept(edges[j]) + 2);
      half = 1'((j + 1) % 2);
      pulse_expect_refused(0, half, 0, j % 4, 32'h0000_0001, $sformatf("pulse %0d, active half", j + 1));
      pulse_read_word(0, half, 0, j % 4, value, "active half after the refusal");
      check(value === pulse_host_word(tables[plays[j]][0], j % 4),
            $sformatf("pulse %0d: refused write left the active half %h, expected %h", j + 1, value,
                      pulse_host_word(tables[plays[j]][0], j % 4)));
      pulse_write_table(0, !half, tables[plays[j + 1]], $sformatf("table %0d during pulse %0d", plays[j + 1], j + 1));
      pulse_swap(0, command);
      check(command <= pulse_end(pulse_s0(edges[j], PULSE_SWAP_DELAY), PULSE_SWAP_PERIOD[plays[j]] - PULSE_SWAP_DELAY - 2),
            $sformatf("pulse %0d: swap command in clock %0d while the pulse runs", j + 1, command));
      pulse_expect_refused(0, !half, 1, 3, 32'h0000_0002, $sformatf("pulse %0d, swap pending", j + 1));
      pulse_read_word(0, !half, 0, 0, value, "shadow half while pending");
      check(value === pulse_host_word(tables[plays[j + 1]][0], 0),
            $sformatf("pulse %0d: shadow word 0 reads %h after the refusal, expected %h", j + 1, value,
                      pulse_host_word(tables[plays[j + 1]][0], 0)));
      pulse_read_state(0, state);
      check(state.pending && state.active_half == half && state.valid,
            $sformatf("pulse %0d: PULSE_STATE with the swap pending %0b, half %0d active", j + 1, state.pending,
                      state.active_half));
      check(clock_count + 2 < pulse_accept(edges[j + 1]),
            $sformatf("pulse %0d: host traffic ended in clock %0d, after the next trigger's clock %0d", j + 1, clock_count,
                      pulse_accept(edges[j + 1])));
    end
    wait_clock(pulse_s0(edges[pulses - 1], PULSE_SWAP_DELAY) + PULSE_SWAP_OPEN_END[plays[pulses - 1]] + 16);
    record_dac = 1'b0;

    worst_all = 0.0;
    for (int j = 0; j < pulses; j++) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        pulse_check_rows(ch, pulse_accept(edges[j]), pulse_s0(edges[j], PULSE_SWAP_DELAY),
                         pulse_swap_rows(ch == 0 ? plays[j] : 0),
                         $sformatf("pulse %0d, table %0d", j + 1, ch == 0 ? plays[j] : 0), worst, rotation);
        worst_all = max_real(worst_all, worst);
      end
    end
    pulse_expect_state(0, pulse_state_word(PULSE_IDLE, PULSE_SWAP_COUNT[plays[pulses - 1]] - 1, 1'(pulses % 2), 1'b1, 1'b0,
                                           1'b0), "after the swaps");
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (ch > 0) begin
        pulse_expect_state(ch, pulse_state_word(PULSE_IDLE, PULSE_SWAP_COUNT[0] - 1, 1'b1, 1'b1, 1'b0, 1'b0),
                           "channel without swaps");
      end
      pulse_expect_count(ch, pulses, "swap pulses");
      pulse_expect_events(ch, 1'b1, 1'b0, 1'b0, "swap pulses");
    end
    note($sformatf({"pulse-swap: %0d pulses at the shortest period, %0d tables swapped in during running pulses, ",
                    "each played whole; writes to the active half and while pending refused; worst drive error %.1f LSB"},
                   pulses, pulses - 1, worst_all));
  endtask

  // MODE CHANGES, SEL REFUSAL, DROPOUT AND RESET
  localparam int PULSE_MODE_HELD_DELAY = 200;  // frames, so that a commit lands in the delay
  task automatic pulse_mode_loop_start();
    plant_on = 1'b1;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      detune_clock[ch] = clock_count + 2;
      detune_hz[ch] = PULSE_DETUNE_HZ;
      dac_log[ch].delete();
    end
    trip_log.delete();
    irq_log.delete();
    pulse_monitor_start(0.0, 8, 0, 0.0, 0, 0);
    start_synth(HOLD_IQ_FREQ_WORD);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      write_loop_gains(ch);
      write_chan(ch, REG_KI_RE, 32'(PULSE_KI_RE));
      write_chan(ch, REG_KI_IM, 32'(PULSE_KI_IM));
      write_chan(ch, REG_COLLAPSE_THRESHOLD, 32'(TRIP_COLLAPSE_THRESHOLD));
      write_chan(ch, REG_COLLAPSE_FRAMES, 32'(TRIP_COLLAPSE_FRAMES));
      pulse_write_bank(ch, 1'b0, 1'b0, PULSE_LOOP_DELAY);
    end
  endtask

  // Every DAC word from edge first to edge last is zero
  task automatic pulse_expect_quiet(input longint first, input longint last, input string what);
    int loud;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      loud = 0;
      for (longint e = first; e <= last; e++) begin
        if (!dac_log[ch].exists(e) || dac_log[ch][e] !== '0) loud++;
      end
      check(loud == 0, $sformatf("%s: channel %0d %0d DAC words not zero from edge %0d to %0d", what, ch, loud, first, last));
    end
  endtask

  task automatic pulse_expect_no_trip(input string what);
    logic [31:0] value;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      read_chan(ch, REG_CH_STATE, value);
      check(!value[CH_STATE_TRIPPED], $sformatf("%s: channel %0d tripped", what, ch));
    end
    check(trip === '0, $sformatf("%s: trip_o %b", what, trip));
  endtask

  task automatic pulse_mode_sel_refusal();
    logic [31:0] value;
    bit err;
    // PULSE_CTRL first, then a CH_CTRL write of SEL
    write_chan(0, REG_PULSE_CTRL, 32'h1 << PULSE_CTRL_ENABLE);
    apb.write(chan_addr(0, REG_CH_CTRL), 32'(MODE_SEL), err);
    check(err, "CH_CTRL write of SEL with the shadow PULSE_CTRL.enable set returns pslverr");
    expect_read(chan_addr(0, REG_CH_CTRL), 32'h0, "CH_CTRL shadow after the refused SEL write");
    // CH_CTRL first, then a PULSE_CTRL write with enable
    write_chan(0, REG_PULSE_CTRL, 32'h0);
    write_chan(0, REG_CH_CTRL, 32'(MODE_SEL));
    apb.write(chan_addr(0, REG_PULSE_CTRL), 32'h1 << PULSE_CTRL_ENABLE, err);
    check(err, "PULSE_CTRL write with enable while the shadow mode is SEL returns pslverr");
    expect_read(chan_addr(0, REG_PULSE_CTRL), 32'h0, "PULSE_CTRL shadow after the refused write");
    write_chan(0, REG_PULSE_CTRL, 32'h1 << PULSE_CTRL_CAPTURE);
    expect_read(chan_addr(0, REG_PULSE_CTRL), 32'h1 << PULSE_CTRL_CAPTURE, "PULSE_CTRL capture alone with SEL in the shadow");
    write_chan(0, REG_CH_CTRL, 32'(MODE_IQ));
    write_chan(0, REG_PULSE_CTRL, 32'h0);
    expect_read(chan_addr(0, REG_COMMIT), 32'h0, "no commit pending after the refusals");
  endtask

  // Largest proportional term of every channel over a few detector reads on the flat top,
  // whose ramped setpoint is the table's, in drive LSB
  task automatic pulse_mode_proportional(input bit ap_mode, input longint until_clock, output real term[NUM_CHANNELS]);
    logic [31:0] value;
    real amp;
    real phase_rad;
    real setpoint_amp;
    real setpoint_phase;
    real error_phase;
    real kp;
    setpoint_amp = real'(PULSE_LOOP_TABLE_AMP[1]);
    setpoint_phase = 2.0 * PI * real'(PULSE_LOOP_TABLE_PHASE[1]) / 262144.0;
    kp = hypot(real'(HOLD_IQ_KP_RE), real'(HOLD_IQ_KP_IM)) / 1024.0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) term[ch] = 0.0;
    while (clock_count + 10 * NUM_CHANNELS < until_clock) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        read_chan(ch, REG_CAV_AMP, value);
        amp = real'(value[17:0]);
        read_chan(ch, REG_CAV_PHASE, value);
        phase_rad = 2.0 * PI * real'(value[17:0]) / 262144.0;
        if (ap_mode) begin
          error_phase = wrap_deg((setpoint_phase - phase_rad) * 180.0 / PI) * PI / 180.0;
          term[ch] = max_real(term[ch], hypot(real'(PULSE_AP_KP_AMP) / 1024.0 * (setpoint_amp - amp) / CORDIC_GAIN,
                                              real'(PULSE_AP_KP_PHASE) / 1024.0 * error_phase * setpoint_amp / CORDIC_GAIN));
        end else begin
          term[ch] = max_real(term[ch], kp / CORDIC_GAIN * hypot(setpoint_amp * $cos(setpoint_phase) - amp * $cos(phase_rad),
                                                                 setpoint_amp * $sin(setpoint_phase) - amp * $sin(phase_rad)));
        end
      end
    end
  endtask

  // Largest drive step of one channel within 250 clocks of the switch, against the mode
  // switch bound, with the same slack for the sampled proportional term as the CW test
  task automatic pulse_mode_bumpless(input int unsigned ch, input longint switch_clock, input real proportional,
                                     input string what);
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
    for (longint e = switch_clock - 250; e < switch_clock + 250; e++) begin
      if (!dac_log[ch].exists(e)) begin
        check(1'b0, $sformatf("%s: channel %0d no DAC record at edge %0d", what, ch, e));
        return;
      end
      pulse_dac_drive(ch, e, re, im);
      if (e > switch_clock - 250) begin
        jump = hypot(re - last_re, im - last_im);
        if (e < switch_clock) worst_before = max_real(worst_before, jump);
        if (jump > worst) begin
          worst = jump;
          worst_edge = e;
        end
      end
      last_re = re;
      last_im = im;
    end
    note($sformatf("%s: channel %0d largest drive step %.1f at edge %0d, %.1f before the switch, bound %.1f", what, ch, worst,
                   worst_edge, worst_before, bound));
    check(worst <= bound, $sformatf("%s: channel %0d drive step within the mode switch bound", what, ch));
    check(worst_before < 0.001 * 131072.0, $sformatf("%s: channel %0d settled drive before the switch", what, ch));
  endtask

  // A pulse of the loop table whose enable is cleared on its flat top: the pulse stops, and
  // every channel runs on in CW without a trip and within the mode switch bound.
  task automatic pulse_mode_off_on_top(input bit ap_mode);
    real proportional[NUM_CHANNELS];
    longint boundary;
    longint s;
    longint s0;
    logic [31:0] value;
    real re;
    real im;
    string what;
    what = $sformatf("%s enable cleared on the flat top", ap_mode ? "A/P" : "I/Q");
    for (int ch = 0; ch < NUM_CHANNELS; ch++) pulse_clear_events(ch);
    s = pulse_next_edge(1, 8);
    pulse_trigger_input(s);
    s0 = pulse_s0(s, PULSE_LOOP_DELAY);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) pulse_write_bank(ch, 1'b0, 1'b0, PULSE_LOOP_DELAY);
    boundary = ((s0 + 4 * longint'(PULSE_MODE_OFF_FRAME)) / SLOT_CLOCKS) * SLOT_CLOCKS;
    wait_clock(boundary - 40 - 20 * NUM_CHANNELS);
    pulse_mode_proportional(ap_mode, boundary - 8, proportional);
    commit_at(pulse_commit_bits(pulse_all_channels()), boundary);
    wait_clock(boundary + 300);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      pulse_mode_bumpless(ch, boundary, proportional[ch], what);
      pulse_expect_events(ch, 1'b0, 1'b1, 1'b0, what);
    end
    wait_clock(pulse_end(s0, PULSE_LOOP_FRAMES) + 200);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      pulse_dac_drive(ch, pulse_end(s0, PULSE_LOOP_FRAMES) + 100, re, im);
      check(hypot(re, im) > 0.5 * real'(HOLD_IQ_SP_AMP) / CORDIC_GAIN * 0.5,
            $sformatf("%s: channel %0d runs on in CW past the pulse's end, drive %.0f", what, ch, hypot(re, im)));
      read_chan(ch, REG_CAV_AMP, value);
      check(real'(value[17:0]) > 0.95 * HOLD_IQ_SP_AMP && real'(value[17:0]) < 1.05 * HOLD_IQ_SP_AMP,
            $sformatf("%s: channel %0d CW field %0d after the enable fell in the pulse", what, ch, value[17:0]));
    end
    pulse_expect_no_trip(what);
  endtask

  // Pulsed operation on from a CW field, a pulse cut short by clearing the enable on its flat
  // top, then a mode change in a pulse, the enable cleared in idle and in a pulse's delay, and
  // the enable cleared on a flat top in amplitude/phase mode
  task automatic pulse_mode_changes();
    pulse_table_t segments;
    longint boundary;
    longint s;
    longint s0;
    longint command;
    logic [31:0] value;
    real re;
    real im;

    pulse_mode_loop_start();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) write_chan(ch, REG_CH_IRQ_ENABLE, 32'h1 << CH_STATUS_TRIP);
    commit_and_wait(pulse_commit_bits(pulse_all_channels()), 60);
    record_dac = 1'b1;
    wait_clocks(1600);
    read_chan(0, REG_CAV_AMP, value);
    check(real'(value[17:0]) > 0.95 * HOLD_IQ_SP_AMP, $sformatf("CW field %0d before pulsed operation", value[17:0]));

    // ON IN IDLE: the loop is held from the first clock that shows the bank, with no collapse trip
    for (int ch = 0; ch < NUM_CHANNELS; ch++) pulse_write_bank(ch, 1'b1, 1'b0, PULSE_LOOP_DELAY);
    boundary = ((clock_count + 40) / SLOT_CLOCKS + 1) * SLOT_CLOCKS;
    commit_at(pulse_commit_bits(pulse_all_channels()), boundary);
    wait_clock(boundary + 600);
    pulse_expect_quiet(boundary, boundary + 590, "pulsed operation on in idle");
    pulse_expect_no_trip("pulsed operation on in idle, field decayed");
    expect_state(0, 1'b0, 1'b0, "pulsed idle, established reads 0");

    // A pulse, then the enable cleared on its flat top: the loop runs on bumplessly
    segments = pulse_loop_table();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      pulse_write_table(ch, 1'b1, segments, "mode table");
      pulse_swap(ch, command);
    end
    pulse_mode_off_on_top(1'b0);

    // On again, a pulse, and a mode change in it: the pulse stops and the loop is held
    for (int ch = 0; ch < NUM_CHANNELS; ch++) pulse_write_bank(ch, 1'b1, 1'b0, PULSE_LOOP_DELAY);
    commit_and_wait(pulse_commit_bits(pulse_all_channels()), 60);
    wait_clocks(1200);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) pulse_clear_events(ch);
    s = pulse_next_edge(2, 8);
    pulse_trigger_input(s);
    s0 = pulse_s0(s, PULSE_LOOP_DELAY);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) write_chan(ch, REG_CH_CTRL, 32'(MODE_AP));
    boundary = ((s0 + 4 * longint'(PULSE_MODE_OFF_FRAME)) / SLOT_CLOCKS) * SLOT_CLOCKS;
    commit_at(pulse_commit_bits(pulse_all_channels()), boundary);
    wait_clock(boundary + 400);
    pulse_expect_quiet(boundary, boundary + 390, "mode change in a pulse, enable still set");
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      pulse_expect_events(ch, 1'b0, 1'b1, 1'b0, "mode change in a pulse");
      pulse_expect_state(ch, pulse_state_word(PULSE_IDLE, 1, 1'b1, 1'b1, 1'b0, 1'b0), "after the mode change in a pulse");
    end
    pulse_expect_no_trip("mode change in a pulse");

    // OFF IN IDLE: the loop starts as after a re-arm whose R is the copy clock
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      write_chan(ch, REG_CH_CTRL, 32'(MODE_IQ));
      pulse_write_bank(ch, 1'b0, 1'b0, PULSE_LOOP_DELAY);
    end
    wait_clocks(800);
    boundary = ((clock_count + 40) / SLOT_CLOCKS + 1) * SLOT_CLOCKS;
    commit_at(pulse_commit_bits(pulse_all_channels()), boundary);
    wait_clock(boundary + 1600);
    pulse_expect_quiet(boundary - 200, boundary + 12, "enable cleared in idle, before the first drive");
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      pulse_dac_drive(ch, boundary + 28, re, im);
      check(hypot(re, im) > 0.5 * real'(HOLD_IQ_SP_AMP) / CORDIC_GAIN,
            $sformatf("channel %0d drive %.0f from the setpoint after the enable fell in idle", ch, hypot(re, im)));
      read_chan(ch, REG_CAV_AMP, value);
      check(real'(value[17:0]) > 0.95 * HOLD_IQ_SP_AMP && real'(value[17:0]) < 1.05 * HOLD_IQ_SP_AMP,
            $sformatf("channel %0d CW field %0d after the enable fell in idle", ch, value[17:0]));
    end
    pulse_expect_no_trip("enable cleared in idle");

    // OFF IN THE DELAY: the pulse stops before S0 and the loop starts as after a re-arm
    for (int ch = 0; ch < NUM_CHANNELS; ch++) pulse_write_bank(ch, 1'b1, 1'b0, PULSE_MODE_HELD_DELAY);
    commit_and_wait(pulse_commit_bits(pulse_all_channels()), 60);
    wait_clocks(1200);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      pulse_clear_events(ch);
      pulse_write_bank(ch, 1'b0, 1'b0, PULSE_LOOP_DELAY);
    end
    s = pulse_next_edge(3, 8);
    pulse_trigger_input(s);
    s0 = pulse_s0(s, PULSE_MODE_HELD_DELAY);
    boundary = ((pulse_accept(s) + 2 * PULSE_MODE_HELD_DELAY) / SLOT_CLOCKS) * SLOT_CLOCKS;
    if (boundary < pulse_accept(s) + 40 || boundary + 40 > s0) $fatal(1, "commit at %0d outside the delay", boundary);
    commit_at(pulse_commit_bits(pulse_all_channels()), boundary);
    wait_clock(boundary + 1600);
    pulse_expect_quiet(pulse_accept(s), boundary + 12, "enable cleared in the delay, before the first drive");
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      pulse_dac_drive(ch, boundary + 28, re, im);
      check(hypot(re, im) > 0.5 * real'(HOLD_IQ_SP_AMP) / CORDIC_GAIN,
            $sformatf("channel %0d drive %.0f from the setpoint after the enable fell in the delay", ch, hypot(re, im)));
      read_chan(ch, REG_CAV_AMP, value);
      check(real'(value[17:0]) > 0.95 * HOLD_IQ_SP_AMP && real'(value[17:0]) < 1.05 * HOLD_IQ_SP_AMP,
            $sformatf("channel %0d CW field %0d after the enable fell in the delay", ch, value[17:0]));
      pulse_expect_events(ch, 1'b0, 1'b1, 1'b0, "enable cleared in the delay");
      pulse_expect_state(ch, pulse_state_word(PULSE_IDLE, 0, 1'b1, 1'b1, 1'b0, 1'b0), "after the enable fell in the delay");
    end
    pulse_expect_no_trip("enable cleared in the delay");

    // AMPLITUDE/PHASE MODE: on in idle, then the enable cleared on a flat top
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      write_chan(ch, REG_CH_CTRL, 32'(MODE_AP));
      write_chan(ch, REG_AP_KP_AMP, 32'(PULSE_AP_KP_AMP));
      write_chan(ch, REG_AP_KP_PHASE, 32'(PULSE_AP_KP_PHASE));
      write_chan(ch, REG_AP_KI_AMP, 32'(PULSE_AP_KI));
      write_chan(ch, REG_AP_KI_PHASE, 32'(PULSE_AP_KI));
      write_chan(ch, REG_INT_LIMIT, 32'(PULSE_AP_LIMIT));
      write_chan(ch, REG_OUT_LIMIT, 32'(PULSE_AP_LIMIT));
      pulse_write_bank(ch, 1'b1, 1'b0, PULSE_LOOP_DELAY);
    end
    commit_and_wait(pulse_commit_bits(pulse_all_channels()), 60);
    wait_clocks(1200);
    pulse_mode_off_on_top(1'b1);
    record_dac = 1'b0;
  endtask

  // A reset in a pulse with a swap pending ends both and clears both tables, and a window
  // access in the first clock after the release takes its wait states, a write refused and a
  // read returning zero.
  task automatic pulse_mode_reset();
    pulse_table_t segments;
    logic [31:0] value;
    logic [31:0] value1;
    bit err;
    int unsigned waits;
    longint done;
    longint s;
    longint s0;
    longint command;

    segments = pulse_loop_table();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) pulse_write_bank(ch, 1'b1, 1'b0, PULSE_LOOP_DELAY);
    commit_and_wait(pulse_commit_bits(pulse_all_channels()), 60);
    s = pulse_next_edge(3, 8);
    pulse_trigger_input(s);
    s0 = pulse_s0(s, PULSE_LOOP_DELAY);
    wait_clock(s0 + 4 * longint'(PULSE_MODE_RESET_FRAME));
    pulse_expect_state(0, pulse_state_word(PULSE_SEGMENT, 1, 1'b1, 1'b1, 1'b0, 1'b0), "before the reset in a pulse");
    pulse_swap(0, command);
    pulse_expect_state(0, pulse_state_word(PULSE_SEGMENT, 1, 1'b1, 1'b1, 1'b1, 1'b0), "swap pending before the reset");
    record_dac = 1'b1;
    apply_reset(3);
    pulse_window_transfer(1'b1, 0, 1'b1, 0, 3, 32'h1, value, err, waits, done);
    check(err && waits == PULSE_TABLE_WAIT_STATES && done == 1 + PULSE_TABLE_WAIT_STATES,
          $sformatf("window write in the first clock after the reset: error %0b, %0d wait states, completed in clock %0d",
                    err, waits, done));
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      pulse_expect_state(ch, pulse_state_word(PULSE_IDLE, 0, 1'b0, 1'b0, 1'b0, 1'b1), "after a reset in a pulse");
      pulse_expect_count(ch, 0, "after a reset in a pulse");
      expect_read(chan_addr(ch, REG_PULSE_CTRL), 32'h0, "PULSE_CTRL after a reset");
      expect_read(chan_addr(ch, REG_PULSE_DELAY), 32'h0, "PULSE_DELAY after a reset");
    end
    pulse_read_word(0, 1'b1, 0, 0, value, "window read while busy");
    check(value === 32'h0, $sformatf("window read %h while the clear is busy", value));
    pulse_read_pair(chan_addr(0, REG_PULSE_STATE), 508, value, value1);
    check(value[PULSE_STATE_BUSY] && value1[PULSE_STATE_BUSY],
          $sformatf("PULSE_STATE busy %0b in clock 508 and %0b in clock 510", value[PULSE_STATE_BUSY],
                    value1[PULSE_STATE_BUSY]));
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      for (int half = 0; half < 2; half++) begin
        for (int k = 0; k < segments.size(); k++) begin
          for (int word = 0; word < PULSE_WORDS; word++) begin
            pulse_read_word(ch, 1'(half), k, word, value, "after the clear");
            check(value === 32'h0, $sformatf("channel %0d half %0d segment %0d word %0d reads %h after the clear", ch, half,
                                             k, word, value));
          end
        end
      end
    end
    pulse_expect_quiet(1, clock_count - 8, "after a reset in a pulse");
    record_dac = 1'b0;

    // A read as the first access after the release
    apply_reset(2);
    pulse_window_transfer(1'b0, NUM_CHANNELS - 1, 1'b0, 0, 0, '0, value, err, waits, done);
    check(!err && value === 32'h0 && waits == PULSE_TABLE_WAIT_STATES && done == 1 + PULSE_TABLE_WAIT_STATES,
          $sformatf("window read in the first clock after the reset: %h, error %0b, %0d wait states, completed in clock %0d",
                    value, err, waits, done));
    pulse_read_at(chan_addr(NUM_CHANNELS - 1, REG_PULSE_STATE), 511, value);
    check(!value[PULSE_STATE_BUSY], $sformatf("PULSE_STATE %h in clock 511, busy fell at the edge ending 510", value));
  endtask

  // A reference dropout in a pulse: hold freezes the NCO and the pulse runs on to its end.
  task automatic pulse_mode_dropout();
    pulse_table_t segments;
    longint s;
    longint s0;
    longint e_end;
    longint seen;
    longint command;
    logic [31:0] value;
    start_dropout_loops();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      dac_log[ch].delete();
      pulse_write_bank(ch, 1'b1, 1'b0, PULSE_LOOP_DELAY);
    end
    commit_and_wait(pulse_commit_bits(pulse_all_channels()), 60);
    segments = pulse_loop_table();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      pulse_write_table(ch, 1'b1, segments, "dropout table");
      pulse_swap(ch, command);
      pulse_clear_events(ch);
    end
    wait_clocks(1200);
    record_dac = 1'b1;
    s = pulse_next_edge(0, 8);
    pulse_trigger_input(s);
    s0 = pulse_s0(s, PULSE_LOOP_DELAY);
    e_end = pulse_end(s0, PULSE_LOOP_FRAMES);
    wait_clock(s0 + 4 * longint'(PULSE_MODE_DROPOUT_FRAME));
    drop_clock = clock_count + 8;
    reference.dropout(2 * drop_clock, 2 * (e_end + 400 - drop_clock));
    wait_pll_state(PLL_STATE_HOLD, 1'b1, drop_clock + ENTRY_LIMIT + 40, seen, value);
    check(seen > 0 && seen < e_end, $sformatf("hold in the pulse, read in clock %0d, E %0d", seen, e_end));
    pulse_expect_state(0, pulse_state_word(PULSE_SEGMENT, 1, 1'b1, 1'b1, 1'b0, 1'b0), "in hold in the pulse");
    wait_clock(e_end + 40);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      pulse_expect_events(ch, 1'b1, 1'b0, 1'b0, "dropout in a pulse");
      check(dac_log[ch].exists(e_end) && dac_log[ch].exists(e_end + 1) && dac_log[ch][e_end] !== '0
            && dac_log[ch][e_end + 1] === '0,
            $sformatf("channel %0d drives to E = %0d through the hold and is held after it", ch, e_end));
    end
    apb.read_ok(global_addr(REG_PLL_STATE), value);
    check(value[PLL_STATE_HOLD], "still in hold at the end of the pulse");
    pulse_expect_no_trip("dropout in a pulse");
    end_dropout(clock_count + 4);
    wait_pll_state(PLL_STATE_HOLD, 1'b0, clock_count + 4 * DROP_DEBOUNCE + RETURN_SLACK + 40, seen, value);
    check(seen > 0, "hold ends after the return");
    record_dac = 1'b0;
  endtask

  task automatic test_pulse_mode();
    pulse_mode_sel_refusal();
    pulse_mode_changes();
    pulse_mode_reset();
    pulse_mode_dropout();
    note({"pulse-mode: SEL refused with pulsed operation in both orders, enable set and cleared in idle, cleared in a ",
          "pulse's delay and cleared on a flat top in both modes within the mode switch bound, a mode change in a pulse ",
          "held, a reset in a pulse with a swap pending, first accesses after reset and a dropout in a pulse"});
  endtask
