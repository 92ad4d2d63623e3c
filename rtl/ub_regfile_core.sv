// APB4 decode, global registers, control and synthesizer banks of the register file
module ub_regfile_core
  import ub_pkg::*;
  import ub_reg_pkg::*;
#(
  parameter  int unsigned NUM_CHANNELS = 3,
  localparam int unsigned NUM_INPUTS   = 2 * NUM_CHANNELS + 1
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  // APB4
  input  logic                                   psel_i,
  input  logic                                   penable_i,
  input  logic                                   pwrite_i,
  input  logic          [            17:0]       paddr_i,
  input  logic          [            31:0]       pwdata_i,
  input  logic          [             3:0]       pstrb_i,
  input  logic          [             2:0]       pprot_i,
  output logic          [            31:0]       prdata_o,
  output logic                                   pready_o,
  output logic                                   pslverr_o,
  output logic                                   irq_o,
  input  timing_t                                timing_i,
  // banks
  output ctrl_bank_t                             ctrl_active_o,
  output logic                                   ctrl_commit_o,
  output synth_bank_t                            synth_active_o,
  output synth_bank_t                            synth_shadow_o,
  output logic                                   synth_pending_o,
  output logic                                   synth_commit_o,
  input  logic                                   synth_land_i,
  input  logic                                   hold_i,
  // channel banks
  output logic          [             7:0]       chan_word_o,         // word offset in the channel
  output logic          [NUM_CHANNELS-1:0]       chan_write_o,
  output logic          [NUM_CHANNELS-1:0]       chan_read_o,
  output logic          [NUM_CHANNELS-1:0]       chan_request_o,
  input  logic          [NUM_CHANNELS-1:0][31:0] chan_rdata_i,
  input  logic          [NUM_CHANNELS-1:0]       chan_hit_i,
  input  logic          [NUM_CHANNELS-1:0]       chan_read_only_i,
  input  logic          [NUM_CHANNELS-1:0]       chan_writable_i,
  input  logic          [NUM_CHANNELS-1:0]       chan_ratio_valid_i,
  input  logic          [NUM_CHANNELS-1:0]       chan_pending_i,
  input  logic          [NUM_CHANNELS-1:0]       chan_tuner_load_i,
  input  logic          [NUM_CHANNELS-1:0]       chan_irq_i,
  input  logic          [NUM_CHANNELS-1:0]       chan_sel_shadow_i,    // shadow mode is SEL
  input  logic          [NUM_CHANNELS-1:0]       chan_pulse_shadow_i,  // shadow PULSE_CTRL.enable
  // status and events from units
  input  pll_status_t                            pll_status_i,
  input  pll_events_t                            pll_events_i,
  input  rot_status_t                            rot_status_i,
  input  logic          [            31:0]       dropout_count_i,
  input  logic          [  NUM_INPUTS-1:0]       overrange_i,
  output logic          [NUM_CHANNELS-1:0]       tuner_load_o,
  output logic signed   [            31:0]       tuner_load_value_o,
  // capture windows
  output capture_read_t [NUM_CHANNELS-1:0]       capture_read_o,
  input  logic          [NUM_CHANNELS-1:0][31:0] capture_rdata_i,
  // feedforward
  output logic                                   ff_trigger_o,
  output ff_access_t    [NUM_CHANNELS-1:0]       ff_access_o,
  input  logic          [NUM_CHANNELS-1:0][31:0] ff_rdata_i,
  input  logic          [NUM_CHANNELS-1:0]       ff_refused_i,
  // pulse tables
  output pulse_access_t [NUM_CHANNELS-1:0]       pulse_access_o,
  input  logic          [NUM_CHANNELS-1:0][31:0] pulse_rdata_i,
  input  logic          [NUM_CHANNELS-1:0]       pulse_refused_i
);

  `include "ub_assert.svh"

  localparam int unsigned CHAN_ADDR_W = 4;  // paddr[13:10]
  localparam int unsigned WINDOW_INDEX_W = 3;  // paddr[16:14]
  localparam int unsigned TABLE_INDEX_W = 3;  // paddr[15:13]
  localparam int unsigned PULSE_INDEX_W = 3;  // paddr[13:11]
  localparam int unsigned PULSE_HALF_BIT = PULSE_SEGMENT_W + 4;
  localparam int unsigned WAIT_W = 3;
  localparam logic [WAIT_W-1:0] CAPTURE_LAST_WAIT = WAIT_W'(CAPTURE_WAIT_STATES);
  localparam logic [WAIT_W-1:0] TABLE_LAST_WAIT = WAIT_W'(FF_TABLE_WAIT_STATES);
  localparam logic [WAIT_W-1:0] PULSE_LAST_WAIT = WAIT_W'(PULSE_TABLE_WAIT_STATES);
  localparam logic [31:0] BUILD_VALUE = (32'(REVISION) << BUILD_REVISION_LSB)
                                      | (NUM_INPUTS << BUILD_INPUTS_LSB)
                                      | (NUM_CHANNELS << BUILD_CHANNELS_LSB);

  // ACCESS PHASE
  logic                      setup;
  logic                      armed_q;
  logic [              17:2] address_q;  // paddr of the setup phase
  logic                      write_q;
  logic                      access;
  logic                      complete;
  logic                      write_ok;
  logic                      read_ok;
  logic                      error;
  logic                      full_strobe_q;
  logic [        WAIT_W-1:0] wait_q;
  logic [        WAIT_W-1:0] wait_d;
  logic [        WAIT_W-1:0] last_wait;

  // REGION DECODE
  logic                      global_sel;
  logic                      ctrl_sel;
  logic                      synth_sel;
  logic                      chan_space;
  logic                      window_space;
  logic [   CHAN_ADDR_W-1:0] chan_index;
  logic [WINDOW_INDEX_W-1:0] window_index;
  logic                      chan_sel_valid;
  logic                      window_sel_valid;
  logic [  NUM_CHANNELS-1:0] chan_sel;
  logic [  NUM_CHANNELS-1:0] window_sel;
  logic [  NUM_CHANNELS-1:0] capture_request;
  logic                      table_space;
  logic [ TABLE_INDEX_W-1:0] table_index;
  logic                      table_sel_valid;
  logic [  NUM_CHANNELS-1:0] table_sel;
  logic [  NUM_CHANNELS-1:0] table_request;
  logic                      pulse_space;
  logic [ PULSE_INDEX_W-1:0] pulse_index;
  logic                      pulse_sel_valid;
  logic [  NUM_CHANNELS-1:0] pulse_sel;
  logic [  NUM_CHANNELS-1:0] pulse_request;
  logic [              31:0] table_rdata;
  logic                      table_refused;
  logic                      hit;
  logic                      read_only;
  logic                      writable;
  logic [              31:0] rdata;

  // GLOBAL REGISTERS
  logic [              31:0] global_rdata;
  logic                      global_hit;
  logic                      global_read_only;
  logic [      STATUS_W-1:0] status_q;
  logic [      STATUS_W-1:0] status_d;
  logic [      STATUS_W-1:0] status_event;
  logic [      STATUS_W-1:0] status_clear;
  logic [      STATUS_W-1:0] irq_enable_q;
  logic [      STATUS_W-1:0] irq_enable_d;
  logic [    NUM_INPUTS-1:0] ovr_status_q;
  logic [    NUM_INPUTS-1:0] ovr_status_d;
  logic [    NUM_INPUTS-1:0] ovr_clear;
  logic [    NUM_INPUTS-1:0] ovr_irq_enable_q;
  logic [    NUM_INPUTS-1:0] ovr_irq_enable_d;
  logic [              31:0] timestamp_hi_q;
  logic [              31:0] timestamp_hi_d;
  logic [        ACC_W-33:0] freq_hi_q;
  logic [        ACC_W-33:0] freq_hi_d;
  logic                      irq_q;
  logic                      irq_d;
  logic [  NUM_CHANNELS-1:0] tuner_load_q;
  logic [              31:0] tuner_load_value_q;
  logic                      ff_trigger_q;
  logic                      ff_trigger_d;

  // WRITE DATA CHECKS
  logic                      setup_commit;
  logic                      setup_chan;
  loop_mode_e                setup_mode;
  logic                      setup_sel;     // shadow of the setup channel
  logic                      setup_pulsed;
  logic                      mode_error;
  logic                      pulse_error;
  logic                      leader_error;
  logic                      value_error;
  logic                      data_error;
  logic                      data_error_q;
  logic                      mode_write;
  logic                      range_write;
  logic                      leader_write;
  logic                      pulse_write;

  // COMMIT
  logic                      commit_write;
  logic                      commit_error;
  logic [              31:0] pending_word;
  logic                      ctrl_request;
  logic                      synth_request;
  logic                      ctrl_pending;

  // BANK PORTS
  logic [              31:0] ctrl_rdata;
  logic                      ctrl_hit;
  logic                      ctrl_writable;
  logic [              31:0] synth_rdata;
  logic                      synth_hit;
  logic                      synth_writable;

  // UNUSED INPUTS
  // The protection bits and address byte lanes are ignored, and hold is read by assertions only.
  logic                      unused_inputs;
  assign unused_inputs = ^{pprot_i, paddr_i[1:0], hold_i};

  // SETUP PHASE
  // The address, direction, strobes and the write data checks (COMMIT and the
  // channel words with refused values) are registered in the setup phase, which
  // APB4 holds through the access phase. The decode, the read select and the
  // error then start from registers, while the data read stay those of the
  // access clock.
  // No write completes between the two phases, so the shadow ratios behind the
  // COMMIT check cannot change. An access phase without its own setup phase,
  // such as one cut by reset, completes at once with an error.
  assign setup = psel_i & ~penable_i;

  // The data checks decode the setup address themselves, so the access phase
  // sees a single flag.
  assign setup_commit = paddr_i[17:2] == {GLOBAL_BASE[17:12], REG_COMMIT[11:2]};
  assign setup_chan = paddr_i[17:14] == CHAN_BASE[17:14];

  // SEL and pulsed operation exclude each other in a shadow bank
  always_comb begin
    setup_sel    = 1'b0;
    setup_pulsed = 1'b0;
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      if (paddr_i[13:10] == CHAN_ADDR_W'(k)) begin
        setup_sel    = chan_sel_shadow_i[k];
        setup_pulsed = chan_pulse_shadow_i[k];
      end
    end
  end

  assign setup_mode = loop_mode_e'(pwdata_i[CH_CTRL_MODE+:CH_CTRL_MODE_W]);
  assign mode_error = (setup_mode == MODE_RESERVED) | ((setup_mode == MODE_SEL) & setup_pulsed);
  assign pulse_error = pwdata_i[PULSE_CTRL_ENABLE] & setup_sel;
  assign leader_error = 32'(pwdata_i[VS_LEADER_LSB+:CHAN_INDEX_W]) >= NUM_CHANNELS;

  // The feedforward ranges are judged on the whole written word, not on the stored bits
  always_comb begin
    value_error = 1'b0;
    unique case (paddr_i[9:2])
      REG_CH_CTRL[9:2]: begin
        value_error = mode_error;
      end
      REG_FF_ENTRY_LOG2[9:2]: begin
        value_error = pwdata_i > 32'(FF_ENTRY_LOG2_MAX);
      end
      REG_FF_LENGTH[9:2]: begin
        value_error = (pwdata_i < 32'(FF_LENGTH_MIN)) || (pwdata_i > 32'(FF_LENGTH_MAX));
      end
      REG_FF_ADVANCE[9:2]: begin
        value_error = pwdata_i > 32'(FF_ADVANCE_MAX);
      end
      REG_FF_LEAK[9:2]: begin
        value_error = pwdata_i > FF_MAX_LEAK;
      end
      REG_VS_CTRL[9:2]: begin
        value_error = leader_error;
      end
      REG_PULSE_CTRL[9:2]: begin
        value_error = pulse_error;
      end
      default: begin
      end
    endcase
  end

  assign data_error = (setup_commit & commit_error) | (setup_chan & value_error);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q       <= 1'b0;
      address_q     <= '0;
      write_q       <= 1'b0;
      full_strobe_q <= 1'b0;
      data_error_q  <= 1'b0;
    end else if (setup) begin
      armed_q       <= 1'b1;
      address_q     <= paddr_i[17:2];
      write_q       <= pwrite_i;
      full_strobe_q <= &pstrb_i;
      data_error_q  <= data_error;
    end else if (pready_o) begin
      armed_q <= 1'b0;
    end
  end

  // ACCESS PHASE
  assign access           = psel_i & penable_i;

  assign global_sel       = address_q[17:12] == GLOBAL_BASE[17:12];
  assign ctrl_sel         = address_q[17:12] == CTRL_BANK_BASE[17:12];
  assign synth_sel        = address_q[17:12] == SYNTH_BANK_BASE[17:12];
  assign chan_space       = address_q[17:14] == CHAN_BASE[17:14];
  assign window_space     = address_q[17] == CAPTURE_BASE[17];
  assign table_space      = address_q[17:16] == FF_TABLE_BASE[17:16];
  assign chan_index       = address_q[13:10];
  assign window_index     = address_q[16:14];
  assign table_index      = address_q[15:13];
  assign pulse_space      = address_q[17:14] == PULSE_TABLE_BASE[17:14];
  assign pulse_index      = address_q[13:11];

  assign chan_sel_valid   = chan_space & (32'(chan_index) < NUM_CHANNELS);
  assign window_sel_valid = window_space & (32'(window_index) < NUM_CHANNELS);
  assign table_sel_valid  = table_space & (32'(table_index) < NUM_CHANNELS);
  assign pulse_sel_valid  = pulse_space & (32'(pulse_index) < NUM_CHANNELS);

  for (genvar k = 0; k < NUM_CHANNELS; k++) begin : g_select
    assign chan_sel[k]   = chan_space & (chan_index == CHAN_ADDR_W'(k));
    assign window_sel[k] = window_space & (window_index == WINDOW_INDEX_W'(k));
    assign table_sel[k]  = table_space & (table_index == TABLE_INDEX_W'(k));
    assign pulse_sel[k]  = pulse_space & (pulse_index == PULSE_INDEX_W'(k));
  end

  // Window accesses wait for the capture RAM or a table, every other access
  // completes at once. The pulse windows lie in the feedforward table space
  // above its last channel.
  always_comb begin
    last_wait = CAPTURE_LAST_WAIT;
    if (pulse_space) begin
      last_wait = PULSE_LAST_WAIT;
    end else if (table_space) begin
      last_wait = TABLE_LAST_WAIT;
    end
  end

  always_comb begin
    wait_d   = '0;
    complete = access;
    if (access && armed_q && (window_sel_valid || table_sel_valid || pulse_sel_valid)) begin
      complete = wait_q == last_wait;
      wait_d   = complete ? '0 : wait_q + WAIT_W'(1);
    end
  end

  // ERROR AND DATA SELECT
  always_comb begin
    hit       = 1'b0;
    read_only = 1'b0;
    writable  = 1'b1;
    rdata     = '0;
    if (global_sel) begin
      hit       = global_hit;
      read_only = global_read_only;
      rdata     = global_rdata;
    end else if (ctrl_sel) begin
      hit      = ctrl_hit;
      writable = ctrl_writable;
      rdata    = ctrl_rdata;
    end else if (synth_sel) begin
      hit      = synth_hit;
      writable = synth_writable;
      rdata    = synth_rdata;
    end else if (window_sel_valid) begin
      hit       = 1'b1;
      read_only = 1'b1;
      for (int k = 0; k < NUM_CHANNELS; k++) begin
        if (window_sel[k]) begin
          rdata = capture_rdata_i[k];
        end
      end
    end else if (table_sel_valid || pulse_sel_valid) begin
      hit = 1'b1;
    end else if (chan_sel_valid) begin
      for (int k = 0; k < NUM_CHANNELS; k++) begin
        if (chan_sel[k]) begin
          hit       = chan_hit_i[k];
          read_only = chan_read_only_i[k];
          writable  = chan_writable_i[k];
          rdata     = chan_rdata_i[k];
        end
      end
    end
  end

  // The channel holds its read data and refusal from the completing clock on.
  // They join after the register select, so the decode path to prdata_o gains
  // a single OR.
  always_comb begin
    table_rdata   = '0;
    table_refused = 1'b0;
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      table_rdata   = table_rdata | (ff_rdata_i[k] & {32{table_sel[k]}})
                    | (pulse_rdata_i[k] & {32{pulse_sel[k]}});
      table_refused = table_refused | (ff_refused_i[k] & table_sel[k])
                    | (pulse_refused_i[k] & pulse_sel[k]);
    end
  end

  assign commit_write = global_sel & (address_q[11:2] == REG_COMMIT[11:2]);
  assign mode_write   = chan_space & (address_q[9:2] == REG_CH_CTRL[9:2]);
  assign range_write  = chan_space & (address_q[9:2] inside {REG_FF_ENTRY_LOG2[9:2],
                                                             REG_FF_LENGTH[9:2],
                                                             REG_FF_ADVANCE[9:2],
                                                             REG_FF_LEAK[9:2]});
  assign leader_write = chan_space & (address_q[9:2] == REG_VS_CTRL[9:2]);
  assign pulse_write  = chan_space & (address_q[9:2] == REG_PULSE_CTRL[9:2]);

  // A read fails on the address alone, so the write checks stay off the read data
  always_comb begin
    error = ~hit;
    if (write_q) begin
      error = ~hit | read_only | ~full_strobe_q | ~writable | data_error_q | table_refused;
    end
    if (!armed_q) begin
      error = 1'b1;
    end
  end

  // Reads, writes and window requests take the reset through armed_q, which it
  // clears, and only pready_o takes the port. Used as data, the port came
  // through the reset buffers of the whole build into the table's trigger.
  assign write_ok  = access & complete & write_q & ~error;
  assign read_ok   = access & complete & ~write_q & armed_q & hit;

  assign pready_o  = rst_ni & access & complete;
  assign pslverr_o = pready_o & error;
  assign prdata_o  = read_ok ? (rdata | table_rdata) : '0;

  // CAPTURE READ REQUEST
  for (genvar k = 0; k < NUM_CHANNELS; k++) begin : g_capture
    assign capture_request[k]     = access & armed_q & ~write_q & window_sel[k]
                                  & (wait_q == '0);
    assign capture_read_o[k].req = capture_request[k];
    assign capture_read_o[k].addr = address_q[CAPTURE_ADDR_W+1:2];
  end

  // FEEDFORWARD TABLE REQUEST
  // A write without all four strobes is refused here and never reaches the
  // channel, though it still takes the window's wait states.
  for (genvar k = 0; k < NUM_CHANNELS; k++) begin : g_table
    assign table_request[k]      = access & armed_q & table_sel[k] & (wait_q == '0)
                                 & (~write_q | full_strobe_q);
    assign ff_access_o[k].req    = table_request[k];
    assign ff_access_o[k].write  = write_q;
    assign ff_access_o[k].entry  = address_q[FF_ENTRY_W+2:3];
    assign ff_access_o[k].q_word = address_q[2];
    assign ff_access_o[k].wdata  = pwdata_i;
  end

  // PULSE TABLE REQUEST
  // As for the feedforward table, a write without all four strobes stays here.
  for (genvar k = 0; k < NUM_CHANNELS; k++) begin : g_pulse
    assign pulse_request[k]          = access & armed_q & pulse_sel[k] & (wait_q == '0)
                                     & (~write_q | full_strobe_q);
    assign pulse_access_o[k].req     = pulse_request[k];
    assign pulse_access_o[k].write   = write_q;
    assign pulse_access_o[k].half    = address_q[PULSE_HALF_BIT];
    assign pulse_access_o[k].segment = address_q[PULSE_HALF_BIT-1:4];
    assign pulse_access_o[k].word    = address_q[3:2];
    assign pulse_access_o[k].wdata   = pwdata_i;
  end

  // COMMIT REQUESTS
  // A write naming an absent channel or an invalid shadow ratio requests nothing at all
  always_comb begin
    commit_error = 1'b0;
    for (int k = 0; k < MAX_CHANNELS; k++) begin
      if (k >= NUM_CHANNELS) begin
        commit_error = commit_error | pwdata_i[COMMIT_CHAN_BIT+k];
      end else begin
        commit_error = commit_error | (pwdata_i[COMMIT_CHAN_BIT+k] & ~chan_ratio_valid_i[k]);
      end
    end
  end

  assign ctrl_request = write_ok & commit_write & pwdata_i[COMMIT_CTRL_BIT];
  assign synth_request = write_ok & commit_write & pwdata_i[COMMIT_SYNTH_BIT];
  assign chan_request_o = {NUM_CHANNELS{write_ok & commit_write}}
                        & pwdata_i[COMMIT_CHAN_BIT+:NUM_CHANNELS];

  always_comb begin
    pending_word                                = '0;
    pending_word[COMMIT_CTRL_BIT]               = ctrl_pending;
    pending_word[COMMIT_SYNTH_BIT]              = synth_pending_o;
    pending_word[COMMIT_CHAN_BIT+:NUM_CHANNELS] = chan_pending_i;
  end

  // GLOBAL DECODE
  always_comb begin
    global_rdata     = '0;
    global_hit       = 1'b1;
    global_read_only = 1'b1;
    unique case (address_q[11:2])
      REG_ID[11:2]: begin
        global_rdata = ID_VALUE;
      end
      REG_BUILD[11:2]: begin
        global_rdata = BUILD_VALUE;
      end
      REG_COMMIT[11:2]: begin
        global_rdata     = pending_word;
        global_read_only = 1'b0;
      end
      REG_STATUS[11:2]: begin
        global_rdata[STATUS_W-1:0] = status_q;
        global_read_only           = 1'b0;
      end
      REG_IRQ_ENABLE[11:2]: begin
        global_rdata[STATUS_W-1:0] = irq_enable_q;
        global_read_only           = 1'b0;
      end
      REG_OVR_STATUS[11:2]: begin
        global_rdata[NUM_INPUTS-1:0] = ovr_status_q;
        global_read_only             = 1'b0;
      end
      REG_OVR_IRQ_ENABLE[11:2]: begin
        global_rdata[NUM_INPUTS-1:0] = ovr_irq_enable_q;
        global_read_only             = 1'b0;
      end
      REG_TIMESTAMP_LO[11:2]: begin
        global_rdata = timing_i.timestamp[31:0];
      end
      REG_TIMESTAMP_HI[11:2]: begin
        global_rdata = timestamp_hi_q;
      end
      REG_DROPOUT_COUNT[11:2]: begin
        global_rdata = dropout_count_i;
      end
      REG_PLL_STATE[11:2]: begin
        global_rdata[PLL_STATE_LOCKED]      = pll_status_i.locked;
        global_rdata[PLL_STATE_HOLD]        = pll_status_i.hold;
        global_rdata[PLL_STATE_REF_PRESENT] = pll_status_i.ref_present;
        global_rdata[PLL_STATE_ENABLED]     = ctrl_active_o.pll_enable;
      end
      REG_PLL_FREQ_LO[11:2]: begin
        global_rdata = pll_status_i.freq_applied[31:0];
      end
      REG_PLL_FREQ_HI[11:2]: begin
        global_rdata = 32'(freq_hi_q);
      end
      REG_PLL_DETECTOR[11:2]: begin
        global_rdata = 32'(pll_status_i.detector);
      end
      REG_REF_POWER[11:2]: begin
        global_rdata = pll_status_i.ref_power;
      end
      REG_ROT_STATE[11:2]: begin
        global_rdata[ROT_STATE_BUSY]                     = rot_status_i.busy;
        global_rdata[ROT_REMAINING_LSB+:ROT_REMAINING_W] = rot_status_i.remaining;
      end
      REG_FF_TRIGGER[11:2]: begin
        global_read_only = 1'b0;
      end
      default: begin
        global_hit = 1'b0;
      end
    endcase
  end

  // GLOBAL WRITES AND LATCHES
  assign status_event[STATUS_PLL_UNLOCK]  = pll_events_i.unlock;
  assign status_event[STATUS_REF_LOSS]    = pll_events_i.ref_loss;
  assign status_event[STATUS_REF_RETURN]  = pll_events_i.ref_return;
  assign status_event[STATUS_ROT_DONE]    = pll_events_i.rot_done;
  assign status_event[STATUS_ROT_REFUSED] = pll_events_i.rot_refused;

  always_comb begin
    status_clear     = '0;
    ovr_clear        = '0;
    irq_enable_d     = irq_enable_q;
    ovr_irq_enable_d = ovr_irq_enable_q;
    timestamp_hi_d   = timestamp_hi_q;
    freq_hi_d        = freq_hi_q;
    ff_trigger_d     = 1'b0;
    if (write_ok && global_sel) begin
      unique case (address_q[11:2])
        REG_STATUS[11:2]: begin
          status_clear = pwdata_i[STATUS_W-1:0];
        end
        REG_IRQ_ENABLE[11:2]: begin
          irq_enable_d = pwdata_i[STATUS_W-1:0];
        end
        REG_OVR_STATUS[11:2]: begin
          ovr_clear = pwdata_i[NUM_INPUTS-1:0];
        end
        REG_OVR_IRQ_ENABLE[11:2]: begin
          ovr_irq_enable_d = pwdata_i[NUM_INPUTS-1:0];
        end
        REG_FF_TRIGGER[11:2]: begin
          ff_trigger_d = pwdata_i[FF_TRIGGER_BIT];
        end
        default: begin
        end
      endcase
    end
    if (read_ok && global_sel) begin
      if (address_q[11:2] == REG_TIMESTAMP_LO[11:2]) begin
        timestamp_hi_d = timing_i.timestamp[63:32];
      end
      if (address_q[11:2] == REG_PLL_FREQ_LO[11:2]) begin
        freq_hi_d = pll_status_i.freq_applied[ACC_W-1:32];
      end
    end
  end

  // An event in the clock of the clearing write wins
  assign status_d = (status_q & ~status_clear) | status_event;
  assign ovr_status_d = (ovr_status_q & ~ovr_clear) | overrange_i;

  assign irq_d = (|(status_d & irq_enable_d)) | (|(ovr_status_d & ovr_irq_enable_d))
               | (|chan_irq_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q           <= '0;
      status_q         <= '0;
      irq_enable_q     <= '0;
      ovr_status_q     <= '0;
      ovr_irq_enable_q <= '0;
      timestamp_hi_q   <= '0;
      freq_hi_q        <= '0;
      irq_q            <= 1'b0;
      ff_trigger_q     <= 1'b0;
    end else begin
      wait_q           <= wait_d;
      status_q         <= status_d;
      irq_enable_q     <= irq_enable_d;
      ovr_status_q     <= ovr_status_d;
      ovr_irq_enable_q <= ovr_irq_enable_d;
      timestamp_hi_q   <= timestamp_hi_d;
      freq_hi_q        <= freq_hi_d;
      irq_q            <= irq_d;
      ff_trigger_q     <= ff_trigger_d;
    end
  end

  assign irq_o        = irq_q;
  assign ff_trigger_o = ff_trigger_q;

  // CONTROL BANK
  ub_regfile_bank_ctrl #(
    .NUM_INPUTS(NUM_INPUTS)
  ) u_ctrl (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .word_i    (address_q[11:2]),
    .write_i   (write_ok & ctrl_sel),
    .wdata_i   (pwdata_i),
    .rdata_o   (ctrl_rdata),
    .hit_o     (ctrl_hit),
    .writable_o(ctrl_writable),
    .request_i (ctrl_request),
    .boundary_i(timing_i.slot_last),
    .active_o  (ctrl_active_o),
    .pending_o (ctrl_pending),
    .commit_o  (ctrl_commit_o)
  );

  // SYNTHESIZER BANK
  ub_regfile_bank_synth u_synth (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .word_i    (address_q[11:2]),
    .write_i   (write_ok & synth_sel),
    .wdata_i   (pwdata_i),
    .rdata_o   (synth_rdata),
    .hit_o     (synth_hit),
    .writable_o(synth_writable),
    .request_i (synth_request),
    .land_i    (synth_land_i),
    .active_o  (synth_active_o),
    .shadow_o  (synth_shadow_o),
    .pending_o (synth_pending_o),
    .commit_o  (synth_commit_o)
  );

  // CHANNEL BANK STROBES
  assign chan_word_o = address_q[9:2];

  for (genvar k = 0; k < NUM_CHANNELS; k++) begin : g_chan
    assign chan_write_o[k] = write_ok & chan_sel[k];
    assign chan_read_o[k]  = read_ok & chan_sel[k];
  end

  // TUNER STEP LOAD
  // The load leaves through a register, because its strobe comes from the bus
  // ports and every channel's step counter adds behind it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tuner_load_q       <= '0;
      tuner_load_value_q <= '0;
    end else begin
      tuner_load_q <= chan_tuner_load_i;
      if (|chan_tuner_load_i) begin
        tuner_load_value_q <= pwdata_i;
      end
    end
  end

  assign tuner_load_o       = tuner_load_q;
  assign tuner_load_value_o = tuner_load_value_q;

  // ASSERTIONS
  `UB_STATIC_ASSERT(s_channels_fit, NUM_CHANNELS >= 1 && NUM_CHANNELS <= MAX_CHANNELS)
  // the region decode takes its fields straight from the address bits
  `UB_STATIC_ASSERT(s_channel_stride, CHAN_STRIDE == 18'h0_0400 && CHAN_BASE[13:0] == '0)
  `UB_STATIC_ASSERT(s_window_stride, CAPTURE_STRIDE == 18'h0_4000 && CAPTURE_BASE[16:0] == '0)
  `UB_STATIC_ASSERT(s_table_stride, FF_TABLE_STRIDE == 18'h0_2000 && FF_TABLE_BASE[15:0] == '0
                                    && FF_TABLE_ENTRY_STRIDE == 18'h0_0008)
  `UB_STATIC_ASSERT(s_pulse_stride, PULSE_TABLE_STRIDE == 18'h0_0800
                                    && PULSE_TABLE_BASE[13:0] == '0
                                    && PULSE_TABLE_HALF_STRIDE == 18'(1 << PULSE_HALF_BIT)
                                    && PULSE_TABLE_SEGMENT_STRIDE == 18'h0_0010)
  // the pulse windows sit where the table index is past every build
  `UB_STATIC_ASSERT(s_pulse_above_tables, PULSE_TABLE_BASE[17:16] == FF_TABLE_BASE[17:16]
                                          && 32'(PULSE_TABLE_BASE[15:13]) >= MAX_CHANNELS)
  `UB_STATIC_ASSERT(s_waits_fit, FF_TABLE_WAIT_STATES < 2 ** WAIT_W
                                 && CAPTURE_WAIT_STATES < 2 ** WAIT_W
                                 && PULSE_TABLE_WAIT_STATES < 2 ** WAIT_W)
  `UB_RESET_AGE(reset_age)
  `UB_ASSERT(a_ready_low_in_reset, !rst_ni |-> !pready_o, clk_i, 1'b1)
  `UB_ASSERT(a_irq_low_in_reset, !rst_ni |-> !irq_o, clk_i, 1'b1)
  `UB_ASSERT(a_synth_land_in_slot_last, synth_land_i |-> timing_i.slot_last)
  `UB_ASSERT(a_ctrl_active_at_boundary, !$past(timing_i.slot_last) |-> $stable(ctrl_active_o))
  `UB_ASSERT(a_synth_at_land, $changed(synth_active_o) |-> $past(synth_land_i | synth_commit_o))
  `UB_ASSERT(a_window_two_waits, pready_o && armed_q && window_sel_valid |-> $past(access) && $past
                                 (access, 2))
  `UB_ASSERT(a_address_held,
             access && armed_q |-> paddr_i[17:2] == address_q && pwrite_i == write_q)
  `UB_ASSERT(
      a_checks_held,
      access && armed_q && write_q |-> &pstrb_i == full_strobe_q && data_error == data_error_q)
  `UB_ASSERT(a_unarmed_refused, access && !armed_q |-> pready_o && pslverr_o && !write_ok)
  `UB_ASSERT(a_read_error_zero, pready_o && pslverr_o && !write_q |-> prdata_o == '0)
  `UB_ASSERT(a_table_six_waits,
             pready_o && armed_q && table_sel_valid
             |-> reset_age >= 5'd7 && $past(setup, 7)
                 && $past(access && !pready_o, 1) && $past(access && !pready_o, 2)
                 && $past(access && !pready_o, 3) && $past(access && !pready_o, 4)
                 && $past(access && !pready_o, 5) && $past(access && !pready_o, 6))
  `UB_ASSERT(a_pulse_five_waits,
             pready_o && armed_q && pulse_sel_valid
             |-> reset_age >= 5'd6 && $past(setup, 6)
                 && $past(access && !pready_o, 1) && $past(access && !pready_o, 2)
                 && $past(access && !pready_o, 3) && $past(access && !pready_o, 4)
                 && $past(access && !pready_o, 5))
  `UB_ASSERT(a_register_zero_wait,
             access && !window_sel_valid && !table_sel_valid && !pulse_sel_valid |-> pready_o)
  `UB_ASSERT(a_one_capture_request, $onehot0(capture_request))
  `UB_ASSERT(a_one_table_request, $onehot0(table_request))
  `UB_ASSERT(a_one_pulse_request, $onehot0(pulse_request))
  `UB_ASSERT(a_windows_apart, !(table_sel_valid && pulse_sel_valid))
  `UB_ASSERT(a_pulse_request_first_clock, |pulse_request |-> $past(setup) && !pready_o)
  `UB_ASSERT(a_pulse_request_sent,
             pready_o && armed_q && pulse_sel_valid && (!write_q || full_strobe_q)
             |-> $past(|pulse_request, 5))
  `UB_ASSERT(a_partial_pulse_write,
             pready_o && armed_q && pulse_sel_valid && write_q && !full_strobe_q
             |-> pslverr_o && !$past(|pulse_request, 5))
  `UB_ASSERT(a_table_request_first_clock, |table_request |-> $past(setup) && !pready_o)
  `UB_ASSERT(a_table_request_sent,
             pready_o && armed_q && table_sel_valid && (!write_q || full_strobe_q)
             |-> $past(|table_request, 6))
  `UB_ASSERT(a_partial_table_write,
             pready_o && armed_q && table_sel_valid && write_q && !full_strobe_q
             |-> pslverr_o && !$past(|table_request, 6))
  `UB_ASSERT(a_trigger_from_write,
             ff_trigger_o |-> $past(write_ok && global_sel && pwdata_i[FF_TRIGGER_BIT]
                                    && address_q[11:2] == REG_FF_TRIGGER[11:2]))
  `UB_ASSERT(a_tuner_load_on_write, |chan_tuner_load_i |-> write_ok && $onehot(chan_tuner_load_i))
  `UB_ASSERT(a_error_only_on_ready, pslverr_o |-> pready_o)
  `UB_ASSERT_KNOWN(a_ready_known, pready_o)
  `UB_ASSERT(a_ignored_inputs_known, psel_i |-> !$isunknown(unused_inputs))
  `UB_COVER(c_window_read, read_ok && window_sel_valid)
  `UB_COVER(c_table_read, read_ok && table_sel_valid)
  `UB_COVER(c_table_write, write_ok && table_sel_valid)
  `UB_COVER(c_table_write_refused, pready_o && table_sel_valid && write_q && table_refused)
  `UB_COVER(c_pulse_read, read_ok && pulse_sel_valid)
  `UB_COVER(c_pulse_write, write_ok && pulse_sel_valid)
  `UB_COVER(c_pulse_write_refused, pready_o && pulse_sel_valid && write_q && table_refused)
  `UB_COVER(c_trigger, ff_trigger_o)
  `UB_ASSERT(a_data_error_decoded,
             data_error_q && armed_q && write_q
             |-> commit_write || mode_write || range_write || leader_write || pulse_write)
  `UB_COVER(c_commit_error, pready_o && commit_write && write_q && data_error_q)
  `UB_COVER(c_reserved_mode_error, pready_o && mode_write && write_q && data_error_q)
  `UB_COVER(c_range_error, pready_o && range_write && write_q && data_error_q)
  `UB_COVER(c_leader_error, pready_o && leader_write && write_q && data_error_q)
  `UB_COVER(c_pulse_ctrl_error, pready_o && pulse_write && write_q && data_error_q)

endmodule
