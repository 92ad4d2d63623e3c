module tb_ub_regfile;
  import ub_pkg::*;

  parameter int unsigned NUM_CHANNELS = 3;
  parameter int unsigned RANDOM_TRANSFERS = 20000;
  localparam int unsigned NUM_INPUTS = 2 * NUM_CHANNELS + 1;
  localparam int unsigned NUM_BANKS = 2 + NUM_CHANNELS;
  localparam int unsigned MAX_CYCLES = 400000;
  localparam real PERIOD = 10.0;
  localparam logic [63:0] TIMESTAMP_BASE = 64'h0000_0123_FFFF_F000;
  localparam int unsigned TABLE_WAITS = 6;
  localparam int unsigned PULSE_WAITS = 5;
  localparam int unsigned PULSE_BUSY_LAST = 510;  // last clock of the table clear after reset
  localparam int unsigned CH_STATUS_BITS = 16;
  localparam logic [31:0] CH_STATUS_ALL = 32'hFFFF;
  // bits of each pulse table word that the RAM holds
  localparam logic [31:0] PULSE_WORD_MASK[4] = '{32'hFFFF_FFFF, 32'h07FF_FFFF, 32'h0003_FFFF,
                                                 32'h0003_FFFF};

  // MAP MODEL
  typedef enum int {
    KIND_CONST,  // fixed read-only value
    KIND_RO,     // read-only value from a unit input
    KIND_LOAD,   // value from a unit input, a write loads the unit
    KIND_HI,     // latched high word
    KIND_RW,
    KIND_W1C,
    KIND_BANK,
    KIND_ACT,
    KIND_COMMIT
  } kind_e;

  typedef struct {
    int          addr;
    kind_e       kind;
    logic [31:0] reset;
    logic [31:0] mask;
    int          sign;   // sign bit for reads, -1 when unsigned
    int          bank;   // 0 control, 1 synthesizer, 2 + k channel k, -1 none
  } entry_t;

  entry_t                                 map_q         [$];
  int                                     map_index     [int];
  string                                  map_name      [int];

  // DUT SIGNALS
  logic                                   clk;
  logic                                   rst_n;
  logic                                   psel;
  logic                                   penable;
  logic                                   pwrite;
  logic          [            17:0]       paddr;
  logic          [            31:0]       pwdata;
  logic          [             3:0]       pstrb;
  logic          [             2:0]       pprot;
  logic          [            31:0]       prdata;
  logic                                   pready;
  logic                                   pslverr;
  logic                                   irq;
  timing_t                                timing;
  ctrl_bank_t                             ctrl_active;
  logic                                   ctrl_commit;
  synth_bank_t                            synth_active;
  synth_bank_t                            synth_shadow;
  logic                                   synth_pending;
  logic                                   synth_commit;
  logic                                   synth_land;
  chan_bank_t    [NUM_CHANNELS-1:0]       chan_active;
  chan_bank_t    [NUM_CHANNELS-1:0]       chan_shadow;
  logic          [NUM_CHANNELS-1:0]       chan_commit;
  logic          [NUM_CHANNELS-1:0]       chan_load_req;
  logic          [NUM_CHANNELS-1:0]       chan_land;
  logic          [NUM_CHANNELS-1:0]       chan_refuse;
  logic                                   hold;
  pll_status_t                            pll_status;
  pll_events_t                            pll_events;
  rot_status_t                            rot_status;
  logic          [            31:0]       dropout_count;
  logic          [  NUM_INPUTS-1:0]       overrange;
  chan_status_t  [NUM_CHANNELS-1:0]       chan_status;
  chan_events_t  [NUM_CHANNELS-1:0]       chan_events;
  chan_cmd_t     [NUM_CHANNELS-1:0]       chan_cmd;
  logic          [NUM_CHANNELS-1:0]       tuner_load;
  logic signed   [            31:0]       tuner_load_value;
  capture_read_t [NUM_CHANNELS-1:0]       capture_read;
  logic          [NUM_CHANNELS-1:0][31:0] capture_rdata;
  logic                                   ff_trigger;
  ff_access_t    [NUM_CHANNELS-1:0]       ff_access;
  logic          [NUM_CHANNELS-1:0][31:0] ff_rdata;
  logic          [NUM_CHANNELS-1:0]       ff_refused;
  pulse_access_t [NUM_CHANNELS-1:0]       pulse_access;
  logic          [NUM_CHANNELS-1:0][31:0] pulse_rdata;
  logic          [NUM_CHANNELS-1:0]       pulse_refused;

  ub_regfile #(
    .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .psel_i            (psel),
    .penable_i         (penable),
    .pwrite_i          (pwrite),
    .paddr_i           (paddr),
    .pwdata_i          (pwdata),
    .pstrb_i           (pstrb),
    .pprot_i           (pprot),
    .prdata_o          (prdata),
    .pready_o          (pready),
    .pslverr_o         (pslverr),
    .irq_o             (irq),
    .timing_i          (timing),
    .ctrl_active_o     (ctrl_active),
    .ctrl_commit_o     (ctrl_commit),
    .synth_active_o    (synth_active),
    .synth_shadow_o    (synth_shadow),
    .synth_pending_o   (synth_pending),
    .synth_commit_o    (synth_commit),
    .synth_land_i      (synth_land),
    .chan_active_o     (chan_active),
    .chan_shadow_o     (chan_shadow),
    .chan_commit_o     (chan_commit),
    .chan_load_req_o   (chan_load_req),
    .chan_land_i       (chan_land),
    .chan_refuse_i     (chan_refuse),
    .hold_i            (hold),
    .pll_status_i      (pll_status),
    .pll_events_i      (pll_events),
    .rot_status_i      (rot_status),
    .dropout_count_i   (dropout_count),
    .overrange_i       (overrange),
    .chan_status_i     (chan_status),
    .chan_events_i     (chan_events),
    .chan_cmd_o        (chan_cmd),
    .tuner_load_o      (tuner_load),
    .tuner_load_value_o(tuner_load_value),
    .capture_read_o    (capture_read),
    .capture_rdata_i   (capture_rdata),
    .ff_trigger_o      (ff_trigger),
    .ff_access_o       (ff_access),
    .ff_rdata_i        (ff_rdata),
    .ff_refused_i      (ff_refused),
    .pulse_access_o    (pulse_access),
    .pulse_rdata_i     (pulse_rdata),
    .pulse_refused_i   (pulse_refused)
  );

  localparam logic [31:0] TRIGGER_WORDS[4] = '{32'h1, 32'h2, 32'hFFFF_FFFF, 32'h8000_0000};

  // MODEL STATE
  logic         [          31:0] shadow_m                           [int];
  logic         [          31:0] active_m                           [int];
  logic         [          31:0] rw_m                               [int];
  bit                            pending_m                          [   NUM_BANKS];
  bit                            commit_expect                      [   NUM_BANKS];
  bit                            rot_start_clear;
  logic         [           4:0] status_m;
  logic         [NUM_INPUTS-1:0] ovr_m;
  logic         [CH_STATUS_BITS-1:0] chan_status_m                  [NUM_CHANNELS];
  logic         [          31:0] timestamp_hi_m;
  logic         [          15:0] freq_hi_m;
  logic         [          31:0] trip_time_hi_m                     [NUM_CHANNELS];
  chan_cmd_t                     cmd_expect                         [NUM_CHANNELS];
  bit                            trigger_expect;
  int                            window_wait;
  bit                            setup_seen;  // setup phase since the release or the last completion
  bit                            since_release;  // no transfer completed since the release
  bit                            model_dirty;
  ctrl_bank_t                    ctrl_expect;
  synth_bank_t                   synth_active_expect;
  synth_bank_t                   synth_shadow_expect;
  chan_bank_t                    chan_active_expect                 [NUM_CHANNELS];
  chan_bank_t                    chan_shadow_expect                 [NUM_CHANNELS];

  // BENCH STATE
  int                            cyc;
  int                            errors;
  bit                            quiet;  // unit inputs held at zero
  bit                            random_hold;
  int                            land_percent;
  int                            refuse_percent;
  int                            event_percent;
  pll_events_t                   force_pll_events;
  logic         [NUM_INPUTS-1:0] force_overrange;
  chan_events_t                  force_chan_events                  [NUM_CHANNELS];
  bit                            fixed_status;  // unit status held at fixed_chan_status
  chan_status_t                  fixed_chan_status                  [NUM_CHANNELS];
  bit                            watch_load_req;  // no load request may rise
  bit                            window_pending                     [NUM_CHANNELS];
  logic         [          11:0] window_addr                        [NUM_CHANNELS];
  bit                            window_stage                       [NUM_CHANNELS];
  logic         [          11:0] window_stage_addr                  [NUM_CHANNELS];
  ctrl_bank_t                    ctrl_active_prev;
  int                            last_waits;  // wait states of the last transfer of the APB tasks
  synth_bank_t                   synth_active_prev;
  chan_bank_t                    chan_active_prev                   [NUM_CHANNELS];

  // FEEDFORWARD TABLE RESPONDER
  // Stands in for the host side of each channel's table. It takes a request in
  // the first access clock, answers from clock a + 6 on and holds the answer
  // until the next request. Words never written read as table_pattern.
  logic         [          31:0] table_m                            [int];
  int                            table_age                          [NUM_CHANNELS];
  ff_access_t                    table_op                           [NUM_CHANNELS];
  bit                            table_refuse                       [NUM_CHANNELS];
  logic         [          31:0] table_rdata_m                      [NUM_CHANNELS];
  bit                            table_refused_m                    [NUM_CHANNELS];
  int                            table_refuse_percent;
  int                            table_requests;

  // PULSE SEQUENCER RESPONDER
  // Stands in for the host side of each channel's pulse sequencer, as its interface
  // gives it. It decides a request in the first access clock, answers from clock a + 5 on
  // and holds the answer until the next request. The clear is busy in clocks 0 to 510
  // after a reset and leaves both halves zero.
  logic         [          31:0] pulse_ram                          [int];
  logic         [          31:0] pulse_held                         [NUM_CHANNELS][3];
  bit                            pulse_active_half                  [NUM_CHANNELS];
  bit                            pulse_valid                        [NUM_CHANNELS];
  bit                            pulse_pending                      [NUM_CHANNELS];
  logic         [          31:0] pulse_count                        [NUM_CHANNELS];
  bit                            pulse_trigger_request              [NUM_CHANNELS];
  int                            pulse_age                          [NUM_CHANNELS];
  logic         [          31:0] pulse_answer_rdata                 [NUM_CHANNELS];
  bit                            pulse_answer_refused               [NUM_CHANNELS];
  logic         [          31:0] pulse_rdata_m                      [NUM_CHANNELS];
  bit                            pulse_refused_m                    [NUM_CHANNELS];
  bit                            pulse_live;  // the responder's state shows in the channel status
  int                            pulse_trigger_percent;
  int                            pulse_requests;

  // COVERAGE COUNTS
  int                            n_copy                             [   NUM_BANKS];
  int                            n_refused_write;
  int                            n_write_in_copy;
  int                            n_refuse;
  int                            n_commit_error;
  int                            n_window_read;
  int                            n_w1c_event;
  int                            n_unmapped;
  int                            n_partial;
  int                            n_ro_write;
  int                            n_tuner_load;
  bit                            load_pending       [NUM_CHANNELS];
  logic                   [31:0] load_value_pending;
  int                            n_irq_rise;
  int                            n_deferred;
  int                            n_no_setup;
  int                            n_no_setup_window;
  int                            n_no_setup_release;
  int                            n_reserved_mode;
  int                            n_sel_refuse_active;
  int                            n_sel_refuse_shadow;
  int                            n_sel_refuse_both;
  int                            n_sel_refuse_hold;
  int                            n_sel_copy;
  int                            n_ratio_land;
  int                            n_range_refused;
  int                            n_ff_trigger;
  int                            n_ff_clear;
  int                            n_table_read;
  int                            n_table_write;
  int                            n_table_refused;
  int                            n_table_partial;
  int                            n_table_outside;
  int                            n_ff_event;
  int                            n_vs_event;
  int                            n_leader_refused;
  int                            n_leader_copy;
  int                            n_sel_pulsed;
  int                            n_pulsed_sel;
  int                            n_pulse_read;
  int                            n_pulse_write;
  int                            n_pulse_refused;
  int                            n_pulse_partial;
  int                            n_pulse_outside;
  int                            n_pulse_swap;
  int                            n_pulse_event;

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  initial begin
    #(PERIOD * MAX_CYCLES);
    $fatal(1, "watchdog: test did not finish in %0d clocks", MAX_CYCLES);
  end

  function automatic void fail(string message);
    errors++;
    $error("clock %0d: %s", cyc, message);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // MAP TABLE
  function automatic void add(int addr, string name, kind_e kind, logic [31:0] reset,
                              logic [31:0] mask, int sign, int bank);
    entry_t e;
    e.addr = addr;
    e.kind = kind;
    e.reset = reset;
    e.mask = mask;
    e.sign = sign;
    e.bank = bank;
    map_index[addr>>2] = map_q.size();
    map_name[addr>>2] = name;
    map_q.push_back(e);
  endfunction

  function automatic void add_taps(int base, string name, int bank);
    for (int t = 0; t < 3; t++) begin
      add(base + 8 * t, $sformatf("%s_RE(%0d)", name, t), KIND_BANK, t == 0 ? 32'h1_0000 : 0,
          32'h3_FFFF, 17, bank);
      add(base + 8 * t + 4, $sformatf("%s_IM(%0d)", name, t), KIND_BANK, 0, 32'h3_FFFF, 17, bank);
    end
  endfunction

  function automatic void build_map();
    int c;
    logic [31:0] build;
    build = {16'h0005, 8'(NUM_INPUTS), 8'(NUM_CHANNELS)};
    add('h000, "ID", KIND_CONST, 32'h5542_4C52, '1, -1, -1);
    add('h004, "BUILD", KIND_CONST, build, '1, -1, -1);
    add('h008, "COMMIT", KIND_COMMIT, 0, '1, -1, -1);
    add('h010, "STATUS", KIND_W1C, 0, 32'h1F, -1, -1);
    add('h014, "IRQ_ENABLE", KIND_RW, 0, 32'h1F, -1, -1);
    add('h018, "OVR_STATUS", KIND_W1C, 0, (32'd1 << NUM_INPUTS) - 1, -1, -1);
    add('h01C, "OVR_IRQ_ENABLE", KIND_RW, 0, (32'd1 << NUM_INPUTS) - 1, -1, -1);
    add('h020, "TIMESTAMP_LO", KIND_RO, 0, '1, -1, -1);
    add('h024, "TIMESTAMP_HI", KIND_HI, 0, '1, -1, -1);
    add('h028, "DROPOUT_COUNT", KIND_RO, 0, '1, -1, -1);
    add('h030, "PLL_STATE", KIND_RO, 0, 32'hF, -1, -1);
    add('h034, "PLL_FREQ_LO", KIND_RO, 0, '1, -1, -1);
    add('h038, "PLL_FREQ_HI", KIND_HI, 0, 32'hFFFF, -1, -1);
    add('h03C, "PLL_DETECTOR", KIND_RO, 0, '1, -1, -1);
    add('h040, "REF_POWER", KIND_RO, 0, '1, -1, -1);
    add('h044, "ROT_STATE", KIND_RO, 0, '1, -1, -1);
    add('h048, "FF_TRIGGER", KIND_ACT, 0, 32'h1, -1, -1);

    add('h1000, "CTRL", KIND_BANK, 0, 32'h1, -1, 0);
    add('h1004, "PLL_KP", KIND_BANK, 0, 32'hFFFF, 15, 0);
    add('h1008, "PLL_KI", KIND_BANK, 0, 32'hFFFF, 15, 0);
    add('h100C, "PLL_CORR_LIMIT", KIND_BANK, 0, '1, -1, 0);
    add('h1010, "PLL_LOCK_THRESHOLD", KIND_BANK, 0, 32'h3_FFFF, -1, 0);
    add('h1014, "MON_LOW", KIND_BANK, 0, '1, -1, 0);
    add('h1018, "MON_HIGH", KIND_BANK, 0, '1, -1, 0);
    add('h101C, "MON_DEBOUNCE", KIND_BANK, 16, 32'hFFFF, -1, 0);
    add('h1020, "HOLD_HISTORY", KIND_BANK, 2, 32'h7, -1, 0);
    add('h1024, "HOLD_QUALIFY", KIND_BANK, 0, 32'hFFFF, -1, 0);
    add_taps('h1040, "REF_TAP", 0);
    for (int i = 0; i < NUM_INPUTS; i++) begin
      add('h1080 + 4 * i, $sformatf("FE_TRIM(%0d)", i), KIND_BANK, 32'h8000_0000, '1, -1, 0);
    end

    add('h2000, "FREQ_LO", KIND_BANK, 0, '1, -1, 1);
    add('h2004, "FREQ_HI", KIND_BANK, 0, 32'hFFFF, -1, 1);
    add('h2008, "ROT_STEP", KIND_BANK, 0, '1, -1, 1);
    add('h200C, "ROT_COUNT", KIND_BANK, 0, 32'hFFFF, 15, 1);
    add('h2010, "ROT_INTERVAL", KIND_BANK, 1, 32'hFFFF, -1, 1);
    add('h2014, "ROT_START", KIND_BANK, 0, 32'h1, -1, 1);

    for (int k = 0; k < NUM_CHANNELS; k++) begin
      c = 'h4000 + 'h400 * k;
      add(c + 'h000, "CH_CTRL", KIND_BANK, 0, 32'h3, -1, 2 + k);
      add(c + 'h004, "SP_AMP", KIND_BANK, 0, 32'h3_FFFF, -1, 2 + k);
      add(c + 'h008, "SP_PHASE", KIND_BANK, 0, 32'h3_FFFF, -1, 2 + k);
      add(c + 'h00C, "RAMP_AMP_STEP", KIND_BANK, 0, 32'h3_FFFF, -1, 2 + k);
      add(c + 'h010, "RAMP_PHASE_STEP", KIND_BANK, 0, 32'h3_FFFF, -1, 2 + k);
      add(c + 'h014, "KP_RE", KIND_BANK, 0, 32'hFFFF, 15, 2 + k);
      add(c + 'h018, "KP_IM", KIND_BANK, 0, 32'hFFFF, 15, 2 + k);
      add(c + 'h01C, "KI_RE", KIND_BANK, 0, 32'hFFFF, 15, 2 + k);
      add(c + 'h020, "KI_IM", KIND_BANK, 0, 32'hFFFF, 15, 2 + k);
      add(c + 'h024, "AP_KP_AMP", KIND_BANK, 0, 32'hFFFF, 15, 2 + k);
      add(c + 'h028, "AP_KP_PHASE", KIND_BANK, 0, 32'hFFFF, 15, 2 + k);
      add(c + 'h02C, "AP_KI_AMP", KIND_BANK, 0, 32'hFFFF, 15, 2 + k);
      add(c + 'h030, "AP_KI_PHASE", KIND_BANK, 0, 32'hFFFF, 15, 2 + k);
      add(c + 'h034, "INT_LIMIT", KIND_BANK, 32'h1_FFFF, 32'h1_FFFF, -1, 2 + k);
      add(c + 'h038, "OUT_LIMIT", KIND_BANK, 32'h1_FFFF, 32'h1_FFFF, -1, 2 + k);
      add(c + 'h03C, "RATIO", KIND_BANK, 32'h101, 32'h1F_1F1F, -1, 2 + k);
      add_taps(c + 'h040, "CAV_TAP", 2 + k);
      add_taps(c + 'h058, "FWD_TAP", 2 + k);
      add(c + 'h070, "COLLAPSE_THRESHOLD", KIND_BANK, 0, 32'h3_FFFF, -1, 2 + k);
      add(c + 'h074, "COLLAPSE_FRAMES", KIND_BANK, 0, 32'hFFFF, -1, 2 + k);
      add(c + 'h078, "FWD_THRESHOLD", KIND_BANK, 32'h3_FFFF, 32'h3_FFFF, -1, 2 + k);
      add(c + 'h07C, "FWD_FRAMES", KIND_BANK, 0, 32'hFFFF, -1, 2 + k);
      add(c + 'h080, "TUNER_CTRL", KIND_BANK, 0, 32'hF1, -1, 2 + k);
      add(c + 'h084, "TUNER_SETPOINT", KIND_BANK, 0, 32'h3_FFFF, -1, 2 + k);
      add(c + 'h088, "TUNER_DEADBAND", KIND_BANK, 0, 32'h3_FFFF, -1, 2 + k);
      add(c + 'h08C, "TUNER_PULSE", KIND_BANK, 0, '1, -1, 2 + k);
      add(c + 'h090, "TUNER_MIN_AMP", KIND_BANK, 0, 32'h3_FFFF, -1, 2 + k);
      add(c + 'h094, "CAPTURE_CTRL", KIND_BANK, 0, 32'h0FFF_00F3, -1, 2 + k);
      add(c + 'h098, "SEL_PHASE", KIND_BANK, 0, 32'h3_FFFF, -1, 2 + k);
      add(c + 'h09C, "SEL_DELAY", KIND_BANK, 0, 32'hFFFF, -1, 2 + k);
      add(c + 'h0A0, "SEL_MIN_AMP", KIND_BANK, 0, 32'h3_FFFF, -1, 2 + k);
      add(c + 'h0A4, "SEL_AVG_LOG2", KIND_BANK, 0, 32'hF, -1, 2 + k);
      add(c + 'h0A8, "SEL_WINDOW", KIND_BANK, 0, '1, -1, 2 + k);
      add(c + 'h0AC, "SEL_TUNER_DEADBAND", KIND_BANK, 0, '1, -1, 2 + k);
      add(c + 'h0B0, "FF_CTRL", KIND_BANK, 0, 32'h7, -1, 2 + k);
      add(c + 'h0B4, "FF_ENTRY_LOG2", KIND_BANK, 0, 32'h7, -1, 2 + k);
      add(c + 'h0B8, "FF_LENGTH", KIND_BANK, 1, 32'h7FF, -1, 2 + k);
      add(c + 'h0BC, "FF_DELAY", KIND_BANK, 0, 32'hFFFF, -1, 2 + k);
      add(c + 'h0C0, "FF_ADVANCE", KIND_BANK, 0, 32'h3F, -1, 2 + k);
      add(c + 'h0C4, "FF_GAIN_RE", KIND_BANK, 0, 32'hFFFF, 15, 2 + k);
      add(c + 'h0C8, "FF_GAIN_IM", KIND_BANK, 0, 32'hFFFF, 15, 2 + k);
      add(c + 'h0CC, "FF_LEAK", KIND_BANK, 0, 32'hF, -1, 2 + k);
      add(c + 'h0D0, "FF_LIMIT", KIND_BANK, 32'h1_FFFF, 32'h1_FFFF, -1, 2 + k);
      add(c + 'h0D4, "FF_ERR_LIMIT", KIND_BANK, 0, 32'h3_FFFF, -1, 2 + k);
      // the leader of channel k resets to k
      add(c + 'h0D8, "VS_CTRL", KIND_BANK, 32'(k), 32'h37, -1, 2 + k);
      add(c + 'h0DC, "PULSE_CTRL", KIND_BANK, 0, 32'h3, -1, 2 + k);
      add(c + 'h0E0, "PULSE_DELAY", KIND_BANK, 0, 32'hFFFF, -1, 2 + k);
      add(c + 'h100, "CH_STATUS", KIND_W1C, 0, CH_STATUS_ALL, -1, -1);
      add(c + 'h104, "CH_IRQ_ENABLE", KIND_RW, 0, CH_STATUS_ALL, -1, -1);
      add(c + 'h108, "CH_STATE", KIND_RO, 0, 32'h7FF, -1, -1);
      add(c + 'h10C, "TRIP_CAUSE", KIND_RO, 0, 32'hFF, -1, -1);
      add(c + 'h110, "TRIP_TIME_LO", KIND_RO, 0, '1, -1, -1);
      add(c + 'h114, "TRIP_TIME_HI", KIND_HI, 0, '1, -1, -1);
      add(c + 'h118, "REARM", KIND_ACT, 0, 32'h1, -1, -1);
      add(c + 'h11C, "CAPTURE_CMD", KIND_ACT, 0, 32'h3, -1, -1);
      add(c + 'h120, "CAPTURE_POINTER", KIND_RO, 0, 32'hFFF, -1, -1);
      add(c + 'h124, "TUNER_STEPS", KIND_LOAD, 0, '1, -1, -1);
      add(c + 'h128, "CAV_AMP", KIND_RO, 0, 32'h3_FFFF, -1, -1);
      add(c + 'h12C, "CAV_PHASE", KIND_RO, 0, 32'h3_FFFF, -1, -1);
      add(c + 'h130, "FWD_AMP", KIND_RO, 0, 32'h3_FFFF, -1, -1);
      add(c + 'h134, "FWD_PHASE", KIND_RO, 0, 32'h3_FFFF, -1, -1);
      add(c + 'h138, "DRIVE_I", KIND_RO, 0, '1, -1, -1);
      add(c + 'h13C, "DRIVE_Q", KIND_RO, 0, '1, -1, -1);
      add(c + 'h140, "SEL_FREQ", KIND_RO, 0, '1, -1, -1);
      add(c + 'h144, "FF_CMD", KIND_ACT, 0, 32'h1, -1, -1);
      add(c + 'h148, "FF_STATE", KIND_RO, 0, 32'h77, -1, -1);
      add(c + 'h14C, "FF_COUNT", KIND_RO, 0, '1, -1, -1);
      add(c + 'h150, "FF_CAUSE", KIND_RO, 0, 32'hFF, -1, -1);
      add(c + 'h154, "VS_AMP", KIND_RO, 0, 32'h3_FFFF, -1, -1);
      add(c + 'h158, "VS_PHASE", KIND_RO, 0, 32'h3_FFFF, -1, -1);
      add(c + 'h15C, "PULSE_CMD", KIND_ACT, 0, 32'h1, -1, -1);
      add(c + 'h160, "PULSE_STATE", KIND_RO, 0, 32'h000F_3F03, -1, -1);
      add(c + 'h164, "PULSE_COUNT", KIND_RO, 0, '1, -1, -1);
    end
  endfunction

  // MODEL HELPERS
  function automatic logic [31:0] bank_word(bit active, int addr);
    return active ? active_m[addr] : shadow_m[addr];
  endfunction

  function automatic logic [31:0] extend(logic [31:0] value, entry_t e);
    logic [31:0] v;
    v = value & e.mask;
    if (e.sign >= 0 && v[e.sign]) begin
      v = v | ~e.mask;
    end
    return v;
  endfunction

  function automatic int chan_base(int k);
    return 'h4000 + 'h400 * k;
  endfunction

  function automatic bit ratio_valid(logic [31:0] ratio);
    return ratio[4:0] != 0 && ratio[12:8] != 0 && ratio[20:16] < ratio[12:8];
  endfunction

  function automatic bit ratio_change(int k);
    return shadow_m[chan_base(k)+'h03C] != active_m[chan_base(k)+'h03C];
  endfunction

  function automatic bit sel_mode(bit active, int k);
    logic [31:0] w;
    w = bank_word(active, chan_base(k));
    return w[1:0] == 2'd2;
  endfunction

  // ratio load request as the synthesizer sees it, never with SEL active or committed
  function automatic bit load_request(int k);
    return pending_m[2+k] && ratio_change(k) && !sel_mode(1'b1, k) && !sel_mode(1'b0, k);
  endfunction

  function automatic bit ch_ctrl_word(int addr);
    return addr >= 'h4000 && addr < 'h4000 + 'h400 * NUM_CHANNELS && (addr % 'h400) == 0;
  endfunction

  // Feedforward bank words whose written word must lie in a range, judged whole
  function automatic bit ff_range_refused(int addr, logic [31:0] data);
    if (addr < 'h4000 || addr >= 'h4000 + 'h400 * NUM_CHANNELS) return 1'b0;
    case (addr % 'h400)
      'h0B4:   return data > 7;
      'h0B8:   return data < 1 || data > 1024;
      'h0C0:   return data > 63;
      'h0CC:   return data > 14;
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit vs_ctrl_word(int addr);
    return addr >= 'h4000 && addr < 'h4000 + 'h400 * NUM_CHANNELS && (addr % 'h400) == 'h0D8;
  endfunction

  // A leader that is not a channel of the build, whatever the other bits
  function automatic bit leader_refused(int addr, logic [31:0] data);
    return vs_ctrl_word(addr) && 32'(data[2:0]) >= NUM_CHANNELS;
  endfunction

  function automatic bit pulse_ctrl_word(int addr);
    return addr >= 'h4000 && addr < 'h4000 + 'h400 * NUM_CHANNELS && (addr % 'h400) == 'h0DC;
  endfunction

  // SEL written while the shadow enables pulsed operation, or the reverse
  function automatic bit sel_pulsed_refused(int addr, logic [31:0] data);
    int c;
    c = addr - (addr % 'h400);
    return ch_ctrl_word(addr) && data[1:0] == 2'd2 && shadow_m[c+'h0DC][0];
  endfunction

  function automatic bit pulsed_sel_refused(int addr, logic [31:0] data);
    int c;
    c = addr - (addr % 'h400);
    return pulse_ctrl_word(addr) && data[0] && shadow_m[c][1:0] == 2'd2;
  endfunction

  function automatic bit value_refused(int addr, logic [31:0] data);
    return (ch_ctrl_word(addr) && data[1:0] == 2'd3) || ff_range_refused(addr, data)
        || leader_refused(addr, data) || sel_pulsed_refused(addr, data)
        || pulsed_sel_refused(addr, data);
  endfunction

  function automatic bit table_window(logic [17:0] addr);
    return addr[17:16] == 2'b01 && addr[15:13] < NUM_CHANNELS;
  endfunction

  function automatic bit pulse_window(logic [17:0] addr);
    return addr[17:14] == 4'b0111 && addr[13:11] < NUM_CHANNELS;
  endfunction

  function automatic logic [17:0] pulse_address(int k, bit half, int segment, int word);
    return 18'h1_C000 + 18'(k * 'h800) + 18'(half * 'h400) + 18'(segment * 'h10) + 18'(word * 4);
  endfunction

  function automatic logic [31:0] table_pattern(int k, int word);
    return {4'(k), 4'hF, 12'(word * 5 + 1), 1'b0, 11'(word)};
  endfunction

  function automatic logic [31:0] table_word(int k, int word);
    int key;
    key = k * 4096 + word;
    return table_m.exists(key) ? table_m[key] : table_pattern(k, word);
  endfunction

  function automatic taps_t taps_pack(bit active, int base);
    taps_t taps;
    logic [31:0] w;
    for (int t = 0; t < 3; t++) begin
      w = bank_word(active, base + 8 * t);
      taps[t].re = w[17:0];
      w = bank_word(active, base + 8 * t + 4);
      taps[t].im = w[17:0];
    end
    return taps;
  endfunction

  function automatic ctrl_bank_t ctrl_pack();
    ctrl_bank_t b;
    logic [31:0] w;
    w = active_m['h1000];
    b.pll_enable = w[0];
    w = active_m['h1004];
    b.pll_kp = w[15:0];
    w = active_m['h1008];
    b.pll_ki = w[15:0];
    b.pll_corr_limit = active_m['h100C];
    w = active_m['h1010];
    b.pll_lock_threshold = w[17:0];
    b.mon_low = active_m['h1014];
    b.mon_high = active_m['h1018];
    w = active_m['h101C];
    b.mon_debounce = w[15:0];
    w = active_m['h1020];
    b.hold_history = w[2:0];
    w = active_m['h1024];
    b.hold_qualify = w[15:0];
    b.ref_taps = taps_pack(1'b1, 'h1040);
    for (int i = 0; i < MAX_INPUTS; i++) begin
      b.fe_trim[i] = i < NUM_INPUTS ? active_m['h1080+4*i] : 32'h8000_0000;
    end
    return b;
  endfunction

  function automatic synth_bank_t synth_pack(bit active);
    synth_bank_t b;
    logic [31:0] w;
    w = bank_word(active, 'h2004);
    b.freq = {w[15:0], bank_word(active, 'h2000)};
    b.rot_step = bank_word(active, 'h2008);
    w = bank_word(active, 'h200C);
    b.rot_count = w[15:0];
    w = bank_word(active, 'h2010);
    b.rot_interval = w[15:0];
    w = bank_word(active, 'h2014);
    b.rot_start = w[0];
    return b;
  endfunction

  function automatic chan_bank_t chan_pack(int k, bit active);
    chan_bank_t b;
    logic [31:0] w;
    int c;
    c = chan_base(k);
    w = bank_word(active, c + 'h000);
    b.mode = loop_mode_e'(w[1:0]);
    w = bank_word(active, c + 'h004);
    b.sp_amp = w[17:0];
    w = bank_word(active, c + 'h008);
    b.sp_phase = w[17:0];
    w = bank_word(active, c + 'h00C);
    b.ramp_amp_step = w[17:0];
    w = bank_word(active, c + 'h010);
    b.ramp_phase_step = w[17:0];
    w = bank_word(active, c + 'h014);
    b.kp_re = w[15:0];
    w = bank_word(active, c + 'h018);
    b.kp_im = w[15:0];
    w = bank_word(active, c + 'h01C);
    b.ki_re = w[15:0];
    w = bank_word(active, c + 'h020);
    b.ki_im = w[15:0];
    w = bank_word(active, c + 'h024);
    b.ap_kp_amp = w[15:0];
    w = bank_word(active, c + 'h028);
    b.ap_kp_phase = w[15:0];
    w = bank_word(active, c + 'h02C);
    b.ap_ki_amp = w[15:0];
    w = bank_word(active, c + 'h030);
    b.ap_ki_phase = w[15:0];
    w = bank_word(active, c + 'h034);
    b.int_limit = w[16:0];
    w = bank_word(active, c + 'h038);
    b.out_limit = w[16:0];
    w = bank_word(active, c + 'h03C);
    b.ratio.p = w[4:0];
    b.ratio.q = w[12:8];
    b.ratio.align = w[20:16];
    b.cav_taps = taps_pack(active, c + 'h040);
    b.fwd_taps = taps_pack(active, c + 'h058);
    w = bank_word(active, c + 'h070);
    b.collapse_threshold = w[17:0];
    w = bank_word(active, c + 'h074);
    b.collapse_frames = w[15:0];
    w = bank_word(active, c + 'h078);
    b.fwd_threshold = w[17:0];
    w = bank_word(active, c + 'h07C);
    b.fwd_frames = w[15:0];
    w = bank_word(active, c + 'h080);
    b.tuner_enable = w[0];
    b.tuner_avg_log2 = w[7:4];
    w = bank_word(active, c + 'h084);
    b.tuner_setpoint = w[17:0];
    w = bank_word(active, c + 'h088);
    b.tuner_deadband = w[17:0];
    w = bank_word(active, c + 'h08C);
    b.tuner_pulse_width = w[15:0];
    b.tuner_interval = w[31:16];
    w = bank_word(active, c + 'h090);
    b.tuner_min_amp = w[17:0];
    w = bank_word(active, c + 'h094);
    b.capture_source = capture_source_e'(w[1:0]);
    b.capture_decim_log2 = w[7:4];
    b.capture_post_count = w[27:16];
    w = bank_word(active, c + 'h098);
    b.sel_phase = w[17:0];
    w = bank_word(active, c + 'h09C);
    b.sel_delay = w[15:0];
    w = bank_word(active, c + 'h0A0);
    b.sel_min_amp = w[17:0];
    w = bank_word(active, c + 'h0A4);
    b.sel_avg_log2 = w[3:0];
    b.sel_window = bank_word(active, c + 'h0A8);
    b.sel_tuner_deadband = bank_word(active, c + 'h0AC);
    w = bank_word(active, c + 'h0B0);
    b.ff.enable = w[0];
    b.ff.learn = w[1];
    b.ff.smooth = w[2];
    w = bank_word(active, c + 'h0B4);
    b.ff.entry_log2 = w[2:0];
    w = bank_word(active, c + 'h0B8);
    b.ff.length = w[10:0];
    w = bank_word(active, c + 'h0BC);
    b.ff.delay = w[15:0];
    w = bank_word(active, c + 'h0C0);
    b.ff.advance = w[5:0];
    w = bank_word(active, c + 'h0C4);
    b.ff.gain_re = w[15:0];
    w = bank_word(active, c + 'h0C8);
    b.ff.gain_im = w[15:0];
    w = bank_word(active, c + 'h0CC);
    b.ff.leak = w[3:0];
    w = bank_word(active, c + 'h0D0);
    b.ff.limit = w[16:0];
    w = bank_word(active, c + 'h0D4);
    b.ff.err_limit = w[17:0];
    w = bank_word(active, c + 'h0D8);
    b.vs_leader = w[2:0];
    b.vs_shift = w[5:4];
    w = bank_word(active, c + 'h0DC);
    b.pulse.enable = w[0];
    b.pulse.capture = w[1];
    w = bank_word(active, c + 'h0E0);
    b.pulse.delay = w[15:0];
    return b;
  endfunction

  function automatic void refresh_expect();
    ctrl_expect = ctrl_pack();
    synth_active_expect = synth_pack(1'b1);
    synth_shadow_expect = synth_pack(1'b0);
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      chan_active_expect[k] = chan_pack(k, 1'b1);
      chan_shadow_expect[k] = chan_pack(k, 1'b0);
    end
    model_dirty = 1'b0;
  endfunction

  function automatic void model_reset();
    foreach (map_q[i]) begin
      if (map_q[i].kind == KIND_BANK) begin
        shadow_m[map_q[i].addr] = map_q[i].reset;
        active_m[map_q[i].addr] = map_q[i].reset;
      end else if (map_q[i].kind == KIND_RW) begin
        rw_m[map_q[i].addr] = map_q[i].reset;
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      pending_m[b] = 1'b0;
      commit_expect[b] = 1'b0;
    end
    rot_start_clear = 1'b0;
    status_m = '0;
    ovr_m = '0;
    timestamp_hi_m = '0;
    freq_hi_m = '0;
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      chan_status_m[k] = '0;
      trip_time_hi_m[k] = '0;
      cmd_expect[k] = '0;
      table_age[k] = -1;
    end
    trigger_expect = 1'b0;
    window_wait = 0;
    setup_seen = 1'b0;
    since_release = 1'b1;
    model_dirty = 1'b1;
  endfunction

  // Register value as the unit inputs present it
  function automatic logic [31:0] input_value(int addr);
    int k;
    int offset;
    logic [31:0] v;
    v = '0;
    if (addr < 'h1000) begin
      case (addr)
        'h020:   v = timing.timestamp[31:0];
        'h028:   v = dropout_count;
        'h030: begin
          v[0] = pll_status.locked;
          v[1] = pll_status.hold;
          v[2] = pll_status.ref_present;
          v[3] = active_m['h1000][0];
        end
        'h034:   v = pll_status.freq_applied[31:0];
        'h03C:   v = {{14{pll_status.detector[17]}}, pll_status.detector};
        'h040:   v = pll_status.ref_power;
        'h044: begin
          v[0] = rot_status.busy;
          v[31:16] = rot_status.remaining;
        end
        default: v = '0;
      endcase
    end else begin
      k = (addr - 'h4000) / 'h400;
      offset = (addr - 'h4000) % 'h400;
      case (offset)
        'h108: begin
          v[0] = chan_status[k].tripped;
          v[1] = chan_status[k].established;
          v[2] = active_m[chan_base(k)][0];
          v[3] = chan_status[k].capture_frozen;
          v[4] = chan_status[k].tuner_moving;
          v[5] = load_request(k);
          v[6] = active_m[chan_base(k)][1];
          v[7] = chan_status[k].sel_valid;
          v[8] = chan_status[k].sel_in_window;
          v[10:9] = chan_status[k].vs_role;
        end
        'h10C:   v = {24'd0, chan_status[k].causes, chan_status[k].first_cause};
        'h110:   v = chan_status[k].trip_time[31:0];
        'h120:   v = {20'd0, chan_status[k].capture_pointer};
        'h124:   v = chan_status[k].tuner_steps;
        'h128:   v = {14'd0, chan_status[k].cavity.amp};
        'h12C:   v = {14'd0, chan_status[k].cavity.phase};
        'h130:   v = {14'd0, chan_status[k].forward.amp};
        'h134:   v = {14'd0, chan_status[k].forward.phase};
        'h138:   v = {{14{chan_status[k].drive.i[17]}}, chan_status[k].drive.i};
        'h13C:   v = {{14{chan_status[k].drive.q[17]}}, chan_status[k].drive.q};
        'h140:   v = chan_status[k].sel_freq;
        'h148: begin
          v[2:0] = chan_status[k].ff.state;
          v[4] = chan_status[k].ff.active_half;
          v[5] = chan_status[k].ff.pending;
          v[6] = chan_status[k].ff.busy;
        end
        'h14C:   v = {chan_status[k].ff.learned, chan_status[k].ff.pulses};
        'h150: begin
          v[0] = chan_status[k].ff.cause.trip;
          v[1] = chan_status[k].ff.cause.mode;
          v[2] = chan_status[k].ff.cause.hold;
          v[3] = chan_status[k].ff.cause.err_limit;
          v[4] = chan_status[k].ff.cause.clear;
          v[5] = chan_status[k].ff.cause.disabled;
          v[6] = chan_status[k].ff.cause.ratio;
          v[7] = chan_status[k].ff.cause.pulse;
        end
        'h154:   v = {14'd0, chan_status[k].vsum.amp};
        'h158:   v = {14'd0, chan_status[k].vsum.phase};
        'h160: begin
          v[1:0] = chan_status[k].pulse.state;
          v[13:8] = chan_status[k].pulse.segment;
          v[16] = chan_status[k].pulse.active_half;
          v[17] = chan_status[k].pulse.valid;
          v[18] = chan_status[k].pulse.pending;
          v[19] = chan_status[k].pulse.busy;
        end
        'h164:   v = chan_status[k].pulse.count;
        default: v = '0;
      endcase
    end
    return v;
  endfunction

  function automatic logic [31:0] pending_word();
    logic [31:0] v;
    v = '0;
    v[0] = pending_m[0];
    v[1] = pending_m[1];
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      v[8+k] = pending_m[2+k];
    end
    return v;
  endfunction

  function automatic logic [31:0] read_value(entry_t e);
    int k;
    k = (e.addr - 'h4000) / 'h400;
    case (e.kind)
      KIND_CONST: return e.reset;
      KIND_RO, KIND_LOAD: return input_value(e.addr);
      KIND_HI: begin
        if (e.addr == 'h024) return timestamp_hi_m;
        if (e.addr == 'h038) return {16'd0, freq_hi_m};
        return trip_time_hi_m[k];
      end
      KIND_RW: return rw_m[e.addr];
      KIND_W1C: begin
        if (e.addr == 'h010) return {27'd0, status_m};
        if (e.addr == 'h018) return 32'(ovr_m);
        return 32'(chan_status_m[k]);
      end
      KIND_BANK: return extend(shadow_m[e.addr], e);
      KIND_COMMIT: return pending_word();
      default: return '0;
    endcase
  endfunction

  function automatic logic [31:0] window_data(int k, logic [11:0] addr);
    return {4'(k), 4'hC, 12'(addr * 7 + 3), addr};
  endfunction

  // PER-CLOCK CHECK AND MODEL STEP
  // Runs mid-clock, when every input of the clock is stable, and then advances the model
  // through the edge that ends the clock.
  bit started = 1'b0;

  always @(negedge clk) begin
    if (started) check_and_step();
  end

  always @(posedge clk) begin
    started <= 1'b1;
  end

  task automatic check_and_step();
    bit                      access;
    bit                      no_setup;
    bit                      complete;
    bit                      copy         [   NUM_BANKS];
    bit                      refuse       [NUM_CHANNELS];
    bit                      boundary;
    bit                      window;
    bit                      in_table;
    bit                      in_pulse;
    int                      tk;
    int                      pk;
    int                      k;
    int                      word;
    entry_t                  e;
    bit                      found;
    bit                      err;
    logic   [          31:0] data;
    bit                      write_ok;
    bit                      request      [   NUM_BANKS];
    logic   [           4:0] status_clear;
    logic   [           4:0] status_event;
    logic   [NUM_INPUTS-1:0] ovr_clear;
    logic   [CH_STATUS_BITS-1:0] chan_clear [NUM_CHANNELS];
    bit                      irq_expect;
    bit                      load_expect  [NUM_CHANNELS];

    if (!rst_n) begin
      model_reset();
      refresh_expect();
      if (pready !== 1'b0) fail("pready high in reset");
      if (irq !== 1'b0) fail("irq high in reset");
      if (ctrl_commit !== 1'b0 || synth_commit !== 1'b0 || chan_commit !== '0) begin
        fail("commit strobe in reset");
      end
      if (ff_trigger !== 1'b0) fail("feedforward trigger in reset");
      if (ctrl_active !== ctrl_expect) fail("control bank not at reset");
      if (synth_active !== synth_active_expect) fail("synthesizer bank not at reset");
      for (int j = 0; j < NUM_CHANNELS; j++) begin
        if (chan_active[j] !== chan_active_expect[j]) fail("channel bank not at reset");
        if (capture_read[j].req !== 1'b0) fail("capture request in reset");
        if (ff_access[j].req !== 1'b0) fail("table request in reset");
        if (pulse_access[j].req !== 1'b0) fail("pulse table request in reset");
        if (tuner_load[j] !== 1'b0) fail("tuner load in reset");
        load_pending[j] = 1'b0;
      end
      ctrl_active_prev  = ctrl_active;
      synth_active_prev = synth_active;
      for (int j = 0; j < NUM_CHANNELS; j++) chan_active_prev[j] = chan_active[j];
      return;
    end

    if (model_dirty) refresh_expect();

    // banks, strobes and handshakes
    if (ctrl_active !== ctrl_expect) fail("control active bank differs from the model");
    if (synth_active !== synth_active_expect) fail("synthesizer active bank differs");
    if (synth_shadow !== synth_shadow_expect) fail("synthesizer shadow differs");
    if (synth_pending !== pending_m[1]) fail("synth_pending differs");
    if (ctrl_commit !== commit_expect[0]) fail("ctrl_commit differs");
    if (synth_commit !== commit_expect[1]) fail("synth_commit differs");
    for (int j = 0; j < NUM_CHANNELS; j++) begin
      if (chan_active[j] !== chan_active_expect[j])
        fail($sformatf("channel %0d active bank differs", j));
      if (chan_shadow[j] !== chan_shadow_expect[j])
        fail($sformatf("channel %0d shadow differs", j));
      if (chan_commit[j] !== commit_expect[2+j]) fail($sformatf("chan_commit[%0d] differs", j));
      if (chan_load_req[j] !== load_request(j)) begin
        fail($sformatf("chan_load_req[%0d] is %b, model %b", j, chan_load_req[j], load_request(j)));
      end
      if (watch_load_req && chan_load_req[j] !== 1'b0) begin
        fail($sformatf("chan_load_req[%0d] raised with SEL active or committed", j));
      end
      if (chan_cmd[j] !== cmd_expect[j]) begin
        fail($sformatf("chan_cmd[%0d] is %b, model %b", j, chan_cmd[j], cmd_expect[j]));
      end
      if (chan_cmd[j].ff_clear === 1'b1) n_ff_clear++;
      if (chan_cmd[j].pulse_swap === 1'b1) n_pulse_swap++;
    end
    if (ff_trigger !== trigger_expect) begin
      fail($sformatf("ff_trigger is %b, model %b", ff_trigger, trigger_expect));
    end
    if (ff_trigger === 1'b1) n_ff_trigger++;

    // atomicity, seen from the outputs alone
    if (ctrl_active !== ctrl_active_prev && !ctrl_commit)
      fail("control bank moved without a commit");
    if (synth_active !== synth_active_prev && !synth_commit) begin
      if (!(synth_active_prev.rot_start && !synth_active.rot_start
            && {synth_active.freq, synth_active.rot_step, synth_active.rot_count, synth_active.rot_interval}
               == {synth_active_prev.freq, synth_active_prev.rot_step, synth_active_prev.rot_count,
                   synth_active_prev.rot_interval})) begin
        fail("synthesizer bank moved without a commit");
      end
    end
    for (int j = 0; j < NUM_CHANNELS; j++) begin
      if (chan_active[j] !== chan_active_prev[j] && !chan_commit[j])
        fail("channel bank moved without a commit");
      chan_active_prev[j] = chan_active[j];
    end
    ctrl_active_prev = ctrl_active;
    synth_active_prev = synth_active;

    // interrupt
    irq_expect = |(status_m & rw_m['h014][4:0]) || |(ovr_m & rw_m['h01C][NUM_INPUTS-1:0]);
    for (int j = 0; j < NUM_CHANNELS; j++) begin
      irq_expect = irq_expect
                 || |(chan_status_m[j] & rw_m[chan_base(j)+'h104][CH_STATUS_BITS-1:0]);
    end
    if (irq !== irq_expect) fail($sformatf("irq %b, model %b", irq, irq_expect));

    // copies at this edge
    copy[0] = pending_m[0] && timing.slot_last;
    copy[1] = pending_m[1] && synth_land;
    // a ratio change with SEL on either side is refused at the slot boundary, whatever the hold
    for (int j = 0; j < NUM_CHANNELS; j++) begin
      bit sel_refuse;
      boundary  = ratio_change(j) ? chan_land[j] : timing.slot_last;
      copy[2+j] = pending_m[2+j] && boundary;
      sel_refuse = pending_m[2+j] && ratio_change(j) && timing.slot_last
                 && (sel_mode(1'b1, j) || sel_mode(1'b0, j));
      refuse[j] = (pending_m[2+j] && ratio_change(j) && chan_refuse[j] && !chan_land[j])
                || sel_refuse;
      if ((chan_refuse[j] || chan_land[j]) && !load_request(j))
        fail("bench landed or refused a channel without a load");
      if (sel_refuse) begin
        if (sel_mode(1'b1, j) && sel_mode(1'b0, j)) n_sel_refuse_both++;
        else if (sel_mode(1'b1, j)) n_sel_refuse_active++;
        else n_sel_refuse_shadow++;
        if (hold && ctrl_active.pll_enable) n_sel_refuse_hold++;
      end
      if (copy[2+j] && (sel_mode(1'b1, j) || sel_mode(1'b0, j))) n_sel_copy++;
      if (copy[2+j] && ratio_change(j)) n_ratio_land++;
      if (copy[2+j] && shadow_m[chan_base(j)+'h0D8] != active_m[chan_base(j)+'h0D8])
        n_leader_copy++;
    end
    if (pending_m[1] && timing.slot_last && !synth_land) n_deferred++;

    // transfer
    access = psel && penable;
    no_setup = access && !setup_seen;
    complete = 1'b0;
    write_ok = 1'b0;
    status_clear = '0;
    ovr_clear = '0;
    for (int b = 0; b < NUM_BANKS; b++) request[b] = 1'b0;
    for (int j = 0; j < NUM_CHANNELS; j++) begin
      chan_clear[j]  = '0;
      load_expect[j] = 1'b0;
    end
    window = paddr[17] && (paddr[16:14] < NUM_CHANNELS);
    k = paddr[16:14];
    for (int j = 0; j < NUM_CHANNELS; j++) begin
      bit want;
      want = access && !no_setup && window && !pwrite && k == j && window_wait == 0;
      if (capture_read[j].req !== want)
        fail($sformatf("capture request %0d is %b", j, capture_read[j].req));
      if (want && capture_read[j].addr !== paddr[13:2]) fail("capture request address");
    end

    // table requests, only in the first access clock and never for a partial write
    in_table = table_window(paddr);
    tk = paddr[15:13];
    for (int j = 0; j < NUM_CHANNELS; j++) begin
      bit want;
      want = access && !no_setup && in_table && tk == j && window_wait == 0
           && (!pwrite || pstrb == 4'hF);
      if (ff_access[j].req !== want) begin
        fail($sformatf("table request %0d is %b, model %b", j, ff_access[j].req, want));
      end
      if (want) begin
        if (ff_access[j].write !== pwrite || ff_access[j].entry !== paddr[12:3]
            || ff_access[j].q_word !== paddr[2] || (pwrite && ff_access[j].wdata !== pwdata)) begin
          fail($sformatf("table request %0d fields %h for %s %h", j, ff_access[j],
                         pwrite ? "write" : "read", paddr));
        end
      end
    end

    // pulse table requests, likewise
    in_pulse = pulse_window(paddr);
    pk = paddr[13:11];
    for (int j = 0; j < NUM_CHANNELS; j++) begin
      bit want;
      want = access && !no_setup && in_pulse && pk == j && window_wait == 0
           && (!pwrite || pstrb == 4'hF);
      if (pulse_access[j].req !== want) begin
        fail($sformatf("pulse table request %0d is %b, model %b", j, pulse_access[j].req, want));
      end
      if (want) begin
        if (pulse_access[j].write !== pwrite || pulse_access[j].half !== paddr[10]
            || pulse_access[j].segment !== paddr[9:4] || pulse_access[j].word !== paddr[3:2]
            || (pwrite && pulse_access[j].wdata !== pwdata)) begin
          fail($sformatf("pulse table request %0d fields %h for %s %h", j, pulse_access[j],
                         pwrite ? "write" : "read", paddr));
        end
      end
    end

    if (!access) begin
      if (pready !== 1'b0 || pslverr !== 1'b0) fail("response outside an access phase");
      window_wait = 0;
    end else if (no_setup) begin
      complete = 1'b1;
      window_wait = 0;
      n_no_setup++;
      if (window) n_no_setup_window++;
      if (since_release) n_no_setup_release++;
      if (pready !== 1'b1 || pslverr !== 1'b1) begin
        fail($sformatf("%s %h without a setup phase: pready %b, pslverr %b, expected 1 1",
                       pwrite ? "write" : "read", paddr, pready, pslverr));
      end
      if (!pwrite && prdata !== '0) begin
        fail($sformatf("read %h without a setup phase: %h, expected zero", paddr, prdata));
      end
    end else if (window) begin
      if (window_wait < 2) begin
        if (pready !== 1'b0) fail($sformatf("window ready after %0d wait states", window_wait));
        window_wait++;
      end else begin
        window_wait = 0;
        complete = 1'b1;
        if (pready !== 1'b1) fail("window not ready after 2 wait states");
        if (pwrite) begin
          if (pslverr !== 1'b1) fail("window write without error");
        end else begin
          if (pslverr !== 1'b0) fail("window read with error");
          if (prdata !== window_data(k, paddr[13:2])) begin
            fail($sformatf("window %0d read %h, expected %h", k, prdata, window_data(k, paddr[13:2])
                 ));
          end
          n_window_read++;
        end
      end
    end else if (in_table) begin
      if (window_wait < TABLE_WAITS) begin
        if (pready !== 1'b0) fail($sformatf("table ready after %0d wait states", window_wait));
        window_wait++;
      end else begin
        window_wait = 0;
        complete = 1'b1;
        if (pready !== 1'b1) fail("table not ready after 6 wait states");
        if (pwrite) begin
          err = pstrb != 4'hF || table_refused_m[tk];
          if (pstrb != 4'hF) n_table_partial++;
          else if (table_refused_m[tk]) n_table_refused++;
          else n_table_write++;
          if (pslverr !== err) begin
            fail($sformatf("table write %h: pslverr %b, model %b", paddr, pslverr, err));
          end
        end else begin
          if (pslverr !== 1'b0) fail($sformatf("table read %h with error", paddr));
          if (prdata !== table_rdata_m[tk]) begin
            fail($sformatf("table read %h: %h, channel gave %h", paddr, prdata, table_rdata_m[tk]));
          end
          n_table_read++;
        end
      end
    end else if (in_pulse) begin
      if (window_wait < PULSE_WAITS) begin
        if (pready !== 1'b0)
          fail($sformatf("pulse table ready after %0d wait states", window_wait));
        window_wait++;
      end else begin
        window_wait = 0;
        complete = 1'b1;
        if (pready !== 1'b1) fail("pulse table not ready after 5 wait states");
        if (pwrite) begin
          err = pstrb != 4'hF || pulse_refused_m[pk];
          if (pstrb != 4'hF) n_pulse_partial++;
          else if (pulse_refused_m[pk]) n_pulse_refused++;
          else n_pulse_write++;
          if (pslverr !== err) begin
            fail($sformatf("pulse table write %h: pslverr %b, model %b", paddr, pslverr, err));
          end
        end else begin
          if (pslverr !== 1'b0) fail($sformatf("pulse table read %h with error", paddr));
          if (prdata !== pulse_rdata_m[pk]) begin
            fail($sformatf("pulse table read %h: %h, channel gave %h", paddr, prdata,
                           pulse_rdata_m[pk]));
          end
          n_pulse_read++;
        end
      end
    end else begin
      if (pready !== 1'b1) fail("register access not ready at once");
      complete = 1'b1;
      word  = paddr >> 2;
      found = map_index.exists(word);
      err   = 1'b0;
      data  = '0;
      if (!found) begin
        err = 1'b1;
        n_unmapped++;
        if (paddr[17:16] == 2'b01) n_table_outside++;
        if (paddr[17:14] == 4'b0111) n_pulse_outside++;
      end else begin
        e = map_q[map_index[word]];
        if (!pwrite) begin
          data = read_value(e);
        end else if (pstrb != 4'hF) begin
          err = 1'b1;
          n_partial++;
        end else begin
          case (e.kind)
            KIND_CONST, KIND_RO, KIND_HI: begin
              err = 1'b1;
              n_ro_write++;
            end
            KIND_BANK: begin
              if (value_refused(e.addr, pwdata)) begin
                err = 1'b1;
                if (sel_pulsed_refused(e.addr, pwdata)) n_sel_pulsed++;
                else if (pulsed_sel_refused(e.addr, pwdata)) n_pulsed_sel++;
                else if (ch_ctrl_word(e.addr)) n_reserved_mode++;
                else if (vs_ctrl_word(e.addr)) n_leader_refused++;
                else n_range_refused++;
              end else if (pending_m[e.bank] && !copy[e.bank]) begin
                err = 1'b1;
                n_refused_write++;
              end else if (copy[e.bank]) begin
                n_write_in_copy++;
              end
            end
            KIND_COMMIT: begin
              for (int j = 0; j < 6; j++) begin
                if (pwdata[8+j] && (j >= NUM_CHANNELS || !ratio_valid(
                        shadow_m[chan_base(j)+'h03C]
                    ))) begin
                  err = 1'b1;
                end
              end
              if (err) n_commit_error++;
            end
            default: ;
          endcase
        end
      end
      if (pslverr !== err) begin
        fail($sformatf("%s %h: pslverr %b, model %b", pwrite ? "write" : "read", paddr, pslverr, err
             ));
      end
      if (!pwrite && prdata !== data) begin
        fail($sformatf(
             "read %h (%s): %h, model %h", paddr, found ? map_name[word] : "unmapped", prdata, data
             ));
      end
      write_ok = pwrite && !err;
      if (write_ok && e.kind == KIND_LOAD) begin
        load_expect[(e.addr-'h4000)/'h400] = 1'b1;
        n_tuner_load++;
        load_value_pending = pwdata;
      end

      // side effects of a completed read
      if (!pwrite && !err) begin
        if (e.addr == 'h020) timestamp_hi_m = timing.timestamp[63:32];
        if (e.addr == 'h034) freq_hi_m = pll_status.freq_applied[47:32];
        for (int j = 0; j < NUM_CHANNELS; j++) begin
          if (e.addr == chan_base(j) + 'h110) trip_time_hi_m[j] = chan_status[j].trip_time[63:32];
        end
      end
    end

    // the load leaves in the clock after completion, with the written word
    for (int j = 0; j < NUM_CHANNELS; j++) begin
      if (tuner_load[j] !== load_pending[j]) begin
        fail($sformatf("tuner_load[%0d] is %b, model %b", j, tuner_load[j], load_pending[j]));
      end
      if (load_pending[j] && tuner_load_value !== load_value_pending) begin
        fail($sformatf("tuner load value %h, written %h", tuner_load_value, load_value_pending));
      end
      load_pending[j] = load_expect[j];
    end

    // NEXT STATE
    if (complete) begin
      setup_seen = 1'b0;
      since_release = 1'b0;
    end else if (psel && !penable) begin
      setup_seen = 1'b1;
    end

    // copies see the shadow from before a write of this clock
    if (copy[0] || copy[1] || rot_start_clear) model_dirty = 1'b1;
    if (rot_start_clear) begin
      active_m['h2014] = '0;
      rot_start_clear  = 1'b0;
    end
    foreach (map_q[i]) begin
      if (map_q[i].kind == KIND_BANK && copy[map_q[i].bank]) begin
        active_m[map_q[i].addr] = shadow_m[map_q[i].addr];
      end
    end
    if (copy[1]) begin
      shadow_m['h2014] = '0;
      rot_start_clear  = 1'b1;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      commit_expect[b] = copy[b];
      if (copy[b]) begin
        n_copy[b]++;
        model_dirty = 1'b1;
      end
    end

    for (int j = 0; j < NUM_CHANNELS; j++) cmd_expect[j] = '0;
    trigger_expect = 1'b0;
    if (write_ok) begin
      case (e.kind)
        KIND_RW: rw_m[e.addr] = pwdata & e.mask;
        KIND_BANK: begin
          shadow_m[e.addr] = pwdata & e.mask;
          model_dirty = 1'b1;
        end
        KIND_W1C: begin
          if (e.addr == 'h010) status_clear = pwdata[4:0];
          else if (e.addr == 'h018) ovr_clear = pwdata[NUM_INPUTS-1:0];
          else chan_clear[(e.addr-'h4000)/'h400] = pwdata[CH_STATUS_BITS-1:0];
        end
        KIND_ACT: begin
          if (e.addr == 'h048) begin
            trigger_expect = pwdata[0];
          end else begin
            k = (e.addr - 'h4000) / 'h400;
            case (e.addr - chan_base(k))
              'h118: cmd_expect[k].rearm = pwdata[0];
              'h11C: begin
                cmd_expect[k].capture_trigger = pwdata[0];
                cmd_expect[k].capture_rearm   = pwdata[1];
              end
              'h144: cmd_expect[k].ff_clear = pwdata[0];
              'h15C: cmd_expect[k].pulse_swap = pwdata[0];
              default: fail("unknown action register");
            endcase
          end
        end
        KIND_COMMIT: begin
          request[0] = pwdata[0];
          request[1] = pwdata[1];
          for (int j = 0; j < NUM_CHANNELS; j++) request[2+j] = pwdata[8+j];
        end
        default: ;
      endcase
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      if (pending_m[b]) begin
        if (copy[b] || (b >= 2 && refuse[b-2])) begin
          pending_m[b] = 1'b0;
          model_dirty  = 1'b1;
        end
      end else if (request[b]) begin
        pending_m[b] = 1'b1;
      end
    end

    // sticky status, an event in the clearing clock wins
    status_event = {
      pll_events.rot_refused,
      pll_events.rot_done,
      pll_events.ref_return,
      pll_events.ref_loss,
      pll_events.unlock
    };
    if ((status_clear & status_event) != 0 || (ovr_clear & overrange) != 0) n_w1c_event++;
    status_m = (status_m & ~status_clear) | status_event;
    ovr_m = (ovr_m & ~ovr_clear) | overrange;
    for (int j = 0; j < NUM_CHANNELS; j++) begin
      logic [CH_STATUS_BITS-1:0] ev;
      ev = {
        chan_events[j].capture_replaced,
        chan_events[j].pulse.refused,
        chan_events[j].pulse.stopped,
        chan_events[j].pulse.ended,
        chan_events[j].rearm_group,
        chan_events[j].group_trip,
        chan_events[j].vs_overflow,
        chan_events[j].ff.refused,
        chan_events[j].ff.dropped,
        chan_events[j].ff.learned,
        chan_events[j].sel_in_window,
        chan_events[j].tuner_limit,
        chan_events[j].capture_frozen,
        chan_events[j].ratio_refused | refuse[j],
        chan_events[j].rearm_refused,
        chan_events[j].trip
      };
      if (refuse[j]) n_refuse++;
      if ((chan_clear[j] & ev) != 0) n_w1c_event++;
      if ((chan_clear[j] & ev & 16'h01C0) != 0) n_ff_event++;
      if ((chan_clear[j] & ev & 16'h0E00) != 0) n_vs_event++;
      if ((chan_clear[j] & ev & 16'hF000) != 0) n_pulse_event++;
      chan_status_m[j] = (chan_status_m[j] & ~chan_clear[j]) | ev;
    end
  endtask

  // UNIT MODELS
  // Timing, unit status and events change just after each edge, and land strobes follow
  // the pending outputs the way the synthesizer raises them.
  always @(posedge clk) begin
    #2;
    drive_units();
  end

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic chan_status_t random_chan_status();
    logic [$bits(chan_status_t)-1:0] bits;
    for (int b = 0; b < $bits(chan_status_t); b += 32) bits = {bits, 32'($urandom)};
    return chan_status_t'(bits);
  endfunction

  // The answer to a request appears in clock a + 6, every clock before it carries noise
  task automatic drive_tables();
    int word;
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      if (!rst_n) table_age[k] = -1;
      else if (table_age[k] >= 0 && table_age[k] < TABLE_WAITS) table_age[k]++;
      if (table_age[k] == TABLE_WAITS) begin
        word = 2 * table_op[k].entry + table_op[k].q_word;
        if (table_op[k].write) begin
          table_refused_m[k] = table_refuse[k];
          table_rdata_m[k] = $urandom;
          if (!table_refuse[k]) table_m[k*4096+word] = table_op[k].wdata;
        end else begin
          table_refused_m[k] = $urandom;
          table_rdata_m[k] = table_word(k, word);
        end
        table_age[k] = TABLE_WAITS + 1;
      end
      if (table_age[k] > TABLE_WAITS) begin
        ff_rdata[k]   = table_rdata_m[k];
        ff_refused[k] = table_refused_m[k];
      end else begin
        ff_rdata[k]   = $urandom;
        ff_refused[k] = $urandom;
      end
    end
  endtask

  // The answer to a request appears in clock a + 5, every clock before it carries noise
  task automatic drive_pulse_tables();
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      if (!rst_n) pulse_age[k] = -1;
      else if (pulse_age[k] >= 0 && pulse_age[k] < PULSE_WAITS) pulse_age[k]++;
      if (pulse_age[k] == PULSE_WAITS) begin
        pulse_rdata_m[k] = pulse_answer_rdata[k];
        pulse_refused_m[k] = pulse_answer_refused[k];
        pulse_age[k] = PULSE_WAITS + 1;
      end
      if (pulse_age[k] > PULSE_WAITS) begin
        pulse_rdata[k]   = pulse_rdata_m[k];
        pulse_refused[k] = pulse_refused_m[k];
      end else begin
        pulse_rdata[k]   = $urandom;
        pulse_refused[k] = $urandom;
      end
    end
  endtask

  function automatic bit pulse_busy();
    return cyc >= 0 && cyc <= PULSE_BUSY_LAST;
  endfunction

  function automatic int pulse_key(int k, bit half, int segment, int word);
    return ((k * 2 + 32'(half)) * 64 + segment) * 4 + word;
  endfunction

  function automatic logic [31:0] pulse_ram_word(int k, bit half, int segment, int word);
    int key;
    key = pulse_key(k, half, segment, word);
    return pulse_ram.exists(key) ? pulse_ram[key] : '0;
  endfunction

  function automatic pulse_status_t pulse_status_of(int k);
    pulse_status_t status;
    status = '0;
    status.state = PULSE_IDLE;
    status.active_half = pulse_active_half[k];
    status.valid = pulse_valid[k];
    status.pending = pulse_pending[k];
    status.busy = pulse_busy();
    status.count = pulse_count[k];
    return status;
  endfunction

  task automatic drive_units();
    bit frozen;
    if (!rst_n) begin
      cyc = -1;
      timing = '0;
    end else begin
      cyc++;
      timing.timestamp   = TIMESTAMP_BASE + 64'(cyc);
      timing.slot_phase  = 4'(cyc);
      timing.frame_phase = 2'(cyc);
      timing.frame_last  = (cyc % 4) == 3;
      timing.slot_last   = (cyc % 16) == 15;
    end

    // capture unit: data two clocks after the request
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      capture_rdata[k] = window_stage[k] ? window_data(k, window_stage_addr[k]) : $urandom;
      window_stage[k] = window_pending[k];
      window_stage_addr[k] = window_addr[k];
      window_pending[k] = 1'b0;
    end
    drive_tables();
    drive_pulse_tables();

    if (quiet || !rst_n) begin
      pll_status = '0;
      rot_status = '0;
      dropout_count = '0;
      chan_status = '0;
      if (fixed_status && rst_n) begin
        for (int k = 0; k < NUM_CHANNELS; k++) chan_status[k] = fixed_chan_status[k];
      end
      pll_events = force_pll_events;
      overrange = force_overrange;
      for (int k = 0; k < NUM_CHANNELS; k++) chan_events[k] = force_chan_events[k];
    end else begin
      pll_status.locked = $urandom;
      pll_status.hold = hold;
      pll_status.ref_present = $urandom;
      pll_status.freq_applied = {$urandom, $urandom};
      pll_status.detector = $urandom;
      pll_status.ref_power = $urandom;
      rot_status = $urandom;
      dropout_count = $urandom;
      for (int k = 0; k < NUM_CHANNELS; k++) begin
        chan_status[k] = random_chan_status();
        chan_events[k] = chance(event_percent) ? chan_events_t'($urandom) : '0;
        chan_events[k] = chan_events[k] | force_chan_events[k];
      end
      pll_events = (chance(event_percent) ? 5'($urandom) : '0) | force_pll_events;
      overrange  = (chance(event_percent) ? NUM_INPUTS'($urandom) : '0) | force_overrange;
      if (random_hold && chance(2)) hold = ~hold;
      for (int k = 0; k < NUM_CHANNELS; k++) begin
        if (chance(pulse_trigger_percent)) pulse_trigger_request[k] = 1'b1;
      end
    end
    if (pulse_live && rst_n) begin
      for (int k = 0; k < NUM_CHANNELS; k++) chan_status[k].pulse = pulse_status_of(k);
    end

    // synthesizer land strobes, never while hold acts
    frozen = hold && ctrl_active.pll_enable;
    synth_land = rst_n && timing.slot_last && synth_pending && !frozen && chance(land_percent);
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      chan_land[k]   = 1'b0;
      chan_refuse[k] = 1'b0;
      if (rst_n && timing.slot_last && chan_load_req[k] && !frozen && chance(land_percent)) begin
        if (chance(refuse_percent)) chan_refuse[k] = 1'b1;
        else chan_land[k] = 1'b1;
      end
    end
  endtask

  // Pulse table requests are decided mid-clock, on the state of the first access clock. A
  // trigger sees the pending bit of its clock before a swap command of that clock sets it.
  always @(negedge clk) begin
    pulse_access_t op;
    logic [19:0] duration;
    bit refused;
    bit pending;
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      if (!rst_n) begin
        pulse_active_half[k] = 1'b0;
        pulse_valid[k] = 1'b0;
        pulse_pending[k] = 1'b0;
        pulse_count[k] = '0;
        pulse_trigger_request[k] = 1'b0;
        for (int w = 0; w < 3; w++) pulse_held[k][w] = '0;
        continue;
      end
      if (pulse_access[k].req === 1'b1) begin
        op = pulse_access[k];
        pulse_requests++;
        if (op.write) begin
          refused = pulse_busy() || pulse_pending[k] || op.half == pulse_active_half[k];
          duration = {pulse_held[k][1][23:18], pulse_held[k][0][31:18]};
          if (op.word == 2'd3 && duration == '0) refused = 1'b1;
          if (!refused && op.word != 2'd3) begin
            pulse_held[k][op.word] = op.wdata & PULSE_WORD_MASK[op.word];
          end else if (!refused) begin
            for (int w = 0; w < 3; w++) begin
              pulse_ram[pulse_key(k, op.half, op.segment, w)] = pulse_held[k][w];
            end
            pulse_ram[pulse_key(k, op.half, op.segment, 3)] = op.wdata & PULSE_WORD_MASK[3];
          end
          pulse_answer_refused[k] = refused;
          pulse_answer_rdata[k] = $urandom;
        end else begin
          pulse_answer_refused[k] = $urandom;
          pulse_answer_rdata[k] = pulse_busy() ? '0
                                : pulse_ram_word(k, op.half, op.segment, op.word);
        end
        pulse_age[k] = 0;
      end
      pending = pulse_pending[k];
      if (pulse_trigger_request[k] && !pulse_busy() && (pulse_valid[k] || pending)) begin
        pulse_count[k]++;
        if (pending) begin
          pulse_active_half[k] = ~pulse_active_half[k];
          pulse_valid[k] = 1'b1;
          pulse_pending[k] = 1'b0;
        end
      end
      pulse_trigger_request[k] = 1'b0;
      if (chan_cmd[k].pulse_swap === 1'b1 && !pending) pulse_pending[k] = 1'b1;
    end
    if (!rst_n) pulse_ram.delete();
  end

  // capture and table requests are seen mid-clock
  always @(negedge clk) begin
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      if (rst_n && capture_read[k].req === 1'b1) begin
        window_pending[k] = 1'b1;
        window_addr[k] = capture_read[k].addr;
      end
      if (rst_n && ff_access[k].req === 1'b1) begin
        table_op[k] = ff_access[k];
        table_age[k] = 0;
        table_refuse[k] = chance(table_refuse_percent);
        table_requests++;
      end
    end
  end

  // APB MASTER
  // Every task starts and ends just after a rising edge, with the setup phase in the first clock.
  task automatic next_clock();
    @(posedge clk);
    #1;
  endtask

  function automatic void drive_request(input bit write, input logic [17:0] addr,
                                        input logic [31:0] data, input logic [3:0] strb);
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : $urandom;
    pstrb = write ? strb : 4'h0;
    pprot = $urandom;
  endfunction

  task automatic apb(input bit write, input logic [17:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    psel = 1'b1;
    penable = 1'b0;
    drive_request(write, addr, data, strb);
    next_clock();
    penable = 1'b1;
    complete_access(rdata, err);
  endtask

  // Waits from the first clock of an access phase for its completion and returns to idle
  task automatic complete_access(output logic [31:0] rdata, output bit err);
    last_waits = 0;
    forever begin
      @(negedge clk);
      rdata = prdata;
      err   = pslverr;
      if (pready === 1'b1 || !rst_n) break;
      last_waits++;
      next_clock();
    end
    next_clock();
    psel = 1'b0;
    penable = 1'b0;
    paddr = $urandom;
    pwrite = $urandom;
  endtask

  // Access phase in the first clock, with no setup phase before it. Called straight after
  // another task it follows that transfer's completion, and psel stays high.
  task automatic apb_no_setup(input bit write, input logic [17:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    psel = 1'b1;
    penable = 1'b1;
    drive_request(write, addr, data, strb);
    complete_access(rdata, err);
  endtask

  task automatic write(input logic [17:0] addr, input logic [31:0] data,
                       input bit expect_err = 1'b0);
    logic [31:0] rdata;
    bit err;
    apb(1'b1, addr, data, 4'hF, rdata, err);
    if (err !== expect_err)
      fail($sformatf("write %h: error %b, expected %b", addr, err, expect_err));
  endtask

  task automatic read(input logic [17:0] addr, output logic [31:0] data,
                      input bit expect_err = 1'b0);
    bit err;
    apb(1'b0, addr, '0, 4'h0, data, err);
    if (err !== expect_err)
      fail($sformatf("read %h: error %b, expected %b", addr, err, expect_err));
  endtask

  task automatic read_expect(input logic [17:0] addr, input logic [31:0] value);
    logic [31:0] data;
    read(addr, data);
    if (data !== value) fail($sformatf("read %h: %h, expected %h", addr, data, value));
  endtask

  task automatic idle(int clocks);
    repeat (clocks) next_clock();
  endtask

  // wait so that the next clock has the given slot phase
  task automatic to_phase(int phase);
    do begin
      next_clock();
    end while (((cyc + 1) % 16) != phase);
  endtask

  task automatic reset_block(int clocks);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    idle(clocks);
    rst_n = 1'b1;
  endtask

  // Setup phase and the first access clock, left for the caller to complete or abandon
  task automatic start_access(input bit write, input logic [17:0] addr,
                              input logic [31:0] data = '0);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    if (write) begin
      pwdata = data;
      pstrb = 4'hF;
    end
    next_clock();
    penable = 1'b1;
  endtask

  // Reset after the given wait states of a started access, held for two clocks
  task automatic reset_in_waits(int waits);
    idle(waits);
    rst_n = 1'b0;
    idle(2);
    psel = 1'b0;
    penable = 1'b0;
    rst_n = 1'b1;
  endtask

  // One CH_STATUS bit raised by the given events: sticky, kept out of irq by its enable, then
  // into irq, held by a clear that meets another event and cleared by the next
  task automatic status_bit_irq(int k, int position, chan_events_t events);
    logic [17:0] status;
    logic [17:0] enable;
    status = 18'(chan_base(k) + 'h100);
    enable = 18'(chan_base(k) + 'h104);
    write(status, CH_STATUS_ALL);
    write(enable, CH_STATUS_ALL ^ (32'h1 << position));
    force_chan_events[k] = events;
    next_clock();
    force_chan_events[k] = '0;
    next_clock();
    if (irq) fail($sformatf("irq from CH_STATUS bit %0d with its enable low", position));
    read_expect(status, 32'h1 << position);
    write(enable, 32'h1 << position);
    if (!irq) fail($sformatf("irq low with CH_STATUS bit %0d enabled", position));

    // clear meeting an event
    start_access(1'b1, status, 32'h1 << position);
    force_chan_events[k] = events;
    next_clock();
    psel = 1'b0;
    penable = 1'b0;
    force_chan_events[k] = '0;
    read_expect(status, 32'h1 << position);
    if (!irq) fail($sformatf("CH_STATUS bit %0d cleared by a write that met an event", position));
    write(status, 32'h1 << position);
    read_expect(status, 32'h0);
    if (irq) fail($sformatf("irq stayed high after the clear of CH_STATUS bit %0d", position));
    write(enable, 32'h0);
  endtask

  // Commits channel k in slot phase 3 with a write refused while pending, then completes one
  // more write in the copy clock
  task automatic commit_across_copy(int k, logic [17:0] pending_addr, logic [31:0] pending_data,
                                    logic [17:0] copy_addr, logic [31:0] copy_data,
                                    bit copy_refused);
    int copy_before;
    to_phase(3);
    write(18'h0_0008, 32'h100 << k);
    write(pending_addr, pending_data, 1'b1);
    to_phase(14);
    copy_before = n_copy[2+k];
    write(copy_addr, copy_data, copy_refused);
    if (n_copy[2+k] != copy_before + 1) fail("channel bank did not copy at the boundary");
  endtask

  // DIRECTED TESTS
  task automatic test_reset_values();
    logic [31:0] data;
    quiet = 1'b1;
    foreach (map_q[i]) begin
      read(18'(map_q[i].addr), data);
      // the timestamp counts from the release, every other register reads its reset value
      if (map_q[i].addr inside {'h020, 'h024}) continue;
      if (map_q[i].kind != KIND_ACT && data !== extend(map_q[i].reset, map_q[i])) begin
        fail($sformatf("%s reset %h, expected %h", map_name[map_q[i].addr>>2], data, map_q[i].reset
             ));
      end
      if (map_q[i].kind == KIND_ACT && data !== '0) fail("action register reads nonzero");
    end
  endtask

  task automatic test_access_types();
    logic [31:0] data;
    logic [31:0] pattern;
    logic [31:0] kept;
    bit refused;
    bit err;
    quiet = 1'b1;
    foreach (map_q[i]) begin
      if (map_q[i].kind == KIND_COMMIT) continue;
      kept = extend(map_q[i].reset, map_q[i]);
      for (int p = 0; p < 2; p++) begin
        pattern = p == 0 ? 32'hFFFF_FFFF : 32'h5A5A_A5A5 ^ 32'(i);
        // the reserved mode and feedforward values out of range leave the word as it was
        refused = map_q[i].kind inside {KIND_CONST, KIND_RO, KIND_HI}
                || value_refused(map_q[i].addr, pattern);
        write(18'(map_q[i].addr), pattern, refused);
        if (!refused) kept = extend(pattern, map_q[i]);
        read(18'(map_q[i].addr), data);
        case (map_q[i].kind)
          KIND_RW, KIND_BANK: begin
            if (data !== kept) fail($sformatf("%s kept %h, expected %h", map_name[map_q[i].addr>>2],
                                              data, kept));
          end
          KIND_W1C, KIND_ACT, KIND_LOAD: begin
            if (data !== '0) fail($sformatf("%s reads %h", map_name[map_q[i].addr>>2], data));
          end
          default: ;
        endcase
      end
      // partial strobes never write
      apb(1'b1, 18'(map_q[i].addr), 32'h1234_5678, 4'($urandom_range(0, 14)), data, err);
      if (!err) fail("partial strobe accepted");
    end
    // restore the reset values
    reset_block(3);
  endtask

  task automatic test_unmapped();
    logic [31:0] data;
    int hits;
    quiet = 1'b1;
    hits  = 0;
    for (int w = 0; w < 'h8000; w++) begin
      if (!map_index.exists(w) && !table_window(18'(w << 2)) && !pulse_window(18'(w << 2))) begin
        if ((w % 4) == 0 || w < 'h800 || (w >= 'h1000 && w < 'h1200)) begin
          read(18'(w << 2), data, 1'b1);
          if (data !== '0) fail("unmapped read nonzero");
          hits++;
        end
      end
    end
    // writes to gaps, absent channels and absent windows
    write(18'h0_000C, 32'hFFFF_FFFF, 1'b1);
    write(18'h0_1028, 32'hFFFF_FFFF, 1'b1);
    write(18'h0_1080 + 18'(4 * NUM_INPUTS), 32'hFFFF_FFFF, 1'b1);
    write(18'h0_2018, 32'hFFFF_FFFF, 1'b1);
    write(18'h0_40E4, 32'hFFFF_FFFF, 1'b1);
    write(18'h0_4168, 32'hFFFF_FFFF, 1'b1);
    write(18'h0_40FC, 32'h0000_0002, 1'b1);
    write(18'h0_4000 + 18'(NUM_CHANNELS * 'h400), 32'hFFFF_FFFF, 1'b1);
    for (int k = NUM_CHANNELS; k < 8; k++) begin
      read(18'h2_0000 + 18'(k * 'h4000), data, 1'b1);
      read(18'h2_3FFC + 18'(k * 'h4000), data, 1'b1);
      write(18'h1_0000 + 18'(k * 'h2000), 32'h1, 1'b1);
      write(18'h1_1FFC + 18'(k * 'h2000), 32'h1, 1'b1);
    end
    if (hits < 1000) fail("unmapped walk too short");
  endtask

  task automatic test_windows();
    logic [31:0] data;
    quiet = 1'b0;
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      read(18'h2_0000 + 18'(k * 'h4000), data);
      read(18'h2_3FFC + 18'(k * 'h4000), data);
      for (int n = 0; n < 8; n++)
      read(18'h2_0000 + 18'(k * 'h4000) + 18'($urandom_range(0, 4095) * 4), data);
      write(18'h2_0010 + 18'(k * 'h4000), 32'h1, 1'b1);
    end
  endtask

  task automatic test_control_commit();
    logic [31:0] data;
    int copy_before;
    quiet = 1'b0;
    write(18'h0_1018, 32'h1111_0000);
    write(18'h0_1004, 32'hFFFF_8001);
    to_phase(3);
    write(18'h0_0008, 32'h1);
    read_expect(18'h0_0008, 32'h1);
    // refused while pending
    write(18'h0_1018, 32'h2222_0000, 1'b1);
    read_expect(18'h0_1004, 32'hFFFF_8001);
    // a write completing in the copy clock lands in the shadow after the copy
    to_phase(14);
    copy_before = n_copy[0];
    write(18'h0_1018, 32'h3333_0000);
    if (n_copy[0] != copy_before + 1) fail("control bank did not copy at the boundary");
    if (ctrl_active.mon_high !== 32'h1111_0000) fail("copy took the write of the copy clock");
    if (ctrl_active.pll_kp !== -16'sd32767) fail("control copy lost a field");
    read_expect(18'h0_1018, 32'h3333_0000);
    read_expect(18'h0_0008, 32'h0);
    write(18'h0_0008, 32'h1);
    idle(20);
    if (ctrl_active.mon_high !== 32'h3333_0000) fail("second control commit");
  endtask

  task automatic test_synth_hold();
    logic [31:0] data;
    int copy_before;
    quiet = 1'b0;
    random_hold = 1'b0;
    land_percent = 100;
    // PLL enabled and hold asserted
    write(18'h0_1000, 32'h1);
    write(18'h0_0008, 32'h1);
    idle(20);
    if (!ctrl_active.pll_enable) fail("pll_enable did not land");
    hold = 1'b1;
    write(18'h0_2000, 32'hDEAD_BEEF);
    write(18'h0_2004, 32'h0000_1234);
    write(18'h0_2014, 32'h1);
    write(18'h0_0008, 32'h2);
    // control commits still land in hold
    write(18'h0_1014, 32'h0000_0042);
    write(18'h0_0008, 32'h1);
    copy_before = n_copy[1];
    idle(70);
    if (n_copy[1] != copy_before) fail("synthesizer bank landed in hold");
    if (ctrl_active.mon_low !== 32'h42) fail("control commit deferred by hold");
    read_expect(18'h0_0008, 32'h2);
    write(18'h0_2008, 32'h5, 1'b1);
    read_expect(18'h0_2014, 32'h1);
    hold = 1'b0;
    idle(20);
    if (n_copy[1] != copy_before + 1) fail("synthesizer bank did not land after hold");
    if (synth_active.freq !== 48'h1234_DEAD_BEEF) fail("synthesizer word");
    read_expect(18'h0_2014, 32'h0);
    if (synth_active.rot_start !== 1'b0) fail("rot_start did not clear in the active bank");
    // hold without the PLL enabled defers nothing
    write(18'h0_1000, 32'h0);
    write(18'h0_0008, 32'h1);
    idle(20);
    hold = 1'b1;
    write(18'h0_2000, 32'h0000_0001);
    write(18'h0_0008, 32'h2);
    idle(34);
    if (synth_active.freq !== 48'h1234_0000_0001) fail("synthesizer held without pll_enable");
    hold = 1'b0;
    land_percent = 70;
  endtask

  task automatic test_channel_commit();
    logic [31:0] data;
    int refuse_before;
    quiet = 1'b0;
    land_percent = 100;
    refuse_percent = 0;
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      // same ratio: next slot boundary
      write(18'(chan_base(k) + 'h004), 32'h0_1234 + k);
      write(18'h0_0008, 32'h100 << k);
      idle(18);
      if (chan_active[k].sp_amp !== 18'h0_1234 + k) fail("channel commit without ratio change");
      // ratio change: only on the land strobe
      write(18'(chan_base(k) + 'h03C), 32'h0002_0503);
      write(18'(chan_base(k) + 'h008), 32'h0_0777);
      write(18'h0_0008, 32'h100 << k);
      if (!chan_load_req[k]) fail("no load request for a ratio change");
      read(18'(chan_base(k) + 'h108), data);
      idle(18);
      if (chan_active[k].ratio.q !== 5'd5 || chan_active[k].sp_phase !== 18'h777)
        fail("ratio load");
      // refused load
      refuse_percent = 100;
      write(18'(chan_base(k) + 'h03C), 32'h0000_0201);
      write(18'h0_0008, 32'h100 << k);
      refuse_before = n_refuse;
      idle(18);
      refuse_percent = 0;
      if (n_refuse != refuse_before + 1) fail("refuse not seen");
      if (chan_active[k].ratio.q !== 5'd5) fail("refused load changed the active bank");
      read(18'(chan_base(k) + 'h100), data);
      if (!data[2]) fail("ratio_refused not set");
      write(18'(chan_base(k) + 'h100), 32'h4);
    end
    // invalid ratios and absent banks
    write(18'(chan_base(0) + 'h03C), 32'h0000_0100);
    write(18'h0_0008, 32'h101, 1'b1);
    read_expect(18'h0_0008, 32'h0);
    write(18'(chan_base(0) + 'h03C), 32'h0000_0001);
    write(18'h0_0008, 32'h100, 1'b1);
    write(18'(chan_base(0) + 'h03C), 32'h0003_0301);
    write(18'h0_0008, 32'h100, 1'b1);
    write(18'(chan_base(0) + 'h03C), 32'h0002_0301);
    if (NUM_CHANNELS < 6) write(18'h0_0008, 32'h3 | (32'h100 << NUM_CHANNELS), 1'b1);
    read_expect(18'h0_0008, 32'h0);
    write(18'h0_0008, 32'h100);
    idle(18);
    if (chan_active[0].ratio.align !== 5'd2) fail("valid ratio after refusals");
    land_percent   = 70;
    refuse_percent = 20;
  endtask

  task automatic test_w1c_and_irq();
    logic [31:0] data;
    quiet = 1'b1;
    idle(2);
    write(18'h0_0010, 32'h1F);
    write(18'h0_0018, '1);
    for (int k = 0; k < NUM_CHANNELS; k++) write(18'(chan_base(k) + 'h100), CH_STATUS_ALL);
    read_expect(18'h0_0010, 32'h0);
    if (irq) fail("irq high with every status bit clear");
    write(18'h0_0014, 32'h1F);
    write(18'h0_001C, '1);
    force_pll_events = '{ref_return: 1'b1, default: 1'b0};
    next_clock();
    force_pll_events = '0;
    next_clock();
    read_expect(18'h0_0010, 32'h4);
    if (!irq) fail("irq low with an enabled status bit");
    n_irq_rise++;
    // clear with an event on the same bit in the clearing clock
    start_access(1'b1, 18'h0_0010, 32'h4);
    force_pll_events = '{ref_return: 1'b1, default: 1'b0};
    next_clock();
    psel = 1'b0;
    penable = 1'b0;
    force_pll_events = '0;
    read_expect(18'h0_0010, 32'h4);
    write(18'h0_0010, 32'h4);
    read_expect(18'h0_0010, 32'h0);
    if (irq) fail("irq stayed high after the clear");
    // overrange and channel status
    force_overrange = NUM_INPUTS'(1) << (NUM_INPUTS - 1);
    next_clock();
    force_overrange = '0;
    next_clock();
    read_expect(18'h0_0018, 32'(1) << (NUM_INPUTS - 1));
    write(18'h0_0018, '1);
    write(18'h0_001C, '0);
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      write(18'(chan_base(k) + 'h104), 32'h1);
      force_chan_events[k] = '{trip: 1'b1, default: 1'b0};
      next_clock();
      force_chan_events[k] = '0;
      next_clock();
      if (!irq) fail("channel irq");
      write(18'(chan_base(k) + 'h100), CH_STATUS_ALL);
      write(18'(chan_base(k) + 'h104), 32'h0);
    end
    write(18'h0_0014, 32'h0);
    quiet = 1'b0;
  endtask

  task automatic test_latches();
    logic [31:0] low;
    logic [31:0] high;
    quiet = 1'b0;
    read(18'h0_0020, low);
    idle(5);
    read(18'h0_0024, high);
    if ({high, low} < TIMESTAMP_BASE) fail("timestamp latch");
    read(18'h0_0034, low);
    read(18'h0_0038, high);
    read(18'h0_0038, high);
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      read(18'(chan_base(k) + 'h110), low);
      idle(3);
      read(18'(chan_base(k) + 'h114), high);
    end
  endtask

  task automatic test_actions();
    quiet = 1'b0;
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      write(18'(chan_base(k) + 'h118), 32'h1);
      write(18'(chan_base(k) + 'h11C), 32'h3);
      write(18'(chan_base(k) + 'h11C), 32'h2);
    end
  endtask

  task automatic test_reset_mid_transfer();
    logic [31:0] data;
    // a write abandoned in its access phase
    start_access(1'b1, 18'h0_0014, 32'h1F);
    #2;
    rst_n = 1'b0;
    next_clock();
    psel = 1'b0;
    penable = 1'b0;
    idle(2);
    rst_n = 1'b1;
    read_expect(18'h0_0014, 32'h0);
    // a table write, a pulse table write and a window read abandoned in their wait states
    start_access(1'b1, 18'h1_0008, 32'h600D_F00D);
    reset_in_waits(3);
    start_access(1'b1, 18'h1_C41C, 32'h600D_F00D);
    reset_in_waits(4);
    start_access(1'b0, 18'h2_0040);
    reset_in_waits(1);
    // access in the first clock after the release
    write(18'h0_0014, 32'h3);
    read_expect(18'h0_0014, 32'h3);
    reset_block(2);
    read_expect(18'h0_0000, 32'h5542_4C52);
  endtask

  task automatic test_no_setup();
    logic [17:0] targets[$];
    logic [31:0] data;
    logic [31:0] value;
    bit err;
    int k;
    int start_count;
    quiet = 1'b0;
    start_count = n_no_setup;
    k = $urandom_range(0, NUM_CHANNELS - 1);
    targets = '{
        18'h0_0000,
        18'h0_0008,
        18'h0_0010,
        18'h0_0014,
        18'h0_0020,
        18'h0_0024,
        18'h0_1014,
        18'h0_2000,
        18'(chan_base(k) + 'h004),
        18'(chan_base(k) + 'h100),
        18'(chan_base(k) + 'h118),
        18'(chan_base(k) + 'h11C),
        18'h2_0000 + 18'(k * 'h4000) + 18'($urandom_range(0, 4095) * 4),
        18'h2_0000 + 18'(NUM_CHANNELS * 'h4000),
        18'h0_000C,
        18'h1_0000 + 18'(k * 'h2000) + 18'($urandom_range(0, 2047) * 4),
        18'h1_0000 + 18'(NUM_CHANNELS * 'h2000),
        18'h0_0048,
        18'(chan_base(k) + 'h144),
        18'(chan_base(k) + 'h0B8),
        pulse_address(k, 1'($urandom), $urandom_range(0, 63), $urandom_range(0, 3)),
        18'h1_C000 + 18'(NUM_CHANNELS * 'h800),
        18'h1_F000 + 18'($urandom_range(0, 'h3FF) * 4),
        18'(chan_base(k) + 'h0DC),
        18'(chan_base(k) + 'h15C)
    };
    write(18'h0_1014, 32'h1234_5678);
    write(18'(chan_base(k) + 'h004), 32'h0_0005);

    // after a register write, a register read or a window read, then after the refused one
    foreach (targets[i]) begin
      for (int w = 0; w < 2; w++) begin
        value = targets[i] == 18'h0_0008 ? 32'h3 : 32'hFFFF_FFFF;
        case ((2 * i + w) % 3)
          0: write(18'h0_0014, 32'(i));
          1: read(18'h0_0000, data);
          default: read(18'h2_0000 + 18'(k * 'h4000), data);
        endcase
        apb_no_setup(w[0], targets[i], value, 4'hF, data, err);
        apb_no_setup(!w[0], targets[(i+1)%targets.size()], value, 4'hF, data, err);
        apb(1'b0, targets[i], '0, 4'h0, data, err);
      end
    end
    read_expect(18'h0_1014, 32'h1234_5678);
    read_expect(18'(chan_base(k) + 'h004), 32'h0_0005);

    // in the first clock after the release, with an access or a setup phase in reset
    foreach (targets[i]) begin
      for (int w = 0; w < 2; w++) begin
        value = targets[i] == 18'h0_0008 ? 32'h3 : 32'hFFFF_FFFF;
        rst_n = 1'b0;
        psel = 1'b0;
        penable = 1'b0;
        idle(1);
        psel = 1'b1;
        penable = w[0];
        pwrite = w[0];
        paddr = targets[i];
        pwdata = value;
        pstrb = 4'hF;
        idle(1);
        rst_n = 1'b1;
        apb_no_setup(w[0], targets[i], value, 4'hF, data, err);
        apb(1'b0, targets[i], '0, 4'h0, data, err);
      end
    end
    read_expect(18'h0_0014, 32'h0);
    if (n_no_setup - start_count != 6 * targets.size())
      fail($sformatf("%0d access phases without setup, expected %0d", n_no_setup - start_count,
                     6 * targets.size()));
  endtask

  // SELF-EXCITED MODE
  task automatic test_reserved_mode();
    logic [31:0] reserved[4] = '{32'h3, 32'h7, 32'hFFFF_FFFF, 32'h8000_0003};
    logic [31:0] data;
    bit err;
    quiet = 1'b1;
    land_percent = 100;
    refuse_percent = 0;
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      write(18'(chan_base(k)), 32'h1);
      foreach (reserved[v]) begin
        write(18'(chan_base(k)), reserved[v], 1'b1);
        read_expect(18'(chan_base(k)), 32'h1);
        if (chan_shadow[k].mode !== MODE_AP) fail("reserved mode reached the shadow");
      end
      read_expect(18'h0_0008, 32'h0);
      // upper bits are ignored, so 6 is SEL
      write(18'(chan_base(k)), 32'h6);
      read_expect(18'(chan_base(k)), 32'h2);
      // refused in the copy clock too, so the copy takes the shadow from before
      write(18'h0_0008, 32'h100 << k);
      to_phase(14);
      write(18'(chan_base(k)), 32'h3, 1'b1);
      if (chan_active[k].mode !== MODE_SEL) fail("SEL did not land");
      read_expect(18'(chan_base(k)), 32'h2);
      read_expect(18'h0_0008, 32'h0);
      // without a setup phase
      write(18'h0_0014, 32'h0);
      apb_no_setup(1'b1, 18'(chan_base(k)), 32'h3, 4'hF, data, err);
      if (!err) fail("reserved mode accepted without a setup phase");
      read_expect(18'(chan_base(k)), 32'h2);
      if (chan_shadow[k].mode !== MODE_SEL || chan_active[k].mode !== MODE_SEL)
        fail("reserved mode write changed a bank");
    end
    reset_block(3);
  endtask

  task automatic test_sel_readback();
    logic [31:0] state;
    quiet = 1'b1;
    fixed_status = 1'b1;
    land_percent = 100;
    refuse_percent = 0;
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      fixed_chan_status[k] = '0;
      fixed_chan_status[k].sel_freq = 32'sh8765_4321 + k;
      fixed_chan_status[k].sel_valid = 1'b1;
      fixed_chan_status[k].sel_in_window = k[0];
      fixed_chan_status[k].established = 1'b1;
    end
    idle(2);
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      read_expect(18'(chan_base(k) + 'h140), 32'h8765_4321 + k);
      // I/Q, amplitude/phase and SEL as the active mode
      state = 32'h82 | (32'(k[0]) << 8);
      read_expect(18'(chan_base(k) + 'h108), state);
      write(18'(chan_base(k)), 32'h1);
      write(18'h0_0008, 32'h100 << k);
      idle(18);
      read_expect(18'(chan_base(k) + 'h108), state | 32'h4);
      write(18'(chan_base(k)), 32'h2);
      write(18'h0_0008, 32'h100 << k);
      idle(18);
      read_expect(18'(chan_base(k) + 'h108), state | 32'h40);
      fixed_chan_status[k].sel_valid = 1'b0;
      fixed_chan_status[k].sel_in_window = ~k[0];
      fixed_chan_status[k].sel_freq = 32'sh0000_0001;
      idle(2);
      read_expect(18'(chan_base(k) + 'h108), k[0] ? 32'h42 : 32'h142);
      read_expect(18'(chan_base(k) + 'h140), 32'h0000_0001);
    end

    // sel_in_window status, its enable and a clear that meets an event
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      write(18'(chan_base(k) + 'h100), CH_STATUS_ALL);
      write(18'(chan_base(k) + 'h104), 32'h1F);
      force_chan_events[k] = '{sel_in_window: 1'b1, default: 1'b0};
      next_clock();
      force_chan_events[k] = '0;
      next_clock();
      if (irq) fail("irq from sel_in_window with its enable low");
      read_expect(18'(chan_base(k) + 'h100), 32'h20);
      write(18'(chan_base(k) + 'h104), 32'h20);
      if (!irq) fail("irq low with sel_in_window enabled");
      read_expect(18'(chan_base(k) + 'h104), 32'h20);
      start_access(1'b1, 18'(chan_base(k) + 'h100), 32'h20);
      force_chan_events[k] = '{sel_in_window: 1'b1, default: 1'b0};
      next_clock();
      psel = 1'b0;
      penable = 1'b0;
      force_chan_events[k] = '0;
      n_w1c_event++;
      read_expect(18'(chan_base(k) + 'h100), 32'h20);
      if (!irq) fail("sel_in_window cleared by a write that met an event");
      write(18'(chan_base(k) + 'h100), 32'h20);
      read_expect(18'(chan_base(k) + 'h100), 32'h0);
      if (irq) fail("irq stayed high after the sel_in_window clear");
      write(18'(chan_base(k) + 'h104), 32'h0);
    end
    fixed_status = 1'b0;
    reset_block(3);
  endtask

  // Commits a ratio change with SEL on one or both sides and checks the refusal edge by edge
  task automatic sel_refusal(int k, logic [31:0] ch_ctrl, logic [31:0] ratio,
                             logic [31:0] active_ctrl, string what);
    logic [31:0] active_ratio;
    logic [17:0] new_phase;
    new_phase = ~chan_active[k].sel_phase;
    active_ratio = {11'd0, chan_active[k].ratio.align, 3'd0, chan_active[k].ratio.q, 3'd0,
                    chan_active[k].ratio.p};
    watch_load_req = 1'b1;
    write(18'(chan_base(k)), ch_ctrl);
    write(18'(chan_base(k) + 'h03C), ratio);
    write(18'(chan_base(k) + 'h098), 32'(new_phase));
    to_phase(2);
    write(18'h0_0008, 32'h100 << k);
    read_expect(18'h0_0008, 32'h100 << k);
    read_expect(18'(chan_base(k) + 'h108), {25'd0, active_ctrl[1], 3'b000, active_ctrl[0], 2'b00});
    to_phase(12);
    read_expect(18'(chan_base(k) + 'h100), 32'h0);
    read_expect(18'h0_0008, 32'h100 << k);
    read_expect(18'(chan_base(k) + 'h100), 32'h4);
    read_expect(18'h0_0008, 32'h0);
    if (chan_active[k].mode !== loop_mode_e'(active_ctrl[1:0]))
      fail($sformatf("%s: active mode changed", what));
    if ({11'd0, chan_active[k].ratio.align, 3'd0, chan_active[k].ratio.q, 3'd0,
         chan_active[k].ratio.p} !== active_ratio)
      fail($sformatf("%s: active ratio changed", what));
    if (chan_active[k].sel_phase === new_phase) fail($sformatf("%s: bank copied", what));
    read_expect(18'(chan_base(k) + 'h03C), ratio);
    read_expect(18'(chan_base(k)), ch_ctrl);
    write(18'(chan_base(k) + 'h100), 32'h4);
    watch_load_req = 1'b0;
  endtask

  task automatic test_sel_refusal();
    quiet = 1'b1;
    land_percent = 100;
    refuse_percent = 0;
    hold = 1'b0;
    write(18'h0_1000, 32'h1);
    write(18'h0_0008, 32'h1);
    idle(18);
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      // into SEL at the same ratio, the bank lands with its SEL words
      watch_load_req = 1'b1;
      write(18'(chan_base(k)), 32'h2);
      write(18'(chan_base(k) + 'h098), 32'h1_2345 + k);
      write(18'(chan_base(k) + 'h0A8), 32'hFFFF_0000 + k);
      write(18'h0_0008, 32'h100 << k);
      idle(18);
      watch_load_req = 1'b0;
      if (chan_active[k].mode !== MODE_SEL || chan_active[k].sel_phase !== 18'h1_2345 + k
          || chan_active[k].sel_window !== 32'hFFFF_0000 + k)
        fail("same-ratio commit into SEL did not land");

      // active and shadow SEL, then the commit that leaves SEL, in hold
      sel_refusal(k, 32'h2, 32'h0001_0302, 32'h2, "within SEL");
      hold = 1'b1;
      sel_refusal(k, 32'h0, 32'h0001_0302, 32'h2, "leaving SEL in hold");

      // leaving SEL at the same ratio lands in hold
      watch_load_req = 1'b1;
      write(18'(chan_base(k)), 32'h1);
      write(18'(chan_base(k) + 'h03C), 32'h0000_0101);
      write(18'h0_0008, 32'h100 << k);
      idle(18);
      watch_load_req = 1'b0;
      hold = 1'b0;
      if (chan_active[k].mode !== MODE_AP) fail("same-ratio commit out of SEL did not land");

      // shadow SEL over an amplitude/phase bank
      sel_refusal(k, 32'h2, 32'h0001_0302, 32'h1, "into SEL");

      // without SEL the ratio change goes to the synthesizer
      write(18'(chan_base(k)), 32'h1);
      write(18'h0_0008, 32'h100 << k);
      if (!chan_load_req[k]) fail("no load request for a ratio change outside SEL");
      idle(18);
      if (chan_active[k].ratio.q !== 5'd3 || chan_active[k].ratio.align !== 5'd1)
        fail("ratio load outside SEL");
    end
    reset_block(3);
    land_percent   = 70;
    refuse_percent = 20;
  endtask

  // FEEDFORWARD
  task automatic range_write(int k, int offset, logic [31:0] value, bit accepted,
                             inout logic [31:0] kept);
    logic [31:0] data;
    write(18'(chan_base(k) + offset), value, !accepted);
    if (accepted) kept = value;
    read(18'(chan_base(k) + offset), data);
    if (data !== kept) begin
      fail($sformatf("channel %0d word %h kept %h after writing %h, expected %h", k, offset, data,
                     value, kept));
    end
  endtask

  task automatic test_ff_registers();
    logic [31:0] kept;
    quiet = 1'b1;
    land_percent = 100;
    refuse_percent = 0;
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      // accepted and refused values of the four ranged words, judged on the whole word
      kept = 32'h0;
      range_write(k, 'h0B4, 32'h7, 1'b1, kept);
      range_write(k, 'h0B4, 32'h8, 1'b0, kept);
      range_write(k, 'h0B4, 32'h8000_0003, 1'b0, kept);
      range_write(k, 'h0B4, 32'h3, 1'b1, kept);
      kept = 32'h1;
      range_write(k, 'h0B8, 32'h0, 1'b0, kept);
      range_write(k, 'h0B8, 32'h400, 1'b1, kept);
      range_write(k, 'h0B8, 32'h401, 1'b0, kept);
      range_write(k, 'h0B8, 32'h800, 1'b0, kept);
      range_write(k, 'h0B8, 32'h0001_0005, 1'b0, kept);
      range_write(k, 'h0B8, 32'h1, 1'b1, kept);
      range_write(k, 'h0B8, 32'h123, 1'b1, kept);
      kept = 32'h0;
      range_write(k, 'h0C0, 32'h3F, 1'b1, kept);
      range_write(k, 'h0C0, 32'h40, 1'b0, kept);
      range_write(k, 'h0C0, 32'h0100_0001, 1'b0, kept);
      range_write(k, 'h0C0, 32'h0, 1'b1, kept);
      range_write(k, 'h0C0, 32'h15, 1'b1, kept);
      kept = 32'h0;
      range_write(k, 'h0CC, 32'hE, 1'b1, kept);
      range_write(k, 'h0CC, 32'hF, 1'b0, kept);
      range_write(k, 'h0CC, 32'h10, 1'b0, kept);
      range_write(k, 'h0CC, 32'h0, 1'b1, kept);
      range_write(k, 'h0CC, 32'h9, 1'b1, kept);

      // the other words, with the gains sign-extended
      write(18'(chan_base(k) + 'h0B0), 32'hFFFF_FFF5);
      write(18'(chan_base(k) + 'h0BC), 32'hABCD_8765);
      write(18'(chan_base(k) + 'h0C4), 32'h0000_8001);
      write(18'(chan_base(k) + 'h0C8), 32'h0000_7FFE);
      write(18'(chan_base(k) + 'h0D0), 32'h0000_4321);
      write(18'(chan_base(k) + 'h0D4), 32'hFFFF_FFFF);
      read_expect(18'(chan_base(k) + 'h0B0), 32'h5);
      read_expect(18'(chan_base(k) + 'h0BC), 32'h8765);
      read_expect(18'(chan_base(k) + 'h0C4), 32'hFFFF_8001);
      read_expect(18'(chan_base(k) + 'h0C8), 32'h0000_7FFE);
      read_expect(18'(chan_base(k) + 'h0D0), 32'h4321);
      read_expect(18'(chan_base(k) + 'h0D4), 32'h3_FFFF);

      // the bank copies whole at the boundary
      if (chan_active[k].ff.length !== 11'd1) fail("feedforward shadow reached the active bank");
      write(18'h0_0008, 32'h100 << k);
      idle(18);
      if (chan_active[k].ff.enable !== 1'b1 || chan_active[k].ff.learn !== 1'b0
          || chan_active[k].ff.smooth !== 1'b1 || chan_active[k].ff.entry_log2 !== 3'd3
          || chan_active[k].ff.length !== 11'h123 || chan_active[k].ff.delay !== 16'h8765
          || chan_active[k].ff.advance !== 6'h15 || chan_active[k].ff.gain_re !== -16'sd32767
          || chan_active[k].ff.gain_im !== 16'sh7FFE || chan_active[k].ff.leak !== 4'd9
          || chan_active[k].ff.limit !== 17'h4321 || chan_active[k].ff.err_limit !== 18'h3_FFFF)
        fail($sformatf("channel %0d feedforward bank after the commit: %h", k, chan_active[k].ff));

      // refused while pending, and refused by value in the copy clock
      write(18'(chan_base(k) + 'h0B8), 32'h200);
      commit_across_copy(k, 18'(chan_base(k) + 'h0CC), 32'h2, 18'(chan_base(k) + 'h0B8), 32'h0,
                         1'b1);
      if (chan_active[k].ff.length !== 11'h200) fail("copy lost the pending FF_LENGTH");
      read_expect(18'(chan_base(k) + 'h0B8), 32'h200);
      read_expect(18'(chan_base(k) + 'h0CC), 32'h9);
    end
    reset_block(3);
  endtask

  task automatic test_ff_actions();
    logic [31:0] data;
    bit err;
    quiet = 1'b0;
    // the trigger rises in the clock after the write completes, for one clock
    foreach (TRIGGER_WORDS[i]) begin
      write(18'h0_0048, TRIGGER_WORDS[i]);
      if (ff_trigger !== TRIGGER_WORDS[i][0]) fail("ff_trigger not in the clock after the write");
      next_clock();
      if (ff_trigger !== 1'b0) fail("ff_trigger longer than one clock");
    end
    read_expect(18'h0_0048, 32'h0);
    apb(1'b1, 18'h0_0048, 32'h1, 4'h7, data, err);
    if (!err || ff_trigger !== 1'b0) fail("partial FF_TRIGGER write accepted");
    // back to back, every write its own pulse
    for (int n = 0; n < 4; n++) begin
      write(18'h0_0048, 32'h1);
      if (ff_trigger !== 1'b1) fail("back-to-back trigger lost");
    end

    for (int k = 0; k < NUM_CHANNELS; k++) begin
      write(18'(chan_base(k) + 'h144), 32'h1);
      for (int j = 0; j < NUM_CHANNELS; j++) begin
        if (chan_cmd[j].ff_clear !== (j == k)) fail("ff_clear on the wrong channel");
      end
      next_clock();
      if (chan_cmd[k].ff_clear !== 1'b0) fail("ff_clear longer than one clock");
      write(18'(chan_base(k) + 'h144), 32'hFFFF_FFFE);
      if (chan_cmd[k].ff_clear !== 1'b0) fail("FF_CMD without bit 0 cleared");
      read_expect(18'(chan_base(k) + 'h144), 32'h0);
    end
  endtask

  task automatic test_ff_status();
    ff_status_t ff;
    chan_events_t events;
    logic [31:0] want;
    quiet = 1'b1;
    fixed_status = 1'b1;
    for (int k = 0; k < NUM_CHANNELS; k++) fixed_chan_status[k] = '0;
    for (int n = 0; n < 12; n++) begin
      for (int k = 0; k < NUM_CHANNELS; k++) begin
        ff = ff_status_t'({$urandom, $urandom});
        ff.state = ff_state_e'(n % 5);
        fixed_chan_status[k].ff = ff;
      end
      idle(1);
      for (int k = 0; k < NUM_CHANNELS; k++) begin
        ff = fixed_chan_status[k].ff;
        want = 32'(n % 5) | (32'(ff.active_half) << 4) | (32'(ff.pending) << 5)
             | (32'(ff.busy) << 6);
        read_expect(18'(chan_base(k) + 'h148), want);
        read_expect(18'(chan_base(k) + 'h14C), {ff.learned, ff.pulses});
        want = {24'd0, ff.cause.pulse, ff.cause.ratio, ff.cause.disabled, ff.cause.clear,
                ff.cause.err_limit, ff.cause.hold, ff.cause.mode, ff.cause.trip};
        read_expect(18'(chan_base(k) + 'h150), want);
      end
    end

    // learned, dropped and refused: sticky, enabled into irq, cleared by one
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      for (int b = 6; b < 9; b++) begin
        events = '0;
        events.ff = ff_events_t'(3'b001 << (b - 6));
        status_bit_irq(k, b, events);
      end
    end
    fixed_status = 1'b0;
    reset_block(3);
  endtask

  task automatic table_access(bit write, int k, int entry, bit q_word, logic [31:0] data,
                              logic [3:0] strb, bit expect_err, output logic [31:0] rdata);
    bit err;
    logic [17:0] addr;
    addr = 18'h1_0000 + 18'(k * 'h2000) + 18'(8 * entry) + (q_word ? 18'h4 : 18'h0);
    apb(write, addr, data, strb, rdata, err);
    if (last_waits != TABLE_WAITS) begin
      fail($sformatf("table %s %h took %0d wait states", write ? "write" : "read", addr,
                     last_waits));
    end
    if (err !== expect_err) begin
      fail($sformatf("table %s %h: error %b, expected %b", write ? "write" : "read", addr, err,
                     expect_err));
    end
  endtask

  task automatic test_ff_table();
    logic [31:0] data;
    logic [31:0] value;
    int entries[4];
    int requests_before;
    bit err;
    quiet = 1'b0;
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      entries = '{0, 1, $urandom_range(2, 1022), 1023};
      // accepted writes read back through the same channel
      table_refuse_percent = 0;
      foreach (entries[i]) begin
        value = {8'(k), 8'(i), 16'(entries[i])};
        table_access(1'b1, k, entries[i], 1'b0, value, 4'hF, 1'b0, data);
        table_access(1'b1, k, entries[i], 1'b1, ~value, 4'hF, 1'b0, data);
      end
      foreach (entries[i]) begin
        value = {8'(k), 8'(i), 16'(entries[i])};
        table_access(1'b0, k, entries[i], 1'b0, '0, 4'h0, 1'b0, data);
        if (data !== value) fail($sformatf("table %0d entry %0d I read %h", k, entries[i], data));
        table_access(1'b0, k, entries[i], 1'b1, '0, 4'h0, 1'b0, data);
        if (data !== ~value) fail($sformatf("table %0d entry %0d Q read %h", k, entries[i], data));
      end

      // a write the channel refuses, and a read whose refusal flag is ignored
      table_refuse_percent = 100;
      table_access(1'b1, k, entries[2], 1'b0, 32'hBAD0_0000, 4'hF, 1'b1, data);
      table_access(1'b0, k, entries[2], 1'b0, '0, 4'h0, 1'b0, data);
      if (data !== {8'(k), 8'd2, 16'(entries[2])}) fail("refused table write changed the entry");
      table_refuse_percent = 0;

      // partial strobes are refused without a request
      requests_before = table_requests;
      table_access(1'b1, k, entries[1], 1'b1, 32'hBAD0_0001, 4'h7, 1'b1, data);
      table_access(1'b1, k, entries[1], 1'b1, 32'hBAD0_0002, 4'h0, 1'b1, data);
      if (table_requests != requests_before) fail("partial table write reached the channel");
      table_access(1'b0, k, entries[1], 1'b1, '0, 4'h0, 1'b0, data);
      if (data !== ~{8'(k), 8'd1, 16'(entries[1])}) fail("partial table write changed the entry");

      // back to back reads, one every 8 clocks
      requests_before = table_requests;
      for (int n = 0; n < 4; n++) begin
        table_access(1'b0, k, $urandom_range(0, 1023), n[0], '0, 4'h0, 1'b0, data);
      end
      if (table_requests != requests_before + 4) fail("table reads did not each send a request");
    end

    // windows beyond the build answer at once. The pulse windows follow the sixth.
    for (int w = NUM_CHANNELS; w < 6; w++) begin
      for (int n = 0; n < 2; n++) begin
        apb(n[0], 18'h1_0000 + 18'(w * 'h2000) + 18'($urandom_range(0, 2047) * 4), 32'h1, 4'hF,
            data, err);
        if (!err || last_waits != 0) fail($sformatf("table window %0d beyond the build", w));
      end
    end
  endtask

  // VECTOR SUM
  // Reads the leader field that every shadow and active bank holds
  task automatic expect_leaders(logic [2:0] shadow_leader[NUM_CHANNELS],
                                logic [2:0] active_leader[NUM_CHANNELS], string what);
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      if (chan_shadow[k].vs_leader !== shadow_leader[k])
        fail($sformatf("%s: channel %0d shadow leader %0d, expected %0d", what, k,
                       chan_shadow[k].vs_leader, shadow_leader[k]));
      if (chan_active[k].vs_leader !== active_leader[k])
        fail($sformatf("%s: channel %0d active leader %0d, expected %0d", what, k,
                       chan_active[k].vs_leader, active_leader[k]));
    end
  endtask

  task automatic test_vs_ctrl();
    logic [2:0] own[NUM_CHANNELS];
    logic [2:0] next[NUM_CHANNELS];
    logic [31:0] data;
    logic [31:0] word;
    logic [31:0] kept;
    bit err;
    int refused_before;
    quiet = 1'b1;
    land_percent = 100;
    refuse_percent = 0;
    reset_block(3);

    // every channel leads itself after reset, shift 0
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      own[k] = 3'(k);
      next[k] = 3'((k + 1) % NUM_CHANNELS);
      read_expect(18'(chan_base(k) + 'h0D8), 32'(k));
      if (chan_shadow[k].vs_shift !== 2'd0 || chan_active[k].vs_shift !== 2'd0)
        fail($sformatf("channel %0d shift not zero after reset", k));
    end
    expect_leaders(own, own, "reset");

    for (int k = 0; k < NUM_CHANNELS; k++) begin
      // the last channel of the build is accepted, upper bits are ignored
      write(18'(chan_base(k) + 'h0D8), 32'hFFFF_FF08 | 32'(NUM_CHANNELS - 1));
      read_expect(18'(chan_base(k) + 'h0D8), 32'(NUM_CHANNELS - 1));
      write(18'(chan_base(k) + 'h0D8), 32'h20 | 32'(next[k]));
      read_expect(18'(chan_base(k) + 'h0D8), 32'h20 | 32'(next[k]));
      kept = 32'h20 | 32'(next[k]);

      // every leader from NUM_CHANNELS to 7 is refused whole, whatever the other bits
      refused_before = n_leader_refused;
      for (int leader = NUM_CHANNELS; leader < 8; leader++) begin
        foreach (TRIGGER_WORDS[i]) begin
          word = (TRIGGER_WORDS[i] & ~32'h7) | 32'(leader);
          write(18'(chan_base(k) + 'h0D8), word, 1'b1);
          read_expect(18'(chan_base(k) + 'h0D8), kept);
          if (chan_shadow[k].vs_shift !== 2'd2 || chan_shadow[k].vs_leader !== next[k])
            fail($sformatf("refused leader %0d changed the shadow of channel %0d", leader, k));
        end
      end
      if (n_leader_refused - refused_before != 4 * (8 - NUM_CHANNELS))
        fail($sformatf("channel %0d: %0d refused leader writes, expected %0d", k,
                       n_leader_refused - refused_before, 4 * (8 - NUM_CHANNELS)));
      if (chan_active[k].vs_leader !== own[k] || chan_active[k].vs_shift !== 2'd0)
        fail($sformatf("channel %0d active bank moved without a commit", k));

      // without a setup phase the write is refused even with a leader in range
      write(18'h0_0014, 32'h0);
      apb_no_setup(1'b1, 18'(chan_base(k) + 'h0D8), 32'(own[k]), 4'hF, data, err);
      if (!err) fail("VS_CTRL write accepted without a setup phase");
      read_expect(18'(chan_base(k) + 'h0D8), kept);
    end

    // the shadow lands with the commit at the slot boundary, in every channel at once
    expect_leaders(next, own, "before the commit");
    to_phase(3);
    write(18'h0_0008, ((32'h1 << NUM_CHANNELS) - 1) << 8);
    // a refused write while pending, and a refused one in the copy clock
    write(18'(chan_base(0) + 'h0D8), 32'h7, 1'b1);
    expect_leaders(next, own, "pending");
    to_phase(14);
    write(18'(chan_base(0) + 'h0D8), 32'h37, 1'b1);
    expect_leaders(next, next, "after the copy");
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      if (chan_active[k].vs_shift !== 2'd2) fail($sformatf("channel %0d shift did not land", k));
    end
    read_expect(18'h0_0008, 32'h0);

    // a write accepted in the copy clock reaches only the shadow
    write(18'(chan_base(0) + 'h0D8), 32'h10);
    to_phase(3);
    write(18'h0_0008, 32'h100);
    to_phase(14);
    write(18'(chan_base(0) + 'h0D8), 32'h30 | 32'(NUM_CHANNELS - 1));
    if (chan_active[0].vs_leader !== 3'd0 || chan_active[0].vs_shift !== 2'd1)
      fail("copy did not take the VS_CTRL shadow from before the racing write");
    read_expect(18'(chan_base(0) + 'h0D8), 32'h30 | 32'(NUM_CHANNELS - 1));
    reset_block(3);
    expect_leaders(own, own, "second reset");
  endtask

  // Unit status and events in, register words out, as the map gives them
  task automatic test_vs_status();
    vs_role_e roles[4] = '{VS_STANDALONE, VS_LEADER, VS_FOLLOWER, VS_INVALID};
    logic [3:0] first[5] = '{4'b0000, 4'b0001, 4'b0010, 4'b0100, 4'b1000};
    chan_events_t events;
    logic [31:0] want;
    quiet = 1'b1;
    fixed_status = 1'b1;
    for (int k = 0; k < NUM_CHANNELS; k++) fixed_chan_status[k] = '0;

    for (int n = 0; n < 8; n++) begin
      for (int k = 0; k < NUM_CHANNELS; k++) begin
        fixed_chan_status[k] = '0;
        fixed_chan_status[k].vsum.amp = 18'($urandom);
        fixed_chan_status[k].vsum.phase = 18'($urandom);
        fixed_chan_status[k].cavity.amp = ~fixed_chan_status[k].vsum.amp;
        fixed_chan_status[k].vs_role = roles[(n + k) % 4];
        fixed_chan_status[k].first_cause = trip_cause_e'(first[(n + k) % 5]);
        fixed_chan_status[k].causes = 4'($urandom) | first[(n + k) % 5];
        fixed_chan_status[k].tripped = first[(n + k) % 5] != 0;
        fixed_chan_status[k].sel_in_window = n[0];
      end
      if (n == 7) begin
        fixed_chan_status[0].vsum = '1;
        fixed_chan_status[0].first_cause = CAUSE_GROUP;
        fixed_chan_status[0].causes = 4'hF;
      end
      idle(1);
      for (int k = 0; k < NUM_CHANNELS; k++) begin
        read_expect(18'(chan_base(k) + 'h154), 32'(fixed_chan_status[k].vsum.amp));
        read_expect(18'(chan_base(k) + 'h158), 32'(fixed_chan_status[k].vsum.phase));
        // role in [10:9], the active mode stays I/Q
        want = (32'(roles[(n + k) % 4]) << 9) | (32'(n[0]) << 8)
             | 32'(fixed_chan_status[k].tripped);
        read_expect(18'(chan_base(k) + 'h108), want);
        want = (32'(fixed_chan_status[k].causes) << 4) | 32'(first[(n + k) % 5]);
        if (n == 7 && k == 0) want = 32'hF8;
        read_expect(18'(chan_base(k) + 'h10C), want);
      end
    end
    for (int k = 0; k < NUM_CHANNELS; k++) fixed_chan_status[k] = '0;

    // vs_overflow, group_trip and rearm_group: sticky, enabled into irq, cleared by one
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      for (int flag = 0; flag < 3; flag++) begin
        events = '0;
        events.vs_overflow = flag == 0;
        events.group_trip = flag == 1;
        events.rearm_group = flag == 2;
        status_bit_irq(k, 9 + flag, events);
      end
    end
    fixed_status = 1'b0;
    reset_block(3);
  endtask

  // PULSED OPERATION
  task automatic test_pulse_registers();
    int c;
    quiet = 1'b1;
    land_percent = 100;
    refuse_percent = 0;
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      c = chan_base(k);
      // unused bits ignore writes and read zero
      write(18'(c + 'h0DC), 32'hFFFF_FFFE);
      read_expect(18'(c + 'h0DC), 32'h2);
      write(18'(c + 'h0E0), 32'hFFFF_8001);
      read_expect(18'(c + 'h0E0), 32'h8001);
      write(18'(c + 'h0DC), 32'h1);
      read_expect(18'(c + 'h0DC), 32'h1);
      if (chan_shadow[k].pulse.enable !== 1'b1 || chan_shadow[k].pulse.capture !== 1'b0
          || chan_shadow[k].pulse.delay !== 16'h8001)
        fail($sformatf("channel %0d pulse shadow %h", k, chan_shadow[k].pulse));
      if (chan_active[k].pulse !== '0)
        fail("pulse fields reached the active bank without a commit");

      // the fields land with the bank, refused while pending and taken in the copy clock
      write(18'(c + 'h004), 32'h0_0ABC + k);
      commit_across_copy(k, 18'(c + 'h0E0), 32'h7, 18'(c + 'h0DC), 32'h2, 1'b0);
      if (chan_active[k].pulse.enable !== 1'b1 || chan_active[k].pulse.capture !== 1'b0
          || chan_active[k].pulse.delay !== 16'h8001 || chan_active[k].sp_amp !== 18'h0_0ABC + k)
        fail($sformatf("channel %0d pulse fields after the copy: %h", k, chan_active[k].pulse));
      read_expect(18'(c + 'h0DC), 32'h2);
      read_expect(18'(c + 'h0E0), 32'h8001);
      write(18'h0_0008, 32'h100 << k);
      idle(18);
      if (chan_active[k].pulse.enable !== 1'b0 || chan_active[k].pulse.capture !== 1'b1)
        fail("the write of the copy clock did not land with the next commit");
    end
    reset_block(3);
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      if (chan_active[k].pulse !== '0 || chan_shadow[k].pulse !== '0)
        fail($sformatf("channel %0d pulse fields not zero after reset", k));
    end
  endtask

  // SEL and pulsed operation never meet in a shadow bank, whichever is written first
  task automatic test_pulse_sel_refusal();
    logic [31:0] sel_words[4] = '{32'h2, 32'h6, 32'hFFFF_FFFE, 32'h8000_0002};
    logic [31:0] enable_words[4] = '{32'h1, 32'h3, 32'hFFFF_FFFF, 32'h8000_0001};
    logic [31:0] data;
    bit err;
    int other;
    int c;
    int refusals_before;
    quiet = 1'b1;
    land_percent = 100;
    refuse_percent = 0;
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      c = chan_base(k);
      other = (k + 1) % NUM_CHANNELS;

      // enable first, then SEL refused whatever the upper bits
      write(18'(c + 'h0DC), 32'h3);
      write(18'(c), 32'h1);
      refusals_before = n_sel_pulsed;
      foreach (sel_words[i]) begin
        write(18'(c), sel_words[i], 1'b1);
        read_expect(18'(c), 32'h1);
        if (chan_shadow[k].mode !== MODE_AP || chan_shadow[k].pulse.enable !== 1'b1
            || chan_shadow[k].pulse.capture !== 1'b1)
          fail($sformatf("refused SEL write %h changed the shadow of channel %0d", sel_words[i],
                         k));
      end
      if (n_sel_pulsed - refusals_before != 4) fail("SEL refusals not counted by the model");
      write(18'(c), 32'h3, 1'b1);
      write(18'(c), 32'h0);
      read_expect(18'(c), 32'h0);

      // another channel's shadow is its own
      if (other != k) begin
        write(18'(chan_base(other)), 32'h2);
        read_expect(18'(chan_base(other)), 32'h2);
        write(18'(chan_base(other) + 'h0DC), 32'h1, 1'b1);
        read_expect(18'(chan_base(other) + 'h0DC), 32'h0);
        write(18'(chan_base(other)), 32'h0);
      end

      // SEL first, then enable refused whatever the upper bits
      write(18'(c + 'h0DC), 32'hFFFF_FFFE);
      write(18'(c), 32'h2);
      read_expect(18'(c), 32'h2);
      refusals_before = n_pulsed_sel;
      foreach (enable_words[i]) begin
        write(18'(c + 'h0DC), enable_words[i], 1'b1);
        read_expect(18'(c + 'h0DC), 32'h2);
        if (chan_shadow[k].mode !== MODE_SEL || chan_shadow[k].pulse.enable !== 1'b0
            || chan_shadow[k].pulse.capture !== 1'b1)
          fail($sformatf("refused enable %h changed the shadow of channel %0d", enable_words[i],
                         k));
      end
      if (n_pulsed_sel - refusals_before != 4) fail("enable refusals not counted by the model");
      write(18'(c + 'h0DC), 32'h0);
      write(18'(c + 'h0E0), 32'h1234);
      read_expect(18'(c + 'h0E0), 32'h1234);

      // SEL lands, and an enable refused in the copy clock stays out of both banks
      to_phase(3);
      write(18'h0_0008, 32'h100 << k);
      to_phase(14);
      write(18'(c + 'h0DC), 32'h1, 1'b1);
      if (chan_active[k].mode !== MODE_SEL || chan_active[k].pulse.enable !== 1'b0
          || chan_active[k].pulse.capture !== 1'b0 || chan_active[k].pulse.delay !== 16'h1234)
        fail($sformatf("channel %0d SEL bank after the copy: %h", k, chan_active[k].pulse));
      read_expect(18'(c + 'h0DC), 32'h0);

      // only the shadow counts, so a bank can leave SEL straight into pulsed operation
      write(18'(c), 32'h1);
      write(18'(c + 'h0DC), 32'h1);
      write(18'(c), 32'h2, 1'b1);
      write(18'h0_0008, 32'h100 << k);
      idle(18);
      if (chan_active[k].mode !== MODE_AP || chan_active[k].pulse.enable !== 1'b1)
        fail($sformatf("channel %0d did not leave SEL into pulsed operation", k));

      // without a setup phase a permitted value is refused too
      write(18'(c + 'h0DC), 32'h0);
      write(18'h0_0014, 32'h0);
      apb_no_setup(1'b1, 18'(c), 32'h2, 4'hF, data, err);
      if (!err) fail("CH_CTRL write accepted without a setup phase");
      read_expect(18'(c), 32'h1);
    end
    reset_block(3);
  endtask

  function automatic chan_events_t pulse_event(int position);
    chan_events_t events;
    events = '0;
    events.pulse.ended = position == 12;
    events.pulse.stopped = position == 13;
    events.pulse.refused = position == 14;
    events.capture_replaced = position == 15;
    return events;
  endfunction

  // PULSE_STATE, PULSE_COUNT and FF_CAUSE bit 7 from the channel status, and the four
  // pulse events as sticky bits into irq
  task automatic test_pulse_status();
    pulse_status_t pulse;
    logic [31:0] want;
    int c;
    quiet = 1'b1;
    fixed_status = 1'b1;
    for (int k = 0; k < NUM_CHANNELS; k++) fixed_chan_status[k] = '0;
    for (int n = 0; n < 12; n++) begin
      for (int k = 0; k < NUM_CHANNELS; k++) begin
        pulse = pulse_status_t'({$urandom, $urandom});
        if (n == 9) pulse = '1;
        if (n == 10) pulse = '0;
        pulse.state = pulse_state_e'(n % 3);
        fixed_chan_status[k].pulse = pulse;
        fixed_chan_status[k].ff.cause = ff_cause_t'(8'h1 << ((n + k) % 8));
      end
      idle(1);
      for (int k = 0; k < NUM_CHANNELS; k++) begin
        c = chan_base(k);
        pulse = fixed_chan_status[k].pulse;
        want = 32'(n % 3) | (32'(pulse.segment) << 8) | (32'(pulse.active_half) << 16)
             | (32'(pulse.valid) << 17) | (32'(pulse.pending) << 18) | (32'(pulse.busy) << 19);
        read_expect(18'(c + 'h160), want);
        read_expect(18'(c + 'h164), pulse.count);
        read_expect(18'(c + 'h150), 32'h1 << ((n + k) % 8));
        read_expect(18'(c + 'h15C), 32'h0);
      end
    end
    for (int k = 0; k < NUM_CHANNELS; k++) fixed_chan_status[k] = '0;

    for (int k = 0; k < NUM_CHANNELS; k++) begin
      for (int b = 12; b < 16; b++) status_bit_irq(k, b, pulse_event(b));
    end
    fixed_status = 1'b0;
    reset_block(3);
  endtask

  // The swap command is high in the clock after its write completes, for one clock
  task automatic test_pulse_swap();
    logic [31:0] data;
    bit err;
    int c;
    quiet = 1'b1;
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      c = chan_base(k);
      write(18'(c + 'h15C), 32'h1);
      for (int j = 0; j < NUM_CHANNELS; j++) begin
        if (chan_cmd[j].pulse_swap !== (j == k))
          fail($sformatf("swap of channel %0d is %b in the command clock of channel %0d", j,
                         chan_cmd[j].pulse_swap, k));
      end
      next_clock();
      if (chan_cmd[k].pulse_swap !== 1'b0) fail("swap command longer than one clock");
      write(18'(c + 'h15C), 32'hFFFF_FFFE);
      if (chan_cmd[k].pulse_swap !== 1'b0) fail("PULSE_CMD without bit 0 gave a swap");
      apb(1'b1, 18'(c + 'h15C), 32'h1, 4'h7, data, err);
      if (!err || chan_cmd[k].pulse_swap !== 1'b0) fail("partial PULSE_CMD write accepted");
      read_expect(18'(c + 'h15C), 32'h0);
      for (int n = 0; n < 3; n++) begin
        write(18'(c + 'h15C), 32'hFFFF_FFFF);
        if (chan_cmd[k].pulse_swap !== 1'b1) fail("back-to-back swap command lost");
      end
    end
  endtask

  task automatic pulse_transfer(bit write, int k, bit half, int segment, int word,
                              logic [31:0] data, logic [3:0] strb, bit expect_err,
                              output logic [31:0] rdata);
    bit err;
    logic [17:0] addr;
    addr = pulse_address(k, half, segment, word);
    apb(write, addr, data, strb, rdata, err);
    if (last_waits != PULSE_WAITS) begin
      fail($sformatf("pulse table %s %h took %0d wait states", write ? "write" : "read", addr,
                     last_waits));
    end
    if (err !== expect_err) begin
      fail($sformatf("pulse table %s %h: error %b, expected %b", write ? "write" : "read", addr,
                     err, expect_err));
    end
  endtask

  task automatic pulse_segment(int k, bit half, int segment, logic [31:0] words[4],
                               bit expect_err);
    logic [31:0] data;
    for (int w = 0; w < 4; w++) begin
      pulse_transfer(1'b1, k, half, segment, w, words[w], 4'hF, expect_err, data);
    end
  endtask

  // Reads the four words of a segment, which hold the written words less their unused bits
  task automatic pulse_expect(int k, bit half, int segment, logic [31:0] words[4]);
    logic [31:0] data;
    for (int w = 0; w < 4; w++) begin
      pulse_transfer(1'b0, k, half, segment, w, '0, 4'h0, 1'b0, data);
      if (data !== (words[w] & PULSE_WORD_MASK[w])) begin
        fail($sformatf("channel %0d half %0d segment %0d word %0d read %h, expected %h", k, half,
                       segment, w, data, words[w] & PULSE_WORD_MASK[w]));
      end
    end
  endtask

  function automatic void pulse_words(output logic [31:0] words[4]);
    for (int w = 0; w < 4; w++) words[w] = $urandom;
    words[0][31:18] = 14'($urandom_range(1, 'h3FFF));
  endfunction

  task automatic test_pulse_window();
    logic [31:0] data;
    logic [31:0] zero[4] = '{32'h0, 32'h0, 32'h0, 32'h0};
    logic [31:0] landed[4][4];
    logic [31:0] words[4];
    logic [31:0] held[4];
    int segments[4];
    int requests_before;
    int k;
    int c;
    bit err;
    quiet = 1'b1;
    pulse_live = 1'b1;

    // a transfer whose setup phase is the first clock after reset meets the busy clear
    reset_block(3);
    k = $urandom_range(0, NUM_CHANNELS - 1);
    pulse_transfer(1'b0, k, 1'b1, 0, 0, '0, 4'h0, 1'b0, data);
    if (data !== '0)
      fail($sformatf("pulse table read in the first clock after reset gave %h", data));
    reset_block(3);
    pulse_transfer(1'b1, k, 1'b1, 5, 0, 32'hFFFC_0001, 4'hF, 1'b1, data);
    read_expect(18'(chan_base(k) + 'h160), 32'h0008_0000);
    while (cyc <= PULSE_BUSY_LAST) next_clock();
    for (int j = 0; j < NUM_CHANNELS; j++) begin
      read_expect(18'(chan_base(j) + 'h160), 32'h0);
      pulse_expect(j, 1'b0, 0, zero);
      pulse_expect(j, 1'b1, 63, zero);
    end

    for (k = 0; k < NUM_CHANNELS; k++) begin
      c = chan_base(k);
      // segments 10 to 40 serve the held-word cases below
      segments = '{0, 1, $urandom_range(41, 62), 63};

      // whole segments land in the shadow half, half 1 after reset
      foreach (segments[i]) begin
        pulse_words(words);
        landed[i] = words;
        pulse_segment(k, 1'b1, segments[i], words, 1'b0);
      end
      foreach (segments[i]) begin
        pulse_expect(k, 1'b1, segments[i], landed[i]);
        pulse_expect(k, 1'b0, segments[i], zero);
      end

      // the active half takes no write
      pulse_words(words);
      pulse_segment(k, 1'b0, segments[2], words, 1'b1);
      pulse_expect(k, 1'b0, segments[2], zero);

      // the held words stay after a landing, so word 3 alone lands them again
      pulse_transfer(1'b1, k, 1'b1, 40, 3, 32'hABCD_1234, 4'hF, 1'b0, data);
      held = '{landed[3][0], landed[3][1], landed[3][2], 32'hABCD_1234};
      pulse_expect(k, 1'b1, 40, held);

      // each held word is one register, whatever segment its write names
      pulse_words(words);
      pulse_transfer(1'b1, k, 1'b1, 10, 0, words[0], 4'hF, 1'b0, data);
      pulse_transfer(1'b1, k, 1'b1, 11, 1, words[1], 4'hF, 1'b0, data);
      pulse_transfer(1'b1, k, 1'b1, 12, 2, words[2], 4'hF, 1'b0, data);
      pulse_transfer(1'b1, k, 1'b1, 13, 3, words[3], 4'hF, 1'b0, data);
      pulse_expect(k, 1'b1, 13, words);
      pulse_expect(k, 1'b1, 10, zero);
      pulse_expect(k, 1'b1, 12, zero);

      // a zero duration refuses the landing, and the duration may sit in its high bits alone
      held = words;
      pulse_transfer(1'b1, k, 1'b1, 13, 0, 32'h0003_5555, 4'hF, 1'b0, data);
      pulse_transfer(1'b1, k, 1'b1, 13, 1, 32'hFF03_AAAA, 4'hF, 1'b0, data);
      pulse_transfer(1'b1, k, 1'b1, 13, 3, 32'h0000_0777, 4'hF, 1'b1, data);
      pulse_expect(k, 1'b1, 13, held);
      pulse_transfer(1'b1, k, 1'b1, 14, 1, 32'h0004_2222, 4'hF, 1'b0, data);
      pulse_transfer(1'b1, k, 1'b1, 14, 3, 32'h0000_0888, 4'hF, 1'b0, data);
      held = '{32'h0003_5555, 32'h0004_2222, words[2], 32'h0000_0888};
      pulse_expect(k, 1'b1, 14, held);

      // partial strobes stay in the register file and take the wait states
      requests_before = pulse_requests;
      pulse_transfer(1'b1, k, 1'b1, 14, 3, 32'h0000_0999, 4'h7, 1'b1, data);
      pulse_transfer(1'b1, k, 1'b1, 14, 0, 32'hFFFF_FFFF, 4'h0, 1'b1, data);
      if (pulse_requests != requests_before) fail("partial pulse table write reached the channel");
      pulse_expect(k, 1'b1, 14, held);

      // a swap command stops shadow writes from the access after its command clock
      write(18'(c + 'h15C), 32'h1);
      pulse_words(words);
      pulse_segment(k, 1'b1, 20, words, 1'b1);
      read_expect(18'(c + 'h160), 32'h0004_0000);
      pulse_trigger_request[k] = 1'b1;
      next_clock();
      read_expect(18'(c + 'h160), 32'h0003_0000);
      read_expect(18'(c + 'h164), 32'h1);
      pulse_segment(k, 1'b1, 20, words, 1'b1);
      pulse_segment(k, 1'b0, 20, words, 1'b0);
      pulse_expect(k, 1'b0, 20, words);
      pulse_expect(k, 1'b1, 14, held);
      pulse_expect(k, 1'b1, 20, zero);

      // back to back reads, one every 7 clocks
      requests_before = pulse_requests;
      for (int n = 0; n < 4; n++) begin
        pulse_transfer(1'b0, k, n[0], $urandom_range(0, 63), n, '0, 4'h0, 1'b0, data);
      end
      if (pulse_requests != requests_before + 4)
        fail("pulse table reads did not each send a request");
    end

    // windows beyond the build and the space above the sixth answer at once
    for (int w = NUM_CHANNELS; w < 8; w++) begin
      for (int n = 0; n < 4; n++) begin
        apb(n[0], 18'h1_C000 + 18'(w * 'h800) + 18'($urandom_range(0, 511) * 4), 32'h1, 4'hF,
            data, err);
        if (!err || last_waits != 0 || data !== '0)
          fail($sformatf("pulse table window %0d beyond the build", w));
      end
    end
    pulse_live = 1'b0;
    reset_block(3);
  endtask

  function automatic logic [31:0] random_data(int addr);
    int edges[8] = '{0, 6, 7, 13, 14, 62, 63, 1023};
    logic [31:0] v;
    v = $urandom;
    if (addr >= 'h4000 && addr < 'h5800 && (addr % 'h400) == 'h03C && chance(85)) begin
      v[4:0]   = 5'($urandom_range(1, 31));
      v[12:8]  = 5'($urandom_range(1, 31));
      v[20:16] = 5'($urandom_range(0, v[12:8] - 1));
    end
    if (ch_ctrl_word(addr) && chance(30)) v[1:0] = 2'd2;
    if (vs_ctrl_word(addr) && chance(75)) v[2:0] = 3'($urandom_range(0, NUM_CHANNELS - 1));
    // table words with a zero duration, so that word 3 meets both held durations
    if (pulse_window(18'(addr)) && addr[3:2] inside {2'd0, 2'd1} && chance(30)) v[23:18] = '0;
    if (pulse_window(18'(addr)) && addr[3:2] == 2'd0 && chance(30)) v[31:24] = '0;
    // values at and around the ends of the feedforward ranges
    if (addr >= 'h4000 && addr < 'h5800 && (addr % 'h400) inside {'h0B4, 'h0B8, 'h0C0, 'h0CC}
        && chance(70)) begin
      v = 32'($urandom_range(0, 1026));
      if (chance(40)) v = 32'(edges[$urandom_range(0, 7)] + $urandom_range(0, 1));
      if (chance(10)) v[31:24] = 8'($urandom);
    end
    return v;
  endfunction

  task automatic test_random(int transfers);
    logic [31:0] data;
    logic [17:0] addr;
    logic [3:0] strb;
    bit err;
    int pick;
    quiet = 1'b0;
    random_hold = 1'b1;
    land_percent = 60;
    refuse_percent = 20;
    event_percent = 5;
    table_refuse_percent = 30;
    pulse_trigger_percent = 2;
    for (int n = 0; n < transfers; n++) begin
      pick = $urandom_range(0, 99);
      if (pick < 60) begin
        addr = 18'(map_q[$urandom_range(0, map_q.size()-1)].addr);
      end else if (pick < 75) begin
        addr = 18'h0_0008;
      end else if (pick < 82) begin
        addr = 18'(chan_base($urandom_range(0, NUM_CHANNELS - 1)) + 'h03C);
      end else if (pick < 85) begin
        addr = 18'(chan_base($urandom_range(0, NUM_CHANNELS - 1)));
      end else if (pick < 88) begin
        addr = 18'($urandom_range(0, 'h1FFFF));
      end else if (pick < 90) begin
        addr = 18'h1_0000 + 18'($urandom_range(0, 'hFFFF));
        if (chance(80)) addr[15:13] = 3'($urandom_range(0, NUM_CHANNELS - 1));
      end else if (pick < 94) begin
        addr = 18'h1_C000 + 18'($urandom_range(0, 'h3FFF));
        if (chance(80)) addr[13:11] = 3'($urandom_range(0, NUM_CHANNELS - 1));
      end else begin
        addr = 18'h2_0000 + 18'($urandom_range(0, 'h1FFFF));
      end
      addr[1:0] = 2'($urandom);
      strb = chance(90) ? 4'hF : 4'($urandom);
      if (addr[17:2] == 16'h0002 && chance(80)) begin
        data = '0;
        data[0] = chance(40);
        data[1] = chance(40);
        for (int k = 0; k < 6; k++) data[8+k] = chance(k < NUM_CHANNELS ? 40 : 3);
        apb(1'b1, addr, data, strb, data, err);
      end else begin
        apb(chance(50), addr, random_data(32'(addr) & ~3), strb, data, err);
      end
      if (chance(3)) apb_no_setup(chance(50), addr, random_data(32'(addr) & ~3), strb, data, err);
      if (chance(30)) idle($urandom_range(0, 20));
    end
    random_hold = 1'b0;
    hold = 1'b0;
    pulse_trigger_percent = 0;
    idle(40);
  endtask

  // SEQUENCE
  initial begin
    errors = 0;
    quiet = 1'b1;
    random_hold = 1'b0;
    land_percent = 70;
    refuse_percent = 20;
    event_percent = 5;
    hold = 1'b0;
    force_pll_events = '0;
    force_overrange = '0;
    fixed_status = 1'b0;
    watch_load_req = 1'b0;
    table_refuse_percent = 0;
    table_requests = 0;
    pulse_live = 1'b0;
    pulse_trigger_percent = 0;
    pulse_requests = 0;
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      table_age[k] = -1;
      pulse_age[k] = -1;
      pulse_trigger_request[k] = 1'b0;
      force_chan_events[k] = '0;
      fixed_chan_status[k] = '0;
      window_pending[k] = 1'b0;
      window_stage[k] = 1'b0;
    end
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    cyc = -1;
    build_map();
    model_reset();

    // reset asserted before the first edge, with an access phase on the bus
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    psel = 1'b1;
    penable = 1'b1;
    pwrite = 1'b1;
    paddr = 18'h0_0014;
    pwdata = '1;
    pstrb = 4'hF;
    idle(4);
    psel = 1'b0;
    penable = 1'b0;
    rst_n = 1'b1;

    $display("map: %0d registers, %0d channels", map_q.size(), NUM_CHANNELS);
    test_reset_values();
    test_access_types();
    test_unmapped();
    test_windows();
    test_control_commit();
    test_synth_hold();
    test_channel_commit();
    test_w1c_and_irq();
    test_latches();
    test_actions();
    test_reset_mid_transfer();
    test_no_setup();
    test_reserved_mode();
    test_sel_readback();
    test_sel_refusal();
    test_ff_registers();
    test_ff_actions();
    test_ff_status();
    test_ff_table();
    test_vs_ctrl();
    test_vs_status();
    test_pulse_registers();
    test_pulse_sel_refusal();
    test_pulse_status();
    test_pulse_swap();
    test_pulse_window();
    test_random(RANDOM_TRANSFERS);

    // the run must have reached every case it claims to check
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (n_copy[b] < 2) fail($sformatf("bank %0d copied only %0d times", b, n_copy[b]));
    end
    if (n_refused_write == 0) fail("no refused shadow write");
    if (n_write_in_copy == 0) fail("no shadow write in a copy clock");
    if (n_refuse == 0) fail("no refused ratio load");
    if (n_commit_error == 0) fail("no COMMIT error");
    if (n_window_read == 0) fail("no window read");
    if (n_w1c_event == 0) fail("no clear meeting an event");
    if (n_unmapped == 0 || n_partial == 0 || n_ro_write == 0) fail("error responses not reached");
    if (n_tuner_load < NUM_CHANNELS) fail("TUNER_STEPS not loaded on every channel");
    if (n_deferred == 0) fail("no deferred synthesizer commit");
    if (n_no_setup_window == 0 || n_no_setup_release == 0)
      fail("no access phase without setup in a window or after the release");
    if (n_reserved_mode == 0) fail("no reserved mode write");
    if (n_sel_refuse_active == 0 || n_sel_refuse_shadow == 0 || n_sel_refuse_both == 0)
      fail("a form of the SEL ratio refusal was not reached");
    if (n_sel_refuse_hold == 0) fail("no SEL ratio refusal in hold");
    if (n_sel_copy == 0) fail("no SEL bank copy");
    if (n_ratio_land == 0) fail("no ratio load landed");
    if (n_range_refused == 0) fail("no feedforward range refusal");
    if (n_ff_trigger == 0 || n_ff_clear < NUM_CHANNELS) fail("feedforward actions not reached");
    if (n_table_read == 0 || n_table_write == 0 || n_table_refused == 0 || n_table_partial == 0)
      fail("a table window response was not reached");
    if (n_table_outside == 0) fail("no table access beyond the build");
    if (n_ff_event == 0) fail("no feedforward status clear meeting an event");
    if (n_leader_refused == 0) fail("no refused leader write");
    if (n_leader_copy < NUM_CHANNELS) fail("leader changes did not land in every channel");
    if (n_vs_event < 3 * NUM_CHANNELS) fail("vector-sum status clears did not meet events");
    if (n_sel_pulsed == 0 || n_pulsed_sel == 0)
      fail("a form of the SEL and pulse refusal was not reached");
    if (n_pulse_read == 0 || n_pulse_write == 0 || n_pulse_refused == 0 || n_pulse_partial == 0)
      fail("a pulse table window response was not reached");
    if (n_pulse_outside == 0) fail("no pulse table access beyond the build");
    if (n_pulse_swap < NUM_CHANNELS) fail("swap commands did not reach every channel");
    if (n_pulse_event < 4 * NUM_CHANNELS) fail("pulse status clears did not meet events");
    $display("copies %0d %0d, refused writes %0d, writes in copy clock %0d, refused loads %0d",
             n_copy[0], n_copy[1], n_refused_write, n_write_in_copy, n_refuse);
    $display("commit errors %0d, window reads %0d, clears meeting events %0d, unmapped %0d",
             n_commit_error, n_window_read, n_w1c_event, n_unmapped);
    $display("access phases without setup %0d, in windows %0d, after the release %0d", n_no_setup,
             n_no_setup_window, n_no_setup_release);
    $display("TUNER_STEPS loads %0d", n_tuner_load);
    $display("reserved mode writes %0d", n_reserved_mode);
    $display("SEL refusals: active %0d, shadow %0d, both %0d, in hold %0d", n_sel_refuse_active,
             n_sel_refuse_shadow, n_sel_refuse_both, n_sel_refuse_hold);
    $display("ratio loads landed %0d, SEL bank copies %0d", n_ratio_land, n_sel_copy);
    $display("feedforward range refusals %0d, triggers %0d, clears %0d", n_range_refused,
             n_ff_trigger, n_ff_clear);
    $display("table reads %0d, writes %0d, refused %0d, partial %0d, beyond the build %0d",
             n_table_read, n_table_write, n_table_refused, n_table_partial, n_table_outside);
    $display("refused leader writes %0d, leader copies %0d, vector-sum clears meeting events %0d",
             n_leader_refused, n_leader_copy, n_vs_event);
    $display("SEL refused with pulsed operation %0d, enable refused with SEL %0d", n_sel_pulsed,
             n_pulsed_sel);
    $display("pulse table reads %0d, writes %0d, refused %0d, partial %0d, beyond the build %0d",
             n_pulse_read, n_pulse_write, n_pulse_refused, n_pulse_partial, n_pulse_outside);
    $display("swap commands %0d, pulse status clears meeting events %0d", n_pulse_swap,
             n_pulse_event);
    $display("clocks %0d, errors %0d", cyc, errors);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
