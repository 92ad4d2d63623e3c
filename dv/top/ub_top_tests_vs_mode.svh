// Vector-sum tests, mode group

  // SEL IN A GROUP
  // The leader's pickup reads half the sum and is turned against it, so a loop
  // that took its amplitude or its phase setpoint from the own cavity would
  // double the field or step the drive at a handover.
  localparam real VS_OWN_GAIN = 0.5;
  localparam real VS_SEL_OWN_DEG = 30.0;
  localparam longint VS_SEL_START = 400;
  localparam longint VS_SEL_ENTRY_IQ = 5200;
  localparam longint VS_SEL_BUDGET = 34000;
  localparam int VS_SEL_RUN = 1000;           // entry span of the model's case
  localparam int VS_SEL_FAST_RAMP = 1024;     // offset step once the entry span is checked
  localparam int VS_SEL_SETTLE = 1500;
  localparam int VS_SEL_MOVE = 4096;          // setpoint move at a handover
  localparam int VS_SEL_LOCKED_SETTLE = 2800;
  localparam int VS_SEL_RESUME = 2400;        // SEL back on the resonance after the live test
  localparam real VS_SEL_TURN_TOLERANCE_DEG = 1.0;

  // RATIOS, DROPOUT AND TUNERS
  localparam real VS_RATIO_OWN_DEG = -20.0;
  localparam longint VS_RATIO_BUDGET = 22000;
  localparam int VS_RATIO_SETTLE = 2500;
  localparam int VS_ROT_STEP = 11930465;      // about a degree of base phase
  localparam int VS_ROT_COUNT = 30;
  localparam int VS_ROT_INTERVAL = 2;
  localparam real VS_JUMP_TOLERANCE_DEG = 3.0;
  localparam int VS_REF_CHANNEL = 2;          // standalone channel on constant drive
  localparam int VS_REF_SP_PHASE = 90000;
  localparam int VS_LEAVE_SP_PHASE = 40000;
  localparam int VS_DROP_KP = 512;
  localparam longint VS_DROP_LENGTH = 12000;  // 150 us
  localparam longint VS_DROP_BUDGET = 75000;
  localparam longint VS_TUNER_END = TUNER_ENABLE_CLOCK + 8000;
  localparam int VS_TUNER_AVG_LOG2 = 4;
  localparam real VS_TUNER_DEADBAND_DEG = 3.0;
  localparam int VS_TUNER_WIDTH = 3;
  localparam int VS_TUNER_INTERVAL = 200;
  localparam int VS_TUNER_MIN_AMP = 4000;
  localparam int VS_FIELD_FRAMES = 64;
  localparam int VS_READS = 8;

  function automatic bit vs_mode_budget(input string name, output longint budget);
    budget = 0;
    case (name)
      "vs-sel":     budget = VS_SEL_BUDGET;
      "vs-ratio":   budget = VS_RATIO_BUDGET;
      "vs-dropout": budget = VS_DROP_BUDGET;
      "vs-tuner":   budget = VS_TUNER_END + 1000;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic run_vs_mode_test(input string name, output bit known);
    known = 1'b1;
    case (name)
      "vs-sel":     test_vs_sel();
      "vs-ratio":   test_vs_ratio();
      "vs-dropout": test_vs_dropout();
      "vs-tuner":   test_vs_tuner();
      default:      known = 1'b0;
    endcase
  endtask

  // GROUPS
  int          vs_lead[NUM_CHANNELS];  // committed VS_LEADER, the own index unless a follower
  int          vs_leaders[$];
  bit          vs_watch;
  int unsigned vs_drive_words[NUM_CHANNELS];  // DAC words of a follower that were not zero
  longint      vs_drive_first[NUM_CHANNELS];

  function automatic void vs_clear_groups();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) vs_lead[ch] = ch;
    vs_leaders.delete();
  endfunction

  function automatic bit vs_follower(input int ch);
    return vs_lead[ch] != ch;
  endfunction

  function automatic bit vs_leader(input int ch);
    if (vs_follower(ch)) return 1'b0;
    for (int k = 0; k < NUM_CHANNELS; k++) if (k != ch && vs_lead[k] == ch) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit vs_member(input int ch);
    return vs_follower(ch) || vs_leader(ch);
  endfunction

  function automatic logic [1:0] vs_role(input int ch);
    if (vs_follower(ch)) return 2'(VS_FOLLOWER);
    if (vs_leader(ch)) return 2'(VS_LEADER);
    return 2'(VS_STANDALONE);
  endfunction

  function automatic logic [31:0] vs_leader_bits();
    logic [31:0] banks;
    banks = '0;
    foreach (vs_leaders[i]) banks[COMMIT_CHAN_BIT+vs_leaders[i]] = 1'b1;
    return banks;
  endfunction

  // Each follower's cavity takes the DAC of its leader.
  function automatic void vs_wire_plant();
    vs_leaders.delete();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      drive_source[ch] = vs_lead[ch];
      if (vs_leader(ch)) vs_leaders.push_back(ch);
    end
  endfunction

  // The leader's pickup reads own_gain of its field turned by own_deg, and the
  // followers share the rest, so the pickups of identical cavities add up to
  // exactly one field at zero phase.
  function automatic void vs_pickups(input int leader, input real own_gain, input real own_deg);
    real rest_re;
    real rest_im;
    int count;
    count = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) if (ch != leader && vs_lead[ch] == leader) count++;
    pickup_gain[leader] = own_gain;
    pickup_rot_deg[leader] = own_deg;
    rest_re = 1.0 - own_gain * $cos(own_deg * PI / 180.0);
    rest_im = -own_gain * $sin(own_deg * PI / 180.0);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (ch == leader || vs_lead[ch] != leader) continue;
      pickup_gain[ch] = hypot(rest_re, rest_im) / real'(count);
      pickup_rot_deg[ch] = $atan2(rest_im, rest_re) * 180.0 / PI;
    end
  endfunction

  task automatic vs_write_membership(input int shift);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      write_chan(ch, REG_VS_CTRL, (32'(vs_lead[ch]) << VS_LEADER_LSB) | (32'(shift) << VS_SHIFT_LSB));
    end
  endtask

  task automatic vs_expect_roles(input string what);
    logic [31:0] value;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      read_chan(ch, REG_CH_STATE, value);
      check(value[CH_STATE_ROLE_LSB +: CH_STATE_ROLE_W] == vs_role(ch),
            $sformatf("%s: channel %0d CH_STATE %h, role %0d expected", what, ch, value, vs_role(ch)));
    end
  endtask

  // FOLLOWER DAC
  always @(negedge clk) begin
    if (rst_n && vs_watch) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (vs_follower(ch) && dac_data[ch] !== '0) begin
          if (vs_drive_words[ch] == 0) vs_drive_first[ch] = clock_count;
          vs_drive_words[ch]++;
        end
      end
    end
  end

  function automatic void vs_watch_start();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      vs_drive_words[ch] = 0;
      vs_drive_first[ch] = -1;
    end
    vs_watch = 1'b1;
  endfunction

  function automatic void vs_watch_stop(input string what);
    vs_watch = 1'b0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (!vs_follower(ch)) continue;
      check(vs_drive_words[ch] == 0, $sformatf("%s: follower %0d DAC not zero in %0d clocks, first in clock %0d", what,
                                               ch, vs_drive_words[ch], vs_drive_first[ch]));
    end
  endfunction

  // PLANT FIELDS
  // Averages over frames, in detector units: the field of every cavity and its
  // phase against the bench carrier, the amplitude of the sum of the pickups
  // of each channel's group, and the phase of each pickup against that sum,
  // which is what CAV_PHASE - VS_PHASE reads.
  task automatic vs_plant_fields(input int frames, output real field[NUM_CHANNELS],
                                 output real angle_deg[NUM_CHANNELS], output real sum_amp[NUM_CHANNELS],
                                 output real sum_rel_deg[NUM_CHANNELS]);
    real re[NUM_CHANNELS];
    real im[NUM_CHANNELS];
    real pick_re[NUM_CHANNELS];
    real pick_im[NUM_CHANNELS];
    real total_re[NUM_CHANNELS];
    real total_im[NUM_CHANNELS];
    real angle_re[NUM_CHANNELS];
    real angle_im[NUM_CHANNELS];
    real rel_re[NUM_CHANNELS];
    real rel_im[NUM_CHANNELS];
    real rot;
    real c_re;
    real c_im;
    real size;
    int lead;
    int taken;

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      field[ch] = 0.0;
      sum_amp[ch] = 0.0;
      angle_re[ch] = 0.0;
      angle_im[ch] = 0.0;
      rel_re[ch] = 0.0;
      rel_im[ch] = 0.0;
    end
    taken = 0;
    while (taken < frames) begin
      @(negedge clk);
      #1;
      if (clock_count % 4 != 3) continue;
      taken++;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        cavity[ch].envelope(2 * clock_count + 1, re[ch], im[ch]);
        re[ch] *= 4.0 * CORDIC_GAIN;
        im[ch] *= 4.0 * CORDIC_GAIN;
        rot = pickup_rot_deg[ch] * PI / 180.0;
        pick_re[ch] = pickup_gain[ch] * (re[ch] * $cos(rot) - im[ch] * $sin(rot));
        pick_im[ch] = pickup_gain[ch] * (re[ch] * $sin(rot) + im[ch] * $cos(rot));
        total_re[ch] = 0.0;
        total_im[ch] = 0.0;
      end
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        total_re[vs_lead[ch]] += pick_re[ch];
        total_im[vs_lead[ch]] += pick_im[ch];
      end
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        lead = vs_lead[ch];
        size = hypot(re[ch], im[ch]);
        field[ch] += size / real'(frames);
        if (size > 0.0) begin
          angle_re[ch] += re[ch] / size;
          angle_im[ch] += im[ch] / size;
        end
        sum_amp[ch] += hypot(total_re[lead], total_im[lead]) / real'(frames);
        c_re = pick_re[ch] * total_re[lead] + pick_im[ch] * total_im[lead];
        c_im = pick_im[ch] * total_re[lead] - pick_re[ch] * total_im[lead];
        size = hypot(c_re, c_im);
        if (size > 0.0) begin
          rel_re[ch] += c_re / size;
          rel_im[ch] += c_im / size;
        end
      end
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      angle_deg[ch] = $atan2(angle_im[ch], angle_re[ch]) * 180.0 / PI;
      sum_rel_deg[ch] = $atan2(rel_im[ch], rel_re[ch]) * 180.0 / PI;
    end
  endtask

  // READBACKS
  function automatic real vs_phase_deg(input logic [31:0] value);
    return phase18_to_deg(real'(value[17:0]));
  endfunction

  // Own cavity and sum registers of one channel over back-to-back reads
  task automatic vs_readback(input int ch, input int reads, output real cav_amp, output real rel_deg,
                             output real vs_amp, output real vs_phase);
    logic [31:0] amp;
    logic [31:0] cav;
    logic [31:0] sum_amp;
    logic [31:0] sum_phase;
    real rel_re;
    real rel_im;
    real sum_re;
    real sum_im;
    real angle;
    cav_amp = 0.0;
    vs_amp = 0.0;
    rel_re = 0.0;
    rel_im = 0.0;
    sum_re = 0.0;
    sum_im = 0.0;
    for (int r = 0; r < reads; r++) begin
      read_chan(ch, REG_CAV_AMP, amp);
      read_chan(ch, REG_CAV_PHASE, cav);
      read_chan(ch, REG_VS_PHASE, sum_phase);
      read_chan(ch, REG_VS_AMP, sum_amp);
      cav_amp += real'(amp[17:0]) / real'(reads);
      vs_amp += real'(sum_amp[17:0]) / real'(reads);
      angle = (vs_phase_deg(cav) - vs_phase_deg(sum_phase)) * PI / 180.0;
      rel_re += $cos(angle);
      rel_im += $sin(angle);
      angle = vs_phase_deg(sum_phase) * PI / 180.0;
      sum_re += $cos(angle);
      sum_im += $sin(angle);
    end
    rel_deg = $atan2(rel_im, rel_re) * 180.0 / PI;
    vs_phase = $atan2(sum_im, sum_re) * 180.0 / PI;
  endtask

  // Every member's CAV_AMP, VS_AMP and CAV_PHASE - VS_PHASE against the plant
  task automatic vs_check_readbacks(input string what, input real amp_tolerance, input real phase_tolerance_deg);
    real field[NUM_CHANNELS];
    real angle[NUM_CHANNELS];
    real sum_amp[NUM_CHANNELS];
    real sum_rel[NUM_CHANNELS];
    real cav_amp;
    real rel;
    real vs_amp;
    real vs_phase;
    real own;
    vs_plant_fields(VS_FIELD_FRAMES, field, angle, sum_amp, sum_rel);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (!vs_member(ch)) continue;
      vs_readback(ch, VS_READS, cav_amp, rel, vs_amp, vs_phase);
      own = pickup_gain[ch] * field[ch];
      note($sformatf("%s: channel %0d CAV_AMP %.0f (pickup %.0f), VS_AMP %.0f (sum %.0f), CAV_PHASE - VS_PHASE %.2f deg (plant %.2f)",
                     what, ch, cav_amp, own, vs_amp, sum_amp[ch], rel, sum_rel[ch]));
      check(abs_real(cav_amp - own) <= amp_tolerance * own,
            $sformatf("%s: channel %0d CAV_AMP reads its own pickup", what, ch));
      check(abs_real(vs_amp - sum_amp[ch]) <= amp_tolerance * sum_amp[ch],
            $sformatf("%s: channel %0d VS_AMP reads the sum of its group", what, ch));
      check(abs_real(wrap_deg(rel - sum_rel[ch])) <= phase_tolerance_deg,
            $sformatf("%s: channel %0d CAV_PHASE against VS_PHASE as the pickup against the sum", what, ch));
    end
  endtask

  // Phase and amplitude of a follower's own cavity against its leader's own cavity
  task automatic vs_member_relation(input int ch, input int reads, output real rel_deg, output real ratio);
    logic [31:0] amp;
    logic [31:0] phase;
    logic [31:0] lead_amp;
    logic [31:0] lead_phase;
    real rel_re;
    real rel_im;
    real angle;
    rel_re = 0.0;
    rel_im = 0.0;
    ratio = 0.0;
    for (int r = 0; r < reads; r++) begin
      read_chan(ch, REG_CAV_PHASE, phase);
      read_chan(vs_lead[ch], REG_CAV_PHASE, lead_phase);
      read_chan(ch, REG_CAV_AMP, amp);
      read_chan(vs_lead[ch], REG_CAV_AMP, lead_amp);
      angle = (vs_phase_deg(phase) - vs_phase_deg(lead_phase)) * PI / 180.0;
      rel_re += $cos(angle);
      rel_im += $sin(angle);
      ratio += real'(amp[17:0]) / max_real(real'(lead_amp[17:0]), 1.0) / real'(reads);
    end
    rel_deg = $atan2(rel_im, rel_re) * 180.0 / PI;
  endtask

  // Identical cavities on one drive: the relation is that of the pickups alone.
  task automatic vs_member_check(input int ch, input real tolerance_deg, input string what);
    real rel;
    real ratio;
    real expected_deg;
    real expected_ratio;
    vs_member_relation(ch, VS_READS, rel, ratio);
    expected_deg = pickup_rot_deg[ch] - pickup_rot_deg[vs_lead[ch]];
    expected_ratio = pickup_gain[ch] / pickup_gain[vs_lead[ch]];
    note($sformatf("%s: follower %0d at %.2f deg and %.4f of its leader's cavity", what, ch, rel, ratio));
    check(abs_real(wrap_deg(rel - expected_deg)) <= tolerance_deg && abs_real(ratio - expected_ratio) <= 0.01 * expected_ratio,
          $sformatf("%s: follower %0d reads %.2f deg and %.4f of its leader's cavity, pickups give %.2f deg and %.4f",
                    what, ch, rel, ratio, expected_deg, expected_ratio));
  endtask

  // SEL ENTRY AND HANDOVER
  // The leaders' own pickups are turned by VS_SEL_OWN_DEG, so their SEL_PHASE
  // is turned back by as much, and the SEL loop is then the model's loop.
  task automatic vs_sel_groups();
    vs_clear_groups();
    vs_lead[1] = 0;
    vs_lead[2] = 0;
    if (NUM_CHANNELS > 3) vs_lead[3] = 5;
    vs_wire_plant();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (!vs_member(ch)) continue;
      sel_pull_channel(ch, MODE_IQ, SEL_PULL_ENTRY_IQ_DETUNE_HZ, SEL_PULL_ENTRY_SP_PHASE, SEL_PULL_ENTRY_RAMP);
    end
    foreach (vs_leaders[i]) begin
      vs_pickups(vs_leaders[i], VS_OWN_GAIN, VS_SEL_OWN_DEG);
      write_chan(vs_leaders[i], REG_SEL_PHASE, 32'(SEL_PULL_SEL_PHASE - phase_units(VS_SEL_OWN_DEG)) & 32'h3_FFFF);
    end
    vs_write_membership(0);
  endtask

  task automatic vs_sel_commit(input longint boundary);
    commit_at(vs_leader_bits(), boundary);
  endtask

  task automatic vs_sel_entry(input longint switch_clock, input bit from_ap);
    logic [31:0] value;
    longint at_edge;
    longint end_clock;
    real amp;
    real freq_hz;
    real drive;
    real term[NUM_CHANNELS];
    real bound;
    real jump;
    real settled;
    real drift;
    real model_drift;
    int leader;
    string what;

    what = from_ap ? "A/P to SEL" : "I/Q to SEL";
    model_drift = from_ap ? SEL_PULL_ENTRY_AP_DRIFT_DEG[0] : SEL_PULL_ENTRY_IQ_DRIFT_DEG[0];
    end_clock = switch_clock + VS_SEL_RUN;
    wait_clock(switch_clock - 300);
    clear_records();
    record_dac = 1'b1;
    foreach (vs_leaders[i]) begin
      write_chan(vs_leaders[i], REG_CH_CTRL, 32'(MODE_SEL));
      write_chan(vs_leaders[i], REG_RAMP_PHASE_STEP, 32'(SEL_PULL_ENTRY_RAMP));
      term[vs_leaders[i]] = 0.0;
    end

    // Bound from the sum the amplitude loop takes
    while (clock_count < switch_clock - 60) begin
      foreach (vs_leaders[i]) begin
        leader = vs_leaders[i];
        read_chan(leader, REG_VS_AMP, value);
        amp = real'(value[17:0]);
        read_chan(leader, REG_DRIVE_I, value);
        drive = sign18(value);
        read_chan(leader, REG_DRIVE_Q, value);
        drive = hypot(drive, sign18(value));
        sel_pull_read_freq(leader, freq_hz);
        term[leader] = max_real(term[leader], sel_pull_sel_term(amp, freq_hz, drive));
      end
    end
    vs_sel_commit(switch_clock);
    wait_clock(end_clock + 2);
    record_dac = 1'b0;

    foreach (vs_leaders[i]) begin
      leader = vs_leaders[i];
      bound = sel_pull_bound(term[leader]);
      settled = sel_pull_largest_step(leader, switch_clock - 250, switch_clock - 8, at_edge);
      jump = sel_pull_largest_step(leader, switch_clock - 8, switch_clock + SEL_PULL_SWITCH_SPAN, at_edge);
      note($sformatf("leader %0d %s: largest drive step %.1f at edge %0d, %.1f before, bound %.1f", leader, what,
                     jump, at_edge, settled, bound));
      check(jump <= bound, $sformatf("leader %0d: %s within the bumpless bound", leader, what));
      check(settled < 0.001 * SEL_PULL_FULL_SCALE, $sformatf("leader %0d: locked drive settled before %s", leader, what));
      drift = wrap_deg(sel_pull_drive_phase(leader, end_clock - 40, end_clock - 1)
                       - sel_pull_drive_phase(leader, switch_clock + SEL_PULL_DRIFT_FROM,
                                              switch_clock + SEL_PULL_DRIFT_FROM + 39));
      note($sformatf("leader %0d: drive phase moved %.2f deg in SEL, model %.2f deg", leader, drift, model_drift));
      check(drift * model_drift > 0.0 && abs_real(drift) >= 0.5 * abs_real(model_drift)
            && abs_real(drift) <= 1.5 * abs_real(model_drift),
            $sformatf("leader %0d: SEL turns the drive as the model after %s", leader, what));
      read_chan(leader, REG_CH_STATE, value);
      check({value[CH_STATE_MODE_HIGH], value[CH_STATE_MODE]} == 2'(MODE_SEL) && !value[CH_STATE_TRIPPED],
            $sformatf("leader %0d: CH_STATE %h shows SEL and no trip", leader, value));
    end

    // The offset then takes SEL_PHASE quickly, so the oscillation settles on the resonance.
    foreach (vs_leaders[i]) write_chan(vs_leaders[i], REG_RAMP_PHASE_STEP, 32'(VS_SEL_FAST_RAMP));
    vs_sel_commit(vs_boundary_after(40));
  endtask

  // SEL settled on the resonance: the sum at SP_AMP, so every member's field at
  // SP_AMP too, every tracker on the same oscillation, and the leader's drive
  // turning with it.
  task automatic vs_sel_running(input string what);
    logic [31:0] value;
    real field[NUM_CHANNELS];
    real angle[NUM_CHANNELS];
    real sum_amp[NUM_CHANNELS];
    real sum_rel[NUM_CHANNELS];
    real freq[NUM_CHANNELS];
    real hz;
    real tolerance;
    real resonance;
    real turn;
    real expected_turn;
    longint from_edge;
    int leader;

    vs_plant_fields(VS_FIELD_FRAMES, field, angle, sum_amp, sum_rel);
    foreach (vs_leaders[i]) begin
      leader = vs_leaders[i];
      note($sformatf("%s: leader %0d sum of the pickups %.0f, SP_AMP %0d", what, leader, sum_amp[leader],
                     SEL_PULL_SP_AMP));
      check(abs_real(sum_amp[leader] - real'(SEL_PULL_SP_AMP)) <= 0.02 * SEL_PULL_SP_AMP,
            $sformatf("%s: leader %0d holds the sum at SP_AMP", what, leader));
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (!vs_member(ch)) continue;
      note($sformatf("%s: channel %0d field %.0f", what, ch, field[ch]));
      check(abs_real(field[ch] - real'(SEL_PULL_SP_AMP)) <= 0.02 * SEL_PULL_SP_AMP,
            $sformatf("%s: channel %0d field at SP_AMP, as the sum of identical cavities gives", what, ch));
    end
    vs_check_readbacks(what, 0.02, 1.0);

    // Every tracker runs on its own cavity, so followers read the leader's oscillation.
    for (int ch = 0; ch < NUM_CHANNELS; ch++) freq[ch] = 0.0;
    repeat (8) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (!vs_member(ch)) continue;
        sel_pull_read_freq(ch, hz);
        freq[ch] += hz / 8.0;
      end
      wait_clocks(4 << SEL_PULL_AVG_LOG2);
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (!vs_member(ch)) continue;
      leader = vs_lead[ch];
      resonance = cavity[leader].detune_hz;
      tolerance = max_real(0.01 * abs_real(resonance), 10.0);
      if (ch == leader) begin
        tolerance += max_real(abs_real(SEL_PULL_MODEL_FREQ_OFFSET_HZ[0]), abs_real(SEL_PULL_MODEL_FREQ_OFFSET_HZ[1]));
        note($sformatf("%s: leader %0d SEL_FREQ %.1f Hz, resonance %.1f Hz", what, ch, freq[ch], resonance));
        check(abs_real(freq[ch] - resonance) <= tolerance,
              $sformatf("%s: leader %0d oscillates on the resonance", what, ch));
        read_chan(ch, REG_CH_STATE, value);
        check({value[CH_STATE_MODE_HIGH], value[CH_STATE_MODE]} == 2'(MODE_SEL) && value[CH_STATE_SEL_VALID]
              && value[CH_STATE_SEL_IN_WINDOW] && !value[CH_STATE_TRIPPED],
              $sformatf("%s: leader %0d CH_STATE %h shows SEL, a valid estimate in the window and no trip", what, ch,
                        value));
      end else begin
        note($sformatf("%s: follower %0d SEL_FREQ %.1f Hz, leader %.1f Hz", what, ch, freq[ch], freq[leader]));
        check(abs_real(freq[ch] - freq[leader]) <= tolerance,
              $sformatf("%s: follower %0d tracker follows its own cavity on the leader's oscillation", what, ch));
      end
    end

    // Drive phase turns at the oscillation offset
    clear_records();
    record_dac = 1'b1;
    from_edge = clock_count + 2;
    wait_clocks(444);
    record_dac = 1'b0;
    foreach (vs_leaders[i]) begin
      leader = vs_leaders[i];
      turn = wrap_deg(sel_pull_drive_phase(leader, from_edge + 400, from_edge + 439)
                      - sel_pull_drive_phase(leader, from_edge, from_edge + 39));
      expected_turn = wrap_deg(360.0 * freq[leader] * 400.0 * CLOCK_PERIOD_NS * 1.0e-9);
      note($sformatf("%s: leader %0d drive turned %.2f deg in 400 clocks, SEL_FREQ gives %.2f deg", what, leader, turn,
                     expected_turn));
      check(abs_real(wrap_deg(turn - expected_turn)) <= VS_SEL_TURN_TOLERANCE_DEG,
            $sformatf("%s: leader %0d drive follows the own cavity phase", what, leader));
    end
  endtask

  task automatic vs_sel_handover(input longint switch_clock, input bit to_ap, output int sp_phase[NUM_CHANNELS]);
    logic [31:0] value;
    longint low_clock[NUM_CHANNELS];
    longint high_clock[NUM_CHANNELS];
    longint at_edge;
    longint read_until;
    real freq_hz;
    real rotation[NUM_CHANNELS];
    real term[NUM_CHANNELS];
    real phase_read[NUM_CHANNELS];
    real amp;
    real bound;
    real jump;
    real settled;
    int ramp;
    int leader;
    string what;

    what = to_ap ? "SEL to A/P" : "SEL to I/Q";
    ramp = to_ap ? SEL_PULL_HO_AP_RAMP : SEL_PULL_HO_IQ_RAMP;
    foreach (vs_leaders[i]) begin
      leader = vs_leaders[i];
      sel_pull_wait_window(leader, leader, switch_clock - 320, low_clock, high_clock);
      check(high_clock[leader] >= 0, $sformatf("leader %0d: sel_in_window set before %s", leader, what));
    end
    wait_clock(switch_clock - 300);
    clear_records();
    record_dac = 1'b1;
    foreach (vs_leaders[i]) begin
      leader = vs_leaders[i];
      sel_pull_read_freq(leader, freq_hz);
      rotation[leader] = abs_real(freq_hz) / SEL_PULL_FRAME_RATE * 262144.0;
      term[leader] = 0.0;
    end

    // Bound from the sum that the locked loop regulates. The reads stop early
    // enough for the bank writes of every leader to complete before the commit.
    read_until = switch_clock - SEL_PULL_HO_READ_LEAD - 16 * vs_leaders.size();
    while (clock_count < read_until) begin
      foreach (vs_leaders[i]) begin
        leader = vs_leaders[i];
        read_chan(leader, REG_VS_AMP, value);
        amp = real'(value[17:0]);
        read_chan(leader, REG_VS_PHASE, value);
        phase_read[leader] = real'(value[17:0]);
        term[leader] = max_real(term[leader],
                                sel_pull_locked_term(to_ap, amp, real'(ramp) + SEL_PULL_LAG_FRAMES * rotation[leader]));
      end
    end
    foreach (vs_leaders[i]) begin
      leader = vs_leaders[i];
      sp_phase[leader] = (int'(phase_read[leader]) + VS_SEL_MOVE) & 32'h3_FFFF;
      write_chan(leader, REG_SP_PHASE, 32'(sp_phase[leader]));
      write_chan(leader, REG_RAMP_PHASE_STEP, 32'(ramp));
      write_chan(leader, REG_CH_CTRL, to_ap ? 32'(MODE_AP) : 32'(MODE_IQ));
    end
    check(clock_count < switch_clock - 6, $sformatf("%s: bank writes done in clock %0d", what, clock_count));
    vs_sel_commit(switch_clock);
    wait_clock(switch_clock + 300);
    record_dac = 1'b0;

    foreach (vs_leaders[i]) begin
      leader = vs_leaders[i];
      bound = sel_pull_bound(term[leader]);
      settled = sel_pull_largest_step(leader, switch_clock - 250, switch_clock - 8, at_edge);
      jump = sel_pull_largest_step(leader, switch_clock - 8, switch_clock + SEL_PULL_SWITCH_SPAN, at_edge);
      note($sformatf("leader %0d %s: largest drive step %.1f at edge %0d, %.1f before, bound %.1f", leader, what, jump,
                     at_edge, settled, bound));
      check(jump <= bound, $sformatf("leader %0d: %s within the bumpless bound", leader, what));
      check(settled < 0.001 * SEL_PULL_FULL_SCALE, $sformatf("leader %0d: SEL drive settled before %s", leader, what));
      read_chan(leader, REG_CH_STATE, value);
      check({value[CH_STATE_MODE_HIGH], value[CH_STATE_MODE]} == (to_ap ? 2'(MODE_AP) : 2'(MODE_IQ)),
            $sformatf("leader %0d: CH_STATE %h shows the locked mode", leader, value));
    end
  endtask

  // A locked loop holds the sum at the setpoint.
  task automatic vs_locked_running(input int sp_phase[NUM_CHANNELS], input string what);
    real field[NUM_CHANNELS];
    real angle[NUM_CHANNELS];
    real sum_amp[NUM_CHANNELS];
    real sum_rel[NUM_CHANNELS];
    real cav_amp;
    real rel;
    real vs_amp;
    real vs_phase;
    int leader;
    vs_plant_fields(VS_FIELD_FRAMES, field, angle, sum_amp, sum_rel);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (!vs_member(ch)) continue;
      check(abs_real(field[ch] - real'(SEL_PULL_SP_AMP)) <= 0.02 * SEL_PULL_SP_AMP,
            $sformatf("%s: channel %0d field %.0f at SP_AMP %0d", what, ch, field[ch], SEL_PULL_SP_AMP));
    end
    foreach (vs_leaders[i]) begin
      leader = vs_leaders[i];
      vs_readback(leader, VS_READS, cav_amp, rel, vs_amp, vs_phase);
      note($sformatf("%s: leader %0d VS_AMP %.0f, VS_PHASE %.2f deg, setpoint %.2f deg", what, leader, vs_amp,
                     vs_phase, phase18_to_deg(real'(sp_phase[leader]))));
      check(abs_real(vs_amp - real'(SEL_PULL_SP_AMP)) <= 0.01 * SEL_PULL_SP_AMP,
            $sformatf("%s: leader %0d VS_AMP at SP_AMP", what, leader));
      check(abs_real(wrap_deg(vs_phase - phase18_to_deg(real'(sp_phase[leader])))) <= 1.0,
            $sformatf("%s: leader %0d VS_PHASE at SP_PHASE", what, leader));
    end
    vs_check_readbacks(what, 0.02, 0.5);
  endtask

  // SEL_MIN_AMP between the leader's own pickup and the sum: no frame is
  // live, so the drive holds its phase and the tracker clears, while the
  // followers' trackers keep running.
  task automatic vs_sel_own_live(input longint boundary);
    logic [31:0] value;
    logic [31:0] own;
    logic [31:0] sum_amp;
    longint from_edge;
    real turn;
    int leader;
    int threshold;

    threshold = int'(1.5 * VS_OWN_GAIN * SEL_PULL_SP_AMP);
    foreach (vs_leaders[i]) write_chan(vs_leaders[i], REG_SEL_MIN_AMP, 32'(threshold));
    vs_sel_commit(boundary);
    wait_clock(boundary + 200);
    clear_records();
    record_dac = 1'b1;
    from_edge = clock_count + 2;
    wait_clocks(444);
    record_dac = 1'b0;
    foreach (vs_leaders[i]) begin
      leader = vs_leaders[i];
      read_chan(leader, REG_CAV_AMP, own);
      read_chan(leader, REG_VS_AMP, sum_amp);
      check(int'(own[17:0]) < threshold && int'(sum_amp[17:0]) > threshold,
            $sformatf("leader %0d: own cavity %0d below SEL_MIN_AMP %0d and sum %0d above", leader, own[17:0],
                      threshold, sum_amp[17:0]));
      turn = wrap_deg(sel_pull_drive_phase(leader, from_edge + 400, from_edge + 439)
                      - sel_pull_drive_phase(leader, from_edge, from_edge + 39));
      note($sformatf("leader %0d: drive turned %.3f deg in 400 clocks with the own cavity below SEL_MIN_AMP", leader,
                     turn));
      check(abs_real(turn) <= 0.2, $sformatf("leader %0d: drive holds its phase while no frame is live", leader));
      read_chan(leader, REG_CH_STATE, value);
      check(!value[CH_STATE_SEL_VALID] && {value[CH_STATE_MODE_HIGH], value[CH_STATE_MODE]} == 2'(MODE_SEL),
            $sformatf("leader %0d: CH_STATE %h shows SEL without a valid estimate", leader, value));
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (!vs_follower(ch)) continue;
      read_chan(ch, REG_CH_STATE, value);
      check(value[CH_STATE_SEL_VALID], $sformatf("follower %0d: CH_STATE %h keeps a valid estimate", ch, value));
    end
    foreach (vs_leaders[i]) write_chan(vs_leaders[i], REG_SEL_MIN_AMP, 32'(SEL_PULL_SEL_MIN_AMP));
    vs_sel_commit(boundary + 800);
  endtask

  // First slot boundary at least the given number of clocks ahead
  function automatic longint vs_boundary_after(input int clocks);
    return (clock_count + clocks + 15) / 16 * 16;
  endfunction

  task automatic test_vs_sel();
    int sp_phase[NUM_CHANNELS];
    longint switch_clock;
    longint live_clock;

    plant_on = 1'b1;
    start_synth(HOLD_IQ_FREQ_WORD);
    vs_sel_groups();
    sel_pull_monitor_start();
    commit_at(commit_all_channels(), VS_SEL_START);
    wait_clock(VS_SEL_START + 200);
    vs_expect_roles("group in I/Q mode");
    vs_watch_start();

    // I/Q to SEL to A/P
    vs_sel_entry(VS_SEL_ENTRY_IQ, 1'b0);
    wait_clock(VS_SEL_ENTRY_IQ + VS_SEL_RUN + VS_SEL_SETTLE);
    vs_sel_running("SEL after I/Q");
    switch_clock = vs_boundary_after(700);
    vs_sel_handover(switch_clock, 1'b1, sp_phase);
    wait_clock(switch_clock + VS_SEL_LOCKED_SETTLE);
    vs_locked_running(sp_phase, "A/P after SEL");

    // A/P to SEL to I/Q
    switch_clock = vs_boundary_after(400);
    vs_sel_entry(switch_clock, 1'b1);
    wait_clock(switch_clock + VS_SEL_RUN + VS_SEL_SETTLE);
    vs_sel_running("SEL after A/P");
    live_clock = vs_boundary_after(100);
    vs_sel_own_live(live_clock);
    switch_clock = vs_boundary_after(VS_SEL_RESUME);
    vs_sel_handover(switch_clock, 1'b0, sp_phase);
    wait_clock(switch_clock + VS_SEL_LOCKED_SETTLE);
    vs_locked_running(sp_phase, "I/Q after SEL");
    note($sformatf("mode changes done in clock %0d", clock_count));

    vs_expect_roles("end of the mode changes");
    vs_watch_stop("mode changes");
    check(sel_pull_trip_clock < 0 && trip === '0, $sformatf("no trip, first seen in clock %0d", sel_pull_trip_clock));
    sel_pull_watch = 1'b0;
  endtask

  // FOLLOWER ON ANOTHER RATIO
  // Leaders run 1/1 with the cavities on the bench carrier, and followers
  // keep ratios of their own that would put their mixers far off it. A
  // standalone channel on constant drive at 1/1 gives the base phase.
  task automatic vs_ratio_groups();
    real detune[6] = '{0.0, 30000.0, 0.0, -20000.0, 20000.0, 0.0};
    lock_channel_t plan;
    vs_clear_groups();
    vs_lead[1] = 0;
    if (NUM_CHANNELS > 3) begin
      vs_lead[4] = 3;
      vs_lead[5] = 3;
    end
    vs_wire_plant();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      cavity[ch].set_detune(detune[ch]);
      if (!vs_member(ch)) continue;
      write_loop_gains(ch);
    end
    foreach (vs_leaders[i]) vs_pickups(vs_leaders[i], VS_OWN_GAIN, VS_RATIO_OWN_DEG);
    write_chan(1, REG_RATIO, ratio_word(2, 1, 0));
    if (NUM_CHANNELS > 3) begin
      plan = lock_plan(3);
      write_chan(4, REG_RATIO, ratio_word(plan.p, plan.q, plan.align));
      write_chan(5, REG_RATIO, ratio_word(3, 1, 0));
    end
    vs_write_membership(0);

    adc_force_word[1+2*VS_REF_CHANNEL] = '0;
    adc_forced[1+2*VS_REF_CHANNEL] = 1'b1;
    write_chan(VS_REF_CHANNEL, REG_KP_RE, 32'd1024);
    write_chan(VS_REF_CHANNEL, REG_SP_AMP, 32'd40000);
    write_chan(VS_REF_CHANNEL, REG_SP_PHASE, 32'(VS_REF_SP_PHASE));
  endtask

  // Phases of the own cavities against the leader's, of every field against
  // the bench, and of each member's mixer: CAV_PHASE less the phase of its
  // pickup against the bench carrier, which a turn of the carrier moves back.
  task automatic vs_ratio_snapshot(output real rel[NUM_CHANNELS], output real angle[NUM_CHANNELS],
                                   output real mixer[NUM_CHANNELS]);
    logic [31:0] value;
    real field[NUM_CHANNELS];
    real sum_amp[NUM_CHANNELS];
    real sum_rel[NUM_CHANNELS];
    real ratio;
    real sum_re;
    real sum_im;
    real phase;
    vs_plant_fields(VS_FIELD_FRAMES, field, angle, sum_amp, sum_rel);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      rel[ch] = 0.0;
      mixer[ch] = 0.0;
      if (!vs_member(ch)) continue;
      sum_re = 0.0;
      sum_im = 0.0;
      repeat (VS_READS) begin
        read_chan(ch, REG_CAV_PHASE, value);
        phase = (vs_phase_deg(value) - angle[ch] - pickup_rot_deg[ch]) * PI / 180.0;
        sum_re += $cos(phase);
        sum_im += $sin(phase);
      end
      mixer[ch] = $atan2(sum_im, sum_re) * 180.0 / PI;
      if (vs_follower(ch)) vs_member_relation(ch, VS_READS, rel[ch], ratio);
    end
  endtask

  // Each group's loop holds its sum at the setpoint, the followers keep their
  // relation, every member's field moved with the leader's carrier, and every
  // member's mixer turned with it.
  task automatic vs_ratio_expect(input real rel_before[NUM_CHANNELS], input real angle_before[NUM_CHANNELS],
                                 input real mixer_before[NUM_CHANNELS], input real moved_deg[NUM_CHANNELS],
                                 input string what);
    real rel[NUM_CHANNELS];
    real angle[NUM_CHANNELS];
    real mixer[NUM_CHANNELS];
    real cav_amp;
    real rel_read;
    real vs_amp;
    real vs_phase;
    vs_ratio_snapshot(rel, angle, mixer);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (!vs_member(ch)) continue;
      note($sformatf("%s: channel %0d field moved %.2f deg and its mixer %.2f deg, the leader's carrier %.2f deg", what,
                     ch, wrap_deg(angle[ch] - angle_before[ch]), wrap_deg(mixer_before[ch] - mixer[ch]),
                     moved_deg[vs_lead[ch]]));
      check(abs_real(wrap_deg(angle[ch] - angle_before[ch] - moved_deg[vs_lead[ch]])) <= 0.5,
            $sformatf("%s: channel %0d field moves with its leader's carrier", what, ch));
      check(abs_real(wrap_deg(mixer_before[ch] - mixer[ch] - moved_deg[vs_lead[ch]])) <= 0.5,
            $sformatf("%s: channel %0d mixes with its leader's carrier", what, ch));
      if (vs_follower(ch)) begin
        check(abs_real(wrap_deg(rel[ch] - rel_before[ch])) <= 0.5,
              $sformatf("%s: follower %0d reads %.2f deg against its leader, %.2f before", what, ch, rel[ch],
                        rel_before[ch]));
      end else begin
        vs_readback(ch, VS_READS, cav_amp, rel_read, vs_amp, vs_phase);
        check(abs_real(wrap_deg(vs_phase - phase18_to_deg(real'(HOLD_IQ_SP_PHASE)))) <= 0.5,
              $sformatf("%s: leader %0d VS_PHASE %.2f deg at SP_PHASE", what, ch, vs_phase));
      end
    end
  endtask

  // The DDC spreads a turn of its mixer over about five frames, and the field
  // starts to follow the turned drive within them, so a quarter turn reads as
  // 70 to 90 degrees. A transition starts at the first read that moved by more
  // than 10 degrees, and its size is taken to the first read 24 clocks later.
  function automatic real vs_transition(input real values[$], input longint times[$], output longint start);
    int first;
    start = -1;
    first = -1;
    for (int i = 1; i < values.size() && first < 0; i++) begin
      if (abs_real(wrap_deg(values[i] - values[i-1])) > 10.0) first = i;
    end
    if (first < 0) return 0.0;
    start = times[first];
    for (int i = first; i < values.size(); i++) begin
      if (times[i] >= start + 24) return wrap_deg(values[i] - values[first-1]);
    end
    start = -1;
    return 0.0;
  endfunction

  task automatic test_vs_ratio();
    logic [31:0] value;
    logic [31:0] banks;
    logic [31:0] pending;
    real rel_before[NUM_CHANNELS];
    real angle_before[NUM_CHANNELS];
    real mixer_before[NUM_CHANNELS];
    real moved[NUM_CHANNELS];
    real lead_phase[$];
    real follow_phase[$];
    longint lead_time[$];
    longint follow_time[$];
    longint done;
    longint start;
    real turn_lead;
    real turn_follow;
    longint start_lead;
    longint start_follow;
    real rel;
    real ratio;
    real sum_re;
    real sum_im;
    real re;
    real im;
    real angle;
    real relation;
    real coherence;

    plant_on = 1'b1;
    start_synth(HOLD_IQ_FREQ_WORD);
    vs_ratio_groups();
    banks = commit_all_channels();
    commit_and_wait(banks, LAND_LIMIT + 200);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      read_chan(ch, REG_CH_STATUS, value);
      check(!value[CH_STATUS_RATIO_REFUSED], $sformatf("channel %0d ratio accepted, CH_STATUS %h", ch, value));
    end
    vs_expect_roles("followers on other ratios");
    wait_clocks(200);
    vs_watch_start();

    // Own cavities read at the leader's frequency
    wait_clocks(VS_RATIO_SETTLE);
    vs_check_readbacks("followers on other ratios", 0.015, 0.5);
    vs_ratio_snapshot(rel_before, angle_before, mixer_before);

    // Rotator move: the followers' phases stay with the leader's at every step.
    // The start may wait up to LAND_LIMIT for its preparation.
    apb.write_ok(synth_addr(REG_ROT_STEP), 32'(VS_ROT_STEP));
    apb.write_ok(synth_addr(REG_ROT_COUNT), 32'(VS_ROT_COUNT));
    apb.write_ok(synth_addr(REG_ROT_INTERVAL), 32'(VS_ROT_INTERVAL));
    apb.write_ok(synth_addr(REG_ROT_START), 32'h1);
    apb.write_ok(global_addr(REG_COMMIT), 32'h1 << COMMIT_SYNTH_BIT);
    start = clock_count;
    while (clock_count < start + LAND_LIMIT + 16 * VS_ROT_INTERVAL * (VS_ROT_COUNT + 1)) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (!vs_follower(ch)) continue;
        vs_member_relation(ch, 1, rel, ratio);
        check(abs_real(wrap_deg(rel - rel_before[ch])) <= 1.0,
              $sformatf("rotator move: follower %0d at %.2f deg against its leader in clock %0d, %.2f before", ch, rel,
                        clock_count, rel_before[ch]));
      end
    end
    expect_read(global_addr(REG_ROT_STATE), 32'h0, "rotator move complete");
    wait_clocks(VS_RATIO_SETTLE / 2);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      moved[ch] = real'(VS_ROT_COUNT) * real'(VS_ROT_STEP) * 65536.0 / 281474976710656.0 * 360.0;
    end
    vs_ratio_expect(rel_before, angle_before, mixer_before, moved, "rotator move");
    vs_ratio_snapshot(rel_before, angle_before, mixer_before);

    // Ratio change of leader 0 to 4/4, alignment 1: the same frequency a
    // quarter turn on. Every mixer of the group turns with it at the landing.
    write_chan(0, REG_RATIO, ratio_word(4, 4, 1));
    timed_write(global_addr(REG_COMMIT), 32'h1 << COMMIT_CHAN_BIT, done);
    while (clock_count < done + LAND_LIMIT + 100) begin
      timed_read(chan_addr(0, REG_CAV_PHASE), value, start);
      lead_phase.push_back(vs_phase_deg(value));
      lead_time.push_back(start);
      timed_read(chan_addr(1, REG_CAV_PHASE), value, start);
      follow_phase.push_back(vs_phase_deg(value));
      follow_time.push_back(start);
    end
    expect_read(global_addr(REG_COMMIT), 32'h0, "ratio change of the leader landed");
    turn_lead = vs_transition(lead_phase, lead_time, start_lead);
    turn_follow = vs_transition(follow_phase, follow_time, start_follow);
    note($sformatf("ratio change: leader's cavity phase turned %.2f deg from clock %0d, follower's %.2f deg from clock %0d",
                   turn_lead, start_lead, turn_follow, start_follow));
    check(start_lead >= 0 && start_follow >= 0 && abs_real(real'(start_lead - start_follow)) <= 12.0,
          "the follower's mixer turns in the frame the leader's does");
    check(turn_lead < -70.0 && turn_lead > -90.0 - VS_JUMP_TOLERANCE_DEG,
          "the leader's mixer turns a quarter turn at the landing");
    check(turn_follow < -70.0 && turn_follow > -90.0 - VS_JUMP_TOLERANCE_DEG,
          "the follower's mixer turns a quarter turn with the leader's");
    wait_clocks(VS_RATIO_SETTLE);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) moved[ch] = (ch == 0) ? 90.0 : 0.0;
    vs_ratio_expect(rel_before, angle_before, mixer_before, moved, "ratio change of leader 0");
    vs_ratio_snapshot(rel_before, angle_before, mixer_before);

    // The follower's own load lands and leaves its mixers on the leader's carrier.
    write_chan(1, REG_RATIO, ratio_word(3, 1, 0));
    pending = 32'h1 << (COMMIT_CHAN_BIT + 1);
    commit_and_wait(pending, LAND_LIMIT + 100);
    read_chan(1, REG_CH_STATUS, value);
    check(!value[CH_STATUS_RATIO_REFUSED], $sformatf("follower's own ratio load accepted, CH_STATUS %h", value));
    wait_clocks(400);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) moved[ch] = 0.0;
    vs_ratio_expect(rel_before, angle_before, mixer_before, moved, "follower's own ratio load");
    vs_expect_roles("after the loads");

    // Leaving the group with the leader's drive off. The channel's own NCO then
    // runs 3/1 of the base phase, with every rotator step it took as a follower.
    write_chan(0, REG_SP_AMP, 32'd0);
    commit_at(32'h1 << COMMIT_CHAN_BIT, vs_boundary_after(40));
    wait_clocks(1200);
    vs_watch_stop("followers on other ratios");
    adc_force_word[3] = '0;
    adc_forced[3] = 1'b1;
    write_chan(1, REG_VS_CTRL, 32'd1 << VS_LEADER_LSB);
    write_chan(1, REG_KP_RE, 32'd1024);
    write_chan(1, REG_KP_IM, 32'd0);
    write_chan(1, REG_KI_RE, 32'd0);
    write_chan(1, REG_KI_IM, 32'd0);
    write_chan(1, REG_SP_AMP, 32'd40000);
    write_chan(1, REG_SP_PHASE, 32'(VS_LEAVE_SP_PHASE));
    pending = 32'h1 << (COMMIT_CHAN_BIT + 1);
    commit_and_wait(pending, 40);
    vs_lead[1] = 1;
    vs_expect_roles("follower 1 left");
    wait_clocks(400);
    sum_re = 0.0;
    sum_im = 0.0;
    for (int c = 0; c < 400; c++) begin
      @(negedge clk);
      ub_dac_model::phasor(dac_data[1].s0, dac_data[1].s1, wrap_turns(3.0 * LOOP_CARRIER_TURNS), 0, re, im);
      angle = $atan2(im, re) / (2.0 * PI);
      ub_dac_model::phasor(dac_data[VS_REF_CHANNEL].s0, dac_data[VS_REF_CHANNEL].s1, LOOP_CARRIER_TURNS, 0, re, im);
      angle -= 3.0 * $atan2(im, re) / (2.0 * PI);
      angle -= (real'(VS_LEAVE_SP_PHASE) - 3.0 * real'(VS_REF_SP_PHASE)) / 262144.0;
      sum_re += $cos(2.0 * PI * angle);
      sum_im += $sin(2.0 * PI * angle);
    end
    relation = $atan2(sum_im, sum_re) * 180.0 / PI;
    coherence = hypot(sum_re, sum_im) / 400.0;
    note($sformatf("channel 1 after leaving: %.3f deg from 3/1 of the base phase, coherence %.4f", relation, coherence));
    check(coherence > 0.99 && abs_real(relation) < 0.5, "channel 1 runs its own 3/1 ratio on the exact relation");
  endtask

  // REFERENCE DROPOUT ON A GROUP
  // Channel 0 is the 1/1 channel of the dropout helpers, on constant drive. A
  // leader at 1/1 closes a proportional loop on its group's sum, so its DAC
  // keeps a fixed relation to its carrier, and followers on other ratios must
  // read their cavities on that carrier through hold and re-lock.
  task automatic vs_drop_groups();
    logic [31:0] banks;
    vs_clear_groups();
    vs_lead[2] = 1;
    if (NUM_CHANNELS > 3) begin
      vs_lead[3] = 4;
      vs_lead[5] = 4;
    end
    vs_wire_plant();
    banks = '0;
    foreach (vs_leaders[i]) vs_pickups(vs_leaders[i], VS_OWN_GAIN, VS_RATIO_OWN_DEG);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (!vs_member(ch)) continue;
      banks[COMMIT_CHAN_BIT+ch] = 1'b1;
      adc_forced[1+2*ch] = 1'b0;
      write_chan(ch, REG_CAV_TAP + 10'h00, 32'(LOOP_TAP_RE_0));
      write_chan(ch, REG_CAV_TAP + 10'h04, 32'(LOOP_TAP_IM_0));
      write_chan(ch, REG_CAV_TAP + 10'h08, 32'(LOOP_TAP_RE_1));
      write_chan(ch, REG_CAV_TAP + 10'h0C, 32'(LOOP_TAP_IM_1));
      write_chan(ch, REG_CAV_TAP + 10'h10, 32'(LOOP_TAP_RE_2));
      write_chan(ch, REG_CAV_TAP + 10'h14, 32'(LOOP_TAP_IM_2));
      if (vs_leader(ch)) begin
        write_chan(ch, REG_KP_RE, 32'(VS_DROP_KP));
        if (drop_p[ch] != 1 || drop_q[ch] != 1) begin
          write_chan(ch, REG_RATIO, ratio_word(1, 1, 0));
          drop_p[ch] = 1;
          drop_q[ch] = 1;
          drop_align[ch] = 0;
        end
      end
    end
    vs_write_membership(0);
    commit_and_wait(banks, LAND_LIMIT + 200);
    vs_expect_roles("groups in the dropout set-up");
    wait_clocks(2000);
    vs_watch_start();
  endtask

  task automatic vs_drop_followers(input string what);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (vs_follower(ch)) vs_member_check(ch, 0.5, what);
    end
  endtask

  task automatic vs_drop_prepare(input string what);
    logic [31:0] value;
    wait_clocks(4 * DROP_QUALIFY + 16 * (DROP_HISTORY + 4));
    apb.read_ok(global_addr(REG_PLL_STATE), value);
    check(value[3:0] == 4'b1101, $sformatf("%s: PLL_STATE %h before the loss, expected locked, present, enabled",
                                           what, value));
    drop_sample_relations(400, drop_relation_before);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (vs_follower(ch)) continue;
      check(drop_coherence[ch] > 0.99, $sformatf("%s: channel %0d DAC coherent at %0d/%0d (%.4f)", what, ch,
                                                 drop_p[ch], drop_q[ch], drop_coherence[ch]));
      if (vs_leader(ch)) continue;
      check(abs_real(wrap_half(real'(drop_q[ch]) * drop_relation_before[ch]
                               - real'(drop_p[ch]) * drop_relation_before[0])) < real'(drop_q[ch]) * 0.5 / 360.0,
            $sformatf("%s: channel %0d at %0d/%0d on an allowed relation before the loss", what, ch,
                      drop_p[ch], drop_q[ch]));
    end
    vs_drop_followers($sformatf("%s, before the loss", what));
    apb.read_ok(global_addr(REG_DROPOUT_COUNT), drop_count_before);
    apb.write_ok(global_addr(REG_STATUS), 32'h1F);
    wait_clocks(2);
    check(irq === 1'b0, $sformatf("%s: irq_o low with STATUS clear", what));
  endtask

  // Hold: every driven channel follows channel 0 at p/q, the followers keep
  // reading on their leaders' carriers, and the source comes back jump turns
  // from where P is at the return.
  task automatic vs_drop_return(input real jump, input real offset_change, input string what);
    real relation_early[NUM_CHANNELS];
    real relation_late[NUM_CHANNELS];
    real early_center;
    real late_center;
    real drift;
    real rate;
    real target;
    real error;
    wait_clocks(64);
    early_center = real'(clock_count) + 64.0;
    drop_sample_relations(128, relation_early);
    vs_drop_followers($sformatf("%s, in hold", what));
    check(clock_count < drop_return - 24 - 128, $sformatf("%s: no room for the hold measurement", what));
    wait_clock(drop_return - 24 - 128);
    late_center = real'(clock_count) + 64.0;
    drop_sample_relations(128, relation_late);
    drift = wrap_half(relation_late[0] - drop_relation_before[0]);
    rate = wrap_half(relation_late[0] - relation_early[0]) / (late_center - early_center);
    drop_worst_hold_deg = max_real(drop_worst_hold_deg, abs_real(360.0 * drift));
    drop_worst_word_hz = max_real(drop_worst_word_hz, abs_real(rate * 80.0e6));
    check(abs_real(rate * 80.0e6) < HELD_WORD_LIMIT_HZ,
          $sformatf("%s: held word %.1f Hz off the source before the loss", what, rate * 80.0e6));
    for (int ch = 1; ch < NUM_CHANNELS; ch++) begin
      if (vs_follower(ch)) continue;
      check(drop_coherence[ch] > 0.99, $sformatf("%s: channel %0d coherent at %0d/%0d in hold (%.4f)", what, ch,
                                                 drop_p[ch], drop_q[ch], drop_coherence[ch]));
      error = wrap_half(relation_late[ch] - drop_relation_before[ch] - real'(drop_p[ch]) / real'(drop_q[ch]) * drift);
      check(abs_real(error) < HOLD_STEP_TOLERANCE,
            $sformatf("%s: channel %0d follows channel 0 at %0d/%0d in hold, error %.4f degree", what, ch,
                      drop_p[ch], drop_q[ch], 360.0 * error));
    end
    drift += rate * (real'(drop_return) - late_center);
    target = reference.total_at(2 * drop_return) + drift + jump;
    reference.restart(2 * drop_return, target, reference.offset_hz + offset_change);
    note($sformatf("%s: P drifted %.3f degree in hold (held word %.1f Hz off), source back %.3f degree from it, %.1f Hz",
                   what, 360.0 * drift, rate * 80.0e6, 360.0 * jump, offset_change));
  endtask

  // Re-lock as relock_track, over the channels that drive a DAC
  task automatic vs_drop_relock(input real start_relation0, input bit has_alternative, input int alternative_m,
                                input string what);
    real relation[NUM_CHANNELS];
    real unwrapped;
    real worst;
    real relock_us;
    longint settled_since;
    longint window_start;
    longint lock_seen;
    int m;
    bit settled;
    unwrapped = start_relation0;
    settled_since = -1;
    fork
      drop_watch_return(what, lock_seen);
      begin
        forever begin
          window_start = clock_count;
          drop_sample_relations(TRACK_CLOCKS, relation);
          unwrapped += wrap_half(relation[0] - unwrapped);
          m = int'($floor(unwrapped - drop_relation_before[0] + 0.5));
          settled = (window_start >= drop_return);
          for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
            if (!vs_follower(ch) && abs_real(relation_error(ch, relation[ch], m)) >= RELOCK_TOLERANCE) settled = 1'b0;
          end
          if (!settled) settled_since = -1;
          else if (settled_since < 0) settled_since = window_start;
          if (settled_since >= 0 && clock_count - settled_since >= CONFIRM_CLOCKS) break;
          if (clock_count > drop_return + RELOCK_LIMIT + CONFIRM_CLOCKS) break;
        end
      end
    join

    drop_sample_relations(400, relation);
    unwrapped += wrap_half(relation[0] - unwrapped);
    m = int'($floor(unwrapped - drop_relation_before[0] + 0.5));
    worst = 0.0;
    relock_us = (settled_since < 0) ? 1.0e9 : real'(settled_since - drop_return) * CLOCK_PERIOD_NS / 1000.0;
    check(settled_since >= 0 && settled_since - drop_return <= RELOCK_LIMIT,
          $sformatf("%s: every driven channel within a degree of its relation within 400 us of the return", what));
    check(m == 0 || (has_alternative && m == alternative_m),
          $sformatf("%s: P moved %0d turns against the source, expected the shorter way", what, m));
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (vs_follower(ch)) continue;
      worst = max_real(worst, abs_real(relation_error(ch, relation[ch], m)));
      check(abs_real(relation_error(ch, relation[ch], m)) < RELOCK_TOLERANCE,
            $sformatf("%s: channel %0d at %0d/%0d lands %.3f degree from its relation", what, ch, drop_p[ch],
                      drop_q[ch], 360.0 * relation_error(ch, relation[ch], m)));
    end
    note($sformatf("%s: re-lock in %.1f us, P moved %0d turns against the source, worst residual %.3f degree",
                   what, relock_us, m, 360.0 * worst));
    drop_slowest_us = max_real(drop_slowest_us, relock_us);
    drop_worst_deg = max_real(drop_worst_deg, 360.0 * worst);
    drop_slowest_what = what;
    drop_worst_what = what;
    vs_drop_followers($sformatf("%s, after the re-lock", what));
  endtask

  task automatic test_vs_dropout();
    real jump;
    real offset_change;
    string what;
    void'($urandom(32'd5353));
    dropout_start(real'($urandom_range(300, 0)) - 150.0, 1'b0);
    vs_drop_groups();
    what = "dropout on a group";
    jump = random_jump();
    offset_change = RETURN_OFFSET_HZ * (2.0 * random_unit() - 1.0);
    if (abs_real(reference.offset_hz + offset_change) > REFERENCE_OFFSET_MAX_HZ) offset_change = -offset_change;
    vs_drop_prepare(what);
    hold_drop(VS_DROP_LENGTH, what);
    vs_drop_return(jump, offset_change, what);
    vs_drop_relock(drop_relation_before[0] - jump, abs_real(abs_real(jump) - 0.5) < AMBIGUOUS_TURNS,
                   (jump < 0.0) ? 1 : -1, what);
    vs_expect_roles("groups after the dropout");
    vs_watch_stop(what);
    check(trip === '0, "no trip in the dropout");
    drop_summary("vs-dropout");
  endtask

  // TUNERS OF A GROUP
  // Every member's cavity sits on its own motor with its own detuning. The
  // forward inputs get the cavity taps, so each cavity-minus-forward phase is
  // that cavity's own, and one follower of each group is committed in SEL.
  task automatic test_vs_tuner();
    real base[6] = '{30000.0, -30000.0, 24000.0, -26000.0, 20000.0, -20000.0};
    logic [31:0] value;
    logic [31:0] banks;
    int sel_follower[$];
    string what;

    vs_clear_groups();
    vs_lead[1] = 0;
    vs_lead[2] = 0;
    sel_follower.push_back(2);
    if (NUM_CHANNELS > 3) begin
      vs_lead[3] = 5;
      vs_lead[4] = 5;
      sel_follower.push_back(3);
    end
    vs_wire_plant();
    tuner_start_loops(1'b1);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      tuner_write(ch, 1'b0, VS_TUNER_AVG_LOG2, 0.0, VS_TUNER_DEADBAND_DEG, VS_TUNER_WIDTH, VS_TUNER_INTERVAL,
                  VS_TUNER_MIN_AMP);
      tuner_couple(ch, base[ch], TUNER_HZ_PER_STEP);
    end
    foreach (vs_leaders[i]) vs_pickups(vs_leaders[i], VS_OWN_GAIN, 0.0);
    foreach (sel_follower[i]) begin
      write_chan(sel_follower[i], REG_CH_CTRL, 32'(MODE_SEL));
      write_chan(sel_follower[i], REG_SEL_MIN_AMP, 32'(SEL_PULL_SEL_MIN_AMP));
      write_chan(sel_follower[i], REG_SEL_AVG_LOG2, 32'(SEL_PULL_AVG_LOG2));
      write_chan(sel_follower[i], REG_SEL_WINDOW, 32'(SEL_PULL_WINDOW));
      write_chan(sel_follower[i], REG_SEL_TUNER_DEADBAND, 32'(SEL_PULL_DEADBAND));
    end
    vs_write_membership(0);
    banks = commit_all_channels();
    sel_pull_monitor_start();
    commit_at(banks, LOOP_START_CLOCK);
    wait_clock(LOOP_START_CLOCK + 200);
    vs_expect_roles("tuner groups");
    foreach (sel_follower[i]) begin
      read_chan(sel_follower[i], REG_CH_STATE, value);
      check({value[CH_STATE_MODE_HIGH], value[CH_STATE_MODE]} == 2'(MODE_SEL),
            $sformatf("follower %0d: CH_STATE %h shows SEL active", sel_follower[i], value));
    end
    vs_watch_start();

    wait_clock(TUNER_ENABLE_CLOCK - 1000);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      tuner_expect_phase(ch, 0.0, tuner_plant_phase_deg(ch, 0), $sformatf("channel %0d before the tuner", ch));
      tuner_enable(ch, 1'b1, VS_TUNER_AVG_LOG2);
    end
    check(clock_count < TUNER_ENABLE_CLOCK - 6, $sformatf("tuner enable written by clock %0d", clock_count));
    commit_at(banks, TUNER_ENABLE_CLOCK);
    wait_clock(VS_TUNER_END);

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      what = $sformatf("channel %0d (%s), cavity %.0f Hz off", ch, vs_follower(ch) ? "follower" : "leader", base[ch]);
      note($sformatf("%s: %0d steps up, %0d down, %0d the wrong way", what, tuner_ups[ch], tuner_downs[ch],
                     sel_pull_wrong[ch]));
      check(sel_pull_wrong[ch] == 0, $sformatf("%s: %0d steps in the wrong direction", what, sel_pull_wrong[ch]));
      check((base[ch] > 0.0) ? (tuner_ups[ch] > 3 && tuner_downs[ch] == 0) : (tuner_downs[ch] > 3 && tuner_ups[ch] == 0),
            $sformatf("%s: motor moves towards the resonance", what));
      tuner_check_counts(ch, what);
      tuner_check_settled(ch, 0, 0.0, VS_TUNER_DEADBAND_DEG, what);
    end
    vs_expect_roles("tuner groups at the end");
    vs_watch_stop("tuner groups");
    check(sel_pull_trip_clock < 0 && trip === '0, $sformatf("no trip, first seen in clock %0d", sel_pull_trip_clock));
    sel_pull_watch = 1'b0;
    tuner_monitor_on = 1'b0;
  endtask
