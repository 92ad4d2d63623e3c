// Capture runs with triggers, trips, pulse triggers, re-arms, reads, source changes and resets, word by word
module tb_ub_capture;
  import ub_pkg::*;

  localparam int unsigned ADDR_W = 6;
  localparam int unsigned DEPTH = 2 ** ADDR_W;
  localparam int unsigned NUM_RUNS = 60;
  localparam int unsigned NUM_CHANGE_ROUNDS = 40;
  localparam int unsigned WATCHDOG_CLOCKS = 400000;
  localparam int unsigned OFFER_GAP = 4;  // closest offered frames that are both taken
  localparam int NEVER = 32'h3fff_ffff;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  capture_source_e              source;
  logic            [       3:0] decim_log2;
  logic            [ADDR_W-1:0] post_count;
  iq_t                          cav_iq;
  logic                         cav_valid;
  iq_t                          fwd_iq;
  logic                         fwd_valid;
  iq_t                          drive_iq;
  logic                         drive_valid;
  iq_t                          sum_iq;
  logic                         sum_valid;
  logic                         trip_event;
  logic                         trigger;
  logic                         pulse_trigger;
  logic                         rearm;
  logic                         read_req;
  logic            [ADDR_W-1:0] read_addr;
  logic            [      31:0] read_data;
  logic                         frozen;
  logic                         frozen_event;
  logic                         replaced;
  logic            [ADDR_W-1:0] pointer;

  always #5 clk = ~clk;

  ub_capture #(
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .source_i      (source),
      .decim_log2_i  (decim_log2),
      .post_count_i  (post_count),
      .cav_iq_i      (cav_iq),
      .cav_valid_i   (cav_valid),
      .fwd_iq_i      (fwd_iq),
      .fwd_valid_i   (fwd_valid),
      .drive_iq_i    (drive_iq),
      .drive_valid_i (drive_valid),
      .sum_iq_i      (sum_iq),
      .sum_valid_i   (sum_valid),
      .trip_event_i  (trip_event),
      .trigger_i     (trigger),
      .pulse_trigger_i(pulse_trigger),
      .rearm_i       (rearm),
      .read_req_i    (read_req),
      .read_addr_i   (read_addr),
      .read_data_o   (read_data),
      .frozen_o      (frozen),
      .frozen_event_o(frozen_event),
      .replaced_o    (replaced),
      .pointer_o     (pointer)
  );

`include "ub_unit_check.svh"

  // COUNTERS
  int unsigned freezes = 0;
  int unsigned change_freezes = 0;
  int unsigned words_checked = 0;
  int unsigned busy_reads = 0;
  int unsigned live_reads_checked = 0;
  int unsigned skipped_at_gap[OFFER_GAP];
  int unsigned taken_across_sources = 0;
  int unsigned skipped_while_counting = 0;
  int unsigned skipped_under_decimation = 0;
  int unsigned skipped_after_drop = 0;
  int unsigned dropped_offers = 0;
  int unsigned taken_after_frozen_frame = 0;
  int unsigned taken_after_skipped_frame = 0;
  int unsigned sum_freezes = 0;
  int unsigned pulse_freezes = 0;
  int unsigned replaced_counts = 0;  // trips that restarted a pulse count
  int unsigned replaced_freezes = 0;  // trips that re-armed a pulse freeze
  int unsigned rearms_in_trip_clock = 0;  // on a pulse count or freeze, no replacement
  int unsigned trips_ignored = 0;  // trips on counts and freezes of other triggers

  // SOURCES
  // Each stream presents one word per frame at its own phase, counted from
  // the clock after reset. The words carry a running number, so every stored
  // word names its frame. The sum follows the cavity and forward words by a
  // clock, as the vector-sum register presents it. A drive phase change can
  // put two drive words in one frame, so the drive stream numbers its own words.
  localparam int unsigned SUM_PHASE = 1;

  int unsigned phase = 0;
  int unsigned drive_phase = 2;
  logic        streams_on = 1'b1;
  int unsigned frame_number = 0;
  int unsigned drive_number = 0;

  function automatic iq_t frame_word(input int unsigned stream, input int unsigned number);
    iq_t word;
    word.i = {number[15:0], 2'b01};
    word.q = {stream[1:0], number[13:0], 2'b10};
    return word;
  endfunction

  function automatic logic [31:0] stored(input iq_t word);
    return {word.q[IQ_W-1-:16], word.i[IQ_W-1-:16]};
  endfunction

  // Drive the streams on the falling edge, so the design samples them on the next rising edge.
  always @(negedge clk) begin
    if (!rst_n) begin
      phase = 0;
      cav_valid   <= 1'b0;
      fwd_valid   <= 1'b0;
      sum_valid   <= 1'b0;
      drive_valid <= 1'b0;
    end else begin
      cav_valid   <= streams_on && phase == 0;
      fwd_valid   <= streams_on && phase == 0;
      sum_valid   <= streams_on && phase == SUM_PHASE;
      drive_valid <= streams_on && phase == drive_phase;
      if (phase == 0) begin
        frame_number++;
        cav_iq <= frame_word(0, frame_number);
        fwd_iq <= frame_word(1, frame_number);
      end
      if (phase == SUM_PHASE) begin
        sum_iq <= frame_word(3, frame_number);
      end
      if (phase == drive_phase) begin
        drive_number++;
        drive_iq <= frame_word(2, drive_number);
      end
      phase = (phase + 1) % FRAME_CLOCKS;
    end
  end

  // EXPECTED WORDS
  // The model runs on the rising edge from the inputs of the clock that the
  // edge ends. Clock n is the clock that ends at edge n. The words the buffer
  // keeps are held in write order since the last reset or re-arm.
  logic        [31:0] kept                [$];
  int                 edge_index = 0;
  int unsigned        since_offer = OFFER_GAP;
  int unsigned        since_presented = OFFER_GAP;
  typedef enum {
    PRESENTED_OFFERED,
    PRESENTED_SKIPPED,
    PRESENTED_FROZEN
  } presented_e;
  presented_e         previous_kind = PRESENTED_OFFERED;
  int                 previous_stream = -1;
  logic               previous_dropped = 1'b0;
  int unsigned        skip = 0;
  logic               counting = 1'b0;
  logic               model_pulse = 1'b0;  // the count or freeze belongs to a pulse trigger
  int unsigned        count_target = 0;
  int unsigned        after_trigger = 0;
  logic               model_frozen = 1'b0;

  // Freeze and pointer expectations, by clock number
  int                 frozen_from_earliest = NEVER;
  int                 frozen_from_latest = NEVER;
  int                 freeze_frame_clock = NEVER;
  int                 last_read_clock = -NEVER;
  logic [ADDR_W-1:0]  held_pointer = '0;
  logic [ADDR_W-1:0]  frozen_pointer = '0;
  logic               held_pointer_known = 1'b1;
  logic               frozen_pointer_known = 1'b1;

  // RAM contents by address, with the clock of the frame that wrote each word
  logic        [31:0] ram_word  [DEPTH];
  int                 ram_clock [DEPTH];
  logic               ram_known [DEPTH];
  int                 last_write_clock = -NEVER;
  int unsigned        last_write_address = 0;

  initial begin
    for (int unsigned address = 0; address < DEPTH; address++) begin
      ram_known[address] = 1'b0;
      ram_clock[address] = -NEVER;
    end
  end

  function automatic logic source_valid_now();
    unique case (source)
      CAPTURE_CAVITY: return cav_valid;
      CAPTURE_FORWARD: return fwd_valid;
      CAPTURE_DRIVE: return drive_valid;
      CAPTURE_SUM: return sum_valid;
      default: return 1'b0;
    endcase
  endfunction

  function automatic iq_t source_word_now();
    unique case (source)
      CAPTURE_FORWARD: return fwd_iq;
      CAPTURE_DRIVE: return drive_iq;
      CAPTURE_SUM: return sum_iq;
      default: return cav_iq;
    endcase
  endfunction

  // A word written within two clocks of a re-arm or reset may be written or
  // dropped, so the model forgets it.
  task automatic forget_recent_write(input int now);
    if (last_write_clock >= now - 2) begin
      ram_known[last_write_address] = 1'b0;
    end
  endtask

  task automatic freeze_model(input int frame_clock, input logic at_trigger);
    model_frozen = 1'b1;
    counting = 1'b0;
    frozen_pointer = ADDR_W'(kept.size() - 1);
    frozen_pointer_known = kept.size() != 0;
    if (at_trigger) begin
      frozen_from_earliest = frame_clock + 1;
      frozen_from_latest   = frame_clock + 1;
      freeze_frame_clock   = NEVER;
    end else begin
      frozen_from_earliest = frame_clock + 2;
      frozen_from_latest   = frame_clock + 3;
      freeze_frame_clock   = frame_clock;
    end
  endtask

  // Drops the kept words, the count or freeze, and a word written too near to trust
  task automatic release_model(input int now);
    forget_recent_write(now);
    kept.delete();
    skip                 = 0;
    counting             = 1'b0;
    model_pulse          = 1'b0;
    after_trigger        = 0;
    model_frozen         = 1'b0;
    frozen_from_earliest = NEVER;
    frozen_from_latest   = NEVER;
    freeze_frame_clock   = NEVER;
  endtask

  always @(posedge clk) begin
    int  now;
    int  gap;
    logic frozen_before;
    logic rearm_now;
    logic pulse_trip;

    edge_index++;
    now = edge_index;
    if (!rst_n) begin
      release_model(now);
      since_offer        = OFFER_GAP;
      since_presented    = OFFER_GAP;
      previous_kind      = PRESENTED_OFFERED;
      previous_stream    = -1;
      previous_dropped   = 1'b0;
      held_pointer       = '0;
      held_pointer_known = 1'b1;
    end else begin
      // Outputs of this clock
      if (frozen && now < frozen_from_earliest) begin
        check(1'b0, $sformatf("frozen in clock %0d, expected no earlier than %0d", now,
                              frozen_from_earliest));
      end
      if (!frozen && now >= frozen_from_latest) begin
        check(1'b0, $sformatf("not frozen in clock %0d, expected from %0d", now, frozen_from_latest));
      end
      if (frozen && frozen_pointer_known) begin
        check(pointer == frozen_pointer, $sformatf(
              "frozen pointer %0d in clock %0d, expected %0d", pointer, now, frozen_pointer));
      end
      if (!frozen && held_pointer_known) begin
        check(pointer == held_pointer, $sformatf(
              "pointer %0d before the freeze in clock %0d, expected %0d", pointer, now, held_pointer));
      end

      if (read_req) begin
        last_read_clock = now;
      end

      // A trip on a pulse count or freeze takes it over, unless a re-arm in
      // the same clock has released it. The buffer's own freeze output tells
      // a freeze from a count whose last word waits for its write edge.
      pulse_trip = trip_event && model_pulse && (counting || model_frozen);
      check(replaced == (pulse_trip && !rearm), $sformatf(
            "replaced %b in clock %0d, expected %b", replaced, now, pulse_trip && !rearm));
      rearm_now = rearm || (pulse_trip && frozen);
      if (pulse_trip) begin
        if (!frozen) begin
          counting             = 1'b0;
          model_frozen         = 1'b0;
          frozen_from_earliest = NEVER;
          frozen_from_latest   = NEVER;
          freeze_frame_clock   = NEVER;
        end
        if (rearm) begin
          rearms_in_trip_clock++;
        end else if (frozen) begin
          replaced_freezes++;
        end else begin
          replaced_counts++;
        end
      end else if (trip_event && (counting || model_frozen)) begin
        trips_ignored++;
      end

      // Re-arm, then trigger, then the frame of this clock
      frozen_before = model_frozen;
      if (rearm_now) begin
        if (model_frozen) begin
          held_pointer       = frozen_pointer;
          held_pointer_known = frozen_pointer_known;
        end
        release_model(now);
      end

      if ((trigger || trip_event || pulse_trigger) && !counting && !model_frozen) begin
        counting      = 1'b1;
        model_pulse   = !(trigger || trip_event);
        count_target  = post_count;
        after_trigger = 0;
        if (count_target == 0) begin
          freeze_model(now, 1'b1);
        end
      end

      // A frame of the chosen source that comes less than 4 clocks after the
      // previous offered frame is skipped and starts no new gap. Any other
      // frame is offered unless the buffer was frozen in its clock. An offered
      // frame in a re-arm clock, or in the clock of a trigger that freezes at
      // once, is dropped but still starts a gap.
      if (source_valid_now()) begin
        gap = since_offer;
        if (gap < OFFER_GAP) begin
          skipped_at_gap[gap]++;
          if (counting) skipped_while_counting++;
          if (decim_log2 != 0) skipped_under_decimation++;
          if (previous_dropped) skipped_after_drop++;
        end else if (!frozen_before) begin
          if (since_presented < OFFER_GAP && previous_kind == PRESENTED_SKIPPED) begin
            taken_after_skipped_frame++;
          end
          if (since_presented < OFFER_GAP && previous_kind == PRESENTED_FROZEN) begin
            taken_after_frozen_frame++;
          end
          if (gap == OFFER_GAP && previous_stream >= 0 && previous_stream != int'(source)) begin
            taken_across_sources++;
          end
          previous_stream  = int'(source);
          previous_dropped = rearm_now || model_frozen;
          since_offer      = 0;
          if (previous_dropped) begin
            dropped_offers++;
          end else if (skip == 0) begin
            last_write_address = kept.size() % DEPTH;
            last_write_clock = now;
            ram_word[last_write_address]  = stored(source_word_now());
            ram_clock[last_write_address] = now;
            ram_known[last_write_address] = 1'b1;
            kept.push_back(stored(source_word_now()));
            skip = (1 << decim_log2) - 1;
            if (counting) begin
              after_trigger++;
              if (after_trigger == count_target) begin
                freeze_model(now, 1'b0);
              end
            end
          end else begin
            skip--;
          end
        end
        since_presented = 0;
        previous_kind = (gap < OFFER_GAP) ? PRESENTED_SKIPPED :
            frozen_before ? PRESENTED_FROZEN : PRESENTED_OFFERED;
      end
      if (since_offer < OFFER_GAP) begin
        since_offer++;
      end
      if (since_presented < OFFER_GAP) begin
        since_presented++;
      end

      // With no window read in the frame clock or the next, the last word is
      // written in the next clock, and the freeze is seen one clock later.
      if (freeze_frame_clock != NEVER && now == freeze_frame_clock + 1 &&
          last_read_clock < freeze_frame_clock) begin
        frozen_from_latest = freeze_frame_clock + 2;
      end
    end
  end

  // HOST SIDE
  task automatic idle(input int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  // One window read as the register file issues it: the request for a clock,
  // the data in the clock two after, and no new request for three clocks.
  task automatic window_read(input logic [ADDR_W-1:0] addr, output logic [31:0] data);
    @(negedge clk);
    read_req  = 1'b1;
    read_addr = addr;
    @(negedge clk);
    read_req  = 1'b0;
    read_addr = $urandom();
    @(negedge clk);
    data = read_data;
    @(negedge clk);
  endtask

  task automatic pulse(ref logic signal);
    @(negedge clk);
    signal = 1'b1;
    @(negedge clk);
    signal = 1'b0;
  endtask

  // Wait for the clock in which a trigger can be placed clear of any write.
  task automatic wait_clear_phase();
    int unsigned source_phase;
    unique case (source)
      CAPTURE_DRIVE: source_phase = drive_phase;
      CAPTURE_SUM: source_phase = SUM_PHASE;
      default: source_phase = 0;
    endcase
    do @(negedge clk); while (phase != (source_phase + 2) % FRAME_CLOCKS);
  endtask

  // Host, trip and pulse triggers and the host re-arm, together in one clock. No window read
  // is near, so every word is written in the clock after its frame. A frame in the command
  // clock is then written after it, so it counts, and a count of 0 leaves it out.
  task automatic command(input logic host, input logic trip, input logic pulse_start,
                         input logic host_rearm);
    wait_clear_phase();
    idle($urandom_range(0, FRAME_CLOCKS - 1));
    trigger       = host;
    trip_event    = trip;
    pulse_trigger = pulse_start;
    rearm         = host_rearm;
    @(negedge clk);
    trigger       = 1'b0;
    trip_event    = 1'b0;
    pulse_trigger = 1'b0;
    rearm         = 1'b0;
  endtask

  // Waits up to 100000 clocks for the freeze, then one clock more
  task automatic wait_frozen(output int unsigned waited);
    waited = 0;
    while (!frozen && waited < 100000) begin
      @(negedge clk);
      waited++;
    end
    @(negedge clk);
  endtask

  // A re-arm at any phase drops the frame of its own clock.
  task automatic rearm_buffer();
    command(1'b0, 1'b0, 1'b0, 1'b1);
  endtask

  // Newest first, back over the ring or the words since the re-arm.
  task automatic check_ring(input logic with_changes);
    logic [31:0] data;
    int unsigned written;
    logic [ADDR_W-1:0] expected_pointer;

    written = kept.size();
    expected_pointer = ADDR_W'(written - 1);
    check(pointer == expected_pointer, $sformatf(
          "pointer %0d, expected %0d after %0d words", pointer, expected_pointer, written));

    for (int unsigned back = 0; back < DEPTH && back < written; back++) begin
      if (with_changes && $urandom_range(0, 1) == 1) begin
        source      = capture_source_e'($urandom_range(0, 3));
        drive_phase = $urandom_range(1, 3);
      end
      window_read(pointer - ADDR_W'(back), data);
      check(data == kept[written-1-back], $sformatf(
            "word %0d back from the pointer: %h, expected %h", back, data, kept[written-1-back]));
      words_checked++;
    end
    check(frozen, "buffer thawed during the read-back");
  endtask

  // Trigger in a clock clear of writes, then wait for the freeze and read the whole ring back.
  task automatic trigger_and_check(input logic by_trip);
    int unsigned waited;
    command(!by_trip, by_trip, 1'b0, 1'b0);
    wait_frozen(waited);
    check(frozen, $sformatf("no freeze after %0d clocks with post count %0d", waited, post_count));
    check(after_trigger == post_count, $sformatf(
          "%0d words after the trigger, post count %0d", after_trigger, post_count));
    freezes++;
    if (source == CAPTURE_SUM) begin
      sum_freezes++;
    end
    check_ring(1'b0);
  endtask

  // PULSE TRIGGERS
  task automatic wait_freeze(input string what);
    int unsigned waited;
    wait_frozen(waited);
    check(frozen && model_frozen, $sformatf("%s: no freeze after %0d clocks", what, waited));
    check(after_trigger == count_target, $sformatf("%s: %0d words after the trigger, post count %0d",
                                                   what, after_trigger, count_target));
  endtask

  task automatic pulse_setup(input int unsigned pulse_post);
    source      = capture_source_e'($urandom_range(0, 3));
    decim_log2  = 4'($urandom_range(0, 1));
    drive_phase = $urandom_range(1, 3);
    post_count  = ADDR_W'(pulse_post);
    rearm_buffer();
    idle($urandom_range(4, 3 * DEPTH) * FRAME_CLOCKS);
  endtask

  // A pulse freeze holds the whole pulse against host triggers, and a trip
  // then re-arms the buffer and freezes on its own count.
  task automatic pulse_freeze_then_trip(input int unsigned pulse_post, input int unsigned trip_post);
    pulse_setup(pulse_post);
    command(1'b0, 1'b0, 1'b1, 1'b0);
    wait_freeze("pulse count");
    check(model_pulse, "pulse freeze not taken as a pulse freeze");
    pulse_freezes++;
    check_ring(1'b0);
    command(1'b1, 1'b0, 1'b0, 1'b0);
    command(1'b0, 1'b0, 1'b1, 1'b0);
    idle(12 * FRAME_CLOCKS);
    check(frozen, "host or pulse trigger thawed a pulse freeze");
    post_count = ADDR_W'(trip_post);
    command(1'b0, 1'b1, 1'b0, 1'b0);
    wait_freeze("trip count after a pulse freeze");
    check(!model_pulse, "trip freeze taken as a pulse freeze");
    check_ring(1'b0);

    // A trip freeze holds against further trips and pulse triggers
    command(1'b0, 1'b1, 1'b1, 1'b0);
    idle(12 * FRAME_CLOCKS);
    check(frozen && pointer == ADDR_W'(kept.size() - 1), "trip or pulse trigger moved a trip freeze");
  endtask

  // A trip during a pulse count restarts the count with its own post count
  task automatic trip_during_pulse_count(input int unsigned pulse_post, input int unsigned trip_post);
    pulse_setup(pulse_post);
    command(1'b0, 1'b0, 1'b1, 1'b0);
    idle($urandom_range(1, pulse_post - 1) * (FRAME_CLOCKS << decim_log2));
    post_count = ADDR_W'(trip_post);
    command(1'b0, 1'b1, 1'b0, 1'b0);
    wait_freeze("trip count during a pulse count");
    check_ring(1'b0);
  endtask

  // A trip in the clock of the write that would freeze the pulse count
  task automatic trip_at_pulse_count_end(input int unsigned pulse_post, input int unsigned trip_post);
    pulse_setup(pulse_post);
    command(1'b0, 1'b0, 1'b1, 1'b0);
    wait (model_frozen);
    @(negedge clk);
    post_count = ADDR_W'(trip_post);
    trip_event = 1'b1;
    @(negedge clk);
    trip_event = 1'b0;
    wait_freeze("trip count at the end of a pulse count");
    check_ring(1'b0);
  endtask

  // A pulse record of at least the given post count, left frozen or still counting
  task automatic start_pulse_record(input int unsigned shortest, input logic on_freeze);
    pulse_setup($urandom_range(shortest, 12));
    command(1'b0, 1'b0, 1'b1, 1'b0);
    if (on_freeze) begin
      wait_freeze("pulse count");
    end else begin
      idle(FRAME_CLOCKS << decim_log2);
    end
  endtask

  // A host re-arm in the trip clock releases the pulse record first
  task automatic rearm_with_trip_on_pulse(input logic on_freeze);
    start_pulse_record(2, on_freeze);
    post_count = ADDR_W'($urandom_range(0, 12));
    command(1'b0, 1'b1, 1'b0, 1'b1);
    wait_freeze("trip count after a re-arm in the trip clock");
    check_ring(1'b0);
  endtask

  // A host re-arm ends a pulse record, and a later trip starts an ordinary count.
  // The re-arm of a running count comes well before its last write, which a
  // re-arm in the same clock would not stop.
  task automatic rearm_then_trip(input logic on_freeze);
    start_pulse_record(4, on_freeze);
    command(1'b0, 1'b0, 1'b0, 1'b1);
    idle($urandom_range(1, 8) * FRAME_CLOCKS);
    post_count = ADDR_W'($urandom_range(0, 12));
    command(1'b0, 1'b1, 1'b0, 1'b0);
    wait_freeze("trip count after a re-armed pulse record");
    check_ring(1'b0);
  endtask

  // A pulse trigger in the clock of a host trigger or a trip gives their
  // count, which trips then leave alone
  task automatic pulse_with_other_trigger(input logic by_trip);
    pulse_setup($urandom_range(8, 20));
    command(!by_trip, by_trip, 1'b1, 1'b0);
    check(!model_pulse, "pulse trigger with another trigger taken as a pulse count");
    idle(2 * (FRAME_CLOCKS << decim_log2));
    command(1'b0, 1'b1, 1'b0, 1'b0);
    wait_freeze("count of a pulse trigger with another trigger");
    command(1'b0, 1'b1, 1'b0, 1'b0);
    idle(12 * FRAME_CLOCKS);
    check(frozen && pointer == ADDR_W'(kept.size() - 1), "trip moved a host or trip freeze");
    check_ring(1'b0);
  endtask

  // SOURCE CHANGES
  // Traffic runs one clock at a time from the falling edge: source and drive
  // phase changes at random, and window reads as often as the register file
  // can issue them. A read is checked where the model knows the word, which
  // was written at least one clock before the RAM can serve the read.
  int unsigned             since_request = OFFER_GAP;
  logic                    read_open = 1'b0;
  int                      read_clock;
  logic       [ADDR_W-1:0] read_address;
  logic       [      31:0] read_expected;
  int                      read_word_clock;
  logic                    read_checkable;

  task automatic change_sources();
    int unsigned pick;
    pick = $urandom_range(0, 15);
    if (pick < 6) begin
      source = capture_source_e'($urandom_range(0, 3));
    end
    if ($urandom_range(0, 7) == 0) begin
      drive_phase = $urandom_range(1, 3);
    end
  endtask

  task automatic traffic_clock(input logic allow_request);
    int now;

    @(negedge clk);
    read_req      = 1'b0;
    trigger       = 1'b0;
    pulse_trigger = 1'b0;
    trip_event    = 1'b0;
    rearm         = 1'b0;
    now        = edge_index + 1;

    if (read_open && now >= read_clock + 2) begin
      read_open = 1'b0;
      if (now == read_clock + 2 && read_checkable && ram_known[read_address] &&
          (ram_clock[read_address] == read_word_clock || ram_clock[read_address] > read_clock)) begin
        check(read_data == read_expected, $sformatf(
              "read of address %0d in clock %0d under traffic: %h, expected %h", read_address,
              read_clock, read_data, read_expected));
        live_reads_checked++;
      end
    end

    change_sources();
    if (since_request < OFFER_GAP) begin
      since_request++;
    end
    if (allow_request && since_request >= OFFER_GAP && $urandom_range(0, 1) == 1) begin
      read_req        = 1'b1;
      read_addr       = ADDR_W'($urandom());
      read_open       = 1'b1;
      read_clock      = now;
      read_address    = read_addr;
      read_expected   = ram_word[read_addr];
      read_word_clock = ram_clock[read_addr];
      read_checkable  = ram_known[read_addr] && ram_clock[read_addr] <= now - 3;
      since_request   = 0;
      busy_reads++;
    end else begin
      read_addr = ADDR_W'($urandom());
    end
  endtask

  // A trigger or re-arm goes in a clock with no window read in it or in the
  // clock before, so no word written near it is held back by a read.
  task automatic traffic_command(ref logic signal);
    do traffic_clock(1'b0); while (since_request < 2);
    signal = 1'b1;
  endtask

  // Re-arm in a clock in which the chosen source presents a frame, and change
  // to a stream whose next frame comes one to three clocks later.
  task automatic rearm_on_frame();
    do begin
      traffic_clock(1'b0);
      #1;
    end while (!(since_request >= 2 && source_valid_now()));
    rearm = 1'b1;
    @(negedge clk);
    rearm  = 1'b0;
    if (source == CAPTURE_DRIVE) begin
      source = ($urandom_range(0, 2) == 2) ? CAPTURE_SUM : capture_source_e'($urandom_range(0, 1));
    end else begin
      source = CAPTURE_DRIVE;
    end
  endtask

  task automatic close_read();
    while (read_open) begin
      traffic_clock(1'b0);
    end
    since_request = OFFER_GAP;
  endtask

  task automatic source_change_round(input int unsigned round);
    int unsigned lead;
    int unsigned waited;
    logic recounted;

    post_count = ADDR_W'($urandom_range(1, 24));
    if (round % 4 == 0) begin
      post_count = '0;
    end else if (round % 4 == 3) begin
      post_count = ADDR_W'($urandom_range(25, DEPTH - 1));
    end
    decim_log2 = 4'($urandom_range(0, 2));

    repeat ($urandom_range(0, 6)) traffic_clock(1'b1);
    if (round % 2 == 0) begin
      rearm_on_frame();
    end else begin
      traffic_command(rearm);
    end

    lead = $urandom_range(4, 2 * DEPTH) * (FRAME_CLOCKS << decim_log2);
    repeat (lead) traffic_clock(1'b1);

    // Re-arm the running buffer on a frame, which then starts a gap.
    if (round % 3 == 2) begin
      rearm_on_frame();
      repeat ($urandom_range(4, DEPTH) * FRAME_CLOCKS) traffic_clock(1'b1);
    end
    while (kept.size() == 0) begin
      traffic_clock(1'b1);
    end

    if (round % 6 == 1 || round % 6 == 4) begin
      traffic_command(trip_event);
    end else if (round % 6 == 2 || round % 6 == 5) begin
      traffic_command(pulse_trigger);
    end else begin
      traffic_command(trigger);
    end

    // A further trigger while counting is ignored. Some rounds end the count
    // with a re-arm on a frame and trigger again.
    waited = 0;
    recounted = 1'b0;
    while (!(model_frozen && frozen) && waited < 40000) begin
      if (round % 5 == 3 && !recounted && !model_frozen && waited > 8) begin
        rearm_on_frame();
        repeat ($urandom_range(8, 40)) traffic_clock(1'b1);
        while (kept.size() == 0) begin
          traffic_clock(1'b1);
        end
        traffic_command(trigger);
        recounted = 1'b1;
      end else if ($urandom_range(0, 199) == 0) begin
        traffic_command(trigger);
      end else if ($urandom_range(0, 149) == 0) begin
        // A trip may meet a pulse freeze, so it is taken before the freeze is tested again
        traffic_command(trip_event);
        traffic_clock(1'b1);
      end else begin
        traffic_clock(1'b1);
      end
      waited++;
    end
    repeat (12) traffic_clock(1'b1);
    close_read();
    check(frozen && model_frozen, $sformatf(
          "source changes: no freeze after %0d clocks, post count %0d, %0d words after the trigger",
          waited, count_target, after_trigger));
    check(after_trigger == count_target, $sformatf(
          "source changes: %0d words after the trigger, post count %0d", after_trigger, count_target));
    change_freezes++;
    check_ring(1'b1);
  endtask

  // RUNS
  initial begin
    logic [31:0] data;
    logic [31:0] first_word;

    for (int unsigned gap = 0; gap < OFFER_GAP; gap++) begin
      skipped_at_gap[gap] = 0;
    end
    source     = CAPTURE_CAVITY;
    decim_log2 = '0;
    post_count = '0;
    trip_event = 1'b0;
    trigger    = 1'b0;
    pulse_trigger = 1'b0;
    rearm      = 1'b0;
    read_req   = 1'b0;
    read_addr  = '0;
    cav_iq     = '0;
    fwd_iq     = '0;
    drive_iq   = '0;
    sum_iq     = '0;

    #23 rst_n = 1'b1;

    for (int unsigned run = 0; run < NUM_RUNS; run++) begin
      int unsigned lead;

      // Settings change only while the buffer is frozen or just re-armed.
      source      = capture_source_e'(run % 4);
      decim_log2  = 4'($urandom_range(0, 2));
      post_count  = ADDR_W'($urandom_range(0, DEPTH - 1));
      drive_phase = $urandom_range(1, 3);
      if (run % 3 == 2) begin
        post_count = '0;
      end
      rearm_buffer();

      // Fill part or all of the ring, with host reads of the running buffer.
      lead = $urandom_range(1, 3 * DEPTH) << decim_log2;
      for (int unsigned n = 0; n < lead / 8; n++) begin
        if ($urandom_range(0, 1) == 1) begin
          window_read(ADDR_W'($urandom()), data);
          busy_reads++;
        end else begin
          idle(4);
        end
      end

      // A trigger while counting is ignored, and so is one while frozen.
      trigger_and_check(run % 3 == 1);
      pulse(trigger);
      idle(40);
      check(frozen && pointer == ADDR_W'(kept.size() - 1),
            "trigger while frozen changed the buffer");
    end

    // Re-arm and trigger in one clock start a count at once.
    post_count = ADDR_W'(5);
    source     = CAPTURE_CAVITY;
    decim_log2 = '0;
    wait_clear_phase();
    rearm   = 1'b1;
    trigger = 1'b1;
    @(negedge clk);
    rearm   = 1'b0;
    trigger = 1'b0;
    idle(5 * FRAME_CLOCKS + 4);
    check(frozen && after_trigger == 5, "re-arm with trigger did not freeze after five words");

    // Source 3 takes the sum, a clock after the cavity word of the same frame.
    post_count = ADDR_W'(2);
    source     = CAPTURE_SUM;
    decim_log2 = '0;
    rearm_buffer();
    idle(8 * FRAME_CLOCKS);
    trigger_and_check(1'b0);
    check(read_data[31:30] == 2'd3, $sformatf("source 3 stored %h, not a sum word", read_data));

    // Pulse triggers, and trips that take over their counts and freezes
    for (int unsigned run = 0; run < 6; run++) begin
      pulse_freeze_then_trip($urandom_range(1, DEPTH - 1), $urandom_range(1, DEPTH - 1));
      trip_during_pulse_count($urandom_range(4, DEPTH - 1), $urandom_range(1, DEPTH - 1));
      trip_at_pulse_count_end($urandom_range(1, 20), $urandom_range(1, 20));
      rearm_with_trip_on_pulse(run % 2);
      rearm_then_trip(run % 2);
      pulse_with_other_trigger(run % 2);
    end
    pulse_freeze_then_trip(0, 0);
    trip_during_pulse_count(12, 0);
    trip_at_pulse_count_end(3, 0);

    // Source and drive phase changes under window reads put frames of two
    // sources one to three clocks apart, and each round ends in a freeze.
    for (int unsigned round = 0; round < NUM_CHANGE_ROUNDS; round++) begin
      source_change_round(round);
    end
    for (int unsigned gap = 1; gap < OFFER_GAP; gap++) begin
      check(skipped_at_gap[gap] != 0, $sformatf("no frame skipped %0d clocks after another", gap));
    end
    check(taken_across_sources != 0, "no frame taken 4 clocks after one of another source");
    check(skipped_while_counting != 0, "no frame skipped during a count");
    check(skipped_under_decimation != 0, "no frame skipped under decimation");
    check(skipped_after_drop != 0, "no frame skipped after a dropped frame");
    check(taken_after_frozen_frame != 0, "no frame taken soon after a frame met a frozen buffer");
    check(taken_after_skipped_frame != 0, "no frame taken soon after a skipped frame");
    check(live_reads_checked != 0, "no read under source changes was checked");

    // Reset in mid-traffic: the ring restarts at address 0 and the RAM keeps its words.
    source = CAPTURE_CAVITY;
    rearm_buffer();
    idle(37);
    first_word = kept[0];
    rst_n = 1'b0;
    #7 rst_n = 1'b1;
    read_req  = 1'b1;
    read_addr = '0;
    @(posedge clk);
    #1 read_req = 1'b0;
    @(posedge clk);
    @(negedge clk);
    data = read_data;
    check(data == first_word, $sformatf(
          "read in the first clock after reset: %h, expected %h", data, first_word));
    check(!frozen && pointer == '0, "state after reset");
    post_count = ADDR_W'(3);
    idle(3);
    trigger_and_check(1'b0);

    $display("freezes %0d, of the sum source %0d", freezes, sum_freezes);
    $display("freezes under source changes %0d", change_freezes);
    $display("words checked %0d", words_checked);
    $display("reads during writes %0d", busy_reads);
    $display("reads under source changes checked %0d", live_reads_checked);
    $display("frames skipped 1, 2, 3 clocks after the last offered %0d %0d %0d",
             skipped_at_gap[1], skipped_at_gap[2], skipped_at_gap[3]);
    $display("frames skipped while counting %0d, under decimation %0d, after a dropped frame %0d",
             skipped_while_counting, skipped_under_decimation, skipped_after_drop);
    $display("frames dropped at a re-arm or freeze %0d, taken 1 to 3 clocks after a skipped frame %0d, after one that met a frozen buffer %0d",
             dropped_offers, taken_after_skipped_frame, taken_after_frozen_frame);
    $display("frames taken 4 clocks after another source %0d", taken_across_sources);
    $display("freezes of pulse triggers %0d, trips replacing a pulse count %0d, a pulse freeze %0d",
             pulse_freezes, replaced_counts, replaced_freezes);
    $display("trips on a pulse record with a re-arm in their clock %0d, trips ignored by other counts and freezes %0d",
             rearms_in_trip_clock, trips_ignored);
    check(pulse_freezes >= 6 && replaced_counts >= 12 && replaced_freezes >= 6 &&
          rearms_in_trip_clock >= 6 && trips_ignored >= 12, "too few pulse capture cases");
    if (errors != 0 || freezes < NUM_RUNS || change_freezes < NUM_CHANGE_ROUNDS || sum_freezes == 0) begin
      $fatal(1, "capture check failed with %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
