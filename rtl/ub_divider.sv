// Radix-2 iterative multiply-divide by a small divisor, four quotient bits per clock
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
  localparam int unsigned REM_W = DIVISOR_WIDTH + 1;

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
      if (start_i) begin
        short_q   <= short_i;
        sum_q     <= level4_sum;
        carry_q   <= level4_carry;
        divisor_q <= divisor_i;
      end
    end
  end

  // PRODUCT
  wide_t dividend;

  assign dividend = sum_q + carry_q;

  // RESTORING ROUNDS
  wide_t                     shift_q;
  wide_t                     shift_d;
  logic [ROUND_W-1:0]        rounds_q;
  logic [ROUND_W-1:0]        rounds_d;
  logic [DIVISOR_WIDTH-1:0]  rem_q;
  logic [DIVISOR_WIDTH-1:0]  rem_d;
  logic [QUOTIENT_WIDTH-1:0] quotient_q;
  logic [QUOTIENT_WIDTH-1:0] quotient_d;
  logic                      high_q;
  logic                      high_d;
  logic                      done_q;
  logic [REM_W-1:0]          trial;

  always_comb begin
    shift_d    = shift_q;
    rounds_d   = rounds_q;
    rem_d      = rem_q;
    quotient_d = quotient_q;
    high_d     = high_q;
    trial      = '0;

    if (start_i) begin
      rounds_d = '0;
    end else if (product_valid_q) begin
      shift_d    = short_q ? dividend << (DIVIDEND_WIDTH - SHORT_WIDTH) : dividend;
      rounds_d   = short_q ? ROUND_W'(SHORT_ROUNDS) : ROUND_W'(LONG_ROUNDS);
      rem_d      = '0;
      quotient_d = '0;
      high_d     = 1'b0;
    end else if (rounds_q != '0) begin
      for (int s = 0; s < STEPS; s++) begin
        trial  = {rem_d, shift_d[DIVIDEND_WIDTH-1]};
        shift_d = shift_d << 1;
        high_d = high_d | quotient_d[QUOTIENT_WIDTH-1];
        if (trial >= {1'b0, divisor_q}) begin
          trial      = trial - {1'b0, divisor_q};
          quotient_d = {quotient_d[QUOTIENT_WIDTH-2:0], 1'b1};
        end else begin
          quotient_d = {quotient_d[QUOTIENT_WIDTH-2:0], 1'b0};
        end
        rem_d = trial[DIVISOR_WIDTH-1:0];
      end
      rounds_d = rounds_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q    <= '0;
      rounds_q   <= '0;
      rem_q      <= '0;
      quotient_q <= '0;
      high_q     <= 1'b0;
      done_q     <= 1'b0;
    end else begin
      shift_q    <= shift_d;
      rounds_q   <= rounds_d;
      rem_q      <= rem_d;
      quotient_q <= quotient_d;
      high_q     <= high_d;
      done_q     <= !start_i && !product_valid_q && (rounds_q == ROUND_W'(1));
    end
  end

  assign done_o      = done_q;
  assign quotient_o  = quotient_q;
  assign remainder_o = rem_q;
  assign overflow_o  = high_q | quotient_q[QUOTIENT_WIDTH-1];

  // ASSERTIONS
  `UB_STATIC_ASSERT(s_whole_rounds, (DIVIDEND_WIDTH % STEPS == 0) && (SHORT_WIDTH % STEPS == 0))
  `UB_STATIC_ASSERT(s_short_fits, SHORT_WIDTH <= DIVIDEND_WIDTH)
  `UB_ASSERT(a_divisor_nonzero, (rounds_q != '0) |-> (divisor_q != '0))
  `UB_ASSERT(a_remainder_below_divisor, done_q |-> (rem_q < divisor_q))
  `UB_ASSERT(a_short_top_clear, (product_valid_q && short_q) |->
             ((dividend >> SHORT_WIDTH) == '0))
  `UB_ASSERT_KNOWN(a_done_known, done_q)

endmodule
