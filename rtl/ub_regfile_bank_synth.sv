// Synthesizer bank registers and their commit
module ub_regfile_bank_synth
  import ub_pkg::*;
  import ub_reg_pkg::*;
(
  input  logic               clk_i,
  input  logic               rst_ni,
  input  logic        [ 9:0] word_i,      // word offset in the bank
  input  logic               write_i,     // accepted full-word write
  input  logic        [31:0] wdata_i,
  output logic        [31:0] rdata_o,
  output logic               hit_o,
  output logic               writable_o,
  input  logic               request_i,
  input  logic               land_i,
  output synth_bank_t        active_o,
  output synth_bank_t        shadow_o,
  output logic               pending_o,
  output logic               commit_o
);

`include "ub_assert.svh"

  localparam synth_bank_t BANK_RESET = synth_bank_reset();
  localparam synth_bank_t ROT_START_MASK = '{rot_start: 1'b1, default: '0};

  synth_bank_t shadow;
  synth_bank_t shadow_next;
  synth_bank_t active;

  // DECODE
  always_comb begin
    shadow_next = shadow;
    rdata_o     = '0;
    hit_o       = 1'b1;
    unique case (word_i)
      REG_FREQ_LO[11:2]: begin
        rdata_o                = shadow.freq[31:0];
        shadow_next.freq[31:0] = wdata_i;
      end
      REG_FREQ_HI[11:2]: begin
        rdata_o                      = 32'(shadow.freq[ACC_W-1:32]);
        shadow_next.freq[ACC_W-1:32] = wdata_i[ACC_W-33:0];
      end
      REG_ROT_STEP[11:2]: begin
        rdata_o              = shadow.rot_step;
        shadow_next.rot_step = wdata_i;
      end
      REG_ROT_COUNT[11:2]: begin
        rdata_o               = 32'(shadow.rot_count);
        shadow_next.rot_count = wdata_i[15:0];
      end
      REG_ROT_INTERVAL[11:2]: begin
        rdata_o                  = 32'(shadow.rot_interval);
        shadow_next.rot_interval = wdata_i[15:0];
      end
      REG_ROT_START[11:2]: begin
        rdata_o[ROT_START_BIT] = shadow.rot_start;
        shadow_next.rot_start  = wdata_i[ROT_START_BIT];
      end
      default: begin
        hit_o = 1'b0;
      end
    endcase
  end

  // BANK
  ub_regfile_bank #(
    .WIDTH      ($bits(synth_bank_t)),
    .RESET_VALUE(BANK_RESET),
    .SELF_CLEAR (ROT_START_MASK)
  ) u_bank (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .write_i     (write_i),
    .write_data_i(shadow_next),
    .request_i   (request_i),
    .boundary_i  (land_i),
    .refuse_i    (1'b0),
    .shadow_o    (shadow),
    .active_o    (active),
    .pending_o   (pending_o),
    .copy_o      (),
    .writable_o  (writable_o),
    .commit_o    (commit_o)
  );

  assign active_o = active;
  assign shadow_o = shadow;

  // ASSERTIONS
  `UB_ASSERT(a_write_is_mapped, write_i |-> hit_o)
  `UB_ASSERT(a_land_only_when_pending, land_i |-> pending_o)
  `UB_ASSERT(a_rot_start_one_clock, active.rot_start |-> commit_o)

endmodule
