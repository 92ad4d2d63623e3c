// Capture tests, included inside ub_top_tb

  function automatic bit capture_budget(input string name, output longint clocks);
    clocks = 0;
    case (name)
      "capture-trip":  clocks = 40000 + 17000 * NUM_CHANNELS;
      "capture-host":  clocks = 50000 + 17000 * NUM_CHANNELS;
      "capture-reset": clocks = 16000;
      "capture-latency": clocks = 12000;
      "capture-drive-trip": clocks = 7000;
      "capture-window": clocks = 16000;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic run_capture_test(input string name, output bit known);
    known = 1'b1;
    case (name)
      "capture-trip":  test_capture_trip();
      "capture-host":  test_capture_host();
      "capture-reset": test_capture_reset();
      "capture-latency": test_capture_latency();
      "capture-drive-trip": test_capture_drive_trip();
      "capture-window": test_capture_window();
      default: known = 1'b0;
    endcase
  endtask

  // CAPTURE STIMULUS
  // The model file holds one period of ADC words for a cavity and a forward
  // input and the DDC output of every frame. Each channel plays it from its own
  // frame offset on a zero frequency word.
  localparam int CAPTURE_TOLERANCE = 3;  // DDC LSB between the design and the model before the word drops two bits
  // A drive in amplitude/phase mode passes the detector and back, so it may
  // also carry the detector's error of 0.02% of full scale and 0.02 degree.
  localparam real CAPTURE_AP_AMP_TOLERANCE = 0.0002 * 131072.0 / CORDIC_GAIN;
  localparam real CAPTURE_AP_PHASE_TOLERANCE = 0.02 * PI / 180.0;
  localparam int CAPTURE_LAG_MAX = 40;  // clocks from a frame's last sample to its write, the loop latency and a frame
  localparam int CAPTURE_MATCH_WORDS = 32;
  localparam int CAPTURE_SOURCES = 4;

  // Latency is counted from edge 4m + 3 to the edge that writes frame m, and
  // the source presents the frame in the clock before that edge.
  localparam int CAPTURE_LATENCY_DDC = CAVITY_OUT_CLOCK - 2;
  localparam int CAPTURE_LATENCY_SUM = SUM_OUT_CLOCK - 2;
  localparam int CAPTURE_LATENCY_DRIVE_IQ = DRIVE_CLOCK_IQ - 2;
  localparam int CAPTURE_LATENCY_DRIVE_AP = DRIVE_CLOCK_AP - 2;

  int          capture_frames;
  int          capture_cavity_adc[];
  int          capture_forward_adc[];
  int          capture_cavity_i[];
  int          capture_cavity_q[];
  int          capture_forward_i[];
  int          capture_forward_q[];
  int          capture_drive_i[2][];  // model drive of each frame, I/Q mode then amplitude/phase mode
  int          capture_drive_q[2][];
  int          capture_drive_kp;
  int          capture_cavity_taps[6];
  int          capture_forward_taps[6];
  int          capture_dip_start;
  int          capture_dip_frames;
  int          capture_burst_start;
  int          capture_burst_frames;
  int          capture_collapse_threshold;
  int          capture_forward_threshold;
  int          capture_trip_frames;
  bit          capture_stimulus_on;
  int          capture_offset[NUM_CHANNELS];
  bit          capture_drive_ap[NUM_CHANNELS];  // channel runs the amplitude/phase loop
  logic [31:0] capture_words[NUM_CHANNELS][CAPTURE_DEPTH];
  int unsigned capture_window_reads;
  int unsigned capture_window_bad;
  int          capture_lag_low[CAPTURE_SOURCES];  // clocks from 4m to the write of frame m, as narrowed so far
  int          capture_lag_high[CAPTURE_SOURCES];

  task automatic capture_load_vectors();
    string path;
    string key;
    int fd;
    int got;
    if (!$value$plusargs("capture_vectors=%s", path)) path = "build/capture/capture_vectors.txt";
    fd = $fopen(path, "r");
    check(fd != 0, $sformatf("capture vectors %s open", path));
    if (fd == 0) return;
    got = $fscanf(fd, "%s %d\n", key, capture_frames);
    got = $fscanf(fd, "%s %d %d %d %d %d %d\n", key, capture_cavity_taps[0], capture_cavity_taps[1], capture_cavity_taps[2],
                  capture_cavity_taps[3], capture_cavity_taps[4], capture_cavity_taps[5]);
    got = $fscanf(fd, "%s %d %d %d %d %d %d\n", key, capture_forward_taps[0], capture_forward_taps[1],
                  capture_forward_taps[2], capture_forward_taps[3], capture_forward_taps[4], capture_forward_taps[5]);
    got = $fscanf(fd, "%s %d %d\n", key, capture_dip_start, capture_dip_frames);
    got = $fscanf(fd, "%s %d %d\n", key, capture_burst_start, capture_burst_frames);
    got = $fscanf(fd, "%s %d %d %d\n", key, capture_collapse_threshold, capture_forward_threshold, capture_trip_frames);
    check(got == 4 && key == "thresholds" && capture_frames > CAPTURE_DEPTH, $sformatf("capture vector header in %s", path));
    got = $fscanf(fd, "%s %d\n", key, capture_drive_kp);
    check(got == 2 && key == "drive_kp", $sformatf("capture vector drive gain in %s", path));
    capture_cavity_adc = new[8 * capture_frames];
    capture_forward_adc = new[8 * capture_frames];
    capture_cavity_i = new[capture_frames];
    capture_cavity_q = new[capture_frames];
    capture_forward_i = new[capture_frames];
    capture_forward_q = new[capture_frames];
    for (int mode = 0; mode < 2; mode++) begin
      capture_drive_i[mode] = new[capture_frames];
      capture_drive_q[mode] = new[capture_frames];
    end
    for (int m = 0; m < capture_frames; m++) begin
      for (int s = 0; s < 8; s++) got = $fscanf(fd, "%d", capture_cavity_adc[8*m+s]);
      for (int s = 0; s < 8; s++) got = $fscanf(fd, "%d", capture_forward_adc[8*m+s]);
      got = $fscanf(fd, "%d %d %d %d %d %d %d %d\n", capture_cavity_i[m], capture_cavity_q[m], capture_forward_i[m],
                    capture_forward_q[m], capture_drive_i[0][m], capture_drive_q[0][m], capture_drive_i[1][m],
                    capture_drive_q[1][m]);
      if (got != 8) begin
        check(1'b0, $sformatf("capture vectors end at frame %0d of %0d", m, capture_frames));
        break;
      end
    end
    $fclose(fd);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) capture_drive_ap[ch] = 1'b0;
    for (int k = 0; k < CAPTURE_SOURCES; k++) begin
      capture_lag_low[k] = -1000000;
      capture_lag_high[k] = 1000000;
    end
    capture_window_reads = 0;
    capture_window_bad = 0;
    note($sformatf("capture vectors: %0d frames from %s", capture_frames, path));
  endtask

  // Drives the ADC word that the next edge registers, samples 2k and 2k + 1 of clock k
  always @(posedge clk) begin
    longint n;
    #1;
    if (capture_stimulus_on) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        n = (2 * clock_count + 8 * longint'(capture_offset[ch])) % (8 * longint'(capture_frames));
        adc_force_word[1+2*ch] = {16'(capture_cavity_adc[n+1]), 16'(capture_cavity_adc[n])};
        adc_force_word[2+2*ch] = {16'(capture_forward_adc[n+1]), 16'(capture_forward_adc[n])};
      end
    end
  end

  task automatic capture_start_stimulus();
    plant_on = 1'b0;
    for (int i = 0; i < NUM_INPUTS; i++) begin
      adc_force_word[i] = '0;
      adc_forced[i] = 1'b1;
    end
    capture_stimulus_on = 1'b1;
  endtask

  // Frame offset that puts the given stimulus frame at frame `target` of a channel
  function automatic int capture_offset_for(input int stimulus_frame, input longint target);
    longint value;
    value = (longint'(stimulus_frame) - target) % capture_frames;
    if (value < 0) value += capture_frames;
    return int'(value);
  endfunction

  // EXPECTED WORDS
  // Every capture test runs the model's open loop with a proportional gain of
  // -1 and a zero setpoint, so the drive follows the cavity DDC output. Every
  // channel stands alone with VS_SHIFT 0, so its vector-sum output is its own
  // cavity DDC output.
  function automatic void capture_expected(input int ch, input int source, input longint frame, output int z_i,
                                       output int z_q);
    longint index;
    index = (frame + capture_offset[ch]) % capture_frames;
    if (index < 0) index += capture_frames;
    if (source == CAPTURE_FORWARD) begin
      z_i = capture_forward_i[index];
      z_q = capture_forward_q[index];
    end else if (source == CAPTURE_DRIVE) begin
      z_i = capture_drive_i[capture_drive_ap[ch]][index];
      z_q = capture_drive_q[capture_drive_ap[ch]][index];
    end else begin
      z_i = capture_cavity_i[index];
      z_q = capture_cavity_q[index];
    end
  endfunction

  function automatic int floor_quarter(input int value);
    return (value >= 0) ? value / 4 : -((-value + 3) / 4);
  endfunction

  // A word holds bits 17:2 of each component.
  function automatic bit capture_field_ok(input logic [15:0] field, input int z, input int tolerance);
    int seen;
    seen = int'($signed(field));
    return seen >= floor_quarter(z - tolerance) && seen <= floor_quarter(z + tolerance);
  endfunction

  function automatic bit capture_word_ok(input int ch, input int source, input longint frame, input logic [31:0] word);
    int z_i;
    int z_q;
    int tolerance;
    capture_expected(ch, source, frame, z_i, z_q);
    tolerance = CAPTURE_TOLERANCE;
    if (source == CAPTURE_DRIVE && capture_drive_ap[ch]) begin
      tolerance += int'($ceil(CAPTURE_AP_AMP_TOLERANCE + CAPTURE_AP_PHASE_TOLERANCE * hypot(real'(z_i), real'(z_q))));
    end
    return capture_field_ok(word[15:0], z_i, tolerance) && capture_field_ok(word[31:16], z_q, tolerance);
  endfunction

  function automatic string capture_word_text(input int ch, input int source, input longint frame,
                                          input logic [31:0] word);
    int z_i;
    int z_q;
    capture_expected(ch, source, frame, z_i, z_q);
    return $sformatf("I %0d Q %0d, model frame %0d I %0d Q %0d (quarters %0d %0d)", $signed(word[15:0]),
                     $signed(word[31:16]), frame, z_i, z_q, floor_quarter(z_i), floor_quarter(z_q));
  endfunction

  // WINDOW ACCESS
  function automatic logic [17:0] window_addr(input int ch, input int address);
    return CAPTURE_BASE + 18'(ch) * CAPTURE_STRIDE + 18'(4 * address);
  endfunction

  task automatic capture_window_read(input int ch, input int address, output logic [31:0] value);
    bit err;
    apb.read(window_addr(ch, address), value, err);
    capture_window_reads++;
    if (err || apb.last_wait_states != CAPTURE_WAIT_STATES) begin
      if (capture_window_bad < 5) begin
        note($sformatf("window read of channel %0d word %0d: err %0d after %0d wait states", ch, address, err,
                       apb.last_wait_states));
      end
      capture_window_bad++;
    end
  endtask

  task automatic capture_read_window(input int ch);
    for (int a = 0; a < CAPTURE_DEPTH; a++) capture_window_read(ch, a, capture_words[ch][a]);
  endtask

  // Back-to-back reads of random words of every window until the given clock
  task automatic capture_window_traffic(input longint end_clock);
    logic [31:0] value;
    while (clock_count < end_clock) begin
      capture_window_read($urandom_range(NUM_CHANNELS - 1, 0), $urandom_range(CAPTURE_DEPTH - 1, 0), value);
    end
  endtask

  task automatic capture_check_window_reads(input string what);
    check(capture_window_bad == 0 && capture_window_reads > 0,
          $sformatf("%s: %0d of %0d window reads without exactly %0d wait states or with pslverr", what,
                    capture_window_bad, capture_window_reads, CAPTURE_WAIT_STATES));
  endtask

  // SET-UP
  function automatic logic [31:0] capture_ctrl(input int source, input int decim_log2, input int post);
    return (32'(source) << CAPTURE_SOURCE_LSB) | (32'(decim_log2) << CAPTURE_DECIM_LSB)
         | (32'(post) << CAPTURE_POST_LSB);
  endfunction

  task automatic capture_write_taps(input int ch);
    for (int t = 0; t < 6; t++) begin
      write_chan(ch, REG_CAV_TAP + 10'(4 * t), 32'(capture_cavity_taps[t]));
      write_chan(ch, REG_FWD_TAP + 10'(4 * t), 32'(capture_forward_taps[t]));
    end
  endtask

  task automatic capture_setup_channel(input int ch, input int source, input int decim_log2, input int post);
    capture_write_taps(ch);
    write_chan(ch, REG_KP_RE, 32'(capture_drive_kp));
    write_chan(ch, REG_CAPTURE_CTRL, capture_ctrl(source, decim_log2, post));
  endtask

  // FREEZE
  // Polls CH_STATE until the buffer shows frozen. `seen` is the clock of the
  // read that first saw it, and `exact` says that an earlier read saw it running.
  task automatic capture_wait_frozen(input int ch, input longint limit, output longint seen, output bit exact);
    logic [31:0] value;
    longint done;
    seen = -1;
    exact = 1'b0;
    do begin
      timed_read(chan_addr(ch, REG_CH_STATE), value, done);
      if (value[CH_STATE_CAPTURE_FROZEN]) begin
        seen = done;
        break;
      end
      exact = 1'b1;
    end while (clock_count < limit);
    check(seen >= 0, $sformatf("channel %0d capture frozen by clock %0d", ch, limit));
  endtask

  // BUFFER CHECK
  // The word at the pointer is matched against the frames that the trigger
  // clock, the post count and the lag bound allow. All `valid` words back from
  // the pointer must then follow the model one write (2^decim frames) apart,
  // across the wrap of the ring. The trigger is the clock in which it acts:
  // the clock after a CAPTURE_CMD write, or the clock ending with the trip's
  // latch edge. Writes in later clocks are counted, so the lag d of a source
  // (frame m is written in clock 4m + d, or one later behind a window read)
  // must agree with every capture of that source in the run. The freeze then
  // shows one clock after the last write, or after the trigger for a post
  // count of 0. After a re-arm (clock `rearm`, or -1) address 0 holds the
  // first frame written after it.
  task automatic capture_check_buffer(input int ch, input int source, input int decim_log2, input int post,
                                  input longint trigger, input int valid, input int pointer, input longint rearm,
                                  input longint seen, input bit exact, input string what, output longint last_frame);
    longint step;
    longint first;
    longint last;
    longint written_before;
    longint first_rearmed;
    longint freeze_low;
    longint freeze_high;
    int hits;
    int best;
    int found;
    int bad;
    int low;
    int high;
    longint best_frame;
    int depth;
    step = longint'(1) << decim_log2;
    depth = (valid < CAPTURE_MATCH_WORDS) ? valid : CAPTURE_MATCH_WORDS;
    first = (trigger - CAPTURE_LAG_MAX) / 4 - step + post * step - 64 * step;
    last = (trigger + 1) / 4 + post * step + 64 * step;
    found = 0;
    best = -1;
    last_frame = -1;
    best_frame = first;
    for (longint m = first; m <= last; m++) begin
      hits = 0;
      for (int i = 0; i < depth; i++) begin
        if (capture_word_ok(ch, source, m - i * step, capture_words[ch][(pointer-i)&(CAPTURE_DEPTH-1)])) hits++;
      end
      if (hits > best) begin
        best = hits;
        best_frame = m;
      end
      if (hits == depth) begin
        found++;
        last_frame = m;
      end
    end
    check(found == 1, $sformatf("%s: %0d frames match the %0d words back from pointer %0d (best frame %0d with %0d), word %s",
                                what, found, depth, pointer, best_frame, best,
                                capture_word_text(ch, source, best_frame, capture_words[ch][pointer])));
    if (found != 1) begin
      for (int i = 0, shown = 0; i < depth && shown < 3; i++) begin
        if (!capture_word_ok(ch, source, best_frame - i * step, capture_words[ch][(pointer-i)&(CAPTURE_DEPTH-1)])) begin
          note($sformatf("%s: best match, word %0d: %s", what, (pointer - i) & (CAPTURE_DEPTH - 1),
                         capture_word_text(ch, source, best_frame - i * step, capture_words[ch][(pointer-i)&(CAPTURE_DEPTH-1)])));
          shown++;
        end
      end
      return;
    end

    // Every valid word
    bad = 0;
    for (int i = 0; i < valid; i++) begin
      if (!capture_word_ok(ch, source, last_frame - i * step, capture_words[ch][(pointer-i)&(CAPTURE_DEPTH-1)])) begin
        if (bad < 5) begin
          note($sformatf("%s: word %0d (%0d back from the pointer): %s", what, (pointer - i) & (CAPTURE_DEPTH - 1), i,
                         capture_word_text(ch, source, last_frame - i * step,
                                       capture_words[ch][(pointer-i)&(CAPTURE_DEPTH-1)])));
        end
        bad++;
      end
    end
    check(bad == 0, $sformatf("%s: %0d of %0d words differ from the model", what, bad, valid));

    // Lag from the post count
    written_before = last_frame - post * step;
    low = int'(trigger - 4 * (written_before + step));
    high = int'(trigger - 4 * written_before);
    if (low > capture_lag_low[source]) capture_lag_low[source] = low;
    if (high < capture_lag_high[source]) capture_lag_high[source] = high;
    note($sformatf("%s: pointer %0d holds frame %0d, trigger clock %0d, post %0d, lag %0d..%0d, source so far %0d..%0d%s",
                   what, pointer, last_frame, trigger, post, low, high, capture_lag_low[source], capture_lag_high[source],
                   (rearm >= 0) ? $sformatf(", re-armed in clock %0d", rearm) : ""));
    check(capture_lag_low[source] <= capture_lag_high[source] && capture_lag_high[source] >= 0
            && capture_lag_low[source] <= CAPTURE_LAG_MAX,
          $sformatf("%s: the post count of %0d implies a write lag of %0d..%0d clocks, the source so far %0d..%0d",
                    what, post, low, high, capture_lag_low[source], capture_lag_high[source]));

    // Freeze edge
    freeze_low = (post == 0) ? trigger : 4 * last_frame + capture_lag_low[source];
    freeze_high = (post == 0) ? trigger : 4 * last_frame + capture_lag_high[source] + 1;
    if (seen >= 0) begin
      check(seen >= freeze_low + 1 && (!exact || seen <= freeze_high + 3),
            $sformatf("%s: freeze first seen by a read completing in clock %0d%s, freeze edge in clock %0d..%0d", what,
                      seen, exact ? "" : " (frozen at the first poll)", freeze_low, freeze_high));
    end

    // First write after a re-arm
    if (rearm >= 0) begin
      first_rearmed = last_frame - longint'(pointer) * step;
      check(valid > pointer && 4 * first_rearmed + capture_lag_high[source] + 1 >= rearm
              && 4 * first_rearmed + capture_lag_low[source] <= rearm + 5,
            $sformatf("%s: address 0 holds frame %0d, written in clock %0d..%0d, re-arm in clock %0d", what,
                      first_rearmed, 4 * first_rearmed + capture_lag_low[source],
                      4 * first_rearmed + capture_lag_high[source] + 1, rearm));
    end
  endtask

  task automatic capture_expect_frozen_state(input int ch, input bit frozen, input string what);
    logic [31:0] value;
    read_chan(ch, REG_CH_STATE, value);
    check(value[CH_STATE_CAPTURE_FROZEN] == frozen,
          $sformatf("%s: CH_STATE %h, expected capture frozen %0d", what, value, frozen));
  endtask

  task automatic capture_read_pointer(input int ch, output int pointer);
    logic [31:0] value;
    read_chan(ch, REG_CAPTURE_POINTER, value);
    check(value[31:CAPTURE_ADDR_W] == 0, $sformatf("channel %0d CAPTURE_POINTER %h has bits above 11", ch, value));
    pointer = int'(value[CAPTURE_ADDR_W-1:0]);
  endtask

  // Re-reads the pointer, the 1,024 words around it, where a write after the
  // freeze would land first, and 512 words elsewhere
  task automatic capture_expect_unchanged(input int ch, input int pointer, input string what);
    logic [31:0] value;
    int now_pointer;
    int changed;
    int address;
    int reads;
    changed = 0;
    reads = 0;
    capture_read_pointer(ch, now_pointer);
    check(now_pointer == pointer, $sformatf("%s: pointer %0d, was %0d", what, now_pointer, pointer));
    for (int i = -511; i < 1024 + 512; i++) begin
      address = (i < 513) ? ((pointer + i) & (CAPTURE_DEPTH - 1)) : $urandom_range(CAPTURE_DEPTH - 1, 0);
      capture_window_read(ch, address, value);
      reads++;
      if (value !== capture_words[ch][address]) begin
        if (changed < 5) note($sformatf("%s: word %0d now %h, was %h", what, address, value, capture_words[ch][address]));
        changed++;
      end
    end
    check(changed == 0, $sformatf("%s: %0d of %0d re-read frozen words changed", what, changed, reads));
    capture_expect_frozen_state(ch, 1'b1, what);
  endtask

  // TRIPS
  // Channel k trips on its interlock (k mod 3 = 0), on collapse in the
  // cavity dip (1) or on forward power in the burst (2), after the ring has
  // been filled under window reads at full rate. Each buffer is checked whole.
  task automatic test_capture_trip();
    localparam longint FILL_CLOCK = 16700;  // every word written once
    localparam longint ARM_CLOCK = 20900;
    int post[6] = '{100, 0, 4095, 1, 2047, 555};
    int order[$];
    int cause;
    int pointer;
    longint trip_time;
    longint latch_offset;
    int trip_pointer;
    longint seen;
    bit exact;
    longint last_frame;
    longint target;
    longint done;
    logic [31:0] value;
    logic [31:0] banks;
    string what;

    capture_load_vectors();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      target = 5300 + 40 * ch;
      case (ch % 3)
        0: capture_offset[ch] = 997 * ch;
        1: capture_offset[ch] = capture_offset_for(capture_dip_start, target);
        default: capture_offset[ch] = capture_offset_for(capture_burst_start, target);
      endcase
    end
    capture_start_stimulus();
    banks = commit_all_channels();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) capture_setup_channel(ch, CAPTURE_CAVITY, 0, post[ch]);
    apb.write_ok(chan_addr(1, REG_CH_IRQ_ENABLE), 32'h1 << CH_STATUS_CAPTURE_FROZEN);
    commit_and_wait(banks, 40);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) capture_expect_frozen_state(ch, 1'b0, $sformatf("channel %0d before trips", ch));

    // Reads at full rate while capture runs, once every word has been written
    wait_clock(FILL_CLOCK);
    capture_window_traffic(ARM_CLOCK - 100);
    capture_check_window_reads("reads while capture runs");
    check(irq === 1'b0, "irq_o low before any freeze");

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (ch % 3 == 1) begin
        write_chan(ch, REG_COLLAPSE_THRESHOLD, 32'(capture_collapse_threshold));
        write_chan(ch, REG_COLLAPSE_FRAMES, 32'(capture_trip_frames));
      end else if (ch % 3 == 2) begin
        write_chan(ch, REG_FWD_THRESHOLD, 32'(capture_forward_threshold));
        write_chan(ch, REG_FWD_FRAMES, 32'(capture_trip_frames));
      end
    end
    commit_and_wait(banks, 40);
    for (int ch = 0; ch < NUM_CHANNELS; ch += 3) begin
      wait_clock(ARM_CLOCK + 100 + 120 * ch);
      interlocks.open_chain(ch, $urandom_range(12000, 100));
    end

    // Buffers in the order they freeze
    for (int p = 0; p <= 4095; p++) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) if (post[ch] == p) order.push_back(ch);
    end
    foreach (order[i]) begin
      int ch;
      ch = order[i];
      cause = ch % 3;
      what = $sformatf("channel %0d %s trip, post %0d", ch, (cause == 0) ? "interlock" : (cause == 1) ? "collapse" : "forward",
                       post[ch]);
      repeat (400) begin
        read_chan(ch, REG_CH_STATE, value);
        if (value[CH_STATE_TRIPPED]) break;
        wait_clocks(4);
      end
      check(value[CH_STATE_TRIPPED] == 1'b1, $sformatf("%s: channel tripped", what));
      if (!value[CH_STATE_TRIPPED]) continue;
      read_trip_time(ch, trip_time);
      capture_wait_frozen(ch, trip_time + 4 * (post[ch] + 2) + 400, seen, exact);
      if (seen < 0) continue;
      expect_read(chan_addr(ch, REG_CH_STATUS), (32'h1 << CH_STATUS_TRIP) | (32'h1 << CH_STATUS_CAPTURE_FROZEN),
                  $sformatf("%s: CH_STATUS", what));
      if (ch == 1) begin
        check(irq === 1'b1, $sformatf("%s: irq_o high with capture_frozen enabled", what));
        apb.write_ok(chan_addr(ch, REG_CH_STATUS), 32'h1 << CH_STATUS_CAPTURE_FROZEN);
        expect_read(chan_addr(ch, REG_CH_STATUS), 32'h1 << CH_STATUS_TRIP, $sformatf("%s: W1C of capture_frozen", what));
        check(irq === 1'b0, $sformatf("%s: irq_o low after the W1C", what));
        capture_expect_frozen_state(ch, 1'b1, $sformatf("%s: state stays frozen after the W1C", what));
      end
      capture_read_pointer(ch, pointer);
      capture_read_window(ch);
      capture_check_buffer(ch, CAPTURE_CAVITY, 0, post[ch], trip_time, CAPTURE_DEPTH, pointer, -1, seen, exact, what,
                       last_frame);
    end

    // A new trip and a trigger leave a frozen buffer alone.
    interlocks.close_chain(0, 0);
    wait_clocks(8);
    rearm(0, done);
    expect_tripped(0, 1'b0, "channel 0 re-armed");
    capture_read_pointer(0, pointer);
    interlocks.open_chain(0, 3000);
    apb.write_ok(chan_addr(0, REG_CAPTURE_CMD), 32'h1 << CAPTURE_CMD_TRIGGER);
    wait_clocks(4 * post[0] + 200);
    expect_tripped(0, 1'b1, "channel 0 tripped again");
    capture_expect_unchanged(0, pointer, "channel 0 after a second trip and a trigger");

    // A trip freeze and a capture re-arm in the same clock: the freeze wins.
    // A first trip measures the clocks from the interlock's start edge to the
    // latch edge, and the second puts the re-arm on the latch clock.
    write_chan(0, REG_CAPTURE_CTRL, capture_ctrl(CAPTURE_CAVITY, 0, 0));
    commit_and_wait(32'h1 << COMMIT_CHAN_BIT, 40);
    for (int attempt = 0; attempt < 2; attempt++) begin
      longint start_edge;
      longint latch;
      interlocks.close_chain(0, 0);
      wait_clocks(8);
      rearm(0, done);
      expect_tripped(0, 1'b0, $sformatf("channel 0 re-armed before trip %0d", attempt));
      apb.write_ok(chan_addr(0, REG_CAPTURE_CMD), 32'h1 << CAPTURE_CMD_REARM);
      capture_expect_frozen_state(0, 1'b0, $sformatf("channel 0 capture re-armed before trip %0d", attempt));
      start_edge = clock_count + 40;
      if (attempt == 0) begin
        drop_interlock(0, start_edge, 3000);
        wait_clocks(20);
        read_trip_time(0, latch);
        latch_offset = latch - start_edge;
        note($sformatf("interlock latch %0d clocks after its start edge", latch_offset));
      end else begin
        latch = start_edge + latch_offset;
        fork
          drop_interlock(0, start_edge, 3000);
          begin
            wait_clock(latch - 3);
            timed_write(chan_addr(0, REG_CAPTURE_CMD), 32'h1 << CAPTURE_CMD_REARM, done);
          end
        join
        check(done + 1 == latch, $sformatf("capture re-arm acts in clock %0d, trip latch clock %0d", done + 1, latch));
        wait_clocks(20);
        read_trip_time(0, trip_time);
        check(trip_time == latch, $sformatf("TRIP_TIME %0d, expected %0d", trip_time, latch));
        capture_read_pointer(0, pointer);
        wait_clocks(200);
        capture_expect_frozen_state(0, 1'b1, "freeze and capture re-arm in one clock");
        capture_read_pointer(0, trip_pointer);
        check(trip_pointer == pointer, $sformatf("pointer %0d after the freeze and re-arm, %0d later", pointer,
                                                 trip_pointer));
      end
    end
    capture_check_window_reads("every window read");
  endtask

  function automatic longint capture_freeze_estimate(input longint trigger, input int decim_log2, input int post);
    return trigger + ((longint'(4 * post)) << decim_log2);
  endfunction

  // HOST TRIGGERS
  // Each source on its own channel (k mod 3 gives cavity, forward, drive) with
  // a host trigger and the whole ring checked, with a second trigger while
  // channel 0 counts. Then a refused window write, a trip and a trigger on a
  // frozen buffer, a re-arm with decimation whose words from address 0 on are
  // checked, a re-arm and trigger in one write, and the pointer of a buffer
  // frozen with nothing written since its re-arm.
  task automatic test_capture_host();
    int post[6] = '{300, 0, 1234, 4095, 17, 999};
    int decim[6] = '{2, 1, 3, 1, 2, 4};
    int repost[6] = '{100, 50, 10, 60, 30, 5};
    longint trigger[NUM_CHANNELS];
    longint rearm_clock[NUM_CHANNELS];
    int frozen_pointer[NUM_CHANNELS];
    int order[$];
    longint frames[$];
    longint change_rearm;
    longint change_clock;
    int switch_index;
    int bad_gaps;
    logic [31:0] value;
    int pointer;
    int valid;
    longint seen;
    bit exact;
    longint last_frame;
    longint done;
    logic [31:0] banks;
    bit err;
    string what;

    capture_load_vectors();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) capture_offset[ch] = 701 * ch + 11;
    capture_start_stimulus();
    banks = commit_all_channels();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) capture_setup_channel(ch, ch % 3, 0, post[ch]);
    commit_and_wait(banks, 40);
    wait_clock(17000);

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      wait_clocks($urandom_range(40, 1));
      timed_write(chan_addr(ch, REG_CAPTURE_CMD), 32'h1 << CAPTURE_CMD_TRIGGER, done);
      trigger[ch] = done + 1;
    end
    // A new post count and a second trigger while counting change nothing.
    wait_clock(trigger[0] + 400);
    write_chan(0, REG_CAPTURE_CTRL, capture_ctrl(CAPTURE_CAVITY, 0, 7));
    commit_and_wait(32'h1 << COMMIT_CHAN_BIT, 40);
    apb.write_ok(chan_addr(0, REG_CAPTURE_CMD), 32'h1 << CAPTURE_CMD_TRIGGER);
    wait_clocks(60);
    capture_expect_frozen_state(0, 1'b0, "channel 0 counting after a new post count and a second trigger");
    // A trip while counting is a trigger too, and is ignored as well.
    interlocks.open_chain(0, 700);
    wait_clocks(100);
    expect_tripped(0, 1'b1, "channel 0 tripped while counting");
    capture_expect_frozen_state(0, 1'b0, "channel 0 counting after a trip");

    for (int p = 0; p <= 4095; p++) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) if (post[ch] == p) order.push_back(ch);
    end
    foreach (order[i]) begin
      int ch;
      ch = order[i];
      what = $sformatf("channel %0d host trigger, source %0d, post %0d", ch, ch % 3, post[ch]);
      capture_wait_frozen(ch, trigger[ch] + 4 * (post[ch] + 2) + 400, seen, exact);
      if (seen < 0) continue;
      expect_read(chan_addr(ch, REG_CH_STATUS), (32'h1 << CH_STATUS_CAPTURE_FROZEN) | (32'(ch == 0) << CH_STATUS_TRIP),
                  $sformatf("%s: CH_STATUS", what));
      capture_read_pointer(ch, pointer);
      frozen_pointer[ch] = pointer;
      if (ch < 3) begin
        capture_read_window(ch);
        valid = CAPTURE_DEPTH;
      end else begin
        // The trip test reads these windows whole.
        valid = 1024;
        for (int i = 0; i < valid; i++) begin
          capture_window_read(ch, (pointer - i) & (CAPTURE_DEPTH - 1), capture_words[ch][(pointer-i)&(CAPTURE_DEPTH-1)]);
        end
      end
      capture_check_buffer(ch, ch % 3, 0, post[ch], trigger[ch], valid, pointer, -1, seen, exact, what, last_frame);
      if (ch == 1) begin
        // Window write refused after two wait states
        apb.write(window_addr(1, pointer), 32'h1234_5678, err);
        check(err && apb.last_wait_states == CAPTURE_WAIT_STATES,
              $sformatf("window write: err %0d after %0d wait states", err, apb.last_wait_states));
        // A trip and a second trigger while frozen
        interlocks.open_chain(1, 500);
        apb.write_ok(chan_addr(1, REG_CAPTURE_CMD), 32'h1 << CAPTURE_CMD_TRIGGER);
        wait_clocks(400);
        expect_tripped(1, 1'b1, "channel 1 tripped while frozen");
        capture_expect_unchanged(1, pointer, "channel 1 after a window write, a trip and a trigger");
        interlocks.close_chain(1, 0);
        wait_clocks(8);
        rearm(1, done);
        expect_tripped(1, 1'b0, "channel 1 re-armed");
      end
    end

    interlocks.close_chain(0, 0);
    wait_clocks(8);
    rearm(0, done);
    expect_tripped(0, 1'b0, "channel 0 re-armed");

    // Re-arm with decimation. The pointer keeps its value until the next freeze.
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      write_chan(ch, REG_CAPTURE_CTRL, capture_ctrl(ch % 3, decim[ch], repost[ch]));
      apb.write_ok(chan_addr(ch, REG_CH_STATUS), 32'h1F);
    end
    commit_and_wait(banks, 40);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      timed_write(chan_addr(ch, REG_CAPTURE_CMD), 32'h1 << CAPTURE_CMD_REARM, done);
      rearm_clock[ch] = done + 1;
      capture_expect_frozen_state(ch, 1'b0, $sformatf("channel %0d after the re-arm", ch));
      expect_read(chan_addr(ch, REG_CH_STATUS), 32'h0, $sformatf("channel %0d CH_STATUS after the re-arm", ch));
      expect_read(chan_addr(ch, REG_CAPTURE_POINTER), 32'(frozen_pointer[ch]),
                  $sformatf("channel %0d CAPTURE_POINTER after the re-arm", ch));
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      wait_clock(rearm_clock[ch] + 4000 + $urandom_range(3, 0));
      timed_write(chan_addr(ch, REG_CAPTURE_CMD), 32'h1 << CAPTURE_CMD_TRIGGER, done);
      trigger[ch] = done + 1;
    end
    order.delete();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      int slot;
      slot = order.size();
      while (slot > 0 && capture_freeze_estimate(trigger[order[slot-1]], decim[order[slot-1]], repost[order[slot-1]])
                           > capture_freeze_estimate(trigger[ch], decim[ch], repost[ch])) slot--;
      order.insert(slot, ch);
    end
    foreach (order[i]) begin
      int ch;
      ch = order[i];
      what = $sformatf("channel %0d re-armed, source %0d, decimation 2^%0d, post %0d", ch, ch % 3, decim[ch],
                       repost[ch]);
      capture_wait_frozen(ch, trigger[ch] + ((longint'(4 * (repost[ch] + 2))) << decim[ch]) + 400, seen, exact);
      if (seen < 0) continue;
      capture_read_pointer(ch, pointer);
      for (int a = 0; a <= pointer; a++) capture_window_read(ch, a, capture_words[ch][a]);
      capture_check_buffer(ch, ch % 3, decim[ch], repost[ch], trigger[ch], pointer + 1, pointer, rearm_clock[ch], seen,
                       exact, what, last_frame);
    end

    // Re-arm and trigger in one write: the count starts from the re-arm.
    timed_write(chan_addr(0, REG_CAPTURE_CMD), (32'h1 << CAPTURE_CMD_REARM) | (32'h1 << CAPTURE_CMD_TRIGGER), done);
    capture_wait_frozen(0, done + ((longint'(4 * (repost[0] + 2))) << decim[0]) + 400, seen, exact);
    if (seen >= 0) begin
      capture_read_pointer(0, pointer);
      check(pointer == repost[0] - 1 || pointer == repost[0],
            $sformatf("re-arm and trigger together: pointer %0d after a count of %0d", pointer, repost[0]));
      for (int a = 0; a <= pointer; a++) capture_window_read(0, a, capture_words[0][a]);
      capture_check_buffer(0, CAPTURE_CAVITY, decim[0], repost[0], done + 1, pointer + 1, pointer, done + 1, seen, exact,
                       "channel 0 re-armed and triggered in one write", last_frame);
    end

    // Source 3 is the vector-sum output, written one clock after the cavity DDC output.
    write_chan(1, REG_CAPTURE_CTRL, capture_ctrl(CAPTURE_SUM, 0, 5));
    commit_and_wait(32'h1 << (COMMIT_CHAN_BIT + 1), 40);
    expect_read(chan_addr(1, REG_CAPTURE_CTRL), capture_ctrl(CAPTURE_SUM, 0, 5), "CAPTURE_CTRL source 3 reads back");
    timed_write(chan_addr(1, REG_CAPTURE_CMD), (32'h1 << CAPTURE_CMD_REARM) | (32'h1 << CAPTURE_CMD_TRIGGER), done);
    capture_wait_frozen(1, done + 4 * (5 + 2) + 400, seen, exact);
    if (seen >= 0) begin
      capture_read_pointer(1, pointer);
      check(pointer == 4 || pointer == 5, $sformatf("source 3: pointer %0d after a count of 5", pointer));
      for (int a = 0; a <= pointer; a++) capture_window_read(1, a, capture_words[1][a]);
      capture_check_buffer(1, CAPTURE_SUM, 0, 5, done + 1, pointer + 1, pointer, done + 1, seen, exact,
                           "channel 1 re-armed and triggered under source 3", last_frame);
      check(capture_lag_low[CAPTURE_SUM] < 3 + CAPTURE_LATENCY_SUM
              && 3 + CAPTURE_LATENCY_SUM <= capture_lag_high[CAPTURE_SUM],
            $sformatf("source 3: write lag %0d..%0d clocks after 4m, latency %0d gives %0d",
                      capture_lag_low[CAPTURE_SUM], capture_lag_high[CAPTURE_SUM], CAPTURE_LATENCY_SUM,
                      3 + CAPTURE_LATENCY_SUM));
    end

    // Freezes at a post count of 0 in every clock of the frame, each followed
    // by a re-arm, so a word held back at one freeze would show at address 0
    // of the next buffer.
    for (int ch = 0; ch < 2; ch++) write_chan(ch, REG_CAPTURE_CTRL, capture_ctrl(ch, 0, 0));
    commit_and_wait(32'h3 << COMMIT_CHAN_BIT, 40);
    for (int k = 0; k < 8; k++) begin
      int ch;
      longint rearmed;
      ch = k % 2;
      timed_write(chan_addr(ch, REG_CAPTURE_CMD), 32'h1 << CAPTURE_CMD_REARM, done);
      rearmed = done + 1;
      wait_clocks(100 + k / 2);
      timed_write(chan_addr(ch, REG_CAPTURE_CMD), 32'h1 << CAPTURE_CMD_TRIGGER, done);
      capture_wait_frozen(ch, done + 40, seen, exact);
      if (seen < 0) continue;
      capture_read_pointer(ch, pointer);
      for (int a = 0; a <= pointer; a++) capture_window_read(ch, a, capture_words[ch][a]);
      capture_check_buffer(ch, ch, 0, 0, done + 1, pointer + 1, pointer, rearmed, seen, exact,
                       $sformatf("channel %0d frozen at once, trigger in clock %0d", ch, done + 1), last_frame);
    end

    // A new decimation sets the gap after the next written frame. Each word
    // from address 0 on is matched to its frame, and the gaps must run 2, ...,
    // 2, 8, ... with the change at the first frame written from the copy edge.
    write_chan(0, REG_CAPTURE_CTRL, capture_ctrl(CAPTURE_CAVITY, 1, 30));
    commit_and_wait(32'h1 << COMMIT_CHAN_BIT, 40);
    timed_write(chan_addr(0, REG_CAPTURE_CMD), 32'h1 << CAPTURE_CMD_REARM, done);
    change_rearm = done + 1;
    wait_clocks(600);
    write_chan(0, REG_CAPTURE_CTRL, capture_ctrl(CAPTURE_CAVITY, 3, 30));
    change_clock = (clock_count / SLOT_CLOCKS + 2) * SLOT_CLOCKS;
    commit_at(32'h1 << COMMIT_CHAN_BIT, change_clock);
    wait_clock(change_clock + 200);
    timed_write(chan_addr(0, REG_CAPTURE_CMD), 32'h1 << CAPTURE_CMD_TRIGGER, done);
    capture_wait_frozen(0, done + 32 * 32 + 400, seen, exact);
    if (seen >= 0) begin
      capture_read_pointer(0, pointer);
      frames.delete();
      for (int a = 0; a <= pointer; a++) begin
        longint from;
        longint found_frame;
        capture_window_read(0, a, value);
        from = (a == 0) ? (change_rearm - CAPTURE_LAG_MAX) / 4 - 2 : frames[a-1] + 1;
        found_frame = -1;
        for (longint m = from; m < from + 24; m++) begin
          if (capture_word_ok(0, CAPTURE_CAVITY, m, value)) begin
            found_frame = m;
            break;
          end
        end
        if (found_frame < 0) break;
        frames.push_back(found_frame);
      end
      check(frames.size() == pointer + 1, $sformatf("decimation change: %0d of %0d words matched to frames",
                                                    frames.size(), pointer + 1));
      switch_index = -1;
      bad_gaps = 0;
      for (int i = 0; i + 1 < frames.size(); i++) begin
        if (switch_index < 0 && frames[i+1] - frames[i] == 8) switch_index = i;
        if (frames[i+1] - frames[i] != ((switch_index >= 0) ? 8 : 2)) bad_gaps++;
      end
      check(bad_gaps == 0 && switch_index > 0,
            $sformatf("decimation change: %0d gaps out of order, first gap of 8 after word %0d", bad_gaps, switch_index));
      if (switch_index > 0) begin
        check(4 * frames[switch_index] + capture_lag_high[CAPTURE_CAVITY] + 1 >= change_clock - 1
                && 4 * frames[switch_index - 1] + capture_lag_low[CAPTURE_CAVITY] <= change_clock,
              $sformatf("decimation change copied in clock %0d: frames %0d and %0d around it, lag %0d..%0d",
                        change_clock, frames[switch_index - 1], frames[switch_index],
                        capture_lag_low[CAPTURE_CAVITY], capture_lag_high[CAPTURE_CAVITY]));
        note($sformatf("decimation change copied in clock %0d: gaps of 2 up to frame %0d, then 8", change_clock,
                       frames[switch_index]));
      end
    end

    // Nothing written since the re-arm: the pointer is the address before
    // address 0, whether the trigger shares the re-arm's write or follows it.
    // Every source offers a frame every 4 clocks, so the re-arm acts two clocks
    // after a presentation and a separate trigger two clocks later, in the next
    // presentation clock, whose frame the freeze drops.
    write_chan(0, REG_CAPTURE_CTRL, capture_ctrl(CAPTURE_CAVITY, 0, 0));
    commit_and_wait(32'h1 << COMMIT_CHAN_BIT, 40);
    capture_read_pointer(0, pointer);
    check(pointer != CAPTURE_DEPTH - 1, $sformatf("channel 0 pointer %0d before the empty freezes", pointer));
    for (int together = 1; together >= 0; together--) begin
      longint planned;
      what = together ? "re-arm and trigger in one write" : "re-arm, then a trigger";
      planned = clock_count + 12;
      while ((planned - CAPTURE_LATENCY_DDC) % 4 != 0) planned++;
      wait_clock(planned - 3);
      if (together) begin
        timed_write(chan_addr(0, REG_CAPTURE_CMD), (32'h1 << CAPTURE_CMD_REARM) | (32'h1 << CAPTURE_CMD_TRIGGER), done);
      end else begin
        timed_write(chan_addr(0, REG_CAPTURE_CMD), 32'h1 << CAPTURE_CMD_REARM, done);
        check(done + 1 == planned, $sformatf("%s: re-arm acts in clock %0d, planned %0d", what, done + 1, planned));
        timed_write(chan_addr(0, REG_CAPTURE_CMD), 32'h1 << CAPTURE_CMD_TRIGGER, done);
        planned += 2;
      end
      check(done + 1 == planned, $sformatf("%s: trigger acts in clock %0d, planned %0d", what, done + 1, planned));
      capture_wait_frozen(0, done + 40, seen, exact);
      capture_read_pointer(0, pointer);
      note($sformatf("%s with nothing written since: CAPTURE_POINTER %0d", what, pointer));
      check(pointer == CAPTURE_DEPTH - 1, $sformatf("%s with nothing written since: CAPTURE_POINTER %0d, expected %0d",
                                                    what, pointer, CAPTURE_DEPTH - 1));
    end
    capture_check_window_reads("every window read");
  endtask

  // RESET
  // A reset lands in a window read while one buffer counts after its trigger
  // and another is frozen. The first access after the release is a window
  // read, then capture starts again and its words since the reset are checked.
  task automatic test_capture_reset();
    logic [31:0] value;
    logic [31:0] banks;
    longint trigger;
    longint landed;
    longint seen;
    longint done;
    bit exact;
    longint last_frame;
    int pointer;
    int valid;
    bit err;

    capture_load_vectors();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) capture_offset[ch] = 313 * ch + 5;
    capture_start_stimulus();
    banks = commit_all_channels();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) capture_setup_channel(ch, ch % 3, 0, (ch == 0) ? 4000 : 10);
    commit_and_wait(banks, 40);
    wait_clock(3000);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) apb.write_ok(chan_addr(ch, REG_CAPTURE_CMD), 32'h1 << CAPTURE_CMD_TRIGGER);
    wait_clock(3400);
    capture_expect_frozen_state(0, 1'b0, "channel 0 counting before the reset");
    capture_expect_frozen_state(1, 1'b1, "channel 1 frozen before the reset");
    capture_read_pointer(1, pointer);

    // Words near a frozen pointer have been written, so their reads are known.
    fork
      apb.read(window_addr(1, pointer), value, err);
      begin
        @(negedge clk);
        @(negedge clk);
        @(negedge clk);
        #3;
        rst_n = 1'b0;
      end
    join
    repeat (3) @(posedge clk);
    check(!apb.pready, "pready low in reset");
    #1;
    rst_n = 1'b1;
    check(clock_count == 0, "release is followed by clock 0");
    capture_window_read(1, (pointer - 1) & (CAPTURE_DEPTH - 1), value);
    #1;
    check(clock_count - 1 == 1 + CAPTURE_WAIT_STATES,
          $sformatf("window read set up in clock 0 completed in clock %0d", clock_count - 1));
    capture_check_window_reads("first access after the reset");
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      // The tracker runs in every mode and may have completed a window since the release.
      read_chan(ch, REG_CH_STATE, value);
      check((value & ~(32'h1 << CH_STATE_SEL_VALID)) == 32'h0,
            $sformatf("channel %0d CH_STATE %h after the reset, sel_valid left out", ch, value));
      expect_read(chan_addr(ch, REG_CH_STATUS), 32'h0, $sformatf("channel %0d CH_STATUS after the reset", ch));
      expect_read(chan_addr(ch, REG_CAPTURE_POINTER), 32'h0, $sformatf("channel %0d CAPTURE_POINTER after the reset", ch));
      expect_read(chan_addr(ch, REG_CAPTURE_CTRL), 32'h0, $sformatf("channel %0d CAPTURE_CTRL after the reset", ch));
    end

    // Capture again from the reset on
    for (int ch = 0; ch < NUM_CHANNELS; ch++) capture_setup_channel(ch, ch % 3, 0, 20);
    commit_and_wait(banks, 40);
    landed = clock_count;
    wait_clock(2800);
    timed_write(chan_addr(0, REG_CAPTURE_CMD), 32'h1 << CAPTURE_CMD_TRIGGER, done);
    trigger = done + 1;
    capture_wait_frozen(0, trigger + 4 * 22 + 400, seen, exact);
    if (seen < 0) return;
    capture_read_pointer(0, pointer);
    valid = int'((trigger - landed - CAPTURE_LAG_MAX - 12) / 4) + 20;
    for (int i = 0; i < valid; i++) begin
      capture_window_read(0, (pointer - i) & (CAPTURE_DEPTH - 1), capture_words[0][(pointer-i)&(CAPTURE_DEPTH-1)]);
    end
    capture_check_buffer(0, CAPTURE_CAVITY, 0, 20, trigger, valid, pointer, -1, seen, exact, "channel 0 after the reset",
                     last_frame);
    // The first word after the reset went to address 0, and the DDC presents
    // its first frame within a few frames of the release.
    check(last_frame >= 0 && last_frame - pointer >= -(CAPTURE_LAG_MAX / 4) - 1 && last_frame - pointer <= 8,
          $sformatf("channel 0: address 0 holds frame %0d after the reset", last_frame - pointer));
    capture_check_window_reads("every window read");
  endtask

  // SOURCE LATENCY
  // Each case re-arms one buffer, places the trigger on the write edge of a
  // written frame or one clock before it, and reads every word from address 0
  // to the pointer. The trigger frame and the pointer follow from the source's
  // latency alone, so a constant error of one write in the post count, or of
  // one clock up to one written frame in a latency, moves the pointer and the
  // word at CAPTURE_POINTER - CAPTURE_POST_COUNT.
  localparam int CAPTURE_LEAD_WORDS = 8;  // words from the re-arm to the frame whose write edge is placed
  localparam int CAPTURE_INTERLOCK_PS = 3000;
  localparam int CAPTURE_HOST_CASES = 14;
  localparam int CAPTURE_TRIP_CASES = 8;

  function automatic int capture_latency(input int ch, input int source);
    if (source == CAPTURE_SUM) return CAPTURE_LATENCY_SUM;
    if (source != CAPTURE_DRIVE) return CAPTURE_LATENCY_DDC;
    return capture_drive_ap[ch] ? CAPTURE_LATENCY_DRIVE_AP : CAPTURE_LATENCY_DRIVE_IQ;
  endfunction

  function automatic longint capture_write_edge(input int latency, input longint frame);
    return 4 * frame + 3 + latency;
  endfunction

  // Frame m is presented in clock 4m + 2 + latency, and the first one after
  // the re-arm clock goes to address 0.
  function automatic longint capture_first_frame(input int latency, input longint rearm);
    return (rearm - 2 - latency) / 4 + 1;
  endfunction

  // The last written frame at or before edge `trigger`
  function automatic longint capture_trigger_frame(input int latency, input longint first, input int decim_log2,
                                               input longint trigger);
    longint span;
    span = 4 * (longint'(1) << decim_log2);
    return first + ((trigger - capture_write_edge(latency, first)) / span) * (longint'(1) << decim_log2);
  endfunction

  // Re-arms the buffer in a clock two clocks clear of every presentation of
  // the source, so the first frame after it is never in doubt.
  task automatic capture_rearm_clear(input int ch, input int latency, output longint rearm_clock);
    longint done;
    longint planned;
    planned = clock_count + 12;
    while ((planned - latency) % 4 != 0) planned++;
    wait_clock(planned - 3);
    timed_write(chan_addr(ch, REG_CAPTURE_CMD), 32'h1 << CAPTURE_CMD_REARM, done);
    rearm_clock = done + 1;
    check(rearm_clock == planned, $sformatf("channel %0d capture re-arm acts in clock %0d, planned %0d", ch, rearm_clock,
                                            planned));
  endtask

  // Reads the pointer and every word from address 0 to the expected pointer.
  // frames[a] is the frame expected at address a, or -1 for a zero word, and
  // the last post + 1 entries are the trigger frame and its counted words.
  task automatic capture_check_record(input int ch, input int source, input longint frames[$], input int post,
                                      input string what);
    logic [31:0] words[$];
    logic [31:0] value;
    int pointer;
    int expected_pointer;
    int trigger_address;
    int bad;
    bit ok;
    expected_pointer = frames.size() - 1;
    trigger_address = expected_pointer - post;
    capture_read_pointer(ch, pointer);
    check(pointer == expected_pointer,
          $sformatf("%s: CAPTURE_POINTER %0d, expected %0d (trigger frame %0d at address %0d and %0d counted words)", what,
                    pointer, expected_pointer, frames[trigger_address], trigger_address, post));
    bad = 0;
    for (int a = 0; a <= expected_pointer; a++) begin
      capture_window_read(ch, a, value);
      words.push_back(value);
      ok = (frames[a] < 0) ? (value === 32'h0) : capture_word_ok(ch, source, frames[a], value);
      if (!ok) begin
        if (bad < 4) begin
          note($sformatf("%s: address %0d: %s", what, a, (frames[a] < 0)
                         ? $sformatf("%h, expected the zero word", value)
                         : capture_word_text(ch, source, frames[a], value)));
        end
        bad++;
      end
    end
    check(bad == 0, $sformatf("%s: %0d of %0d words from address 0 differ from the model", what, bad,
                              expected_pointer + 1));

    // The word CAPTURE_POST_COUNT back from the pointer read
    if (pointer - post >= 0 && pointer - post <= expected_pointer) begin
      value = words[pointer-post];
      ok = (frames[trigger_address] < 0) ? (value === 32'h0)
                                         : capture_word_ok(ch, source, frames[trigger_address], value);
      check(ok, $sformatf("%s: word at CAPTURE_POINTER - %0d (address %0d) is not the trigger frame %0d: %s", what, post,
                          pointer - post, frames[trigger_address], capture_word_text(ch, source, frames[trigger_address],
                                                                                     value)));
    end else begin
      check(1'b0, $sformatf("%s: CAPTURE_POINTER - %0d is address %0d, outside the %0d words written since the re-arm",
                            what, post, pointer - post, expected_pointer + 1));
    end
    note($sformatf("%s: trigger frame %0d at address %0d, pointer %0d", what, frames[trigger_address], trigger_address,
                   pointer));
  endtask

  // The freeze edge shows in the first CH_STATE read completing after it.
  task automatic capture_check_freeze(input longint freeze_edge, input longint seen, input bit exact, input string what);
    check(seen >= freeze_edge + 1 && (!exact || seen <= freeze_edge + 2),
          $sformatf("%s: freeze first seen by a read completing in clock %0d%s, freeze edge %0d", what, seen,
                    exact ? "" : " (frozen at the first poll)", freeze_edge));
  endtask

  // Interlock start edge to trip latch edge, measured on channel 0
  task automatic capture_latch_offset(output longint offset);
    longint start_edge;
    longint latch;
    longint done;
    start_edge = clock_count + 20;
    drop_interlock(0, start_edge, CAPTURE_INTERLOCK_PS);
    wait_clocks(20);
    read_trip_time(0, latch);
    offset = latch - start_edge;
    note($sformatf("interlock latch %0d clocks after its start edge", offset));
    check(offset >= 0 && offset < 20, $sformatf("interlock latch %0d clocks after its start edge", offset));
    interlocks.close_chain(0, 0);
    wait_clocks(8);
    rearm(0, done);
    expect_tripped(0, 1'b0, "channel 0 re-armed after the latch measurement");
  endtask

  // Trips the channel so that the trip acts in clock `trigger` and returns the
  // value of TRIP_TIME.
  task automatic capture_trip_at(input int ch, input longint trigger, input longint latch_offset, output longint trip_time);
    drop_interlock(ch, trigger - latch_offset, CAPTURE_INTERLOCK_PS);
    wait_clocks(int'(latch_offset) + 4);
    expect_tripped(ch, 1'b1, $sformatf("channel %0d tripped", ch));
    read_trip_time(ch, trip_time);
  endtask

  task automatic capture_trip_release(input int ch);
    longint done;
    interlocks.close_chain(ch, 0);
    wait_clocks(8);
    rearm(ch, done);
    expect_tripped(ch, 1'b0, $sformatf("channel %0d re-armed", ch));
  endtask

  // One capture of a source: re-arm, a trigger placed at the write edge of
  // frame first + 8 writes (or one clock before it), the freeze and the record.
  task automatic capture_latency_case(input int ch, input int source, input int decim_log2, input int post,
                                      input bit by_trip, input bit early, input longint latch_offset);
    longint step;
    int latency;
    longint rearm_clock;
    longint first;
    longint planned;
    longint trigger;
    longint trigger_frame;
    longint freeze_edge;
    longint done;
    longint seen;
    bit exact;
    longint frames[$];
    string what;

    latency = capture_latency(ch, source);
    step = longint'(1) << decim_log2;
    what = $sformatf("channel %0d, source %0d%s, decimation 2^%0d, post %0d, %s %s the write edge", ch, source,
                     (source == CAPTURE_DRIVE) ? (capture_drive_ap[ch] ? " (A/P)" : " (I/Q)") : "", decim_log2, post,
                     by_trip ? "trip" : "host trigger", early ? "one clock before" : "on");
    write_chan(ch, REG_CAPTURE_CTRL, capture_ctrl(source, decim_log2, post));
    commit_and_wait(32'h1 << (COMMIT_CHAN_BIT + ch), 40);
    capture_rearm_clear(ch, latency, rearm_clock);
    first = capture_first_frame(latency, rearm_clock);
    planned = capture_write_edge(latency, first + CAPTURE_LEAD_WORDS * step) - longint'(early);

    // Trigger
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

    // Expected record from the trigger clock seen
    trigger_frame = capture_trigger_frame(latency, first, decim_log2, trigger);
    for (longint m = first; m <= trigger_frame + post * step; m += step) frames.push_back(m);
    freeze_edge = (post == 0) ? trigger : capture_write_edge(latency, trigger_frame + post * step);
    capture_wait_frozen(ch, freeze_edge + 200, seen, exact);
    if (seen < 0) return;
    capture_check_freeze(freeze_edge, seen, exact, what);
    capture_check_record(ch, source, frames, post, what);
    if (by_trip) capture_trip_release(ch);
  endtask

  // Host triggers on every source at decimations 2^0 and 2^2, the drive in
  // both loop modes, then trips under the cavity and forward sources. The last
  // channel runs the amplitude/phase loop, which it enters while tripped, so
  // its integrators start from zero.
  task automatic capture_latency_setup(output int ap_channel);
    logic [31:0] banks;
    logic [31:0] value;
    capture_load_vectors();
    for (int k = 0; k < NUM_CHANNELS; k++) capture_offset[k] = 577 * k + 29;
    capture_start_stimulus();
    ap_channel = NUM_CHANNELS - 1;
    capture_drive_ap[ap_channel] = 1'b1;
    interlocks.open_chain(ap_channel, 0);
    banks = commit_all_channels();
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      capture_setup_channel(k, CAPTURE_CAVITY, 0, 0);
      write_chan(k, REG_AP_KP_AMP, 32'(capture_drive_kp));
      write_chan(k, REG_AP_KP_PHASE, 32'(capture_drive_kp));
    end
    write_chan(ap_channel, REG_CH_CTRL, 32'h1 << CH_CTRL_MODE);
    expect_tripped(ap_channel, 1'b1, "amplitude/phase channel tripped for the mode change");
    commit_and_wait(banks, 40);
    capture_trip_release(ap_channel);
    read_chan(ap_channel, REG_CH_STATE, value);
    check(value[CH_STATE_MODE] == 1'b1, $sformatf("channel %0d CH_STATE %h, amplitude/phase mode", ap_channel, value));
    wait_clock(2000);
  endtask

  task automatic test_capture_latency();
    int host_source[CAPTURE_HOST_CASES] = '{0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 2, 2, 2, 2};
    int host_decim[CAPTURE_HOST_CASES] = '{0, 0, 2, 2, 0, 0, 2, 2, 0, 0, 2, 2, 0, 2};
    int host_post[CAPTURE_HOST_CASES] = '{300, 0, 7, 3, 9, 1, 4, 11, 6, 13, 2, 8, 5, 6};
    bit host_ap[CAPTURE_HOST_CASES] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1};
    int trip_source[CAPTURE_TRIP_CASES] = '{0, 0, 0, 0, 1, 1, 1, 1};
    int trip_decim[CAPTURE_TRIP_CASES] = '{0, 0, 2, 2, 0, 0, 2, 2};
    int trip_post[CAPTURE_TRIP_CASES] = '{5, 2, 3, 0, 4, 10, 1, 6};
    int ap_channel;
    int ch;
    longint latch_offset;

    capture_latency_setup(ap_channel);
    for (int i = 0; i < CAPTURE_HOST_CASES; i++) begin
      ch = host_ap[i] ? ap_channel : i % (NUM_CHANNELS - 1);
      capture_latency_case(ch, host_source[i], host_decim[i], host_post[i], 1'b0, 1'(i % 2), 0);
    end
    capture_latch_offset(latch_offset);
    for (int i = 0; i < CAPTURE_TRIP_CASES; i++) begin
      capture_latency_case(i % NUM_CHANNELS, trip_source[i], trip_decim[i], trip_post[i], 1'b1, 1'(i % 2), latch_offset);
    end
    capture_check_window_reads("every window read");
  endtask

  // DRIVE RECORD AT A TRIP
  // From the trip, and after the re-arm until the first new drive, the drive
  // source presents a zero word in every drive clock of the loop mode (4k + 1
  // in I/Q mode, 4k + 2 in A/P mode), so the record keeps one word per frame.
  // Each case places the latch at one phase against the drive presentations
  // and, where the count runs past it, the re-arm on a clock of the vector-sum
  // output (I/Q) or of its detector output (A/P), or one clock before it.
  localparam int CAPTURE_DRIVE_CASES = 10;

  // A negative rearm_phase leaves the channel tripped until the freeze.
  task automatic capture_drive_trip_case(input int ch, input int decim_log2, input int post, input int phase,
                                         input int rearm_phase, input longint latch_offset);
    int latency;
    int sum_out;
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

    latency = capture_latency(ch, CAPTURE_DRIVE);
    sum_out = capture_drive_ap[ch] ? SUM_DETECTOR_CLOCK : SUM_OUT_CLOCK;
    step = longint'(1) << decim_log2;
    what = $sformatf("channel %0d, drive (%s), decimation 2^%0d, post %0d, trip %0d clocks after a presentation, %s", ch,
                     capture_drive_ap[ch] ? "A/P" : "I/Q", decim_log2, post, phase,
                     (rearm_phase < 0) ? "no re-arm" : $sformatf("re-arm %0d clocks before a sum output",
                                                                 rearm_phase));
    write_chan(ch, REG_CAPTURE_CTRL, capture_ctrl(CAPTURE_DRIVE, decim_log2, post));
    commit_and_wait(32'h1 << (COMMIT_CHAN_BIT + ch), 40);
    capture_rearm_clear(ch, latency, rearm_clock);
    first = capture_first_frame(latency, rearm_clock);
    planned = capture_write_edge(latency, first + CAPTURE_LEAD_WORDS * step) - 1 + phase;
    check(clock_count < planned - latch_offset - 1, $sformatf("%s: trip planned for clock %0d too late", what, planned));
    capture_trip_at(ch, planned, latch_offset, trigger);
    check(trigger == planned, $sformatf("%s: trip latched in clock %0d, planned %0d", what, trigger, planned));
    trigger_frame = capture_trigger_frame(latency, first, decim_log2, trigger);
    freeze_edge = (post == 0) ? trigger : capture_write_edge(latency, trigger_frame + post * step);

    // Channel re-arm while the count runs
    resume = trigger_frame + post * step + 1;
    if (rearm_phase >= 0) begin
      interlocks.close_chain(ch, 0);
      wait_clocks(8);
      channel_rearm = clock_count + 8;
      while ((channel_rearm - sum_out + rearm_phase) % 4 != 0) channel_rearm++;
      check(channel_rearm + 4 * step < freeze_edge,
            $sformatf("%s: re-arm planned for clock %0d, freeze edge %0d", what, channel_rearm, freeze_edge));
      wait_clock(channel_rearm - 3);
      rearm(ch, done);
      check(done + 1 == channel_rearm, $sformatf("%s: REARM completed in clock %0d, planned %0d", what, done,
                                                 channel_rearm - 1));
      channel_rearm = done + 1;
      expect_tripped(ch, 1'b0, $sformatf("%s: re-armed", what));
      resume = (channel_rearm - sum_out) / 4 + 1;
    end

    // Drives presented up to the latch clock and from the first new drive on
    // keep their values, and every frame between has a zero word.
    zero_words = 0;
    new_drives = 0;
    for (longint m = first; m <= trigger_frame + post * step; m += step) begin
      frames.push_back((capture_write_edge(latency, m) - 1 > trigger && m < resume) ? -1 : m);
      if (frames[frames.size()-1] < 0) zero_words++;
      if (m >= resume) new_drives++;
    end
    note($sformatf("%s: %0d zero words and %0d new drives counted", what, zero_words, new_drives));
    check(rearm_phase < 0 || (zero_words > 0 && new_drives > 0),
          $sformatf("%s: the count spans %0d zero words and %0d new drives", what, zero_words, new_drives));
    capture_wait_frozen(ch, freeze_edge + 200, seen, exact);
    if (seen < 0) return;
    capture_check_freeze(freeze_edge, seen, exact, what);
    if (rearm_phase < 0) expect_tripped(ch, 1'b1, $sformatf("%s: tripped at the freeze", what));
    capture_check_record(ch, CAPTURE_DRIVE, frames, post, what);
    read_chan(ch, REG_CH_STATE, value);
    if (value[CH_STATE_TRIPPED]) capture_trip_release(ch);
  endtask

  // LOOP-MODE CHANGE WHILE TRIPPED
  // A commit lands a new loop mode in clock `landing` while the channel is
  // tripped under the drive source, and a rearm_phase of 0 or more re-arms the
  // channel after the landing. The zero words move to the drive clock of the
  // new mode. After a change from A/P to I/Q mode the first I/Q word comes 3
  // clocks after the last A/P word, so the buffer skips it and that window
  // writes no word.
  function automatic int capture_drive_clock(input bit ap_mode);
    return ap_mode ? DRIVE_CLOCK_AP : DRIVE_CLOCK_IQ;
  endfunction

  task automatic capture_mode_change_case(input int ch, input int decim_log2, input int post, input int phase,
                                          input int rearm_phase, input longint latch_offset);
    bit old_ap;
    bit new_ap;
    bit ap;
    int latency;
    int sum_out;
    longint step;
    longint rearm_clock;
    longint first;
    longint planned;
    longint trigger;
    longint landing;
    longint channel_rearm;
    longint resume;
    longint last_offered;
    longint offered;
    longint frame;
    longint freeze_edge;
    longint done;
    longint seen;
    bit exact;
    longint frames[$];
    bit frame_ap[$];
    int counted;
    int skipped;
    int zero_words;
    int new_drives;
    int pointer;
    int trigger_address;
    int bad;
    bit ok;
    logic [31:0] value;
    string what;

    old_ap = capture_drive_ap[ch];
    new_ap = !old_ap;
    latency = capture_latency(ch, CAPTURE_DRIVE);
    sum_out = new_ap ? SUM_DETECTOR_CLOCK : SUM_OUT_CLOCK;
    step = longint'(1) << decim_log2;
    what = $sformatf("channel %0d, drive from %s to %s while tripped, decimation 2^%0d, post %0d, trip %0d clocks after a presentation, %s",
                     ch, old_ap ? "A/P" : "I/Q", new_ap ? "A/P" : "I/Q", decim_log2, post, phase,
                     (rearm_phase < 0) ? "no re-arm" : $sformatf("re-arm %0d clocks before a sum output", rearm_phase));
    write_chan(ch, REG_CAPTURE_CTRL, capture_ctrl(CAPTURE_DRIVE, decim_log2, post));
    commit_and_wait(32'h1 << (COMMIT_CHAN_BIT + ch), 40);
    capture_rearm_clear(ch, latency, rearm_clock);
    first = capture_first_frame(latency, rearm_clock);
    planned = capture_write_edge(latency, first + CAPTURE_LEAD_WORDS * step) - 1 + phase;
    check(clock_count < planned - latch_offset - 1, $sformatf("%s: trip planned for clock %0d too late", what, planned));
    capture_trip_at(ch, planned, latch_offset, trigger);
    check(trigger == planned, $sformatf("%s: trip latched in clock %0d, planned %0d", what, trigger, planned));

    // New mode while tripped
    write_chan(ch, REG_CH_CTRL, new_ap ? 32'(MODE_AP) : 32'(MODE_IQ));
    landing = (clock_count / SLOT_CLOCKS + 2) * SLOT_CLOCKS;
    commit_at(32'h1 << (COMMIT_CHAN_BIT + ch), landing);
    wait_clock(landing + 2);
    read_chan(ch, REG_CH_STATE, value);
    check(value[CH_STATE_MODE] == new_ap && value[CH_STATE_TRIPPED],
          $sformatf("%s: CH_STATE %h after the landing in clock %0d", what, value, landing));

    // Channel re-arm while the count runs
    resume = longint'(1) << 40;
    if (rearm_phase >= 0) begin
      interlocks.close_chain(ch, 0);
      wait_clocks(8);
      channel_rearm = clock_count + 8;
      while ((channel_rearm - sum_out + rearm_phase) % 4 != 0) channel_rearm++;
      check(channel_rearm + 4 * step + 40 < trigger + 4 * post * step,
            $sformatf("%s: re-arm planned for clock %0d, trip in clock %0d", what, channel_rearm, trigger));
      wait_clock(channel_rearm - 3);
      rearm(ch, done);
      check(done + 1 == channel_rearm, $sformatf("%s: REARM completed in clock %0d, planned %0d", what, done,
                                                 channel_rearm - 1));
      channel_rearm = done + 1;
      expect_tripped(ch, 1'b0, $sformatf("%s: re-armed", what));
      resume = (channel_rearm - sum_out) / 4 + 1;
    end

    // One word per drive clock of the mode active in that clock, less a word
    // within 4 clocks of the one before, then decimated from the buffer re-arm.
    // Drives presented up to the latch clock and from the first new drive on
    // keep their values, and every word between is zero.
    last_offered = rearm_clock - 8;
    offered = 0;
    counted = 0;
    skipped = 0;
    zero_words = 0;
    new_drives = 0;
    freeze_edge = -1;
    for (longint c = rearm_clock + 1; freeze_edge < 0 && c < trigger + 8 * (post + 2) * step; c++) begin
      ap = (c >= landing) ? new_ap : old_ap;
      if (c % 4 != capture_drive_clock(ap) % 4) continue;
      if (c - last_offered < 4) begin
        skipped++;
        continue;
      end
      last_offered = c;
      offered++;
      if ((offered - 1) % step != 0) continue;
      frame = (c - capture_drive_clock(ap)) / 4;
      if (c > trigger && !(c >= landing && frame >= resume)) begin
        frame = -1;
        zero_words++;
      end else if (c > trigger) begin
        new_drives++;
      end
      frames.push_back(frame);
      frame_ap.push_back(ap);
      if (c + 1 > trigger) begin
        counted++;
        if (counted == post) freeze_edge = c + 1;
      end
    end
    note($sformatf("%s: landing in clock %0d, %0d word skipped, %0d zero words and %0d new drives counted", what,
                   landing, skipped, zero_words, new_drives));
    check(freeze_edge > landing + 8 && skipped == (old_ap ? 1 : 0) && (rearm_phase < 0 || new_drives > 0),
          $sformatf("%s: the count ends at edge %0d with %0d new drives, the landing in clock %0d", what, freeze_edge,
                    new_drives, landing));
    if (freeze_edge < 0) return;
    capture_wait_frozen(ch, freeze_edge + 200, seen, exact);
    if (seen < 0) return;
    capture_check_freeze(freeze_edge, seen, exact, what);

    // Record from address 0, each word against the model of its loop mode
    trigger_address = frames.size() - 1 - post;
    capture_read_pointer(ch, pointer);
    check(pointer == frames.size() - 1,
          $sformatf("%s: CAPTURE_POINTER %0d, expected %0d (trigger frame %0d at address %0d and %0d counted words)",
                    what, pointer, frames.size() - 1, frames[trigger_address], trigger_address, post));
    bad = 0;
    for (int a = 0; a < frames.size(); a++) begin
      capture_window_read(ch, a, value);
      capture_drive_ap[ch] = frame_ap[a];
      ok = (frames[a] < 0) ? (value === 32'h0) : capture_word_ok(ch, CAPTURE_DRIVE, frames[a], value);
      if (!ok && bad < 4) begin
        note($sformatf("%s: address %0d (%s): %s", what, a, frame_ap[a] ? "A/P" : "I/Q", (frames[a] < 0)
                       ? $sformatf("%h, expected the zero word", value)
                       : capture_word_text(ch, CAPTURE_DRIVE, frames[a], value)));
      end
      if (!ok) bad++;
    end
    capture_drive_ap[ch] = new_ap;
    check(bad == 0, $sformatf("%s: %0d of %0d words from address 0 differ from the model", what, bad, frames.size()));
    read_chan(ch, REG_CH_STATE, value);
    if (value[CH_STATE_TRIPPED]) capture_trip_release(ch);
  endtask

  task automatic test_capture_drive_trip();
    bit drive_ap[CAPTURE_DRIVE_CASES] = '{0, 0, 0, 0, 0, 0, 1, 1, 1, 1};
    int drive_decim[CAPTURE_DRIVE_CASES] = '{0, 0, 0, 0, 2, 2, 0, 0, 2, 0};
    int drive_post[CAPTURE_DRIVE_CASES] = '{24, 0, 20, 20, 6, 2, 4, 20, 6, 0};
    int drive_phase[CAPTURE_DRIVE_CASES] = '{1, 2, 2, 3, 0, 1, 0, 1, 2, 3};
    int drive_rearm[CAPTURE_DRIVE_CASES] = '{-1, -1, 0, 1, 0, -1, -1, 1, 0, -1};
    int ap_channel;
    longint latch_offset;

    capture_latency_setup(ap_channel);
    capture_latch_offset(latch_offset);
    for (int i = 0; i < CAPTURE_DRIVE_CASES; i++) begin
      capture_drive_trip_case(drive_ap[i] ? ap_channel : i % (NUM_CHANNELS - 1), drive_decim[i], drive_post[i],
                              drive_phase[i], drive_rearm[i], latch_offset);
    end
    capture_mode_change_case(ap_channel, 0, 24, 1, -1, latch_offset);
    capture_mode_change_case(ap_channel, 2, 10, 3, 0, latch_offset);
    capture_mode_change_case(ap_channel, 0, 36, 2, 1, latch_offset);
    capture_check_window_reads("every window read");
  endtask

  // WINDOW READS AROUND WRITES
  // Back-to-back reads of a window run from shortly after a re-arm until past
  // the freeze, at one of the four phases against the capture writes, while a
  // trip acts one clock before, on or after the nominal write edge of a placed
  // frame. A read holds the RAM in the first clock of its access phase. Every
  // record is still matched against each of the four clocks a read spans, so
  // a design that holds the RAM in another one is named as such, and only
  // the first access clock may fit every case of the run.
  localparam int CAPTURE_WINDOW_CASES = 24;
  localparam int CAPTURE_HOLD_CHOICES = 4;  // setup clock and the three access clocks
  localparam int CAPTURE_HOLD_SPECIFIED = 1;  // first clock of the access phase
  localparam int CAPTURE_TRAFFIC_LEAD = 7;  // writes under reads before the placed edge
  localparam int CAPTURE_WRITTEN_WORDS = 256;  // written before the first case, so their reads are defined

  bit [CAPTURE_HOLD_CHOICES-1:0] capture_hold_fits;
  int unsigned capture_reads_misplaced;

  task automatic capture_window_read_at(input int ch, input int address, input longint setup,
                                        output logic [31:0] value);
    wait_clock(setup - 1);
    capture_window_read(ch, address, value);
    #1;
    if (clock_count - 1 != setup + 1 + CAPTURE_WAIT_STATES) begin
      if (capture_reads_misplaced < 5) begin
        note($sformatf("window read planned for setup clock %0d completed in clock %0d", setup, clock_count - 1));
      end
      capture_reads_misplaced++;
    end
  endtask

  // Frames recorded from the re-arm to the freeze under the cavity source. A
  // frame is written at its nominal edge, or one edge later when a read of the
  // same window holds the RAM in that clock, and the count takes the edge of
  // the actual write. With a post count of 0 a word still waiting at the
  // freeze is dropped.
  function automatic void capture_window_predict(input longint first, input longint trigger, input int post,
                                                 input int hold, input longint reads[$], output longint frames[$],
                                                 output longint freeze_edge);
    longint write_edge;
    int counted;
    frames = {};
    counted = 0;
    freeze_edge = trigger;
    for (longint m = first; m < first + 4 * CAPTURE_DEPTH; m++) begin
      write_edge = capture_write_edge(CAPTURE_LATENCY_DDC, m);
      foreach (reads[i]) begin
        if (reads[i] + hold == write_edge) begin
          write_edge++;
          break;
        end
      end
      if (post == 0 && write_edge > trigger) break;
      frames.push_back(m);
      if (write_edge > trigger) begin
        counted++;
        if (counted == post) begin
          freeze_edge = write_edge;
          break;
        end
      end
    end
  endfunction

  task automatic capture_window_case(input int ch, input int read_ch, input int phase, input int offset,
                                     input int post, input longint latch_offset);
    longint rearm_clock;
    longint first;
    longint placed;
    longint trigger;
    longint trip_time;
    longint setup;
    longint stop;
    longint seen;
    longint freeze_edge;
    bit exact;
    longint reads[$];
    longint frames[$];
    logic [31:0] words[$];
    logic [31:0] value;
    int pointer;
    int bad;
    bit fits;
    bit [CAPTURE_HOLD_CHOICES-1:0] case_fits;
    string what;
    string choices;

    what = $sformatf("channel %0d, reads of channel %0d at phase %0d, trip %0d clocks from the write edge, post %0d", ch,
                     read_ch, phase, offset, post);
    write_chan(ch, REG_CAPTURE_CTRL, capture_ctrl(CAPTURE_CAVITY, 0, post));
    commit_and_wait(32'h1 << (COMMIT_CHAN_BIT + ch), 40);
    capture_rearm_clear(ch, CAPTURE_LATENCY_DDC, rearm_clock);
    first = capture_first_frame(CAPTURE_LATENCY_DDC, rearm_clock);
    placed = capture_write_edge(CAPTURE_LATENCY_DDC, first + CAPTURE_LEAD_WORDS);
    trigger = placed + offset;
    setup = placed + phase - 4 * CAPTURE_TRAFFIC_LEAD;
    stop = placed + 4 * post + 24;
    check(clock_count < setup - 1 && clock_count < trigger - latch_offset - 1,
          $sformatf("%s: reads from clock %0d and trip in clock %0d planned too late", what, setup, trigger));

    // Trip under window reads
    capture_reads_misplaced = 0;
    fork
      drop_interlock(ch, trigger - latch_offset, CAPTURE_INTERLOCK_PS);
      while (setup <= stop) begin
        capture_window_read_at(read_ch, $urandom_range(CAPTURE_WRITTEN_WORDS - 1, 0), setup, value);
        if (read_ch == ch) reads.push_back(setup);
        setup += 4;
      end
    join
    check(capture_reads_misplaced == 0,
          $sformatf("%s: %0d window reads off their planned clocks", what, capture_reads_misplaced));
    expect_tripped(ch, 1'b1, $sformatf("%s: tripped", what));
    read_trip_time(ch, trip_time);
    check(trip_time == trigger, $sformatf("%s: trip latched in clock %0d, planned %0d", what, trip_time, trigger));
    capture_wait_frozen(ch, clock_count + 200, seen, exact);

    // Record from address 0
    capture_read_pointer(ch, pointer);
    for (int a = 0; a <= pointer && a < 4 * CAPTURE_LEAD_WORDS + post; a++) begin
      capture_window_read(ch, a, value);
      words.push_back(value);
    end

    // Every address holds the next frame
    bad = 0;
    foreach (words[a]) begin
      if (!capture_word_ok(ch, CAPTURE_CAVITY, first + a, words[a])) begin
        if (bad < 3) note($sformatf("%s: address %0d: %s", what, a, capture_word_text(ch, CAPTURE_CAVITY, first + a, words[a])));
        bad++;
      end
    end
    check(bad == 0 && words.size() == pointer + 1,
          $sformatf("%s: %0d of the %0d words up to pointer %0d are not one frame each from frame %0d on", what, bad,
                    words.size(), pointer, first));

    // Trigger frame, pointer and freeze for each choice of the RAM clock
    case_fits = '0;
    choices = "";
    for (int hold = 0; hold < CAPTURE_HOLD_CHOICES; hold++) begin
      capture_window_predict(first, trigger, post, hold, reads, frames, freeze_edge);
      fits = bad == 0 && pointer == frames.size() - 1 && seen >= freeze_edge + 1;
      case_fits[hold] = fits;
      if (frames.size() <= post) begin
        case_fits[hold] = 1'b0;
        continue;
      end
      choices = {choices, $sformatf(" [RAM in clock S + %0d: trigger frame %0d at %0d, pointer %0d, freeze edge %0d%s]",
                                    hold, frames[frames.size()-1-post], int'(frames.size()) - 1 - post,
                                    int'(frames.size()) - 1, freeze_edge, fits ? " fits" : "")};
    end
    note($sformatf("%s: pointer %0d, frozen by clock %0d;%s", what, pointer, seen, choices));
    check((case_fits & capture_hold_fits) != 0,
          $sformatf("%s: no RAM clock of a read fits this record and every earlier case", what));
    capture_hold_fits &= case_fits;
    capture_trip_release(ch);
  endtask

  task automatic test_capture_window();
    int phase[CAPTURE_WINDOW_CASES] = '{0, 1, 2, 3, 0, 1, 2, 3, 0, 1, 2, 3, 0, 1, 2, 3, 0, 1, 2, 3, 0, 1, 2, 3};
    int offset[CAPTURE_WINDOW_CASES] = '{-1, -1, -1, -1, 0, 0, 0, 0, 1, 1, 1, 1, 0, 0, 0, 0, 1, 1, 1, 1, 0, 0, 0, 0};
    int post[CAPTURE_WINDOW_CASES] = '{3, 1, 2, 5, 3, 1, 2, 5, 4, 6, 1, 2, 0, 0, 0, 0, 0, 0, 0, 0, 2, 3, 1, 0};
    bit other[CAPTURE_WINDOW_CASES] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1};
    int ap_channel;
    int ch;
    int read_ch;
    int hold;
    longint latch_offset;

    capture_latency_setup(ap_channel);
    capture_latch_offset(latch_offset);
    capture_hold_fits = '1;
    for (int i = 0; i < CAPTURE_WINDOW_CASES; i++) begin
      ch = (i / 4) % 2;
      // The last channel froze at its mode-change trip with few words written, so its window is not read.
      read_ch = other[i] ? (ch + NUM_CHANNELS / 2) % (NUM_CHANNELS - 1) : ch;
      capture_window_case(ch, read_ch, phase[i], offset[i], post[i], latch_offset);
    end
    check(capture_hold_fits == CAPTURE_HOLD_CHOICES'(1 << CAPTURE_HOLD_SPECIFIED),
          $sformatf("RAM clocks of a read that fit every case: %b, expected only clock S + %0d",
                    capture_hold_fits, CAPTURE_HOLD_SPECIFIED));
    hold = 0;
    for (int h = 0; h < CAPTURE_HOLD_CHOICES; h++) if (capture_hold_fits[h]) hold = h;
    note($sformatf("a read set up in clock S holds the RAM in clock S + %0d, so phases %0d, %0d and %0d put it in the clock before, in and after a write clock",
                   hold, (7 - hold) % 4, (4 - hold) % 4, (5 - hold) % 4));
    capture_check_window_reads("every window read");
  endtask
