// Front end, DDC and detector testbench replaying a stimulus file
module tb_ddc;

  import ub_pkg::*;

  localparam int unsigned MAX_CLOCKS = 1 << 16;
  localparam int unsigned DRAIN_CLOCKS = 64;
  localparam int unsigned RESET_CLOCKS = 5;
  localparam int unsigned FIRST_DDC_VALID = 19;
  localparam int unsigned DDC_VALID_PHASE = 3;
  localparam realtime PERIOD = 12.5ns;

  typedef struct packed {
    iq_t          direct;
    taps_t        taps;
    fe_trim_t     trim;
    sincos_pair_t carrier;
    sample_pair_t adc;
  } stim_t;

  localparam int unsigned STIM_W = $bits(stim_t);

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(PERIOD / 2) clk = !clk;

  // DEVICES UNDER TEST
  timing_t      timing;
  sample_pair_t adc;
  fe_trim_t     trim;
  sincos_pair_t carrier;
  taps_t        taps;
  sample_pair_t fe_data;
  flag_pair_t   fe_overrange;
  logic         fe_event;
  iq_t          ddc_iq;
  logic         ddc_valid;
  stream_e      chain_stream;
  polar_t       chain_polar;
  stream_e      chain_stream_out;
  logic         chain_valid;
  iq_t          direct_iq;
  stream_e      direct_stream;
  logic         direct_valid;
  polar_t       direct_polar;
  stream_e      direct_stream_out;
  logic         direct_valid_out;

  ub_timer u_timer (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .timing_o(timing)
  );

  ub_frontend u_frontend (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .adc_i            (adc),
    .trim_i           (trim),
    .data_o           (fe_data),
    .overrange_o      (fe_overrange),
    .overrange_event_o(fe_event)
  );

  ub_ddc u_ddc (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .timing_i (timing),
    .data_i   (fe_data),
    .carrier_i(carrier),
    .taps_i   (taps),
    .iq_o     (ddc_iq),
    .valid_o  (ddc_valid)
  );

  ub_cordic_vec u_chain_detector (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .iq_i    (ddc_iq),
    .stream_i(chain_stream),
    .valid_i (ddc_valid),
    .polar_o (chain_polar),
    .stream_o(chain_stream_out),
    .valid_o (chain_valid)
  );

  // A second detector takes a new vector every clock
  ub_cordic_vec u_direct_detector (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .iq_i    (direct_iq),
    .stream_i(direct_stream),
    .valid_i (direct_valid),
    .polar_o (direct_polar),
    .stream_o(direct_stream_out),
    .valid_o (direct_valid_out)
  );

  // STIMULUS
  logic        [STIM_W-1:0] stim_mem   [MAX_CLOCKS];
  int unsigned              clocks;
  string                    stim_dir;
  int                       log_fd;
  int                       errors = 0;

  function automatic stim_t stim_at(input longint index);
    if (index < 0) begin
      return stim_t'(stim_mem[0]);
    end
    if (index >= longint'(clocks)) begin
      return stim_t'(stim_mem[clocks-1]);
    end
    return stim_t'(stim_mem[index]);
  endfunction

  function automatic stream_e stream_of(input longint count);
    unique case (count % 3)
      0: return STREAM_CAVITY;
      1: return STREAM_FORWARD;
      default: return STREAM_DRIVE;
    endcase
  endfunction

  initial begin
    int fd;
    if (!$value$plusargs("stim_dir=%s", stim_dir)) begin
      stim_dir = "build/ddc";
    end
    fd = $fopen({stim_dir, "/stim_clocks.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s/stim_clocks.txt", stim_dir);
    end
    if ($fscanf(fd, "%d", clocks) != 1 || clocks == 0 || clocks > MAX_CLOCKS - DRAIN_CLOCKS) begin
      $fatal(1, "bad clock count in %s/stim_clocks.txt", stim_dir);
    end
    $fclose(fd);
    $readmemh({stim_dir, "/stim.hex"}, stim_mem, 0, clocks - 1);
    if ($isunknown(stim_mem[clocks-1])) begin
      $fatal(1, "stimulus file %s/stim.hex is shorter than %0d lines", stim_dir, clocks);
    end
    log_fd = $fopen({stim_dir, "/ddc_out.txt"}, "w");
    if (log_fd == 0) begin
      $fatal(1, "cannot write %s/ddc_out.txt", stim_dir);
    end
    $fdisplay(log_fd, "# clock fe_s0 fe_s1 ovr_s0 ovr_s1 ovr_event ddc_valid i q",
              " chain_valid chain_amp chain_phase chain_stream",
              " direct_valid direct_amp direct_phase direct_stream");

    // Release just after a rising edge, so the next rising edge is edge 0
    repeat (RESET_CLOCKS) @(posedge clk);
    rst_n <= 1'b1;
  end

  // Inputs change at the falling edge. The ADC word of clock c is registered at edge c, the
  // carrier lags it by CARRIER_LEAD clocks and the trim by one, as the front end uses it.
  always @(negedge clk) begin
    longint count;
    stim_t  word;
    count = rst_n ? longint'(timing.timestamp) : 0;
    word = stim_at(count);
    adc = count < longint'(clocks) ? word.adc : '0;
    taps = word.taps;
    trim = stim_at(count - 1).trim;
    carrier = stim_at(count - longint'(CARRIER_LEAD)).carrier;
    direct_iq = word.direct;
    direct_valid = 1'b1;
    direct_stream = stream_of(count);
    chain_stream = stream_of(count / FRAME_CLOCKS);
  end

  // CHECKS AND LOG
  logic    ddc_valid_history  [MAX_CLOCKS];
  stream_e chain_stream_history[MAX_CLOCKS];

  always @(negedge clk) begin
    longint count;
    if (rst_n) begin
      count = longint'(timing.timestamp);
      ddc_valid_history[count] = ddc_valid;
      chain_stream_history[count] = stream_of(count / FRAME_CLOCKS);

      if (ddc_valid && count % FRAME_CLOCKS != DDC_VALID_PHASE) begin
        $error("clock %0d: DDC valid outside its frame phase", count);
        errors++;
      end
      if (!ddc_valid && count >= FIRST_DDC_VALID && count % FRAME_CLOCKS == DDC_VALID_PHASE) begin
        $error("clock %0d: DDC valid missing", count);
        errors++;
      end
      if (count >= CORDIC_LATENCY) begin
        if (chain_valid !== ddc_valid_history[count-CORDIC_LATENCY]) begin
          $error("clock %0d: detector valid is not the DDC valid %0d clocks earlier", count,
                 CORDIC_LATENCY);
          errors++;
        end
        if (chain_valid && chain_stream_out != chain_stream_history[count-CORDIC_LATENCY]) begin
          $error("clock %0d: detector stream tag lost", count);
          errors++;
        end
        if (direct_stream_out != stream_of(count - CORDIC_LATENCY)) begin
          $error("clock %0d: direct detector stream tag lost", count);
          errors++;
        end
      end
      if (direct_valid_out !== (count >= CORDIC_LATENCY)) begin
        $error("clock %0d: direct detector valid wrong", count);
        errors++;
      end
      if (fe_event !== (fe_overrange.s0 || fe_overrange.s1)) begin
        $error("clock %0d: overrange event is not the OR of the flags", count);
        errors++;
      end

      $fdisplay(log_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
                count, int'(fe_data.s0), int'(fe_data.s1), fe_overrange.s0, fe_overrange.s1,
                fe_event, ddc_valid, int'(ddc_iq.i), int'(ddc_iq.q), chain_valid,
                int'(chain_polar.amp), int'(chain_polar.phase), chain_stream_out, direct_valid_out,
                int'(direct_polar.amp), int'(direct_polar.phase), direct_stream_out);

      if (count == longint'(clocks + DRAIN_CLOCKS)) begin
        $fclose(log_fd);
        if (errors != 0) begin
          $fatal(1, "%0d testbench check(s) failed", errors);
        end
        $display("%0d clocks replayed, log in %s/ddc_out.txt", count, stim_dir);
        $display("TEST PASSED");
        $finish;
      end
    end
  end

  // WATCHDOG
  int unsigned watchdog = 0;

  always @(posedge clk) begin
    watchdog <= watchdog + 1;
    if (watchdog > MAX_CLOCKS + RESET_CLOCKS + DRAIN_CLOCKS) begin
      $fatal(1, "watchdog: no end after %0d clocks", watchdog);
    end
  end

endmodule
