package vn_foe_pkg;
  import vn_eq_pkg::*;

  // vectors from a block end to the vector that takes its result
  localparam int unsigned FOE_DELAY = 48;

  // controller events voided by an initializing commit
  localparam int unsigned FOE_INIT_HOLD = 96;

  localparam int unsigned FOE_EPOCH_W = 8;
  localparam int unsigned FOE_LOG2_MIN = 4;
  localparam int unsigned FOE_SHIFT_W = 6;

  // Records are counted modulo 8 at the unit's input and at the phase-search output. The count
  // tells an earlier record from a later one while fewer than 7 records lie between the two.
  localparam int unsigned FOE_RECORD_W = 3;
  localparam int unsigned FOE_RECORD_SPAN = 7;

  typedef logic [FOE_EPOCH_W-1:0] vn_foe_epoch_t;
  typedef logic [FOE_RECORD_W-1:0] vn_foe_record_t;

  // settings of the frequency unit, copied per vector
  typedef struct packed {
    vn_foe_mode_e      mode;
    logic [FREQ_W-1:0] freq;
    logic [3:0]        block_log2;
    logic [4:0]        track_shift;
    logic [FREQ_W-1:0] margin;
  } vn_foe_cfg_t;

  // block result, for the vector with index vidx
  typedef struct packed {
    logic [VIDX_W-1:0] vidx;
    vn_foe_epoch_t     epoch;
    logic [FREQ_W-1:0] value;
  } vn_foe_result_t;

  // per-vector control of the coarse sum
  typedef struct packed {
    logic              add;
    logic              start;
    logic              write;
    vn_foe_epoch_t     epoch;
    logic [VIDX_W-1:0] target;
    logic [FREQ_W-1:0] start_word;
  } vn_foe_coarse_tag_t;

  // block end for the tracking side
  typedef struct packed {
    vn_foe_record_t         record;
    logic [VIDX_W-1:0]      vidx;
    logic                   write;
    logic [FOE_SHIFT_W-1:0] shift;
    vn_foe_epoch_t          epoch;
  } vn_foe_block_t;

endpackage
