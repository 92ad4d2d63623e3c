// Stand-in for the sine lookup, whose values the phase proof does not use
module ub_sincos
  import ub_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic [TRIG_PHASE_W-1:0] phase_i,
  output sincos_t                 sincos_o
);

  assign sincos_o = '0;

endmodule
