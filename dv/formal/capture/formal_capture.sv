// Capture freeze of ub_capture at a small address width, with free sources, triggers, commands and reads
module formal_capture
  import ub_pkg::*;
#(
  parameter int unsigned ADDR_W = 3
) (
  input logic                   clk_i,
  input logic                   rst_ni,
  input capture_source_e        source_i,
  input logic       [      3:0] decim_log2_i,
  input logic       [ADDR_W-1:0] post_count_i,
  input iq_t                    cav_iq_i,
  input logic                   cav_valid_i,
  input iq_t                    fwd_iq_i,
  input logic                   fwd_valid_i,
  input iq_t                    drive_iq_i,
  input logic                   drive_valid_i,
  input iq_t                    sum_iq_i,
  input logic                   sum_valid_i,
  input logic                   trip_event_i,
  input logic                   trigger_i,
  input logic                   pulse_trigger_i,
  input logic                   rearm_i,
  input logic                   read_req_i,
  input logic       [ADDR_W-1:0] read_addr_i,
  input logic       [ADDR_W-1:0] watch_addr_i
);

  logic [      31:0] read_data;
  logic              frozen;
  logic              frozen_event;
  logic              replaced;
  logic [ADDR_W-1:0] pointer;

  ub_capture #(
    .ADDR_W(ADDR_W)
  ) dut (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .source_i      (source_i),
    .decim_log2_i  (decim_log2_i),
    .post_count_i  (post_count_i),
    .cav_iq_i      (cav_iq_i),
    .cav_valid_i   (cav_valid_i),
    .fwd_iq_i      (fwd_iq_i),
    .fwd_valid_i   (fwd_valid_i),
    .drive_iq_i    (drive_iq_i),
    .drive_valid_i (drive_valid_i),
    .sum_iq_i      (sum_iq_i),
    .sum_valid_i   (sum_valid_i),
    .trip_event_i  (trip_event_i),
    .trigger_i     (trigger_i),
    .pulse_trigger_i(pulse_trigger_i),
    .rearm_i       (rearm_i),
    .read_req_i    (read_req_i),
    .read_addr_i   (read_addr_i),
    .read_data_o   (read_data),
    .frozen_o      (frozen),
    .frozen_event_o(frozen_event),
    .replaced_o    (replaced),
    .pointer_o     (pointer)
  );

  // The flops start anywhere, so the first clock is spent in reset.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // The register file starts a window read at most every other clock, and
  // the watched address is one free constant.
  logic              past_read_req_q;
  logic [ADDR_W-1:0] past_watch_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_read_req_q <= 1'b0;
    end else begin
      past_read_req_q <= read_req_i;
    end
  end

  always_ff @(posedge clk_i) begin
    past_watch_addr_q <= watch_addr_i;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (watch_addr_i == past_watch_addr_q);
    end
    assume (!(read_req_i && past_read_req_q));
  end

  // KIND OF FREEZE
  // The harness follows the buffer's state from the triggers and commands,
  // and keeps whether the count or freeze under way came from a pulse trigger
  // alone. Such a one gives way to a trip, every other one holds until a
  // re-arm. The last counted write is read from the unit, because a freeze
  // event in the clock of a re-arm and a trigger does not tell it apart from
  // a freeze at the trigger.
  typedef enum logic [1:0] {
    MODEL_RUN,
    MODEL_COUNT,
    MODEL_FROZEN
  } model_state_e;

  model_state_e model_q;
  model_state_e model_d;
  logic         model_pulse_q;
  logic         model_pulse_d;
  logic         model_freeze;
  logic         model_replace;
  logic         any_trigger;
  logic         pulse_trip;
  logic         count_end;

  assign any_trigger = trigger_i || trip_event_i || pulse_trigger_i;
  assign pulse_trip  = trip_event_i && model_pulse_q;
  assign count_end   = dut.write_now && dut.remaining_q == ADDR_W'(1);

  always_comb begin
    logic rearm;
    logic start;
    model_d       = model_q;
    model_pulse_d = model_pulse_q;
    model_freeze  = 1'b0;
    model_replace = 1'b0;
    rearm         = 1'b0;
    start         = 1'b0;
    case (model_q)
      MODEL_RUN: begin
        start = any_trigger;
      end
      MODEL_COUNT: begin
        if (pulse_trip) begin
          rearm         = rearm_i;
          start         = 1'b1;
          model_replace = !rearm_i;
        end else if (count_end) begin
          model_freeze = 1'b1;
          model_d      = MODEL_FROZEN;
        end else if (rearm_i) begin
          rearm   = 1'b1;
          model_d = MODEL_RUN;
          start   = any_trigger;
        end
      end
      default: begin
        if (rearm_i || pulse_trip) begin
          rearm         = 1'b1;
          model_d       = MODEL_RUN;
          start         = any_trigger;
          model_replace = !rearm_i;
        end
      end
    endcase
    if (rearm) begin
      model_pulse_d = 1'b0;
    end
    if (start) begin
      model_pulse_d = !(trigger_i || trip_event_i);
      model_freeze  = post_count_i == '0;
      model_d       = model_freeze ? MODEL_FROZEN : MODEL_COUNT;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_q       <= MODEL_RUN;
      model_pulse_q <= 1'b0;
    end else begin
      model_q       <= model_d;
      model_pulse_q <= model_pulse_d;
    end
  end

  // WATCHED WORD
  // A read of the watched address returns its data two clocks after the
  // request. The first such read in a frozen period is kept, and every later
  // one in the same period must return the same word.
  logic [ 1:0] watch_read_q;
  logic        kept_valid_q;
  logic [31:0] kept_q;
  logic        past_frozen_q;
  logic        past_rearm_q;
  logic [ADDR_W-1:0] past_pointer_q;
  logic        past_event_q;
  logic        past_pulse_q;
  logic        past_trip_q;
  logic        past_replaced_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_read_q   <= '0;
      kept_valid_q   <= 1'b0;
      kept_q         <= '0;
      past_frozen_q  <= 1'b0;
      past_rearm_q   <= 1'b0;
      past_pointer_q <= '0;
      past_event_q   <= 1'b0;
      past_pulse_q   <= 1'b0;
      past_trip_q    <= 1'b0;
      past_replaced_q <= 1'b0;
    end else begin
      watch_read_q   <= {watch_read_q[0], read_req_i && read_addr_i == watch_addr_i};
      past_frozen_q  <= frozen;
      past_rearm_q   <= rearm_i;
      past_pointer_q <= pointer;
      past_event_q   <= frozen_event;
      past_pulse_q   <= model_pulse_q;
      past_trip_q    <= trip_event_i;
      past_replaced_q <= replaced;
      if (!frozen) begin
        kept_valid_q <= 1'b0;
      end else if (watch_read_q[1] && past_frozen_q && !kept_valid_q) begin
        kept_valid_q <= 1'b1;
        kept_q       <= read_data;
      end
    end
  end

  // PROPERTIES
  // a frozen word reads back unchanged for as long as the buffer stays frozen
  a_frozen_word_kept :
  assert property (@(posedge clk_i)
    !rst_ni || !(frozen && past_frozen_q && watch_read_q[1] && kept_valid_q) || read_data == kept_q);

  // the harness follows the buffer
  a_model_frozen :
  assert property (@(posedge clk_i) !rst_ni || frozen == (model_q == MODEL_FROZEN));

  a_model_freeze_event :
  assert property (@(posedge clk_i) !rst_ni || frozen_event == model_freeze);

  // a trip or host freeze holds through every clock without a re-arm
  a_frozen_until_rearm :
  assert property (@(posedge clk_i)
    !rst_ni || !past_frozen_q || past_pulse_q || past_rearm_q || frozen);

  // and the pointer with it
  a_pointer_held :
  assert property (@(posedge clk_i)
    !rst_ni || !past_frozen_q || past_pulse_q || past_rearm_q || pointer == past_pointer_q);

  // a pulse freeze is left only by a re-arm or a trip, and a trip that takes
  // it over raises the replaced event
  a_pulse_freeze_left :
  assert property (@(posedge clk_i)
    !rst_ni || !past_frozen_q || !past_pulse_q || frozen || past_rearm_q
    || (past_trip_q && past_replaced_q));

  a_pulse_pointer_held :
  assert property (@(posedge clk_i)
    !rst_ni || !past_frozen_q || !past_pulse_q || past_rearm_q || past_trip_q
    || pointer == past_pointer_q);

  // the replaced event marks exactly a trip on a pulse count or freeze
  // without a re-arm in its clock
  a_replaced_exact :
  assert property (@(posedge clk_i) !rst_ni || replaced == model_replace);

  // the freeze event is raised in exactly the clocks whose edge freezes the buffer
  a_event_freezes :
  assert property (@(posedge clk_i) !rst_ni || !past_event_q || frozen);

  a_freeze_has_event :
  assert property (@(posedge clk_i) !rst_ni || !frozen || past_frozen_q || past_event_q);

  // reachability
  c_kept_word_read_again :
  cover property (@(posedge clk_i) rst_ni && frozen && past_frozen_q && watch_read_q[1] && kept_valid_q);
  c_counted_freeze :
  cover property (@(posedge clk_i) rst_ni && frozen_event && post_count_i == ADDR_W'(3) && !trigger_i && !trip_event_i);
  c_rearm_after_freeze :
  cover property (@(posedge clk_i) rst_ni && past_frozen_q && !frozen);
  c_pulse_freeze_replaced :
  cover property (@(posedge clk_i) rst_ni && past_frozen_q && past_pulse_q && past_replaced_q && !frozen);
  c_pulse_count_replaced :
  cover property (@(posedge clk_i) rst_ni && replaced && model_q == MODEL_COUNT);
  c_trip_freeze_after_pulse :
  cover property (@(posedge clk_i) rst_ni && frozen && past_frozen_q && !model_pulse_q && past_replaced_q);

endmodule
