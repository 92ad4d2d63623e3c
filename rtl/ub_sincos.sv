// Sine and cosine of a 20-bit phase from a quarter-wave table
module ub_sincos
  import ub_pkg::*;
  import ub_sincos_table_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic    [TRIG_PHASE_W-1:0] phase_i,
  output sincos_t                    sincos_o
);

`include "ub_assert.svh"

  localparam int unsigned OFFSET_W = TRIG_PHASE_W - 2;  // phase within a quarter turn
  localparam int unsigned FRACTION_W = OFFSET_W - TABLE_INDEX_W;
  localparam int unsigned LOW_W = FRACTION_W / 2;  // fraction bits of the unsigned partial product
  localparam int unsigned HIGH_W = FRACTION_W + 1 - LOW_W;
  localparam int unsigned BASE_W = TABLE_VALUE_W + 2;
  localparam int unsigned SUM_W = BASE_W + FRACTION_W + 1;
  localparam int unsigned DROP_W = FRACTION_W + TABLE_GUARD_W;
  localparam int unsigned AMPLITUDE = 2 ** (TRIG_W - 1) - 1;

  localparam int unsigned COS = 0;
  localparam int unsigned SIN = 1;

  typedef struct packed {
    logic                       negate;
    logic signed [FRACTION_W:0] fraction;  // carries the output sign
    table_entry_t               entry;
  } lookup_t;

  typedef struct packed {
    logic signed [BASE_W-1:0]             base;
    logic [TABLE_SLOPE_W+LOW_W-1:0]       product_low;
    logic signed [TABLE_SLOPE_W+HIGH_W:0] product_high;
  } partial_t;

  // QUADRANT FOLD
  logic [              1:0] quadrant;
  logic [TABLE_INDEX_W-1:0] index;
  logic [   FRACTION_W-1:0] fraction;
  logic [   FRACTION_W-1:0] fraction_mirror;
  logic [  TABLE_INDEX_W:0] index_mirror;
  logic                     fraction_nonzero;

  assign quadrant = phase_i[TRIG_PHASE_W-1-:2];
  assign index = phase_i[OFFSET_W-1-:TABLE_INDEX_W];
  assign fraction = phase_i[FRACTION_W-1:0];
  assign fraction_nonzero = |fraction;
  assign fraction_mirror = -fraction;

  // A quarter turn minus the offset, so the mirrored index reaches the end entry. With a
  // nonzero fraction that is the complement of the index, so the wide OR of the fraction only
  // chooses between two values formed beside it.
  logic [TABLE_INDEX_W:0] index_negated;

  assign index_negated = (TABLE_INDEX_W + 1)'(2 ** TABLE_INDEX_W) - (TABLE_INDEX_W + 1)'(index);
  assign index_mirror  = fraction_nonzero ? {1'b0, ~index} : index_negated;

  logic [1:0] mirror;
  logic [1:0] negate;

  assign mirror[COS] = !quadrant[0];
  assign mirror[SIN] = quadrant[0];
  assign negate[COS] = quadrant[1] ^ quadrant[0];
  assign negate[SIN] = quadrant[1];

  // TABLE LOOKUP
  lookup_t [1:0] lookup_d;
  lookup_t [1:0] lookup_q;

  for (genvar output_index = 0; output_index < 2; output_index++) begin : g_lookup
    logic        [TABLE_INDEX_W:0] table_index;
    logic signed [   FRACTION_W:0] signed_fraction;
    logic        [            1:0] fold;

    assign fold = {mirror[output_index], negate[output_index]};

    // Negated fractions follow from the folded bits without a second adder
    always_comb begin
      unique case (fold)
        2'b00:   signed_fraction = {1'b0, fraction};
        2'b01:   signed_fraction = {fraction_nonzero, fraction_mirror};
        2'b10:   signed_fraction = {1'b0, fraction_mirror};
        default: signed_fraction = {fraction_nonzero, fraction};
      endcase
    end

    assign table_index = mirror[output_index] ? index_mirror : {1'b0, index};

    assign lookup_d[output_index].negate   = negate[output_index];
    assign lookup_d[output_index].fraction = signed_fraction;
    assign lookup_d[output_index].entry    = table_entry(table_index);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_q <= '0;
    end else begin
      lookup_q <= lookup_d;
    end
  end

  // SIGNED BASE AND PARTIAL PRODUCTS
  partial_t [1:0] partial_d;
  partial_t [1:0] partial_q;

  for (genvar output_index = 0; output_index < 2; output_index++) begin : g_partial
    logic        [     BASE_W-1:0] value;
    logic        [     BASE_W-1:0] flip;
    logic        [     BASE_W-1:0] rounding;
    logic signed [TABLE_SLOPE_W:0] slope;
    logic        [      LOW_W-1:0] fraction_low;
    logic signed [     HIGH_W-1:0] fraction_high;

    // Ones' complement plus one more than the half-LSB bias gives -value + bias
    assign value = BASE_W'(lookup_q[output_index].entry.value);
    assign flip = {BASE_W{lookup_q[output_index].negate}};
    assign rounding = lookup_q[output_index].negate ? BASE_W'(3) : BASE_W'(2);

    assign slope = $signed({1'b0, lookup_q[output_index].entry.slope});
    assign fraction_low = lookup_q[output_index].fraction[LOW_W-1:0];
    assign fraction_high = lookup_q[output_index].fraction[FRACTION_W-:HIGH_W];

    assign partial_d[output_index].base = $signed((value ^ flip) + rounding);
    assign partial_d[output_index].product_low = lookup_q[output_index].entry.slope * fraction_low;
    assign partial_d[output_index].product_high = slope * fraction_high;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_q <= '0;
    end else begin
      partial_q <= partial_d;
    end
  end

  // INTERPOLATED SUM
  logic signed [1:0][TRIG_W-1:0] result;

  for (genvar output_index = 0; output_index < 2; output_index++) begin : g_sum
    logic signed [SUM_W-1:0] sum;

    assign sum = (SUM_W'(partial_q[output_index].base) <<< FRACTION_W) + SUM_W'($signed(
      {1'b0, partial_q[output_index].product_low}
    )) + (SUM_W'(partial_q[output_index].product_high) <<< LOW_W);

    assign result[output_index] = sum[DROP_W+:TRIG_W];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sincos_o <= '0;
    end else begin
      sincos_o.cos <= result[COS];
      sincos_o.sin <= result[SIN];
    end
  end

  // ASSERTIONS
  `UB_RESET_AGE(reset_age)
  `UB_STATIC_ASSERT(s_fraction_split, FRACTION_W == 10 && LOW_W + HIGH_W == FRACTION_W + 1)
  `UB_STATIC_ASSERT(s_latency, SINCOS_LATENCY == 3)
  `UB_ASSERT_KNOWN(a_output_known, sincos_o)
  `UB_ASSERT(a_output_bounded, sincos_o.cos <= $signed(TRIG_W'(AMPLITUDE))
             && sincos_o.cos >= -$signed(TRIG_W'(AMPLITUDE)) && sincos_o.sin <= $signed
             (TRIG_W'(AMPLITUDE)) && sincos_o.sin >= -$signed(TRIG_W'(AMPLITUDE)))

`ifndef UB_NO_ASSERT
  // Radius within the 2 LSB bound of each component once the pipeline has filled
  localparam longint RADIUS_SQUARED = longint'(AMPLITUDE) * longint'(AMPLITUDE);
  localparam longint RADIUS_TOLERANCE = 6 * longint'(AMPLITUDE);

  longint radius_error;

  assign radius_error = longint'(sincos_o.cos) * longint'(sincos_o.cos)
                      + longint'(sincos_o.sin) * longint'(sincos_o.sin) - RADIUS_SQUARED;

  `UB_ASSERT(a_unit_circle,
             (reset_age >= 5'(SINCOS_LATENCY))
             |-> radius_error <= RADIUS_TOLERANCE && radius_error >= -RADIUS_TOLERANCE)
`endif

endmodule
