// Interlock chain with asynchronous, active-low outputs
module ub_interlock_model #(
  parameter int unsigned NUM_CHANNELS = 3
) (
  output logic [NUM_CHANNELS-1:0] interlock_no
);

  initial interlock_no = '1;

  // Opens the chain of a channel after a delay in picoseconds, off the clock grid
  task automatic open_chain(input int unsigned channel, input int unsigned delay_ps);
    #(delay_ps * 1ps);
    interlock_no[channel] = 1'b0;
  endtask

  task automatic close_chain(input int unsigned channel, input int unsigned delay_ps);
    #(delay_ps * 1ps);
    interlock_no[channel] = 1'b1;
  endtask

endmodule
