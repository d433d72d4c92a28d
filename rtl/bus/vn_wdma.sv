`include "vn_assert.svh"

module vn_wdma
  import vn_eq_pkg::*;
(
    input logic     clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input logic     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic     clear_i,
    input logic     start_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the two destination addresses are read
    input vn_desc_t desc_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic     abort_i,

    input  logic           entry_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // start, error, lock and slip flags are not written to memory
    input  vn_outq_entry_t entry_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic           entry_ready_o,

    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,
    output logic [  AXI_ID_W-1:0] m_axi_awid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic [           3:0] m_axi_awcache_o,
    output logic [           2:0] m_axi_awprot_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,
    output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    input  logic                  m_axi_bvalid_i,
    output logic                  m_axi_bready_o,
    input  logic [  AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [           1:0] m_axi_bresp_i,

    output logic wr_err_o,
    output logic done_o,
    output logic idle_o
);

  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - $clog2(BEAT_BYTES);
  localparam int unsigned BURST_W = $clog2(BURST_BEATS);
  localparam int unsigned BURST_COUNT_W = $clog2(BURST_BEATS + 1);
  localparam int unsigned OUTST_COUNT_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int unsigned SYM_BYTES = 8;
  localparam int unsigned DEC_BYTES = 2;
  localparam int unsigned VEC_SYM_W = VEC_SYMBOLS * SYM_BYTES * 8;
  localparam int unsigned VEC_DEC_W = VEC_SYMBOLS * DEC_BYTES * 8;
  localparam int unsigned DEC_SLOTS = AXI_DATA_W / VEC_DEC_W;
  localparam int unsigned DEC_SLOT_W = $clog2(DEC_SLOTS);
  localparam int unsigned NSYM_W = $clog2(VEC_SYMBOLS + 1);

  // region 0 holds symbols, region 1 decisions
  localparam int unsigned REGIONS = 2;
  localparam int unsigned REGION_DEPTH = 32;
  localparam int unsigned REGION_COUNT_W = $clog2(REGION_DEPTH + 1);

  typedef struct packed {
    logic [BEAT_BYTES_W-1:0] nbytes;
    logic [AXI_DATA_W-1:0]   data;
  } packed_beat_t;

  typedef struct packed {
    logic               region;
    logic [BURST_W-1:0] len;
  } wburst_t;

  // record state
  logic                                                 running_q;
  logic                                                 eor_seen_q;
  logic                                                 aborting_q;
  logic                                                 err_seen_q;
  logic                                                 wr_err_q;
  logic                                                 done_q;
  logic                                                 done_now;

  // packing
  logic                                                 take;
  logic                                                 pack;
  logic         [       NSYM_W-1:0]                     nsym;
  logic         [    VEC_SYM_W-1:0]                     sym_vec;
  logic         [    VEC_DEC_W-1:0]                     dec_vec;
  logic                                                 sym_half_q;
  logic         [    VEC_SYM_W-1:0]                     sym_hold_q;
  logic         [   DEC_SLOT_W-1:0]                     dec_slot_q;
  logic         [    DEC_SLOTS-2:0][     VEC_DEC_W-1:0] dec_hold_q;
  packed_beat_t [      REGIONS-1:0]                     region_in;
  logic         [      REGIONS-1:0]                     region_push;

  // region buffers
  packed_beat_t [      REGIONS-1:0]                     region_head;
  logic         [      REGIONS-1:0]                     region_full;
  logic         [      REGIONS-1:0]                     region_empty;
  logic         [      REGIONS-1:0]                     region_pop;
  logic         [      REGIONS-1:0][REGION_COUNT_W-1:0] region_count;

  // burst formation
  logic         [      REGIONS-1:0][   BEAT_ADDR_W-1:0] next_beat_q;
  logic         [      REGIONS-1:0][REGION_COUNT_W-1:0] unissued_q;
  logic         [      REGIONS-1:0][ BURST_COUNT_W-1:0] burst_room;
  logic         [      REGIONS-1:0][ BURST_COUNT_W-1:0] burst_len;
  logic         [      REGIONS-1:0]                     burst_ready;
  logic                                                 prio_q;
  logic                                                 grant;
  logic                                                 aw_load;
  logic                                                 aw_accept;
  logic                                                 aw_valid_q;
  logic         [  BEAT_ADDR_W-1:0]                     aw_beat_q;
  logic         [      BURST_W-1:0]                     aw_len_q;
  logic         [OUTST_COUNT_W-1:0]                     outst_q;

  // write data order
  wburst_t                                              wq_in;
  wburst_t                                              wq_head;
  logic                                                 wq_full;
  logic                                                 wq_empty;
  logic                                                 wq_pop;
  logic         [OUTST_COUNT_W-1:0]                     wq_count;
  logic         [      BURST_W-1:0]                     wbeat_q;
  logic                                                 w_take;
  logic                                                 w_last;
  packed_beat_t                                         w_beat;

  // write data output
  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } wout_t;

  wout_t       wout_in;
  wout_t       wout_head;
  logic        wout_full;
  logic        wout_empty;
  logic  [1:0] wout_count;

  logic        bready_q;
  logic        b_take;

  assign take = entry_valid_i && entry_ready_o;
  assign pack = take && !aborting_q;

  assign entry_ready_o = aborting_q ||
                         (running_q && !eor_seen_q && !region_full[0] && !region_full[1]);

  // entry layout
  always_comb begin
    nsym = NSYM_W'((32'(entry_i.nvalid) + 1) / 2);
    for (int s = 0; s < VEC_SYMBOLS; s++) begin
      sym_vec[64*s+:16]    = entry_i.sym[0][s].re;
      sym_vec[64*s+16+:16] = entry_i.sym[0][s].im;
      sym_vec[64*s+32+:16] = entry_i.sym[1][s].re;
      sym_vec[64*s+48+:16] = entry_i.sym[1][s].im;
      dec_vec[16*s+:8]     = entry_i.dec[0][s];
      dec_vec[16*s+8+:8]   = entry_i.dec[1][s];
    end
  end

  // symbol beats, two entries each
  always_comb begin
    region_in[0].data = {sym_vec, sym_half_q ? sym_hold_q : sym_vec};
    region_in[0].nbytes = BEAT_BYTES_W'(sym_half_q ? VEC_SYM_W / 8 : 0) +
                          BEAT_BYTES_W'(SYM_BYTES * nsym);
    region_push[0] = pack && (sym_half_q || (entry_i.eor && nsym != '0));
  end

  // decision beats, eight entries each
  always_comb begin
    for (int k = 0; k < DEC_SLOTS - 1; k++) begin
      region_in[1].data[VEC_DEC_W*k+:VEC_DEC_W] =
          (dec_slot_q == DEC_SLOT_W'(k)) ? dec_vec : dec_hold_q[k];
    end
    region_in[1].data[VEC_DEC_W*(DEC_SLOTS-1)+:VEC_DEC_W] = dec_vec;
    region_in[1].nbytes = BEAT_BYTES_W'(VEC_DEC_W / 8 * 32'(dec_slot_q)) +
                          BEAT_BYTES_W'(DEC_BYTES * nsym);
    region_push[1] = pack && ((dec_slot_q == DEC_SLOT_W'(DEC_SLOTS - 1)) ||
                              (entry_i.eor && (dec_slot_q != '0 || nsym != '0)));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sym_half_q <= 1'b0;
      dec_slot_q <= '0;
    end else if (clear_i || start_i) begin
      sym_half_q <= 1'b0;
      dec_slot_q <= '0;
    end else if (pack) begin
      sym_half_q <= !entry_i.eor && !sym_half_q;
      dec_slot_q <= entry_i.eor ? '0 : dec_slot_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pack && !sym_half_q) begin
      sym_hold_q <= sym_vec;
    end
    for (int k = 0; k < DEC_SLOTS - 1; k++) begin
      if (pack && dec_slot_q == DEC_SLOT_W'(k)) begin
        dec_hold_q[k] <= dec_vec;
      end
    end
  end

  // region buffers
  for (genvar r = 0; r < REGIONS; r++) begin : g_region
    vn_fifo_sp #(
        .WIDTH($bits(packed_beat_t)),
        .DEPTH(REGION_DEPTH)
    ) u_buffer (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(clear_i || start_i),
        .push_i (region_push[r]),
        .data_i (region_in[r]),
        .full_o (region_full[r]),
        .pop_i  (region_pop[r]),
        .data_o (region_head[r]),
        .empty_o(region_empty[r]),
        .count_o(region_count[r])
    );
  end

  // burst formation
  always_comb begin
    for (int r = 0; r < REGIONS; r++) begin
      burst_room[r] = BURST_COUNT_W'(BURST_BEATS) - BURST_COUNT_W'(next_beat_q[r][BURST_W-1:0]);
      if (32'(unissued_q[r]) >= 32'(burst_room[r])) begin
        burst_len[r]   = burst_room[r];
        burst_ready[r] = 1'b1;
      end else begin
        burst_len[r]   = BURST_COUNT_W'(unissued_q[r]);
        burst_ready[r] = eor_seen_q && (unissued_q[r] != '0);
      end
    end

    grant = burst_ready[1] && (prio_q || !burst_ready[0]);
  end

  assign aw_accept = aw_valid_q && m_axi_awready_i;
  assign aw_load = running_q && !aborting_q && (burst_ready != '0) &&
                   (!aw_valid_q || m_axi_awready_i) &&
                   (outst_q < OUTST_COUNT_W'(MAX_OUTSTANDING)) && !wq_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q  <= 1'b0;
      aw_beat_q   <= '0;
      aw_len_q    <= '0;
      next_beat_q <= '0;
      unissued_q  <= '0;
      prio_q      <= 1'b0;
    end else if (clear_i) begin
      aw_valid_q  <= 1'b0;
      aw_beat_q   <= '0;
      aw_len_q    <= '0;
      next_beat_q <= '0;
      unissued_q  <= '0;
      prio_q      <= 1'b0;
    end else begin
      if (aw_load) begin
        aw_valid_q <= 1'b1;
        aw_beat_q  <= next_beat_q[grant];
        aw_len_q   <= BURST_W'(burst_len[grant] - 1'b1);
        prio_q     <= !grant;
      end else if (aw_accept) begin
        aw_valid_q <= 1'b0;
      end

      if (start_i) begin
        next_beat_q[0] <= desc_i.dst_sym_addr[AXI_ADDR_W-1:$clog2(BEAT_BYTES)];
        next_beat_q[1] <= desc_i.dst_dec_addr[AXI_ADDR_W-1:$clog2(BEAT_BYTES)];
        unissued_q     <= '0;
      end else if (aborting_q || abort_i) begin
        unissued_q <= '0;
      end else begin
        for (int r = 0; r < REGIONS; r++) begin
          if (aw_load && grant == 1'(r)) begin
            next_beat_q[r] <= {next_beat_q[r][BEAT_ADDR_W-1:BURST_W] + 1'b1, {BURST_W{1'b0}}};
            unissued_q[r]  <= unissued_q[r] + REGION_COUNT_W'(region_push[r]) -
                              REGION_COUNT_W'(burst_len[r]);
          end else begin
            unissued_q[r] <= unissued_q[r] + REGION_COUNT_W'(region_push[r]);
          end
        end
      end
    end
  end

  assign m_axi_awvalid_o = aw_valid_q;
  assign m_axi_awid_o    = '0;
  assign m_axi_awaddr_o  = {aw_beat_q, {$clog2(BEAT_BYTES) {1'b0}}};
  assign m_axi_awlen_o   = AXI_LEN_W'(aw_len_q);
  assign m_axi_awsize_o  = 3'($clog2(BEAT_BYTES));
  assign m_axi_awburst_o = 2'b01;
  assign m_axi_awcache_o = 4'b0011;
  assign m_axi_awprot_o  = 3'b000;

  // bursts in AW order
  assign wq_in.region = grant;
  assign wq_in.len    = BURST_W'(burst_len[grant] - 1'b1);

  vn_fifo_flop #(
      .WIDTH($bits(wburst_t)),
      .DEPTH(MAX_OUTSTANDING)
  ) u_wburst_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .push_i (aw_load),
      .data_i (wq_in),
      .full_o (wq_full),
      .pop_i  (wq_pop),
      .data_o (wq_head),
      .empty_o(wq_empty),
      .count_o(wq_count)
  );

  // write data from the region of the head burst
  assign w_beat = region_head[wq_head.region];
  assign w_take = !wq_empty && !region_empty[wq_head.region] && !wout_full;
  assign w_last = (wbeat_q == wq_head.len);
  assign wq_pop = w_take && w_last;

  always_comb begin
    region_pop = '0;
    region_pop[wq_head.region] = w_take;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wbeat_q <= '0;
    end else if (clear_i) begin
      wbeat_q <= '0;
    end else if (w_take) begin
      wbeat_q <= w_last ? '0 : wbeat_q + 1'b1;
    end
  end

  always_comb begin
    wout_in.data = w_beat.data;
    wout_in.last = w_last;
    for (int i = 0; i < AXI_STRB_W; i++) begin
      wout_in.strb[i] = (32'(w_beat.nbytes) > i);
    end
  end

  // two-entry output stage keeps WREADY off the region buffers
  vn_fifo_flop #(
      .WIDTH($bits(wout_t)),
      .DEPTH(2)
  ) u_wout (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .push_i (w_take),
      .data_i (wout_in),
      .full_o (wout_full),
      .pop_i  (m_axi_wvalid_o && m_axi_wready_i),
      .data_o (wout_head),
      .empty_o(wout_empty),
      .count_o(wout_count)
  );

  assign m_axi_wvalid_o = !wout_empty;
  assign m_axi_wdata_o = wout_head.data;
  assign m_axi_wstrb_o = wout_head.strb;
  assign m_axi_wlast_o = wout_head.last;

  // responses and record end
  assign b_take = m_axi_bvalid_i && bready_q;
  assign done_now = running_q && eor_seen_q && !aborting_q && (unissued_q == '0) &&
                    !aw_valid_q && wq_empty && wout_empty && (outst_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q   <= 1'b0;
      outst_q    <= '0;
      running_q  <= 1'b0;
      eor_seen_q <= 1'b0;
      aborting_q <= 1'b0;
      err_seen_q <= 1'b0;
      wr_err_q   <= 1'b0;
      done_q     <= 1'b0;
    end else if (clear_i) begin
      bready_q   <= 1'b1;
      outst_q    <= '0;
      running_q  <= 1'b0;
      eor_seen_q <= 1'b0;
      aborting_q <= 1'b0;
      err_seen_q <= 1'b0;
      wr_err_q   <= 1'b0;
      done_q     <= 1'b0;
    end else begin
      bready_q <= 1'b1;

      if (aw_load && !b_take) begin
        outst_q <= outst_q + 1'b1;
      end else if (b_take && !aw_load) begin
        outst_q <= outst_q - 1'b1;
      end

      wr_err_q <= b_take && m_axi_bresp_i[1] && !err_seen_q;
      done_q   <= done_now;

      if (start_i) begin
        running_q  <= 1'b1;
        eor_seen_q <= 1'b0;
        aborting_q <= 1'b0;
        err_seen_q <= 1'b0;
      end else begin
        if (abort_i || done_now) begin
          running_q <= 1'b0;
        end
        if (abort_i) begin
          aborting_q <= 1'b1;
        end
        if (pack && entry_i.eor) begin
          eor_seen_q <= 1'b1;
        end
        if (b_take && m_axi_bresp_i[1]) begin
          err_seen_q <= 1'b1;
        end
      end
    end
  end

  assign m_axi_bready_o = bready_q;
  assign wr_err_o       = wr_err_q;
  assign done_o         = done_q;
  assign idle_o         = !running_q && !aw_valid_q && wq_empty && wout_empty && (outst_q == '0);

  // write channels
  `VN_ASSERT_HANDSHAKE(aw, m_axi_awvalid_o, m_axi_awready_i, {m_axi_awaddr_o, m_axi_awlen_o,
                                                              m_axi_awsize_o, m_axi_awburst_o})
  `VN_ASSERT_HANDSHAKE(w, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wstrb_o,
                                                           m_axi_wlast_o})
  `VN_ASSERT(aw_in_4k, !m_axi_awvalid_o || (32'(m_axi_awaddr_o[11:6]) + 32'(m_axi_awlen_o) < 64))
  `VN_ASSERT(b_only_when_expected, m_axi_bvalid_i |-> outst_q != '0)
  `VN_ASSERT(b_id_zero, m_axi_bvalid_i |-> m_axi_bid_i == '0)
  `VN_ASSERT(b_known, m_axi_bvalid_i |-> !$isunknown(m_axi_bresp_i))
  `VN_ASSERT(strobe_not_empty, m_axi_wvalid_o |-> m_axi_wstrb_o[0])
  `VN_ASSERT_KNOWN(valid_known, {m_axi_awvalid_o, m_axi_wvalid_o})

  // beat accounting
  `VN_ASSERT(outstanding_bound, 32'(outst_q) <= MAX_OUTSTANDING)
  `VN_ASSERT(bursts_behind_outstanding, 32'(wq_count) <= 32'(outst_q))
  `VN_ASSERT(unissued_held_sym, unissued_q[0] <= region_count[0])
  `VN_ASSERT(unissued_held_dec, unissued_q[1] <= region_count[1])
  `VN_ASSERT(issued_data_present, w_take |-> !region_empty[wq_head.region])
  `VN_ASSERT(no_push_when_full,
             !(region_push[0] && region_full[0]) && !(region_push[1] && region_full[1]))
  `VN_ASSERT(wout_bound, wout_count <= 2'd2)

  // entries
  `VN_ASSERT(entry_hold, entry_valid_i && !entry_ready_o && !clear_i |=> entry_valid_i && $stable
                         (entry_i))
  `VN_ASSERT(full_entry_before_eor, pack && !entry_i.eor |-> 32'(entry_i.nvalid) == VEC_SAMPLES)
  `VN_ASSERT(start_when_idle, start_i |-> idle_o)
  `VN_ASSERT(clear_when_idle, clear_i |-> idle_o)
  `VN_ASSERT_KNOWN(control_known, {start_i, abort_i, clear_i, entry_valid_i})

  `VN_COVER(outstanding_full, 32'(outst_q) == MAX_OUTSTANDING)
  `VN_COVER(both_regions_ready, burst_ready == '1)
  `VN_COVER(abort_with_writes, abort_i && outst_q != '0)
  `VN_COVER(empty_end, pack && entry_i.eor && entry_i.nvalid == '0)

endmodule
