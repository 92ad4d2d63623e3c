// Vector-sum tests, loop group

`include "vsum_expect.svh"

  // CLOCK BUDGETS
  localparam longint VSUM_LAT_STEP_EDGE = 4 * 150 + 3;
  localparam int VSUM_LAT_PASSES = 10;

  function automatic bit vs_loop_budget(input string name, output longint budget);
    case (name)
      "vs-latency":  budget = VSUM_LAT_PASSES * (VSUM_LAT_STEP_EDGE + 130) + 1000;
      "vs-loop":     budget = VSUM_LOOP_CLOCKS + 1300 * NUM_CHANNELS + 1000;
      "vs-detector": budget = VSUM_DET_ROUNDS * (300 + 60 * NUM_CHANNELS) + 80 * NUM_CHANNELS + 1500;
      "vs-shift":    budget = VSUM_SHIFT_CASES[NUM_CHANNELS == 6] * 260 + 1500;
      "vs-ff":       budget = VSUM_FF_END_CLOCK + 2 * VSUM_FF_LENGTH * 20 + 1500;
      default: begin
        budget = 0;
        return 1'b0;
      end
    endcase
    return 1'b1;
  endfunction

  task automatic run_vs_loop_test(input string name, output bit known);
    known = 1'b1;
    case (name)
      "vs-latency":  test_vs_latency();
      "vs-loop":     test_vs_loop();
      "vs-detector": test_vs_detector();
      "vs-shift":    test_vs_shift();
      "vs-ff":       test_vs_ff();
      default:       known = 1'b0;
    endcase
  endtask

  // GROUP SET-UP
  bit            vsum_monitor_on;
  bit            vsum_follower[NUM_CHANNELS];
  int unsigned   vsum_follower_words;  // nonzero DAC words of followers
  real           vsum_env_re[NUM_CHANNELS][longint];
  real           vsum_env_im[NUM_CHANNELS][longint];
  ub_beam_pulses vsum_beam;
  real           vsum_beam_scale[NUM_CHANNELS];

  function automatic logic [31:0] vsum_ctrl_word(input int leader, input int shift);
    return (32'(leader) << VS_LEADER_LSB) | (32'(shift) << VS_SHIFT_LSB);
  endfunction

  function automatic int vsum_groups();
    return NUM_CHANNELS / VSUM_MEMBERS;
  endfunction

  function automatic logic [31:0] vsum_group_banks(input int groups);
    logic [31:0] banks;
    banks = '0;
    for (int g = 0; g < groups; g++) begin
      for (int j = 0; j < VSUM_MEMBERS; j++) banks[COMMIT_CHAN_BIT+VSUM_GROUP_CHANNEL[g][j]] = 1'b1;
    end
    return banks;
  endfunction

  task automatic vsum_plant_group(input int g);
    int ch;
    for (int j = 0; j < VSUM_MEMBERS; j++) begin
      ch = VSUM_GROUP_CHANNEL[g][j];
      drive_source[ch] = VSUM_GROUP_LEADER[g];
      drive_split[ch] = VSUM_SPLIT[g][j];
      pickup_gain[ch] = VSUM_PICKUP_GAIN[g][j];
      pickup_rot_deg[ch] = VSUM_PICKUP_ROT_DEG[g][j];
      cavity[ch].set_detune(VSUM_DETUNE_HZ[g][j]);
      vsum_follower[ch] = ch != VSUM_GROUP_LEADER[g];
    end
  endtask

  task automatic vsum_write_group(input int g);
    int leader;
    int ch;
    leader = VSUM_GROUP_LEADER[g];
    write_chan(leader, REG_SP_AMP, VSUM_SP_AMP[g]);
    write_chan(leader, REG_SP_PHASE, VSUM_SP_PHASE[g]);
    write_chan(leader, REG_KP_RE, 32'(VSUM_KP_RE[g]));
    write_chan(leader, REG_KP_IM, 32'(VSUM_KP_IM[g]));
    write_chan(leader, REG_KI_RE, 32'(VSUM_KI_RE[g]));
    write_chan(leader, REG_KI_IM, 32'(VSUM_KI_IM[g]));
    for (int j = 0; j < VSUM_MEMBERS; j++) begin
      ch = VSUM_GROUP_CHANNEL[g][j];
      for (int t = 0; t < 6; t++) write_chan(ch, REG_CAV_TAP + 10'(4 * t), 32'(VSUM_TAP[g][j][t]));
      write_chan(ch, REG_VS_CTRL, vsum_ctrl_word(leader, ch == leader ? VSUM_GROUP_SHIFT[g] : 0));
    end
  endtask

  task automatic vsum_expect_role(input int ch, input vs_role_e role, input string what);
    logic [31:0] value;
    read_chan(ch, REG_CH_STATE, value);
    check(value[CH_STATE_ROLE_LSB+:CH_STATE_ROLE_W] == role,
          $sformatf("%s: channel %0d role %0d, expected %0d", what, ch, value[CH_STATE_ROLE_LSB+:CH_STATE_ROLE_W], role));
  endtask

  // Reads a plusarg that must hold a number
  function automatic int vsum_number_arg(input string name, input bit required, output bit found);
    string text;
    found = 1'b0;
    if (!$value$plusargs({name, "=%s"}, text)) begin
      if (required) $fatal(1, "no +%s given", name);
      return 0;
    end
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] < "0" || text[i] > "9") $fatal(1, "+%s=%s is not a number", name, text);
    end
    if (text.len() == 0) $fatal(1, "+%s is empty", name);
    found = 1'b1;
    return text.atoi();
  endfunction

  // FIELD RECORD
  // Runs after every rising edge. The plant of clock k reads the beam at its falling
  // edge, and the envelope of frame m (sample 8m + 7) is complete by clock 4m + 4.
  task automatic vsum_monitor();
    longint k;
    real re;
    real im;
    forever begin
      @(posedge clk);
      #1;
      if (!vsum_monitor_on || !rst_n) continue;
      k = clock_count;
      if (vsum_beam != null) begin
        for (int ch = 0; ch < NUM_CHANNELS; ch++) beam_amp[ch] = vsum_beam_scale[ch] * vsum_beam.level(k);
      end
      if ((k - 1) % 4 == 3) begin
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          cavity[ch].envelope(2 * (k - 1) + 1, re, im);
          vsum_env_re[ch][(k-4)/4] = re;
          vsum_env_im[ch][(k-4)/4] = im;
        end
      end
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (vsum_follower[ch] && dac_data[ch] !== '0) vsum_follower_words++;
      end
    end
  endtask

  task automatic vsum_start_monitor();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      vsum_env_re[ch].delete();
      vsum_env_im[ch].delete();
    end
    vsum_follower_words = 0;
    vsum_monitor_on = 1'b1;
    fork
      vsum_monitor();
    join_none
  endtask

  // Sum of the group's fields in frame m
  function automatic bit vsum_sum_field(input int g, input longint m, output real re, output real im);
    int ch;
    re = 0.0;
    im = 0.0;
    for (int j = 0; j < VSUM_MEMBERS; j++) begin
      ch = VSUM_GROUP_CHANNEL[g][j];
      if (!vsum_env_re[ch].exists(m)) return 1'b0;
      re += vsum_env_re[ch][m];
      im += vsum_env_im[ch][m];
    end
    return 1'b1;
  endfunction

  // Mean of the sum over the frames whose last sample lies in [start, stop)
  function automatic void vsum_sum_mean(input int g, input longint start, input longint stop, output real re,
                                        output real im);
    real sum_re;
    real sum_im;
    real x;
    real y;
    int frames;
    sum_re = 0.0;
    sum_im = 0.0;
    frames = 0;
    for (longint m = (start + 3) / 4; 4 * m + 3 < stop; m++) begin
      if (4 * m + 3 < start) continue;
      if (!vsum_sum_field(g, m, x, y)) begin
        check(1'b0, $sformatf("group %0d: no field record of frame %0d", g, m));
        continue;
      end
      sum_re += x;
      sum_im += y;
      frames++;
    end
    re = frames > 0 ? sum_re / real'(frames) : 0.0;
    im = frames > 0 ? sum_im / real'(frames) : 0.0;
  endfunction

  function automatic real vsum_phase_deg(input logic [31:0] value);
    return phase18_to_deg(real'(value[17:0]));
  endfunction

  // CAPTURE RECORD
  // With a post count of 0 the buffer freezes at the trigger clock T, whose write is
  // the last. A source that writes frame m at edge 4m + lag has then written frame
  // floor((T - lag) / 4) last, at CAPTURE_POINTER.
  longint vsum_capture_last[NUM_CHANNELS];
  int     vsum_capture_pointer[NUM_CHANNELS];

  task automatic vsum_capture_freeze(input int ch, input int lag);
    logic [31:0] value;
    longint done;
    timed_write(chan_addr(ch, REG_CAPTURE_CMD), 32'h1 << CAPTURE_CMD_TRIGGER, done);
    vsum_capture_last[ch] = (done + 1 - lag) / 4;
    read_chan(ch, REG_CH_STATE, value);
    check(value[CH_STATE_CAPTURE_FROZEN], $sformatf("channel %0d capture frozen after its trigger", ch));
    read_chan(ch, REG_CAPTURE_POINTER, value);
    vsum_capture_pointer[ch] = int'(value[11:0]);
  endtask

  task automatic vsum_capture_word(input int ch, input longint m, output logic [31:0] word);
    bit err;
    longint back;
    back = vsum_capture_last[ch] - m;
    if (back < 0 || back >= CAPTURE_DEPTH) begin
      check(1'b0, $sformatf("channel %0d frame %0d is not in the frozen buffer (last %0d)", ch, m, vsum_capture_last[ch]));
      word = '0;
      return;
    end
    apb.read(window_addr(ch, int'((longint'(vsum_capture_pointer[ch]) - back) & (CAPTURE_DEPTH - 1))), word, err);
    if (err || apb.last_wait_states != CAPTURE_WAIT_STATES) begin
      check(1'b0, $sformatf("channel %0d window read: error %0b, %0d wait states", ch, err, apb.last_wait_states));
    end
  endtask

  // The word holds bits 17:2 of each component, so its centre is 1.5 LSB above four times it.
  function automatic void vsum_word_iq(input logic [31:0] word, output real i, output real q);
    i = 4.0 * real'($signed(word[15:0])) + 1.5;
    q = 4.0 * real'($signed(word[31:16])) + 1.5;
  endfunction

  // LATENCY IN AND OUT OF A GROUP
  // Channel 0 leads channel 1 and channel 2 stands alone. The large build adds
  // channel 5 leading channels 3 and 4. A pass either steps the phase of the carrier
  // tone on every leader's and standalone channel's own input, or the amplitude of
  // the tone on one follower of each group, at the last sample of one frame.
  localparam int VSUM_LAT_LEADER [6] = '{0, 0, 2, 5, 5, 5};
  localparam int VSUM_LAT_SHIFT [6] = '{1, 0, 0, 0, 0, 2};
  localparam bit VSUM_LAT_STEPPED [6] = '{0, 1, 0, 1, 0, 0};  // followers whose amplitude steps
  localparam real VSUM_LAT_TONE = 8000.0;
  localparam real VSUM_LAT_TONE_STEP = 20000.0;

  typedef enum int {VSUM_STEP_NONE, VSUM_STEP_OWN, VSUM_STEP_FOLLOWER} vsum_step_e;

  typedef struct {
    string what;
    int    clocks;
  } vsum_figure_t;

  function automatic bit vsum_lat_leads(input int ch);
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      if (k != ch && VSUM_LAT_LEADER[k] == ch) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Figures per mode: every leader and standalone channel, and every stepped follower
  function automatic int vsum_lat_figures();
    int count;
    count = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) count += (VSUM_LAT_LEADER[ch] == ch) + VSUM_LAT_STEPPED[ch];
    return count;
  endfunction

  task automatic vsum_latency_pass(input loop_mode_e mode, input bit clamped, input vsum_step_e step);
    logic [31:0] banks;
    apply_reset(4);
    plant_reset();
    plant_on = 1'b1;
    drive_gain = 0.0;
    for (int i = 0; i < NUM_INPUTS; i++) adc[i].noise_lsb = 0.0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      pickup_tone[ch] = VSUM_LAT_TONE;
      dac_log[ch].delete();
    end
    start_synth(HOLD_IQ_FREQ_WORD);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      write_chan(ch, REG_CH_CTRL, 32'(mode));
      write_chan(ch, REG_VS_CTRL, vsum_ctrl_word(VSUM_LAT_LEADER[ch], VSUM_LAT_SHIFT[ch]));
      if (mode == MODE_IQ) begin
        write_chan(ch, REG_KP_RE, 32'd1024);
      end else begin
        write_chan(ch, REG_SP_AMP, 32'd100000);
        write_chan(ch, REG_AP_KP_AMP, 32'd1024);
        write_chan(ch, REG_AP_KP_PHASE, 32'd1024);
        write_chan(ch, REG_SEL_MIN_AMP, 32'd1000);
        if (clamped) write_chan(ch, REG_OUT_LIMIT, 32'd20000);
      end
    end
    banks = commit_all_channels();
    commit_and_wait(banks, 40);
    record_dac = 1'b1;

    check(clock_count < VSUM_LAT_STEP_EDGE - 60, $sformatf("set-up ran until clock %0d", clock_count));
    wait_clock(VSUM_LAT_STEP_EDGE - 1);
    @(posedge clk);
    #1;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (step == VSUM_STEP_OWN && VSUM_LAT_LEADER[ch] == ch) begin
        pickup_tone_hz[ch] = SAMPLE_RATE / (12.0 * real'(2 * (VSUM_LAT_STEP_EDGE - 1)));
      end
      if (step == VSUM_STEP_FOLLOWER && VSUM_LAT_STEPPED[ch]) pickup_tone[ch] = VSUM_LAT_TONE_STEP;
    end
    wait_clock(VSUM_LAT_STEP_EDGE + 110);
    record_dac = 1'b0;
  endtask

  // First DAC word of channel ch that differs from the pass without a step, counted from the step edge
  function automatic int vsum_first_change(input int ch, ref sample_pair_t quiet[NUM_CHANNELS][longint]);
    for (longint e = VSUM_LAT_STEP_EDGE - 40; e <= VSUM_LAT_STEP_EDGE + 105; e++) begin
      if (!quiet[ch].exists(e) || !dac_log[ch].exists(e)) return -2;
      if (dac_log[ch][e] !== quiet[ch][e]) return int'(e - VSUM_LAT_STEP_EDGE);
    end
    return -1;
  endfunction

  // Measures one mode: a pass without a step, then one for each kind of step. The
  // figure of every stepped channel is added to figures.
  task automatic vsum_latency_mode(input loop_mode_e mode, input bit clamped, input vsum_step_e steps[$],
                                   input string name, inout vsum_figure_t figures[$]);
    sample_pair_t quiet[NUM_CHANNELS][longint];
    bit moved[NUM_CHANNELS];
    int first;
    int leader;
    string what;

    vsum_latency_pass(mode, clamped, VSUM_STEP_NONE);
    quiet = dac_log;
    foreach (steps[s]) begin
      vsum_latency_pass(mode, clamped, steps[s]);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) moved[ch] = 1'b0;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        leader = VSUM_LAT_LEADER[ch];
        if (steps[s] == VSUM_STEP_OWN && leader == ch) begin
          what = $sformatf("%s, %s channel %0d own input", name, vsum_lat_leads(ch) ? "leader" : "standalone", ch);
        end else if (steps[s] == VSUM_STEP_FOLLOWER && VSUM_LAT_STEPPED[ch]) begin
          what = $sformatf("%s, follower %0d input to leader %0d", name, ch, leader);
        end else begin
          continue;
        end
        moved[leader] = 1'b1;
        first = vsum_first_change(leader, quiet);
        check(first > 0, $sformatf("%s: DAC of channel %0d changed %0d clocks from the step edge", what, leader, first));
        figures.push_back('{what, first});
      end

      // Followers stay silent, and a channel whose group saw no step keeps every word.
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (VSUM_LAT_LEADER[ch] != ch) begin
          for (longint e = VSUM_LAT_STEP_EDGE - 40; e <= VSUM_LAT_STEP_EDGE + 105; e++) begin
            if (dac_log[ch].exists(e) && dac_log[ch][e] !== '0) begin
              check(1'b0, $sformatf("%s: follower %0d DAC word %h at edge %0d", name, ch, dac_log[ch][e], e));
              break;
            end
          end
        end else if (!moved[ch]) begin
          check(vsum_first_change(ch, quiet) == -1, $sformatf("%s: channel %0d DAC moved without a step in its group",
                                                              name, ch));
        end
      end
    end
  endtask

  task automatic test_vs_latency();
    vsum_figure_t figures[3][$];
    int latency[3];
    int expected[3];
    int limit[3];
    string mode_name[3];
    string out_file;
    string arg[3];
    vsum_step_e both[$];
    vsum_step_e own[$];
    vsum_step_e follower[$];
    bit found;
    int other;
    int fd;

    // A failed run leaves no figures behind for the tests that take them.
    if ($value$plusargs("vs_latency_out=%s", out_file)) begin
      fd = $fopen(out_file, "w");
      $fclose(fd);
    end
    both = '{VSUM_STEP_OWN, VSUM_STEP_FOLLOWER};
    own = '{VSUM_STEP_OWN};
    follower = '{VSUM_STEP_FOLLOWER};
    mode_name = '{"I/Q", "A/P", "SEL"};
    expected = '{VSUM_LATENCY_IQ, VSUM_LATENCY_AP, VSUM_LATENCY_SEL};
    limit = '{LATENCY_IQ_LIMIT, LATENCY_AP_LIMIT, LATENCY_AP_LIMIT};
    arg = '{"expect_latency_iq", "expect_latency_ap", "expect_latency_sel"};

    vsum_latency_mode(MODE_IQ, 1'b0, both, "I/Q", figures[0]);
    vsum_latency_mode(MODE_AP, 1'b0, both, "A/P", figures[1]);
    // The SEL phase path is seen with the drive amplitude held at OUT_LIMIT, and the
    // amplitude path from a follower with the amplitude free.
    vsum_latency_mode(MODE_SEL, 1'b1, own, "SEL phase", figures[2]);
    vsum_latency_mode(MODE_SEL, 1'b0, follower, "SEL amplitude", figures[2]);

    for (int k = 0; k < 3; k++) begin
      latency[k] = -1;
      for (int n = 0; n < figures[k].size(); n++) begin
        note($sformatf("%s: %0d clocks", figures[k][n].what, figures[k][n].clocks));
        if (latency[k] < 0) latency[k] = figures[k][n].clocks;
        check(figures[k][n].clocks == latency[k], $sformatf("%s: %0d clocks, other configurations %0d",
                                                            figures[k][n].what, figures[k][n].clocks, latency[k]));
      end
      check(figures[k].size() == vsum_lat_figures(), $sformatf("%s: %0d figures, %0d expected", mode_name[k],
                                                               figures[k].size(), vsum_lat_figures()));
      note($sformatf("%s latency %0d clocks in and out of groups, limit %0d, model %0d", mode_name[k], latency[k],
                     limit[k], expected[k]));
      check(latency[k] > 0 && latency[k] <= limit[k], $sformatf("%s latency %0d within %0d", mode_name[k], latency[k],
                                                                limit[k]));
      check(latency[k] == expected[k], $sformatf("%s latency %0d, %0d from the trigger and capture timing",
                                                 mode_name[k], latency[k], expected[k]));
      other = vsum_number_arg(arg[k], 1'b0, found);
      if (found) check(latency[k] == other, $sformatf("%s latency %0d, small build %0d", mode_name[k], latency[k], other));
    end
    if (out_file != "" && error_count == 0) begin
      fd = $fopen(out_file, "w");
      $fdisplay(fd, "%0d %0d %0d", latency[0], latency[1], latency[2]);
      $fclose(fd);
    end
  endtask

  // CLOSED LOOP OF A GROUP
  // Readback means of each member's own amplitude and phase, and of the sum, per window
  real vsum_read_re[NUM_CHANNELS][3];
  real vsum_read_im[NUM_CHANNELS][3];
  real vsum_sum_re[NUM_CHANNELS][3];
  real vsum_sum_im[NUM_CHANNELS][3];

  // A detector output read in clock c is that of a frame whose last sample came some
  // 31 clocks before, so the reads of a window are taken that much later.
  task automatic vsum_read_window(input int w, input int groups);
    logic [31:0] amp;
    logic [31:0] phase;
    int ch;
    int reads;
    real angle;
    for (ch = 0; ch < NUM_CHANNELS; ch++) begin
      vsum_read_re[ch][w] = 0.0;
      vsum_read_im[ch][w] = 0.0;
      vsum_sum_re[ch][w] = 0.0;
      vsum_sum_im[ch][w] = 0.0;
    end
    wait_clock(VSUM_WINDOW_START[w] + 32);
    reads = 0;
    while (clock_count + 4 * VSUM_MEMBERS * groups < VSUM_WINDOW_END[w] + 31) begin
      for (int g = 0; g < groups; g++) begin
        for (int j = 0; j < VSUM_MEMBERS; j++) begin
          ch = VSUM_GROUP_CHANNEL[g][j];
          read_chan(ch, REG_CAV_AMP, amp);
          read_chan(ch, REG_CAV_PHASE, phase);
          angle = 2.0 * PI * real'(phase[17:0]) / 262144.0;
          vsum_read_re[ch][w] += real'(amp[17:0]) * $cos(angle);
          vsum_read_im[ch][w] += real'(amp[17:0]) * $sin(angle);
          if (reads % 2 == 0) begin
            read_chan(ch, REG_VS_AMP, amp);
            read_chan(ch, REG_VS_PHASE, phase);
            angle = 2.0 * PI * real'(phase[17:0]) / 262144.0;
            vsum_sum_re[ch][w] += real'(amp[17:0]) * $cos(angle);
            vsum_sum_im[ch][w] += real'(amp[17:0]) * $sin(angle);
          end
        end
      end
      reads++;
    end
    check(reads >= 4, $sformatf("window %0d: %0d rounds of reads", w, reads));
    for (ch = 0; ch < NUM_CHANNELS; ch++) begin
      vsum_read_re[ch][w] /= real'(reads);
      vsum_read_im[ch][w] /= real'(reads);
      vsum_sum_re[ch][w] /= real'((reads + 1) / 2);
      vsum_sum_im[ch][w] /= real'((reads + 1) / 2);
    end
  endtask

  // Amplitude and phase against the model, each within the tolerance in amplitude units
  function automatic void vsum_check_polar(input string what, input real re, input real im, input real model_amp,
                                           input real model_phase_deg, input real tolerance);
    real amp;
    real phase;
    amp = hypot(re, im);
    phase = $atan2(im, re) * 180.0 / PI;
    check(abs_real(amp - model_amp) <= tolerance,
          $sformatf("%s: amplitude %.1f, model %.1f, tolerance %.1f", what, amp, model_amp, tolerance));
    check(abs_real(wrap_deg(phase - model_phase_deg)) * PI / 180.0 * model_amp <= tolerance,
          $sformatf("%s: phase %.3f deg, model %.3f deg, tolerance %.3f deg", what, phase, model_phase_deg,
                    tolerance / model_amp * 180.0 / PI));
  endfunction

  task automatic test_vs_loop();
    int groups;
    int row;
    int latency;
    int ch;
    bit found;
    logic [31:0] banks;
    logic [31:0] word;
    real ref_re;
    real ref_im;
    real re;
    real im;
    real dev;
    real sum_sq;
    real rms;
    real peak;
    real tolerance;
    real model;
    real cap_re[3];
    real cap_im[3];
    real z_re[longint];
    real z_im[longint];
    int frames;
    longint first;

    latency = vsum_number_arg("latency_iq", 1'b1, found);
    if (latency < VSUM_TABLE_FIRST || latency > VSUM_TABLE_LAST) begin
      $fatal(1, "I/Q latency %0d lies outside the model's table of %0d to %0d clocks", latency, VSUM_TABLE_FIRST,
             VSUM_TABLE_LAST);
    end
    row = latency - VSUM_TABLE_FIRST;
    groups = vsum_groups();
    note($sformatf("%0d group(s), model rows at the measured I/Q latency of %0d clocks", groups, latency));

    // Plant: every member on its leader's DAC, beam in some members, one detuning step per group
    plant_on = 1'b1;
    ref_start = VSUM_REF_START;
    ref_end = VSUM_REF_END;
    err_start = -1;
    err_end = -1;
    beam_phase_rel_deg = VSUM_BEAM_PHASE_DEG;
    for (int g = 0; g < groups; g++) begin
      vsum_plant_group(g);
      for (int j = 0; j < VSUM_MEMBERS; j++) begin
        ch = VSUM_GROUP_CHANNEL[g][j];
        beam_clock[ch] = VSUM_BEAM_CLOCK;
        beam_amp[ch] = VSUM_BEAM_AMP[g][j];
        if (j == VSUM_DETUNE_MEMBER[g]) begin
          detune_clock[ch] = VSUM_DETUNE_CLOCK;
          detune_hz[ch] = VSUM_DETUNE_STEP_HZ[g];
        end
      end
    end
    vsum_start_monitor();

    start_synth(HOLD_IQ_FREQ_WORD);
    for (int g = 0; g < groups; g++) vsum_write_group(g);
    banks = vsum_group_banks(groups);
    commit_at(banks, VSUM_LOOP_START);
    wait_commit_landed(banks, 40);
    for (int g = 0; g < groups; g++) begin
      for (int j = 0; j < VSUM_MEMBERS; j++) begin
        ch = VSUM_GROUP_CHANNEL[g][j];
        vsum_expect_role(ch, ch == VSUM_GROUP_LEADER[g] ? VS_LEADER : VS_FOLLOWER, "group formed");
      end
    end

    for (int w = 0; w < 3; w++) vsum_read_window(w, groups);
    wait_clock(VSUM_LOOP_CLOCKS);

    // SUM
    for (int g = 0; g < groups; g++) begin
      vsum_sum_mean(g, VSUM_REF_START, VSUM_REF_END, ref_re, ref_im);
      sum_sq = 0.0;
      peak = 0.0;
      frames = 0;
      for (longint m = VSUM_ERR_START / 4; 4 * m + 3 < VSUM_ERR_END; m++) begin
        if (4 * m + 3 < VSUM_ERR_START) continue;
        if (!vsum_sum_field(g, m, re, im)) begin
          check(1'b0, $sformatf("group %0d: no field record of frame %0d", g, m));
          continue;
        end
        dev = hypot(re - ref_re, im - ref_im);
        sum_sq += dev * dev;
        peak = max_real(peak, dev);
        frames++;
      end
      rms = $sqrt(sum_sq / real'(frames));
      note($sformatf("group %0d: sum field %.1f (model %.1f), rms error %.1f (model %.1f), peak %.1f (model %.1f)", g,
                     hypot(ref_re, ref_im), VSUM_SUM_FIELD[g], rms, VSUM_RMS_TABLE[g][row], peak, VSUM_PEAK_TABLE[g][row]));
      check(frames == (VSUM_ERR_END - VSUM_ERR_START) / 4, $sformatf("group %0d error window frames", g));
      check(abs_real(hypot(ref_re, ref_im) - VSUM_SUM_FIELD[g]) <= 0.01 * VSUM_SUM_FIELD[g],
            $sformatf("group %0d settled sum within 1%% of the model", g));
      check(abs_real(rms - VSUM_RMS_TABLE[g][row]) <= 0.1 * VSUM_RMS_TABLE[g][row],
            $sformatf("group %0d closed-loop rms error of the sum within 10%% of the model", g));
      check(abs_real(peak - VSUM_PEAK_TABLE[g][row]) <= 0.1 * VSUM_PEAK_TABLE[g][row],
            $sformatf("group %0d closed-loop peak error of the sum within 10%% of the model", g));
      for (int j = 0; j < VSUM_MEMBERS; j++) begin
        ch = VSUM_GROUP_CHANNEL[g][j];
        for (int w = 0; w < 3; w++) begin
          vsum_check_polar($sformatf("group %0d channel %0d VS_AMP and VS_PHASE in window %0d", g, ch, w),
                                     vsum_sum_re[ch][w], vsum_sum_im[ch][w], VSUM_SUM_AMP[g][row][w], VSUM_SUM_PHASE_DEG[g][row][w],
                         0.005 * VSUM_SP_AMP[g]);
        end
      end
    end

    // MEMBERS, READ BACK
    for (int g = 0; g < groups; g++) begin
      for (int j = 0; j < VSUM_MEMBERS; j++) begin
        ch = VSUM_GROUP_CHANNEL[g][j];
        tolerance = 0.1 * min_real(VSUM_MEMBER_DEVIATION[g][row][j][0], VSUM_MEMBER_DEVIATION[g][row][j][1]);
        for (int w = 0; w < 3; w++) begin
          note($sformatf("channel %0d window %0d: read back %.1f at %.3f deg, model %.1f at %.3f deg", ch, w,
                         hypot(vsum_read_re[ch][w], vsum_read_im[ch][w]),
                         $atan2(vsum_read_im[ch][w], vsum_read_re[ch][w]) * 180.0 / PI,
                         VSUM_MEMBER_AMP[g][row][j][w], VSUM_MEMBER_PHASE_DEG[g][row][j][w]));
          vsum_check_polar($sformatf("channel %0d read back in window %0d", ch, w), vsum_read_re[ch][w], vsum_read_im[ch][w],
                                     VSUM_MEMBER_AMP[g][row][j][w], VSUM_MEMBER_PHASE_DEG[g][row][j][w], tolerance);
        end
        for (int s = 0; s < 2; s++) begin
          dev = hypot(vsum_read_re[ch][s+1] - vsum_read_re[ch][0], vsum_read_im[ch][s+1] - vsum_read_im[ch][0]);
          model = VSUM_MEMBER_DEVIATION[g][row][j][s];
          check(abs_real(dev - model) <= 0.1 * model,
                $sformatf("channel %0d read-back deviation after step %0d: %.1f, model %.1f", ch, s, dev, model));
        end
      end
    end

    // MEMBERS, CAPTURED
    for (int g = 0; g < groups; g++) begin
      for (int j = 0; j < VSUM_MEMBERS; j++) vsum_capture_freeze(VSUM_GROUP_CHANNEL[g][j], 20);
    end
    for (int g = 0; g < groups; g++) begin
      for (int j = 0; j < VSUM_MEMBERS; j++) begin
        ch = VSUM_GROUP_CHANNEL[g][j];
        tolerance = 0.1 * min_real(VSUM_MEMBER_DEVIATION[g][row][j][0], VSUM_MEMBER_DEVIATION[g][row][j][1]);
        z_re.delete();
        z_im.delete();
        for (int w = 0; w < 3; w++) begin
          cap_re[w] = 0.0;
          cap_im[w] = 0.0;
          frames = 0;
          for (longint m = VSUM_WINDOW_START[w] / 4; 4 * m + 3 < VSUM_WINDOW_END[w]; m++) begin
            if (4 * m + 3 < VSUM_WINDOW_START[w]) continue;
            vsum_capture_word(ch, m, word);
            vsum_word_iq(word, re, im);
            cap_re[w] += re;
            cap_im[w] += im;
            frames++;
          end
          cap_re[w] *= CORDIC_GAIN / real'(frames);
          cap_im[w] *= CORDIC_GAIN / real'(frames);
          vsum_check_polar($sformatf("channel %0d captured in window %0d", ch, w), cap_re[w], cap_im[w],
                                     VSUM_MEMBER_AMP[g][row][j][w], VSUM_MEMBER_PHASE_DEG[g][row][j][w], tolerance);
        end
        for (int s = 0; s < 2; s++) begin
          dev = hypot(cap_re[s+1] - cap_re[0], cap_im[s+1] - cap_im[0]);
          model = VSUM_MEMBER_DEVIATION[g][row][j][s];
          check(abs_real(dev - model) <= 0.1 * model,
                $sformatf("channel %0d captured deviation after step %0d: %.1f, model %.1f", ch, s, dev, model));
          peak = 0.0;
          first = -1;
          for (longint m = VSUM_TRANSIENT_START[s] / 4; 4 * m + 3 < VSUM_TRANSIENT_END[s]; m++) begin
            if (4 * m + 3 < VSUM_TRANSIENT_START[s]) continue;
            vsum_capture_word(ch, m, word);
            vsum_word_iq(word, re, im);
            dev = hypot(re - cap_re[0] / CORDIC_GAIN, im - cap_im[0] / CORDIC_GAIN);
            if (dev > peak) begin
              peak = dev;
              first = m;
            end
          end
          model = VSUM_MEMBER_PEAK[g][row][j][s];
          note($sformatf("channel %0d after step %0d: captured peak deviation %.1f at frame %0d, model %.1f", ch, s,
                         peak, first, model));
          check(abs_real(peak - model) <= 0.1 * model,
                $sformatf("channel %0d captured transient after step %0d within 10%% of the model", ch, s));
        end
      end
    end
    check(vsum_follower_words == 0, $sformatf("%0d nonzero follower DAC words", vsum_follower_words));
    vsum_monitor_on = 1'b0;
  endtask

  // DETECTOR ON A FOLLOWER'S OWN STREAM
  // No synthesizer word is committed, so every channel phase rests at p a / q of a
  // turn. The leader's ratio differs from every follower's, so a follower that mixed
  // with its own carrier would read a phase far from the model. Every cavity input
  // holds a DC word, which makes each DDC output steady.
  localparam real VSUM_AMP_BOUND = 0.0002 * 131072.0;
  localparam real VSUM_PHASE_BOUND_DEG = 0.02;
  localparam real VSUM_WEAK_LIMIT = 0.1 * 131072.0 * CORDIC_GAIN;

  function automatic real vsum_phase_error(input logic [31:0] value, input real model);
    return abs_real(wrap_deg(phase18_to_deg(real'(value[17:0]) - model)));
  endfunction

  task automatic test_vs_detector();
    int b;
    int shift;
    int tolerance;
    int frames;
    logic [31:0] amp;
    logic [31:0] phase;
    logic [31:0] word;
    logic [31:0] banks;
    longint settled[VSUM_DET_ROUNDS];
    longint finished[VSUM_DET_ROUNDS];
    real amp_worst;
    real phase_worst;
    real bound;

    b = NUM_CHANNELS == 6;
    shift = VSUM_DET_SHIFT[b];
    plant_on = 1'b0;
    for (int i = 0; i < NUM_INPUTS; i++) begin
      adc_forced[i] = 1'b1;
      adc_force_word[i] = '0;
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) adc_force_word[2+2*ch] = {16'(VSUM_DET_FORWARD), 16'(VSUM_DET_FORWARD)};

    // Channel 0 leads every other channel and captures the sum, the followers their own cavity.
    write_chan(0, REG_RATIO, 32'(VSUM_DET_LEADER_RATIO));
    write_chan(0, REG_VS_CTRL, vsum_ctrl_word(0, shift));
    write_chan(0, REG_CAPTURE_CTRL, 32'(CAPTURE_SUM) << CAPTURE_SOURCE_LSB);
    for (int ch = 1; ch < NUM_CHANNELS; ch++) begin
      write_chan(ch, REG_RATIO, ratio_word(1, VSUM_DET_FOLLOWER_Q, 1 + ch % (VSUM_DET_FOLLOWER_Q - 1)));
      write_chan(ch, REG_VS_CTRL, vsum_ctrl_word(0, 0));
    end
    banks = commit_all_channels();
    commit_and_wait(banks, 400);
    vsum_expect_role(0, VS_LEADER, "detector group");
    for (int ch = 1; ch < NUM_CHANNELS; ch++) vsum_expect_role(ch, VS_FOLLOWER, "detector group");

    amp_worst = 0.0;
    phase_worst = 0.0;
    for (int r = 0; r < VSUM_DET_ROUNDS; r++) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        adc_force_word[1+2*ch] = {16'(VSUM_DET_INPUT[b][r][ch]), 16'(VSUM_DET_INPUT[b][r][ch])};
        for (int t = 0; t < 6; t++) write_chan(ch, REG_CAV_TAP + 10'(4 * t), 32'(VSUM_DET_TAP[b][r][ch][t]));
      end
      commit_and_wait(banks, 40);
      wait_clocks(80);
      settled[r] = clock_count;
      for (int rep = 0; rep < 3; rep++) begin
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          read_chan(ch, REG_CAV_AMP, amp);
          read_chan(ch, REG_CAV_PHASE, phase);
          amp_worst = max_real(amp_worst, abs_real(real'(amp[17:0]) - VSUM_DET_AMP[b][r][ch]));
          phase_worst = max_real(phase_worst, vsum_phase_error(phase, VSUM_DET_PHASE[b][r][ch]));
          check(abs_real(real'(amp[17:0]) - VSUM_DET_AMP[b][r][ch]) <= VSUM_AMP_BOUND,
                $sformatf("round %0d channel %0d CAV_AMP %0d, model %.1f", r, ch, amp[17:0], VSUM_DET_AMP[b][r][ch]));
          check(vsum_phase_error(phase, VSUM_DET_PHASE[b][r][ch]) <= VSUM_PHASE_BOUND_DEG,
                $sformatf("round %0d channel %0d CAV_PHASE %.4f deg, model %.4f deg", r, ch,
                          phase18_to_deg(real'(phase[17:0])), phase18_to_deg(VSUM_DET_PHASE[b][r][ch])));
        end

        // The sum carries the DDC rounding of every member, scaled by the shift.
        for (int ch = 0; ch < NUM_CHANNELS; ch += NUM_CHANNELS - 1) begin
          read_chan(ch, REG_VS_AMP, amp);
          read_chan(ch, REG_VS_PHASE, phase);
          bound = CORDIC_GAIN * 1.415 * (3.0 * real'(NUM_CHANNELS) / real'(1 << shift) + 1.0);
          check(abs_real(real'(amp[17:0]) - VSUM_DET_Y_AMP[b][r]) <= VSUM_AMP_BOUND + bound,
                $sformatf("round %0d channel %0d VS_AMP %0d, model %.1f", r, ch, amp[17:0], VSUM_DET_Y_AMP[b][r]));
          if (VSUM_DET_Y_AMP[b][r] >= VSUM_WEAK_LIMIT) begin
            check(vsum_phase_error(phase, VSUM_DET_Y_PHASE[b][r])
                  <= VSUM_PHASE_BOUND_DEG + bound / VSUM_DET_Y_AMP[b][r] * 180.0 / PI,
                  $sformatf("round %0d channel %0d VS_PHASE %.4f deg, model %.4f deg", r, ch,
                            phase18_to_deg(real'(phase[17:0])), phase18_to_deg(VSUM_DET_Y_PHASE[b][r])));
          end
        end
      end
      finished[r] = clock_count;
    end
    note($sformatf("worst own-stream error %.2f LSB (%.5f%% of full scale), %.5f deg", amp_worst,
                   100.0 * amp_worst / 131072.0, phase_worst));

    // Captured words of the steady frames of every round
    vsum_capture_freeze(0, 21);
    for (int ch = 1; ch < NUM_CHANNELS; ch++) vsum_capture_freeze(ch, 20);
    tolerance = (3 * NUM_CHANNELS + (1 << shift) - 1) / (1 << shift) + 1;
    for (int r = 0; r < VSUM_DET_ROUNDS; r++) begin
      frames = 0;
      for (longint m = (settled[r] - 19) / 4 + 1; 4 * m + 21 < finished[r] && frames < 4; m++) begin
        vsum_capture_word(0, m, word);
        check(capture_field_ok(word[15:0], VSUM_DET_Y_I[b][r], tolerance)
              && capture_field_ok(word[31:16], VSUM_DET_Y_Q[b][r], tolerance),
              $sformatf("round %0d frame %0d sum word I %0d Q %0d, model %0d %0d", r, m, $signed(word[15:0]),
                        $signed(word[31:16]), VSUM_DET_Y_I[b][r], VSUM_DET_Y_Q[b][r]));
        for (int ch = 1; ch < NUM_CHANNELS; ch++) begin
          vsum_capture_word(ch, m, word);
          check(capture_field_ok(word[15:0], VSUM_DET_Z_I[b][r][ch], CAPTURE_TOLERANCE)
                && capture_field_ok(word[31:16], VSUM_DET_Z_Q[b][r][ch], CAPTURE_TOLERANCE),
                $sformatf("round %0d frame %0d channel %0d word I %0d Q %0d, model %0d %0d", r, m, ch,
                          $signed(word[15:0]), $signed(word[31:16]), VSUM_DET_Z_I[b][r][ch], VSUM_DET_Z_Q[b][r][ch]));
        end
        frames++;
      end
      check(frames == 4, $sformatf("round %0d: %0d captured frames checked", r, frames));
    end
  endtask

  // SHIFT, ROUNDING AND SATURATION
  // Every member's cavity input holds the same DC word and its first tap drives each
  // component of its DDC output to a rail, or all taps are zero, so every DDC output
  // and the sum are exact. The channel phase stays at zero without a synthesizer word.
  task automatic test_vs_shift();
    int b;
    int cases;
    int leader;
    int shift;
    longint boundary;
    longint rose;
    longint settled[$];
    longint finished[$];
    logic [31:0] value;
    logic [31:0] amp;
    logic [31:0] phase;
    logic [31:0] word;
    logic [31:0] banks;
    logic [31:0] expected;
    real y_amp;
    real y_phase;
    int frames;

    b = NUM_CHANNELS == 6;
    cases = VSUM_SHIFT_CASES[b];
    leader = VSUM_SHIFT_LEADER;
    plant_on = 1'b0;
    for (int i = 0; i < NUM_INPUTS; i++) begin
      adc_forced[i] = 1'b1;
      adc_force_word[i] = '0;
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      adc_force_word[1+2*ch] = {16'(VSUM_SHIFT_INPUT), 16'(VSUM_SHIFT_INPUT)};
      for (int t = 0; t < 6; t++) write_chan(ch, REG_CAV_TAP + 10'(4 * t), 32'h0);
      write_chan(ch, REG_VS_CTRL, vsum_ctrl_word(leader, 0));
    end
    write_chan(leader, REG_CAPTURE_CTRL, 32'(CAPTURE_SUM) << CAPTURE_SOURCE_LSB);
    write_chan(0, REG_CAPTURE_CTRL, 32'(CAPTURE_SUM) << CAPTURE_SOURCE_LSB);
    apb.write_ok(chan_addr(leader, REG_CH_IRQ_ENABLE), 32'h1 << CH_STATUS_VS_OVERFLOW);
    banks = commit_all_channels();
    commit_and_wait(banks, 40);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      vsum_expect_role(ch, ch == leader ? VS_LEADER : VS_FOLLOWER, "shift group");
      apb.write_ok(chan_addr(ch, REG_CH_STATUS), 32'hFFF);
    end

    for (int c = 0; c < cases; c++) begin
      shift = VSUM_SHIFT_VALUE[b][c];
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        write_chan(ch, REG_CAV_TAP + 10'h00, 32'(VSUM_SHIFT_TAP[b][c][ch][0]));
        write_chan(ch, REG_CAV_TAP + 10'h04, 32'(VSUM_SHIFT_TAP[b][c][ch][1]));
        // A follower's own shift is not the group's.
        write_chan(ch, REG_VS_CTRL, vsum_ctrl_word(leader, ch == leader ? shift : 3 - shift));
      end
      boundary = ((clock_count + 30) / 16 + 1) * 16;
      if (VSUM_SHIFT_TIMED[b][c]) check(irq === 1'b0, $sformatf("case %0d: irq_o low before the overflow", c));
      commit_at(banks, boundary);

      // The new taps are first used by output 4j - 2 of the slot j that starts at the
      // boundary, and its overflow is flagged at the edge ending clock 4m + 20.
      if (VSUM_SHIFT_TIMED[b][c]) begin
        rose = -1;
        while (clock_count < boundary + 40) begin
          @(negedge clk);
          if (irq === 1'b1) begin
            rose = clock_count - 1;
            break;
          end
        end
        note($sformatf("case %0d: bank at clock %0d, irq_o rose at edge %0d", c, boundary, rose));
        check(rose == boundary + 12, $sformatf("case %0d: vs_overflow at edge %0d, expected %0d", c, rose,
                                               boundary + 12));
      end
      wait_clock(boundary + 60);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) apb.write_ok(chan_addr(ch, REG_CH_STATUS), 32'h1 << CH_STATUS_VS_OVERFLOW);
      settled.push_back(clock_count);
      wait_clocks(24);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        read_chan(ch, REG_CH_STATUS, value);
        check(value[CH_STATUS_VS_OVERFLOW] == (ch == leader && VSUM_SHIFT_OVERFLOW[b][c]),
              $sformatf("case %0d (shift %0d) channel %0d vs_overflow %0b", c, shift, ch, value[CH_STATUS_VS_OVERFLOW]));
      end
      check(irq === VSUM_SHIFT_OVERFLOW[b][c], $sformatf("case %0d: irq_o %b", c, irq));

      y_amp = CORDIC_GAIN * hypot(real'(VSUM_SHIFT_Y_I[b][c]), real'(VSUM_SHIFT_Y_Q[b][c]));
      y_phase = $atan2(real'(VSUM_SHIFT_Y_Q[b][c]), real'(VSUM_SHIFT_Y_I[b][c])) * 180.0 / PI;
      for (int ch = 0; ch < NUM_CHANNELS; ch += NUM_CHANNELS - 1) begin
        read_chan(ch, REG_VS_AMP, amp);
        read_chan(ch, REG_VS_PHASE, phase);
        check(abs_real(real'(amp[17:0]) - y_amp) <= VSUM_AMP_BOUND,
              $sformatf("case %0d channel %0d VS_AMP %0d, sum (%0d, %0d) gives %.1f", c, ch, amp[17:0],
                        VSUM_SHIFT_Y_I[b][c], VSUM_SHIFT_Y_Q[b][c], y_amp));
        if (y_amp >= VSUM_WEAK_LIMIT) begin
          check(abs_real(wrap_deg(vsum_phase_deg(phase) - y_phase)) <= VSUM_PHASE_BOUND_DEG,
                $sformatf("case %0d channel %0d VS_PHASE %.4f deg, sum gives %.4f deg", c, ch, vsum_phase_deg(phase),
                          y_phase));
        end
      end
      finished.push_back(clock_count);
    end

    // The sum source holds bits 17:2 of the exact sum.
    vsum_capture_freeze(leader, 21);
    vsum_capture_freeze(0, 21);
    for (int c = 0; c < cases; c++) begin
      expected = {16'(VSUM_SHIFT_Y_Q[b][c] >>> 2), 16'(VSUM_SHIFT_Y_I[b][c] >>> 2)};
      frames = 0;
      for (longint m = (settled[c] - 20) / 4 + 1; 4 * m + 21 < finished[c] && frames < 3; m++) begin
        for (int k = 0; k < 2; k++) begin
          vsum_capture_word(k == 0 ? leader : 0, m, word);
          check(word == expected, $sformatf("case %0d frame %0d channel %0d sum word %h, expected %h", c, m,
                                            k == 0 ? leader : 0, word, expected));
        end
        frames++;
      end
      check(frames == 3, $sformatf("case %0d: %0d captured frames checked", c, frames));
    end
  endtask

  // FEEDFORWARD ON A LEADER
  // Group 0 runs its I/Q loop at the hold test's gains, normalized by the group, and
  // every member is enabled for feedforward. The leader plays and learns, and the
  // followers refuse every trigger.
  function automatic void vsum_pulse_stats(input longint t, input real ref_re, input real ref_im, output real rms,
                                           output real peak_amp, output real peak_phase);
    longint first;
    longint last;
    real re;
    real im;
    real sum_sq;
    real ref_amp;
    int frames;
    first = t + VSUM_FF_BEAM_OFFSET;
    last = first + VSUM_FF_BEAM_WIDTH + VSUM_FF_WINDOW_POST;
    ref_amp = hypot(ref_re, ref_im);
    sum_sq = 0.0;
    frames = 0;
    peak_amp = 0.0;
    peak_phase = 0.0;
    for (longint k = first; k < last; k++) begin
      if (k % 4 != 3) continue;
      if (!vsum_sum_field(0, (k - 3) / 4, re, im)) begin
        check(1'b0, $sformatf("no field record at clock %0d", k));
        continue;
      end
      sum_sq += (re - ref_re) ** 2 + (im - ref_im) ** 2;
      frames++;
      peak_amp = max_real(peak_amp, abs_real(hypot(re, im) - ref_amp));
      peak_phase = max_real(peak_phase, abs_real($atan2(im * ref_re - re * ref_im, re * ref_re + im * ref_im)) * 180.0 / PI);
    end
    rms = frames > 0 ? $sqrt(sum_sq / real'(frames)) : 0.0;
  endfunction

  task automatic test_vs_ff();
    ff_bank_t bank;
    logic [31:0] banks;
    logic [31:0] value;
    int leader;
    int ch;
    int model_i[$];
    int model_q[$];
    int entries[$];
    int read_i[$];
    int read_q[$];
    real ref_re;
    real ref_im;
    real rms[VSUM_FF_PULSES];
    real peak_amp[VSUM_FF_PULSES];
    real peak_phase[VSUM_FF_PULSES];
    int last;

    leader = VSUM_GROUP_LEADER[0];
    plant_on = 1'b1;
    ref_start = VSUM_FF_REF_START;
    ref_end = VSUM_FF_REF_END;
    err_start = -1;
    err_end = -1;
    beam_phase_rel_deg = VSUM_FF_BEAM_PHASE_DEG;
    vsum_plant_group(0);
    for (int j = 0; j < VSUM_MEMBERS; j++) begin
      ch = VSUM_GROUP_CHANNEL[0][j];
      beam_clock[ch] = 0;
      beam_amp[ch] = 0.0;
      vsum_beam_scale[ch] = VSUM_FF_BEAM_AMP[j];
    end
    vsum_beam = new(1.0, VSUM_FF_BEAM_OFFSET, VSUM_FF_BEAM_WIDTH);
    vsum_start_monitor();

    start_synth(HOLD_IQ_FREQ_WORD);
    vsum_write_group(0);
    banks = vsum_group_banks(1);
    commit_at(banks, VSUM_LOOP_START);
    wait_commit_landed(banks, 40);
    bank = ff_bank_reset();
    bank.enable = 1'b1;
    bank.learn = 1'b1;
    bank.entry_log2 = 3'(VSUM_FF_ENTRY_LOG2);
    bank.length = 11'(VSUM_FF_LENGTH);
    bank.delay = 16'(VSUM_FF_DELAY);
    bank.advance = 6'(VSUM_FF_ADVANCE);
    bank.gain_re = 16'(VSUM_FF_GAIN_RE);
    bank.gain_im = 16'(VSUM_FF_GAIN_IM);
    bank.limit = 17'(VSUM_FF_LIMIT);
    ff_setup(banks >> COMMIT_CHAN_BIT, bank);
    for (int j = 0; j < VSUM_MEMBERS; j++) begin
      ch = VSUM_GROUP_CHANNEL[0][j];
      ff_wait_idle(ch, 4 * FF_CLEAR_FRAMES);
      apb.write_ok(chan_addr(ch, REG_CH_STATUS), 32'hFFF);
      vsum_expect_role(ch, ch == leader ? VS_LEADER : VS_FOLLOWER, "feedforward group");
    end

    // The first trigger: accepted by the leader, refused by every follower
    check(clock_count + 8 < VSUM_FF_EDGES[0], $sformatf("set-up ran into the first trigger at edge %0d", VSUM_FF_EDGES[0]));
    vsum_beam.add(VSUM_FF_EDGES[0] + FF_SYNC_TO_ACCEPT);
    ff_trigger_pulse(VSUM_FF_EDGES[0], 4);
    wait_clock(VSUM_FF_EDGES[0] + FF_SYNC_TO_ACCEPT + 4);
    for (int j = 0; j < VSUM_MEMBERS; j++) begin
      ch = VSUM_GROUP_CHANNEL[0][j];
      read_chan(ch, REG_FF_COUNT, value);
      check(value[FF_COUNT_PULSES_LSB+:16] == (ch == leader ? 16'd1 : 16'd0),
            $sformatf("channel %0d FF_COUNT %h after the first trigger", ch, value));
      read_chan(ch, REG_CH_STATUS, value);
      check(value[CH_STATUS_FF_REFUSED] == (ch != leader),
            $sformatf("channel %0d ff_refused %0b after the first trigger", ch, value[CH_STATUS_FF_REFUSED]));
    end
    for (int j = 1; j < VSUM_FF_PULSES; j++) begin
      vsum_beam.add(VSUM_FF_EDGES[j] + FF_SYNC_TO_ACCEPT);
      ff_trigger_pulse(VSUM_FF_EDGES[j], 4);
    end
    wait_clock(VSUM_FF_END_CLOCK);

    // Sum in the beam window of every pulse
    vsum_sum_mean(0, VSUM_FF_REF_START, VSUM_FF_REF_END, ref_re, ref_im);
    last = VSUM_FF_PULSES - 1;
    for (int j = 0; j < VSUM_FF_PULSES; j++) begin
      vsum_pulse_stats(VSUM_FF_EDGES[j] + FF_SYNC_TO_ACCEPT, ref_re, ref_im, rms[j], peak_amp[j], peak_phase[j]);
      check(abs_real(rms[j] - VSUM_FF_RMS[j]) <= VSUM_FF_RMS_TOLERANCE * max_real(VSUM_FF_RMS[j], VSUM_FF_FLOOR[j]),
            $sformatf("pulse %0d rms error of the sum %.1f, model %.1f, floor %.1f", j + 1, rms[j], VSUM_FF_RMS[j],
                      VSUM_FF_FLOOR[j]));
    end
    note($sformatf({"sum: rms %.0f, %.0f, %.0f, %.0f (model %.0f, %.0f), peak amplitude %.1f to %.1f, ",
                    "peak phase %.3f to %.3f deg"}, rms[0], rms[1], rms[10], rms[last], VSUM_FF_RMS[0], VSUM_FF_RMS[last],
                   peak_amp[0], peak_amp[last], peak_phase[0], peak_phase[last]));
    check(peak_amp[last] <= VSUM_FF_PEAK_RATIO * peak_amp[0],
          $sformatf("peak amplitude error of the sum %.2f of the first pulse's (model %.2f)", peak_amp[last] / peak_amp[0],
                    VSUM_FF_PEAK_AMP[last] / VSUM_FF_PEAK_AMP[0]));
    check(peak_phase[last] <= VSUM_FF_PEAK_RATIO * peak_phase[0],
          $sformatf("peak phase error of the sum %.2f of the first pulse's (model %.2f)", peak_phase[last] / peak_phase[0],
                    VSUM_FF_PEAK_PHASE[last] / VSUM_FF_PEAK_PHASE[0]));

    // Counts, refusals and the learned table
    ff_check_counts(leader, VSUM_FF_PULSES, VSUM_FF_PULSES, 1'b1, 1'((VSUM_FF_PULSES - 1) % 2));
    for (int j = 0; j < VSUM_MEMBERS; j++) begin
      ch = VSUM_GROUP_CHANNEL[0][j];
      if (ch == leader) continue;
      read_chan(ch, REG_FF_COUNT, value);
      check(value == 0, $sformatf("follower %0d FF_COUNT %h after %0d triggers", ch, value, VSUM_FF_PULSES));
      read_chan(ch, REG_CH_STATUS, value);
      check(value[CH_STATUS_FF_REFUSED] && !value[CH_STATUS_FF_LEARNED],
            $sformatf("follower %0d CH_STATUS %h", ch, value));
      read_chan(ch, REG_FF_STATE, value);
      check(value[FF_STATE_LSB+:FF_STATE_W] == FF_IDLE && !value[FF_STATE_PENDING],
            $sformatf("follower %0d FF_STATE %h", ch, value));
    end
    for (int k = 0; k < VSUM_FF_LENGTH; k++) begin
      model_i.push_back(VSUM_FF_TABLE_I[k]);
      model_q.push_back(VSUM_FF_TABLE_Q[k]);
      entries.push_back(k);
    end
    ff_check_table(leader, model_i, model_q, model_i, model_q, entries, VSUM_FF_RMS_TOLERANCE, "learned table on the leader",
                   read_i, read_q);
    check(vsum_follower_words == 0, $sformatf("%0d nonzero follower DAC words", vsum_follower_words));
    vsum_monitor_on = 1'b0;
  endtask
