// Top-level testbench for both builds, one test chosen by +test=NAME

module ub_top_tb;

  import ub_pkg::*;
  import ub_reg_pkg::*;
  import ub_tb_pkg::*;

`include "ub_top_harness.svh"
`include "top_expect.svh"

  ub_interlock_model #(
    .NUM_CHANNELS(NUM_CHANNELS)
  ) interlocks (
    .interlock_no(interlock_n)
  );

  ub_motor_model #(
    .NUM_CHANNELS(NUM_CHANNELS)
  ) motors (
    .rst_ni  (rst_n),
    .step_i  (tuner_step),
    .dir_i   (tuner_dir),
    .limit_no(tuner_limit_n)
  );

  // OUTPUTS IN RESET
  always @(posedge clk) begin
    if (!rst_n) begin
      if (dac_data !== '0) $error("dac_data_o not zero in reset");
      if (trip !== '0) $error("trip_o not low in reset");
      if (tuner_step !== '0 || tuner_dir !== '0) $error("tuner outputs not low in reset");
      if (irq !== 1'b0) $error("irq_o not low in reset");
    end
  end

  a_outputs_known: assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({dac_data, trip, tuner_step, tuner_dir, irq}))
    else $error("DUT outputs unknown");

  // COVER POINTS
  logic dac_at_rail;
  always_comb begin
    dac_at_rail = 1'b0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (dac_data[ch].s0 == 16'sh7FFF || dac_data[ch].s0 == -16'sd32768) dac_at_rail = 1'b1;
    end
  end

  c_apb_error: cover property (@(posedge clk) disable iff (!rst_n)
      apb.psel && apb.penable && apb.pready && apb.pslverr);
  c_apb_first_access: cover property (@(posedge clk) disable iff (!rst_n)
      apb.psel && apb.penable && apb.pready && clock_count == 1);
  c_irq_rise: cover property (@(posedge clk) disable iff (!rst_n) $rose(irq));
  c_dac_rail: cover property (@(posedge clk) disable iff (!rst_n) dac_at_rail);
  c_reset_in_access: cover property (@(posedge clk) $fell(rst_n) && apb.psel);
  c_trip_rise: cover property (@(posedge clk) disable iff (!rst_n) $rose(|trip));
  c_trip_irq: cover property (@(posedge clk) disable iff (!rst_n) $rose(|trip) && $rose(irq));
  // A trip latched at the edge ending the last clock of a slot, where banks copy
  c_trip_on_copy: cover property (@(posedge clk) disable iff (!rst_n)
      $rose(|trip) && clock_count % SLOT_CLOCKS == 0);

  // PLANT
  ub_cavity_model cavity[NUM_CHANNELS];
  ub_adc_model    adc[NUM_INPUTS];
  ub_dac_model    dac_model;
  ub_ref_source   reference;

  bit             plant_on;
  bit             adc_forced[NUM_INPUTS];
  sample_pair_t   adc_force_word[NUM_INPUTS];
  real            drive_gain;
  real            forward_gain;
  real            forward_scale[NUM_CHANNELS];  // extra gain on one channel's forward sample
  real            forward_tone[NUM_CHANNELS];   // carrier amplitude added to the forward sample
  real            pickup_tone[NUM_CHANNELS];    // amplitude of a tone added to the cavity pickup
  real            pickup_tone_hz[NUM_CHANNELS]; // its offset from the bench carrier
  bit             tuner_coupled[NUM_CHANNELS];  // motor position detunes the cavity
  // One amplifier for several cavities: each cavity takes the DAC of drive_source
  // through a splitter gain, and its pickup has its own gain and rotation.
  int             drive_source[NUM_CHANNELS];
  real            drive_split[NUM_CHANNELS];
  real            pickup_gain[NUM_CHANNELS];
  real            pickup_rot_deg[NUM_CHANNELS];
  int             tuner_position_seen[NUM_CHANNELS];

  real            beam_amp[NUM_CHANNELS];
  real            beam_phase[NUM_CHANNELS];  // radians against the bench carrier
  longint         beam_clock[NUM_CHANNELS];
  real            detune_hz[NUM_CHANNELS];
  longint         detune_clock[NUM_CHANNELS];

  // Field statistics of every channel, taken once per frame at sample 8m + 7,
  // and the envelope record of one channel
  int unsigned    stats_channel;
  longint         ref_start;
  longint         ref_end;
  longint         err_start;
  longint         err_end;
  real            beam_phase_rel_deg;
  real            ref_sum_re[NUM_CHANNELS];
  real            ref_sum_im[NUM_CHANNELS];
  int unsigned    ref_frames[NUM_CHANNELS];
  real            ref_re[NUM_CHANNELS];
  real            ref_im[NUM_CHANNELS];
  real            err_sum_sq[NUM_CHANNELS];
  real            err_peak[NUM_CHANNELS];
  int unsigned    err_frames[NUM_CHANNELS];
  real            env_amp[longint];
  real            env_phase[longint];
  bit             record_envelope;
  real            env_amp_all[NUM_CHANNELS][longint];  // field amplitude of every channel
  bit             record_all_envelopes;

  // DAC, trip_o and irq_o records, indexed by the edge that loaded the value
  sample_pair_t   dac_log[NUM_CHANNELS][longint];
  logic [NUM_CHANNELS-1:0] trip_log[longint];
  logic           irq_log[longint];
  bit             record_dac;

  function automatic void plant_reset();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      cavity[ch] = new(LOOP_CARRIER_TURNS, LOOP_HALF_BW_HZ);
      beam_amp[ch] = 0.0;
      beam_phase[ch] = 0.0;
      beam_clock[ch] = -1;
      detune_hz[ch] = 0.0;
      detune_clock[ch] = -1;
      forward_scale[ch] = 1.0;
      forward_tone[ch] = 0.0;
      pickup_tone[ch] = 0.0;
      pickup_tone_hz[ch] = 0.0;
      tuner_coupled[ch] = 1'b0;
      tuner_position_seen[ch] = 0;
      drive_source[ch] = ch;
      drive_split[ch] = 1.0;
      pickup_gain[ch] = 1.0;
      pickup_rot_deg[ch] = 0.0;
    end
    for (int i = 0; i < NUM_INPUTS; i++) begin
      adc[i] = new(LOOP_ADC_NOISE);
      adc_forced[i] = 1'b0;
      adc_force_word[i] = '0;
    end
    dac_model = new(1.0);
    reference = new(LOOP_CARRIER_TURNS, 0.0);
    drive_gain = 1.0;
    forward_gain = 0.5;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      ref_sum_re[ch] = 0.0;
      ref_sum_im[ch] = 0.0;
      ref_frames[ch] = 0;
      ref_re[ch] = 0.0;
      ref_im[ch] = 0.0;
      err_sum_sq[ch] = 0.0;
      err_peak[ch] = 0.0;
      err_frames[ch] = 0;
    end
    ref_start = -1;
    ref_end = -1;
    err_start = -1;
    err_end = -1;
    stats_channel = 0;
    beam_phase_rel_deg = 0.0;
  endfunction

  // One process steps every model at the falling edge in clock k: it reads the
  // DAC word loaded at edge k - 1 (samples 2k - 2 and 2k - 1) and drives the ADC
  // word that edge k registers (samples 2k and 2k + 1), so the plant delay is two samples.
  always @(negedge clk) begin
    longint k;
    longint n0;
    real x[2];
    real pickup[2];
    real forward[2];
    real ref_sample[2];
    sample_pair_t word;
    real dev;
    real env_re;
    real env_im;

    k = clock_count;
    n0 = 2 * (k - 1);
    if (rst_n && record_dac) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) dac_log[ch][k-1] = dac_data[ch];
      trip_log[k-1] = trip;
      irq_log[k-1] = irq;
    end
    if (!rst_n || !plant_on) begin
      for (int i = 0; i < NUM_INPUTS; i++) adc_data[i] <= adc_forced[i] ? adc_force_word[i] : '0;
    end else begin
      // CAVITIES
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (k == detune_clock[ch]) cavity[ch].set_detune(detune_hz[ch]);
        if (tuner_coupled[ch] && motors.position[ch] != tuner_position_seen[ch]) begin
          tuner_position_seen[ch] = motors.position[ch];
          cavity[ch].set_tuner_position(tuner_position_seen[ch]);
        end
        for (int s = 0; s < 2; s++) begin
          x[s] = drive_gain * drive_split[ch] * dac_model.convert(
              s == 0 ? dac_data[drive_source[ch]].s0 : dac_data[drive_source[ch]].s1);
          forward[s] = forward_gain * forward_scale[ch] * x[s];
          if (forward_tone[ch] != 0.0) begin
            forward[s] += forward_tone[ch] * $cos(2.0 * PI * wrap_turns(LOOP_CARRIER_TURNS * real'(n0 + s)));
          end
          if (beam_clock[ch] >= 0 && n0 + s >= 2 * beam_clock[ch]) begin
            x[s] += beam_amp[ch] * $cos(2.0 * PI * wrap_turns(LOOP_CARRIER_TURNS * real'(n0 + s))
                                        + beam_phase[ch]);
          end
          pickup[s] = cavity[ch].step(x[s]);
          if (pickup_gain[ch] != 1.0 || pickup_rot_deg[ch] != 0.0) begin
            pickup[s] = pickup_gain[ch] * 2.0 * (1.0 - cavity[ch].radius)
                        * (cavity[ch].state_re * $cos(pickup_rot_deg[ch] * PI / 180.0)
                           - cavity[ch].state_im * $sin(pickup_rot_deg[ch] * PI / 180.0));
          end
          if (pickup_tone[ch] != 0.0) begin
            pickup[s] += pickup_tone[ch] * $cos(2.0 * PI * wrap_turns(
                (LOOP_CARRIER_TURNS + pickup_tone_hz[ch] / SAMPLE_RATE) * real'(n0 + s)));
          end
        end
        word.s0 = adc[1+2*ch].convert(pickup[0]);
        word.s1 = adc[1+2*ch].convert(pickup[1]);
        adc_data[1+2*ch] <= adc_forced[1+2*ch] ? adc_force_word[1+2*ch] : word;
        word.s0 = adc[2+2*ch].convert(forward[0]);
        word.s1 = adc[2+2*ch].convert(forward[1]);
        adc_data[2+2*ch] <= adc_forced[2+2*ch] ? adc_force_word[2+2*ch] : word;
      end

      // REFERENCE
      ref_sample[0] = reference.sample(2 * k);
      ref_sample[1] = reference.sample(2 * k + 1);
      word.s0 = adc[0].convert(ref_sample[0]);
      word.s1 = adc[0].convert(ref_sample[1]);
      adc_data[0] <= adc_forced[0] ? adc_force_word[0] : word;

      // FIELD STATISTICS
      if (k % 4 == 3) begin
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          cavity[ch].envelope(2 * k + 1, env_re, env_im);
          if (record_envelope && ch == stats_channel) begin
            env_amp[k] = hypot(env_re, env_im);
            env_phase[k] = $atan2(env_im, env_re);
          end
          if (record_all_envelopes) env_amp_all[ch][k] = hypot(env_re, env_im);
          if (k >= ref_start && k < ref_end) begin
            ref_sum_re[ch] += env_re;
            ref_sum_im[ch] += env_im;
            ref_frames[ch]++;
            if (k + 4 >= ref_end) begin
              ref_re[ch] = ref_sum_re[ch] / real'(ref_frames[ch]);
              ref_im[ch] = ref_sum_im[ch] / real'(ref_frames[ch]);
              beam_phase[ch] = $atan2(ref_im[ch], ref_re[ch]) + PI + beam_phase_rel_deg * PI / 180.0;
            end
          end
          if (k >= err_start && k < err_end) begin
            dev = hypot(env_re - ref_re[ch], env_im - ref_im[ch]);
            err_sum_sq[ch] += dev * dev;
            if (dev > err_peak[ch]) err_peak[ch] = dev;
            err_frames[ch]++;
          end
        end
      end
    end
  end

  // CLOCK AND RESET CONTROL
  task automatic wait_clock(input longint target);
    while (clock_count < target) @(negedge clk);
  endtask

  task automatic wait_clocks(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // Asserts reset off the clock grid and releases it just after a rising edge
  task automatic apply_reset(input int unsigned clocks);
    #($urandom_range(11000, 500) * 1ps);
    rst_n = 1'b0;
    repeat (clocks) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // The write completes in clock boundary_clock - 4, so a bank copied at the
  // next slot boundary is active from boundary_clock on.
  task automatic commit_at(input logic [31:0] banks, input longint boundary_clock);
    wait_clock(boundary_clock - 6);
    apb.write_ok(global_addr(REG_COMMIT), banks);
  endtask

  task automatic wait_commit_landed(input logic [31:0] banks, input int unsigned limit_clocks);
    logic [31:0] value;
    longint start;
    start = clock_count;
    forever begin
      apb.read_ok(global_addr(REG_COMMIT), value);
      if ((value & banks) == 0) break;
      if (clock_count - start > limit_clocks) begin
        check(1'b0, $sformatf("commit %h still pending after %0d clocks", banks, limit_clocks));
        break;
      end
    end
  endtask

  task automatic commit_and_wait(input logic [31:0] banks, input int unsigned limit_clocks);
    apb.write_ok(global_addr(REG_COMMIT), banks);
    wait_commit_landed(banks, limit_clocks);
  endtask

  task automatic write_freq(input logic [47:0] word);
    apb.write_ok(synth_addr(REG_FREQ_LO), word[31:0]);
    apb.write_ok(synth_addr(REG_FREQ_HI), 32'(word[47:32]));
  endtask

  task automatic write_chan(input int unsigned ch, input logic [9:0] offset, input logic [31:0] value);
    apb.write_ok(chan_addr(ch, offset), value);
  endtask

  task automatic read_chan(input int unsigned ch, input logic [9:0] offset, output logic [31:0] value);
    apb.read_ok(chan_addr(ch, offset), value);
  endtask

  function automatic logic [31:0] commit_all_channels();
    logic [31:0] bits;
    bits = '0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) bits[COMMIT_CHAN_BIT+ch] = 1'b1;
    return bits;
  endfunction

  `include "ub_top_tests.svh"

  // TEST SELECTION
  string   test_name;
  longint  budget;

  initial begin
    rst_n = 1'b0;
    ff_trigger = 1'b0;
    plant_on = 1'b0;
    record_dac = 1'b0;
    record_envelope = 1'b0;
    record_all_envelopes = 1'b0;
    plant_reset();
    if (!$value$plusargs("test=%s", test_name)) test_name = "apb";
    budget = test_budget(test_name);
    note($sformatf("build %s, test %s, budget %0d clocks", BUILD_NAME, test_name, budget));
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    run_test(test_name);
    note($sformatf("%0d checks, %0d failed, %0d APB transfers", check_count, error_count,
                   apb.transfers));
    if (error_count != 0 || check_count == 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

  // WATCHDOG
  longint total_clocks;
  initial total_clocks = 0;
  always @(posedge clk) begin
    total_clocks <= total_clocks + 1;
    if (budget > 0 && total_clocks > budget) begin
      $fatal(1, "watchdog: test %s ran past its budget of %0d clocks", test_name, budget);
    end
  end

endmodule
