// Pulse sequencer checked clock by clock against the vectors of the integer model
module tb_ub_pulse_seq;
  import ub_pkg::*;

  localparam longint WATCHDOG_CLOCKS = 3_000_000;
  localparam int unsigned MAX_REPORTS = 30;

  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  timing_t         timing;
  pulse_bank_t     bank;
  logic            follower;
  logic            mode_change;
  logic            trip;
  logic            trigger;
  logic            swap;
  logic            accept;
  logic            pulse_end;
  logic            hold;
  logic            playing;
  pulse_setpoint_t segment;
  pulse_flags_t    flags;
  pulse_access_t   access;
  logic     [31:0] rdata;
  logic            refused;
  pulse_status_t   status;
  pulse_events_t   events;

  always #5 clk = ~clk;

  ub_pulse_seq u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .timing_i     (timing),
      .bank_i       (bank),
      .follower_i   (follower),
      .mode_change_i(mode_change),
      .trip_i       (trip),
      .trigger_i    (trigger),
      .swap_i       (swap),
      .accept_o     (accept),
      .end_o        (pulse_end),
      .hold_o       (hold),
      .playing_o    (playing),
      .segment_o    (segment),
      .flags_o      (flags),
      .access_i     (access),
      .rdata_o      (rdata),
      .refused_o    (refused),
      .status_o     (status),
      .events_o     (events)
  );

`include "ub_vector_bench.svh"

  // EXPECTED OUTPUTS
  pulse_status_t   status_expected;
  pulse_setpoint_t segment_expected;
  pulse_flags_t    flags_expected;
  pulse_events_t   events_expected;
  logic            accept_expected;
  logic            end_expected;
  logic            hold_expected;
  logic            playing_expected;
  logic            result_active = 1'b0;
  logic            result_write;
  logic     [31:0] result_value;

  // SUMMARY
  int unsigned     output_checks = 0;
  int unsigned     playing_checks = 0;
  longint          seen[END_COUNTS] = '{0, 0, 0, 0, 0, 0};  // accepts, events, reads, writes
  int unsigned     result_clocks = 0;

  // INPUTS
  pulse_access_t   access_held;
  longint          access_until = -1;

  // The loop timing is the timer's of the clock before, so clock 0 shows frame phase 3.
  function automatic void drive_timing();
    longint loop_clock;
    loop_clock         = clock - 1;
    timing             = '0;
    timing.timestamp   = 64'(loop_clock);
    timing.slot_phase  = 4'(loop_clock);
    timing.frame_phase = 2'(loop_clock);
    timing.frame_last  = &timing.frame_phase;
    timing.slot_last   = &timing.slot_phase;
  endfunction

  // Strobes fall back each clock, and window fields that no request marks are random.
  function automatic void idle_inputs();
    trigger     = 1'b0;
    swap        = 1'b0;
    mode_change = 1'b0;
    if (clock <= access_until) begin
      access     = access_held;
      access.req = 1'b0;
    end else begin
      access     = pulse_access_t'($bits(pulse_access_t)'({$urandom(), $urandom()}));
      access.req = 1'b0;
    end
  endfunction

  task automatic apply_record();
    case (kind)
      "K": begin
        bank.enable  = field[0][0];
        bank.capture = field[1][0];
        bank.delay   = PULSE_DELAY_W'(field[2]);
      end
      "F": follower = field[0][0];
      "P": trip = field[0][0];
      "T": trigger = 1'b1;
      "W": swap = 1'b1;
      "M": mode_change = 1'b1;
      "X": begin
        access_held.req     = 1'b1;
        access_held.write   = field[0][0];
        access_held.half    = field[1][0];
        access_held.segment = PULSE_SEGMENT_W'(field[2]);
        access_held.word    = 2'(field[3]);
        access_held.wdata   = 32'(field[4]);
        access              = access_held;
        access_until        = clock + PULSE_WINDOW_WAITS;
        result_active       = 1'b0;
      end
      "S": begin
        status_expected.state       = pulse_state_e'(2'(field[0]));
        status_expected.segment     = PULSE_SEGMENT_W'(field[1]);
        status_expected.active_half = field[2][0];
        status_expected.valid       = field[3][0];
        status_expected.pending     = field[4][0];
        status_expected.busy        = field[5][0];
        status_expected.count       = PULSE_COUNT_W'(field[6]);
      end
      "O": begin
        accept_expected          = field[0][0];
        end_expected             = field[1][0];
        hold_expected            = field[2][0];
        playing_expected         = field[3][0];
        flags_expected.pulsed    = field[4][0];
        flags_expected.playing   = field[5][0];
        flags_expected.collapse  = field[6][0];
        flags_expected.tuner     = field[7][0];
        flags_expected.capture   = field[8][0];
        events_expected.refused  = field[9][0];
        events_expected.stopped  = field[10][0];
        events_expected.ended    = field[11][0];
      end
      "G": begin
        segment_expected.target.amp   = AMP_W'(field[0]);
        segment_expected.target.phase = PHASE_W'(field[1]);
        segment_expected.amp_step     = AMP_W'(field[2]);
        segment_expected.phase_step   = PHASE_W'(field[3]);
      end
      "R": begin
        result_active = 1'b1;
        result_write  = field[0][0];
        result_value  = 32'(field[1]);
        if (result_write) seen[5]++;
        else seen[4]++;
      end
      default: $fatal(1, "unknown vector record %s", kind);
    endcase
  endtask

  // CHECKS
  task automatic check_clock();
    output_checks++;
    check(!$isunknown(
        {accept, pulse_end, hold, playing, segment, flags, status, events}
    ), "unknown output bits");
    check(status.state === status_expected.state, $sformatf(
          "state %0d, expected %0d", status.state, status_expected.state));
    check(status.segment === status_expected.segment, $sformatf(
          "segment index %0d, expected %0d", status.segment, status_expected.segment));
    check(status.active_half === status_expected.active_half, $sformatf(
          "active_half %0d, expected %0d", status.active_half, status_expected.active_half));
    check(status.valid === status_expected.valid, $sformatf(
          "valid %0d, expected %0d", status.valid, status_expected.valid));
    check(status.pending === status_expected.pending, $sformatf(
          "pending %0d, expected %0d", status.pending, status_expected.pending));
    check(status.busy === status_expected.busy, $sformatf(
          "busy %0d, expected %0d", status.busy, status_expected.busy));
    check(status.count === status_expected.count, $sformatf(
          "count %0d, expected %0d", status.count, status_expected.count));
    check(accept === accept_expected, $sformatf(
          "accept_o %0d, expected %0d", accept, accept_expected));
    check(pulse_end === end_expected, $sformatf(
          "end_o %0d, expected %0d", pulse_end, end_expected));
    check(hold === hold_expected, $sformatf("hold_o %0d, expected %0d", hold, hold_expected));
    check(playing === playing_expected, $sformatf(
          "playing_o %0d, expected %0d", playing, playing_expected));
    check(segment === segment_expected, $sformatf(
          "segment_o %h, expected %h", segment, segment_expected));
    check(flags === flags_expected, $sformatf(
          "flags_o %b, expected %b (pulsed, playing, collapse, tuner, capture)",
          flags,
          flags_expected
          ));
    check(events === events_expected, $sformatf(
          "events_o %b, expected %b (refused, stopped, ended)", events, events_expected));
    if (playing === 1'b1) playing_checks++;
    seen[0] += (accept === 1'b1);
    seen[1] += (events.refused === 1'b1);
    seen[2] += (events.stopped === 1'b1);
    seen[3] += (events.ended === 1'b1);

    // a result holds from a + 5 until the next request
    if (result_active) begin
      result_clocks++;
      if (result_write) begin
        check(refused === result_value[0], $sformatf(
              "refused_o %0d, expected %0d", refused, result_value[0]));
      end else begin
        check(refused === 1'b0, "refused_o set after a read");
        check(rdata === result_value, $sformatf(
              "rdata_o %h, expected %h", rdata, result_value));
      end
    end
  endtask

  // Every input comes straight from its record
  function automatic void after_records();
  endfunction

  // The register file and fault manager return to their reset values.
  task automatic reset_record();
    bank          = '0;
    follower      = 1'b0;
    trip          = 1'b0;
    trigger       = 1'b0;
    swap          = 1'b0;
    mode_change   = 1'b0;
    access.req    = 1'b0;
    result_active = 1'b0;
    access_until  = -1;
  endtask

  initial begin
    bank        = '0;
    follower    = 1'b0;
    trip        = 1'b0;
    access_held = '0;
    run_vectors();

    check(seen[0] == end_counts[0], $sformatf(
          "accepted triggers %0d, vectors %0d", seen[0], end_counts[0]));
    check(seen[1] == end_counts[1] && seen[2] == end_counts[2] &&
              seen[3] == end_counts[3], "event count differs from the vectors");
    check(seen[4] == end_counts[4] && seen[5] == end_counts[5],
          "result count differs from the vectors");
    $display("clocks %0d in %0d epochs, resets %0d", total_clocks, resets + 1, resets);
    $display("output checks %0d (%0d playing), result clocks %0d", output_checks, playing_checks,
             result_clocks);
    $display("events accepted %0d, refused %0d, stopped %0d, ended %0d", seen[0], seen[1], seen[2],
             seen[3]);
    $display("reads %0d, writes %0d", seen[4], seen[5]);
    finish_run("pulse sequencer");
  end

endmodule
