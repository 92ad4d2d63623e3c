// Pulsed operation: table window, bank, trigger and record helpers, shared by the pulsed tests

`include "pulse_expect.svh"

  // TABLES
  typedef pulse_segment_t pulse_table_t[$];

  function automatic pulse_segment_t pulse_segment(input int amp, input int phase, input int amp_step,
                                                   input int phase_step, input int duration, input bit collapse,
                                                   input bit tuner, input bit last);
    pulse_segment_t segment;
    segment = '0;
    segment.target.amp = AMP_W'(amp);
    segment.target.phase = PHASE_W'(phase);
    segment.amp_step = AMP_W'(amp_step);
    segment.phase_step = PHASE_W'(phase_step);
    segment.duration = PULSE_DURATION_W'(duration);
    segment.collapse = collapse;
    segment.tuner = tuner;
    segment.last = last;
    return segment;
  endfunction

  // Host word 0 to 3 of a segment as the window takes it
  function automatic logic [31:0] pulse_host_word(input pulse_segment_t segment, input int unsigned word);
    case (word)
      0: return {segment.duration[PULSE_DURATION_LOW_W-1:0], segment.target.amp};
      1: return {5'b0, segment.last, segment.tuner, segment.collapse,
                 segment.duration[PULSE_DURATION_W-1:PULSE_DURATION_LOW_W], segment.target.phase};
      2: return 32'(segment.amp_step);
      default: return 32'(segment.phase_step);
    endcase
  endfunction

  function automatic int pulse_frames(input pulse_table_t segments);
    int frames;
    frames = 0;
    foreach (segments[k]) begin
      if (segments[k].duration == 0) break;
      frames += int'(segments[k].duration);
      if (segments[k].last) break;
    end
    return frames;
  endfunction

  // TRIGGER AND PULSE TIMING
  // Accepting clock t of an input edge met at edge s, first clock S0 of segment 0, last clock E
  function automatic longint pulse_accept(input longint s);
    return s + PULSE_INPUT_TO_ACCEPT;
  endfunction

  function automatic longint pulse_s0(input longint s, input int delay);
    return s + PULSE_TIMING_S0[s % 4] + 4 * longint'(delay);
  endfunction

  function automatic longint pulse_end(input longint s0, input int frames);
    return s0 + 4 * longint'(frames) - 1;
  endfunction

  // The input rises at the falling edge in clock s, so edge s is the first edge at which it meets setup.
  task automatic pulse_trigger_input(input longint s);
    ff_trigger_pulse(s, 4);
  endtask

  // A trigger write whose edge s (one clock before its completion) has the given frame phase
  task automatic pulse_trigger_soft(input int phase, output longint s);
    longint done;
    @(negedge clk);
    while ((clock_count + 1) % 4 != phase) @(negedge clk);
    s = clock_count + 1;
    apb.write_ok(global_addr(REG_FF_TRIGGER), 32'h1 << FF_TRIGGER_BIT);
    #1;
    done = clock_count - 1;
    check(done == s + 1, $sformatf("trigger write completed in clock %0d, expected %0d", done, s + 1));
  endtask

  // First edge after the current clock whose frame phase is the given one, at least margin clocks on
  function automatic longint pulse_next_edge(input int phase, input longint margin);
    longint s;
    s = clock_count + margin;
    while (s % 4 != phase) s++;
    return s;
  endfunction

  // TABLE WINDOW
  function automatic logic [17:0] pulse_window_addr(input int unsigned ch, input bit half, input int unsigned segment,
                                                    input int unsigned word);
    return PULSE_TABLE_BASE + 18'(ch) * PULSE_TABLE_STRIDE + (half ? PULSE_TABLE_HALF_STRIDE : 18'h0)
           + 18'(segment) * PULSE_TABLE_SEGMENT_STRIDE + 18'(4 * word);
  endfunction

  // One window transfer, with its wait states and the clock in which its access phase completed
  task automatic pulse_window_transfer(input bit write, input int unsigned ch, input bit half, input int unsigned segment,
                                       input int unsigned word, input logic [31:0] wdata, output logic [31:0] rdata,
                                       output bit err, output int unsigned waits, output longint done);
    logic [17:0] addr;
    addr = pulse_window_addr(ch, half, segment, word);
    apb.transfer(write, addr, wdata, write ? 4'hF : 4'h0, rdata, err);
    waits = apb.last_wait_states;
    #1;
    done = clock_count - 1;
  endtask

  task automatic pulse_write_word(input int unsigned ch, input bit half, input int unsigned segment, input int unsigned word,
                                  input logic [31:0] value, input string what);
    logic [31:0] unused;
    bit err;
    int unsigned waits;
    longint done;
    pulse_window_transfer(1'b1, ch, half, segment, word, value, unused, err, waits, done);
    check(!err && waits == PULSE_TABLE_WAIT_STATES,
          $sformatf("%s: channel %0d half %0d segment %0d word %0d write: error %0b after %0d wait states", what, ch,
                    half, segment, word, err, waits));
  endtask

  task automatic pulse_expect_refused(input int unsigned ch, input bit half, input int unsigned segment,
                                      input int unsigned word, input logic [31:0] value, input string what);
    logic [31:0] unused;
    bit err;
    int unsigned waits;
    longint done;
    pulse_window_transfer(1'b1, ch, half, segment, word, value, unused, err, waits, done);
    check(err && waits == PULSE_TABLE_WAIT_STATES,
          $sformatf("%s: channel %0d half %0d segment %0d word %0d write: error %0b after %0d wait states, refusal expected",
                    what, ch, half, segment, word, err, waits));
  endtask

  task automatic pulse_read_word(input int unsigned ch, input bit half, input int unsigned segment, input int unsigned word,
                                 output logic [31:0] value, input string what);
    bit err;
    int unsigned waits;
    longint done;
    pulse_window_transfer(1'b0, ch, half, segment, word, '0, value, err, waits, done);
    check(!err && waits == PULSE_TABLE_WAIT_STATES,
          $sformatf("%s: channel %0d half %0d segment %0d word %0d read: error %0b after %0d wait states", what, ch, half,
                    segment, word, err, waits));
  endtask

  // Words 0 to 2 are held and word 3 lands the segment.
  task automatic pulse_write_segment(input int unsigned ch, input bit half, input int unsigned index,
                                     input pulse_segment_t segment, input string what);
    for (int unsigned word = 0; word < PULSE_WORDS; word++) begin
      pulse_write_word(ch, half, index, word, pulse_host_word(segment, word), what);
    end
  endtask

  task automatic pulse_write_table(input int unsigned ch, input bit half, input pulse_table_t segments, input string what);
    foreach (segments[k]) pulse_write_segment(ch, half, k, segments[k], what);
  endtask

  task automatic pulse_expect_segment(input int unsigned ch, input bit half, input int unsigned index,
                                      input pulse_segment_t segment, input string what);
    logic [31:0] value;
    for (int unsigned word = 0; word < PULSE_WORDS; word++) begin
      pulse_read_word(ch, half, index, word, value, what);
      check(value === pulse_host_word(segment, word),
            $sformatf("%s: channel %0d half %0d segment %0d word %0d reads %h, expected %h", what, ch, half, index, word,
                      value, pulse_host_word(segment, word)));
    end
  endtask

  // BANK AND STATE
  task automatic pulse_write_bank(input int unsigned ch, input bit enable, input bit capture, input int delay);
    write_chan(ch, REG_PULSE_CTRL, (32'(capture) << PULSE_CTRL_CAPTURE) | (32'(enable) << PULSE_CTRL_ENABLE));
    write_chan(ch, REG_PULSE_DELAY, 32'(delay));
  endtask

  function automatic logic [31:0] pulse_commit_bits(input logic [31:0] channels);
    logic [31:0] bits;
    bits = '0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) bits[COMMIT_CHAN_BIT+ch] = channels[ch];
    return bits;
  endfunction

  function automatic logic [31:0] pulse_all_channels();
    return (32'h1 << NUM_CHANNELS) - 1;
  endfunction

  typedef struct {
    int unsigned state;
    int unsigned segment;
    bit          active_half;
    bit          valid;
    bit          pending;
    bit          busy;
  } pulse_state_t;

  function automatic pulse_state_t pulse_unpack_state(input logic [31:0] value);
    pulse_state_t state;
    state.state = value[PULSE_STATE_LSB+:PULSE_STATE_W];
    state.segment = value[PULSE_STATE_SEGMENT_LSB+:PULSE_SEGMENT_W];
    state.active_half = value[PULSE_STATE_ACTIVE_HALF];
    state.valid = value[PULSE_STATE_VALID];
    state.pending = value[PULSE_STATE_PENDING];
    state.busy = value[PULSE_STATE_BUSY];
    return state;
  endfunction

  function automatic logic [31:0] pulse_state_word(input int unsigned state, input int unsigned segment, input bit half,
                                                   input bit valid, input bit pending, input bit busy);
    return (32'(state) << PULSE_STATE_LSB) | (32'(segment) << PULSE_STATE_SEGMENT_LSB)
           | (32'(half) << PULSE_STATE_ACTIVE_HALF) | (32'(valid) << PULSE_STATE_VALID)
           | (32'(pending) << PULSE_STATE_PENDING) | (32'(busy) << PULSE_STATE_BUSY);
  endfunction

  task automatic pulse_read_state(input int unsigned ch, output pulse_state_t state);
    logic [31:0] value;
    read_chan(ch, REG_PULSE_STATE, value);
    state = pulse_unpack_state(value);
  endtask

  task automatic pulse_expect_state(input int unsigned ch, input logic [31:0] expected, input string what);
    logic [31:0] value;
    read_chan(ch, REG_PULSE_STATE, value);
    check(value === expected, $sformatf("%s: channel %0d PULSE_STATE %h, expected %h", what, ch, value, expected));
  endtask

  // A register read whose access phase completes in the given clock, at least two clocks after
  // the falling edge it starts from
  task automatic pulse_read_at(input logic [17:0] addr, input longint clock, output logic [31:0] value);
    longint done;
    if (clk) @(negedge clk);
    if (clock_count > clock - 2) $fatal(1, "read for clock %0d asked for in clock %0d", clock, clock_count);
    while (clock_count < clock - 2) @(negedge clk);
    timed_read(addr, value, done);
    check(done == clock, $sformatf("read of %h completed in clock %0d, expected %0d", addr, done, clock));
  endtask

  // Two reads completing in clocks first and first + 2
  task automatic pulse_read_pair(input logic [17:0] addr, input longint first, output logic [31:0] value0,
                                 output logic [31:0] value1);
    longint done;
    pulse_read_at(addr, first, value0);
    timed_read(addr, value1, done);
    check(done == first + 2, $sformatf("second read of %h completed in clock %0d, expected %0d", addr, done, first + 2));
  endtask

  // The reset clear ends at the edge ending clock 510.
  task automatic pulse_wait_clear(input int unsigned ch);
    pulse_state_t state;
    longint start;
    start = clock_count;
    forever begin
      pulse_read_state(ch, state);
      if (!state.busy) break;
      if (clock_count - start > 4 * PULSE_CLEAR_FRAMES + 32) begin
        check(1'b0, $sformatf("channel %0d table clear still busy in clock %0d", ch, clock_count));
        break;
      end
    end
  endtask

  // The command acts in the clock after its write completes.
  task automatic pulse_swap(input int unsigned ch, output longint command_clock);
    longint done;
    timed_write(chan_addr(ch, REG_PULSE_CMD), 32'h1 << PULSE_CMD_SWAP, done);
    command_clock = done + 1;
  endtask

  task automatic pulse_expect_events(input int unsigned ch, input bit ended, input bit stopped, input bit refused,
                                     input string what);
    logic [31:0] value;
    read_chan(ch, REG_CH_STATUS, value);
    check(value[CH_STATUS_PULSE_ENDED] == ended && value[CH_STATUS_PULSE_STOPPED] == stopped
          && value[CH_STATUS_PULSE_REFUSED] == refused && !value[CH_STATUS_TRIP],
          $sformatf("%s: channel %0d CH_STATUS %h, expected pulse_ended %0b, pulse_stopped %0b, pulse_refused %0b, no trip",
                    what, ch, value, ended, stopped, refused));
  endtask

  task automatic pulse_clear_events(input int unsigned ch);
    write_chan(ch, REG_CH_STATUS, (32'h1 << CH_STATUS_PULSE_ENDED) | (32'h1 << CH_STATUS_PULSE_STOPPED)
                                  | (32'h1 << CH_STATUS_PULSE_REFUSED));
  endtask

  task automatic pulse_expect_count(input int unsigned ch, input int count, input string what);
    logic [31:0] value;
    read_chan(ch, REG_PULSE_COUNT, value);
    check(value == 32'(count), $sformatf("%s: channel %0d PULSE_COUNT %0d, expected %0d", what, ch, value, count));
  endtask

  // DAC RECORD
  // Drive I/Q in LSB from the DAC word pair loaded at edge e. The NCO phase origin is not
  // fixed by the bench, so drives are compared after one rotation fitted to the whole pulse.
  function automatic void pulse_dac_drive(input int unsigned ch, input longint e, output real re, output real im);
    ff_dac_drive(ch, e, re, im);
  endfunction

  // The conversion saturates each component to 18 bits, as the drive clamps at OUT_LIMIT 2^17 - 1.
  function automatic void pulse_setpoint_iq(input int amp, input int phase, output real re, output real im);
    real angle;
    angle = 2.0 * PI * real'(phase) / 262144.0;
    re = max_real(min_real(real'(amp) / CORDIC_GAIN * $cos(angle), 131071.0), -131072.0);
    im = max_real(min_real(real'(amp) / CORDIC_GAIN * $sin(angle), 131071.0), -131072.0);
  endfunction

  // Every DAC word from the pulse's accepting clock to 8 clocks past E against the setpoints
  // of the frames formed in the pulse, given from the first DAC edge first_edge on. Each
  // frame's drive is the mean of its four words. A frame's drive tolerance covers the DAC
  // words' rounding and the polar-to-I/Q conversion.
  task automatic pulse_check_sequence(input int unsigned ch, input longint t, input longint first_edge,
                                      input longint last_edge, input int amps[$], input int phases[$],
                                      input string what, output real worst, output real rotation);
    real re;
    real im;
    real exp_re[$];
    real exp_im[$];
    real meas_re[$];
    real meas_im[$];
    real sum_re;
    real sum_im;
    real cos_r;
    real sin_r;
    real error;
    real tolerance;
    longint e;
    int frames;
    int zeros;
    int bad;

    // Zero before the first formed frame and after E
    zeros = 0;
    for (e = t; e <= last_edge + 8; e++) begin
      if (e >= first_edge && e <= last_edge) continue;
      if (!dac_log[ch].exists(e)) begin
        check(1'b0, $sformatf("%s: channel %0d no DAC record at edge %0d", what, ch, e));
        return;
      end
      if (dac_log[ch][e] !== '0) begin
        zeros++;
        if (zeros <= 3) note($sformatf("%s: channel %0d DAC word %h at edge %0d outside the pulse's drives", what, ch,
                                       dac_log[ch][e], e));
      end
    end
    check(zeros == 0, $sformatf("%s: channel %0d %0d DAC words not zero before the first drive (edge %0d) or after E (edge %0d)",
                                what, ch, zeros, first_edge, last_edge));

    // Frames: every word of a frame carries the same drive
    frames = amps.size();
    sum_re = 0.0;
    sum_im = 0.0;
    for (int k = 0; k < frames; k++) begin
      real words;
      meas_re.push_back(0.0);
      meas_im.push_back(0.0);
      words = 0.0;
      for (int w = 0; w < 4; w++) begin
        e = first_edge + 4 * k + w;
        if (e > last_edge) break;
        if (!dac_log[ch].exists(e)) begin
          check(1'b0, $sformatf("%s: channel %0d no DAC record at edge %0d", what, ch, e));
          return;
        end
        pulse_dac_drive(ch, e, re, im);
        meas_re[k] += re;
        meas_im[k] += im;
        words += 1.0;
      end
      if (words == 0.0) begin
        check(1'b0, $sformatf("%s: channel %0d frame %0d has no DAC word before E (edge %0d)", what, ch, k, last_edge));
        return;
      end
      meas_re[k] /= words;
      meas_im[k] /= words;
      pulse_setpoint_iq(amps[k], phases[k], re, im);
      exp_re.push_back(re);
      exp_im.push_back(im);
      sum_re += meas_re[k] * re + meas_im[k] * im;
      sum_im += meas_im[k] * re - meas_re[k] * im;
    end
    rotation = $atan2(sum_im, sum_re);
    cos_r = $cos(rotation);
    sin_r = $sin(rotation);
    worst = 0.0;
    bad = 0;
    for (int k = 0; k < frames; k++) begin
      tolerance = 8.0 + 0.001 * hypot(exp_re[k], exp_im[k]);
      error = hypot(meas_re[k] * cos_r + meas_im[k] * sin_r - exp_re[k],
                    meas_im[k] * cos_r - meas_re[k] * sin_r - exp_im[k]);
      worst = max_real(worst, error);
      if (!(error <= tolerance)) begin
        bad++;
        if (bad <= 4) begin
          note($sformatf("%s: channel %0d frame %0d (edge %0d) drive (%.0f, %.0f), setpoint %0d at %0d gives (%.0f, %.0f)",
                         what, ch, k, first_edge + 4 * k, meas_re[k] * cos_r + meas_im[k] * sin_r,
                         meas_im[k] * cos_r - meas_re[k] * sin_r, amps[k], phases[k], exp_re[k], exp_im[k]));
        end
      end
    end
    check(bad == 0, $sformatf("%s: channel %0d %0d of %0d frames off the integer model's setpoints", what, ch, bad, frames));
  endtask

  // FIELD RECORD AND BEAM
  // A beam pulse starts at a fixed offset from S0 of its RF pulse. When it starts, every cavity's
  // beam takes the phase of its own mean field over a reference window before it, turned by half
  // a turn and the given angle, so the angle does not depend on the NCO's phase origin.
  ub_beam_pulses pulse_beam;
  bit            pulse_monitor_on;
  real           pulse_env_re[NUM_CHANNELS][longint];
  real           pulse_env_im[NUM_CHANNELS][longint];
  longint        pulse_beam_s0[$];
  longint        pulse_ref_first;
  longint        pulse_ref_last;
  real           pulse_beam_angle_deg;

  // Runs after every rising edge. The plant of clock k reads the beam at its falling edge,
  // and the field at sample 2k + 1 of clock k = 4m + 3 is complete by the next rising edge.
  task automatic pulse_monitor();
    longint k;
    real re;
    real im;
    real sum_re;
    real sum_im;
    forever begin
      @(posedge clk);
      #1;
      if (!pulse_monitor_on || !rst_n) continue;
      k = clock_count;
      if ((k - 1) % 4 == 3) begin
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          cavity[ch].envelope(2 * (k - 1) + 1, re, im);
          pulse_env_re[ch][k-1] = re;
          pulse_env_im[ch][k-1] = im;
        end
      end
      if (pulse_beam == null) continue;
      if (pulse_beam_s0.size() > 0 && k == pulse_beam_s0[0] + pulse_beam.offset) begin
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          sum_re = 0.0;
          sum_im = 0.0;
          for (longint c = pulse_beam_s0[0] + pulse_ref_first; c < pulse_beam_s0[0] + pulse_ref_last; c++) begin
            if (c % 4 != 3 || !pulse_env_re[ch].exists(c)) continue;
            sum_re += pulse_env_re[ch][c];
            sum_im += pulse_env_im[ch][c];
          end
          beam_phase[ch] = $atan2(sum_im, sum_re) + PI + pulse_beam_angle_deg * PI / 180.0;
        end
        void'(pulse_beam_s0.pop_front());
      end
      for (int ch = 0; ch < NUM_CHANNELS; ch++) beam_amp[ch] = pulse_beam.level(k);
    end
  endtask

  task automatic pulse_monitor_start(input real beam_level, input longint beam_offset, input longint beam_width,
                                     input real angle_deg, input longint ref_first, input longint ref_last);
    if (ref_last > beam_offset - 4) $fatal(1, "beam reference window ends at S0 + %0d, beam at S0 + %0d", ref_last,
                                           beam_offset);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      beam_clock[ch] = 0;
      beam_amp[ch] = 0.0;
      pulse_env_re[ch].delete();
      pulse_env_im[ch].delete();
    end
    ref_start = -1;
    ref_end = -1;
    err_start = -1;
    err_end = -1;
    pulse_beam_s0.delete();
    pulse_ref_first = ref_first;
    pulse_ref_last = ref_last;
    pulse_beam_angle_deg = angle_deg;
    pulse_beam = new(beam_level, beam_offset, beam_width);
    if (!pulse_monitor_on) begin
      pulse_monitor_on = 1'b1;
      fork
        pulse_monitor();
      join_none
    end
  endtask

  // A beam pulse for the RF pulse whose segment 0 starts in clock s0
  function automatic void pulse_beam_add(input longint s0);
    pulse_beam.add(s0);
    pulse_beam_s0.push_back(s0);
  endfunction

  // Field of the frame whose sample clock 4m + 3 is the last at or before clock
  function automatic real pulse_field_at(input int unsigned ch, input longint clock, output real re, output real im);
    longint k;
    k = clock - ((clock - 3) % 4 + 4) % 4;
    if (!pulse_env_re[ch].exists(k)) begin
      re = 0.0;
      im = 0.0;
      return -1.0;
    end
    re = pulse_env_re[ch][k];
    im = pulse_env_im[ch][k];
    return hypot(re, im);
  endfunction

  // Flat-top error of the pulse starting in clock s0: the mean field of the reference window and
  // the RMS and peak distance from it over the error window, windows in clocks from s0
  function automatic void pulse_window_stats(input int unsigned ch, input longint s0, input longint ref_first,
                                             input longint ref_last, input longint err_first, input longint err_last,
                                             output real field, output real rms, output real peak, output int frames);
    real ref_re;
    real ref_im;
    real sum_sq;
    real dev;
    int count;
    ref_re = 0.0;
    ref_im = 0.0;
    count = 0;
    for (longint k = s0 + ref_first; k < s0 + ref_last; k++) begin
      if (k % 4 != 3 || !pulse_env_re[ch].exists(k)) continue;
      ref_re += pulse_env_re[ch][k];
      ref_im += pulse_env_im[ch][k];
      count++;
    end
    if (count > 0) begin
      ref_re /= real'(count);
      ref_im /= real'(count);
    end
    field = hypot(ref_re, ref_im);
    sum_sq = 0.0;
    peak = 0.0;
    frames = 0;
    for (longint k = s0 + err_first; k < s0 + err_last; k++) begin
      if (k % 4 != 3) continue;
      if (!pulse_env_re[ch].exists(k)) continue;
      dev = hypot(pulse_env_re[ch][k] - ref_re, pulse_env_im[ch][k] - ref_im);
      sum_sq += dev * dev;
      peak = max_real(peak, dev);
      frames++;
    end
    rms = frames > 0 ? $sqrt(sum_sq / real'(frames)) : 0.0;
  endfunction
