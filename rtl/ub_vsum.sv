// Vector-sum groups: membership, sums, oscillator selection, group trips and pulse flags
module ub_vsum
  import ub_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = MAX_CHANNELS  // a unit run sees the large build
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic           [NUM_CHANNELS-1:0][CHAN_INDEX_W-1:0] leader_i,
    input  logic           [NUM_CHANNELS-1:0][  VS_SHIFT_W-1:0] shift_i,
    input  iq_t            [NUM_CHANNELS-1:0]                   cav_iq_i,
    input  logic                                                cav_valid_i,
    output iq_t            [NUM_CHANNELS-1:0]                   sum_iq_o,
    output logic                                                sum_valid_o,
    output logic           [NUM_CHANNELS-1:0]                   overflow_o,
    input  carrier_phase_t [NUM_CHANNELS-1:0]                   phase_next_i,
    output carrier_phase_t [NUM_CHANNELS-1:0]                   carrier_phase_o,
    output vs_role_e       [NUM_CHANNELS-1:0]                   role_o,
    input  logic           [NUM_CHANNELS-1:0]                   trip_i,
    input  logic           [NUM_CHANNELS-1:0]                   trip_event_i,
    output logic           [NUM_CHANNELS-1:0]                   group_trip_o,
    output logic           [NUM_CHANNELS-1:0]                   rearm_block_o,
    output logic           [NUM_CHANNELS-1:0]                   gate_o,
    input  pulse_flags_t   [NUM_CHANNELS-1:0]                   pulse_i,
    output pulse_flags_t   [NUM_CHANNELS-1:0]                   pulse_o
);

  `include "ub_assert.svh"

  localparam int unsigned N = NUM_CHANNELS;
  localparam int unsigned TERMS = MAX_CHANNELS + 1;  // every member and the rounding term

  typedef logic [N-1:0] mask_t;
  typedef logic signed [VS_SUM_W-1:0] wide_t;
  typedef logic [CHAN_INDEX_W-1:0] index_t;

  typedef struct packed {
    wide_t sum;
    wide_t carry;
  } rows_t;

  typedef struct packed {
    logic                   saturated;
    logic signed [IQ_W-1:0] value;
  } shifted_t;

  // MEMBERSHIP
  mask_t          names_self;  // L(k) = k
  mask_t  [N-1:0] follows;     // follows[k][j]: k is a follower of j
  mask_t  [N-1:0] followers;   // followers[j][k]: the same, seen from j
  mask_t  [N-1:0] others;      // others[k][m]: m is another member of k's group
  mask_t          follower;
  mask_t          leader;
  index_t [N-1:0] group;

  always_comb begin
    for (int k = 0; k < N; k++) begin
      names_self[k] = leader_i[k] == index_t'(k);
    end

    for (int k = 0; k < N; k++) begin
      for (int j = 0; j < N; j++) begin
        follows[k][j]   = (j != k) && (leader_i[k] == index_t'(j)) && names_self[j];
        followers[j][k] = follows[k][j];
      end
    end

    for (int k = 0; k < N; k++) begin
      follower[k] = |follows[k];
      leader[k]   = |followers[k];
      group[k]    = follower[k] ? leader_i[k] : index_t'(k);
    end

    for (int k = 0; k < N; k++) begin
      for (int m = 0; m < N; m++) begin
        others[k][m] = (m != k) && (group[m] == group[k]);
      end
    end

    for (int k = 0; k < N; k++) begin
      if (follower[k]) begin
        role_o[k] = VS_FOLLOWER;
      end else if (leader[k]) begin
        role_o[k] = VS_LEADER;
      end else if (!names_self[k]) begin
        role_o[k] = VS_INVALID;
      end else begin
        role_o[k] = VS_STANDALONE;
      end
    end
  end

  // SUM
  // A carry-save tree takes the members and the rounding term to two rows in
  // four levels, so a single carry chain remains before the shift and saturation.
  function automatic rows_t compress(input wide_t a, input wide_t b, input wide_t c);
    rows_t rows;
    rows.sum   = a ^ b ^ c;
    rows.carry = ((a & b) | (a & c) | (b & c)) <<< 1;
    return rows;
  endfunction

  function automatic wide_t add_terms(input wide_t [TERMS-1:0] term);
    rows_t first;
    rows_t second;
    rows_t third;
    rows_t fourth;
    rows_t last;
    first  = compress(term[0], term[1], term[2]);
    second = compress(term[3], term[4], term[5]);
    third  = compress(first.sum, first.carry, second.sum);
    fourth = compress(third.sum, third.carry, second.carry);
    last   = compress(fourth.sum, fourth.carry, term[TERMS-1]);
    return last.sum + last.carry;
  endfunction

  // floor((w + r) / 2^s) saturated to IQ_W, so the shift rounds half up
  function automatic shifted_t shift_saturate(input wide_t total, input logic [VS_SHIFT_W-1:0] shift);
    shifted_t result;
    wide_t    shifted;
    shifted          = total >>> shift;
    result.saturated = (shifted[VS_SUM_W-1:IQ_W-1] != '0) && (shifted[VS_SUM_W-1:IQ_W-1] != '1);
    if (!result.saturated) begin
      result.value = shifted[IQ_W-1:0];
    end else if (shifted[VS_SUM_W-1]) begin
      result.value = {1'b1, {(IQ_W - 1) {1'b0}}};
    end else begin
      result.value = {1'b0, {(IQ_W - 1) {1'b1}}};
    end
    return result;
  endfunction

  logic  [N-1:0][VS_SHIFT_W-1:0] group_shift;  // the leader's, or the channel's own
  wide_t [N-1:0]                 round;
  iq_t   [N-1:0]                 sum_d;
  mask_t                         saturated;

  always_comb begin
    for (int k = 0; k < N; k++) begin
      group_shift[k] = follower[k] ? '0 : shift_i[k];
      for (int j = 0; j < N; j++) begin
        group_shift[k] |= follows[k][j] ? shift_i[j] : '0;
      end
      round[k] = (group_shift[k] == '0) ? '0 : wide_t'(1) <<< (group_shift[k] - VS_SHIFT_W'(1));
    end
  end

  for (genvar k = 0; k < N; k++) begin : g_sum
    wide_t [TERMS-1:0] terms_i;
    wide_t [TERMS-1:0] terms_q;
    shifted_t          result_i;
    shifted_t          result_q;

    always_comb begin
      terms_i = '0;
      terms_q = '0;
      for (int m = 0; m < N; m++) begin
        if ((m == k) || others[k][m]) begin
          terms_i[m] = wide_t'($signed(cav_iq_i[m].i));
          terms_q[m] = wide_t'($signed(cav_iq_i[m].q));
        end
      end
      terms_i[TERMS-1] = round[k];
      terms_q[TERMS-1] = round[k];
    end

    assign result_i     = shift_saturate(add_terms(terms_i), group_shift[k]);
    assign result_q     = shift_saturate(add_terms(terms_q), group_shift[k]);
    assign sum_d[k].i   = result_i.value;
    assign sum_d[k].q   = result_q.value;
    assign saturated[k] = result_i.saturated || result_q.saturated;
  end

  iq_t   [N-1:0] sum_q;
  logic          sum_valid_q;
  mask_t         overflow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q       <= '0;
      sum_valid_q <= 1'b0;
      overflow_q  <= '0;
    end else begin
      sum_valid_q <= cav_valid_i;
      overflow_q  <= cav_valid_i ? saturated & ~follower : '0;
      if (cav_valid_i) begin
        sum_q <= sum_d;
      end
    end
  end

  assign sum_iq_o    = sum_q;
  assign sum_valid_o = sum_valid_q;
  assign overflow_o  = overflow_q;

  // OSCILLATOR SELECTION
  // The phase comes straight from the adders of the other channels' NCOs, so
  // the choice is a single AND-OR over the one-hot follower masks.
  carrier_phase_t [N-1:0] carrier_d;
  carrier_phase_t [N-1:0] carrier_q;

  always_comb begin
    for (int k = 0; k < N; k++) begin
      carrier_d[k] = follower[k] ? '0 : phase_next_i[k];
      for (int j = 0; j < N; j++) begin
        carrier_d[k] |= follows[k][j] ? phase_next_i[j] : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carrier_q <= '0;
    end else begin
      carrier_q <= carrier_d;
    end
  end

  assign carrier_phase_o = carrier_q;

  // GROUP TRIPS
  mask_t trip_event_q;
  mask_t member_tripped;  // another member's latch
  mask_t member_event;    // another member's trip event of the clock before

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trip_event_q <= '0;
    end else begin
      trip_event_q <= trip_event_i;
    end
  end

  always_comb begin
    for (int k = 0; k < N; k++) begin
      member_tripped[k] = |(others[k] & trip_i);
      member_event[k]   = |(others[k] & trip_event_q);
    end
  end

  assign rearm_block_o = leader & member_tripped;
  assign group_trip_o  = rearm_block_o | (follower & member_event);
  assign gate_o        = follower | rearm_block_o;

  // PULSE FLAGS
  // A follower takes its leader's flags in the same clock
  always_comb begin
    for (int k = 0; k < N; k++) begin
      pulse_o[k] = follower[k] ? '0 : pulse_i[k];
      for (int j = 0; j < N; j++) begin
        pulse_o[k] |= follows[k][j] ? pulse_i[j] : '0;
      end
    end
  end

  // ASSERTIONS
  `UB_RESET_AGE(reset_age)

  `UB_STATIC_ASSERT(s_channels, (N >= 1) && (N <= MAX_CHANNELS) && (N <= 2 ** CHAN_INDEX_W))
  `UB_STATIC_ASSERT(s_tree, TERMS == 7)
  `UB_STATIC_ASSERT(s_sum_width, 2 ** (VS_SUM_W - 1) >= MAX_CHANNELS * 2 ** (IQ_W - 1) + 4)
  `UB_ASSERT_KNOWN(a_inputs_known, {leader_i, shift_i, cav_valid_i, trip_i, trip_event_i, pulse_i})
  `UB_ASSERT(a_sum_after_ddc, sum_valid_o == $past(cav_valid_i))
  `UB_ASSERT(a_one_sum_per_frame, reset_age >= 5'd3 && sum_valid_o |->
             !$past(sum_valid_o, 1) && !$past(sum_valid_o, 2) && !$past(sum_valid_o, 3))
  `UB_ASSERT(a_overflow_with_sum, overflow_o != '0 |-> sum_valid_o)

  // Per channel. A follower's sum is its leader's word, and a group of one
  // with shift 0 passes its own cavity through unchanged.
  for (genvar k = 0; k < N; k++) begin : g_check
    `UB_ASSERT(a_roles_exclusive, $onehot({follower[k], leader[k], role_o[k] == VS_INVALID,
                                           role_o[k] == VS_STANDALONE}))
    `UB_ASSERT(a_leader_has_follower, role_o[k] == VS_LEADER |-> names_self[k] && followers[k] != '0)
    `UB_ASSERT(a_invalid_names_other, role_o[k] == VS_INVALID |-> !names_self[k])
    `UB_ASSERT(a_follower_gate, role_o[k] == VS_FOLLOWER |-> gate_o[k])
    `UB_ASSERT(a_group_of_one_quiet, !leader[k] && !follower[k] |->
               !group_trip_o[k] && !rearm_block_o[k] && !gate_o[k])
    `UB_ASSERT(a_overflow_not_follower, overflow_o[k] |-> $past(!follower[k]))
    `UB_ASSERT(a_own_cavity_exact, reset_age >= 5'd1 &&
               $past(cav_valid_i && !leader[k] && !follower[k] && shift_i[k] == '0) |->
               sum_iq_o[k] == $past(cav_iq_i[k]) && !overflow_o[k])
    `UB_ASSERT(a_carrier_own, reset_age >= 5'd1 && $past(!follower[k]) |->
               carrier_phase_o[k] == $past(phase_next_i[k]))
    `UB_ASSERT(a_pulse_own, !follower[k] |-> pulse_o[k] == pulse_i[k])

    for (genvar j = 0; j < N; j++) begin : g_pair
      if (j != k) begin : g_other
        `UB_ASSERT(a_follower_names_leader, follows[k][j] |->
                   role_o[j] == VS_LEADER && leader_i[j] == index_t'(j))
        `UB_ASSERT(a_leader_level, follows[k][j] && trip_i[k] |->
                   group_trip_o[j] && rearm_block_o[j] && gate_o[j])
        `UB_ASSERT(a_follower_sum_is_leader, reset_age >= 5'd1 && $past(cav_valid_i && follows[k][j])
                   |-> sum_iq_o[k] == sum_iq_o[j])
        `UB_ASSERT(a_follower_carrier_is_leader, reset_age >= 5'd1 && $past(follows[k][j]) |->
                   carrier_phase_o[k] == $past(phase_next_i[j]))
        `UB_ASSERT(a_follower_pulse_is_leader, follows[k][j] |-> pulse_o[k] == pulse_i[j])
      end
    end
  end

  // COVER POINTS
`ifndef UB_NO_ASSERT
  logic two_followers;
  logic any_invalid;
  logic follower_playing;

  always_comb begin
    two_followers = 1'b0;
    any_invalid   = 1'b0;
    for (int k = 0; k < N; k++) begin
      two_followers |= $countones(followers[k]) >= 2;
      any_invalid   |= role_o[k] == VS_INVALID;
    end
  end

  always_comb begin
    follower_playing = 1'b0;
    for (int k = 0; k < N; k++) begin
      follower_playing |= follower[k] && pulse_o[k].playing && !pulse_i[k].playing;
    end
  end

  `UB_COVER(c_leader_two_followers, two_followers)
  `UB_COVER(c_invalid_channel, any_invalid)
  `UB_COVER(c_sum_saturated, cav_valid_i && saturated != '0)
  `UB_COVER(c_follower_group_event, (group_trip_o & follower) != '0)
  `UB_COVER(c_leader_group_level, (group_trip_o & leader) != '0)
  `UB_COVER(c_follower_takes_leader_pulse, follower_playing)
`endif

endmodule
