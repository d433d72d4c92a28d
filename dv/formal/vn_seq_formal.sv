`include "vn_assert.svh"

module vn_seq_formal
  import vn_eq_pkg::*;
  import vn_eq_regs_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the checks
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic        push_i,
    input vn_desc_t    push_desc_i,
    input vn_rec_cfg_t push_cfg_i,
    input logic        commit_i,
    input vn_blk_cfg_t blk_shadow_i,
    input logic        srst_i,
    input logic        halt_i,

    input logic              src_rd_err_i,
    input logic              src_len_err_i,
    input logic              src_idle_i,
    input logic              snk_wr_err_i,
    input logic              snk_done_i,
    input logic              snk_idle_i,
    input logic              commit_launch_i,
    input logic [VIDX_W-1:0] commit_vidx_i,
    input logic              commit_exit_i
);

  // verilator lint_off UNUSEDSIGNAL
  // only the commit and soft reset outputs are checked
  logic                                         rec_start;
  vn_desc_t                                     rec_desc;
  vn_rec_cfg_t                                  rec_cfg;
  vn_blk_cfg_t                                  blk_pend;
  vn_blk_cfg_t                                  blk_act;
  logic                                         src_stop;
  logic                                         abort;
  logic                                         clear;
  logic                                         commit_req;
  logic        [                     INT_W-1:0] event_flags;
  logic                                         running;
  logic                                         srst_busy;
  logic                                         commit_busy;
  logic                                         commit_launched;
  logic        [$clog2(DESC_QUEUE_DEPTH+1)-1:0] queue_count;
  logic                                         queue_full;
  logic                                         queue_empty;
  logic                                         commit_direct;
  logic        [              COMMIT_REJ_W-1:0] commit_rej;
  logic        [                    VIDX_W-1:0] commit_vidx;
  logic        [                           2:0] rec_status;
  logic        [                          31:0] rec_count;
  logic        [                PUSH_REJ_W-1:0] push_rej;
  logic                                         coef_lock;
  // verilator lint_on UNUSEDSIGNAL

  vn_seq u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .push_i           (push_i),
      .push_desc_i      (push_desc_i),
      .push_cfg_i       (push_cfg_i),
      .commit_i         (commit_i),
      .blk_shadow_i     (blk_shadow_i),
      .srst_i           (srst_i),
      .halt_i           (halt_i),
      .rec_start_o      (rec_start),
      .rec_desc_o       (rec_desc),
      .rec_cfg_o        (rec_cfg),
      .blk_pend_o       (blk_pend),
      .blk_act_o        (blk_act),
      .src_stop_o       (src_stop),
      .abort_o          (abort),
      .clear_o          (clear),
      .src_rd_err_i     (src_rd_err_i),
      .src_len_err_i    (src_len_err_i),
      .src_idle_i       (src_idle_i),
      .snk_wr_err_i     (snk_wr_err_i),
      .snk_done_i       (snk_done_i),
      .snk_idle_i       (snk_idle_i),
      .commit_req_o     (commit_req),
      .commit_launch_i  (commit_launch_i),
      .commit_vidx_i    (commit_vidx_i),
      .commit_exit_i    (commit_exit_i),
      .event_o          (event_flags),
      .running_o        (running),
      .srst_busy_o      (srst_busy),
      .commit_busy_o    (commit_busy),
      .commit_launched_o(commit_launched),
      .queue_count_o    (queue_count),
      .queue_full_o     (queue_full),
      .queue_empty_o    (queue_empty),
      .commit_direct_o  (commit_direct),
      .commit_rej_o     (commit_rej),
      .commit_vidx_o    (commit_vidx),
      .rec_status_o     (rec_status),
      .rec_count_o      (rec_count),
      .push_rej_o       (push_rej),
      .coef_lock_o      (coef_lock)
  );

  logic commit_done;
  logic commit_reject;

  assign commit_done   = event_flags[INT_COMMIT_DONE];
  assign commit_reject = event_flags[INT_COMMIT_REJECT];

  // marker between the resampler and the last unit
  logic marker_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_q <= 1'b0;
    end else if (clear || commit_exit_i) begin
      marker_q <= 1'b0;
    end else if (commit_launch_i) begin
      marker_q <= 1'b1;
    end
  end

  // consecutive idle clocks under a soft reset
  logic [1:0] idle_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_run_q <= '0;
    end else if (abort && !clear && src_idle_i && snk_idle_i) begin
      idle_run_q <= (idle_run_q == 2'd2) ? 2'd2 : idle_run_q + 2'd1;
    end else begin
      idle_run_q <= '0;
    end
  end

  // previous clock
  logic        past_valid_q;
  vn_blk_cfg_t act_prev_q;
  vn_blk_cfg_t pend_prev_q;
  vn_blk_cfg_t shadow_prev_q;
  logic        busy_prev_q;
  logic        launched_prev_q;
  logic        running_prev_q;
  logic        abort_prev_q;
  logic        clear_prev_q;
  logic        srst_prev_q;
  logic        commit_prev_q;
  logic        reject_prev_q;
  logic        done_prev_q;
  logic        exit_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q    <= 1'b0;
      act_prev_q      <= '0;
      pend_prev_q     <= '0;
      shadow_prev_q   <= '0;
      busy_prev_q     <= 1'b0;
      launched_prev_q <= 1'b0;
      running_prev_q  <= 1'b0;
      abort_prev_q    <= 1'b0;
      clear_prev_q    <= 1'b0;
      srst_prev_q     <= 1'b0;
      commit_prev_q   <= 1'b0;
      reject_prev_q   <= 1'b0;
      done_prev_q     <= 1'b0;
      exit_prev_q     <= 1'b0;
    end else begin
      past_valid_q    <= 1'b1;
      act_prev_q      <= blk_act;
      pend_prev_q     <= blk_pend;
      shadow_prev_q   <= blk_shadow_i;
      busy_prev_q     <= commit_busy;
      launched_prev_q <= commit_launched;
      running_prev_q  <= running;
      abort_prev_q    <= abort;
      clear_prev_q    <= clear;
      srst_prev_q     <= srst_i;
      commit_prev_q   <= commit_i;
      reject_prev_q   <= commit_reject;
      done_prev_q     <= commit_done;
      exit_prev_q     <= commit_exit_i;
    end
  end

  // reachability, read by the cover task and counted by the simulation testbench
  // verilator lint_off UNUSEDSIGNAL
  logic [6:0] covers;
  // verilator lint_on UNUSEDSIGNAL

  assign covers[0] = past_valid_q && done_prev_q && !launched_prev_q && blk_act != act_prev_q;
  assign covers[1] = past_valid_q && done_prev_q && exit_prev_q && blk_act != act_prev_q;
  assign covers[2] = past_valid_q && clear_prev_q && busy_prev_q && launched_prev_q;
  assign covers[3] = past_valid_q && reject_prev_q && done_prev_q && blk_act != act_prev_q;
  assign covers[4] = past_valid_q && reject_prev_q && abort_prev_q;
  assign covers[5] = past_valid_q && commit_launch_i && rec_start;
  assign covers[6] = past_valid_q && commit_exit_i && abort && commit_busy;

  // environment
  `VN_ASSUME(env_launch_on_request, commit_launch_i |-> commit_req)
  `VN_ASSUME(env_exit_after_launch, commit_exit_i |-> marker_q)
  `VN_ASSUME(env_done_while_running, snk_done_i |-> running)
  `VN_ASSUME(env_marker_before_done, snk_done_i && marker_q && !abort |-> commit_exit_i)

  // commit
  `VN_ASSERT(seq_act_takes_pend, past_valid_q && blk_act != act_prev_q |-> blk_act == pend_prev_q)
  `VN_ASSERT(seq_act_only_at_done, past_valid_q && blk_act != act_prev_q |-> done_prev_q)
  `VN_ASSERT(seq_done_loads_act, past_valid_q && done_prev_q |-> blk_act == pend_prev_q)
  `VN_ASSERT(
      seq_pend_only_at_accept,
      past_valid_q && blk_pend != pend_prev_q |-> commit_prev_q && !reject_prev_q && blk_pend == shadow_prev_q)
  `VN_ASSERT(seq_pend_stable_busy,
             past_valid_q && busy_prev_q && commit_busy |-> blk_pend == pend_prev_q)
  `VN_ASSERT(seq_reject_busy_srst,
             past_valid_q && commit_prev_q && (busy_prev_q || abort_prev_q) |-> reject_prev_q)
  `VN_ASSERT(
      seq_reject_keeps_sets,
      past_valid_q && reject_prev_q |-> blk_pend == pend_prev_q && (blk_act == act_prev_q || done_prev_q))
  `VN_ASSERT(seq_abort_keeps_act, past_valid_q && clear_prev_q |-> blk_act == act_prev_q)
  `VN_ASSERT(seq_req_owner, commit_req |-> commit_busy && running && !commit_launched)
  `VN_ASSERT(seq_no_start_busy, past_valid_q && rec_start |-> !busy_prev_q && !running_prev_q)

  // progress
  `VN_ASSERT(seq_busy_ends_at_exit, past_valid_q && busy_prev_q && exit_prev_q |-> !commit_busy)
  `VN_ASSERT(seq_busy_ends_at_clear, past_valid_q && clear_prev_q |-> !commit_busy)
  `VN_ASSERT(
      seq_busy_ends_direct,
      past_valid_q && busy_prev_q && !launched_prev_q && !running_prev_q && !clear_prev_q |-> !commit_busy && blk_act == pend_prev_q)
  `VN_ASSERT(seq_abort_follows_srst, past_valid_q && srst_prev_q && !abort_prev_q |-> abort)
  `VN_ASSERT(seq_one_marker, marker_q == commit_launched && (!marker_q || commit_busy))
  `VN_ASSERT(seq_clear_after_idle, idle_run_q == 2'd2 |-> clear)
  `VN_ASSERT(seq_clear_needs_idle, clear |-> idle_run_q == 2'd2)

`ifdef FORMAL
  vn_formal_start u_start (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .watch_i(1'b0)
  );

  always_comb begin
    if (rst_ni) begin
      assume (!commit_launch_i || commit_req);
      assume (!commit_exit_i || marker_q);
      assume (!snk_done_i || running);
      assume (!(snk_done_i && marker_q && !abort) || commit_exit_i);
    end
  end

  always_comb begin
    if (rst_ni && past_valid_q) begin
      seq_act_takes_pend_f : assert (blk_act == act_prev_q || blk_act == pend_prev_q);
      seq_act_only_at_done_f : assert (blk_act == act_prev_q || done_prev_q);
      seq_done_loads_act_f : assert (!done_prev_q || blk_act == pend_prev_q);
      seq_pend_only_at_accept_f :
      assert (blk_pend == pend_prev_q ||
              (commit_prev_q && !reject_prev_q && blk_pend == shadow_prev_q));
      seq_pend_stable_busy_f : assert (!(busy_prev_q && commit_busy) || blk_pend == pend_prev_q);
      seq_reject_busy_srst_f :
      assert (!(commit_prev_q && (busy_prev_q || abort_prev_q)) || reject_prev_q);
      seq_reject_keeps_sets_f :
      assert (!reject_prev_q || (blk_pend == pend_prev_q && (blk_act == act_prev_q || done_prev_q)));
      seq_abort_keeps_act_f : assert (!clear_prev_q || blk_act == act_prev_q);
      seq_no_start_busy_f : assert (!rec_start || (!busy_prev_q && !running_prev_q));
      seq_busy_ends_at_exit_f : assert (!(busy_prev_q && exit_prev_q) || !commit_busy);
      seq_busy_ends_at_clear_f : assert (!clear_prev_q || !commit_busy);
      seq_busy_ends_direct_f :
      assert (!(busy_prev_q && !launched_prev_q && !running_prev_q && !clear_prev_q) ||
              (!commit_busy && blk_act == pend_prev_q));
      seq_abort_follows_srst_f : assert (!(srst_prev_q && !abort_prev_q) || abort);
    end
    if (rst_ni) begin
      seq_one_marker_f : assert (marker_q == commit_launched && (!marker_q || commit_busy));
      seq_req_owner_f : assert (!commit_req || (commit_busy && running && !commit_launched));
      seq_clear_after_idle_f : assert (idle_run_q != 2'd2 || clear);
      seq_clear_needs_idle_f : assert (!clear || idle_run_q == 2'd2);
    end
  end

  // reachability
  always_comb begin
    if (rst_ni && past_valid_q) begin
      cover_direct : cover (covers[0]);
      cover_marker : cover (covers[1]);
      cover_abort : cover (covers[2]);
      cover_reject_at_done : cover (covers[3]);
      cover_reject_srst : cover (covers[4]);
      cover_launch_first : cover (covers[5]);
      cover_exit_in_abort : cover (covers[6]);
    end
  end
`endif

endmodule
