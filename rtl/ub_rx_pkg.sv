// Internal widths and types of the receive path
package ub_rx_pkg;

  import ub_pkg::*;

  // WIDTHS
  localparam int unsigned MIX_FRAC_W = 4;  // mixer output bits below the sample LSB
  localparam int unsigned MIX_W = SAMPLE_W + 1 + MIX_FRAC_W;
  localparam int unsigned MIX_SUM_W = MIX_W + 2;  // up to three times a pair
  localparam int unsigned CIC_ORDER = 3;
  localparam int unsigned CIC_DECIMATION_LOG2 = 3;
  localparam int unsigned CIC_GROWTH_W = CIC_ORDER * CIC_DECIMATION_LOG2;
  localparam int unsigned CIC_W = MIX_W + CIC_GROWTH_W;
  localparam int unsigned DEC_W = MIX_W;  // CIC output, same scale as the mixer output

  // PIPELINE DEPTHS
  localparam int unsigned MIXER_DEPTH = 3;
  localparam int unsigned CIC_DEPTH = 4;  // last pair at the input to the output register
  localparam int unsigned COMP_DEPTH = 4;

  // MIXER OUTPUT
  // The CIC takes each pair (s0 older, s1 newer) as the four sums its first two-sample
  // integrator needs, so no integrator adds more than two words.
  typedef logic signed [MIX_W-1:0] mix_t;
  typedef logic signed [MIX_SUM_W-1:0] mix_sum_t;

  typedef struct packed {
    mix_sum_t older_x3;  // 3 s0 + s1
    mix_sum_t older_x2;  // 2 s0 + s1
    mix_sum_t sum_x3;    // 3 (s0 + s1)
    mix_sum_t sum;       // s0 + s1
  } mix_sums_t;

  // Products with the carrier itself. The compensator takes the conjugate.
  typedef struct packed {
    mix_sums_t sin;
    mix_sums_t cos;
  } mix_iq_sums_t;

  // DECIMATED DATA
  typedef logic signed [DEC_W-1:0] dec_t;

  typedef struct packed {
    dec_t sin;
    dec_t cos;
  } dec_mix_t;

endpackage
