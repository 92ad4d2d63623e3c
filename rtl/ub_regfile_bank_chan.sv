// Channel bank and local registers of one channel
module ub_regfile_bank_chan
  import ub_pkg::*;
  import ub_reg_pkg::*;
#(
  parameter int unsigned CHANNEL = 0  // sets the reset leader only
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic         [ 7:0] word_i,         // word offset in the channel
  input  logic                write_i,        // accepted full-word write
  input  logic                read_i,         // completing read without error
  input  logic         [31:0] wdata_i,
  output logic         [31:0] rdata_o,
  output logic                hit_o,
  output logic                read_only_o,
  output logic                writable_o,     // low for a bank word while the bank is pending
  output logic                ratio_valid_o,  // shadow ratio may be committed
  input  logic                request_i,
  input  logic                slot_last_i,
  input  logic                land_i,
  input  logic                refuse_i,
  output chan_bank_t          active_o,
  output chan_bank_t          shadow_o,
  output logic                pending_o,
  output logic                commit_o,
  output logic                load_req_o,
  input  chan_status_t        status_i,
  input  chan_events_t        events_i,
  output chan_cmd_t           cmd_o,
  output logic                tuner_load_o,   // full-word write to TUNER_STEPS
  output logic                irq_o
);

`include "ub_assert.svh"

  localparam chan_bank_t BANK_RESET = chan_bank_reset(CHAN_INDEX_W'(CHANNEL));
  localparam logic [7:0] CAV_TAP_WORD = REG_CAV_TAP[9:2];
  localparam logic [7:0] FWD_TAP_WORD = REG_FWD_TAP[9:2];
  localparam int unsigned TAP_WORD_STRIDE = 32'(TAP_STRIDE[11:2]);
  localparam int unsigned TAP_IM_WORD = 32'(TAP_IM_OFFSET[11:2]);

  chan_bank_t                   shadow;
  chan_bank_t                   shadow_next;
  chan_bank_t                   active;
  logic                         bank_space;
  logic                         local_space;
  logic                         bank_hit;
  logic                         bank_writable;
  logic       [           31:0] bank_rdata;
  logic                         local_hit;
  logic                         local_read_only;
  logic       [           31:0] local_rdata;
  logic                         ratio_change;
  logic                         sel_involved;
  logic                         sel_refuse;
  logic                         bank_refuse;
  logic                         boundary;
  logic       [CH_STATUS_W-1:0] status_q;
  logic       [CH_STATUS_W-1:0] status_d;
  logic       [CH_STATUS_W-1:0] status_event;
  logic       [CH_STATUS_W-1:0] status_clear;
  logic       [CH_STATUS_W-1:0] irq_enable_q;
  logic       [CH_STATUS_W-1:0] irq_enable_d;
  logic       [           31:0] trip_time_hi_q;
  logic       [           31:0] trip_time_hi_d;
  chan_cmd_t                    cmd_q;
  chan_cmd_t                    cmd_d;

  assign bank_space  = word_i[7:6] == 2'd0;
  assign local_space = word_i[7:6] == 2'd1;

  // BANK DECODE
  always_comb begin
    shadow_next = shadow;
    bank_rdata  = '0;
    bank_hit    = 1'b1;
    unique case (word_i)
      REG_CH_CTRL[9:2]: begin
        bank_rdata[CH_CTRL_MODE+:CH_CTRL_MODE_W] = shadow.mode;
        shadow_next.mode = loop_mode_e'(wdata_i[CH_CTRL_MODE+:CH_CTRL_MODE_W]);
      end
      REG_SP_AMP[9:2]: begin
        bank_rdata         = 32'(shadow.sp_amp);
        shadow_next.sp_amp = wdata_i[AMP_W-1:0];
      end
      REG_SP_PHASE[9:2]: begin
        bank_rdata           = 32'(shadow.sp_phase);
        shadow_next.sp_phase = wdata_i[PHASE_W-1:0];
      end
      REG_RAMP_AMP_STEP[9:2]: begin
        bank_rdata                = 32'(shadow.ramp_amp_step);
        shadow_next.ramp_amp_step = wdata_i[AMP_W-1:0];
      end
      REG_RAMP_PHASE_STEP[9:2]: begin
        bank_rdata                  = 32'(shadow.ramp_phase_step);
        shadow_next.ramp_phase_step = wdata_i[PHASE_W-1:0];
      end
      REG_KP_RE[9:2]: begin
        bank_rdata        = 32'(shadow.kp_re);
        shadow_next.kp_re = wdata_i[GAIN_W-1:0];
      end
      REG_KP_IM[9:2]: begin
        bank_rdata        = 32'(shadow.kp_im);
        shadow_next.kp_im = wdata_i[GAIN_W-1:0];
      end
      REG_KI_RE[9:2]: begin
        bank_rdata        = 32'(shadow.ki_re);
        shadow_next.ki_re = wdata_i[GAIN_W-1:0];
      end
      REG_KI_IM[9:2]: begin
        bank_rdata        = 32'(shadow.ki_im);
        shadow_next.ki_im = wdata_i[GAIN_W-1:0];
      end
      REG_AP_KP_AMP[9:2]: begin
        bank_rdata            = 32'(shadow.ap_kp_amp);
        shadow_next.ap_kp_amp = wdata_i[GAIN_W-1:0];
      end
      REG_AP_KP_PHASE[9:2]: begin
        bank_rdata              = 32'(shadow.ap_kp_phase);
        shadow_next.ap_kp_phase = wdata_i[GAIN_W-1:0];
      end
      REG_AP_KI_AMP[9:2]: begin
        bank_rdata            = 32'(shadow.ap_ki_amp);
        shadow_next.ap_ki_amp = wdata_i[GAIN_W-1:0];
      end
      REG_AP_KI_PHASE[9:2]: begin
        bank_rdata              = 32'(shadow.ap_ki_phase);
        shadow_next.ap_ki_phase = wdata_i[GAIN_W-1:0];
      end
      REG_INT_LIMIT[9:2]: begin
        bank_rdata            = 32'(shadow.int_limit);
        shadow_next.int_limit = wdata_i[IQ_W-2:0];
      end
      REG_OUT_LIMIT[9:2]: begin
        bank_rdata            = 32'(shadow.out_limit);
        shadow_next.out_limit = wdata_i[IQ_W-2:0];
      end
      REG_RATIO[9:2]: begin
        bank_rdata[RATIO_P_LSB+:RATIO_W]     = shadow.ratio.p;
        bank_rdata[RATIO_Q_LSB+:RATIO_W]     = shadow.ratio.q;
        bank_rdata[RATIO_ALIGN_LSB+:RATIO_W] = shadow.ratio.align;
        shadow_next.ratio.p                  = wdata_i[RATIO_P_LSB+:RATIO_W];
        shadow_next.ratio.q                  = wdata_i[RATIO_Q_LSB+:RATIO_W];
        shadow_next.ratio.align              = wdata_i[RATIO_ALIGN_LSB+:RATIO_W];
      end
      REG_COLLAPSE_THRESHOLD[9:2]: begin
        bank_rdata                     = 32'(shadow.collapse_threshold);
        shadow_next.collapse_threshold = wdata_i[AMP_W-1:0];
      end
      REG_COLLAPSE_FRAMES[9:2]: begin
        bank_rdata                  = 32'(shadow.collapse_frames);
        shadow_next.collapse_frames = wdata_i[15:0];
      end
      REG_FWD_THRESHOLD[9:2]: begin
        bank_rdata                = 32'(shadow.fwd_threshold);
        shadow_next.fwd_threshold = wdata_i[AMP_W-1:0];
      end
      REG_FWD_FRAMES[9:2]: begin
        bank_rdata             = 32'(shadow.fwd_frames);
        shadow_next.fwd_frames = wdata_i[15:0];
      end
      REG_TUNER_CTRL[9:2]: begin
        bank_rdata[TUNER_ENABLE_BIT]           = shadow.tuner_enable;
        bank_rdata[TUNER_AVG_LSB+:TUNER_AVG_W] = shadow.tuner_avg_log2;
        shadow_next.tuner_enable               = wdata_i[TUNER_ENABLE_BIT];
        shadow_next.tuner_avg_log2             = wdata_i[TUNER_AVG_LSB+:TUNER_AVG_W];
      end
      REG_TUNER_SETPOINT[9:2]: begin
        bank_rdata                 = 32'(shadow.tuner_setpoint);
        shadow_next.tuner_setpoint = wdata_i[PHASE_W-1:0];
      end
      REG_TUNER_DEADBAND[9:2]: begin
        bank_rdata                 = 32'(shadow.tuner_deadband);
        shadow_next.tuner_deadband = wdata_i[PHASE_W-1:0];
      end
      REG_TUNER_PULSE[9:2]: begin
        bank_rdata[TUNER_PULSE_W-1:0]                 = shadow.tuner_pulse_width;
        bank_rdata[TUNER_INTERVAL_LSB+:TUNER_PULSE_W] = shadow.tuner_interval;
        shadow_next.tuner_pulse_width                 = wdata_i[TUNER_PULSE_W-1:0];
        shadow_next.tuner_interval                    = wdata_i[TUNER_INTERVAL_LSB+:TUNER_PULSE_W];
      end
      REG_TUNER_MIN_AMP[9:2]: begin
        bank_rdata                = 32'(shadow.tuner_min_amp);
        shadow_next.tuner_min_amp = wdata_i[AMP_W-1:0];
      end
      REG_CAPTURE_CTRL[9:2]: begin
        bank_rdata[CAPTURE_SOURCE_LSB+:CAPTURE_SOURCE_W] = shadow.capture_source;
        bank_rdata[CAPTURE_DECIM_LSB+:CAPTURE_DECIM_W] = shadow.capture_decim_log2;
        bank_rdata[CAPTURE_POST_LSB+:CAPTURE_ADDR_W] = shadow.capture_post_count;
        shadow_next.capture_source =
            capture_source_e'(wdata_i[CAPTURE_SOURCE_LSB+:CAPTURE_SOURCE_W]);
        shadow_next.capture_decim_log2 = wdata_i[CAPTURE_DECIM_LSB+:CAPTURE_DECIM_W];
        shadow_next.capture_post_count = wdata_i[CAPTURE_POST_LSB+:CAPTURE_ADDR_W];
      end
      REG_SEL_PHASE[9:2]: begin
        bank_rdata            = 32'(shadow.sel_phase);
        shadow_next.sel_phase = wdata_i[PHASE_W-1:0];
      end
      REG_SEL_DELAY[9:2]: begin
        bank_rdata            = 32'(shadow.sel_delay);
        shadow_next.sel_delay = wdata_i[SEL_DELAY_W-1:0];
      end
      REG_SEL_MIN_AMP[9:2]: begin
        bank_rdata              = 32'(shadow.sel_min_amp);
        shadow_next.sel_min_amp = wdata_i[AMP_W-1:0];
      end
      REG_SEL_AVG_LOG2[9:2]: begin
        bank_rdata               = 32'(shadow.sel_avg_log2);
        shadow_next.sel_avg_log2 = wdata_i[SEL_AVG_W-1:0];
      end
      REG_SEL_WINDOW[9:2]: begin
        bank_rdata             = shadow.sel_window;
        shadow_next.sel_window = wdata_i;
      end
      REG_SEL_TUNER_DEADBAND[9:2]: begin
        bank_rdata                     = shadow.sel_tuner_deadband;
        shadow_next.sel_tuner_deadband = wdata_i;
      end
      REG_FF_CTRL[9:2]: begin
        bank_rdata[FF_CTRL_ENABLE] = shadow.ff.enable;
        bank_rdata[FF_CTRL_LEARN]  = shadow.ff.learn;
        bank_rdata[FF_CTRL_SMOOTH] = shadow.ff.smooth;
        shadow_next.ff.enable      = wdata_i[FF_CTRL_ENABLE];
        shadow_next.ff.learn       = wdata_i[FF_CTRL_LEARN];
        shadow_next.ff.smooth      = wdata_i[FF_CTRL_SMOOTH];
      end
      REG_FF_ENTRY_LOG2[9:2]: begin
        bank_rdata                = 32'(shadow.ff.entry_log2);
        shadow_next.ff.entry_log2 = wdata_i[FF_LOG2_W-1:0];
      end
      REG_FF_LENGTH[9:2]: begin
        bank_rdata            = 32'(shadow.ff.length);
        shadow_next.ff.length = wdata_i[FF_LENGTH_W-1:0];
      end
      REG_FF_DELAY[9:2]: begin
        bank_rdata           = 32'(shadow.ff.delay);
        shadow_next.ff.delay = wdata_i[FF_DELAY_W-1:0];
      end
      REG_FF_ADVANCE[9:2]: begin
        bank_rdata             = 32'(shadow.ff.advance);
        shadow_next.ff.advance = wdata_i[FF_ADVANCE_W-1:0];
      end
      REG_FF_GAIN_RE[9:2]: begin
        bank_rdata             = 32'(shadow.ff.gain_re);
        shadow_next.ff.gain_re = wdata_i[GAIN_W-1:0];
      end
      REG_FF_GAIN_IM[9:2]: begin
        bank_rdata             = 32'(shadow.ff.gain_im);
        shadow_next.ff.gain_im = wdata_i[GAIN_W-1:0];
      end
      REG_FF_LEAK[9:2]: begin
        bank_rdata          = 32'(shadow.ff.leak);
        shadow_next.ff.leak = wdata_i[FF_LEAK_W-1:0];
      end
      REG_FF_LIMIT[9:2]: begin
        bank_rdata           = 32'(shadow.ff.limit);
        shadow_next.ff.limit = wdata_i[IQ_W-2:0];
      end
      REG_FF_ERR_LIMIT[9:2]: begin
        bank_rdata               = 32'(shadow.ff.err_limit);
        shadow_next.ff.err_limit = wdata_i[IQ_W-1:0];
      end
      REG_VS_CTRL[9:2]: begin
        bank_rdata[VS_LEADER_LSB+:CHAN_INDEX_W] = shadow.vs_leader;
        bank_rdata[VS_SHIFT_LSB+:VS_SHIFT_W]    = shadow.vs_shift;
        shadow_next.vs_leader                   = wdata_i[VS_LEADER_LSB+:CHAN_INDEX_W];
        shadow_next.vs_shift                    = wdata_i[VS_SHIFT_LSB+:VS_SHIFT_W];
      end
      REG_PULSE_CTRL[9:2]: begin
        bank_rdata[PULSE_CTRL_ENABLE]  = shadow.pulse.enable;
        bank_rdata[PULSE_CTRL_CAPTURE] = shadow.pulse.capture;
        shadow_next.pulse.enable       = wdata_i[PULSE_CTRL_ENABLE];
        shadow_next.pulse.capture      = wdata_i[PULSE_CTRL_CAPTURE];
      end
      REG_PULSE_DELAY[9:2]: begin
        bank_rdata              = 32'(shadow.pulse.delay);
        shadow_next.pulse.delay = wdata_i[PULSE_DELAY_W-1:0];
      end
      default: begin
        bank_hit = 1'b0;
      end
    endcase

    // compensator taps
    for (int t = 0; t < NUM_TAPS; t++) begin
      if (word_i == CAV_TAP_WORD + 8'(t * TAP_WORD_STRIDE)) begin
        bank_hit                   = 1'b1;
        bank_rdata                 = 32'(shadow.cav_taps[t].re);
        shadow_next.cav_taps[t].re = wdata_i[TAP_W-1:0];
      end
      if (word_i == CAV_TAP_WORD + 8'(t * TAP_WORD_STRIDE + TAP_IM_WORD)) begin
        bank_hit                   = 1'b1;
        bank_rdata                 = 32'(shadow.cav_taps[t].im);
        shadow_next.cav_taps[t].im = wdata_i[TAP_W-1:0];
      end
      if (word_i == FWD_TAP_WORD + 8'(t * TAP_WORD_STRIDE)) begin
        bank_hit                   = 1'b1;
        bank_rdata                 = 32'(shadow.fwd_taps[t].re);
        shadow_next.fwd_taps[t].re = wdata_i[TAP_W-1:0];
      end
      if (word_i == FWD_TAP_WORD + 8'(t * TAP_WORD_STRIDE + TAP_IM_WORD)) begin
        bank_hit                   = 1'b1;
        bank_rdata                 = 32'(shadow.fwd_taps[t].im);
        shadow_next.fwd_taps[t].im = wdata_i[TAP_W-1:0];
      end
    end

    bank_hit = bank_hit & bank_space;
  end

  // LOCAL DECODE
  always_comb begin
    local_rdata     = '0;
    local_hit       = 1'b1;
    local_read_only = 1'b1;
    unique case (word_i)
      REG_CH_STATUS[9:2]: begin
        local_rdata[CH_STATUS_W-1:0] = status_q;
        local_read_only              = 1'b0;
      end
      REG_CH_IRQ_ENABLE[9:2]: begin
        local_rdata[CH_STATUS_W-1:0] = irq_enable_q;
        local_read_only              = 1'b0;
      end
      REG_CH_STATE[9:2]: begin
        local_rdata[CH_STATE_TRIPPED]        = status_i.tripped;
        local_rdata[CH_STATE_ESTABLISHED]    = status_i.established;
        local_rdata[CH_STATE_MODE]           = active.mode[0];
        local_rdata[CH_STATE_CAPTURE_FROZEN] = status_i.capture_frozen;
        local_rdata[CH_STATE_TUNER_MOVING]   = status_i.tuner_moving;
        local_rdata[CH_STATE_RATIO_PENDING]  = load_req_o;
        local_rdata[CH_STATE_MODE_HIGH]      = active.mode[1];
        local_rdata[CH_STATE_SEL_VALID]      = status_i.sel_valid;
        local_rdata[CH_STATE_SEL_IN_WINDOW]  = status_i.sel_in_window;
        local_rdata[CH_STATE_ROLE_LSB+:CH_STATE_ROLE_W] = status_i.vs_role;
      end
      REG_TRIP_CAUSE[9:2]: begin
        local_rdata[TRIP_CAUSE_FIRST_LSB+:TRIP_CAUSE_W] = status_i.first_cause;
        local_rdata[TRIP_CAUSE_ALL_LSB+:TRIP_CAUSE_W]   = status_i.causes;
      end
      REG_TRIP_TIME_LO[9:2]: begin
        local_rdata = status_i.trip_time[31:0];
      end
      REG_TRIP_TIME_HI[9:2]: begin
        local_rdata = trip_time_hi_q;
      end
      REG_REARM[9:2], REG_CAPTURE_CMD[9:2], REG_FF_CMD[9:2], REG_PULSE_CMD[9:2]: begin
        local_read_only = 1'b0;
      end
      REG_CAPTURE_POINTER[9:2]: begin
        local_rdata[CAPTURE_ADDR_W-1:0] = status_i.capture_pointer;
      end
      REG_TUNER_STEPS[9:2]: begin
        local_rdata     = status_i.tuner_steps;
        local_read_only = 1'b0;
      end
      REG_CAV_AMP[9:2]: begin
        local_rdata = 32'(status_i.cavity.amp);
      end
      REG_CAV_PHASE[9:2]: begin
        local_rdata = 32'(status_i.cavity.phase);
      end
      REG_FWD_AMP[9:2]: begin
        local_rdata = 32'(status_i.forward.amp);
      end
      REG_FWD_PHASE[9:2]: begin
        local_rdata = 32'(status_i.forward.phase);
      end
      REG_DRIVE_I[9:2]: begin
        local_rdata = 32'(status_i.drive.i);
      end
      REG_DRIVE_Q[9:2]: begin
        local_rdata = 32'(status_i.drive.q);
      end
      REG_SEL_FREQ[9:2]: begin
        local_rdata = 32'(status_i.sel_freq);
      end
      REG_FF_STATE[9:2]: begin
        local_rdata[FF_STATE_LSB+:FF_STATE_W] = status_i.ff.state;
        local_rdata[FF_STATE_ACTIVE_HALF]     = status_i.ff.active_half;
        local_rdata[FF_STATE_PENDING]         = status_i.ff.pending;
        local_rdata[FF_STATE_BUSY]            = status_i.ff.busy;
      end
      REG_FF_COUNT[9:2]: begin
        local_rdata[FF_COUNT_PULSES_LSB+:FF_COUNT_W]  = status_i.ff.pulses;
        local_rdata[FF_COUNT_LEARNED_LSB+:FF_COUNT_W] = status_i.ff.learned;
      end
      REG_FF_CAUSE[9:2]: begin
        local_rdata[FF_CAUSE_W-1:0] = status_i.ff.cause;
      end
      REG_VS_AMP[9:2]: begin
        local_rdata = 32'(status_i.vsum.amp);
      end
      REG_VS_PHASE[9:2]: begin
        local_rdata = 32'(status_i.vsum.phase);
      end
      REG_PULSE_STATE[9:2]: begin
        local_rdata[PULSE_STATE_LSB+:PULSE_STATE_W]           = status_i.pulse.state;
        local_rdata[PULSE_STATE_SEGMENT_LSB+:PULSE_SEGMENT_W] = status_i.pulse.segment;
        local_rdata[PULSE_STATE_ACTIVE_HALF]                  = status_i.pulse.active_half;
        local_rdata[PULSE_STATE_VALID]                        = status_i.pulse.valid;
        local_rdata[PULSE_STATE_PENDING]                      = status_i.pulse.pending;
        local_rdata[PULSE_STATE_BUSY]                         = status_i.pulse.busy;
      end
      REG_PULSE_COUNT[9:2]: begin
        local_rdata = status_i.pulse.count;
      end
      default: begin
        local_hit = 1'b0;
      end
    endcase
  end

  assign hit_o = bank_hit | local_hit;
  assign read_only_o = local_space & local_read_only;
  assign writable_o = ~bank_space | bank_writable;
  assign rdata_o = local_space ? local_rdata : bank_rdata;

  // COMMIT ROUTING
  assign ratio_valid_o = (shadow.ratio.p != '0) && (shadow.ratio.q != '0)
                         && (shadow.ratio.align < shadow.ratio.q);
  assign ratio_change = shadow.ratio != active.ratio;

  // A ratio change into, out of or within SEL never reaches the synthesizer. It is
  // refused here at the next slot boundary, whatever the hold state.
  assign sel_involved = (shadow.mode == MODE_SEL) || (active.mode == MODE_SEL);
  assign load_req_o = pending_o & ratio_change & ~sel_involved;
  assign sel_refuse = pending_o & ratio_change & sel_involved & slot_last_i;
  assign bank_refuse = (refuse_i & ratio_change) | sel_refuse;
  assign boundary = ratio_change ? land_i : slot_last_i;

  ub_regfile_bank #(
    .WIDTH      ($bits(chan_bank_t)),
    .RESET_VALUE(BANK_RESET)
  ) u_bank (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .write_i     (write_i & bank_hit),
    .write_data_i(shadow_next),
    .request_i   (request_i),
    .boundary_i  (boundary),
    .refuse_i    (bank_refuse),
    .shadow_o    (shadow),
    .active_o    (active),
    .pending_o   (pending_o),
    .copy_o      (),
    .writable_o  (bank_writable),
    .commit_o    (commit_o)
  );

  assign active_o                               = active;
  assign shadow_o                               = shadow;

  // STATUS AND ACTIONS

  assign status_event[CH_STATUS_TRIP]           = events_i.trip;
  assign status_event[CH_STATUS_REARM_REFUSED]  = events_i.rearm_refused;
  assign status_event[CH_STATUS_RATIO_REFUSED]  = events_i.ratio_refused | refuse_i | sel_refuse;
  assign status_event[CH_STATUS_CAPTURE_FROZEN] = events_i.capture_frozen;
  assign status_event[CH_STATUS_TUNER_LIMIT]    = events_i.tuner_limit;
  assign status_event[CH_STATUS_SEL_IN_WINDOW]  = events_i.sel_in_window;
  assign status_event[CH_STATUS_FF_LEARNED]     = events_i.ff.learned;
  assign status_event[CH_STATUS_FF_DROPPED]     = events_i.ff.dropped;
  assign status_event[CH_STATUS_FF_REFUSED]     = events_i.ff.refused;
  assign status_event[CH_STATUS_VS_OVERFLOW]    = events_i.vs_overflow;
  assign status_event[CH_STATUS_GROUP_TRIP]     = events_i.group_trip;
  assign status_event[CH_STATUS_REARM_GROUP]    = events_i.rearm_group;
  assign status_event[CH_STATUS_PULSE_ENDED]    = events_i.pulse.ended;
  assign status_event[CH_STATUS_PULSE_STOPPED]  = events_i.pulse.stopped;
  assign status_event[CH_STATUS_PULSE_REFUSED]  = events_i.pulse.refused;
  assign status_event[CH_STATUS_CAPTURE_REPLACED] = events_i.capture_replaced;

  always_comb begin
    status_clear   = '0;
    irq_enable_d   = irq_enable_q;
    trip_time_hi_d = trip_time_hi_q;
    cmd_d          = '0;
    if (write_i) begin
      unique case (word_i)
        REG_CH_STATUS[9:2]: begin
          status_clear = wdata_i[CH_STATUS_W-1:0];
        end
        REG_CH_IRQ_ENABLE[9:2]: begin
          irq_enable_d = wdata_i[CH_STATUS_W-1:0];
        end
        REG_REARM[9:2]: begin
          cmd_d.rearm = wdata_i[REARM_BIT];
        end
        REG_CAPTURE_CMD[9:2]: begin
          cmd_d.capture_trigger = wdata_i[CAPTURE_CMD_TRIGGER];
          cmd_d.capture_rearm   = wdata_i[CAPTURE_CMD_REARM];
        end
        REG_FF_CMD[9:2]: begin
          cmd_d.ff_clear = wdata_i[FF_CMD_CLEAR];
        end
        REG_PULSE_CMD[9:2]: begin
          cmd_d.pulse_swap = wdata_i[PULSE_CMD_SWAP];
        end
        default: begin
        end
      endcase
    end
    if (read_i && word_i == REG_TRIP_TIME_LO[9:2]) begin
      trip_time_hi_d = status_i.trip_time[63:32];
    end
  end

  // An event in the clock of the clearing write wins
  assign status_d = (status_q & ~status_clear) | status_event;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q       <= '0;
      irq_enable_q   <= '0;
      trip_time_hi_q <= '0;
      cmd_q          <= '0;
    end else begin
      status_q       <= status_d;
      irq_enable_q   <= irq_enable_d;
      trip_time_hi_q <= trip_time_hi_d;
      cmd_q          <= cmd_d;
    end
  end

  assign cmd_o = cmd_q;

  // The step count sits in the tuner, which takes the written word at the completion edge
  assign tuner_load_o = write_i && (word_i == REG_TUNER_STEPS[9:2]);

  // Next-state values, so the registered OR follows the visible status bits
  assign irq_o = |(status_d & irq_enable_d);

  // ASSERTIONS
  `UB_ASSERT(a_write_is_mapped, write_i |-> hit_o && (!read_only_o))
  `UB_ASSERT(a_land_only_for_load, land_i |-> load_req_o)
  `UB_ASSERT(a_refuse_only_for_load, refuse_i |-> load_req_o)
  `UB_ASSERT(a_land_or_refuse, !(land_i && refuse_i))
  `UB_ASSERT(a_active_ratio_valid, (active.ratio.p != '0) && (active.ratio.q != '0))
  `UB_ASSERT(a_tuner_load_local, tuner_load_o |-> local_space && !read_only_o)
  `UB_ASSERT(a_no_load_in_sel, sel_involved |-> !load_req_o)
  `UB_ASSERT(a_sel_refuse_no_copy, sel_refuse |-> !boundary)
  `UB_ASSERT(a_sel_refuse_keeps_active, $past(sel_refuse) |-> $stable(active) && !pending_o)
  `UB_ASSERT(a_sel_refuse_flagged, $past(sel_refuse) |-> status_q[CH_STATUS_RATIO_REFUSED])
  `UB_ASSERT(a_reserved_mode_refused, write_i |-> shadow_next.mode != MODE_RESERVED)
  `UB_ASSERT(a_shadow_mode_defined, shadow.mode != MODE_RESERVED)
  `UB_ASSERT(a_active_mode_defined, active.mode != MODE_RESERVED)
  `UB_ASSERT(a_ff_log2_refused,
             write_i && word_i == REG_FF_ENTRY_LOG2[9:2] |-> wdata_i <= 32'(FF_ENTRY_LOG2_MAX))
  `UB_ASSERT(a_ff_length_refused, write_i && word_i == REG_FF_LENGTH[9:2]
                                  |-> wdata_i inside {[32'(FF_LENGTH_MIN) : 32'(FF_LENGTH_MAX)]})
  `UB_ASSERT(a_ff_advance_refused,
             write_i && word_i == REG_FF_ADVANCE[9:2] |-> wdata_i <= 32'(FF_ADVANCE_MAX))
  `UB_ASSERT(a_ff_leak_refused, write_i && word_i == REG_FF_LEAK[9:2] |-> wdata_i <= FF_MAX_LEAK)
  `UB_ASSERT(a_shadow_ff_in_range, shadow.ff.length inside {[FF_LENGTH_MIN : FF_LENGTH_MAX]}
                                   && shadow.ff.leak <= FF_LEAK_W'(FF_MAX_LEAK))
  `UB_ASSERT(a_active_ff_in_range, active.ff.length inside {[FF_LENGTH_MIN : FF_LENGTH_MAX]}
                                   && active.ff.leak <= FF_LEAK_W'(FF_MAX_LEAK))
  `UB_ASSERT(a_ff_clear_from_write, cmd_q.ff_clear
                                    |-> $past(write_i && word_i == REG_FF_CMD[9:2]
                                              && wdata_i[FF_CMD_CLEAR]))
  `UB_ASSERT(a_pulse_swap_from_write, cmd_q.pulse_swap
                                      |-> $past(write_i && word_i == REG_PULSE_CMD[9:2]
                                                && wdata_i[PULSE_CMD_SWAP]))
  // the register file core refuses the write that would hold both
  `UB_ASSERT(a_shadow_sel_not_pulsed, !(shadow.mode == MODE_SEL && shadow.pulse.enable))
  `UB_ASSERT(a_active_sel_not_pulsed, !(active.mode == MODE_SEL && active.pulse.enable))
  `UB_ASSERT(a_sel_write_not_pulsed, write_i && bank_hit |-> !(shadow_next.mode == MODE_SEL
                                                               && shadow_next.pulse.enable))
  `UB_COVER(c_ratio_load, land_i)
  `UB_COVER(c_ratio_refused, refuse_i)
  `UB_COVER(c_sel_refuse_from_active,
            sel_refuse && active.mode == MODE_SEL && shadow.mode != MODE_SEL)
  `UB_COVER(c_sel_refuse_into_sel, sel_refuse && active.mode != MODE_SEL && shadow.mode == MODE_SEL)
  `UB_COVER(c_sel_refuse_within_sel,
            sel_refuse && active.mode == MODE_SEL && shadow.mode == MODE_SEL)
  `UB_COVER(c_sel_commit_same_ratio, commit_o && active.mode == MODE_SEL)
  `UB_STATIC_ASSERT(s_channel_fits, CHANNEL < MAX_CHANNELS)
  `UB_ASSERT(a_role_read, read_i && word_i == REG_CH_STATE[9:2]
                          |-> rdata_o[CH_STATE_ROLE_LSB+:CH_STATE_ROLE_W] == status_i.vs_role)
  `UB_COVER(c_role_leader_read,
            read_i && word_i == REG_CH_STATE[9:2] && status_i.vs_role == VS_LEADER)
  `UB_COVER(c_role_follower_read,
            read_i && word_i == REG_CH_STATE[9:2] && status_i.vs_role == VS_FOLLOWER)
  `UB_COVER(c_role_invalid_read,
            read_i && word_i == REG_CH_STATE[9:2] && status_i.vs_role == VS_INVALID)
  `UB_COVER(c_vs_overflow_set,
            status_event[CH_STATUS_VS_OVERFLOW] && !status_q[CH_STATUS_VS_OVERFLOW])
  `UB_COVER(c_group_trip_set,
            status_event[CH_STATUS_GROUP_TRIP] && !status_q[CH_STATUS_GROUP_TRIP])
  `UB_COVER(c_rearm_group_set,
            status_event[CH_STATUS_REARM_GROUP] && !status_q[CH_STATUS_REARM_GROUP])
  `UB_COVER(c_pulse_event_set, |(status_event[CH_STATUS_CAPTURE_REPLACED:CH_STATUS_PULSE_ENDED]
                                 & ~status_q[CH_STATUS_CAPTURE_REPLACED:CH_STATUS_PULSE_ENDED]))
  `UB_COVER(c_pulse_swap, cmd_q.pulse_swap)
  `UB_COVER(c_pulse_bank_copy, commit_o && active.pulse.enable)

endmodule
