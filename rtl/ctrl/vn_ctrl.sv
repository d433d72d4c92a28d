`include "vn_assert.svh"

module vn_ctrl
  import vn_eq_pkg::*;
  import vn_eq_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // host port
    input  logic                   s_axil_awvalid_i,
    output logic                   s_axil_awready_o,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr_i,
    // verilator lint_off UNUSEDSIGNAL
    // protection bits carry no meaning for this register file
    input  logic [            2:0] s_axil_awprot_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                   s_axil_wvalid_i,
    output logic                   s_axil_wready_o,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata_i,
    input  logic [AXIL_STRB_W-1:0] s_axil_wstrb_i,
    output logic                   s_axil_bvalid_o,
    input  logic                   s_axil_bready_i,
    output logic [            1:0] s_axil_bresp_o,
    input  logic                   s_axil_arvalid_i,
    output logic                   s_axil_arready_o,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr_i,
    // verilator lint_off UNUSEDSIGNAL
    // protection bits carry no meaning for this register file
    input  logic [            2:0] s_axil_arprot_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                   s_axil_rvalid_o,
    input  logic                   s_axil_rready_i,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata_o,
    output logic [            1:0] s_axil_rresp_o,
    output logic                   irq_o,

    // record control
    output logic                             rec_start_o,
    output vn_desc_t                         rec_desc_o,
    output vn_rec_cfg_t                      rec_cfg_o,
    output vn_blk_cfg_t                      blk_pend_o,
    output vn_blk_cfg_t                      blk_act_o,
    output logic          [BLOCK_LOG2_W-1:0] block_log2_o,
    output vn_mimo_coef_t                    mimo_coef_o,
    output vn_bfly_coef_t                    bfly_coef_o,
    output logic                             src_stop_o,
    output logic                             abort_o,
    output logic                             clear_o,
    input  logic                             src_rd_err_i,
    input  logic                             src_len_err_i,
    input  logic                             src_idle_i,
    input  logic                             snk_wr_err_i,
    input  logic                             snk_done_i,
    input  logic                             snk_idle_i,

    // block commit
    output logic              commit_req_o,
    input  logic              commit_launch_i,
    input  logic [VIDX_W-1:0] commit_vidx_i,
    input  logic              commit_exit_i,

    // statistics and adaptation actions
    output logic coef_snap_req_o,
    output logic snap_trigger_o,
    output logic stats_clear_o,

    // readback
    input logic           [NUM_TRIB-1:0][15:0] dc_est_i,
    input logic           [NUM_TRIB-1:0][15:0] gain_est_i,
    input vn_ber_stat_t   [ NUM_POL-1:0]       ber_stat_i,
    input vn_loop_stat_t                       loop_stat_i,
    input vn_adapt_stat_t                      adapt_stat_i,
    input vn_stats_stat_t                      stats_stat_i,
    input logic                                stats_clearing_i,
    input vn_dp_irq_t                          dp_irq_i,

    // readout windows
    output vn_win_req_t win_req_o,
    input  vn_win_rsp_t adapt_win_rsp_i,
    input  vn_win_rsp_t stats_win_rsp_i
);

  localparam int unsigned COUNT_W = $clog2(DESC_QUEUE_DEPTH + 1);

  logic                           wr_valid;
  logic        [ AXIL_ADDR_W-1:0] wr_addr;
  logic        [ AXIL_DATA_W-1:0] wr_data;
  logic        [ AXIL_STRB_W-1:0] wr_strb;
  logic                           wr_err;
  logic                           rd_valid;
  logic        [ AXIL_ADDR_W-1:0] rd_addr;
  logic                           rd_done;
  logic        [ AXIL_DATA_W-1:0] rd_data;
  logic                           rd_err;

  logic                           push;
  vn_desc_t                       push_desc;
  vn_rec_cfg_t                    push_cfg;
  logic                           commit;
  vn_blk_cfg_t                    blk_shadow;
  logic                           srst;
  logic                           halt;

  logic        [       INT_W-1:0] events;
  logic                           running;
  logic                           srst_busy;
  logic                           commit_busy;
  logic                           commit_launched;
  logic        [     COUNT_W-1:0] queue_count;
  logic                           queue_full;
  logic                           queue_empty;
  logic                           commit_direct;
  logic        [COMMIT_REJ_W-1:0] commit_rej;
  logic        [      VIDX_W-1:0] commit_vidx;
  logic        [             2:0] rec_status;
  logic        [            31:0] rec_count;
  logic        [  PUSH_REJ_W-1:0] push_rej;
  logic                           coef_lock;

  vn_axil_slave u_axil (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .wr_valid_o      (wr_valid),
      .wr_addr_o       (wr_addr),
      .wr_data_o       (wr_data),
      .wr_strb_o       (wr_strb),
      .wr_err_i        (wr_err),
      .rd_valid_o      (rd_valid),
      .rd_addr_o       (rd_addr),
      .rd_done_i       (rd_done),
      .rd_data_i       (rd_data),
      .rd_err_i        (rd_err)
  );

  vn_regs u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .wr_valid_i       (wr_valid),
      .wr_addr_i        (wr_addr),
      .wr_data_i        (wr_data),
      .wr_strb_i        (wr_strb),
      .wr_err_o         (wr_err),
      .rd_valid_i       (rd_valid),
      .rd_addr_i        (rd_addr),
      .rd_done_o        (rd_done),
      .rd_data_o        (rd_data),
      .rd_err_o         (rd_err),
      .irq_o            (irq_o),
      .push_o           (push),
      .push_desc_o      (push_desc),
      .push_cfg_o       (push_cfg),
      .commit_o         (commit),
      .blk_shadow_o     (blk_shadow),
      .srst_o           (srst),
      .halt_o           (halt),
      .coef_snap_req_o  (coef_snap_req_o),
      .snap_trigger_o   (snap_trigger_o),
      .stats_clear_o    (stats_clear_o),
      .block_log2_o     (block_log2_o),
      .mimo_coef_o      (mimo_coef_o),
      .bfly_coef_o      (bfly_coef_o),
      .event_i          (events),
      .running_i        (running),
      .srst_busy_i      (srst_busy),
      .commit_busy_i    (commit_busy),
      .commit_launched_i(commit_launched),
      .src_stop_i       (src_stop_o),
      .queue_count_i    (queue_count),
      .queue_full_i     (queue_full),
      .queue_empty_i    (queue_empty),
      .commit_direct_i  (commit_direct),
      .commit_rej_i     (commit_rej),
      .commit_vidx_i    (commit_vidx),
      .rec_status_i     (rec_status),
      .rec_count_i      (rec_count),
      .push_rej_i       (push_rej),
      .coef_lock_i      (coef_lock),
      .blk_pend_i       (blk_pend_o),
      .blk_act_i        (blk_act_o),
      .dc_est_i         (dc_est_i),
      .gain_est_i       (gain_est_i),
      .ber_stat_i       (ber_stat_i),
      .loop_stat_i      (loop_stat_i),
      .adapt_stat_i     (adapt_stat_i),
      .stats_stat_i     (stats_stat_i),
      .stats_clearing_i (stats_clearing_i),
      .dp_irq_i         (dp_irq_i),
      .win_req_o        (win_req_o),
      .adapt_win_rsp_i  (adapt_win_rsp_i),
      .stats_win_rsp_i  (stats_win_rsp_i)
  );

  vn_seq u_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .push_i           (push),
      .push_desc_i      (push_desc),
      .push_cfg_i       (push_cfg),
      .commit_i         (commit),
      .blk_shadow_i     (blk_shadow),
      .srst_i           (srst),
      .halt_i           (halt),
      .rec_start_o      (rec_start_o),
      .rec_desc_o       (rec_desc_o),
      .rec_cfg_o        (rec_cfg_o),
      .blk_pend_o       (blk_pend_o),
      .blk_act_o        (blk_act_o),
      .src_stop_o       (src_stop_o),
      .abort_o          (abort_o),
      .clear_o          (clear_o),
      .src_rd_err_i     (src_rd_err_i),
      .src_len_err_i    (src_len_err_i),
      .src_idle_i       (src_idle_i),
      .snk_wr_err_i     (snk_wr_err_i),
      .snk_done_i       (snk_done_i),
      .snk_idle_i       (snk_idle_i),
      .commit_req_o     (commit_req_o),
      .commit_launch_i  (commit_launch_i),
      .commit_vidx_i    (commit_vidx_i),
      .commit_exit_i    (commit_exit_i),
      .event_o          (events),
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

  // verilator lint_off SYNCASYNCNET
  // disable iff in the assertions samples the asynchronous reset
  `VN_ASSERT_KNOWN(control_outputs_known, {rec_start_o, src_stop_o, abort_o, clear_o, commit_req_o,
                                           irq_o, coef_snap_req_o, snap_trigger_o, stats_clear_o,
                                           win_req_o.valid})
  `VN_ASSERT(blk_pend_stable_while_busy, commit_busy && $past(commit_busy) |-> $stable(blk_pend_o))
  // verilator lint_on SYNCASYNCNET

endmodule
