// Reference monitor against the loss, return and count rules, frame by frame
`timescale 1ns / 1ps
module tb_ub_ref_monitor;
  import ub_pkg::*;

  parameter int unsigned RANDOM_FRAMES = 20000;

  localparam int unsigned FRAME_CLOCKS = 4;
  localparam longint unsigned COUNT_MAX = 64'hFFFF_FFFF;

  // DUT SIGNALS
  logic        clk;
  logic        rst_n;
  ctrl_bank_t  ctrl;
  logic [31:0] power;
  logic        power_valid;
  logic        present;
  logic        hold;
  logic        loss;
  logic        ref_return;
  logic [31:0] dropout_count;

  ub_ref_monitor u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .ctrl_i         (ctrl),
    .power_i        (power),
    .power_valid_i  (power_valid),
    .present_o      (present),
    .hold_o         (hold),
    .loss_o         (loss),
    .return_o       (ref_return),
    .dropout_count_o(dropout_count)
  );

  initial clk = 1'b0;
  always #6.25 clk = ~clk;

  // REFERENCE RULES
  // The power of a frame below MON_LOW and not above MON_HIGH is a loss while present. While absent, a frame
  // above MON_HIGH extends the run and any other frame ends it, and a run of
  // max(MON_DEBOUNCE, 1) frames makes it present, which is a return event only after a
  // loss. Both comparisons are strict. Hold is an absence with the PLL enabled, once the
  // reference has been present in a clock with the PLL enabled since it was last enabled.
  bit              model_present;
  bit              model_lost;   // a loss was declared since reset
  bit              model_armed;  // present in some clock since the PLL was last enabled
  int unsigned     model_run;
  longint unsigned model_count;
  int unsigned     errors;
  int unsigned     losses;
  int unsigned     returns;
  int unsigned     equal_low;
  int unsigned     equal_high;
  int unsigned     broken_runs;
  int unsigned     inverted_kept;  // present frames below MON_LOW and above MON_HIGH
  int unsigned     held_clocks;
  int unsigned     unarmed_absent;
  int unsigned     disabled_absent;
  bit              checking;

  task automatic fail(input string message);
    errors++;
    $error("%0t: %s", $time, message);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  task automatic model_reset();
    model_present = 1'b0;
    model_lost    = 1'b0;
    model_armed   = 1'b0;
    model_run     = 0;
    model_count   = 0;
  endtask

  // Inputs change just after each rising edge, so the falling edge sees the values of
  // the clock and steps the model to the state the next edge must leave.
  always @(negedge clk) begin
    bit          expect_loss;
    bit          expect_return;
    bit          expect_arrive;
    int unsigned debounce;
    if (!rst_n) begin
      model_reset();
    end else if (checking) begin
      debounce      = (ctrl.mon_debounce == 0) ? 1 : int'(ctrl.mon_debounce);
      expect_loss   = power_valid && model_present && (power < ctrl.mon_low) &&
                      !(power > ctrl.mon_high);
      expect_arrive = power_valid && !model_present && (power > ctrl.mon_high) &&
                      (model_run + 1 >= debounce);
      expect_return = expect_arrive && model_lost;

      if (present !== model_present) begin
        fail($sformatf("present %b, expected %b", present, model_present));
      end
      if (hold !== (!model_present && ctrl.pll_enable && model_armed)) begin
        fail($sformatf("hold %b with present %b, enable %b, armed %b", hold, model_present,
                       ctrl.pll_enable, model_armed));
      end
      if (hold) held_clocks++;
      if (!model_present && ctrl.pll_enable && !model_armed) unarmed_absent++;
      if (!ctrl.pll_enable) begin
        model_armed = 1'b0;
      end else if (model_present) begin
        model_armed = 1'b1;
      end
      if (loss !== expect_loss) fail($sformatf("loss %b, expected %b", loss, expect_loss));
      if (ref_return !== expect_return) begin
        fail($sformatf("return %b, expected %b", ref_return, expect_return));
      end
      if (dropout_count !== 32'(model_count)) begin
        fail($sformatf("dropout count %0d, expected %0d", dropout_count, model_count));
      end
      if (!model_present && !ctrl.pll_enable) disabled_absent++;

      if (power_valid) begin
        if (model_present && power == ctrl.mon_low) equal_low++;
        if (model_present && power < ctrl.mon_low && power > ctrl.mon_high) inverted_kept++;
        if (!model_present && power == ctrl.mon_high) equal_high++;
        if (expect_loss) begin
          model_present = 1'b0;
          model_lost    = 1'b1;
          model_run     = 0;
          if (model_count != COUNT_MAX) model_count++;
          losses++;
        end else if (expect_arrive) begin
          model_present = 1'b1;
          model_run     = 0;
          if (expect_return) returns++;
        end else if (!model_present) begin
          if (power > ctrl.mon_high) begin
            model_run++;
          end else begin
            if (model_run != 0) broken_runs++;
            model_run = 0;
          end
        end
      end
    end
  end

  // DRIVERS
  task automatic frame(input longint unsigned value);
    power       <= 32'(value);
    power_valid <= 1'b1;
    @(posedge clk);
    power_valid <= 1'b0;
    power       <= 32'($urandom);  // power between frames is never read
    repeat (FRAME_CLOCKS - 1) @(posedge clk);
  endtask

  task automatic frames(input int unsigned number, input longint unsigned value);
    repeat (number) frame(value);
  endtask

  task automatic expect_state(input bit want_present, input longint unsigned want_count,
                              input string what);
    @(negedge clk);
    if (present !== want_present || dropout_count !== 32'(want_count)) begin
      fail($sformatf("%s: present %b count %0d, expected %b and %0d", what, present,
                     dropout_count, want_present, want_count));
    end else begin
      $display("directed: %s", what);
    end
    @(posedge clk);
  endtask

  task automatic settings(input longint unsigned low, input longint unsigned high,
                          input int unsigned debounce);
    ctrl.mon_low      <= 32'(low);
    ctrl.mon_high     <= 32'(high);
    ctrl.mon_debounce <= 16'(debounce);
    @(posedge clk);
  endtask

  task automatic apply_reset(input int unsigned clocks);
    rst_n <= 1'b0;
    repeat (clocks) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // DIRECTED CASES
  task automatic test_directed();
    // absent after reset, and no loss is counted for it
    expect_state(1'b0, 0, "absent after reset");
    if (loss || ref_return || hold) fail("event or hold straight after reset");

    ctrl.pll_enable <= 1'b1;
    settings(1000, 5000, 4);
    frames(3, 6000);
    expect_state(1'b0, 0, "three frames above MON_HIGH are short of a debounce of 4");
    frame(5000);
    expect_state(1'b0, 0, "a frame equal to MON_HIGH ends the run");
    frames(3, 5001);
    expect_state(1'b0, 0, "the run starts again after the equal frame");
    frame(5001);
    expect_state(1'b1, 0, "first arrival on the fourth frame above MON_HIGH, without a return");

    frames(5, 1000);
    expect_state(1'b1, 0, "a frame equal to MON_LOW is no loss");
    frame(999);
    expect_state(1'b0, 1, "loss in the first frame below MON_LOW");
    frames(2, 999);
    expect_state(1'b0, 1, "a loss is counted once");

    // a return and a loss inside one slot of four frames
    settings(1000, 5000, 1);
    frame(9000);
    frame(10);
    frame(9000);
    frame(10);
    expect_state(1'b0, 3, "return and loss twice within one slot at a debounce of 1");
    settings(1000, 5000, 0);
    frame(5001);
    expect_state(1'b1, 3, "a debounce of 0 acts as 1");

    // the PLL enable gates hold only
    ctrl.pll_enable <= 1'b0;
    settings(1000, 5000, 2);
    frame(0);
    expect_state(1'b0, 4, "loss counted with the PLL disabled");
    if (hold) fail("hold with the PLL disabled");
    frames(2, 7000);
    expect_state(1'b1, 4, "return with the PLL disabled");
    frame(0);
    ctrl.pll_enable <= 1'b1;
    @(posedge clk);
    @(negedge clk);
    if (hold) fail("hold before the reference was present with the PLL enabled");
    @(posedge clk);
    frames(2, 7000);
    expect_state(1'b1, 5, "no hold for an absence before the reference was seen enabled");
    frame(0);
    @(negedge clk);
    if (!hold) fail("no hold for a loss after the reference was seen enabled");
    @(posedge clk);
    frames(2, 7000);
    expect_state(1'b1, 6, "hold for a loss once the reference was seen enabled");

    // MON_HIGH above the reference, corrected while absent
    frame(0);
    settings(1000, 32'hFFFF_FFFF, 3);
    frames(6, 8000);
    expect_state(1'b0, 7, "no return while MON_HIGH is above the reference");
    settings(1000, 5000, 3);
    frames(3, 8000);
    expect_state(1'b1, 7, "return once MON_HIGH is corrected");

    // MON_LOW above MON_HIGH: a power between them is neither loss nor return, so a
    // steady reference stays present, and a power below both is still a loss
    settings(9000, 5000, 1);
    frames(40, 8000);
    expect_state(1'b1, 7, "no loss between MON_HIGH and MON_LOW set the wrong way round");
    frame(5000);
    expect_state(1'b0, 8, "loss at MON_HIGH with MON_LOW above it");
    frames(3, 5000);
    expect_state(1'b0, 8, "no return at MON_HIGH with MON_LOW above it");
    frame(8000);
    expect_state(1'b1, 8, "return above MON_HIGH with MON_LOW above it");
    frames(40, 8000);
    expect_state(1'b1, 8, "present again and steady between the thresholds");

    // the count saturates, from a count placed near the top, which the count assertion
    // would report as a change without a loss
    settings(1000, 5000, 1);
    $assertoff(0, u_dut.a_count_on_loss);
    @(negedge clk);
    u_dut.count_q = 32'hFFFF_FFFE;
    model_count   = 64'hFFFF_FFFE;
    repeat (2) @(posedge clk);
    $asserton(0, u_dut.a_count_on_loss);
    frame(0);
    frame(9000);
    frame(0);
    frame(9000);
    expect_state(1'b1, COUNT_MAX, "the count saturates at 2^32 - 1");

    // reset in the middle of a run, and a frame in the first clock after it
    settings(1000, 5000, 3);
    frame(0);
    frames(2, 9000);
    @(posedge clk);
    apply_reset(1);
    power       <= 32'd9000;
    power_valid <= 1'b1;
    @(posedge clk);
    power_valid <= 1'b0;
    repeat (FRAME_CLOCKS - 1) @(posedge clk);
    expect_state(1'b0, 0, "reset clears presence, the run and the count");
    frames(2, 9000);
    expect_state(1'b1, 0, "the run restarts from the first frame after reset");
  endtask

  // RANDOM TRAFFIC
  task automatic test_random();
    longint unsigned value;
    int unsigned     choice;
    for (int unsigned f = 0; f < RANDOM_FRAMES; f++) begin
      if ($urandom_range(0, 199) == 0) begin
        ctrl.mon_low      <= 32'($urandom_range(0, ($urandom_range(0, 3) == 0) ? 9000 : 3000));
        ctrl.mon_high     <= 32'($urandom_range(2000, 6000));
        ctrl.mon_debounce <= 16'($urandom_range(0, 6));
      end
      if ($urandom_range(0, 499) == 0) ctrl.pll_enable <= ~ctrl.pll_enable;
      choice = $urandom_range(0, 9);
      if (choice == 0) begin
        value = ctrl.mon_low;
      end else if (choice == 1) begin
        value = ctrl.mon_high;
      end else if (choice < 4) begin
        value = $urandom_range(0, 2000);
      end else begin
        value = $urandom_range(4000, 9000);
      end
      if ($urandom_range(0, 2999) == 0) begin
        power_valid <= 1'b0;
        apply_reset($urandom_range(1, 3));
        $display("reset during random traffic after frame %0d", f);
      end
      frame(value);
    end
    $display("random: %0d frames, %0d losses, %0d returns, %0d broken runs", RANDOM_FRAMES,
             losses, returns, broken_runs);
    $display("random: power equal to MON_LOW %0d, to MON_HIGH %0d, kept between inverted thresholds %0d",
             equal_low, equal_high, inverted_kept);
    $display("random: hold clocks %0d, absent before arming %0d, absent with the PLL disabled %0d",
             held_clocks, unarmed_absent, disabled_absent);
    if (losses < 100 || returns < 100 || broken_runs < 20 || equal_low < 10 || equal_high < 10 ||
        inverted_kept < 10 ||
        held_clocks == 0 || unarmed_absent == 0 || disabled_absent == 0) begin
      fail("random traffic missed a case");
    end
  endtask

  // SEQUENCE
  initial begin
    errors          = 0;
    losses          = 0;
    returns         = 0;
    equal_low       = 0;
    equal_high      = 0;
    broken_runs     = 0;
    inverted_kept   = 0;
    held_clocks     = 0;
    unarmed_absent  = 0;
    disabled_absent = 0;
    checking        = 1'b0;
    ctrl            = '0;
    ctrl.mon_debounce = 16'd16;
    power           = '0;
    power_valid     = 1'b0;
    model_reset();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n    <= 1'b1;
    checking = 1'b1;
    @(posedge clk);

    test_directed();
    test_random();

    repeat (4) @(posedge clk);
    $display("losses %0d, returns %0d", losses, returns);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
