// Iterative multiply-divide by a small divisor, four quotient bits per clock
module ub_divider #(
  parameter int unsigned OPERAND_WIDTH  = 55,
  parameter int unsigned HIGH_SHIFT     = 48,  // position of the addend
  parameter int unsigned HIGH_WIDTH     = 10,
  parameter int unsigned DIVIDEND_WIDTH = 64,
  parameter int unsigned SHORT_WIDTH    = 52,  // dividend bits used when short_i is set
  parameter int unsigned QUOTIENT_WIDTH = 48,
  parameter int unsigned DIVISOR_WIDTH  = 5
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      start_i,
  input  logic                      short_i,
  input  logic [ DIVISOR_WIDTH-1:0] multiplier_i,
  input  logic [ OPERAND_WIDTH-1:0] multiplicand_i,
  input  logic [    HIGH_WIDTH-1:0] addend_i,
  input  logic [ DIVISOR_WIDTH-1:0] divisor_i,
  output logic                      done_o,
  output logic [QUOTIENT_WIDTH-1:0] quotient_o,      // floor(dividend / divisor) mod 2^QUOTIENT_WIDTH
  output logic [ DIVISOR_WIDTH-1:0] remainder_o,
  output logic                      overflow_o       // quotient at or above 2^(QUOTIENT_WIDTH - 1)
);

`include "ub_assert.svh"

  localparam int unsigned STEPS = 4;
  localparam int unsigned ROUND_W = $clog2(DIVIDEND_WIDTH / STEPS + 1);
  localparam int unsigned LONG_ROUNDS = DIVIDEND_WIDTH / STEPS;
  localparam int unsigned SHORT_ROUNDS = SHORT_WIDTH / STEPS;
  localparam int unsigned DIGITS = DIVIDEND_WIDTH / STEPS;

  typedef logic [DIVIDEND_WIDTH-1:0] wide_t;

  // CARRY-SAVE PRODUCT
  wide_t partial[DIVISOR_WIDTH + 1];
  wide_t level1_sum;
  wide_t level1_carry;
  wide_t level2_sum;
  wide_t level2_carry;
  wide_t level3_sum;
  wide_t level3_carry;
  wide_t level4_sum;
  wide_t level4_carry;

  always_comb begin
    for (int i = 0; i < DIVISOR_WIDTH; i++) begin
      partial[i] = multiplier_i[i] ? wide_t'(multiplicand_i) << i : '0;
    end
    partial[DIVISOR_WIDTH] = wide_t'(addend_i) << HIGH_SHIFT;
  end

  // Six operands reduce to two in four full-adder levels, so the clock holds no carry chain.
  always_comb begin
    level1_sum   = partial[0] ^ partial[1] ^ partial[2];
    level1_carry = ((partial[0] & partial[1]) | (partial[0] & partial[2]) | (partial[1] & partial[2])) << 1;
    level2_sum   = partial[3] ^ partial[4] ^ partial[5];
    level2_carry = ((partial[3] & partial[4]) | (partial[3] & partial[5]) | (partial[4] & partial[5])) << 1;
    level3_sum   = level1_sum ^ level1_carry ^ level2_sum;
    level3_carry = ((level1_sum & level1_carry) | (level1_sum & level2_sum) |
                    (level1_carry & level2_sum)) << 1;
    level4_sum   = level3_sum ^ level3_carry ^ level2_carry;
    level4_carry = ((level3_sum & level3_carry) | (level3_sum & level2_carry) |
                    (level3_carry & level2_carry)) << 1;
  end

  logic                     product_valid_q;
  logic                     short_q;
  wide_t                    sum_q;
  wide_t                    carry_q;
  logic [DIVISOR_WIDTH-1:0] divisor_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
      short_q         <= 1'b0;
      sum_q           <= '0;
      carry_q         <= '0;
      divisor_q       <= '0;
    end else begin
      product_valid_q <= start_i;
      // A short dividend moves to the top here, so every division starts at the top digit.
      if (start_i) begin
        short_q   <= short_i;
        sum_q     <= short_i ? level4_sum << (DIVIDEND_WIDTH - SHORT_WIDTH) : level4_sum;
        carry_q   <= short_i ? level4_carry << (DIVIDEND_WIDTH - SHORT_WIDTH) : level4_carry;
        divisor_q <= divisor_i;
      end
    end
  end

  // DIGIT SUMS
  // The product is added in 4-bit digits, one per round, and the carry out of a digit is kept
  // beside the digit above it. The rounds add that carry in their last step, so no carry runs
  // across the word.
  wide_t             digit_sums;
  logic [DIGITS-1:0] digit_carries;  // carry into each digit

  always_comb begin
    logic [STEPS:0] digit;

    digit_carries = '0;
    for (int d = 0; d < DIGITS; d++) begin
      digit = {1'b0, sum_q[d*STEPS+:STEPS]} + {1'b0, carry_q[d*STEPS+:STEPS]};
      digit_sums[d*STEPS+:STEPS] = digit[STEPS-1:0];
      if (d + 1 < DIGITS) begin
        digit_carries[d+1] = digit[STEPS];
      end
    end
  end

  // ROUNDS
  // A round divides 16 rem + four dividend bits + the digit carry, which is at most 16 times the
  // divisor. It takes two radix-4 steps against multiples of the divisor, and the carry lowers
  // the limits of the second step instead of lengthening its sum.
  localparam int unsigned PAIR_W = DIVISOR_WIDTH + 3;

  typedef logic [PAIR_W-1:0] pair_t;
  typedef logic [QUOTIENT_WIDTH+STEPS-1:0] shifted_t;  // quotient with the bits it pushes out

  wide_t                     shift_q;
  wide_t                     shift_d;
  logic [DIGITS-1:0]         carries_q;
  logic [DIGITS-1:0]         carries_d;
  logic [ROUND_W-1:0]        rounds_q;
  logic [ROUND_W-1:0]        rounds_d;
  logic [DIVISOR_WIDTH-1:0]  rem_q;
  logic [DIVISOR_WIDTH-1:0]  rem_d;
  logic [QUOTIENT_WIDTH-1:0] quotient_q;
  logic [QUOTIENT_WIDTH-1:0] quotient_d;
  logic [QUOTIENT_WIDTH-1:0] successor_q;  // quotient + 1
  logic [QUOTIENT_WIDTH-1:0] successor_d;
  logic                      high_q;       // a quotient bit left the word
  logic                      high_d;
  logic                      successor_high_q;
  logic                      successor_high_d;
  logic                      done_q;
  pair_t                     triple_q;     // 3 times the divisor

  // Multiples and the carry-lowered limits
  pair_t multiple[4];
  pair_t limit[4];
  logic  digit_carry;

  always_comb begin
    digit_carry = carries_q[DIGITS-1];
    multiple[0] = PAIR_W'(divisor_q);
    multiple[1] = PAIR_W'(divisor_q) << 1;
    multiple[2] = triple_q;
    multiple[3] = PAIR_W'(divisor_q) << 2;
    for (int k = 0; k < 4; k++) begin
      limit[k] = multiple[k] - PAIR_W'(digit_carry);
    end
  end

  // Radix-4 steps
  pair_t                    lower_trial;
  logic [1:0]               lower_digit;
  logic [DIVISOR_WIDTH-1:0] lower_rem;
  pair_t                    upper_trial;
  logic [2:0]               upper_digit;
  logic [DIVISOR_WIDTH-1:0] upper_rem;
  logic [STEPS:0]           round_digit;      // 0 to 16
  logic [STEPS:0]           round_successor;  // round_digit + 1

  always_comb begin
    lower_trial = PAIR_W'({rem_q, shift_q[DIVIDEND_WIDTH-1-:2]});
    lower_digit = 2'd0;
    lower_rem   = lower_trial[DIVISOR_WIDTH-1:0];
    for (int k = 0; k < 3; k++) begin
      if (lower_trial >= multiple[k]) begin
        lower_digit = 2'(k + 1);
        lower_rem   = DIVISOR_WIDTH'(lower_trial - multiple[k]);
      end
    end

    upper_trial = PAIR_W'({lower_rem, shift_q[DIVIDEND_WIDTH-3-:2]});
    upper_digit = 3'd0;
    upper_rem   = DIVISOR_WIDTH'(upper_trial + PAIR_W'(digit_carry));
    for (int k = 0; k < 4; k++) begin
      if (upper_trial >= limit[k]) begin
        upper_digit = 3'(k + 1);
        upper_rem   = DIVISOR_WIDTH'(upper_trial - limit[k]);
      end
    end

    round_digit     = {1'b0, lower_digit, 2'b00} + (STEPS + 1)'(upper_digit);
    round_successor = round_digit + 1'b1;
  end

  // New quotient and successor: a round digit of 16 or more moves on from the successor
  shifted_t quotient_shifted;
  shifted_t successor_shifted;
  logic     quotient_from_successor;
  logic     successor_from_successor;

  assign quotient_from_successor  = round_digit[STEPS];
  assign successor_from_successor = round_successor[STEPS];
  assign quotient_shifted         = quotient_from_successor ?
                                    {successor_q, round_digit[STEPS-1:0]} :
                                    {quotient_q, round_digit[STEPS-1:0]};
  assign successor_shifted        = successor_from_successor ?
                                    {successor_q, round_successor[STEPS-1:0]} :
                                    {quotient_q, round_successor[STEPS-1:0]};

  always_comb begin
    shift_d          = shift_q;
    carries_d        = carries_q;
    rounds_d         = rounds_q;
    rem_d            = rem_q;
    quotient_d       = quotient_q;
    successor_d      = successor_q;
    high_d           = high_q;
    successor_high_d = successor_high_q;

    if (start_i) begin
      rounds_d = '0;
    end else if (product_valid_q) begin
      shift_d          = digit_sums;
      carries_d        = digit_carries;
      rounds_d         = short_q ? ROUND_W'(SHORT_ROUNDS) : ROUND_W'(LONG_ROUNDS);
      rem_d            = '0;
      quotient_d       = '0;
      successor_d      = QUOTIENT_WIDTH'(1);
      high_d           = 1'b0;
      successor_high_d = 1'b0;
    end else if (rounds_q != '0) begin
      shift_d          = shift_q << STEPS;
      carries_d        = carries_q << 1;
      rounds_d         = rounds_q - 1'b1;
      rem_d            = upper_rem;
      quotient_d       = quotient_shifted[QUOTIENT_WIDTH-1:0];
      successor_d      = successor_shifted[QUOTIENT_WIDTH-1:0];
      high_d           = (quotient_from_successor ? successor_high_q : high_q) |
                         (|quotient_shifted[QUOTIENT_WIDTH+STEPS-1:QUOTIENT_WIDTH]);
      successor_high_d = (successor_from_successor ? successor_high_q : high_q) |
                         (|successor_shifted[QUOTIENT_WIDTH+STEPS-1:QUOTIENT_WIDTH]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q          <= '0;
      carries_q        <= '0;
      rounds_q         <= '0;
      rem_q            <= '0;
      quotient_q       <= '0;
      successor_q      <= '0;
      high_q           <= 1'b0;
      successor_high_q <= 1'b0;
      done_q           <= 1'b0;
      triple_q         <= '0;
    end else begin
      shift_q          <= shift_d;
      carries_q        <= carries_d;
      rounds_q         <= rounds_d;
      rem_q            <= rem_d;
      quotient_q       <= quotient_d;
      successor_q      <= successor_d;
      high_q           <= high_d;
      successor_high_q <= successor_high_d;
      done_q           <= !start_i && !product_valid_q && (rounds_q == ROUND_W'(1));
      if (product_valid_q) begin
        triple_q <= PAIR_W'(divisor_q) + (PAIR_W'(divisor_q) << 1);
      end
    end
  end

  assign done_o      = done_q;
  assign quotient_o  = quotient_q;
  assign remainder_o = rem_q;
  assign overflow_o  = high_q | quotient_q[QUOTIENT_WIDTH-1];

  // ASSERTIONS
  `UB_STATIC_ASSERT(s_whole_rounds, (DIVIDEND_WIDTH % STEPS == 0) && (SHORT_WIDTH % STEPS == 0))
  `UB_STATIC_ASSERT(s_short_fits, SHORT_WIDTH <= DIVIDEND_WIDTH)
  `UB_STATIC_ASSERT(s_radix_four_pairs, (STEPS == 4) && (QUOTIENT_WIDTH >= STEPS))
  `UB_ASSERT(a_divisor_nonzero, (rounds_q != '0) |-> (divisor_q != '0))
  `UB_ASSERT(a_remainder_below_divisor, done_q |-> (rem_q < divisor_q))
  `UB_ASSERT(a_round_digit_range, (rounds_q != '0) && !start_i && !product_valid_q |->
             (rem_q < divisor_q) && (round_digit <= (STEPS + 1)'(16)))
  `UB_ASSERT(a_product_fits, product_valid_q |->
             ((({1'b0, sum_q} + {1'b0, carry_q}) >> DIVIDEND_WIDTH) == '0))
  `UB_ASSERT(a_successor_follows, (rounds_q != '0) |-> (successor_q == quotient_q + 1'b1))
  `UB_ASSERT(a_short_top_clear, (start_i && short_i) |->
             (((level4_sum + level4_carry) >> SHORT_WIDTH) == '0))
  `UB_ASSERT_KNOWN(a_done_known, done_q)

endmodule
