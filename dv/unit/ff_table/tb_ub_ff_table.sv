// Feedforward table checked clock by clock against the vectors of the integer model
module tb_ub_ff_table;
  import ub_pkg::*;

  localparam longint WATCHDOG_CLOCKS = 4_000_000;
  localparam int unsigned MAX_REPORTS = 30;
  localparam int unsigned NUM_EVENTS = 3;
  localparam int unsigned CAUSE_W = $bits(ff_cause_t);
  localparam int unsigned NUM_STOPS = 5;  // trip, mode, clear, disable, RF pulse end
  localparam int unsigned NUM_PHASES = 4;  // delay to tail

  typedef struct {
    int     kind;
    longint first;
    longint last;
  } expected_event_t;

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  timing_t           timing;
  ff_bank_t          bank;
  logic              iq_mode;
  logic              mode_change;
  logic              ratio_change;
  logic              pulsed;
  logic              pulse_accept;
  logic              pulse_end;
  logic              trip;
  logic              hold;
  logic              trigger;
  logic              clear;
  ff_error_t         error;
  logic              error_valid;
  ff_clamp_t         clamp;
  logic              clamp_valid;
  ff_value_t         value;
  logic              stop;
  ff_access_t        access;
  logic       [31:0] rdata;
  logic              refused;
  ff_status_t        status;
  ff_events_t        events;

  always #5 clk = ~clk;

  ub_ff_table u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .timing_i      (timing),
      .bank_i        (bank),
      .iq_mode_i     (iq_mode),
      .mode_change_i (mode_change),
      .ratio_change_i(ratio_change),
      .pulsed_i      (pulsed),
      .pulse_accept_i(pulse_accept),
      .pulse_end_i   (pulse_end),
      .trip_i        (trip),
      .hold_i        (hold),
      .trigger_i     (trigger),
      .clear_i       (clear),
      .error_i       (error),
      .error_valid_i (error_valid),
      .clamp_i       (clamp),
      .clamp_valid_i (clamp_valid),
      .value_o       (value),
      .stop_o        (stop),
      .access_i      (access),
      .rdata_o       (rdata),
      .refused_o     (refused),
      .status_o      (status),
      .events_o      (events)
  );

`include "ub_vector_bench.svh"

  // EXPECTED OUTPUTS
  logic value_known = 1'b1;
  ff_value_t value_expected = '0;
  ff_status_t status_expected = '0;
  longint busy_first = -1;  // busy may fall from here
  longint busy_last = -1;  // and is low from here
  logic busy_fell = 1'b0;
  longint busy_start = 0;
  longint cause_first = -1;
  longint cause_last = -1;
  logic [CAUSE_W-1:0] cause_loose = '0;  // bits that may rise within the window
  logic [CAUSE_W-1:0] cause_risen = '0;
  logic result_active = 1'b0;
  logic result_counted;
  logic result_write;
  logic result_known;
  logic [31:0] result_first;
  logic [31:0] result_second;
  int result_group;
  logic result_refused;
  int group_choice[int];
  longint stop_clock = -1;  // clock of the model's last stop
  ff_cause_t stop_causes;
  expected_event_t expected_events[$];
  int lag[NUM_EVENTS] = '{0, -1, -1};  // learned, dropped, refused

  // SUMMARY
  int unsigned value_checks = 0;
  int unsigned value_played = 0;
  int unsigned status_checks = 0;
  int unsigned read_checks = 0;
  int unsigned reads_paired = 0;
  int unsigned write_checks = 0;
  int unsigned events_matched[NUM_EVENTS] = '{0, 0, 0};
  int unsigned busy_falls = 0;
  longint busy_longest = 0;
  int unsigned cause_windows = 0;
  int unsigned pulsed_clocks = 0;
  int unsigned sequencer_accepts = 0;
  int unsigned pulse_ends = 0;
  int unsigned pulse_drops = 0;
  int unsigned stops_expected = 0;
  int unsigned stops_seen = 0;
  int unsigned stops_by_cause[NUM_STOPS][NUM_PHASES];

  // INPUTS
  ff_access_t access_held;
  longint access_until = -1;
  ff_error_t error_next;
  ff_clamp_t clamp_next;

  function automatic void drive_timing();
    timing.timestamp   = 64'(clock);
    timing.slot_phase  = 4'(clock % SLOT_CLOCKS);
    timing.frame_phase = 2'(clock % FRAME_CLOCKS);
    timing.frame_last  = (clock % FRAME_CLOCKS) == FRAME_CLOCKS - 1;
    timing.slot_last   = (clock % SLOT_CLOCKS) == SLOT_CLOCKS - 1;
  endfunction

  // Strobes fall back each clock, and data that no strobe marks is random.
  function automatic void idle_inputs();
    trigger      = 1'b0;
    mode_change  = 1'b0;
    ratio_change = 1'b0;
    pulse_accept = 1'b0;
    pulse_end    = 1'b0;
    clear        = 1'b0;
    error_next   = '0;
    clamp_next   = '0;
    error_valid  = (clock % FRAME_CLOCKS) == 0;
    clamp_valid  = (clock % FRAME_CLOCKS) == 0;
    error        = ff_error_t'($bits(ff_error_t)'({$urandom(), $urandom()}));
    clamp        = ff_clamp_t'(4'($urandom()));
    if (clock <= access_until) begin
      access     = access_held;
      access.req = 1'b0;
    end else begin
      access     = ff_access_t'($bits(ff_access_t)'({$urandom(), $urandom()}));
      access.req = 1'b0;
    end
  endfunction

  task automatic apply_record();
    case (kind)
      "K": begin
        bank.enable     = field[0][0];
        bank.learn      = field[1][0];
        bank.smooth     = field[2][0];
        bank.entry_log2 = FF_LOG2_W'(field[3]);
        bank.length     = FF_LENGTH_W'(field[4]);
        bank.delay      = FF_DELAY_W'(field[5]);
        bank.advance    = FF_ADVANCE_W'(field[6]);
        bank.gain_re    = GAIN_W'(field[7]);
        bank.gain_im    = GAIN_W'(field[8]);
        bank.leak       = FF_LEAK_W'(field[9]);
        bank.limit      = (IQ_W - 1)'(field[10]);
        bank.err_limit  = IQ_W'(field[11]);
      end
      "M": begin
        iq_mode     = field[0][0];
        mode_change = field[1][0];
      end
      "A":     ratio_change = 1'b1;
      "Q":     pulsed = field[0][0];
      "G":     pulse_accept = 1'b1;
      "J":     pulse_end = 1'b1;
      "P":     trip = field[0][0];
      "H":     hold = field[0][0];
      "C":     clear = 1'b1;
      "T":     trigger = 1'b1;
      "E": begin
        error_next.i = FF_ERROR_W'(field[0]);
        error_next.q = FF_ERROR_W'(field[1]);
      end
      "F":     clamp_next = ff_clamp_t'(4'(field[0]));
      "X": begin
        access_held.req    = 1'b1;
        access_held.write  = field[0][0];
        access_held.entry  = FF_ENTRY_W'(field[1]);
        access_held.q_word = field[2][0];
        access_held.wdata  = 32'(field[3]);
        access             = access_held;
        access_until       = clock + FF_WINDOW_WAITS;
        result_active      = 1'b0;
      end
      "V": begin
        value_known      = field[0][0];
        value_expected.i = FF_W'(field[1]);
        value_expected.q = FF_W'(field[2]);
      end
      "S": begin
        status_expected.state       = ff_state_e'(3'(field[0]));
        status_expected.active_half = field[1][0];
        status_expected.pending     = field[2][0];
        status_expected.busy        = field[3][0];
        status_expected.pulses      = FF_COUNT_W'(field[4]);
        status_expected.learned     = FF_COUNT_W'(field[5]);
        status_expected.cause       = ff_cause_t'(CAUSE_W'(field[6]));
      end
      "D": begin
        stop_clock  = at;
        stop_causes = ff_cause_t'(CAUSE_W'(field[0]));
      end
      "N":     expected_events.push_back('{kind: int'(field[0]), first: field[1], last: field[2]});
      "U": begin
        cause_first = field[0];
        cause_last  = field[1];
        cause_loose = CAUSE_W'(field[2]);
        cause_risen = '0;
        cause_windows++;
      end
      "B": begin
        busy_start = field[0];
        busy_first = field[1];
        busy_last  = field[2];
        busy_fell  = 1'b0;
      end
      "R": begin
        result_active  = 1'b1;
        result_counted = 1'b0;
        result_write   = 1'b0;
        result_known   = field[0][0];
        result_first   = 32'(field[1]);
        result_second  = 32'(field[2]);
        result_group   = int'(field[3]);
      end
      "W": begin
        result_active  = 1'b1;
        result_counted = 1'b0;
        result_write   = 1'b1;
        result_refused = field[0][0];
      end
      default: $fatal(1, "unknown vector record %s", kind);
    endcase
  endtask

  // CHECKS
  task automatic check_value();
    if (!value_known) begin
      return;
    end
    value_checks++;
    if (value_expected != '0) begin
      value_played++;
    end
    check(value === value_expected, $sformatf(
          "value_o I %0d Q %0d, expected I %0d Q %0d",
          int'(value.i),
          int'(value.q),
          int'(value_expected.i),
          int'(value_expected.q)
          ));
  endtask

  task automatic check_status();
    logic [CAUSE_W-1:0] loose;
    logic               busy_loose;
    status_checks++;
    check(!$isunknown(status), "status_o has unknown bits");
    check(status.state === status_expected.state, $sformatf(
          "state %0d, expected %0d", status.state, status_expected.state));
    check(status.active_half === status_expected.active_half, $sformatf(
          "active_half %0d, expected %0d", status.active_half, status_expected.active_half));
    check(status.pending === status_expected.pending, $sformatf(
          "pending %0d, expected %0d", status.pending, status_expected.pending));
    check(status.pulses === status_expected.pulses, $sformatf(
          "pulses %0d, expected %0d", status.pulses, status_expected.pulses));
    check(status.learned === status_expected.learned, $sformatf(
          "learned %0d, expected %0d", status.learned, status_expected.learned));

    // busy may fall anywhere in its window, once
    busy_loose = busy_first >= 0 && clock >= busy_first && clock < busy_last;
    if (busy_loose) begin
      if (!status.busy) begin
        if (!busy_fell) begin
          busy_falls++;
          if (clock - busy_start > busy_longest) busy_longest = clock - busy_start;
        end
        busy_fell = 1'b1;
      end else begin
        check(!busy_fell, "busy rose again within its clear");
      end
    end else begin
      if (busy_first >= 0 && clock == busy_last && !busy_fell) begin
        busy_falls++;
        if (clock - busy_start > busy_longest) busy_longest = clock - busy_start;
      end
      check(status.busy === status_expected.busy, $sformatf(
            "busy %0d, expected %0d", status.busy, status_expected.busy));
    end

    // an error-limit cause may be recorded anywhere in its window, once
    loose = (clock >= cause_first && clock <= cause_last) ? cause_loose : '0;
    check((status.cause & ~loose) === (status_expected.cause & ~loose), $sformatf(
          "cause %b, expected %b", status.cause, status_expected.cause));
    if (loose != '0) begin
      check((cause_risen & ~status.cause & loose) == '0,
            "error-limit cause fell within its window");
      cause_risen = cause_risen | (status.cause & loose);
    end
  endtask

  task automatic check_events();
    for (int kind_index = 0; kind_index < NUM_EVENTS; kind_index++) begin
      logic seen;
      int   found;
      seen  = events[kind_index];
      found = -1;
      check(!$isunknown(events[kind_index]), "events_o has unknown bits");
      if (seen === 1'b1) begin
        foreach (expected_events[index]) begin
          expected_event_t e;
          longint          low;
          longint          high;
          e = expected_events[index];
          if (e.kind == kind_index && found < 0) begin
            low  = e.first + ((lag[kind_index] < 0) ? 0 : lag[kind_index]);
            high = e.last + ((lag[kind_index] < 0) ? 1 : lag[kind_index]);
            if (clock >= low && clock <= high) begin
              found = index;
            end
          end
        end
        if (found < 0) begin
          check(1'b0, $sformatf("unexpected %s event", event_name(kind_index)));
        end else begin
          if (lag[kind_index] < 0 && expected_events[found].first == expected_events[found].last)
          begin
            lag[kind_index] = int'(clock - expected_events[found].first);
          end
          events_matched[kind_index]++;
          expected_events.delete(found);
        end
      end
    end

    // missed events
    for (int index = expected_events.size() - 1; index >= 0; index--) begin
      expected_event_t e;
      e = expected_events[index];
      if (clock >= e.last + ((lag[e.kind] < 0) ? 1 : lag[e.kind])) begin
        check(1'b0, $sformatf(
              "no %s event in clocks %0d to %0d", event_name(e.kind), e.first, e.last));
        expected_events.delete(index);
      end
    end
  endtask

  // The counts by cause and phase come from the model, so they show what the
  // stimulus reached even where the design missed a stop.
  task automatic check_stop();
    logic expected;
    expected = stop_clock == clock;
    check(!$isunknown(stop), "stop_o unknown");
    check(!(stop === 1'b1 && status_expected.state == FF_IDLE), "stop_o high with no pulse running");
    check(stop === expected, $sformatf(
          "stop_o %0d, expected %0d (causes %b, state %0d)",
          stop,
          expected,
          expected ? stop_causes : ff_cause_t'('0),
          status_expected.state
          ));
    if (stop === 1'b1) stops_seen++;
    if (expected) begin
      int phase;
      stops_expected++;
      phase = int'(status_expected.state) - int'(FF_DELAY);
      check(phase >= 0 && phase < NUM_PHASES, "stop record outside a pulse");
      if (phase >= 0 && phase < NUM_PHASES) begin
        if (stop_causes.trip) stops_by_cause[0][phase]++;
        if (stop_causes.mode) stops_by_cause[1][phase]++;
        if (stop_causes.clear) stops_by_cause[2][phase]++;
        if (stop_causes.disabled) stops_by_cause[3][phase]++;
        if (stop_causes.pulse) stops_by_cause[4][phase]++;
      end
    end
  endtask

  function automatic string stop_name(input int cause);
    case (cause)
      0: return "trip";
      1: return "mode";
      2: return "clear";
      3: return "disable";
      default: return "RF pulse end";
    endcase
  endfunction

  function automatic string event_name(input int kind_index);
    case (kind_index)
      0: return "learned";
      1: return "dropped";
      default: return "refused";
    endcase
  endfunction

  // Reads of one group picked the same half, so an I word and its latched Q word agree.
  task automatic check_result();
    if (!result_active) begin
      return;
    end
    if (!result_counted) begin
      if (result_write) write_checks++;
      else read_checks++;
      result_counted = 1'b1;
    end
    if (result_write) begin
      check(refused === result_refused, $sformatf(
            "refused_o %0d, expected %0d", refused, result_refused));
      return;
    end
    if (!result_known) begin
      return;
    end
    if (result_first == result_second) begin
      check(rdata === result_first, $sformatf(
            "rdata_o %0d, expected %0d", int'(rdata), int'(result_first)));
    end else begin
      int choice;
      choice = (rdata === result_first) ? 0 : (rdata === result_second) ? 1 : -1;
      check(choice >= 0, $sformatf(
            "rdata_o %0d, expected %0d before the swap or %0d after it",
            int'(rdata),
            int'(result_first),
            int'(result_second)
            ));
      if (choice >= 0 && result_group > 0) begin
        if (group_choice.exists(result_group)) begin
          check(group_choice[result_group] == choice, "Q word torn from its I word across a swap");
          reads_paired++;
        end else begin
          group_choice[result_group] = choice;
        end
      end
    end
  endtask

  // The error and clamp words of a frame are offered in its first clock.
  function automatic void after_records();
    if (clock % FRAME_CLOCKS == 0) begin
      error = error_next;
      clamp = clamp_next;
    end
  endfunction

  // Events that could only show within the reset are dropped.
  task automatic reset_record();
    foreach (expected_events[index]) begin
      check(expected_events[index].first >= clock - 1, $sformatf(
            "%s event of clock %0d not seen before the reset",
            event_name(
                expected_events[index].kind
            ),
            expected_events[index].first
            ));
    end
    expected_events.delete();
    result_active = 1'b0;
    access_until  = -1;
    busy_first    = -1;
    stop_clock    = -1;
    cause_first   = -1;
    cause_last    = -1;
  endtask

  task automatic check_clock();
    if (pulsed) pulsed_clocks++;
    if (pulse_accept) sequencer_accepts++;
    if (pulse_end) begin
      pulse_ends++;
      if (status.state != FF_IDLE) pulse_drops++;
    end
    check_value();
    check_stop();
    check_status();
    check_events();
    check_result();
  endtask

  initial begin
    bank        = '0;
    iq_mode     = 1'b1;
    pulsed      = 1'b0;
    trip        = 1'b0;
    hold        = 1'b0;
    access_held = '0;
    run_vectors();

    check(expected_events.size() == 0, "expected events left at the end");
    check(
        events_matched[0] == end_counts[0] && events_matched[1] == end_counts[1] &&
              events_matched[2] == end_counts[2],
        "event count differs from the vectors");
    check(read_checks == end_counts[3] && write_checks == end_counts[4],
          "result count differs from the vectors");
    check(stops_expected == end_counts[5], "stop count differs from the vectors");
    $display("clocks %0d in %0d segments, resets %0d", total_clocks, resets + 1, resets);
    $display("value checks %0d (%0d with a table value), status checks %0d", value_checks,
             value_played, status_checks);
    $display("reads %0d (%0d paired across a swap), writes %0d", read_checks, reads_paired,
             write_checks);
    $display("events learned %0d, dropped %0d (lag %0d), refused %0d (lag %0d)", events_matched[0],
             events_matched[1], lag[1], events_matched[2], lag[2]);
    $display("busy falls %0d, longest %0d clocks, error-limit cause windows %0d", busy_falls,
             busy_longest, cause_windows);
    $display("pulsed clocks %0d, sequencer accepts %0d, RF pulse ends %0d (%0d in a pulse)",
             pulsed_clocks, sequencer_accepts, pulse_ends, pulse_drops);
    $display("stops %0d, expected %0d", stops_seen, stops_expected);
    for (int cause = 0; cause < NUM_STOPS; cause++) begin
      $display("stops on %s: delay %0d, play %0d, observation %0d, tail %0d", stop_name(cause),
               stops_by_cause[cause][0], stops_by_cause[cause][1], stops_by_cause[cause][2],
               stops_by_cause[cause][3]);
    end
    finish_run("feedforward table");
  end

endmodule
