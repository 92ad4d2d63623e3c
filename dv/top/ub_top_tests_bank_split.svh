// One bank per frame, included inside ub_top_tb

  function automatic bit bank_split_budget(input string name, output longint clocks);
    clocks = 0;
    case (name)
      "bank-split": clocks = 12000 + 2500 * NUM_CHANNELS;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic run_bank_split_test(input string name, output bit known);
    known = 1'b1;
    case (name)
      "bank-split": test_bank_split();
      default: known = 1'b0;
    endcase
  endtask

  // SET-UP
  // Every cavity input holds a constant word, so each frame's detector output
  // is the same and readable. The setpoints, SEL_PHASE and SEL_MIN_AMP are
  // written against that output, and the model gives every frame's drive from
  // the errors alone. The capture buffer records the drive of every frame.
  localparam int SPLIT_FRAME = 4;
  localparam int SPLIT_SLOT = 16;
  localparam int SPLIT_BANK_CLOCK = 31;  // clock after 4m whose active bank frame m uses
  localparam int SPLIT_PARTS = 3;
  localparam int SPLIT_MODEL_CHANNELS = 6;
  localparam int SPLIT_TURN = 1 << 18;
  localparam real SPLIT_AMP_ACCURACY = 0.0002 * 131072.0;  // detector against the model, 0.02% of full scale
  localparam real SPLIT_PHASE_ACCURACY = 0.02 * 262144.0 / 360.0;  // and 0.02 degree
  localparam int SPLIT_ORIGIN_LEAD = 48;  // clocks from the last set-up write to a part's origin
  localparam int SPLIT_SETTLE = 200;  // clocks for a new tap or word to reach the detector readback
  localparam int SPLIT_HOLD_AFTER = 200;  // clocks from the SEL entry to the commit of the long window
  localparam int SPLIT_SHOWN_CASES = 3;
  localparam int KIND_PLUS_AMP = 1;
  localparam int KIND_PLUS_PHASE = 2;
  localparam int KIND_MINUS_PHASE = 3;

  int      split_drive_clock;  // clock after 4m in which the drive of frame m is presented
  longint  split_freq;
  longint  split_freq_bound;
  longint  split_turn_word;
  int      split_turn_log2;
  int      split_hold_log2;
  int      split_adc_word[SPLIT_MODEL_CHANNELS];
  int      split_tap_re[SPLIT_MODEL_CHANNELS];
  int      split_tap_im[SPLIT_MODEL_CHANNELS];
  real     split_model_amp[SPLIT_MODEL_CHANNELS];
  real     split_model_phase[SPLIT_MODEL_CHANNELS];
  int      split_amp[NUM_CHANNELS];  // detector output read back, used by the relative fields
  int      split_phase[NUM_CHANNELS];

  // Per part: frame range, landings and bank writes
  string   split_part_name[SPLIT_PARTS];
  int      split_first[SPLIT_PARTS][SPLIT_MODEL_CHANNELS];  // first checked frame, at capture address 0
  int      split_last[SPLIT_PARTS];
  int      split_rearm_done[SPLIT_PARTS][SPLIT_MODEL_CHANNELS];
  longint  split_boundary[SPLIT_PARTS][$];
  string   split_from[SPLIT_PARTS][$];
  string   split_to[SPLIT_PARTS][$];
  int      split_write_part[$];
  int      split_write_landing[$];  // -1 for the bank before the part
  int      split_write_channel[$];
  int      split_write_offset[$];
  int      split_write_kind[$];
  int      split_write_value[$];

  // Model drive of every frame, from the channel's first checked frame
  real     split_exp_i[SPLIT_PARTS][SPLIT_MODEL_CHANNELS][$];
  real     split_exp_q[SPLIT_PARTS][SPLIT_MODEL_CHANNELS][$];
  real     split_exp_tol[SPLIT_PARTS][SPLIT_MODEL_CHANNELS][$];
  string   split_exp_bank[SPLIT_PARTS][SPLIT_MODEL_CHANNELS][$];

  // Frames run on a mixed bank: the frame, the fields taken from the other
  // bank and the drive of the frame where it is furthest from the model
  int      split_probe_part[$];
  int      split_probe_landing[$];
  int      split_probe_channel[$];
  int      split_probe_frame[$];
  int      split_probe_offset[$];
  string   split_probe_variant[$];
  int      split_probe_at[$];
  real     split_probe_i[$];
  real     split_probe_q[$];
  real     split_probe_distance[$];
  real     split_probe_bound[$];

  logic [31:0] split_words[SPLIT_PARTS][NUM_CHANNELS][$];
  longint  split_origin[SPLIT_PARTS];

  // MODEL FILE
  task automatic split_load();
    string path;
    string key;
    string text[3];
    int fd;
    int got;
    int want;
    int v[8];
    longint wide[5];
    real r[5];
    bit done;

    if (!$value$plusargs("bank_split_expect=%s", path)) path = "build/bank-split/bank_split.txt";
    fd = $fopen(path, "r");
    check(fd != 0, $sformatf("bank split model file %s opens", path));
    if (fd == 0) return;
    done = 1'b0;
    while (!done) begin
      got = $fscanf(fd, "%s", key);
      if (got != 1) begin
        check(1'b0, $sformatf("%s ends without its end line", path));
        break;
      end
      case (key)
        "channels": begin
          want = 1;
          got = $fscanf(fd, "%d", v[0]);
          check(v[0] == SPLIT_MODEL_CHANNELS, $sformatf("%s holds %0d channels", path, v[0]));
        end
        "freq": begin
          want = 5;
          got = $fscanf(fd, "%d %d %d %d %d", wide[0], wide[1], wide[2], wide[3], wide[4]);
          split_freq = wide[0];
          split_freq_bound = wide[1];
          split_turn_word = wide[2];
          split_turn_log2 = int'(wide[3]);
          split_hold_log2 = int'(wide[4]);
        end
        "stimulus": begin
          want = 6;
          got = $fscanf(fd, "%d %d %d %d %f %f", v[0], v[1], v[2], v[3], r[0], r[1]);
          if (got == want) begin
            split_adc_word[v[0]] = v[1];
            split_tap_re[v[0]] = v[2];
            split_tap_im[v[0]] = v[3];
            split_model_amp[v[0]] = r[0];
            split_model_phase[v[0]] = r[1];
          end
        end
        "part": begin
          want = 3;
          got = $fscanf(fd, "%d %s %d", v[0], text[0], v[1]);
          if (got == want) begin
            split_part_name[v[0]] = text[0];
            split_last[v[0]] = v[1];
          end
        end
        "first": begin
          want = 3;
          got = $fscanf(fd, "%d %d %d", v[0], v[1], v[2]);
          if (got == want) split_first[v[0]][v[1]] = v[2];
        end
        "write": begin
          want = 6;
          got = $fscanf(fd, "%d %d %d %d %d %d", v[0], v[1], v[2], v[3], v[4], v[5]);
          split_write_part.push_back(v[0]);
          split_write_landing.push_back(v[1]);
          split_write_channel.push_back(v[2]);
          split_write_offset.push_back(v[3]);
          split_write_kind.push_back(v[4]);
          split_write_value.push_back(v[5]);
        end
        "rearm": begin
          want = 3;
          got = $fscanf(fd, "%d %d %d", v[0], v[1], v[2]);
          if (got == want) split_rearm_done[v[0]][v[1]] = v[2];
        end
        "landing": begin
          want = 5;
          got = $fscanf(fd, "%d %d %d %s %s", v[0], v[1], v[2], text[0], text[1]);
          if (got == want) begin
            check(split_boundary[v[0]].size() == v[1], $sformatf("landing %0d of part %0d in order", v[1], v[0]));
            split_boundary[v[0]].push_back(v[2]);
            split_from[v[0]].push_back(text[0]);
            split_to[v[0]].push_back(text[1]);
          end
        end
        "frame": begin
          want = 9;
          got = $fscanf(fd, "%d %d %d %f %f %f %f %f %s", v[0], v[1], v[2], r[0], r[1], r[2], r[3], r[4], text[0]);
          if (got == want) begin
            check(v[2] == split_first[v[0]][v[1]] + split_exp_i[v[0]][v[1]].size(),
                  $sformatf("model frame %0d of part %0d channel %0d in order", v[2], v[0], v[1]));
            split_exp_i[v[0]][v[1]].push_back(r[0]);
            split_exp_q[v[0]][v[1]].push_back(r[1]);
            split_exp_tol[v[0]][v[1]].push_back(r[2]);
            split_exp_bank[v[0]][v[1]].push_back(text[0]);
          end
        end
        "probe": begin
          want = 11;
          got = $fscanf(fd, "%d %d %d %d %d %s %d %f %f %f %f", v[0], v[1], v[2], v[3], v[4], text[0], v[5], r[0],
                        r[1], r[2], r[3]);
          split_probe_part.push_back(v[0]);
          split_probe_landing.push_back(v[1]);
          split_probe_channel.push_back(v[2]);
          split_probe_frame.push_back(v[3]);
          split_probe_offset.push_back(v[4]);
          split_probe_variant.push_back(text[0]);
          split_probe_at.push_back(v[5]);
          split_probe_i.push_back(r[0]);
          split_probe_q.push_back(r[1]);
          split_probe_distance.push_back(r[2]);
          split_probe_bound.push_back(r[3]);
        end
        "end": begin
          want = 0;
          got = 0;
          done = 1'b1;
        end
        default: begin
          check(1'b0, $sformatf("%s: unknown line %s", path, key));
          break;
        end
      endcase
      if (got != want) begin
        check(1'b0, $sformatf("%s: line %s has %0d of its %0d fields", path, key, got, want));
        break;
      end
    end
    $fclose(fd);
    for (int p = 0; p < SPLIT_PARTS; p++) begin
      for (int k = 0; k < SPLIT_MODEL_CHANNELS; k++) begin
        check(split_exp_i[p][k].size() == split_last[p] - split_first[p][k] + 1 && split_exp_i[p][k].size() > 0,
              $sformatf("%s: %0d model frames of part %0d channel %0d", path, split_exp_i[p][k].size(), p, k));
      end
    end
    note($sformatf("bank split model: %0d bank writes, %0d mixed frames, SEL_FREQ %0d +/- %0d", split_write_part.size(),
                   split_probe_part.size(), split_freq, split_freq_bound));
  endtask

  // BANK WRITES
  function automatic logic [31:0] split_value(input int k, input int kind, input int value);
    if (kind == KIND_PLUS_AMP) return 32'(split_amp[k] + value);
    if (kind == KIND_PLUS_PHASE) return 32'(((split_phase[k] + value) % SPLIT_TURN + SPLIT_TURN) % SPLIT_TURN);
    if (kind == KIND_MINUS_PHASE) return 32'(((value - split_phase[k]) % SPLIT_TURN + SPLIT_TURN) % SPLIT_TURN);
    return 32'(value);
  endfunction

  // Writes a bank of the model file to every channel of the build. A
  // relative-only call writes the fields set against the detector output.
  task automatic split_write_bank(input int p, input int landing, input bit relative_only, input int avg_log2);
    logic [31:0] value;
    for (int w = 0; w < split_write_part.size(); w++) begin
      if (split_write_part[w] != p || split_write_landing[w] != landing) continue;
      if (split_write_channel[w] >= NUM_CHANNELS) continue;
      if (relative_only && split_write_kind[w] == 0) continue;
      value = split_value(split_write_channel[w], split_write_kind[w], split_write_value[w]);
      if (avg_log2 >= 0 && split_write_offset[w] == int'(REG_SEL_AVG_LOG2)) value = 32'(avg_log2);
      write_chan(split_write_channel[w], 10'(split_write_offset[w]), value);
    end
  endtask

  task automatic split_commit();
    commit_and_wait(commit_all_channels(), 40);
  endtask

  // Shadow writes start once the bank before has landed, unless they were
  // made before the part, and the commit completes by the clock before the
  // boundary.
  task automatic split_land(input int p, input int index, input bit written);
    longint boundary;
    longint previous;
    longint done;
    boundary = split_origin[p] + split_boundary[p][index];
    previous = (index == 0) ? split_origin[p] : split_origin[p] + split_boundary[p][index-1];
    wait_clock(previous);
    if (!written) split_write_bank(p, index, 1'b0, -1);
    if (clock_count < boundary - 6) wait_clock(boundary - 6);
    timed_write(global_addr(REG_COMMIT), commit_all_channels(), done);
    check(done <= boundary - 1 && done >= previous,
          $sformatf("%s landing %0d (%s to %s): commit completes in clock %0d for the boundary at clock %0d",
                    split_part_name[p], index, split_from[p][index], split_to[p][index], done, boundary));
  endtask

  // Completes a write in the planned clock. It starts one clock after a
  // rising edge, so it is never late for a clock it can still make.
  task automatic split_write_at(input logic [17:0] addr, input logic [31:0] value, input longint planned,
                                input string what);
    longint done;
    check(clock_count < planned, $sformatf("%s planned for clock %0d, now %0d", what, planned, clock_count));
    while (clock_count < planned - 1) begin
      @(posedge clk);
      #1;
    end
    timed_write(addr, value, done);
    check(done == planned, $sformatf("%s completes in clock %0d, planned %0d", what, done, planned));
  endtask

  function automatic longint split_next_origin(input longint after);
    return ((after + SPLIT_ORIGIN_LEAD) / SPLIT_SLOT + 1) * SPLIT_SLOT;
  endfunction

  // DETECTOR
  task automatic split_read_detector(input bit phase_known, input string what);
    logic [31:0] sum_amp;
    logic [31:0] sum_phase;
    logic [31:0] own_amp;
    logic [31:0] own_phase;
    real phase_error;
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      read_chan(k, REG_VS_AMP, sum_amp);
      read_chan(k, REG_VS_PHASE, sum_phase);
      read_chan(k, REG_CAV_AMP, own_amp);
      read_chan(k, REG_CAV_PHASE, own_phase);
      split_amp[k] = int'(sum_amp[17:0]);
      split_phase[k] = int'(sum_phase[17:0]);
      check(sum_amp == own_amp && sum_phase == own_phase,
            $sformatf("%s: channel %0d sum detector %0d/%0d, own cavity %0d/%0d", what, k, sum_amp, sum_phase, own_amp,
                      own_phase));
      check(abs_real(real'(split_amp[k]) - split_model_amp[k]) <= SPLIT_AMP_ACCURACY,
            $sformatf("%s: channel %0d detector amplitude %0d, model %.1f", what, k, split_amp[k], split_model_amp[k]));
      if (phase_known) begin
        phase_error = real'(split_phase[k]) - split_model_phase[k];
        phase_error -= real'(SPLIT_TURN) * $floor(phase_error / real'(SPLIT_TURN) + 0.5);
        check(abs_real(phase_error) <= SPLIT_PHASE_ACCURACY,
              $sformatf("%s: channel %0d detector phase %0d, model %.1f", what, k, split_phase[k],
                        split_model_phase[k]));
      end
      note($sformatf("%s: channel %0d detector amplitude %0d phase %0d", what, k, split_amp[k], split_phase[k]));
    end
  endtask

  // CAPTURE
  // Channel k's buffer is re-armed two clocks after a drive presentation, so
  // that address 0 holds the channel's first checked frame.
  task automatic split_capture_rearm(input int p);
    longint first;
    longint rearm_clock;
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      first = split_origin[p] / SPLIT_FRAME + split_first[p][k];
      rearm_clock = SPLIT_FRAME * (first - 1) + split_drive_clock + 2;
      split_write_at(chan_addr(k, REG_CAPTURE_CMD), 32'h1 << CAPTURE_CMD_REARM, rearm_clock - 1,
                     $sformatf("%s: channel %0d capture re-arm", split_part_name[p], k));
    end
  endtask

  task automatic split_read_words(input int p);
    logic [31:0] value;
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      split_words[p][k].delete();
      for (int m = split_first[p][k]; m <= split_last[p]; m++) begin
        capture_window_read(k, m - split_first[p][k], value);
        split_words[p][k].push_back(value);
      end
    end
  endtask

  // Waits until the drive of the part's last frame is in the buffer
  task automatic split_wait_last(input int p);
    wait_clock(SPLIT_FRAME * (split_origin[p] / SPLIT_FRAME + split_last[p] + 1) + split_drive_clock + 2);
  endtask

  // WORD CHECK
  // A word holds bits 17:2 of each drive component. It fits the model when
  // some integer drive within the frame's tolerance gives it.
  function automatic bit split_field_ok(input logic [15:0] field, input real expected, input real tolerance);
    int seen;
    seen = int'($signed(field));
    return seen >= int'($floor($ceil(expected - tolerance) / 4.0))
        && seen <= int'($floor($floor(expected + tolerance) / 4.0));
  endfunction

  function automatic bit split_word_ok(input logic [31:0] word, input real i, input real q, input real tolerance);
    return split_field_ok(word[15:0], i, tolerance) && split_field_ok(word[31:16], q, tolerance);
  endfunction

  // The word that a drive of the given value leaves
  function automatic logic [31:0] split_word_of(input real i, input real q);
    int di;
    int dq;
    di = int'($floor(i + 0.5));
    dq = int'($floor(q + 0.5));
    return {16'(dq >>> 2), 16'(di >>> 2)};
  endfunction

  function automatic string split_word_text(input logic [31:0] word);
    return $sformatf("I %0d..%0d Q %0d..%0d", 4 * $signed(word[15:0]), 4 * $signed(word[15:0]) + 3,
                     4 * $signed(word[31:16]), 4 * $signed(word[31:16]) + 3);
  endfunction

  // A frame's clock 4m + 31 against the nearest landing, as index:L-gap
  function automatic string split_place(input int p, input int m);
    longint clock;
    longint gap;
    longint best;
    int index;
    clock = SPLIT_FRAME * m + SPLIT_BANK_CLOCK;
    index = 0;
    best = -1;
    for (int i = 0; i < split_boundary[p].size(); i++) begin
      gap = clock - split_boundary[p][i];
      if (gap < 0) gap = -gap;
      if (best < 0 || gap < best) begin
        best = gap;
        index = i;
      end
    end
    return $sformatf("%0d:L%s%0d", index, clock < split_boundary[p][index] ? "-" : "+", best);
  endfunction

  // Frames off the model, by their place against the landings
  function automatic string split_off_places(input int p, input int k);
    string text;
    text = "";
    for (int a = 0; a < split_words[p][k].size(); a++) begin
      if (!split_word_ok(split_words[p][k][a], split_exp_i[p][k][a], split_exp_q[p][k][a], split_exp_tol[p][k][a])) begin
        text = {text, " ", split_place(p, split_first[p][k] + a)};
      end
    end
    return text == "" ? "" : {", at landing:clock", text};
  endfunction

  // Every frame's word against the one-bank model. The first failures of
  // each channel are shown with the mixed frames that the seen word fits.
  task automatic split_check_part(input int p);
    int bad;
    int m;
    logic [31:0] word;
    string fits;
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      bad = 0;
      for (int a = 0; a < split_words[p][k].size(); a++) begin
        m = split_first[p][k] + a;
        word = split_words[p][k][a];
        if (split_word_ok(word, split_exp_i[p][k][a], split_exp_q[p][k][a], split_exp_tol[p][k][a])) continue;
        bad++;
        if (bad > SPLIT_SHOWN_CASES) continue;
        fits = "";
        for (int r = 0; r < split_probe_part.size(); r++) begin
          if (split_probe_part[r] != p || split_probe_channel[r] != k || split_probe_at[r] != m) continue;
          if (split_word_ok(word, split_probe_i[r], split_probe_q[r], split_exp_tol[p][k][a])) begin
            fits = {fits, $sformatf(" %s of the other bank in frame %0d;", split_probe_variant[r],
                                    split_probe_frame[r])};
          end
        end
        note($sformatf({"%s channel %0d frame %0d (clock 4m + 31 at landing:clock %s, bank %s): ",
                        "expected I %.1f Q %.1f within %.1f, seen %s.%s"},
                       split_part_name[p], k, m, split_place(p, m), split_exp_bank[p][k][a], split_exp_i[p][k][a],
                       split_exp_q[p][k][a], split_exp_tol[p][k][a], split_word_text(word),
                       fits == "" ? "" : {" Seen fits", fits}));
      end
      note($sformatf("%s channel %0d: %0d of %0d frames off the one-bank model%s", split_part_name[p], k, bad,
                     split_words[p][k].size(), split_off_places(p, k)));
      check(bad == 0 && split_words[p][k].size() == split_exp_i[p][k].size(),
            $sformatf("%s channel %0d: %0d of %0d frames differ from the model run with one bank per frame",
                      split_part_name[p], k, bad, split_words[p][k].size()));
    end
  endtask

  // Every mixed frame that the model puts outside the tolerance must fail the
  // word check, which shows that the check tells a frame on two banks from
  // one on its own. The frames next to each landing are listed.
  task automatic split_check_probes(input int p);
    int rejected;
    int claimed;
    int k;
    int at;
    string line;
    real bound;
    for (int i = 0; i < split_boundary[p].size(); i++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        for (int offset = -1; offset <= 3; offset += 4) begin
          line = "";
          bound = 0.0;
          for (int r = 0; r < split_probe_part.size(); r++) begin
            if (split_probe_part[r] != p || split_probe_landing[r] != i || split_probe_channel[r] != c
                || split_probe_offset[r] != offset) continue;
            line = {line, $sformatf(" %s %.0f%s;", split_probe_variant[r], split_probe_distance[r],
                                    split_probe_distance[r] > split_probe_bound[r] ? "" : " (inside)")};
            bound = max_real(bound, split_probe_bound[r]);
          end
          if (line == "") continue;
          note($sformatf({"%s landing %0d (%s to %s) channel %0d, frame at L%s%0d, LSB off with fields of the ",
                          "other bank, rejected above %.0f:%s"},
                         split_part_name[p], i, split_from[p][i], split_to[p][i], c, offset < 0 ? "-" : "+",
                         offset < 0 ? -offset : offset, bound, line));
        end
      end
    end
    rejected = 0;
    claimed = 0;
    for (int r = 0; r < split_probe_part.size(); r++) begin
      k = split_probe_channel[r];
      if (split_probe_part[r] != p || k >= NUM_CHANNELS) continue;
      if (split_probe_distance[r] <= split_probe_bound[r]) continue;
      claimed++;
      at = split_probe_at[r] - split_first[p][k];
      if (!split_word_ok(split_word_of(split_probe_i[r], split_probe_q[r]), split_exp_i[p][k][at],
                         split_exp_q[p][k][at], split_exp_tol[p][k][at])) begin
        rejected++;
      end
    end
    note($sformatf("%s: the word check rejects %0d of the %0d mixed frames that the model puts outside the tolerance",
                   split_part_name[p], rejected, claimed));
    check(claimed > 0 && rejected == claimed,
          $sformatf("%s: %0d of %0d mixed frames rejected by the word check", split_part_name[p], rejected, claimed));
  endtask

  // PARTS
  task automatic split_trip_all();
    for (int k = 0; k < NUM_CHANNELS; k++) interlocks.open_chain(k, 0);
    wait_clocks(8);
    for (int k = 0; k < NUM_CHANNELS; k++) expect_tripped(k, 1'b1, $sformatf("channel %0d tripped", k));
  endtask

  // Each channel's re-arm completes in the clock that the model plans
  task automatic split_rearm_all(input int p);
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      split_write_at(chan_addr(k, REG_REARM), 32'h1 << REARM_BIT, split_origin[p] + split_rearm_done[p][k],
                     $sformatf("%s: channel %0d re-arm", split_part_name[p], k));
    end
    for (int k = 0; k < NUM_CHANNELS; k++) expect_tripped(k, 1'b0, $sformatf("channel %0d re-armed", k));
  endtask

  // The channels are tripped while the start bank lands, so both integrators
  // start from zero at the re-arm.
  task automatic split_ap_part();
    int p;
    p = 0;
    split_trip_all();
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      write_chan(k, REG_CAV_TAP, 32'(split_tap_re[k]));
      write_chan(k, REG_CAV_TAP + 10'h4, 32'(split_tap_im[k]));
    end
    split_write_bank(p, -1, 1'b0, -1);
    split_commit();
    wait_clocks(SPLIT_SETTLE);
    split_read_detector(1'b1, "amplitude/phase start");
    split_write_bank(p, -1, 1'b1, -1);
    split_commit();
    for (int k = 0; k < NUM_CHANNELS; k++) interlocks.close_chain(k, 0);
    split_origin[p] = split_next_origin(clock_count);
    note($sformatf("amplitude/phase part from clock %0d", split_origin[p]));
    split_rearm_all(p);
    split_capture_rearm(p);
    for (int i = 0; i < split_boundary[p].size(); i++) split_land(p, i, 1'b0);
    split_wait_last(p);
  endtask

  // A turning carrier gives SEL_FREQ from one window of 2^10 frames, and the
  // next window of 2^15 frames keeps it valid while the part runs on a held
  // phase. The amplitude integrator and the offset settle before the origin.
  task automatic split_sel_part(output logic [31:0] freq[NUM_CHANNELS]);
    logic [31:0] value;
    longint entry;
    int p;
    p = 1;
    start_synth(48'(split_turn_word));
    split_write_bank(p, -1, 1'b0, split_turn_log2);
    split_commit();
    entry = clock_count;
    wait_clock(entry + SPLIT_HOLD_AFTER);
    for (int k = 0; k < NUM_CHANNELS; k++) write_chan(k, REG_SEL_AVG_LOG2, 32'(split_hold_log2));
    split_commit();

    // The amplitude/phase record is read while the first window runs
    split_read_words(0);
    wait_clock(entry + SPLIT_FRAME * ((1 << split_turn_log2) + 8));
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      read_chan(k, REG_CH_STATE, value);
      read_chan(k, REG_SEL_FREQ, freq[k]);
      check(value[CH_STATE_SEL_VALID] && value[CH_STATE_MODE_HIGH] && !value[CH_STATE_MODE],
            $sformatf("channel %0d CH_STATE %h: SEL with a valid estimate", k, value));
      check($signed(freq[k]) >= split_freq - split_freq_bound && $signed(freq[k]) <= split_freq + split_freq_bound,
            $sformatf("channel %0d SEL_FREQ %0d, model %0d +/- %0d", k, $signed(freq[k]), split_freq, split_freq_bound));
    end
    start_synth(48'd0);
    wait_clocks(SPLIT_SETTLE);
    split_read_detector(1'b0, "SEL start");
    split_write_bank(p, -1, 1'b1, -1);
    split_origin[p] = split_next_origin(clock_count);
    commit_at(commit_all_channels(), split_origin[p]);
    note($sformatf("SEL part from clock %0d", split_origin[p]));
    split_capture_rearm(p);
    for (int i = 0; i < split_boundary[p].size(); i++) split_land(p, i, 1'b0);
    split_wait_last(p);
    split_read_words(p);
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      read_chan(k, REG_SEL_FREQ, value);
      check(value == freq[k], $sformatf("channel %0d SEL_FREQ %0d after the part, %0d before", k, $signed(value),
                                        $signed(freq[k])));
    end

    // Two landings put SEL_MIN_AMP at the amplitude read before the part and
    // one below it, so that amplitude must not have moved by a single LSB.
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      read_chan(k, REG_CAV_AMP, value);
      check(int'(value[17:0]) == split_amp[k],
            $sformatf("channel %0d detector amplitude %0d after the SEL part, %0d before", k, value[17:0],
                      split_amp[k]));
    end
  endtask

  // The bank before the landing lands while the channels are tripped, and
  // the landing's fields are written then. The buffers are re-armed while
  // tripped, and each re-arm makes a fresh first frame at its own clock
  // against the landing.
  task automatic split_fresh_part();
    int p;
    p = 2;
    split_trip_all();
    split_write_bank(p, -1, 1'b0, -1);
    split_commit();
    split_write_bank(p, 0, 1'b0, -1);
    for (int k = 0; k < NUM_CHANNELS; k++) interlocks.close_chain(k, 0);
    split_origin[p] = split_next_origin(clock_count);
    note($sformatf("fresh SEL part from clock %0d", split_origin[p]));
    split_capture_rearm(p);
    split_land(p, 0, 1'b1);
    split_rearm_all(p);
    split_wait_last(p);
    split_read_words(p);
  endtask

  task automatic test_bank_split();
    logic [31:0] freq[NUM_CHANNELS];
    if (!$value$plusargs("bank_split_drive_clock=%d", split_drive_clock)) split_drive_clock = DRIVE_CLOCK_AP;
    note($sformatf("drive of frame m presented in clock 4m + %0d", split_drive_clock));
    split_load();
    if (error_count != 0) return;
    plant_on = 1'b0;
    force_all_inputs(16'sd0);
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      adc_force_word[1+2*k] = {16'(split_adc_word[k]), 16'(split_adc_word[k])};
    end
    split_ap_part();
    split_sel_part(freq);
    split_fresh_part();
    for (int p = 0; p < SPLIT_PARTS; p++) begin
      split_check_probes(p);
      split_check_part(p);
    end
    capture_check_window_reads("bank split capture reads");
  endtask
