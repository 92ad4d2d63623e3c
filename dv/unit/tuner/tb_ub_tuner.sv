// Tuner steps against the phase error or the SEL estimate, deadband, pulse timing, stop conditions, count loads, followers and pulsed operation
module tb_ub_tuner;
  import ub_pkg::*;

  localparam int unsigned WATCHDOG_CLOCKS = 2000000;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  timing_t                      timing;
  chan_bank_t                   bank;
  pulse_flags_t                 pulse;
  polar_t                       cav_polar;
  logic                         cav_valid;
  logic        [   PHASE_W-1:0] fwd_phase;
  logic                         fwd_valid;
  logic signed [SEL_FREQ_W-1:0] sel_freq;
  logic                         sel_valid;
  logic                         sel_done;
  logic                         trip;
  logic                         follower;
  logic        [           1:0] limit_n;
  logic                         load;
  logic signed [          31:0] load_value;
  logic                         step;
  logic                         dir;
  logic                         moving;
  logic signed [          31:0] steps;

  always #5 clk = ~clk;

  // The mode-change strobe as the channel forms it, with the follower role
  // and pulsed operation
  loop_mode_e mode_q;
  logic       follower_q;
  logic       pulsed_q;
  logic       mode_change;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q     <= MODE_IQ;
      follower_q <= 1'b0;
      pulsed_q   <= 1'b0;
    end else begin
      mode_q     <= bank.mode;
      follower_q <= follower;
      pulsed_q   <= pulse.pulsed;
    end
  end

  assign mode_change = (bank.mode != mode_q) || (follower != follower_q) || (pulse.pulsed != pulsed_q);

  ub_tuner u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .timing_i     (timing),
      .bank_i       (bank),
      .pulse_i      (pulse),
      .mode_change_i(mode_change),
      .follower_i   (follower),
      .cav_polar_i  (cav_polar),
      .cav_valid_i  (cav_valid),
      .fwd_phase_i  (fwd_phase),
      .fwd_valid_i  (fwd_valid),
      .sel_freq_i   (sel_freq),
      .sel_valid_i  (sel_valid),
      .sel_done_i   (sel_done),
      .trip_i       (trip),
      .limit_ni     (limit_n),
      .load_i       (load),
      .load_value_i (load_value),
      .step_o       (step),
      .dir_o        (dir),
      .moving_o     (moving),
      .steps_o      (steps)
  );

`include "ub_unit_check.svh"

  int unsigned scenarios = 0;

  // DETECTOR FRAMES
  // The cavity frame comes at phase 1 and the forward frame of the same frame
  // at phase 3, two clocks later, as the channel's detector serves the sum
  // between them. Every value is driven at the falling edge for the clock
  // that the next rising edge ends, and the clocks are numbered so that the
  // cavity value of frame n comes in clock 4n + 34 and the forward value in
  // clock 4n + 36.
  localparam int unsigned CAV_PHASE = 1;
  localparam int unsigned FWD_PHASE = 3;
  localparam int unsigned FLAG_CLOCK = 1;
  localparam int unsigned CAV_CLOCK = 34;

  logic        [   PHASE_W-1:0] cav_phase_next;
  logic        [   PHASE_W-1:0] fwd_phase_next;
  logic        [   PHASE_W-1:0] fwd_phase_frame;  // taken with the cavity, so a frame never mixes two errors
  logic        [     AMP_W-1:0] cav_amp_next;
  int unsigned                  phase;
  longint                       clock_number;

  // PULSE PATTERN
  // Pulses repeat every pattern_period frames. A segment plays from frame
  // play_first to play_last of the period, with its tuner flag set from
  // flat_first to flat_last, and outside the segments the tuner flag is
  // left set, which must not count. The flags of sequencer frame n are those
  // of clock 4n + 1, and garbled flags show the opposite in the other three
  // clocks. A detector frame whose flag is clear takes the gap error and
  // amplitude instead of the set ones while the pattern runs.
  logic                         pulsed_set = 1'b0;
  logic                         pattern_on = 1'b0;
  logic                         garble = 1'b0;
  int unsigned                  pattern_period = 12;
  int unsigned                  play_first = 2;
  int unsigned                  play_last = 9;
  int unsigned                  flat_first = 4;
  int unsigned                  flat_last = 7;
  int signed                    gap_error = 0;
  logic        [     AMP_W-1:0] gap_amp = '0;
  logic                         flags_by_frame[longint];
  logic                         frame_playing;
  logic                         frame_tuner;
  logic                         presented_flagged;  // flag of the frame presented last

  // The tracker's estimate changes only with its done strobe. Between strobes
  // the estimate port carries noise, which the tuner must ignore.
  logic signed [SEL_FREQ_W-1:0] sel_freq_next;
  logic                         sel_done_next = 1'b0;

  always @(negedge clk) begin
    if (!rst_n || !sel_done_next) begin
      sel_freq <= SEL_FREQ_W'($urandom());
      sel_done <= 1'b0;
    end else begin
      sel_freq <= sel_freq_next;
      sel_done <= 1'b1;
      sel_done_next = 1'b0;
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      phase = 0;
      clock_number = 0;
      cav_valid <= 1'b0;
      fwd_valid <= 1'b0;
      timing    <= '0;
      pulse     <= '0;
      frame_playing = 1'b0;
      frame_tuner   = 1'b0;
      flags_by_frame.delete();
    end else begin
      logic   flagged;
      longint frame;
      clock_number++;
      timing             <= '0;
      timing.timestamp   <= 64'(clock_number);
      timing.frame_phase <= 2'(clock_number);
      timing.slot_phase  <= 4'(clock_number);
      timing.frame_last  <= clock_number % FRAME_CLOCKS == FRAME_CLOCKS - 1;
      timing.slot_last   <= clock_number % SLOT_CLOCKS == SLOT_CLOCKS - 1;

      if (clock_number % FRAME_CLOCKS == FLAG_CLOCK) begin
        frame         = (clock_number - FLAG_CLOCK) / FRAME_CLOCKS;
        frame_playing = pattern_on && frame % pattern_period inside {[play_first : play_last]};
        frame_tuner   = pattern_on && (!frame_playing ||
                                       frame % pattern_period inside {[flat_first : flat_last]});
        flags_by_frame[frame] = frame_playing && frame_tuner;
        pulse.playing <= frame_playing;
        pulse.tuner   <= frame_tuner;
      end else if (garble) begin
        pulse.playing <= !frame_playing;
        pulse.tuner   <= !frame_tuner;
      end else begin
        pulse.playing <= frame_playing;
        pulse.tuner   <= frame_tuner;
      end
      pulse.pulsed   <= pulsed_set;
      pulse.collapse <= 1'($urandom());
      pulse.capture  <= 1'b0;

      cav_valid <= phase == CAV_PHASE;
      fwd_valid <= phase == FWD_PHASE;
      if (phase == CAV_PHASE) begin
        flagged = 1'b0;
        if (clock_number >= CAV_CLOCK) begin
          frame = (clock_number - CAV_CLOCK) / FRAME_CLOCKS;
          if (flags_by_frame.exists(frame)) begin
            flagged = flags_by_frame[frame];
            flags_by_frame.delete(frame);
          end
        end
        presented_flagged = flagged;
        if (pattern_on && !flagged) begin
          cav_polar.phase <= fwd_phase_next + bank.tuner_setpoint + PHASE_W'(gap_error);
          cav_polar.amp   <= gap_amp;
          fwd_phase_frame = fwd_phase_next;
        end else begin
          cav_polar.phase <= cav_phase_next;
          cav_polar.amp   <= cav_amp_next;
          fwd_phase_frame = fwd_phase_next;
        end
      end else begin
        cav_polar <= polar_t'($urandom());
      end
      fwd_phase <= (phase == FWD_PHASE) ? fwd_phase_frame : PHASE_W'($urandom());
      phase = (phase + 1) % FRAME_CLOCKS;
    end
  end

  // PULSE MONITOR
  // Every pulse must have the set width, keep its direction, start a full
  // interval after the previous pulse or direction change, and move the count.
  int unsigned        pulses = 0;
  int unsigned        pulses_up = 0;
  int unsigned        pulses_down = 0;
  int unsigned        width_run = 0;
  int unsigned        pulse_width = 0;  // width in force when the pulse rose
  longint             last_rise = -1;
  longint             last_turn = -1;
  int unsigned        last_period = 0;  // interval in force at the last pulse or turn
  logic               step_q = 1'b0;
  logic               dir_q = 1'b0;
  // TUNER_STEPS takes each step at the second edge after the rising one, and a
  // load at an edge takes the loaded value plus the step due there.
  logic signed [31:0] expected_steps = 0;
  int                 step_due[longint];  // +1 or -1 by the edge that counts it
  longint             rise_edges[$];      // edge at which each pulse rose
  longint             turn_edges[$];      // edge at which the direction changed

  function automatic int unsigned eff_width();
    return (bank.tuner_pulse_width == 0) ? 1 : bank.tuner_pulse_width;
  endfunction

  function automatic int unsigned eff_period();
    return (bank.tuner_interval > eff_width()) ? bank.tuner_interval : eff_width() + 1;
  endfunction

  function automatic void monitor_reset();
    step_q         = 1'b0;
    dir_q          = 1'b0;
    last_rise      = -1;
    last_turn      = -1;
    width_run      = 0;
    expected_steps = 0;
    step_due.delete();
  endfunction

  // A pulse or direction change at this edge must follow the earlier one, at clock since, by
  // the interval in force at that one
  task automatic check_spacing(input longint since, input string what, input string earlier);
    if (since >= 0) begin
      check(clocks - since >= last_period, $sformatf("%s %0d clocks after %s, interval %0d", what,
                                                     clocks - since, earlier, last_period));
    end
  endtask

  always @(negedge rst_n) monitor_reset();

  always @(posedge clk) begin
    #1;
    if (!rst_n) begin
      monitor_reset();
      check(!step && !dir && steps == 0, "outputs during reset");
    end else begin
      // load and step due at the edge just passed, the load still as driven before it
      if (load) begin
        expected_steps = load_value;
      end
      if (step_due.exists(clocks)) begin
        expected_steps += step_due[clocks];
        step_due.delete(clocks);
      end
      check(steps == expected_steps, $sformatf("TUNER_STEPS %0d, expected %0d", steps, expected_steps));

      if (dir != dir_q) begin
        check(!step, "direction changed during a pulse");
        check_spacing(last_rise, "direction changed", "a pulse");
        check_spacing(last_turn, "direction changed", "the last change");
        last_turn   = clocks;
        last_period = eff_period();
        turn_edges.push_back(clocks);
      end
      if (step && !step_q) begin
        pulses++;
        if (dir) begin
          pulses_up++;
          step_due[clocks+2] = 1;
        end else begin
          pulses_down++;
          step_due[clocks+2] = -1;
        end
        check_spacing(last_rise, "pulse", "the last pulse");
        check_spacing(last_turn, "pulse", "a direction change");
        last_rise   = clocks;
        last_period = eff_period();
        pulse_width = eff_width();
        rise_edges.push_back(clocks);
        width_run   = 0;
      end
      if (step) begin
        width_run++;
      end
      if (!step && step_q) begin
        check(width_run == pulse_width, $sformatf(
              "pulse width %0d, expected %0d", width_run, pulse_width));
      end
      step_q = step;
      dir_q = dir;
    end
  end

  // WINDOW MODEL
  // Phase windows and their decisions in the locked modes and for a
  // follower, taken at the edge that ends each clock with the bank, strobe,
  // trip and flags of that clock. Inputs of a scenario that uses the model
  // must change at a falling edge or by a nonblocking assignment, so that
  // this block and the tuner see the same clock.
  typedef struct {
    longint at;     // rise of its first pulse, the edge ending clock c + 5 for a last frame in clock c
    int     value;  // +1 up, -1 down, 0 inside the deadband
  } decision_t;

  decision_t                 model_decisions[$];
  int unsigned               model_index = 0;  // frames taken by the window under way
  int unsigned               model_log2 = 0;
  longint                    model_deadband = 0;
  longint                    model_sum = 0;
  logic        [PHASE_W-1:0] model_cav_phase = '0;
  logic        [  AMP_W-1:0] model_cav_amp = '0;

  always @(posedge clk) begin
    logic                      windows_run;
    logic                      counts;
    logic signed [PHASE_W-1:0] error;
    longint                    average;
    if (!rst_n) begin
      model_index = 0;
      model_sum   = 0;
      model_decisions.delete();
    end else begin
      windows_run = bank.tuner_enable && (bank.mode != MODE_SEL || follower);
      if (mode_change || !windows_run) begin
        model_index = 0;
        model_sum   = 0;
      end

      if (fwd_valid && windows_run) begin
        counts = !pulse.pulsed || presented_flagged;
        if (trip || (counts && model_cav_amp < bank.tuner_min_amp)) begin
          model_index = 0;
          model_sum   = 0;
        end else if (counts) begin
          if (model_index == 0) begin
            model_log2     = bank.tuner_avg_log2;
            model_deadband = longint'(bank.tuner_deadband);
          end
          error = model_cav_phase - fwd_phase - bank.tuner_setpoint;
          model_sum += error;
          model_index++;
          if (model_index == 1 << model_log2) begin
            average = model_sum >>> model_log2;
            model_decisions.push_back('{
                at: longint'(clocks) + 6,
                value: (average > model_deadband) ? 1 : (average < -model_deadband) ? -1 : 0
            });
            model_index = 0;
            model_sum   = 0;
          end
        end
      end

      if (cav_valid) begin
        model_cav_phase = cav_polar.phase;
        model_cav_amp   = cav_polar.amp;
      end
    end
  end

  // SCENARIOS
  task automatic frames(input int unsigned n);
    repeat (n * FRAME_CLOCKS) @(negedge clk);
  endtask

  // Waits for the edge ending the clock of the first unflagged forward frame
  // after a flagged one, the start of the decay of a pulse
  task automatic decay_start();
    logic previous;
    previous = 1'b0;
    forever begin
      @(posedge clk iff fwd_valid);
      if (previous && !presented_flagged) begin
        break;
      end
      previous = presented_flagged;
    end
  endtask

  // Set the frame error e through the phases, with the setpoint applied too.
  task automatic set_error(input int signed error);
    logic [PHASE_W-1:0] base;
    base           = PHASE_W'($urandom());
    fwd_phase_next = base;
    cav_phase_next = base + bank.tuner_setpoint + PHASE_W'(error);
  endtask

  // Changes made here reach the cavity and the forward value of the same frame.
  task automatic frame_edge();
    @(posedge clk iff phase == CAV_PHASE);
  endtask

  // Waits for the edge that ends the clock of the nth forward frame from now.
  // A bank given with a nonblocking assignment right after it lands at that
  // edge, as a commit copies it, so that frame still sees the old bank.
  task automatic forward_frames(input int unsigned n);
    repeat (n) @(posedge clk iff fwd_valid);
  endtask

  // Disabled with the given window length and deadband, a held error for four
  // frames, so that a bank landing next starts from a settled tuner.
  task automatic idle_disabled(input logic [3:0] avg_log2, input int unsigned deadband,
                               input int signed error);
    bank.tuner_enable   = 1'b0;
    bank.tuner_avg_log2 = avg_log2;
    bank.tuner_deadband = PHASE_W'(deadband);
    frame_edge();
    set_error(error);
    frames(4);
  endtask

  // A stop of the given kind (0 trip, 1 amplitude below the minimum) on or off
  task automatic stop_condition(input int kind, input bit on);
    if (kind == 0) begin
      trip = on;
    end else begin
      cav_amp_next = on ? AMP_W'(999) : AMP_W'(1000);
    end
  endtask

  // LOADS
  // The load is driven from a falling edge for one clock, so it meets exactly one rising edge.
  int unsigned loads = 0;

  task automatic load_next_edge(input logic signed [31:0] value);
    load       = 1'b1;
    load_value = value;
    @(negedge clk);
    load       = 1'b0;
    load_value = $urandom();
    loads++;
  endtask

  // Load in the clock ending at the edge that counts a step (offset 0), one clock
  // earlier (-1) or one later (+1). Only a load after that edge leaves the step out.
  task automatic load_against_step(input int offset, input logic signed [31:0] value,
                                   input string what);
    logic signed [31:0] step_value;
    logic signed [31:0] expected;
    @(posedge step);
    step_value = dir ? 32'sd1 : -32'sd1;
    repeat (2 + offset) @(negedge clk);
    load_next_edge(value);
    @(negedge clk);
    expected = (offset <= 0) ? value + step_value : value;
    scenarios++;
    check(steps == expected, $sformatf("%s: load %h at step offset %0d, count %h, expected %h",
                                       what, value, offset, steps, expected));
  endtask

  // Load between steps, then the next step counts from the loaded value.
  task automatic load_then_step(input logic signed [31:0] value, input logic signed [31:0] expected,
                                input string what);
    @(posedge step);
    repeat (4) @(negedge clk);
    load_next_edge(value);
    scenarios++;
    check(steps == value, $sformatf("%s: load %h, count %h", what, value, steps));
    @(posedge step);
    repeat (3) @(negedge clk);
    check(steps == expected, $sformatf("%s: count %h after the next step, expected %h", what, steps,
                                       expected));
  endtask

  // SEL ESTIMATES
  // A completed tracker window: the estimate and the done strobe for one clock,
  // with the valid bit high. Returns once the edge ending the done clock has passed.
  task automatic sel_window(input logic signed [SEL_FREQ_W-1:0] value);
    sel_valid     = 1'b1;
    sel_freq_next = value;
    sel_done_next = 1'b1;
    wait (!sel_done_next);
    @(posedge clk);
    @(negedge clk);
  endtask

  // Counts the pulses over n frames, starting two clocks after the call so
  // that a pulse already decided does not count.
  task automatic expect_sel_pulses(input int unsigned n, input int unsigned low,
                                   input int unsigned high, input string what);
    int unsigned earlier;
    repeat (2) @(negedge clk);
    earlier = pulses;
    frames(n);
    expect_pulses(earlier, low, high, what);
  endtask

  task automatic expect_pulses(input int unsigned earlier, input int unsigned low,
                               input int unsigned high, input string what);
    scenarios++;
    check(pulses - earlier >= low && pulses - earlier <= high, $sformatf(
          "%s: %0d pulses, expected %0d to %0d", what, pulses - earlier, low, high));
  endtask

  // WINDOW RESTARTS
  // A restart that falls in the clock of a forward frame makes that frame
  // the first of the new window, with avg_log2 and TUNER_DEADBAND of the bank
  // of that clock. The enable and the trip restart the window in two steps:
  // the fall of the enable or the rise of the trip lands with the new fields
  // in the clock of a forward frame, and the restart follows at the offset.
  typedef enum int {
    RESTART_TO_AP,
    RESTART_TO_IQ,
    RESTART_JOIN,
    RESTART_LEAVE,
    RESTART_PULSED_ON,
    RESTART_PULSED_OFF,
    RESTART_ENABLE,
    RESTART_TRIP
  } restart_e;

  localparam int FIELD_CHANGES = 5;
  localparam int unsigned LOG2_BEFORE[FIELD_CHANGES] = '{2, 3, 2, 2, 2};
  localparam int unsigned LOG2_AFTER[FIELD_CHANGES] = '{3, 2, 2, 2, 3};
  localparam int unsigned DEADBAND_BEFORE[FIELD_CHANGES] = '{100, 100, 100, 200, 200};
  localparam int unsigned DEADBAND_AFTER[FIELD_CHANGES] = '{100, 100, 200, 100, 100};
  localparam int signed CHANGE_ERROR[FIELD_CHANGES] = '{5000, -5000, 150, 150, 150};

  // Waits from a falling edge for the rising edge after which a change shows
  // first in the clock offset clocks after a forward frame.
  task automatic edge_before_offset(input int unsigned offset);
    do begin
      @(negedge clk);
      #1;
    end while (phase != (FWD_PHASE + offset) % FRAME_CLOCKS);
    @(posedge clk);
  endtask

  task automatic restart_case(input restart_e kind, input int change, input int unsigned offset);
    string       name;
    chan_bank_t  landing;
    logic        pulsed_kind;
    logic        two_step;
    logic        found;
    int unsigned first_offset;
    int unsigned first_pulse;
    longint      strobe_edge;
    longint      last_event;
    int unsigned period;
    logic        dir_at_strobe;
    longint      expected;
    int          want;

    name = $sformatf("%s, avg_log2 %0d to %0d, deadband %0d to %0d, error %0d, offset %0d",
                     kind.name(), LOG2_BEFORE[change], LOG2_AFTER[change],
                     DEADBAND_BEFORE[change], DEADBAND_AFTER[change], CHANGE_ERROR[change], offset);
    pulsed_kind  = kind inside {RESTART_PULSED_ON, RESTART_PULSED_OFF};
    two_step     = kind inside {RESTART_ENABLE, RESTART_TRIP};
    first_offset = two_step ? 0 : offset;

    // Direction set up in I/Q mode
    @(negedge clk);
    bank.mode           = MODE_IQ;
    bank.tuner_enable   = 1'b1;
    bank.tuner_avg_log2 = 4'd2;
    bank.tuner_deadband = PHASE_W'(100);
    follower            = 1'b0;
    pulsed_set          = 1'b0;
    pattern_on          = 1'b0;
    trip                = 1'b0;
    frame_edge();
    set_error((CHANGE_ERROR[change] > 0) ? 5000 : -5000);
    frames(24);
    check(dir == (CHANGE_ERROR[change] > 0), $sformatf("%s: direction not set up", name));

    // State before the change, settled over two whole windows
    @(negedge clk);
    bank.mode           = (kind == RESTART_TO_IQ) ? MODE_AP : MODE_IQ;
    bank.tuner_avg_log2 = 4'(LOG2_BEFORE[change]);
    bank.tuner_deadband = PHASE_W'(DEADBAND_BEFORE[change]);
    follower            = kind == RESTART_LEAVE;
    pulsed_set          = kind == RESTART_PULSED_OFF;
    pattern_on          = pulsed_kind;
    gap_error           = CHANGE_ERROR[change];
    frame_edge();
    set_error(CHANGE_ERROR[change]);
    frames(pulsed_kind ? 72 : 24);

    // The change must fall inside a window, with no decision of the window
    // before it still on its way, and away from a pulse that the old
    // decision would start. A strobe frame of pulsed operation needs its flag.
    found = 1'b0;
    for (int tries = 0; tries < 2000 && !found; tries++) begin
      @(negedge clk);
      #1;
      found = phase == (FWD_PHASE + first_offset) % FRAME_CLOCKS &&
              model_index != 0 && model_index + 1 != 1 << model_log2 &&
              (!moving || longint'(clocks) - last_rise <= 12) &&
              (kind != RESTART_PULSED_ON || first_offset != 0 || presented_flagged);
    end
    check(found, $sformatf("%s: no clock inside a window for the change", name));
    model_decisions.delete();

    @(posedge clk);
    landing                = bank;
    landing.tuner_avg_log2 = 4'(LOG2_AFTER[change]);
    landing.tuner_deadband = PHASE_W'(DEADBAND_AFTER[change]);
    case (kind)
      RESTART_TO_AP:      landing.mode = MODE_AP;
      RESTART_TO_IQ:      landing.mode = MODE_IQ;
      RESTART_JOIN:       follower <= 1'b1;
      RESTART_LEAVE:      follower <= 1'b0;
      RESTART_PULSED_ON:  pulsed_set = 1'b1;  // driven at the next falling edge, in the same clock
      RESTART_PULSED_OFF: pulsed_set = 1'b0;
      RESTART_ENABLE:     landing.tuner_enable = 1'b0;
      default:            trip <= 1'b1;
    endcase
    bank <= landing;
    strobe_edge   = longint'(clocks) + 2;
    first_pulse   = rise_edges.size();
    last_event    = (last_rise > last_turn) ? last_rise : last_turn;
    period        = last_period;
    dir_at_strobe = dir;

    if (two_step) begin
      frames(3);
      edge_before_offset(offset);
      landing.tuner_enable = 1'b1;
      bank <= landing;
      trip <= 1'b0;
    end

    // Three windows, which in pulsed operation take four flagged frames in twelve
    frames(((kind == RESTART_PULSED_ON) ? 9 : 3) << LOG2_AFTER[change]);
    frames(12);

    // First pulse after the change against the first decision to step
    expected = -1;
    want     = 0;
    foreach (model_decisions[i]) begin
      if (expected < 0 && model_decisions[i].at >= strobe_edge && model_decisions[i].value != 0) begin
        expected = model_decisions[i].at;
        want     = model_decisions[i].value;
      end
    end
    scenarios++;
    if (expected < 0) begin
      check(rise_edges.size() == first_pulse, $sformatf(
            "%s: pulse at strobe edge + %0d, none expected", name,
            (rise_edges.size() > first_pulse) ? rise_edges[first_pulse] - strobe_edge : 0));
    end else begin
      check(dir_at_strobe == (want > 0), $sformatf("%s: direction not set before the change", name));
      check(expected - last_event >= period, $sformatf(
            "%s: an interval delays the first pulse", name));
      if (rise_edges.size() == first_pulse) begin
        check(1'b0, $sformatf("%s: no pulse, expected at strobe edge + %0d", name,
                              expected - strobe_edge));
      end else begin
        check(rise_edges[first_pulse] == expected, $sformatf(
              "%s: first pulse at strobe edge + %0d, expected + %0d", name,
              rise_edges[first_pulse] - strobe_edge, expected - strobe_edge));
      end
    end
  endtask

  // DECISIONS IN FLIGHT
  // A window whose last frame comes in clock c is decided at the edge ending
  // clock c + 4. A mode-change strobe or the enable low in clock c + 4 or
  // earlier leaves it undecided, and a later one clears the decision, with no
  // pulse or turn starting in its own clock. A start in clock s shows from
  // clock s + 1 and is recorded by the monitor as edge s, so the clocks below
  // are start clocks.
  typedef enum int {
    FLIGHT_MODE,
    FLIGHT_ROLE,
    FLIGHT_ENABLE
  } flight_change_e;

  localparam int FLIGHT_FIRST = -4;
  localparam int FLIGHT_LAST = 10;
  localparam int DECIDE_CLOCKS = 4;  // last frame to the deciding edge
  localparam int FLIGHT_WIDTH = 2;
  localparam int FLIGHT_INTERVAL = 4;
  localparam int FLIGHT_ERROR = 5000;
  localparam int FLIGHT_FIELDS = 2;
  localparam int FLIGHT_LOG2_AFTER[FLIGHT_FIELDS] = '{3, 2};
  localparam int FLIGHT_DEADBAND_AFTER[FLIGHT_FIELDS] = '{100, 6000};

  longint expected_starts[$];  // pulse starts by clock
  int     expected_signs[$];   // +1 up, -1 down, one per start
  longint expected_turns[$];
  int     expected_direction;
  longint expected_last_event;

  // Adds the turn and the pulse starts of a decision in force from clock
  // first up to clock stop, which it does not reach.
  function automatic void expect_decision(input int value, input longint first, input longint stop);
    longint start;
    if (value == 0) begin
      return;
    end
    start = first;
    if (start < expected_last_event + FLIGHT_INTERVAL) begin
      start = expected_last_event + FLIGHT_INTERVAL;
    end
    if (value != expected_direction) begin
      if (start >= stop) begin
        return;
      end
      expected_turns.push_back(start);
      expected_direction  = value;
      expected_last_event = start;
      start += FLIGHT_INTERVAL;
    end
    for (; start < stop; start += FLIGHT_INTERVAL) begin
      expected_starts.push_back(start);
      expected_signs.push_back(value);
      expected_last_event = start;
    end
  endfunction

  // Clocks as offsets from clock c, for comparison and messages
  function automatic string relative(input longint clocks_given[$], input longint c);
    string text;
    text = "";
    foreach (clocks_given[i]) begin
      if (clocks_given[i] >= c) begin
        text = {text, $sformatf(" c+%0d", clocks_given[i] - c)};
      end else begin
        text = {text, $sformatf(" c-%0d", c - clocks_given[i])};
      end
    end
    return (text == "") ? " none" : text;
  endfunction

  // Waits for the falling edge inside clock t, so that a change made there
  // shows first in clock t.
  task automatic falling_edge_in(input longint t);
    do begin
      @(negedge clk);
    end while (longint'(clocks) + 1 < t);
  endtask

  task automatic flight_case(input flight_change_e kind, input logic turn, input int fields,
                             input int k);
    string              name;
    int                 direction_before;
    int                 wanted;
    int                 following_value;
    logic               decided;
    longint             first_frame;
    longint             last_frame;
    longint             change;
    longint             restore;
    longint             clear_last;
    longint             in_force;
    longint             stop;
    longint             following_first;
    longint             following_last;
    longint             observe_end;
    int                 first_rise;
    int                 first_turn;
    int unsigned        earlier_up;
    int unsigned        earlier_down;
    int unsigned        expected_up;
    int unsigned        expected_down;
    logic signed [31:0] steps_before;
    logic signed [31:0] steps_expected;
    longint             seen_starts[$];
    longint             seen_turns[$];

    direction_before = ((k - FLIGHT_FIRST + fields) % 2 == 0) ? 1 : -1;
    wanted           = turn ? -direction_before : direction_before;
    name = $sformatf("%s, %s %s, change in clock c%s%0d, avg_log2 %0d and deadband %0d after",
                     kind.name(), turn ? "turn" : "step", (wanted > 0) ? "up" : "down",
                     (k < 0) ? "-" : "+", (k < 0) ? -k : k, FLIGHT_LOG2_AFTER[fields],
                     FLIGHT_DEADBAND_AFTER[fields]);

    // Direction set up, then an error of zero until no decision steps
    @(negedge clk);
    bank.mode              = MODE_IQ;
    bank.tuner_enable      = 1'b1;
    bank.tuner_avg_log2    = 4'd2;
    bank.tuner_deadband    = PHASE_W'(100);
    bank.tuner_pulse_width = 16'(FLIGHT_WIDTH);
    bank.tuner_interval    = 16'(FLIGHT_INTERVAL);
    follower               = 1'b0;
    frame_edge();
    set_error(direction_before * FLIGHT_ERROR);
    frames(24);
    check(dir == (direction_before > 0), $sformatf("%s: direction not set up", name));
    frame_edge();
    set_error(0);
    frames(12);

    // Window of the wanted error from its first frame
    do begin
      frame_edge();
      #1;
    end while (model_index != 0);
    set_error(wanted * FLIGHT_ERROR);
    forward_frames(1);
    #1;
    check(model_index == 1, $sformatf("%s: window not started", name));
    first_frame         = longint'(clocks);
    last_frame          = first_frame + longint'(FRAME_CLOCKS) * ((1 << bank.tuner_avg_log2) - 1);
    change              = last_frame + k;
    in_force            = last_frame + DECIDE_CLOCKS + 1;
    first_rise          = rise_edges.size();
    first_turn          = turn_edges.size();
    earlier_up          = pulses_up;
    earlier_down        = pulses_down;
    steps_before        = steps;
    expected_direction  = dir ? 1 : -1;
    expected_last_event = (last_rise > last_turn) ? last_rise : last_turn;
    check(in_force - expected_last_event >= FLIGHT_INTERVAL,
          $sformatf("%s: an interval delays the decision", name));

    // The change, with the fields of the following window
    falling_edge_in(change);
    check(longint'(clocks) + 1 == change, $sformatf("%s: change clock passed", name));
    bank.tuner_avg_log2 = 4'(FLIGHT_LOG2_AFTER[fields]);
    bank.tuner_deadband = PHASE_W'(FLIGHT_DEADBAND_AFTER[fields]);
    case (kind)
      FLIGHT_MODE: bank.mode = MODE_AP;
      FLIGHT_ROLE: follower = 1'b1;
      default:     bank.tuner_enable = 1'b0;
    endcase
    restore    = change;
    clear_last = change;

    // The enable comes back in the first clock of a slot, as a bank copy
    // brings it, after at least a slot low.
    if (kind == FLIGHT_ENABLE) begin
      repeat (SLOT_CLOCKS) @(negedge clk);
      @(posedge clk iff timing.slot_last);
      @(negedge clk);
      bank.tuner_enable = 1'b1;
      restore           = longint'(clocks) + 1;
      clear_last        = restore - 1;
    end

    // Following window from the first forward frame in or after the clock
    // that shows the change or the enable back
    following_first = restore;
    while ((following_first - first_frame) % longint'(FRAME_CLOCKS) != 0) begin
      following_first++;
    end
    following_last = following_first +
        longint'(FRAME_CLOCKS) * ((1 << FLIGHT_LOG2_AFTER[fields]) - 1);
    following_value = (FLIGHT_ERROR > FLIGHT_DEADBAND_AFTER[fields]) ? wanted : 0;
    observe_end = following_last + DECIDE_CLOCKS + 1 + FLIGHT_INTERVAL + 2;

    // Expected starts. A decision that no change clears holds until the
    // following window decides.
    expected_starts.delete();
    expected_signs.delete();
    expected_turns.delete();
    decided = change > last_frame + DECIDE_CLOCKS;
    if (decided) begin
      if (clear_last >= in_force) begin
        stop = (change > in_force) ? change : in_force;
      end else begin
        stop = following_last + DECIDE_CLOCKS + 1;
      end
      expect_decision(wanted, in_force, stop);
    end
    expect_decision(following_value, following_last + DECIDE_CLOCKS + 1, observe_end + 1);

    // Starts, turns, directions and the count seen through edge observe_end
    falling_edge_in(observe_end + 1);
    for (int i = first_rise; i < rise_edges.size(); i++) begin
      seen_starts.push_back(rise_edges[i]);
    end
    for (int i = first_turn; i < turn_edges.size(); i++) begin
      seen_turns.push_back(turn_edges[i]);
    end
    expected_up    = 0;
    expected_down  = 0;
    steps_expected = steps_before;
    foreach (expected_starts[i]) begin
      if (expected_signs[i] > 0) begin
        expected_up++;
      end else begin
        expected_down++;
      end
      if (expected_starts[i] + 2 <= observe_end) begin
        steps_expected += expected_signs[i];
      end
    end
    scenarios++;
    check(relative(seen_starts, last_frame) == relative(expected_starts, last_frame), $sformatf(
          "%s: pulses start in%s, expected in%s", name, relative(seen_starts, last_frame),
          relative(expected_starts, last_frame)));
    check(relative(seen_turns, last_frame) == relative(expected_turns, last_frame), $sformatf(
          "%s: direction changes start in%s, expected in%s", name,
          relative(seen_turns, last_frame), relative(expected_turns, last_frame)));
    check(pulses_up - earlier_up == expected_up && pulses_down - earlier_down == expected_down,
          $sformatf("%s: %0d pulses up and %0d down, expected %0d and %0d", name,
                    pulses_up - earlier_up, pulses_down - earlier_down, expected_up,
                    expected_down));
    check(dir == (expected_direction > 0), $sformatf("%s: direction %0d at the end", name, dir));
    check(steps == steps_expected, $sformatf("%s: TUNER_STEPS %0d, expected %0d from %0d", name,
                                             steps, steps_expected, steps_before));
  endtask

  // Enabled with four-frame windows, a deadband of 100 and pulses of 3 clocks every 20, a
  // cavity above the minimum amplitude, no trip and both limits released
  task automatic tuner_defaults();
    bank.tuner_enable      = 1'b1;
    bank.tuner_avg_log2    = 4'd2;
    bank.tuner_deadband    = PHASE_W'(100);
    bank.tuner_pulse_width = 16'd3;
    bank.tuner_interval    = 16'd20;
    bank.tuner_min_amp     = AMP_W'(1000);
    cav_amp_next           = AMP_W'(5000);
    trip                   = 1'b0;
    limit_n                = 2'b11;
  endtask

  initial begin
    int unsigned earlier;
    int unsigned earlier_up;
    int unsigned earlier_down;
    int unsigned count;
    logic        dir_seen;
    chan_bank_t  landing;

    bank                = '0;
    bank.tuner_setpoint = PHASE_W'(18'h2_0000);
    tuner_defaults();
    follower   = 1'b0;
    sel_valid  = 1'b0;
    load       = 1'b0;
    load_value = '0;
    cav_polar  = '0;
    fwd_phase  = '0;
    set_error(0);

    #23 rst_n = 1'b1;

    // Inside the deadband nothing moves.
    earlier = pulses;
    set_error(100);
    frames(200);
    expect_pulses(earlier, 0, 0, "error at the deadband");
    check(!moving, "moving inside the deadband");

    // Outside it the tuner turns up, waits an interval and steps every interval.
    earlier = pulses;
    set_error(101);
    frames(200);
    expect_pulses(earlier, 36, 40, "error above the deadband");
    check(dir && pulses_down == 0, "stepping up expected");

    // The error wraps, so a phase difference just past half a turn is negative.
    earlier = pulses;
    set_error(-20000);
    frames(200);
    check(!dir, "negative error did not turn down");
    expect_pulses(earlier, 34, 40, "wrapped negative error");

    // A reversal waits out the interval of the last pulse.
    bank.tuner_interval = 16'd300;
    set_error(5000);
    frames(150);
    set_error(-5000);
    frames(150);
    check(!dir, "reversal under a long interval did not turn down");
    bank.tuner_interval = 16'd20;

    // Averaging: -1 and 0 alternate, whose floor average is -1. Each error is
    // set between frames, clear of the clocks from a cavity value to its forward value.
    frame_edge();
    bank.tuner_deadband = '0;
    bank.tuner_avg_log2 = 4'd1;
    earlier = pulses;
    for (int n = 0; n < 100; n++) begin
      set_error((n % 2 == 0) ? -1 : 0);
      frames(1);
    end
    check(!dir, "floor average of -1 and 0 did not step down");
    expect_pulses(earlier, 10, 25, "floor average");

    // +3 and -3 cancel over a window of two, so nothing moves once settled.
    frame_edge();
    for (int n = 0; n < 4; n++) begin
      set_error(3);
      frames(1);
      set_error(-3);
      frames(1);
    end
    earlier = pulses;
    for (int n = 0; n < 100; n++) begin
      set_error((n % 2 == 0) ? 3 : -3);
      frames(1);
    end
    expect_pulses(earlier, 0, 1, "cancelling window");

    // Stop conditions: the upper limit switch, a trip and a low amplitude.
    bank.tuner_deadband = PHASE_W'(100);
    set_error(5000);
    frames(40);
    check(dir, "not turned up for the limit case");
    limit_n[1] = 1'b0;
    frames(2);
    earlier = pulses;
    frames(100);
    expect_pulses(earlier, 0, 0, "towards the low upper limit");
    check(!moving, "moving into the limit");
    limit_n[1] = 1'b1;
    limit_n[0] = 1'b0;
    earlier = pulses;
    frames(50);
    expect_pulses(earlier, 5, 10, "away from the low lower limit");
    limit_n[0] = 1'b1;

    trip = 1'b1;
    frames(2);
    earlier = pulses;
    frames(100);
    expect_pulses(earlier, 0, 0, "while tripped");
    trip = 1'b0;

    cav_amp_next = AMP_W'(999);
    frames(3);
    earlier = pulses;
    frames(100);
    expect_pulses(earlier, 0, 0, "amplitude below the minimum");
    cav_amp_next = AMP_W'(1000);
    earlier = pulses;
    frames(100);
    expect_pulses(earlier, 15, 20, "amplitude at the minimum");

    // A frame taken while tripped or below the minimum amplitude clears the window
    // and the decision. An error formed during the stop must leave no decision
    // behind, and a decision formed before it must not outlive it.
    bank.tuner_avg_log2 = 4'd6;
    for (int kind = 0; kind < 2; kind++) begin
      string name;
      name = (kind == 0) ? "trip" : "low amplitude";
      frame_edge();
      set_error(0);
      frames(200);
      frame_edge();
      stop_condition(kind, 1'b1);
      set_error(5000);
      frames(150);
      frame_edge();
      stop_condition(kind, 1'b0);
      set_error(0);
      earlier = pulses;
      frames(150);
      expect_pulses(earlier, 0, 0, $sformatf("error seen only during a %s", name));

      frame_edge();
      set_error(5000);
      frames(200);
      check(dir, $sformatf("not stepping up before the second %s", name));
      frame_edge();
      stop_condition(kind, 1'b1);
      frames(10);
      frame_edge();
      stop_condition(kind, 1'b0);
      earlier = pulses;
      frames(60);
      expect_pulses(earlier, 0, 0, $sformatf("within the first window after a %s", name));
      frames(20);
      expect_pulses(earlier, 1, 5, $sformatf("once a whole window follows a %s", name));
    end
    bank.tuner_avg_log2 = 4'd1;

    // A pulse that has started runs to its full width when a trip comes.
    bank.tuner_pulse_width = 16'd30;
    bank.tuner_interval    = 16'd40;
    @(posedge step);
    @(negedge clk);
    trip = 1'b1;
    frames(40);
    trip = 1'b0;

    // Enable low stops new pulses and keeps the direction and the count.
    bank.tuner_enable = 1'b0;
    frames(10);
    count    = steps;
    dir_seen = dir;
    earlier   = pulses;
    frames(100);
    expect_pulses(earlier, 0, 0, "disabled");
    check(steps == count && dir == dir_seen, "disable changed the direction or the count");
    bank.tuner_enable = 1'b1;

    // Width 0 acts as 1, and an interval below the width stretches to width + 1.
    bank.tuner_pulse_width = 16'd0;
    bank.tuner_interval    = 16'd0;
    earlier = pulses;
    frames(50);
    expect_pulses(earlier, 80, 100, "width 0 and interval 0");
    bank.tuner_pulse_width = 16'd7;
    bank.tuner_interval    = 16'd3;
    frames(50);

    // Reset in mid-pulse clears everything, and the first clock after it is quiet.
    // The reset spans a clock edge, because Verilator checks disable iff only at edges.
    @(posedge step);
    #2 rst_n = 1'b0;
    @(negedge clk);
    @(negedge clk) rst_n = 1'b1;
    @(negedge clk);
    check(!step && !dir && steps == 0 && !moving, "state after reset");
    earlier = pulses;
    set_error(-5000);
    frames(60);
    expect_pulses(earlier, 27, 30, "down after reset, no wait for the first step");

    // A load meeting a step in either direction keeps the step, and the count wraps both ways.
    bank.tuner_pulse_width = 16'd3;
    bank.tuner_interval    = 16'd20;
    frames(10);
    load_next_edge(32'sh1234_5678);
    check(steps == 32'sh1234_5678 || steps == 32'sh1234_5677, "load between steps");
    for (int offset = -1; offset <= 1; offset++) begin
      load_against_step(offset, 32'sh0000_1000, "down");
    end
    load_then_step(32'sh8000_0000, 32'sh7FFF_FFFF, "wrap down");
    load_against_step(0, 32'sh8000_0000, "wrap down in the counting clock");
    check(steps == 32'sh7FFF_FFFF, "no wrap down with the load");
    set_error(5000);
    frames(40);
    check(dir, "not stepping up for the loads");
    for (int offset = -1; offset <= 1; offset++) begin
      load_against_step(offset, -32'sd1000, "up");
    end
    load_then_step(32'sh7FFF_FFFF, 32'sh8000_0000, "wrap up");
    load_against_step(0, 32'sh7FFF_FFFF, "wrap up in the counting clock");
    check(steps == 32'sh8000_0000, "no wrap up with the load");

    // A load while disabled takes effect, and the count then holds.
    bank.tuner_enable = 1'b0;
    frames(10);
    @(negedge clk);
    load_next_edge(32'sd77);
    frames(20);
    check(steps == 32'sd77, "load while disabled");
    bank.tuner_enable = 1'b1;

    // BANKS LANDING AT A FRAME
    // A bank that lands with the enable, at the edge ending the clock of a
    // forward frame, leaves that frame out: it was formed with the old
    // setpoint. Variants 0 to 2 have a new error of 0 and windows of 1, 4 and
    // 16 frames, and variant 3 an error of -150 over 4 frames.
    bank.tuner_pulse_width = 16'd3;
    bank.tuner_interval    = 16'd20;
    for (int variant = 0; variant < 4; variant++) begin
      int signed new_error;
      new_error = (variant == 3) ? -150 : 0;
      idle_disabled(4'd6, 100, 5000);
      landing                = bank;
      landing.tuner_enable   = 1'b1;
      landing.tuner_avg_log2 = 4'((variant == 3) ? 2 : 2 * variant);
      landing.tuner_setpoint = bank.tuner_setpoint + PHASE_W'(5000 - new_error);
      forward_frames(1);
      bank <= landing;
      earlier    = pulses;
      earlier_up = pulses_up;
      frames(12 << landing.tuner_avg_log2);
      if (new_error == 0) begin
        expect_pulses(earlier, 0, 0, $sformatf("setpoint with the enable, average of 2^%0d", landing.tuner_avg_log2));
        check(!moving, "moving after a setpoint that landed with the enable");
      end else begin
        expect_pulses(earlier, 3, 12, "negative error with the enable");
        check(pulses_up == earlier_up && !dir, "stepped up after a negative setpoint landed with the enable");
      end
    end

    // A deadband landing in the clock of a window's first frame applies from
    // the next window. Windows of 32 frames start at frames 1, 33, 65 and 97
    // after the enable, and frame 65 still takes a deadband of 100.
    idle_disabled(4'd5, 100, 150);
    landing              = bank;
    landing.tuner_enable = 1'b1;
    forward_frames(1);
    bank <= landing;
    forward_frames(65);
    landing                = bank;
    landing.tuner_deadband = PHASE_W'(200);
    bank <= landing;
    forward_frames(35);
    earlier = pulses;
    forward_frames(24);
    expect_pulses(earlier, 4, 5, "window whose first frame came before a new deadband");
    forward_frames(20);
    check(!moving, "moving a window after the deadband rose above the error");

    // A setpoint landing in the clock of a frame applies from the next frame.
    // Eight frames of error 0 and eight of 1000 average exactly 500.
    for (int deadband = 499; deadband <= 500; deadband++) begin
      idle_disabled(4'd4, deadband, 0);
      landing              = bank;
      landing.tuner_enable = 1'b1;
      forward_frames(1);
      bank <= landing;
      forward_frames(8);
      landing                = bank;
      landing.tuner_setpoint = bank.tuner_setpoint - PHASE_W'(1000);
      bank <= landing;
      forward_frames(12);
      earlier = pulses;
      forward_frames(12);
      expect_pulses(earlier, (deadband < 500) ? 2 : 0, (deadband < 500) ? 3 : 0,
                    $sformatf("window of eight frames on each setpoint, deadband %0d", deadband));
      forward_frames(8);
      check(moving && dir, $sformatf("not stepping up on the second window, deadband %0d", deadband));
    end

    // A frame that comes in the last clock of a trip is a tripped frame, and
    // its error of -5000 must not reach the window after the trip. The
    // direction is up, so a decision down would show as a turn.
    bank.tuner_avg_log2 = 4'd2;
    bank.tuner_deadband = PHASE_W'(100);
    frame_edge();
    trip = 1'b1;
    set_error(-5000);
    frames(10);
    forward_frames(1);
    trip <= 1'b0;
    set_error(0);
    earlier = pulses;
    frames(40);
    expect_pulses(earlier, 0, 0, "error of a frame in the last clock of a trip");
    check(!moving && dir, "turned or moving after a trip with the error back at 0");

    // SELF-EXCITED MODE
    // The estimate replaces the phase windows. The phase error is held far
    // outside the phase deadband, so any step that the phase windows caused
    // would show. With an interval of 20 clocks, 100 frames hold 20 pulse starts.
    bank.mode = MODE_SEL;
    tuner_defaults();
    bank.sel_tuner_deadband = 32'd1000;
    sel_valid               = 1'b1;
    set_error(-5000);
    expect_sel_pulses(100, 0, 0, "SEL with no window, phase error outside the deadband");

    // Deadband edges in both signs
    sel_window(32'sd1000);
    expect_sel_pulses(100, 0, 0, "SEL estimate at the deadband");
    check(!moving, "moving with the SEL estimate at the deadband");
    sel_window(32'sd1001);
    expect_sel_pulses(100, 19, 21, "SEL estimate one above the deadband");
    check(dir && moving, "positive SEL estimate did not step up");
    sel_window(-32'sd1000);
    expect_sel_pulses(100, 0, 0, "SEL estimate at minus the deadband");
    sel_window(-32'sd1001);
    earlier_up = pulses_up;
    expect_sel_pulses(100, 18, 21, "SEL estimate one below minus the deadband");
    check(!dir && pulses_up == earlier_up, "negative SEL estimate did not step down");
    sel_window(32'sd0);
    expect_sel_pulses(100, 0, 0, "SEL estimate of zero");

    // Whole 32-bit compare. A phase LSB is 2^14 estimate LSB, so these pairs
    // differ by far less than one.
    bank.sel_tuner_deadband = 32'h0001_2345;
    sel_window(32'sh0001_2345);
    expect_sel_pulses(50, 0, 0, "SEL estimate equal to a deadband between phase LSBs");
    sel_window(32'sh0001_2346);
    expect_sel_pulses(50, 9, 11, "SEL estimate one above a deadband between phase LSBs");
    sel_window(-32'sh0001_2346);
    expect_sel_pulses(50, 8, 11, "SEL estimate one below minus a deadband between phase LSBs");
    check(!dir, "SEL full-resolution case did not step down");
    bank.sel_tuner_deadband = 32'h8000_0000;
    sel_window(32'sh8000_0000);
    expect_sel_pulses(50, 0, 0, "SEL estimate of -2^31 against a deadband of 2^31");
    bank.sel_tuner_deadband = 32'h7FFF_FFFF;
    sel_window(32'sh8000_0000);
    expect_sel_pulses(50, 9, 11, "SEL estimate of -2^31 against a deadband of 2^31 - 1");
    sel_window(32'sh7FFF_FFFF);
    expect_sel_pulses(50, 0, 0, "SEL estimate of 2^31 - 1 against a deadband of 2^31 - 1");
    bank.sel_tuner_deadband = 32'hFFFF_FFFF;
    sel_window(32'sh8000_0000);
    expect_sel_pulses(50, 0, 0, "SEL estimate of -2^31 against the largest deadband");
    bank.sel_tuner_deadband = 32'd1000;

    // One decision per window. The estimate port changes between done strobes
    // all the time, and the decision holds until the next strobe.
    sel_window(32'sd50000);
    expect_sel_pulses(100, 18, 21, "SEL decision up");
    sel_freq_next = -32'sd50000;
    expect_sel_pulses(100, 19, 21, "SEL decision holds between windows");
    check(dir, "SEL direction changed without a window");
    sel_window(32'sd10);
    expect_sel_pulses(100, 0, 0, "SEL window inside the deadband ends the decision");

    // A new deadband applies to the next decision, not to the one in force.
    sel_window(32'sd1500);
    bank.sel_tuner_deadband = 32'd2000;
    expect_sel_pulses(50, 9, 11, "SEL decision keeps its deadband until the next window");
    sel_window(32'sd1500);
    expect_sel_pulses(50, 0, 0, "SEL window under the raised deadband");
    bank.sel_tuner_deadband = 32'd1000;

    // Clears: the tracker's valid bit, a trip, the enable and a low amplitude
    // at a window each end the decision, so no step follows until a new window.
    for (int kind = 0; kind < 3; kind++) begin
      string name;
      name = (kind == 0) ? "tracker clear" : (kind == 1) ? "trip" : "disable";
      sel_window(32'sd50000);
      frames(10);
      check(moving, $sformatf("not moving before the %s", name));
      case (kind)
        0: sel_valid = 1'b0;
        1: trip = 1'b1;
        default: bank.tuner_enable = 1'b0;
      endcase
      expect_sel_pulses(20, 0, 0, $sformatf("SEL during a %s", name));
      sel_valid         = 1'b1;
      trip              = 1'b0;
      bank.tuner_enable = 1'b1;
      expect_sel_pulses(100, 0, 0, $sformatf("SEL after a %s, no new window", name));
      check(!moving, $sformatf("moving after a %s with no new window", name));
      sel_window(32'sd50000);
      expect_sel_pulses(50, 9, 11, $sformatf("SEL window after a %s", name));
    end

    // A low amplitude stops the steps and keeps the decision, as in the
    // locked modes. A window that completes while it is low clears the decision.
    cav_amp_next = AMP_W'(999);
    expect_sel_pulses(50, 0, 0, "SEL with the amplitude below the minimum");
    cav_amp_next = AMP_W'(1000);
    expect_sel_pulses(50, 9, 11, "SEL decision back with the amplitude at the minimum");
    cav_amp_next = AMP_W'(999);
    frames(3);
    sel_window(32'sd50000);
    cav_amp_next = AMP_W'(1000);
    expect_sel_pulses(100, 0, 0, "SEL after a window with the amplitude below the minimum");
    frames(3);
    sel_window(32'sd50000);
    expect_sel_pulses(50, 9, 11, "SEL window with the amplitude at the minimum");

    // Limit switches in SEL
    limit_n[1] = 1'b0;
    expect_sel_pulses(50, 0, 0, "SEL towards the low upper limit");
    check(!moving, "SEL moving into the upper limit");
    limit_n = 2'b10;
    expect_sel_pulses(50, 9, 11, "SEL up with the lower limit low");
    sel_window(-32'sd50000);
    expect_sel_pulses(50, 0, 0, "SEL towards the low lower limit");
    check(!moving, "SEL moving into the lower limit");
    limit_n = 2'b11;
    expect_sel_pulses(50, 8, 11, "SEL down with the limits released");

    // No SEL decision outside SEL, and a mode change clears the SEL decision.
    sel_window(32'sd50000);
    frames(10);
    frame_edge();
    bank.mode = MODE_AP;
    set_error(0);
    expect_sel_pulses(100, 0, 0, "SEL decision after leaving SEL");
    sel_window(32'sd50000);
    expect_sel_pulses(100, 0, 0, "SEL window in amplitude/phase mode");
    bank.mode = MODE_SEL;
    expect_sel_pulses(100, 0, 0, "SEL re-entered, no new window");
    sel_window(32'sd50000);
    expect_sel_pulses(50, 9, 11, "SEL re-entered, new window");

    // A handover to a locked mode starts a whole new phase window, and a
    // phase decision from before SEL does not come back. Windows of 16
    // frames give the first phase decision 16 frames after the change.
    bank.mode = MODE_IQ;
    bank.tuner_avg_log2 = 4'd4;
    frame_edge();
    set_error(-5000);
    earlier = pulses;
    frames(15);
    expect_pulses(earlier, 0, 0, "first phase window after SEL");
    frames(20);
    expect_pulses(earlier, 1, 4, "phase window after SEL");
    check(!dir, "phase window after SEL did not step down");

    // Every change of the active mode clears the phase window and decision,
    // also between the locked modes.
    bank.mode = MODE_AP;
    earlier = pulses;
    frames(15);
    expect_pulses(earlier, 0, 1, "first phase window after a locked mode change");
    frames(20);
    expect_pulses(earlier, 1, 5, "phase window after a locked mode change");

    // Entering SEL ends a phase decision at once.
    bank.mode = MODE_SEL;
    expect_sel_pulses(100, 0, 0, "phase decision after entering SEL");

    // FOLLOWER
    // A follower in SEL steps on its phase difference as in a locked mode,
    // and no SEL estimate moves it. Joining a group and leaving it each clear
    // the window and the decision, as a mode change does. The SEL decision
    // up is in force when the channel joins, and the phase error is negative.
    sel_window(32'sd50000);
    frames(10);
    check(moving && dir, "SEL not stepping up before joining a group");
    frame_edge();
    follower <= 1'b1;
    set_error(-5000);
    earlier = pulses;
    frames(15);
    expect_pulses(earlier, 0, 0, "first phase window of a follower in SEL");
    frames(20);
    expect_pulses(earlier, 1, 4, "phase window of a follower in SEL");
    check(!dir, "follower in SEL did not step down on its phase error");
    earlier_up = pulses_up;
    sel_window(32'sd50000);
    frames(50);
    check(pulses_up == earlier_up && !dir, "SEL estimate moved a follower");

    // Inside the deadband a follower holds still, whatever the estimate says.
    frame_edge();
    set_error(0);
    frames(40);
    earlier = pulses;
    sel_window(32'sd50000);
    frames(50);
    expect_pulses(earlier, 0, 0, "follower in SEL with its phase at the setpoint");

    // Leaving the group returns the channel to SEL with no decision until a new window.
    frame_edge();
    follower <= 1'b0;
    set_error(-5000);
    expect_sel_pulses(100, 0, 0, "SEL after leaving a group, no new window");
    sel_window(32'sd50000);
    expect_sel_pulses(50, 9, 11, "SEL window after leaving a group");
    check(dir, "SEL after leaving a group did not step up");

    // A follower in a locked mode works as before, and joining clears its window.
    bank.mode = MODE_IQ;
    frame_edge();
    set_error(-5000);
    frames(40);
    check(!dir && moving, "not stepping down in I/Q mode before joining");
    frame_edge();
    follower <= 1'b1;
    earlier = pulses;
    frames(15);
    expect_pulses(earlier, 0, 1, "first phase window after joining in I/Q mode");
    frames(20);
    expect_pulses(earlier, 1, 5, "phase window of a follower in I/Q mode");
    follower  <= 1'b0;
    sel_valid = 1'b0;
    frames(1);

    // PULSED OPERATION
    // Pulses of 12 frames: a segment plays in frames 2 to 9 and the flat top,
    // frames 4 to 7, carries the tuner flag. Flat-top frames have an error of
    // 5000 and a full cavity. The other frames have an error near minus half
    // a turn, so a frame counted against the flags turns the decision down.
    // Windows of eight frames span two pulses. With an interval of 20 clocks,
    // a decision held through 120 frames gives 24 pulse starts.
    bank.mode = MODE_IQ;
    tuner_defaults();
    bank.tuner_avg_log2 = 4'd3;
    gap_error           = -131000;
    for (int variant = 0; variant < 4; variant++) begin
      string name;
      // Variants 0 and 1 have an empty cavity between flat tops, which would
      // stop the tuner in CW, and variants 1 and 3 garble the flags.
      gap_amp = (variant < 2) ? AMP_W'(0) : AMP_W'(5000);
      garble  = variant % 2;
      name    = $sformatf("pulsed, gap amplitude %0d, garbled %0d", gap_amp, garble);
      frame_edge();
      set_error(5000);
      pattern_on = 1'b1;
      pulsed_set = 1'b1;
      earlier    = pulses;
      earlier_up = pulses_up;
      frames(12);
      expect_pulses(earlier, 0, 0, $sformatf("%s: before two flat tops", name));
      earlier_down = pulses_down;
      frames(60);
      check(dir && moving, $sformatf("%s: not stepping up after two flat tops", name));
      earlier = pulses;
      frames(120);
      expect_pulses(earlier, 23, 25, $sformatf("%s: decision held through the pulses", name));
      check(pulses_down == earlier_down, $sformatf("%s: stepped down", name));

      // Leaving pulsed operation counts every frame again
      pulsed_set = 1'b0;
      frames(40);
      earlier    = pulses;
      earlier_up = pulses_up;
      frames(60);
      if (variant < 2) begin
        expect_pulses(earlier, 0, 0, $sformatf("%s: CW with an empty cavity between flat tops", name));
      end else begin
        check(pulses_up == earlier_up && !dir, $sformatf("%s: CW did not take the gap error", name));
      end
      pattern_on = 1'b0;
      set_error(5000);
      frames(40);
      check(dir, $sformatf("%s: CW not back up", name));
    end
    garble = 1'b0;

    // A flagged frame below the minimum amplitude clears the window and the
    // decision, and the motor stays still between pulses on that amplitude.
    gap_amp = AMP_W'(5000);
    frame_edge();
    pattern_on = 1'b1;
    pulsed_set = 1'b1;
    frames(80);
    check(dir && moving, "pulsed: not stepping up before the low flat top");
    cav_amp_next = AMP_W'(999);
    frames(24);
    earlier = pulses;
    frames(100);
    expect_pulses(earlier, 0, 0, "pulsed: flat top below the minimum amplitude");
    check(!moving, "pulsed: moving after a flat top below the minimum amplitude");
    cav_amp_next = AMP_W'(1000);
    earlier = pulses;
    frames(12);
    expect_pulses(earlier, 0, 0, "pulsed: first flat top at the minimum amplitude");
    frames(100);
    expect_pulses(earlier, 10, 25, "pulsed: flat tops at the minimum amplitude");

    // A trip between pulses clears the window and the decision, and the next
    // decision needs two whole flat tops.
    frames(40);
    check(moving, "pulsed: not moving before a trip between pulses");
    decay_start();
    @(negedge clk);
    trip = 1'b1;
    frames(2);
    trip = 1'b0;
    earlier = pulses;
    frames(14);
    expect_pulses(earlier, 0, 0, "pulsed: after a trip between pulses");
    check(!moving, "pulsed: moving after a trip between pulses");
    frames(60);
    check(moving && dir, "pulsed: not stepping two flat tops after a trip");

    // Entering pulsed operation clears the window like a mode change
    pulsed_set = 1'b0;
    pattern_on = 1'b0;
    set_error(-5000);
    frames(40);
    check(moving && !dir, "CW not stepping down before pulsed operation");
    frame_edge();
    set_error(5000);
    pattern_on = 1'b1;
    pulsed_set = 1'b1;
    earlier    = pulses;
    frames(12);
    expect_pulses(earlier, 0, 0, "pulsed: decision of CW carried into pulsed operation");
    pulsed_set = 1'b0;
    pattern_on = 1'b0;
    gap_amp    = '0;
    gap_error  = 0;
    frames(20);

    // WINDOW RESTARTS
    bank.tuner_pulse_width = 16'd3;
    bank.tuner_interval    = 16'd20;
    bank.tuner_min_amp     = AMP_W'(1000);
    cav_amp_next           = AMP_W'(5000);
    gap_amp                = AMP_W'(5000);
    limit_n                = 2'b11;
    for (int kind = RESTART_TO_AP; kind <= RESTART_TRIP; kind++) begin
      for (int change = 0; change < FIELD_CHANGES; change++) begin
        for (int offset = 0; offset < FRAME_CLOCKS; offset++) begin
          restart_case(restart_e'(kind), change, offset);
        end
      end
    end
    @(negedge clk);
    pattern_on = 1'b0;
    pulsed_set = 1'b0;
    follower   = 1'b0;
    trip       = 1'b0;
    gap_amp    = '0;
    gap_error  = 0;
    bank.mode  = MODE_IQ;
    frames(20);

    // DECISIONS IN FLIGHT
    for (int kind = FLIGHT_MODE; kind <= FLIGHT_ENABLE; kind++) begin
      for (int turn = 0; turn < 2; turn++) begin
        for (int fields = 0; fields < FLIGHT_FIELDS; fields++) begin
          for (int k = FLIGHT_FIRST; k <= FLIGHT_LAST; k++) begin
            flight_case(flight_change_e'(kind), turn, fields, k);
          end
        end
      end
    end
    @(negedge clk);
    follower  = 1'b0;
    bank.mode = MODE_IQ;
    frames(20);

    $display("pulses %0d (%0d up, %0d down), loads %0d", pulses, pulses_up, pulses_down, loads);
    $display("scenarios %0d", scenarios);
    if (errors != 0) begin
      $fatal(1, "tuner check failed with %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
