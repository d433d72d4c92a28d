`include "vn_assert.svh"

module vn_wdma_formal
  import vn_eq_pkg::*;
#(
    // bursts are numbered modulo 2**TALLY_W, above twice the outstanding limit
    parameter int unsigned TALLY_W = 6
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     clear_i,
    input logic     start_i,
    input vn_desc_t desc_i,
    input logic     abort_i,

    input logic           entry_valid_i,
    input vn_outq_entry_t entry_i,

    input logic                m_axi_awready_i,
    input logic                m_axi_wready_i,
    input logic                m_axi_bvalid_i,
    input logic [AXI_ID_W-1:0] m_axi_bid_i,
    input logic [         1:0] m_axi_bresp_i,

    input logic [TALLY_W-1:0] watch_i
);

  logic                  entry_ready;
  logic                  awvalid;
  // verilator lint_off UNUSEDSIGNAL
  // fixed attributes are left to the unit's own checks
  logic [  AXI_ID_W-1:0] awid;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic [           3:0] awcache;
  logic [           2:0] awprot;
  logic                  wr_err;
  // verilator lint_on UNUSEDSIGNAL
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [ AXI_LEN_W-1:0] awlen;
  logic                  wvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  bready;
  logic                  done;
  logic                  idle;

  vn_wdma u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .start_i        (start_i),
      .desc_i         (desc_i),
      .abort_i        (abort_i),
      .entry_valid_i  (entry_valid_i),
      .entry_i        (entry_i),
      .entry_ready_o  (entry_ready),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (bready),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .wr_err_o       (wr_err),
      .done_o         (done),
      .idle_o         (idle)
  );

  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign aw_fire = awvalid && m_axi_awready_i;
  assign w_fire  = wvalid && m_axi_wready_i;
  assign b_fire  = m_axi_bvalid_i && bready;

  // bursts counted on each channel since reset
  logic [TALLY_W-1:0] aw_count_q;
  logic [TALLY_W-1:0] w_count_q;
  logic [TALLY_W-1:0] b_count_q;
  logic [        4:0] beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count_q <= '0;
      w_count_q  <= '0;
      b_count_q  <= '0;
      beat_q     <= '0;
    end else begin
      aw_count_q <= aw_count_q + TALLY_W'(aw_fire);
      w_count_q  <= w_count_q + TALLY_W'(w_fire && wlast);
      b_count_q  <= b_count_q + TALLY_W'(b_fire);
      if (w_fire) begin
        beat_q <= wlast ? '0 : beat_q + 1'b1;
      end
    end
  end

  // taken modulo the tally
  logic [TALLY_W-1:0] aw_ahead;
  logic [TALLY_W-1:0] b_owed;
  logic [TALLY_W-1:0] b_open;

  assign aw_ahead = aw_count_q - w_count_q;
  assign b_owed   = aw_count_q - b_count_q;

  // a burst can be answered once both its AW and its last W beat have been sent, and W may run
  // one burst ahead of AW
  assign b_open   = ((32'(aw_ahead) <= MAX_OUTSTANDING) ? w_count_q : aw_count_q) - b_count_q;

  // the burst numbered watch_i: its length from the AW, its beats on W
  logic [AXI_LEN_W-1:0] watch_len_q;
  logic [AXI_LEN_W-1:0] watch_len;
  logic                 watch_known;
  logic                 watch_w;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_len_q <= '0;
    end else if (aw_fire && aw_count_q == watch_i) begin
      watch_len_q <= awlen;
    end
  end

  assign watch_known = TALLY_W'(watch_i - w_count_q) < aw_ahead;
  assign watch_len = watch_known ? watch_len_q : awlen;
  assign watch_w = wvalid && w_count_q == watch_i;

  // previous clock of the address and data channels
  logic                            reset_done_q;
  logic                            aw_wait_q;
  logic                            w_wait_q;
  logic                            entry_wait_q;
  logic           [AXI_ADDR_W-1:0] awaddr_q;
  logic           [ AXI_LEN_W-1:0] awlen_q;
  logic           [AXI_DATA_W-1:0] wdata_q;
  logic           [AXI_STRB_W-1:0] wstrb_q;
  logic                            wlast_q;
  vn_outq_entry_t                  entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_done_q <= 1'b0;
      aw_wait_q    <= 1'b0;
      w_wait_q     <= 1'b0;
      entry_wait_q <= 1'b0;
    end else begin
      reset_done_q <= 1'b1;
      aw_wait_q    <= awvalid && !m_axi_awready_i;
      w_wait_q     <= wvalid && !m_axi_wready_i;
      entry_wait_q <= entry_valid_i && !entry_ready && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    awaddr_q <= awaddr;
    awlen_q  <= awlen;
    wdata_q  <= wdata;
    wstrb_q  <= wstrb;
    wlast_q  <= wlast;
    entry_q  <= entry_i;
  end

  // a record is open from its start until its last entry is taken
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (clear_i) begin
      open_q <= 1'b0;
    end else if (start_i) begin
      open_q <= 1'b1;
    end else if (entry_valid_i && entry_ready && entry_i.eor) begin
      open_q <= 1'b0;
    end
  end

  // reachability, read by the cover task and counted by the simulation testbench
  // verilator lint_off UNUSEDSIGNAL
  logic [4:0] covers;
  // verilator lint_on UNUSEDSIGNAL

  assign covers[0] = 32'(b_owed) + 32'(awvalid) >= 3;
  assign covers[1] = watch_w && wlast && watch_len == '0 && watch_i != '0;
  assign covers[2] = watch_w && wlast && 32'(watch_len) >= 3;
  assign covers[3] = w_fire && aw_ahead == '0;
  assign covers[4] = done && b_count_q > TALLY_W'(2);

  // memory and output queue
  `VN_ASSUME(env_b_owed, m_axi_bvalid_i |-> b_open != '0 && m_axi_bid_i == '0)
  `VN_ASSUME(env_start_idle, start_i |-> idle && !open_q)
  `VN_ASSUME(env_clear_idle, clear_i |-> idle)
  `VN_ASSUME(env_entry_open, entry_valid_i |-> open_q)
  `VN_ASSUME(env_entry_hold, entry_wait_q |-> entry_valid_i && entry_i == entry_q)
  `VN_ASSUME(env_entry_full, entry_valid_i && !entry_i.eor |-> 32'(entry_i.nvalid) == VEC_SAMPLES)
  `VN_ASSUME(env_entry_nvalid, entry_valid_i |-> 32'(entry_i.nvalid) <= VEC_SAMPLES)

  // handshakes
  `VN_ASSERT(wdma_aw_hold, aw_wait_q |-> awvalid && awaddr == awaddr_q && awlen == awlen_q)
  `VN_ASSERT(wdma_w_hold,
             w_wait_q |-> wvalid && wdata == wdata_q && wstrb == wstrb_q && wlast == wlast_q)
  `VN_ASSERT(wdma_aw_4k,
             awvalid |-> 32'(awaddr[11:6]) + 32'(awlen) < 64 && 32'(awlen) < BURST_BEATS)
  `VN_ASSERT(wdma_bready, reset_done_q |-> bready)

  // bursts
  `VN_ASSERT(wdma_outstanding, 32'(b_owed) + 32'(awvalid) <= MAX_OUTSTANDING)
  `VN_ASSERT(
      wdma_w_after_aw,
      wvalid |-> (aw_ahead != '0 && 32'(aw_ahead) <= MAX_OUTSTANDING) || (aw_ahead == '0 && awvalid))
  `VN_ASSERT(wdma_w_length,
             watch_w |-> beat_q <= 5'(watch_len) && wlast == (beat_q == 5'(watch_len)))
  `VN_ASSERT(
      wdma_w_behind,
      (32'(aw_ahead) <= MAX_OUTSTANDING && 32'(b_owed) >= 32'(aw_ahead)) || (aw_ahead == '1 && awvalid))
  `VN_ASSERT(wdma_done, done |-> b_owed == '0 && aw_ahead == '0 && beat_q == '0 && !awvalid)
  `VN_ASSERT(wdma_idle,
             idle |-> b_owed == '0 && aw_ahead == '0 && beat_q == '0 && !awvalid && !wvalid)

`ifdef FORMAL
  vn_formal_start #(
      .WATCH_W(TALLY_W)
  ) u_start (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .watch_i(watch_i)
  );

  always_comb begin
    if (m_axi_bvalid_i) begin
      assume (b_open != '0 && m_axi_bid_i == '0);
    end
    if (start_i) begin
      assume (idle && !open_q);
    end
    if (clear_i) begin
      assume (idle);
    end
    if (entry_valid_i) begin
      assume (open_q && 32'(entry_i.nvalid) <= VEC_SAMPLES);
      if (!entry_i.eor) begin
        assume (32'(entry_i.nvalid) == VEC_SAMPLES);
      end
    end
    if (rst_ni && entry_wait_q) begin
      assume (entry_valid_i && entry_i == entry_q);
    end
  end

  // where the bursts live in the unit: loaded into the AW register, queued for W, and beats in
  // the two-entry W output stage
  localparam int unsigned WQ_PTR_W = $clog2(MAX_OUTSTANDING);
  localparam int unsigned LEN_W = $clog2(BURST_BEATS);

  logic [ TALLY_W-1:0] loaded;
  logic                out_first_last;
  logic                out_second_last;
  logic [ TALLY_W-1:0] out_lasts;
  logic [ TALLY_W-1:0] watch_offset;
  logic [ TALLY_W-1:0] queue_offset;
  logic [WQ_PTR_W-1:0] watch_slot;
  logic [   LEN_W-1:0] watch_queue_len;

  assign loaded = aw_count_q + TALLY_W'(awvalid);
  assign out_first_last = u_dut.u_wout.store_q[u_dut.u_wout.rd_ptr_q][0];
  assign out_second_last = u_dut.u_wout.store_q[!u_dut.u_wout.rd_ptr_q][0];
  assign out_lasts = TALLY_W'(u_dut.wout_count != '0 && out_first_last) +
                     TALLY_W'(u_dut.wout_count == 2'd2 && out_second_last);
  assign watch_offset = watch_i - w_count_q;
  assign queue_offset = watch_offset - out_lasts;
  assign watch_slot = u_dut.u_wburst_fifo.rd_ptr_q + WQ_PTR_W'(queue_offset);
  assign watch_queue_len = LEN_W'(u_dut.u_wburst_fifo.store_q[watch_slot]);

  always_comb begin
    if (rst_ni) begin
      link_watch_len_f : assert (32'(watch_len_q) < BURST_BEATS);
      link_outstanding_f : assert (32'(u_dut.outst_q) == 32'(b_owed) + 32'(awvalid));
      link_bursts_f :
      assert (TALLY_W'(loaded - w_count_q) == TALLY_W'(u_dut.wq_count) + out_lasts &&
              32'(u_dut.wout_count) <= 2);
      link_watch_queued_f :
      assert (!(watch_offset < TALLY_W'(loaded - w_count_q) &&
                queue_offset < TALLY_W'(u_dut.wq_count)) ||
              32'(watch_queue_len) == 32'(watch_len));
      link_watch_out_f :
      assert (!(watch_offset == '0 && u_dut.wout_count != '0) ||
              (out_first_last == (beat_q == 5'(watch_len)) && beat_q <= 5'(watch_len) &&
               (u_dut.wout_count != 2'd2 || out_first_last ||
                out_second_last == (beat_q + 1'b1 == 5'(watch_len)))));
      link_watch_next_f :
      assert (!(watch_offset == TALLY_W'(1) && u_dut.wout_count == 2'd2 && out_first_last) ||
              out_second_last == (watch_len == '0));
      link_fifo_pointers_f :
      assert (u_dut.u_wburst_fifo.wr_ptr_q ==
              u_dut.u_wburst_fifo.rd_ptr_q + WQ_PTR_W'(u_dut.wq_count) &&
              32'(u_dut.wq_count) <= MAX_OUTSTANDING &&
              u_dut.u_wout.wr_ptr_q == u_dut.u_wout.rd_ptr_q + 1'(u_dut.wout_count));
      link_head_beats_f :
      assert ((out_lasts != '0 ||
               32'(u_dut.wbeat_q) == 32'(beat_q) + 32'(u_dut.wout_count)) &&
              (out_lasts == '0 ||
               u_dut.wbeat_q == ((u_dut.wout_count == 2'd2 && out_first_last &&
                                  !out_second_last) ? LEN_W'(1) : LEN_W'(0))) &&
              (u_dut.wq_count != '0 || u_dut.wbeat_q == '0) &&
              (loaded != w_count_q || (beat_q == '0 && u_dut.wout_count == '0)));
      link_head_len_f : assert (u_dut.wq_count == '0 || u_dut.wbeat_q <= u_dut.wq_head.len);
      link_head_watch_f :
      assert (!(queue_offset == '0 && u_dut.wq_count != '0 &&
                watch_offset < TALLY_W'(loaded - w_count_q)) ||
              32'(u_dut.wbeat_q) <= 32'(watch_len));
    end
  end

  always_comb begin
    if (rst_ni) begin
      wdma_aw_hold_f : assert (!aw_wait_q || (awvalid && awaddr == awaddr_q && awlen == awlen_q));
      wdma_w_hold_f :
      assert (!w_wait_q || (wvalid && wdata == wdata_q && wstrb == wstrb_q && wlast == wlast_q));
      wdma_aw_4k_f :
      assert (!awvalid || (32'(awaddr[11:6]) + 32'(awlen) < 64 && 32'(awlen) < BURST_BEATS));
      wdma_bready_f : assert (!reset_done_q || bready);
      wdma_outstanding_f : assert (32'(b_owed) + 32'(awvalid) <= MAX_OUTSTANDING);
      wdma_w_after_aw_f :
      assert (!wvalid || (aw_ahead != '0 && 32'(aw_ahead) <= MAX_OUTSTANDING) ||
              (aw_ahead == '0 && awvalid));
      wdma_w_length_f :
      assert (!watch_w || (beat_q <= 5'(watch_len) && wlast == (beat_q == 5'(watch_len))));
      wdma_w_behind_f :
      assert ((32'(aw_ahead) <= MAX_OUTSTANDING && 32'(b_owed) >= 32'(aw_ahead)) ||
              (aw_ahead == '1 && awvalid));
      wdma_done_f : assert (!done || (b_owed == '0 && aw_ahead == '0 && beat_q == '0 && !awvalid));
      wdma_idle_f :
      assert (!idle || (b_owed == '0 && aw_ahead == '0 && beat_q == '0 && !awvalid && !wvalid));
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover_three_in_flight : cover (covers[0]);
      cover_single_beat : cover (covers[1]);
      cover_four_beats : cover (covers[2]);
      cover_w_before_aw : cover (covers[3]);
      cover_done : cover (covers[4]);
    end
  end
`endif

endmodule
