`include "vn_assert.svh"

module vn_adapt_cal
  import vn_eq_pkg::*;
  import vn_adapt_pkg::*;
(
    input logic        clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input logic        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic        clear_i,
    // the calibration and pull-in fields, adapt_mode and coef_load are used
    // verilator lint_off UNUSEDSIGNAL
    input vn_blk_cfg_t blk_act_i,
    input vn_blk_cfg_t blk_pend_i,
    // verilator lint_on UNUSEDSIGNAL

    // mimo input vector, its record index and its tones
    input logic              rs_valid_i,
    // only the sideband and the samples are read
    // verilator lint_off UNUSEDSIGNAL
    input vn_vec_rs_t        rs_vec_i,
    input vn_rs_tones_t      tones_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [VIDX_W-1:0] rs_idx_i,

    // mimo output vector and its record index
    input logic              bf_valid_i,
    input vn_vec_mimo_t      mimo_vec_i,
    input logic [VIDX_W-1:0] bf_idx_i,

    // restart of the controller that advances the alias index, from vector w on
    input logic              alias_valid_i,
    input logic [ GEN_W-1:0] alias_gen_i,
    input logic [VIDX_W-1:0] alias_vidx_i,

    // restart load of the mimo, which takes the image as a first-stage load does
    input logic restart_load_i,

    // restart decided by the controller and its initial-state index, from the clock after
    input logic       restart_valid_i,
    input logic [2:0] state_i,

    // first-stage loads, with mimo input vector w + 1
    output logic         load_valid_o,
    output vn_mimo_acc_t image_o,

    // end of stage 0 for the sequencer
    output logic              end_valid_o,
    output logic [VIDX_W-1:0] end_vidx_o,

    // alias list length and whether an alias restart reruns the imbalance step
    output logic [2:0] alias_count_o,
    output logic       rerun_o,

    // host view
    output logic                           done_o,
    output logic [NUM_POL-1:0]             weak_o,
    output logic [NUM_POL-1:0]             cand_o,
    output logic [NUM_POL-1:0]             flip_o,
    output logic [        1:0]             alias_o,
    output logic [        2:0]             state_o,
    output logic [NUM_POL-1:0][      15:0] skew_o,
    output logic [NUM_POL-1:0][COEF_W-1:0] cross_o,
    output logic [NUM_POL-1:0][COEF_W-1:0] gain_o
);

  localparam int unsigned S_W = 37;
  localparam int unsigned Q_W = 35;
  localparam int unsigned STEP_W = 18;

  typedef struct packed {
    logic [3:0] tone_log2;
    logic [3:0] tone_blocks;
    logic [3:0] iq_log2;
    logic [3:0] iq_blocks;
    logic [2:0] iq_shift;
    logic [7:0] tone_min;
    logic [7:0] alias_skew;
  } vn_run_cfg_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic vn_run_cfg_t run_cfg(vn_blk_cfg_t blk);
    vn_run_cfg_t cfg;
    cfg.tone_log2   = blk.cal_tone_log2;
    cfg.tone_blocks = blk.cal_tone_blocks;
    cfg.iq_log2     = blk.cal_iq_log2;
    cfg.iq_blocks   = blk.cal_iq_blocks;
    cfg.iq_shift    = blk.cal_iq_shift;
    cfg.tone_min    = blk.cal_tone_min;
    cfg.alias_skew  = blk.cal_alias_skew;
    return cfg;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // record start and initializing commit, which enter stage 0 when their settings enable it
  logic        rs_data;
  logic        bf_data;
  logic        init;
  logic        enter;
  vn_blk_cfg_t entry_blk;
  vn_run_cfg_t cfg_q;
  vn_run_cfg_t cfg;

  assign rs_data   = rs_valid_i && !rs_vec_i.side.flush;
  assign bf_data   = bf_valid_i && !mimo_vec_i.side.flush;
  assign init      = rs_valid_i && (rs_vec_i.side.sor || (rs_vec_i.side.commit && blk_pend_i.coef_load));
  assign entry_blk = rs_vec_i.side.commit ? blk_pend_i : blk_act_i;
  assign enter     = init && entry_blk.adapt_mode == ADAPT_AUTO && entry_blk.cal_enable;
  assign cfg       = enter ? run_cfg(entry_blk) : cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cfg_q <= '0;
    else if (clear_i) cfg_q <= '0;
    else if (init) cfg_q <= cfg;
  end

  // handover vector of the timing loop, from the settings of the record's first vector
  logic [VIDX_W-1:0] handover_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) handover_q <= '0;
    else if (clear_i) handover_q <= '0;
    else if (rs_valid_i && rs_vec_i.side.sor) handover_q <= adapt_handover(entry_blk);
  end

  // Record starts and initializing commits are counted as the sequencer counts them, but earlier.
  // A restart decided for an update of an older count belongs to a run that this unit has
  // already left, and the sequencer drops it, so it is dropped here too. A soft reset sets the
  // count to 0 in both, because it can drop an initializing vector that this unit has counted
  // before the sequencer sees it.
  logic [GEN_W-1:0] gen_q;
  logic             live;
  logic             alias_live;
  logic             restart_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) gen_q <= '0;
    else if (clear_i) gen_q <= '0;
    else if (init) gen_q <= gen_q + 1'b1;
  end

  assign live         = alias_gen_i == gen_q && !init;
  assign alias_live   = alias_valid_i && live;
  assign restart_live = restart_valid_i && live;

  // a new entry clears the stored results one clock late, so that a restart load taken with the
  // entry vector still reads the image of the run it belongs to
  logic reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_q <= 1'b0;
    else reset_q <= init && !clear_i;
  end

  // tone run and its sums
  logic                                    run_end;
  logic                                    sums_valid;
  logic signed [NUM_POL-1:0][1:0][S_W-1:0] tone_sums;
  logic        [NUM_POL-1:0][Q_W-1:0]      power_sums;

  vn_adapt_cal_tone #(
      .S_W(S_W),
      .Q_W(Q_W)
  ) u_tone (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .enter_i      (enter),
      .init_i       (init),
      .tone_log2_i  (cfg.tone_log2),
      .tone_blocks_i(cfg.tone_blocks),
      .data_i       (rs_data),
      .vec_i        (rs_vec_i),
      .tones_i      (tones_i),
      .run_end_o    (run_end),
      .done_o       (sums_valid),
      .s_o          (tone_sums),
      .q_o          (power_sums)
  );

  // skew read
  logic                           read;
  logic signed [NUM_POL-1:0][15:0] read_phi;
  logic        [NUM_POL-1:0]       read_weak;
  logic        [NUM_POL-1:0]       read_cand;
  logic        [NUM_POL-1:0][16:0] read_mag;

  vn_adapt_cal_skew #(
      .S_W(S_W),
      .Q_W(Q_W)
  ) u_skew (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .init_i      (init),
      .valid_i     (sums_valid),
      .s_i         (tone_sums),
      .q_i         (power_sums),
      .tone_min_i  (cfg_q.tone_min),
      .alias_skew_i(cfg_q.alias_skew),
      .valid_o     (read),
      .phi_o       (read_phi),
      .weak_o      (read_weak),
      .cand_o      (read_cand),
      .phi_mag_o   (read_mag)
  );

  // load and imbalance schedule
  logic iq_valid;
  logic iq_first;
  logic iq_last;
  logic iq_result;
  logic reading;
  logic load_skew;
  logic nudge_valid;

  vn_adapt_cal_sched u_sched (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .init_i       (init),
      .handover_i   (handover_q),
      .skip_iq_i    (cfg.iq_blocks == '0),
      .iq_log2_i    (cfg_q.iq_log2),
      .iq_blocks_i  (cfg_q.iq_blocks),
      .rs_valid_i   (rs_valid_i),
      .rs_idx_i     (rs_idx_i),
      .run_end_i    (run_end),
      .bf_data_i    (bf_data),
      .bf_idx_i     (bf_idx_i),
      .alias_i      (alias_live),
      .alias_vidx_i (alias_vidx_i),
      .read_i       (read),
      .nudge_valid_i(nudge_valid),
      .load_valid_o (load_valid_o),
      .load_skew_o  (load_skew),
      .iq_valid_o   (iq_valid),
      .iq_first_o   (iq_first),
      .iq_last_o    (iq_last),
      .iq_result_o  (iq_result),
      .reading_o    (reading),
      .end_valid_o  (end_valid_o),
      .end_vidx_o   (end_vidx_o)
  );

  // imbalance moments of the first stage's output
  logic        [NUM_POL-1:0]             nudge_ok;
  logic signed [NUM_POL-1:0][STEP_W-1:0] nudge_cross;
  logic signed [NUM_POL-1:0][STEP_W-1:0] nudge_gain;

  vn_adapt_cal_iq #(
      .STEP_W(STEP_W)
  ) u_iq (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .valid_i(iq_valid),
      .first_i(iq_first),
      .last_i (iq_last),
      .vec_i  (mimo_vec_i),
      .shift_i(cfg_q.iq_shift),
      .valid_o(nudge_valid),
      .ok_o   (nudge_ok),
      .cross_o(nudge_cross),
      .gain_o (nudge_gain)
  );

  // stored results and the alias index
  logic signed [NUM_POL-1:0][      15:0] stored_phi;
  logic        [NUM_POL-1:0]             stored_weak;
  logic        [NUM_POL-1:0]             stored_cand;
  logic        [        1:0]             alias_index;
  logic        [        1:0]             alias_next;
  logic        [NUM_POL-1:0]             stored_flip;
  logic        [NUM_POL-1:0]             flip_next;
  logic signed [NUM_POL-1:0][COEF_W-1:0] stored_cross;
  logic signed [NUM_POL-1:0][COEF_W-1:0] stored_gain;

  vn_adapt_cal_store #(
      .STEP_W(STEP_W)
  ) u_store (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .reset_i      (reset_q),
      .read_i       (read),
      .phi_i        (read_phi),
      .weak_i       (read_weak),
      .cand_i       (read_cand),
      .phi_mag_i    (read_mag),
      .alias_i      (alias_live),
      .nudge_i      (nudge_valid && iq_result),
      .nudge_ok_i   (nudge_ok),
      .nudge_cross_i(nudge_cross),
      .nudge_gain_i (nudge_gain),
      .phi_o        (stored_phi),
      .weak_o       (stored_weak),
      .cand_o       (stored_cand),
      .count_o      (alias_count_o),
      .alias_o      (alias_index),
      .alias_next_o (alias_next),
      .flip_o       (stored_flip),
      .flip_next_o  (flip_next),
      .cross_o      (stored_cross),
      .gain_o       (stored_gain)
  );

  assign rerun_o = cfg_q.iq_blocks != '0;

  // image of the first stage from the stored results
  logic image_busy;

  vn_adapt_cal_image u_image (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .reset_i(reset_q),
      .stop_i (init),
      .rows_i (read || alias_live),
      .nudge_i(nudge_valid),
      .phi_i  (stored_phi),
      .flip_i (stored_flip),
      .cross_i(stored_cross),
      .gain_i (stored_gain),
      .busy_o (image_busy),
      .image_o(image_o)
  );

  // host view
  vn_adapt_cal_view u_view (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .init_i        (init),
      .reset_i       (reset_q),
      .load_valid_i  (load_valid_o),
      .load_skew_i   (load_skew),
      .restart_load_i(restart_load_i),
      .weak_i        (stored_weak),
      .cand_i        (stored_cand),
      .phi_i         (stored_phi),
      .cross_i       (stored_cross),
      .gain_i        (stored_gain),
      .alias_i       (alias_index),
      .alias_next_i  (alias_next),
      .flip_i        (stored_flip),
      .flip_next_i   (flip_next),
      .restart_i     (restart_live),
      .advance_i     (alias_live),
      .state_i       (state_i),
      .done_o        (done_o),
      .weak_o        (weak_o),
      .cand_o        (cand_o),
      .flip_o        (flip_o),
      .alias_o       (alias_o),
      .state_o       (state_o),
      .skew_o        (skew_o),
      .cross_o       (cross_o),
      .gain_o        (gain_o)
  );

  // Margins of the end of stage 0: an entry's end leaves no sooner than the shortest tone run of
  // 64 vectors after the entry, which the sequencer needs to take the entry first, and every end
  // leaves with its load vector at least 24 vectors ahead of the mimo input.
`ifndef SYNTHESIS
  localparam int unsigned END_AFTER_ENTRY = 64;
  localparam int unsigned LOAD_AHEAD = 24;

  logic [         6:0] since_entry_q;
  logic                entry_run_q;
  logic [VIDX_W-1:0]   rs_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_entry_q <= '0;
      entry_run_q   <= 1'b0;
      rs_last_q     <= '0;
    end else begin
      if (init) since_entry_q <= 7'd1;
      else if (since_entry_q != '1) since_entry_q <= since_entry_q + 1'b1;
      if (clear_i) entry_run_q <= 1'b0;
      else if (init) entry_run_q <= enter;
      else if (alias_live) entry_run_q <= 1'b0;
      if (rs_valid_i) rs_last_q <= rs_idx_i;
    end
  end

  `VN_ASSERT(cal_end_after_entry,
             end_valid_o && entry_run_q |-> since_entry_q >= 7'(END_AFTER_ENTRY))
  `VN_ASSERT(cal_end_ahead,
             end_valid_o |-> $signed(end_vidx_o + 1'b1 - rs_last_q) >= $signed(VIDX_W'(LOAD_AHEAD)))
`endif

  `VN_ASSERT(cal_image_ready, load_valid_o |-> !reading && !iq_result && !image_busy)
  `VN_ASSERT(cal_restart_load_idle, restart_load_i |-> !image_busy)
  `VN_ASSERT(cal_alias_on_restart, alias_valid_i |-> restart_valid_i)
  `VN_COVER(cal_skew_load_c, load_valid_o && load_skew)
  `VN_COVER(cal_iq_load_c, load_valid_o && !load_skew)
  `VN_COVER(cal_alias_c, alias_live)

endmodule
