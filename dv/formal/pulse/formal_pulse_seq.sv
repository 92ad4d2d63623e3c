// Active half and pulse length of ub_pulse_seq at a small table, with free stimulus
module formal_pulse_seq
  import ub_pkg::*;
#(
  parameter int unsigned SEGMENTS   = 4,
  parameter int unsigned DURATION_W = 2,
  parameter int unsigned DELAY_MAX  = 3
) (
  input logic          clk_i,
  input logic          rst_ni,
  input pulse_bank_t   bank_i,
  input logic          follower_i,
  input logic          mode_change_i,
  input logic          trip_i,
  input logic          trigger_i,
  input logic          swap_i,
  input pulse_access_t access_i
);

  localparam int unsigned SEGMENT_W = $clog2(SEGMENTS);
  localparam int unsigned SPAN_W = 8;

  timing_t         timing;
  logic            accept;
  logic            end_pulse;
  logic            hold;
  logic            playing;
  pulse_setpoint_t segment;
  pulse_flags_t    flags;
  logic     [31:0] rdata;
  logic            refused;
  pulse_status_t   status;
  pulse_events_t   events;

  formal_slot_timer u_timer (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .timing_o(timing)
  );

  ub_pulse_seq #(
    .SEGMENTS  (SEGMENTS),
    .DURATION_W(DURATION_W)
  ) dut (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .timing_i     (timing),
    .bank_i       (bank_i),
    .follower_i   (follower_i),
    .mode_change_i(mode_change_i),
    .trip_i       (trip_i),
    .trigger_i    (trigger_i),
    .swap_i       (swap_i),
    .accept_o     (accept),
    .end_o        (end_pulse),
    .hold_o       (hold),
    .playing_o    (playing),
    .segment_o    (segment),
    .flags_o      (flags),
    .access_i     (access_i),
    .rdata_o      (rdata),
    .refused_o    (refused),
    .status_o     (status),
    .events_o     (events)
  );

  // ENVIRONMENT
  // The flops start anywhere, so the first clock is spent in reset. Every APB
  // transfer has a setup phase and the window takes 5 wait states, so a new
  // window access starts 7 clocks after the last one at the earliest, and no
  // swap command (itself an APB write) acts in the first 7 clocks of one.
  logic       started_q = 1'b0;
  logic [2:0] since_access_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_access_q <= '1;
    end else if (access_i.req) begin
      since_access_q <= 3'd1;
    end else if (since_access_q != '1) begin
      since_access_q <= since_access_q + 3'd1;
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    assume (bank_i.delay <= PULSE_DELAY_W'(DELAY_MAX));
    assume (access_i.segment < PULSE_SEGMENT_W'(SEGMENTS));
    if (since_access_q != '1) begin
      assume (!access_i.req && !swap_i);
    end
    if (access_i.req) begin
      assume (!swap_i);
    end
  end

`ifdef FORMAL_COVER
  // The cover task narrows the stimulus to one channel in pulsed operation
  // that writes segment 0 of half 1 and trips only while a segment plays, so
  // the solver reaches a played pulse sooner. Every trace it finds is also a
  // trace of the proof.
  always_comb begin
    assume (bank_i.enable && !follower_i && !mode_change_i && bank_i.delay == '0);
    assume (!access_i.req || (access_i.write && access_i.half && access_i.segment == '0));
    assume (!trip_i || playing);
  end
`endif

  // TABLE FRAMES
  // tail[h][k] is the number of frames that half h plays from segment k on,
  // read from the RAM model itself: up to the first last flag or the last
  // segment, and never a segment whose duration reads zero.
  logic [DURATION_W-1:0] duration [2][SEGMENTS];
  logic                  last     [2][SEGMENTS];
  logic [SPAN_W-1:0]     tail     [2][SEGMENTS+1];

  for (genvar h = 0; h < 2; h++) begin : g_half
    for (genvar k = 0; k < SEGMENTS; k++) begin : g_segment
      pulse_word0_t word;

      assign word = pulse_word0_t'(dut.u_ram.mem_q[{1'(h), SEGMENT_W'(k), 1'b0}]);
      assign duration[h][k] = word.duration_low[DURATION_W-1:0];
      assign last[h][k] = word.last;
    end
  end

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      tail[h][SEGMENTS] = '0;
      for (int k = SEGMENTS - 1; k >= 0; k--) begin
        if (duration[h][k] == '0) begin
          tail[h][k] = '0;
        end else if (last[h][k] || k == SEGMENTS - 1) begin
          tail[h][k] = SPAN_W'(duration[h][k]);
        end else begin
          tail[h][k] = SPAN_W'(duration[h][k]) + tail[h][k+1];
        end
      end
    end
  end

  // The trigger plays the half that it makes active
  logic              new_half;
  logic [SPAN_W-1:0] table_frames;

  assign new_half = status.pending ? !status.active_half : status.active_half;
  assign table_frames = tail[new_half][0];

  // PULSE CLOCKS
  // From the edge ending t, budget_q counts down to clock t + 4 (D + sum(d)) + 8,
  // the first clock by which the pulse must be idle. to_end_q counts down to
  // clock E = b + 4 (D + sum(d)) + 4 and to_start_q to clock S0 = b + 4 D + 5,
  // with b - t = 3 - phase.
  logic [SPAN_W-1:0] budget_q;
  logic [SPAN_W-1:0] to_end_q;
  logic [SPAN_W-1:0] to_start_q;
  logic [SPAN_W-1:0] delay_frames;
  logic [SPAN_W-1:0] frame_rest;
  logic              running;
  logic              past_valid_q;
  logic              past_running_q;
  logic              past_playing_q;
  logic              past_half_q;
  logic              past_end_q;

  assign running = status.state != PULSE_IDLE;
  assign delay_frames = SPAN_W'(bank_i.delay);
  assign frame_rest = SPAN_W'(2'd3 - timing.frame_phase);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      budget_q       <= '0;
      to_end_q       <= '0;
      to_start_q     <= '0;
      past_valid_q   <= 1'b0;
      past_running_q <= 1'b0;
      past_playing_q <= 1'b0;
      past_half_q    <= 1'b0;
      past_end_q     <= 1'b0;
    end else begin
      past_valid_q   <= 1'b1;
      past_running_q <= running;
      past_playing_q <= playing;
      past_half_q    <= status.active_half;
      past_end_q     <= end_pulse;
      if (accept) begin
        budget_q   <= ((delay_frames + table_frames) << 2) + SPAN_W'(7);
        to_end_q   <= frame_rest + ((delay_frames + table_frames) << 2) + SPAN_W'(3);
        to_start_q <= frame_rest + (delay_frames << 2) + SPAN_W'(4);
      end else begin
        if (budget_q != '0) begin
          budget_q <= budget_q - SPAN_W'(1);
        end
        if (to_end_q != '0) begin
          to_end_q <= to_end_q - SPAN_W'(1);
        end
        if (to_start_q != '0) begin
          to_start_q <= to_start_q - SPAN_W'(1);
        end
      end
    end
  end

  // PROPERTIES
  // (a) the active half holds from the edge ending t until the pulse is idle
  a_active_half_held :
  assert property (@(posedge clk_i)
    !rst_ni || !past_valid_q || !past_running_q || status.active_half == past_half_q);

  // (b) a pulse accepted in clock t is idle by clock t + 4 (D + sum(d)) + 8
  a_pulse_within_bound :
  assert property (@(posedge clk_i) !rst_ni || !running || budget_q != '0);

  // a normal end falls exactly in clock E, and only there
  a_end_at_e :
  assert property (@(posedge clk_i) !rst_ni || !events.ended || to_end_q == '0);

  a_end_not_late :
  assert property (@(posedge clk_i)
    !rst_ni || !running || to_end_q != '0 || events.ended || events.stopped);

  // segment 0 starts exactly in clock S0
  a_start_at_s0 :
  assert property (@(posedge clk_i)
    !rst_ni || !playing || past_playing_q || to_start_q == '0);

  // a pulse ends only by its end or stop event
  a_idle_by_event :
  assert property (@(posedge clk_i)
    !rst_ni || !past_valid_q || !past_running_q || running || past_end_q);

  // INDUCTIVE STRENGTHENING
  // White-box invariants that tie the counts above to the sequencer's own
  // registers and to the table of the active half, so the properties become
  // inductive. Each is a property of the design in its own right.
  logic                  half;
  logic [1:0]            phase;
  logic [SPAN_W-1:0]     phase_rest;     // clocks left in this frame after this one
  logic                  in_delay;
  logic                  in_segment;
  logic                  prefetched;     // next_q holds the segment at fetch_index_q
  logic [SEGMENT_W-1:0]  fetch_index;
  logic [SEGMENT_W-1:0]  index;
  logic [SPAN_W-1:0]     tail_after;     // frames after the playing segment
  logic [SPAN_W-1:0]     expected_end;   // clocks to E
  logic [SPAN_W-1:0]     expected_start; // clocks to S0
  pulse_word0_t          ram_word;

  assign half = status.active_half;
  assign phase = timing.frame_phase;
  assign phase_rest = SPAN_W'(2'd3 - phase);
  assign in_delay = status.state == PULSE_DELAY;
  assign in_segment = status.state == PULSE_SEGMENT;
  assign fetch_index = dut.fetch_index_q;
  assign index = dut.index_q;
  assign ram_word = pulse_word0_t'(dut.u_ram.rdata_q);
  assign tail_after = dut.final_q ? '0 : tail[half][index+SEGMENT_W'(1)];
  assign prefetched = (in_delay && !dut.trigger_frame_q && !dut.fixed_frame_q)
                      || ((dut.fixed_frame_q || (in_segment && !dut.final_q)) && phase[1]);
  assign expected_start = phase_rest + (SPAN_W'(dut.trigger_frame_q) << 2)
                          + (SPAN_W'(dut.delay_q) << 2) + SPAN_W'(1);
  assign expected_end = in_segment
                        ? phase_rest + ((SPAN_W'(dut.remaining_q) - SPAN_W'(1)) << 2)
                          + (tail_after << 2)
                        : expected_start - SPAN_W'(1) + (tail[half][0] << 2);

  a_h_busy_idle :
  assert property (@(posedge clk_i) !rst_ni || !status.busy || !running);

  a_h_landing_recent :
  assert property (@(posedge clk_i)
    !rst_ni || dut.land_left_q == '0 || (since_access_q <= 3'd4 && dut.land_left_q != 2'd3));

  a_h_landing_shadow :
  assert property (@(posedge clk_i)
    !rst_ni || dut.land_left_q == '0 || (dut.host_half_q != half && !status.pending));

  a_h_delay_stage :
  assert property (@(posedge clk_i)
    !rst_ni || in_delay || (!dut.trigger_frame_q && !dut.fixed_frame_q));

  a_h_delay_stage_one :
  assert property (@(posedge clk_i) !rst_ni || !(dut.trigger_frame_q && dut.fixed_frame_q));

  a_h_trigger_frame_phase :
  assert property (@(posedge clk_i) !rst_ni || !dut.trigger_frame_q || phase != 2'd0);

  a_h_delay_bound :
  assert property (@(posedge clk_i)
    !rst_ni || !in_delay || dut.delay_q <= PULSE_DELAY_W'(DELAY_MAX));

  a_h_delay_indices :
  assert property (@(posedge clk_i)
    !rst_ni || !in_delay || (fetch_index == '0 && index == '0 && !dut.final_q));

  a_h_segment_indices :
  assert property (@(posedge clk_i)
    !rst_ni || !in_segment || (fetch_index == index + SEGMENT_W'(1) && dut.remaining_q != '0
                               && duration[half][index] != '0));

  a_h_final :
  assert property (@(posedge clk_i)
    !rst_ni || !in_segment
    || dut.final_q == (last[half][index] || index == SEGMENT_W'(SEGMENTS - 1)));

  a_h_fetched :
  assert property (@(posedge clk_i)
    !rst_ni || !((dut.fixed_frame_q || (in_segment && !dut.final_q)) && phase == 2'd1)
    || (dut.fetched_q && ram_word.duration_low[DURATION_W-1:0] == duration[half][fetch_index]
        && ram_word.last == last[half][fetch_index]));

  a_h_prefetched :
  assert property (@(posedge clk_i)
    !rst_ni || !prefetched
    || (dut.next_q.duration == PULSE_DURATION_W'(duration[half][fetch_index])
        && dut.next_q.last == last[half][fetch_index]));

  a_h_start_count :
  assert property (@(posedge clk_i)
    !rst_ni || !running || (in_delay ? to_start_q == expected_start : to_start_q == '0));

  a_h_end_count :
  assert property (@(posedge clk_i) !rst_ni || !running || to_end_q == expected_end);

  a_h_budget :
  assert property (@(posedge clk_i)
    !rst_ni || !running || (budget_q > to_end_q && budget_q <= to_end_q + SPAN_W'(4)));

  // reachability
  c_segment_played :
  cover property (@(posedge clk_i) rst_ni && events.ended && playing);
  c_zero_first_segment :
  cover property (@(posedge clk_i) rst_ni && events.ended && !playing);
  c_swap_at_trigger :
  cover property (@(posedge clk_i) rst_ni && accept && status.pending);
  c_stopped_in_segment :
  cover property (@(posedge clk_i) rst_ni && events.stopped && playing);
  c_refused_running :
  cover property (@(posedge clk_i) rst_ni && events.refused && running);

endmodule
