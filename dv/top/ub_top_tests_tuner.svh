// Tuner tests, included inside ub_top_tb

  function automatic bit tuner_budget(input string name, output longint clocks);
    clocks = 0;
    case (name)
      "tuner-move":      clocks = 20000;
      "tuner-half-turn": clocks = 16000;
      "tuner-limits":    clocks = 20000;
      "tuner-stop":      clocks = 32000;
      "tuner-exact":     clocks = 9000;
      "tuner-deadband",
      "tuner-deadband-enable",
      "tuner-rounding":  clocks = TUNER_CASE_FIRST + (TUNER_CASES + 1) * TUNER_CASE_CLOCKS;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic run_tuner_test(input string name, output bit known);
    known = 1'b1;
    case (name)
      "tuner-move":      test_tuner_move();
      "tuner-half-turn": test_tuner_half_turn();
      "tuner-limits":    test_tuner_limits();
      "tuner-stop":      test_tuner_stop();
      "tuner-exact":     test_tuner_exact();
      "tuner-deadband":  test_tuner_deadband(1'b0);
      "tuner-deadband-enable": test_tuner_deadband(1'b1);
      "tuner-rounding":  test_tuner_rounding();
      default: known = 1'b0;
    endcase
  endtask

  // TUNER SET-UP
  // Every channel runs the closed I/Q loop of the hold tests. The forward
  // input gets the cavity taps, so both detector phases see the same DDC and
  // their difference is the cavity's own phase. A positive average raises
  // tuner_dir_o and a step up lowers the detuning by TUNER_HZ_PER_STEP.
  localparam longint TUNER_ENABLE_CLOCK = 3000;
  localparam real TUNER_HZ_PER_STEP = -1500.0;
  localparam real TUNER_PHASE_TOLERANCE_DEG = 0.5;  // detector and image ripple against the plant's phase
  localparam int TUNER_QUIET_CLOCKS = 3000;
  localparam int TUNER_SETTLE_CLOCKS = 400;  // three time constants of the cavity
  localparam int TUNER_MIN_AMP_RUN = 20000;  // well below the settled CAV_AMP

  int          tuner_width_applied[NUM_CHANNELS];  // TUNER_PULSE as the pulse generator takes it
  int          tuner_interval_applied[NUM_CHANNELS];
  int          tuner_average_log2[NUM_CHANNELS];
  bit          tuner_monitor_on;
  logic        tuner_prev_step[NUM_CHANNELS];
  logic        tuner_prev_dir[NUM_CHANNELS];
  longint      tuner_rise_clock[NUM_CHANNELS];
  longint      tuner_dir_clock[NUM_CHANNELS];
  int          tuner_ups[NUM_CHANNELS];
  int          tuner_downs[NUM_CHANNELS];
  int          tuner_faults[NUM_CHANNELS];
  longint      tuner_rises[NUM_CHANNELS][$];
  longint      tuner_turns[NUM_CHANNELS][$];  // clocks of direction changes
  int          tuner_gap_count[NUM_CHANNELS];
  int          tuner_gap_exact[NUM_CHANNELS];
  bit          tuner_pending[NUM_CHANNELS];  // a new TUNER_PULSE copied in clock tuner_pending_clock
  longint      tuner_pending_clock[NUM_CHANNELS];
  int          tuner_pending_width[NUM_CHANNELS];
  int          tuner_pending_interval[NUM_CHANNELS];

  function automatic void tuner_fault(input int ch, input string what);
    if (tuner_faults[ch] < 5) $display("[%0t] tuner %0d: %s", $time, ch, what);
    tuner_faults[ch]++;
  endfunction

  // PORT MONITOR
  // Sampled in the middle of each clock, so each value is the one registered
  // at the edge that began the clock.
  always @(negedge clk) begin
    longint c;
    c = clock_count;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (!rst_n || !tuner_monitor_on) begin
        tuner_prev_step[ch] = tuner_step[ch];
        tuner_prev_dir[ch] = tuner_dir[ch];
        continue;
      end
      if (tuner_dir[ch] !== tuner_prev_dir[ch]) begin
        if (tuner_prev_step[ch] || tuner_step[ch]) tuner_fault(ch, $sformatf("direction changed during a pulse in clock %0d", c));
        if (tuner_rise_clock[ch] >= 0 && c - tuner_rise_clock[ch] < tuner_interval_applied[ch]) begin
          tuner_fault(ch, $sformatf("direction changed %0d clocks after a pulse started, interval %0d", c - tuner_rise_clock[ch],
                                  tuner_interval_applied[ch]));
        end
        tuner_dir_clock[ch] = c;
        tuner_turns[ch].push_back(c);
      end
      if (tuner_step[ch] && !tuner_prev_step[ch]) begin
        // A new TUNER_PULSE takes over at the first pulse after its copy edge,
        // which may still follow the old interval.
        if (tuner_pending[ch] && c > tuner_pending_clock[ch]) begin
          tuner_pending[ch] = 1'b0;
          if (tuner_rise_clock[ch] >= 0 && c - tuner_rise_clock[ch] == tuner_interval_applied[ch]) begin
            tuner_rise_clock[ch] = c - tuner_pending_interval[ch];
          end
          tuner_width_applied[ch] = tuner_pending_width[ch];
          tuner_interval_applied[ch] = tuner_pending_interval[ch];
        end
        if (tuner_rise_clock[ch] >= 0) begin
          tuner_gap_count[ch]++;
          if (c - tuner_rise_clock[ch] == tuner_interval_applied[ch]) tuner_gap_exact[ch]++;
          if (c - tuner_rise_clock[ch] < tuner_interval_applied[ch]) begin
            tuner_fault(ch, $sformatf("pulse in clock %0d only %0d clocks after the one before, interval %0d", c,
                                    c - tuner_rise_clock[ch], tuner_interval_applied[ch]));
          end
        end
        if (tuner_dir_clock[ch] > tuner_rise_clock[ch] && c - tuner_dir_clock[ch] < tuner_interval_applied[ch]) begin
          tuner_fault(ch, $sformatf("pulse in clock %0d only %0d clocks after a direction change, interval %0d", c,
                                  c - tuner_dir_clock[ch], tuner_interval_applied[ch]));
        end
        tuner_rise_clock[ch] = c;
        tuner_rises[ch].push_back(c);
        if (tuner_dir[ch]) tuner_ups[ch]++;
        else tuner_downs[ch]++;
      end
      if (!tuner_step[ch] && tuner_prev_step[ch] && c - tuner_rise_clock[ch] != tuner_width_applied[ch]) begin
        tuner_fault(ch, $sformatf("pulse from clock %0d high for %0d clocks, width %0d", tuner_rise_clock[ch],
                                c - tuner_rise_clock[ch], tuner_width_applied[ch]));
      end
      tuner_prev_step[ch] = tuner_step[ch];
      tuner_prev_dir[ch] = tuner_dir[ch];
    end
  end

  function automatic void tuner_monitor_reset();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      tuner_rise_clock[ch] = -1;
      tuner_dir_clock[ch] = -1;
      tuner_ups[ch] = 0;
      tuner_downs[ch] = 0;
      tuner_faults[ch] = 0;
      tuner_rises[ch].delete();
      tuner_turns[ch].delete();
      tuner_gap_count[ch] = 0;
      tuner_gap_exact[ch] = 0;
      tuner_pending[ch] = 1'b0;
    end
    tuner_monitor_on = 1'b1;
  endfunction

  function automatic int tuner_rises_after(input int ch, input longint clock);
    int count;
    count = 0;
    for (int i = 0; i < tuner_rises[ch].size(); i++) if (tuner_rises[ch][i] > clock) count++;
    return count;
  endfunction

  // PLANT
  // Phase of the cavity pickup against its drive at the carrier for a motor
  // position, from the resonator's own pole
  function automatic real tuner_plant_phase_deg(input int ch, input int position);
    real delta;
    real r;
    delta = 2.0 * PI * (cavity[ch].base_detune_hz + cavity[ch].tuner_hz_per_step * real'(position)) / SAMPLE_RATE;
    r = cavity[ch].radius;
    return $atan2(r * $sin(delta), 1.0 - r * $cos(delta)) * 180.0 / PI;
  endfunction

  function automatic void tuner_couple(input int ch, input real base_hz, input real hz_per_step);
    cavity[ch].base_detune_hz = base_hz;
    cavity[ch].tuner_hz_per_step = hz_per_step;
    cavity[ch].set_tuner_position(motors.position[ch]);
    tuner_position_seen[ch] = motors.position[ch];
    tuner_coupled[ch] = 1'b1;
  endfunction

  function automatic void tuner_set_base(input int ch, input real base_hz);
    cavity[ch].base_detune_hz = base_hz;
    cavity[ch].set_tuner_position(motors.position[ch]);
  endfunction

  // REGISTERS
  function automatic int phase_units(input real degrees);
    return int'(degrees * 262144.0 / 360.0);
  endfunction

  task automatic tuner_write(input int ch, input bit enable, input int avg_log2, input real setpoint_deg,
                           input real deadband_deg, input int width, input int interval, input int min_amp);
    write_chan(ch, REG_TUNER_CTRL, (32'(enable) << TUNER_ENABLE_BIT) | (32'(avg_log2) << TUNER_AVG_LSB));
    write_chan(ch, REG_TUNER_SETPOINT, 32'(phase_units(setpoint_deg)) & 32'h3_FFFF);
    write_chan(ch, REG_TUNER_DEADBAND, 32'(phase_units(deadband_deg)));
    write_chan(ch, REG_TUNER_PULSE, 32'(width) | (32'(interval) << TUNER_INTERVAL_LSB));
    write_chan(ch, REG_TUNER_MIN_AMP, 32'(min_amp));
    tuner_average_log2[ch] = avg_log2;
    tuner_width_applied[ch] = (width == 0) ? 1 : width;
    tuner_interval_applied[ch] = (interval <= tuner_width_applied[ch]) ? tuner_width_applied[ch] + 1 : interval;
  endtask

  task automatic tuner_enable(input int ch, input bit enable, input int avg_log2);
    write_chan(ch, REG_TUNER_CTRL, (32'(enable) << TUNER_ENABLE_BIT) | (32'(avg_log2) << TUNER_AVG_LSB));
  endtask

  // Closed loops on every channel from LOOP_START_CLOCK, tuner registers
  // written but not yet enabled
  task automatic tuner_start_loops(input bit forward_cavity_taps);
    plant_on = 1'b1;
    tuner_monitor_reset();
    start_synth(HOLD_IQ_FREQ_WORD);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      write_loop_gains(ch);
      if (forward_cavity_taps) begin
        write_chan(ch, REG_FWD_TAP + 10'h00, 32'(LOOP_TAP_RE_0));
        write_chan(ch, REG_FWD_TAP + 10'h04, 32'(LOOP_TAP_IM_0));
        write_chan(ch, REG_FWD_TAP + 10'h08, 32'(LOOP_TAP_RE_1));
        write_chan(ch, REG_FWD_TAP + 10'h0C, 32'(LOOP_TAP_IM_1));
        write_chan(ch, REG_FWD_TAP + 10'h10, 32'(LOOP_TAP_RE_2));
        write_chan(ch, REG_FWD_TAP + 10'h14, 32'(LOOP_TAP_IM_2));
      end
    end
  endtask

  // Mean of wrap(CAV_PHASE - FWD_PHASE - setpoint) over back-to-back reads, in
  // degrees, with the count of each sign
  task automatic tuner_measure(input int ch, input real setpoint_deg, input int reads, output real mean_deg,
                             output int positive, output int negative);
    logic [31:0] cav;
    logic [31:0] fwd;
    logic [17:0] error;
    real sum;
    sum = 0.0;
    positive = 0;
    negative = 0;
    for (int i = 0; i < reads; i++) begin
      read_chan(ch, REG_CAV_PHASE, cav);
      read_chan(ch, REG_FWD_PHASE, fwd);
      error = cav[17:0] - fwd[17:0] - 18'(phase_units(setpoint_deg));
      sum += phase18_to_deg(real'($signed(error)));
      if ($signed(error) > 0) positive++;
      if ($signed(error) < 0) negative++;
    end
    mean_deg = sum / real'(reads);
  endtask

  // The measured phase must agree with the plant before the tuner acts on it.
  task automatic tuner_expect_phase(input int ch, input real setpoint_deg, input real expected_deg, input string what);
    real mean_deg;
    int positive;
    int negative;
    tuner_measure(ch, setpoint_deg, 32, mean_deg, positive, negative);
    note($sformatf("%s: phase error %.2f deg, plant %.2f deg", what, mean_deg, expected_deg));
    check(abs_real(wrap_deg(mean_deg - expected_deg)) < 1.0,
          $sformatf("%s: measured phase error %.2f deg against the plant's %.2f deg", what, mean_deg, expected_deg));
  endtask

  // CHECKS AT THE END
  task automatic tuner_check_counts(input int ch, input string what);
    logic [31:0] value;
    read_chan(ch, REG_TUNER_STEPS, value);
    check($signed(value) == tuner_ups[ch] - tuner_downs[ch],
          $sformatf("%s: TUNER_STEPS %0d, pulses at the port %0d up and %0d down", what, $signed(value), tuner_ups[ch],
                    tuner_downs[ch]));
    check(tuner_faults[ch] == 0, $sformatf("%s: %0d pulse width, interval or direction faults", what, tuner_faults[ch]));
  endtask

  // A settled tuner: nothing in the last quiet stretch and the plant inside
  // the deadband. It may pass the first position inside the deadband by the
  // steps that fit in two averaging windows and the cavity's settling, because
  // a decision holds until the next window ends.
  task automatic tuner_check_settled(input int ch, input int start_position, input real offset_deg, input real deadband_deg,
                                   input string what);
    logic [31:0] value;
    int position;
    int direction;
    int entry;
    int overshoot;
    real phase;
    position = motors.position[ch];
    phase = wrap_deg(tuner_plant_phase_deg(ch, position) + offset_deg);
    direction = (position >= start_position) ? 1 : -1;
    entry = start_position;
    while (entry != position && abs_real(wrap_deg(tuner_plant_phase_deg(ch, entry) + offset_deg))
                                > deadband_deg + TUNER_PHASE_TOLERANCE_DEG) begin
      entry += direction;
    end
    note($sformatf("%s: position %0d from %0d, plant phase %.2f deg, deadband %.2f, first position inside %0d, %0d up %0d down",
                   what, position, start_position, phase, deadband_deg, entry, tuner_ups[ch], tuner_downs[ch]));
    check(tuner_rises_after(ch, clock_count - TUNER_QUIET_CLOCKS) == 0,
          $sformatf("%s: %0d pulses in the last %0d clocks", what, tuner_rises_after(ch, clock_count - TUNER_QUIET_CLOCKS),
                    TUNER_QUIET_CLOCKS));
    check(abs_real(phase) <= deadband_deg + TUNER_PHASE_TOLERANCE_DEG,
          $sformatf("%s: plant phase %.2f deg outside the deadband of %.2f deg", what, phase, deadband_deg));
    overshoot = 1 + (2 * (4 << tuner_average_log2[ch]) + TUNER_SETTLE_CLOCKS) / tuner_interval_applied[ch];
    check((position - entry) * direction <= overshoot,
          $sformatf("%s: stopped at %0d, more than %0d steps past %0d", what, position, overshoot, entry));
    read_chan(ch, REG_CH_STATE, value);
    check(value[CH_STATE_TUNER_MOVING] == 1'b0, $sformatf("%s: CH_STATE %h shows the tuner moving", what, value));
  endtask

  // MOVES
  // Channel k mod 3 = 0 is detuned upwards and steps up, 1 downwards and steps
  // down, 2 starts up and is detuned the other way after its fourth step, so
  // it reverses. Each settles inside its deadband and stays still. The large
  // build adds a width of 0 and an interval below the width.
  task automatic test_tuner_move();
    real base[6] = '{30000.0, -30000.0, 30000.0, 24000.0, -20000.0, -26000.0};
    int width[6] = '{3, 20, 1, 0, 50, 7};
    int interval[6] = '{400, 333, 500, 380, 10, 450};
    int avg[6] = '{4, 3, 5, 0, 6, 4};
    int start[NUM_CHANNELS];
    logic [31:0] banks;
    longint reversal;
    longint first_down;
    int reversal_position;

    tuner_start_loops(1'b1);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      tuner_write(ch, 1'b0, avg[ch], 0.0, 3.0, width[ch], interval[ch], TUNER_MIN_AMP_RUN);
      start[ch] = 0;
      tuner_couple(ch, base[ch], TUNER_HZ_PER_STEP);
    end
    banks = commit_all_channels();
    commit_at(banks, LOOP_START_CLOCK);
    wait_clock(TUNER_ENABLE_CLOCK - 1000);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      tuner_expect_phase(ch, 0.0, tuner_plant_phase_deg(ch, 0), $sformatf("channel %0d before the tuner", ch));
      tuner_enable(ch, 1'b1, avg[ch]);
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      check(tuner_rises[ch].size() == 0, $sformatf("channel %0d: no pulse before the tuner is enabled", ch));
    end
    check(clock_count < TUNER_ENABLE_CLOCK - 6, $sformatf("tuner enable written by clock %0d", clock_count));
    commit_at(banks, TUNER_ENABLE_CLOCK);

    // Reversal after the fourth step up
    reversal = -1;
    while (clock_count < TUNER_ENABLE_CLOCK + 6000) begin
      @(negedge clk);
      if (tuner_ups[2] == 4 && reversal < 0) begin
        wait_clocks(50);
        tuner_set_base(2, -20000.0 - TUNER_HZ_PER_STEP * real'(motors.position[2]));
        reversal = clock_count;
        reversal_position = motors.position[2];
        note($sformatf("channel 2 detuned to %.0f Hz in clock %0d", cavity[2].detune_hz, reversal));
      end
    end
    check(reversal > 0, "channel 2 made four steps up");
    // The reset direction counts as set, so the first pulse down follows the
    // first window without waiting an interval. The bound allows the frame
    // alignment and the detector and is checked where the interval is longer.
    for (int ch = 1; ch < NUM_CHANNELS; ch += 3) begin
      longint bound;
      bound = TUNER_ENABLE_CLOCK + (4 << tuner_average_log2[ch]) + 24;
      check(tuner_rises[ch].size() > 0, $sformatf("channel %0d: a pulse down", ch));
      if (tuner_rises[ch].size() == 0 || TUNER_ENABLE_CLOCK + tuner_interval_applied[ch] <= bound) continue;
      check(tuner_rises[ch][0] <= bound,
            $sformatf("channel %0d: first pulse down in clock %0d, enabled from %0d, bound %0d, interval %0d", ch,
                      tuner_rises[ch][0], TUNER_ENABLE_CLOCK, bound, tuner_interval_applied[ch]));
    end
    wait_clock(TUNER_ENABLE_CLOCK + 6000 + 8000);

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      string what;
      what = $sformatf("channel %0d, width %0d, interval %0d, 2^%0d frames", ch, width[ch], interval[ch], avg[ch]);
      check(tuner_ups[ch] + tuner_downs[ch] > 3, $sformatf("%s: %0d pulses", what, tuner_ups[ch] + tuner_downs[ch]));
      check(tuner_gap_exact[ch] > 0 || tuner_gap_count[ch] == 0,
            $sformatf("%s: none of %0d gaps equals the interval %0d", what, tuner_gap_count[ch], tuner_interval_applied[ch]));
      tuner_check_counts(ch, what);
      tuner_check_settled(ch, (ch == 2) ? reversal_position : start[ch], 0.0, 3.0, what);
    end

    // The first pulse down follows its direction change by exactly one interval.
    first_down = -1;
    for (int i = 0; i < tuner_turns[2].size(); i++) begin
      if (tuner_turns[2][i] > reversal && first_down < 0) first_down = tuner_turns[2][i];
    end
    check(first_down > 0 && tuner_rises_after(2, first_down) > 0, "channel 2 reversed");
    for (int i = 0; i < tuner_rises[2].size(); i++) begin
      if (tuner_rises[2][i] > first_down && first_down > 0) begin
        check(tuner_rises[2][i] - first_down == tuner_interval_applied[2],
              $sformatf("channel 2: first pulse down %0d clocks after the direction change, interval %0d",
                        tuner_rises[2][i] - first_down, tuner_interval_applied[2]));
        break;
      end
    end
  endtask

  // HALF A TURN
  // With the forward sample inverted the resonant phase difference is half a
  // turn, and the setpoint is put there. A small detuning that changes sign
  // every 400 clocks and the forward image ripple move the per-frame error
  // across the wrap, where an average of unwrapped differences would read
  // half a turn. Channel 0 (and 3) must stay still, channel 1 (and 4) is
  // detuned by 20 kHz at the same setpoint and must come back, and channel 2
  // (and 5) is the same wobble without the inversion.
  task automatic test_tuner_half_turn();
    int avg[6] = '{4, 4, 5, 2, 3, 7};
    real setpoint[NUM_CHANNELS];
    real wobble;
    logic [31:0] banks;
    real mean_deg;
    int positive;
    int negative;
    int crossings[NUM_CHANNELS];
    logic [31:0] value;

    tuner_start_loops(1'b0);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      setpoint[ch] = (ch % 3 == 2) ? 0.0 : 180.0;
      if (ch % 3 != 2) forward_scale[ch] = -1.0;
      tuner_write(ch, 1'b0, avg[ch], setpoint[ch], 1.0, 4, 250, TUNER_MIN_AMP_RUN);
      tuner_couple(ch, (ch % 3 == 1) ? 20000.0 : 0.0, -1000.0);
      crossings[ch] = 0;
    end
    banks = commit_all_channels();
    commit_at(banks, LOOP_START_CLOCK);
    wait_clock(TUNER_ENABLE_CLOCK - 1000);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      tuner_expect_phase(ch, setpoint[ch], tuner_plant_phase_deg(ch, 0), $sformatf("channel %0d before the tuner", ch));
      tuner_enable(ch, 1'b1, avg[ch]);
    end
    check(clock_count < TUNER_ENABLE_CLOCK - 6, $sformatf("tuner enable written by clock %0d", clock_count));
    commit_at(banks, TUNER_ENABLE_CLOCK);

    wobble = 250.0;
    while (clock_count < TUNER_ENABLE_CLOCK + 9000) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (ch % 3 != 1) tuner_set_base(ch, wobble);
      end
      wobble = -wobble;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (ch % 3 == 1) continue;
        tuner_measure(ch, setpoint[ch], 40, mean_deg, positive, negative);
        if (positive > 0 && negative > 0) crossings[ch]++;
      end
      wait_clock(clock_count + 400 - clock_count % 400);
    end

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      string what;
      what = $sformatf("channel %0d, setpoint %.0f deg, %s", ch, setpoint[ch], (ch % 3 == 1) ? "detuned" : "wobbling");
      tuner_check_counts(ch, what);
      if (ch % 3 == 1) begin
        check(tuner_ups[ch] > 3, $sformatf("%s: %0d pulses up", what, tuner_ups[ch]));
        tuner_check_settled(ch, 0, 180.0 - setpoint[ch], 1.0, what);
      end else begin
        check(crossings[ch] >= 5, $sformatf("%s: the error changed sign within %0d of the read bursts", what,
                                            crossings[ch]));
        check(tuner_ups[ch] + tuner_downs[ch] == 0, $sformatf("%s: %0d pulses up and %0d down", what, tuner_ups[ch],
                                                          tuner_downs[ch]));
        read_chan(ch, REG_CH_STATE, value);
        check(value[CH_STATE_TUNER_MOVING] == 1'b0, $sformatf("%s: CH_STATE %h shows the tuner moving", what, value));
      end
    end
  endtask

  // LIMIT SWITCHES
  // Channel 0 needs to move up and channel 1 down. Each first has the switch
  // of its own direction low (no pulse, no direction change), then only the
  // other one (it moves), then its own again mid-move (it stops) and finally
  // none. Channel 2 runs into the motor's upper end after three steps, stays
  // there, and moves down once detuned the other way.
  task automatic test_tuner_limits();
    logic [31:0] banks;
    logic [31:0] value;
    int own[NUM_CHANNELS];
    longint forced;
    int moved;

    tuner_start_loops(1'b1);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      tuner_write(ch, 1'b0, 3, 0.0, 2.0, 5, 300, TUNER_MIN_AMP_RUN);
      own[ch] = (ch % 3 == 1) ? 0 : 1;
      tuner_couple(ch, (ch % 3 == 1) ? -60000.0 : 60000.0, TUNER_HZ_PER_STEP);
      if (ch % 3 == 2) motors.set_limits(ch, -1000, 3);
      else motors.force_switch(ch, own[ch], 1'b1);
    end
    banks = commit_all_channels();
    commit_at(banks, LOOP_START_CLOCK);
    wait_clock(TUNER_ENABLE_CLOCK - 100);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) tuner_enable(ch, 1'b1, 3);
    check(clock_count < TUNER_ENABLE_CLOCK - 6, $sformatf("tuner enable written by clock %0d", clock_count));
    commit_at(banks, TUNER_ENABLE_CLOCK);

    // Own switch low: nothing moves, and the status bit stays set across a W1C
    wait_clock(TUNER_ENABLE_CLOCK + 2000);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (ch % 3 == 2) continue;
      check(tuner_rises[ch].size() == 0 && tuner_turns[ch].size() == 0,
            $sformatf("channel %0d: %0d pulses and %0d direction changes towards its low switch", ch,
                      tuner_rises[ch].size(), tuner_turns[ch].size()));
      apb.write_ok(chan_addr(ch, REG_CH_STATUS), 32'h1 << CH_STATUS_TUNER_LIMIT);
      read_chan(ch, REG_CH_STATUS, value);
      check(value[CH_STATUS_TUNER_LIMIT], $sformatf("channel %0d: tuner_limit set while a switch is low", ch));
      motors.force_switch(ch, own[ch], 1'b0);
      motors.force_switch(ch, 1 - own[ch], 1'b1);
    end
    for (int ch = 2; ch < NUM_CHANNELS; ch += 3) begin
      check(motors.position[ch] == 3 && tuner_ups[ch] == 3, $sformatf("channel %0d: at position %0d after %0d steps up",
                                                                    ch, motors.position[ch], tuner_ups[ch]));
    end

    // Only the other switch low: moves
    wait_clock(TUNER_ENABLE_CLOCK + 4000);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (ch % 3 == 2) continue;
      moved = tuner_rises[ch].size();
      check(moved >= 3, $sformatf("channel %0d: %0d pulses with only the opposite switch low", ch, moved));
      motors.force_switch(ch, own[ch], 1'b1);
    end
    forced = clock_count;
    for (int ch = 2; ch < NUM_CHANNELS; ch += 3) tuner_set_base(ch, -60000.0 - TUNER_HZ_PER_STEP * 3.0);

    // Own switch low again mid-move: stops
    wait_clock(TUNER_ENABLE_CLOCK + 6000);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (ch % 3 == 2) continue;
      check(tuner_rises_after(ch, forced + 6) == 0,
            $sformatf("channel %0d: %0d pulses after its own switch fell in clock %0d", ch, tuner_rises_after(ch, forced + 6),
                      forced));
      motors.force_switch(ch, 0, 1'b0);
      motors.force_switch(ch, 1, 1'b0);
    end
    wait_clocks(20);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (ch % 3 == 2) continue;
      apb.write_ok(chan_addr(ch, REG_CH_STATUS), 32'h1 << CH_STATUS_TUNER_LIMIT);
      read_chan(ch, REG_CH_STATUS, value);
      check(!value[CH_STATUS_TUNER_LIMIT], $sformatf("channel %0d: tuner_limit cleared once both switches are high", ch));
    end
    wait_clock(TUNER_ENABLE_CLOCK + 8000);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (ch % 3 == 2) begin
        check(tuner_downs[ch] >= 3, $sformatf("channel %0d: %0d pulses down from the upper end", ch, tuner_downs[ch]));
      end else begin
        check(tuner_rises_after(ch, TUNER_ENABLE_CLOCK + 6000) >= 3,
              $sformatf("channel %0d: moves again with both switches high", ch));
      end
      check(motors.steps_into_switch[ch] == 0, $sformatf("channel %0d: steps into a low switch", ch));
      tuner_check_counts(ch, $sformatf("channel %0d", ch));
    end
  endtask

  // STOP CONDITIONS
  // Channel 0 trips on its interlock while stepping, channel 1 has its
  // minimum amplitude raised above the field, channel 2 is disabled. Each stops
  // and moves again once the condition is gone.
  task automatic test_tuner_stop();
    logic [31:0] banks;
    logic [31:0] value;
    longint trip_time;
    longint stop_clock[NUM_CHANNELS];
    longint resume_clock[NUM_CHANNELS];
    longint done;

    tuner_start_loops(1'b1);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      tuner_write(ch, 1'b0, 3, 0.0, 2.0, 6, 300, TUNER_MIN_AMP_RUN);
      tuner_couple(ch, 60000.0, -1000.0);
    end
    banks = commit_all_channels();
    commit_at(banks, LOOP_START_CLOCK);
    wait_clock(TUNER_ENABLE_CLOCK - 100);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) tuner_enable(ch, 1'b1, 3);
    check(clock_count < TUNER_ENABLE_CLOCK - 6, $sformatf("tuner enable written by clock %0d", clock_count));
    commit_at(banks, TUNER_ENABLE_CLOCK);
    wait_clock(TUNER_ENABLE_CLOCK + 2000);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      check(tuner_ups[ch] >= 3, $sformatf("channel %0d: %0d pulses up before the stop", ch, tuner_ups[ch]));
    end

    // Stop conditions
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      case (ch % 3)
        0: interlocks.open_chain(ch, $urandom_range(12000, 100));
        1: write_chan(ch, REG_TUNER_MIN_AMP, 32'h3_FFFF);
        default: tuner_enable(ch, 1'b0, 3);
      endcase
    end
    commit_at(banks, TUNER_ENABLE_CLOCK + 2200);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (ch % 3 == 0) begin
        read_trip_time(ch, trip_time);
        stop_clock[ch] = trip_time + 1;
      end else begin
        stop_clock[ch] = TUNER_ENABLE_CLOCK + 2200 + 12;
      end
    end
    wait_clock(TUNER_ENABLE_CLOCK + 4500);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      string what;
      what = $sformatf("channel %0d stopped by %s", ch, (ch % 3 == 0) ? "a trip" : (ch % 3 == 1) ? "low amplitude" : "disable");
      check(tuner_rises_after(ch, stop_clock[ch]) == 0,
            $sformatf("%s: %0d pulses after clock %0d", what, tuner_rises_after(ch, stop_clock[ch]), stop_clock[ch]));
      read_chan(ch, REG_CH_STATE, value);
      check(value[CH_STATE_TUNER_MOVING] == 1'b0, $sformatf("%s: CH_STATE %h shows the tuner moving", what, value));
      tuner_check_counts(ch, what);
      check(tuner_dir[ch] === 1'b1, $sformatf("%s: direction kept", what));
    end

    // Conditions gone
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      case (ch % 3)
        0: begin
          interlocks.close_chain(ch, 0);
          wait_clocks(8);
          rearm(ch, done);
        end
        1: write_chan(ch, REG_TUNER_MIN_AMP, 32'(TUNER_MIN_AMP_RUN));
        default: tuner_enable(ch, 1'b1, 3);
      endcase
      resume_clock[ch] = clock_count;
    end
    commit_at(banks, TUNER_ENABLE_CLOCK + 4800);
    wait_clock(TUNER_ENABLE_CLOCK + 8500);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      string what;
      what = $sformatf("channel %0d after its stop condition", ch);
      check(tuner_rises_after(ch, resume_clock[ch]) >= 3,
            $sformatf("%s: %0d pulses", what, tuner_rises_after(ch, resume_clock[ch])));
      tuner_check_counts(ch, what);
    end
    tuner_rearm_tuned(banks);
  endtask

  // RE-ARM OF A TUNED CAVITY
  // The trip channels get a plant tuned at the motor's position and long
  // windows. While tripped the cavity empties and its phase means nothing, so
  // after the re-arm, with the field back at the same tune, no step may come.
  localparam int TUNER_REARM_AVG_LOG2 = 8;
  localparam real TUNER_REARM_DEADBAND_DEG = 2.0;

  task automatic tuner_rearm_tuned(input logic [31:0] banks);
    logic [31:0] value;
    longint tuned_clock;
    longint trip_time[NUM_CHANNELS];
    longint rearm_done[NUM_CHANNELS];
    real phase;
    tuned_clock = TUNER_ENABLE_CLOCK + 8800;
    for (int ch = 0; ch < NUM_CHANNELS; ch += 3) begin
      tuner_set_base(ch, -cavity[ch].tuner_hz_per_step * real'(motors.position[ch]));
      tuner_write(ch, 1'b1, TUNER_REARM_AVG_LOG2, 0.0, TUNER_REARM_DEADBAND_DEG, 6, 300, TUNER_MIN_AMP_RUN);
    end
    commit_at(banks, tuned_clock);
    wait_clock(tuned_clock + 5000);
    for (int ch = 0; ch < NUM_CHANNELS; ch += 3) begin
      phase = tuner_plant_phase_deg(ch, motors.position[ch]);
      tuner_expect_phase(ch, 0.0, phase, $sformatf("channel %0d tuned before the trip", ch));
      check(abs_real(phase) < TUNER_REARM_DEADBAND_DEG && tuner_rises_after(ch, clock_count - 1500) == 0,
            $sformatf("channel %0d: plant phase %.2f deg and %0d recent pulses before the trip", ch, phase,
                      tuner_rises_after(ch, clock_count - 1500)));
      interlocks.open_chain(ch, 100);
    end
    wait_clocks(200);
    for (int ch = 0; ch < NUM_CHANNELS; ch += 3) read_trip_time(ch, trip_time[ch]);
    wait_clocks(4000);
    for (int ch = 0; ch < NUM_CHANNELS; ch += 3) begin
      read_chan(ch, REG_CAV_AMP, value);
      note($sformatf("channel %0d: CAV_AMP %0d while tripped, TUNER_MIN_AMP %0d", ch, value, TUNER_MIN_AMP_RUN));
      check(tuner_rises_after(ch, trip_time[ch]) == 0, $sformatf("channel %0d: no pulse while tripped", ch));
      interlocks.close_chain(ch, 0);
    end
    wait_clocks(8);
    for (int ch = 0; ch < NUM_CHANNELS; ch += 3) rearm(ch, rearm_done[ch]);
    wait_clocks(5000);
    for (int ch = 0; ch < NUM_CHANNELS; ch += 3) begin
      string what;
      what = $sformatf("channel %0d re-armed at the same tune", ch);
      read_chan(ch, REG_CAV_AMP, value);
      note($sformatf("%s: CAV_AMP %0d, %0d pulses since the re-arm, plant phase %.2f deg", what, value,
                     tuner_rises_after(ch, rearm_done[ch]), tuner_plant_phase_deg(ch, motors.position[ch])));
      check(value >= TUNER_MIN_AMP_RUN, $sformatf("%s: field back, CAV_AMP %0d", what, value));
      check(tuner_rises_after(ch, rearm_done[ch]) == 0, $sformatf("%s: a tuned cavity takes no step", what));
      tuner_check_counts(ch, what);
    end
  endtask

  // EXACT PHASES
  // The plant is off and every input holds a constant word on a zero
  // frequency word, so each DDC output is the word times its first tap, and
  // the detector phase is the tap's angle. The error of every frame is then
  // known to the detector's accuracy, and a channel either steps without a
  // break, every pulse one interval after the one before, or never.
  localparam int EXACT_CAVITY_WORD = 6000;
  localparam int EXACT_FORWARD_WORD = 4000;
  localparam longint EXACT_ENABLE_CLOCK = 1600;
  localparam real EXACT_DEADBAND_DEG = 3.0;

  task automatic tuner_exact_tap(input int ch, input logic [9:0] offset, input real degrees);
    write_chan(ch, offset, 32'($rtoi($floor(65536.0 * $cos(degrees * PI / 180.0) + 0.5))));
    write_chan(ch, offset + 10'h4, 32'($rtoi($floor(65536.0 * $sin(degrees * PI / 180.0) + 0.5))));
  endtask

  // Channel k: cavity and forward tap angles, setpoint, minimum amplitude as a
  // fraction of the detector amplitude, and the expected direction (0 none).
  // Channel 1 crosses the wrap (355 degrees is -5), channel 2 sits inside the
  // deadband, channel 3 is held by its minimum amplitude and channel 5 lies
  // just outside the deadband.
  task automatic test_tuner_exact();
    real cavity_deg[6] = '{40.0, 178.0, 10.0, 40.0, -60.0, 0.0};
    real forward_deg[6] = '{35.0, -177.0, 100.0, 35.0, -55.0, 0.0};
    real setpoint_deg[6] = '{0.0, 0.0, -92.7, 0.0, 0.0, -3.4};
    real min_amp_ratio[6] = '{0.5, 0.5, 0.5, 1.02, 0.98, 0.5};
    int expected[6] = '{1, -1, 0, 0, -1, 1};
    int width[6] = '{4, 1, 5, 2, 10, 3};
    int interval[6] = '{120, 64, 100, 90, 150, 77};
    int avg[6] = '{3, 0, 4, 2, 5, 1};
    real amplitude;
    logic [31:0] banks;
    logic [31:0] value;
    longint first_turn;
    longint first_rise;
    longint bound;
    longint landed;
    int gaps_before;
    string what;

    tuner_monitor_reset();
    plant_on = 1'b0;
    for (int i = 0; i < NUM_INPUTS; i++) begin
      adc_forced[i] = 1'b1;
      adc_force_word[i] = '0;
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      adc_force_word[1+2*ch] = {16'(EXACT_CAVITY_WORD), 16'(EXACT_CAVITY_WORD)};
      adc_force_word[2+2*ch] = {16'(EXACT_FORWARD_WORD), 16'(EXACT_FORWARD_WORD)};
    end
    amplitude = CORDIC_GAIN * 8.0 * real'(EXACT_CAVITY_WORD) * 131071.0 / 131072.0;
    banks = commit_all_channels();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      tuner_exact_tap(ch, REG_CAV_TAP, cavity_deg[ch]);
      tuner_exact_tap(ch, REG_FWD_TAP, forward_deg[ch]);
      tuner_write(ch, 1'b0, avg[ch], setpoint_deg[ch], EXACT_DEADBAND_DEG, width[ch], interval[ch],
                  int'(min_amp_ratio[ch] * amplitude));
    end
    commit_and_wait(banks, 40);
    wait_clock(EXACT_ENABLE_CLOCK - 1200);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      read_chan(ch, REG_CAV_AMP, value);
      check(abs_real(real'(value[17:0]) - amplitude) < 0.001 * amplitude,
            $sformatf("channel %0d: CAV_AMP %0d, expected %.0f", ch, value[17:0], amplitude));
      tuner_expect_phase(ch, setpoint_deg[ch], wrap_deg(cavity_deg[ch] - forward_deg[ch] - setpoint_deg[ch]),
                         $sformatf("channel %0d before the tuner", ch));
      tuner_enable(ch, 1'b1, avg[ch]);
    end
    check(clock_count < EXACT_ENABLE_CLOCK - 6, $sformatf("tuner enable written by clock %0d", clock_count));
    commit_at(banks, EXACT_ENABLE_CLOCK);
    wait_clock(EXACT_ENABLE_CLOCK + 2000);

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      what = $sformatf("channel %0d, error %.1f deg, minimum amplitude %.2f of the field", ch,
                       wrap_deg(cavity_deg[ch] - forward_deg[ch] - setpoint_deg[ch]), min_amp_ratio[ch]);
      read_chan(ch, REG_CH_STATE, value);
      if (expected[ch] == 0) begin
        check(tuner_rises[ch].size() == 0 && tuner_turns[ch].size() == 0,
              $sformatf("%s: %0d pulses and %0d direction changes", what, tuner_rises[ch].size(), tuner_turns[ch].size()));
        check(value[CH_STATE_TUNER_MOVING] == 1'b0, $sformatf("%s: CH_STATE %h shows the tuner moving", what, value));
        continue;
      end
      check(value[CH_STATE_TUNER_MOVING] == 1'b1, $sformatf("%s: CH_STATE %h, tuner not moving", what, value));
      check((expected[ch] > 0) ? (tuner_downs[ch] == 0 && tuner_ups[ch] > 5) : (tuner_ups[ch] == 0 && tuner_downs[ch] > 5),
            $sformatf("%s: %0d pulses up and %0d down", what, tuner_ups[ch], tuner_downs[ch]));
      check(tuner_gap_exact[ch] == tuner_gap_count[ch],
            $sformatf("%s: %0d of %0d gaps equal the interval %0d", what, tuner_gap_exact[ch], tuner_gap_count[ch],
                      tuner_interval_applied[ch]));
      // The first decision comes at the end of the first window after the enable.
      bound = EXACT_ENABLE_CLOCK + (4 << avg[ch]) + 40;
      first_rise = (tuner_rises[ch].size() > 0) ? tuner_rises[ch][0] : -1;
      if (expected[ch] > 0) begin
        first_turn = (tuner_turns[ch].size() > 0) ? tuner_turns[ch][0] : -1;
        check(first_turn >= EXACT_ENABLE_CLOCK && first_turn <= bound
                && first_rise - first_turn == tuner_interval_applied[ch],
              $sformatf("%s: direction up in clock %0d (bound %0d), first pulse in clock %0d, interval %0d", what,
                        first_turn, bound, first_rise, tuner_interval_applied[ch]));
      end else begin
        check(first_rise >= EXACT_ENABLE_CLOCK && first_rise <= bound && tuner_turns[ch].size() == 0,
              $sformatf("%s: first pulse down in clock %0d (bound %0d), %0d direction changes", what, first_rise, bound,
                        tuner_turns[ch].size()));
      end
      note($sformatf("%s: first pulse in clock %0d, %0d pulses up and %0d down, %0d gaps", what, first_rise,
                     tuner_ups[ch], tuner_downs[ch], tuner_gap_count[ch]));
      tuner_check_counts(ch, what);
    end

    // New width and interval on channel 1
    write_chan(1, REG_TUNER_PULSE, 32'd7 | (32'd100 << TUNER_INTERVAL_LSB));
    tuner_pending_width[1] = 7;
    tuner_pending_interval[1] = 100;
    tuner_pending_clock[1] = EXACT_ENABLE_CLOCK + 2200;
    tuner_pending[1] = 1'b1;
    commit_at(32'h2 << COMMIT_CHAN_BIT, EXACT_ENABLE_CLOCK + 2200);
    gaps_before = tuner_gap_count[1];

    // Reversal of channel 0: the direction follows the last pulse up by at
    // least an interval and leads the first pulse down by exactly one.
    tuner_exact_tap(0, REG_FWD_TAP, 45.0);
    commit_at(32'h1 << COMMIT_CHAN_BIT, EXACT_ENABLE_CLOCK + 2400);

    // Disable of channel 1: no new pulse, direction and count kept
    wait_clock(EXACT_ENABLE_CLOCK + 2600);
    check(!tuner_pending[1] && tuner_gap_count[1] >= gaps_before + 3 && tuner_gap_exact[1] == tuner_gap_count[1],
          $sformatf("channel 1 after a new width 7 and interval 100: %0d of %0d gaps exact, %0d faults",
                    tuner_gap_exact[1], tuner_gap_count[1], tuner_faults[1]));
    tuner_enable(1, 1'b0, avg[1]);
    commit_at(32'h2 << COMMIT_CHAN_BIT, EXACT_ENABLE_CLOCK + 2800);
    landed = EXACT_ENABLE_CLOCK + 2800;
    wait_clock(EXACT_ENABLE_CLOCK + 4000);

    first_turn = -1;
    for (int i = 0; i < tuner_turns[0].size(); i++) begin
      if (tuner_turns[0][i] > EXACT_ENABLE_CLOCK + 2400) begin
        first_turn = tuner_turns[0][i];
        break;
      end
    end
    first_rise = -1;
    for (int i = 0; i < tuner_rises[0].size(); i++) begin
      if (tuner_rises[0][i] > first_turn && first_turn > 0) begin
        first_rise = tuner_rises[0][i];
        break;
      end
    end
    check(first_turn > 0 && tuner_dir[0] === 1'b0 && first_rise - first_turn == tuner_interval_applied[0],
          $sformatf("channel 0 reversal: direction down in clock %0d, first pulse down in clock %0d, interval %0d",
                    first_turn, first_rise, tuner_interval_applied[0]));
    check(tuner_gap_exact[0] == tuner_gap_count[0] - 1,
          $sformatf("channel 0: %0d of %0d gaps equal the interval, only the reversal may differ", tuner_gap_exact[0],
                    tuner_gap_count[0]));
    tuner_check_counts(0, "channel 0 after the reversal");

    check(tuner_rises_after(1, landed + 2) == 0 && tuner_dir[1] === 1'b0,
          $sformatf("channel 1 disabled from clock %0d: %0d pulses later, direction %b", landed,
                    tuner_rises_after(1, landed + 2), tuner_dir[1]));
    read_chan(1, REG_CH_STATE, value);
    check(value[CH_STATE_TUNER_MOVING] == 1'b0, $sformatf("channel 1 disabled: CH_STATE %h shows the tuner moving", value));
    tuner_check_counts(1, "channel 1 disabled");
  endtask

  // DEADBAND EDGE AND ROUNDING
  // The plant is off and every channel phase stays at zero, so each detector
  // phase is set by held ADC words and the taps. The bench reads the detected
  // phases, checks them against the model, and places TUNER_SETPOINT so that
  // each case's error (or the error sum of two frames) is exact. The cases of
  // a channel run on the model's schedule, each from its enable to its
  // disable, and the model gives the steps of each span, which no pipeline
  // latency up to its bound changes.
  localparam int CASE_POLL_CLOCKS = 90;  // between checks of the held phases
  localparam int CASE_POLL_END = 80;     // last poll this long before the first disable

  int          case_cav[NUM_CHANNELS][2];    // detected cavity phase of each frame, b unwrapped against a
  int          case_fwd[NUM_CHANNELS];
  int          case_steps_seen[NUM_CHANNELS];  // TUNER_STEPS before the case
  int          case_ups_before[NUM_CHANNELS];
  int          case_downs_before[NUM_CHANNELS];
  int          round_try[NUM_CHANNELS][2];    // tap try giving an even and an odd frame pair sum
  int          round_active_try[NUM_CHANNELS];
  int          round_pair[NUM_CHANNELS][ROUND_TRIES][2];  // cavity phases of each tap try, b unwrapped
  bit          round_alternate[NUM_CHANNELS];

  // Cavity words of the rounding test, four clocks each way, set before the
  // falling edge that drives them
  always @(posedge clk) begin
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (round_alternate[ch]) begin
        adc_force_word[1+2*ch] = ((clock_count + 1) % 8 < 4)
                                 ? {16'(ROUND_WORD[ch][0]), 16'(ROUND_WORD[ch][0])}
                                 : {16'(ROUND_WORD[ch][1]), 16'(ROUND_WORD[ch][1])};
      end
    end
  end

  function automatic int phase_wrap(input longint value);
    return int'(((value % 262144) + 262144 + 131072) % 262144) - 131072;
  endfunction

  function automatic real model_distance(input real seen, input real model);
    real difference;
    difference = seen - model;
    while (difference >= 131072.0) difference -= 262144.0;
    while (difference < -131072.0) difference += 262144.0;
    return abs_real(difference);
  endfunction

  task automatic case_write_tap(input int ch, input logic [9:0] offset, input int tap, input int re, input int im);
    write_chan(ch, offset + 10'(8 * tap), 32'(re));
    write_chan(ch, offset + 10'(8 * tap) + 10'h4, 32'(im));
  endtask

  // Distinct values of the latest phases, read at staggered clocks so that
  // both frame parities are seen
  task automatic case_read_phases(input int ch, input int reads, output int cav_values[$], output int fwd_values[$]);
    logic [31:0] value;
    cav_values.delete();
    fwd_values.delete();
    for (int i = 0; i < reads; i++) begin
      read_chan(ch, REG_CAV_PHASE, value);
      if (!(int'(value[17:0]) inside {cav_values})) cav_values.push_back(int'(value[17:0]));
      read_chan(ch, REG_FWD_PHASE, value);
      if (!(int'(value[17:0]) inside {fwd_values})) fwd_values.push_back(int'(value[17:0]));
      wait_clocks(1 + i % 5);
    end
  endtask

  // Every read must give one of the phases found before the cases.
  task automatic case_poll(input int ch, input bit two_values, input string what);
    int cav_values[$];
    int fwd_values[$];
    case_read_phases(ch, 2, cav_values, fwd_values);
    foreach (cav_values[i]) begin
      check(cav_values[i] == case_cav[ch][0] || cav_values[i] == (case_cav[ch][1] + 262144) % 262144,
            $sformatf("%s: CAV_PHASE %0d moved from %0d%s", what, cav_values[i], case_cav[ch][0],
                      two_values ? $sformatf(" and %0d", (case_cav[ch][1] + 262144) % 262144) : ""));
    end
    foreach (fwd_values[i]) begin
      check(fwd_values[i] == case_fwd[ch], $sformatf("%s: FWD_PHASE %0d moved from %0d", what, fwd_values[i], case_fwd[ch]));
    end
  endtask

  // TUNER_SETPOINT giving the target error sum of one frame of each value.
  // The target of a held phase is the error itself.
  function automatic logic [31:0] case_setpoint(input int ch, input bit two_values, input int target);
    longint pair;
    if (!two_values) return 32'(phase_wrap(longint'(case_cav[ch][0]) - case_fwd[ch] - target)) & 32'h3_FFFF;
    pair = longint'(case_cav[ch][0]) + case_cav[ch][1] - 2 * longint'(case_fwd[ch]) - target;
    return 32'(((pair >>> 1) % 262144 + 262144) % 262144);
  endfunction

  // Check of the placed errors against the targets, from the phases read
  task automatic case_check_errors(input int ch, input bit two_values, input int target, input logic [31:0] setpoint,
                                   input string what);
    int error_a;
    int error_b;
    error_a = phase_wrap(longint'(case_cav[ch][0]) - case_fwd[ch] - setpoint);
    error_b = phase_wrap(longint'(case_cav[ch][1]) - case_fwd[ch] - setpoint);
    if (two_values) begin
      note($sformatf("%s: frame errors %0d and %0d", what, error_a, error_b));
      check(longint'(error_a) + error_b == target,
            $sformatf("%s: frame errors %0d and %0d, sum target %0d", what, error_a, error_b, target));
    end else begin
      check(error_a == target, $sformatf("%s: error %0d, target %0d", what, error_a, target));
    end
  endtask

  // Deadband, setpoint and, for the rounding test, the cavity tap of case j
  // written to the shadow. The tap try is the one whose pair sum has the
  // parity of the target.
  task automatic case_stage(input int ch, input int j, input bit two_values, input int deadband, input int target,
                            input bit enable, input int avg_log2);
    logic [31:0] setpoint;
    string what;
    what = $sformatf("channel %0d case %0d", ch, j);
    if (two_values) begin
      round_active_try[ch] = round_try[ch][(target % 2 + 2) % 2];
      case_cav[ch][0] = round_pair[ch][round_active_try[ch]][0];
      case_cav[ch][1] = round_pair[ch][round_active_try[ch]][1];
      case_write_tap(ch, REG_CAV_TAP, 1, 0, ROUND_TAP1_IM[ch] + ROUND_TAP_STEP * round_active_try[ch]);
    end
    setpoint = case_setpoint(ch, two_values, target);
    case_check_errors(ch, two_values, target, setpoint, what);
    write_chan(ch, REG_TUNER_SETPOINT, setpoint);
    write_chan(ch, REG_TUNER_DEADBAND, 32'(deadband));
    write_chan(ch, REG_TUNER_CTRL, (32'(enable) << TUNER_ENABLE_BIT) | (32'(avg_log2) << TUNER_AVG_LSB));
  endtask

  // Runs the cases of every channel. The deadband and setpoint of a case land
  // with the disable of the case before it (the set-up for the first), or with
  // its own enable when with_enable is set.
  task automatic case_run(input bit two_values, input bit with_enable, input int deadband[6][6], input int target[6][6],
                          input int decision[6][6], input int steps[6][6], input int end_dir[6][6], input int span[6][6],
                          input int first_low[6][6], input int first_high[6][6], input int avg[6]);
    logic [31:0] banks;
    logic [31:0] value;
    logic [31:0] count;
    longint enable;
    longint last_disable;
    int spans[$];
    int ups;
    int downs;
    int first;
    int held_cav[NUM_CHANNELS][2];  // phases of the case running, while the next is staged
    string what;

    banks = commit_all_channels();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      read_chan(ch, REG_TUNER_STEPS, value);
      check(value == 0, $sformatf("channel %0d: TUNER_STEPS %0d before the first case", ch, $signed(value)));
      case_steps_seen[ch] = $signed(value);
    end
    if (!with_enable) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) case_stage(ch, 0, two_values, deadband[ch][0], target[ch][0], 1'b0, avg[ch]);
      commit_and_wait(banks, 40);
    end
    for (int j = 0; j < TUNER_CASES; j++) begin
      enable = TUNER_CASE_FIRST + j * TUNER_CASE_CLOCKS;

      // Enable
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (with_enable) begin
          case_stage(ch, j, two_values, deadband[ch][j], target[ch][j], 1'b1, avg[ch]);
        end else begin
          write_chan(ch, REG_TUNER_CTRL, (32'(1) << TUNER_ENABLE_BIT) | (32'(avg[ch]) << TUNER_AVG_LSB));
        end
        held_cav[ch] = case_cav[ch];
        case_ups_before[ch] = tuner_ups[ch];
        case_downs_before[ch] = tuner_downs[ch];
      end
      check(clock_count < enable - 6, $sformatf("case %0d: enable written by clock %0d, lands at %0d", j, clock_count, enable));
      commit_at(banks, enable);
      wait_clock(enable);

      // Disables in shadow, committed at each channel's span
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (!with_enable && j + 1 < TUNER_CASES) begin
          case_stage(ch, j + 1, two_values, deadband[ch][j+1], target[ch][j+1], 1'b0, avg[ch]);
        end else begin
          write_chan(ch, REG_TUNER_CTRL, 32'(avg[ch]) << TUNER_AVG_LSB);
        end
        case_cav[ch] = held_cav[ch];
      end
      spans.delete();
      for (int ch = 0; ch < NUM_CHANNELS; ch++) if (!(span[ch][j] inside {spans})) spans.push_back(span[ch][j]);
      spans.sort();
      while (clock_count < enable + spans[0] - CASE_POLL_END) begin
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          if (clock_count < enable + spans[0] - CASE_POLL_END) case_poll(ch, two_values, $sformatf("channel %0d case %0d", ch, j));
        end
        if (clock_count >= enable + spans[0] - CASE_POLL_END - CASE_POLL_CLOCKS) break;
        wait_clocks(CASE_POLL_CLOCKS);
      end
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        read_chan(ch, REG_CH_STATE, value);
        check(value[CH_STATE_TUNER_MOVING] == (decision[ch][j] != 0),
              $sformatf("channel %0d case %0d: CH_STATE %h, tuner moving expected %0d", ch, j, value, decision[ch][j] != 0));
      end
      foreach (spans[s]) begin
        logic [31:0] group;
        group = '0;
        for (int ch = 0; ch < NUM_CHANNELS; ch++) if (span[ch][j] == spans[s]) group[COMMIT_CHAN_BIT+ch] = 1'b1;
        check(clock_count < enable + spans[s] - 6,
              $sformatf("case %0d: disable written by clock %0d, lands at %0d", j, clock_count, enable + spans[s]));
        commit_at(group, enable + spans[s]);
      end
      last_disable = enable + spans[spans.size()-1];
      wait_clock(last_disable + 64);

      // Steps of the span against the model
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        what = $sformatf("channel %0d case %0d (deadband %0d, %s %0d, average of 2^%0d)", ch, j, deadband[ch][j],
                         two_values ? "frame pair sum" : "error", target[ch][j], avg[ch]);
        read_chan(ch, REG_TUNER_STEPS, count);
        ups = tuner_ups[ch] - case_ups_before[ch];
        downs = tuner_downs[ch] - case_downs_before[ch];
        first = -1;
        foreach (tuner_rises[ch][i]) begin
          if (tuner_rises[ch][i] >= enable) begin
            first = int'(tuner_rises[ch][i]);
            break;
          end
        end
        check($signed(count) - case_steps_seen[ch] == steps[ch][j],
              $sformatf("%s: TUNER_STEPS moved by %0d, model %0d", what, $signed(count) - case_steps_seen[ch], steps[ch][j]));
        check(ups - downs == steps[ch][j] && (ups == 0 || downs == 0),
              $sformatf("%s: %0d pulses up and %0d down, model %0d steps", what, ups, downs, steps[ch][j]));
        check(tuner_dir[ch] === 1'(end_dir[ch][j]),
              $sformatf("%s: tuner_dir_o %b at the end, model %0d", what, tuner_dir[ch], end_dir[ch][j]));
        check(first >= first_low[ch][j] && first <= first_high[ch][j],
              $sformatf("%s: first pulse in clock %0d, model %0d to %0d", what, first, first_low[ch][j], first_high[ch][j]));
        read_chan(ch, REG_CH_STATE, value);
        check(value[CH_STATE_TUNER_MOVING] == 1'b0, $sformatf("%s: CH_STATE %h after the disable", what, value));
        note($sformatf("%s: decision %0d, %0d steps, first pulse in clock %0d", what, decision[ch][j], steps[ch][j], first));
        case_steps_seen[ch] = $signed(count);
      end

      // Phases of the next case, landed with the disable
      if (!with_enable && two_values && j + 1 < TUNER_CASES) begin
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          case_cav[ch][0] = round_pair[ch][round_try[ch][(target[ch][j+1] % 2 + 2) % 2]][0];
          case_cav[ch][1] = round_pair[ch][round_try[ch][(target[ch][j+1] % 2 + 2) % 2]][1];
        end
      end
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) tuner_check_counts(ch, $sformatf("channel %0d after its cases", ch));
  endtask

  task automatic case_hold_inputs();
    tuner_monitor_reset();
    plant_on = 1'b0;
    for (int i = 0; i < NUM_INPUTS; i++) begin
      adc_forced[i] = 1'b1;
      adc_force_word[i] = '0;
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      adc_force_word[1+2*ch] = {16'(EDGE_CAV_WORD), 16'(EDGE_CAV_WORD)};
      adc_force_word[2+2*ch] = {16'(EDGE_FWD_WORD), 16'(EDGE_FWD_WORD)};
    end
  endtask

  // Held errors at TUNER_DEADBAND and one LSB either side, of both signs.
  // With with_enable the new setpoint and deadband land with the enable, and
  // the first window must still see only the new error.
  task automatic test_tuner_deadband(input bit with_enable);
    logic [31:0] banks;
    int cav_values[$];
    int fwd_values[$];

    case_hold_inputs();
    banks = commit_all_channels();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      case_write_tap(ch, REG_CAV_TAP, 0, EDGE_CAV_TAP[ch][0], EDGE_CAV_TAP[ch][1]);
      case_write_tap(ch, REG_FWD_TAP, 0, EDGE_FWD_TAP[ch][0], EDGE_FWD_TAP[ch][1]);
      write_chan(ch, REG_TUNER_CTRL, 32'(EDGE_AVG_LOG2[ch]) << TUNER_AVG_LSB);
      write_chan(ch, REG_TUNER_PULSE, 32'(EDGE_WIDTH[ch]) | (32'(EDGE_INTERVAL[ch]) << TUNER_INTERVAL_LSB));
      write_chan(ch, REG_TUNER_MIN_AMP, 32'd0);
      tuner_width_applied[ch] = EDGE_WIDTH[ch];
      tuner_interval_applied[ch] = EDGE_INTERVAL[ch];
      tuner_average_log2[ch] = EDGE_AVG_LOG2[ch];
    end
    commit_and_wait(banks, 40);
    wait_clocks(300);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      case_read_phases(ch, 12, cav_values, fwd_values);
      check(cav_values.size() == 1 && fwd_values.size() == 1,
            $sformatf("channel %0d: held inputs give %0d cavity and %0d forward phases", ch, cav_values.size(),
                      fwd_values.size()));
      case_cav[ch][0] = cav_values[0];
      case_cav[ch][1] = cav_values[0];
      case_fwd[ch] = fwd_values[0];
      check(model_distance(real'(cav_values[0]), EDGE_CAV_MODEL[ch]) <= TUNER_PHASE_TOLERANCE
              && model_distance(real'(fwd_values[0]), EDGE_FWD_MODEL[ch]) <= TUNER_PHASE_TOLERANCE,
            $sformatf("channel %0d: CAV_PHASE %0d and FWD_PHASE %0d, model %.1f and %.1f", ch, cav_values[0],
                      fwd_values[0], EDGE_CAV_MODEL[ch], EDGE_FWD_MODEL[ch]));
    end
    case_run(1'b0, with_enable, EDGE_DEADBAND, EDGE_TARGET, EDGE_DECISION, EDGE_STEPS, EDGE_END_DIR, EDGE_SPAN, EDGE_FIRST_LOW,
             EDGE_FIRST_HIGH, EDGE_AVG_LOG2);
  endtask

  // Cavity frames alternating between two phases, so the window sum is the
  // average of the pair times the window and its rounding decides the step
  task automatic test_tuner_rounding();
    logic [31:0] banks;
    logic [31:0] searching;
    int cav_values[$];
    int fwd_values[$];
    int seen_a;
    int seen_b;
    int parity;

    case_hold_inputs();
    banks = commit_all_channels();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      round_alternate[ch] = 1'b1;
      round_try[ch] = '{-1, -1};
      case_write_tap(ch, REG_FWD_TAP, 0, ROUND_FWD_TAP[ch][0], ROUND_FWD_TAP[ch][1]);
      write_chan(ch, REG_TUNER_CTRL, 32'(ROUND_AVG_LOG2[ch]) << TUNER_AVG_LSB);
      write_chan(ch, REG_TUNER_PULSE, 32'(ROUND_WIDTH[ch]) | (32'(ROUND_INTERVAL[ch]) << TUNER_INTERVAL_LSB));
      write_chan(ch, REG_TUNER_MIN_AMP, 32'd0);
      tuner_width_applied[ch] = ROUND_WIDTH[ch];
      tuner_interval_applied[ch] = ROUND_INTERVAL[ch];
      tuner_average_log2[ch] = ROUND_AVG_LOG2[ch];
    end

    // Tap tries until each channel has a pair of each parity
    for (int t = 0; t < ROUND_TRIES; t++) begin
      searching = '0;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (round_try[ch][0] >= 0 && round_try[ch][1] >= 0) continue;
        searching[COMMIT_CHAN_BIT+ch] = 1'b1;
        case_write_tap(ch, REG_CAV_TAP, 1, 0, ROUND_TAP1_IM[ch] + ROUND_TAP_STEP * t);
      end
      if (searching == 0) break;
      commit_and_wait(searching | (t == 0 ? banks : '0), 40);
      wait_clocks(120);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (!searching[COMMIT_CHAN_BIT+ch]) continue;
        case_read_phases(ch, 8, cav_values, fwd_values);
        check(cav_values.size() == 2 && fwd_values.size() == 1,
              $sformatf("channel %0d try %0d: alternating cavity gives %0d cavity and %0d forward phases", ch, t,
                        cav_values.size(), fwd_values.size()));
        if (cav_values.size() != 2 || fwd_values.size() != 1) continue;
        if (model_distance(real'(cav_values[0]), ROUND_CAV_A_MODEL[ch][t])
            < model_distance(real'(cav_values[1]), ROUND_CAV_A_MODEL[ch][t])) begin
          seen_a = cav_values[0];
          seen_b = cav_values[1];
        end else begin
          seen_a = cav_values[1];
          seen_b = cav_values[0];
        end
        check(model_distance(real'(seen_a), ROUND_CAV_A_MODEL[ch][t]) <= TUNER_PHASE_TOLERANCE
                && model_distance(real'(seen_b), ROUND_CAV_B_MODEL[ch][t]) <= TUNER_PHASE_TOLERANCE
                && model_distance(real'(fwd_values[0]), ROUND_FWD_MODEL[ch]) <= TUNER_PHASE_TOLERANCE,
              $sformatf("channel %0d try %0d: CAV_PHASE %0d and %0d, FWD_PHASE %0d, model %.1f, %.1f and %.1f", ch, t,
                        seen_a, seen_b, fwd_values[0], ROUND_CAV_A_MODEL[ch][t], ROUND_CAV_B_MODEL[ch][t],
                        ROUND_FWD_MODEL[ch]));
        case_fwd[ch] = fwd_values[0];
        round_pair[ch][t][0] = seen_a;
        round_pair[ch][t][1] = seen_a + phase_wrap(longint'(seen_b) - seen_a);
        parity = ((round_pair[ch][t][0] + round_pair[ch][t][1]) % 2 + 2) % 2;
        if (round_try[ch][parity] < 0) round_try[ch][parity] = t;
        note($sformatf("channel %0d try %0d: cavity phases %0d and %0d, forward %0d", ch, t, seen_a, seen_b, fwd_values[0]));
      end
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      check(round_try[ch][0] >= 0 && round_try[ch][1] >= 0,
            $sformatf("channel %0d: no tap try gave a pair sum of each parity in %0d tries", ch, ROUND_TRIES));
      if (round_try[ch][0] < 0) round_try[ch][0] = round_try[ch][1];
      if (round_try[ch][1] < 0) round_try[ch][1] = round_try[ch][0];
    end
    case_run(1'b1, 1'b0, ROUND_DEADBAND, ROUND_TARGET, ROUND_DECISION, ROUND_STEPS, ROUND_END_DIR, ROUND_SPAN, ROUND_FIRST_LOW,
             ROUND_FIRST_HIGH, ROUND_AVG_LOG2);
  endtask
