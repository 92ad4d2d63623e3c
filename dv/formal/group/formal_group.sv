// Group trip path of a leader and one follower, with free inputs at the full package widths
module formal_group
  import ub_pkg::*;
(
  input logic                              clk_i,
  input logic                              rst_ni,
  input timing_t                           timing_i,
  input logic           [1:0]              interlock_ni,
  input chan_bank_t     [1:0]              bank_i,
  input logic           [1:0][AMP_W-1:0]   cav_amp_i,
  input logic           [1:0]              cav_valid_i,
  input logic           [1:0][AMP_W-1:0]   fwd_amp_i,
  input logic           [1:0]              fwd_valid_i,
  input logic           [1:0]              rearm_i,
  input iq_t            [1:0]              cav_iq_i,
  input logic                              cav_iq_valid_i,
  input carrier_phase_t [1:0]              phase_next_i,
  input pulse_flags_t   [1:0]              pulse_i,
  input drive_t                            drive_i,
  input logic                              drive_valid_i,
  input sincos_pair_t                      carrier_i
);

  localparam int unsigned N = 2;

  // MEMBERSHIP
  logic [N-1:0][CHAN_INDEX_W-1:0] leader;
  logic [N-1:0][  VS_SHIFT_W-1:0] shift;

  for (genvar k = 0; k < N; k++) begin : g_bank
    assign leader[k] = bank_i[k].vs_leader;
    assign shift[k]  = bank_i[k].vs_shift;
  end

  // FAULT MANAGERS
  logic        [N-1:0]       trip;
  logic        [N-1:0]       trip_event;
  logic        [N-1:0]       rearm_refused;
  logic        [N-1:0]       group_trip_event;
  logic        [N-1:0]       rearm_group;
  trip_cause_e [N-1:0]       first_cause;
  logic        [N-1:0][ 3:0] causes;
  logic        [N-1:0][63:0] trip_time;

  logic        [N-1:0]       group_source;
  logic        [N-1:0]       rearm_block;
  logic        [N-1:0]       gate;
  vs_role_e    [N-1:0]       role;

  pulse_flags_t [N-1:0] pulse;       // as ub_vsum hands them to each channel
  logic         [N-1:0] left_group;

  for (genvar k = 0; k < N; k++) begin : g_channel
    ub_fault_mgr u_fault_mgr (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .timing_i            (timing_i),
      .interlock_ni        (interlock_ni[k]),
      .collapse_threshold_i(bank_i[k].collapse_threshold),
      .collapse_frames_i   (bank_i[k].collapse_frames),
      .fwd_threshold_i     (bank_i[k].fwd_threshold),
      .fwd_frames_i        (bank_i[k].fwd_frames),
      .cav_amp_i           (cav_amp_i[k]),
      .cav_valid_i         (cav_valid_i[k]),
      .fwd_amp_i           (fwd_amp_i[k]),
      .fwd_valid_i         (fwd_valid_i[k]),
      .rearm_i             (rearm_i[k]),
      .group_i             (group_source[k]),
      .rearm_block_i       (rearm_block[k]),
      .pulse_i             (pulse[k]),
      .leave_group_i       (left_group[k]),
      .trip_o              (trip[k]),
      .established_o       (),
      .first_cause_o       (first_cause[k]),
      .causes_o            (causes[k]),
      .trip_time_o         (trip_time[k]),
      .trip_event_o        (trip_event[k]),
      .group_trip_event_o  (group_trip_event[k]),
      .rearm_group_o       (rearm_group[k]),
      .rearm_refused_o     (rearm_refused[k])
    );
  end

  // VECTOR SUM
  ub_vsum #(
    .NUM_CHANNELS(N)
  ) u_vsum (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .leader_i       (leader),
    .shift_i        (shift),
    .cav_iq_i       (cav_iq_i),
    .cav_valid_i    (cav_iq_valid_i),
    .sum_iq_o       (),
    .sum_valid_o    (),
    .overflow_o     (),
    .phase_next_i   (phase_next_i),
    .carrier_phase_o(),
    .role_o         (role),
    .trip_i         (trip),
    .trip_event_i   (trip_event),
    .group_trip_o   (group_source),
    .rearm_block_o  (rearm_block),
    .gate_o         (gate),
    .pulse_i        (pulse_i),
    .pulse_o        (pulse)
  );

  // first clock after the follower role, as the channel forms it
  vs_role_e [N-1:0] role_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      role_q <= {N{VS_STANDALONE}};
    end else begin
      role_q <= role;
    end
  end

  for (genvar k = 0; k < N; k++) begin : g_leave
    assign left_group[k] = role_q[k] == VS_FOLLOWER && role[k] != VS_FOLLOWER;
  end

  // LEADER UPCONVERTER
  sample_pair_t dac;

  ub_upconv u_upconv (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .drive_i      (drive_i),
    .drive_valid_i(drive_valid_i),
    .mode_i       (bank_i[0].mode),
    .carrier_i    (carrier_i),
    .trip_i       (trip[0] || gate[0]),
    .dac_o        (dac)
  );

  // The flops start anywhere, so the first clock is spent in reset.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // The register file refuses a leader field that names no channel of the build.
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    for (int k = 0; k < N; k++) begin
      assume (leader[k] < CHAN_INDEX_W'(N));
    end
  end

  // ROLES AS SPECIFIED
  logic     [N-1:0] follower;  // follows the other channel
  logic     [N-1:0] invalid;
  vs_role_e [N-1:0] role_expected;
  logic             grouped;   // channel 1 follows channel 0
  logic             tripped_follower;

  for (genvar k = 0; k < N; k++) begin : g_role
    localparam int unsigned OTHER = N - 1 - k;

    assign follower[k] = (leader[k] == CHAN_INDEX_W'(OTHER)) && (leader[OTHER] == CHAN_INDEX_W'(OTHER));
    assign invalid[k]  = (leader[k] != CHAN_INDEX_W'(k)) && !follower[k];

    always_comb begin
      if (follower[k]) begin
        role_expected[k] = VS_FOLLOWER;
      end else if (follower[OTHER]) begin
        role_expected[k] = VS_LEADER;
      end else if (invalid[k]) begin
        role_expected[k] = VS_INVALID;
      end else begin
        role_expected[k] = VS_STANDALONE;
      end
    end
  end

  assign grouped          = follower[1];
  assign tripped_follower = grouped && trip[1];

  // HISTORY
  logic        [  3:0] follower_low_q;  // bit k: channel 1 interlock sampled low k + 1 edges back
  logic        [  1:0] leader_low_q;
  logic                fwd_over_q;      // latest forward frame of channel 0 over its threshold
  logic                past_valid_q;
  logic                grouped_q;
  logic        [N-1:0] past_trip_q;
  logic                past_refused_for_group_q;
  trip_cause_e         past_first_cause_q;
  logic        [ 63:0] past_trip_time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      follower_low_q           <= '0;
      leader_low_q             <= '0;
      fwd_over_q               <= 1'b0;
      past_valid_q             <= 1'b0;
      grouped_q                <= 1'b0;
      past_trip_q              <= '0;
      past_refused_for_group_q <= 1'b0;
      past_first_cause_q       <= CAUSE_NONE;
      past_trip_time_q         <= '0;
    end else begin
      follower_low_q           <= {follower_low_q[2:0], !interlock_ni[1]};
      leader_low_q             <= {leader_low_q[0], !interlock_ni[0]};
      past_valid_q             <= 1'b1;
      grouped_q                <= grouped;
      past_trip_q              <= trip;
      past_refused_for_group_q <= rearm_i[0] && tripped_follower;
      past_first_cause_q       <= first_cause[0];
      past_trip_time_q         <= trip_time[0];
      if (fwd_valid_i[0]) begin
        fwd_over_q <= fwd_amp_i[0] > bank_i[0].fwd_threshold;
      end
    end
  end

  // LEADER DAC WINDOW
  // The start edge of a follower interlock is the edge that took the low sample
  // into the first synchronizer flop. The window opens in the clock after start
  // edge + 3 and closes after the clock of the leader's accepted re-arm.
  logic zero_start;
  logic leader_accept;
  logic in_window;
  logic zero_window_q;

  assign zero_start    = follower_low_q[3] && grouped_q;
  assign leader_accept = rearm_i[0] && !leader_low_q[1] && !fwd_over_q && !tripped_follower;
  assign in_window     = zero_start || zero_window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_window_q <= 1'b0;
    end else begin
      zero_window_q <= in_window && !leader_accept;
    end
  end

  // PROPERTIES
  // leader DAC zero from start edge + 3 until the leader's re-arm is accepted
  a_leader_dac_zero :
  assert property (@(posedge clk_i) !rst_ni || !in_window || (dac == '0));

  // a follower latch from any source zeroes the leader DAC at the next edge
  a_follower_latch_zeroes_dac :
  assert property (@(posedge clk_i) !rst_ni || !(grouped_q && past_trip_q[1]) || (dac == '0));

  a_leader_tripped_from_follower_interlock :
  assert property (@(posedge clk_i) !rst_ni || !zero_start || trip[0]);

  // the leader latches one edge after a tripped follower
  a_leader_follows :
  assert property (@(posedge clk_i) !rst_ni || !(grouped_q && past_trip_q[1]) || trip[0]);

  // re-arm of the leader
  a_leader_rearm_refused :
  assert property (@(posedge clk_i)
    !rst_ni || (rearm_refused[0] == (rearm_i[0] && (leader_low_q[1] || fwd_over_q || tripped_follower))));

  a_leader_rearm_group :
  assert property (@(posedge clk_i) !rst_ni || (rearm_group[0] == (rearm_i[0] && tripped_follower)));

  a_refusal_keeps_trip :
  assert property (@(posedge clk_i) !rst_ni || !past_refused_for_group_q || trip[0]);

  a_refusal_keeps_record :
  assert property (@(posedge clk_i)
    !rst_ni || !(past_refused_for_group_q && past_trip_q[0])
    || ((first_cause[0] == past_first_cause_q) && (trip_time[0] == past_trip_time_q)));

  // group routing seen by the leader
  a_roles :
  assert property (@(posedge clk_i) !rst_ni || (role == role_expected));

  a_leader_source :
  assert property (@(posedge clk_i) !rst_ni || follower[0] || (group_source[0] == tripped_follower));

  a_leader_block :
  assert property (@(posedge clk_i) !rst_ni || (rearm_block[0] == tripped_follower));

  a_leader_gate :
  assert property (@(posedge clk_i) !rst_ni || (gate[0] == (follower[0] || tripped_follower)));

  a_clear_after_reset :
  assert property (@(posedge clk_i) !rst_ni || past_valid_q || (trip == '0));

  // pulse flags, a follower's from its leader in the same clock
  for (genvar k = 0; k < N; k++) begin : g_pulse
    a_pulse_flags :
    assert property (@(posedge clk_i)
      !rst_ni || (pulse[k] == (follower[k] ? pulse_i[N - 1 - k] : pulse_i[k])));
  end

  // REACH
  // The covers ask for a leader trip that the group source started, so the
  // traces do not lean on the leader's own sources.
  logic group_start;
  logic group_tripped_q;     // the leader was tripped through the group
  logic follower_rearmed_q;  // then the follower was re-armed with the leader still tripped
  logic past_dac_live_q;

  assign group_start = zero_start && trip[0] && !past_trip_q[0] && (first_cause[0] == CAUSE_GROUP);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_tripped_q    <= 1'b0;
      follower_rearmed_q <= 1'b0;
      past_dac_live_q    <= 1'b0;
    end else begin
      past_dac_live_q <= dac != '0;
      if (group_start) begin
        group_tripped_q <= 1'b1;
      end
      if (group_tripped_q && grouped && past_trip_q[1] && !trip[1] && trip[0]) begin
        follower_rearmed_q <= 1'b1;
      end
    end
  end

  c_follower_trip :
  cover property (@(posedge clk_i) rst_ni && grouped && follower_low_q[2] && trip[1] && !past_trip_q[1]);
  c_leader_trip :
  cover property (@(posedge clk_i) rst_ni && group_start);
  c_live_dac_zeroed :
  cover property (@(posedge clk_i) rst_ni && group_start && past_dac_live_q);
  c_leader_rearm_refused :
  cover property (@(posedge clk_i)
    rst_ni && group_tripped_q && trip[0] && rearm_i[0] && tripped_follower && rearm_refused[0]);
  c_follower_leader_pulse :
  cover property (@(posedge clk_i)
    rst_ni && grouped && pulse_i[0].playing && !pulse_i[1].playing && pulse[1].playing);
  c_follower_leaves_in_pulse :
  cover property (@(posedge clk_i) rst_ni && left_group[1] && pulse_i[1].pulsed && !pulse_i[0].pulsed);
  c_leader_rearm_after_follower :
  cover property (@(posedge clk_i) rst_ni && follower_rearmed_q && grouped_q && past_trip_q[0] && !trip[0]);

endmodule
