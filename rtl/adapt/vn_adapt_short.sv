`include "vn_assert.svh"

module vn_adapt_short
  import vn_eq_pkg::*;
  import vn_adapt_pkg::*;
(
    input logic        clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input logic        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic        clear_i,
    input vn_mod_e     modulation_i,
    input vn_blk_cfg_t blk_act_i,
    input vn_blk_cfg_t blk_pend_i,

    // butterfly output, and the butterfly input with its record index
    input vn_vec_ceq_t                  bfly_vec_i,
    input vn_vec_mimo_t                 mimo_vec_i,
    input logic                         bf_valid_i,
    input logic                         bf_sor_i,
    input logic                         bf_commit_i,
    input logic        [  VIDX_W-1:0]   bf_idx_i,
    input logic        [       1:0][DET_W-1:0] det_mag_i,

    // controller decisions, as for the sequencer after the phase search
    input logic                 ctl_valid_i,
    input vn_acq_event_t        ctl_i,
    input logic          [15:0] ctl_guard_i,
    input logic          [15:0] blind_i,
    input logic                 ctl_cal_i,
    input logic          [ 2:0] ctl_attempt_i,
    input logic                 cal_end_valid_i,
    input logic    [VIDX_W-1:0] cal_end_vidx_i,

    input vn_bfly_acc_t bfly_coef_i,

    output logic                   inc_valid_o,
    output vn_bfly_acc_t           inc_o,
    // the tap mask of the landing update, a copy for each filter: the tap keeps its increment
    output logic [BFLY_FILTERS-1:0][BFLY_TAPS_MAX-1:0] keep_o,
    output logic         wr_valid_o,
    output vn_bfly_acc_t wr_o
);

  localparam int unsigned CHUNKS = 8;
  localparam int unsigned CHUNK_W = $clog2(CHUNKS);
  localparam int unsigned HIST_DEPTH = 64;
  // An error waits for butterfly input vector v + D - LEAD, so at most D - LEAD errors and the
  // error pipeline are in the queue, and 32 entries stay below the size that needs a RAM macro.
  localparam int unsigned FIFO_DEPTH = 32;
  localparam int unsigned PTR_W = $clog2(FIFO_DEPTH);
  // The error of vector v is processed when butterfly input vector v + D - LEAD arrives, so
  // that its update is complete with butterfly input vector m + D + 2 whatever the vector rate.
  localparam int unsigned LEAD = 12;
  localparam int unsigned ERR_LATENCY = 7;
  localparam int unsigned ENTRIES = 2;
  localparam int unsigned BFLY_LEAD = 2;

  // index of the vectors leaving the butterfly
  logic              bo_data;
  logic [VIDX_W-1:0] bo_idx;
  logic [VIDX_W-1:0] bo_next_q;
  logic              bo_contrib;

  assign bo_data    = bfly_vec_i.valid && !bfly_vec_i.side.leadin && !bfly_vec_i.side.flush;
  assign bo_idx     = bfly_vec_i.side.sor ? '0 : bo_next_q;
  assign bo_contrib = !(bfly_vec_i.side.eor &&
                        NVALID_W'({bo_idx[1:0], 1'b0}) >= bfly_vec_i.side.nvalid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) bo_next_q <= '0;
    else if (clear_i) bo_next_q <= '0;
    else if (bo_data) bo_next_q <= bo_idx + 1'b1;
  end

  // the same sequencer as after the phase search, run at the butterfly output
  logic           seq_valid;
  vn_adapt_mode_e seq_mode;
  vn_adapt_dec_t  seq_dec;

  // verilator lint_off UNUSEDSIGNAL
  logic                        seq_aid;
  logic                        seq_fire;
  logic                        seq_upd_valid;
  vn_adapt_upd_t               seq_upd;
  logic                        seq_init;
  logic                        seq_init_sor;
  logic                        seq_cal_end;
  logic           [ GEN_W-1:0] seq_gen;
  vn_adapt_mode_e              stat_mode;
  vn_acq_stage_e               stat_stage;
  logic           [       2:0] stat_attempt;
  logic           [VIDX_W-1:0] stat_stage_vidx;
  logic                        stat_guard;
  logic                        stat_singular;
  logic           [      31:0] stat_updates;
  logic           [ DET_W-1:0] stat_det;
  // verilator lint_on UNUSEDSIGNAL

  vn_adapt_seq u_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_i),
      .blk_act_i        (blk_act_i),
      .blk_pend_i       (blk_pend_i),
      .vec_valid_i      (bo_data && !clear_i),
      .vec_sor_i        (bfly_vec_i.side.sor),
      .vec_commit_i     (bfly_vec_i.side.commit),
      .vec_idx_i        (bo_idx),
      .det_mag_i        (det_mag_i),
      .ctl_valid_i      (ctl_valid_i),
      .ctl_i            (ctl_i),
      .ctl_guard_i      (ctl_guard_i),
      .blind_i          (blind_i),
      .ctl_cal_i        (ctl_cal_i),
      .ctl_attempt_i    (ctl_attempt_i),
      .cal_end_valid_i  (cal_end_valid_i),
      .cal_end_vidx_i   (cal_end_vidx_i),
      .valid_o          (seq_valid),
      .mode_o           (seq_mode),
      .aid_o            (seq_aid),
      .dec_o            (seq_dec),
      .fire_o           (seq_fire),
      .upd_valid_o      (seq_upd_valid),
      .upd_o            (seq_upd),
      .init_o           (seq_init),
      .init_sor_o       (seq_init_sor),
      .cal_end_o        (seq_cal_end),
      .gen_o            (seq_gen),
      .stat_mode_o      (stat_mode),
      .stat_stage_o     (stat_stage),
      .stat_attempt_o   (stat_attempt),
      .stat_stage_vidx_o(stat_stage_vidx),
      .stat_guard_o     (stat_guard),
      .stat_singular_o  (stat_singular),
      .stat_updates_o   (stat_updates),
      .stat_det_o       (stat_det)
  );

  // blind error
  logic                   err_valid;
  logic     [VIDX_W-1:0]  err_vidx;
  vn_cerr_t [NUM_POL-1:0] err;

  vn_adapt_short_err u_err (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .modulation_i (modulation_i),
      .bfly_vec_i   (bfly_vec_i),
      .vec_valid_i  (bo_data && !clear_i),
      .vec_idx_i    (bo_idx),
      .vec_contrib_i(bo_contrib),
      .mode_i       (seq_mode),
      .err_valid_o  (err_valid),
      .err_vidx_o   (err_vidx),
      .err_o        (err)
  );

  // decisions and the record's first vector travel with the error
  vn_adapt_dec_t [ERR_LATENCY-2:0] dec_q;
  logic          [ERR_LATENCY-1:0] first_q;

  always_ff @(posedge clk_i) begin
    dec_q[0] <= seq_dec;
    for (int d = 1; d < ERR_LATENCY - 1; d++) dec_q[d] <= dec_q[d-1];
    first_q <= {first_q[ERR_LATENCY-2:0], bfly_vec_i.side.sor};
  end

  // errors wait for their butterfly input vector
  typedef struct packed {
    logic [VIDX_W-1:0]      vidx;
    logic                   first;
    logic                   short_loop;
    logic                   discard;
    logic                   upd;
    logic                   empty;
    logic                   guarded;
    logic [DELAY_W-1:0]     delay;
    logic [SHIFT_W-1:0]     shift;
    logic [BFLY_TAPS_W-1:0] taps;
    vn_cerr_t [NUM_POL-1:0] err;
  } vn_entry_t;

  vn_entry_t                            push_entry;
  vn_entry_t                            head;
  logic                                 fifo_full;
  logic                                 fifo_empty;
  logic      [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;
  logic                                 flush;
  logic                                 due;
  logic                                 push;
  logic                                 pop;

  // only the fields of the blind butterfly update are kept
  // verilator lint_off UNUSEDSIGNAL
  vn_adapt_dec_t dec;
  // verilator lint_on UNUSEDSIGNAL

  assign dec = dec_q[ERR_LATENCY-2];

  always_comb begin
    push_entry = '{
        vidx: err_vidx,
        first: first_q[ERR_LATENCY-1],
        short_loop: dec.short_loop,
        discard: dec.discard,
        upd: dec.upd,
        empty: dec.empty,
        guarded: dec.guarded,
        delay: dec.delay,
        shift: dec.bfly_shift,
        taps: dec.acq_bfly_taps,
        err: err
    };
  end

  // The head's due index and loop flag are registered copies, formed one clock ahead with the
  // history read, so that pop starts from flops.
  logic [VIDX_W-1:0] due_idx_q;
  logic              head_short_q;

  assign flush = bf_valid_i && bf_sor_i;
  assign due   = bf_valid_i && !bf_sor_i && bf_idx_i >= due_idx_q;

  // vectors outside the short loop only pass their interval ends on
  assign pop = !fifo_empty && !flush && (!head_short_q || due);

  // The queue shows the entry behind the head as well, for the head of the next clock.
  vn_entry_t                            queue_q    [FIFO_DEPTH];
  logic      [               PTR_W-1:0] wr_ptr_q;
  logic      [               PTR_W-1:0] rd_ptr_q;
  logic      [               PTR_W-1:0] behind_ptr;
  logic      [$clog2(FIFO_DEPTH+1)-1:0] count_q;

  assign push       = err_valid && !fifo_full;
  assign head       = queue_q[rd_ptr_q];
  assign behind_ptr = rd_ptr_q + 1'b1;
  assign fifo_count = count_q;
  assign fifo_empty = count_q == '0;
  assign fifo_full  = count_q == ($clog2(FIFO_DEPTH + 1))'(FIFO_DEPTH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (clear_i || flush) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (pop) rd_ptr_q <= rd_ptr_q + 1'b1;
      if (push && !pop) count_q <= count_q + 1'b1;
      else if (pop && !push) count_q <= count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) queue_q[wr_ptr_q] <= push_entry;
  end

  if (FIFO_DEPTH != 2 ** PTR_W) begin : g_depth_check
    $error("vn_adapt_short: the queue pointers wrap only at a power of two");
  end

  // head of the next clock, if the present head stays (0) or leaves (1)
  logic                            two_queued;
  logic          [1:0]             next_valid;
  vn_hist_read_t [1:0]             read_next;
  logic          [1:0][VIDX_W-1:0] due_next;
  // verilator lint_off UNUSEDSIGNAL
  // only the fields of the read and of the due index are taken
  vn_entry_t     [1:0]             next_entry;
  // verilator lint_on UNUSEDSIGNAL

  assign two_queued    = fifo_count > ($clog2(FIFO_DEPTH + 1))'(1);
  assign next_entry[0] = fifo_empty ? push_entry : head;
  assign next_entry[1] = two_queued ? queue_q[behind_ptr] : push_entry;
  assign next_valid[0] = !clear_i && !flush && (!fifo_empty || push);
  assign next_valid[1] = !clear_i && !flush && (two_queued || push);

  for (genvar k = 0; k < 2; k++) begin : g_next
    assign read_next[k] = '{
            re: next_valid[k],
            first: next_entry[k].first,
            vidx: next_entry[k].vidx
        };
    assign due_next[k] = next_entry[k].vidx + VIDX_W'(next_entry[k].delay) - VIDX_W'(LEAD);
  end

  always_ff @(posedge clk_i) begin
    due_idx_q    <= due_next[pop];
    head_short_q <= next_entry[pop].short_loop;
  end

  // gradient engine of the butterfly
  logic                   valid1_q;
  logic                   first1_q;
  logic                   end1_q;
  logic                   upd1_q;
  vn_cerr_t [NUM_POL-1:0] err1_q;
  logic     [2:0][SHIFT_W-1:0] shift_q;
  logic                   upd;
  logic                   held;
  logic                   scan_q;
  vn_bfly_acc_t           sums;

  assign upd = head.short_loop && head.upd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
      first1_q <= 1'b0;
      end1_q   <= 1'b0;
      upd1_q   <= 1'b0;
    end else if (clear_i) begin
      valid1_q <= 1'b0;
      first1_q <= 1'b0;
      end1_q   <= 1'b0;
      upd1_q   <= 1'b0;
    end else begin
      valid1_q <= pop;
      first1_q <= pop && head.first;
      end1_q   <= pop && head.discard;
      upd1_q   <= pop && head.discard && upd;
    end
  end

  // The step shift reaches the scaler with the hold, because the previous update can still be
  // scanning when the next interval ends.
  always_ff @(posedge clk_i) begin
    err1_q  <= head.short_loop ? head.err : '0;
    shift_q <= {shift_q[1:0], head.shift};
  end

  vn_adapt_grad_bfly #(
      .CHUNKS(CHUNKS),
      .DEPTH (HIST_DEPTH)
  ) u_bfly (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .vec_i       (mimo_vec_i),
      .read_i      (pop),
      .read_vidx_i (head.vidx),
      .read_first_i(head.first),
      .read_next_i (read_next),
      .valid_i     (valid1_q),
      .first_i     (first1_q),
      .end_i       (end1_q),
      .upd_i       (upd1_q),
      .err_i       (err1_q),
      .step_load_i (held),
      .step_i      (shift_q[2]),
      .scan_i      (scan_q),
      .held_o      (held),
      .inc_o       (sums)
  );

  // Chunk scan from each hold, then the strobe after the last chunk lands. A hold can come with
  // the last chunk of the previous scan, which has then already left the hold register.
  logic [CHUNK_W-1:0] chunk_q;
  logic               last_q;
  logic               done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q  <= 1'b0;
      chunk_q <= '0;
      last_q  <= 1'b0;
      done_q  <= 1'b0;
    end else if (clear_i) begin
      scan_q  <= 1'b0;
      chunk_q <= '0;
      last_q  <= 1'b0;
      done_q  <= 1'b0;
    end else begin
      if (held) begin
        scan_q  <= 1'b1;
        chunk_q <= '0;
      end else if (scan_q) begin
        scan_q  <= chunk_q != CHUNK_W'(CHUNKS - 1);
        chunk_q <= chunk_q + 1'b1;
      end
      last_q <= scan_q && chunk_q == CHUNK_W'(CHUNKS - 1);
      done_q <= last_q;
    end
  end

  // updates in flight, oldest first, from their last error to the butterfly
  typedef struct packed {
    logic [VIDX_W-1:0]      target;
    logic [VIDX_W-1:0]      mirror_target;
    logic                   ok;
    logic                   guarded;
    logic                   mirror;
    logic                   captured;
    logic                   filled;
    logic [BFLY_TAPS_W-1:0] taps;
  } vn_slot_t;

  logic         [ENTRIES-1:0] slot_valid_q;
  vn_slot_t     [ENTRIES-1:0] slot_q;
  vn_bfly_acc_t [ENTRIES-1:0] data_q;

  // latest initializing commit seen by the butterfly, as in the schedule of the long loop
  logic              commit_q;
  logic              commit_auto_q;
  logic [VIDX_W-1:0] commit_idx_q;
  logic              commit_auto;
  logic              init;
  logic              seen_auto;
  logic [VIDX_W-1:0] seen_idx;
  logic              void_upd;

  assign commit_auto = blk_pend_i.adapt_mode == ADAPT_AUTO;
  assign init        = bf_valid_i && !bf_sor_i && bf_commit_i && blk_pend_i.coef_load;

  // a commit in the clock that opens the slot voids it as well, before the registers take it
  assign seen_auto   = init ? commit_auto : commit_q && commit_auto_q;
  assign seen_idx    = init ? bf_idx_i : commit_idx_q;
  assign void_upd    = seen_auto && head.vidx < seen_idx;

  // An update that lands on the output vector just before the commit is taken one input vector
  // after it, and the commit leaves that one alone.
  logic                     open;
  vn_slot_t                 opened;
  logic                     land;
  logic [ENTRIES-1:0]       mirror_hit;
  logic [              1:0] fill;

  assign open = pop && head.discard && upd;
  assign land = slot_valid_q[0] && bf_valid_i && !bf_sor_i && bf_idx_i == slot_q[0].target;

  always_comb begin
    opened = '{
        target: head.vidx + VIDX_W'(head.delay) + VIDX_W'(BFLY_LEAD),
        mirror_target: head.vidx + VIDX_W'(head.delay) - VIDX_W'(GUARD_LAG) + VIDX_W'(BFLY_LEAD),
        ok: !head.empty && !void_upd,
        guarded: head.guarded,
        mirror: head.guarded && !head.empty && !void_upd,
        captured: 1'b0,
        filled: 1'b0,
        taps: head.taps
    };
    for (int e = 0; e < ENTRIES; e++) begin
      mirror_hit[e] = slot_valid_q[e] && slot_q[e].mirror && bf_valid_i && !bf_sor_i &&
          bf_idx_i == slot_q[e].mirror_target;
    end
    fill = 2'(ENTRIES);
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (slot_valid_q[e] && !slot_q[e].filled) fill = 2'(e);
    end
  end

  // The mask of the first slot, held as the copies of keep_o. The parent's multiplexers spread
  // over its whole width, so each filter has its own, which synthesis keeps apart (keep) and
  // layout places beside that filter's multiplexers.
  (* keep *) logic [BFLY_FILTERS-1:0][BFLY_TAPS_MAX-1:0] keep_q;

  function automatic logic [BFLY_FILTERS-1:0][BFLY_TAPS_MAX-1:0] keep_of(
      logic [BFLY_TAPS_W-1:0] taps);
    for (int f = 0; f < BFLY_FILTERS; f++) begin
      for (int k = 0; k < BFLY_TAPS_MAX; k++) begin
        keep_of[f][k] = adapt_tap_kept(k, BFLY_CENTER, 32'(taps));
      end
    end
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q  <= '0;
      slot_q        <= '0;
      keep_q        <= keep_of('0);
      commit_q      <= 1'b0;
      commit_auto_q <= 1'b0;
      commit_idx_q  <= '0;
    end else if (clear_i || flush) begin
      slot_valid_q  <= '0;
      slot_q        <= '0;
      keep_q        <= keep_of('0);
      commit_q      <= 1'b0;
      commit_auto_q <= 1'b0;
      commit_idx_q  <= '0;
    end else begin
      logic     [ENTRIES-1:0] valid;
      vn_slot_t [ENTRIES-1:0] slot;
      valid = slot_valid_q;
      slot  = slot_q;
      for (int e = 0; e < ENTRIES; e++) begin
        if (mirror_hit[e]) begin
          slot[e].mirror   = 1'b0;
          slot[e].captured = 1'b1;
        end
        if (init && commit_auto && slot[e].target != bf_idx_i + 1'b1) slot[e].ok = 1'b0;
        if (done_q && fill == 2'(e)) slot[e].filled = 1'b1;
      end
      if (land) begin
        valid = {1'b0, valid[ENTRIES-1:1]};
        slot  = {vn_slot_t'(0), slot[ENTRIES-1:1]};
      end
      if (open) begin
        for (int e = ENTRIES - 1; e >= 0; e--) begin
          if (!valid[e] && (e == 0 || valid[e-1])) begin
            valid[e] = 1'b1;
            slot[e]  = opened;
          end
        end
      end
      slot_valid_q <= valid;
      slot_q       <= slot;
      keep_q       <= keep_of(slot[0].taps);
      if (init) begin
        commit_q      <= 1'b1;
        commit_auto_q <= commit_auto;
        commit_idx_q  <= bf_idx_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (done_q && fill == 2'(e)) data_q[e] <= sums;
    end
    if (land) begin
      for (int e = 0; e < ENTRIES - 1; e++) data_q[e] <= data_q[e+1];
      if (done_q && fill == 2'd1) data_q[0] <= sums;
    end
  end

  // unmasked: the parent applies the mask
  assign inc_o  = data_q[0];
  assign keep_o = keep_q;

  assign inc_valid_o = land && slot_q[0].ok;

  // mirror of the x filters, read once coef_o shows the vector
  logic mirror_idle;

  vn_adapt_mirror u_mirror (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .hit_i      (|mirror_hit),
      .bfly_coef_i(bfly_coef_i),
      .wr_o       (wr_o),
      .idle_o     (mirror_idle)
  );

  assign wr_valid_o = land && slot_q[0].ok && slot_q[0].guarded;

  `VN_ASSERT_KNOWN(short_pop_known, pop)
  `VN_ASSERT_KNOWN(short_push_known, {err_valid, flush})
  `VN_ASSERT_KNOWN(short_land_known, land)
  `VN_ASSERT(short_fifo_room, err_valid |-> !fifo_full)
  `VN_ASSERT(short_fifo_bound, fifo_count <= ($clog2(FIFO_DEPTH+1))'(FIFO_DEPTH - 1))
  `VN_ASSERT(short_error_in_time, pop && head.short_loop |-> bf_idx_i == due_idx_q)
  `VN_ASSERT(short_due_ahead,
             !fifo_empty |-> head_short_q == head.short_loop &&
             due_idx_q == head.vidx + VIDX_W'(head.delay) - VIDX_W'(LEAD))
  `VN_ASSERT(short_delay_supported, pop && head.short_loop |-> head.delay == DELAY_W'(ADAPT_D_SHORT))
  `VN_ASSERT(short_slot_room, open |-> !slot_valid_q[ENTRIES-1] || land)
  `VN_ASSERT(short_drain_matched, done_q |-> fill < 2'(ENTRIES))
  `VN_ASSERT(short_seq_aligned, err_valid |-> $past(seq_valid, ERR_LATENCY - 1))
  `VN_ASSERT(short_increments_ready, land |-> slot_q[0].filled)
  `VN_ASSERT(short_keep_copies, keep_q == keep_of(slot_q[0].taps))
  `VN_ASSERT(short_mirror_first, land && slot_q[0].ok && slot_q[0].guarded |->
             !slot_q[0].mirror && mirror_idle)
  `VN_ASSERT(short_write_from_capture, wr_valid_o |-> slot_q[0].captured && mirror_idle)
  `VN_ASSERT(short_hold_after_scan, held |-> !scan_q || chunk_q == CHUNK_W'(CHUNKS - 1))
  `VN_COVER(short_land_c, inc_valid_o)
  `VN_COVER(short_write_c, wr_valid_o)
  `VN_COVER(short_back_to_back_c, held && scan_q)
  `VN_COVER(short_two_in_flight_c, slot_valid_q == '1)

endmodule
