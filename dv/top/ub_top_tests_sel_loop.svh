// Self-excited mode tests, loop group

  function automatic bit sel_loop_budget(input string name, output longint clocks);
    int rounds;
    rounds = (SEL_FREQ_CASES + NUM_CHANNELS - 1) / NUM_CHANNELS;
    case (name)
      "sel-latency":     clocks = 4000;
      "sel-start-up":    clocks = SEL_START_CLOCKS + 1000;
      "sel-start-down":  clocks = SEL_START_CLOCKS + 1000;
      "sel-error":       clocks = SEL_ERROR_END + 1000;
      "sel-freq":        clocks = rounds * (SEL_FREQ_READ_CLOCK + 200) + 1000;
      "sel-detune-step": clocks = SEL_STEP_CLOCK + 4 * 4 * (1 << SEL_STEP_AVG_LOG2) + 1000;
      default: begin
        clocks = 0;
        return 1'b0;
      end
    endcase
    return 1'b1;
  endfunction

  task automatic run_sel_loop_test(input string name, output bit known);
    known = 1'b1;
    case (name)
      "sel-latency":     test_sel_latency();
      "sel-start-up":    test_sel_start(1.0);
      "sel-start-down":  test_sel_start(-1.0);
      "sel-error":       test_sel_error();
      "sel-freq":        test_sel_freq();
      "sel-detune-step": test_sel_detune_step();
      default:           known = 1'b0;
    endcase
  endtask

  // COMMON SET-UP
  // Row of the model's tables at the SEL latency that the latency test of this build measured
  function automatic int sel_loop_row();
    int latency;
    if (!$value$plusargs("latency_sel=%d", latency)) begin
      $fatal(1, "no measured SEL latency given (+latency_sel), run the sel-latency test of this build first");
    end
    if (latency < SEL_TABLE_FIRST || latency > SEL_TABLE_LAST) begin
      $fatal(1, "SEL latency %0d lies outside the model's table of %0d to %0d clocks", latency,
             SEL_TABLE_FIRST, SEL_TABLE_LAST);
    end
    note($sformatf("model rows at the measured SEL latency of %0d clocks, SEL_DELAY %0d", latency,
                   SEL_DELAY_TABLE[latency-SEL_TABLE_FIRST]));
    return latency - SEL_TABLE_FIRST;
  endfunction

  task automatic sel_loop_plant(input int unsigned ch, input real detune);
    cavity[ch] = new(LOOP_CARRIER_TURNS, SEL_HALF_BW_HZ);
    cavity[ch].set_detune(detune);
  endtask

  task automatic sel_loop_bank(input int unsigned ch, input loop_mode_e mode, input int avg_log2,
                               input int row);
    write_chan(ch, REG_CH_CTRL, 32'(mode));
    write_chan(ch, REG_SP_AMP, SEL_SP_AMP);
    write_chan(ch, REG_KP_RE, 32'(SEL_KP_RE));
    write_chan(ch, REG_KP_IM, 32'(SEL_KP_IM));
    write_chan(ch, REG_KI_RE, 32'(SEL_KI_RE));
    write_chan(ch, REG_KI_IM, 32'(SEL_KI_IM));
    write_chan(ch, REG_AP_KP_AMP, 32'(SEL_AP_KP_AMP));
    write_chan(ch, REG_AP_KP_PHASE, 32'(SEL_AP_KP_AMP));
    write_chan(ch, REG_AP_KI_AMP, 32'(SEL_AP_KI_AMP));
    write_chan(ch, REG_AP_KI_PHASE, 32'(SEL_AP_KI_AMP));
    write_chan(ch, REG_INT_LIMIT, SEL_INT_LIMIT);
    write_chan(ch, REG_OUT_LIMIT, SEL_OUT_LIMIT);
    write_chan(ch, REG_CAV_TAP + 10'h00, 32'(LOOP_TAP_RE_0));
    write_chan(ch, REG_CAV_TAP + 10'h04, 32'(LOOP_TAP_IM_0));
    write_chan(ch, REG_CAV_TAP + 10'h08, 32'(LOOP_TAP_RE_1));
    write_chan(ch, REG_CAV_TAP + 10'h0C, 32'(LOOP_TAP_IM_1));
    write_chan(ch, REG_CAV_TAP + 10'h10, 32'(LOOP_TAP_RE_2));
    write_chan(ch, REG_CAV_TAP + 10'h14, 32'(LOOP_TAP_IM_2));
    write_chan(ch, REG_SEL_PHASE, SEL_PHASE_WORD);
    write_chan(ch, REG_SEL_DELAY, SEL_DELAY_TABLE[row]);
    write_chan(ch, REG_SEL_MIN_AMP, SEL_MIN_AMP_WORD);
    write_chan(ch, REG_SEL_AVG_LOG2, avg_log2);
  endtask

  // Field of the bench envelope in detector units, as the detector reads it at the carrier
  function automatic real sel_field(input int unsigned ch, input longint k);
    return 4.0 * CORDIC_GAIN * env_amp_all[ch][k];
  endfunction

  function automatic real sel_freq_tolerance(input real model);
    return max_real(0.01 * abs_real(model), SEL_FREQ_TEN_HZ);
  endfunction

  task automatic read_sel_freq(input int unsigned ch, output real freq, output bit valid);
    logic [31:0] value;
    read_chan(ch, REG_SEL_FREQ, value);
    freq = real'($signed(value));
    read_chan(ch, REG_CH_STATE, value);
    valid = value[CH_STATE_SEL_VALID];
  endtask

  function automatic real freq_khz(input real freq);
    return freq * 20.0e6 / 4294967296.0 / 1000.0;
  endfunction

  // SEL LATENCY
  // The cavity input is a carrier tone, and a phase step lands on the last clock of one
  // frame per channel. The drive amplitude sits at OUT_LIMIT and the delay term is zero,
  // so the first DAC word that differs from a pass without the step follows the phase path.
  localparam real SEL_LATENCY_TONE = 8000.0;
  localparam longint SEL_LATENCY_FRAME = 150;

  function automatic longint sel_step_edge(input int pass, input int unsigned ch);
    if (pass == 1) return 4 * (SEL_LATENCY_FRAME + ch) + 3;
    return 4 * (SEL_LATENCY_FRAME + 11 + 3 * ch) + 3;
  endfunction

  task automatic sel_latency_pass(input int pass);
    longint edges[NUM_CHANNELS];
    apply_reset(4);
    plant_reset();
    plant_on = 1'b1;
    drive_gain = 0.0;
    for (int i = 0; i < NUM_INPUTS; i++) adc[i].noise_lsb = 0.0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      pickup_tone[ch] = SEL_LATENCY_TONE;
      dac_log[ch].delete();
    end
    start_synth(HOLD_IQ_FREQ_WORD);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      write_chan(ch, REG_CH_CTRL, 32'(MODE_SEL));
      write_chan(ch, REG_SP_AMP, 32'd100000);
      write_chan(ch, REG_AP_KP_AMP, 32'd1024);
      write_chan(ch, REG_OUT_LIMIT, 32'd20000);
      write_chan(ch, REG_SEL_MIN_AMP, 32'd1000);
    end
    commit_and_wait(commit_all_channels(), 40);
    record_dac = 1'b1;

    // The tone jumps by a twelfth of a turn at the first sample of the step clock.
    for (int ch = 0; ch < NUM_CHANNELS; ch++) edges[ch] = sel_step_edge(pass, ch);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (pass == 0) break;
      wait_clock(edges[ch] - 1);
      @(posedge clk);
      #1;
      pickup_tone_hz[ch] = SAMPLE_RATE / (12.0 * real'(2 * (edges[ch] - 1)));
    end
    wait_clock(sel_step_edge(2, NUM_CHANNELS - 1) + 110);
    record_dac = 1'b0;
  endtask

  task automatic test_sel_latency();
    sample_pair_t quiet[NUM_CHANNELS][longint];
    int latency;
    int expected;
    int first;
    longint step_edge;
    string out_file;
    int fd;

    // A failed run leaves no figure behind for the tests that take it.
    if ($value$plusargs("sel_latency_out=%s", out_file)) begin
      fd = $fopen(out_file, "w");
      $fclose(fd);
    end
    sel_latency_pass(0);
    quiet = dac_log;
    latency = -1;
    for (int pass = 1; pass <= 2; pass++) begin
      sel_latency_pass(pass);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        step_edge = sel_step_edge(pass, ch);
        first = -1;
        for (longint load_edge = step_edge - 40; load_edge <= step_edge + 100; load_edge++) begin
          if (!quiet[ch].exists(load_edge) || !dac_log[ch].exists(load_edge)) begin
            check(1'b0, $sformatf("no DAC record at edge %0d", load_edge));
            break;
          end
          if (dac_log[ch][load_edge] !== quiet[ch][load_edge]) begin
            first = int'(load_edge - step_edge);
            break;
          end
        end
        check(quiet[ch][step_edge] !== '0, $sformatf("channel %0d drives the cavity in SEL before the step", ch));
        check(first > 0, $sformatf("pass %0d channel %0d: DAC changed %0d clocks from the step edge %0d",
                                   pass, ch, first, step_edge));
        if (latency < 0) latency = first;
        check(first == latency, $sformatf("pass %0d channel %0d (frame %0d): SEL latency %0d, first figure %0d",
                                          pass, ch, (step_edge - 3) / 4, first, latency));
      end
    end
    note($sformatf("SEL latency %0d clocks", latency));
    check(latency > 0 && latency <= SEL_LATENCY_LIMIT,
          $sformatf("SEL latency %0d within %0d clocks", latency, SEL_LATENCY_LIMIT));
    if ($value$plusargs("expect_latency_sel=%d", expected)) begin
      check(latency == expected, $sformatf("SEL latency %0d, other build %0d", latency, expected));
    end
    if (out_file != "" && error_count == 0) begin
      fd = $fopen(out_file, "w");
      $fdisplay(fd, "%0d", latency);
      $fclose(fd);
    end
  endtask

  // START FROM ZERO FIELD
  // SEL on the even channels and I/Q mode on the odd ones, every cavity 40 half-bandwidths
  // off the channel frequency with the same drive limit.
  task automatic test_sel_start(input real sign);
    int row;
    longint reach;
    longint model_reach;
    real peak;
    real fall;
    real end_field;
    real model_field;
    real freq;
    bit valid;
    bit has_iq;

    row = sel_loop_row();
    model_reach = (sign > 0.0) ? SEL_START_UP_REACH_TABLE[row] : SEL_START_DOWN_REACH_TABLE[row];
    model_field = (sign > 0.0) ? SEL_START_UP_FIELD_TABLE[row] : SEL_START_DOWN_FIELD_TABLE[row];
    plant_on = 1'b1;
    record_all_envelopes = 1'b1;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) sel_loop_plant(ch, sign * SEL_START_DETUNE_HZ);
    start_synth(HOLD_IQ_FREQ_WORD);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      sel_loop_bank(ch, (ch % 2 == 0) ? MODE_SEL : MODE_IQ, SEL_START_AVG_LOG2, row);
    end
    commit_at(commit_all_channels(), SEL_LOOP_START_CLOCK);
    wait_clock(SEL_START_CLOCKS + 4);
    record_all_envelopes = 1'b0;

    has_iq = 1'b0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (ch % 2 == 0) begin
        reach = -1;
        end_field = 0.0;
        peak = 0.0;
        fall = 0.0;
        for (longint k = SEL_LOOP_START_CLOCK + 3; k < SEL_START_CLOCKS; k += 4) begin
          if (reach < 0 && sel_field(ch, k) > 0.9 * SEL_SP_AMP) reach = k;
          if (reach < 0) begin
            peak = max_real(peak, sel_field(ch, k));
            fall = max_real(fall, peak - sel_field(ch, k));
          end
          if (k >= SEL_START_CLOCKS - 256) end_field += sel_field(ch, k) / 64.0;
        end
        read_sel_freq(ch, freq, valid);
        note($sformatf("channel %0d SEL: 90%% of SP_AMP at clock %0d, model %0d, limit %0d; end field %.1f, model %.1f; SEL_FREQ %.3f kHz",
                       ch, reach, model_reach,
                       SEL_LOOP_START_CLOCK + longint'(1.1 * real'(model_reach - SEL_LOOP_START_CLOCK)),
                       end_field, model_field, freq_khz(freq)));
        check(reach > 0, $sformatf("channel %0d SEL field reaches 90%% of SP_AMP", ch));
        // The model's field rises without a dip from the first live frame to 90%.
        check(fall < 0.01 * SEL_SP_AMP,
              $sformatf("channel %0d SEL field falls by %.1f on its way up", ch, fall));
        check(real'(reach - SEL_LOOP_START_CLOCK) <= 1.1 * real'(model_reach - SEL_LOOP_START_CLOCK),
              $sformatf("channel %0d SEL start no later than the model plus 10%%", ch));
        check(abs_real(end_field - model_field) < 0.01 * model_field,
              $sformatf("channel %0d SEL field within 1%% of the model at the end", ch));
        check(valid, $sformatf("channel %0d frequency estimate valid", ch));
      end else begin
        has_iq = 1'b1;
        peak = 0.0;
        for (longint k = 3; k < SEL_START_CLOCKS; k += 4) peak = max_real(peak, sel_field(ch, k));
        note($sformatf("channel %0d I/Q: peak field %.1f, %.1f%% of SP_AMP, model %.1f", ch, peak,
                       100.0 * peak / SEL_SP_AMP, SEL_START_IQ_PEAK));
        check(peak < 0.1 * SEL_SP_AMP, $sformatf("channel %0d I/Q field stays below 10%% of SP_AMP", ch));
      end
    end
    check(has_iq, "an I/Q channel runs beside SEL");
  endtask

  // AMPLITUDE ERROR
  // A beam at the channel frequency disturbs a cavity oscillating 10 half-bandwidths above it.
  task automatic test_sel_error();
    int row;
    real mean;
    real rms;
    real low;
    real high;
    int frames;

    row = sel_loop_row();
    low = 0.9 * SEL_ERROR_RMS_LOW_TABLE[row];
    high = 1.1 * SEL_ERROR_RMS_HIGH_TABLE[row];
    plant_on = 1'b1;
    record_all_envelopes = 1'b1;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      sel_loop_plant(ch, SEL_ERROR_DETUNE_HZ);
      beam_clock[ch] = SEL_ERROR_BEAM_CLOCK;
      beam_amp[ch] = SEL_ERROR_BEAM_AMP;
      beam_phase[ch] = 0.0;
    end
    start_synth(HOLD_IQ_FREQ_WORD);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) sel_loop_bank(ch, MODE_SEL, SEL_ERROR_AVG_LOG2, row);
    commit_at(commit_all_channels(), SEL_LOOP_START_CLOCK);
    wait_clock(SEL_ERROR_END + 4);
    record_all_envelopes = 1'b0;

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      mean = 0.0;
      frames = 0;
      for (longint k = SEL_ERROR_START + 3; k < SEL_ERROR_END; k += 4) begin
        mean += sel_field(ch, k);
        frames++;
      end
      mean /= real'(frames);
      rms = 0.0;
      for (longint k = SEL_ERROR_START + 3; k < SEL_ERROR_END; k += 4) begin
        rms += (sel_field(ch, k) - mean) ** 2;
      end
      rms = $sqrt(rms / real'(frames));
      note($sformatf("channel %0d: field %.1f (model %.1f), rms amplitude error %.1f in [%.1f, %.1f]", ch,
                     mean, SEL_ERROR_FIELD_TABLE[row], rms, low, high));
      check(frames == (SEL_ERROR_END - SEL_ERROR_START) / 4, "error window frame count");
      check(abs_real(mean - SEL_ERROR_FIELD_TABLE[row]) < 0.01 * SEL_ERROR_FIELD_TABLE[row],
            $sformatf("channel %0d SEL field within 1%% of the model", ch));
      check(rms >= low && rms <= high,
            $sformatf("channel %0d SEL amplitude error within 10%% of the model", ch));
    end
  endtask

  // FREQUENCY ESTIMATE OVER +/-1 MHz
  // Each channel starts with short windows, then takes a 1,024-frame window.
  task automatic test_sel_freq();
    int row;
    int index;
    real freq;
    real model;
    bit valid;

    row = sel_loop_row();
    for (int first = 0; first < SEL_FREQ_CASES; first += NUM_CHANNELS) begin
      if (first > 0) begin
        apply_reset(4);
        plant_reset();
      end
      plant_on = 1'b1;
      for (int ch = 0; ch < NUM_CHANNELS && first + ch < SEL_FREQ_CASES; ch++) begin
        sel_loop_plant(ch, SEL_FREQ_DETUNE_HZ[first+ch]);
      end
      start_synth(HOLD_IQ_FREQ_WORD);
      for (int ch = 0; ch < NUM_CHANNELS && first + ch < SEL_FREQ_CASES; ch++) begin
        sel_loop_bank(ch, MODE_SEL, SEL_FREQ_START_AVG_LOG2, row);
      end
      commit_at(commit_all_channels(), SEL_LOOP_START_CLOCK);
      wait_clock(SEL_FREQ_SWITCH_CLOCK - 200);
      for (int ch = 0; ch < NUM_CHANNELS && first + ch < SEL_FREQ_CASES; ch++) begin
        write_chan(ch, REG_SEL_AVG_LOG2, SEL_FREQ_AVG_LOG2);
      end
      commit_at(commit_all_channels(), SEL_FREQ_SWITCH_CLOCK);
      wait_clock(SEL_FREQ_READ_CLOCK);
      for (int ch = 0; ch < NUM_CHANNELS && first + ch < SEL_FREQ_CASES; ch++) begin
        index = first + ch;
        model = SEL_FREQ_MODEL_TABLE[row][index];
        read_sel_freq(ch, freq, valid);
        note($sformatf("resonance %.0f kHz on channel %0d: SEL_FREQ %0.0f (%.3f kHz), model oscillation %.0f (%.3f kHz), tolerance %.0f",
                       SEL_FREQ_DETUNE_HZ[index] / 1000.0, ch, freq, freq_khz(freq), model, freq_khz(model),
                       sel_freq_tolerance(model)));
        check(valid, $sformatf("channel %0d SEL_FREQ valid", ch));
        check(abs_real(freq - model) <= sel_freq_tolerance(model),
              $sformatf("channel %0d SEL_FREQ within 1%% or 10 Hz of the model at %.0f kHz", ch,
                        SEL_FREQ_DETUNE_HZ[index] / 1000.0));
      end
    end
  endtask

  // DETUNING STEP OF 20 HALF-BANDWIDTHS
  // SEL_FREQ is read half a window after the last window before the step and after each of
  // the next three, so the fourth read shows the second window that lies wholly after it.
  task automatic test_sel_detune_step();
    int row;
    real freq[NUM_CHANNELS][4];
    bit valid;
    real settled;
    real dip;
    real end_field;
    real model_depth;
    longint end_clock;
    longint read_clock;

    row = sel_loop_row();
    end_clock = SEL_STEP_CLOCK + 4 * 4 * (1 << SEL_STEP_AVG_LOG2);
    plant_on = 1'b1;
    record_all_envelopes = 1'b1;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      sel_loop_plant(ch, SEL_STEP_DETUNE_HZ);
      detune_clock[ch] = SEL_STEP_CLOCK;
      detune_hz[ch] = SEL_STEP_DETUNE_HZ + SEL_STEP_HZ;
    end
    start_synth(HOLD_IQ_FREQ_WORD);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) sel_loop_bank(ch, MODE_SEL, SEL_STEP_AVG_LOG2, row);
    commit_at(commit_all_channels(), SEL_LOOP_START_CLOCK);
    for (int read = 0; read < 4; read++) begin
      read_clock = SEL_STEP_READ_TABLE[row][read];
      wait_clock(read_clock);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        read_sel_freq(ch, freq[ch][read], valid);
        check(valid, $sformatf("channel %0d SEL_FREQ valid at clock %0d", ch, read_clock));
      end
    end
    wait_clock(end_clock + 4);
    record_all_envelopes = 1'b0;

    model_depth = SEL_STEP_SETTLED_TABLE[row] - SEL_STEP_DIP_TABLE[row];
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      note($sformatf("channel %0d SEL_FREQ %.3f, %.3f, %.3f, %.3f kHz; model %.3f, %.3f, %.3f, %.3f kHz, settling on %.3f kHz",
                     ch, freq_khz(freq[ch][0]), freq_khz(freq[ch][1]), freq_khz(freq[ch][2]), freq_khz(freq[ch][3]),
                     freq_khz(SEL_STEP_VALUE_TABLE[row][0]), freq_khz(SEL_STEP_VALUE_TABLE[row][1]),
                     freq_khz(SEL_STEP_VALUE_TABLE[row][2]), freq_khz(SEL_STEP_VALUE_TABLE[row][3]),
                     freq_khz(SEL_STEP_FINAL_TABLE[row])));
      check(abs_real(freq[ch][0] - SEL_STEP_VALUE_TABLE[row][0]) <= sel_freq_tolerance(SEL_STEP_VALUE_TABLE[row][0]),
            $sformatf("channel %0d estimate before the step within 1%% of the model", ch));
      check(abs_real(freq[ch][3] - SEL_STEP_FINAL_TABLE[row]) <= sel_freq_tolerance(SEL_STEP_FINAL_TABLE[row]),
            $sformatf("channel %0d estimate settled on the new resonance within two windows", ch));

      settled = 0.0;
      for (longint k = SEL_STEP_SETTLED_START + 3; k < SEL_STEP_SETTLED_END; k += 4) begin
        settled += sel_field(ch, k) / real'((SEL_STEP_SETTLED_END - SEL_STEP_SETTLED_START) / 4);
      end
      dip = settled;
      for (longint k = SEL_STEP_CLOCK + 3; k < SEL_STEP_READ_TABLE[row][3]; k += 4) dip = min_real(dip, sel_field(ch, k));
      end_field = 0.0;
      for (longint k = end_clock - 256 + 3; k < end_clock; k += 4) end_field += sel_field(ch, k) / 64.0;
      note($sformatf("channel %0d field %.1f before the step (model %.1f), lowest %.1f after it (model %.1f), %.1f at the end (model %.1f)",
                     ch, settled, SEL_STEP_SETTLED_TABLE[row], dip, SEL_STEP_DIP_TABLE[row], end_field,
                     SEL_STEP_END_FIELD_TABLE[row]));
      check(abs_real(settled - SEL_STEP_SETTLED_TABLE[row]) < 0.01 * SEL_STEP_SETTLED_TABLE[row],
            $sformatf("channel %0d field before the step within 1%% of the model", ch));
      check(abs_real((settled - dip) - model_depth) <= 0.1 * model_depth + 0.005 * SEL_SP_AMP,
            $sformatf("channel %0d field dip after the step within 10%% of the model's", ch));
      check(abs_real(end_field - SEL_STEP_END_FIELD_TABLE[row]) < 0.01 * SEL_STEP_END_FIELD_TABLE[row],
            $sformatf("channel %0d field after the step within 1%% of the model", ch));
    end
  endtask
