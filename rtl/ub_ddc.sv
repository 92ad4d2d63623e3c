// Receive downconverter: mixer, CIC decimator and compensator of one input
module ub_ddc
  import ub_pkg::*;
  import ub_rx_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,
  input  timing_t      timing_i,
  input  sample_pair_t data_i,
  input  sincos_pair_t carrier_i,
  input  taps_t        taps_i,
  output iq_t          iq_o,
  output logic         valid_o
);

`include "ub_assert.svh"

  // Frame phase of the clock in which data_i holds the last pair of a frame
  localparam int unsigned LAST_PAIR_PHASE = (FRAME_CLOCKS - 1 + CARRIER_LEAD) % FRAME_CLOCKS;
  localparam int unsigned DDC_DEPTH = MIXER_DEPTH + CIC_DEPTH + COMP_DEPTH;

  logic frame_last;

  assign frame_last = timing_i.frame_phase == LAST_PAIR_PHASE[1:0];

  // MIXER
  mix_iq_sums_t mixed;
  logic         mixed_last;

  ub_mixer u_mixer (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .data_i   (data_i),
    .carrier_i(carrier_i),
    .last_i   (frame_last),
    .data_o   (mixed),
    .last_o   (mixed_last)
  );

  // CIC
  dec_mix_t decimated;
  logic    decimated_valid;

  ub_cic_decim u_cic_cos (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .data_i (mixed.cos),
    .last_i (mixed_last),
    .data_o (decimated.cos),
    .valid_o(decimated_valid)
  );

  ub_cic_decim u_cic_sin (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .data_i (mixed.sin),
    .last_i (mixed_last),
    .data_o (decimated.sin),
    .valid_o()
  );

  // COMPENSATOR
  ub_comp_fir u_comp (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .data_i (decimated),
    .valid_i(decimated_valid),
    .taps_i (taps_i),
    .data_o (iq_o),
    .valid_o(valid_o)
  );

  // ASSERTIONS
  // Frame m ends with the ADC word of edge 4m + 3, and its output is valid in clock 4m + 19
  localparam int unsigned VALID_CLOCK = 19;

  `UB_STATIC_ASSERT(s_latency, FRAME_CLOCKS - 1 + CARRIER_LEAD + DDC_DEPTH == VALID_CLOCK)

`ifndef UB_NO_ASSERT
  localparam logic [1:0] VALID_PHASE = 2'(VALID_CLOCK % FRAME_CLOCKS);
  localparam logic [63:0] FIRST_VALID = 64'(VALID_CLOCK);

  logic output_clock;

  assign output_clock = timing_i.frame_phase == VALID_PHASE;

  `UB_ASSERT(a_valid_phase, valid_o |-> output_clock)
  `UB_ASSERT(a_valid_every_frame, timing_i.timestamp >= FIRST_VALID && output_clock |-> valid_o)
  `UB_ASSERT_KNOWN(a_known, {iq_o, valid_o})
`endif

endmodule
