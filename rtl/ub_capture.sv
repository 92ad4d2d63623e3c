// Capture ring of one channel, frozen a set number of writes after a trigger
module ub_capture
  import ub_pkg::*;
#(
    parameter int unsigned ADDR_W = CAPTURE_ADDR_W
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  capture_source_e              source_i,
    input  logic            [       3:0] decim_log2_i,
    input  logic            [ADDR_W-1:0] post_count_i,
    input  iq_t                          cav_iq_i,
    input  logic                         cav_valid_i,
    input  iq_t                          fwd_iq_i,
    input  logic                         fwd_valid_i,
    input  iq_t                          drive_iq_i,
    input  logic                         drive_valid_i,
    input  iq_t                          sum_iq_i,
    input  logic                         sum_valid_i,
    input  logic                         trip_event_i,
    input  logic                         trigger_i,
    input  logic                         pulse_trigger_i,  // clock S0 of a pulse with the capture option
    input  logic                         rearm_i,
    input  logic                         read_req_i,
    input  logic            [ADDR_W-1:0] read_addr_i,
    output logic            [      31:0] read_data_o,
    output logic                         frozen_o,
    output logic                         frozen_event_o,
    output logic                         replaced_o,       // a trip took over a pulse count or freeze
    output logic            [ADDR_W-1:0] pointer_o
);

  `include "ub_assert.svh"

  localparam int unsigned WORD_W = 32;
  localparam int unsigned HALF_W = WORD_W / 2;
  localparam int unsigned SKIP_W = 15;
  localparam int unsigned GUARD_W = 2;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [SKIP_W-1:0] skip_t;

  // SOURCE SELECT
  iq_t  source_iq;
  logic source_valid;

  always_comb begin
    source_iq    = cav_iq_i;
    source_valid = 1'b0;
    unique case (source_i)
      CAPTURE_CAVITY: begin
        source_iq    = cav_iq_i;
        source_valid = cav_valid_i;
      end
      CAPTURE_FORWARD: begin
        source_iq    = fwd_iq_i;
        source_valid = fwd_valid_i;
      end
      CAPTURE_DRIVE: begin
        source_iq    = drive_iq_i;
        source_valid = drive_valid_i;
      end
      CAPTURE_SUM: begin
        source_iq    = sum_iq_i;
        source_valid = sum_valid_i;
      end
    endcase
  end

  // FRAME GUARD
  // A source change can present two frames a clock or two apart. Frames are
  // taken at least one frame length apart, so one staged word always reaches
  // the RAM before the next one arrives, even past a host read.
  capture_state_e               state_q;
  capture_state_e               state_d;
  logic                         frozen_q;
  logic                         freeze;
  logic                         rearm_taken;
  logic           [GUARD_W-1:0] guard_q;
  logic                         offered;

  assign frozen_q = state_q == CAPTURE_FROZEN;
  assign offered  = source_valid && (guard_q == '0) && !frozen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      guard_q <= '0;
    end else if (offered) begin
      guard_q <= GUARD_W'(FRAME_CLOCKS - 1);
    end else if (guard_q != '0) begin
      guard_q <= guard_q - GUARD_W'(1);
    end
  end

  // DECIMATION
  skip_t skip_q;
  logic  keep;

  assign keep = offered && (skip_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_q <= '0;
    end else if (rearm_taken) begin
      skip_q <= '0;
    end else if (offered) begin
      skip_q <= (skip_q == '0) ? skip_t'((1 << decim_log2_i) - 1) : skip_q - skip_t'(1);
    end
  end

  // WRITE STAGE
  // A kept word waits here for the first clock without a window read. A freeze
  // or a re-arm drops a word that is still waiting, and the frame of that
  // clock, because both belong after the last write or before the first.
  logic               staged_q;
  logic  [WORD_W-1:0] staged_word_q;
  logic               write_now;
  addr_t              write_addr_q;

  assign write_now = staged_q && !read_req_i && !frozen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q      <= 1'b0;
      staged_word_q <= '0;
    end else begin
      if (freeze || rearm_taken) begin
        staged_q <= 1'b0;
      end else if (keep) begin
        staged_q      <= 1'b1;
        staged_word_q <= {source_iq.q[IQ_W-1-:HALF_W], source_iq.i[IQ_W-1-:HALF_W]};
      end else if (write_now) begin
        staged_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q <= '0;
    end else if (rearm_taken) begin
      write_addr_q <= '0;
    end else if (write_now) begin
      write_addr_q <= write_addr_q + addr_t'(1);
    end
  end

  // RAM
  // A window read takes the RAM in the first clock of its access phase, and
  // the word is registered at the next edge, so the macro's output delay does
  // not reach the bus.
  logic               ram_req;
  addr_t              ram_addr;
  logic  [WORD_W-1:0] ram_rdata;
  logic               read_q;
  logic  [WORD_W-1:0] read_data_q;

  assign ram_req  = read_req_i || write_now;
  assign ram_addr = read_req_i ? read_addr_i : write_addr_q;

  ub_ram_sp #(
      .DEPTH (2 ** ADDR_W),
      .ADDR_W(ADDR_W),
      .DATA_W(WORD_W)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .write_i(write_now),
      .addr_i (ram_addr),
      .wdata_i(staged_word_q),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q      <= 1'b0;
      read_data_q <= '0;
    end else begin
      read_q <= read_req_i;
      if (read_q) begin
        read_data_q <= ram_rdata;
      end
    end
  end

  assign read_data_o = read_data_q;

  // TRIGGER AND FREEZE
  // A re-arm is applied before a trigger of the same clock, and a freeze
  // overrides a re-arm of the same clock. The pointer is the address before
  // the next write, and a re-arm sends the next write to address 0, so a
  // freeze in the re-arm clock leaves the pointer at the top of the ring.
  //
  // A count or freeze started by a pulse trigger alone gives way to a trip,
  // so a trip never loses its record to a pulse. The trip restarts a pulse
  // count where it stands, also in the clock the count would freeze, and
  // re-arms a pulse freeze. A host re-arm in the trip clock acts first, and
  // the trip then starts an ordinary count.
  logic  host_or_trip;
  logic  trigger;
  logic  start;
  logic  pulse_q;  // the count or freeze belongs to a pulse trigger
  logic  pulse_d;
  logic  pulse_trip;
  addr_t remaining_q;
  addr_t remaining_d;
  addr_t next_addr;
  addr_t pointer_q;

  assign host_or_trip = trigger_i || trip_event_i;
  assign trigger      = host_or_trip || pulse_trigger_i;
  assign pulse_trip   = trip_event_i && pulse_q;
  assign next_addr = rearm_taken ? addr_t'(0) : write_now ? write_addr_q + addr_t'(1) : write_addr_q;

  always_comb begin
    state_d     = state_q;
    remaining_d = remaining_q;
    start       = 1'b0;
    freeze      = 1'b0;
    rearm_taken = 1'b0;

    unique case (state_q)
      CAPTURE_RUN: begin
        rearm_taken = rearm_i;
        start       = trigger;
      end
      CAPTURE_COUNT: begin
        if (pulse_trip) begin
          rearm_taken = rearm_i;
          start       = 1'b1;
        end else if (write_now && remaining_q == addr_t'(1)) begin
          freeze = 1'b1;
        end else if (rearm_i) begin
          rearm_taken = 1'b1;
          state_d     = CAPTURE_RUN;
          start       = trigger;
        end else if (write_now) begin
          remaining_d = remaining_q - addr_t'(1);
        end
      end
      CAPTURE_FROZEN: begin
        if (rearm_i || pulse_trip) begin
          rearm_taken = 1'b1;
          state_d     = CAPTURE_RUN;
          start       = trigger;
        end
      end
      default: begin
        state_d = CAPTURE_RUN;
      end
    endcase

    if (start) begin
      if (post_count_i == '0) begin
        freeze = 1'b1;
      end else begin
        state_d     = CAPTURE_COUNT;
        remaining_d = post_count_i;
      end
    end

    if (freeze) begin
      state_d = CAPTURE_FROZEN;
    end
  end

  always_comb begin
    pulse_d = pulse_q;
    if (rearm_taken) begin
      pulse_d = 1'b0;
    end
    if (start) begin
      pulse_d = !host_or_trip;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= CAPTURE_RUN;
      pulse_q     <= 1'b0;
      remaining_q <= '0;
      pointer_q   <= '0;
    end else begin
      state_q     <= state_d;
      pulse_q     <= pulse_d;
      remaining_q <= remaining_d;
      if (freeze) begin
        pointer_q <= next_addr - addr_t'(1);
      end
    end
  end

  assign frozen_o       = frozen_q;
  assign frozen_event_o = freeze;
  assign replaced_o     = pulse_trip && !rearm_i;
  assign pointer_o      = pointer_q;

  // ASSERTIONS
  `UB_ASSERT_KNOWN(a_state_known, state_q)
  `UB_ASSERT(a_state_legal, state_q inside {CAPTURE_RUN, CAPTURE_COUNT, CAPTURE_FROZEN})
  `UB_ASSERT(a_frozen_never_written, frozen_q |-> !(ram_req && write_now))
  `UB_ASSERT(a_frozen_until_rearm, frozen_q && !rearm_i && !pulse_trip |=> frozen_q)
  `UB_ASSERT(a_frozen_pointer_stable, frozen_q && !rearm_i && !pulse_trip |=> $stable(pointer_q))
  `UB_ASSERT(a_host_trip_freeze_held, frozen_q && !pulse_q && !rearm_i |=> frozen_q && !pulse_q)
  `UB_ASSERT(a_pulse_freeze_held, frozen_q && pulse_q && !rearm_i && !trip_event_i |=>
             frozen_q && pulse_q)
  `UB_ASSERT(a_pulse_freeze_left, frozen_q && pulse_q && !rearm_i && trip_event_i |->
             rearm_taken && start && replaced_o)
  `UB_ASSERT(a_replaced_takes_over, replaced_o |-> start && !pulse_d)
  `UB_ASSERT(a_run_not_pulse, state_q == CAPTURE_RUN |-> !pulse_q)
  `UB_ASSERT_KNOWN(a_pulse_trigger_known, pulse_trigger_i)
  `UB_ASSERT(a_read_meets_no_write, read_req_i |-> !write_now)
  `UB_ASSERT(a_read_requests_apart, read_req_i |=> !read_req_i)
  `UB_ASSERT(a_staged_word_not_lost, keep |-> !staged_q || write_now)
  `UB_ASSERT(a_nothing_staged_after_freeze, freeze |=> !staged_q)
  `UB_ASSERT(a_nothing_staged_after_rearm, rearm_taken |=> !staged_q)
  `UB_ASSERT(a_count_in_range, state_q == CAPTURE_COUNT |-> remaining_q != '0)
  `UB_ASSERT(a_freeze_from_live_state, freeze |-> !frozen_q || rearm_i || pulse_trip)
  `UB_ASSERT(a_pointer_before_next_write, frozen_q |-> pointer_q == write_addr_q - addr_t'(1))
  `UB_COVER(c_freeze, freeze)
  `UB_COVER(c_freeze_beats_rearm, freeze && rearm_i && state_q == CAPTURE_COUNT)
  `UB_COVER(c_freeze_in_rearm_clock, freeze && rearm_taken)
  `UB_COVER(c_write_deferred, staged_q && read_req_i)
  `UB_COVER(c_pulse_freeze, freeze && pulse_d)
  `UB_COVER(c_pulse_count_replaced, replaced_o && state_q == CAPTURE_COUNT)
  `UB_COVER(c_pulse_freeze_replaced, replaced_o && frozen_q)
  `UB_COVER(c_replaced_at_count_end, replaced_o && write_now && remaining_q == addr_t'(1))
  `UB_COVER(c_pulse_rearm_in_trip_clock, pulse_trip && rearm_i)

endmodule
