`include "vn_assert.svh"

module vn_rdma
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
    // only the source address and length are read
    input vn_desc_t desc_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic     stop_i,

    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,
    output logic [  AXI_ID_W-1:0] m_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen_o,
    output logic [           2:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,
    output logic [           3:0] m_axi_arcache_o,
    output logic [           2:0] m_axi_arprot_o,
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o,
    input  logic [  AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,

    output logic     beat_valid_o,
    output vn_beat_t beat_o,
    input  logic     beat_ready_i,
    output logic     rd_err_o,
    output logic     idle_o
);

  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - $clog2(BEAT_BYTES);
  localparam int unsigned REC_BEATS_W = REC_LEN_W - $clog2(BEAT_BYTES) + 1;
  localparam int unsigned LAND_DEPTH = 256;
  localparam int unsigned LAND_COUNT_W = $clog2(LAND_DEPTH + 1);
  localparam int unsigned BURST_W = $clog2(BURST_BEATS);
  localparam int unsigned BURST_COUNT_W = $clog2(BURST_BEATS + 1);
  localparam int unsigned OUTST_COUNT_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int unsigned ROOM_W = LAND_COUNT_W + 1;

  // record state
  logic                         input_open_q;
  logic                         final_pending_q;
  logic                         final_err_q;
  logic     [  BEAT_ADDR_W-1:0] next_beat_q;
  logic     [  REC_BEATS_W-1:0] req_left_q;
  logic     [  REC_BEATS_W-1:0] rcv_left_q;
  logic                         rcv_one_q;
  logic     [ BEAT_BYTES_W-1:0] last_nbytes_q;
  logic     [  REC_BEATS_W-1:0] start_beats;

  // read address register
  logic                         ar_valid_q;
  logic     [  BEAT_ADDR_W-1:0] ar_beat_q;
  logic     [      BURST_W-1:0] ar_len_q;
  logic     [BURST_COUNT_W-1:0] burst_room;
  logic     [BURST_COUNT_W-1:0] burst_len;
  logic                         ar_load;
  logic                         ar_accept;

  // beats issued and not yet taken from the read register
  logic     [ LAND_COUNT_W-1:0] pend_beats_q;
  logic     [       ROOM_W-1:0] reserved;

  // burst lengths in flight
  logic                         len_push;
  logic                         len_pop;
  logic     [      BURST_W-1:0] head_len;
  logic                         len_empty;
  logic                         len_full;
  logic     [OUTST_COUNT_W-1:0] len_count;
  logic     [      BURST_W-1:0] beat_in_burst_q;
  logic                         burst_end;

  // read data register
  logic                         rready_q;
  logic                         r_valid_q;
  logic     [   AXI_DATA_W-1:0] r_data_q;
  logic                         r_err_q;
  logic                         r_last_q;

  logic                         taking;
  logic                         take_data;
  logic                         take_err;
  logic                         stop_now;
  logic                         rd_err_q;

  // landing buffer
  logic                         land_push;
  vn_beat_t                     land_in;
  logic                         land_full;
  logic                         land_empty;
  logic     [ LAND_COUNT_W-1:0] land_count;
  logic                         land_pop;

  assign start_beats = REC_BEATS_W'(desc_i.length[REC_LEN_W-1:6]) +
                       REC_BEATS_W'(desc_i.length[5:0] != '0);

  // burst size
  always_comb begin
    burst_room = BURST_COUNT_W'(BURST_BEATS) - BURST_COUNT_W'(next_beat_q[BURST_W-1:0]);
    if (req_left_q < REC_BEATS_W'(burst_room)) begin
      burst_len = BURST_COUNT_W'(req_left_q);
    end else begin
      burst_len = burst_room;
    end
  end

  assign reserved = ROOM_W'(pend_beats_q) + ROOM_W'(land_count) + ROOM_W'(burst_len);

  assign ar_accept = ar_valid_q && m_axi_arready_i;
  assign ar_load = input_open_q && !stop_i && !take_err && (req_left_q != '0) &&
                   (!ar_valid_q || m_axi_arready_i) &&
                   (OUTST_COUNT_W'(len_count) + OUTST_COUNT_W'(ar_valid_q) <
                    OUTST_COUNT_W'(MAX_OUTSTANDING)) &&
                   (reserved <= ROOM_W'(LAND_DEPTH));

  // read address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_beat_q  <= '0;
      ar_len_q   <= '0;
    end else if (clear_i) begin
      ar_valid_q <= 1'b0;
      ar_beat_q  <= '0;
      ar_len_q   <= '0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
      ar_beat_q  <= next_beat_q;
      ar_len_q   <= BURST_W'(burst_len - 1'b1);
    end else if (ar_accept) begin
      ar_valid_q <= 1'b0;
    end
  end

  assign m_axi_arvalid_o = ar_valid_q;
  assign m_axi_arid_o    = '0;
  assign m_axi_araddr_o  = {ar_beat_q, {$clog2(BEAT_BYTES) {1'b0}}};
  assign m_axi_arlen_o   = AXI_LEN_W'(ar_len_q);
  assign m_axi_arsize_o  = 3'($clog2(BEAT_BYTES));
  assign m_axi_arburst_o = 2'b01;
  assign m_axi_arcache_o = 4'b0011;
  assign m_axi_arprot_o  = 3'b000;

  // burst lengths for the beat count
  assign len_push = ar_accept;
  assign len_pop  = r_valid_q && burst_end;

  vn_fifo_flop #(
      .WIDTH(BURST_W),
      .DEPTH(MAX_OUTSTANDING)
  ) u_len_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .push_i (len_push),
      .data_i (ar_len_q),
      .full_o (len_full),
      .pop_i  (len_pop),
      .data_o (head_len),
      .empty_o(len_empty),
      .count_o(len_count)
  );

  assign burst_end = (beat_in_burst_q == head_len);

  // read data register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q  <= 1'b0;
      r_valid_q <= 1'b0;
      r_err_q   <= 1'b0;
      r_last_q  <= 1'b0;
    end else begin
      rready_q  <= 1'b1;
      r_valid_q <= m_axi_rvalid_i && rready_q && !clear_i;
      r_err_q   <= m_axi_rresp_i[1];
      r_last_q  <= m_axi_rlast_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_rvalid_i && rready_q) begin
      r_data_q <= m_axi_rdata_i;
    end
  end

  assign m_axi_rready_o = rready_q;

  // the input ends at the first failed beat, at stop, or at the last beat; a beat
  // already registered when stop rises arrived before it and is still delivered
  assign stop_now  = stop_i && input_open_q;
  assign taking    = r_valid_q && input_open_q;
  assign take_data = taking && !r_err_q;
  assign take_err  = taking && r_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      input_open_q    <= 1'b0;
      final_pending_q <= 1'b0;
      final_err_q     <= 1'b0;
      next_beat_q     <= '0;
      req_left_q      <= '0;
      rcv_left_q      <= '0;
      rcv_one_q       <= 1'b0;
      last_nbytes_q   <= '0;
      pend_beats_q    <= '0;
      beat_in_burst_q <= '0;
      rd_err_q        <= 1'b0;
    end else if (clear_i) begin
      input_open_q    <= 1'b0;
      final_pending_q <= 1'b0;
      final_err_q     <= 1'b0;
      next_beat_q     <= '0;
      req_left_q      <= '0;
      rcv_left_q      <= '0;
      rcv_one_q       <= 1'b0;
      last_nbytes_q   <= '0;
      pend_beats_q    <= '0;
      beat_in_burst_q <= '0;
      rd_err_q        <= 1'b0;
    end else begin
      rd_err_q <= take_err;

      if (start_i) begin
        input_open_q <= (start_beats != '0);
        final_pending_q <= (start_beats == '0);
        final_err_q <= 1'b0;
        next_beat_q <= desc_i.src_addr[AXI_ADDR_W-1:$clog2(BEAT_BYTES)];
        req_left_q <= start_beats;
        rcv_left_q <= start_beats;
        rcv_one_q <= (start_beats == REC_BEATS_W'(1));
        last_nbytes_q   <= (desc_i.length[5:0] == '0) ? BEAT_BYTES_W'(BEAT_BYTES) :
                                                         BEAT_BYTES_W'(desc_i.length[5:0]);
      end else begin
        if (take_err || (stop_now && !(take_data && rcv_one_q))) begin
          input_open_q    <= 1'b0;
          final_pending_q <= 1'b1;
          final_err_q     <= 1'b1;
        end else if (take_data && rcv_one_q) begin
          input_open_q <= 1'b0;
        end else if (final_pending_q && !land_full) begin
          final_pending_q <= 1'b0;
        end

        if (ar_load) begin
          next_beat_q <= {next_beat_q[BEAT_ADDR_W-1:BURST_W] + 1'b1, {BURST_W{1'b0}}};
          req_left_q  <= req_left_q - REC_BEATS_W'(burst_len);
        end

        if (take_data) begin
          rcv_left_q <= rcv_left_q - 1'b1;
          rcv_one_q  <= (rcv_left_q == REC_BEATS_W'(2));
        end
      end

      if (ar_load && !r_valid_q) begin
        pend_beats_q <= pend_beats_q + LAND_COUNT_W'(burst_len);
      end else if (ar_load && r_valid_q) begin
        pend_beats_q <= pend_beats_q + LAND_COUNT_W'(burst_len) - 1'b1;
      end else if (r_valid_q) begin
        pend_beats_q <= pend_beats_q - 1'b1;
      end

      if (r_valid_q) begin
        beat_in_burst_q <= burst_end ? '0 : beat_in_burst_q + 1'b1;
      end
    end
  end

  assign rd_err_o = rd_err_q;

  // landing buffer
  always_comb begin
    land_in = '0;
    if (take_data) begin
      land_in.data   = r_data_q;
      land_in.nbytes = rcv_one_q ? last_nbytes_q : BEAT_BYTES_W'(BEAT_BYTES);
      land_in.last   = rcv_one_q;
    end else begin
      land_in.last = 1'b1;
      land_in.err  = final_err_q;
    end
  end

  assign land_push = take_data || (final_pending_q && !land_full);
  assign land_pop  = beat_valid_o && beat_ready_i;

  vn_fifo_sp #(
      .WIDTH($bits(vn_beat_t)),
      .DEPTH(LAND_DEPTH)
  ) u_landing (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .push_i (land_push),
      .data_i (land_in),
      .full_o (land_full),
      .pop_i  (land_pop),
      .data_o (beat_o),
      .empty_o(land_empty),
      .count_o(land_count)
  );

  assign beat_valid_o = !land_empty;

  assign idle_o = !input_open_q && !final_pending_q && !ar_valid_q && (pend_beats_q == '0);

  // read address channel
  `VN_ASSERT_HANDSHAKE(ar, m_axi_arvalid_o, m_axi_arready_i, {m_axi_araddr_o, m_axi_arlen_o,
                                                              m_axi_arsize_o, m_axi_arburst_o})
  `VN_ASSERT(ar_in_4k, !m_axi_arvalid_o || (32'(m_axi_araddr_o[11:6]) + 32'(m_axi_arlen_o) < 64))
  `VN_ASSERT_KNOWN(ar_valid_known, m_axi_arvalid_o)

  // read data channel
  `VN_ASSERT(r_only_when_expected, m_axi_rvalid_i |-> !len_empty)
  `VN_ASSERT(r_id_zero, m_axi_rvalid_i |-> m_axi_rid_i == '0)
  `VN_ASSERT(r_known, m_axi_rvalid_i |-> !$isunknown({m_axi_rresp_i, m_axi_rlast_i}))
  `VN_ASSERT(rlast_on_burst_end, r_valid_q |-> r_last_q == burst_end)

  // beat accounting
  `VN_ASSERT(outstanding_bound, 32'(len_count) + 32'(ar_valid_q) <= MAX_OUTSTANDING)
  `VN_ASSERT(no_len_push_when_full, !(len_push && len_full))
  // once the input has ended, the final beat may sit beside beats still to be discarded
  `VN_ASSERT(landing_covers_reads,
             !input_open_q || 32'(pend_beats_q) + 32'(land_count) <= LAND_DEPTH)
  `VN_ASSERT(pending_covers_bursts, 32'(pend_beats_q) >= 32'(len_count) + 32'(ar_valid_q))
  `VN_ASSERT(data_never_dropped, !(take_data && land_full))
  `VN_ASSERT(received_le_requested, rcv_left_q >= req_left_q)

  // beats to ingest
  `VN_ASSERT(beat_hold, beat_valid_o && !beat_ready_i && !clear_i |=> beat_valid_o && $stable
                        (beat_o))
  `VN_ASSERT(err_beat_is_last, beat_valid_o && beat_o.err |-> beat_o.last && beat_o.nbytes == '0)

  // sequencing
  `VN_ASSERT(start_when_idle, start_i |-> idle_o && land_empty)
  `VN_ASSERT(clear_when_idle, clear_i |-> idle_o)
  `VN_ASSERT_KNOWN(control_known, {start_i, stop_i, clear_i, beat_ready_i})

  `VN_COVER(outstanding_full, 32'(len_count) == MAX_OUTSTANDING)
  `VN_COVER(error_mid_burst, take_err && !burst_end && beat_in_burst_q != '0)
  `VN_COVER(error_with_bursts_behind, take_err && len_count > 1)
  `VN_COVER(stop_while_reading, stop_now && !len_empty)

endmodule
