// The bench that includes this declares clk and WATCHDOG_CLOCKS.

  int unsigned clocks = 0;
  int unsigned errors = 0;

  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (clocks > WATCHDOG_CLOCKS) begin
      $fatal(1, "watchdog: no end after %0d clocks", WATCHDOG_CLOCKS);
    end
  end

  task automatic check(input logic ok, input string what);
    if (!ok) begin
      errors++;
      if (errors < 20) begin
        $error("%s", what);
      end
    end
  endtask
