`timescale 1ns / 1ps
module tb_ub_ref_pll;
  import ub_pkg::*;
  import ub_synth_pkg::HISTORY_W;

  // SETTINGS
  localparam real CLOCK_PERIOD_NS = 12.5;
  localparam real SAMPLE_RATE_HZ = 160.0e6;
  localparam real TWO_PI = 6.283185307179586;
  localparam real TURN = 281474976710656.0;  // 2^48
  localparam int DETECTOR_RAIL = 2 ** 17 - 1;
  localparam int LOCK_FRAMES = 256;
  localparam int QUALIFY_MAX = 2 ** 16 - 1;
  localparam int HISTORY_DEPTH = 8;
  localparam int NUM_AMPLITUDES = 4;
  localparam int NUM_DEGREES = 360;

  // Clocks from the valid clock of a frame to the first clock showing each result
  localparam int DETECTOR_AGE = 2;
  localparam int POWER_AGE = 6;
  localparam int CORR_AGE = 8;

  // Loop defaults, for a reference DDC output of 2^16
  localparam logic signed [15:0] DEFAULT_KP = 16'sd1000;
  localparam logic signed [15:0] DEFAULT_KI = 16'sd250;
  localparam logic [31:0] DEFAULT_CORR_LIMIT = 32'h0400_0000;  // 9.8 kHz
  localparam logic [17:0] DEFAULT_LOCK_THRESHOLD = 18'd512;  // 0.45 degree at 2^16
  localparam real LOOP_AMPLITUDE = 65536.0;
  localparam real OFFSET_HZ = 350.0;
  localparam logic [ACC_W-1:0] NOMINAL_WORD = 48'h24B6_3A91_05C7;
  localparam int START_STEP_DEGREES = 30;
  localparam int LOCK_TIMEOUT_CLOCKS = 32000;  // 400 us
  localparam int SETTLE_FRAMES = 1000;
  localparam real PHASE_LIMIT_DEGREES = 1.0;

  localparam longint WATCHDOG_CLOCKS = 700000;

  // DUT
  logic                    clk;
  logic                    rst_n;
  timing_t                 timing;
  ctrl_bank_t              ctrl;
  iq_t                     ref_iq;
  logic                    ref_valid;
  logic                    hold;
  logic signed [ACC_W-1:0] freq_corr;
  logic                    qualified;
  logic                    locked;
  logic                    unlock;
  logic signed [     17:0] detector;
  logic        [     31:0] ref_power;
  logic                    history_save;
  logic                    hold_entry;
  logic        [HISTORY_W-1:0] restore_index;
  logic                    restore_valid;

  // frame and slot timing counted from the reset release
  logic        [     63:0] clock_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) clock_count <= '0;
    else clock_count <= clock_count + 64'd1;
  end

  assign timing.timestamp   = clock_count;
  assign timing.slot_phase  = clock_count[3:0];
  assign timing.frame_phase = clock_count[1:0];
  assign timing.frame_last  = &clock_count[1:0];
  assign timing.slot_last   = &clock_count[3:0];

  ub_ref_pll u_dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .timing_i   (timing),
    .ctrl_i     (ctrl),
    .ref_iq_i   (ref_iq),
    .ref_valid_i(ref_valid),
    .hold_i         (hold),
    .history_save_i (history_save),
    .hold_entry_i   (hold_entry),
    .restore_index_i(restore_index),
    .restore_valid_i(restore_valid),
    .freq_corr_o(freq_corr),
    .qualified_o(qualified),
    .locked_o   (locked),
    .unlock_o   (unlock),
    .detector_o (detector),
    .ref_power_o(ref_power),
    .power_valid_o(power_valid)
  );

  // REFERENCE MONITOR
  // In the loss-frame case the monitor drives hold from the PLL's own power
  // output, as at the top level. Elsewhere the bench drives hold itself.
  logic        hold_drive;
  logic        monitor_holds;
  logic        power_valid;
  logic        monitor_present;
  logic        monitor_absent;
  logic        monitor_hold;
  logic        monitor_loss;
  logic        monitor_return;
  logic [31:0] dropout_count;

  assign hold = monitor_holds ? monitor_absent : hold_drive;

  ub_ref_monitor u_monitor (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .ctrl_i         (ctrl),
    .power_i        (ref_power),
    .power_valid_i  (power_valid),
    .present_o      (monitor_present),
    .absent_o       (monitor_absent),
    .hold_o         (monitor_hold),
    .loss_o         (monitor_loss),
    .return_o       (monitor_return),
    .dropout_count_o(dropout_count)
  );

  // The synthesizer owns the hold history, so it runs beside the PLL on the nominal word
  synth_bank_t      synth_shadow;
  logic             synth_pending;
  logic             synth_land;
  logic [ACC_W-1:0] freq_applied;
  sincos_pair_t     ref_carrier;
  ub_synth_pkg::synth_bus_t synth_bus;
  rot_status_t      rot_status;
  logic             rot_done;
  logic             rot_refused;
  logic [0:0]       chan_land;

  assign synth_shadow = '{freq: NOMINAL_WORD, rot_step: '0, rot_count: '0, rot_interval: 16'd1,
                          rot_start: 1'b0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) synth_pending <= 1'b1;
    else if (synth_land) synth_pending <= 1'b0;
  end

  ub_rational_synth #(
    .NUM_CHANNELS(1)
  ) u_synth (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .timing_i       (timing),
    .ctrl_i         (ctrl),
    .synth_shadow_i (synth_shadow),
    .synth_pending_i(synth_pending),
    .synth_land_o   (synth_land),
    .chan_load_req_i(1'b0),
    .chan_land_o    (chan_land),
    .chan_refuse_i  (1'b0),
    .freq_corr_i    (freq_corr),
    .hold_i         (hold),
    .qualified_i    (qualified),
    .history_save_o (history_save),
    .hold_entry_o   (hold_entry),
    .restore_index_o(restore_index),
    .restore_valid_o(restore_valid),
    .ref_carrier_o  (ref_carrier),
    .synth_bus_o    (synth_bus),
    .freq_applied_o (freq_applied),
    .rot_status_o   (rot_status),
    .rot_done_o     (rot_done),
    .rot_refused_o  (rot_refused)
  );

  initial clk = 1'b0;
  always #(CLOCK_PERIOD_NS / 2.0) clk = ~clk;

  // ERRORS AND WATCHDOG
  int errors;
  bit checking;
  string vector_dir;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) begin
      $error("%0d: %s", timing.timestamp, message);
    end
  endfunction

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "watchdog: the test did not finish within %0d clocks", WATCHDOG_CLOCKS);
  end

  // REFERENCE ARITHMETIC
  function automatic int detector_of(input int i, input int q);
    if (i >= 0) return q;
    return q >= 0 ? DETECTOR_RAIL : -DETECTOR_RAIL;
  endfunction

  function automatic longint clamp(input longint value, input longint limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  function automatic int magnitude(input int value);
    return value < 0 ? -value : value;
  endfunction

  function automatic int round_real(input real value);
    return value >= 0.0 ? int'($floor(value + 0.5)) : -int'($floor(-value + 0.5));
  endfunction

  // FRAME RECORDS
  typedef struct {
    longint valid_clock;
    int     i;
    int     q;
    int     d;
    bit     enable;
    longint kp;
    longint ki;
    longint limit;
    int     threshold;
    bit     check_d;
    int     expected_d;
    bit     check_corr;
    longint expected_corr;
    int     sweep_amplitude;
    int     sweep_degree;
    bit     hold_seen;  // hold acted in some clock of the frame's flight
  } frame_t;

  frame_t pending              [             $];

  // Set by the drivers with the frame, read when the frame is recorded
  bit     next_check_d;
  int     next_expected_d;
  bit     next_check_corr;
  longint next_expected_corr;
  int     next_sweep_amplitude;
  int     next_sweep_degree;
  int     sweep_result         [NUM_AMPLITUDES] [NUM_DEGREES];

  // CYCLE MODEL
  // Lock, qualification, hold history and filter state as the edge ending each clock
  // must leave them.
  int     model_lock_count;
  int     model_qualify_count;
  bit     model_qualified;
  bit     model_unlock;
  bit     model_locked_before;
  longint model_integ;
  longint model_corr;
  longint model_history        [ HISTORY_DEPTH];
  int     model_valid;
  int     model_run;
  bit     model_qualified_before;
  bit     model_held;
  int     restores;

  task automatic model_reset();
    model_lock_count    = 0;
    model_qualify_count = 0;
    model_qualified     = 1'b0;
    model_unlock        = 1'b0;
    model_locked_before = 1'b0;
    model_integ         = 0;
    model_corr          = 0;
    foreach (model_history[k]) model_history[k] = 0;
    model_valid            = 0;
    model_run              = 0;
    model_qualified_before = 1'b0;
    model_held             = 1'b0;
  endtask

  always @(negedge clk) begin
    if (checking) begin
      check_clock();
    end
  end

  task automatic check_clock();
    longint now;
    bit     active;
    bit     freeze;
    int     lock_next;
    int     qualify_next;
    bit     evaluated;
    bit     push;
    bit     entry;
    int     slots_back;
    int     index;
    frame_t filter_frame;
    bit     filter_due;
    longint integ_now;
    bit     locked_now;

    now       = longint'(timing.timestamp);
    integ_now = model_integ;

    // Lock reads clear in every clock of hold or disable, and unlock marks its fall.
    locked_now   = (model_lock_count == LOCK_FRAMES) && ctrl.pll_enable && !hold;
    model_unlock = model_locked_before && !locked_now;
    model_locked_before = locked_now;
    if (locked !== locked_now) fail($sformatf("locked_o %b, expected %b", locked, locked_now));
    if (unlock !== model_unlock) fail($sformatf("unlock_o %b, expected %b", unlock, model_unlock));
    if (qualified !== model_qualified) begin
      fail($sformatf("qualified_o %b, expected %b", qualified, model_qualified));
    end
    if (freq_corr !== ACC_W'(model_corr)) begin
      fail($sformatf("freq_corr_o %0d, expected %0d", freq_corr, model_corr));
    end

    // new frame
    if (ref_valid) begin
      frame_t frame;
      frame.valid_clock     = now;
      frame.i               = ref_iq.i;
      frame.q               = ref_iq.q;
      frame.d               = detector_of(frame.i, frame.q);
      frame.enable          = ctrl.pll_enable;
      frame.kp              = ctrl.pll_kp;
      frame.ki              = ctrl.pll_ki;
      frame.limit           = longint'(ctrl.pll_corr_limit) * 256;
      frame.threshold       = ctrl.pll_lock_threshold;
      frame.check_d         = next_check_d;
      frame.expected_d      = next_expected_d;
      frame.check_corr      = next_check_corr;
      frame.expected_corr   = next_expected_corr;
      frame.sweep_amplitude = next_sweep_amplitude;
      frame.sweep_degree    = next_sweep_degree;
      frame.hold_seen       = 1'b0;
      if (frame.check_d && frame.d != frame.expected_d) begin
        fail($sformatf("bench detector %0d disagrees with the model %0d", frame.d, frame.expected_d
             ));
      end
      pending.push_back(frame);
    end

    // A frame in flight while hold acts never reaches the filter state
    if (ctrl.pll_enable && hold) begin
      foreach (pending[k]) pending[k].hold_seen = 1'b1;
    end

    // results of frames in flight
    evaluated  = 1'b0;
    filter_due = 1'b0;
    foreach (pending[k]) begin
      longint age;
      age = now - pending[k].valid_clock;
      if (age == DETECTOR_AGE) begin
        if (detector !== 18'(pending[k].d)) begin
          fail($sformatf(
               "detector_o %0d for I %0d Q %0d, expected %0d",
               detector,
               pending[k].i,
               pending[k].q,
               pending[k].d
               ));
        end
        if (pending[k].sweep_amplitude >= 0) begin
          sweep_result[pending[k].sweep_amplitude][pending[k].sweep_degree] = detector;
        end
        evaluated = 1'b1;
      end
      if (age == POWER_AGE) begin
        longint power;
        power = (longint'(pending[k].i) * pending[k].i + longint'(pending[k].q) * pending[k].q) / 16;
        if (ref_power !== 32'(power)) begin
          fail($sformatf("ref_power_o %0d, expected %0d", ref_power, power));
        end
      end
      if (age == CORR_AGE - 1) begin
        filter_frame = pending[k];
        filter_due   = 1'b1;
      end
      if (age == CORR_AGE && pending[k].check_corr) begin
        if (freq_corr !== ACC_W'(pending[k].expected_corr)) begin
          fail($sformatf(
               "freq_corr_o %0d, the reference model gives %0d", freq_corr, pending[k].expected_corr
               ));
        end
      end
    end
    while (pending.size() > 0 && now - pending[0].valid_clock >= CORR_AGE) begin
      void'(pending.pop_front());
    end

    // lock and qualification
    active       = ctrl.pll_enable && !hold;
    freeze       = ctrl.pll_enable && hold;
    lock_next    = model_lock_count;
    qualify_next = model_qualify_count;
    if (!active) begin
      lock_next    = 0;
      qualify_next = 0;
    end else if (evaluated) begin
      frame_t frame;
      bit     inside_threshold;
      foreach (pending[k]) begin
        if (now - pending[k].valid_clock == DETECTOR_AGE) frame = pending[k];
      end
      inside_threshold = magnitude(frame.d) <= frame.threshold;
      if (inside_threshold && frame.i > 0) begin
        lock_next = lock_next < LOCK_FRAMES ? lock_next + 1 : LOCK_FRAMES;
      end else begin
        lock_next = 0;
      end
      if (inside_threshold) begin
        qualify_next = qualify_next < QUALIFY_MAX ? qualify_next + 1 : QUALIFY_MAX;
      end else begin
        qualify_next = 0;
      end
    end

    // hold history
    push       = timing.slot_last && model_qualified && active;
    entry      = timing.slot_last && freeze && !model_held;
    slots_back = int'(ctrl.hold_history);
    if (model_qualified && !model_qualified_before) model_run = 0;
    index = model_run > slots_back ? slots_back : 0;

    if (history_save !== push) fail($sformatf("history save %b, expected %b", history_save, push));
    if (hold_entry !== entry) fail($sformatf("hold entry %b, expected %b", hold_entry, entry));
    if (entry) begin
      if (restore_valid !== (model_valid != 0)) begin
        fail($sformatf("restore valid %b with %0d sets kept", restore_valid, model_valid));
      end else if (restore_valid && restore_index !== HISTORY_W'(index)) begin
        fail($sformatf("restore index %0d, expected %0d", restore_index, index));
      end
    end

    if (!ctrl.pll_enable) begin
      model_integ = 0;
      model_corr  = 0;
    end else if (entry && model_valid != 0) begin
      model_integ = model_history[index];
      model_corr  = model_integ;
      restores++;
    end else if (filter_due && filter_frame.enable && !filter_frame.hold_seen) begin
      longint raw;
      longint increment;
      raw        = filter_frame.kp * filter_frame.d * 256 + model_integ;
      model_corr = clamp(raw, filter_frame.limit);
      increment  = filter_frame.ki * filter_frame.d;
      if ((raw > filter_frame.limit && increment > 0) ||
          (raw < -filter_frame.limit && increment < 0)) begin
        increment = 0;
      end
      model_integ = clamp(model_integ + increment, filter_frame.limit);
    end

    if (push) begin
      for (int k = HISTORY_DEPTH - 1; k > 0; k--) model_history[k] = model_history[k-1];
      model_history[0] = integ_now;
    end
    if (push) begin
      model_valid = model_valid < HISTORY_DEPTH ? model_valid + 1 : HISTORY_DEPTH;
      model_run   = model_run < HISTORY_DEPTH ? model_run + 1 : HISTORY_DEPTH;
    end
    if (!ctrl.pll_enable) begin
      model_valid = 0;
      model_run   = 0;
    end
    if (timing.slot_last) model_held = freeze && (model_held || entry);
    model_qualified_before = model_qualified;

    model_lock_count    = lock_next;
    model_qualify_count = qualify_next;
    model_qualified     = active && qualify_next >= int'(ctrl.hold_qualify);
  endtask

  // FRAME DRIVER
  bit   loop_on;
  iq_t  task_iq;
  logic task_valid;
  iq_t  loop_iq;
  logic loop_valid;

  assign ref_iq    = loop_on ? loop_iq : task_iq;
  assign ref_valid = loop_on ? loop_valid : task_valid;

  task automatic send_frame(input int i, input int q);
    @(posedge clk iff timing.frame_phase == 2);
    task_iq.i  <= 18'(i);
    task_iq.q  <= 18'(q);
    task_valid <= 1'b1;
    @(posedge clk);
    task_valid <= 1'b0;
  endtask

  task automatic clear_expectations();
    next_check_d         = 1'b0;
    next_check_corr      = 1'b0;
    next_sweep_amplitude = -1;
  endtask

  // Bank changes land at the edge that ends a slot
  task automatic wait_boundary();
    @(posedge clk iff timing.slot_last);
  endtask

  // DETECTOR SWEEP
  task automatic test_detector();
    int file;
    int amplitude;
    int degree;
    int i;
    int q;
    int d;
    int amplitude_index;
    int previous_amplitude;
    int rising;
    int rising_at;

    $display("detector sweep");
    file = $fopen({vector_dir, "/detector_vectors.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/detector_vectors.txt", vector_dir);
    amplitude_index    = -1;
    previous_amplitude = -1;
    while ($fscanf(
        file, "%d %d %d %d %d", amplitude, degree, i, q, d
    ) == 5) begin
      if (amplitude != previous_amplitude) amplitude_index++;
      previous_amplitude = amplitude;
      if (amplitude_index >= NUM_AMPLITUDES) $fatal(1, "too many sweep amplitudes");
      clear_expectations();
      next_check_d         = 1'b1;
      next_expected_d      = d;
      next_sweep_amplitude = amplitude_index;
      next_sweep_degree    = degree;
      send_frame(i, q);
    end
    $fclose(file);
    clear_expectations();
    repeat (3) send_frame(0, 0);
    if (amplitude_index != NUM_AMPLITUDES - 1) $fatal(1, "sweep file holds too few amplitudes");

    // characteristic of the DUT outputs
    for (int a = 0; a < NUM_AMPLITUDES; a++) begin
      rising    = 0;
      rising_at = -1;
      for (int k = 0; k < NUM_DEGREES; k++) begin
        int previous_value;
        int value;
        previous_value = sweep_result[a][(k+NUM_DEGREES-1)%NUM_DEGREES];
        value = sweep_result[a][k];
        if (previous_value < 0 && value >= 0) begin
          rising++;
          rising_at = k;
        end
        if (k > 90 && k < 270 && magnitude(value) != DETECTOR_RAIL) begin
          fail($sformatf("amplitude %0d: D %0d at %0d degrees is not at the rail", a, value, k));
        end
        if (k > 0 && k < 180 && value <= 0) begin
          fail($sformatf("amplitude %0d: D %0d at %0d degrees is not positive", a, value, k));
        end
        if (k > 180 && value >= 0) begin
          fail($sformatf("amplitude %0d: D %0d at %0d degrees is not negative", a, value, k));
        end
      end
      if (rising != 1 || rising_at != 0 || sweep_result[a][0] != 0) begin
        fail($sformatf(
             "amplitude %0d: %0d rising zero crossings, the last at %0d degrees",
             a,
             rising,
             rising_at
             ));
      end
      if (sweep_result[a][180] != DETECTOR_RAIL) begin
        fail($sformatf("amplitude %0d: D %0d at 180 degrees", a, sweep_result[a][180]));
      end
    end
    $display("detector sweep: %0d amplitudes, one stable zero at 0 degrees, rail from 91 to 269",
             NUM_AMPLITUDES);
  endtask

  // LOOP FILTER AGAINST THE MODEL
  task automatic test_filter();
    int     file;
    int     enable;
    int     kp;
    int     ki;
    longint limit;
    int     i;
    int     q;
    int     d;
    longint corr;
    int     frames;

    $display("loop filter");
    file = $fopen({vector_dir, "/filter_vectors.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/filter_vectors.txt", vector_dir);
    frames = 0;
    wait_boundary();
    while ($fscanf(
        file, "%d %d %d %d %d %d %d %d", enable, kp, ki, limit, i, q, d, corr
    ) == 8) begin
      if (frames % 4 == 0) begin
        ctrl.pll_enable     <= enable[0];
        ctrl.pll_kp         <= 16'(kp);
        ctrl.pll_ki         <= 16'(ki);
        ctrl.pll_corr_limit <= 32'(limit);
      end
      clear_expectations();
      next_check_d       = 1'b1;
      next_expected_d    = d;
      next_check_corr    = 1'b1;
      next_expected_corr = corr;
      send_frame(i, q);
      frames++;
    end
    $fclose(file);
    if (frames == 0 || frames % 4 != 0) $fatal(1, "filter file holds %0d frames", frames);
    clear_expectations();
    ctrl.pll_enable <= 1'b0;
    repeat (4) send_frame(0, 0);
    $display("loop filter: %0d frames against the model", frames);
  endtask

  // HOLD AND HISTORY
  // With no proportional gain and one non-zero detector value early in each slot, the
  // correction seen in the last clock of a slot equals the integrator saved there. The word
  // of the same set is the one the synthesizer applies from that boundary.
  longint           saved          [$];
  logic [ACC_W-1:0] saved_word     [$];
  bit               word_due;
  bit               recording;
  bit               history_change;

  always @(negedge clk) begin
    if (word_due && saved_word.size() > 0) saved_word[0] = freq_applied;
    word_due = 1'b0;
    if (recording && timing.slot_last && qualified && !hold && ctrl.pll_enable) begin
      saved.push_front(freq_corr);
      saved_word.push_front('x);
      word_due = 1'b1;
    end
  end

  function automatic void clear_saved();
    saved.delete();
    saved_word.delete();
  endfunction

  task automatic send_slot(input int d);
    @(posedge clk iff timing.slot_phase == 1);
    send_frame(60000, d);
    repeat (3) send_frame(60000, 0);
  endtask

  task automatic run_qualified_slots(input int slots);
    repeat (slots) send_slot(($urandom_range(0, 1) ? 1 : -1) * int'($urandom_range(100, 900)));
  endtask

  // A set index below zero expects the entry to keep the current integrator and word.
  task automatic dropout(input int slots, input longint expected, input int set,
                         input string what);
    longint           frozen;
    logic [ACC_W-1:0] expected_word;
    // loss in the middle of a slot, with large errors while held
    send_frame(60000, 0);
    hold_drive <= 1'b1;
    frozen = freq_corr;
    if (set < 0) begin
      expected_word = freq_applied;
    end else if (set < saved_word.size()) begin
      expected_word = saved_word[set];
    end else begin
      fail($sformatf("%s: no saved set %0d", what, set));
      expected_word = 'x;
    end
    for (int s = 0; s < slots; s++) begin
      repeat (4) begin
        send_frame(-50000, $urandom_range(0, 1) ? 30000 : -30000);
        // the entry sets the correction to the restored integrator
        if (freq_corr !== frozen && !(set >= 0 && freq_corr === ACC_W'(expected))) begin
          fail($sformatf("%s: correction moved during hold", what));
        end
      end
      if (freq_applied !== expected_word) begin
        fail($sformatf("%s: word %h in hold, expected %h", what, freq_applied, expected_word));
      end
    end
    if (locked || qualified) fail($sformatf("%s: locked or qualified during hold", what));

    // a control bank commit during hold lands, but the entry has already restored
    if (history_change) begin
      wait_boundary();
      ctrl.hold_history <= 3'd1;
      repeat (2) wait_boundary();
    end

    // the monitor releases hold only after good frames
    repeat (2) send_frame(60000, 0);
    hold_drive <= 1'b0;
    repeat (3) send_frame(60000, 0);
    if (freq_corr !== ACC_W'(expected)) begin
      fail($sformatf("%s: restored %0d, expected %0d", what, freq_corr, expected));
    end else begin
      $display("hold: %s restores %0d", what, expected);
    end
  endtask

  // A loss with no set saved since the last qualification or disable keeps the integrator.
  task automatic loss_without_saved_set(input int slot_error, input int slots, input string what);
    longint held;
    int     restores_before;
    send_slot(slot_error);
    send_frame(60000, 0);
    held            = freq_corr;
    restores_before = restores;
    dropout(slots, held, -1, what);
    if (restores != restores_before) fail($sformatf("%s: restore without a saved set", what));
  endtask

  // A loss after the loop has qualified again and saved the given number of sets
  task automatic loss_after_requalify(input int slot_error, input int sets, input string what);
    clear_saved();
    send_slot(slot_error);
    send_slot(-slot_error);
    while (saved.size() < sets) run_qualified_slots(1);
    dropout(1, saved[0], 0, what);
  endtask

  // Leaves the loop disabled at a slot boundary, with four empty frames after it
  task automatic stop_loop();
    wait_boundary();
    ctrl.pll_enable <= 1'b0;
    repeat (4) send_frame(0, 0);
  endtask

  task automatic test_hold();
    longint previous_value;

    $display("hold");
    clear_expectations();
    recording = 1'b1;
    wait_boundary();
    ctrl.pll_enable         <= 1'b1;
    ctrl.pll_kp             <= 16'sd0;
    ctrl.pll_ki             <= 16'sd700;
    ctrl.pll_corr_limit     <= 32'h7FFF_FFFF;
    ctrl.pll_lock_threshold <= 18'd1000;
    ctrl.hold_qualify       <= 16'd8;
    ctrl.hold_history       <= 3'd3;

    // loss before anything was saved keeps the held integrator
    loss_without_saved_set(500, 2, "loss before qualification");

    // long qualified run, then a loss restores the set saved three slots before the newest
    clear_saved();
    run_qualified_slots(80);
    if (!locked) fail("not locked after 320 frames inside the threshold");
    if (saved.size() < 8) fail("too few saved sets");
    history_change = 1'b1;
    dropout(3, saved[3], 3, "qualified run");
    history_change = 1'b0;
    wait_boundary();
    ctrl.hold_history <= 3'd3;

    // a loss during re-lock, before the loop qualifies again, finds the sets of the settled
    // loop still counted as saved since it last qualified, so it goes HOLD_HISTORY back again
    previous_value = saved[3];
    send_slot(1500);
    dropout(2, previous_value, 3, "loss during re-lock");

    // one set saved since qualification is fewer than HOLD_HISTORY, so the newest is used
    loss_after_requalify(200, 1, "one set since qualification");

    // as many sets as HOLD_HISTORY since qualification still take the newest
    loss_after_requalify(250, 3, "three sets since qualification");

    // HOLD_HISTORY of zero restores the newest set
    clear_saved();
    run_qualified_slots(6);
    ctrl.hold_history <= 3'd0;
    run_qualified_slots(1);
    dropout(1, saved[0], 0, "HOLD_HISTORY zero");

    // the deepest history
    wait_boundary();
    ctrl.hold_history <= 3'd7;
    clear_saved();
    run_qualified_slots(12);
    dropout(1, saved[7], 7, "HOLD_HISTORY seven");

    // disable discards the history and hold has no effect
    wait_boundary();
    ctrl.pll_enable <= 1'b0;
    send_slot(100);
    hold_drive <= 1'b1;
    send_slot(100);
    if (freq_corr !== '0) fail("correction while disabled");
    hold_drive <= 1'b0;
    wait_boundary();
    ctrl.pll_enable <= 1'b1;
    loss_without_saved_set(400, 1, "loss after a disable");

    stop_loop();
    recording = 1'b0;
    $display("hold: %0d restores", restores);
  endtask

  // FRAMES IN FLIGHT AT A HOLD EDGE
  // A frame whose flight, from arrival to its filter update 7 clocks later, meets a clock
  // of hold must leave the integrator and the correction alone. The cycle model carries the
  // same rule, and each case also checks the correction directly.
  task automatic flight_case(input int hold_start, input int hold_clocks, input bit expect_move,
                             input string what);
    longint corr_before;
    int     flight;
    wait_boundary();
    @(posedge clk iff timing.frame_phase == 2);
    corr_before = freq_corr;
    // the frame arrives in clock 4 of this loop, a frame later
    for (int clock = 0; clock < 20; clock++) begin
      flight      = clock - 4;
      task_valid <= (flight == 0);
      task_iq.i  <= 18'sd60000;
      task_iq.q  <= 18'sd900;
      hold_drive <= (flight >= hold_start) && (flight < hold_start + hold_clocks);
      @(posedge clk);
    end
    task_valid <= 1'b0;
    if ((freq_corr !== ACC_W'(corr_before)) != expect_move) begin
      fail($sformatf("%s: correction %0d, before %0d", what, freq_corr, corr_before));
    end else begin
      $display("hold: %s, correction %s", what, expect_move ? "moves" : "kept");
    end
  endtask

  task automatic test_hold_flight();
    $display("hold flight");
    wait_boundary();
    ctrl.pll_enable         <= 1'b1;
    ctrl.pll_kp             <= 16'sd4;
    ctrl.pll_ki             <= 16'sd300;
    ctrl.pll_corr_limit     <= 32'h7FFF_FFFF;
    ctrl.hold_qualify       <= 16'd0;
    // arrival is clock 0 of the flight, the update lands at the edge ending clock 7
    // every hold pulse ends before the slot boundary, so none of them is an entry
    flight_case(0, 0, 1'b1, "frame clear of hold");
    flight_case(6, 2, 1'b0, "hold rises just before the update");
    flight_case(7, 1, 1'b0, "hold only in the update clock");
    flight_case(0, 1, 1'b0, "hold only in the arrival clock");
    flight_case(-2, 3, 1'b0, "hold falls after the arrival clock");
    flight_case(-3, 3, 1'b1, "hold falls at the arrival edge");
    stop_loop();
  endtask

  // LOSS FRAME
  // The monitor declares a loss on the power of the frame in hand, and the hold
  // that follows must freeze that same frame's filter update. The loss frame
  // has a low power and a large detector value, so an update from it would move
  // the integrator by KI times that value. It arrives early in a slot, so no
  // hold entry restores the integrator before its update has passed.
  localparam int LOSS_DETECTOR = 3000;
  localparam int LOSS_FULL_I = 60000;  // power 2.25e8
  localparam int LOSS_WEAK_I = 1000;  // power 6.25e5

  longint last_arrival;

  always @(negedge clk) begin
    if (ref_valid) last_arrival = longint'(timing.timestamp);
  end

  task automatic test_loss_frame();
    longint integ_before;
    longint corr_before;
    longint arrival;
    int     moved;
    bit     held_in_time;

    $display("loss frame");
    clear_expectations();
    wait_boundary();
    ctrl.pll_enable     <= 1'b0;
    ctrl.pll_kp         <= 16'sd4;
    ctrl.pll_ki         <= 16'sd300;
    ctrl.pll_corr_limit <= 32'h7FFF_FFFF;
    ctrl.hold_qualify   <= 16'd0;
    ctrl.mon_low        <= 32'd100_000_000;
    ctrl.mon_high       <= 32'd150_000_000;
    ctrl.mon_debounce   <= 16'd2;
    monitor_holds = 1'b1;
    repeat (4) send_frame(LOSS_FULL_I, 0);
    if (hold) fail("loss frame: the monitor shows no reference after four full frames");
    wait_boundary();
    ctrl.pll_enable <= 1'b1;
    repeat (8) send_frame(LOSS_FULL_I, 0);

    // the same detector value at full power moves the integrator
    @(negedge clk);
    integ_before = u_dut.integ;
    send_frame(LOSS_FULL_I, LOSS_DETECTOR);
    repeat (10) @(negedge clk);
    if (u_dut.integ == integ_before) fail("loss frame: a full-power frame left the integrator alone");

    // the loss frame
    wait_boundary();
    @(negedge clk);
    integ_before = u_dut.integ;
    corr_before  = freq_corr;
    send_frame(LOSS_WEAK_I, LOSS_DETECTOR);
    @(negedge clk);
    arrival      = last_arrival;
    moved        = 0;
    held_in_time = 1'b0;
    while (!timing.slot_last) begin
      @(negedge clk);
      if (u_dut.integ != integ_before || freq_corr != ACC_W'(corr_before)) moved++;
      if (longint'(timing.timestamp) == arrival + CORR_AGE - 1) held_in_time = hold;
    end
    if (dropout_count != 32'd1 || !hold) begin
      fail($sformatf("loss frame: DROPOUT_COUNT %0d and hold %b after the weak frame", dropout_count, hold));
    end
    if (!held_in_time) fail("loss frame: hold not raised by the update clock of the loss frame");
    if (moved != 0) begin
      fail($sformatf("loss frame: integrator or correction moved in %0d clocks across the loss frame", moved));
    end else begin
      $display("loss frame: integrator %0d kept across the update of the frame that declared the loss",
               integ_before);
    end

    // return, then hold back under the bench
    repeat (4) send_frame(LOSS_FULL_I, 0);
    if (hold) fail("loss frame: no return after four full frames");
    stop_loop();
    monitor_holds = 1'b0;
  endtask

  // CLOSED LOOP
  logic [ACC_W-1:0] pll_phase;
  logic [ACC_W-1:0] ref_phase;
  logic [ACC_W-1:0] ref_word;
  logic [ACC_W-1:0] applied_word;
  logic [ACC_W-1:0] sampled_corr;
  logic [ACC_W-1:0] frame_error          [8];
  logic [ACC_W-1:0] start_offset;
  bit               jump_request;
  real              latest_error_degrees;

  function automatic real error_degrees(input logic [ACC_W-1:0] error);
    real turns;
    turns = real'(error) / TURN;
    if (turns > 0.5) turns -= 1.0;
    return 360.0 * turns;
  endfunction

  // The synthesizer applies at each slot boundary the correction sampled in the first
  // clock of the slot before.
  always @(posedge clk) begin
    if (loop_on) begin
      logic [ACC_W-1:0] next_pll;
      next_pll = pll_phase + 2 * applied_word;
      pll_phase <= next_pll;
      ref_phase <= jump_request ? next_pll + start_offset : ref_phase + 2 * ref_word;
      jump_request = 1'b0;
      if (timing.slot_phase == 0) sampled_corr <= freq_corr;
      if (timing.slot_last) applied_word <= NOMINAL_WORD + sampled_corr;
      if (timing.frame_phase == 2 && timing.timestamp >= 64'd18) begin
        longint frame;
        real    angle;
        frame = longint'(timing.timestamp - 64'd18) / 4;
        angle = TWO_PI * real'(frame_error[frame%8]) / TURN;
        loop_iq.i  <= 18'(round_real(LOOP_AMPLITUDE * $cos(angle)));
        loop_iq.q  <= 18'(round_real(LOOP_AMPLITUDE * $sin(angle)));
        loop_valid <= 1'b1;
        latest_error_degrees = error_degrees(frame_error[frame%8]);
      end else begin
        loop_valid <= 1'b0;
      end
    end else begin
      pll_phase    <= '0;
      ref_phase    <= '0;
      applied_word <= NOMINAL_WORD;
      sampled_corr <= '0;
      loop_valid   <= 1'b0;
    end
  end

  // Phase error at the first sample of each frame, seen by the DDC output of that frame
  always @(negedge clk) begin
    if (timing.frame_phase == 0) begin
      frame_error[(timing.timestamp/4)%8] = ref_phase - pll_phase;
    end
  end

  task automatic test_lock();
    longint start;
    longint lock_clocks;
    longint worst_lock;
    real    worst_error;
    real    lock_error;
    int     starts;

    $display("closed loop: KP %0d KI %0d CORR_LIMIT 0x%08h threshold %0d amplitude %0.0f",
             DEFAULT_KP, DEFAULT_KI, DEFAULT_CORR_LIMIT, DEFAULT_LOCK_THRESHOLD, LOOP_AMPLITUDE);
    clear_expectations();
    wait_boundary();
    ctrl.pll_enable         <= 1'b0;
    ctrl.pll_kp             <= DEFAULT_KP;
    ctrl.pll_ki             <= DEFAULT_KI;
    ctrl.pll_corr_limit     <= DEFAULT_CORR_LIMIT;
    ctrl.pll_lock_threshold <= DEFAULT_LOCK_THRESHOLD;
    ctrl.hold_qualify       <= 16'd256;
    ctrl.hold_history       <= 3'd2;
    foreach (frame_error[k]) frame_error[k] = '0;
    loop_on    = 1'b1;
    worst_lock = 0;
    starts     = 0;

    for (int degrees = 0; degrees < 360; degrees += START_STEP_DEGREES) begin
      real offset;
      offset   = (degrees / START_STEP_DEGREES) % 2 == 0 ? OFFSET_HZ : -OFFSET_HZ;
      ref_word = NOMINAL_WORD + ACC_W'(longint'($floor(offset / SAMPLE_RATE_HZ * TURN + 0.5)));
      wait_boundary();
      ctrl.pll_enable <= 1'b0;
      repeat (2) wait_boundary();

      start_offset = ACC_W'(longint'($floor(real'(degrees) / 360.0 * TURN)));
      jump_request = 1'b1;
      ctrl.pll_enable <= 1'b1;
      start = longint'(timing.timestamp);
      while (!locked && longint'(timing.timestamp) - start < LOCK_TIMEOUT_CLOCKS) begin
        @(negedge clk);
      end
      lock_clocks = longint'(timing.timestamp) - start;
      if (!locked) begin
        fail($sformatf(
             "start %0d degrees, offset %0.0f Hz: no lock within %0d clocks",
             degrees,
             offset,
             LOCK_TIMEOUT_CLOCKS
             ));
        continue;
      end
      lock_error  = latest_error_degrees;
      worst_error = 0.0;
      for (int f = 0; f < SETTLE_FRAMES; f++) begin
        real error;
        @(negedge clk iff timing.frame_phase == 3);
        error = latest_error_degrees < 0.0 ? -latest_error_degrees : latest_error_degrees;
        if (error > worst_error) worst_error = error;
        if (!locked) begin
          fail($sformatf("start %0d degrees: lock lost after it was set", degrees));
          break;
        end
      end
      if (worst_error >= PHASE_LIMIT_DEGREES) begin
        fail($sformatf(
             "start %0d degrees: phase error %0.3f degrees after lock", degrees, worst_error));
      end
      if (lock_clocks > worst_lock) worst_lock = lock_clocks;
      starts++;
      $display(
          "lock from %3d degrees, %4.0f Hz: %6.1f us, error at lock %6.3f deg, worst after %6.3f deg",
          degrees, offset, real'(lock_clocks) * CLOCK_PERIOD_NS / 1000.0, lock_error, worst_error);
    end

    wait_boundary();
    ctrl.pll_enable <= 1'b0;
    wait_boundary();
    loop_on = 1'b0;
    $display("closed loop: %0d starts, slowest lock %0.1f us", starts,
             real'(worst_lock) * CLOCK_PERIOD_NS / 1000.0);
  endtask

  // RESET IN TRAFFIC
  task automatic check_reset_outputs();
    if (freq_corr !== '0 || qualified !== 1'b0 || locked !== 1'b0 || unlock !== 1'b0 ||
        detector !== '0 || ref_power !== '0) begin
      fail("outputs not at their reset values while in reset");
    end
  endtask

  task automatic test_reset();
    $display("reset in traffic");
    clear_expectations();
    wait_boundary();
    ctrl.pll_enable         <= 1'b1;
    ctrl.pll_kp             <= 16'sd100;
    ctrl.pll_ki             <= 16'sd50;
    ctrl.pll_corr_limit     <= 32'hFFFF_FFFF;
    ctrl.pll_lock_threshold <= 18'd1000;
    ctrl.hold_qualify       <= 16'd0;
    repeat (8) send_frame(60000, 500);
    if (freq_corr == '0 || !qualified) fail("no running state before the reset");

    // asserted inside a clock, released on an edge
    @(negedge clk);
    #(CLOCK_PERIOD_NS / 4.0);
    checking = 1'b0;
    rst_n <= 1'b0;
    #(CLOCK_PERIOD_NS / 8.0);
    check_reset_outputs();
    repeat (3) @(posedge clk);
    check_reset_outputs();
    rst_n <= 1'b1;
    model_reset();
    pending.delete();
    @(negedge clk);
    checking = 1'b1;
    check_reset_outputs();

    repeat (8) send_frame(60000, -700);
    if (freq_corr == '0) fail("no correction after the reset");
    stop_loop();
    $display("reset in traffic: outputs cleared, the loop restarts from zero");
  endtask

  // SEQUENCE
  initial begin
    if (!$value$plusargs("vectors=%s", vector_dir)) vector_dir = "build/pll";
    errors         = 0;
    checking       = 1'b0;
    recording      = 1'b0;
    history_change = 1'b0;
    word_due       = 1'b0;
    restores       = 0;
    loop_on        = 1'b0;
    jump_request   = 1'b0;
    task_valid        <= 1'b0;
    task_iq           <= '0;
    hold_drive        <= 1'b0;
    monitor_holds     = 1'b0;
    ctrl              <= '0;
    ctrl.hold_history <= 3'd2;
    ctrl.mon_debounce <= 16'd16;
    clear_expectations();
    model_reset();

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    checking = 1'b1;

    test_detector();
    test_filter();
    test_hold();
    test_hold_flight();
    test_loss_frame();
    test_lock();
    test_reset();

    repeat (8) @(posedge clk);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
