// Three-tap complex compensator after the CIC, newest tap applied last
module ub_comp_fir
  import ub_pkg::*;
  import ub_rx_pkg::*;
(
  input  logic     clk_i,
  input  logic     rst_ni,
  input  dec_mix_t data_i,   // decimated products with cosine and sine
  input  logic     valid_i,
  input  taps_t    taps_i,
  output iq_t      data_o,   // held for the frame
  output logic     valid_o
);

`include "ub_assert.svh"

  localparam int unsigned TAP_FRAC_W = 16;  // 2^16 is unity
  localparam int unsigned OUTPUT_GAIN_LOG2 = 3;
  // Products keep 5 bits below the output LSB, which holds every add to 29 bits
  localparam int unsigned DROP_W = 12;
  localparam int unsigned SUM_W = DEC_W + TAP_W + 2 - DROP_W;  // three complex products
  localparam int unsigned SHIFT = TAP_FRAC_W + MIX_FRAC_W - OUTPUT_GAIN_LOG2 - DROP_W;
  localparam int unsigned SCALED_W = SUM_W - SHIFT;

  typedef logic signed [SUM_W-1:0] sum_t;

  typedef struct packed {
    sum_t im;
    sum_t re;
  } complex_sum_t;

  localparam sum_t ROUND = sum_t'(1) <<< (SHIFT - 1);
  // Each truncated real product comes out about one LSB low, so the real part, which adds six
  // of them, takes six more in its rounding constant. In the imaginary part they cancel.
  localparam sum_t ROUND_RE = ROUND + sum_t'(2 * NUM_TAPS);
  localparam logic signed [IQ_W-1:0] IQ_MAX = (IQ_W)'(2 ** (IQ_W - 1) - 1);
  localparam logic signed [IQ_W-1:0] IQ_MIN = (IQ_W)'(-(2 ** (IQ_W - 1)));

  // FRAME SCHEDULE
  // The frame's value enters the multipliers with t0 in the clock of valid_i (step 0), with t1
  // at step 1 and with t2 at step 3. The t2 product belongs two frames on, so it is summed
  // first and the t1 product of the next frame is added to it. The running sum joins each
  // product inside the multiplier, and one add per clock combines the real products.
  localparam int unsigned STEPS = COMP_DEPTH - 1;

  logic [STEPS-1:0] step_q;  // valid_i delayed by 1 to STEPS clocks

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else begin
      step_q <= {step_q[STEPS-2:0], valid_i};
    end
  end

  // TAP SELECT
  // The input is held for the frame, so only the tap changes. It is picked a clock ahead and
  // registered, which leaves the multipliers a whole clock.
  // All three taps of an output are sampled in the clock that loads its t2, because the t2
  // product is formed two frames ahead and later samples could mix two banks. The next output
  // samples before this one uses its t0, so t0 is held in two registers.
  tap_t tap_q;
  tap_t t1_q;  // for the output two frames on
  tap_t t0_q;  // for the output two frames on
  tap_t t0_next_q;  // for the next output
  logic sample_taps;

  // Before the first frame valid_i and every step are low together, and the taps are sampled
  // on each such clock so that the first two outputs also take one set. This relies on frames
  // following each other without a gap.
  assign sample_taps = step_q[1] || !(valid_i || |step_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_q      <= '0;
      t0_q      <= '0;
      t0_next_q <= '0;
    end else begin
      if (sample_taps) begin
        t1_q <= taps_i[1];
        t0_q <= taps_i[0];
      end
      if (step_q[1]) begin
        t0_next_q <= t0_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_q <= '0;
    end else if (step_q[1]) begin
      tap_q <= taps_i[2];
    end else if (step_q[2]) begin
      tap_q <= t0_next_q;
    end else if (valid_i) begin
      tap_q <= t1_q;
    end else begin
      tap_q <= t0_q;
    end
  end

  // ADDEND SELECT
  // Each multiplier sum takes a registered addend: the older taps' sum with t0, the t2 product
  // with t1, and the rounding constant to start the t2 product.
  complex_sum_t older_q;  // t1 c(m - 1) + t2 c(m - 2) and the rounding constant
  complex_sum_t addend_q;
  complex_sum_t product;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addend_q <= '{re: ROUND_RE, im: ROUND};
    end else if (valid_i) begin
      addend_q <= older_q;
    end else if (step_q[0]) begin
      addend_q <= product;
    end else begin
      addend_q <= '{re: ROUND_RE, im: ROUND};
    end
  end

  // COMPLEX MULTIPLY
  // The tap changes every clock while the input is held for the frame, so the input is the sliced
  // operand and the tap meets 25-bit partial products instead of 28-bit ones. Two slices still lose
  // bits below the sum, so the rounding constant above holds.
  sum_t cos_re;  // with addend_q.re
  sum_t sin_im;
  sum_t cos_im;  // with addend_q.im
  sum_t sin_re;

  ub_rx_mult #(
    .A_W    (TAP_W),
    .B_W    (DEC_W),
    .SLICE_W(6),
    .DROP_W (DROP_W),
    .SUM_W  (SUM_W)
  ) u_cos_re (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .a_i      (tap_q.re),
    .b_i      (data_i.cos),
    .addend_i (addend_q.re),
    .product_o(cos_re)
  );

  ub_rx_mult #(
    .A_W    (TAP_W),
    .B_W    (DEC_W),
    .SLICE_W(6),
    .DROP_W (DROP_W),
    .SUM_W  (SUM_W)
  ) u_sin_im (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .a_i      (tap_q.im),
    .b_i      (data_i.sin),
    .addend_i ('0),
    .product_o(sin_im)
  );

  ub_rx_mult #(
    .A_W    (TAP_W),
    .B_W    (DEC_W),
    .SLICE_W(6),
    .DROP_W (DROP_W),
    .SUM_W  (SUM_W)
  ) u_cos_im (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .a_i      (tap_q.im),
    .b_i      (data_i.cos),
    .addend_i (addend_q.im),
    .product_o(cos_im)
  );

  ub_rx_mult #(
    .A_W    (TAP_W),
    .B_W    (DEC_W),
    .SLICE_W(6),
    .DROP_W (DROP_W),
    .SUM_W  (SUM_W)
  ) u_sin_re (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .a_i      (tap_q.re),
    .b_i      (data_i.sin),
    .addend_i ('0),
    .product_o(sin_re)
  );

  // SUMS
  complex_sum_t total_q;

  assign product.re = cos_re + sin_im;
  assign product.im = cos_im - sin_re;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_q <= '0;
      older_q <= '{re: ROUND_RE, im: ROUND};
    end else begin
      if (step_q[1]) begin
        total_q <= product;
      end
      if (step_q[2]) begin
        older_q <= product;
      end
    end
  end

  // SATURATION
  logic signed [SCALED_W-1:0] scaled_re;
  logic signed [SCALED_W-1:0] scaled_im;
  iq_t                        data_d;

  assign scaled_re = total_q.re[SUM_W-1:SHIFT];
  assign scaled_im = total_q.im[SUM_W-1:SHIFT];

  always_comb begin
    data_d.i = IQ_W'(scaled_re);
    if (scaled_re > SCALED_W'(IQ_MAX)) begin
      data_d.i = IQ_MAX;
    end else if (scaled_re < SCALED_W'(IQ_MIN)) begin
      data_d.i = IQ_MIN;
    end
    data_d.q = IQ_W'(scaled_im);
    if (scaled_im > SCALED_W'(IQ_MAX)) begin
      data_d.q = IQ_MAX;
    end else if (scaled_im < SCALED_W'(IQ_MIN)) begin
      data_d.q = IQ_MIN;
    end
  end

  iq_t  data_q;
  logic valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_q  <= '0;
      valid_q <= 1'b0;
    end else begin
      if (step_q[2]) begin
        data_q <= data_d;
      end
      valid_q <= step_q[2];
    end
  end

  assign data_o  = data_q;
  assign valid_o = valid_q;

  // ASSERTIONS
  `UB_RESET_AGE(reset_age)
  `UB_STATIC_ASSERT(s_taps, NUM_TAPS == 3)
  `UB_STATIC_ASSERT(s_schedule, COMP_DEPTH == 4)

  `UB_ASSERT(a_input_held, !valid_i |-> $stable(data_i))
  `UB_ASSERT(a_frame_gap, valid_i |-> !$past(valid_i) && !$past(valid_i, 2) && !$past(valid_i, 3))
  `UB_ASSERT(a_valid_delay, (reset_age >= 5'(COMP_DEPTH)) |-> valid_o == $past(valid_i, COMP_DEPTH))
  `UB_ASSERT(a_output_held, !valid_o && $past(rst_ni) |-> $stable(data_o))

`ifndef UB_NO_ASSERT
  // One tap sample per output, taken with its t2
  localparam logic [4:0] TAP_AGE = 5'd20;  // past the outputs sampled before the first frame

  `UB_ASSERT(a_t1_with_t2, valid_i && reset_age >= TAP_AGE |=> tap_q == $past(taps_i[1], 3))
  `UB_ASSERT(a_t0_with_t2, step_q[2] && reset_age >= TAP_AGE |=> tap_q == $past(taps_i[0], 6))
`endif

endmodule
