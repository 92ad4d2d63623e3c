// The bench that includes this declares clk, rst_n, WATCHDOG_CLOCKS and MAX_REPORTS, and the
// tasks drive_timing, idle_inputs, apply_record, after_records, reset_record and check_clock
// that run_vectors calls.

  // CHECKS
  int unsigned errors = 0;
  longint clock = 0;  // clocks since the release of reset
  longint total_clocks = 0;
  int unsigned resets = 0;
  int unsigned errors_by_kind[string];  // by the first word of the message

  task automatic check(input logic ok, input string what);
    string word;
    if (!ok) begin
      void'($sscanf(what, "%s", word));
      if (errors_by_kind.exists(word)) errors_by_kind[word]++;
      else errors_by_kind[word] = 1;
      errors++;
      if (errors <= MAX_REPORTS) begin
        $error("after %0d resets, clock %0d: %s", resets, clock, what);
      end
    end
  endtask

  always @(posedge clk) begin
    if (total_clocks > WATCHDOG_CLOCKS) begin
      $fatal(1, "watchdog: no end after %0d clocks", WATCHDOG_CLOCKS);
    end
  end

  // VECTORS
  localparam int unsigned VECTOR_FIELDS = 13;
  localparam int unsigned END_COUNTS = 6;

  int     vectors;
  string  line;
  string  kind;
  longint at;
  longint field[VECTOR_FIELDS];  // numbers after the clock
  logic   have_record = 1'b0;
  longint end_counts[END_COUNTS];  // the END record's totals

  task automatic next_record();
    have_record = 1'b0;
    while (!$feof(vectors)) begin
      void'($fgets(line, vectors));
      // A line that ends before the last field makes some simulators return
      // -1, so the record is recognized by its kind and clock alone.
      if ($sscanf(line, "%s %d", kind, at) != 2) begin
        continue;
      end
      foreach (field[index]) field[index] = 0;
      void'($sscanf(line, "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d", kind, at, field[0],
                    field[1], field[2], field[3], field[4], field[5], field[6], field[7],
                    field[8], field[9], field[10], field[11], field[12]));
      have_record = 1'b1;
      return;
    end
  endtask

  // MAIN LOOP
  // Inputs of a clock are driven just after the edge that starts it, and
  // outputs are checked at its falling edge. A Z record holds reset for its
  // clock count, and END ends the run with the totals the model counted.
  task automatic run_vectors();
    string path;
    logic  done;
    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "no +vectors= file given");
    end
    vectors = $fopen(path, "r");
    if (vectors == 0) begin
      $fatal(1, "cannot open %s", path);
    end

    clock = 0;
    drive_timing();
    idle_inputs();
    next_record();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    done = 1'b0;
    while (!done) begin
      drive_timing();
      idle_inputs();
      while (have_record && at == clock && kind != "Z" && kind != "END") begin
        apply_record();
        next_record();
      end
      after_records();
      check(!have_record || at > clock || (at == clock && (kind == "Z" || kind == "END")),
            $sformatf("vector record %s for clock %0d is late", kind, at));

      if (!have_record) begin
        check(1'b0, "vectors end without an END record");
        done = 1'b1;
      end else if (kind == "END" && at == clock) begin
        foreach (end_counts[index]) end_counts[index] = field[index];
        done = 1'b1;
      end else if (kind == "Z" && at == clock) begin
        reset_record();
        rst_n = 1'b0;
        repeat (int'(field[0])) @(posedge clk);
        #1 rst_n = 1'b1;
        clock = 0;
        resets++;
        next_record();
      end else begin
        @(negedge clk);
        check_clock();
        @(posedge clk);
        #1;
        clock++;
        total_clocks++;
      end
    end
    $fclose(vectors);
  endtask

  // Lists the mismatches by kind and fails, or passes, and ends the run
  task automatic finish_run(input string unit);
    if (errors != 0) begin
      foreach (errors_by_kind[word]) $display("mismatches of %s: %0d", word, errors_by_kind[word]);
      $fatal(1, "%s check failed with %0d errors", unit, errors);
    end
    $display("TEST PASSED");
    $finish;
  endtask
