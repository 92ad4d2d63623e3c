// Control bank registers and their commit
module ub_regfile_bank_ctrl
  import ub_pkg::*;
  import ub_reg_pkg::*;
#(
  parameter int unsigned NUM_INPUTS = 7
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic       [ 9:0] word_i,      // word offset in the bank
  input  logic              write_i,     // accepted full-word write
  input  logic       [31:0] wdata_i,
  output logic       [31:0] rdata_o,
  output logic              hit_o,
  output logic              writable_o,
  input  logic              request_i,
  input  logic              boundary_i,
  output ctrl_bank_t        active_o,
  output logic              pending_o,
  output logic              commit_o
);

`include "ub_assert.svh"

  localparam int unsigned TRIM_W = $bits(fe_trim_t);
  localparam int unsigned BANK_W = $bits(ctrl_bank_t);
  localparam int unsigned HEAD_W = BANK_W - MAX_INPUTS * TRIM_W;
  // Trims of inputs the build lacks are not stored
  localparam int unsigned STORE_W = HEAD_W + NUM_INPUTS * TRIM_W;
  localparam ctrl_bank_t BANK_RESET = ctrl_bank_reset();
  localparam logic [STORE_W-1:0] STORE_RESET = {
    BANK_RESET[BANK_W-1-:HEAD_W], BANK_RESET.fe_trim[NUM_INPUTS-1:0]
  };
  localparam logic [9:0] TAP_WORD = REG_REF_TAP[11:2];
  localparam logic [9:0] TRIM_WORD = REG_FE_TRIM[11:2];
  localparam int unsigned TAP_WORD_STRIDE = 32'(TAP_STRIDE[11:2]);
  localparam int unsigned TAP_IM_WORD = 32'(TAP_IM_OFFSET[11:2]);

  ctrl_bank_t               shadow;
  ctrl_bank_t               shadow_next;
  ctrl_bank_t               active;
  logic       [STORE_W-1:0] shadow_store;
  logic       [STORE_W-1:0] next_store;
  logic       [STORE_W-1:0] active_store;

  // STORE TO STRUCT
  always_comb begin
    shadow                         = BANK_RESET;
    shadow[BANK_W-1-:HEAD_W]       = shadow_store[STORE_W-1-:HEAD_W];
    shadow.fe_trim[NUM_INPUTS-1:0] = shadow_store[NUM_INPUTS*TRIM_W-1:0];
    active                         = BANK_RESET;
    active[BANK_W-1-:HEAD_W]       = active_store[STORE_W-1-:HEAD_W];
    active.fe_trim[NUM_INPUTS-1:0] = active_store[NUM_INPUTS*TRIM_W-1:0];
  end

  assign next_store = {shadow_next[BANK_W-1-:HEAD_W], shadow_next.fe_trim[NUM_INPUTS-1:0]};

  // DECODE
  always_comb begin
    shadow_next = shadow;
    rdata_o     = '0;
    hit_o       = 1'b1;
    unique case (word_i)
      REG_CTRL[11:2]: begin
        rdata_o[CTRL_PLL_ENABLE] = shadow.pll_enable;
        shadow_next.pll_enable   = wdata_i[CTRL_PLL_ENABLE];
      end
      REG_PLL_KP[11:2]: begin
        rdata_o            = 32'(shadow.pll_kp);
        shadow_next.pll_kp = wdata_i[GAIN_W-1:0];
      end
      REG_PLL_KI[11:2]: begin
        rdata_o            = 32'(shadow.pll_ki);
        shadow_next.pll_ki = wdata_i[GAIN_W-1:0];
      end
      REG_PLL_CORR_LIMIT[11:2]: begin
        rdata_o                    = shadow.pll_corr_limit;
        shadow_next.pll_corr_limit = wdata_i;
      end
      REG_PLL_LOCK_THRESHOLD[11:2]: begin
        rdata_o                        = 32'(shadow.pll_lock_threshold);
        shadow_next.pll_lock_threshold = wdata_i[17:0];
      end
      REG_MON_LOW[11:2]: begin
        rdata_o             = shadow.mon_low;
        shadow_next.mon_low = wdata_i;
      end
      REG_MON_HIGH[11:2]: begin
        rdata_o              = shadow.mon_high;
        shadow_next.mon_high = wdata_i;
      end
      REG_MON_DEBOUNCE[11:2]: begin
        rdata_o                  = 32'(shadow.mon_debounce);
        shadow_next.mon_debounce = wdata_i[15:0];
      end
      REG_HOLD_HISTORY[11:2]: begin
        rdata_o                  = 32'(shadow.hold_history);
        shadow_next.hold_history = wdata_i[2:0];
      end
      REG_HOLD_QUALIFY[11:2]: begin
        rdata_o                  = 32'(shadow.hold_qualify);
        shadow_next.hold_qualify = wdata_i[15:0];
      end
      default: begin
        hit_o = 1'b0;
      end
    endcase

    // reference taps
    for (int t = 0; t < NUM_TAPS; t++) begin
      if (word_i == TAP_WORD + 10'(t * TAP_WORD_STRIDE)) begin
        hit_o                      = 1'b1;
        rdata_o                    = 32'(shadow.ref_taps[t].re);
        shadow_next.ref_taps[t].re = wdata_i[TAP_W-1:0];
      end
      if (word_i == TAP_WORD + 10'(t * TAP_WORD_STRIDE + TAP_IM_WORD)) begin
        hit_o                      = 1'b1;
        rdata_o                    = 32'(shadow.ref_taps[t].im);
        shadow_next.ref_taps[t].im = wdata_i[TAP_W-1:0];
      end
    end

    // front-end trims
    for (int i = 0; i < NUM_INPUTS; i++) begin
      if (word_i == TRIM_WORD + 10'(i)) begin
        hit_o                  = 1'b1;
        rdata_o                = shadow.fe_trim[i];
        shadow_next.fe_trim[i] = wdata_i;
      end
    end
  end

  // BANK
  ub_regfile_bank #(
    .WIDTH      (STORE_W),
    .RESET_VALUE(STORE_RESET)
  ) u_bank (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .write_i     (write_i),
    .write_data_i(next_store),
    .request_i   (request_i),
    .boundary_i  (boundary_i),
    .refuse_i    (1'b0),
    .shadow_o    (shadow_store),
    .active_o    (active_store),
    .pending_o   (pending_o),
    .copy_o      (),
    .writable_o  (writable_o),
    .commit_o    (commit_o)
  );

  assign active_o = active;

  // ASSERTIONS
  `UB_STATIC_ASSERT(s_inputs_fit, NUM_INPUTS <= MAX_INPUTS)
  `UB_ASSERT(a_write_is_mapped, write_i |-> hit_o)

endmodule
