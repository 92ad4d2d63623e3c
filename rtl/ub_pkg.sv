// Widths, data types and bank layouts shared by every unit
package ub_pkg;

  // BUILD LIMITS
  localparam int unsigned MAX_CHANNELS = 6;
  localparam int unsigned MAX_INPUTS = 2 * MAX_CHANNELS + 1;

  // WIDTHS
  localparam int unsigned SAMPLE_W = 16;  // converter word
  localparam int unsigned IQ_W = 18;  // baseband and drive components
  localparam int unsigned AMP_W = 18;  // detector amplitude
  localparam int unsigned PHASE_W = 18;  // detector phase, full turn is 2^18
  localparam int unsigned TRIG_W = 18;  // sine and cosine
  localparam int unsigned TRIG_PHASE_W = 20;  // phase bits looked up by ub_sincos
  localparam int unsigned ACC_W = 48;  // phase accumulators and frequency word
  localparam int unsigned RATIO_W = 5;  // p, q and alignment
  localparam int unsigned TAP_W = 18;  // compensator coefficient component
  localparam int unsigned GAIN_W = 16;  // loop gain coefficient
  localparam int unsigned NUM_TAPS = 3;
  localparam int unsigned NUM_WRAP_COUNTERS = 30;  // W mod q for q = 2..31
  localparam int unsigned WRAP_W = 5;
  localparam int unsigned CAPTURE_DEPTH = 4096;
  localparam int unsigned CAPTURE_ADDR_W = 12;
  localparam int unsigned SEL_FREQ_W = 32;  // frequency estimate, 2^-32 turn per frame
  localparam int unsigned SEL_DELAY_W = 16;  // loop delay, 2^-8 frame
  localparam int unsigned SEL_AVG_W = 4;  // window length exponent
  localparam int unsigned FF_ENTRIES = 1024;  // entries of one table half
  localparam int unsigned FF_ENTRY_W = 10;
  localparam int unsigned FF_ADDR_W = FF_ENTRY_W + 1;  // half and entry
  localparam int unsigned FF_W = 32;  // table component
  localparam int unsigned FF_FRAC_W = 14;  // table LSB is 2^-14 drive LSB
  localparam int unsigned FF_ERROR_W = IQ_W + 1;  // loop error component
  localparam int unsigned FF_GAIN_FRAC_W = 12;
  localparam int unsigned FF_LOG2_W = 3;
  localparam int unsigned FF_LENGTH_W = 11;
  localparam int unsigned FF_DELAY_W = 16;
  localparam int unsigned FF_ADVANCE_W = 6;
  localparam int unsigned FF_LEAK_W = 4;
  localparam int unsigned FF_COUNT_W = 16;
  localparam int unsigned CHAN_INDEX_W = 3;  // a channel of the large build
  localparam int unsigned VS_SHIFT_W = 2;  // vector-sum shift, 0 to 3
  localparam int unsigned VS_SUM_W = IQ_W + 3;  // full-width sum of six members
  localparam int unsigned PULSE_SEGMENTS = 64;  // segments of one table half
  localparam int unsigned PULSE_SEGMENT_W = 6;
  localparam int unsigned PULSE_RAM_DEPTH = 4 * PULSE_SEGMENTS;  // two halves of two words
  localparam int unsigned PULSE_ADDR_W = PULSE_SEGMENT_W + 2;  // half, segment and word
  localparam int unsigned PULSE_RAM_W = 64;
  localparam int unsigned PULSE_DURATION_W = 20;  // frames, 0 only from the clear
  localparam int unsigned PULSE_DURATION_LOW_W = 14;  // in host word 0
  localparam int unsigned PULSE_DURATION_HIGH_W = PULSE_DURATION_W - PULSE_DURATION_LOW_W;
  localparam int unsigned PULSE_DELAY_W = 16;
  localparam int unsigned PULSE_COUNT_W = 32;

  // TIMING
  localparam int unsigned FRAME_CLOCKS = 4;
  localparam int unsigned SLOT_CLOCKS = 16;
  localparam int unsigned FRONTEND_DEPTH = 4;  // edges from the ADC register to the trimmed word
  // The carrier pair presented in clock t belongs to the ADC word registered at edge t - CARRIER_LEAD
  localparam int unsigned CARRIER_LEAD = FRONTEND_DEPTH + 1;
  localparam int unsigned UPCONV_DEPTH = 4;  // edges from carrier and drive to the DAC register input
  localparam int unsigned SINCOS_LATENCY = 3;
  localparam int unsigned CORDIC_LATENCY = 15;
  // Clocks between the mixer's use of a carrier value and the DAC word that uses the same value
  localparam int unsigned TX_PHASE_LAG = CARRIER_LEAD + UPCONV_DEPTH;
  localparam int unsigned LATENCY_IQ_LIMIT = 32;
  localparam int unsigned LATENCY_AP_LIMIT = 64;
  localparam int unsigned TRIP_LATENCY_LIMIT = 4;
  localparam int unsigned FF_TAIL_FRAMES = 8;  // learning completes inside the tail
  localparam int unsigned FF_CLEAR_FRAMES = 683;  // three words per frame over both halves
  localparam int unsigned FF_WINDOW_WAITS = 6;
  localparam int unsigned FF_MAX_LEAK = 14;
  // The vector-sum stage between the DDC and the loop, and the loop frame one clock behind
  localparam int unsigned VSUM_DEPTH = 1;
  localparam int unsigned LOOP_FRAME_LAG = 1;
  localparam int unsigned PULSE_WINDOW_WAITS = 5;
  localparam int unsigned PULSE_CLEAR_FRAMES = PULSE_RAM_DEPTH / 2;  // two words per frame
  localparam int unsigned PULSE_FIXED_FRAMES = 1;  // swap and first read, before the delay
  // Clocks from the first clock of a sequencer frame to the detector outputs it lines up with
  localparam int unsigned PULSE_COLLAPSE_LAG = 33;
  localparam int unsigned PULSE_TUNER_LAG = 35;

  // CONVERTER DATA
  typedef logic signed [SAMPLE_W-1:0] sample_t;

  typedef struct packed {
    sample_t s1;  // newer
    sample_t s0;  // older
  } sample_pair_t;

  typedef struct packed {
    logic s1;
    logic s0;
  } flag_pair_t;

  // BASEBAND DATA
  typedef struct packed {
    logic signed [IQ_W-1:0] q;
    logic signed [IQ_W-1:0] i;
  } iq_t;

  typedef struct packed {
    logic [PHASE_W-1:0] phase;
    logic [AMP_W-1:0]   amp;
  } polar_t;

  typedef struct packed {
    logic signed [TRIG_W-1:0] sin;
    logic signed [TRIG_W-1:0] cos;
  } sincos_t;

  typedef struct packed {
    sincos_t s1;
    sincos_t s0;
  } sincos_pair_t;

  typedef enum logic [1:0] {
    MODE_IQ       = 2'd0,
    MODE_AP       = 2'd1,
    MODE_SEL      = 2'd2,  // self-excited
    MODE_RESERVED = 2'd3   // refused by the register file
  } loop_mode_e;

  typedef struct packed {
    loop_mode_e mode;
    iq_t        iq;
  } drive_t;

  typedef struct packed {
    logic signed [TAP_W-1:0] im;
    logic signed [TAP_W-1:0] re;
  } tap_t;

  typedef tap_t [NUM_TAPS-1:0] taps_t;  // index 0 weights the newest frame

  // Detector streams of one channel, in the order they enter the CORDIC
  typedef enum logic [1:0] {
    STREAM_CAVITY  = 2'd0,
    STREAM_FORWARD = 2'd1,
    STREAM_DRIVE   = 2'd2,
    STREAM_SUM     = 2'd3   // vector-sum output
  } stream_e;

  typedef enum logic [1:0] {
    CAPTURE_CAVITY  = 2'd0,
    CAPTURE_FORWARD = 2'd1,
    CAPTURE_DRIVE   = 2'd2,
    CAPTURE_SUM     = 2'd3
  } capture_source_e;

  // VECTOR SUM
  typedef enum logic [1:0] {
    VS_STANDALONE = 2'd0,
    VS_LEADER     = 2'd1,
    VS_FOLLOWER   = 2'd2,
    VS_INVALID    = 2'd3   // names a follower, runs standalone
  } vs_role_e;

  // Top phase bits of both samples of one clock, as ub_sincos takes them
  typedef struct packed {
    logic [TRIG_PHASE_W-1:0] odd;
    logic [TRIG_PHASE_W-1:0] even;
  } carrier_phase_t;

  typedef enum logic [1:0] {
    CAPTURE_RUN    = 2'd0,  // writing, waiting for a trigger
    CAPTURE_COUNT  = 2'd1,  // writing the words after a trigger
    CAPTURE_FROZEN = 2'd2
  } capture_state_e;

  // FRAME AND SLOT TIMER
  typedef struct packed {
    logic [63:0] timestamp;    // clocks since reset release
    logic [3:0]  slot_phase;   // timestamp mod 16
    logic [1:0]  frame_phase;  // timestamp mod 4
    logic        frame_last;   // frame_phase == 3
    logic        slot_last;    // slot_phase == 15, the boundary follows this clock
  } timing_t;

  // CONTROL BANK
  typedef struct packed {
    logic [15:0]        gain;    // unsigned, 1.0 is 0x8000
    logic signed [15:0] offset;  // subtracted before the gain
  } fe_trim_t;

  typedef struct packed {
    logic                         pll_enable;
    logic signed [GAIN_W-1:0]     pll_kp;              // 2^8 frequency LSB per detector LSB
    logic signed [GAIN_W-1:0]     pll_ki;              // 1 frequency LSB per detector LSB per frame
    logic [31:0]                  pll_corr_limit;      // 2^8 frequency LSB
    logic [17:0]                  pll_lock_threshold;  // detector LSB
    logic [31:0]                  mon_low;             // squared amplitude / 2^4
    logic [31:0]                  mon_high;
    logic [15:0]                  mon_debounce;        // frames above mon_high before return
    logic [2:0]                   hold_history;        // slots back for the hold-entry restore
    logic [15:0]                  hold_qualify;        // frames of small error before a set is saved
    taps_t                        ref_taps;
    fe_trim_t [MAX_INPUTS-1:0]    fe_trim;
  } ctrl_bank_t;

  // SYNTHESIZER BANK
  typedef struct packed {
    logic [ACC_W-1:0]   freq;          // nominal frequency word per sample
    logic [31:0]        rot_step;      // 2^16 base-phase LSB
    logic signed [15:0] rot_count;     // signed number of steps
    logic [15:0]        rot_interval;  // slots per step, 0 acts as 1
    logic               rot_start;     // self-clearing move start
  } synth_bank_t;

  // FEEDFORWARD
  typedef struct packed {
    logic                     enable;
    logic                     learn;
    logic                     smooth;
    logic [FF_LOG2_W-1:0]     entry_log2;  // 2^n frames per entry
    logic [FF_LENGTH_W-1:0]   length;      // entries played, 1 to 1024
    logic [FF_DELAY_W-1:0]    delay;       // frames before entry 0
    logic [FF_ADVANCE_W-1:0]  advance;     // entries
    logic signed [GAIN_W-1:0] gain_re;     // 2^-12
    logic signed [GAIN_W-1:0] gain_im;
    logic [FF_LEAK_W-1:0]     leak;        // 0 is no leak
    logic [IQ_W-2:0]          limit;       // drive LSB
    logic [IQ_W-1:0]          err_limit;   // error LSB, 0 is no limit
  } ff_bank_t;

  typedef struct packed {
    logic signed [FF_W-1:0] q;
    logic signed [FF_W-1:0] i;
  } ff_value_t;

  typedef struct packed {
    logic signed [FF_ERROR_W-1:0] q;
    logic signed [FF_ERROR_W-1:0] i;
  } ff_error_t;

  // Output clamp of one drive, per component and direction
  typedef struct packed {
    logic q_low;
    logic q_high;
    logic i_low;
    logic i_high;
  } ff_clamp_t;

  typedef enum logic [2:0] {
    FF_IDLE    = 3'd0,
    FF_DELAY   = 3'd1,
    FF_PLAY    = 3'd2,
    FF_OBSERVE = 3'd3,
    FF_TAIL    = 3'd4
  } ff_state_e;

  // FF_CAUSE bits, bit 0 last
  typedef struct packed {
    logic pulse;  // the RF pulse ended or stopped while the feedforward pulse ran
    logic ratio;
    logic disabled;
    logic clear;
    logic err_limit;
    logic hold;
    logic mode;
    logic trip;
  } ff_cause_t;

  typedef struct packed {
    ff_state_e              state;
    logic                   active_half;
    logic                   pending;
    logic                   busy;
    logic [FF_COUNT_W-1:0]  pulses;
    logic [FF_COUNT_W-1:0]  learned;
    ff_cause_t              cause;
  } ff_status_t;

  typedef struct packed {
    logic refused;
    logic dropped;
    logic learned;
  } ff_events_t;

  // Table window access, req high in the first clock of the access phase
  typedef struct packed {
    logic                  req;
    logic                  write;
    logic [FF_ENTRY_W-1:0] entry;
    logic                  q_word;
    logic [31:0]           wdata;
  } ff_access_t;

  // PULSED OPERATION
  typedef struct packed {
    logic                     enable;
    logic                     capture;  // the capture counts from segment 0
    logic [PULSE_DELAY_W-1:0] delay;    // frames from the fixed frame to segment 0
  } pulse_bank_t;

  typedef enum logic [1:0] {
    PULSE_IDLE    = 2'd0,
    PULSE_DELAY   = 2'd1,  // from the accepting clock to segment 0
    PULSE_SEGMENT = 2'd2
  } pulse_state_e;

  // One segment as the sequencer uses it
  typedef struct packed {
    logic                        last;
    logic                        tuner;
    logic                        collapse;
    logic [PULSE_DURATION_W-1:0] duration;    // frames
    logic [PHASE_W-1:0]          phase_step;  // per frame, 0 follows at once
    logic [AMP_W-1:0]            amp_step;
    polar_t                      target;
  } pulse_segment_t;

  // The two RAM words of a segment, word 0 holding host words 1 and 0, word 1 host words 3 and 2
  typedef struct packed {
    logic [4:0]                       unused_high;
    logic                             last;
    logic                             tuner;
    logic                             collapse;
    logic [PULSE_DURATION_HIGH_W-1:0] duration_high;
    logic [PHASE_W-1:0]               phase;
    logic [PULSE_DURATION_LOW_W-1:0]  duration_low;
    logic [AMP_W-1:0]                 amp;
  } pulse_word0_t;

  typedef struct packed {
    logic [31-PHASE_W:0] unused_high;
    logic [PHASE_W-1:0]  phase_step;
    logic [31-AMP_W:0]   unused_low;
    logic [AMP_W-1:0]    amp_step;
  } pulse_word1_t;

  // Targets and steps of the playing segment, for the controller's ramp
  typedef struct packed {
    logic [PHASE_W-1:0] phase_step;
    logic [AMP_W-1:0]   amp_step;
    polar_t             target;
  } pulse_setpoint_t;

  // Pulse state of a channel, handed by ub_vsum from a leader to its followers
  typedef struct packed {
    logic pulsed;    // the channel is in pulsed operation
    logic playing;   // a segment plays
    logic collapse;  // flags of the playing segment
    logic tuner;
    logic capture;   // first clock of segment 0 of a pulse that took the capture option
  } pulse_flags_t;

  typedef struct packed {
    pulse_state_e               state;
    logic [PULSE_SEGMENT_W-1:0] segment;
    logic                       active_half;
    logic                       valid;
    logic                       pending;  // swap
    logic                       busy;     // clear after reset
    logic [PULSE_COUNT_W-1:0]   count;    // accepted triggers
  } pulse_status_t;

  typedef struct packed {
    logic refused;
    logic stopped;
    logic ended;
  } pulse_events_t;

  // Table window access, req high in the first clock of the access phase
  typedef struct packed {
    logic                       req;
    logic                       write;
    logic                       half;
    logic [PULSE_SEGMENT_W-1:0] segment;
    logic [1:0]                 word;
    logic [31:0]                wdata;
  } pulse_access_t;

  // CHANNEL BANK
  typedef struct packed {
    logic [RATIO_W-1:0] align;
    logic [RATIO_W-1:0] q;
    logic [RATIO_W-1:0] p;
  } ratio_t;

  typedef struct packed {
    loop_mode_e               mode;
    logic [AMP_W-1:0]         sp_amp;
    logic [PHASE_W-1:0]       sp_phase;
    logic [AMP_W-1:0]         ramp_amp_step;    // per frame
    logic [PHASE_W-1:0]       ramp_phase_step;  // per frame
    logic signed [GAIN_W-1:0] kp_re;            // 2^-10
    logic signed [GAIN_W-1:0] kp_im;
    logic signed [GAIN_W-1:0] ki_re;            // 2^-16 per frame
    logic signed [GAIN_W-1:0] ki_im;
    logic signed [GAIN_W-1:0] ap_kp_amp;        // 2^-10
    logic signed [GAIN_W-1:0] ap_kp_phase;
    logic signed [GAIN_W-1:0] ap_ki_amp;        // 2^-16 per frame
    logic signed [GAIN_W-1:0] ap_ki_phase;
    logic [IQ_W-2:0]          int_limit;        // drive LSB
    logic [IQ_W-2:0]          out_limit;
    ratio_t                   ratio;
    taps_t                    cav_taps;
    taps_t                    fwd_taps;
    logic [AMP_W-1:0]         collapse_threshold;
    logic [15:0]              collapse_frames;
    logic [AMP_W-1:0]         fwd_threshold;
    logic [15:0]              fwd_frames;
    logic                     tuner_enable;
    logic [3:0]               tuner_avg_log2;
    logic [PHASE_W-1:0]       tuner_setpoint;
    logic [PHASE_W-1:0]       tuner_deadband;
    logic [15:0]              tuner_pulse_width;  // clocks
    logic [15:0]              tuner_interval;     // clocks
    logic [AMP_W-1:0]         tuner_min_amp;
    capture_source_e          capture_source;
    logic [3:0]               capture_decim_log2;
    logic [CAPTURE_ADDR_W-1:0] capture_post_count;
    logic [PHASE_W-1:0]       sel_phase;           // loop-phase offset
    logic [SEL_DELAY_W-1:0]   sel_delay;           // 2^-8 frame
    logic [AMP_W-1:0]         sel_min_amp;
    logic [SEL_AVG_W-1:0]     sel_avg_log2;
    logic [SEL_FREQ_W-1:0]    sel_window;          // unsigned, SEL_FREQ units
    logic [SEL_FREQ_W-1:0]    sel_tuner_deadband;  // unsigned, SEL_FREQ units
    ff_bank_t                 ff;
    logic [CHAN_INDEX_W-1:0]  vs_leader;           // reset to the channel's index
    logic [VS_SHIFT_W-1:0]    vs_shift;
    pulse_bank_t              pulse;
  } chan_bank_t;

  // STATUS FROM UNITS
  typedef struct packed {
    logic               locked;
    logic               hold;
    logic               ref_present;
    logic [ACC_W-1:0]   freq_applied;
    logic signed [17:0] detector;
    logic [31:0]        ref_power;
  } pll_status_t;

  typedef struct packed {
    logic        unlock;      // locked fell
    logic        ref_loss;
    logic        ref_return;
    logic        rot_done;
    logic        rot_refused;
  } pll_events_t;

  typedef struct packed {
    logic        busy;
    logic [15:0] remaining;
  } rot_status_t;

  typedef enum logic [3:0] {
    CAUSE_NONE      = 4'b0000,
    CAUSE_INTERLOCK = 4'b0001,
    CAUSE_COLLAPSE  = 4'b0010,
    CAUSE_FORWARD   = 4'b0100,
    CAUSE_GROUP     = 4'b1000
  } trip_cause_e;

  typedef struct packed {
    polar_t                    cavity;
    polar_t                    forward;
    iq_t                       drive;
    logic                      tripped;
    logic                      established;
    trip_cause_e               first_cause;
    logic [3:0]                causes;
    logic [63:0]               trip_time;
    logic                      capture_frozen;
    logic [CAPTURE_ADDR_W-1:0] capture_pointer;
    logic signed [31:0]        tuner_steps;
    logic                      tuner_moving;
    logic signed [SEL_FREQ_W-1:0] sel_freq;
    logic                      sel_valid;
    logic                      sel_in_window;
    ff_status_t                ff;
    polar_t                    vsum;      // latest detector output of the vector-sum output
    vs_role_e                  vs_role;
    pulse_status_t             pulse;
  } chan_status_t;

  typedef struct packed {
    logic trip;
    logic rearm_refused;
    logic ratio_refused;
    logic capture_frozen;
    logic tuner_limit;
    logic sel_in_window;  // rising edge
    ff_events_t ff;
    logic vs_overflow;    // vector-sum output saturated, not a follower
    logic group_trip;     // a trip started with the group source among its sources
    logic rearm_group;    // a re-arm refused because a follower is tripped
    pulse_events_t pulse;
    logic capture_replaced;  // a trip replaced the count or freeze of a pulse
  } chan_events_t;

  // Commands decoded from the action registers of one channel
  typedef struct packed {
    logic rearm;
    logic capture_trigger;
    logic capture_rearm;
    logic ff_clear;
    logic pulse_swap;
  } chan_cmd_t;

  // CAPTURE WINDOW ACCESS
  typedef struct packed {
    logic                      req;   // one clock
    logic [CAPTURE_ADDR_W-1:0] addr;
  } capture_read_t;

  // FREQUENCY ESTIMATE COMPARE
  // |value| <= bound is taken as one compare per sign, which keeps the negation
  // off the path. The negative side tests bound + value >= 0, so it also holds
  // for the most negative value against a bound of 2^31.
  function automatic logic magnitude_within(input logic signed [SEL_FREQ_W-1:0] value,
                                            input logic [SEL_FREQ_W-1:0] bound);
    logic [SEL_FREQ_W:0] bound_plus_value;
    logic                fits_positive;
    logic                fits_negative;

    bound_plus_value = {1'b0, bound} + {value[SEL_FREQ_W-1], value};
    fits_positive    = $unsigned(value) <= bound;
    fits_negative    = !bound_plus_value[SEL_FREQ_W];
    return value[SEL_FREQ_W-1] ? fits_negative : fits_positive;
  endfunction

endpackage
