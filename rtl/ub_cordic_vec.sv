// Pipelined vectoring CORDIC, amplitude and phase of a baseband pair
module ub_cordic_vec
  import ub_pkg::*;
  import ub_cordic_atan_pkg::*;
(
  input  logic    clk_i,
  input  logic    rst_ni,
  input  iq_t     iq_i,
  input  stream_e stream_i,
  input  logic    valid_i,
  output polar_t  polar_o,
  output stream_e stream_o,
  output logic    valid_o
);

`include "ub_assert.svh"

  localparam int unsigned GUARD_W = 4;  // bits below the input LSB
  localparam int unsigned XY_W = IQ_W + 2 + GUARD_W;  // fold sign and CORDIC growth
  localparam int unsigned STAGES = CORDIC_ITERATIONS + 1;

  typedef logic signed [XY_W-1:0] xy_t;
  typedef logic [ANGLE_W-1:0] angle_t;

  typedef struct packed {
    xy_t    x;
    xy_t    y;
    angle_t angle;
  } vector_t;

  localparam angle_t HALF_TURN = angle_t'(1) <<< (ANGLE_W - 1);
  localparam angle_t ANGLE_ROUND = angle_t'(1) <<< (ANGLE_FRAC_W - 1);
  localparam xy_t AMP_ROUND = xy_t'(1) <<< GUARD_W;  // half an LSB of x / 2^(GUARD_W + 1)

  // QUADRANT FOLD
  // The left half-plane turns by half a turn, so the iterations cover at most a quarter turn
  // either way. The phase rounding constant rides in the angle from here.
  vector_t stage_q[CORDIC_ITERATIONS];  // stage_q[k] feeds iteration k
  xy_t     x_in;
  xy_t     y_in;

  assign x_in = xy_t'(iq_i.i) <<< GUARD_W;
  assign y_in = xy_t'(iq_i.q) <<< GUARD_W;

  always_ff @(posedge clk_i) begin
    if (iq_i.i < 0) begin
      stage_q[0].x     <= -x_in;
      stage_q[0].y     <= -y_in;
      stage_q[0].angle <= HALF_TURN + ANGLE_ROUND;
    end else begin
      stage_q[0].x     <= x_in;
      stage_q[0].y     <= y_in;
      stage_q[0].angle <= ANGLE_ROUND;
    end
  end

  // ITERATIONS
  for (genvar k = 0; k < CORDIC_ITERATIONS - 1; k++) begin : g_iteration
    vector_t current;

    assign current = stage_q[k];

    always_ff @(posedge clk_i) begin
      if (!current.y[XY_W-1]) begin
        stage_q[k+1].x     <= current.x + (current.y >>> k);
        stage_q[k+1].y     <= current.y - (current.x >>> k);
        stage_q[k+1].angle <= current.angle + atan_step(k);
      end else begin
        stage_q[k+1].x     <= current.x - (current.y >>> k);
        stage_q[k+1].y     <= current.y + (current.x >>> k);
        stage_q[k+1].angle <= current.angle - atan_step(k);
      end
    end
  end

  // LAST ITERATION AND OUTPUT SCALING
  // Only x and the angle are needed from the last iteration. The amplitude is x / 2, which
  // leaves the CORDIC gain K / 2 in it, and the rounding joins the last add.
  localparam int unsigned LAST = CORDIC_ITERATIONS - 1;

  vector_t last;
  polar_t  polar_q;

  assign last = stage_q[LAST];

  always_ff @(posedge clk_i) begin
    if (!last.y[XY_W-1]) begin
      polar_q.amp   <= AMP_W'((last.x + (last.y >>> LAST) + AMP_ROUND) >>> (GUARD_W + 1));
      polar_q.phase <= PHASE_W'((last.angle + atan_step(LAST)) >> ANGLE_FRAC_W);
    end else begin
      polar_q.amp   <= AMP_W'((last.x - (last.y >>> LAST) + AMP_ROUND) >>> (GUARD_W + 1));
      polar_q.phase <= PHASE_W'((last.angle - atan_step(LAST)) >> ANGLE_FRAC_W);
    end
  end

  assign polar_o = polar_q;

  // TAGS
  logic    [STAGES-1:0] valid_q;
  stream_e              stream_q[STAGES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      stream_q <= '{default: STREAM_CAVITY};
    end else begin
      valid_q     <= {valid_q[STAGES-2:0], valid_i};
      stream_q[0] <= stream_i;
      for (int k = 1; k < STAGES; k++) begin
        stream_q[k] <= stream_q[k-1];
      end
    end
  end

  assign valid_o  = valid_q[STAGES-1];
  assign stream_o = stream_q[STAGES-1];

  // ASSERTIONS
  `UB_RESET_AGE(reset_age)
  `UB_STATIC_ASSERT(s_latency, STAGES == CORDIC_LATENCY)
  `UB_STATIC_ASSERT(s_phase_width, ANGLE_W == PHASE_W + ANGLE_FRAC_W)

  `UB_ASSERT(a_valid_delay, (reset_age >= 5'(STAGES)) |-> valid_o == $past(valid_i, STAGES))
  `UB_ASSERT(a_stream_delay, valid_o |-> stream_o == $past(stream_i, STAGES))
  `UB_ASSERT(a_folded_right, valid_q[0] |-> stage_q[0].x >= 0)
  `UB_ASSERT_KNOWN(a_known, {valid_o, stream_o})

endmodule
