// Rational phase invariant of one ratio NCO against the base accumulator
module rational_invariant
  import ub_pkg::*;
  import ub_synth_pkg::*;
#(
  parameter int unsigned PHASE_WIDTH = ACC_W,
  parameter int unsigned MAX_RATIO   = MAX_DENOMINATOR  // largest p and q that can occur
) (
  input logic       clk_i,
  input logic       rst_ni,
  input synth_bus_t synth_bus_i,
  input nco_phase_t phase_i
);

  localparam int unsigned W = PHASE_WIDTH;
  localparam int unsigned WIDE = W + 16;

  typedef logic signed [WIDE-1:0] wide_t;

  logic [RATIO_W-1:0] p;
  logic [RATIO_W-1:0] q;
  logic [RATIO_W-1:0] a;
  logic [WRAP_W-1:0]  wrap_even;
  logic [WRAP_W-1:0]  wrap_odd;
  logic [W-1:0]       base_even;
  logic [W-1:0]       base_odd;
  wide_t              gap_even;  // numerator minus (q theta + r)
  wide_t              gap_odd;
  wide_t              turns_even;
  wide_t              turns_odd;
  logic               whole_even;
  logic               whole_odd;
  logic               even_holds;
  logic               odd_holds;

  assign p         = phase_i.ratio.p;
  assign q         = phase_i.ratio.q;
  assign a         = phase_i.ratio.align;
  assign base_even = synth_bus_i.base_even[W-1:0];
  assign base_odd  = synth_bus_i.base_odd[W-1:0];

  always_comb begin
    wrap_even = '0;
    for (int d = 2; d <= MAX_DENOMINATOR; d++) begin
      if (q == RATIO_W'(d)) begin
        wrap_even = synth_bus_i.wrap[d];
      end
    end
    // The odd sample is one word later, so it has wrapped once more when B fell
    if (q <= 1) begin
      wrap_odd = '0;
    end else if ((base_odd < base_even) && (wrap_even == q - 1'b1)) begin
      wrap_odd = '0;
    end else begin
      wrap_odd = wrap_even + WRAP_W'(base_odd < base_even);
    end

    gap_even = wide_t'(p) * ((wide_t'(wrap_even) << W) + wide_t'(base_even)) + (wide_t'(a) << W)
             - (wide_t'(q) * wide_t'(phase_i.theta_even[W-1:0]) + wide_t'(phase_i.rem_even));
    gap_odd  = wide_t'(p) * ((wide_t'(wrap_odd) << W) + wide_t'(base_odd)) + (wide_t'(a) << W)
             - (wide_t'(q) * wide_t'(phase_i.theta_odd[W-1:0]) + wide_t'(phase_i.rem_odd));

    // The gap is m q 2^W with m from 0 to p, because theta is the quotient taken modulo
    // 2^W. Comparing with each multiple avoids a divider in the proof.
    turns_even = gap_even >>> W;
    turns_odd  = gap_odd >>> W;
    whole_even = 1'b0;
    whole_odd  = 1'b0;
    for (int m = 0; m <= MAX_RATIO; m++) begin
      if (RATIO_W'(m) <= p) begin
        whole_even |= (turns_even == wide_t'(m) * wide_t'(q));
        whole_odd  |= (turns_odd == wide_t'(m) * wide_t'(q));
      end
    end

    even_holds = (gap_even[W-1:0] == '0) && whole_even && (phase_i.rem_even < q);
    odd_holds  = (gap_odd[W-1:0] == '0) && whole_odd && (phase_i.rem_odd < q);
  end

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (even_holds);
      assert (odd_holds);
    end
  end
`else
  a_invariant_even: assert property (@(posedge clk_i) disable iff (!rst_ni) even_holds)
    else $error("%m: even-sample phase invariant broken");
  a_invariant_odd: assert property (@(posedge clk_i) disable iff (!rst_ni) odd_holds)
    else $error("%m: odd-sample phase invariant broken");
`endif

endmodule
