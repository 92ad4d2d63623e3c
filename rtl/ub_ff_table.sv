// Feedforward table of one channel, with its pulse timing, learning and host window
module ub_ff_table
  import ub_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  timing_t           timing_i,
    input  ff_bank_t          bank_i,          // active bank
    input  logic              iq_mode_i,
    input  logic              mode_change_i,
    input  logic              ratio_change_i,
    input  logic              pulsed_i,        // pulsed operation, level
    input  logic              pulse_accept_i,  // the sequencer accepts the trigger
    input  logic              pulse_end_i,     // the RF pulse ends or stops
    input  logic              trip_i,
    input  logic              hold_i,
    input  logic              trigger_i,       // accepting clock
    input  logic              clear_i,
    input  ff_error_t         error_i,
    input  logic              error_valid_i,
    input  ff_clamp_t         clamp_i,
    input  logic              clamp_valid_i,
    output ff_value_t         value_o,
    output logic              stop_o,          // the pulse stops at the end of this clock
    input  ff_access_t        access_i,
    output logic       [31:0] rdata_o,
    output logic              refused_o,
    output ff_status_t        status_o,
    output ff_events_t        events_o
);

  `include "ub_assert.svh"

  // RAM slots by frame phase
  localparam logic [1:0] FETCH_PHASE = 2'd0;
  localparam logic [1:0] LEARN_PHASE = 2'd1;
  localparam logic [1:0] WRITE_PHASE = 2'd2;
  localparam logic [1:0] HOST_PHASE = 2'd3;

  localparam int unsigned SUB_W = 2 ** FF_LOG2_W - 1;
  localparam int unsigned WAIT_W = $clog2(FF_WINDOW_WAITS + 1);

  typedef logic [FF_ADDR_W-1:0] addr_t;
  typedef logic [FF_ENTRY_W-1:0] entry_t;
  typedef logic [FF_LENGTH_W-1:0] length_t;

  typedef struct packed {
    ff_state_e             kind;
    logic [FF_DELAY_W-1:0] count;  // delay frames left, or tail frames after this one
    length_t               entry;
    logic [SUB_W-1:0]      sub;    // frame within the entry
  } position_t;

  logic [1:0] phase;

  assign phase = timing_i.frame_phase;

  // PULSE POSITION
  // The position moves on at the end of phase 0, so that it names the frame
  // whose table read and error fall in phase 0. In phases 1 to 3 that frame
  // is the pulse frame of the clock, and in phase 0 the one before it. A
  // trigger in any phase then starts at pulse frame 0.
  ff_bank_t              fields_q;
  logic      [SUB_W-1:0] sub_last_q;
  length_t               last_play_q;
  length_t               last_entry_q;
  position_t             position_q;
  position_t             position_next;
  position_t             position_start;
  logic                  accept;
  logic                  stop;
  logic                  running;
  logic                  tail_last;

  always_comb begin
    position_next = position_q;
    unique case (position_q.kind)
      FF_DELAY: begin
        if (position_q.count == FF_DELAY_W'(1)) begin
          position_next.kind  = FF_PLAY;
          position_next.count = '0;
        end else begin
          position_next.count = position_q.count - FF_DELAY_W'(1);
        end
      end
      FF_PLAY, FF_OBSERVE: begin
        if (position_q.sub == sub_last_q) begin
          position_next.sub   = '0;
          position_next.entry = position_q.entry + length_t'(1);
          if (position_q.kind == FF_PLAY && position_q.entry == last_play_q) begin
            position_next.kind = FF_OBSERVE;
          end
          if (position_q.kind == FF_OBSERVE && position_q.entry == last_entry_q) begin
            position_next.kind  = FF_TAIL;
            position_next.count = FF_DELAY_W'(FF_TAIL_FRAMES - 1);
          end
        end else begin
          position_next.sub = position_q.sub + 1'b1;
        end
      end
      FF_TAIL: begin
        if (position_q.count == '0) begin
          position_next.kind = FF_IDLE;
        end else begin
          position_next.count = position_q.count - FF_DELAY_W'(1);
        end
      end
      default: begin
        position_next = '0;
      end
    endcase
  end

  always_comb begin
    position_start = '0;
    if (bank_i.delay == '0) begin
      position_start.kind = FF_PLAY;
    end else begin
      position_start.kind  = FF_DELAY;
      position_start.count = bank_i.delay;
    end
  end

  assign tail_last = position_q.kind == FF_TAIL && position_q.count == '0;
  assign running   = position_q.kind != FF_IDLE && !(phase == FETCH_PHASE && tail_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q <= '0;
    end else if (accept) begin
      position_q <= position_start;
    end else if (stop) begin
      position_q <= '0;
    end else if (phase == FETCH_PHASE && position_q.kind != FF_IDLE) begin
      position_q <= position_next;
    end
  end

  // Every field is taken at the trigger and holds for the whole pulse
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fields_q     <= '0;
      sub_last_q   <= '0;
      last_play_q  <= '0;
      last_entry_q <= '0;
    end else if (accept) begin
      fields_q     <= bank_i;
      sub_last_q   <= SUB_W'((1 << bank_i.entry_log2) - 1);
      last_play_q  <= bank_i.length - length_t'(1);
      last_entry_q <= bank_i.length + length_t'(bank_i.advance);
    end
  end

  // TRIGGER AND CAUSES
  logic                       busy_q;
  logic                       pending_q;
  logic                       left_pending_q;  // the last pulse left a half, dropped or not
  logic                       active_half_q;
  logic                       enable_q;
  logic                       clear_now;
  logic                       stopping;
  logic                       refuse;
  logic                       recording;
  logic                       pulse_end;
  logic                       learned;
  logic                       host_write_active;
  logic                       learn_err_limit;
  ff_cause_t                  cause_now;
  ff_cause_t                  cause_q;
  logic      [FF_COUNT_W-1:0] pulses_q;
  logic      [FF_COUNT_W-1:0] learned_q;
  logic      [FF_COUNT_W-1:0] pulses_next_q;   // pulses_q + 1
  logic      [FF_COUNT_W-1:0] learned_next_q;  // learned_q + 1

  assign clear_now = clear_i && !busy_q;

  always_comb begin
    cause_now           = '0;
    cause_now.trip      = trip_i;
    cause_now.mode      = mode_change_i;
    cause_now.hold      = hold_i;
    cause_now.err_limit = learn_err_limit;
    cause_now.clear     = clear_now;
    cause_now.disabled  = enable_q && !bank_i.enable;
    cause_now.ratio     = ratio_change_i;
    cause_now.pulse     = running && pulse_end_i;
  end

  // The end of an RF pulse counts only while a pulse runs, so it never drops
  // the half that a clean pulse left pending.
  assign stopping = cause_now.trip || cause_now.mode || cause_now.clear || cause_now.disabled
                    || cause_now.pulse;
  assign stop = running && stopping;

  // In pulsed operation a pulse starts only in the sequencer's accepting clock
  assign refuse = running || busy_q || trip_i || !iq_mode_i || host_write_active || clear_i
                  || (pulsed_i && !pulse_accept_i);
  assign accept = trigger_i && bank_i.enable && !refuse;
  assign recording = running || left_pending_q;
  assign pulse_end = running && phase == HOST_PHASE && tail_last;
  assign learned = pulse_end && fields_q.learn && cause_q == '0 && cause_now == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= bank_i.enable;
    end
  end

  // COUNTER INCREMENTS
  // Formed a clock ahead, because the whole-build netlist put the ripple of
  // the increment behind the accept decision. No count moves in two clocks in
  // a row, so the next value is always ready.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulses_next_q  <= FF_COUNT_W'(1);
      learned_next_q <= FF_COUNT_W'(1);
    end else begin
      pulses_next_q  <= pulses_q + 1'b1;
      learned_next_q <= learned_q + 1'b1;
    end
  end

  // A cause in the accepting clock belongs to the pending half, which it
  // drops, and is not kept in the cleared causes of the new pulse.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cause_q        <= '0;
      pending_q      <= 1'b0;
      left_pending_q <= 1'b0;
      active_half_q  <= 1'b0;
      pulses_q       <= '0;
      learned_q      <= '0;
    end else if (accept) begin
      cause_q        <= '0;
      pending_q      <= 1'b0;
      left_pending_q <= 1'b0;
      pulses_q       <= pulses_next_q;
      if (pending_q && cause_now == '0) begin
        active_half_q <= !active_half_q;
      end
    end else begin
      if (recording) begin
        cause_q <= cause_q | cause_now;
      end
      if (learned) begin
        pending_q      <= 1'b1;
        left_pending_q <= 1'b1;
        learned_q      <= learned_next_q;
      end else if (cause_now != '0) begin
        pending_q <= 1'b0;
      end
    end
  end

  // CLEAR
  // Reset starts a clear, so the table is busy from clock 0
  addr_t clear_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b1;
      clear_addr_q <= '0;
    end else if (busy_q) begin
      if (phase != HOST_PHASE) begin
        clear_addr_q <= clear_addr_q + 1'b1;
        if (clear_addr_q == '1) begin
          busy_q <= 1'b0;
        end
      end
    end else if (clear_i) begin
      busy_q       <= 1'b1;
      clear_addr_q <= '0;
    end
  end

  // TABLE VALUE
  // The entry of a play frame is read in phase 0, registered in phase 1 and
  // presented from phase 2 to the next phase 2.
  ff_value_t ram_rdata;
  ff_value_t fetched_q;
  ff_value_t value_q;
  logic      fetch;
  logic      play_q;

  assign fetch = phase == FETCH_PHASE && position_q.kind == FF_PLAY;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      play_q    <= 1'b0;
      fetched_q <= '0;
      value_q   <= '0;
    end else if (stop) begin
      play_q  <= 1'b0;
      value_q <= '0;
    end else begin
      if (phase == FETCH_PHASE) begin
        play_q <= fetch;
      end
      if (phase == LEARN_PHASE && play_q) begin
        fetched_q <= ram_rdata;
      end
      if (phase == WRITE_PHASE) begin
        value_q <= play_q ? fetched_q : '0;
      end
    end
  end

  assign value_o = value_q;
  assign stop_o  = stop;

  // LEARNING
  logic      learn_read;
  entry_t    learn_read_entry;
  logic      learn_write;
  entry_t    learn_write_entry;
  ff_value_t learn_write_data;

  ub_ff_learn u_learn (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .phase_i      (phase),
      .bank_i       (fields_q),
      .start_i      (accept),
      .stop_i       (stop),
      .step_i       (phase == FETCH_PHASE && position_q.kind inside {FF_PLAY, FF_OBSERVE}),
      .step_play_i  (position_q.kind == FF_PLAY),
      .step_entry_i (position_q.entry),
      .step_first_i (position_q.sub == '0),
      .step_last_i  (position_q.sub == sub_last_q),
      .error_i      (error_i),
      .error_valid_i(error_valid_i),
      .clamp_i      (clamp_i),
      .clamp_valid_i(clamp_valid_i),
      .read_o       (learn_read),
      .read_entry_o (learn_read_entry),
      .table_i      (ram_rdata),
      .write_o      (learn_write),
      .write_entry_o(learn_write_entry),
      .write_data_o (learn_write_data),
      .err_limit_o  (learn_err_limit)
  );

  // HOST WINDOW
  // A request is registered and served in the next phase 3. A Q word write
  // goes to half 0 there and to half 1 in the phase 2 after it, which no
  // pulse can use so soon, because triggers are refused while the write is
  // under way.
  logic      [WAIT_W-1:0] write_wait_q;
  logic                   write_accepted;
  logic                   latch_hit;
  logic                   host_read_q;
  logic                   host_write_q;
  logic                   host_second_q;
  logic                   host_data_q;
  logic                   host_half_q;
  entry_t                 host_entry_q;
  logic                   host_q_word_q;
  ff_value_t              host_word_q;
  logic      [  FF_W-1:0] held_i_q;
  logic                   latch_valid_q;
  entry_t                 latch_entry_q;
  logic      [  FF_W-1:0] latch_q;
  logic      [      31:0] rdata_q;
  logic                   refused_q;

  assign host_write_active = (access_i.req && access_i.write && write_accepted) || write_wait_q != '0;
  assign write_accepted = !running && !busy_q;
  assign latch_hit = latch_valid_q && latch_entry_q == access_i.entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_wait_q <= '0;
    end else if (access_i.req && access_i.write && write_accepted) begin
      write_wait_q <= WAIT_W'(FF_WINDOW_WAITS);
    end else if (write_wait_q != '0) begin
      write_wait_q <= write_wait_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_read_q   <= 1'b0;
      host_write_q  <= 1'b0;
      host_second_q <= 1'b0;
      host_data_q   <= 1'b0;
      host_half_q   <= 1'b0;
      host_entry_q  <= '0;
      host_q_word_q <= 1'b0;
      host_word_q   <= '0;
      held_i_q      <= '0;
      latch_valid_q <= 1'b0;
      latch_entry_q <= '0;
      latch_q       <= '0;
      rdata_q       <= '0;
      refused_q     <= 1'b0;
    end else begin
      host_data_q <= phase == HOST_PHASE && host_read_q;
      if (phase == HOST_PHASE) begin
        host_read_q   <= 1'b0;
        host_write_q  <= 1'b0;
        host_second_q <= host_write_q;
      end else if (phase == WRITE_PHASE) begin
        host_second_q <= 1'b0;
      end

      if (host_data_q) begin
        rdata_q <= host_q_word_q ? ram_rdata.q : ram_rdata.i;
        if (!host_q_word_q) begin
          latch_q       <= ram_rdata.q;
          latch_entry_q <= host_entry_q;
          latch_valid_q <= 1'b1;
        end
      end

      // The half is taken at the request, so a read in the clock of a swap
      // still sees the table from before it.
      if (access_i.req) begin
        host_entry_q  <= access_i.entry;
        host_q_word_q <= access_i.q_word;
        host_half_q   <= active_half_q;
        refused_q     <= access_i.write && !write_accepted;
        if (access_i.write) begin
          rdata_q <= '0;
          if (write_accepted) begin
            latch_valid_q <= 1'b0;
            if (access_i.q_word) begin
              host_write_q  <= 1'b1;
              host_word_q.q <= access_i.wdata;
              host_word_q.i <= held_i_q;
            end else begin
              held_i_q <= access_i.wdata;
            end
          end
        end else if (busy_q) begin
          rdata_q <= '0;
        end else if (access_i.q_word && latch_hit) begin
          rdata_q <= latch_q;
        end else begin
          host_read_q <= 1'b1;
        end
      end

      if (clear_now) begin
        latch_valid_q <= 1'b0;
      end
    end
  end

  assign rdata_o   = rdata_q;
  assign refused_o = refused_q;

  // RAM
  // Each slot has a fixed owner. The clear takes slots 0 to 2 while busy, when
  // no pulse runs and the host is refused.
  logic      clear_write;
  logic      host_read;
  logic      host_first_write;
  logic      host_second_write;
  logic      ram_req;
  logic      ram_write;
  addr_t     ram_addr;
  ff_value_t ram_wdata;

  assign clear_write       = busy_q && phase != HOST_PHASE;
  assign host_read         = phase == HOST_PHASE && host_read_q;
  assign host_first_write  = phase == HOST_PHASE && host_write_q && !busy_q;
  assign host_second_write = phase == WRITE_PHASE && host_second_q && !busy_q;

  always_comb begin
    ram_req   = 1'b0;
    ram_write = 1'b0;
    ram_addr  = '0;
    ram_wdata = '0;
    if (clear_write) begin
      ram_req   = 1'b1;
      ram_write = 1'b1;
      ram_addr  = clear_addr_q;
    end else begin
      unique case (phase)
        FETCH_PHASE: begin
          ram_req  = fetch;
          ram_addr = {active_half_q, entry_t'(position_q.entry)};
        end
        LEARN_PHASE: begin
          ram_req  = learn_read;
          ram_addr = {active_half_q, learn_read_entry};
        end
        WRITE_PHASE: begin
          if (learn_write) begin
            ram_req   = 1'b1;
            ram_write = 1'b1;
            ram_addr  = {!active_half_q, learn_write_entry};
            ram_wdata = learn_write_data;
          end else begin
            ram_req   = host_second_write;
            ram_write = 1'b1;
            ram_addr  = {1'b1, host_entry_q};
            ram_wdata = host_word_q;
          end
        end
        HOST_PHASE: begin
          ram_req   = host_read || host_first_write;
          ram_write = host_first_write;
          ram_addr  = {host_read ? host_half_q : 1'b0, host_entry_q};
          ram_wdata = host_word_q;
        end
        default: begin
        end
      endcase
    end
  end

  ub_ram_sp #(
      .DEPTH (2 * FF_ENTRIES),
      .ADDR_W(FF_ADDR_W),
      .DATA_W(2 * FF_W)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .write_i(ram_write),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // STATUS
  // In phase 0 the position still names the frame before, so the state is
  // taken from the frame that follows it.
  always_comb begin
    status_o             = '0;
    status_o.state       = (phase == FETCH_PHASE) ? position_next.kind : position_q.kind;
    status_o.active_half = active_half_q;
    status_o.pending     = pending_q;
    status_o.busy        = busy_q;
    status_o.pulses      = pulses_q;
    status_o.learned     = learned_q;
    status_o.cause       = cause_q;
  end

  assign events_o.refused = trigger_i && bank_i.enable && refuse;
  assign events_o.dropped = recording && cause_now != '0 && cause_q == '0;
  assign events_o.learned = learned;

  // ASSERTIONS
  `UB_ASSERT_KNOWN(a_value_known, value_o)
  `UB_ASSERT_KNOWN(a_status_known, status_o)
  `UB_ASSERT_KNOWN(a_events_known, events_o)
  `UB_ASSERT_KNOWN(a_inputs_known, {trigger_i, clear_i, trip_i, hold_i, iq_mode_i, mode_change_i,
                                    ratio_change_i, pulsed_i, pulse_accept_i, pulse_end_i,
                                    access_i.req})
  `UB_ASSERT(a_phase_steps, $past(rst_ni) |-> phase == $past(phase) + 2'd1)
  // A value trails its frame by up to two frames, so it can reach the tail
  `UB_ASSERT(a_value_zero_outside_play,
             value_o != '0 |-> status_o.state inside {FF_PLAY, FF_OBSERVE, FF_TAIL})
  `UB_ASSERT(a_value_once_per_frame, $past(rst_ni) && value_o != $past(value_o) |-> $past(phase)
                                     == WRITE_PHASE || $past(stop))
  `UB_ASSERT(a_value_zero_after_stop, $past(stop) |-> value_o == '0)
  `UB_ASSERT(a_fetch_in_play, fetch |-> running && status_o.state inside {FF_PLAY, FF_OBSERVE})
  `UB_ASSERT(a_one_slot_owner, $onehot0({clear_write, fetch, learn_read, learn_write, host_read,
                                         host_first_write, host_second_write}))
  `UB_ASSERT(a_fetch_phase, fetch |-> phase == FETCH_PHASE)
  `UB_ASSERT(a_learn_read_phase, learn_read |-> phase == LEARN_PHASE)
  `UB_ASSERT(a_learn_write_phase, learn_write |-> phase == WRITE_PHASE)
  `UB_ASSERT(a_swap_at_accept, $past(rst_ni) && active_half_q != $past(active_half_q) |-> $past
                               (accept) && $past(pending_q) && $past(cause_now) == '0)
  `UB_ASSERT(a_pending_clean, pending_q |-> cause_q == '0)
  `UB_ASSERT(a_accept_apart, accept |-> !$past(accept))
  `UB_ASSERT(a_learned_apart, learned |-> !$past(learned))
  `UB_ASSERT(a_pulses_next, accept |-> pulses_next_q == pulses_q + 1'b1)
  `UB_ASSERT(a_learned_next, learned && !accept |-> learned_next_q == learned_q + 1'b1)
  `UB_ASSERT(a_active_half_read_only,
             running && ram_req && ram_write |-> ram_addr[FF_ADDR_W-1] != active_half_q)
  `UB_ASSERT(a_learning_in_pulse, learn_read || learn_write |-> running && fields_q.learn)
  `UB_ASSERT(a_host_write_idle, host_first_write || host_second_write |-> !running)
  `UB_ASSERT(a_busy_alone, busy_q |-> !running && !pending_q)
  `UB_ASSERT(a_accept_rules, accept |-> iq_mode_i && !trip_i && !busy_q && !running)
  `UB_ASSERT(a_accept_after_write, accept |-> !host_write_active && !clear_i)
  `UB_ASSERT(a_refuse_rules, events_o.refused |-> trigger_i && bank_i.enable && !accept)
  `UB_ASSERT(a_ignored_when_disabled, trigger_i && !bank_i.enable |-> !accept && !events_o.refused)
  `UB_ASSERT(a_stop_to_idle, $past(stop) |-> position_q.kind == FF_IDLE && !running)
  `UB_ASSERT(a_length_in_range, accept |-> bank_i.length inside {[1 : FF_ENTRIES]})
  `UB_ASSERT(a_leak_in_range, accept |-> bank_i.leak <= FF_LEAK_W'(FF_MAX_LEAK))
  `UB_ASSERT(a_access_spacing, access_i.req |=> !access_i.req [* FF_WINDOW_WAITS])
  `UB_ASSERT(a_clear_between_accesses,
             clear_i |-> !(host_read_q || host_write_q || host_second_q || host_data_q))

  // pulsed operation
  `UB_ASSERT(a_sequencer_accepts_trigger, pulse_accept_i |-> trigger_i && pulsed_i)
  `UB_ASSERT(a_pulsed_start_with_sequencer, accept && pulsed_i |-> pulse_accept_i)
  `UB_ASSERT(a_pulsed_refused_with_sequencer,
             trigger_i && bank_i.enable && pulsed_i && !pulse_accept_i |-> events_o.refused)
  `UB_ASSERT(a_pulse_end_stops, running && pulse_end_i |=> !running && value_o == '0
                                && status_o.cause.pulse && !pending_q)
  `UB_ASSERT(a_pulse_cause_while_running,
             $past(rst_ni) && status_o.cause.pulse && !$past(status_o.cause.pulse)
             |-> $past(running && pulse_end_i))

`ifndef UB_NO_ASSERT
  // The pulse length from its own sum, N = D + (L + A + 1) n + 8 frames. The
  // pulse runs from the clock after t to clock 4 (m0 + N) + 15.
  localparam int unsigned SPAN_W = 24;

  logic [   SPAN_W-1:0] span_q;
  logic [   SPAN_W-1:0] span_entries;
  logic [   SPAN_W-1:0] span_frames;
  logic [FF_ADDR_W+1:0] clear_writes_q;
  logic [         12:0] busy_clocks_q;

  assign span_entries = SPAN_W'(bank_i.length) + SPAN_W'(bank_i.advance) + SPAN_W'(1);
  assign span_frames = SPAN_W'(bank_i.delay) + (span_entries << bank_i.entry_log2)
                       + SPAN_W'(FF_TAIL_FRAMES);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_q <= '0;
    end else if (accept) begin
      span_q <= (span_frames << 2) - SPAN_W'(1) - SPAN_W'(phase);
    end else if (stop) begin
      span_q <= '0;
    end else if (span_q != '0) begin
      span_q <= span_q - SPAN_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_writes_q <= '0;
      busy_clocks_q  <= '0;
    end else if (!busy_q) begin
      clear_writes_q <= '0;
      busy_clocks_q  <= '0;
    end else begin
      busy_clocks_q <= busy_clocks_q + 1'b1;
      if (clear_write) begin
        clear_writes_q <= clear_writes_q + 1'b1;
      end
    end
  end

  `UB_ASSERT(a_pulse_length, running == (span_q != '0))
  `UB_ASSERT(a_clear_in_order,
             clear_write |-> ram_addr == addr_t'(clear_writes_q) && ram_wdata == '0)
  `UB_ASSERT(a_clear_covers_table, $past(rst_ni) && $fell(busy_q) |-> $past(clear_writes_q)
                                   == (FF_ADDR_W + 2)'(2 * FF_ENTRIES - 1) && $past(clear_write))
  `UB_ASSERT(a_clear_within_frames, busy_q |-> busy_clocks_q < 13'(FF_CLEAR_FRAMES * FRAME_CLOCKS))

  // An RF pulse end alone leaves a pending half in place
  ff_cause_t cause_other;

  always_comb begin
    cause_other       = cause_now;
    cause_other.pulse = 1'b0;
  end

  `UB_ASSERT(a_pulse_end_keeps_pending, $past(rst_ni) && $past(pending_q && pulse_end_i && !accept
                                        && cause_other == '0) |-> pending_q)
`endif

  `UB_COVER(c_swap, accept && pending_q && cause_now == '0)
  `UB_COVER(c_pending_dropped_at_accept, accept && pending_q && cause_now != '0)
  `UB_COVER(c_learned, learned)
  `UB_COVER(c_accept_after_tail, accept && $past(pulse_end))
  `UB_COVER(c_accept_phase_0, accept && phase == 2'd0)
  `UB_COVER(c_accept_phase_3, accept && phase == 2'd3)
  `UB_COVER(c_refused_running, events_o.refused && running)
  `UB_COVER(c_refused_busy, events_o.refused && busy_q)
  `UB_COVER(c_refused_trip, events_o.refused && trip_i && !running)
  `UB_COVER(c_refused_mode, events_o.refused && !iq_mode_i && !running)
  `UB_COVER(c_refused_host_write, events_o.refused && host_write_active && !running && !busy_q)
  `UB_COVER(c_refused_clear, events_o.refused && clear_now)
  `UB_COVER(c_cause_trip, running && cause_now.trip)
  `UB_COVER(c_cause_mode, running && cause_now.mode)
  `UB_COVER(c_cause_hold, running && cause_now.hold)
  `UB_COVER(c_cause_err_limit, cause_now.err_limit)
  `UB_COVER(c_cause_disabled, running && cause_now.disabled)
  `UB_COVER(c_cause_ratio, running && cause_now.ratio)
  `UB_COVER(c_clear_mid_pulse, running && clear_now)
  `UB_COVER(c_pulsed_accept, accept && pulsed_i)
  `UB_COVER(c_refused_with_sequencer, events_o.refused && pulsed_i && !pulse_accept_i && !running
                                      && !busy_q && !trip_i && iq_mode_i && !host_write_active)
  `UB_COVER(c_sequencer_accepts_alone, trigger_i && bank_i.enable && pulse_accept_i && refuse)
  `UB_COVER(c_pulse_end_in_play, cause_now.pulse && position_q.kind == FF_PLAY)
  `UB_COVER(c_pulse_end_in_tail, cause_now.pulse && position_q.kind == FF_TAIL)
  `UB_COVER(c_pulse_end_with_pending, pulse_end_i && pending_q && !running)
  `UB_COVER(c_pending_dropped, pending_q && !accept && cause_now != '0)
  `UB_COVER(c_latch_hit, access_i.req && !access_i.write && access_i.q_word && latch_hit && !busy_q)
  `UB_COVER(c_write_refused, access_i.req && access_i.write && !write_accepted)
  `UB_COVER(c_read_while_busy, access_i.req && !access_i.write && busy_q)

endmodule
