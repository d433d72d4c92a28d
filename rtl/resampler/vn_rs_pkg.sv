package vn_rs_pkg;

  // what the loop filter does with a vector
  typedef enum logic [2:0] {
    LOOP_NONE,
    LOOP_PROVISIONAL,
    LOOP_LOAD,
    LOOP_HOLD,
    LOOP_TRACK
  } vn_rs_loop_e;

  // timing fields taken from the copy of vector 0 and held for the record
  typedef struct packed {
    logic        enable;
    logic [3:0]  sub_log2;
    logic [3:0]  lag;
    logic [3:0]  blocks;
    logic [3:0]  smooth;
    logic        diagonal;
    logic [15:0] target;
    logic        closed;
    logic        hold;
    logic [15:0] clamp;
  } vn_rs_pull_cfg_t;

endpackage
