// Fault manager and DAC trip gate against a clock-by-clock reference of the trip rules, CW and pulsed
`timescale 1ns / 1ps
module tb_ub_fault_mgr;
  import ub_pkg::*;

  parameter int unsigned RANDOM_FRAMES = 6000;

  localparam real PERIOD = 12.5;
  localparam real SETUP_MARGIN = 0.5;  // ns kept clear of each edge by interlock changes
  localparam int unsigned WATCHDOG_CLOCKS = 400000;

  // Edges from the start edge to the trip latch, and the limit to the DAC zero
  localparam int unsigned INTERLOCK_LATCH_EDGES = 2;
  localparam int unsigned FRAME_LATCH_EDGES = 1;
  localparam int unsigned ZERO_EDGES = TRIP_LATENCY_LIMIT - 1;

  // Frame phases of the detector strobes and of the drive
  localparam int unsigned CAV_PHASE = 2;
  localparam int unsigned FWD_PHASE = 3;
  localparam int unsigned DRIVE_PHASE = 0;

  // The flags playing in clock 4n + 1 go with the cavity detector output of clock 4n + 34
  localparam int unsigned FLAG_CLOCK = 1;
  localparam int unsigned SAMPLE_CLOCK = 34;

  localparam logic signed [IQ_W-1:0] DRIVE_I = 18'sd65536;
  localparam logic signed [TRIG_W-1:0] CARRIER_COS = 18'sd131071;

  // DUT SIGNALS
  logic                     clk;
  logic                     rst_n;
  timing_t                  timing;
  logic                     interlock_n;
  chan_bank_t               bank;
  logic         [AMP_W-1:0] cav_amp;
  logic                     cav_valid;
  logic         [AMP_W-1:0] fwd_amp;
  logic                     fwd_valid;
  logic                     group;
  logic                     rearm_block;
  pulse_flags_t             pulse;
  logic                     leave_group;
  logic                     ramp_settled;
  logic                     rearm;
  logic                     trip;
  logic                     established;
  trip_cause_e              first_cause;
  logic         [      3:0] causes;
  logic         [     63:0] trip_time;
  logic                     trip_event;
  logic                     group_trip_event;
  logic                     rearm_refused;
  logic                     rearm_group;
  drive_t                   drive;
  logic                     drive_valid;
  sincos_pair_t             carrier;
  sample_pair_t             dac;

  ub_fault_mgr u_dut (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .timing_i            (timing),
    .interlock_ni        (interlock_n),
    .collapse_threshold_i(bank.collapse_threshold),
    .collapse_frames_i   (bank.collapse_frames),
    .fwd_threshold_i     (bank.fwd_threshold),
    .fwd_frames_i        (bank.fwd_frames),
    .cav_amp_i           (cav_amp),
    .cav_valid_i         (cav_valid),
    .fwd_amp_i           (fwd_amp),
    .fwd_valid_i         (fwd_valid),
    .group_i             (group),
    .rearm_block_i       (rearm_block),
    .pulse_i             (pulse),
    .leave_group_i       (leave_group),
    .ramp_settled_i      (ramp_settled),
    .rearm_i             (rearm),
    .trip_o              (trip),
    .established_o       (established),
    .first_cause_o       (first_cause),
    .causes_o            (causes),
    .trip_time_o         (trip_time),
    .trip_event_o        (trip_event),
    .group_trip_event_o  (group_trip_event),
    .rearm_refused_o     (rearm_refused),
    .rearm_group_o       (rearm_group)
  );

  ub_upconv u_upconv (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .drive_i      (drive),
    .drive_valid_i(drive_valid),
    .mode_i       (MODE_IQ),
    .carrier_i    (carrier),
    .trip_i       (trip),
    .dac_o        (dac)
  );

  initial clk = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  // CLOCK COUNT AND TIMESTAMP
  // The timestamp starts from a high value so that every latched bit moves
  logic [63:0] timestamp_base;
  logic [63:0] clock_q;
  int unsigned edge_count;

  initial begin
    timestamp_base = {32'hFFFF_FFF0 ^ $urandom(), $urandom()};
    edge_count     = 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clock_q <= '0;
    end else begin
      clock_q <= clock_q + 64'd1;
    end
  end

  always @(posedge clk) edge_count <= edge_count + 1;

  always_comb begin
    timing             = '0;
    timing.timestamp   = timestamp_base + clock_q;
    timing.frame_phase = clock_q[1:0];
    timing.slot_phase  = clock_q[3:0];
    timing.frame_last  = &clock_q[1:0];
    timing.slot_last   = &clock_q[3:0];
  end

  // DETECTOR AND DRIVE STREAMS
  // Test levels once per frame, noise between strobes
  logic [AMP_W-1:0] cav_level;
  logic [AMP_W-1:0] fwd_level;
  logic             streams_on;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cav_valid   <= 1'b0;
      fwd_valid   <= 1'b0;
      cav_amp     <= '0;
      fwd_amp     <= '0;
      drive_valid <= 1'b0;
    end else begin
      cav_valid   <= streams_on && ((clock_q + 1) % FRAME_CLOCKS == CAV_PHASE);
      fwd_valid   <= streams_on && ((clock_q + 1) % FRAME_CLOCKS == FWD_PHASE);
      cav_amp     <= ((clock_q + 1) % FRAME_CLOCKS == CAV_PHASE) ? cav_level : AMP_W'($urandom());
      fwd_amp     <= ((clock_q + 1) % FRAME_CLOCKS == FWD_PHASE) ? fwd_level : AMP_W'($urandom());
      drive_valid <= ((clock_q + 1) % FRAME_CLOCKS == DRIVE_PHASE);
    end
  end

  always_comb begin
    drive          = '0;
    drive.mode     = MODE_IQ;
    drive.iq.i     = DRIVE_I;
    carrier        = '0;
    carrier.s0.cos = CARRIER_COS;
    carrier.s1.cos = CARRIER_COS;
  end

  // REFERENCE
  // Each edge takes the values of the clock that it ends
  logic ref_low_q[2];  // interlock as the first and second synchronizer edges saw it
  logic ref_trip_q;
  logic ref_established_q;
  trip_cause_e ref_first_q;
  logic [3:0] ref_causes_q;
  logic [63:0] ref_time_q;
  int unsigned ref_cav_run_q;
  int unsigned ref_fwd_run_q;
  logic ref_fwd_over_q;
  int unsigned ref_start_edge_q;  // start edge of the running trip
  int unsigned ref_latch_edge_q;
  logic ref_pulsed_q;
  logic ref_flags[int unsigned];  // collapse flag of each sequencer frame
  logic ref_wait_q;  // left pulsed operation or a group, established flag not set since

  // Case tallies, sources in cause bit order
  int unsigned count_trip[4];
  int unsigned count_first[4];
  int unsigned count_added;
  int unsigned count_group_added;
  int unsigned count_group_shared;  // group and another source in the start clock
  int unsigned count_group_events;
  int unsigned count_refused_interlock;
  int unsigned count_refused_forward;
  int unsigned count_refused_group;
  int unsigned count_rearm_group_idle;  // flagged while not tripped
  int unsigned count_rearm_after_collapse;
  int unsigned count_retrip;
  int unsigned count_zero_checks;
  int unsigned count_frame_latency;
  int unsigned count_interlock_latency;
  int unsigned count_pulsed_trips;
  int unsigned count_unflagged_done;  // runs completed in an unflagged frame
  int unsigned count_decay_frames;  // low unflagged frames outside a run
  int unsigned count_runs_changed;  // runs ended by a change of pulsed operation
  int unsigned count_leave_clears;  // established cleared or kept clear on leaving
  int unsigned count_wait_held;  // frames above with the ramp not settled, waiting after leaving
  int unsigned count_settled_sets;  // sets that end a wait
  int unsigned count_wait_rearms;  // waits ended by a re-arm
  int unsigned count_rearm_leaving;  // re-arms in the clock of leaving
  int unsigned count_flagged_frames;
  int unsigned failures;

  function automatic int unsigned frames_needed(input logic [15:0] frames);
    return (frames == 0) ? 1 : int'(frames);
  endfunction

  task automatic fail(input string message);
    failures++;
    $error("clock %0d: %s", clock_q, message);
    if (failures > 20) begin
      $fatal(1, "too many failures");
    end
  endtask

  initial begin
    count_trip                 = '{default: 0};
    count_first                = '{default: 0};
    count_added                = 0;
    count_group_added          = 0;
    count_group_shared         = 0;
    count_group_events         = 0;
    count_refused_interlock    = 0;
    count_refused_forward      = 0;
    count_refused_group        = 0;
    count_rearm_group_idle     = 0;
    count_rearm_after_collapse = 0;
    count_retrip               = 0;
    count_zero_checks          = 0;
    count_frame_latency        = 0;
    count_interlock_latency    = 0;
    count_pulsed_trips         = 0;
    count_unflagged_done       = 0;
    count_decay_frames         = 0;
    count_runs_changed         = 0;
    count_leave_clears         = 0;
    count_wait_held            = 0;
    count_settled_sets         = 0;
    count_wait_rearms          = 0;
    count_rearm_leaving        = 0;
    count_flagged_frames       = 0;
    failures                   = 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_low_q         <= '{default: 1'b0};
      ref_trip_q        <= 1'b0;
      ref_established_q <= 1'b0;
      ref_first_q       <= CAUSE_NONE;
      ref_causes_q      <= '0;
      ref_time_q        <= '0;
      ref_cav_run_q     <= 0;
      ref_fwd_run_q     <= 0;
      ref_fwd_over_q    <= 1'b0;
      ref_start_edge_q  <= 0;
      ref_latch_edge_q  <= 0;
      ref_pulsed_q      <= 1'b0;
      ref_wait_q        <= 1'b0;
      ref_flags.delete();
    end else begin
      logic              interlock_hit;
      logic              cav_low;
      logic              cav_high;
      logic              collapse_hit;
      logic              fwd_over;
      logic              fwd_hit;
      logic              pulsed;
      logic              pulsed_change;
      logic              pulsed_left;
      logic              frame_flag;
      logic              armed;
      logic              leaving;
      logic              rearmed;
      logic              waiting;
      logic              sets;
      int unsigned       run_before;
      int unsigned       frame;
      logic              refused;
      logic              accepted;
      logic              blocked;
      logic              starts;
      logic              trip_next;
      logic        [3:0] hit_set;
      int unsigned       cav_run;
      int unsigned       fwd_run;
      int unsigned       start_edge;

      interlock_hit = ref_low_q[1];

      // Pulsed operation: flags by sequencer frame, and a run that a change of
      // operation ends before the frame of its clock is judged
      pulsed        = pulse.pulsed;
      pulsed_change = pulsed != ref_pulsed_q;
      pulsed_left   = ref_pulsed_q && !pulsed;
      leaving       = pulsed_left || leave_group;
      if (clock_q % FRAME_CLOCKS == FLAG_CLOCK) begin
        ref_flags[(clock_q - FLAG_CLOCK) / FRAME_CLOCKS] = pulse.playing && pulse.collapse;
      end
      frame_flag = 1'b0;
      if (cav_valid && clock_q >= SAMPLE_CLOCK && (clock_q - SAMPLE_CLOCK) % FRAME_CLOCKS == 0) begin
        frame = (clock_q - SAMPLE_CLOCK) / FRAME_CLOCKS;
        if (ref_flags.exists(frame)) begin
          frame_flag = ref_flags[frame];
          ref_flags.delete(frame);
        end
      end
      run_before = pulsed_change ? 0 : ref_cav_run_q;
      armed      = pulsed ? (frame_flag || run_before > 0) : ref_established_q;

      cav_low       = cav_valid && (cav_amp < bank.collapse_threshold);
      cav_high      = cav_valid && (cav_amp > bank.collapse_threshold);
      cav_run       = (pulsed || ref_established_q) ? run_before : 0;
      if (cav_valid) begin
        cav_run = (armed && cav_low) ? run_before + 1 : 0;
      end
      collapse_hit = cav_low && armed && (cav_run >= frames_needed(bank.collapse_frames));

      if (pulsed && cav_valid && frame_flag) begin
        count_flagged_frames++;
      end
      if (pulsed && collapse_hit && !frame_flag) begin
        count_unflagged_done++;
      end
      if (pulsed && cav_low && !armed) begin
        count_decay_frames++;
      end
      if (pulsed_change && ref_cav_run_q > 0) begin
        count_runs_changed++;
      end
      if (leaving && (ref_established_q || cav_high)) begin
        count_leave_clears++;
      end

      fwd_over = fwd_valid && (fwd_amp > bank.fwd_threshold);
      fwd_run = ref_fwd_run_q;
      if (fwd_valid) begin
        fwd_run = fwd_over ? ref_fwd_run_q + 1 : 0;
      end
      fwd_hit   = fwd_over && (fwd_run >= frames_needed(bank.fwd_frames));

      blocked   = rearm && rearm_block;
      refused   = rearm && (ref_low_q[1] || ref_fwd_over_q || rearm_block);
      accepted  = rearm && !refused;
      hit_set   = {group, fwd_hit, collapse_hit, interlock_hit};
      starts    = (hit_set != '0) && (!ref_trip_q || accepted);
      trip_next = (hit_set != '0) || (ref_trip_q && !accepted);

      // Events of the ending clock
      if (trip_event !== starts) begin
        fail($sformatf("trip event %b, expected %b", trip_event, starts));
      end
      if (group_trip_event !== (starts && group)) begin
        fail($sformatf("group trip event %b, expected %b", group_trip_event, starts && group));
      end
      if (rearm_refused !== refused) begin
        fail($sformatf("re-arm refused %b, expected %b", rearm_refused, refused));
      end
      if (rearm_group !== blocked) begin
        fail($sformatf("re-arm group flag %b, expected %b", rearm_group, blocked));
      end

      // Start edge of the trip, for the latency checks. This edge is number
      // edge_count, and a frame strobe follows the edge that registered it.
      start_edge = edge_count - FRAME_LATCH_EDGES;
      if (interlock_hit) begin
        start_edge = edge_count - INTERLOCK_LATCH_EDGES;
      end

      if (starts) begin
        if (interlock_hit) begin
          ref_first_q <= CAUSE_INTERLOCK;
          count_first[0]++;
        end else if (fwd_hit) begin
          ref_first_q <= CAUSE_FORWARD;
          count_first[2]++;
        end else if (collapse_hit) begin
          ref_first_q <= CAUSE_COLLAPSE;
          count_first[1]++;
        end else begin
          ref_first_q <= CAUSE_GROUP;
          count_first[3]++;
        end
        if (group) begin
          count_group_events++;
          if (hit_set != 4'b1000) begin
            count_group_shared++;
          end
        end
        if (pulsed && collapse_hit) begin
          count_pulsed_trips++;
        end
        ref_causes_q     <= hit_set;
        ref_time_q       <= timing.timestamp;
        ref_start_edge_q <= start_edge;
        ref_latch_edge_q <= edge_count;
        if (ref_trip_q) begin
          count_retrip++;
        end
        for (int source = 0; source < 4; source++) begin
          if (hit_set[source]) begin
            count_trip[source]++;
          end
        end
      end else if (ref_trip_q) begin
        if ((hit_set & ~ref_causes_q) != '0) begin
          count_added++;
        end
        if (group && !ref_causes_q[3]) begin
          count_group_added++;
        end
        ref_causes_q <= ref_causes_q | hit_set;
      end

      if (refused && ref_trip_q) begin
        if (ref_low_q[1]) begin
          count_refused_interlock++;
        end else if (ref_fwd_over_q) begin
          count_refused_forward++;
        end else begin
          count_refused_group++;
        end
      end
      if (blocked && !ref_trip_q) begin
        count_rearm_group_idle++;
      end
      if (accepted && ref_trip_q && ref_causes_q[1] && !trip_next) begin
        count_rearm_after_collapse++;
      end

      // Established flag and collapse run. After leaving pulsed operation or a
      // group a frame above sets the flag only with the ramp settled in its
      // clock, until the flag is set or a re-arm of the tripped channel.
      rearmed = ref_trip_q && accepted;
      waiting = ref_wait_q && !rearmed;
      sets    = cav_high && (ramp_settled || !waiting);
      if (rearmed && ref_wait_q && !leaving) begin
        count_wait_rearms++;
      end
      if (rearmed && leaving) begin
        count_rearm_leaving++;
      end
      if (trip_next) begin
        ref_established_q <= 1'b0;
        ref_cav_run_q     <= 0;
      end else if (bank.collapse_threshold == '0 || pulsed || leaving) begin
        ref_established_q <= 1'b0;
        ref_cav_run_q     <= cav_run;
      end else begin
        if (sets) begin
          ref_established_q <= 1'b1;
          if (waiting) begin
            count_settled_sets++;
          end
        end else if (cav_high) begin
          count_wait_held++;
        end
        ref_cav_run_q <= cav_run;
      end
      if (leaving) begin
        ref_wait_q <= 1'b1;
      end else if (rearmed || (sets && !trip_next && bank.collapse_threshold != '0 && !pulsed)) begin
        ref_wait_q <= 1'b0;
      end
      ref_fwd_run_q <= fwd_run;
      if (fwd_valid) begin
        ref_fwd_over_q <= fwd_over;
      end

      ref_trip_q   <= trip_next;
      ref_pulsed_q <= pulsed;
      ref_low_q[0] <= !interlock_n;
      ref_low_q[1] <= ref_low_q[0];
    end
  end

  // REGISTERED OUTPUTS
  always @(negedge clk) begin
    if (!rst_n) begin
      if (trip !== 1'b0 || established !== 1'b0 || causes !== '0 || first_cause !== CAUSE_NONE ||
          trip_time !== '0 || dac !== '0) begin
        fail("outputs not at their reset values in reset");
      end
    end else begin
      if (trip !== ref_trip_q) begin
        fail($sformatf("trip %b, expected %b", trip, ref_trip_q));
      end
      if (established !== (ref_established_q && !pulse.pulsed)) begin
        fail($sformatf("established %b, expected %b", established,
                       ref_established_q && !pulse.pulsed));
      end
      if (first_cause !== ref_first_q || causes !== ref_causes_q) begin
        fail(
          $sformatf(
          "first cause %b causes %b, expected %b %b", first_cause, causes, ref_first_q, ref_causes_q
          ));
      end
      if (trip_time !== ref_time_q) begin
        fail($sformatf("trip time %0h, expected %0h", trip_time, ref_time_q));
      end

      // DAC zero from start edge + 3
      if (ref_trip_q) begin
        if (ref_latch_edge_q > ref_start_edge_q + ZERO_EDGES - 1) begin
          fail($sformatf("trip latched at start edge + %0d", ref_latch_edge_q - ref_start_edge_q));
        end
        // After edge n, edge_count is n + 1
        if (edge_count >= ref_start_edge_q + ZERO_EDGES + 1) begin
          count_zero_checks++;
          if (dac !== '0) begin
            fail($sformatf(
                 "DAC %h at start edge + %0d of a trip", dac, edge_count - 1 - ref_start_edge_q));
          end
        end
      end
    end
  end

  // Concurrent forms of the trip rules at the block's ports. A register loaded
  // at edge n is sampled at edge n + 1. The edge that releases reset still finds
  // the synchronizer held, so the sampled rst_n keeps the interlock checks from
  // starting there.
  a_interlock_dac_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && !interlock_n |-> ##(ZERO_EDGES+1) dac == '0);
  a_interlock_trip_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && !interlock_n |-> ##(INTERLOCK_LATCH_EDGES + 1) trip);
  a_trip_until_rearm :
  assert property (@(posedge clk) disable iff (!rst_n) trip && !rearm |=> trip);
  a_trip_gates_dac :
  assert property (@(posedge clk) disable iff (!rst_n) trip |=> dac == '0);

  // STIMULUS HELPERS
  // Stimulus set after this lands between edges
  task automatic clocks(input int unsigned count);
    repeat (count) @(posedge clk);
    #(PERIOD / 4);
  endtask

  // Settled values after the next edge
  task automatic after_edge();
    @(posedge clk);
    #(PERIOD / 4);
  endtask

  task automatic pulse_rearm();
    @(posedge clk);
    rearm <= 1'b1;
    @(posedge clk);
    rearm <= 1'b0;
  endtask

  task automatic rearm_expect(input logic tripped, input string what);
    pulse_rearm();
    after_edge();
    expect_value(trip, tripped, what);
  endtask

  // A group event of one clock
  task automatic group_event();
    group = 1'b1;
    clocks(1);
    group = 1'b0;
  endtask

  // Waits for the edge that brings the frame at the set cavity or forward level
  task automatic wait_level_frame(input logic forward);
    while (!(forward ? fwd_valid && fwd_amp == fwd_level : cav_valid && cav_amp == cav_level)) begin
      after_edge();
    end
  endtask

  // Interlock change clear of both edges
  task automatic interlock_set(input logic level);
    real offset;
    @(posedge clk);
    offset = SETUP_MARGIN + (PERIOD - 2 * SETUP_MARGIN) * real'($urandom_range(1000)) / 1000.0;
    #(offset);
    interlock_n = level;
  endtask

  task automatic expect_value(input logic value, input logic expected, input string what);
    if (value !== expected) begin
      fail($sformatf("%s is %b, expected %b", what, value, expected));
    end
  endtask

  // Levels change only between edges, never in an edge's time step
  task automatic wait_frames(input int unsigned count);
    repeat (count * FRAME_CLOCKS) after_edge();
  endtask

  task automatic wait_dac_live();
    int unsigned waited;
    waited = 0;
    while (dac.s0 == '0 && waited < 64) begin
      after_edge();
      waited++;
    end
    if (dac.s0 == '0) begin
      fail("DAC does not carry the drive");
    end
  endtask

  task automatic quiet_bank();
    bank                    = '0;
    bank.collapse_threshold = AMP_W'(1000);
    bank.collapse_frames    = 16'd1;
    bank.fwd_threshold      = AMP_W'(5000);
    bank.fwd_frames         = 16'd1;
  endtask

  task automatic rearm_clean();
    interlock_n = 1'b1;
    fwd_level   = '0;
    wait_frames(2);
    rearm_expect(1'b0, "trip after a clean re-arm");
  endtask

  // Clear the established flag
  task automatic clear_established();
    cav_level = '0;
    interlock_set(1'b0);
    clocks(4);
    rearm_clean();
    expect_value(established, 1'b0, "established after a trip and re-arm");
  endtask

  // DIRECTED CASES

  // Interlock latency at the limit
  task automatic interlock_latency_case();
    logic [63:0] stamp;
    wait_dac_live();
    interlock_set(1'b0);
    after_edge();  // E0
    expect_value(trip, 1'b0, "trip after E0");
    after_edge();  // E0 + 1
    expect_value(trip, 1'b0, "trip after E0 + 1");
    expect_value(dac.s0 != '0, 1'b1, "DAC live after E0 + 1");
    stamp = timing.timestamp;
    after_edge();  // E0 + 2
    expect_value(trip, 1'b1, "trip after E0 + 2");
    expect_value(dac.s0 != '0, 1'b1, "DAC live after E0 + 2");
    if (first_cause !== CAUSE_INTERLOCK || causes !== 4'b0001 || trip_time !== stamp) begin
      fail($sformatf(
           "interlock trip recorded %b %b %h, expected %b 0001 %h",
           first_cause,
           causes,
           trip_time,
           CAUSE_INTERLOCK,
           stamp
           ));
    end
    after_edge();  // E0 + 3
    expect_value(dac == '0, 1'b1, "DAC zero after E0 + 3");
    count_interlock_latency++;

    // Refused and clean re-arm
    clocks($urandom_range(12));
    rearm_expect(1'b1, "trip after a re-arm with the interlock low");
    interlock_set(1'b1);
    clocks(3);
    rearm_expect(1'b0, "trip after re-arm");
  endtask

  // Glitch between two edges
  task automatic interlock_glitch_case();
    @(posedge clk);
    #(PERIOD * 0.3);
    interlock_n = 1'b0;
    #(PERIOD * 0.3);
    interlock_n = 1'b1;
    clocks(4);
    expect_value(trip, 1'b0, "trip after a glitch between edges");
  endtask

  // A zero threshold leaves the field unestablished, so a later threshold
  // commit to an empty cavity does not trip it
  task automatic zero_threshold_case();
    logic [AMP_W-1:0] threshold;
    threshold                = bank.collapse_threshold;
    bank.collapse_threshold  = '0;
    cav_level                = AMP_W'(5000);
    wait_frames(6);
    expect_value(established, 1'b0, "established with a zero threshold");
    cav_level                = '0;
    wait_frames(2);
    bank.collapse_threshold  = threshold;
    wait_frames(frames_needed(bank.collapse_frames) + 3);
    expect_value(trip, 1'b0, "trip after a threshold commit to an empty cavity");
  endtask

  // Collapse and the re-arm after it
  task automatic collapse_case(input logic [15:0] frames);
    int unsigned needed;
    clear_established();
    needed               = frames_needed(frames);
    bank.collapse_frames = frames;
    cav_level            = bank.collapse_threshold - AMP_W'(1);
    wait_frames(needed + 3);
    expect_value(trip, 1'b0, "trip on a low field never established");
    expect_value(established, 1'b0, "established below the threshold");

    cav_level = bank.collapse_threshold;
    wait_frames(2);
    expect_value(established, 1'b0, "established at the threshold");
    cav_level = bank.collapse_threshold + AMP_W'(1);
    wait_frames(2);
    expect_value(established, 1'b1, "established above the threshold");
    wait_dac_live();

    // Broken run
    if (needed > 1) begin
      cav_level = bank.collapse_threshold - AMP_W'(1);
      wait_frames(needed - 1);
      cav_level = bank.collapse_threshold;
      wait_frames(1);
      expect_value(trip, 1'b0, "trip on a broken collapse run");
    end

    // Full run, frame by frame
    cav_level = bank.collapse_threshold - AMP_W'(1);
    for (int unsigned frame = 0; frame < needed; frame++) begin
      wait_level_frame(1'b0);
      if (frame + 1 < needed) begin
        after_edge();
        expect_value(trip, 1'b0, "trip before the last collapse frame");
      end
    end
    after_edge();  // start edge + 1
    expect_value(trip, 1'b1, "trip at start edge + 1 of a collapse");
    expect_value(dac.s0 != '0, 1'b1, "DAC live at start edge + 1");
    after_edge();  // start edge + 2
    expect_value(dac == '0, 1'b1, "DAC zero at start edge + 2 of a collapse");
    expect_value(established, 1'b0, "established after a trip");
    count_frame_latency++;

    // Re-arm with the field collapsed
    wait_frames(3);
    rearm_expect(1'b0, "trip after re-arm with the field collapsed");
    expect_value(rearm_refused, 1'b0, "re-arm refused with the field collapsed");
    wait_frames(needed + 3);
    expect_value(trip, 1'b0, "trip on the collapsed field after re-arm");
    cav_level = bank.collapse_threshold + AMP_W'(1);
    wait_frames(2);
  endtask

  task automatic forward_case(input logic [15:0] frames);
    int unsigned needed;
    needed          = frames_needed(frames);
    bank.fwd_frames = frames;
    wait_dac_live();
    if (needed > 1) begin
      fwd_level = bank.fwd_threshold + AMP_W'(1);
      wait_frames(needed - 1);
      fwd_level = bank.fwd_threshold;
      wait_frames(1);
      expect_value(trip, 1'b0, "trip on a broken forward run");
    end
    fwd_level = bank.fwd_threshold + AMP_W'(1);
    for (int unsigned frame = 0; frame < needed; frame++) begin
      wait_level_frame(1'b1);
      if (frame + 1 < needed) begin
        after_edge();
        expect_value(trip, 1'b0, "trip before the last forward frame");
      end
    end
    after_edge();
    expect_value(trip, 1'b1, "trip at start edge + 1 of a forward trip");
    after_edge();
    expect_value(dac == '0, 1'b1, "DAC zero at start edge + 2 of a forward trip");
    count_frame_latency++;
    if (first_cause !== CAUSE_FORWARD || causes !== 4'b0100) begin
      fail($sformatf("forward trip recorded %b %b", first_cause, causes));
    end

    // Refused re-arm with forward high
    wait_frames(2);
    rearm_expect(1'b1, "trip after a re-arm with forward high");

    // Added cause
    interlock_set(1'b0);
    clocks(4);
    if (first_cause !== CAUSE_FORWARD || causes !== 4'b0101) begin
      fail($sformatf("causes after the interlock joined: %b %b", first_cause, causes));
    end
    interlock_set(1'b1);
    fwd_level = bank.fwd_threshold;
    wait_frames(2);
    rearm_expect(1'b0, "trip after the forward amplitude fell");
    wait_frames(2);
  endtask

  // GROUP SOURCE
  task automatic expect_record(input trip_cause_e first, input logic [3:0] set, input string what);
    if (first_cause !== first || causes !== set) begin
      fail($sformatf("%s recorded %b %b, expected %b %b", what, first_cause, causes, first, set));
    end
  endtask

  // A leader sees a level while a follower is tripped, and its re-arm is blocked meanwhile
  task automatic group_level_case();
    logic [63:0] stamp;
    wait_dac_live();
    group       = 1'b1;
    rearm_block = 1'b1;
    stamp       = timing.timestamp;
    after_edge();
    expect_value(trip, 1'b1, "trip one edge after the group level rose");
    expect_value(dac.s0 != '0, 1'b1, "DAC live one edge after the group level rose");
    expect_record(CAUSE_GROUP, 4'b1000, "group level trip");
    expect_value(trip_time == stamp, 1'b1, "group trip time");
    after_edge();
    expect_value(dac == '0, 1'b1, "DAC zero two edges after the group level rose");
    count_frame_latency++;

    clocks($urandom_range(12));
    rearm_expect(1'b1, "trip after a re-arm blocked by a tripped follower");
    group       = 1'b0;
    rearm_block = 1'b0;
    clocks(3);
    rearm_expect(1'b0, "trip after the follower was re-armed");
  endtask

  // A follower sees one clock after a trip event of another member
  task automatic group_event_case();
    logic [63:0] stamp;
    wait_dac_live();
    group = 1'b1;
    stamp = timing.timestamp;
    clocks(1);
    group = 1'b0;
    expect_value(trip, 1'b1, "trip one edge after a group event");
    expect_record(CAUSE_GROUP, 4'b1000, "group event trip");

    // A re-arm in the clock of a new group event starts a new trip with cause group
    clocks($urandom_range(2, 12));
    rearm = 1'b1;
    group = 1'b1;
    stamp = timing.timestamp;
    clocks(1);
    rearm = 1'b0;
    group = 1'b0;
    expect_value(trip, 1'b1, "trip after a re-arm in the clock of a group event");
    expect_record(CAUSE_GROUP, 4'b1000, "group trip at a re-arm");
    expect_value(trip_time == stamp, 1'b1, "time of the trip at the re-arm");
    clocks(3);
    rearm_expect(1'b0, "trip after a clean re-arm of a follower");

    // A blocked re-arm while not tripped is flagged and changes nothing
    rearm_block = 1'b1;
    rearm_expect(1'b0, "trip after a blocked re-arm while not tripped");
    rearm_block = 1'b0;
  endtask

  // The group source joins a running trip as a further cause
  task automatic group_added_case();
    interlock_set(1'b0);
    clocks(4);
    expect_record(CAUSE_INTERLOCK, 4'b0001, "interlock trip before the group event");
    group_event();
    expect_record(CAUSE_INTERLOCK, 4'b1001, "interlock trip after the group event");
    interlock_set(1'b1);
    clocks(3);
    rearm_expect(1'b0, "trip after re-arm");
  endtask

  // Forward and group in one clock report forward first
  task automatic group_with_forward_case();
    bank.fwd_frames = 16'd1;
    fwd_level       = bank.fwd_threshold + AMP_W'(1);
    wait_level_frame(1'b1);
    group_event();
    expect_value(trip, 1'b1, "trip after forward and group in one clock");
    expect_record(CAUSE_FORWARD, 4'b1100, "forward and group trip");
    fwd_level = bank.fwd_threshold;
    wait_frames(2);
    rearm_expect(1'b0, "trip after the forward amplitude fell");
  endtask

  // Collapse and group in one clock report collapse first
  task automatic group_with_collapse_case();
    clear_established();
    bank.collapse_frames = 16'd1;
    cav_level            = bank.collapse_threshold + AMP_W'(1);
    wait_frames(2);
    expect_value(established, 1'b1, "established before the collapse and group case");
    cav_level = bank.collapse_threshold - AMP_W'(1);
    wait_level_frame(1'b0);
    group_event();
    expect_value(trip, 1'b1, "trip after collapse and group in one clock");
    expect_record(CAUSE_COLLAPSE, 4'b1010, "collapse and group trip");
    wait_frames(2);
    rearm_expect(1'b0, "trip after re-arm with the field collapsed");
    cav_level = bank.collapse_threshold + AMP_W'(1);
    wait_frames(2);
  endtask

  // PULSED OPERATION
  // A script lists, for each sequencer frame from the next one, whether a
  // segment plays in its first clock, that segment's collapse flag and the
  // cavity level of the frame's detector sample, 33 clocks after the frame
  // starts. Garbled flags show the opposite values in the other three clocks
  // of each frame, which must not count.
  typedef struct {
    logic             playing;
    logic             collapse;
    logic [AMP_W-1:0] level;
  } script_frame_t;

  script_frame_t script[$];
  logic [63:0]   script_start;  // clock 4n + 1 of the first scripted frame

  function automatic logic [AMP_W-1:0] below();
    return bank.collapse_threshold - AMP_W'($urandom_range(1, 200));
  endfunction

  function automatic logic [AMP_W-1:0] above();
    return bank.collapse_threshold + AMP_W'($urandom_range(1, 2000));
  endfunction

  task automatic add_frames(input int unsigned count, input logic playing, input logic collapse,
                            input int level_kind);  // 0 below, 1 above, 2 at the threshold
    for (int unsigned frame = 0; frame < count; frame++) begin
      script_frame_t entry;
      entry.playing  = playing;
      entry.collapse = collapse;
      case (level_kind)
        0: entry.level = below();
        1: entry.level = above();
        default: entry.level = bank.collapse_threshold;
      endcase
      script.push_back(entry);
    end
  endtask

  task automatic run_script(input bit garble);
    @(posedge clk iff clock_q % FRAME_CLOCKS == 0);
    #(PERIOD / 4);
    script_start = clock_q;
    fork
      begin
        foreach (script[frame]) begin
          pulse.pulsed   = 1'b1;
          pulse.playing  = script[frame].playing;
          pulse.collapse = script[frame].collapse;
          clocks(1);
          if (garble) begin
            pulse.playing  = !script[frame].playing;
            pulse.collapse = !script[frame].collapse;
          end
          clocks(FRAME_CLOCKS - 1);
        end
        pulse.playing  = 1'b0;
        pulse.collapse = 1'b0;
      end
      begin
        clocks(SAMPLE_CLOCK - FLAG_CLOCK - 1);
        foreach (script[frame]) begin
          cav_level = script[frame].level;
          clocks(FRAME_CLOCKS);
        end
      end
    join
    script.delete();
  endtask

  // The trip of a run completed at scripted frame k has the time of that
  // frame's detector sample
  task automatic expect_collapse_at(input int unsigned frame, input string what);
    logic [63:0] stamp;
    stamp = timestamp_base + script_start + 64'(FRAME_CLOCKS * frame + SAMPLE_CLOCK - FLAG_CLOCK);
    expect_value(trip, 1'b1, what);
    if (first_cause !== CAUSE_COLLAPSE || trip_time !== stamp) begin
      fail($sformatf("%s recorded %b at %0h, expected collapse at %0h", what, first_cause,
                     trip_time, stamp));
    end
  endtask

  task automatic leave_pulsed();
    pulse = '0;
    wait_frames(2);
  endtask

  // A pulse that never fills trips on its flagged frames
  task automatic never_fills_case(input logic [15:0] frames);
    int unsigned needed;
    needed               = frames_needed(frames);
    bank.collapse_frames = frames;
    add_frames(3, 1'b1, 1'b0, 0);
    add_frames(needed + 2, 1'b1, 1'b1, 0);
    add_frames(3, 1'b1, 1'b0, 0);
    run_script($urandom_range(1));
    expect_collapse_at(3 + needed - 1, "pulse that never fills");
    rearm_clean();
    leave_pulsed();
  endtask

  // A collapse late in the flat top completes its run in the decay
  task automatic late_collapse_case(input logic [15:0] frames, input int unsigned flagged_low);
    add_frames(2, 1'b1, 1'b0, 0);
    add_frames(1, 1'b1, 1'b0, 1);
    add_frames(4, 1'b1, 1'b1, 1);
    add_frames(flagged_low, 1'b1, 1'b1, 0);
    add_frames(frames + 2, 1'b1, 1'b0, 0);
    bank.collapse_frames = frames;
    run_script($urandom_range(1));
    expect_collapse_at(7 + frames - 1, "collapse late in the flat top");
    rearm_clean();
    leave_pulsed();
  endtask

  // A normal decay falls below the threshold only in unflagged frames
  task automatic normal_decay_case(input logic [15:0] frames);
    bank.collapse_frames = frames;
    add_frames(2, 1'b1, 1'b0, 0);
    add_frames(1, 1'b1, 1'b0, 1);
    add_frames(5, 1'b1, 1'b1, 1);
    add_frames(frames_needed(frames) + 4, 1'b1, 1'b0, 0);
    add_frames(frames_needed(frames) + 4, 1'b0, 1'b0, 0);
    run_script($urandom_range(1));
    wait_frames(frames_needed(frames) + 3);
    expect_value(trip, 1'b0, "trip on a normal decay");
    leave_pulsed();
  endtask

  // A frame at the threshold ends a run, and the decay after it starts none
  task automatic recovery_case(input logic [15:0] frames);
    bank.collapse_frames = frames;
    add_frames(2, 1'b1, 1'b1, 1);
    add_frames(frames - 1, 1'b1, 1'b1, 0);
    add_frames(1, 1'b1, 1'b0, 2);
    add_frames(frames + 3, 1'b1, 1'b0, 0);
    run_script($urandom_range(1));
    wait_frames(2);
    expect_value(trip, 1'b0, "trip after a run ended at the threshold");
    leave_pulsed();
  endtask

  // A one-frame segment is judged on its own detector sample only. Kind 0
  // has the low sample in that frame, 1 in the frame after, 2 in the frame
  // before, and 3 in that frame with the flag only in its other clocks.
  task automatic alignment_case(input int unsigned kind);
    logic flag;
    int unsigned low_frame;
    bank.collapse_frames = 16'd1;
    flag      = (kind != 3);
    low_frame = (kind == 1) ? 5 : (kind == 2) ? 3 : 4;
    add_frames(4, 1'b1, 1'b0, 1);
    add_frames(1, 1'b1, flag, 1);
    add_frames(4, 1'b1, 1'b0, 1);
    script[low_frame].level = below();
    run_script((kind == 3) || $urandom_range(1) == 1);
    wait_frames(2);
    if (kind == 0) begin
      expect_collapse_at(4, "one-frame segment over a low sample");
      rearm_clean();
    end else begin
      expect_value(trip, 1'b0, $sformatf("trip on a one-frame segment, case %0d", kind));
    end
    leave_pulsed();
  endtask

  // Changes of pulsed operation end a run. A run started in pulsed operation
  // is dropped by a short spell of CW, and a CW run by entering pulsed
  // operation, so later low unflagged frames do not trip.
  task automatic change_ends_run_case(input logic [15:0] frames);
    bank.collapse_frames = frames;
    add_frames(frames - 1, 1'b1, 1'b1, 0);
    run_script($urandom_range(1));
    pulse.pulsed = 1'b0;
    clocks($urandom_range(1, 6));
    pulse.pulsed = 1'b1;
    wait_frames(frames + 10);
    expect_value(trip, 1'b0, "trip on a run across CW");
    leave_pulsed();

    ramp_settled = 1'b1;
    cav_level    = above();
    wait_frames(2);
    expect_value(established, 1'b1, "established before entering pulsed operation");
    cav_level = below();
    wait_frames(frames - 1);
    pulse.pulsed = 1'b1;
    clocks(1);
    expect_value(established, 1'b0, "established in the first clock of pulsed operation");
    wait_frames(frames + 10);
    expect_value(trip, 1'b0, "trip on a CW run carried into pulsed operation");
    leave_pulsed();
  endtask

  // A trip ends a run
  task automatic trip_ends_run_case(input logic [15:0] frames);
    bank.collapse_frames = frames;
    add_frames(frames - 1, 1'b1, 1'b1, 0);
    run_script($urandom_range(1));
    interlock_set(1'b0);
    clocks(4);
    expect_value(trip, 1'b1, "interlock trip during a run");
    rearm_clean();
    wait_frames(frames + 10);
    expect_value(trip, 1'b0, "trip on a run across a trip");
    leave_pulsed();
  endtask

  // Clock of a cavity detector strobe, with levels set after it reaching the next strobe
  task automatic at_cav_strobe();
    @(posedge clk iff (clock_q + 1) % FRAME_CLOCKS == CAV_PHASE);
    #(PERIOD / 4);
  endtask

  // Leave pulsed operation, or the follower role, in the current clock
  task automatic leave_now(input bit group_leave);
    pulse.pulsed = 1'b0;
    leave_group  = group_leave;
    after_edge();
    leave_group = 1'b0;
  endtask

  task automatic expect_established_frames(input int unsigned frames, input logic expected,
                                           input string what);
    repeat (frames) begin
      wait_frames(1);
      expect_value(established, expected, what);
      expect_value(trip, 1'b0, {"trip: ", what});
    end
  endtask

  // A one-clock group exit clears the flag, and the settled ramp then lets the
  // field above the threshold set it again
  task automatic establish_after_leave(input string what);
    leave_group = 1'b1;
    clocks(1);
    leave_group  = 1'b0;
    ramp_settled = 1'b1;
    cav_level    = above();
    wait_frames(2);
    expect_value(established, 1'b1, what);
  endtask

  // A genuine collapse once the flag is set, and a clean re-arm after it
  task automatic collapse_trips(input string what);
    cav_level = below();
    wait_frames(frames_needed(bank.collapse_frames) + 1);
    expect_value(trip, 1'b1, what);
    expect_value(first_cause == CAUSE_COLLAPSE, 1'b1, {"cause: ", what});
    rearm_clean();
    cav_level = above();
    wait_frames(2);
  endtask

  // Leaving at a flat top with the field held. Leaving clears the flag over a
  // frame above the threshold in its clock, and the flag waits for a frame above
  // whose own clock shows the ramp settled.
  task automatic leave_case(input bit group_leave);
    bank.collapse_frames = 16'($urandom_range(0, 3));
    establish_after_leave("established before the change");
    if (!group_leave) begin
      pulse.pulsed = 1'b1;
      clocks(1);
      expect_value(established, 1'b0, "established in the first pulsed clock");
      wait_frames(3);
      expect_value(established, 1'b0, "established in pulsed operation with the field up");
    end

    // The ramp climbs with the field held above
    ramp_settled = 1'b0;
    at_cav_strobe();
    expect_value(cav_valid && cav_amp > bank.collapse_threshold, 1'b1, "frame above in the change clock");
    leave_now(group_leave);
    expect_value(established, 1'b0, "established after the first CW clock");
    expect_established_frames($urandom_range(3, 12), 1'b0, "established while the ramp climbs");

    // A re-arm while not tripped leaves the wait as it is
    pulse_rearm();
    expect_established_frames(2, 1'b0, "established after a re-arm while not tripped");

    // Settled only outside the clocks of the cavity strobes, then only in one
    repeat ($urandom_range(2, 5)) begin
      at_cav_strobe();
      ramp_settled = 1'b0;
      after_edge();
      ramp_settled = 1'b1;
    end
    at_cav_strobe();
    ramp_settled = 1'b0;
    expect_value(established, 1'b0, "established with the ramp settled between strobes");
    after_edge();
    ramp_settled = 1'b0;
    at_cav_strobe();
    ramp_settled = 1'b1;
    after_edge();
    ramp_settled = $urandom_range(1);
    expect_value(established, 1'b1, "established by the frame with the ramp settled");
    collapse_trips("collapse after the ramp settled");

    // A settled frame above in the change clock is overridden, and the next one sets the flag
    if (!group_leave) begin
      pulse.pulsed = 1'b1;
      wait_frames(2);
    end
    ramp_settled = 1'b1;
    at_cav_strobe();
    leave_now(group_leave);
    expect_value(established, 1'b0, "established after a settled frame in the change clock");
    wait_frames(1);
    expect_value(established, 1'b1, "established by the next settled frame");

    // Leaving during a fill leaves an empty cavity untripped, settled or not
    cav_level    = below();
    ramp_settled = $urandom_range(1);
    if (!group_leave) begin
      pulse.pulsed = 1'b1;
      wait_frames(1);
      pulse.pulsed = 1'b0;
    end else begin
      leave_group = 1'b1;
      clocks(1);
      leave_group = 1'b0;
    end
    wait_frames(6);
    expect_value(trip, 1'b0, "trip on a CW start from an empty cavity");
    ramp_settled = 1'b1;
    cav_level    = above();
    wait_frames(2);
    expect_value(established, 1'b1, "established after the fill");
  endtask

  // CW takes over a decay still above the threshold while its ramp climbs. The
  // field falls through the threshold for longer than a collapse run, overshoots
  // and falls back, with no trip, and the flag is set once the ramp settles.
  task automatic decay_after_leave_case(input logic [15:0] frames, input bit group_leave);
    int unsigned needed;
    needed               = frames_needed(frames);
    bank.collapse_frames = frames;
    ramp_settled         = 1'b0;
    add_frames(2, 1'b1, 1'b0, 1);
    add_frames(3, 1'b1, 1'b1, 1);
    add_frames(3, 1'b1, 1'b0, 1);
    run_script($urandom_range(1));
    pulse.playing = 1'b1;
    clocks($urandom_range(FRAME_CLOCKS - 1));
    leave_now(group_leave);
    pulse = '0;
    expect_established_frames($urandom_range(1, 3), 1'b0, "established on the decay above the threshold");
    cav_level = below();
    expect_established_frames(needed + $urandom_range(2, 6), 1'b0, "established as the decay falls through");
    cav_level = above();
    expect_established_frames($urandom_range(1, 4), 1'b0, "established on the overshoot");
    cav_level = below();
    expect_established_frames(needed + $urandom_range(2, 6), 1'b0, "established as the field falls back");
    cav_level = above();
    expect_established_frames(2, 1'b0, "established as the ramp brings the field up");
    ramp_settled = 1'b1;
    wait_frames(1);
    expect_value(established, 1'b1, "established once the ramp settles");
    expect_value(trip, 1'b0, "trip on a decay taken over by CW");
    collapse_trips("collapse after the flag was set on leaving");
  endtask

  // A CW re-arm with the field above sets the flag at once, settled or not, and
  // a collapse then trips the channel. A re-arm after leaving ends the wait, so
  // it does the same.
  task automatic rearm_above_case(input bit after_leave);
    bank.collapse_frames = 16'd2;
    establish_after_leave("established before the re-arm case");
    if (after_leave) begin
      pulse.pulsed = 1'b1;
      wait_frames(2);
      leave_now(1'b0);
    end
    ramp_settled = 1'b0;
    interlock_set(1'b0);
    clocks(4);
    expect_value(trip, 1'b1, "interlock trip with the field above");
    interlock_set(1'b1);
    clocks(3);
    rearm_expect(1'b0, "trip after a re-arm with the field above");
    wait_frames(2);
    expect_value(established, 1'b1, "established after a re-arm with the field above");
    collapse_trips("collapse after a re-arm with the field above");
  endtask

  // A re-arm in the clock that leaves pulsed operation does not end the wait
  task automatic rearm_at_leave_case();
    bank.collapse_frames = 16'd1;
    cav_level    = above();
    ramp_settled = 1'b0;
    pulse.pulsed = 1'b1;
    wait_frames(2);
    interlock_set(1'b0);
    clocks(4);
    expect_value(trip, 1'b1, "interlock trip in pulsed operation");
    interlock_set(1'b1);
    clocks(3);
    rearm        = 1'b1;
    pulse.pulsed = 1'b0;
    after_edge();
    rearm = 1'b0;
    expect_value(trip, 1'b0, "trip after a re-arm in the clock of leaving");
    expect_established_frames($urandom_range(3, 6), 1'b0, "established after a re-arm at leaving");
    ramp_settled = 1'b1;
    wait_frames(1);
    expect_value(established, 1'b1, "established once the ramp settles after a re-arm at leaving");
  endtask

  // Flags of random segments, with pulsed operation changing at any clock,
  // pulses stopped in any clock of a frame and idle flags ignored
  task automatic random_pulses(input int unsigned frames);
    int unsigned left;
    left = 0;
    @(posedge clk iff clock_q % FRAME_CLOCKS == 0);
    #(PERIOD / 4);
    for (int unsigned frame = 0; frame < frames; frame++) begin
      if ($urandom_range(39) == 0) begin
        pulse.pulsed = !pulse.pulsed;
      end
      if (left == 0) begin
        pulse.playing = pulse.pulsed && ($urandom_range(2) != 0);
        left          = $urandom_range(1, 8);
      end
      pulse.collapse = $urandom_range(1);
      left--;
      for (int unsigned clock = 0; clock < FRAME_CLOCKS; clock++) begin
        if (pulse.playing && $urandom_range(60) == 0) begin
          pulse.playing = 1'b0;
          left          = $urandom_range(1, 8);
        end
        leave_group = ($urandom_range(150) == 0);
        clocks(1);
      end
    end
    pulse       = '0;
    leave_group = 1'b0;
  endtask

  // RANDOM TRAFFIC
  function automatic logic [AMP_W-1:0] near(input logic [AMP_W-1:0] threshold);
    logic [AMP_W-1:0] level;
    case ($urandom_range(
      9
    ))
      0, 1: level = threshold - AMP_W'(1);
      2: level = threshold;
      3, 4: level = threshold + AMP_W'(1);
      5: level = AMP_W'($urandom_range(threshold));
      default: level = threshold + AMP_W'($urandom_range(3000));
    endcase
    return level;
  endfunction

  task automatic random_levels(input int unsigned frames);
    int unsigned left;
    left = 0;
    for (int unsigned frame = 0; frame < frames; frame++) begin
      if (left == 0) begin
        cav_level = near(bank.collapse_threshold);
        fwd_level = ($urandom_range(3) == 0) ? near(bank.fwd_threshold) :
          AMP_W'($urandom_range(bank.fwd_threshold));
        left = $urandom_range(1, 6);
      end
      left--;
      wait_frames(1);
    end
  endtask

  task automatic random_interlock(input int unsigned frames);
    int unsigned spent;
    spent = 0;
    while (spent < frames * FRAME_CLOCKS) begin
      int unsigned gap;
      gap = $urandom_range(20, 400);
      clocks(gap);
      interlock_set(1'b0);
      clocks($urandom_range(0, 8));
      interlock_set(1'b1);
      spent += gap + 10;
    end
  endtask

  task automatic random_rearm(input int unsigned frames);
    for (int unsigned clock = 0; clock < frames * FRAME_CLOCKS; clock++) begin
      @(posedge clk);
      rearm <= ($urandom_range(40) == 0);
    end
    @(posedge clk);
    rearm <= 1'b0;
  endtask

  // Leader levels with the re-arm block, and follower events
  task automatic random_group(input int unsigned frames);
    int unsigned spent;
    spent = 0;
    while (spent < frames * FRAME_CLOCKS) begin
      int unsigned gap;
      int unsigned length;
      gap = $urandom_range(40, 600);
      clocks(gap);
      if ($urandom_range(1) == 0) begin
        length      = $urandom_range(1, 80);
        group       = 1'b1;
        rearm_block = 1'b1;
        clocks(length);
        group       = 1'b0;
        rearm_block = 1'b0;
      end else begin
        length = 1;
        group  = 1'b1;
        clocks(1);
        group = 1'b0;
      end
      spent += gap + length;
    end
  endtask

  task automatic random_bank(input int unsigned frames);
    for (int unsigned slot = 0; slot < frames / 4; slot++) begin
      @(posedge clk iff timing.slot_last);
      if ($urandom_range(7) == 0) begin
        bank.collapse_threshold <= AMP_W'($urandom_range(500, 1500));
        bank.fwd_threshold      <= AMP_W'($urandom_range(4000, 6000));
        bank.collapse_frames    <= 16'($urandom_range(0, 4));
        bank.fwd_frames         <= 16'($urandom_range(0, 4));
      end
    end
  endtask

  // The settled ramp as a level that changes in any clock
  task automatic random_settled(input int unsigned frames);
    for (int unsigned clock = 0; clock < frames * FRAME_CLOCKS; clock++) begin
      if ($urandom_range(15) == 0) begin
        ramp_settled = !ramp_settled;
      end
      clocks(1);
    end
  endtask

  task automatic random_traffic(input int unsigned frames);
    fork
      random_levels(frames);
      random_settled(frames);
      random_interlock(frames);
      random_rearm(frames);
      random_group(frames);
      random_bank(frames);
      random_pulses(frames);
    join
  endtask

  // Reset in traffic
  task automatic reset_in_traffic();
    fork
      random_traffic(400);
      begin
        clocks($urandom_range(200, 1200));
        #(PERIOD * real'($urandom_range(100, 900)) / 1000.0);
        rst_n = 1'b0;
        clocks(3);
        expect_value(trip, 1'b0, "trip in reset");
        @(posedge clk);
        rst_n <= 1'b1;
      end
    join
  endtask

  // MAIN SEQUENCE
  initial begin
    rst_n        = 1'b0;
    interlock_n  = 1'b1;
    rearm        = 1'b0;
    group        = 1'b0;
    rearm_block  = 1'b0;
    pulse        = '0;
    leave_group  = 1'b0;
    ramp_settled = 1'b0;
    streams_on   = 1'b0;
    cav_level    = '0;
    fwd_level    = '0;
    quiet_bank();
    clocks(3);
    @(posedge clk);
    rst_n <= 1'b1;

    // Nothing tripped after reset
    clocks(10);
    expect_value(trip, 1'b0, "trip after reset");
    streams_on = 1'b1;
    wait_frames(4);
    expect_value(trip, 1'b0, "trip after reset with streams");

    repeat (40) begin
      interlock_latency_case();
    end
    repeat (10) begin
      interlock_glitch_case();
    end

    bank.collapse_threshold = AMP_W'(1000);
    zero_threshold_case();
    for (int unsigned frames = 0; frames <= 4; frames++) begin
      collapse_case(16'(frames));
    end
    collapse_case(16'd9);

    bank.fwd_threshold = AMP_W'(5000);
    for (int unsigned frames = 0; frames <= 4; frames++) begin
      forward_case(16'(frames));
    end

    repeat (5) begin
      group_level_case();
      group_event_case();
      group_added_case();
      group_with_forward_case();
      group_with_collapse_case();
    end

    bank.collapse_threshold = AMP_W'(1000);
    for (int unsigned frames = 0; frames <= 4; frames++) begin
      never_fills_case(16'(frames));
      normal_decay_case(16'(frames));
    end
    for (int unsigned frames = 2; frames <= 5; frames++) begin
      for (int unsigned low = 1; low < frames; low++) begin
        late_collapse_case(16'(frames), low);
      end
      recovery_case(16'(frames));
      change_ends_run_case(16'(frames));
      trip_ends_run_case(16'(frames));
    end
    repeat (3) begin
      for (int unsigned kind = 0; kind < 4; kind++) begin
        alignment_case(kind);
      end
    end
    repeat (3) begin
      leave_case(1'b0);
      leave_case(1'b1);
    end
    for (int unsigned frames = 0; frames <= 4; frames++) begin
      decay_after_leave_case(16'(frames), frames % 2 == 1);
    end
    repeat (2) begin
      rearm_above_case(1'b0);
      rearm_above_case(1'b1);
      rearm_at_leave_case();
    end

    random_traffic(RANDOM_FRAMES / 2);
    repeat (3) begin
      reset_in_traffic();
    end
    rearm_clean();
    random_traffic(RANDOM_FRAMES / 2);
    clocks(20);

    $display("trips by source (interlock, collapse, forward, group): %0d %0d %0d %0d",
             count_trip[0], count_trip[1], count_trip[2], count_trip[3]);
    $display("first causes (interlock, collapse, forward, group): %0d %0d %0d %0d",
             count_first[0], count_first[1], count_first[2], count_first[3]);
    $display("causes added while tripped: %0d, of them group: %0d", count_added,
             count_group_added);
    $display("group trip events: %0d, with another source: %0d", count_group_events,
             count_group_shared);
    $display("re-arms refused (interlock, forward, group): %0d %0d %0d", count_refused_interlock,
             count_refused_forward, count_refused_group);
    $display("re-arms blocked while not tripped: %0d", count_rearm_group_idle);
    $display("re-arms after collapse: %0d, new trips at re-arm: %0d", count_rearm_after_collapse,
             count_retrip);
    $display("latency cases (interlock, frame): %0d %0d, DAC zero checks: %0d",
             count_interlock_latency, count_frame_latency, count_zero_checks);
    $display("pulsed collapse trips: %0d, completed in an unflagged frame: %0d",
             count_pulsed_trips, count_unflagged_done);
    $display("pulsed frames flagged: %0d, low outside a run: %0d, runs ended by a change: %0d",
             count_flagged_frames, count_decay_frames, count_runs_changed);
    $display("established cleared on leaving pulsed operation or a group: %0d", count_leave_clears);
    $display("established after leaving: held on frames above %0d, set with the ramp settled %0d",
             count_wait_held, count_settled_sets);
    $display("established waits ended by a re-arm: %0d, re-arms in the clock of leaving: %0d",
             count_wait_rearms, count_rearm_leaving);

    if (count_trip[0] < 50 || count_trip[1] < 10 || count_trip[2] < 10) begin
      fail("too few trips from some source");
    end
    if (count_first[1] < 10 || count_first[2] < 10 || count_added < 10) begin
      fail("too few first causes or added causes");
    end
    if (count_refused_interlock < 5 || count_refused_forward < 5 ||
        count_rearm_after_collapse < 5) begin
      fail("too few re-arm cases");
    end
    if (count_trip[3] < 20 || count_first[3] < 10 || count_group_added < 5 ||
        count_group_shared < 3 || count_refused_group < 5 || count_rearm_group_idle < 1) begin
      fail("too few group cases");
    end
    if (count_pulsed_trips < 30 || count_unflagged_done < 10 || count_decay_frames < 100 ||
        count_runs_changed < 5 || count_leave_clears < 10 || count_wait_held < 50 ||
        count_settled_sets < 20 || count_wait_rearms < 5 || count_rearm_leaving < 2) begin
      fail("too few pulsed cases");
    end
    if (failures != 0) begin
      $fatal(1, "%0d failures", failures);
    end
    $display("TEST PASSED");
    $finish;
  end

  // WATCHDOG
  int unsigned watchdog;

  initial watchdog = 0;

  always @(posedge clk) begin
    watchdog <= watchdog + 1;
    if (watchdog > WATCHDOG_CLOCKS) begin
      $fatal(1, "watchdog: no result after %0d clocks", watchdog);
    end
  end

endmodule
