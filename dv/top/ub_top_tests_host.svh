// Register interface, status and overrange tests, included inside ub_top_tb

  // MAP FIGURES
  // Map revision 5 includes pulsed operation. The tests below take these figures from the register map,
  // and check_map_figures holds the design's package to them.
  localparam logic [15:0] MAP_REVISION = 16'd5;
  localparam logic [9:0]  MAP_PULSE_CTRL = 10'h0DC;
  localparam logic [9:0]  MAP_PULSE_DELAY = 10'h0E0;
  localparam logic [9:0]  MAP_PULSE_CMD = 10'h15C;
  localparam logic [9:0]  MAP_PULSE_STATE = 10'h160;
  localparam logic [9:0]  MAP_PULSE_COUNT = 10'h164;
  localparam int unsigned MAP_PULSE_ENABLE = 0;
  localparam int unsigned MAP_PULSE_CAPTURE = 1;
  localparam int unsigned MAP_PULSE_SWAP = 0;
  localparam int unsigned MAP_STATE_SEGMENT = 8;  // [13:8]
  localparam int unsigned MAP_STATE_ACTIVE_HALF = 16;
  localparam int unsigned MAP_STATE_VALID = 17;
  localparam int unsigned MAP_STATE_PENDING = 18;
  localparam int unsigned MAP_STATE_BUSY = 19;
  localparam logic [31:0] MAP_STATE_DELAY = 32'd1;
  localparam logic [31:0] MAP_STATE_PLAYING = 32'd2;
  localparam int unsigned MAP_PULSE_ENDED = 12;
  localparam int unsigned MAP_PULSE_STOPPED = 13;
  localparam int unsigned MAP_PULSE_REFUSED = 14;
  localparam int unsigned MAP_CAPTURE_REPLACED = 15;
  localparam int unsigned MAP_FF_CAUSE_PULSE = 7;
  localparam logic [17:0] MAP_PULSE_BASE = 18'h1_C000;
  localparam logic [17:0] MAP_PULSE_STRIDE = 18'h0_0800;
  localparam logic [17:0] MAP_PULSE_HALF = 18'h0_0400;
  localparam logic [17:0] MAP_PULSE_SEGMENT = 18'h0_0010;
  localparam logic [17:0] MAP_WINDOWS_END = 18'h1_F000;  // unmapped up to 0x1FFFF
  localparam int unsigned MAP_PULSE_SEGMENTS = 64;
  localparam int unsigned MAP_PULSE_WORDS = 4;
  localparam int unsigned MAP_LAST_BIT = 26;  // in word 1
  localparam int unsigned PULSE_HOST_WAITS = 5;
  localparam longint PULSE_CLEAR_LAST_CLOCK = 510;  // busy falls at the edge ending it

  function automatic void check_map_figures();
    check(REVISION == MAP_REVISION, $sformatf("package revision %0d, the map gives %0d", REVISION, MAP_REVISION));
    check(REG_PULSE_CTRL == MAP_PULSE_CTRL && REG_PULSE_DELAY == MAP_PULSE_DELAY && REG_PULSE_CMD == MAP_PULSE_CMD
          && REG_PULSE_STATE == MAP_PULSE_STATE && REG_PULSE_COUNT == MAP_PULSE_COUNT,
          $sformatf("package offsets of PULSE_CTRL, PULSE_DELAY, PULSE_CMD, PULSE_STATE, PULSE_COUNT: %h %h %h %h %h",
                    REG_PULSE_CTRL, REG_PULSE_DELAY, REG_PULSE_CMD, REG_PULSE_STATE, REG_PULSE_COUNT));
    check(PULSE_CTRL_ENABLE == MAP_PULSE_ENABLE && PULSE_CTRL_CAPTURE == MAP_PULSE_CAPTURE
          && PULSE_CMD_SWAP == MAP_PULSE_SWAP, "package bits of PULSE_CTRL and PULSE_CMD");
    check(PULSE_STATE_LSB == 0 && PULSE_STATE_W == 2 && PULSE_STATE_SEGMENT_LSB == MAP_STATE_SEGMENT
          && PULSE_SEGMENT_W == 6 && PULSE_STATE_ACTIVE_HALF == MAP_STATE_ACTIVE_HALF
          && PULSE_STATE_VALID == MAP_STATE_VALID && PULSE_STATE_PENDING == MAP_STATE_PENDING
          && PULSE_STATE_BUSY == MAP_STATE_BUSY, "package fields of PULSE_STATE");
    check(CH_STATUS_PULSE_ENDED == MAP_PULSE_ENDED && CH_STATUS_PULSE_STOPPED == MAP_PULSE_STOPPED
          && CH_STATUS_PULSE_REFUSED == MAP_PULSE_REFUSED && CH_STATUS_CAPTURE_REPLACED == MAP_CAPTURE_REPLACED
          && CH_STATUS_W == 16 && FF_CAUSE_PULSE == MAP_FF_CAUSE_PULSE, "package bits of CH_STATUS and FF_CAUSE");
    check(PULSE_TABLE_BASE == MAP_PULSE_BASE && PULSE_TABLE_STRIDE == MAP_PULSE_STRIDE
          && PULSE_TABLE_HALF_STRIDE == MAP_PULSE_HALF && PULSE_TABLE_SEGMENT_STRIDE == MAP_PULSE_SEGMENT
          && PULSE_SEGMENTS == MAP_PULSE_SEGMENTS && PULSE_WORDS == MAP_PULSE_WORDS
          && PULSE_TABLE_WAIT_STATES == PULSE_HOST_WAITS && PULSE_LAST_BIT == MAP_LAST_BIT,
          "package layout of the pulse table window");
    check(PULSE_TABLE_BASE + 18'(MAX_CHANNELS) * PULSE_TABLE_STRIDE <= MAP_WINDOWS_END,
          "pulse table windows of every channel end below the unmapped space");
  endfunction

  // APB ACCESS RULES
  task automatic expect_read(input logic [17:0] addr, input logic [31:0] expected, input string what);
    logic [31:0] value;
    bit err;
    apb.read(addr, value, err);
    check(!err && value === expected,
          $sformatf("%s at %h: read %h err %0d, expected %h", what, addr, value, err, expected));
  endtask

  task automatic expect_error(input bit write, input logic [17:0] addr, input logic [3:0] strb,
                              input string what);
    logic [31:0] value;
    bit err;
    apb.transfer(write, addr, 32'hA5A5_5A5A, strb, value, err);
    check(err, $sformatf("%s at %h: no pslverr", what, addr));
    if (!write) check(value === 32'h0, $sformatf("%s at %h: error read gave %h", what, addr, value));
  endtask

  // Called at the edge that completes a transfer
  task automatic expect_no_setup(input bit write, input logic [17:0] addr, input string what);
    logic [31:0] value;
    bit err;
    apb.access_without_setup(write, addr, 32'hFFFF_FFFF, 4'hF, value, err);
    check(err && apb.last_wait_states == 0,
          $sformatf("%s at %h: err %0d after %0d wait states, expected pslverr at once", what, addr,
                    err, apb.last_wait_states));
    if (!write) check(value === 32'h0, $sformatf("%s at %h: read gave %h", what, addr, value));
  endtask

  // Windows beyond the build and the space past the pulse tables
  task automatic expect_refused_at_once(input bit write, input logic [17:0] addr, input string what);
    logic [31:0] value;
    bit err;
    apb.transfer(write, addr, 32'h5A5A_A5A5, 4'hF, value, err);
    check(err && apb.last_wait_states == 0 && (write || value === 32'h0),
          $sformatf("%s at %h: err %0d, read %h after %0d wait states, expected pslverr at once", what, addr, err,
                    value, apb.last_wait_states));
  endtask

  // PULSE TABLE WINDOW
  // Bits of host word 0 to 3 that the RAM keeps
  function automatic logic [31:0] pulse_word_mask(input int unsigned word);
    case (word)
      0: return 32'hFFFF_FFFF;
      1: return 32'h07FF_FFFF;
      default: return 32'h0003_FFFF;
    endcase
  endfunction

  function automatic logic [17:0] map_pulse_addr(input int unsigned ch, input bit half, input int unsigned segment,
                                                 input int unsigned word);
    return MAP_PULSE_BASE + 18'(ch) * MAP_PULSE_STRIDE + (half ? MAP_PULSE_HALF : 18'h0)
           + 18'(segment) * MAP_PULSE_SEGMENT + 18'(4 * word);
  endfunction

  // Duration held in words 0 and 1
  function automatic int unsigned pulse_held_duration(input logic [31:0] word0, input logic [31:0] word1);
    return {word1[23:18], word0[31:18]};
  endfunction

  task automatic pulse_window_timed(input bit write, input logic [17:0] addr, input logic [31:0] data,
                                    input logic [3:0] strb, output logic [31:0] value, output bit err,
                                    output int unsigned waits, output longint access);
    apb.transfer(write, addr, data, strb, value, err);
    waits = apb.last_wait_states;
    #1;
    access = clock_count - 1 - longint'(waits);
  endtask

  task automatic expect_pulse_read(input int ch, input bit half, input int segment, input int word,
                                   input logic [31:0] expected, input string what);
    logic [31:0] value;
    bit err;
    int unsigned waits;
    longint access;
    pulse_window_timed(1'b0, map_pulse_addr(ch, half, segment, word), 32'h0, 4'h0, value, err, waits, access);
    check(!err && value === expected && waits == PULSE_HOST_WAITS,
          $sformatf("%s: channel %0d half %0d segment %0d word %0d read from clock %0d: %h err %0d, %0d waits, expected %h",
                    what, ch, half, segment, word, access, value, err, waits, expected));
  endtask

  task automatic expect_pulse_write(input int ch, input bit half, input int segment, input int word,
                                    input logic [31:0] data, input logic [3:0] strb, input bit refused,
                                    input string what);
    logic [31:0] unused;
    bit err;
    int unsigned waits;
    longint access;
    pulse_window_timed(1'b1, map_pulse_addr(ch, half, segment, word), data, strb, unused, err, waits, access);
    check(err == refused && waits == PULSE_HOST_WAITS,
          $sformatf("%s: channel %0d half %0d segment %0d word %0d write from clock %0d: err %0d, %0d waits, expected err %0d",
                    what, ch, half, segment, word, access, err, waits, refused));
  endtask

  function automatic logic [31:0] map_state_word(input logic [31:0] state, input int unsigned segment, input bit half,
                                                 input bit valid, input bit pending);
    return state | (32'(segment) << MAP_STATE_SEGMENT) | (32'(half) << MAP_STATE_ACTIVE_HALF)
           | (32'(valid) << MAP_STATE_VALID) | (32'(pending) << MAP_STATE_PENDING);
  endfunction

  task automatic expect_pulse_state(input int ch, input logic [31:0] flags, input string what);
    logic [31:0] value;
    longint done;
    timed_read(chan_addr(ch, MAP_PULSE_STATE), value, done);
    if (done <= PULSE_CLEAR_LAST_CLOCK) flags |= 32'h1 << MAP_STATE_BUSY;
    check(value === flags, $sformatf("%s: PULSE_STATE of channel %0d in clock %0d reads %h, expected %h", what, ch,
                                     done, value, flags));
  endtask

  task automatic test_apb();
    logic [31:0] value;
    logic [31:0] shadow;
    bit err;
    int unsigned waits;
    longint issued;

    // First access after release: setup in clock 0, completion in clock 1
    check(clock_count == 0, "apb test starts in clock 0");
    check_map_figures();
    expect_read(global_addr(REG_ID), ID_VALUE, "ID in the first access");
    expect_read(global_addr(REG_BUILD),
                {MAP_REVISION, 8'(NUM_INPUTS), 8'(NUM_CHANNELS)}, "BUILD");

    // TIMESTAMP
    @(negedge clk);
    issued = clock_count;
    apb.read_ok(global_addr(REG_TIMESTAMP_LO), value);
    check(value == 32'(issued + 2),
          $sformatf("TIMESTAMP_LO read %0d, access completed in clock %0d", value, issued + 2));
    expect_read(global_addr(REG_TIMESTAMP_HI), 32'h0, "TIMESTAMP_HI");

    // PULSE TABLES WHILE CLEARING
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      expect_pulse_read(ch, 1'b0, 0, 0, 32'h0, "pulse window read while busy");
      expect_pulse_read(ch, 1'b1, MAP_PULSE_SEGMENTS - 1, 3, 32'h0, "pulse window read while busy");
    end
    expect_pulse_write(0, 1'b1, 0, 0, 32'hFFFF_FFFF, 4'hF, 1'b1, "pulse window write while busy");
    expect_pulse_write(NUM_CHANNELS - 1, 1'b1, 2, 3, 32'h1, 4'hF, 1'b1, "pulse window write while busy");

    // RESET VALUES
    expect_read(ctrl_addr(REG_MON_DEBOUNCE), 32'd16, "MON_DEBOUNCE reset");
    expect_read(ctrl_addr(REG_HOLD_HISTORY), 32'd2, "HOLD_HISTORY reset");
    expect_read(ctrl_addr(REG_REF_TAP), 32'h1_0000, "REF_TAP_RE(0) reset");
    expect_read(ctrl_addr(REG_REF_TAP + 12'h8), 32'h0, "REF_TAP_RE(1) reset");
    expect_read(synth_addr(REG_ROT_INTERVAL), 32'd1, "ROT_INTERVAL reset");
    for (int i = 0; i < NUM_INPUTS; i++) begin
      expect_read(ctrl_addr(REG_FE_TRIM + 12'(4 * i)), 32'h8000_0000, $sformatf("FE_TRIM(%0d) reset", i));
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      expect_read(chan_addr(ch, REG_INT_LIMIT), 32'h1_FFFF, "INT_LIMIT reset");
      expect_read(chan_addr(ch, REG_OUT_LIMIT), 32'h1_FFFF, "OUT_LIMIT reset");
      expect_read(chan_addr(ch, REG_RATIO), 32'h101, "RATIO reset");
      expect_read(chan_addr(ch, REG_CAV_TAP), 32'h1_0000, "CAV_TAP_RE(0) reset");
      expect_read(chan_addr(ch, REG_FWD_TAP), 32'h1_0000, "FWD_TAP_RE(0) reset");
      expect_read(chan_addr(ch, REG_FWD_THRESHOLD), 32'h3_FFFF, "FWD_THRESHOLD reset");
      expect_read(chan_addr(ch, REG_CH_STATE), 32'h0, "CH_STATE reset");
      expect_read(chan_addr(ch, REG_FF_LENGTH), 32'd1, "FF_LENGTH reset");
      expect_read(chan_addr(ch, REG_FF_LIMIT), 32'h1_FFFF, "FF_LIMIT reset");
      expect_read(chan_addr(ch, REG_FF_COUNT), 32'h0, "FF_COUNT reset");
      expect_read(chan_addr(ch, REG_FF_CAUSE), 32'h0, "FF_CAUSE reset");
      expect_read(chan_addr(ch, REG_FF_STATE), 32'h1 << FF_STATE_BUSY, "FF_STATE busy with the clear after reset");
      expect_read(chan_addr(ch, REG_VS_CTRL), 32'(ch), "VS_CTRL reset, the channel leads itself");
      expect_read(chan_addr(ch, MAP_PULSE_CTRL), 32'h0, "PULSE_CTRL reset");
      expect_read(chan_addr(ch, MAP_PULSE_DELAY), 32'h0, "PULSE_DELAY reset");
      expect_read(chan_addr(ch, MAP_PULSE_COUNT), 32'h0, "PULSE_COUNT reset");
      expect_pulse_state(ch, 32'h0, "reset");
    end
    expect_read(global_addr(REG_COMMIT), 32'h0, "COMMIT reset");
    expect_read(global_addr(REG_OVR_STATUS), 32'h0, "OVR_STATUS reset");

    // FIELD WIDTHS AND SIGN EXTENSION
    apb.write_ok(chan_addr(0, REG_SP_AMP), 32'hFFFF_FFFF);
    expect_read(chan_addr(0, REG_SP_AMP), 32'h3_FFFF, "SP_AMP keeps 18 bits");
    apb.write_ok(chan_addr(0, REG_KP_RE), 32'h0000_8001);
    expect_read(chan_addr(0, REG_KP_RE), 32'hFFFF_8001, "KP_RE sign extension");
    apb.write_ok(chan_addr(0, REG_CAV_TAP + 10'h4), 32'h0002_0000);
    expect_read(chan_addr(0, REG_CAV_TAP + 10'h4), 32'hFFFE_0000, "CAV_TAP_IM sign extension");
    apb.write_ok(chan_addr(0, REG_RATIO), 32'hFFFF_FFFF);
    expect_read(chan_addr(0, REG_RATIO), 32'h001F_1F1F, "RATIO fields");
    apb.write_ok(chan_addr(0, REG_RATIO), ratio_word(1, 1, 0));
    apb.write_ok(chan_addr(0, REG_SP_AMP), 32'h0);
    apb.write_ok(chan_addr(0, REG_KP_RE), 32'h0);
    apb.write_ok(chan_addr(0, REG_CAV_TAP + 10'h4), 32'h0);
    apb.write_ok(global_addr(REG_IRQ_ENABLE), 32'hFFFF_FFFF);
    expect_read(global_addr(REG_IRQ_ENABLE), 32'h1F, "IRQ_ENABLE width");
    apb.write_ok(global_addr(REG_IRQ_ENABLE), 32'h0);
    apb.write_ok(chan_addr(0, REG_CH_IRQ_ENABLE), 32'hFFFF_FFFF);
    expect_read(chan_addr(0, REG_CH_IRQ_ENABLE), 32'hFFFF, "CH_IRQ_ENABLE width");
    apb.write_ok(chan_addr(0, REG_CH_IRQ_ENABLE), 32'h0);
    apb.write_ok(chan_addr(0, REG_FF_GAIN_IM), 32'h0000_8001);
    expect_read(chan_addr(0, REG_FF_GAIN_IM), 32'hFFFF_8001, "FF_GAIN_IM sign extension");
    apb.write_ok(chan_addr(0, REG_FF_DELAY), 32'hFFFF_FFFF);
    expect_read(chan_addr(0, REG_FF_DELAY), 32'hFFFF, "FF_DELAY keeps 16 bits");
    apb.write_ok(chan_addr(0, REG_FF_ERR_LIMIT), 32'hFFFF_FFFF);
    expect_read(chan_addr(0, REG_FF_ERR_LIMIT), 32'h3_FFFF, "FF_ERR_LIMIT keeps 18 bits");
    apb.write_ok(chan_addr(0, REG_FF_LENGTH), 32'd1024);
    expect_error(1'b1, chan_addr(0, REG_FF_LENGTH), 4'hF, "FF_LENGTH out of range");
    expect_read(chan_addr(0, REG_FF_LENGTH), 32'd1024, "FF_LENGTH after a refused write");
    apb.write_ok(chan_addr(0, REG_FF_LENGTH), 32'd1);
    apb.write_ok(chan_addr(NUM_CHANNELS - 1, REG_VS_CTRL), 32'hFFFF_FFC0);
    expect_read(chan_addr(NUM_CHANNELS - 1, REG_VS_CTRL), 32'h0, "VS_CTRL keeps [2:0] and [5:4]");
    apb.write_ok(chan_addr(0, REG_VS_CTRL), 32'h0000_0030 | 32'(NUM_CHANNELS - 1));
    expect_read(chan_addr(0, REG_VS_CTRL), 32'h0000_0030 | 32'(NUM_CHANNELS - 1), "VS_CTRL last leader of the build");
    for (int leader = NUM_CHANNELS; leader < 8; leader++) begin
      apb.write(chan_addr(0, REG_VS_CTRL), 32'h0000_0010 | 32'(leader), err);
      check(err, $sformatf("VS_CTRL write with leader %0d: no pslverr", leader));
    end
    apb.write(chan_addr(0, REG_VS_CTRL), 32'hFFFF_FFFF, err);
    check(err, "VS_CTRL write with every bit set: no pslverr");
    expect_read(chan_addr(0, REG_VS_CTRL), 32'h0000_0030 | 32'(NUM_CHANNELS - 1), "VS_CTRL after refused leaders");
    apb.write_ok(chan_addr(0, REG_VS_CTRL), 32'h0);
    apb.write_ok(chan_addr(NUM_CHANNELS - 1, REG_VS_CTRL), 32'(NUM_CHANNELS - 1));
    apb.write_ok(chan_addr(0, REG_FF_GAIN_IM), 32'h0);
    apb.write_ok(chan_addr(0, REG_FF_DELAY), 32'h0);
    apb.write_ok(chan_addr(0, REG_FF_ERR_LIMIT), 32'h0);
    apb.write_ok(chan_addr(0, MAP_PULSE_DELAY), 32'hFFFF_FFFF);
    expect_read(chan_addr(0, MAP_PULSE_DELAY), 32'hFFFF, "PULSE_DELAY keeps 16 bits");
    apb.write_ok(chan_addr(0, MAP_PULSE_DELAY), 32'h0);

    // SEL AND PULSED OPERATION
    apb.write_ok(chan_addr(0, MAP_PULSE_CTRL), 32'hFFFF_FFFF);
    expect_read(chan_addr(0, MAP_PULSE_CTRL), 32'h3, "PULSE_CTRL keeps enable and capture");
    expect_error(1'b1, chan_addr(0, REG_CH_CTRL), 4'hF, "CH_CTRL write of SEL with pulsed operation enabled");
    apb.write(chan_addr(0, REG_CH_CTRL), 32'hFFFF_FFFE, err);
    check(err, "CH_CTRL write of SEL with upper bits and pulsed operation enabled: no pslverr");
    expect_read(chan_addr(0, REG_CH_CTRL), 32'h0, "CH_CTRL after refused SEL writes");
    apb.write_ok(chan_addr(0, REG_CH_CTRL), 32'h1);
    expect_read(chan_addr(0, REG_CH_CTRL), 32'h1, "CH_CTRL amplitude/phase with pulsed operation enabled");
    apb.write_ok(chan_addr(0, MAP_PULSE_CTRL), 32'h2);
    apb.write_ok(chan_addr(0, REG_CH_CTRL), 32'h2);
    expect_read(chan_addr(0, REG_CH_CTRL), 32'h2, "CH_CTRL SEL with pulsed operation disabled");
    apb.write(chan_addr(0, MAP_PULSE_CTRL), 32'h1, err);
    check(err, "PULSE_CTRL enable while the shadow mode is SEL: no pslverr");
    apb.write(chan_addr(0, MAP_PULSE_CTRL), 32'hFFFF_FFFF, err);
    check(err, "PULSE_CTRL with every bit set while the shadow mode is SEL: no pslverr");
    expect_read(chan_addr(0, MAP_PULSE_CTRL), 32'h2, "PULSE_CTRL after refused enables");
    apb.write_ok(chan_addr(0, MAP_PULSE_CTRL), 32'hFFFF_FFFC);
    expect_read(chan_addr(0, MAP_PULSE_CTRL), 32'h0, "PULSE_CTRL without enable while the shadow mode is SEL");
    apb.write_ok(chan_addr(0, REG_CH_CTRL), 32'h0);
    apb.write_ok(chan_addr(0, MAP_PULSE_CTRL), 32'h1);
    expect_read(chan_addr(0, MAP_PULSE_CTRL), 32'h1, "PULSE_CTRL enable once the mode has left SEL");
    expect_read(chan_addr(1, REG_CH_CTRL), 32'h0, "CH_CTRL of another channel");
    apb.write_ok(chan_addr(1, REG_CH_CTRL), 32'h2);
    expect_read(chan_addr(1, REG_CH_CTRL), 32'h2, "SEL beside an enabled channel");
    apb.write_ok(chan_addr(1, REG_CH_CTRL), 32'h0);

    // Only the shadow decides, whatever the active bank holds.
    commit_and_wait(32'h1 << COMMIT_CHAN_BIT, 40);
    apb.write_ok(chan_addr(0, MAP_PULSE_CTRL), 32'h0);
    apb.write_ok(chan_addr(0, REG_CH_CTRL), 32'h2);
    expect_read(chan_addr(0, REG_CH_CTRL), 32'h2, "CH_CTRL SEL with pulsed operation enabled only in the active bank");
    apb.write(chan_addr(0, MAP_PULSE_CTRL), 32'h1 << MAP_PULSE_ENABLE, err);
    check(err, "PULSE_CTRL enable with SEL only in the shadow: no pslverr");
    commit_and_wait(32'h1 << COMMIT_CHAN_BIT, 40);
    apb.read_ok(chan_addr(0, REG_CH_STATE), value);
    check(value[CH_STATE_MODE_HIGH] && !value[CH_STATE_MODE], $sformatf("CH_STATE %h after the commit of SEL", value));
    apb.write_ok(chan_addr(0, REG_CH_CTRL), 32'h0);
    apb.write_ok(chan_addr(0, MAP_PULSE_CTRL), 32'h3);
    expect_read(chan_addr(0, MAP_PULSE_CTRL), 32'h3, "PULSE_CTRL enable with SEL only in the active bank");
    apb.write(chan_addr(0, REG_CH_CTRL), 32'h2, err);
    check(err, "CH_CTRL SEL with pulsed operation enabled only in the shadow: no pslverr");
    expect_read(chan_addr(0, REG_CH_CTRL), 32'h0, "CH_CTRL after the refused SEL");
    apb.write_ok(chan_addr(0, MAP_PULSE_CTRL), 32'h0);
    commit_and_wait(32'h1 << COMMIT_CHAN_BIT, 40);

    // ERROR RESPONSES
    expect_error(1'b0, global_addr(12'h00C), 4'h0, "gap in the global registers");
    expect_error(1'b0, global_addr(12'h04C), 4'h0, "past the global registers");
    expect_error(1'b0, 18'h0_3000, 4'h0, "unmapped region");
    expect_error(1'b0, ctrl_addr(12'h028), 4'h0, "gap in the control bank");
    expect_error(1'b0, ctrl_addr(REG_FE_TRIM + 12'(4 * NUM_INPUTS)), 4'h0, "input beyond the build");
    expect_error(1'b0, synth_addr(12'h018), 4'h0, "past the synthesizer bank");
    expect_error(1'b0, chan_addr(0, 10'h0E4), 4'h0, "past the channel bank");
    expect_error(1'b0, chan_addr(0, 10'h0FC), 4'h0, "past the channel bank");
    expect_error(1'b0, chan_addr(0, 10'h168), 4'h0, "past the channel registers");
    expect_error(1'b0, chan_addr(NUM_CHANNELS, REG_CH_CTRL), 4'h0, "channel beyond the build");
    expect_error(1'b0, CAPTURE_BASE + 18'(NUM_CHANNELS) * CAPTURE_STRIDE, 4'h0,
                 "capture window beyond the build");
    expect_error(1'b1, global_addr(REG_ID), 4'hF, "write to ID");
    expect_error(1'b1, global_addr(REG_TIMESTAMP_LO), 4'hF, "write to TIMESTAMP_LO");
    expect_error(1'b1, chan_addr(0, REG_CH_STATE), 4'hF, "write to CH_STATE");
    expect_error(1'b1, chan_addr(0, REG_FF_STATE), 4'hF, "write to FF_STATE");
    expect_error(1'b1, chan_addr(0, REG_FF_COUNT), 4'hF, "write to FF_COUNT");
    expect_error(1'b1, chan_addr(0, REG_FF_CAUSE), 4'hF, "write to FF_CAUSE");
    expect_error(1'b1, chan_addr(0, REG_VS_AMP), 4'hF, "write to VS_AMP");
    expect_error(1'b1, chan_addr(0, REG_VS_PHASE), 4'hF, "write to VS_PHASE");
    expect_error(1'b1, chan_addr(0, MAP_PULSE_STATE), 4'hF, "write to PULSE_STATE");
    expect_error(1'b1, chan_addr(0, MAP_PULSE_COUNT), 4'hF, "write to PULSE_COUNT");
    expect_error(1'b1, chan_addr(0, MAP_PULSE_CMD), 4'h1, "PULSE_CMD partial strobes");
    expect_error(1'b1, chan_addr(0, REG_VS_CTRL), 4'h7, "VS_CTRL partial strobes");
    expect_error(1'b1, CAPTURE_BASE, 4'hF, "write to a capture window");
    expect_error(1'b1, chan_addr(0, REG_SP_AMP), 4'h7, "partial strobes");
    expect_error(1'b1, chan_addr(0, REG_SP_AMP), 4'h0, "no strobes");
    expect_read(chan_addr(0, REG_SP_AMP), 32'h0, "SP_AMP after refused writes");
    expect_read(global_addr(REG_ID), ID_VALUE, "ID after a refused write");
    expect_read(chan_addr(0, REG_REARM), 32'h0, "REARM reads zero");
    expect_read(chan_addr(0, REG_CAPTURE_CMD), 32'h0, "CAPTURE_CMD reads zero");
    expect_read(chan_addr(0, REG_FF_CMD), 32'h0, "FF_CMD reads zero");
    expect_read(chan_addr(0, MAP_PULSE_CMD), 32'h0, "PULSE_CMD reads zero");
    expect_read(global_addr(REG_FF_TRIGGER), 32'h0, "FF_TRIGGER reads zero");

    // TABLE WINDOWS
    // The clear after reset runs, so reads return zero and writes are refused, with 6 wait states.
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      ff_host_window(1'b0, ff_host_entry_addr(ch, 1023, 1'b1), 32'h0, 4'h0, value, err, waits);
      check(!err && value === 32'h0 && waits == FF_TABLE_WAIT_STATES,
            $sformatf("window read of channel %0d while busy: %h err %0d after %0d wait states", ch, value, err,
                      waits));
    end
    ff_host_window(1'b1, ff_host_entry_addr(0, 5, 1'b0), 32'h1234, 4'hF, value, err, waits);
    check(err && waits == FF_TABLE_WAIT_STATES,
          $sformatf("window write while busy: err %0d after %0d wait states", err, waits));
    if (NUM_CHANNELS < MAX_CHANNELS) begin
      expect_refused_at_once(1'b0, FF_TABLE_BASE + 18'(NUM_CHANNELS) * FF_TABLE_STRIDE, "table window beyond the build");
      expect_refused_at_once(1'b1, FF_TABLE_BASE + 18'(MAX_CHANNELS) * FF_TABLE_STRIDE - 18'h4,
                             "table window beyond the build");
      expect_refused_at_once(1'b0, map_pulse_addr(NUM_CHANNELS, 1'b0, 0, 0), "pulse window beyond the build");
      expect_refused_at_once(1'b1, map_pulse_addr(MAX_CHANNELS - 1, 1'b1, MAP_PULSE_SEGMENTS - 1, 3),
                             "pulse window beyond the build");
    end
    expect_refused_at_once(1'b0, MAP_WINDOWS_END, "past the pulse windows");
    expect_refused_at_once(1'b1, MAP_WINDOWS_END, "past the pulse windows");
    expect_refused_at_once(1'b0, 18'h1_FFFC, "past the pulse windows");
    expect_refused_at_once(1'b1, 18'h1_FFFC, "past the pulse windows");

    // A trigger is refused by the busy feedforward of channel 0 and by the pulsed operation of channel 1,
    // which has no valid half.
    apb.write_ok(chan_addr(0, REG_CH_IRQ_ENABLE), 32'h1 << CH_STATUS_FF_REFUSED);
    apb.write_ok(chan_addr(1, REG_CH_IRQ_ENABLE), 32'h1 << MAP_PULSE_REFUSED);
    apb.write_ok(chan_addr(0, REG_FF_CTRL), 32'h1 << FF_CTRL_ENABLE);
    apb.write_ok(chan_addr(1, MAP_PULSE_CTRL), 32'h1 << MAP_PULSE_ENABLE);
    commit_and_wait(32'h3 << COMMIT_CHAN_BIT, 40);
    apb.write_ok(global_addr(REG_FF_TRIGGER), 32'h1 << FF_TRIGGER_BIT);
    wait_clocks(2);
    expect_read(chan_addr(0, REG_CH_STATUS), 32'h1 << CH_STATUS_FF_REFUSED, "ff_refused while busy");
    expect_read(chan_addr(1, REG_CH_STATUS), 32'h1 << MAP_PULSE_REFUSED, "pulse_refused without a valid half");
    check(irq === 1'b1, "irq_o from ff_refused and pulse_refused");
    expect_read(chan_addr(0, REG_FF_COUNT), 32'h0, "no pulse while busy");
    expect_read(chan_addr(1, MAP_PULSE_COUNT), 32'h0, "refused trigger not counted");
    apb.write_ok(chan_addr(0, REG_CH_STATUS), 32'h1 << CH_STATUS_FF_REFUSED);
    wait_clocks(2);
    expect_read(chan_addr(0, REG_CH_STATUS), 32'h0, "ff_refused cleared");
    check(irq === 1'b1, "irq_o held by pulse_refused");
    apb.write_ok(chan_addr(1, REG_CH_STATUS), 32'hFFFF_FFFF);
    wait_clocks(2);
    expect_read(chan_addr(1, REG_CH_STATUS), 32'h0, "pulse_refused cleared");
    check(irq === 1'b0, "irq_o low after the clears");
    apb.write_ok(chan_addr(0, REG_CH_IRQ_ENABLE), 32'h0);
    apb.write_ok(chan_addr(1, REG_CH_IRQ_ENABLE), 32'h0);
    apb.write_ok(chan_addr(0, REG_FF_CTRL), 32'h0);
    apb.write_ok(chan_addr(1, MAP_PULSE_CTRL), 32'h0);
    commit_and_wait(32'h3 << COMMIT_CHAN_BIT, 40);

    // The tuners are disabled, so only the host moves TUNER_STEPS here.
    expect_read(chan_addr(NUM_CHANNELS - 1, REG_TUNER_STEPS), 32'h0, "TUNER_STEPS reset");
    apb.write_ok(chan_addr(NUM_CHANNELS - 1, REG_TUNER_STEPS), 32'h8000_0001);
    expect_read(chan_addr(NUM_CHANNELS - 1, REG_TUNER_STEPS), 32'h8000_0001, "TUNER_STEPS loaded");
    expect_error(1'b1, chan_addr(NUM_CHANNELS - 1, REG_TUNER_STEPS), 4'h7, "TUNER_STEPS partial strobes");
    expect_read(chan_addr(NUM_CHANNELS - 1, REG_TUNER_STEPS), 32'h8000_0001, "TUNER_STEPS after a refused load");
    expect_read(chan_addr(0, REG_TUNER_STEPS), 32'h0, "TUNER_STEPS of another channel");

    // INVALID COMMITS
    apb.write_ok(chan_addr(1, REG_RATIO), ratio_word(0, 1, 0));
    expect_error(1'b1, global_addr(REG_COMMIT), 4'hF, "commit with p = 0");
    apb.write(global_addr(REG_COMMIT), 32'h1 << (COMMIT_CHAN_BIT + 1), err);
    check(err, "commit of a channel with p = 0");
    expect_read(global_addr(REG_COMMIT), 32'h0, "nothing pending after an invalid commit");
    apb.write_ok(chan_addr(1, REG_RATIO), ratio_word(1, 5, 5));
    apb.write(global_addr(REG_COMMIT), 32'h1 << (COMMIT_CHAN_BIT + 1), err);
    check(err, "commit of a channel with alignment not below q");
    apb.write_ok(chan_addr(1, REG_RATIO), ratio_word(1, 1, 0));
    // Only the small build lacks channels that the register map knows.
    if (NUM_CHANNELS < MAX_CHANNELS) begin
      apb.write(global_addr(REG_COMMIT), 32'h1 << (COMMIT_CHAN_BIT + NUM_CHANNELS), err);
      check(err, "commit of a channel the build lacks");
    end
    expect_read(global_addr(REG_COMMIT), 32'h0, "nothing pending after refused commits");

    // SHADOW WRITE WHILE PENDING
    wait_clock(((clock_count + 32) / 16) * 16 - 1);  // write completes in clock 16j + 1
    apb.write_ok(global_addr(REG_COMMIT), 32'h1 << COMMIT_CHAN_BIT);
    apb.write(chan_addr(0, REG_SP_AMP), 32'h1234, err);
    check(err, "shadow write while the bank is pending");
    apb.read_ok(global_addr(REG_COMMIT), value);
    check(value == 32'h1 << COMMIT_CHAN_BIT, $sformatf("COMMIT pending bits %h", value));
    wait_commit_landed(32'h1 << COMMIT_CHAN_BIT, 40);
    expect_read(chan_addr(0, REG_SP_AMP), 32'h0, "refused shadow write changed nothing");

    // SHADOW WRITE IN THE COPY CLOCK
    // The commit completes in clock 16j + 13 and the mode write in 16j + 15.
    apb.write_ok(chan_addr(0, REG_CH_CTRL), 32'h0);
    wait_clock(((clock_count + 32) / 16) * 16 + 11);
    apb.write_ok(global_addr(REG_COMMIT), 32'h1 << COMMIT_CHAN_BIT);
    apb.write(chan_addr(0, REG_CH_CTRL), 32'h1, err);
    check(!err, "shadow write in the copy clock is accepted");
    expect_read(chan_addr(0, REG_CH_CTRL), 32'h1, "shadow holds the racing write");
    apb.read_ok(chan_addr(0, REG_CH_STATE), value);
    check(value[CH_STATE_MODE] == 1'b0, "active bank took the value from before the racing write");
    commit_and_wait(32'h1 << COMMIT_CHAN_BIT, 40);
    apb.read_ok(chan_addr(0, REG_CH_STATE), value);
    check(value[CH_STATE_MODE] == 1'b1, "second commit makes the mode active");

    // RESET IN MID-TRAFFIC
    // The reset lands in the access phase of a write, which must leave no trace.
    fork
      apb.write(chan_addr(0, REG_SP_PHASE), 32'h2_2222, err);
      begin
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
    expect_read(chan_addr(0, REG_SP_PHASE), 32'h0, "abandoned write had no effect, first access");
    apb.write_ok(chan_addr(0, REG_SP_AMP), 32'h777);
    expect_read(chan_addr(0, REG_SP_AMP), 32'h777, "write right after reset");
    expect_read(chan_addr(0, REG_CH_CTRL), 32'h0, "CH_CTRL back to reset");
    apb.read_ok(chan_addr(0, REG_CH_STATE), value);
    check(value[CH_STATE_MODE] == 1'b0, "active mode back to reset");

    // A reset asserted in the setup phase
    fork
      apb.read(global_addr(REG_ID), value, err);
      begin
        @(negedge clk);
        #2;
        rst_n = 1'b0;
      end
    join
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
    expect_read(global_addr(REG_ID), ID_VALUE, "ID in the first access after a second reset");

    // ACCESS PHASE WITHOUT A SETUP PHASE
    // Each access phase follows a completed transfer or the release with no setup phase.
    apb.write_ok(global_addr(REG_IRQ_ENABLE), 32'h3);
    expect_no_setup(1'b1, global_addr(REG_IRQ_ENABLE), "write after a completed write");
    expect_no_setup(1'b0, global_addr(REG_ID), "read after a refused access phase");
    expect_read(global_addr(REG_IRQ_ENABLE), 32'h3, "IRQ_ENABLE after a write without setup");
    expect_no_setup(1'b0, global_addr(REG_ID), "read after a completed read");
    apb.write_ok(chan_addr(0, REG_SP_AMP), 32'h123);
    expect_no_setup(1'b1, chan_addr(0, REG_SP_AMP), "shadow write after a completed write");
    expect_read(chan_addr(0, REG_SP_AMP), 32'h123, "SP_AMP after a write without setup");
    apb.read_ok(CAPTURE_BASE, value);
    expect_no_setup(1'b0, CAPTURE_BASE + 18'h4, "window read after a window read");
    expect_no_setup(1'b1, CAPTURE_BASE, "window write after a refused access phase");

    // straight after the release, once as a write and once as a read
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    apb.drive_access(1'b1, global_addr(REG_IRQ_ENABLE), 32'h1F, 4'hF);
    #1;
    rst_n = 1'b1;
    apb.finish_access(global_addr(REG_IRQ_ENABLE), value, err);
    check(err && apb.last_wait_states == 0,
          $sformatf("write in the first clock after the release: err %0d after %0d wait states",
                    err, apb.last_wait_states));
    expect_read(global_addr(REG_IRQ_ENABLE), 32'h0, "IRQ_ENABLE after a write without setup at release");
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    apb.drive_access(1'b0, global_addr(REG_ID), 32'h0, 4'h0);
    #1;
    rst_n = 1'b1;
    apb.finish_access(global_addr(REG_ID), value, err);
    check(err && apb.last_wait_states == 0 && value === 32'h0,
          $sformatf("read in the first clock after the release: err %0d, %h after %0d wait states",
                    err, value, apb.last_wait_states));
    expect_read(global_addr(REG_ID), ID_VALUE, "ID after a read without setup at release");
    test_apb_pulse_table();
  endtask

  // A software trigger with edge s at frame phase 1 for channel 0, which holds the two-segment table
  // of test_apb_pulse_table and PULSE_DELAY 1. PULSE_STATE is polled every other clock from the
  // accepting clock plus shift until the pulse has ended, so two pulses with shifts 0 and 1 see
  // every clock of it.
  task automatic apb_pulse(input logic [31:0] waiting, input int unsigned shift);
    logic [31:0] value;
    logic [31:0] expected;
    longint done;
    longint accept;
    longint first_poll;
    longint first_segment;
    longint second_segment;
    longint pulse_end;
    int polls[5];

    @(negedge clk);
    while ((clock_count + 1) % 4 != 1) @(negedge clk);
    timed_write(global_addr(REG_FF_TRIGGER), 32'h1 << FF_TRIGGER_BIT, done);
    check((done - 1) % 4 == 1, $sformatf("trigger write completed in clock %0d, expected edge s at frame phase 1", done));
    accept = done + 2;
    first_segment = (done - 1) + 8 + 4;  // S0 = s + 8 + 4 D
    second_segment = first_segment + 4;
    pulse_end = first_segment + 4 * 3 - 1;

    for (int phase = 0; phase < 5; phase++) polls[phase] = 0;
    if (shift != 0) align_reads((accept + shift) % 2);
    first_poll = -1;
    do begin
      timed_read(chan_addr(0, MAP_PULSE_STATE), value, done);
      if (first_poll < 0) first_poll = done;
      if (done <= accept) begin
        expected = waiting;
        polls[0]++;
      end else if (done < first_segment) begin
        expected = map_state_word(MAP_STATE_DELAY, 0, 1'b1, 1'b1, 1'b0);
        polls[1]++;
      end else if (done < second_segment) begin
        expected = map_state_word(MAP_STATE_PLAYING, 0, 1'b1, 1'b1, 1'b0);
        polls[2]++;
      end else if (done <= pulse_end) begin
        expected = map_state_word(MAP_STATE_PLAYING, 1, 1'b1, 1'b1, 1'b0);
        polls[3]++;
      end else begin
        expected = map_state_word(0, 1, 1'b1, 1'b1, 1'b0);
        polls[4]++;
      end
      check(value === expected, $sformatf("PULSE_STATE in clock %0d reads %h, expected %h (accepting clock %0d, S0 %0d, E %0d)",
                                          done, value, expected, accept, first_segment, pulse_end));
    end while (done <= pulse_end + 2);
    check(first_poll == accept + shift && polls[1] > 0 && polls[2] > 0 && polls[3] > 0 && polls[4] > 0,
          $sformatf({"PULSE_STATE polls from clock %0d, expected %0d: %0d before the trigger, %0d of the delay, ",
                     "%0d %0d of the segments, %0d idle"},
                    first_poll, accept + shift, polls[0], polls[1], polls[2], polls[3], polls[4]));

    expect_read(chan_addr(0, REG_CH_STATUS), 32'h1 << MAP_PULSE_ENDED, "pulse_ended after the pulse");
    check(irq === 1'b1, "irq_o from pulse_ended");
    apb.write_ok(chan_addr(0, REG_CH_STATUS), 32'h1 << MAP_PULSE_ENDED);
    wait_clocks(2);
    expect_read(chan_addr(0, REG_CH_STATUS), 32'h0, "pulse_ended cleared");
    check(irq === 1'b0, "irq_o low after the clear of pulse_ended");
  endtask

  // PULSE TABLE ACCESS AND THE CLEAR
  task automatic test_apb_pulse_table();
    logic [31:0] value;
    bit err;
    int unsigned waits;
    longint access;
    longint probe_clock;
    longint done;
    int last;
    last = NUM_CHANNELS - 1;

    // An access phase at the release without a setup phase is refused at once, also in a window.
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    apb.drive_access(1'b0, map_pulse_addr(0, 1'b1, 0, 0), 32'h0, 4'h0);
    #1;
    rst_n = 1'b1;
    apb.finish_access(map_pulse_addr(0, 1'b1, 0, 0), value, err);
    check(err && apb.last_wait_states == 0 && value === 32'h0,
          $sformatf("pulse window read in the first clock after the release: err %0d, %h after %0d wait states",
                    err, value, apb.last_wait_states));

    // Busy falls at the edge ending clock 510. Each probe, a PULSE_STATE read completing in the clock or a
    // window write whose access phase starts in it, follows a reset of its own.
    for (int probe = 0; probe < 4; probe++) begin
      probe_clock = PULSE_CLEAR_LAST_CLOCK + probe % 2;
      rst_n = 1'b0;
      repeat (2) @(posedge clk);
      #1;
      rst_n = 1'b1;
      if (probe == 0) begin
        pulse_window_timed(1'b0, map_pulse_addr(0, 1'b1, 0, 0), 32'h0, 4'h0, value, err, waits, access);
        check(access == 1 && !err && value === 32'h0 && waits == PULSE_HOST_WAITS,
              $sformatf("pulse window read set up in clock 0: access phase from clock %0d, %h err %0d after %0d wait states",
                        access, value, err, waits));
      end
      wait_clock(probe_clock - 2);
      if (probe < 2) begin
        expect_pulse_state(0, 32'h0, $sformatf("read completing in clock %0d", probe_clock));
      end else begin
        pulse_window_timed(1'b1, map_pulse_addr(0, 1'b1, 0, 0), 32'h0004_0000, 4'hF, value, err, waits, access);
        check(access == probe_clock && err == (probe_clock <= PULSE_CLEAR_LAST_CLOCK) && waits == PULSE_HOST_WAITS,
              $sformatf("pulse window write from clock %0d: err %0d after %0d wait states, expected from clock %0d",
                        access, err, waits, probe_clock));
      end
    end

    // Words 0 to 2 are held per channel and word 3 lands the segment in the shadow half only.
    expect_pulse_write(0, 1'b1, 5, 0, 32'hFFFF_FFFF, 4'hF, 1'b0, "word 0");
    expect_pulse_write(0, 1'b1, 5, 1, 32'hFFFF_FFFF, 4'hF, 1'b0, "word 1");
    expect_pulse_write(0, 1'b1, 5, 2, 32'hFFFF_FFFF, 4'hF, 1'b0, "word 2");
    for (int word = 0; word < 3; word++) expect_pulse_read(0, 1'b1, 5, word, 32'h0, "held word before the landing");
    expect_pulse_write(0, 1'b1, 5, 3, 32'hFFFF_FFFF, 4'hF, 1'b0, "word 3");
    for (int word = 0; word < 4; word++) begin
      expect_pulse_read(0, 1'b1, 5, word, pulse_word_mask(word), "landed segment, unused bits zero");
      expect_pulse_read(0, 1'b0, 5, word, 32'h0, "active half untouched by the landing");
    end
    expect_pulse_read(0, 1'b1, 4, 3, 32'h0, "segment below the landed one");
    expect_pulse_read(0, 1'b1, 6, 0, 32'h0, "segment above the landed one");
    expect_pulse_write(0, 1'b1, 6, 3, 32'h0001_2345, 4'hF, 1'b0, "word 3 alone after a landing");
    expect_pulse_read(0, 1'b1, 6, 0, 32'hFFFF_FFFF, "held word 0 kept after a landing");
    expect_pulse_read(0, 1'b1, 6, 1, 32'h07FF_FFFF, "held word 1 kept after a landing");
    expect_pulse_read(0, 1'b1, 6, 3, 32'h0001_2345, "word 3 of the second landing");

    // Refused writes change neither the RAM nor a held word.
    expect_pulse_write(0, 1'b0, 7, 0, 32'h0000_0001, 4'hF, 1'b1, "word 0 to the active half");
    expect_pulse_write(0, 1'b0, 7, 3, 32'h0000_0002, 4'hF, 1'b1, "word 3 to the active half");
    expect_pulse_write(0, 1'b1, 7, 2, 32'h0000_1111, 4'h7, 1'b1, "word 2 with partial strobes");
    expect_pulse_write(0, 1'b1, 7, 1, 32'h0000_2222, 4'h0, 1'b1, "word 1 without strobes");
    expect_pulse_read(0, 1'b0, 7, 0, 32'h0, "active half after refused writes");
    expect_pulse_read(0, 1'b0, 7, 3, 32'h0, "active half after refused writes");
    expect_pulse_write(0, 1'b1, 7, 3, 32'h0000_0777, 4'hF, 1'b0, "word 3 after refused writes");
    expect_pulse_read(0, 1'b1, 7, 0, 32'hFFFF_FFFF, "held word 0 after refused writes");
    expect_pulse_read(0, 1'b1, 7, 1, 32'h07FF_FFFF, "held word 1 after refused writes");
    expect_pulse_read(0, 1'b1, 7, 2, 32'h0003_FFFF, "held word 2 after refused writes");

    // A zero duration in the held words refuses word 3. The high duration bits alone make it nonzero.
    expect_pulse_write(0, 1'b1, 8, 0, 32'h0000_1234, 4'hF, 1'b0, "word 0 with zero duration");
    expect_pulse_write(0, 1'b1, 8, 1, 32'hFF03_0042, 4'hF, 1'b0, "word 1 with flags, zero duration");
    expect_pulse_write(0, 1'b1, 8, 3, 32'h0000_0055, 4'hF, 1'b1, "word 3 with zero duration");
    expect_pulse_read(0, 1'b1, 8, 1, 32'h0, "segment after a zero-duration refusal");
    expect_pulse_write(0, 1'b1, 8, 1, 32'h0504_0042, 4'hF, 1'b0, "word 1 with duration 2^14");
    expect_pulse_write(0, 1'b1, 8, 3, 32'h0000_0055, 4'hF, 1'b0, "word 3 with duration 2^14");
    expect_pulse_read(0, 1'b1, 8, 0, 32'h0000_1234, "segment with duration 2^14");
    expect_pulse_read(0, 1'b1, 8, 1, 32'h0504_0042, "segment with duration 2^14");
    expect_pulse_read(0, 1'b1, 8, 2, 32'h0003_FFFF, "segment with duration 2^14");
    expect_pulse_read(0, 1'b1, 8, 3, 32'h0000_0055, "segment with duration 2^14");
    expect_pulse_write(0, 1'b1, MAP_PULSE_SEGMENTS - 1, 3, 32'h0003_0000, 4'hF, 1'b0, "last segment of a half");
    expect_pulse_read(0, 1'b1, MAP_PULSE_SEGMENTS - 1, 3, 32'h0003_0000, "last segment of a half");
    expect_pulse_read(0, 1'b0, MAP_PULSE_SEGMENTS - 1, 3, 32'h0, "last segment of the active half");
    expect_pulse_write(last, 1'b1, 0, 3, 32'h0000_0001, 4'hF, 1'b1, "word 3 with nothing held on this channel");
    expect_pulse_read(last, 1'b1, MAP_PULSE_SEGMENTS - 1, 3, 32'h0, "last word of the last window");

    // A swap command stays pending without a trigger, so the shadow half takes no writes.
    expect_pulse_state(0, 32'h0, "before the swap command");
    apb.write_ok(chan_addr(0, MAP_PULSE_CMD), 32'hFFFF_FFFE);
    expect_pulse_state(0, 32'h0, "after a command write without the swap bit");
    apb.write_ok(chan_addr(0, MAP_PULSE_CMD), 32'h1 << MAP_PULSE_SWAP);
    expect_pulse_state(0, 32'h1 << MAP_STATE_PENDING, "swap pending");
    expect_pulse_state(last, 32'h0, "swap command of another channel");
    expect_read(chan_addr(0, MAP_PULSE_CMD), 32'h0, "PULSE_CMD reads zero");
    expect_pulse_write(0, 1'b1, 9, 0, 32'hFFFF_FFFF, 4'hF, 1'b1, "word 0 while a swap is pending");
    expect_pulse_write(0, 1'b1, 9, 3, 32'h0000_0009, 4'hF, 1'b1, "word 3 while a swap is pending");
    expect_pulse_read(0, 1'b1, 9, 0, 32'h0, "segment after writes refused while pending");
    expect_pulse_read(0, 1'b1, 5, 1, 32'h07FF_FFFF, "read while a swap is pending");
    expect_pulse_read(0, 1'b0, 5, 1, 32'h0, "read of the active half while a swap is pending");
    apb.write_ok(chan_addr(0, MAP_PULSE_CMD), 32'hFFFF_FFFF);
    expect_pulse_state(0, 32'h1 << MAP_STATE_PENDING, "second swap command");
    expect_read(chan_addr(0, MAP_PULSE_COUNT), 32'h0, "PULSE_COUNT without triggers");
    expect_pulse_write(last, 1'b1, 0, 0, 32'h0004_0000, 4'hF, 1'b0, "word 0 of a channel without a pending swap");

    // A reset drops the pending swap, the held words and both tables, and the clear runs again.
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
    expect_pulse_state(0, 32'h0, "after reset");
    expect_pulse_read(0, 1'b1, 5, 1, 32'h0, "landed segment read while clearing");
    timed_write(chan_addr(last, MAP_PULSE_CMD), 32'h1 << MAP_PULSE_SWAP, done);
    check(done < PULSE_CLEAR_LAST_CLOCK, $sformatf("swap command completed in clock %0d, after the clear", done));
    expect_pulse_state(last, 32'h1 << MAP_STATE_PENDING, "swap command taken while busy");
    wait_clock(PULSE_CLEAR_LAST_CLOCK + 1);
    expect_pulse_state(0, 32'h0, "after the clear");
    expect_pulse_state(last, 32'h1 << MAP_STATE_PENDING, "swap commanded during the clear");
    expect_pulse_write(last, 1'b1, 0, 0, 32'h0004_0000, 4'hF, 1'b1, "word 0 with a swap commanded during the clear");
    expect_pulse_read(0, 1'b1, 5, 1, 32'h0, "landed segment after reset");
    expect_pulse_read(0, 1'b1, 8, 0, 32'h0, "landed segment after reset");
    expect_pulse_write(0, 1'b1, 5, 3, 32'h0000_0001, 4'hF, 1'b1, "word 3 with the held words cleared by reset");
    expect_pulse_write(0, 1'b1, 5, 0, 32'h0004_0003, 4'hF, 1'b0, "word 0 after reset");
    expect_pulse_write(0, 1'b1, 5, 3, 32'h0000_0004, 4'hF, 1'b0, "word 3 after reset");
    expect_pulse_read(0, 1'b1, 5, 0, 32'h0004_0003, "segment landed after reset");
    expect_pulse_read(0, 1'b1, 5, 2, 32'h0, "held word 2 cleared by reset");
    expect_pulse_write(1, 1'b1, 0, 3, 32'h0000_0001, 4'hF, 1'b1, "word 3 of another channel after reset");

    // TWO PULSES
    // Half 1 takes a table of a one-frame and a two-frame segment, which the first trigger swaps in
    // and the second plays again. The halves then change roles in the window.
    expect_pulse_write(0, 1'b1, 0, 0, 32'h0004_0100, 4'hF, 1'b0, "segment 0 word 0");
    expect_pulse_write(0, 1'b1, 0, 1, 32'h0000_0200, 4'hF, 1'b0, "segment 0 word 1");
    expect_pulse_write(0, 1'b1, 0, 2, 32'h0000_0010, 4'hF, 1'b0, "segment 0 word 2");
    expect_pulse_write(0, 1'b1, 0, 3, 32'h0000_0020, 4'hF, 1'b0, "segment 0 word 3");
    expect_pulse_write(0, 1'b1, 1, 0, 32'h0008_0180, 4'hF, 1'b0, "segment 1 word 0");
    expect_pulse_write(0, 1'b1, 1, 1, (32'h1 << MAP_LAST_BIT) | 32'h0000_0300, 4'hF, 1'b0, "segment 1 word 1");
    expect_pulse_write(0, 1'b1, 1, 2, 32'h0000_0030, 4'hF, 1'b0, "segment 1 word 2");
    expect_pulse_write(0, 1'b1, 1, 3, 32'h0000_0040, 4'hF, 1'b0, "segment 1 word 3");
    apb.write_ok(chan_addr(0, MAP_PULSE_DELAY), 32'd1);
    apb.write_ok(chan_addr(0, MAP_PULSE_CTRL), 32'h1 << MAP_PULSE_ENABLE);
    apb.write_ok(chan_addr(0, REG_CH_IRQ_ENABLE), 32'h1 << MAP_PULSE_ENDED);
    commit_and_wait(32'h1 << COMMIT_CHAN_BIT, 40);
    apb.write_ok(chan_addr(0, MAP_PULSE_CMD), 32'h1 << MAP_PULSE_SWAP);
    expect_pulse_state(0, map_state_word(0, 0, 1'b0, 1'b0, 1'b1), "swap pending before the trigger");
    expect_read(chan_addr(0, REG_CH_STATUS), 32'h0, "CH_STATUS before the trigger");

    apb_pulse(map_state_word(0, 0, 1'b0, 1'b0, 1'b1), 0);
    expect_read(chan_addr(0, MAP_PULSE_COUNT), 32'h1, "PULSE_COUNT after the first pulse");
    apb_pulse(map_state_word(0, 1, 1'b1, 1'b1, 1'b0), 1);
    expect_read(chan_addr(0, MAP_PULSE_COUNT), 32'h2, "PULSE_COUNT after the second pulse");
    for (int ch = 1; ch < NUM_CHANNELS; ch++) begin
      expect_read(chan_addr(ch, REG_CH_STATUS), 32'h0, "CH_STATUS of a channel outside pulsed operation");
      expect_read(chan_addr(ch, MAP_PULSE_COUNT), 32'h0, "PULSE_COUNT of a channel outside pulsed operation");
    end
    expect_pulse_state(last, 32'h1 << MAP_STATE_PENDING, "swap kept by a channel outside pulsed operation");

    // Half 1 is active now, so only half 0 takes writes.
    expect_pulse_write(0, 1'b1, 2, 0, 32'h0004_0000, 4'hF, 1'b1, "word 0 to half 1 once active");
    expect_pulse_write(0, 1'b1, 2, 3, 32'h0000_0001, 4'hF, 1'b1, "word 3 to half 1 once active");
    expect_pulse_read(0, 1'b1, 0, 0, 32'h0004_0100, "segment 0 of the active half 1");
    expect_pulse_read(0, 1'b1, 1, 1, (32'h1 << MAP_LAST_BIT) | 32'h0000_0300, "segment 1 of the active half 1");
    expect_pulse_read(0, 1'b1, 1, 3, 32'h0000_0040, "segment 1 of the active half 1");
    expect_pulse_read(0, 1'b1, 2, 0, 32'h0, "segment 2 of half 1 after refused writes");
    expect_pulse_write(0, 1'b0, 3, 0, 32'hFFFC_0001, 4'hF, 1'b0, "word 0 to the shadow half 0");
    expect_pulse_write(0, 1'b0, 3, 1, 32'h00FC_0002, 4'hF, 1'b0, "word 1 to the shadow half 0");
    expect_pulse_write(0, 1'b0, 3, 2, 32'h0000_0003, 4'hF, 1'b0, "word 2 to the shadow half 0");
    expect_pulse_write(0, 1'b0, 3, 3, 32'h0000_0004, 4'hF, 1'b0, "word 3 to the shadow half 0");
    expect_pulse_read(0, 1'b0, 3, 0, 32'hFFFC_0001, "segment of the longest duration in half 0");
    expect_pulse_read(0, 1'b0, 3, 1, 32'h00FC_0002, "segment of the longest duration in half 0");
    expect_pulse_read(0, 1'b0, 3, 2, 32'h0000_0003, "segment of the longest duration in half 0");
    expect_pulse_read(0, 1'b0, 3, 3, 32'h0000_0004, "segment of the longest duration in half 0");
    expect_pulse_read(0, 1'b1, 3, 0, 32'h0, "same segment of the active half");
    apb.write_ok(chan_addr(0, MAP_PULSE_CMD), 32'h1 << MAP_PULSE_SWAP);
    expect_pulse_state(0, map_state_word(0, 1, 1'b1, 1'b1, 1'b1), "second swap pending");
    expect_pulse_write(0, 1'b0, 4, 0, 32'h0004_0000, 4'hF, 1'b1, "word 0 to half 0 with the second swap pending");

    apb.write_ok(chan_addr(0, REG_CH_IRQ_ENABLE), 32'h0);
    apb.write_ok(chan_addr(0, MAP_PULSE_CTRL), 32'h0);
    apb.write_ok(chan_addr(0, MAP_PULSE_DELAY), 32'h0);
    commit_and_wait(32'h1 << COMMIT_CHAN_BIT, 40);
  endtask

  // RANDOM REGISTER TRAFFIC
  // Every shadowed and read-write register with its width, sign and reset value
  typedef struct {
    logic [17:0] addr;
    logic [31:0] mask;
    int          signed_width;  // 0 for unsigned fields
    logic [31:0] reset_value;
    bit          is_bank;
    int          bank_bit;
    bit          ranged;       // the written word must lie in range_low to range_high
    logic [31:0] range_low;
    logic [31:0] range_high;
    bit          leader;       // VS_CTRL, refused when [2:0] names no channel of the build
  } reg_entry_t;

  reg_entry_t reg_table[$];
  logic [31:0] reg_shadow[logic [17:0]];

  function automatic void add_reg(input logic [17:0] addr, input logic [31:0] mask, input int signed_width,
                                  input logic [31:0] reset_value, input int bank_bit);
    reg_entry_t entry;
    entry.addr = addr;
    entry.mask = mask;
    entry.signed_width = signed_width;
    entry.reset_value = reset_value;
    entry.is_bank = bank_bit >= 0;
    entry.bank_bit = bank_bit;
    entry.ranged = 1'b0;
    entry.range_low = 0;
    entry.range_high = 0;
    entry.leader = 1'b0;
    reg_table.push_back(entry);
    reg_shadow[addr] = reset_value;
  endfunction

  function automatic void add_ranged_reg(input logic [17:0] addr, input logic [31:0] reset_value,
                                         input logic [31:0] low, input logic [31:0] high, input int bank_bit);
    add_reg(addr, 32'hFFFF_FFFF, 0, reset_value, bank_bit);
    reg_table[$].ranged = 1'b1;
    reg_table[$].range_low = low;
    reg_table[$].range_high = high;
  endfunction

  function automatic bit reg_out_of_range(input reg_entry_t entry, input logic [31:0] data);
    return (entry.ranged && (data < entry.range_low || data > entry.range_high))
        || (entry.leader && 32'(data[2:0]) >= NUM_CHANNELS);
  endfunction

  // Refusals for the written value: the reserved mode, a range or leader, and SEL against pulsed operation
  function automatic bit reg_write_refused(input reg_entry_t entry, input logic [31:0] data);
    logic [17:0] bank;
    if (reg_out_of_range(entry, data)) return 1'b1;
    if (entry.addr < CHAN_BASE) return 1'b0;
    bank = {entry.addr[17:10], 10'h0};
    case (entry.addr[9:0])
      REG_CH_CTRL: return data[1:0] == 2'd3 || (data[1:0] == 2'd2 && reg_shadow[bank + MAP_PULSE_CTRL][0]);
      MAP_PULSE_CTRL: return data[0] && reg_shadow[bank + REG_CH_CTRL][1:0] == 2'd2;
      default: return 1'b0;
    endcase
  endfunction

  function automatic void build_reg_table();
    int bit_ctrl;
    int bit_synth;
    int bit_chan;
    reg_table.delete();
    reg_shadow.delete();
    bit_ctrl = COMMIT_CTRL_BIT;
    bit_synth = COMMIT_SYNTH_BIT;
    add_reg(global_addr(REG_IRQ_ENABLE), 32'h1F, 0, 0, -1);
    add_reg(global_addr(REG_OVR_IRQ_ENABLE), (32'h1 << NUM_INPUTS) - 1, 0, 0, -1);

    add_reg(ctrl_addr(REG_CTRL), 32'h1, 0, 0, bit_ctrl);
    add_reg(ctrl_addr(REG_PLL_KP), 32'hFFFF, 16, 0, bit_ctrl);
    add_reg(ctrl_addr(REG_PLL_KI), 32'hFFFF, 16, 0, bit_ctrl);
    add_reg(ctrl_addr(REG_PLL_CORR_LIMIT), 32'hFFFF_FFFF, 0, 0, bit_ctrl);
    add_reg(ctrl_addr(REG_PLL_LOCK_THRESHOLD), 32'h3_FFFF, 0, 0, bit_ctrl);
    add_reg(ctrl_addr(REG_MON_LOW), 32'hFFFF_FFFF, 0, 0, bit_ctrl);
    add_reg(ctrl_addr(REG_MON_HIGH), 32'hFFFF_FFFF, 0, 0, bit_ctrl);
    add_reg(ctrl_addr(REG_MON_DEBOUNCE), 32'hFFFF, 0, 16, bit_ctrl);
    add_reg(ctrl_addr(REG_HOLD_HISTORY), 32'h7, 0, 2, bit_ctrl);
    add_reg(ctrl_addr(REG_HOLD_QUALIFY), 32'hFFFF, 0, 0, bit_ctrl);
    for (int t = 0; t < 3; t++) begin
      add_reg(ctrl_addr(REG_REF_TAP + 12'(8 * t)), 32'h3_FFFF, 18, (t == 0) ? 32'h1_0000 : 0, bit_ctrl);
      add_reg(ctrl_addr(REG_REF_TAP + 12'(8 * t + 4)), 32'h3_FFFF, 18, 0, bit_ctrl);
    end
    for (int i = 0; i < NUM_INPUTS; i++) begin
      add_reg(ctrl_addr(REG_FE_TRIM + 12'(4 * i)), 32'hFFFF_FFFF, 0, 32'h8000_0000, bit_ctrl);
    end

    add_reg(synth_addr(REG_FREQ_LO), 32'hFFFF_FFFF, 0, 0, bit_synth);
    add_reg(synth_addr(REG_FREQ_HI), 32'hFFFF, 0, 0, bit_synth);
    add_reg(synth_addr(REG_ROT_STEP), 32'hFFFF_FFFF, 0, 0, bit_synth);
    add_reg(synth_addr(REG_ROT_COUNT), 32'hFFFF, 16, 0, bit_synth);
    add_reg(synth_addr(REG_ROT_INTERVAL), 32'hFFFF, 0, 1, bit_synth);

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      bit_chan = COMMIT_CHAN_BIT + ch;
      add_reg(chan_addr(ch, REG_CH_CTRL), 32'h3, 0, 0, bit_chan);
      add_reg(chan_addr(ch, REG_SP_AMP), 32'h3_FFFF, 0, 0, bit_chan);
      add_reg(chan_addr(ch, REG_SP_PHASE), 32'h3_FFFF, 0, 0, bit_chan);
      add_reg(chan_addr(ch, REG_RAMP_AMP_STEP), 32'h3_FFFF, 0, 0, bit_chan);
      add_reg(chan_addr(ch, REG_RAMP_PHASE_STEP), 32'h3_FFFF, 0, 0, bit_chan);
      for (int g = 0; g < 8; g++) add_reg(chan_addr(ch, REG_KP_RE + 10'(4 * g)), 32'hFFFF, 16, 0, bit_chan);
      add_reg(chan_addr(ch, REG_INT_LIMIT), 32'h1_FFFF, 0, 32'h1_FFFF, bit_chan);
      add_reg(chan_addr(ch, REG_OUT_LIMIT), 32'h1_FFFF, 0, 32'h1_FFFF, bit_chan);
      add_reg(chan_addr(ch, REG_RATIO), 32'h1F_1F1F, 0, 32'h101, bit_chan);
      for (int t = 0; t < 6; t++) begin
        add_reg(chan_addr(ch, REG_CAV_TAP + 10'(4 * t)), 32'h3_FFFF, 18, (t == 0) ? 32'h1_0000 : 0, bit_chan);
        add_reg(chan_addr(ch, REG_FWD_TAP + 10'(4 * t)), 32'h3_FFFF, 18, (t == 0) ? 32'h1_0000 : 0, bit_chan);
      end
      add_reg(chan_addr(ch, REG_COLLAPSE_THRESHOLD), 32'h3_FFFF, 0, 0, bit_chan);
      add_reg(chan_addr(ch, REG_COLLAPSE_FRAMES), 32'hFFFF, 0, 0, bit_chan);
      add_reg(chan_addr(ch, REG_FWD_THRESHOLD), 32'h3_FFFF, 0, 32'h3_FFFF, bit_chan);
      add_reg(chan_addr(ch, REG_FWD_FRAMES), 32'hFFFF, 0, 0, bit_chan);
      add_reg(chan_addr(ch, REG_TUNER_CTRL), 32'hF1, 0, 0, bit_chan);
      add_reg(chan_addr(ch, REG_TUNER_SETPOINT), 32'h3_FFFF, 0, 0, bit_chan);
      add_reg(chan_addr(ch, REG_TUNER_DEADBAND), 32'h3_FFFF, 0, 0, bit_chan);
      add_reg(chan_addr(ch, REG_TUNER_PULSE), 32'hFFFF_FFFF, 0, 0, bit_chan);
      add_reg(chan_addr(ch, REG_TUNER_MIN_AMP), 32'h3_FFFF, 0, 0, bit_chan);
      add_reg(chan_addr(ch, REG_CAPTURE_CTRL), 32'h0FFF_00F3, 0, 0, bit_chan);
      add_reg(chan_addr(ch, REG_SEL_PHASE), 32'h3_FFFF, 0, 0, bit_chan);
      add_reg(chan_addr(ch, REG_SEL_DELAY), 32'hFFFF, 0, 0, bit_chan);
      add_reg(chan_addr(ch, REG_SEL_MIN_AMP), 32'h3_FFFF, 0, 0, bit_chan);
      add_reg(chan_addr(ch, REG_SEL_AVG_LOG2), 32'hF, 0, 0, bit_chan);
      add_reg(chan_addr(ch, REG_SEL_WINDOW), 32'hFFFF_FFFF, 0, 0, bit_chan);
      add_reg(chan_addr(ch, REG_SEL_TUNER_DEADBAND), 32'hFFFF_FFFF, 0, 0, bit_chan);
      add_reg(chan_addr(ch, REG_FF_CTRL), 32'h7, 0, 0, bit_chan);
      add_ranged_reg(chan_addr(ch, REG_FF_ENTRY_LOG2), 0, 0, FF_ENTRY_LOG2_MAX, bit_chan);
      add_ranged_reg(chan_addr(ch, REG_FF_LENGTH), FF_LENGTH_RESET, 1, FF_LENGTH_MAX, bit_chan);
      add_reg(chan_addr(ch, REG_FF_DELAY), 32'hFFFF, 0, 0, bit_chan);
      add_ranged_reg(chan_addr(ch, REG_FF_ADVANCE), 0, 0, FF_ADVANCE_MAX, bit_chan);
      add_reg(chan_addr(ch, REG_FF_GAIN_RE), 32'hFFFF, 16, 0, bit_chan);
      add_reg(chan_addr(ch, REG_FF_GAIN_IM), 32'hFFFF, 16, 0, bit_chan);
      add_ranged_reg(chan_addr(ch, REG_FF_LEAK), 0, 0, FF_MAX_LEAK, bit_chan);
      add_reg(chan_addr(ch, REG_FF_LIMIT), 32'h1_FFFF, 0, 32'h1_FFFF, bit_chan);
      add_reg(chan_addr(ch, REG_FF_ERR_LIMIT), 32'h3_FFFF, 0, 0, bit_chan);
      add_reg(chan_addr(ch, REG_VS_CTRL), 32'h37, 0, 32'(ch), bit_chan);
      reg_table[$].leader = 1'b1;
      add_reg(chan_addr(ch, MAP_PULSE_CTRL), 32'h3, 0, 0, bit_chan);
      add_reg(chan_addr(ch, MAP_PULSE_DELAY), 32'hFFFF, 0, 0, bit_chan);
      add_reg(chan_addr(ch, REG_CH_IRQ_ENABLE), 32'hFFFF, 0, 0, -1);
    end
  endfunction

  function automatic logic [31:0] reg_read_value(input reg_entry_t entry, input logic [31:0] stored);
    logic [31:0] value;
    value = stored & entry.mask;
    if (entry.signed_width > 0 && value[entry.signed_width-1]) begin
      value |= ~((32'h1 << entry.signed_width) - 1);
    end
    return value;
  endfunction

  // The host keeps the applied word below 2^47, so the word is kept below it
  // and the PLL, whose random gains could pull it past, stays disabled.
  function automatic logic [31:0] legal_data(input reg_entry_t entry, input logic [31:0] data);
    if (entry.addr == synth_addr(REG_FREQ_HI)) data[15] = 1'b0;
    if (entry.addr == ctrl_addr(REG_CTRL)) data[0] = 1'b0;
    if (entry.addr >= CHAN_BASE && entry.addr[9:0] == REG_CAPTURE_CTRL) data[1:0] = 2'(data[1:0] % 3);
    return data;
  endfunction

  // A ratio the commit check accepts, and one that keeps p F below 2^47 q
  function automatic bit ratio_valid(input logic [31:0] ratio);
    int p;
    int q;
    int align;
    p = ratio[4:0];
    q = ratio[12:8];
    align = ratio[20:16];
    return p != 0 && q != 0 && align < q;
  endfunction

  // FEEDFORWARD MODEL
  // No trigger is ever written, so no pulse runs and both halves stay equal. The
  // clear after reset and one clear command make a channel busy until a read of
  // FF_STATE shows it idle, and window writes to a busy channel are not issued.
  longint random_table[MAX_CHANNELS][FF_ENTRIES][2];
  longint random_held_i[MAX_CHANNELS];
  int     random_latch_entry[MAX_CHANNELS];  // -1 without a latched Q word
  longint random_latch_q[MAX_CHANNELS];
  bit     random_busy[MAX_CHANNELS];
  longint random_busy_from[MAX_CHANNELS];

  function automatic void random_ff_reset();
    for (int ch = 0; ch < MAX_CHANNELS; ch++) begin
      for (int k = 0; k < FF_ENTRIES; k++) random_table[ch][k] = '{0, 0};
      random_held_i[ch] = 0;
      random_latch_entry[ch] = -1;
      random_latch_q[ch] = 0;
      random_busy[ch] = 1'b1;
      random_busy_from[ch] = 0;
    end
  endfunction

  task automatic random_ff_state(input int ch);
    logic [31:0] value;
    longint done;
    timed_read(chan_addr(ch, REG_FF_STATE), value, done);
    check((value & ~(32'h1 << FF_STATE_BUSY)) == 0 && (random_busy[ch] || !value[FF_STATE_BUSY]),
          $sformatf("FF_STATE of channel %0d reads %h in clock %0d, busy %0d", ch, value, done, random_busy[ch]));
    check(!value[FF_STATE_BUSY] || done < random_busy_from[ch] + 4 * FF_CLEAR_FRAMES,
          $sformatf("channel %0d busy in clock %0d, clear from clock %0d", ch, done, random_busy_from[ch]));
    if (!value[FF_STATE_BUSY]) random_busy[ch] = 1'b0;
  endtask

  task automatic random_ff_window(input int ch, output bit issued);
    logic [31:0] data;
    logic [31:0] value;
    logic [3:0] strb;
    bit err;
    bit q_word;
    bit write;
    int entry;
    int unsigned waits;
    longint expected;
    issued = 1'b0;
    entry = (($urandom_range(3, 0) == 0) ? $urandom_range(FF_ENTRIES - 1, 0) : $urandom_range(7, 0));
    q_word = $urandom_range(1, 0);
    write = $urandom_range(1, 0) == 1;
    if (write && random_busy[ch]) return;
    issued = 1'b1;
    data = $urandom;
    strb = ($urandom_range(4, 0) == 0) ? 4'($urandom_range(14, 0)) : 4'hF;
    ff_host_window(write, ff_host_entry_addr(ch, entry, q_word), data, strb, value, err, waits);
    check(waits == FF_TABLE_WAIT_STATES,
          $sformatf("window access %h took %0d wait states", ff_host_entry_addr(ch, entry, q_word), waits));
    if (write) begin
      check(err == (strb != 4'hF), $sformatf("window write %h strobes %h: pslverr %0d",
                                              ff_host_entry_addr(ch, entry, q_word), strb, err));
      if (strb == 4'hF) begin
        if (q_word) random_table[ch][entry] = '{random_held_i[ch], longint'($signed(data))};
        else random_held_i[ch] = longint'($signed(data));
        random_latch_entry[ch] = -1;
      end
    end else begin
      if (random_busy[ch]) expected = 0;
      else if (q_word && random_latch_entry[ch] == entry) expected = random_latch_q[ch];
      else expected = random_table[ch][entry][q_word];
      check(!err && longint'($signed(value)) == expected,
            $sformatf("window read %h gave %h err %0d, expected %h", ff_host_entry_addr(ch, entry, q_word), value,
                      err, 32'(expected)));
      if (!q_word && !random_busy[ch]) begin
        random_latch_entry[ch] = entry;
        random_latch_q[ch] = random_table[ch][entry][1];
      end
    end
  endtask

  task automatic random_ff_clear(input int ch);
    longint done;
    timed_write(chan_addr(ch, REG_FF_CMD), 32'h1 << FF_CMD_CLEAR, done);
    note($sformatf("feedforward clear of channel %0d in clock %0d", ch, done));
    for (int k = 0; k < FF_ENTRIES; k++) random_table[ch][k] = '{0, 0};
    random_latch_entry[ch] = -1;
    random_busy[ch] = 1'b1;
    random_busy_from[ch] = done + 2;
  endtask

  // PULSE TABLE MODEL
  // No trigger is ever accepted, so half 0 stays active and only half 1 takes writes. One swap
  // command leaves its channel pending for the rest of the run.
  logic [31:0] random_pulse_table[MAX_CHANNELS][2][MAP_PULSE_SEGMENTS][MAP_PULSE_WORDS];
  logic [31:0] random_pulse_held[MAX_CHANNELS][3];
  bit          random_pulse_written[MAX_CHANNELS][2][MAP_PULSE_SEGMENTS];
  longint      random_pulse_pending_from[MAX_CHANNELS];  // first clock with the pending bit, -1 for none
  int          random_pulse_accesses;
  int          random_pulse_landed;
  int          random_pulse_refused;

  function automatic void random_pulse_reset();
    for (int ch = 0; ch < MAX_CHANNELS; ch++) begin
      for (int half = 0; half < 2; half++) begin
        for (int segment = 0; segment < MAP_PULSE_SEGMENTS; segment++) begin
          for (int word = 0; word < MAP_PULSE_WORDS; word++) random_pulse_table[ch][half][segment][word] = '0;
          random_pulse_written[ch][half][segment] = 1'b0;
        end
      end
      for (int word = 0; word < 3; word++) random_pulse_held[ch][word] = '0;
      random_pulse_pending_from[ch] = -1;
    end
    random_pulse_accesses = 0;
    random_pulse_landed = 0;
    random_pulse_refused = 0;
  endfunction

  function automatic bit random_pulse_pending(input int ch, input longint clock);
    return random_pulse_pending_from[ch] >= 0 && clock >= random_pulse_pending_from[ch];
  endfunction

  task automatic random_pulse_state(input int ch);
    logic [31:0] value;
    logic [31:0] expected;
    longint done;
    timed_read(chan_addr(ch, MAP_PULSE_STATE), value, done);
    expected = (32'(done <= PULSE_CLEAR_LAST_CLOCK) << MAP_STATE_BUSY)
               | (32'(random_pulse_pending(ch, done)) << MAP_STATE_PENDING);
    check(value === expected, $sformatf("PULSE_STATE of channel %0d in clock %0d reads %h, expected %h", ch, done,
                                        value, expected));
  endtask

  // The command acts in the clock after the write, so the pending bit shows from the clock after that.
  task automatic random_pulse_command(input int ch, input logic [31:0] data);
    longint done;
    timed_write(chan_addr(ch, MAP_PULSE_CMD), data, done);
    if (data[MAP_PULSE_SWAP] && random_pulse_pending_from[ch] < 0) begin
      random_pulse_pending_from[ch] = done + 2;
      note($sformatf("swap command of channel %0d in clock %0d", ch, done));
    end
  endtask

  task automatic random_pulse_access(input int ch, input bit write, input bit half, input int segment, input int word);
    logic [31:0] data;
    logic [31:0] value;
    logic [31:0] expected;
    logic [17:0] addr;
    logic [3:0] strb;
    bit err;
    bit accepted;
    int unsigned waits;
    longint access;
    data = $urandom;
    // One in three words 0 and 1 carries no duration bits.
    if (word < 2 && $urandom_range(2, 0) == 0) data &= (word == 0) ? 32'h0003_FFFF : 32'hFF03_FFFF;
    strb = !write ? 4'h0 : ($urandom_range(4, 0) == 0) ? 4'($urandom_range(14, 0)) : 4'hF;
    addr = map_pulse_addr(ch, half, segment, word);
    pulse_window_timed(write, addr, data, strb, value, err, waits, access);
    random_pulse_accesses++;
    check(waits == PULSE_HOST_WAITS, $sformatf("pulse window access %h took %0d wait states", addr, waits));
    if (write) begin
      accepted = strb == 4'hF && access > PULSE_CLEAR_LAST_CLOCK && half == 1'b1 && !random_pulse_pending(ch, access)
                 && (word != 3 || pulse_held_duration(random_pulse_held[ch][0], random_pulse_held[ch][1]) != 0);
      check(err == !accepted, $sformatf("pulse window write %h <- %h strobes %h from clock %0d: pslverr %0d", addr, data,
                                        strb, access, err));
      if (!accepted) begin
        random_pulse_refused++;
      end else if (word < 3) begin
        random_pulse_held[ch][word] = data;
      end else begin
        for (int w = 0; w < 3; w++) random_pulse_table[ch][half][segment][w] = random_pulse_held[ch][w] & pulse_word_mask(w);
        random_pulse_table[ch][half][segment][3] = data & pulse_word_mask(3);
        random_pulse_written[ch][half][segment] = 1'b1;
        random_pulse_landed++;
      end
    end else begin
      expected = (access > PULSE_CLEAR_LAST_CLOCK) ? random_pulse_table[ch][half][segment][word] : 32'h0;
      check(!err && value === expected, $sformatf("pulse window read %h from clock %0d gave %h err %0d, expected %h",
                                                  addr, access, value, err, expected));
    end
  endtask

  // A single access, or half the time for a write, the four writes of a segment in order
  task automatic random_pulse_window(input int ch);
    bit write;
    bit half;
    int segment;
    write = $urandom_range(1, 0) == 1;
    half = write ? $urandom_range(3, 0) != 0 : $urandom_range(1, 0) == 1;
    segment = ($urandom_range(3, 0) == 0) ? $urandom_range(MAP_PULSE_SEGMENTS - 1, 0) : $urandom_range(7, 0);
    if (write && $urandom_range(1, 0) == 0) begin
      for (int word = 0; word < MAP_PULSE_WORDS; word++) random_pulse_access(ch, 1'b1, half, segment, word);
    end else begin
      random_pulse_access(ch, write, half, segment, $urandom_range(MAP_PULSE_WORDS - 1, 0));
    end
  endtask

  // Words 1 and 2 reach both RAM words of every segment, so the sweep shows the clear in every
  // word that no landing wrote. Landed segments are read whole.
  task automatic random_pulse_sweep();
    int reads;
    reads = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      for (int half = 0; half < 2; half++) begin
        for (int segment = 0; segment < MAP_PULSE_SEGMENTS; segment++) begin
          for (int word = 0; word < MAP_PULSE_WORDS; word++) begin
            if (word == 1 || word == 2 || random_pulse_written[ch][half][segment]) begin
              expect_pulse_read(ch, half, segment, word, random_pulse_table[ch][half][segment][word],
                                "pulse table after the random traffic");
              reads++;
            end
          end
        end
      end
    end
    note($sformatf("pulse table sweep: %0d reads in clock %0d", reads, clock_count));
  endtask

  task automatic test_apb_random();
    localparam int OPERATIONS = 4000;
    reg_entry_t entry;
    logic [31:0] data;
    logic [31:0] value;
    logic [31:0] banks;
    logic [3:0] strb;
    bit err;
    bit expect_err;
    int pick;
    int refused;
    int commits;
    int invalid_reads;
    int window_accesses;
    bit issued;
    bit write;
    int ch;

    check_map_figures();
    build_reg_table();
    random_ff_reset();
    random_pulse_reset();
    window_accesses = 0;
    refused = 0;
    commits = 0;
    invalid_reads = 0;

    // Pulse windows while the clear runs
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      random_pulse_state(ch);
      repeat (3) random_pulse_window(ch);
    end

    // Reset values of every register in the table
    foreach (reg_table[index]) begin
      expect_read(reg_table[index].addr, reg_read_value(reg_table[index], reg_table[index].reset_value),
                  "reset value");
    end

    for (int op = 0; op < OPERATIONS; op++) begin
      pick = $urandom_range(99, 0);
      entry = reg_table[$urandom_range(reg_table.size() - 1, 0)];
      if (op == OPERATIONS / 2) random_ff_clear($urandom_range(NUM_CHANNELS - 1, 0));
      if (op == 3 * OPERATIONS / 4) random_pulse_command($urandom_range(NUM_CHANNELS - 1, 0), 32'h1 << MAP_PULSE_SWAP);
      if (pick < 42) begin
        // Write, one in five with partial strobes
        data = $urandom;
        if (entry.addr[9:0] == REG_RATIO && $urandom_range(3, 0) != 0) begin
          data = ratio_word($urandom_range(31, 1), $urandom_range(31, 1), 0);
          data[20:16] = 5'($urandom_range(int'(data[12:8]) - 1, 0));
        end
        if (entry.ranged && $urandom_range(3, 0) != 0) data = $urandom_range(entry.range_high, entry.range_low);
        if (entry.leader && $urandom_range(3, 0) != 0) data[2:0] = 3'($urandom_range(NUM_CHANNELS - 1, 0));
        data = legal_data(entry, data);
        strb = ($urandom_range(4, 0) == 0) ? 4'($urandom_range(14, 0)) : 4'hF;
        expect_err = strb != 4'hF || reg_write_refused(entry, data);
        apb.transfer(1'b1, entry.addr, data, strb, value, err);
        check(err == expect_err, $sformatf("write %h strobes %h: pslverr %0d", entry.addr, strb, err));
        if (!expect_err) reg_shadow[entry.addr] = data;
        else refused++;
      end else if (pick < 74) begin
        apb.read(entry.addr, value, err);
        check(!err && value === reg_read_value(entry, reg_shadow[entry.addr]),
              $sformatf("read %h gave %h err %0d, expected %h", entry.addr, value, err,
                        reg_read_value(entry, reg_shadow[entry.addr])));
      end else if (pick < 82) begin
        // Table windows, feedforward state and action writes that act on nothing
        ch = $urandom_range(NUM_CHANNELS - 1, 0);
        case ($urandom_range(5, 0))
          0: random_ff_state(ch);
          1: expect_read(chan_addr(ch, REG_FF_COUNT), 32'h0, "FF_COUNT without triggers");
          2: begin
            read_chan(ch, REG_CH_STATUS, value);
            check((value & (32'h7 << CH_STATUS_FF_LEARNED)) == 0,
                  $sformatf("CH_STATUS %h of channel %0d with feedforward events", value, ch));
            check((value & (32'hF << MAP_PULSE_ENDED)) == 0,
                  $sformatf("CH_STATUS %h of channel %0d with pulse events", value, ch));
            expect_read(chan_addr(ch, REG_FF_CAUSE), 32'h0, "FF_CAUSE without triggers");
          end
          3: begin
            if ($urandom_range(1, 0) == 1) apb.write_ok(global_addr(REG_FF_TRIGGER), $urandom & ~32'h1);
            else apb.write_ok(chan_addr(ch, REG_FF_CMD), $urandom & ~32'h1);
            expect_read(global_addr(REG_FF_TRIGGER), 32'h0, "FF_TRIGGER reads zero");
            expect_read(chan_addr(ch, REG_FF_CMD), 32'h0, "FF_CMD reads zero");
          end
          default: begin
            random_ff_window(ch, issued);
            if (issued) window_accesses++;
          end
        endcase
      end else if (pick < 90) begin
        // Pulse windows, state and commands without triggers
        ch = $urandom_range(NUM_CHANNELS - 1, 0);
        case ($urandom_range(9, 0))
          0: random_pulse_state(ch);
          1: begin
            expect_read(chan_addr(ch, MAP_PULSE_COUNT), 32'h0, "PULSE_COUNT without triggers");
            expect_read(chan_addr(ch, MAP_PULSE_CMD), 32'h0, "PULSE_CMD reads zero");
          end
          2: random_pulse_command(ch, (random_pulse_pending_from[ch] >= 0) ? $urandom : $urandom & ~32'h1);
          default: random_pulse_window(ch);
        endcase
      end else if (pick < 95) begin
        // Addresses outside the map
        case ($urandom_range(6, 0))
          0: data = 32'(global_addr(12'h04C + 12'(4 * $urandom_range(900, 0))));
          1: data = 32'(ctrl_addr(REG_FE_TRIM + 12'(4 * (NUM_INPUTS + $urandom_range(20, 0)))));
          2: data = 32'(chan_addr(NUM_CHANNELS + $urandom_range(MAX_CHANNELS - NUM_CHANNELS, 0) % 8, 10'($urandom_range(255, 0) * 4)));
          3: data = 32'(chan_addr($urandom_range(NUM_CHANNELS - 1, 0), 10'h168 + 10'(4 * $urandom_range(40, 0))));
          4: data = 32'(chan_addr($urandom_range(NUM_CHANNELS - 1, 0), 10'h0E4 + 10'(4 * $urandom_range(6, 0))));
          5: begin
            // Table windows beyond the build, or the space past the pulse windows
            data = 32'(MAP_WINDOWS_END + 18'(4 * $urandom_range(1023, 0)));
            if (NUM_CHANNELS < MAX_CHANNELS && $urandom_range(2, 0) == 0) begin
              data = 32'(FF_TABLE_BASE + 18'(NUM_CHANNELS) * FF_TABLE_STRIDE
                         + 18'(4 * $urandom_range((MAX_CHANNELS - NUM_CHANNELS) * FF_TABLE_STRIDE / 4 - 1, 0)));
            end else if (NUM_CHANNELS < MAX_CHANNELS && $urandom_range(1, 0) == 0) begin
              data = 32'(MAP_PULSE_BASE + 18'(NUM_CHANNELS) * MAP_PULSE_STRIDE
                         + 18'(4 * $urandom_range((MAX_CHANNELS - NUM_CHANNELS) * MAP_PULSE_STRIDE / 4 - 1, 0)));
            end
          end
          default: data = 32'(synth_addr(12'h018 + 12'(4 * $urandom_range(1000, 0))));
        endcase
        if (data[17:0] >= chan_addr(MAX_CHANNELS, 0) && data[17:0] < FF_TABLE_BASE) data = 32'(MAP_WINDOWS_END);
        if (data[17:0] >= 18'h2_0000) data = 32'(MAP_WINDOWS_END + 18'(4 * $urandom_range(1023, 0)));
        write = $urandom_range(1, 0);
        apb.transfer(write, data[17:0], $urandom, 4'hF, value, err);
        check(err && apb.last_wait_states == 0 && (write || value === 32'h0),
              $sformatf("%s %h outside the map: err %0d, read %h after %0d wait states", write ? "write" : "read",
                        data[17:0], err, value, apb.last_wait_states));
        invalid_reads++;
      end else begin
        // Commit of the entry's bank, then wait for it to land
        if (!entry.is_bank) continue;
        banks = 32'h1 << entry.bank_bit;
        expect_err = 1'b0;
        if (entry.bank_bit >= COMMIT_CHAN_BIT) begin
          expect_err = !ratio_valid(reg_shadow[chan_addr(entry.bank_bit - COMMIT_CHAN_BIT, REG_RATIO)]);
        end
        apb.write(global_addr(REG_COMMIT), banks, err);
        check(err == expect_err, $sformatf("commit %h: pslverr %0d, expected %0d", banks, err, expect_err));
        if (entry.bank_bit >= COMMIT_CHAN_BIT) begin
          int ch;
          ch = entry.bank_bit - COMMIT_CHAN_BIT;
          note($sformatf("commit channel %0d in clock %0d: err %0d mode %0d pulse %h tuner %h ratio %h limits %h %h ap gains %h %h %h %h",
                         ch, clock_count, err, reg_shadow[chan_addr(ch, REG_CH_CTRL)][1:0],
                         reg_shadow[chan_addr(ch, MAP_PULSE_CTRL)][1:0], reg_shadow[chan_addr(ch, REG_TUNER_CTRL)] & 32'hF1,
                         reg_shadow[chan_addr(ch, REG_RATIO)], reg_shadow[chan_addr(ch, REG_INT_LIMIT)],
                         reg_shadow[chan_addr(ch, REG_OUT_LIMIT)], reg_shadow[chan_addr(ch, REG_AP_KP_AMP)],
                         reg_shadow[chan_addr(ch, REG_AP_KP_PHASE)], reg_shadow[chan_addr(ch, REG_AP_KI_AMP)],
                         reg_shadow[chan_addr(ch, REG_AP_KI_PHASE)]));
        end else if (entry.bank_bit == COMMIT_SYNTH_BIT) begin
          note($sformatf("commit synthesizer in clock %0d: err %0d word %h_%h step %h count %h interval %h",
                         clock_count, err, reg_shadow[synth_addr(REG_FREQ_HI)][15:0],
                         reg_shadow[synth_addr(REG_FREQ_LO)], reg_shadow[synth_addr(REG_ROT_STEP)],
                         reg_shadow[synth_addr(REG_ROT_COUNT)][15:0], reg_shadow[synth_addr(REG_ROT_INTERVAL)][15:0]));
        end else begin
          note($sformatf("commit %h in clock %0d: err %0d", banks, clock_count, err));
        end
        if (!err) begin
          // A shadow write while pending is refused unless it lands in the copy clock.
          apb.read(global_addr(REG_COMMIT), value, err);
          if (value & banks) begin
            data = legal_data(entry, ~reg_shadow[entry.addr]);
            apb.transfer(1'b1, entry.addr, data, 4'hF, value, err);
            check(err || !reg_write_refused(entry, data),
                  $sformatf("write %h <- %h accepted while pending, the value is refused", entry.addr, data));
            if (err) refused++;
            else reg_shadow[entry.addr] = data;
          end
          wait_commit_landed(banks, 400);
          commits++;
          // The rotator start clears itself once its commit has landed.
          if (entry.bank_bit == COMMIT_SYNTH_BIT) reg_shadow[synth_addr(REG_ROT_START)] = 0;
        end
      end
    end
    note($sformatf("random traffic: %0d operations, %0d refused writes, %0d commits, %0d accesses outside the map, %0d window accesses",
                   OPERATIONS, refused, commits, invalid_reads, window_accesses));
    note($sformatf("pulse windows: %0d accesses, %0d segments landed, %0d writes refused", random_pulse_accesses,
                   random_pulse_landed, random_pulse_refused));
    check(window_accesses > 50, "random traffic reached the table windows");
    check(random_pulse_accesses > 50, "random traffic reached the pulse windows");
    check(random_pulse_landed > 10, "random traffic landed pulse segments");
    check(random_pulse_refused > 10, "random traffic had pulse window writes refused");
    check(commits > 10, "random traffic landed commits");
    random_pulse_sweep();
  endtask

  // RATIO LOAD REFUSED
  // A ratio with p F at or above 2^47 q is refused at the load boundary.
  task automatic test_ratio_refuse();
    logic [31:0] value;
    plant_on = 1'b0;
    force_all_inputs(16'sd0);
    start_synth(48'h7000_0000_0000);
    apb.write_ok(chan_addr(1, REG_CH_IRQ_ENABLE), 32'h1 << CH_STATUS_RATIO_REFUSED);
    write_chan(1, REG_RATIO, ratio_word(26, 9, 7));
    write_chan(1, REG_SP_AMP, 32'd1234);
    commit_and_wait(32'h1 << (COMMIT_CHAN_BIT + 1), 400);
    read_chan(1, REG_CH_STATUS, value);
    check(value[CH_STATUS_RATIO_REFUSED], $sformatf("ratio_refused set, CH_STATUS %h", value));
    read_chan(1, REG_CH_STATE, value);
    check(!value[CH_STATE_RATIO_PENDING], "no ratio load pending after the refusal");
    check(irq === 1'b1, "irq_o from ratio_refused");
    expect_read(chan_addr(1, REG_RATIO), ratio_word(26, 9, 7), "shadow keeps the refused ratio");
    apb.write_ok(chan_addr(1, REG_CH_STATUS), 32'h1 << CH_STATUS_RATIO_REFUSED);
    wait_clocks(2);
    expect_read(chan_addr(1, REG_CH_STATUS), 32'h0, "ratio_refused cleared");
    check(irq === 1'b0, "irq_o low after the clear");

    // A valid ratio then loads.
    write_chan(1, REG_RATIO, ratio_word(1, 9, 7));
    commit_and_wait(32'h1 << (COMMIT_CHAN_BIT + 1), 400);
    expect_read(chan_addr(1, REG_CH_STATUS), 32'h0, "valid ratio loads without refusal");
    wait_clocks(100);
  endtask

  // OVERRANGE
  task automatic force_all_inputs(input sample_t value);
    for (int i = 0; i < NUM_INPUTS; i++) begin
      adc_forced[i] = 1'b1;
      adc_force_word[i] = {value, value};
    end
  endtask

  // Holds the word on one input for one clock
  task automatic pulse_input(input int unsigned input_index, input sample_pair_t word);
    @(posedge clk);
    #1;
    adc_force_word[input_index] = word;
    @(posedge clk);
    #1;
    adc_force_word[input_index] = '0;
  endtask

  task automatic test_overrange();
    logic [31:0] value;
    logic [31:0] all_inputs;

    plant_on = 1'b0;
    force_all_inputs(16'sd0);
    all_inputs = (32'h1 << NUM_INPUTS) - 1;
    wait_clocks(40);
    apb.write_ok(global_addr(REG_OVR_STATUS), 32'hFFFF_FFFF);
    expect_read(global_addr(REG_OVR_STATUS), 32'h0, "no overrange with quiet inputs");
    apb.write_ok(global_addr(REG_OVR_IRQ_ENABLE), all_inputs);
    expect_read(global_addr(REG_OVR_IRQ_ENABLE), all_inputs, "OVR_IRQ_ENABLE width");

    // Rail words on each input, both sample slots
    for (int i = 0; i < NUM_INPUTS; i++) begin
      pulse_input(i, {16'sd0, 16'sh7FFF});
      wait_clocks(12);
      expect_read(global_addr(REG_OVR_STATUS), 32'h1 << i, $sformatf("OVR_STATUS after +FS on input %0d", i));
      check(irq === 1'b1, $sformatf("irq_o with overrange on input %0d", i));
      apb.write_ok(global_addr(REG_OVR_STATUS), 32'h1 << i);
      wait_clocks(2);
      expect_read(global_addr(REG_OVR_STATUS), 32'h0, "OVR_STATUS cleared");
      check(irq === 1'b0, "irq_o low after the clear");
      pulse_input(i, {-16'sd32768, 16'sd0});
      wait_clocks(12);
      expect_read(global_addr(REG_OVR_STATUS), 32'h1 << i, $sformatf("OVR_STATUS after -FS on input %0d", i));
      apb.write_ok(global_addr(REG_OVR_STATUS), 32'h1 << i);
    end

    // Near-rail words are not flagged at unity gain
    pulse_input(1, {16'sd32766, -16'sd32767});
    wait_clocks(12);
    expect_read(global_addr(REG_OVR_STATUS), 32'h0, "no flag one LSB inside the rails");

    // Saturation of the trimmed word at a gain of about two
    apb.write_ok(ctrl_addr(REG_FE_TRIM + 12'd4), 32'hFFFF_0000);
    commit_and_wait(32'h1 << COMMIT_CTRL_BIT, 40);
    pulse_input(1, {16'sd16000, 16'sd0});
    wait_clocks(12);
    expect_read(global_addr(REG_OVR_STATUS), 32'h0, "no flag below the trimmed rail");
    pulse_input(1, {16'sd0, 16'sd17000});
    wait_clocks(12);
    expect_read(global_addr(REG_OVR_STATUS), 32'h2, "flag on trimmed saturation");
    apb.write_ok(global_addr(REG_OVR_STATUS), 32'h2);

    // Offset pushes a mid-scale word into saturation
    apb.write_ok(ctrl_addr(REG_FE_TRIM + 12'd4), 32'h8000_8000);  // offset -32768
    commit_and_wait(32'h1 << COMMIT_CTRL_BIT, 40);
    pulse_input(1, {16'sd100, 16'sd100});
    wait_clocks(12);
    expect_read(global_addr(REG_OVR_STATUS), 32'h2, "flag when the offset saturates the word");
    apb.write_ok(ctrl_addr(REG_FE_TRIM + 12'd4), 32'h8000_0000);
    commit_and_wait(32'h1 << COMMIT_CTRL_BIT, 40);
    wait_clocks(12);
    apb.write_ok(global_addr(REG_OVR_STATUS), 32'h2);
    expect_read(global_addr(REG_OVR_STATUS), 32'h0, "no flag once the trim is back at unity");

    // A clear in the same clock as a new event leaves the bit set
    adc_force_word[2] = {16'sh7FFF, 16'sh7FFF};
    wait_clocks(12);
    apb.write_ok(global_addr(REG_OVR_STATUS), 32'h4);
    expect_read(global_addr(REG_OVR_STATUS), 32'h4, "event during the clear wins");
    adc_force_word[2] = '0;
    wait_clocks(12);
    apb.write_ok(global_addr(REG_OVR_STATUS), 32'h4);
    expect_read(global_addr(REG_OVR_STATUS), 32'h0, "clear after the event ends");

    // Disabled interrupt
    apb.write_ok(global_addr(REG_OVR_IRQ_ENABLE), 32'h0);
    pulse_input(0, {16'sh7FFF, 16'sh7FFF});
    wait_clocks(12);
    expect_read(global_addr(REG_OVR_STATUS), 32'h1, "flag with the interrupt disabled");
    check(irq === 1'b0, "irq_o low while disabled");
    apb.write_ok(global_addr(REG_OVR_IRQ_ENABLE), 32'h1);
    wait_clocks(2);
    check(irq === 1'b1, "irq_o follows a late enable");
  endtask
