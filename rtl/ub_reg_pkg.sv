// Register addresses, fields and reset values of the host interface
package ub_reg_pkg;

  localparam int unsigned ADDR_W = 18;
  localparam int unsigned DATA_W = 32;

  localparam logic [31:0] ID_VALUE = 32'h5542_4C52;
  localparam logic [15:0] REVISION = 16'h0005;

  // REGION BASES
  localparam logic [ADDR_W-1:0] GLOBAL_BASE = 18'h0_0000;
  localparam logic [ADDR_W-1:0] CTRL_BANK_BASE = 18'h0_1000;
  localparam logic [ADDR_W-1:0] SYNTH_BANK_BASE = 18'h0_2000;
  localparam logic [ADDR_W-1:0] CHAN_BASE = 18'h0_4000;
  localparam logic [ADDR_W-1:0] CHAN_STRIDE = 18'h0_0400;
  localparam logic [ADDR_W-1:0] CHAN_LOCAL_BASE = 18'h0_0100;  // non-bank part of a channel
  localparam logic [ADDR_W-1:0] CAPTURE_BASE = 18'h2_0000;
  localparam logic [ADDR_W-1:0] CAPTURE_STRIDE = 18'h0_4000;
  localparam int unsigned CAPTURE_WAIT_STATES = 2;
  localparam logic [ADDR_W-1:0] FF_TABLE_BASE = 18'h1_0000;
  localparam logic [ADDR_W-1:0] FF_TABLE_STRIDE = 18'h0_2000;
  localparam logic [ADDR_W-1:0] FF_TABLE_ENTRY_STRIDE = 18'h0_0008;  // I word, then Q word
  localparam int unsigned FF_TABLE_WAIT_STATES = ub_pkg::FF_WINDOW_WAITS;
  localparam logic [ADDR_W-1:0] PULSE_TABLE_BASE = 18'h1_C000;
  localparam logic [ADDR_W-1:0] PULSE_TABLE_STRIDE = 18'h0_0800;
  localparam logic [ADDR_W-1:0] PULSE_TABLE_HALF_STRIDE = 18'h0_0400;
  localparam logic [ADDR_W-1:0] PULSE_TABLE_SEGMENT_STRIDE = 18'h0_0010;  // words 0 to 3
  localparam int unsigned PULSE_TABLE_WAIT_STATES = ub_pkg::PULSE_WINDOW_WAITS;

  // GLOBAL REGISTERS
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_COMMIT = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h010;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] REG_OVR_STATUS = 12'h018;
  localparam logic [11:0] REG_OVR_IRQ_ENABLE = 12'h01C;
  localparam logic [11:0] REG_TIMESTAMP_LO = 12'h020;
  localparam logic [11:0] REG_TIMESTAMP_HI = 12'h024;
  localparam logic [11:0] REG_DROPOUT_COUNT = 12'h028;
  localparam logic [11:0] REG_PLL_STATE = 12'h030;
  localparam logic [11:0] REG_PLL_FREQ_LO = 12'h034;
  localparam logic [11:0] REG_PLL_FREQ_HI = 12'h038;
  localparam logic [11:0] REG_PLL_DETECTOR = 12'h03C;
  localparam logic [11:0] REG_REF_POWER = 12'h040;
  localparam logic [11:0] REG_ROT_STATE = 12'h044;
  localparam logic [11:0] REG_FF_TRIGGER = 12'h048;

  // COMMIT BITS
  localparam int unsigned COMMIT_CTRL_BIT = 0;
  localparam int unsigned COMMIT_SYNTH_BIT = 1;
  localparam int unsigned COMMIT_CHAN_BIT = 8;  // channel k is bit 8 + k

  // STATUS BITS
  localparam int unsigned STATUS_PLL_UNLOCK = 0;
  localparam int unsigned STATUS_REF_LOSS = 1;
  localparam int unsigned STATUS_REF_RETURN = 2;
  localparam int unsigned STATUS_ROT_DONE = 3;
  localparam int unsigned STATUS_ROT_REFUSED = 4;
  localparam int unsigned STATUS_W = 5;

  // PLL_STATE BITS
  localparam int unsigned PLL_STATE_LOCKED = 0;
  localparam int unsigned PLL_STATE_HOLD = 1;
  localparam int unsigned PLL_STATE_REF_PRESENT = 2;
  localparam int unsigned PLL_STATE_ENABLED = 3;

  // CONTROL BANK
  localparam logic [11:0] REG_CTRL = 12'h000;
  localparam logic [11:0] REG_PLL_KP = 12'h004;
  localparam logic [11:0] REG_PLL_KI = 12'h008;
  localparam logic [11:0] REG_PLL_CORR_LIMIT = 12'h00C;
  localparam logic [11:0] REG_PLL_LOCK_THRESHOLD = 12'h010;
  localparam logic [11:0] REG_MON_LOW = 12'h014;
  localparam logic [11:0] REG_MON_HIGH = 12'h018;
  localparam logic [11:0] REG_MON_DEBOUNCE = 12'h01C;
  localparam logic [11:0] REG_HOLD_HISTORY = 12'h020;
  localparam logic [11:0] REG_HOLD_QUALIFY = 12'h024;
  localparam logic [11:0] REG_REF_TAP = 12'h040;  // six words, tap0 re, tap0 im, tap1 re ...
  localparam logic [11:0] REG_FE_TRIM = 12'h080;  // one word per input

  // SYNTHESIZER BANK
  localparam logic [11:0] REG_FREQ_LO = 12'h000;
  localparam logic [11:0] REG_FREQ_HI = 12'h004;
  localparam logic [11:0] REG_ROT_STEP = 12'h008;
  localparam logic [11:0] REG_ROT_COUNT = 12'h00C;
  localparam logic [11:0] REG_ROT_INTERVAL = 12'h010;
  localparam logic [11:0] REG_ROT_START = 12'h014;

  // CHANNEL BANK
  localparam logic [9:0] REG_CH_CTRL = 10'h000;
  localparam logic [9:0] REG_SP_AMP = 10'h004;
  localparam logic [9:0] REG_SP_PHASE = 10'h008;
  localparam logic [9:0] REG_RAMP_AMP_STEP = 10'h00C;
  localparam logic [9:0] REG_RAMP_PHASE_STEP = 10'h010;
  localparam logic [9:0] REG_KP_RE = 10'h014;
  localparam logic [9:0] REG_KP_IM = 10'h018;
  localparam logic [9:0] REG_KI_RE = 10'h01C;
  localparam logic [9:0] REG_KI_IM = 10'h020;
  localparam logic [9:0] REG_AP_KP_AMP = 10'h024;
  localparam logic [9:0] REG_AP_KP_PHASE = 10'h028;
  localparam logic [9:0] REG_AP_KI_AMP = 10'h02C;
  localparam logic [9:0] REG_AP_KI_PHASE = 10'h030;
  localparam logic [9:0] REG_INT_LIMIT = 10'h034;
  localparam logic [9:0] REG_OUT_LIMIT = 10'h038;
  localparam logic [9:0] REG_RATIO = 10'h03C;
  localparam logic [9:0] REG_CAV_TAP = 10'h040;  // six words
  localparam logic [9:0] REG_FWD_TAP = 10'h058;  // six words
  localparam logic [9:0] REG_COLLAPSE_THRESHOLD = 10'h070;
  localparam logic [9:0] REG_COLLAPSE_FRAMES = 10'h074;
  localparam logic [9:0] REG_FWD_THRESHOLD = 10'h078;
  localparam logic [9:0] REG_FWD_FRAMES = 10'h07C;
  localparam logic [9:0] REG_TUNER_CTRL = 10'h080;
  localparam logic [9:0] REG_TUNER_SETPOINT = 10'h084;
  localparam logic [9:0] REG_TUNER_DEADBAND = 10'h088;
  localparam logic [9:0] REG_TUNER_PULSE = 10'h08C;
  localparam logic [9:0] REG_TUNER_MIN_AMP = 10'h090;
  localparam logic [9:0] REG_CAPTURE_CTRL = 10'h094;
  localparam logic [9:0] REG_SEL_PHASE = 10'h098;
  localparam logic [9:0] REG_SEL_DELAY = 10'h09C;
  localparam logic [9:0] REG_SEL_MIN_AMP = 10'h0A0;
  localparam logic [9:0] REG_SEL_AVG_LOG2 = 10'h0A4;
  localparam logic [9:0] REG_SEL_WINDOW = 10'h0A8;
  localparam logic [9:0] REG_SEL_TUNER_DEADBAND = 10'h0AC;
  localparam logic [9:0] REG_FF_CTRL = 10'h0B0;
  localparam logic [9:0] REG_FF_ENTRY_LOG2 = 10'h0B4;
  localparam logic [9:0] REG_FF_LENGTH = 10'h0B8;
  localparam logic [9:0] REG_FF_DELAY = 10'h0BC;
  localparam logic [9:0] REG_FF_ADVANCE = 10'h0C0;
  localparam logic [9:0] REG_FF_GAIN_RE = 10'h0C4;
  localparam logic [9:0] REG_FF_GAIN_IM = 10'h0C8;
  localparam logic [9:0] REG_FF_LEAK = 10'h0CC;
  localparam logic [9:0] REG_FF_LIMIT = 10'h0D0;
  localparam logic [9:0] REG_FF_ERR_LIMIT = 10'h0D4;
  localparam logic [9:0] REG_VS_CTRL = 10'h0D8;
  localparam logic [9:0] REG_PULSE_CTRL = 10'h0DC;
  localparam logic [9:0] REG_PULSE_DELAY = 10'h0E0;

  // CHANNEL LOCAL REGISTERS
  localparam logic [9:0] REG_CH_STATUS = 10'h100;
  localparam logic [9:0] REG_CH_IRQ_ENABLE = 10'h104;
  localparam logic [9:0] REG_CH_STATE = 10'h108;
  localparam logic [9:0] REG_TRIP_CAUSE = 10'h10C;
  localparam logic [9:0] REG_TRIP_TIME_LO = 10'h110;
  localparam logic [9:0] REG_TRIP_TIME_HI = 10'h114;
  localparam logic [9:0] REG_REARM = 10'h118;
  localparam logic [9:0] REG_CAPTURE_CMD = 10'h11C;
  localparam logic [9:0] REG_CAPTURE_POINTER = 10'h120;
  localparam logic [9:0] REG_TUNER_STEPS = 10'h124;
  localparam logic [9:0] REG_CAV_AMP = 10'h128;
  localparam logic [9:0] REG_CAV_PHASE = 10'h12C;
  localparam logic [9:0] REG_FWD_AMP = 10'h130;
  localparam logic [9:0] REG_FWD_PHASE = 10'h134;
  localparam logic [9:0] REG_DRIVE_I = 10'h138;
  localparam logic [9:0] REG_DRIVE_Q = 10'h13C;
  localparam logic [9:0] REG_SEL_FREQ = 10'h140;
  localparam logic [9:0] REG_FF_CMD = 10'h144;
  localparam logic [9:0] REG_FF_STATE = 10'h148;
  localparam logic [9:0] REG_FF_COUNT = 10'h14C;
  localparam logic [9:0] REG_FF_CAUSE = 10'h150;
  localparam logic [9:0] REG_VS_AMP = 10'h154;
  localparam logic [9:0] REG_VS_PHASE = 10'h158;
  localparam logic [9:0] REG_PULSE_CMD = 10'h15C;
  localparam logic [9:0] REG_PULSE_STATE = 10'h160;
  localparam logic [9:0] REG_PULSE_COUNT = 10'h164;

  // CHANNEL STATUS BITS
  localparam int unsigned CH_STATUS_TRIP = 0;
  localparam int unsigned CH_STATUS_REARM_REFUSED = 1;
  localparam int unsigned CH_STATUS_RATIO_REFUSED = 2;
  localparam int unsigned CH_STATUS_CAPTURE_FROZEN = 3;
  localparam int unsigned CH_STATUS_TUNER_LIMIT = 4;
  localparam int unsigned CH_STATUS_SEL_IN_WINDOW = 5;
  localparam int unsigned CH_STATUS_FF_LEARNED = 6;
  localparam int unsigned CH_STATUS_FF_DROPPED = 7;
  localparam int unsigned CH_STATUS_FF_REFUSED = 8;
  localparam int unsigned CH_STATUS_VS_OVERFLOW = 9;
  localparam int unsigned CH_STATUS_GROUP_TRIP = 10;
  localparam int unsigned CH_STATUS_REARM_GROUP = 11;
  localparam int unsigned CH_STATUS_PULSE_ENDED = 12;
  localparam int unsigned CH_STATUS_PULSE_STOPPED = 13;
  localparam int unsigned CH_STATUS_PULSE_REFUSED = 14;
  localparam int unsigned CH_STATUS_CAPTURE_REPLACED = 15;
  localparam int unsigned CH_STATUS_W = 16;

  // CHANNEL STATE BITS
  localparam int unsigned CH_STATE_TRIPPED = 0;
  localparam int unsigned CH_STATE_ESTABLISHED = 1;
  localparam int unsigned CH_STATE_MODE = 2;
  localparam int unsigned CH_STATE_CAPTURE_FROZEN = 3;
  localparam int unsigned CH_STATE_TUNER_MOVING = 4;
  localparam int unsigned CH_STATE_RATIO_PENDING = 5;
  localparam int unsigned CH_STATE_MODE_HIGH = 6;  // the active mode is {bit 6, bit 2}
  localparam int unsigned CH_STATE_SEL_VALID = 7;
  localparam int unsigned CH_STATE_SEL_IN_WINDOW = 8;
  localparam int unsigned CH_STATE_ROLE_LSB = 9;  // vs_role_e
  localparam int unsigned CH_STATE_ROLE_W = 2;

  // FIELD POSITIONS
  localparam int unsigned RATIO_P_LSB = 0;
  localparam int unsigned RATIO_Q_LSB = 8;
  localparam int unsigned RATIO_ALIGN_LSB = 16;
  localparam int unsigned TUNER_AVG_LSB = 4;
  localparam int unsigned TUNER_INTERVAL_LSB = 16;
  localparam int unsigned CAPTURE_DECIM_LSB = 4;
  localparam int unsigned CAPTURE_POST_LSB = 16;
  localparam int unsigned FE_GAIN_LSB = 16;
  localparam int unsigned ROT_REMAINING_LSB = 16;
  localparam int unsigned VS_LEADER_LSB = 0;
  localparam int unsigned VS_SHIFT_LSB = 4;

  localparam int unsigned BUILD_CHANNELS_LSB = 0;
  localparam int unsigned BUILD_INPUTS_LSB = 8;
  localparam int unsigned BUILD_REVISION_LSB = 16;
  localparam int unsigned ROT_STATE_BUSY = 0;
  localparam int unsigned TRIP_CAUSE_FIRST_LSB = 0;
  localparam int unsigned TRIP_CAUSE_ALL_LSB = 4;
  localparam int unsigned CTRL_PLL_ENABLE = 0;
  localparam int unsigned ROT_START_BIT = 0;
  localparam int unsigned CH_CTRL_MODE = 0;
  localparam int unsigned CH_CTRL_MODE_W = 2;
  localparam int unsigned TUNER_ENABLE_BIT = 0;
  localparam int unsigned CAPTURE_SOURCE_LSB = 0;
  localparam int unsigned REARM_BIT = 0;
  localparam int unsigned CAPTURE_CMD_TRIGGER = 0;
  localparam int unsigned CAPTURE_CMD_REARM = 1;
  localparam int unsigned FF_TRIGGER_BIT = 0;
  localparam int unsigned FF_CMD_CLEAR = 0;
  localparam int unsigned FF_CTRL_ENABLE = 0;
  localparam int unsigned FF_CTRL_LEARN = 1;
  localparam int unsigned FF_CTRL_SMOOTH = 2;
  localparam int unsigned FF_STATE_LSB = 0;
  localparam int unsigned FF_STATE_W = 3;
  localparam int unsigned FF_STATE_ACTIVE_HALF = 4;
  localparam int unsigned FF_STATE_PENDING = 5;
  localparam int unsigned FF_STATE_BUSY = 6;
  localparam int unsigned FF_COUNT_PULSES_LSB = 0;
  localparam int unsigned FF_COUNT_LEARNED_LSB = 16;
  localparam int unsigned FF_CAUSE_TRIP = 0;
  localparam int unsigned FF_CAUSE_MODE = 1;
  localparam int unsigned FF_CAUSE_HOLD = 2;
  localparam int unsigned FF_CAUSE_ERR_LIMIT = 3;
  localparam int unsigned FF_CAUSE_CLEAR = 4;
  localparam int unsigned FF_CAUSE_DISABLE = 5;
  localparam int unsigned FF_CAUSE_RATIO = 6;
  localparam int unsigned FF_CAUSE_PULSE = 7;
  localparam int unsigned FF_CAUSE_W = 8;
  localparam int unsigned PULSE_CTRL_ENABLE = 0;
  localparam int unsigned PULSE_CTRL_CAPTURE = 1;
  localparam int unsigned PULSE_CMD_SWAP = 0;
  localparam int unsigned PULSE_STATE_LSB = 0;
  localparam int unsigned PULSE_STATE_W = 2;
  localparam int unsigned PULSE_STATE_SEGMENT_LSB = 8;
  localparam int unsigned PULSE_STATE_ACTIVE_HALF = 16;
  localparam int unsigned PULSE_STATE_VALID = 17;
  localparam int unsigned PULSE_STATE_PENDING = 18;
  localparam int unsigned PULSE_STATE_BUSY = 19;

  // PULSE TABLE WORDS
  // Host word w of a segment is half w mod 2 of RAM word w / 2. Word 3 lands the
  // segment with the held words 0 to 2.
  localparam int unsigned PULSE_WORDS = 4;
  localparam int unsigned PULSE_LAST_WORD = 3;
  localparam int unsigned PULSE_VALUE_LSB = 0;  // target or step in every word
  localparam int unsigned PULSE_DURATION_LSB = 18;  // duration bits in words 0 and 1
  localparam int unsigned PULSE_COLLAPSE_BIT = 24;  // flags in word 1
  localparam int unsigned PULSE_TUNER_BIT = 25;
  localparam int unsigned PULSE_LAST_BIT = 26;

  // FIELD WIDTHS
  localparam int unsigned BUILD_COUNT_W = 8;
  localparam int unsigned ROT_REMAINING_W = 16;
  localparam int unsigned TRIP_CAUSE_W = 4;
  localparam int unsigned FE_OFFSET_W = 16;
  localparam int unsigned FE_GAIN_W = 16;
  localparam int unsigned TUNER_AVG_W = 4;
  localparam int unsigned TUNER_PULSE_W = 16;  // width and interval
  localparam int unsigned CAPTURE_SOURCE_W = 2;
  localparam int unsigned CAPTURE_DECIM_W = 4;

  // TAP WORDS
  localparam logic [11:0] TAP_STRIDE = 12'h008;  // from tap t to tap t + 1
  localparam logic [11:0] TAP_IM_OFFSET = 12'h004;  // imaginary word after the real one

  // RESET VALUES THAT ARE NOT ZERO
  localparam logic [15:0] FE_GAIN_UNITY = 16'h8000;
  localparam logic [17:0] TAP_UNITY = 18'h1_0000;
  localparam logic [16:0] LIMIT_MAX = 17'h1_FFFF;
  localparam logic [2:0] HOLD_HISTORY_RESET = 3'd2;
  localparam logic [15:0] MON_DEBOUNCE_RESET = 16'd16;
  localparam logic [15:0] ROT_INTERVAL_RESET = 16'd1;
  localparam logic [17:0] FWD_THRESHOLD_RESET = 18'h3_FFFF;
  localparam logic [31:0] FE_TRIM_RESET = 32'h8000_0000;
  localparam logic [31:0] RATIO_RESET = 32'h0000_0101;
  localparam logic [10:0] FF_LENGTH_RESET = 11'd1;
  localparam logic [10:0] FF_LENGTH_MIN = 11'd1;
  localparam logic [10:0] FF_LENGTH_MAX = 11'd1024;
  localparam logic [5:0] FF_ADVANCE_MAX = 6'd63;
  localparam logic [2:0] FF_ENTRY_LOG2_MAX = 3'd7;

  // BANK RESET CONTENTS
  function automatic ub_pkg::taps_t taps_reset();
    ub_pkg::taps_t taps;
    taps = '0;
    taps[0].re = TAP_UNITY;
    return taps;
  endfunction

  function automatic ub_pkg::ctrl_bank_t ctrl_bank_reset();
    ub_pkg::ctrl_bank_t bank;
    bank = '0;
    bank.mon_debounce = MON_DEBOUNCE_RESET;
    bank.hold_history = HOLD_HISTORY_RESET;
    bank.ref_taps = taps_reset();
    for (int i = 0; i < ub_pkg::MAX_INPUTS; i++) begin
      bank.fe_trim[i] = FE_TRIM_RESET;
    end
    return bank;
  endfunction

  function automatic ub_pkg::synth_bank_t synth_bank_reset();
    ub_pkg::synth_bank_t bank;
    bank = '0;
    bank.rot_interval = ROT_INTERVAL_RESET;
    return bank;
  endfunction

  // Channel k resets as its own leader, so every channel starts standalone
  function automatic ub_pkg::chan_bank_t chan_bank_reset(
      input logic [ub_pkg::CHAN_INDEX_W-1:0] channel = '0);
    ub_pkg::chan_bank_t bank;
    bank = '0;
    bank.int_limit = LIMIT_MAX;
    bank.out_limit = LIMIT_MAX;
    bank.ratio.p = RATIO_RESET[RATIO_P_LSB+:ub_pkg::RATIO_W];
    bank.ratio.q = RATIO_RESET[RATIO_Q_LSB+:ub_pkg::RATIO_W];
    bank.ratio.align = RATIO_RESET[RATIO_ALIGN_LSB+:ub_pkg::RATIO_W];
    bank.cav_taps = taps_reset();
    bank.fwd_taps = taps_reset();
    bank.fwd_threshold = FWD_THRESHOLD_RESET;
    bank.ff.length = FF_LENGTH_RESET;
    bank.ff.limit = LIMIT_MAX;
    bank.vs_leader = channel;
    return bank;
  endfunction

endpackage
