// Exact p/q channel phase from the base accumulator, with its carrier pair
module ub_ratio_nco
  import ub_pkg::*;
  import ub_synth_pkg::*;
#(
  parameter int unsigned CHANNEL     = 0,
  parameter int unsigned PHASE_WIDTH = ACC_W  // reduced only for proofs
) (
  input  logic           clk_i,
  input  logic           rst_ni,
  input  timing_t        timing_i,
  input  synth_bus_t     synth_bus_i,
  input  ratio_t         ratio_shadow_i,
  output logic           refuse_o,         // last clock of a slot, the pending load is refused
  output carrier_phase_t phase_next_o,     // top phase bits of the next clock
  input  carrier_phase_t carrier_phase_i,  // selected phase for the carrier pair
  output sincos_pair_t   carrier_o,
  output nco_phase_t     phase_o
);

`include "ub_assert.svh"

  localparam int unsigned W = PHASE_WIDTH;
  localparam int unsigned RW = RATIO_W;
  localparam int unsigned OPERAND_W = W + PREP_SHIFT;
  localparam int unsigned ADDEND_W = 2 * RW;
  localparam int unsigned LOW_W = W / 2;  // wide sums split here over two clocks
  localparam int unsigned HIGH_W = W - LOW_W;

  typedef logic [W-1:0] phase_t;
  typedef logic [RW-1:0] rem_t;
  typedef logic [LOW_W:0] low_sum_t;  // low half with its carry out

  // SLOT PHASES
  logic boundary_clock;  // the boundary command is on the bus
  logic job_clock;       // the word for the coming boundary is on the bus

  assign boundary_clock = (timing_i.slot_phase == 4'd0);
  assign job_clock      = (timing_i.slot_phase == 4'd1);

  boundary_cmd_t cmd;

  assign cmd = synth_bus_i.cmd;

  // ACTIVE RATIO AND STEPS
  ratio_t ratio_q;
  rem_t   q_cur;
  phase_t step_q;       // S = floor(p F / q)
  rem_t   step_rem_q;   // rho = p F mod q
  phase_t step2_q;      // quotient of 2 p F
  rem_t   step2_rem_q;
  phase_t rot_q;        // quotient of p D, D signed
  rem_t   rot_rem_q;
  phase_t rot_plus_q;   // rot_q + 1, loaded with rot_q

  assign q_cur = ratio_q.q;

  // DIVIDER
  logic                 div_start;
  logic                 div_short;
  rem_t                 div_multiplier;
  logic [OPERAND_W-1:0] div_multiplicand;
  logic [ADDEND_W-1:0]  div_addend;
  rem_t                 div_divisor;
  logic                 div_done;
  phase_t               div_quotient;
  rem_t                 div_remainder;
  logic                 div_overflow;

  ub_divider #(
    .OPERAND_WIDTH (OPERAND_W),
    .HIGH_SHIFT    (W),
    .HIGH_WIDTH    (ADDEND_W),
    .DIVIDEND_WIDTH(W + 12),
    .SHORT_WIDTH   (W + 4),
    .QUOTIENT_WIDTH(W),
    .DIVISOR_WIDTH (RW)
  ) u_divider (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start_i       (div_start),
    .short_i       (div_short),
    .multiplier_i  (div_multiplier),
    .multiplicand_i(div_multiplicand),
    .addend_i      (div_addend),
    .divisor_i     (div_divisor),
    .done_o        (div_done),
    .quotient_o    (div_quotient),
    .remainder_o   (div_remainder),
    .overflow_o    (div_overflow)
  );

  // PREPARATION SEQUENCE
  typedef enum logic [2:0] {
    PREP_IDLE,
    PREP_WORD,    // S and rho of the held word for the target ratio
    PREP_ROT,     // quotient of the rotator step
    PREP_LOAD,    // phase and remainder at the target boundary
    PREP_FINISH,  // low halves of the signed and odd-sample sums
    PREP_CARRY,   // high halves
    PREP_DONE
  } prep_state_e;

  prep_state_e prep_state_q;
  ratio_t      target_q;
  logic        load_mine;
  logic        loading_q;      // this channel loads at the target
  logic        refused_q;
  logic [ADDEND_W-1:0] load_addend_q;
  phase_t      new_step_q;
  rem_t        new_step_rem_q;
  phase_t      new_rot_mag_q;
  rem_t        new_rot_mag_rem_q;
  phase_t      new_rot_q;
  phase_t      new_rot_plus_q;
  rem_t        new_rot_rem_q;
  logic [HIGH_W-1:0] rot_high_q;  // high half of the signed operand, from the finish clock
  logic        new_rot_carry_q;     // carries out of the low halves
  logic        new_plus_carry_q;
  logic        new_step2_carry_q;
  logic        load_odd_carry_q;
  phase_t      new_step2_q;
  rem_t        new_step2_rem_q;
  phase_t      load_even_q;
  rem_t        load_even_rem_q;
  phase_t      load_odd_q;
  rem_t        load_odd_rem_q;

  ratio_t      keep_ratio;
  rem_t        target_wrap;

  assign load_mine  = synth_bus_i.load_mask[CHANNEL];
  assign keep_ratio = (!div_overflow) ? target_q : ratio_q;

  always_comb begin
    target_wrap = '0;
    for (int q = 2; q <= MAX_DENOMINATOR; q++) begin
      if (ratio_shadow_i.q == RW'(q)) begin
        target_wrap = synth_bus_i.load_wrap[q];
      end
    end
  end

  // Divider requests: the slot's word in phase 1, or the next job of a preparation
  always_comb begin
    div_start        = 1'b0;
    div_short        = 1'b1;
    div_multiplier   = ratio_q.p;
    div_multiplicand = OPERAND_W'(synth_bus_i.freq_next[W-1:0]);
    div_addend       = '0;
    div_divisor      = ratio_q.q;
    if (synth_bus_i.prep_go) begin
      div_start      = 1'b1;
      div_multiplier = load_mine ? ratio_shadow_i.p : ratio_q.p;
      div_divisor    = load_mine ? ratio_shadow_i.q : ratio_q.q;
    end else if (synth_bus_i.prep && div_done && (prep_state_q == PREP_WORD)) begin
      div_start        = 1'b1;
      div_short        = 1'b0;
      div_multiplier   = (loading_q && !div_overflow) ? target_q.p : ratio_q.p;
      div_divisor      = (loading_q && !div_overflow) ? target_q.q : ratio_q.q;
      div_multiplicand = OPERAND_W'(synth_bus_i.rot_magnitude[W-1:0]);
    end else if (synth_bus_i.prep && div_done && (prep_state_q == PREP_ROT) && loading_q &&
                 !refused_q) begin
      div_start        = 1'b1;
      div_short        = 1'b0;
      div_multiplier   = target_q.p;
      div_divisor      = target_q.q;
      div_multiplicand = synth_bus_i.load_base[OPERAND_W-1:0];
      div_addend       = load_addend_q;
    end else if (job_clock && !synth_bus_i.prep) begin
      div_start = 1'b1;
    end
  end

  // Signed rotator quotient: floor(-x / q) is -floor(x / q) - 1 unless q divides x
  phase_t   rot_operand;
  logic     rot_round;
  rem_t     rot_rem_signed;
  logic     rot_exact;
  low_sum_t rot_low;
  low_sum_t rot_plus_low;

  assign rot_exact      = (new_rot_mag_rem_q == '0);
  assign rot_operand    = synth_bus_i.rot_negative ? ~new_rot_mag_q : new_rot_mag_q;
  assign rot_round      = synth_bus_i.rot_negative && rot_exact;
  assign rot_rem_signed = (synth_bus_i.rot_negative && !rot_exact) ? target_q.q - new_rot_mag_rem_q :
                                                                     new_rot_mag_rem_q;
  assign rot_low        = {1'b0, rot_operand[LOW_W-1:0]} + low_sum_t'(rot_round);
  assign rot_plus_low   = {1'b0, rot_operand[LOW_W-1:0]} + low_sum_t'(rot_round) + low_sum_t'(1);

  // Odd-sample load state and the doubled step of the target ratio
  logic [RW:0] load_odd_sum;
  logic [RW:0] new_step2_sum;
  logic        load_odd_wrap;
  logic        new_step2_wrap;
  phase_t      new_step_doubled;
  low_sum_t    load_odd_low;
  low_sum_t    new_step2_low;

  assign load_odd_sum     = {1'b0, load_even_rem_q} + {1'b0, new_step_rem_q};
  assign new_step2_sum    = {new_step_rem_q, 1'b0};
  assign load_odd_wrap    = (load_odd_sum >= {1'b0, target_q.q});
  assign new_step2_wrap   = (new_step2_sum >= {1'b0, target_q.q});
  assign new_step_doubled = new_step_q << 1;
  assign load_odd_low     = {1'b0, load_even_q[LOW_W-1:0]} + {1'b0, new_step_q[LOW_W-1:0]} +
                            low_sum_t'(load_odd_wrap);
  assign new_step2_low    = {1'b0, new_step_doubled[LOW_W-1:0]} + low_sum_t'(new_step2_wrap);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_state_q      <= PREP_IDLE;
      target_q          <= '0;
      loading_q         <= 1'b0;
      refused_q         <= 1'b0;
      load_addend_q     <= '0;
      new_step_q        <= '0;
      new_step_rem_q    <= '0;
      new_rot_mag_q     <= '0;
      new_rot_mag_rem_q <= '0;
      new_rot_q         <= '0;
      new_rot_plus_q    <= phase_t'(1);
      new_rot_rem_q     <= '0;
      rot_high_q        <= '0;
      new_rot_carry_q   <= 1'b0;
      new_plus_carry_q  <= 1'b0;
      new_step2_carry_q <= 1'b0;
      load_odd_carry_q  <= 1'b0;
      new_step2_q       <= '0;
      new_step2_rem_q   <= '0;
      load_even_q       <= '0;
      load_even_rem_q   <= '0;
      load_odd_q        <= '0;
      load_odd_rem_q    <= '0;
    end else if (synth_bus_i.prep_go) begin
      prep_state_q  <= PREP_WORD;
      target_q      <= load_mine ? ratio_shadow_i : ratio_q;
      loading_q     <= load_mine;
      refused_q     <= 1'b0;
      load_addend_q <= ADDEND_W'(ratio_shadow_i.p) * ADDEND_W'(target_wrap) + ADDEND_W'(ratio_shadow_i.align);
    end else if (!synth_bus_i.prep) begin
      prep_state_q <= PREP_IDLE;
    end else begin
      unique case (prep_state_q)
        PREP_WORD: begin
          if (div_done) begin
            new_step_q     <= div_quotient;
            new_step_rem_q <= div_remainder;
            refused_q      <= loading_q && div_overflow;
            target_q       <= loading_q ? keep_ratio : ratio_q;
            prep_state_q   <= PREP_ROT;
          end
        end
        PREP_ROT: begin
          if (div_done) begin
            new_rot_mag_q     <= div_quotient;
            new_rot_mag_rem_q <= div_remainder;
            prep_state_q      <= (loading_q && !refused_q) ? PREP_LOAD : PREP_FINISH;
          end
        end
        PREP_LOAD: begin
          if (div_done) begin
            load_even_q     <= div_quotient;
            load_even_rem_q <= div_remainder;
            prep_state_q    <= PREP_FINISH;
          end
        end
        PREP_FINISH: begin
          rot_high_q                <= rot_operand[W-1:LOW_W];
          new_rot_q[LOW_W-1:0]      <= rot_low[LOW_W-1:0];
          new_rot_plus_q[LOW_W-1:0] <= rot_plus_low[LOW_W-1:0];
          new_rot_carry_q           <= rot_low[LOW_W];
          new_plus_carry_q          <= rot_plus_low[LOW_W];
          new_rot_rem_q             <= rot_rem_signed;
          new_step2_q               <= {new_step_doubled[W-1:LOW_W], new_step2_low[LOW_W-1:0]};
          new_step2_carry_q         <= new_step2_low[LOW_W];
          new_step2_rem_q           <= new_step2_wrap ? rem_t'(new_step2_sum - {1'b0, target_q.q}) :
                                                        rem_t'(new_step2_sum);
          load_odd_q                <= {load_odd_q[W-1:LOW_W], load_odd_low[LOW_W-1:0]};
          load_odd_carry_q          <= load_odd_low[LOW_W];
          load_odd_rem_q            <= load_odd_wrap ? rem_t'(load_odd_sum - {1'b0, target_q.q}) :
                                                       rem_t'(load_odd_sum);
          prep_state_q              <= PREP_CARRY;
        end
        PREP_CARRY: begin
          new_rot_q[W-1:LOW_W]      <= rot_high_q + HIGH_W'(new_rot_carry_q);
          new_rot_plus_q[W-1:LOW_W] <= rot_high_q + HIGH_W'(new_plus_carry_q);
          new_step2_q[W-1:LOW_W]    <= new_step2_q[W-1:LOW_W] + HIGH_W'(new_step2_carry_q);
          load_odd_q[W-1:LOW_W]     <= load_even_q[W-1:LOW_W] + new_step_q[W-1:LOW_W] +
                                       HIGH_W'(load_odd_carry_q);
          prep_state_q              <= PREP_DONE;
        end
        default: begin
        end
      endcase
    end
  end

  logic load_now;  // boundary command of a target this channel loads at

  assign load_now = cmd.target && loading_q && !refused_q && (prep_state_q == PREP_DONE);
  assign refuse_o = synth_bus_i.land[CHANNEL] && refused_q;

  // HOLD HISTORY
  phase_t history_step[HISTORY_DEPTH];
  rem_t   history_rem[HISTORY_DEPTH];
  phase_t restore_step_q;
  rem_t   restore_rem_q;

  // BOUNDARY INCREMENTS
  phase_t        step_new;
  rem_t          step_rem_new;
  phase_t        pre_step_q;      // S + rotator quotient, with the remainder carry
  rem_t          pre_step_rem_q;
  low_sum_t      pre_low_q;       // low half of pre_step_q, a clock ahead
  logic [RW:0]   pre_sum;
  phase_t        pre_sel;
  rem_t          pre_rem_sel;
  logic [RW:0]   even_sum;
  logic          even_carry;
  logic [RW+1:0] odd_sum;
  logic [1:0]    odd_carry;
  phase_t        odd_operand;
  logic [RW:0]   step2_sum;
  rem_t          q_next;          // ratio_q.q in the next clock

  // Whole increments of the next accumulator update, with their remainders
  phase_t even_inc_q;
  phase_t even_inc_d;
  phase_t odd_inc_q;
  phase_t odd_inc_d;
  rem_t   even_inc_rem_q;
  rem_t   even_inc_rem_d;
  rem_t   odd_inc_rem_q;
  rem_t   odd_inc_rem_d;
  logic   load_apply_q;
  logic   save_apply_q;

  assign pre_sum = {1'b0, step_rem_q} + {1'b0, rot_rem_q};
  assign q_next  = (boundary_clock && load_now) ? target_q.q : q_cur;

  always_comb begin
    step_new     = step_q;
    step_rem_new = step_rem_q;
    if (cmd.word) begin
      step_new     = div_quotient;
      step_rem_new = div_remainder;
    end else if (cmd.restore) begin
      step_new     = restore_step_q;
      step_rem_new = restore_rem_q;
    end

    pre_sel     = cmd.step ? pre_step_q : step_q;
    pre_rem_sel = cmd.step ? pre_step_rem_q : step_rem_q;

    even_sum   = {1'b0, pre_rem_sel} + {1'b0, step_rem_new};
    even_carry = (even_sum >= {1'b0, q_cur});

    odd_sum = {1'b0, step_rem_new, 1'b0} + (cmd.step ? {2'b00, rot_rem_q} : '0);
    if (odd_sum >= {1'b0, q_cur, 1'b0}) begin
      odd_carry = 2'd2;
    end else if (odd_sum >= {2'b00, q_cur}) begin
      odd_carry = 2'd1;
    end else begin
      odd_carry = 2'd0;
    end
    if (cmd.step) begin
      odd_operand = (odd_carry != 2'd0) ? rot_plus_q : rot_q;
    end else begin
      odd_operand = phase_t'(odd_carry != 2'd0);
    end

    step2_sum = {step_rem_new, 1'b0};

    // Two samples across the boundary, or two of the current step
    if (boundary_clock) begin
      even_inc_d     = pre_sel + step_new + phase_t'(even_carry);
      odd_inc_d      = odd_operand + (step_new << 1) + phase_t'(odd_carry == 2'd2);
      even_inc_rem_d = even_carry ? rem_t'(even_sum - {1'b0, q_cur}) : rem_t'(even_sum);
      odd_inc_rem_d  = rem_t'(odd_sum - ({2'b00, q_cur} * odd_carry));
    end else begin
      even_inc_d     = step2_q;
      odd_inc_d      = step2_q;
      even_inc_rem_d = step2_rem_q;
      odd_inc_rem_d  = step2_rem_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ratio_q        <= '{p: RW'(1), q: RW'(1), align: '0};
      step_q         <= '0;
      step_rem_q     <= '0;
      step2_q        <= '0;
      step2_rem_q    <= '0;
      rot_q          <= '0;
      rot_rem_q      <= '0;
      rot_plus_q     <= phase_t'(1);
      pre_step_q     <= '0;
      pre_step_rem_q <= '0;
      pre_low_q      <= '0;
      even_inc_q     <= '0;
      odd_inc_q      <= '0;
      even_inc_rem_q <= '0;
      odd_inc_rem_q  <= '0;
      load_apply_q   <= 1'b0;
      save_apply_q   <= 1'b0;
    end else begin
      // step_q and rot_q hold for a slot, so pre_step_q may settle two clocks after a boundary.
      pre_low_q      <= {1'b0, step_q[LOW_W-1:0]} + {1'b0, rot_q[LOW_W-1:0]} +
                        low_sum_t'(pre_sum >= {1'b0, q_cur});
      pre_step_q     <= {step_q[W-1:LOW_W] + rot_q[W-1:LOW_W] + HIGH_W'(pre_low_q[LOW_W]),
                         pre_low_q[LOW_W-1:0]};
      pre_step_rem_q <= (pre_sum >= {1'b0, q_cur}) ? rem_t'(pre_sum - {1'b0, q_cur}) : rem_t'(pre_sum);
      load_apply_q   <= boundary_clock && load_now;
      save_apply_q   <= boundary_clock && cmd.save;
      even_inc_q     <= even_inc_d;
      odd_inc_q      <= odd_inc_d;
      even_inc_rem_q <= even_inc_rem_d;
      odd_inc_rem_q  <= odd_inc_rem_d;
      if (boundary_clock) begin
        if (load_now) begin
          ratio_q     <= target_q;
          step_q      <= new_step_q;
          step_rem_q  <= new_step_rem_q;
          step2_q     <= new_step2_q;
          step2_rem_q <= new_step2_rem_q;
        end else begin
          step_q      <= step_new;
          step_rem_q  <= step_rem_new;
          step2_q     <= (step_new << 1) + phase_t'(step2_sum >= {1'b0, q_cur});
          step2_rem_q <= (step2_sum >= {1'b0, q_cur}) ? rem_t'(step2_sum - {1'b0, q_cur}) :
                                                         rem_t'(step2_sum);
        end
        if (cmd.target && (prep_state_q == PREP_DONE)) begin
          rot_q      <= new_rot_q;
          rot_plus_q <= new_rot_plus_q;
          rot_rem_q  <= new_rot_rem_q;
        end
      end
    end
  end

  // ACCUMULATORS
  // theta_even holds the phase of sample 2(c - 2) in clock c, theta_odd the sample after it.
  // The remainder wraps are found a clock ahead, so each phase update is one add with a carry in.
  ratio_t        acc_ratio_q;
  phase_t        theta_even_q;
  phase_t        theta_even_d;
  rem_t          rem_even_q;
  rem_t          rem_even_d;
  logic          even_wrap_q;   // rem_even_q + even_inc_rem_q reaches q_cur
  logic          even_wrap_d;
  phase_t        theta_odd_q;
  phase_t        theta_odd_d;
  rem_t          rem_odd_q;
  rem_t          rem_odd_d;
  logic          odd_wrap_q;
  logic          odd_wrap_d;
  logic [RW:0]   even_rem_sum;
  logic [RW:0]   odd_rem_sum;

  always_comb begin
    even_rem_sum = {1'b0, rem_even_q} + {1'b0, even_inc_rem_q};
    odd_rem_sum  = {1'b0, rem_odd_q} + {1'b0, odd_inc_rem_q};

    if (load_apply_q) begin
      theta_even_d = load_even_q;
      theta_odd_d  = load_odd_q;
      rem_even_d   = load_even_rem_q;
      rem_odd_d    = load_odd_rem_q;
    end else begin
      theta_even_d = theta_even_q + even_inc_q + phase_t'(even_wrap_q);
      theta_odd_d  = theta_odd_q + odd_inc_q + phase_t'(odd_wrap_q);
      rem_even_d   = even_wrap_q ? rem_t'(even_rem_sum - {1'b0, q_cur}) : rem_t'(even_rem_sum);
      rem_odd_d    = odd_wrap_q ? rem_t'(odd_rem_sum - {1'b0, q_cur}) : rem_t'(odd_rem_sum);
    end

    even_wrap_d = (({1'b0, rem_even_d} + {1'b0, even_inc_rem_d}) >= {1'b0, q_next});
    odd_wrap_d  = (({1'b0, rem_odd_d} + {1'b0, odd_inc_rem_d}) >= {1'b0, q_next});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_ratio_q  <= '{p: RW'(1), q: RW'(1), align: '0};
      theta_even_q <= '0;
      rem_even_q   <= '0;
      even_wrap_q  <= 1'b0;
      theta_odd_q  <= '0;
      rem_odd_q    <= '0;
      odd_wrap_q   <= 1'b0;
    end else begin
      theta_even_q <= theta_even_d;
      theta_odd_q  <= theta_odd_d;
      rem_even_q   <= rem_even_d;
      rem_odd_q    <= rem_odd_d;
      even_wrap_q  <= even_wrap_d;
      odd_wrap_q   <= odd_wrap_d;
      if (load_apply_q) begin
        acc_ratio_q <= ratio_q;
      end
    end
  end

  // HISTORY OF STEPS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < HISTORY_DEPTH; i++) begin
        history_step[i] <= '0;
        history_rem[i]  <= '0;
      end
      restore_step_q <= '0;
      restore_rem_q  <= '0;
    end else begin
      restore_step_q <= history_step[synth_bus_i.restore_index];
      restore_rem_q  <= history_rem[synth_bus_i.restore_index];
      // A load replaces every set, because the kept sets all hold the word of the preparation
      if (load_apply_q) begin
        for (int i = 0; i < HISTORY_DEPTH; i++) begin
          history_step[i] <= step_q;
          history_rem[i]  <= step_rem_q;
        end
      end else if (save_apply_q) begin
        history_step[0] <= step_q;
        history_rem[0]  <= step_rem_q;
        for (int i = 1; i < HISTORY_DEPTH; i++) begin
          history_step[i] <= history_step[i-1];
          history_rem[i]  <= history_rem[i-1];
        end
      end
    end
  end

  // CARRIER
  // The top bits of the next phases go out a clock early. The vector sum
  // registers those of the group leader and hands them back to the lookups,
  // so a channel that is not a follower looks up the phase it holds.
  if (W >= TRIG_PHASE_W) begin : g_top_bits
    assign phase_next_o.even = theta_even_d[W-1-:TRIG_PHASE_W];
    assign phase_next_o.odd  = theta_odd_d[W-1-:TRIG_PHASE_W];
  end else begin : g_pad_bits
    assign phase_next_o.even = {theta_even_d, {(TRIG_PHASE_W - W) {1'b0}}};
    assign phase_next_o.odd  = {theta_odd_d, {(TRIG_PHASE_W - W) {1'b0}}};
  end

  ub_sincos u_sincos_even (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .phase_i (carrier_phase_i.even),
    .sincos_o(carrier_o.s0)
  );

  ub_sincos u_sincos_odd (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .phase_i (carrier_phase_i.odd),
    .sincos_o(carrier_o.s1)
  );

  assign phase_o.ratio      = acc_ratio_q;
  assign phase_o.theta_even = ACC_W'(theta_even_q);
  assign phase_o.theta_odd  = ACC_W'(theta_odd_q);
  assign phase_o.rem_even   = rem_even_q;
  assign phase_o.rem_odd    = rem_odd_q;

  // ASSERTIONS
  `UB_STATIC_ASSERT(s_channel, CHANNEL < MAX_CHANNELS)
  `UB_STATIC_ASSERT(s_width, (PHASE_WIDTH <= ACC_W) && (PHASE_WIDTH % 4 == 0))
  `UB_ASSERT(a_ratio_valid, (ratio_q.p != '0) && (ratio_q.q != '0) && (ratio_q.align < ratio_q.q))
  `UB_ASSERT(a_rem_even_below_q, rem_even_q < acc_ratio_q.q)
  `UB_ASSERT(a_rem_odd_below_q, rem_odd_q < acc_ratio_q.q)
  `UB_ASSERT(a_step_rems_below_q, (step_rem_q < q_cur) && (step2_rem_q < q_cur) && (rot_rem_q < q_cur))
  `UB_ASSERT(a_refuse_slot_last, refuse_o |-> timing_i.slot_last)
  `UB_ASSERT(a_prep_done_at_target, (boundary_clock && cmd.target) |-> (prep_state_q == PREP_DONE))
  `UB_ASSERT(a_word_ready, (boundary_clock && cmd.word) |-> div_done)
  `UB_ASSERT(a_steps_change_at_boundary, !boundary_clock |=> $stable(step_q) && $stable(ratio_q))
  `UB_ASSERT(a_quiet_boundary_keeps_steps, (boundary_clock && (cmd == '0)) |=> $stable(step_q))
  `UB_ASSERT(a_load_from_pending, (synth_bus_i.land[CHANNEL] && !refused_q) |->
             (target_q == ratio_shadow_i) && (prep_state_q == PREP_DONE))
  `UB_ASSERT(a_rot_plus_follows, rot_plus_q == rot_q + phase_t'(1))
  `UB_ASSERT(a_even_wrap_ahead, !load_apply_q |-> (even_wrap_q == (even_rem_sum >= {1'b0, q_cur})))
  `UB_ASSERT(a_odd_wrap_ahead, !load_apply_q |-> (odd_wrap_q == (odd_rem_sum >= {1'b0, q_cur})))
  `UB_ASSERT(a_pre_step_settled, (boundary_clock && cmd.step) |->
             (pre_step_q == step_q + rot_q + phase_t'(pre_sum >= {1'b0, q_cur})))
  `UB_ASSERT_KNOWN(a_refuse_known, refuse_o)

endmodule
