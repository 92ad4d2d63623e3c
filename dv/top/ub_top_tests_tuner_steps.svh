// Tuner step count tests, included inside ub_top_tb

  function automatic bit tuner_steps_budget(input string name, output longint clocks);
    clocks = 0;
    case (name)
      "tuner-steps-wrap": clocks = 4000;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic run_tuner_steps_test(input string name, output bit known);
    known = 1'b1;
    case (name)
      "tuner-steps-wrap": test_tuner_steps_wrap();
      default: known = 1'b0;
    endcase
  endtask

  // SET-UP
  // The plant is off and every input holds a constant word on a zero
  // frequency word, so the detector phases are the tap angles and the tuner
  // steps every interval in one direction.
  localparam int STEPS_CAVITY_WORD = 6000;
  localparam int STEPS_FORWARD_WORD = 4000;
  localparam int STEPS_DEADBAND = 2184;  // 3 degrees
  localparam int STEPS_WIDTH = 3;
  localparam int STEPS_INTERVAL = 24;
  localparam int STEPS_PULSES = 6;
  localparam int STEPS_COUNTED_EDGE = 2;  // a step is counted this many edges after its pulse rises

  bit          steps_monitor_on;
  logic        steps_prev[NUM_CHANNELS];
  longint      steps_rise_edge[NUM_CHANNELS][$];
  logic        steps_rise_dir[NUM_CHANNELS][$];

  // PORT MONITOR
  // Sampled just after each rising edge, so a pulse first seen high here rose
  // at the edge that has just passed.
  always @(posedge clk) begin
    #1;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (rst_n && steps_monitor_on && tuner_step[ch] === 1'b1 && steps_prev[ch] !== 1'b1) begin
        steps_rise_edge[ch].push_back(clock_count - 1);
        steps_rise_dir[ch].push_back(tuner_dir[ch]);
      end
      steps_prev[ch] = tuner_step[ch];
    end
  end

  task automatic steps_write_tap(input int ch, input logic [9:0] offset, input real degrees);
    write_chan(ch, offset, 32'($rtoi($floor(65536.0 * $cos(degrees * PI / 180.0) + 0.5))));
    write_chan(ch, offset + 10'h4, 32'($rtoi($floor(65536.0 * $sin(degrees * PI / 180.0) + 0.5))));
  endtask

  task automatic steps_enable(input int ch, input bit enable);
    write_chan(ch, REG_TUNER_CTRL, 32'(enable) << TUNER_ENABLE_BIT);
    commit_and_wait(32'h1 << (COMMIT_CHAN_BIT + ch), 40);
  endtask

  task automatic steps_read(input int ch, input longint clock, input logic [31:0] expected, input string what);
    logic [31:0] value;
    longint done;
    timed_read(chan_addr(ch, REG_TUNER_STEPS), value, done);
    check(done == clock && value == expected,
          $sformatf("%s: TUNER_STEPS %h read in clock %0d, expected %h in clock %0d", what, value, done, expected, clock));
  endtask

  // LOAD AND WRAP
  // Loads the count while the tuner is disabled, enables it and follows
  // STEPS_PULSES pulses across the wrap. Each step is seen unchanged by a
  // read in the clock that ends with its counting edge, or changed by a read
  // one clock after that edge, alternating from pulse to pulse, and changed
  // by one more read after the edge. After the disable every pulse seen at
  // the port must be in the count.
  task automatic steps_follow(input int ch, input logic [31:0] load, input bit up);
    logic [31:0] count;
    logic [31:0] value;
    longint rise;
    longint counted;
    longint limit;
    int pulses;
    int wrong_dir;
    string what;

    what = $sformatf("channel %0d from %h %s", ch, load, up ? "up" : "down");
    apb.write_ok(chan_addr(ch, REG_TUNER_STEPS), load);
    expect_read(chan_addr(ch, REG_TUNER_STEPS), load, $sformatf("%s: loaded", what));
    steps_rise_edge[ch].delete();
    steps_rise_dir[ch].delete();
    steps_enable(ch, 1'b1);
    count = load;
    for (int k = 0; k < STEPS_PULSES; k++) begin
      limit = clock_count + 40 * STEPS_INTERVAL;
      while (steps_rise_edge[ch].size() <= k && clock_count < limit) begin
        @(posedge clk);
        #2;
      end
      check(steps_rise_edge[ch].size() > k, $sformatf("%s: pulse %0d by clock %0d", what, k, limit));
      if (steps_rise_edge[ch].size() <= k) return;
      rise = steps_rise_edge[ch][k];
      counted = rise + STEPS_COUNTED_EDGE;
      check(clock_count == rise + 1, $sformatf("%s: pulse %0d from edge %0d seen in clock %0d", what, k, rise, clock_count));
      check(steps_rise_dir[ch][k] === up, $sformatf("%s: pulse %0d with tuner_dir_o %b", what, k, steps_rise_dir[ch][k]));
      if (k % 2 == 0) begin
        steps_read(ch, counted, count, $sformatf("%s, pulse %0d, clock of the counting edge", what, k));
      end else begin
        @(posedge clk);
        #1;
      end
      count = up ? count + 1 : count - 1;
      steps_read(ch, counted + 1 + (k % 2 == 0), count, $sformatf("%s, pulse %0d, after the counting edge", what, k));
      if (k > 0) begin
        check(rise - steps_rise_edge[ch][k-1] == STEPS_INTERVAL,
              $sformatf("%s: pulse %0d rose %0d clocks after the one before, interval %0d", what, k,
                        rise - steps_rise_edge[ch][k-1], STEPS_INTERVAL));
      end
    end

    // Disable, then the whole count against the port
    steps_enable(ch, 1'b0);
    wait_clocks(2 * STEPS_INTERVAL);
    pulses = steps_rise_edge[ch].size();
    wrong_dir = 0;
    foreach (steps_rise_dir[ch][i]) if (steps_rise_dir[ch][i] !== up) wrong_dir++;
    check(pulses >= STEPS_PULSES && wrong_dir == 0,
          $sformatf("%s: %0d pulses at tuner_step_o, %0d with the wrong tuner_dir_o", what, pulses, wrong_dir));
    check(tuner_dir[ch] === up, $sformatf("%s: tuner_dir_o %b after the disable", what, tuner_dir[ch]));
    read_chan(ch, REG_TUNER_STEPS, value);
    count = up ? load + 32'(pulses) : load - 32'(pulses);
    check(value == count, $sformatf("%s: TUNER_STEPS %h after %0d pulses, expected %h", what, value, pulses, count));
    wait_clocks(4 * STEPS_INTERVAL);
    check(steps_rise_edge[ch].size() == pulses,
          $sformatf("%s: %0d pulses more after the disable", what, steps_rise_edge[ch].size() - pulses));
    note($sformatf("%s: %0d pulses, TUNER_STEPS %h", what, pulses, value));
  endtask

  // Channel 0 sees an error of +5 degrees and steps up from 0x7FFFFFFE,
  // channel 1 -5 degrees and steps down from 0x80000001, against a deadband
  // of 3 degrees.
  task automatic test_tuner_steps_wrap();
    real cavity_deg[2] = '{40.0, -60.0};
    real forward_deg[2] = '{35.0, -55.0};
    logic [31:0] load[2] = '{32'h7FFF_FFFE, 32'h8000_0001};
    logic [31:0] banks;

    plant_on = 1'b0;
    for (int i = 0; i < NUM_INPUTS; i++) begin
      adc_forced[i] = 1'b1;
      adc_force_word[i] = '0;
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      adc_force_word[1+2*ch] = {16'(STEPS_CAVITY_WORD), 16'(STEPS_CAVITY_WORD)};
      adc_force_word[2+2*ch] = {16'(STEPS_FORWARD_WORD), 16'(STEPS_FORWARD_WORD)};
    end
    banks = '0;
    for (int ch = 0; ch < 2; ch++) begin
      steps_write_tap(ch, REG_CAV_TAP, cavity_deg[ch]);
      steps_write_tap(ch, REG_FWD_TAP, forward_deg[ch]);
      write_chan(ch, REG_TUNER_DEADBAND, 32'(STEPS_DEADBAND));
      write_chan(ch, REG_TUNER_PULSE, 32'(STEPS_WIDTH) | (32'(STEPS_INTERVAL) << TUNER_INTERVAL_LSB));
      banks[COMMIT_CHAN_BIT+ch] = 1'b1;
    end
    commit_and_wait(banks, 40);
    steps_monitor_on = 1'b1;
    wait_clock(600);

    for (int ch = 0; ch < 2; ch++) begin
      check(steps_rise_edge[ch].size() == 0,
            $sformatf("channel %0d: %0d pulses before the enable", ch, steps_rise_edge[ch].size()));
      steps_follow(ch, load[ch], ch == 0);
    end
  endtask
