// Self-excited mode tests, pull group

  function automatic bit sel_pull_budget(input string name, output longint clocks);
    clocks = 0;
    case (name)
      "sel-pull-in":     clocks = SEL_PULL_END + 2000;
      "sel-handover-iq": clocks = SEL_PULL_HO_IQ_END + 1000;
      "sel-handover-ap": clocks = SEL_PULL_HO_AP_END + 1000;
      "sel-entry-iq":    clocks = SEL_PULL_ENTRY_IQ_END + 1000;
      "sel-entry-ap":    clocks = SEL_PULL_ENTRY_AP_END + 1000;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic run_sel_pull_test(input string name, output bit known);
    known = 1'b1;
    case (name)
      "sel-pull-in":     test_sel_pull_in();
      "sel-handover-iq": test_sel_handover(1'b0);
      "sel-handover-ap": test_sel_handover(1'b1);
      "sel-entry-iq":    test_sel_entry(1'b0);
      "sel-entry-ap":    test_sel_entry(1'b1);
      default: known = 1'b0;
    endcase
  endtask

  localparam real SEL_PULL_FRAME_RATE = SAMPLE_RATE / 8.0;
  localparam real SEL_PULL_FREQ_UNIT_HZ = SEL_PULL_FRAME_RATE / 4294967296.0;  // one SEL_FREQ LSB
  localparam real SEL_PULL_FULL_SCALE = 131072.0;
  localparam int SEL_PULL_STEP_SLACK = 4;  // two tracker windows of steps
  localparam real SEL_PULL_MOVE_TOLERANCE_DEG = 1.0;
  localparam real SEL_PULL_PATH_TOLERANCE_DEG = 0.3;  // envelope noise and the read-to-switch rotation
  // At a handover the cavity keeps turning. The setpoint holds the phase of
  // the frame before the first locked frame, and the DAC may still hold an
  // older SEL drive, because I/Q drives are presented 21 clocks earlier in
  // their frame than SEL drives (clocks 4m + 29 and 4m + 50). The mode lands
  // in a clock 4k and the last SEL drive before it comes in clock 4k - 2, so
  // up to five SEL drives in flight are dropped. The bound allows the turn of
  // six frames.
  localparam real SEL_PULL_LAG_FRAMES = 6.0;

  // PORT MONITOR
  // Every step is judged against the detuning the cavity had before it. A
  // step up lowers the resonance, so a step up is right only above the
  // channel frequency.
  bit          sel_pull_watch;
  logic        sel_pull_prev_step[NUM_CHANNELS];
  logic        sel_pull_prev_dir[NUM_CHANNELS];
  logic        sel_pull_prev_irq;
  int          sel_pull_ups[NUM_CHANNELS];
  int          sel_pull_downs[NUM_CHANNELS];
  int          sel_pull_wrong[NUM_CHANNELS];
  int          sel_pull_turns[NUM_CHANNELS];  // direction changes after the first step
  longint      sel_pull_first_step[NUM_CHANNELS];
  longint      sel_pull_last_step[NUM_CHANNELS];
  longint      sel_pull_irq_rise;
  longint      sel_pull_trip_clock;

  always @(negedge clk) begin
    int prior;
    real detune;
    if (rst_n && sel_pull_watch) begin
      if (trip != '0 && sel_pull_trip_clock < 0) sel_pull_trip_clock = clock_count;
      if (irq && !sel_pull_prev_irq && sel_pull_irq_rise < 0) sel_pull_irq_rise = clock_count;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (tuner_dir[ch] !== sel_pull_prev_dir[ch] && sel_pull_first_step[ch] >= 0) sel_pull_turns[ch]++;
        if (tuner_step[ch] && !sel_pull_prev_step[ch]) begin
          prior = motors.position[ch] - (tuner_dir[ch] ? 1 : -1);
          detune = cavity[ch].base_detune_hz + cavity[ch].tuner_hz_per_step * real'(prior);
          if (tuner_dir[ch]) sel_pull_ups[ch]++;
          else sel_pull_downs[ch]++;
          if ((tuner_dir[ch] && detune <= 0.0) || (!tuner_dir[ch] && detune >= 0.0)) begin
            if (sel_pull_wrong[ch] < 5) begin
              note($sformatf("channel %0d: step %s in clock %0d with the cavity %.0f Hz off", ch,
                             tuner_dir[ch] ? "up" : "down", clock_count, detune));
            end
            sel_pull_wrong[ch]++;
          end
          if (sel_pull_first_step[ch] < 0) sel_pull_first_step[ch] = clock_count;
          sel_pull_last_step[ch] = clock_count;
        end
      end
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      sel_pull_prev_step[ch] = tuner_step[ch];
      sel_pull_prev_dir[ch] = tuner_dir[ch];
    end
    sel_pull_prev_irq = irq;
  end

  function automatic void sel_pull_monitor_start();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      sel_pull_ups[ch] = 0;
      sel_pull_downs[ch] = 0;
      sel_pull_wrong[ch] = 0;
      sel_pull_turns[ch] = 0;
      sel_pull_first_step[ch] = -1;
      sel_pull_last_step[ch] = -1;
    end
    sel_pull_irq_rise = -1;
    sel_pull_trip_clock = -1;
    sel_pull_watch = 1'b1;
  endfunction

  // SET-UP
  // The test cavity replaces the bench's own on the channel. Every gain and
  // limit comes from the model's case.
  task automatic sel_pull_channel(input int ch, input int mode, input real detune_hz, input int sp_phase,
                                  input int ramp_phase_step);
    cavity[ch] = new(LOOP_CARRIER_TURNS, SEL_PULL_HALF_BW_HZ);
    cavity[ch].set_detune(detune_hz);
    write_chan(ch, REG_CH_CTRL, 32'(mode));
    write_chan(ch, REG_SP_AMP, 32'(SEL_PULL_SP_AMP));
    write_chan(ch, REG_SP_PHASE, 32'(sp_phase) & 32'h3_FFFF);
    write_chan(ch, REG_RAMP_PHASE_STEP, 32'(ramp_phase_step));
    write_chan(ch, REG_KP_RE, 32'(SEL_PULL_KP_RE));
    write_chan(ch, REG_KP_IM, 32'(SEL_PULL_KP_IM));
    write_chan(ch, REG_KI_RE, 32'(SEL_PULL_KI_RE));
    write_chan(ch, REG_KI_IM, 32'(SEL_PULL_KI_IM));
    write_chan(ch, REG_AP_KP_AMP, 32'(SEL_PULL_AP_KP));
    write_chan(ch, REG_AP_KP_PHASE, 32'(SEL_PULL_AP_KP));
    write_chan(ch, REG_AP_KI_AMP, 32'(SEL_PULL_AP_KI));
    write_chan(ch, REG_AP_KI_PHASE, 32'(SEL_PULL_AP_KI));
    write_chan(ch, REG_INT_LIMIT, 32'(SEL_PULL_LIMIT));
    write_chan(ch, REG_OUT_LIMIT, 32'(SEL_PULL_LIMIT));
    write_chan(ch, REG_CAV_TAP + 10'h00, 32'(LOOP_TAP_RE_0));
    write_chan(ch, REG_CAV_TAP + 10'h04, 32'(LOOP_TAP_IM_0));
    write_chan(ch, REG_CAV_TAP + 10'h08, 32'(LOOP_TAP_RE_1));
    write_chan(ch, REG_CAV_TAP + 10'h0C, 32'(LOOP_TAP_IM_1));
    write_chan(ch, REG_CAV_TAP + 10'h10, 32'(LOOP_TAP_RE_2));
    write_chan(ch, REG_CAV_TAP + 10'h14, 32'(LOOP_TAP_IM_2));
    write_chan(ch, REG_SEL_PHASE, 32'(SEL_PULL_SEL_PHASE));
    write_chan(ch, REG_SEL_DELAY, 32'(SEL_PULL_SEL_DELAY));
    write_chan(ch, REG_SEL_MIN_AMP, 32'(SEL_PULL_SEL_MIN_AMP));
    write_chan(ch, REG_SEL_AVG_LOG2, 32'(SEL_PULL_AVG_LOG2));
    write_chan(ch, REG_SEL_WINDOW, 32'(SEL_PULL_WINDOW));
    write_chan(ch, REG_SEL_TUNER_DEADBAND, 32'(SEL_PULL_DEADBAND));
  endtask

  task automatic sel_pull_read_freq(input int ch, output real hz);
    logic [31:0] value;
    read_chan(ch, REG_SEL_FREQ, value);
    hz = real'($signed(value)) * SEL_PULL_FREQ_UNIT_HZ;
  endtask

  // DAC DRIVE
  function automatic void sel_pull_dac_drive(input int ch, input longint load_edge, output real re, output real im);
    ub_dac_model::phasor(dac_log[ch][load_edge].s0, dac_log[ch][load_edge].s1, LOOP_CARRIER_TURNS,
                         2 * load_edge, re, im);
    re /= DAC_SCALE;
    im /= DAC_SCALE;
  endfunction

  // Largest change between the drives of consecutive DAC words
  function automatic real sel_pull_largest_step(input int ch, input longint from_edge, input longint to_edge,
                                                output longint at_edge);
    real re;
    real im;
    real last_re;
    real last_im;
    real jump;
    real worst;
    worst = 0.0;
    at_edge = -1;
    sel_pull_dac_drive(ch, from_edge, last_re, last_im);
    for (longint load_edge = from_edge + 1; load_edge <= to_edge; load_edge++) begin
      sel_pull_dac_drive(ch, load_edge, re, im);
      jump = hypot(re - last_re, im - last_im);
      if (jump > worst) begin
        worst = jump;
        at_edge = load_edge;
      end
      last_re = re;
      last_im = im;
    end
    return worst;
  endfunction

  // Mean drive phase of the DAC words loaded at the given edges, degrees
  // against the bench carrier
  function automatic real sel_pull_drive_phase(input int ch, input longint from_edge, input longint to_edge);
    real re;
    real im;
    real sum_re;
    real sum_im;
    sum_re = 0.0;
    sum_im = 0.0;
    for (longint load_edge = from_edge; load_edge <= to_edge; load_edge++) begin
      sel_pull_dac_drive(ch, load_edge, re, im);
      sum_re += re;
      sum_im += im;
    end
    return $atan2(sum_im, sum_re) * 180.0 / PI;
  endfunction

  // Switch bound of the mode switch section: the new mode's proportional
  // term plus 0.1% of full scale. The term is taken from detector reads just
  // before the switch, so it gets 10% and 20 LSB more for the frames between
  // those reads and the first drive of the new mode, as in the mode-switch test.
  function automatic real sel_pull_bound(input real term);
    return 1.1 * term + 0.001 * SEL_PULL_FULL_SCALE + 20.0;
  endfunction

  // Proportional term of a locked mode in its first frame, with the ramped
  // setpoint a phase step away from the measured cavity phase
  function automatic real sel_pull_locked_term(input bit to_ap, input real amp, input real step_units);
    real step_rad;
    real kp;
    step_rad = 2.0 * PI * step_units / 262144.0;
    if (to_ap) begin
      return hypot(real'(SEL_PULL_AP_KP) / 1024.0 * (real'(SEL_PULL_SP_AMP) - amp),
                   real'(SEL_PULL_AP_KP) / 1024.0 * step_rad * amp) / CORDIC_GAIN;
    end
    kp = hypot(real'(SEL_PULL_KP_RE), real'(SEL_PULL_KP_IM)) / 1024.0;
    return kp * hypot(real'(SEL_PULL_SP_AMP) * $cos(step_rad) - amp, real'(SEL_PULL_SP_AMP) * $sin(step_rad))
           / CORDIC_GAIN;
  endfunction

  // Proportional term of SEL in its first frame: the amplitude term, and the
  // delay term that the entry frame adds to the last drive's phase
  function automatic real sel_pull_sel_term(input real amp, input real freq_hz, input real drive);
    real delay_turns;
    delay_turns = freq_hz / SEL_PULL_FRAME_RATE * real'(SEL_PULL_SEL_DELAY) / 256.0;
    return real'(SEL_PULL_AP_KP) / 1024.0 * abs_real(real'(SEL_PULL_SP_AMP) - amp) / CORDIC_GAIN
           + 2.0 * PI * abs_real(delay_turns) * drive;
  endfunction

  // Polls CH_STATE.sel_in_window of channels first to last until all are
  // set, and returns the last clock each read low and the first it read high
  task automatic sel_pull_wait_window(input int first, input int last, input longint limit,
                                      output longint low_clock[NUM_CHANNELS], output longint high_clock[NUM_CHANNELS]);
    logic [31:0] value;
    bit waiting;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      low_clock[ch] = -1;
      high_clock[ch] = -1;
    end
    waiting = 1'b1;
    while (waiting && clock_count < limit) begin
      waiting = 1'b0;
      for (int ch = first; ch <= last; ch++) begin
        if (high_clock[ch] >= 0) continue;
        read_chan(ch, REG_CH_STATE, value);
        if (value[CH_STATE_SEL_IN_WINDOW]) begin
          high_clock[ch] = clock_count;
        end else begin
          low_clock[ch] = clock_count;
          waiting = 1'b1;
        end
      end
      if (waiting) wait_clocks(48);
    end
  endtask

  // PULL-IN BY THE TUNER
  // Even channels start 40 half-bandwidths above the channel frequency and
  // odd ones as far below. The tuner pulls each into the window from the
  // frequency estimate, and no step may go the wrong way.
  task automatic test_sel_pull_in();
    logic [31:0] value;
    longint low_clock[NUM_CHANNELS];
    longint high_clock[NUM_CHANNELS];
    longint first_high;
    longint last_low;
    real sign;
    real final_hz;
    real freq_hz;
    real freq_sum[NUM_CHANNELS];
    real offset_hz;
    int side;
    int steps;
    int position;

    plant_on = 1'b1;
    start_synth(HOLD_IQ_FREQ_WORD);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      sign = (ch % 2 == 0) ? 1.0 : -1.0;
      sel_pull_channel(ch, MODE_SEL, sign * SEL_PULL_DETUNE_HZ, 0, 0);
      cavity[ch].base_detune_hz = sign * SEL_PULL_DETUNE_HZ - SEL_PULL_HZ_PER_STEP * real'(motors.position[ch]);
      cavity[ch].tuner_hz_per_step = SEL_PULL_HZ_PER_STEP;
      cavity[ch].set_tuner_position(motors.position[ch]);
      tuner_position_seen[ch] = motors.position[ch];
      tuner_coupled[ch] = 1'b1;
      write_chan(ch, REG_TUNER_CTRL, 32'h1 << TUNER_ENABLE_BIT);
      write_chan(ch, REG_TUNER_PULSE, 32'(SEL_PULL_PULSE_WIDTH) | (32'(SEL_PULL_PULSE_INTERVAL) << TUNER_INTERVAL_LSB));
      write_chan(ch, REG_TUNER_MIN_AMP, 32'(SEL_PULL_SEL_MIN_AMP));
      write_chan(ch, REG_CH_IRQ_ENABLE, 32'h1 << CH_STATUS_SEL_IN_WINDOW);
    end
    sel_pull_monitor_start();
    commit_at(commit_all_channels(), SEL_PULL_START);

    sel_pull_wait_window(0, NUM_CHANNELS - 1, SEL_PULL_END - SEL_PULL_QUIET, low_clock, high_clock);

    // Interrupt with the first channel in the window
    first_high = -1;
    last_low = -1;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      side = ch % 2;
      note($sformatf("channel %0d: sel_in_window read high in clock %0d (low in %0d), model rises in clock %0d",
                     ch, high_clock[ch], low_clock[ch], SEL_PULL_MODEL_WINDOW_CLOCK[side]));
      check(high_clock[ch] >= 0, $sformatf("channel %0d: CH_STATE.sel_in_window rises", ch));
      check(high_clock[ch] >= 0 && high_clock[ch] - SEL_PULL_START
            <= longint'(1.1 * real'(SEL_PULL_MODEL_WINDOW_CLOCK[side] - SEL_PULL_START)) + 100,
            $sformatf("channel %0d: in the window within the model's pull-in time plus 10%%", ch));
      if (high_clock[ch] >= 0 && (first_high < 0 || high_clock[ch] < first_high)) begin
        first_high = high_clock[ch];
        last_low = low_clock[ch];
      end
    end
    note($sformatf("irq_o rose in clock %0d, first channel in the window read low in %0d and high in %0d",
                   sel_pull_irq_rise, last_low, first_high));
    check(sel_pull_irq_rise > last_low - 3 && sel_pull_irq_rise <= first_high + 3,
          "irq_o rises with the first CH_STATE.sel_in_window");
    check(irq === 1'b1, "irq_o high with the channels in the window");

    // Tuner at rest inside the deadband, SEL_FREQ averaged over the quiet stretch
    for (int ch = 0; ch < NUM_CHANNELS; ch++) freq_sum[ch] = 0.0;
    for (int r = 0; r < SEL_PULL_FREQ_READS; r++) begin
      wait_clock(SEL_PULL_END - SEL_PULL_QUIET + 40 + r * SEL_PULL_FREQ_READ_CLOCKS);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        sel_pull_read_freq(ch, freq_hz);
        freq_sum[ch] += freq_hz / real'(SEL_PULL_FREQ_READS);
      end
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      side = ch % 2;
      sign = (side == 0) ? 1.0 : -1.0;
      position = motors.position[ch];
      steps = sel_pull_ups[ch] + sel_pull_downs[ch];
      final_hz = cavity[ch].detune_hz;
      offset_hz = freq_sum[ch] - final_hz;
      note($sformatf("channel %0d: %0d steps up, %0d down (model %0d), last in clock %0d, cavity %.0f Hz off, SEL_FREQ %.1f Hz",
                     ch, sel_pull_ups[ch], sel_pull_downs[ch], SEL_PULL_MODEL_STEPS[side],
                     sel_pull_last_step[ch], final_hz, freq_sum[ch]));
      check(sel_pull_wrong[ch] == 0, $sformatf("channel %0d: %0d steps in the wrong direction", ch, sel_pull_wrong[ch]));
      check(sel_pull_turns[ch] == 0, $sformatf("channel %0d: direction changed %0d times after the first step", ch,
                                               sel_pull_turns[ch]));
      check(((side == 0) ? sel_pull_downs[ch] : sel_pull_ups[ch]) == 0,
            $sformatf("channel %0d: every step towards the channel frequency", ch));
      check(steps >= SEL_PULL_MODEL_STEPS[side] - SEL_PULL_STEP_SLACK
            && steps <= SEL_PULL_MODEL_STEPS[side] + SEL_PULL_STEP_SLACK,
            $sformatf("channel %0d: %0d steps within %0d of the model", ch, steps, SEL_PULL_STEP_SLACK));
      check(sign * final_hz > 0.0 && sign * final_hz <= real'(SEL_PULL_DEADBAND) * SEL_PULL_FREQ_UNIT_HZ,
            $sformatf("channel %0d: cavity %.0f Hz off, on its own side inside the tuner deadband", ch, final_hz));
      check(sel_pull_last_step[ch] < SEL_PULL_END - SEL_PULL_QUIET,
            $sformatf("channel %0d: tuner stepping in clock %0d, in the quiet stretch", ch, sel_pull_last_step[ch]));
      check(abs_real(offset_hz - SEL_PULL_MODEL_FREQ_OFFSET_HZ[side]) <= max_real(0.01 * abs_real(final_hz), 10.0),
            $sformatf("channel %0d: SEL_FREQ %.1f Hz from the resonance, model %.1f Hz", ch, offset_hz,
                      SEL_PULL_MODEL_FREQ_OFFSET_HZ[side]));
      read_chan(ch, REG_TUNER_STEPS, value);
      check($signed(value) == sel_pull_ups[ch] - sel_pull_downs[ch] && position == $signed(value),
            $sformatf("channel %0d: TUNER_STEPS %0d, motor at %0d", ch, $signed(value), position));
      read_chan(ch, REG_CH_STATE, value);
      check(value[CH_STATE_SEL_VALID] && value[CH_STATE_SEL_IN_WINDOW] && !value[CH_STATE_TRIPPED]
            && {value[CH_STATE_MODE_HIGH], value[CH_STATE_MODE]} == 2'(MODE_SEL),
            $sformatf("channel %0d: CH_STATE %h shows SEL, a valid estimate in the window and no trip", ch, value));
      read_chan(ch, REG_CH_STATUS, value);
      check(value[CH_STATUS_SEL_IN_WINDOW], $sformatf("channel %0d: CH_STATUS.sel_in_window set", ch));
    end
    check(sel_pull_trip_clock < 0, $sformatf("no trip, first seen in clock %0d", sel_pull_trip_clock));

    // Each channel's status bit alone raises irq_o
    for (int ch = 0; ch < NUM_CHANNELS; ch++) write_chan(ch, REG_CH_IRQ_ENABLE, 32'h0);
    wait_clocks(2);
    check(irq === 1'b0, "irq_o low with every CH_IRQ_ENABLE clear");
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      write_chan(ch, REG_CH_IRQ_ENABLE, 32'h1 << CH_STATUS_SEL_IN_WINDOW);
      wait_clocks(2);
      check(irq === 1'b1, $sformatf("channel %0d: CH_STATUS.sel_in_window raises irq_o", ch));
      apb.write_ok(chan_addr(ch, REG_CH_STATUS), 32'h1 << CH_STATUS_SEL_IN_WINDOW);
      wait_clocks(2);
      check(irq === 1'b0, $sformatf("channel %0d: irq_o falls when the status bit is cleared", ch));
      read_chan(ch, REG_CH_STATUS, value);
      check(!value[CH_STATUS_SEL_IN_WINDOW], $sformatf("channel %0d: no new sel_in_window event while in the window", ch));
      write_chan(ch, REG_CH_IRQ_ENABLE, 32'h0);
    end
    sel_pull_watch = 1'b0;
  endtask

  // HANDOVER FROM SEL TO A LOCKED MODE
  // Channel 0 runs SEL near resonance while the PLL locks to the reference.
  // Once the estimate is in the window, the locked mode is committed with a
  // phase setpoint a fixed move away from the phase read just before, so the
  // move, and with it the field's path, does not depend on where SEL left the
  // cavity. The envelope, the DAC and the reference are then compared with the
  // model of the locked loop on this cavity.
  // SEL starts on the empty cavity, so its entry frame is not live and starts
  // from SEL_PHASE as a fresh frame does. SEL runs with a phase step of 0, and
  // the handover commit brings the ramp step.
  task automatic test_sel_handover(input bit to_ap);
    logic [31:0] value;
    longint low_clock[NUM_CHANNELS];
    longint high_clock[NUM_CHANNELS];
    longint locked_at;
    longint at_edge;
    longint start;
    longint switch_clock;
    longint end_clock;
    longint read_clock;
    real detune_hz;
    real freq_hz;
    real rotation;
    real amp;
    real phase_read;
    real term;
    real bound;
    real jump;
    real settled;
    int ramp;
    int move;
    int sp_phase;
    string mode_name;
    // envelope path
    real direction;
    real unwrapped;
    real previous;
    real lead;
    real back;
    real frames;
    real step_deg;
    real ref_re;
    real ref_im;
    real dev;
    real sum_sq;
    real peak;
    int count;
    real rms;
    real field;
    real model_move;
    real model_lead;
    real model_back;
    real model_rms;
    real model_peak;
    real model_field;
    real model_drive;
    real model_amp;
    // reference relation
    real sum_re;
    real sum_im;
    real re;
    real im;
    real angle;
    real relation;

    mode_name = to_ap ? "A/P" : "I/Q";
    detune_hz = to_ap ? SEL_PULL_HO_AP_DETUNE_HZ : SEL_PULL_HO_IQ_DETUNE_HZ;
    start = to_ap ? SEL_PULL_HO_AP_START : SEL_PULL_HO_IQ_START;
    switch_clock = to_ap ? SEL_PULL_HO_AP_SWITCH : SEL_PULL_HO_IQ_SWITCH;
    end_clock = to_ap ? SEL_PULL_HO_AP_END : SEL_PULL_HO_IQ_END;
    ramp = to_ap ? SEL_PULL_HO_AP_RAMP : SEL_PULL_HO_IQ_RAMP;
    move = to_ap ? SEL_PULL_HO_AP_MOVE : SEL_PULL_HO_IQ_MOVE;
    model_move = to_ap ? SEL_PULL_HO_AP_MOVE_DEG : SEL_PULL_HO_IQ_MOVE_DEG;
    model_lead = to_ap ? SEL_PULL_HO_AP_LEAD_DEG : SEL_PULL_HO_IQ_LEAD_DEG;
    model_back = to_ap ? SEL_PULL_HO_AP_BACK_DEG : SEL_PULL_HO_IQ_BACK_DEG;
    model_rms = to_ap ? SEL_PULL_HO_AP_RMS : SEL_PULL_HO_IQ_RMS;
    model_peak = to_ap ? SEL_PULL_HO_AP_PEAK : SEL_PULL_HO_IQ_PEAK;
    model_field = to_ap ? SEL_PULL_HO_AP_FIELD : SEL_PULL_HO_IQ_FIELD;
    model_drive = to_ap ? SEL_PULL_HO_AP_DRIVE_TURNS : SEL_PULL_HO_IQ_DRIVE_TURNS;
    model_amp = to_ap ? SEL_PULL_HO_AP_AMP : SEL_PULL_HO_IQ_AMP;

    plant_on = 1'b1;
    reference.amplitude = PLL_TEST_AMPLITUDE;
    reference.offset_hz = 0.0;
    start_synth(HOLD_IQ_FREQ_WORD);
    apb.write_ok(ctrl_addr(REG_PLL_KP), 32'(PLL_TEST_KP));
    apb.write_ok(ctrl_addr(REG_PLL_KI), 32'(PLL_TEST_KI));
    apb.write_ok(ctrl_addr(REG_PLL_CORR_LIMIT), 32'(PLL_TEST_CORR_LIMIT));
    apb.write_ok(ctrl_addr(REG_PLL_LOCK_THRESHOLD), 32'(PLL_TEST_THRESHOLD));
    apb.write_ok(ctrl_addr(REG_CTRL), 32'h1);
    sel_pull_channel(0, MODE_SEL, detune_hz, 0, 0);
    sel_pull_monitor_start();
    stats_channel = 0;
    record_envelope = 1'b1;
    commit_at((32'h1 << COMMIT_CTRL_BIT) | (32'h1 << COMMIT_CHAN_BIT), start);

    // SEL in the window with the PLL locked
    sel_pull_wait_window(0, 0, switch_clock - 400, low_clock, high_clock);
    note($sformatf("%s handover: sel_in_window read high in clock %0d", mode_name, high_clock[0]));
    check(high_clock[0] >= 0, "sel_in_window set before the handover");

    // Bound from detector reads, then the locked mode and its setpoint
    wait_clock(switch_clock - 300);
    apb.read_ok(global_addr(REG_PLL_STATE), value);
    check(value[PLL_STATE_LOCKED], "PLL locked before the handover");
    read_chan(0, REG_CH_STATE, value);
    check(value[CH_STATE_SEL_IN_WINDOW], "sel_in_window still set before the handover");
    for (int ch = 0; ch < NUM_CHANNELS; ch++) dac_log[ch].delete();
    trip_log.delete();
    record_dac = 1'b1;
    sel_pull_read_freq(0, freq_hz);
    rotation = abs_real(freq_hz) / SEL_PULL_FRAME_RATE * 262144.0;
    term = 0.0;
    while (clock_count < switch_clock - SEL_PULL_HO_READ_LEAD) begin
      read_chan(0, REG_CAV_AMP, value);
      amp = real'(value[17:0]);
      read_chan(0, REG_CAV_PHASE, value);
      read_clock = clock_count;
      phase_read = real'(value[17:0]);
      term = max_real(term, sel_pull_locked_term(to_ap, amp, real'(ramp) + SEL_PULL_LAG_FRAMES * rotation));
    end
    sp_phase = (int'(phase_read) + move) & 32'h3_FFFF;
    write_chan(0, REG_SP_PHASE, 32'(sp_phase));
    write_chan(0, REG_RAMP_PHASE_STEP, 32'(ramp));
    write_chan(0, REG_CH_CTRL, to_ap ? 32'(MODE_AP) : 32'(MODE_IQ));
    bound = sel_pull_bound(term);
    note($sformatf("phase %.0f read in clock %0d, setpoint %0d, amplitude %.0f (model %.0f), SEL_FREQ %.1f Hz",
                   phase_read, read_clock, sp_phase, amp, model_amp, freq_hz));
    check(abs_real(amp - model_amp) <= 0.02 * model_amp, "SEL amplitude before the handover within 2% of the model");
    commit_at(32'h1 << COMMIT_CHAN_BIT, switch_clock);
    wait_clock(switch_clock + 300);
    record_dac = 1'b0;

    // Drive step
    settled = sel_pull_largest_step(0, switch_clock - 250, switch_clock - 8, at_edge);
    jump = sel_pull_largest_step(0, switch_clock - 8, switch_clock + SEL_PULL_SWITCH_SPAN, at_edge);
    note($sformatf("%s handover: largest drive step %.1f at edge %0d, %.1f before, bound %.1f", mode_name, jump,
                   at_edge, settled, bound));
    check(jump <= bound, $sformatf("%s handover within the bumpless bound", mode_name));
    check(settled < 0.001 * SEL_PULL_FULL_SCALE, "SEL drive settled before the handover");
    read_chan(0, REG_CH_STATE, value);
    check({value[CH_STATE_MODE_HIGH], value[CH_STATE_MODE]} == (to_ap ? 2'(MODE_AP) : 2'(MODE_IQ)),
          $sformatf("CH_STATE %h shows the locked mode", value));

    // Phase path of the field: from where it was towards the setpoint, never
    // faster than the ramp by more than the model's own lead
    wait_clock(end_clock);
    direction = (move > 0) ? 1.0 : -1.0;
    step_deg = real'(ramp) * 360.0 / 262144.0;
    unwrapped = 0.0;
    lead = -1.0e9;
    back = 0.0;
    previous = env_phase[switch_clock - 1];
    for (longint k = switch_clock + 3; k < end_clock; k += 4) begin
      unwrapped += wrap_deg((env_phase[k] - previous) * 180.0 / PI);
      previous = env_phase[k];
      frames = real'(k - switch_clock + 1) / 4.0;
      lead = max_real(lead, direction * unwrapped - frames * step_deg);
      back = max_real(back, -direction * unwrapped);
    end
    note($sformatf("%s handover: field moved %.2f deg (model %.2f), lead over the ramp %.3f deg (model %.3f), back %.3f deg (model %.3f)",
                   mode_name, unwrapped, model_move, lead, model_lead, back, model_back));
    check(abs_real(unwrapped - model_move) <= SEL_PULL_MOVE_TOLERANCE_DEG, "field moves to the setpoint as the model");
    check(lead <= max_real(model_lead, 0.0) * 1.1 + SEL_PULL_PATH_TOLERANCE_DEG,
          "field never ahead of the phase ramp by more than the model's tracking error");
    check(back <= model_back * 1.1 + SEL_PULL_PATH_TOLERANCE_DEG, "field never moves away from the setpoint");

    // Closed-loop error against the settled field
    ref_re = 0.0;
    ref_im = 0.0;
    count = 0;
    for (longint k = end_clock - SEL_PULL_REF_CLOCKS + 3; k < end_clock; k += 4) begin
      ref_re += env_amp[k] * $cos(env_phase[k]);
      ref_im += env_amp[k] * $sin(env_phase[k]);
      count++;
    end
    ref_re /= real'(count);
    ref_im /= real'(count);
    sum_sq = 0.0;
    peak = 0.0;
    count = 0;
    for (longint k = switch_clock + 3; k < end_clock - SEL_PULL_REF_CLOCKS; k += 4) begin
      dev = hypot(env_amp[k] * $cos(env_phase[k]) - ref_re, env_amp[k] * $sin(env_phase[k]) - ref_im);
      sum_sq += dev * dev;
      peak = max_real(peak, dev);
      count++;
    end
    rms = $sqrt(sum_sq / real'(count));
    field = hypot(ref_re, ref_im);
    note($sformatf("%s handover: field %.1f (model %.1f), rms error %.1f (model %.1f), peak %.1f (model %.1f)",
                   mode_name, field, model_field, rms, model_rms, peak, model_peak));
    check(abs_real(field - model_field) <= 0.01 * model_field, "settled field within 1% of the model");
    check(abs_real(rms - model_rms) <= 0.1 * model_rms, "closed-loop rms error within 10% of the model");
    check(abs_real(peak - model_peak) <= 0.1 * model_peak, "closed-loop peak error within 10% of the model");
    record_envelope = 1'b0;

    // DAC phase against the reference, as in the PLL lock test
    sum_re = 0.0;
    sum_im = 0.0;
    for (int c = 0; c < 400; c++) begin
      @(negedge clk);
      ub_dac_model::phasor(dac_data[0].s0, dac_data[0].s1, LOOP_CARRIER_TURNS, 0, re, im);
      angle = $atan2(im, re) / (2.0 * PI)
              - wrap_turns(reference.total_at(2 * (clock_count - 1) - TX_LAG_SAMPLES))
              - real'(sp_phase) / 262144.0 - model_drive;
      sum_re += $cos(2.0 * PI * angle);
      sum_im += $sin(2.0 * PI * angle);
    end
    relation = $atan2(sum_im, sum_re) * 180.0 / PI;
    note($sformatf("%s handover: DAC phase against the reference off the model by %.3f deg", mode_name, relation));
    check(abs_real(relation) < 1.0, "DAC phase relation to the reference within 1 degree");
    apb.read_ok(global_addr(REG_PLL_STATE), value);
    check(value[PLL_STATE_LOCKED], "PLL still locked");
    check(sel_pull_trip_clock < 0 && trip === '0, $sformatf("no trip, first seen in clock %0d", sel_pull_trip_clock));
    read_chan(0, REG_CH_STATE, value);
    check(!value[CH_STATE_TRIPPED], "CH_STATE shows no trip");
    sel_pull_watch = 1'b0;
  endtask

  // ENTRY INTO SEL FROM A LOCKED MODE
  // Every channel holds its cavity at SP_AMP in a locked mode with the
  // resonance tan(30 deg) half-bandwidths away, above on even channels and
  // below on odd ones, and enters SEL in one commit. The drive step is
  // searched over the DAC words around the switch, so the small ramp step
  // keeps the later SEL drives, which turn by it, inside the bound too.
  task automatic test_sel_entry(input bit from_ap);
    logic [31:0] value;
    longint at_edge;
    longint start;
    longint switch_clock;
    longint end_clock;
    real detune_hz;
    real sign;
    real amp;
    real freq_hz;
    real drive;
    real term[NUM_CHANNELS];
    real bound;
    real jump;
    real settled;
    real drift;
    real model_drift;
    real model_jump;
    int side;
    string mode_name;

    mode_name = from_ap ? "A/P" : "I/Q";
    detune_hz = from_ap ? SEL_PULL_ENTRY_AP_DETUNE_HZ : SEL_PULL_ENTRY_IQ_DETUNE_HZ;
    start = from_ap ? SEL_PULL_ENTRY_AP_START : SEL_PULL_ENTRY_IQ_START;
    switch_clock = from_ap ? SEL_PULL_ENTRY_AP_SWITCH : SEL_PULL_ENTRY_IQ_SWITCH;
    end_clock = from_ap ? SEL_PULL_ENTRY_AP_END : SEL_PULL_ENTRY_IQ_END;

    plant_on = 1'b1;
    start_synth(HOLD_IQ_FREQ_WORD);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      sign = (ch % 2 == 0) ? 1.0 : -1.0;
      sel_pull_channel(ch, MODE_IQ, sign * detune_hz, SEL_PULL_ENTRY_SP_PHASE, SEL_PULL_ENTRY_RAMP);
    end
    sel_pull_monitor_start();
    commit_at(commit_all_channels(), start);

    // Amplitude/phase mode takes over a filled cavity, because its phase
    // loop starts badly from an empty one
    if (from_ap) begin
      wait_clock(SEL_PULL_ENTRY_PRE - 100);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) write_chan(ch, REG_CH_CTRL, 32'(MODE_AP));
      commit_at(commit_all_channels(), SEL_PULL_ENTRY_PRE);
    end

    // Bound from detector reads, then SEL
    wait_clock(switch_clock - 300);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) dac_log[ch].delete();
    trip_log.delete();
    record_dac = 1'b1;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      write_chan(ch, REG_CH_CTRL, 32'(MODE_SEL));
      term[ch] = 0.0;
    end
    while (clock_count < switch_clock - 60) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        read_chan(ch, REG_CAV_AMP, value);
        amp = real'(value[17:0]);
        read_chan(ch, REG_DRIVE_I, value);
        drive = sign18(value);
        read_chan(ch, REG_DRIVE_Q, value);
        drive = hypot(drive, sign18(value));
        sel_pull_read_freq(ch, freq_hz);
        term[ch] = max_real(term[ch], sel_pull_sel_term(amp, freq_hz, drive));
      end
    end
    commit_at(commit_all_channels(), switch_clock);
    wait_clock(end_clock + 2);
    record_dac = 1'b0;

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      side = ch % 2;
      model_drift = from_ap ? SEL_PULL_ENTRY_AP_DRIFT_DEG[side] : SEL_PULL_ENTRY_IQ_DRIFT_DEG[side];
      model_jump = from_ap ? SEL_PULL_ENTRY_AP_JUMP[side] : SEL_PULL_ENTRY_IQ_JUMP[side];
      bound = sel_pull_bound(term[ch]);
      settled = sel_pull_largest_step(ch, switch_clock - 250, switch_clock - 8, at_edge);
      jump = sel_pull_largest_step(ch, switch_clock - 8, switch_clock + SEL_PULL_SWITCH_SPAN, at_edge);
      note($sformatf("channel %0d %s to SEL: largest drive step %.1f at edge %0d (model %.1f), %.1f before, bound %.1f",
                     ch, mode_name, jump, at_edge, model_jump, settled, bound));
      check(jump <= bound, $sformatf("channel %0d: %s to SEL within the bumpless bound", ch, mode_name));
      check(settled < 0.001 * SEL_PULL_FULL_SCALE, $sformatf("channel %0d: locked drive settled before the switch", ch));

      // SEL runs: the offset turns the drive towards the resonance
      drift = wrap_deg(sel_pull_drive_phase(ch, end_clock - 40, end_clock - 1)
                       - sel_pull_drive_phase(ch, switch_clock + SEL_PULL_DRIFT_FROM, switch_clock + SEL_PULL_DRIFT_FROM + 39));
      note($sformatf("channel %0d: drive phase moved %.2f deg in SEL, model %.2f deg", ch, drift, model_drift));
      check(drift * model_drift > 0.0 && abs_real(drift) >= 0.5 * abs_real(model_drift)
            && abs_real(drift) <= 1.5 * abs_real(model_drift),
            $sformatf("channel %0d: SEL turns the drive as the model", ch));
      read_chan(ch, REG_CH_STATE, value);
      check({value[CH_STATE_MODE_HIGH], value[CH_STATE_MODE]} == 2'(MODE_SEL) && !value[CH_STATE_TRIPPED],
            $sformatf("channel %0d: CH_STATE %h shows SEL and no trip", ch, value));
    end
    check(sel_pull_trip_clock < 0, $sformatf("no trip, first seen in clock %0d", sel_pull_trip_clock));
    sel_pull_watch = 1'b0;
  endtask
