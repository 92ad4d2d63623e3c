// Exhaustive check of ub_sincos against the rounded real sine and cosine
`timescale 1ns / 1ps
module tb_ub_sincos;
  import ub_pkg::*;

  localparam int unsigned NUM_PHASES = 2 ** TRIG_PHASE_W;
  localparam int unsigned ERROR_LIMIT = 2;
  localparam real AMPLITUDE = real'(2 ** (TRIG_W - 1) - 1);
  localparam real TWO_PI = 6.283185307179586;
  localparam int unsigned WATCHDOG_CLOCKS = NUM_PHASES + 100;

  logic                       clk;
  logic                       rst_n;
  logic    [TRIG_PHASE_W-1:0] phase;
  sincos_t                    sincos;

  ub_sincos u_dut (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .phase_i (phase),
    .sincos_o(sincos)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // STIMULUS
  logic        [TRIG_PHASE_W-1:0] phase_history   [SINCOS_LATENCY];
  int unsigned                    clocks;
  int unsigned                    checked;
  int                             worst_cos;
  int                             worst_sin;
  int unsigned                    worst_cos_phase;
  int unsigned                    worst_sin_phase;
  int unsigned                    failures;

  function automatic int expected(input int unsigned x, input bit sine);
    real angle;
    angle = TWO_PI * real'(x) / real'(NUM_PHASES);
    return int'(AMPLITUDE * (sine ? $sin(angle) : $cos(angle)));
  endfunction

  function automatic int magnitude(input int value);
    return value < 0 ? -value : value;
  endfunction

  initial begin
    rst_n           = 1'b0;
    phase           = '0;
    clocks          = 0;
    checked         = 0;
    worst_cos       = 0;
    worst_sin       = 0;
    worst_cos_phase = 0;
    worst_sin_phase = 0;
    failures        = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Phase x is driven in clock x and read back in clock x + SINCOS_LATENCY
    for (int unsigned clock = 0; clock < NUM_PHASES + SINCOS_LATENCY; clock++) begin
      phase <= TRIG_PHASE_W'(clock);
      @(posedge clk);
      if (clock >= SINCOS_LATENCY) begin
        int unsigned x;
        int          cos_error;
        int          sin_error;
        x         = clock - SINCOS_LATENCY;
        cos_error = magnitude(int'(sincos.cos) - expected(x, 1'b0));
        sin_error = magnitude(int'(sincos.sin) - expected(x, 1'b1));
        if (cos_error > worst_cos) begin
          worst_cos       = cos_error;
          worst_cos_phase = x;
        end
        if (sin_error > worst_sin) begin
          worst_sin       = sin_error;
          worst_sin_phase = x;
        end
        if (cos_error > ERROR_LIMIT || sin_error > ERROR_LIMIT) begin
          failures++;
          if (failures <= 10) begin
            $error("phase %0d: cos %0d sin %0d, expected %0d %0d", x, sincos.cos, sincos.sin,
                   expected(x, 1'b0), expected(x, 1'b1));
          end
        end
        checked++;
      end
    end

    $display("checked %0d phases", checked);
    $display("worst cosine error %0d LSB at phase %0d", worst_cos, worst_cos_phase);
    $display("worst sine error %0d LSB at phase %0d", worst_sin, worst_sin_phase);
    if (checked != NUM_PHASES) begin
      $fatal(1, "only %0d of %0d phases checked", checked, NUM_PHASES);
    end
    if (failures != 0) begin
      $fatal(1, "%0d phases outside %0d LSB", failures, ERROR_LIMIT);
    end
    $display("TEST PASSED");
    $finish;
  end

  // WATCHDOG
  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (clocks > WATCHDOG_CLOCKS) begin
      $fatal(1, "watchdog: no result after %0d clocks", clocks);
    end
  end

endmodule
