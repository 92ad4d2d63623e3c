// Controller, polar-to-I/Q and upconverter bench with a first-order cavity
`timescale 1ns / 1ps
module tb_ub_chan_ctrl;
  import ub_pkg::*;

  localparam real G = 0.8233801270156461;
  localparam real TWO_PI = 6.283185307179586;
  localparam int unsigned CAV_IQ_OFFSET = 20;  // clock of y(m) is 4m + 20
  localparam int unsigned OWN_POLAR_OFFSET = 34;
  localparam int unsigned CAV_POLAR_OFFSET = 35;
  localparam int unsigned DRIVE_SAMPLE_OFFSET = 22;
  localparam int unsigned DRIVE_POLAR_OFFSET = 37;
  localparam int unsigned TABLE_OFFSET = 24;  // table value of frame m from clock 4m + 24
  localparam int unsigned MAX_SLOTS = 4096;

  logic         clk;
  logic         rst_n;
  timing_t      timing;
  chan_bank_t   bank;
  logic         commit;
  logic         trip;
  logic         follower;
  logic         gate;
  logic         pulsed;
  logic         pulse_hold;
  logic         playing;
  pulse_setpoint_t segment;
  iq_t          cav_iq;
  logic         cav_iq_valid;
  polar_t       cav_polar;
  logic         cav_polar_valid;
  polar_t       own_polar;
  logic         own_polar_valid;
  polar_t       drive_polar;
  logic         drive_polar_valid;
  drive_t       drive;
  logic         drive_valid;
  logic         amp_settled;
  sincos_pair_t carrier;
  sample_pair_t dac;

  logic signed [SEL_FREQ_W-1:0] sel_freq;

  ff_value_t    ff_value;
  ff_error_t    ff_error;
  logic         ff_error_valid;
  ff_clamp_t    ff_clamp;
  logic         ff_clamp_valid;

  // LOOP TIMING
  // The timer's timing of the clock before, so clock 0 shows frame phase 3
  longint       count;
  longint       loop_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= 0;
    end else begin
      count <= count + 1;
    end
  end

  assign loop_count = count - 1;

  always_comb begin
    timing             = '0;
    timing.timestamp   = 64'(loop_count);
    timing.slot_phase  = 4'(loop_count);
    timing.frame_phase = 2'(loop_count);
    timing.frame_last  = &timing.frame_phase;
    timing.slot_last   = &timing.slot_phase;
  end

  // The mode-change strobe as the channel forms it, also for a change of the
  // follower role or of pulsed operation
  loop_mode_e mode_q;
  logic       follower_q;
  logic       pulsed_q;
  logic       mode_change;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q     <= MODE_IQ;
      follower_q <= 1'b0;
      pulsed_q   <= 1'b0;
    end else begin
      mode_q     <= bank.mode;
      follower_q <= follower;
      pulsed_q   <= pulsed;
    end
  end

  assign mode_change = (bank.mode != mode_q) || (follower != follower_q) || (pulsed != pulsed_q);

  // The sequencer holds the loop of its own pulsed operation outside the
  // segments and in the clock of a stopping cause. A follower is in pulsed
  // operation with its leader, and its own sequencer is idle.
  assign pulse_hold = pulsed && !follower && (!playing || trip || mode_change);

  // The upconverter's gate, as the channel forms it with the group's gate
  assign gate = trip || follower || pulse_hold;

  ub_chan_ctrl u_dut (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .timing_i           (timing),
    .bank_i             (bank),
    .commit_i           (commit),
    .mode_change_i      (mode_change),
    .trip_i             (trip),
    .follower_i         (follower),
    .pulsed_i           (pulsed),
    .pulse_hold_i       (pulse_hold),
    .playing_i          (playing),
    .segment_i          (segment),
    .cav_iq_i           (cav_iq),
    .cav_iq_valid_i     (cav_iq_valid),
    .cav_polar_i        (cav_polar),
    .cav_polar_valid_i  (cav_polar_valid),
    .own_polar_i        (own_polar),
    .own_polar_valid_i  (own_polar_valid),
    .drive_polar_i      (drive_polar),
    .drive_polar_valid_i(drive_polar_valid),
    .sel_freq_i         (sel_freq),
    .sel_valid_i        (1'b1),  // the stimulus gives a valid estimate; the gate runs at the top level
    .drive_o            (drive),
    .drive_valid_o      (drive_valid),
    .amp_settled_o      (amp_settled),
    .ff_value_i         (ff_value),
    .ff_stop_i          (1'b0),
    .ff_error_o         (ff_error),
    .ff_error_valid_o   (ff_error_valid),
    .ff_clamp_o         (ff_clamp),
    .ff_clamp_valid_o   (ff_clamp_valid)
  );

  ub_upconv u_upconv (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .drive_i      (drive),
    .drive_valid_i(drive_valid),
    .mode_i       (bank.mode),
    .carrier_i    (carrier),
    .trip_i       (gate),
    .dac_o        (dac)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // STIMULUS
  // One line per slot: bank fields, trip clock offset (-1 none), trip release,
  // plant gain, plant rate, open loop flag, the open loop or disturbance value,
  // the plant's turn per frame (radians), SEL_FREQ, constant or new in every clock,
  // the feedforward table value with its random spread per frame (-1 for any value),
  // the follower role, the own cavity as a gain and turn (radians) of the sum, pulsed
  // operation, the loop frames of the slot in which a segment plays (bit f for the
  // frame of clocks 16j + 4f + 1 to 16j + 4f + 4) and the segment's targets and steps
  typedef struct {
    int  mode;
    int  sp_amp;
    int  sp_phase;
    int  ramp_amp_step;
    int  ramp_phase_step;
    int  kp_re;
    int  kp_im;
    int  ki_re;
    int  ki_im;
    int  ap_kp_amp;
    int  ap_kp_phase;
    int  ap_ki_amp;
    int  ap_ki_phase;
    int  int_limit;
    int  out_limit;
    int  sel_phase;
    int  sel_delay;
    int  sel_min_amp;
    int  trip_set;
    int  trip_clear;
    real gain_re;
    real gain_im;
    real rate;
    int  open_loop;
    int  value_re;
    int  value_im;
    real detune;
    int  sel_freq;
    int  freq_random;
    int  table_i;
    int  table_q;
    int  table_spread;
    int  follower;
    real own_gain;
    real own_turn;
    int  pulsed;
    int  play_mask;
    int  seg_amp;
    int  seg_phase;
    int  seg_amp_step;
    int  seg_phase_step;
  } slot_t;

  slot_t       slots     [MAX_SLOTS];
  int          num_slots;
  int          stim_fd;
  int          dump_fd;
  string       stim_file;
  string       dump_file;
  int unsigned seed;

  initial begin
    int fields;
    if (!$value$plusargs("stim=%s", stim_file)) begin
      $fatal(1, "no +stim= file given");
    end
    if (!$value$plusargs("dump=%s", dump_file)) begin
      $fatal(1, "no +dump= file given");
    end
    if (!$value$plusargs("carrier_seed=%d", seed)) begin
      seed = 1;
    end
    stim_fd = $fopen(stim_file, "r");
    if (stim_fd == 0) begin
      $fatal(1, "cannot open %s", stim_file);
    end
    num_slots = 0;
    while (!$feof(
      stim_fd
    )) begin
      slot_t s;
      fields = $fscanf(
        stim_fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %f %f %f %d %d %d %f %d %d %d %d %d %d %f %f %d %d %d %d %d %d\n",
        s.mode,
        s.sp_amp,
        s.sp_phase,
        s.ramp_amp_step,
        s.ramp_phase_step,
        s.kp_re,
        s.kp_im,
        s.ki_re,
        s.ki_im,
        s.ap_kp_amp,
        s.ap_kp_phase,
        s.ap_ki_amp,
        s.ap_ki_phase,
        s.int_limit,
        s.out_limit,
        s.sel_phase,
        s.sel_delay,
        s.sel_min_amp,
        s.trip_set,
        s.trip_clear,
        s.gain_re,
        s.gain_im,
        s.rate,
        s.open_loop,
        s.value_re,
        s.value_im,
        s.detune,
        s.sel_freq,
        s.freq_random,
        s.table_i,
        s.table_q,
        s.table_spread,
        s.follower,
        s.own_gain,
        s.own_turn,
        s.pulsed,
        s.play_mask,
        s.seg_amp,
        s.seg_phase,
        s.seg_amp_step,
        s.seg_phase_step
      );
      if (fields == 41) begin
        slots[num_slots] = s;
        num_slots++;
      end else if (fields > 0) begin
        $fatal(1, "stimulus line %0d has %0d fields", num_slots + 1, fields);
      end
    end
    $fclose(stim_fd);
    if (num_slots == 0) begin
      $fatal(1, "empty stimulus");
    end
    dump_fd = $fopen(dump_file, "w");
    if (dump_fd == 0) begin
      $fatal(1, "cannot open %s", dump_file);
    end
  end

  // BANK AND TRIP
  // The bank of slot j shows from clock 16j, with the commit strobe when it changed
  function automatic chan_bank_t to_bank(input slot_t s);
    chan_bank_t b;
    b                 = '0;
    b.mode            = loop_mode_e'(s.mode);
    b.sp_amp          = AMP_W'(s.sp_amp);
    b.sp_phase        = PHASE_W'(s.sp_phase);
    b.ramp_amp_step   = AMP_W'(s.ramp_amp_step);
    b.ramp_phase_step = PHASE_W'(s.ramp_phase_step);
    b.kp_re           = GAIN_W'(s.kp_re);
    b.kp_im           = GAIN_W'(s.kp_im);
    b.ki_re           = GAIN_W'(s.ki_re);
    b.ki_im           = GAIN_W'(s.ki_im);
    b.ap_kp_amp       = GAIN_W'(s.ap_kp_amp);
    b.ap_kp_phase     = GAIN_W'(s.ap_kp_phase);
    b.ap_ki_amp       = GAIN_W'(s.ap_ki_amp);
    b.ap_ki_phase     = GAIN_W'(s.ap_ki_phase);
    b.int_limit       = (IQ_W - 1)'(s.int_limit);
    b.out_limit       = (IQ_W - 1)'(s.out_limit);
    b.sel_phase       = PHASE_W'(s.sel_phase);
    b.sel_delay       = SEL_DELAY_W'(s.sel_delay);
    b.sel_min_amp     = AMP_W'(s.sel_min_amp);
    b.ff.enable       = 1'b1;
    return b;
  endfunction

  longint clock;
  int     slot_index;
  slot_t  current;

  // PULSE SEQUENCER
  // A segment plays for whole loop frames and its setpoint changes only where
  // a frame starts. A stopping cause (a trip or a mode-change strobe) ends the
  // pulse at the edge of its clock, and the pulse stays stopped until a frame
  // of its slots plays no segment.
  logic   stop_pending;
  logic   stopped;
  logic   hold_logged;
  logic   settled_logged;

  // CAVITY MODEL
  // The plant gives the sum y, and the own cavity is a gain and turn of it. With a
  // gain of 1 and no turn both come from one stream, as for a standalone channel.
  real    cav_re;
  real    cav_im;
  iq_t    cav_history  [8];
  iq_t    own_history  [8];
  logic   same_history [8];
  iq_t    drive_history[8];
  logic   same_stream;
  int unsigned same_checked;

  function automatic int sat18(input real value);
    int rounded;
    rounded = $rtoi(value >= 0.0 ? value + 0.5 : value - 0.5);
    if (rounded > 131071) return 131071;
    if (rounded < -131072) return -131072;
    return rounded;
  endfunction

  function automatic iq_t own_cavity(input iq_t y, input real gain, input real turn);
    iq_t own;
    own.i = IQ_W'(sat18(gain * ($cos(turn) * real'(y.i) - $sin(turn) * real'(y.q))));
    own.q = IQ_W'(sat18(gain * ($sin(turn) * real'(y.i) + $cos(turn) * real'(y.q))));
    return own;
  endfunction

  function automatic polar_t detect(input iq_t z);
    polar_t p;
    real    amp;
    real    angle;
    longint phase;
    amp = G * $sqrt(real'(z.i) * real'(z.i) + real'(z.q) * real'(z.q));
    angle = $atan2(real'(z.q), real'(z.i));
    phase = longint'($floor(angle * 262144.0 / TWO_PI + 0.5));
    p.amp = AMP_W'($rtoi(amp + 0.5));
    p.phase = PHASE_W'(phase & 64'h3FFFF);
    return p;
  endfunction

  // UPCONVERTER REFERENCE
  iq_t          up_held;
  iq_t          up_drive         [5];
  sincos_pair_t up_carrier       [5];
  logic         up_trip          [5];
  int unsigned  dac_checked;
  int unsigned  dac_zero_checked;
  int unsigned  failures;

  function automatic sample_t dac_formula(input iq_t d, input sincos_t c);
    longint sum;
    longint rounded;
    sum     = longint'(d.i) * longint'(c.cos) - longint'(d.q) * longint'(c.sin);
    rounded = (sum + 64'sd262144) >>> 19;
    if (rounded > 32767) return 16'sd32767;
    if (rounded < -32768) return -16'sd32768;
    return sample_t'(rounded);
  endfunction

  // FEEDFORWARD TABLE VALUE
  function automatic logic signed [FF_W-1:0] table_part(input int centre, input int spread);
    longint offset;
    if (spread < 0) begin
      return FF_W'($urandom());
    end
    offset = (spread == 0) ? 0 : longint'($urandom_range(2 * spread)) - longint'(spread);
    return FF_W'(longint'(centre) + offset);
  endfunction

  function automatic sincos_t random_trig();
    sincos_t t;
    real     angle;
    angle = TWO_PI * real'($urandom() % 1048576) / 1048576.0;
    t.cos = TRIG_W'($rtoi($floor(131071.0 * $cos(angle) + 0.5)));
    t.sin = TRIG_W'($rtoi($floor(131071.0 * $sin(angle) + 0.5)));
    return t;
  endfunction

  // MAIN LOOP
  initial begin
    rst_n             = 1'b0;
    bank              = '0;
    commit            = 1'b0;
    trip              = 1'b0;
    follower          = 1'b0;
    pulsed            = 1'b0;
    playing           = 1'b0;
    segment           = '0;
    stop_pending      = 1'b0;
    stopped           = 1'b0;
    hold_logged       = 1'b0;
    settled_logged    = 1'b0;
    cav_iq            = '0;
    cav_iq_valid      = 1'b0;
    cav_polar         = '0;
    cav_polar_valid   = 1'b0;
    own_polar         = '0;
    own_polar_valid   = 1'b0;
    same_stream       = 1'b0;
    same_checked      = 0;
    drive_polar       = '0;
    drive_polar_valid = 1'b0;
    sel_freq          = '0;
    ff_value          = '0;
    carrier           = '0;
    cav_re            = 0.0;
    cav_im            = 0.0;
    up_held           = '0;
    dac_checked       = 0;
    dac_zero_checked  = 0;
    failures          = 0;
    for (int k = 0; k < 8; k++) begin
      cav_history[k]   = '0;
      own_history[k]   = '0;
      same_history[k]  = 1'b0;
      drive_history[k] = '0;
    end
    for (int k = 0; k < 5; k++) begin
      up_drive[k]   = '0;
      up_carrier[k] = '0;
      up_trip[k]    = 1'b0;
    end
    #1;
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    for (clock = 0; clock < longint'(num_slots) * SLOT_CLOCKS; clock++) begin
      int frame_offset;
      int frame;

      // Inputs of clock `clock`, driven just after the previous edge
      slot_index = int'(clock / SLOT_CLOCKS);
      current    = slots[slot_index];
      if (clock % SLOT_CLOCKS == 0) begin
        chan_bank_t next;
        next   = to_bank(current);
        commit = (next != bank) || (clock == 0);
        bank   = next;
        if (commit) begin
          $fdisplay(dump_fd,
                    "B %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
                    clock, current.mode, current.sp_amp, current.sp_phase, current.ramp_amp_step,
                    current.ramp_phase_step, current.kp_re, current.kp_im, current.ki_re,
                    current.ki_im, current.ap_kp_amp, current.ap_kp_phase, current.ap_ki_amp,
                    current.ap_ki_phase, current.int_limit, current.out_limit, current.sel_phase,
                    current.sel_delay, current.sel_min_amp);
        end
      end else begin
        commit = 1'b0;
      end
      // SEL_FREQ, logged whenever it changes
      begin
        logic signed [SEL_FREQ_W-1:0] freq;
        freq = (current.freq_random != 0) ? $urandom() : SEL_FREQ_W'(current.sel_freq);
        if (freq != sel_freq || clock == 0) begin
          $fdisplay(dump_fd, "F %0d %0d", clock, int'(freq));
        end
        sel_freq = freq;
      end
      if (current.trip_set >= 0 && clock % SLOT_CLOCKS == current.trip_set && !trip) begin
        trip = 1'b1;
        $fdisplay(dump_fd, "T %0d 1", clock);
      end
      if (current.trip_clear >= 0 && clock % SLOT_CLOCKS == current.trip_clear && trip) begin
        trip = 1'b0;
        $fdisplay(dump_fd, "T %0d 0", clock);
      end
      // The role changes where a bank lands
      if (clock % SLOT_CLOCKS == 0 && follower != (current.follower != 0)) begin
        follower = current.follower != 0;
        $fdisplay(dump_fd, "W %0d %0d", clock, follower);
      end
      // So does pulsed operation, and a segment plays in whole loop frames
      if (clock % SLOT_CLOCKS == 0 && pulsed != (current.pulsed != 0)) begin
        pulsed = current.pulsed != 0;
        $fdisplay(dump_fd, "N %0d %0d", clock, pulsed);
      end
      if (stop_pending) begin
        playing      = 1'b0;
        stopped      = 1'b1;
        stop_pending = 1'b0;
      end
      if (clock % FRAME_CLOCKS == 1) begin
        logic plays;
        plays = pulsed && !follower && current.play_mask[(clock%SLOT_CLOCKS)/FRAME_CLOCKS];
        if (!plays) begin
          stopped = 1'b0;
        end
        playing = plays && !stopped;
        segment = '0;
        if (playing) begin
          segment.target.amp   = AMP_W'(current.seg_amp);
          segment.target.phase = PHASE_W'(current.seg_phase);
          segment.amp_step     = AMP_W'(current.seg_amp_step);
          segment.phase_step   = PHASE_W'(current.seg_phase_step);
        end
        $fdisplay(dump_fd, "U %0d %0d %0d %0d %0d %0d", clock, playing, segment.target.amp,
                  segment.target.phase, segment.amp_step, segment.phase_step);
      end

      // Sum of frame m in clock 4m + 20, from the drive held in that clock
      frame_offset = int'(clock % FRAME_CLOCKS);
      cav_iq_valid = 1'b0;
      cav_polar_valid = 1'b0;
      own_polar_valid = 1'b0;
      drive_polar_valid = 1'b0;
      if (clock >= CAV_IQ_OFFSET && frame_offset == CAV_IQ_OFFSET % FRAME_CLOCKS) begin
        frame = int'((clock - CAV_IQ_OFFSET) / FRAME_CLOCKS);
        if (current.open_loop != 0) begin
          cav_re = real'(current.value_re);
          cav_im = real'(current.value_im);
        end else begin
          real target_re;
          real target_im;
          target_re = current.gain_re * real'(drive.iq.i) - current.gain_im * real'(drive.iq.q)
                    + real'(current.value_re);
          target_im = current.gain_re * real'(drive.iq.q) + current.gain_im * real'(drive.iq.i)
                    + real'(current.value_im);
          cav_re = cav_re + current.rate * (target_re - cav_re);
          cav_im = cav_im + current.rate * (target_im - cav_im);
          if (current.detune != 0.0) begin
            real turned_re;
            turned_re = cav_re * $cos(current.detune) - cav_im * $sin(current.detune);
            cav_im    = cav_re * $sin(current.detune) + cav_im * $cos(current.detune);
            cav_re    = turned_re;
          end
        end
        cav_iq.i = IQ_W'(sat18(cav_re));
        cav_iq.q = IQ_W'(sat18(cav_im));
        cav_iq_valid = 1'b1;
        cav_history[frame%8] = cav_iq;
        own_history[frame%8] = own_cavity(cav_iq, current.own_gain, current.own_turn);
        same_history[frame%8] = (current.own_gain == 1.0) && (current.own_turn == 0.0);
      end
      if (clock >= OWN_POLAR_OFFSET && frame_offset == OWN_POLAR_OFFSET % FRAME_CLOCKS) begin
        frame = int'((clock - OWN_POLAR_OFFSET) / FRAME_CLOCKS);
        own_polar = detect(own_history[frame%8]);
        own_polar_valid = 1'b1;
      end
      if (clock >= CAV_POLAR_OFFSET && frame_offset == CAV_POLAR_OFFSET % FRAME_CLOCKS) begin
        frame = int'((clock - CAV_POLAR_OFFSET) / FRAME_CLOCKS);
        cav_polar = detect(cav_history[frame%8]);
        cav_polar_valid = 1'b1;
        same_stream = same_history[frame%8];
      end
      if (clock >= DRIVE_SAMPLE_OFFSET && frame_offset == DRIVE_SAMPLE_OFFSET % FRAME_CLOCKS) begin
        frame = int'((clock - DRIVE_SAMPLE_OFFSET) / FRAME_CLOCKS);
        drive_history[frame%8] = drive.iq;
      end
      if (clock >= DRIVE_POLAR_OFFSET && frame_offset == DRIVE_POLAR_OFFSET % FRAME_CLOCKS) begin
        frame = int'((clock - DRIVE_POLAR_OFFSET) / FRAME_CLOCKS);
        drive_polar = detect(drive_history[frame%8]);
        drive_polar_valid = 1'b1;
      end
      // The table value changes at the edge that ends frame phase 2
      if (clock >= TABLE_OFFSET && frame_offset == TABLE_OFFSET % FRAME_CLOCKS) begin
        ff_value.i = table_part(current.table_i, current.table_spread);
        ff_value.q = table_part(current.table_q, current.table_spread);
        $fdisplay(dump_fd, "X %0d %0d %0d", clock - (TABLE_OFFSET - CAV_IQ_OFFSET), int'(ff_value.i),
                  int'(ff_value.q));
      end
      carrier.s0 = random_trig();
      carrier.s1 = random_trig();

      // Settle and log what the design shows in this clock
      // Signed struct fields are cast to int for display. Verilator 5.052 hands such a field
      // to $display with the fields above it still attached, and prints a wrong number.
      #1;
      if (pulse_hold != hold_logged || clock == 0) begin
        $fdisplay(dump_fd, "H %0d %0d", clock, pulse_hold);
        hold_logged = pulse_hold;
      end
      if (amp_settled != settled_logged || clock == 0) begin
        $fdisplay(dump_fd, "G %0d %0d", clock, amp_settled);
        settled_logged = amp_settled;
      end
      if (playing && (trip || mode_change)) begin
        stop_pending = 1'b1;
        $fdisplay(dump_fd, "S %0d %0d", clock, trip);
      end
      if (cav_iq_valid) begin
        $fdisplay(dump_fd, "Z %0d %0d %0d %0d %0d %0d", clock, int'(cav_iq.i), int'(cav_iq.q),
                  int'(u_dut.setpoint_iq_q.i), int'(u_dut.setpoint_iq_q.q), bank.mode);
      end
      if (cav_polar_valid) begin
        $fdisplay(dump_fd, "P %0d %0d %0d %0d %0d %0d", clock, cav_polar.amp, cav_polar.phase,
                  u_dut.ramp.amp, u_dut.ramp.phase, bank.mode);
      end
      if (own_polar_valid) begin
        $fdisplay(dump_fd, "O %0d %0d %0d", clock, own_polar.amp, own_polar.phase);
      end
      if (drive_polar_valid) begin
        $fdisplay(dump_fd, "Q %0d %0d %0d", clock, drive_polar.amp, drive_polar.phase);
      end
      if (drive_valid) begin
        $fdisplay(dump_fd, "D %0d %0d %0d %0d", clock, drive.mode, int'(drive.iq.i),
                  int'(drive.iq.q));
      end
      if (ff_error_valid) begin
        $fdisplay(dump_fd, "E %0d %0d %0d", clock, int'(ff_error.i), int'(ff_error.q));
      end
      if (ff_clamp_valid) begin
        $fdisplay(dump_fd, "C %0d %0d %0d %0d %0d", clock, ff_clamp.i_high, ff_clamp.i_low,
                  ff_clamp.q_high, ff_clamp.q_low);
      end
      if (u_dut.ap_drive_valid) begin
        $fdisplay(dump_fd, "A %0d %0d %0d %0d", clock, u_dut.ap_drive.amp, u_dut.ap_drive.phase,
                  u_dut.ap_drive_sel);
      end
      if (u_dut.ramp_update) begin
        $fdisplay(dump_fd, "R %0d %0d %0d", clock, u_dut.ramp.amp, u_dut.ramp.phase);
      end
      // Integrators in every clock, because the two I/Q components update two clocks apart
      $fdisplay(dump_fd, "I %0d %0d %0d %0d %0d", clock, u_dut.u_ctrl_iq.integrator_q[0],
                u_dut.u_ctrl_iq.integrator_q[1], u_dut.u_ctrl_ap.amp_integrator_q,
                u_dut.u_ctrl_ap.phase_integrator_q);

      // Upconverter: drive and carrier of clock t reach the DAC at edge t + 4
      for (int k = 4; k > 0; k--) begin
        up_drive[k]   = up_drive[k-1];
        up_carrier[k] = up_carrier[k-1];
        up_trip[k]    = up_trip[k-1];
      end
      if (drive_valid && drive.mode == bank.mode) begin
        up_drive[0] = drive.iq;
      end else begin
        up_drive[0] = up_held;
      end
      up_held = gate ? '0 : up_drive[0];
      // The gate drops every drive still on its way to the DAC
      if (gate) begin
        for (int k = 0; k < 5; k++) begin
          up_drive[k] = '0;
        end
      end
      up_carrier[0] = carrier;
      up_trip[0]    = gate;

      @(posedge clk);
      #1;
      $fdisplay(dump_fd, "V %0d %0d %0d", clock, int'(dac.s0), int'(dac.s1));
      if (up_trip[0]) begin
        dac_zero_checked++;
        if (dac != '0) begin
          failures++;
          $error("clock %0d: DAC %0d %0d is not zero after a gated clock", clock, int'(dac.s0),
                 int'(dac.s1));
        end
      end else if (clock >= 4) begin
        sample_t expect0;
        sample_t expect1;
        expect0 = dac_formula(up_drive[4], up_carrier[4].s0);
        expect1 = dac_formula(up_drive[4], up_carrier[4].s1);
        dac_checked++;
        if (dac.s0 !== expect0 || dac.s1 !== expect1) begin
          failures++;
          if (failures < 10) begin
            $error("clock %0d: DAC %0d %0d, expected %0d %0d", clock, int'(dac.s0), int'(dac.s1),
                   expect0, expect1);
          end
        end
      end
    end

    $fclose(dump_fd);
    $display("upconverter: %0d DAC words against the formula, %0d zero after the gate",
             dac_checked, dac_zero_checked);
    $display("own cavity copies compared with the sum: %0d", same_checked);
    if (dac_checked == 0 || dac_zero_checked == 0) begin
      $fatal(1, "upconverter checks did not run");
    end
    if (same_checked == 0) begin
      $fatal(1, "no frame had the own cavity and the sum from one stream");
    end
    if (failures != 0) begin
      $fatal(1, "%0d upconverter mismatches", failures);
    end
    $display("TEST PASSED");
    $finish;
  end

  // OWN CAVITY COPY
  // From one stream, the copy the controller holds equals the sum's detector output
  a_own_copy_is_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
    cav_polar_valid && same_stream |-> u_dut.own_polar_q == cav_polar);

  always @(posedge clk) begin
    if (rst_n && cav_polar_valid && same_stream) begin
      same_checked++;
    end
  end

  // WATCHDOG
  longint watchdog;

  initial begin
    watchdog = 0;
    forever begin
      @(posedge clk);
      watchdog++;
      if (watchdog > longint'(MAX_SLOTS) * SLOT_CLOCKS + 100) begin
        $fatal(1, "watchdog expired");
      end
    end
  end

endmodule
