// Interlock and trip tests, included inside ub_top_tb

  // TRIP SET-UP
  localparam int TRIP_COLLAPSE_THRESHOLD = HOLD_IQ_SP_AMP * 15 / 100;
  localparam int TRIP_COLLAPSE_FRAMES = 3;
  localparam int TRIP_RAMP_STEP = 200;
  localparam longint TRIP_SETTLED_CLOCK = 2800;
  localparam int TRIP_SETTLE_CLOCKS = 1600;
  localparam real TRIP_FORWARD_LIMIT = 2.2;  // threshold over the settled forward amplitude
  localparam real TRIP_FORWARD_FAULT = 3.0;  // forward amplitude in a fault, same units
  localparam int TRIP_POLL_READS = 50;
  localparam int REARM_WINDOW = 16;  // clocks allowed for trip_o to fall after the re-arm write
  localparam int RAMP_CHECK_FRAMES = 32;
  localparam int RAMP_PHASE_REFERENCE = 4;  // frame against which drive phases are compared
  localparam real RAMP_TOLERANCE_LSB = 40.0;

  int unsigned cavity_phase;   // clock mod 4 in which a new CAV_AMP is first readable
  int unsigned forward_phase;  // the same for FWD_AMP
  int          forward_threshold[NUM_CHANNELS];
  real         forward_settled[NUM_CHANNELS];
  longint      poll_times[$];
  logic [31:0] poll_values[$];
  real         model_drive_re[RAMP_CHECK_FRAMES];
  real         model_drive_im[RAMP_CHECK_FRAMES];

  // TIMED ACCESSES
  // The clock in which the access phase completed, taken after the completing edge
  task automatic timed_read(input logic [17:0] addr, output logic [31:0] value, output longint done);
    apb.read_ok(addr, value);
    #1;
    done = clock_count - 1;
  endtask

  task automatic timed_write(input logic [17:0] addr, input logic [31:0] value, output longint done);
    apb.write_ok(addr, value);
    #1;
    done = clock_count - 1;
  endtask

  task automatic rearm(input int unsigned ch, output longint done);
    timed_write(chan_addr(ch, REG_REARM), 32'h1 << REARM_BIT, done);
  endtask

  // The next read completes in a clock of the given parity.
  task automatic align_reads(input int unsigned parity);
    @(posedge clk);
    #1;
    if ((clock_count + 1) % 2 != parity) @(negedge clk);
  endtask

  task automatic poll_register(input int unsigned ch, input logic [9:0] offset, input int unsigned parity);
    logic [31:0] value;
    longint done;
    poll_times.delete();
    poll_values.delete();
    align_reads(parity);
    repeat (TRIP_POLL_READS) begin
      timed_read(chan_addr(ch, offset), value, done);
      poll_times.push_back(done);
      poll_values.push_back(value);
    end
  endtask

  // REGISTER EXPECTATIONS
  task automatic read_trip_time(input int unsigned ch, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    read_chan(ch, REG_TRIP_TIME_LO, low);
    read_chan(ch, REG_TRIP_TIME_HI, high);
    value = longint'({high, low});
  endtask

  task automatic expect_cause(input int unsigned ch, input trip_cause_e first, input logic [3:0] causes,
                              input string what);
    expect_read(chan_addr(ch, REG_TRIP_CAUSE), (32'(causes) << TRIP_CAUSE_ALL_LSB) | 32'(first),
                $sformatf("%s: TRIP_CAUSE", what));
  endtask

  task automatic expect_state(input int unsigned ch, input bit tripped, input bit established,
                              input string what);
    logic [31:0] value;
    read_chan(ch, REG_CH_STATE, value);
    check(value[CH_STATE_TRIPPED] == tripped && value[CH_STATE_ESTABLISHED] == established,
          $sformatf("%s: CH_STATE %h, expected tripped %0d and established %0d", what, value, tripped,
                    established));
  endtask

  // The established flag is left out, because a quick re-arm can find the field still above the threshold.
  task automatic expect_tripped(input int unsigned ch, input bit tripped, input string what);
    logic [31:0] value;
    read_chan(ch, REG_CH_STATE, value);
    check(value[CH_STATE_TRIPPED] == tripped && trip[ch] === tripped,
          $sformatf("%s: CH_STATE %h and trip_o %b, expected tripped %0d", what, value, trip[ch], tripped));
  endtask

  task automatic expect_drive_zero(input int unsigned ch, input string what);
    logic [31:0] drive_i;
    logic [31:0] drive_q;
    read_chan(ch, REG_DRIVE_I, drive_i);
    read_chan(ch, REG_DRIVE_Q, drive_q);
    check(drive_i == 0 && drive_q == 0,
          $sformatf("%s: DRIVE_I %0.0f and DRIVE_Q %0.0f while tripped", what, sign18(drive_i), sign18(drive_q)));
  endtask

  // BENCH STIMULUS
  // Opens the chain so that edge start_edge is the first to register the low input
  task automatic drop_interlock(input int unsigned ch, input longint start_edge, input int unsigned offset_ps);
    check(clock_count < start_edge - 1, $sformatf("interlock start edge %0d already passed", start_edge));
    wait_clock(start_edge - 1);
    @(posedge clk);
    interlocks.open_chain(ch, offset_ps);
  endtask

  // Removes the cavity input from the first sample of a frame on
  task automatic remove_cavity_input(input int unsigned ch, input longint frame);
    wait_clock(4 * frame - 1);
    @(posedge clk);
    #1;
    adc_force_word[1+2*ch] = '0;
    adc_forced[1+2*ch] = 1'b1;
  endtask

  task automatic scale_forward(input int unsigned ch, input longint frame, input real scale);
    wait_clock(4 * frame - 1);
    @(posedge clk);
    #1;
    forward_scale[ch] = scale;
  endtask

  // A carrier on the forward input alone that reads as the given detector amplitude
  function automatic real forward_tone_for(input real amplitude);
    return amplitude / (4.0 * CORDIC_GAIN);
  endfunction

  function automatic void clear_records();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) dac_log[ch].delete();
    trip_log.delete();
    irq_log.delete();
  endfunction

  // A re-arm restarts the ramp from zero, so a field still decaying above the
  // collapse threshold would set the established flag and then trip the
  // channel again. The re-arm waits until the cavity is nearly empty.
  task automatic wait_cavity_empty(input int unsigned ch);
    logic [31:0] value;
    repeat (200) begin
      read_chan(ch, REG_CAV_AMP, value);
      if (int'(value[17:0]) < TRIP_COLLAPSE_THRESHOLD / 8) break;
      wait_clocks(8);
    end
    check(int'(value[17:0]) < TRIP_COLLAPSE_THRESHOLD / 8,
          $sformatf("channel %0d cavity amplitude %0d before the re-arm", ch, value[17:0]));
  endtask

  // CLOSED LOOPS FOR THE TRIP TESTS
  // The inputs stay at zero until the collapse thresholds are active. With
  // the reset threshold of zero, ADC noise alone would set the established
  // flag, and the new threshold would then trip the empty cavity at once.
  task automatic start_trip_loops(input int unsigned count, input int ramp_step);
    logic [31:0] banks;
    plant_on = 1'b0;
    banks = '0;
    start_synth(HOLD_IQ_FREQ_WORD);
    for (int ch = 0; ch < count; ch++) begin
      write_chan(ch, REG_COLLAPSE_THRESHOLD, 32'(TRIP_COLLAPSE_THRESHOLD));
      write_chan(ch, REG_COLLAPSE_FRAMES, 32'(TRIP_COLLAPSE_FRAMES));
      banks[COMMIT_CHAN_BIT+ch] = 1'b1;
    end
    commit_and_wait(banks, 40);

    // A trip also freezes the capture. Freezing every buffer by a host trigger first
    // keeps the capture event out of CH_STATUS in the trip checks below, and the
    // capture tests cover the freeze on a trip.
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      apb.write_ok(chan_addr(ch, REG_CAPTURE_CMD), 32'h1 << CAPTURE_CMD_TRIGGER);
    end
    wait_clocks(8);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      expect_read(chan_addr(ch, REG_CH_STATUS), 32'h1 << CH_STATUS_CAPTURE_FROZEN,
                  $sformatf("channel %0d capture frozen by the host", ch));
      apb.write_ok(chan_addr(ch, REG_CH_STATUS), 32'h1 << CH_STATUS_CAPTURE_FROZEN);
    end

    plant_on = 1'b1;
    for (int ch = 0; ch < count; ch++) begin
      write_loop_gains(ch);
      write_chan(ch, REG_RAMP_AMP_STEP, 32'(ramp_step));
    end
    commit_at(banks, LOOP_START_CLOCK);
  endtask

  // Forward thresholds at a multiple of each channel's settled forward amplitude
  task automatic set_forward_limits(input int unsigned count);
    logic [31:0] value;
    logic [31:0] banks;
    real sum;
    banks = '0;
    for (int ch = 0; ch < count; ch++) begin
      sum = 0.0;
      repeat (8) begin
        read_chan(ch, REG_FWD_AMP, value);
        sum += real'(value[17:0]);
        wait_clocks(4);
      end
      forward_settled[ch] = sum / 8.0;
      forward_threshold[ch] = int'(TRIP_FORWARD_LIMIT * forward_settled[ch]);
      check(forward_settled[ch] > 5000.0, $sformatf("channel %0d forward amplitude %.0f", ch, forward_settled[ch]));
      write_chan(ch, REG_FWD_THRESHOLD, 32'(forward_threshold[ch]));
      banks[COMMIT_CHAN_BIT+ch] = 1'b1;
    end
    commit_and_wait(banks, 40);
  endtask

  // DETECTOR UPDATE PHASE
  // Two runs of back-to-back reads, one clock apart, see each new value either
  // in the clock it first shows or one later, so together they give that clock.
  task automatic readable_phase(input int unsigned ch, input logic [9:0] offset, output int unsigned phase);
    logic [31:0] value;
    logic [31:0] previous;
    longint done;
    int seen[2];
    int changes;
    int hits[4];
    for (int run = 0; run < 2; run++) begin
      hits = '{default: 0};
      changes = 0;
      if (run == 1) @(negedge clk);
      timed_read(chan_addr(ch, offset), previous, done);
      repeat (48) begin
        timed_read(chan_addr(ch, offset), value, done);
        if (value != previous) begin
          hits[done%4]++;
          changes++;
        end
        previous = value;
      end
      seen[run] = -1;
      for (int p = 0; p < 4; p++) begin
        if (hits[p] == changes) seen[run] = p;
      end
      check(changes >= 12 && seen[run] >= 0,
            $sformatf("register %h: %0d changes at clock phases %0d %0d %0d %0d", offset, changes, hits[0],
                      hits[1], hits[2], hits[3]));
    end
    check((seen[0] + 1) % 4 == seen[1] || (seen[1] + 1) % 4 == seen[0],
          $sformatf("register %h: runs see changes at phases %0d and %0d", offset, seen[0], seen[1]));
    phase = ((seen[0] + 1) % 4 == seen[1]) ? seen[0] : seen[1];
    note($sformatf("register %h shows a new value from clock phase %0d", offset, phase));
  endtask

  // Clock from which the detector value that completes a trip condition is
  // readable, from polled reads aligned to the phase where new values show
  function automatic longint completing_clock(input bit below, input int threshold, input int frames,
                                              input int unsigned phase, input string what);
    longint first_clock;
    longint last_clock;
    int first;
    int amp;
    int broken;
    first = -1;
    for (int i = 1; i < poll_values.size(); i++) begin
      amp = int'(poll_values[i][17:0]);
      if (below ? amp < threshold : amp > threshold) begin
        first = i;
        break;
      end
    end
    check(first > 0, $sformatf("%s: trip condition never readable", what));
    if (first <= 0) return -1;
    first_clock = poll_times[first] - (poll_times[first] - longint'(phase)) % 4;
    check(first_clock > poll_times[first-1],
          $sformatf("%s: reads at %0d and %0d miss the update phase %0d", what, poll_times[first-1],
                    poll_times[first], phase));
    last_clock = first_clock + 4 * (frames - 1);
    broken = 0;
    for (int i = first; i < poll_values.size(); i++) begin
      amp = int'(poll_values[i][17:0]);
      if (poll_times[i] <= last_clock + 3 && !(below ? amp < threshold : amp > threshold)) broken++;
    end
    check(broken == 0 && poll_times[poll_times.size()-1] > last_clock,
          $sformatf("%s: condition not held for %0d frames in the polled reads", what, frames));
    note($sformatf("%s: first frame past the threshold readable in clock %0d, condition complete in clock %0d",
                   what, first_clock, last_clock));
    return last_clock;
  endfunction

  // DAC AND OUTPUT RECORDS
  function automatic void dac_drive(input int unsigned ch, input longint load_edge, output real re, output real im);
    ub_dac_model::phasor(dac_log[ch][load_edge].s0, dac_log[ch][load_edge].s1, LOOP_CARRIER_TURNS,
                         2 * load_edge, re, im);
    re /= DAC_SCALE;
    im /= DAC_SCALE;
  endfunction

  // DAC zero from zero_from through the re-arm, trip_o and irq_o rising at the latch edge
  task automatic check_trip_record(input int unsigned ch, input longint zero_from, input longint rearm_done,
                                   input longint trip_time, input bit irq_enabled, input string what);
    longint first_zero;
    longint trip_rise;
    longint trip_fall;
    longint irq_rise;
    longint resumed;
    int nonzero;
    int trip_low;
    nonzero = 0;
    for (longint e = zero_from; e <= rearm_done; e++) begin
      if (!dac_log[ch].exists(e)) begin
        check(1'b0, $sformatf("%s: no DAC record at edge %0d", what, e));
        return;
      end
      if (dac_log[ch][e] !== '0) nonzero++;
    end
    check(nonzero == 0, $sformatf("%s: %0d nonzero DAC words between edge %0d and the re-arm in clock %0d",
                                  what, nonzero, zero_from, rearm_done));
    first_zero = zero_from;
    while (dac_log[ch].exists(first_zero - 1) && dac_log[ch][first_zero-1] === '0 && first_zero > zero_from - 40) begin
      first_zero--;
    end

    trip_rise = -1;
    irq_rise = -1;
    for (longint e = zero_from - 40; e <= rearm_done; e++) begin
      if (trip_rise < 0 && trip_log.exists(e) && trip_log[e][ch] === 1'b1) trip_rise = e;
      if (irq_rise < 0 && irq_log.exists(e) && irq_log[e] === 1'b1) irq_rise = e;
    end
    trip_low = 0;
    for (longint e = (trip_rise < 0) ? rearm_done : trip_rise; e < rearm_done; e++) begin
      if (trip_log[e][ch] !== 1'b1) trip_low++;
    end
    trip_fall = -1;
    for (longint e = rearm_done; e <= rearm_done + REARM_WINDOW; e++) begin
      if (trip_log.exists(e) && trip_log[e][ch] === 1'b0) begin
        trip_fall = e;
        break;
      end
    end
    resumed = -1;
    for (longint e = rearm_done + 1; e <= rearm_done + 100 && dac_log[ch].exists(e); e++) begin
      if (dac_log[ch][e] !== '0) begin
        resumed = e;
        break;
      end
    end
    note($sformatf("%s: DAC zero from edge %0d (required from %0d), trip_o up at %0d and down at %0d, irq_o up at %0d, TRIP_TIME %0d, re-arm in clock %0d, DAC back at %0d",
                   what, first_zero, zero_from, trip_rise, trip_fall, irq_rise, trip_time, rearm_done, resumed));
    check(trip_rise == trip_time, $sformatf("%s: trip_o rises at edge %0d, TRIP_TIME %0d", what, trip_rise, trip_time));
    check(trip_rise >= 0 && trip_low == 0, $sformatf("%s: trip_o low in %0d clocks before the re-arm", what, trip_low));
    check(trip_fall >= 0, $sformatf("%s: trip_o still high %0d clocks after the re-arm", what, REARM_WINDOW));
    check(resumed > 0, $sformatf("%s: DAC still zero 100 clocks after the re-arm", what));
    if (irq_enabled) begin
      check(irq_rise == trip_time, $sformatf("%s: irq_o rises at edge %0d, TRIP_TIME %0d", what, irq_rise, trip_time));
    end else begin
      check(irq_rise < 0 || irq_rise > trip_time + 8, $sformatf("%s: irq_o rose at edge %0d with the trip interrupt disabled", what, irq_rise));
    end
  endtask

  // Every other channel keeps its drive and trip_o stays low.
  task automatic check_others(input int unsigned tripped_ch, input longint from_edge, input longint to_edge,
                              input string what);
    real re;
    real im;
    real reference;
    real worst;
    int trip_high;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (ch == tripped_ch) continue;
      reference = 0.0;
      for (longint e = from_edge - 64; e < from_edge; e++) begin
        dac_drive(ch, e, re, im);
        reference += hypot(re, im) / 64.0;
      end
      worst = 0.0;
      trip_high = 0;
      for (longint e = from_edge; e <= to_edge; e++) begin
        dac_drive(ch, e, re, im);
        worst = max_real(worst, abs_real(hypot(re, im) - reference) / reference);
        if (trip_log[e][ch] !== 1'b0) trip_high++;
      end
      check(reference > 10000.0 && worst < 0.05 && trip_high == 0,
            $sformatf("%s: channel %0d drive %.0f moved by %.1f%%, trip_o high in %0d clocks", what, ch,
                      reference, 100.0 * worst, trip_high));
    end
  endtask

  // OPEN-LOOP RAMP MODEL
  // With the cavity input removed the detector reads zero, so after a re-arm
  // the drive follows from the ramped setpoint and the gains alone.
  function automatic real clamp_real(input real value, input real low, input real high);
    return (value < low) ? low : ((value > high) ? high : value);
  endfunction

  function automatic real ramp_toward(input real value, input real target, input real step);
    if (step == 0.0) return target;
    if (target > value) return min_real(value + step, target);
    return max_real(value - step, target);
  endfunction

  // The shorter way round, and exactly half a turn in the negative direction
  function automatic real ramp_phase_toward(input real value, input real target, input real step);
    real difference;
    if (step == 0.0) return target;
    difference = target - value;
    difference -= 262144.0 * $floor((difference + 131072.0) / 262144.0);
    if (difference >= 0.0) value += min_real(difference, step);
    else value -= min_real(-difference, step);
    return value - 262144.0 * $floor(value / 262144.0);
  endfunction

  function automatic void open_loop_model(input bit ap_mode, input real amp_step, input real phase_step,
                                          input real sp_amp, input real sp_phase);
    localparam real LIMIT = 131071.0;
    real amp;
    real phase;
    real int_re;
    real int_im;
    real set_re;
    real set_im;
    real raw_re;
    real raw_im;
    real step_re;
    real step_im;
    amp = 0.0;
    phase = 0.0;
    int_re = 0.0;
    int_im = 0.0;
    for (int k = 0; k < RAMP_CHECK_FRAMES; k++) begin
      amp = ramp_toward(amp, sp_amp, amp_step);
      phase = ramp_phase_toward(phase, sp_phase, phase_step);
      if (ap_mode) begin
        raw_re = real'(HOLD_IQ_AP_KP_AMP) * amp / 1024.0 + int_re;
        model_drive_re[k] = clamp_real(raw_re, 0.0, LIMIT) / CORDIC_GAIN;
        model_drive_im[k] = 0.0;
        if (raw_re < LIMIT) int_re = clamp_real(int_re + real'(HOLD_IQ_AP_KI_AMP) * amp / 65536.0, 0.0, LIMIT);
      end else begin
        set_re = amp / CORDIC_GAIN * $cos(2.0 * PI * phase / 262144.0);
        set_im = amp / CORDIC_GAIN * $sin(2.0 * PI * phase / 262144.0);
        raw_re = (real'(HOLD_IQ_KP_RE) * set_re - real'(HOLD_IQ_KP_IM) * set_im) / 1024.0 + int_re;
        raw_im = (real'(HOLD_IQ_KP_RE) * set_im + real'(HOLD_IQ_KP_IM) * set_re) / 1024.0 + int_im;
        model_drive_re[k] = clamp_real(raw_re, -LIMIT, LIMIT);
        model_drive_im[k] = clamp_real(raw_im, -LIMIT, LIMIT);
        step_re = (real'(HOLD_IQ_KI_RE) * set_re - real'(HOLD_IQ_KI_IM) * set_im) / 65536.0;
        step_im = (real'(HOLD_IQ_KI_RE) * set_im + real'(HOLD_IQ_KI_IM) * set_re) / 65536.0;
        if (abs_real(raw_re) < LIMIT || (raw_re > 0.0) != (step_re > 0.0)) begin
          int_re = clamp_real(int_re + step_re, -LIMIT, LIMIT);
        end
        if (abs_real(raw_im) < LIMIT || (raw_im > 0.0) != (step_im > 0.0)) begin
          int_im = clamp_real(int_im + step_im, -LIMIT, LIMIT);
        end
      end
    end
  endfunction

  // Drives at the DAC after a re-arm against the model, frame by frame from
  // the first nonzero word. Phases are compared in I/Q mode only, because the
  // A/P drive phase depends on the detector phase of a zero input.
  task automatic check_open_loop(input int unsigned ch, input longint rearm_done, input bit ap_mode,
                                 input string what, input longint search_from = -1);
    longint first;
    real re;
    real im;
    real measured_re[RAMP_CHECK_FRAMES];
    real measured_im[RAMP_CHECK_FRAMES];
    real measured;
    real expected;
    real worst;
    real angle;
    real tolerance;
    int bad;
    int bad_phase;
    first = -1;
    for (longint e = (search_from < 0) ? rearm_done - 4 : search_from; e <= rearm_done + 200; e++) begin
      if (dac_log[ch].exists(e) && dac_log[ch][e] !== '0) begin
        first = e;
        break;
      end
    end
    check(first >= 0, $sformatf("%s: no drive within 200 clocks of the re-arm", what));
    if (first < 0) return;
    bad = 0;
    worst = 0.0;
    for (int k = 0; k < RAMP_CHECK_FRAMES; k++) begin
      measured_re[k] = 0.0;
      measured_im[k] = 0.0;
      for (int word = 0; word < FRAME_CLOCKS; word++) begin
        if (!dac_log[ch].exists(first + FRAME_CLOCKS * k + word)) begin
          check(1'b0, $sformatf("%s: DAC record ends in frame %0d", what, k));
          return;
        end
        dac_drive(ch, first + FRAME_CLOCKS * k + word, re, im);
        measured_re[k] += re / real'(FRAME_CLOCKS);
        measured_im[k] += im / real'(FRAME_CLOCKS);
      end
      measured = hypot(measured_re[k], measured_im[k]);
      expected = hypot(model_drive_re[k], model_drive_im[k]);
      worst = max_real(worst, abs_real(measured - expected));
      if (abs_real(measured - expected) > 0.01 * expected + RAMP_TOLERANCE_LSB) begin
        bad++;
        if (bad <= 4) note($sformatf("%s: frame %0d drive %.0f, model %.0f", what, k, measured, expected));
      end
    end
    note($sformatf("%s: first drive at edge %0d (re-arm in clock %0d), %.0f against %.0f, frame %0d %.0f against %.0f, worst error %.1f",
                   what, first, rearm_done, hypot(measured_re[0], measured_im[0]),
                   hypot(model_drive_re[0], model_drive_im[0]), RAMP_CHECK_FRAMES - 1,
                   hypot(measured_re[RAMP_CHECK_FRAMES-1], measured_im[RAMP_CHECK_FRAMES-1]),
                   hypot(model_drive_re[RAMP_CHECK_FRAMES-1], model_drive_im[RAMP_CHECK_FRAMES-1]), worst));
    check(bad == 0, $sformatf("%s: %0d of %0d frames off the model of a ramp from zero", what, bad, RAMP_CHECK_FRAMES));
    if (ap_mode) return;

    bad_phase = 0;
    tolerance = 1.0 + 2.0 * RAMP_TOLERANCE_LSB /
                hypot(model_drive_re[RAMP_PHASE_REFERENCE], model_drive_im[RAMP_PHASE_REFERENCE]) * 180.0 / PI;
    for (int k = RAMP_PHASE_REFERENCE + 1; k < RAMP_CHECK_FRAMES; k++) begin
      angle = $atan2(measured_im[k], measured_re[k]) - $atan2(measured_im[RAMP_PHASE_REFERENCE], measured_re[RAMP_PHASE_REFERENCE])
              - $atan2(model_drive_im[k], model_drive_re[k])
              + $atan2(model_drive_im[RAMP_PHASE_REFERENCE], model_drive_re[RAMP_PHASE_REFERENCE]);
      angle = wrap_deg(angle * 180.0 / PI);
      if (abs_real(angle) > tolerance) begin
        bad_phase++;
        if (bad_phase <= 4) note($sformatf("%s: frame %0d drive phase off the model by %.2f degrees", what, k, angle));
      end
    end
    check(bad_phase == 0, $sformatf("%s: %0d frames with the drive phase off the model by more than %.2f degrees",
                                    what, bad_phase, tolerance));
  endtask

  // TRIP OF ONE CLOCK
  // The interlock is low for one clock and the re-arm write completes in the
  // clock that ends with the latch edge (start edge + 2), so the channel is
  // tripped for exactly one clock. The start edge falls in the given frame phase.
  task automatic short_trip(input int unsigned ch, input bit ap_mode, input int unsigned phase,
                            input real amp_step, input real phase_step);
    longint start;
    longint trip_time;
    longint rearm_done;
    longint first_frame;
    longint first_drive;
    longint zero_from;
    int nonzero;
    string what;
    what = $sformatf("trip of one clock in %s mode, start edge in frame phase %0d", ap_mode ? "A/P" : "I/Q", phase);
    apb.write_ok(chan_addr(ch, REG_CH_STATUS), 32'h1F);
    wait_clocks(2);
    clear_records();
    record_dac = 1'b1;
    start = clock_count + 40;
    start += (4 + phase - start % 4) % 4;
    fork
      begin
        drop_interlock(ch, start, 6000);
        interlocks.close_chain(ch, 12500);
      end
      begin
        wait_clock(start);
        rearm(ch, rearm_done);
      end
    join
    wait_clocks(8);
    read_trip_time(ch, trip_time);
    check(trip_time == start + 2 && rearm_done == trip_time,
          $sformatf("%s: start edge %0d, TRIP_TIME %0d, re-arm completed in clock %0d", what, start, trip_time,
                    rearm_done));
    expect_read(chan_addr(ch, REG_CH_STATUS), 32'h1 << CH_STATUS_TRIP, $sformatf("%s: re-arm accepted", what));
    expect_state(ch, 1'b0, 1'b0, what);
    wait_clock(rearm_done + FRAME_CLOCKS * RAMP_CHECK_FRAMES + 100);
    record_dac = 1'b0;
    zero_from = start + TRIP_LATENCY_LIMIT - 1;
    check_trip_record(ch, zero_from, rearm_done, trip_time, 1'b1, what);

    // The first new drive is that of the first frame whose vector-sum output
    // (I/Q) or its detector output (A/P) comes after clock R = rearm_done + 1.
    if (ap_mode) begin
      first_frame = (rearm_done + 1 - SUM_DETECTOR_CLOCK) / 4 + 1;
      first_drive = 4 * first_frame + DRIVE_CLOCK_AP;
    end else begin
      first_frame = (rearm_done + 1 - SUM_OUT_CLOCK) / 4 + 1;
      first_drive = 4 * first_frame + DRIVE_CLOCK_IQ;
    end
    nonzero = 0;
    for (longint e = zero_from; e <= first_drive + 1; e++) begin
      if (!dac_log[ch].exists(e)) begin
        check(1'b0, $sformatf("%s: no DAC record at edge %0d", what, e));
        return;
      end
      if (dac_log[ch][e] !== '0) nonzero++;
    end
    note($sformatf("%s: TRIP_TIME %0d, re-arm in clock %0d, first new drive from frame %0d in clock %0d",
                   what, trip_time, rearm_done, first_frame, first_drive));
    check(nonzero == 0, $sformatf("%s: %0d nonzero DAC words from edge %0d to the first new drive in clock %0d",
                                  what, nonzero, zero_from, first_drive));
    open_loop_model(ap_mode, amp_step, phase_step, real'(HOLD_IQ_SP_AMP), real'(HOLD_IQ_SP_PHASE));
    check_open_loop(ch, rearm_done, ap_mode, what, zero_from);
  endtask

  // TRIP ON A RUNNING CHANNEL
  task automatic interlock_trip(input int unsigned ch, input int unsigned offset_ps);
    logic [31:0] value;
    longint start;
    longint trip_time;
    longint later_time;
    longint rearm_done;
    string what;
    what = $sformatf("interlock on channel %0d at %0d ps", ch, offset_ps);
    clear_records();
    record_dac = 1'b1;
    start = clock_count + 100;
    drop_interlock(ch, start, offset_ps);
    wait_clock(start + 24);
    read_trip_time(ch, trip_time);
    check(trip_time >= start && trip_time <= start + TRIP_LATENCY_LIMIT - 1,
          $sformatf("%s: TRIP_TIME %0d, start edge %0d", what, trip_time, start));
    expect_cause(ch, CAUSE_INTERLOCK, CAUSE_INTERLOCK, what);
    expect_state(ch, 1'b1, 1'b0, what);
    expect_read(chan_addr(ch, REG_CH_STATUS), 32'h1 << CH_STATUS_TRIP, $sformatf("%s: CH_STATUS", what));
    check(trip[ch] === 1'b1 && irq === 1'b1, $sformatf("%s: trip_o %b irq_o %b", what, trip[ch], irq));
    wait_clocks(40);
    expect_read(chan_addr(ch, REG_CH_STATUS), 32'h1 << CH_STATUS_TRIP, $sformatf("%s: CH_STATUS sticky", what));

    // A later cause joins the set.
    forward_tone[ch] = forward_tone_for(TRIP_FORWARD_FAULT * forward_settled[ch]);
    wait_clocks(80);
    expect_cause(ch, CAUSE_INTERLOCK, CAUSE_INTERLOCK | CAUSE_FORWARD, $sformatf("%s, forward added", what));
    read_trip_time(ch, later_time);
    check(later_time == trip_time, $sformatf("%s: TRIP_TIME moved to %0d with a later cause", what, later_time));
    forward_tone[ch] = 0.0;

    // The status clears while the channel stays tripped.
    apb.write_ok(chan_addr(ch, REG_CH_STATUS), 32'h1 << CH_STATUS_TRIP);
    wait_clocks(2);
    expect_read(chan_addr(ch, REG_CH_STATUS), 32'h0, $sformatf("%s: CH_STATUS cleared", what));
    check(irq === 1'b0, $sformatf("%s: irq_o low after the clear", what));
    expect_state(ch, 1'b1, 1'b0, $sformatf("%s, status cleared", what));

    interlocks.close_chain(ch, $urandom_range(12499, 1));
    wait_clocks(80);
    wait_cavity_empty(ch);
    rearm(ch, rearm_done);
    wait_clocks(REARM_WINDOW);
    expect_state(ch, 1'b0, 1'b0, $sformatf("%s, re-armed", what));
    expect_read(chan_addr(ch, REG_CH_STATUS), 32'h0, $sformatf("%s: re-arm accepted", what));
    expect_cause(ch, CAUSE_INTERLOCK, CAUSE_INTERLOCK | CAUSE_FORWARD, $sformatf("%s, kept after the re-arm", what));
    read_trip_time(ch, later_time);
    check(later_time == trip_time, $sformatf("%s: TRIP_TIME %0d after the re-arm", what, later_time));
    wait_clock(rearm_done + 110);
    record_dac = 1'b0;
    check_trip_record(ch, start + TRIP_LATENCY_LIMIT - 1, rearm_done, trip_time, 1'b1, what);
    check_others(ch, start, rearm_done + 100, what);
    wait_clocks(TRIP_SETTLE_CLOCKS);
    expect_state(ch, 1'b0, 1'b1, $sformatf("%s, established again", what));
  endtask

  task automatic collapse_trip(input int unsigned ch);
    longint frame;
    longint readable;
    longint trip_time;
    longint rearm_done;
    string what;
    what = $sformatf("collapse on channel %0d", ch);
    clear_records();
    record_dac = 1'b1;
    frame = (clock_count + 100) / 4;
    remove_cavity_input(ch, frame);
    poll_register(ch, REG_CAV_AMP, cavity_phase % 2);
    readable = completing_clock(1'b1, TRIP_COLLAPSE_THRESHOLD, TRIP_COLLAPSE_FRAMES, cavity_phase, what);

    // The completing detector output is registered no later than the edge
    // before the clock in which CAV_AMP first shows it.
    read_trip_time(ch, trip_time);
    check(trip_time > 4 * frame && trip_time <= readable + TRIP_LATENCY_LIMIT - 2,
          $sformatf("%s: TRIP_TIME %0d, condition readable in clock %0d", what, trip_time, readable));
    expect_cause(ch, CAUSE_COLLAPSE, CAUSE_COLLAPSE, what);
    expect_state(ch, 1'b1, 1'b0, what);
    expect_read(chan_addr(ch, REG_CH_STATUS), 32'h1 << CH_STATUS_TRIP, $sformatf("%s: CH_STATUS", what));
    check(trip[ch] === 1'b1 && irq === 1'b1, $sformatf("%s: trip_o %b irq_o %b", what, trip[ch], irq));
    expect_drive_zero(ch, what);
    apb.write_ok(chan_addr(ch, REG_CH_STATUS), 32'h1 << CH_STATUS_TRIP);

    adc_forced[1+2*ch] = 1'b0;
    wait_clocks(80);
    wait_cavity_empty(ch);
    rearm(ch, rearm_done);
    wait_clocks(REARM_WINDOW);
    expect_state(ch, 1'b0, 1'b0, $sformatf("%s, re-armed", what));
    expect_read(chan_addr(ch, REG_CH_STATUS), 32'h0, $sformatf("%s: re-arm accepted", what));
    wait_clock(rearm_done + 110);
    record_dac = 1'b0;
    check_trip_record(ch, readable + TRIP_LATENCY_LIMIT - 2, rearm_done, trip_time, 1'b1, what);
    check_others(ch, 4 * frame, rearm_done + 100, what);
    wait_clocks(TRIP_SETTLE_CLOCKS);
    expect_state(ch, 1'b0, 1'b1, $sformatf("%s, established again", what));
  endtask

  task automatic forward_trip(input int unsigned ch);
    longint frame;
    longint readable;
    longint trip_time;
    longint rearm_done;
    string what;
    what = $sformatf("forward power on channel %0d", ch);
    apb.write_ok(chan_addr(ch, REG_CH_IRQ_ENABLE), 32'h0);
    clear_records();
    record_dac = 1'b1;
    frame = (clock_count + 100) / 4;
    scale_forward(ch, frame, TRIP_FORWARD_FAULT);
    poll_register(ch, REG_FWD_AMP, forward_phase % 2);
    readable = completing_clock(1'b0, forward_threshold[ch], 1, forward_phase, what);
    read_trip_time(ch, trip_time);
    check(trip_time > 4 * frame && trip_time <= readable + TRIP_LATENCY_LIMIT - 2,
          $sformatf("%s: TRIP_TIME %0d, condition readable in clock %0d", what, trip_time, readable));
    expect_cause(ch, CAUSE_FORWARD, CAUSE_FORWARD, what);
    expect_state(ch, 1'b1, 1'b0, what);
    expect_read(chan_addr(ch, REG_CH_STATUS), 32'h1 << CH_STATUS_TRIP, $sformatf("%s: CH_STATUS", what));
    check(trip[ch] === 1'b1 && irq === 1'b0, $sformatf("%s: trip_o %b irq_o %b, interrupt disabled", what, trip[ch], irq));

    // A late enable raises the interrupt.
    apb.write_ok(chan_addr(ch, REG_CH_IRQ_ENABLE), 32'h1 << CH_STATUS_TRIP);
    wait_clocks(2);
    check(irq === 1'b1, $sformatf("%s: irq_o after a late enable", what));
    apb.write_ok(chan_addr(ch, REG_CH_STATUS), 32'h1 << CH_STATUS_TRIP);
    wait_clocks(2);
    check(irq === 1'b0, $sformatf("%s: irq_o low after the clear", what));

    // The drive is zero, so the forward input falls with any gain.
    forward_scale[ch] = 1.0;
    wait_clocks(40);
    wait_cavity_empty(ch);
    rearm(ch, rearm_done);
    wait_clocks(REARM_WINDOW);
    expect_state(ch, 1'b0, 1'b0, $sformatf("%s, re-armed", what));
    expect_read(chan_addr(ch, REG_CH_STATUS), 32'h0, $sformatf("%s: re-arm accepted", what));
    wait_clock(rearm_done + 110);
    record_dac = 1'b0;
    check_trip_record(ch, readable + TRIP_LATENCY_LIMIT - 2, rearm_done, trip_time, 1'b0, what);
    check_others(ch, 4 * frame, rearm_done + 100, what);
    wait_clocks(TRIP_SETTLE_CLOCKS);
    expect_state(ch, 1'b0, 1'b1, $sformatf("%s, established again", what));
  endtask

  task automatic test_trip();
    longint trip_time;
    start_trip_loops(NUM_CHANNELS, TRIP_RAMP_STEP);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      apb.write_ok(chan_addr(ch, REG_CH_IRQ_ENABLE), 32'h1 << CH_STATUS_TRIP);
    end
    wait_clock(TRIP_SETTLED_CLOCK);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      expect_state(ch, 1'b0, 1'b1, $sformatf("channel %0d settled", ch));
      expect_read(chan_addr(ch, REG_CH_STATUS), 32'h0, "CH_STATUS before any trip");
      expect_read(chan_addr(ch, REG_TRIP_CAUSE), 32'h0, "TRIP_CAUSE before any trip");
    end
    check(trip === '0 && irq === 1'b0, "trip_o and irq_o low before any trip");
    readable_phase(0, REG_CAV_AMP, cavity_phase);
    readable_phase(0, REG_FWD_AMP, forward_phase);
    set_forward_limits(NUM_CHANNELS);

    // One edge case each side of the clock, then a random offset
    interlock_trip(0, 1);
    interlock_trip(0, 12499);
    interlock_trip(0, $urandom_range(12498, 2));
    collapse_trip(1);
    forward_trip(2);

    for (int ch = 3; ch < NUM_CHANNELS; ch++) begin
      expect_state(ch, 1'b0, 1'b1, $sformatf("untouched channel %0d", ch));
      expect_read(chan_addr(ch, REG_TRIP_CAUSE), 32'h0, "TRIP_CAUSE of an untouched channel");
      read_trip_time(ch, trip_time);
      check(trip_time == 0, $sformatf("TRIP_TIME %0d on untouched channel %0d", trip_time, ch));
    end
  endtask

  // RE-ARM RULES
  task automatic test_trip_rearm();
    logic [31:0] value;
    longint start;
    longint trip_time;
    longint later_time;
    longint rearm_done;
    longint frame;
    start_trip_loops(1, TRIP_RAMP_STEP);
    apb.write_ok(chan_addr(0, REG_CH_IRQ_ENABLE), (32'h1 << CH_STATUS_TRIP) | (32'h1 << CH_STATUS_REARM_REFUSED));
    wait_clock(TRIP_SETTLED_CLOCK);
    set_forward_limits(1);

    // A re-arm of a healthy channel changes nothing.
    rearm(0, rearm_done);
    wait_clocks(4);
    expect_read(chan_addr(0, REG_CH_STATUS), 32'h0, "re-arm without a trip");
    expect_state(0, 1'b0, 1'b1, "re-arm without a trip");
    check(trip[0] === 1'b0 && irq === 1'b0, "re-arm without a trip leaves trip_o and irq_o low");

    // INTERLOCK LOW
    clear_records();
    record_dac = 1'b1;
    start = clock_count + 40;
    drop_interlock(0, start, $urandom_range(12499, 1));
    wait_clocks(30);
    read_trip_time(0, trip_time);
    rearm(0, rearm_done);
    wait_clocks(4);
    expect_read(chan_addr(0, REG_CH_STATUS), (32'h1 << CH_STATUS_TRIP) | (32'h1 << CH_STATUS_REARM_REFUSED),
                "re-arm with the interlock low");
    expect_state(0, 1'b1, 1'b0, "re-arm with the interlock low");
    check(trip[0] === 1'b1 && irq === 1'b1, "trip_o and irq_o after a refused re-arm");
    apb.write_ok(chan_addr(0, REG_CH_STATUS), 32'h1F);
    wait_clocks(2);
    check(irq === 1'b0, "irq_o low after clearing the refusal");

    // FORWARD ABOVE ITS THRESHOLD
    forward_tone[0] = forward_tone_for(TRIP_FORWARD_FAULT * forward_settled[0]);
    interlocks.close_chain(0, $urandom_range(12499, 1));
    wait_clocks(80);
    read_chan(0, REG_FWD_AMP, value);
    check(int'(value[17:0]) > forward_threshold[0],
          $sformatf("forward amplitude %0d above the threshold %0d", value[17:0], forward_threshold[0]));
    rearm(0, rearm_done);
    wait_clocks(4);
    expect_read(chan_addr(0, REG_CH_STATUS), 32'h1 << CH_STATUS_REARM_REFUSED, "re-arm with forward above threshold");
    expect_state(0, 1'b1, 1'b0, "re-arm with forward above threshold");
    expect_cause(0, CAUSE_INTERLOCK, CAUSE_INTERLOCK | CAUSE_FORWARD, "forward during the interlock trip");
    apb.write_ok(chan_addr(0, REG_CH_STATUS), 32'h1F);

    // Both sources gone
    forward_tone[0] = 0.0;
    repeat (40) begin
      read_chan(0, REG_FWD_AMP, value);
      if (int'(value[17:0]) <= forward_threshold[0]) break;
    end
    check(int'(value[17:0]) <= forward_threshold[0], "forward amplitude falls without the tone");
    wait_cavity_empty(0);
    rearm(0, rearm_done);
    wait_clocks(REARM_WINDOW);
    expect_read(chan_addr(0, REG_CH_STATUS), 32'h0, "re-arm with both sources gone");
    expect_state(0, 1'b0, 1'b0, "re-arm with both sources gone");
    expect_cause(0, CAUSE_INTERLOCK, CAUSE_INTERLOCK | CAUSE_FORWARD, "TRIP_CAUSE kept after the re-arm");
    read_trip_time(0, later_time);
    check(later_time == trip_time, $sformatf("TRIP_TIME %0d kept after the re-arm, was %0d", later_time, trip_time));
    wait_clock(rearm_done + 110);
    record_dac = 1'b0;
    check_trip_record(0, start + TRIP_LATENCY_LIMIT - 1, rearm_done, trip_time, 1'b1, "interlock held by refusals");
    wait_clocks(TRIP_SETTLE_CLOCKS);
    expect_state(0, 1'b0, 1'b1, "established after the refusals");

    // COLLAPSE, RE-ARMED WITH THE CAVITY STILL EMPTY
    frame = (clock_count + 40) / 4;
    remove_cavity_input(0, frame);
    wait_clocks(120);
    expect_state(0, 1'b1, 1'b0, "collapse before the open-loop re-arm");
    expect_cause(0, CAUSE_COLLAPSE, CAUSE_COLLAPSE, "collapse before the open-loop re-arm");
    expect_drive_zero(0, "I/Q mode with the cavity input removed");
    apb.write_ok(chan_addr(0, REG_CH_STATUS), 32'h1F);
    write_chan(0, REG_RAMP_AMP_STEP, 32'd100);
    write_chan(0, REG_RAMP_PHASE_STEP, 32'd1000);
    commit_and_wait(32'h1 << COMMIT_CHAN_BIT, 40);
    clear_records();
    record_dac = 1'b1;
    rearm(0, rearm_done);
    wait_clocks(4);
    expect_read(chan_addr(0, REG_CH_STATUS), 32'h0, "re-arm after a collapse is accepted");
    expect_state(0, 1'b0, 1'b0, "re-arm after a collapse");
    wait_clock(rearm_done + FRAME_CLOCKS * RAMP_CHECK_FRAMES + 100);
    record_dac = 1'b0;
    open_loop_model(1'b0, 100.0, 1000.0, real'(HOLD_IQ_SP_AMP), real'(HOLD_IQ_SP_PHASE));
    check_open_loop(0, rearm_done, 1'b0, "I/Q re-arm");

    // A/P MODE
    clear_records();
    record_dac = 1'b1;
    start = clock_count + 40;
    drop_interlock(0, start, $urandom_range(12499, 1));
    wait_clocks(30);
    read_trip_time(0, trip_time);
    write_chan(0, REG_CH_CTRL, 32'h1);
    write_chan(0, REG_RAMP_AMP_STEP, 32'd250);
    commit_and_wait(32'h1 << COMMIT_CHAN_BIT, 40);
    wait_clocks(40);
    expect_drive_zero(0, "A/P mode with the cavity input removed");
    read_chan(0, REG_CH_STATE, value);
    check(value[CH_STATE_MODE] == 1'b1, "A/P mode committed while tripped");
    interlocks.close_chain(0, $urandom_range(12499, 1));
    wait_clocks(16);
    rearm(0, rearm_done);
    wait_clock(rearm_done + FRAME_CLOCKS * RAMP_CHECK_FRAMES + 100);
    record_dac = 1'b0;
    expect_state(0, 1'b0, 1'b0, "A/P re-arm");
    check_trip_record(0, start + TRIP_LATENCY_LIMIT - 1, rearm_done, trip_time, 1'b1, "interlock in open loop");
    open_loop_model(1'b1, 250.0, 1000.0, real'(HOLD_IQ_SP_AMP), real'(HOLD_IQ_SP_PHASE));
    check_open_loop(0, rearm_done, 1'b1, "A/P re-arm");

    // TRIPS OF ONE CLOCK, STILL IN OPEN LOOP
    for (int unsigned phase = 0; phase < 4; phase++) short_trip(0, 1'b1, phase, 250.0, 1000.0);
    write_chan(0, REG_CH_CTRL, 32'h0);
    write_chan(0, REG_RAMP_AMP_STEP, 32'd100);
    commit_and_wait(32'h1 << COMMIT_CHAN_BIT, 40);
    wait_clocks(200);
    read_chan(0, REG_CH_STATE, value);
    check(value[CH_STATE_MODE] == 1'b0, "I/Q mode committed for the trips of one clock");
    for (int unsigned phase = 0; phase < 4; phase++) short_trip(0, 1'b0, phase, 100.0, 1000.0);
  endtask

  // TRIP ON THE COPY EDGE OF A COMMIT
  // Edges from the start edge of an interlock trip to its TRIP_TIME
  task automatic measure_latch(input int unsigned ch, output int offset);
    longint start;
    longint trip_time;
    longint done;
    start = clock_count + 40;
    drop_interlock(ch, start, $urandom_range(12499, 1));
    wait_clocks(16);
    read_trip_time(ch, trip_time);
    offset = int'(trip_time - start);
    note($sformatf("interlock latch %0d edges after the start edge", offset));
    check(offset >= 0 && offset < TRIP_LATENCY_LIMIT, $sformatf("interlock latch offset %0d", offset));
    interlocks.close_chain(ch, $urandom_range(12499, 1));
    wait_clocks(8);
    rearm(ch, done);
    wait_clocks(4);
    expect_tripped(ch, 1'b0, "re-armed after the latch measurement");
    apb.write_ok(chan_addr(ch, REG_CH_STATUS), 32'h1F);
  endtask

  // The interlock falls so that its latch edge is the copy edge of the commit.
  task automatic trip_on_copy(input int unsigned ch, input logic [31:0] banks, input int latch_offset,
                              output longint copy_edge, output longint start);
    longint boundary_clock;
    boundary_clock = ((clock_count + 48) / SLOT_CLOCKS) * SLOT_CLOCKS;
    copy_edge = boundary_clock - 1;
    start = copy_edge - latch_offset;
    fork
      commit_at(banks, boundary_clock);
      drop_interlock(ch, start, $urandom_range(12499, 1));
    join
    wait_clocks(16);
  endtask

  task automatic expect_copy_trip(input int unsigned ch, input longint copy_edge, input string what,
                                  output longint trip_time);
    expect_read(global_addr(REG_COMMIT), 32'h0, $sformatf("%s: commit landed", what));
    read_trip_time(ch, trip_time);
    check(trip_time == copy_edge, $sformatf("%s: TRIP_TIME %0d, copy edge %0d", what, trip_time, copy_edge));
    expect_cause(ch, CAUSE_INTERLOCK, CAUSE_INTERLOCK, what);
    expect_state(ch, 1'b1, 1'b0, what);
  endtask

  task automatic test_trip_commit();
    logic [31:0] value;
    longint copy_edge;
    longint start;
    longint trip_time;
    longint rearm_done;
    int latch_offset;
    int new_amp;
    int new_phase;
    real phase_error;
    start_trip_loops(1, 0);
    wait_clock(TRIP_SETTLED_CLOCK);
    measure_latch(0, latch_offset);
    wait_clocks(TRIP_SETTLE_CLOCKS);

    new_amp = HOLD_IQ_SP_AMP * 6 / 10;
    new_phase = (HOLD_IQ_SP_PHASE + 30000) % 262144;
    write_chan(0, REG_SP_AMP, 32'(new_amp));
    write_chan(0, REG_SP_PHASE, 32'(new_phase));
    write_chan(0, REG_RAMP_AMP_STEP, 32'd150);
    write_chan(0, REG_RAMP_PHASE_STEP, 32'd200);
    clear_records();
    record_dac = 1'b1;
    trip_on_copy(0, 32'h1 << COMMIT_CHAN_BIT, latch_offset, copy_edge, start);
    expect_copy_trip(0, copy_edge, "trip on a setpoint copy", trip_time);

    // Open loop after the re-arm shows the committed ramp and setpoint phase.
    remove_cavity_input(0, (clock_count + 8) / 4);
    wait_clocks(60);
    expect_drive_zero(0, "trip on a setpoint copy");
    interlocks.close_chain(0, $urandom_range(12499, 1));
    wait_clocks(16);
    rearm(0, rearm_done);
    wait_clock(rearm_done + FRAME_CLOCKS * RAMP_CHECK_FRAMES + 100);
    record_dac = 1'b0;
    check_trip_record(0, start + TRIP_LATENCY_LIMIT - 1, rearm_done, trip_time, 1'b0, "trip on a setpoint copy");
    open_loop_model(1'b0, 150.0, 200.0, real'(new_amp), real'(new_phase));
    check_open_loop(0, rearm_done, 1'b0, "re-arm after a trip on a setpoint copy");

    // Closed loop at the committed setpoint, from an empty cavity
    drop_interlock(0, clock_count + 8, $urandom_range(12499, 1));
    wait_clocks(1200);
    adc_forced[1] = 1'b0;
    interlocks.close_chain(0, $urandom_range(12499, 1));
    wait_clocks(40);
    rearm(0, rearm_done);
    wait_clocks(2800);
    read_chan(0, REG_CAV_AMP, value);
    check(real'(value[17:0]) > 0.98 * real'(new_amp) && real'(value[17:0]) < 1.02 * real'(new_amp),
          $sformatf("CAV_AMP %0d at the committed setpoint %0d", value[17:0], new_amp));
    read_chan(0, REG_CAV_PHASE, value);
    phase_error = wrap_deg(phase18_to_deg(real'(value[17:0]) - real'(new_phase)));
    check(abs_real(phase_error) < 1.0, $sformatf("CAV_PHASE %0d off the committed %0d by %.2f degrees",
                                                 value[17:0], new_phase, phase_error));
    expect_state(0, 1'b0, 1'b1, "closed loop after the trip on a setpoint copy");
  endtask

  // TRIP ON THE COPY EDGE OF A MODE CHANGE
  task automatic trip_mode_case(input bit to_ap, input int latch_offset);
    logic [31:0] value;
    longint copy_edge;
    longint start;
    longint trip_time;
    longint rearm_done;
    real loaded;
    string what;
    what = to_ap ? "trip on a switch to A/P" : "trip on a switch to I/Q";
    read_chan(0, REG_DRIVE_I, value);
    loaded = sign18(value);
    read_chan(0, REG_DRIVE_Q, value);
    loaded = hypot(loaded, sign18(value));
    write_chan(0, REG_CH_CTRL, 32'(to_ap));
    clear_records();
    record_dac = 1'b1;
    trip_on_copy(0, 32'h1 << COMMIT_CHAN_BIT, latch_offset, copy_edge, start);
    expect_copy_trip(0, copy_edge, what, trip_time);
    read_chan(0, REG_CH_STATE, value);
    check(value[CH_STATE_MODE] == to_ap, $sformatf("%s: active mode in CH_STATE", what));
    if (!adc_forced[1]) remove_cavity_input(0, (clock_count + 8) / 4);
    wait_clocks(60);
    expect_drive_zero(0, what);
    interlocks.close_chain(0, $urandom_range(12499, 1));
    wait_clocks(16);
    rearm(0, rearm_done);
    wait_clock(rearm_done + FRAME_CLOCKS * RAMP_CHECK_FRAMES + 100);
    record_dac = 1'b0;
    check_trip_record(0, start + TRIP_LATENCY_LIMIT - 1, rearm_done, trip_time, 1'b0, what);
    note($sformatf("%s: a bumpless load would start from a drive of %.0f", what, loaded));
    open_loop_model(to_ap, 300.0, 0.0, real'(HOLD_IQ_SP_AMP), real'(HOLD_IQ_SP_PHASE));
    check_open_loop(0, rearm_done, to_ap, $sformatf("re-arm after a %s", what));
  endtask

  task automatic test_trip_mode();
    int latch_offset;
    start_trip_loops(1, 0);
    wait_clock(TRIP_SETTLED_CLOCK);
    measure_latch(0, latch_offset);
    wait_clocks(TRIP_SETTLE_CLOCKS);
    write_chan(0, REG_RAMP_AMP_STEP, 32'd300);

    // I/Q loop settled, then the A/P loop open and driven into its clamp
    trip_mode_case(1'b1, latch_offset);
    wait_clocks(400);
    trip_mode_case(1'b0, latch_offset);
  endtask
