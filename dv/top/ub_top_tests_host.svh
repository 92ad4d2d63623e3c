// Register interface, status and overrange tests, included inside ub_top_tb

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

  task automatic test_apb();
    logic [31:0] value;
    logic [31:0] shadow;
    bit err;
    int unsigned waits;
    longint issued;

    // First access after release: setup in clock 0, completion in clock 1
    check(clock_count == 0, "apb test starts in clock 0");
    expect_read(global_addr(REG_ID), ID_VALUE, "ID in the first access");
    expect_read(global_addr(REG_BUILD),
                {REVISION, 8'(NUM_INPUTS), 8'(NUM_CHANNELS)}, "BUILD");

    // TIMESTAMP
    @(negedge clk);
    issued = clock_count;
    apb.read_ok(global_addr(REG_TIMESTAMP_LO), value);
    check(value == 32'(issued + 2),
          $sformatf("TIMESTAMP_LO read %0d, access completed in clock %0d", value, issued + 2));
    expect_read(global_addr(REG_TIMESTAMP_HI), 32'h0, "TIMESTAMP_HI");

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
    expect_read(chan_addr(0, REG_CH_IRQ_ENABLE), 32'hFFF, "CH_IRQ_ENABLE width");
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

    // ERROR RESPONSES
    expect_error(1'b0, global_addr(12'h00C), 4'h0, "gap in the global registers");
    expect_error(1'b0, global_addr(12'h04C), 4'h0, "past the global registers");
    expect_error(1'b0, 18'h0_3000, 4'h0, "unmapped region");
    expect_error(1'b0, ctrl_addr(12'h028), 4'h0, "gap in the control bank");
    expect_error(1'b0, ctrl_addr(REG_FE_TRIM + 12'(4 * NUM_INPUTS)), 4'h0, "input beyond the build");
    expect_error(1'b0, synth_addr(12'h018), 4'h0, "past the synthesizer bank");
    expect_error(1'b0, chan_addr(0, 10'h0DC), 4'h0, "past the channel bank");
    expect_error(1'b0, chan_addr(0, 10'h15C), 4'h0, "past the channel registers");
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
    expect_error(1'b1, chan_addr(0, REG_VS_CTRL), 4'h7, "VS_CTRL partial strobes");
    expect_error(1'b1, CAPTURE_BASE, 4'hF, "write to a capture window");
    expect_error(1'b1, chan_addr(0, REG_SP_AMP), 4'h7, "partial strobes");
    expect_error(1'b1, chan_addr(0, REG_SP_AMP), 4'h0, "no strobes");
    expect_read(chan_addr(0, REG_SP_AMP), 32'h0, "SP_AMP after refused writes");
    expect_read(global_addr(REG_ID), ID_VALUE, "ID after a refused write");
    expect_read(chan_addr(0, REG_REARM), 32'h0, "REARM reads zero");
    expect_read(chan_addr(0, REG_CAPTURE_CMD), 32'h0, "CAPTURE_CMD reads zero");
    expect_read(chan_addr(0, REG_FF_CMD), 32'h0, "FF_CMD reads zero");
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
      expect_error(1'b0, FF_TABLE_BASE + 18'(NUM_CHANNELS) * FF_TABLE_STRIDE, 4'h0, "table window beyond the build");
      expect_error(1'b1, FF_TABLE_BASE + 18'(MAX_CHANNELS) * FF_TABLE_STRIDE - 18'h4, 4'hF,
                   "table window beyond the build");
    end
    expect_error(1'b0, FF_TABLE_BASE + 18'(MAX_CHANNELS) * FF_TABLE_STRIDE, 4'h0, "past the table windows");
    expect_error(1'b1, 18'h1_FFFC, 4'hF, "past the table windows");

    // A trigger while busy is refused on an enabled channel.
    apb.write_ok(chan_addr(0, REG_CH_IRQ_ENABLE), 32'h1 << CH_STATUS_FF_REFUSED);
    apb.write_ok(chan_addr(0, REG_FF_CTRL), 32'h1 << FF_CTRL_ENABLE);
    apb.write_ok(global_addr(REG_COMMIT), 32'h1 << COMMIT_CHAN_BIT);
    wait_commit_landed(32'h1 << COMMIT_CHAN_BIT, 40);
    apb.write_ok(global_addr(REG_FF_TRIGGER), 32'h1 << FF_TRIGGER_BIT);
    wait_clocks(2);
    expect_read(chan_addr(0, REG_CH_STATUS), 32'h1 << CH_STATUS_FF_REFUSED, "ff_refused while busy");
    check(irq === 1'b1, "irq_o from ff_refused");
    expect_read(chan_addr(0, REG_FF_COUNT), 32'h0, "no pulse while busy");
    apb.write_ok(chan_addr(0, REG_CH_STATUS), 32'h1 << CH_STATUS_FF_REFUSED);
    wait_clocks(2);
    expect_read(chan_addr(0, REG_CH_STATUS), 32'h0, "ff_refused cleared");
    check(irq === 1'b0, "irq_o low after the clear");
    apb.write_ok(chan_addr(0, REG_CH_IRQ_ENABLE), 32'h0);
    apb.write_ok(chan_addr(0, REG_FF_CTRL), 32'h0);
    apb.write_ok(global_addr(REG_COMMIT), 32'h1 << COMMIT_CHAN_BIT);
    wait_commit_landed(32'h1 << COMMIT_CHAN_BIT, 40);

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
    apb.write_ok(global_addr(REG_COMMIT), 32'h1 << COMMIT_CHAN_BIT);
    wait_commit_landed(32'h1 << COMMIT_CHAN_BIT, 40);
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
      add_reg(chan_addr(ch, REG_CH_IRQ_ENABLE), 32'hFFF, 0, 0, -1);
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
    int ch;

    build_reg_table();
    random_ff_reset();
    window_accesses = 0;
    refused = 0;
    commits = 0;
    invalid_reads = 0;

    // Reset values of every register in the table
    foreach (reg_table[index]) begin
      expect_read(reg_table[index].addr, reg_read_value(reg_table[index], reg_table[index].reset_value),
                  "reset value");
    end

    for (int op = 0; op < OPERATIONS; op++) begin
      pick = $urandom_range(99, 0);
      entry = reg_table[$urandom_range(reg_table.size() - 1, 0)];
      if (op == OPERATIONS / 2) random_ff_clear($urandom_range(NUM_CHANNELS - 1, 0));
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
        expect_err = strb != 4'hF || (entry.addr >= CHAN_BASE && entry.addr[9:0] == REG_CH_CTRL && data[1:0] == 2'd3)
                     || reg_out_of_range(entry, data);
        apb.transfer(1'b1, entry.addr, data, strb, value, err);
        check(err == expect_err, $sformatf("write %h strobes %h: pslverr %0d", entry.addr, strb, err));
        if (!expect_err) reg_shadow[entry.addr] = data;
        else refused++;
      end else if (pick < 80) begin
        apb.read(entry.addr, value, err);
        check(!err && value === reg_read_value(entry, reg_shadow[entry.addr]),
              $sformatf("read %h gave %h err %0d, expected %h", entry.addr, value, err,
                        reg_read_value(entry, reg_shadow[entry.addr])));
      end else if (pick < 88) begin
        // Table windows, feedforward state and action writes that act on nothing
        ch = $urandom_range(NUM_CHANNELS - 1, 0);
        case ($urandom_range(5, 0))
          0: random_ff_state(ch);
          1: expect_read(chan_addr(ch, REG_FF_COUNT), 32'h0, "FF_COUNT without triggers");
          2: begin
            read_chan(ch, REG_CH_STATUS, value);
            check((value & (32'h7 << CH_STATUS_FF_LEARNED)) == 0,
                  $sformatf("CH_STATUS %h of channel %0d with feedforward events", value, ch));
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
      end else if (pick < 94) begin
        // Addresses outside the map
        case ($urandom_range(6, 0))
          0: data = 32'(global_addr(12'h04C + 12'(4 * $urandom_range(900, 0))));
          1: data = 32'(ctrl_addr(REG_FE_TRIM + 12'(4 * (NUM_INPUTS + $urandom_range(20, 0)))));
          2: data = 32'(chan_addr(NUM_CHANNELS + $urandom_range(MAX_CHANNELS - NUM_CHANNELS, 0) % 8, 10'($urandom_range(255, 0) * 4)));
          3: data = 32'(chan_addr($urandom_range(NUM_CHANNELS - 1, 0), 10'h15C + 10'(4 * $urandom_range(40, 0))));
          4: data = 32'(chan_addr($urandom_range(NUM_CHANNELS - 1, 0), 10'h0DC + 10'(4 * $urandom_range(8, 0))));
          5: data = 32'(FF_TABLE_BASE + 18'(NUM_CHANNELS) * FF_TABLE_STRIDE + 18'(4 * $urandom_range(16383, 0)));
          default: data = 32'(synth_addr(12'h018 + 12'(4 * $urandom_range(1000, 0))));
        endcase
        if (data[17:0] >= chan_addr(MAX_CHANNELS, 0) && data[17:0] < FF_TABLE_BASE) data = 32'(18'h1_F000);
        if (data[17:0] >= 18'h2_0000) data = 32'(18'h1_C000 + 18'(4 * $urandom_range(4095, 0)));
        apb.transfer($urandom_range(1, 0) == 1, data[17:0], $urandom, 4'hF, value, err);
        check(err, $sformatf("access to %h outside the map: no pslverr", data[17:0]));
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
          note($sformatf("commit channel %0d in clock %0d: err %0d mode %0d ratio %h limits %h %h ap gains %h %h %h %h",
                         ch, clock_count, err, reg_shadow[chan_addr(ch, REG_CH_CTRL)],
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
    check(window_accesses > 50, "random traffic reached the table windows");
    check(commits > 10, "random traffic landed commits");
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
    apb.write_ok(global_addr(REG_COMMIT), 32'h1 << (COMMIT_CHAN_BIT + 1));
    wait_commit_landed(32'h1 << (COMMIT_CHAN_BIT + 1), 400);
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
    apb.write_ok(global_addr(REG_COMMIT), 32'h1 << (COMMIT_CHAN_BIT + 1));
    wait_commit_landed(32'h1 << (COMMIT_CHAN_BIT + 1), 400);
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
    apb.write_ok(global_addr(REG_COMMIT), 32'h1 << COMMIT_CTRL_BIT);
    wait_commit_landed(32'h1 << COMMIT_CTRL_BIT, 40);
    pulse_input(1, {16'sd16000, 16'sd0});
    wait_clocks(12);
    expect_read(global_addr(REG_OVR_STATUS), 32'h0, "no flag below the trimmed rail");
    pulse_input(1, {16'sd0, 16'sd17000});
    wait_clocks(12);
    expect_read(global_addr(REG_OVR_STATUS), 32'h2, "flag on trimmed saturation");
    apb.write_ok(global_addr(REG_OVR_STATUS), 32'h2);

    // Offset pushes a mid-scale word into saturation
    apb.write_ok(ctrl_addr(REG_FE_TRIM + 12'd4), 32'h8000_8000);  // offset -32768
    apb.write_ok(global_addr(REG_COMMIT), 32'h1 << COMMIT_CTRL_BIT);
    wait_commit_landed(32'h1 << COMMIT_CTRL_BIT, 40);
    pulse_input(1, {16'sd100, 16'sd100});
    wait_clocks(12);
    expect_read(global_addr(REG_OVR_STATUS), 32'h2, "flag when the offset saturates the word");
    apb.write_ok(ctrl_addr(REG_FE_TRIM + 12'd4), 32'h8000_0000);
    apb.write_ok(global_addr(REG_COMMIT), 32'h1 << COMMIT_CTRL_BIT);
    wait_commit_landed(32'h1 << COMMIT_CTRL_BIT, 40);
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
