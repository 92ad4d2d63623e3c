// Pulse sequencer of one channel, with its segment table and host window
module ub_pulse_seq
  import ub_pkg::*;
#(
    parameter int unsigned SEGMENTS   = PULSE_SEGMENTS,   // segments of one half
    parameter int unsigned DURATION_W = PULSE_DURATION_W  // duration bits the sequencer counts
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  timing_t                timing_i,       // loop timing
    input  pulse_bank_t            bank_i,         // active bank
    input  logic                   follower_i,
    input  logic                   mode_change_i,
    input  logic                   trip_i,
    input  logic                   trigger_i,      // accepting clock
    input  logic                   swap_i,         // command clock
    output logic                   accept_o,
    output logic                   end_o,
    output logic                   hold_o,
    output logic                   playing_o,
    output pulse_setpoint_t        segment_o,
    output pulse_flags_t           flags_o,
    input  pulse_access_t          access_i,
    output logic            [31:0] rdata_o,
    output logic                   refused_o,
    output pulse_status_t          status_o,
    output pulse_events_t          events_o
);

  `include "ub_assert.svh"

  localparam int unsigned SEGMENT_W = $clog2(SEGMENTS);
  localparam int unsigned ADDR_W = SEGMENT_W + 2;
  localparam int unsigned DEPTH = 4 * SEGMENTS;
  localparam logic [1:0] LAST_PHASE = 2'd3;

  `UB_STATIC_ASSERT(s_segments,
                    SEGMENTS >= 2 && SEGMENTS <= PULSE_SEGMENTS && SEGMENTS == 2 ** SEGMENT_W)
  `UB_STATIC_ASSERT(s_duration_width, DURATION_W >= 1 && DURATION_W <= PULSE_DURATION_W)

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [SEGMENT_W-1:0] index_t;
  typedef logic [DURATION_W-1:0] duration_t;

  // Host words as the RAM keeps them, with every unused bit dropped
  typedef struct packed {
    logic                             last;
    logic                             tuner;
    logic                             collapse;
    logic [PULSE_DURATION_HIGH_W-1:0] duration_high;
    logic [PHASE_W-1:0]               phase;
  } host_word1_t;

  logic [1:0] phase;
  logic       frame_end;
  logic       sequencer_clock;  // phases 0 and 1, the host has 2 and 3

  assign phase = timing_i.frame_phase;
  assign frame_end = phase == LAST_PHASE;
  assign sequencer_clock = !phase[1];

  function automatic duration_t duration_of(logic [PULSE_DURATION_HIGH_W-1:0] high,
                                            logic [PULSE_DURATION_LOW_W-1:0] low);
    logic [PULSE_DURATION_W-1:0] full;
    full = {high, low};
    return full[DURATION_W-1:0];
  endfunction

  // TRIGGER
  pulse_state_e                     state_q;
  logic                             busy_q;
  logic                             valid_q;
  logic                             pending_q;
  logic                             active_half_q;
  logic         [PULSE_COUNT_W-1:0] count_q;
  logic                             pulsed;
  logic                             running;
  logic                             stop_cause;
  logic                             stop;
  logic                             refuse;
  logic                             accept;

  assign pulsed = bank_i.enable && !follower_i;
  assign running = state_q != PULSE_IDLE;
  assign stop_cause = trip_i || mode_change_i;
  assign stop = running && stop_cause;
  assign refuse = running || busy_q || trip_i || !(valid_q || pending_q);
  assign accept = trigger_i && pulsed && !refuse;

  // A swap command in the accepting clock sees the pending bit of that clock,
  // so it is dropped when the trigger applies a swap and kept otherwise.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= 1'b0;
      pending_q     <= 1'b0;
      active_half_q <= 1'b0;
      count_q       <= '0;
    end else if (accept) begin
      count_q   <= count_q + 1'b1;
      pending_q <= !pending_q && swap_i;
      if (pending_q) begin
        active_half_q <= !active_half_q;
        valid_q       <= 1'b1;
      end
    end else if (swap_i) begin
      pending_q <= 1'b1;
    end
  end

  // PULSE POSITION
  // A pulse waits for the end of its trigger frame, reads segment 0 in the
  // fixed frame and counts the delay frames. Every later move happens at the
  // edge ending phase 3, so segments start in phase 0.
  logic                           trigger_frame_q;  // rest of the trigger frame
  logic                           fixed_frame_q;
  logic       [PULSE_DELAY_W-1:0] delay_q;          // delay frames after this one
  duration_t                      remaining_q;      // frames left in the segment, this one included
  index_t                         fetch_index_q;    // segment that is read next
  index_t                         index_q;          // segment that plays
  logic                           final_q;          // the playing segment ends the pulse
  logic                           capture_q;
  pulse_segment_t                 next_q;           // prefetched segment
  logic                           delay_last;
  logic                           segment_last;
  logic                           next_zero;
  logic                           advance;
  logic                           finish;
  logic                           start;
  logic                           ended;

  assign delay_last = state_q == PULSE_DELAY && !trigger_frame_q && delay_q == '0;
  assign segment_last = state_q == PULSE_SEGMENT && remaining_q == duration_t'(1);
  assign next_zero = next_q.duration == '0;
  assign advance = frame_end && (delay_last || segment_last);
  assign finish = final_q || next_zero;
  assign start = advance && !finish && !stop;
  assign ended = advance && finish && !stop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= PULSE_IDLE;
      trigger_frame_q <= 1'b0;
      fixed_frame_q   <= 1'b0;
      delay_q         <= '0;
      capture_q       <= 1'b0;
    end else if (accept) begin
      state_q         <= PULSE_DELAY;
      trigger_frame_q <= !frame_end;
      fixed_frame_q   <= frame_end;
      delay_q         <= bank_i.delay;
      capture_q       <= bank_i.capture;
    end else if (stop || ended) begin
      state_q         <= PULSE_IDLE;
      trigger_frame_q <= 1'b0;
      fixed_frame_q   <= 1'b0;
    end else if (frame_end && state_q == PULSE_DELAY) begin
      trigger_frame_q <= 1'b0;
      fixed_frame_q   <= trigger_frame_q;
      if (start) begin
        state_q <= PULSE_SEGMENT;
      end else if (!trigger_frame_q) begin
        delay_q <= delay_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q   <= '0;
      fetch_index_q <= '0;
      index_q       <= '0;
      final_q       <= 1'b0;
    end else if (accept) begin
      fetch_index_q <= '0;
      index_q       <= '0;
      final_q       <= 1'b0;
    end else if (start) begin
      remaining_q   <= next_q.duration[DURATION_W-1:0];
      fetch_index_q <= fetch_index_q + 1'b1;
      index_q       <= fetch_index_q;
      final_q       <= next_q.last || fetch_index_q == index_t'(SEGMENTS - 1);
    end else if (frame_end && state_q == PULSE_SEGMENT) begin
      remaining_q <= remaining_q - 1'b1;
    end
  end

  // RAM PORT
  logic                    ram_req;
  logic                    ram_write;
  addr_t                   ram_addr;
  logic  [PULSE_RAM_W-1:0] ram_wdata;
  logic  [PULSE_RAM_W-1:0] ram_rdata;
  pulse_word0_t            ram_word0;
  pulse_word1_t            ram_word1;

  assign ram_word0 = pulse_word0_t'(ram_rdata);
  assign ram_word1 = pulse_word1_t'(ram_rdata);

  // PREFETCH
  // The next segment is read in phases 0 and 1 of the fixed frame and of
  // every segment frame, and the RAM output is registered in the clock after
  // each read.
  logic fetch;
  logic fetched_q;

  assign fetch = sequencer_clock && (fixed_frame_q || (state_q == PULSE_SEGMENT && !final_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetched_q <= 1'b0;
      next_q    <= '0;
    end else begin
      fetched_q <= fetch;
      if (fetched_q && phase == 2'd1) begin
        next_q.last         <= ram_word0.last;
        next_q.tuner        <= ram_word0.tuner;
        next_q.collapse     <= ram_word0.collapse;
        next_q.duration     <= PULSE_DURATION_W'(duration_of(ram_word0.duration_high,
                                                         ram_word0.duration_low));
        next_q.target.amp   <= ram_word0.amp;
        next_q.target.phase <= ram_word0.phase;
      end
      if (fetched_q && phase == 2'd2) begin
        next_q.amp_step   <= ram_word1.amp_step;
        next_q.phase_step <= ram_word1.phase_step;
      end
    end
  end

  // PLAYING SEGMENT
  // The setpoint changes only at frame ends, so the controller sees one
  // segment for a whole frame. After a stop it clears at the next frame end.
  pulse_setpoint_t setpoint_q;
  logic            collapse_q;
  logic            tuner_q;
  logic            capture_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setpoint_q      <= '0;
      collapse_q      <= 1'b0;
      tuner_q         <= 1'b0;
      capture_start_q <= 1'b0;
    end else begin
      capture_start_q <= start && state_q == PULSE_DELAY && capture_q;
      if (start) begin
        setpoint_q.target     <= next_q.target;
        setpoint_q.amp_step   <= next_q.amp_step;
        setpoint_q.phase_step <= next_q.phase_step;
        collapse_q            <= next_q.collapse;
        tuner_q               <= next_q.tuner;
      end else if (frame_end && !(state_q == PULSE_SEGMENT && !segment_last && !stop)) begin
        setpoint_q <= '0;
        collapse_q <= 1'b0;
        tuner_q    <= 1'b0;
      end
    end
  end

  assign playing_o = state_q == PULSE_SEGMENT;
  assign segment_o = setpoint_q;
  assign hold_o = pulsed && (!playing_o || stop_cause);
  assign accept_o = accept;
  assign end_o = stop || ended;

  always_comb begin
    flags_o          = '0;
    flags_o.pulsed   = pulsed;
    flags_o.playing  = playing_o;
    flags_o.collapse = playing_o && collapse_q;
    flags_o.tuner    = playing_o && tuner_q;
    flags_o.capture  = capture_start_q;
  end

  // CLEAR
  // Reset starts the clear, so the table is busy from clock 0. It takes the
  // sequencer's two RAM clocks of every frame.
  addr_t clear_addr_q;
  logic  clear_write;

  assign clear_write = busy_q && sequencer_clock;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b1;
      clear_addr_q <= '0;
    end else if (clear_write) begin
      clear_addr_q <= clear_addr_q + 1'b1;
      if (clear_addr_q == '1) begin
        busy_q <= 1'b0;
      end
    end
  end

  // HOST WINDOW
  // Words 0 to 2 are held, and word 3 lands the segment in the first two host
  // clocks after the request. Every decision is taken in the request clock.
  logic        [              31:0] held_word0_q;
  host_word1_t                      held_word1_q;
  logic        [         AMP_W-1:0] held_word2_q;
  logic        [       PHASE_W-1:0] land_word3_q;
  logic        [               1:0] land_left_q;   // RAM writes of a landing still to do
  logic                             host_half_q;
  index_t                           host_index_q;
  logic                             host_ram_word_q;
  logic                             host_upper_q;  // odd host word, the upper half of the RAM word
  logic                             host_read_q;
  logic                             host_data_q;
  logic        [              31:0] rdata_q;
  logic                             refused_q;
  duration_t                        held_duration;
  logic                             write_accepted;
  logic                             host_read;
  logic                             host_write;
  pulse_word0_t                     land_ram_word0;
  pulse_word1_t                     land_ram_word1;

  always_comb begin
    land_ram_word0               = '0;
    land_ram_word0.amp           = held_word0_q[AMP_W-1:0];
    land_ram_word0.duration_low  = held_word0_q[31:AMP_W];
    land_ram_word0.phase         = held_word1_q.phase;
    land_ram_word0.duration_high = held_word1_q.duration_high;
    land_ram_word0.collapse      = held_word1_q.collapse;
    land_ram_word0.tuner         = held_word1_q.tuner;
    land_ram_word0.last          = held_word1_q.last;
    land_ram_word1               = '0;
    land_ram_word1.amp_step      = held_word2_q;
    land_ram_word1.phase_step    = land_word3_q;
  end

  assign held_duration = duration_of(land_ram_word0.duration_high, land_ram_word0.duration_low);
  assign write_accepted = access_i.half != active_half_q && !pending_q && !busy_q
                          && (access_i.word != 2'd3 || held_duration != '0);
  assign host_read = !sequencer_clock && host_read_q;
  assign host_write = !sequencer_clock && !host_read_q && land_left_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_word0_q    <= '0;
      held_word1_q    <= '0;
      held_word2_q    <= '0;
      land_word3_q    <= '0;
      land_left_q     <= '0;
      host_half_q     <= 1'b0;
      host_index_q    <= '0;
      host_ram_word_q <= 1'b0;
      host_upper_q    <= 1'b0;
      host_read_q     <= 1'b0;
      host_data_q     <= 1'b0;
      rdata_q         <= '0;
      refused_q       <= 1'b0;
    end else begin
      host_data_q <= host_read;
      if (host_read) begin
        host_read_q <= 1'b0;
      end
      if (host_write) begin
        land_left_q <= land_left_q - 1'b1;
      end
      if (host_data_q) begin
        rdata_q <= host_upper_q ? ram_rdata[63:32] : ram_rdata[31:0];
      end

      if (access_i.req) begin
        host_half_q     <= access_i.half;
        host_index_q    <= index_t'(access_i.segment);
        host_ram_word_q <= access_i.word[1];
        host_upper_q    <= access_i.word[0];
        rdata_q         <= '0;
        refused_q       <= access_i.write && !write_accepted;
        if (!access_i.write) begin
          host_read_q <= !busy_q;
        end else if (write_accepted) begin
          unique case (access_i.word)
            2'd0: held_word0_q <= access_i.wdata;
            2'd1: held_word1_q <= host_word1_t'(access_i.wdata[$bits(host_word1_t)-1:0]);
            2'd2: held_word2_q <= access_i.wdata[AMP_W-1:0];
            default: begin
              land_word3_q <= access_i.wdata[PHASE_W-1:0];
              land_left_q  <= 2'd2;
            end
          endcase
        end
      end
    end
  end

  assign rdata_o   = rdata_q;
  assign refused_o = refused_q;

  // RAM
  // Phases 0 and 1 belong to the clear or the prefetch, phases 2 and 3 to the
  // host, so the two never meet in one RAM clock.
  always_comb begin
    ram_req   = 1'b0;
    ram_write = 1'b0;
    ram_addr  = '0;
    ram_wdata = '0;
    if (clear_write) begin
      ram_req   = 1'b1;
      ram_write = 1'b1;
      ram_addr  = clear_addr_q;
    end else if (fetch) begin
      ram_req  = 1'b1;
      ram_addr = {active_half_q, fetch_index_q, phase[0]};
    end else if (host_read) begin
      ram_req  = 1'b1;
      ram_addr = {host_half_q, host_index_q, host_ram_word_q};
    end else if (host_write) begin
      ram_req   = 1'b1;
      ram_write = 1'b1;
      ram_addr  = {host_half_q, host_index_q, land_left_q[0]};
      ram_wdata = land_left_q[1] ? land_ram_word0 : land_ram_word1;
    end
  end

  ub_ram_sp #(
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .DATA_W(PULSE_RAM_W)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .write_i(ram_write),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // The unused bits of every word are written as zero, by the clear and by
  // each landing, and only the assertions read them back.
  logic unused_word0_bits;
  logic unused_word1_bits;

  assign unused_word0_bits = |ram_word0.unused_high;
  assign unused_word1_bits = |{ram_word1.unused_high, ram_word1.unused_low};

  // STATUS
  always_comb begin
    status_o             = '0;
    status_o.state       = state_q;
    status_o.segment     = PULSE_SEGMENT_W'(index_q);
    status_o.active_half = active_half_q;
    status_o.valid       = valid_q;
    status_o.pending     = pending_q;
    status_o.busy        = busy_q;
    status_o.count       = count_q;
  end

  assign events_o.refused = trigger_i && pulsed && refuse;
  assign events_o.stopped = stop;
  assign events_o.ended   = ended;

  // ASSERTIONS
  `UB_ASSERT_KNOWN(a_inputs_known, {trigger_i, swap_i, trip_i, mode_change_i, follower_i,
                                    bank_i.enable, access_i.req})
  `UB_ASSERT_KNOWN(a_outputs_known, {accept_o, end_o, hold_o, playing_o, segment_o, flags_o,
                                     rdata_o, refused_o, status_o, events_o})
  `UB_ASSERT(a_phase_steps, $past(rst_ni) |-> phase == $past(phase) + 2'd1)
  `UB_ASSERT(a_access_spacing, access_i.req |=> !access_i.req [* PULSE_WINDOW_WAITS + 1])
  `UB_ASSERT(a_access_known, access_i.req |-> !$isunknown({access_i.write, access_i.half,
                                                           access_i.segment, access_i.word}))

  // Trigger decisions
  `UB_ASSERT(a_accept_rules, accept |-> pulsed && !running && !busy_q && !trip_i
                             && (valid_q || pending_q))
  `UB_ASSERT(a_refuse_rules, events_o.refused |-> trigger_i && pulsed && !accept)
  `UB_ASSERT(a_ignored, trigger_i && !pulsed |-> !accept && !events_o.refused)
  `UB_ASSERT(a_accept_to_delay, accept |=> state_q == PULSE_DELAY && index_q == '0)
  `UB_ASSERT(a_count_on_accept, $past(rst_ni) && count_q != $past(count_q) |-> $past(accept))

  // The table of a pulse
  `UB_ASSERT(a_active_half_held, $past(rst_ni) && $past(running) |-> active_half_q
                                 == $past(active_half_q))
  `UB_ASSERT(a_swap_at_accept, $past(rst_ni) && active_half_q != $past(active_half_q) |-> $past(
                               accept) && $past(pending_q))
  `UB_ASSERT(a_valid_by_swap, $past(rst_ni) && valid_q && !$past(valid_q) |-> $past(accept)
                              && $past(pending_q))
  `UB_ASSERT(a_busy_alone, busy_q |-> !running && !valid_q && land_left_q == '0 && !host_read_q)
  `UB_ASSERT(a_one_ram_access, $onehot0({clear_write, fetch, host_read, host_write}))
  `UB_ASSERT(a_host_clocks, host_read || host_write |-> phase inside {2'd2, 2'd3})
  `UB_ASSERT(a_sequencer_clocks, clear_write || fetch |-> phase inside {2'd0, 2'd1})
  `UB_ASSERT(a_fetch_in_pulse, fetch |-> running && ram_addr[ADDR_W-1] == active_half_q)
  `UB_ASSERT(a_host_writes_shadow, host_write |-> ram_addr[ADDR_W-1] != active_half_q && !pending_q)
  `UB_ASSERT(a_no_swap_in_landing, land_left_q != '0 |-> !swap_i)
  `UB_ASSERT(a_word0_unused_zero, (fetched_q && phase == 2'd1) || (host_data_q && !host_ram_word_q)
                                  |-> !unused_word0_bits)
  `UB_ASSERT(a_word1_unused_zero, (fetched_q && phase == 2'd2) || (host_data_q && host_ram_word_q)
                                  |-> !unused_word1_bits)
  `UB_ASSERT(a_played_duration, start |-> next_q.duration != '0)

  // Outputs of the playing segment
  `UB_ASSERT(a_segment_at_frame_end, $past(rst_ni) && segment_o != $past(segment_o) |-> $past(
                                     frame_end))
  `UB_ASSERT(a_segment_zero_between, $past(rst_ni) && $past(frame_end) && !playing_o |-> segment_o
                                     == '0 && !collapse_q && !tuner_q)
  `UB_ASSERT(a_segment_starts_frame, $past(rst_ni) && playing_o && !$past(playing_o) |-> $past(
                                     frame_end) && $past(state_q) == PULSE_DELAY)
  `UB_ASSERT(a_end_event, end_o |-> running && !(events_o.ended && events_o.stopped))
  `UB_ASSERT(a_end_to_idle, end_o |=> state_q == PULSE_IDLE)
  `UB_ASSERT(a_idle_after_end, $past(rst_ni) && $past(running) && !running |-> $past(end_o))
  `UB_ASSERT(a_hold_between_segments, pulsed && !playing_o |-> hold_o)
  `UB_ASSERT(a_capture_at_first_segment, flags_o.capture |-> playing_o && index_q == '0 && $past(
                                         state_q) == PULSE_DELAY)


`ifndef UB_NO_ASSERT
  // PULSE LENGTH
  // A pulse accepted in clock t ends with clock E = b + 4 (D + sum(d)) + 4,
  // where b is the last clock of its frame, so it is idle again by clock
  // t + 4 (D + sum(d)) + 8. Both counts add each segment as it starts.
  localparam int unsigned SPAN_W = 32;

  logic [SPAN_W-1:0] budget_q;    // clocks left before the bound
  logic [SPAN_W-1:0] until_end_q; // clocks left before the next segment boundary
  logic [SPAN_W-1:0] segment_clocks;
  logic [       1:0] frame_rest;
  logic [      12:0] busy_clocks_q;
  logic [ADDR_W:0]   clear_writes_q;
  logic [       2:0] window_age_q;  // clocks since the last request, saturating

  assign segment_clocks = SPAN_W'(next_q.duration) << 2;
  assign frame_rest = ~phase;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      budget_q    <= '0;
      until_end_q <= '0;
    end else if (accept) begin
      budget_q    <= (SPAN_W'(bank_i.delay) << 2) + SPAN_W'(7);
      until_end_q <= (SPAN_W'(bank_i.delay) << 2) + SPAN_W'(frame_rest) + SPAN_W'(3);
    end else if (running) begin
      budget_q    <= budget_q - SPAN_W'(1) + (start ? segment_clocks : '0);
      until_end_q <= until_end_q - SPAN_W'(1) + (start ? segment_clocks : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_clocks_q  <= '0;
      clear_writes_q <= '0;
    end else if (busy_q) begin
      busy_clocks_q <= busy_clocks_q + 1'b1;
      if (clear_write) begin
        clear_writes_q <= clear_writes_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_age_q <= '1;
    end else if (access_i.req) begin
      window_age_q <= 3'd1;
    end else if (window_age_q != '1) begin
      window_age_q <= window_age_q + 1'b1;
    end
  end

  `UB_ASSERT(a_pulse_within_bound, running |-> budget_q != '0)
  `UB_ASSERT(a_segment_boundary, running && !stop && until_end_q == '0 |-> start || ended)
  `UB_ASSERT(a_boundary_on_time, start || ended |-> until_end_q == '0)
  `UB_ASSERT(a_clear_in_order, clear_write |-> ram_addr == addr_t'(clear_writes_q) && ram_wdata
                               == '0)
  `UB_ASSERT(a_clear_covers_table, $past(rst_ni) && $fell(busy_q) |-> $past(clear_writes_q)
                                   == (ADDR_W + 1)'(DEPTH - 1) && $past(clear_write))
  `UB_ASSERT(a_window_served, window_age_q >= 3'(PULSE_WINDOW_WAITS) |-> land_left_q == '0
                              && !host_read_q && !host_data_q)
  `UB_ASSERT(a_window_results_held, window_age_q > 3'(PULSE_WINDOW_WAITS) |-> $stable(rdata_o)
                                    && $stable(refused_o))
  `UB_ASSERT(a_clear_within_frames, busy_q |-> busy_clocks_q < 13'(DEPTH / 2 * FRAME_CLOCKS))
`endif

  // Cover points
  `UB_COVER(c_one_frame_segment, start && next_q.duration == PULSE_DURATION_W'(1))
  `UB_COVER(c_one_frame_run, start && $past(start, FRAME_CLOCKS) && $past(start, 2 * FRAME_CLOCKS))
  `UB_COVER(c_end_at_last_flag, ended && final_q && index_q != index_t'(SEGMENTS - 1))
  `UB_COVER(c_end_after_all_segments, ended && index_q == index_t'(SEGMENTS - 1))
  `UB_COVER(c_end_at_zero_duration, ended && !final_q && state_q == PULSE_SEGMENT)
  `UB_COVER(c_end_at_zero_first_segment, ended && state_q == PULSE_DELAY)
  `UB_COVER(c_swap_at_trigger, accept && pending_q)
  `UB_COVER(c_swap_command_at_trigger, accept && swap_i)
  `UB_COVER(c_refused_running, events_o.refused && running)
  `UB_COVER(c_refused_busy, events_o.refused && busy_q)
  `UB_COVER(c_refused_trip, events_o.refused && trip_i && !running && !busy_q)
  `UB_COVER(c_refused_no_table, events_o.refused && !(valid_q || pending_q) && !running && !busy_q
                                && !trip_i)
  `UB_COVER(c_refused_at_end, events_o.refused && ended)
  `UB_COVER(c_accept_phase_0, accept && phase == 2'd0)
  `UB_COVER(c_accept_phase_3, accept && phase == 2'd3)
  `UB_COVER(c_stop_in_delay, stop && state_q == PULSE_DELAY)
  `UB_COVER(c_stop_at_segment_end, stop && segment_last && frame_end)
  `UB_COVER(c_stop_by_mode_change, stop && mode_change_i && !trip_i)
  `UB_COVER(c_write_refused_active, access_i.req && access_i.write
                                    && access_i.half == active_half_q)
  `UB_COVER(c_write_refused_pending, access_i.req && access_i.write && pending_q)
  `UB_COVER(c_write_refused_busy, access_i.req && access_i.write && busy_q)
  `UB_COVER(c_write_refused_zero, access_i.req && access_i.write && access_i.word == 2'd3
                                  && held_duration == '0)
  `UB_COVER(c_landing, host_write && land_left_q == 2'd1)
  `UB_COVER(c_read_while_busy, access_i.req && !access_i.write && busy_q)

endmodule
