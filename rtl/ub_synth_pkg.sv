// Types shared by the rational synthesizer and the channel ratio NCOs
package ub_synth_pkg;

  import ub_pkg::*;

  // SCHEDULE
  localparam int unsigned MAX_DENOMINATOR = 31;
  localparam int unsigned HISTORY_DEPTH = 8;  // saved sets for the hold-entry restore
  localparam int unsigned HISTORY_W = 3;
  localparam int unsigned PREP_SLOTS = 4;  // frozen boundaries before a load or move start
  localparam int unsigned PREP_SHIFT = 7;  // log2 of the samples in PREP_SLOTS slots
  localparam int unsigned LOAD_BASE_W = ACC_W + PREP_SHIFT;
  localparam int unsigned ROT_SHIFT = 16;  // ROT_STEP unit in base-phase LSB, as a shift

  typedef logic [WRAP_W-1:0] wrap_t;
  typedef wrap_t [MAX_DENOMINATOR:2] wrap_bank_t;  // W mod q, indexed by q

  // Change applied at a slot boundary, shown in the first clock of the new slot
  typedef struct packed {
    logic word;     // the word divided during the last slot applies
    logic restore;  // hold entry, the history set at restore_index applies
    logic step;     // the rotator step applies
    logic save;     // the set applied at this boundary enters the history
    logic target;   // end of a preparation, loads in load_mask apply
  } boundary_cmd_t;

  typedef struct packed {
    logic [ACC_W-1:0]        base_even;      // B for sample 2(c - 2), where c is the current clock
    logic [ACC_W-1:0]        base_odd;       // B for sample 2(c - 2) + 1
    wrap_bank_t              wrap;           // W mod q for base_even
    logic [ACC_W-1:0]        freq_next;      // word for the coming boundary, from slot phase 1
    boundary_cmd_t           cmd;            // one clock, slot phase 0
    logic                    prep;           // a preparation runs, the word is held
    logic                    prep_go;        // one clock, load_base and load_wrap are valid
    logic [MAX_CHANNELS-1:0] load_mask;      // channels loading at the end of the preparation
    logic [MAX_CHANNELS-1:0] land;           // loads due in the last clock of a slot, before refusals
    logic [LOAD_BASE_W-1:0]  load_base;      // B + 2^PREP_SHIFT F at the preparation snapshot
    wrap_bank_t              load_wrap;      // W mod q at the same sample
    logic                    rot_negative;   // rotator step in force after the preparation
    logic [ACC_W-1:0]        rot_magnitude;
    logic [HISTORY_W-1:0]    restore_index;  // history entry a hold entry would restore
  } synth_bus_t;

  // Phase state of one channel, for checkers and the testbench
  typedef struct packed {
    ratio_t             ratio;       // ratio of the accumulators in this clock
    logic [ACC_W-1:0]   theta_even;
    logic [ACC_W-1:0]   theta_odd;
    logic [RATIO_W-1:0] rem_even;
    logic [RATIO_W-1:0] rem_odd;
  } nco_phase_t;

endpackage
