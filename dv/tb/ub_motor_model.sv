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

  int position[NUM_CHANNELS];
  int unsigned steps_taken[NUM_CHANNELS];
  int unsigned steps_at_limit[NUM_CHANNELS];

  initial begin
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      position[k] = 0;
      steps_taken[k] = 0;
      steps_at_limit[k] = 0;
    end
  end

  for (genvar k = 0; k < NUM_CHANNELS; k++) begin : g_axis
    // The switches are low while the carriage sits at or past a limit.
    assign limit_no[k][0] = position[k] > LOWER_LIMIT;
    assign limit_no[k][1] = position[k] < UPPER_LIMIT;

    always @(posedge step_i[k]) begin
      if (rst_ni) begin
        steps_taken[k]++;
        if (dir_i[k] && position[k] < UPPER_LIMIT) begin
          position[k]++;
        end else if (!dir_i[k] && position[k] > LOWER_LIMIT) begin
          position[k]--;
        end else begin
          steps_at_limit[k]++;
        end
      end
    end

    // A step must not be issued into a closed switch.
    always @(posedge step_i[k]) begin
      if (rst_ni && ((dir_i[k] && !limit_no[k][1]) || (!dir_i[k] && !limit_no[k][0]))) begin
        $error("motor %0d: step towards a limit switch that is low", k);
      end
    end
  end

endmodule
