`include "vn_assert.svh"

module vn_seq
  import vn_eq_pkg::*;
  import vn_eq_regs_pkg::*;
  import vn_regs_fields_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // requests from the register file
    input logic        push_i,
    input vn_desc_t    push_desc_i,
    input vn_rec_cfg_t push_cfg_i,
    input logic        commit_i,
    input vn_blk_cfg_t blk_shadow_i,
    input logic        srst_i,
    input logic        halt_i,

    // record control
    output logic                     rec_start_o,
    output vn_desc_t                 rec_desc_o,
    output vn_rec_cfg_t              rec_cfg_o,
    output vn_blk_cfg_t              blk_pend_o,
    output vn_blk_cfg_t              blk_act_o,
    output logic                     src_stop_o,
    output logic                     abort_o,
    output logic                     clear_o,
    input  logic                     src_rd_err_i,
    input  logic                     src_len_err_i,
    input  logic                     src_idle_i,
    input  logic                     snk_wr_err_i,
    input  logic                     snk_done_i,
    input  logic                     snk_idle_i,
    output logic                     commit_req_o,
    input  logic                     commit_launch_i,
    input  logic        [VIDX_W-1:0] commit_vidx_i,
    input  logic                     commit_exit_i,

    // status to the register file
    output logic [                     INT_W-1:0] event_o,
    output logic                                  running_o,
    output logic                                  srst_busy_o,
    output logic                                  commit_busy_o,
    output logic                                  commit_launched_o,
    output logic [$clog2(DESC_QUEUE_DEPTH+1)-1:0] queue_count_o,
    output logic                                  queue_full_o,
    output logic                                  queue_empty_o,
    output logic                                  commit_direct_o,
    output logic [              COMMIT_REJ_W-1:0] commit_rej_o,
    output logic [                    VIDX_W-1:0] commit_vidx_o,
    output logic [                           2:0] rec_status_o,
    output logic [                          31:0] rec_count_o,
    output logic [                PUSH_REJ_W-1:0] push_rej_o,
    output logic                                  coef_lock_o
);

  typedef enum logic [1:0] {
    SRST_IDLE  = 2'd0,
    SRST_ABORT = 2'd1,
    SRST_CLEAR = 2'd2
  } srst_state_e;

  localparam int unsigned REJ_BUSY = COMMIT_REJ_BUSY - COMMIT_REJ_LSB;
  localparam int unsigned REJ_SRST = COMMIT_REJ_SRST - COMMIT_REJ_LSB;
  localparam int unsigned REJ_MIMO = COMMIT_REJ_MIMO_TAPS - COMMIT_REJ_LSB;
  localparam int unsigned REJ_BFLY = COMMIT_REJ_BFLY_TAPS - COMMIT_REJ_LSB;
  localparam int unsigned REJ_WINDOW = COMMIT_REJ_BPS_WINDOW - COMMIT_REJ_LSB;
  localparam int unsigned REJ_MODE = COMMIT_REJ_ADAPT_MODE - COMMIT_REJ_LSB;
  localparam int unsigned REJ_INTERVAL = COMMIT_REJ_ADAPT_INTERVAL - COMMIT_REJ_LSB;
  localparam int unsigned REJ_ACQ = COMMIT_REJ_ACQ - COMMIT_REJ_LSB;
  localparam int unsigned REJ_TIMING_PULL = COMMIT_REJ_TIMING_PULL - COMMIT_REJ_LSB;

  localparam int unsigned COUNT_W = $clog2(DESC_QUEUE_DEPTH + 1);

  function automatic logic deskew_bad(logic [DESKEW_W-1:0] deskew);
    return ($signed(deskew) < $signed(DESKEW_W'(-DESKEW_LIMIT))) ||
        ($signed(deskew) > $signed(DESKEW_W'(DESKEW_LIMIT)));
  endfunction

  srst_state_e srst_state_d, srst_state_q;
  logic                         idle_seen_q;
  logic                         clear;

  logic                         running_q;
  logic                         rec_start_q;
  vn_desc_t                     rec_desc_q;
  vn_rec_cfg_t                  rec_cfg_q;
  logic                         src_stop_q;
  logic        [           2:0] rec_flags_q;
  logic        [           2:0] rec_flags_now;
  logic        [           2:0] rec_status_q;
  logic        [          31:0] rec_count_q;
  logic                         record_live;
  logic                         record_end;
  logic                         out_done;
  logic                         out_done_q;
  logic                         need_drain;
  logic                         go;

  logic        [PUSH_REJ_W-1:0] push_rej;
  logic        [PUSH_REJ_W-1:0] push_rej_q;
  logic                         push_reject;
  logic                         push_ok;
  logic                         push_overflow;
  logic        [   COUNT_W-1:0] queue_count;
  logic                         queue_full;
  logic                         queue_empty;
  vn_desc_t                     head_desc;
  vn_rec_cfg_t                  head_cfg;

  vn_blk_cfg_t pend_q, act_q;
  logic busy_q, launched_q;
  logic                    direct_q;
  logic [COMMIT_REJ_W-1:0] commit_rej;
  logic [COMMIT_REJ_W-1:0] commit_rej_q;
  logic [      VIDX_W-1:0] vidx_q;
  logic                    commit_accept;
  logic                    commit_reject;
  logic                    commit_direct;
  logic                    commit_finish;
  logic                    commit_abort;

  // soft reset
  always_comb begin
    srst_state_d = srst_state_q;
    case (srst_state_q)
      SRST_IDLE:  if (srst_i) srst_state_d = SRST_ABORT;
      SRST_ABORT: if (idle_seen_q && src_idle_i && snk_idle_i) srst_state_d = SRST_CLEAR;
      default:    srst_state_d = SRST_IDLE;
    endcase
  end

  // idle must hold for two cycles under abort, so a unit that saw rec_start_o
  // in the cycle before abort_o rose has time to report busy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      srst_state_q <= SRST_IDLE;
      idle_seen_q  <= 1'b0;
    end else begin
      srst_state_q <= srst_state_d;
      idle_seen_q  <= (srst_state_q == SRST_ABORT) && src_idle_i && snk_idle_i;
    end
  end

  assign clear   = srst_state_q == SRST_CLEAR;
  assign clear_o = clear;
  assign abort_o = srst_state_q != SRST_IDLE;

  // descriptor queue
  always_comb begin
    push_rej = '0;
    push_rej[PUSH_REJ_SRST] = abort_o;
    push_rej[PUSH_REJ_LENGTH] = (push_desc_i.length == '0) ||
                                ((push_cfg_i.pack == PACK_8) ? (push_desc_i.length[1:0] != '0) :
                                                               (push_desc_i.length[2:0] != '0));
    push_rej[PUSH_REJ_ALIGN] = (push_desc_i.src_addr[5:0] != '0) ||
                               (push_desc_i.dst_sym_addr[5:0] != '0) ||
                               (push_desc_i.dst_dec_addr[5:0] != '0);
    push_rej[PUSH_REJ_COEF_INIT] = push_desc_i.coef_init == vn_coef_init_e'(2'd3);
    push_rej[PUSH_REJ_RATIO] = (push_cfg_i.ratio < RATIO_MIN) || (push_cfg_i.ratio > RATIO_MAX);
    push_rej[PUSH_REJ_ADC_BITS] = (push_cfg_i.adc_bits < 4'(ADC_BITS_LO)) ||
                                  (push_cfg_i.adc_bits > 4'(ADC_BITS_HI));
    for (int k = 0; k < NUM_TRIB; k++) begin
      if (deskew_bad(push_cfg_i.deskew[k])) begin
        push_rej[PUSH_REJ_DESKEW] = 1'b1;
      end
    end
    push_rej[PUSH_REJ_MODULATION] = push_cfg_i.modulation == vn_mod_e'(2'd3);
  end

  assign push_reject   = push_i && (push_rej != '0);
  assign push_ok       = push_i && (push_rej == '0) && !queue_full;
  assign push_overflow = push_i && (push_rej == '0) && queue_full;

  vn_desc_queue u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .push_i     (push_ok),
      .push_desc_i(push_desc_i),
      .push_cfg_i (push_cfg_i),
      .pop_i      (go),
      .head_desc_o(head_desc),
      .head_cfg_o (head_cfg),
      .count_o    (queue_count),
      .full_o     (queue_full),
      .empty_o    (queue_empty)
  );

  // record lifecycle
  assign go = !running_q && !queue_empty && !halt_i && !abort_o && !srst_i && !busy_q;

  assign record_live = running_q && !abort_o;
  // a record whose input was cut short ends once its output is complete and the source
  // has drained every outstanding read, so discarded bursts never meet the next record
  assign out_done    = snk_done_i || out_done_q;
  assign need_drain  = rec_flags_q[0] || src_rd_err_i || src_stop_q;
  assign record_end  = running_q && out_done && (src_idle_i || !need_drain);
  assign rec_flags_now = rec_flags_q |
                         {src_len_err_i, snk_wr_err_i, src_rd_err_i} & {3{record_live}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q    <= 1'b0;
      rec_start_q  <= 1'b0;
      rec_desc_q   <= '0;
      rec_cfg_q    <= '0;
      src_stop_q   <= 1'b0;
      rec_flags_q  <= '0;
      rec_status_q <= '0;
      rec_count_q  <= '0;
      push_rej_q   <= '0;
      out_done_q   <= 1'b0;
    end else begin
      rec_start_q <= go;
      out_done_q  <= running_q && out_done && !record_end && !clear && !go;
      if (push_reject) begin
        push_rej_q <= push_rej;
      end

      if (clear) begin
        running_q   <= 1'b0;
        rec_desc_q  <= '0;
        rec_cfg_q   <= '0;
        src_stop_q  <= 1'b0;
        rec_flags_q <= '0;
      end else if (go) begin
        running_q   <= 1'b1;
        rec_desc_q  <= head_desc;
        rec_cfg_q   <= head_cfg;
        rec_flags_q <= '0;
      end else if (record_end) begin
        running_q   <= 1'b0;
        src_stop_q  <= 1'b0;
        rec_flags_q <= '0;
        if (!abort_o) begin
          rec_status_q <= rec_flags_now;
          rec_count_q  <= rec_count_q + 1'b1;
        end
      end else begin
        rec_flags_q <= rec_flags_now;
        if (record_live && snk_wr_err_i) begin
          src_stop_q <= 1'b1;
        end
      end
    end
  end

  assign rec_start_o = rec_start_q;
  assign rec_desc_o  = rec_desc_q;
  assign rec_cfg_o   = rec_cfg_q;
  assign src_stop_o  = src_stop_q;

  // blind delay and interval: 96 with K_min 88, or the short loop with K_min 8, which needs the
  // first stage frozen or held in the automatic mode
  logic blind_short;
  logic blind_bad;

  assign blind_short = blk_shadow_i.acq_blind_delay == 8'(ACQ_SHORT_DELAY);

  always_comb begin
    if (blind_short) begin
      blind_bad = ((blk_shadow_i.acq_blind_interval != '0) &&
                   (blk_shadow_i.acq_blind_interval < 8'(ACQ_SHORT_INTERVAL_MIN))) ||
                  ((blk_shadow_i.adapt_mode == ADAPT_AUTO) && !blk_shadow_i.adapt_mimo_frozen &&
                   !(blk_shadow_i.cal_enable && blk_shadow_i.cal_hold));
    end else begin
      blind_bad = (blk_shadow_i.acq_blind_delay != 8'(ACQ_BLIND_DELAY)) ||
                  ((blk_shadow_i.acq_blind_interval != '0) &&
                   (blk_shadow_i.acq_blind_interval < 8'(ACQ_BLIND_INTERVAL_MIN)));
    end
  end

  // block-class commit
  always_comb begin
    commit_rej = '0;
    commit_rej[REJ_MIMO] = !blk_shadow_i.mimo_taps[0];
    commit_rej[REJ_BFLY]     = !blk_shadow_i.bfly_taps[0] ||
                               (blk_shadow_i.bfly_taps < BFLY_TAPS_W'(BFLY_TAPS_LO));
    commit_rej[REJ_WINDOW]   = !blk_shadow_i.bps_window[0] ||
                               (blk_shadow_i.bps_window < BPS_WIN_W'(BPS_WINDOW_LO)) ||
                               (blk_shadow_i.bps_window > BPS_WIN_W'(BPS_WINDOW_HI));
    commit_rej[REJ_MODE] = blk_shadow_i.adapt_mode > vn_adapt_mode_e'(ADAPT_MODE_HI);
    commit_rej[REJ_INTERVAL] = (blk_shadow_i.adapt_interval == '0) || blind_bad;
    commit_rej[REJ_ACQ]      = !blk_shadow_i.acq_bfly_taps[0] ||
                               (blk_shadow_i.acq_bfly_taps < BFLY_TAPS_W'(BFLY_TAPS_LO)) ||
                               !blk_shadow_i.acq_mimo_taps[0] ||
                               (blk_shadow_i.acq_attempts < 4'(ACQ_ATTEMPTS_LO)) ||
                               (blk_shadow_i.acq_attempts > 4'(ACQ_ATTEMPTS_HI)) ||
                               (blk_shadow_i.acq_measure_updates < 4'(ACQ_MEASURE_LO)) ||
                               (blk_shadow_i.cal_tone_log2 < 4'(CAL_TONE_LOG2_LO)) ||
                               (blk_shadow_i.cal_tone_log2 > 4'(CAL_TONE_LOG2_HI)) ||
                               (blk_shadow_i.cal_tone_blocks == '0) ||
                               (blk_shadow_i.cal_iq_log2 < 4'(CAL_IQ_LOG2_LO)) ||
                               (blk_shadow_i.cal_iq_log2 > 4'(CAL_IQ_LOG2_HI));
    commit_rej[REJ_TIMING_PULL] = (blk_shadow_i.timing_pull_lag == '0) ||
                                  (blk_shadow_i.timing_pull_lag >= blk_shadow_i.timing_pull_blocks) ||
                                  (blk_shadow_i.timing_pull_blocks > 4'd12);
  end

  assign commit_reject = commit_i && (abort_o || busy_q || (commit_rej != '0));
  assign commit_accept = commit_i && !commit_reject;
  assign commit_direct = busy_q && !launched_q && !running_q && !clear;
  assign commit_finish = busy_q && launched_q && commit_exit_i && !clear;
  assign commit_abort  = busy_q && clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q       <= blk_reset();
      act_q        <= blk_reset();
      busy_q       <= 1'b0;
      launched_q   <= 1'b0;
      direct_q     <= 1'b0;
      vidx_q       <= '0;
      commit_rej_q <= '0;
    end else begin
      if (commit_reject) begin
        if (abort_o) begin
          commit_rej_q <= COMMIT_REJ_W'(1) << REJ_SRST;
        end else if (busy_q) begin
          commit_rej_q <= COMMIT_REJ_W'(1) << REJ_BUSY;
        end else begin
          commit_rej_q <= commit_rej;
        end
      end

      if (commit_accept) begin
        pend_q     <= blk_shadow_i;
        busy_q     <= 1'b1;
        launched_q <= 1'b0;
      end else if (commit_abort) begin
        busy_q     <= 1'b0;
        launched_q <= 1'b0;
      end else if (commit_direct) begin
        act_q    <= pend_q;
        busy_q   <= 1'b0;
        direct_q <= 1'b1;
        vidx_q   <= COMMIT_VIDX_DIRECT;
      end else if (commit_finish) begin
        act_q      <= pend_q;
        busy_q     <= 1'b0;
        launched_q <= 1'b0;
        direct_q   <= 1'b0;
      end else if (busy_q && !launched_q && commit_launch_i && !clear) begin
        launched_q <= 1'b1;
        vidx_q     <= commit_vidx_i;
      end
    end
  end

  assign commit_req_o = busy_q && !launched_q && running_q;
  assign blk_pend_o = pend_q;
  assign blk_act_o = act_q;

  // host coefficients are read by the units at the record start and at a commit marker
  assign coef_lock_o = (busy_q && pend_q.coef_load) ||
                       (running_q && (rec_desc_q.coef_init == COEF_HOST));

  // events and status
  always_comb begin
    event_o                     = '0;
    event_o[INT_REC_DONE]       = record_end && !abort_o && rec_desc_q.irq_on_done;
    event_o[INT_QUEUE_EMPTY]    = go && (queue_count == COUNT_W'(1)) && !push_ok;
    event_o[INT_RD_ERR]         = record_live && src_rd_err_i;
    event_o[INT_WR_ERR]         = record_live && snk_wr_err_i;
    event_o[INT_LEN_ERR]        = record_live && src_len_err_i;
    event_o[INT_QUEUE_OVERFLOW] = push_overflow;
    event_o[INT_DESC_REJECT]    = push_reject;
    event_o[INT_COMMIT_DONE]    = commit_direct || commit_finish;
    event_o[INT_COMMIT_REJECT]  = commit_reject;
    event_o[INT_COMMIT_ABORT]   = commit_abort;
    event_o[INT_SRST_DONE]      = clear;
  end

  assign running_o         = running_q;
  assign srst_busy_o       = abort_o;
  assign commit_busy_o     = busy_q;
  assign commit_launched_o = launched_q;
  assign queue_count_o     = queue_count;
  assign queue_full_o      = queue_full;
  assign queue_empty_o     = queue_empty;
  assign commit_direct_o   = direct_q;
  assign commit_rej_o      = commit_rej_q;
  assign commit_vidx_o     = vidx_q;
  assign rec_status_o      = rec_status_q;
  assign rec_count_o       = rec_count_q;
  assign push_rej_o        = push_rej_q;

  // verilator lint_off SYNCASYNCNET
  // disable iff in the assertions samples the asynchronous reset
  // lifecycle checks
  `VN_ASSERT(start_only_when_idle, go |-> !running_q && !abort_o)
  `VN_ASSERT(start_is_pulse, rec_start_o |=> !rec_start_o)
  `VN_ASSERT(done_only_when_running, snk_done_i |-> running_q)
  `VN_ASSERT(clear_is_pulse, clear_o |=> !clear_o)
  `VN_ASSERT(stop_only_when_running, src_stop_o |-> running_q)
  `VN_ASSERT(queue_count_range, queue_count <= COUNT_W'(DESC_QUEUE_DEPTH))
  `VN_ASSERT(overflow_stores_nothing, push_overflow && !go && !clear |=> $stable(queue_count))

  // commit checks
  `VN_ASSERT(launch_only_when_requested, commit_launch_i |-> commit_req_o)
  `VN_ASSERT(exit_only_when_launched, commit_exit_i |-> busy_q && launched_q)
  `VN_ASSERT(pend_stable_while_busy, busy_q && $past(busy_q) |-> $stable(pend_q))
  `VN_ASSERT(act_changes_only_at_commit, !$stable(act_q) |-> $past(commit_direct || commit_finish))
  `VN_ASSERT(launched_implies_busy, launched_q |-> busy_q)
  `VN_ASSERT(launched_commit_exits_first, record_end && launched_q && !abort_o |-> commit_exit_i)
  `VN_ASSERT(no_start_while_busy, go |-> !busy_q)
  `VN_COVER(commit_direct_seen, commit_direct)
  `VN_COVER(commit_finish_seen, commit_finish)
  `VN_COVER(commit_abort_seen, commit_abort)
  // verilator lint_on SYNCASYNCNET

endmodule
