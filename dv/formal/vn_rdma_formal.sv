`include "vn_assert.svh"

module vn_rdma_formal
  import vn_eq_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     clear_i,
    input logic     start_i,
    input vn_desc_t desc_i,
    input logic     stop_i,

    input logic                  m_axi_arready_i,
    input logic                  m_axi_rvalid_i,
    input logic [  AXI_ID_W-1:0] m_axi_rid_i,
    input logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input logic [           1:0] m_axi_rresp_i,
    input logic                  m_axi_rlast_i,

    input logic beat_ready_i
);

  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - $clog2(BEAT_BYTES);
  localparam int unsigned REC_BEATS_W = REC_LEN_W - $clog2(BEAT_BYTES) + 1;
  localparam int unsigned LAND_DEPTH = 256;
  localparam int unsigned BURST_W = $clog2(BURST_BEATS);
  localparam int unsigned OWED_W = 10;
  localparam int unsigned BURSTS_W = 6;

  logic                      arvalid;
  // verilator lint_off UNUSEDSIGNAL
  // fixed attributes are left to the unit's own checks
  logic     [  AXI_ID_W-1:0] arid;
  logic     [           2:0] arsize;
  logic     [           1:0] arburst;
  logic     [           3:0] arcache;
  logic     [           2:0] arprot;
  // verilator lint_on UNUSEDSIGNAL
  logic     [AXI_ADDR_W-1:0] araddr;
  logic     [ AXI_LEN_W-1:0] arlen;
  logic                      rready;
  // verilator lint_off UNUSEDSIGNAL
  // beats are checked where they enter the landing buffer
  logic                      beat_valid;
  vn_beat_t                  beat;
  // verilator lint_on UNUSEDSIGNAL
  logic                      rd_err;
  logic                      idle;

  vn_rdma u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .start_i        (start_i),
      .desc_i         (desc_i),
      .stop_i         (stop_i),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arcache_o(arcache),
      .m_axi_arprot_o (arprot),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (rready),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .beat_valid_o   (beat_valid),
      .beat_o         (beat),
      .beat_ready_i   (beat_ready_i),
      .rd_err_o       (rd_err),
      .idle_o         (idle)
  );

  logic ar_accept;
  logic r_accept;

  assign ar_accept = arvalid && m_axi_arready_i;
  assign r_accept  = m_axi_rvalid_i && rready;

  // memory side: bursts accepted and beats still owed
  logic [BURSTS_W-1:0] bursts_q;
  logic [  OWED_W-1:0] owed_q;
  logic [ BURST_W-1:0] burst_len_q [MAX_OUTSTANDING];
  logic [         3:0] len_head_q;
  logic [         3:0] len_tail_q;
  logic [ BURST_W-1:0] head_beat_q;
  logic                head_last;

  assign head_last = head_beat_q == burst_len_q[len_head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bursts_q    <= '0;
      owed_q      <= '0;
      len_head_q  <= '0;
      len_tail_q  <= '0;
      head_beat_q <= '0;
    end else if (clear_i) begin
      len_head_q  <= '0;
      len_tail_q  <= '0;
      head_beat_q <= '0;
    end else begin
      bursts_q <= bursts_q + BURSTS_W'(ar_accept) - BURSTS_W'(r_accept && m_axi_rlast_i);
      owed_q   <= owed_q + (ar_accept ? OWED_W'(arlen) + OWED_W'(1) : '0) - OWED_W'(r_accept);
      if (ar_accept) begin
        len_tail_q <= len_tail_q + 1'b1;
      end
      if (r_accept) begin
        head_beat_q <= head_last ? '0 : head_beat_q + 1'b1;
        if (head_last) begin
          len_head_q <= len_head_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_accept) begin
      burst_len_q[len_tail_q] <= BURST_W'(arlen);
    end
  end

  // read address held until accepted
  logic                  ar_wait_q;
  logic [AXI_ADDR_W-1:0] araddr_q;
  logic [ AXI_LEN_W-1:0] arlen_q;
  logic                  ar_issue;

  assign ar_issue = arvalid && !ar_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_wait_q <= 1'b0;
      araddr_q  <= '0;
      arlen_q   <= '0;
    end else begin
      ar_wait_q <= arvalid && !m_axi_arready_i;
      araddr_q  <= araddr;
      arlen_q   <= arlen;
    end
  end

  // record model, one clock behind the R channel
  logic                    r_taken_q;
  logic [  AXI_DATA_W-1:0] r_data_q;
  logic                    r_bad_q;
  logic                    stop_q;
  logic                    open_q;
  logic [ REC_BEATS_W-1:0] beats_q;
  logic [ REC_BEATS_W-1:0] taken_q;
  logic [BEAT_BYTES_W-1:0] last_bytes_q;
  logic [ BEAT_ADDR_W-1:0] next_beat_q;
  logic [ REC_BEATS_W-1:0] req_left_q;
  logic                    final_due_q;
  logic                    final_err_q;
  logic                    err_pulse_q;
  // verilator lint_off UNUSEDSIGNAL
  // read by the proof only
  logic                    final_pushed_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                    reset_done_q;

  logic [ REC_BEATS_W-1:0] start_beats;
  logic [ REC_BEATS_W-1:0] burst_room;
  logic [ REC_BEATS_W-1:0] burst_beats;
  logic                    take;
  logic                    fail;
  logic                    stop_end;
  logic                    take_last;

  assign start_beats = REC_BEATS_W'(desc_i.length[REC_LEN_W-1:6]) +
                       REC_BEATS_W'(desc_i.length[5:0] != '0);
  assign burst_room = REC_BEATS_W'(BURST_BEATS) - REC_BEATS_W'(next_beat_q[BURST_W-1:0]);
  assign burst_beats = (req_left_q < burst_room) ? req_left_q : burst_room;

  // a beat that arrived while stop_i was high is discarded
  assign take_last = taken_q + 1'b1 == beats_q;
  assign take = r_taken_q && open_q && !stop_q && !r_bad_q;
  assign fail = r_taken_q && open_q && !stop_q && r_bad_q;
  assign stop_end = stop_i && open_q && !fail && !(take && take_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_taken_q    <= 1'b0;
      r_bad_q      <= 1'b0;
      stop_q       <= 1'b0;
      reset_done_q <= 1'b0;
    end else begin
      r_taken_q    <= r_accept && !clear_i;
      r_bad_q      <= m_axi_rresp_i[1];
      stop_q       <= stop_i;
      reset_done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_accept) begin
      r_data_q <= m_axi_rdata_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q         <= 1'b0;
      beats_q        <= '0;
      taken_q        <= '0;
      last_bytes_q   <= '0;
      next_beat_q    <= '0;
      req_left_q     <= '0;
      final_due_q    <= 1'b0;
      final_err_q    <= 1'b0;
      err_pulse_q    <= 1'b0;
      final_pushed_q <= 1'b0;
    end else if (clear_i) begin
      open_q         <= 1'b0;
      beats_q        <= '0;
      taken_q        <= '0;
      last_bytes_q   <= '0;
      next_beat_q    <= '0;
      req_left_q     <= '0;
      final_due_q    <= 1'b0;
      final_err_q    <= 1'b0;
      err_pulse_q    <= 1'b0;
      final_pushed_q <= 1'b0;
    end else if (start_i) begin
      open_q <= start_beats != '0;
      beats_q <= start_beats;
      taken_q <= '0;
      last_bytes_q <= (desc_i.length[5:0] == '0) ? BEAT_BYTES_W'(BEAT_BYTES) :
                                                   BEAT_BYTES_W'(desc_i.length[5:0]);
      next_beat_q <= desc_i.src_addr[AXI_ADDR_W-1:$clog2(BEAT_BYTES)];
      req_left_q <= start_beats;
      final_due_q <= start_beats == '0;
      final_err_q <= 1'b0;
      err_pulse_q <= 1'b0;
      final_pushed_q <= 1'b0;
    end else begin
      err_pulse_q <= fail;
      if (take) begin
        taken_q <= taken_q + 1'b1;
        if (taken_q + 1'b1 == beats_q) begin
          open_q <= 1'b0;
        end
      end
      if (fail || stop_end) begin
        open_q      <= 1'b0;
        final_due_q <= 1'b1;
        final_err_q <= 1'b1;
      end else if (u_dut.land_push && u_dut.land_in.nbytes == '0) begin
        final_due_q    <= 1'b0;
        final_pushed_q <= 1'b1;
      end
      if (ar_issue) begin
        next_beat_q <= next_beat_q + BEAT_ADDR_W'(burst_beats);
        req_left_q  <= req_left_q - burst_beats;
      end
    end
  end

  // expected content of a data beat
  logic [BEAT_BYTES_W-1:0] take_bytes;
  logic                    push_data;
  logic                    push_final;
  logic                    data_match;

  assign take_bytes = take_last ? last_bytes_q : BEAT_BYTES_W'(BEAT_BYTES);
  assign push_data = u_dut.land_push && u_dut.land_in.nbytes != '0;
  assign push_final = u_dut.land_push && u_dut.land_in.nbytes == '0;
  assign data_match = u_dut.land_in.data == r_data_q && u_dut.land_in.nbytes == take_bytes &&
                      u_dut.land_in.last == take_last && !u_dut.land_in.err;

  // verilator lint_off UNUSEDSIGNAL
  // read by the proof only
  logic [REC_BEATS_W-1:0] req_left_next;
  logic [BEAT_ADDR_W-1:0] next_beat_next;
  // verilator lint_on UNUSEDSIGNAL

  // the unit moves its request counters when it loads the AR register
  assign req_left_next  = ar_issue ? req_left_q - burst_beats : req_left_q;
  assign next_beat_next = ar_issue ? next_beat_q + BEAT_ADDR_W'(burst_beats) : next_beat_q;

  logic [31:0] room_used;

  assign room_used = 32'(owed_q) + (arvalid ? 32'(arlen) + 32'd1 : 32'd0) + 32'(r_taken_q) +
                     32'(u_dut.land_count);

  // reachability, read by the cover task and counted by the simulation testbench
  // verilator lint_off UNUSEDSIGNAL
  logic [5:0] covers;
  // verilator lint_on UNUSEDSIGNAL

  assign covers[0] = bursts_q == BURSTS_W'(MAX_OUTSTANDING);
  assign covers[1] = fail && head_beat_q != '0 && bursts_q > 1;
  assign covers[2] = push_final && final_err_q && taken_q > 2;
  assign covers[3] = take && take_last && last_bytes_q < BEAT_BYTES_W'(BEAT_BYTES);
  assign covers[4] = stop_end && bursts_q != '0;
  assign covers[5] = room_used > LAND_DEPTH;

  // environment
  `VN_ASSUME(env_r_owed, m_axi_rvalid_i |-> owed_q != '0 && m_axi_rid_i == '0)
  `VN_ASSUME(env_rlast, m_axi_rvalid_i |-> m_axi_rlast_i == head_last)
  `VN_ASSUME(env_start_idle, start_i |-> idle && u_dut.land_count == '0)
  `VN_ASSUME(env_clear_idle, clear_i |-> idle)

  // bursts
  `VN_ASSERT(
      rdma_burst_split,
      ar_issue |-> req_left_q != '0 && 32'(arlen) + 1 == 32'(burst_beats) && araddr == {next_beat_q, 6'd0})
  `VN_ASSERT(rdma_no_ar_after_end, ar_issue |-> open_q)
  `VN_ASSERT(rdma_ar_hold, ar_wait_q |-> arvalid && araddr == araddr_q && arlen == arlen_q)
  `VN_ASSERT(rdma_ar_4k, arvalid |-> 32'(araddr[11:6]) + 32'(arlen) < 64)
  `VN_ASSERT(rdma_outstanding, 32'(bursts_q) + 32'(arvalid) <= MAX_OUTSTANDING)
  `VN_ASSERT(rdma_bursts_counted, 32'(u_dut.len_count) + 32'(arvalid) <= MAX_OUTSTANDING)
  `VN_ASSERT(rdma_room, ar_issue |-> room_used <= LAND_DEPTH)
  `VN_ASSERT(rdma_no_overflow, !(u_dut.land_push && u_dut.land_full))
  `VN_ASSERT(rdma_rready, reset_done_q |-> rready)

  // delivery
  `VN_ASSERT(rdma_take_pushed, take |-> push_data && data_match)
  `VN_ASSERT(rdma_push_taken, push_data |-> take)
  `VN_ASSERT(
      rdma_final_beat,
      push_final |-> final_due_q && u_dut.land_in.last && u_dut.land_in.err == final_err_q && u_dut.land_in.data == '0)
  `VN_ASSERT(rdma_final_progress, final_due_q && !u_dut.land_full |-> push_final)
  `VN_ASSERT(rdma_err_pulse, rd_err == err_pulse_q)
  `VN_ASSERT(rdma_idle, idle |-> !open_q && owed_q == '0 && !arvalid && !final_due_q)

`ifdef FORMAL
  vn_formal_start u_start (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .watch_i(1'b0)
  );

  logic stop_before_q;

  always_ff @(posedge clk_i) begin
    stop_before_q <= stop_i;
  end

  always_comb begin
    if (m_axi_rvalid_i) begin
      assume (owed_q != '0 && m_axi_rid_i == '0);
`ifdef RDMA_BURST_MODEL
      assume (m_axi_rlast_i == head_last);
`endif
    end
    if (start_i) begin
      assume (idle && u_dut.land_count == '0);
    end
    if (clear_i) begin
      assume (idle);
    end
`ifndef RDMA_STOP_ANY
    // stop does not rise in the clock after an R transfer, see the stop task
    assume (!(stop_i && !stop_before_q && r_taken_q));
`endif
  end

  always_comb begin
    if (rst_ni) begin
`ifdef RDMA_AR_AFTER_END
      rdma_no_ar_after_end_f : assert (!ar_issue || open_q);
`endif
      rdma_burst_split_f :
      assert (!ar_issue || (req_left_q != '0 &&
                                   32'(arlen) + 1 == 32'(burst_beats) &&
                                   araddr == {next_beat_q, 6'd0}));
      rdma_ar_hold_f : assert (!ar_wait_q || (arvalid && araddr == araddr_q && arlen == arlen_q));
      rdma_ar_4k_f : assert (!arvalid || 32'(araddr[11:6]) + 32'(arlen) < 64);
`ifdef RDMA_BURST_MODEL
      rdma_outstanding_f : assert (32'(bursts_q) + 32'(arvalid) <= MAX_OUTSTANDING);
`endif
      rdma_bursts_counted_f : assert (32'(u_dut.len_count) + 32'(arvalid) <= MAX_OUTSTANDING);
      rdma_room_f : assert (!ar_issue || room_used <= LAND_DEPTH);
      rdma_no_overflow_f : assert (!(u_dut.land_push && u_dut.land_full));
      rdma_rready_f : assert (!reset_done_q || rready);
      rdma_take_pushed_f : assert (!take || (push_data && data_match));
      rdma_push_taken_f : assert (!push_data || take);
      rdma_final_beat_f :
      assert (!push_final || (final_due_q && u_dut.land_in.last &&
                              u_dut.land_in.err == final_err_q && u_dut.land_in.data == '0));
      rdma_final_progress_f : assert (!(final_due_q && !u_dut.land_full) || push_final);
      rdma_err_pulse_f : assert (rd_err == err_pulse_q);
      rdma_idle_f : assert (!idle || (!open_q && owed_q == '0 && !arvalid && !final_due_q));

      // links between the model and the unit, for the induction
      link_pending_f :
      assert (32'(u_dut.pend_beats_q) ==
              32'(owed_q) + (arvalid ? 32'(arlen) + 32'd1 : 32'd0) + 32'(u_dut.r_valid_q));
      link_r_stage_f :
      assert (u_dut.r_valid_q == r_taken_q && u_dut.r_err_q == r_bad_q &&
                               (!r_taken_q || u_dut.r_data_q == r_data_q));
      link_open_f :
      assert (u_dut.input_open_q == open_q &&
                            u_dut.final_pending_q == final_due_q &&
                            (!final_due_q || u_dut.final_err_q == final_err_q));
      link_counts_f :
      assert (u_dut.req_left_q == req_left_next &&
                              u_dut.rcv_left_q == beats_q - taken_q &&
                              u_dut.rcv_one_q == (beats_q - taken_q == REC_BEATS_W'(1)) &&
                              u_dut.last_nbytes_q == last_bytes_q);
      link_next_beat_f : assert (req_left_next == '0 || u_dut.next_beat_q == next_beat_next);
      link_rd_err_f : assert (u_dut.rd_err_q == err_pulse_q);
      link_final_f :
      assert (!(open_q && (final_due_q || final_pushed_q)) && !(final_due_q && final_pushed_q));
      link_record_f :
      assert (!open_q || (taken_q < beats_q && last_bytes_q != '0 &&
                                          last_bytes_q <= BEAT_BYTES_W'(BEAT_BYTES)));
      link_room_f : assert (room_used <= LAND_DEPTH + 32'(final_pushed_q));
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover_outstanding_full : cover (covers[0]);
      cover_error_mid_burst : cover (covers[1]);
      cover_final_after_data : cover (covers[2]);
      cover_last_partial : cover (covers[3]);
      cover_stop : cover (covers[4]);
      cover_final_on_full_reserve : cover (covers[5]);
    end
  end
`endif

endmodule
