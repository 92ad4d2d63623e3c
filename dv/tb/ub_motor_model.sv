// Stepper motor driver with end-of-travel switches for each tuner
module ub_motor_model #(
  parameter int unsigned NUM_CHANNELS = 3,
  parameter int LOWER_LIMIT = -1000,
  parameter int UPPER_LIMIT = 1000
) (
  input  logic                         rst_ni,
  input  logic [NUM_CHANNELS-1:0]      step_i,
  input  logic [NUM_CHANNELS-1:0]      dir_i,
  output logic [NUM_CHANNELS-1:0][1:0] limit_no
);

  // A step within this time of a switch falling may have been decided before
  // the synchronizer could see it.
  localparam realtime SWITCH_GRACE = 75ns;

  int position[NUM_CHANNELS];
  int lower[NUM_CHANNELS];
  int upper[NUM_CHANNELS];
  bit force_low[NUM_CHANNELS][2];  // holds a switch low whatever the position
  int unsigned steps_taken[NUM_CHANNELS];
  int unsigned steps_at_limit[NUM_CHANNELS];
  int unsigned steps_into_switch[NUM_CHANNELS];
  realtime low_since[NUM_CHANNELS][2];

  initial begin
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      position[k] = 0;
      lower[k] = LOWER_LIMIT;
      upper[k] = UPPER_LIMIT;
      force_low[k] = '{1'b0, 1'b0};
      steps_taken[k] = 0;
      steps_at_limit[k] = 0;
      steps_into_switch[k] = 0;
      low_since[k] = '{0.0, 0.0};
    end
  end

  function automatic void set_position(input int unsigned k, input int value);
    position[k] = value;
  endfunction

  function automatic void set_limits(input int unsigned k, input int lower_value, input int upper_value);
    lower[k] = lower_value;
    upper[k] = upper_value;
  endfunction

  function automatic void force_switch(input int unsigned k, input int unsigned index, input bit low);
    force_low[k][index] = low;
  endfunction

  for (genvar k = 0; k < NUM_CHANNELS; k++) begin : g_axis
    // The switches are low while the carriage sits at or past a limit.
    assign limit_no[k][0] = position[k] > lower[k] && !force_low[k][0];
    assign limit_no[k][1] = position[k] < upper[k] && !force_low[k][1];

    always @(negedge limit_no[k][0]) low_since[k][0] = $realtime;
    always @(negedge limit_no[k][1]) low_since[k][1] = $realtime;

    always @(posedge step_i[k]) begin
      if (rst_ni) begin
        steps_taken[k]++;
        if (dir_i[k] && position[k] < upper[k]) begin
          position[k]++;
        end else if (!dir_i[k] && position[k] > lower[k]) begin
          position[k]--;
        end else begin
          steps_at_limit[k]++;
        end
      end
    end

    // A step must not be issued into a closed switch.
    always @(posedge step_i[k]) begin
      if (rst_ni && ((dir_i[k] && !limit_no[k][1] && $realtime - low_since[k][1] > SWITCH_GRACE)
                     || (!dir_i[k] && !limit_no[k][0] && $realtime - low_since[k][0] > SWITCH_GRACE))) begin
        steps_into_switch[k]++;
        ub_tb_pkg::check(1'b0, $sformatf("motor %0d: step %s towards a limit switch that is low", k,
                                         dir_i[k] ? "up" : "down"));
      end
    end
  end

endmodule
