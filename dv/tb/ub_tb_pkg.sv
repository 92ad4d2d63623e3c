// Test helpers shared by the top-level benches
package ub_tb_pkg;

  localparam real PI = 3.14159265358979323846;
  localparam real SAMPLE_RATE = 160.0e6;
  localparam real CLOCK_PERIOD_NS = 12.5;
  localparam real CORDIC_GAIN = 0.8233801270156461;
  localparam int unsigned TX_LAG_SAMPLES = 18;
  localparam real DAC_SCALE = 131071.0 / 524288.0;
  localparam int FULL_SCALE_IQ = 131071;

  // ERROR COUNT
  int unsigned error_count = 0;
  int unsigned check_count = 0;

  function automatic void check(input bit condition, input string what);
    check_count++;
    if (!condition) begin
      error_count++;
      $error("CHECK FAILED: %s", what);
    end
  endfunction

  function automatic void note(input string what);
    $display("[%0t] %s", $time, what);
  endfunction

  // CONVERTER HELPERS
  function automatic logic signed [15:0] sat16(input real value);
    real rounded;
    rounded = $floor(value + 0.5);
    if (rounded > 32767.0) return 16'sd32767;
    if (rounded < -32768.0) return -16'sd32768;
    return 16'($rtoi(rounded));
  endfunction

  // Box-Muller from two draws of the simulator's generator
  function automatic real gaussian(input real sigma);
    real u1;
    real u2;
    if (sigma == 0.0) return 0.0;
    u1 = (real'($urandom_range(32'hFFFF_FFFE, 0)) + 1.0) / 4294967296.0;
    u2 = real'($urandom) / 4294967296.0;
    return sigma * $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic real wrap_turns(input real turns);
    return turns - $floor(turns);
  endfunction

  // PHASE AND AMPLITUDE UNITS
  function automatic real phase18_to_deg(input real phase);
    return phase * 360.0 / 262144.0;
  endfunction

  function automatic real wrap_deg(input real deg);
    real value;
    value = deg - 360.0 * $floor(deg / 360.0);
    if (value >= 180.0) value -= 360.0;
    return value;
  endfunction

  function automatic real abs_real(input real a);
    return (a < 0.0) ? -a : a;
  endfunction

  function automatic real max_real(input real a, input real b);
    return (a > b) ? a : b;
  endfunction

  function automatic real min_real(input real a, input real b);
    return (a < b) ? a : b;
  endfunction

  function automatic real hypot(input real x, input real y);
    return $sqrt(x * x + y * y);
  endfunction

  // REGISTER ADDRESSES
  function automatic logic [17:0] chan_addr(input int unsigned channel, input logic [9:0] offset);
    return ub_reg_pkg::CHAN_BASE + 18'(channel) * ub_reg_pkg::CHAN_STRIDE + 18'(offset);
  endfunction

  function automatic logic [17:0] ctrl_addr(input logic [11:0] offset);
    return ub_reg_pkg::CTRL_BANK_BASE + 18'(offset);
  endfunction

  function automatic logic [17:0] synth_addr(input logic [11:0] offset);
    return ub_reg_pkg::SYNTH_BANK_BASE + 18'(offset);
  endfunction

  function automatic logic [17:0] global_addr(input logic [11:0] offset);
    return ub_reg_pkg::GLOBAL_BASE + 18'(offset);
  endfunction

  function automatic logic [31:0] ratio_word(input int p, input int q, input int align);
    return 32'(p) | (32'(q) << ub_reg_pkg::RATIO_Q_LSB) | (32'(align) << ub_reg_pkg::RATIO_ALIGN_LSB);
  endfunction

  `include "ub_plant_models.svh"

endpackage
