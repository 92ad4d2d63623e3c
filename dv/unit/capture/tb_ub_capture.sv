// Capture runs with triggers, trips, re-arms, host reads and resets, checked word by word
module tb_ub_capture;
  import ub_pkg::*;

  localparam int unsigned ADDR_W = 6;
  localparam int unsigned DEPTH = 2 ** ADDR_W;
  localparam int unsigned NUM_RUNS = 60;
  localparam int unsigned WATCHDOG_CLOCKS = 400000;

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
  logic                         trip_event;
  logic                         trigger;
  logic                         rearm;
  logic                         read_req;
  logic            [ADDR_W-1:0] read_addr;
  logic            [      31:0] read_data;
  logic                         frozen;
  logic                         frozen_event;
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
      .trip_event_i  (trip_event),
      .trigger_i     (trigger),
      .rearm_i       (rearm),
      .read_req_i    (read_req),
      .read_addr_i   (read_addr),
      .read_data_o   (read_data),
      .frozen_o      (frozen),
      .frozen_event_o(frozen_event),
      .pointer_o     (pointer)
  );

  // COUNTERS
  int unsigned clocks = 0;
  int unsigned errors = 0;
  int unsigned freezes = 0;
  int unsigned words_checked = 0;
  int unsigned busy_reads = 0;

  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (clocks > WATCHDOG_CLOCKS) begin
      $fatal(1, "watchdog: no end after %0d clocks", WATCHDOG_CLOCKS);
    end
  end

  task automatic check(input logic ok, input string what);
    if (!ok) begin
      errors++;
      if (errors < 20) begin
        $error("%s", what);
      end
    end
  endtask

  // SOURCES
  // Each stream presents one word per frame at its own phase, counted from
  // the clock after reset. The words carry a running number, so every stored
  // word names its frame.
  int unsigned phase = 0;
  int unsigned drive_phase = 2;
  logic        streams_on = 1'b1;
  int unsigned frame_number = 0;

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
      drive_valid <= 1'b0;
    end else begin
      cav_valid   <= streams_on && phase == 0;
      fwd_valid   <= streams_on && phase == 0;
      drive_valid <= streams_on && phase == drive_phase;
      if (phase == 0) begin
        frame_number++;
        cav_iq <= frame_word(0, frame_number);
        fwd_iq <= frame_word(1, frame_number);
      end
      if (phase == drive_phase) begin
        drive_iq <= frame_word(2, frame_number);
      end
      phase = (phase + 1) % FRAME_CLOCKS;
    end
  end

  // EXPECTED WORDS
  // The words the buffer keeps, in write order since the last reset or re-arm.
  logic        [31:0] kept                [$];
  int unsigned        skip = 0;
  logic               counting = 1'b0;
  int unsigned        after_trigger = 0;
  logic               model_frozen = 1'b0;

  function automatic logic source_valid_now();
    unique case (source)
      CAPTURE_CAVITY: return cav_valid;
      CAPTURE_FORWARD: return fwd_valid;
      CAPTURE_DRIVE: return drive_valid;
      default: return 1'b0;
    endcase
  endfunction

  function automatic iq_t source_word_now();
    unique case (source)
      CAPTURE_FORWARD: return fwd_iq;
      CAPTURE_DRIVE: return drive_iq;
      default: return cav_iq;
    endcase
  endfunction

  always @(posedge clk) begin
    if (rst_n && !model_frozen && source_valid_now()) begin
      if (skip == 0) begin
        kept.push_back(stored(source_word_now()));
        skip = (1 << decim_log2) - 1;
        if (counting) begin
          after_trigger++;
          model_frozen = after_trigger == post_count;
        end
      end else begin
        skip--;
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
    source_phase = (source == CAPTURE_DRIVE) ? drive_phase : 0;
    do @(negedge clk); while (phase != (source_phase + 2) % FRAME_CLOCKS);
  endtask

  task automatic start_run();
    kept.delete();
    skip          = 0;
    counting      = 1'b0;
    after_trigger = 0;
    model_frozen  = 1'b0;
  endtask

  // A re-arm at any phase drops the frame of its own clock.
  task automatic rearm_buffer();
    wait_clear_phase();
    idle($urandom_range(0, FRAME_CLOCKS - 1));
    rearm = 1'b1;
    start_run();
    model_frozen = 1'b1;
    @(negedge clk);
    rearm        = 1'b0;
    model_frozen = 1'b0;
  endtask

  // Trigger in a clock clear of writes, then wait for the freeze and read the whole ring back.
  task automatic trigger_and_check(input logic by_trip);
    int unsigned waited;
    logic [31:0] data;
    int unsigned written;
    logic [ADDR_W-1:0] expected_pointer;

    // No window read is near, so every word is written in the clock after
    // its frame. A frame in the trigger clock is then written after it, so it
    // counts, and a count of 0 leaves it out.
    wait_clear_phase();
    idle($urandom_range(0, FRAME_CLOCKS - 1));
    if (by_trip) begin
      trip_event = 1'b1;
    end else begin
      trigger = 1'b1;
    end
    counting     = 1'b1;
    model_frozen = post_count == 0;
    @(negedge clk);
    trip_event = 1'b0;
    trigger    = 1'b0;

    waited = 0;
    while (!frozen && waited < 100000) begin
      @(negedge clk);
      waited++;
    end
    @(negedge clk);
    check(frozen, $sformatf("no freeze after %0d clocks with post count %0d", waited, post_count));
    check(after_trigger == post_count, $sformatf(
          "%0d words after the trigger, post count %0d", after_trigger, post_count));
    freezes++;

    written = kept.size();
    expected_pointer = ADDR_W'(written - 1);
    check(pointer == expected_pointer, $sformatf(
          "pointer %0d, expected %0d after %0d words", pointer, expected_pointer, written));

    // Newest first, back over the ring or the words since the re-arm.
    for (int unsigned back = 0; back < DEPTH && back < written; back++) begin
      window_read(pointer - ADDR_W'(back), data);
      check(data == kept[written-1-back], $sformatf(
            "word %0d back from the pointer: %h, expected %h", back, data, kept[written-1-back]));
      words_checked++;
    end
    check(frozen, "buffer thawed during the read-back");
  endtask

  // RUNS
  initial begin
    logic [31:0] data;
    logic [31:0] first_word;

    source     = CAPTURE_CAVITY;
    decim_log2 = '0;
    post_count = '0;
    trip_event = 1'b0;
    trigger    = 1'b0;
    rearm      = 1'b0;
    read_req   = 1'b0;
    read_addr  = '0;
    cav_iq     = '0;
    fwd_iq     = '0;
    drive_iq   = '0;

    #23 rst_n = 1'b1;
    start_run();

    for (int unsigned run = 0; run < NUM_RUNS; run++) begin
      int unsigned lead;

      // Settings change only while the buffer is frozen or just re-armed.
      source      = capture_source_e'($urandom_range(0, 2));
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
    start_run();
    counting = 1'b1;
    @(negedge clk);
    rearm   = 1'b0;
    trigger = 1'b0;
    idle(5 * FRAME_CLOCKS + 4);
    check(frozen && after_trigger == 5, "re-arm with trigger did not freeze after five words");

    // Source 3 offers nothing, so a count never ends.
    post_count = ADDR_W'(2);
    source     = capture_source_e'(2'd3);
    rearm_buffer();
    pulse(trigger);
    idle(200);
    check(!frozen, "source 3 advanced a count");

    // Source changes under window reads put frames of two sources a clock or
    // two apart. The words are not checked here, but the assertions in the
    // design check that none is lost or meets a read.
    post_count = '0;
    decim_log2 = '0;
    rearm_buffer();
    for (int n = 0; n < 400; n++) begin
      idle($urandom_range(0, 3));
      source      = capture_source_e'($urandom_range(0, 2));
      drive_phase = $urandom_range(1, 3);
      read_req    = 1'b1;
      read_addr   = ADDR_W'($urandom());
      @(negedge clk);
      read_req = 1'b0;
      idle(3);
      busy_reads++;
    end

    // Reset in mid-traffic: the ring restarts at address 0 and the RAM keeps its words.
    source = CAPTURE_CAVITY;
    rearm_buffer();
    idle(37);
    first_word = kept[0];
    rst_n = 1'b0;
    #7 rst_n = 1'b1;
    start_run();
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

    $display("freezes %0d", freezes);
    $display("words checked %0d", words_checked);
    $display("reads during writes %0d", busy_reads);
    if (errors != 0 || freezes < NUM_RUNS) begin
      $fatal(1, "capture check failed with %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
