`include "vn_assert.svh"

module vn_sin
  import vn_eq_pkg::*;
(
    input  logic                      clk_i,
    // the assertions also sample the reset
    /* verilator lint_off SYNCASYNCNET */
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                      clear_i,
    input  logic                      start_i,
    input  vn_desc_t                  desc_i,
    input  logic                      stop_i,
    input  logic                      abort_i,
    input  logic                      s_axis_tvalid_i,
    output logic                      s_axis_tready_o,
    input  logic     [AXI_DATA_W-1:0] s_axis_tdata_i,
    input  logic     [AXI_STRB_W-1:0] s_axis_tkeep_i,
    input  logic                      s_axis_tlast_i,
    output logic                      beat_valid_o,
    output vn_beat_t                  beat_o,
    input  logic                      beat_ready_i,
    output logic                      len_err_o,
    output logic                      idle_o
);

  localparam int unsigned BUF_DEPTH = 2;
  localparam int unsigned DROP_W = 3;

  typedef struct packed {
    logic [AXI_DATA_W-1:0]   data;
    logic [BEAT_BYTES_W-1:0] nbytes;
    logic                    last;
  } in_beat_t;

  localparam int unsigned IN_BEAT_W = $bits(in_beat_t);

  logic                     run_q;
  logic                     stop_q;
  logic                     abort_q;
  logic     [   DROP_W-1:0] drop_q;
  logic                     pkt_open_q;
  logic     [REC_LEN_W-1:0] remaining_q;
  logic                     beat_valid_q;
  vn_beat_t                 beat_q;
  logic                     len_err_q;

  in_beat_t                 in_beat;
  in_beat_t                 head;
  logic                     accept;
  logic                     buf_full;
  logic                     buf_empty;
  logic                     buf_pop;
  logic                     buf_flush;
  logic     [          1:0] buf_count;
  logic                     out_space;

  // input buffer
  assign s_axis_tready_o = !abort_i && !abort_q && !clear_i && !buf_full && (run_q || drop_q != '0);
  assign accept = s_axis_tvalid_i && s_axis_tready_o;

  always_comb begin
    in_beat.data = s_axis_tdata_i;
    in_beat.last = s_axis_tlast_i;
    in_beat.nbytes = s_axis_tlast_i ? BEAT_BYTES_W'($countones(s_axis_tkeep_i)) :
        BEAT_BYTES_W'(BEAT_BYTES);
  end

  assign buf_flush = clear_i || abort_i;

  vn_fifo_flop #(
      .WIDTH(IN_BEAT_W),
      .DEPTH(BUF_DEPTH)
  ) u_buf (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(buf_flush),
      .push_i (accept),
      .data_i (in_beat),
      .full_o (buf_full),
      .pop_i  (buf_pop),
      .data_o (head),
      .empty_o(buf_empty),
      .count_o(buf_count)
  );

  // framing at the buffer head
  logic                    take;
  logic                    send_err;
  logic                    reach;
  logic [BEAT_BYTES_W-1:0] taken;
  logic                    exact;

  assign out_space = !beat_valid_q || beat_ready_i;
  assign send_err  = !abort_q && run_q && stop_q && out_space;
  assign take      = !abort_q && run_q && !stop_q && drop_q == '0 && !buf_empty && out_space;
  assign buf_pop   = !buf_flush && !buf_empty && (drop_q != '0 || take) && !abort_q;
  assign reach     = REC_LEN_W'(head.nbytes) >= remaining_q;
  assign taken     = reach ? BEAT_BYTES_W'(remaining_q) : head.nbytes;
  assign exact     = REC_LEN_W'(head.nbytes) == remaining_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q       <= 1'b0;
      stop_q      <= 1'b0;
      abort_q     <= 1'b0;
      drop_q      <= '0;
      remaining_q <= '0;
      len_err_q   <= 1'b0;
    end else if (clear_i) begin
      run_q       <= 1'b0;
      stop_q      <= 1'b0;
      abort_q     <= 1'b0;
      drop_q      <= DROP_W'(pkt_open_q);
      remaining_q <= '0;
      len_err_q   <= 1'b0;
    end else if (abort_i || abort_q) begin
      run_q     <= 1'b0;
      stop_q    <= 1'b0;
      abort_q   <= 1'b1;
      len_err_q <= 1'b0;
    end else begin
      len_err_q <= 1'b0;

      // packets owed to the discard, one for each record that ended inside its packet
      drop_q <= drop_q + DROP_W'(send_err || (take && reach && !head.last)) -
                DROP_W'(buf_pop && drop_q != '0 && head.last);

      if (send_err) begin
        run_q  <= 1'b0;
        stop_q <= 1'b0;
      end else if (take) begin
        remaining_q <= remaining_q - REC_LEN_W'(taken);
        if (head.last || reach) begin
          run_q <= 1'b0;
        end
        len_err_q <= head.last ? !reach || !exact : reach;
      end

      if (stop_i && run_q && !send_err && !(take && (head.last || reach))) begin
        stop_q <= 1'b1;
      end

      if (start_i) begin
        run_q       <= 1'b1;
        stop_q      <= 1'b0;
        remaining_q <= desc_i.length;
      end
    end
  end

  // packet state of the stream, kept through a soft reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkt_open_q <= 1'b0;
    end else if (accept) begin
      pkt_open_q <= !s_axis_tlast_i;
    end
  end

  // beat to ingest
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else if (buf_flush || abort_q) begin
      beat_valid_q <= 1'b0;
    end else if (send_err || take) begin
      beat_valid_q <= 1'b1;
    end else if (beat_ready_i) begin
      beat_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send_err) begin
      beat_q.data   <= '0;
      beat_q.nbytes <= '0;
      beat_q.last   <= 1'b1;
      beat_q.err    <= 1'b1;
    end else if (take) begin
      beat_q.data   <= head.data;
      beat_q.nbytes <= taken;
      beat_q.last   <= head.last || reach;
      beat_q.err    <= 1'b0;
    end
  end

  assign beat_valid_o = beat_valid_q;
  assign beat_o       = beat_q;
  assign len_err_o    = len_err_q;
  assign idle_o       = buf_empty && !beat_valid_q;

  logic unused_desc;
  assign unused_desc = ^{desc_i.src_addr, desc_i.dst_sym_addr, desc_i.dst_dec_addr,
                         desc_i.coef_init, desc_i.irq_on_done};

  `VN_ASSUME(axis_hold, s_axis_tvalid_i && !s_axis_tready_o |=> s_axis_tvalid_i && $stable
                        ({s_axis_tdata_i, s_axis_tkeep_i, s_axis_tlast_i}))
  `VN_ASSUME(
      axis_keep_contiguous,
      !(s_axis_tvalid_i && s_axis_tlast_i) || ((s_axis_tkeep_i & (s_axis_tkeep_i + 1'b1)) == '0))
  `VN_ASSERT(
      beat_hold,
      beat_valid_o && !beat_ready_i && !abort_i && !abort_q && !clear_i |=> beat_valid_o && $stable
      (beat_o))
  `VN_ASSERT(start_when_input_closed, !(start_i && run_q))
  `VN_ASSERT(error_beat_shape,
             !(beat_valid_o && beat_o.err) || (beat_o.last && beat_o.nbytes == '0))
  `VN_ASSERT(beat_bytes_in_range, !beat_valid_o || beat_o.nbytes <= BEAT_BYTES_W'(BEAT_BYTES))
  `VN_ASSERT(drop_count_bound, drop_q != '1)
  `VN_ASSERT(buffer_bound, buf_count <= 2'(BUF_DEPTH))
  `VN_ASSERT(no_ready_in_abort, !((abort_i || abort_q) && s_axis_tready_o))
  `VN_ASSERT_KNOWN(tready_known, s_axis_tready_o)
  `VN_ASSERT_KNOWN(beat_valid_known, beat_valid_o)

`ifndef SYNTHESIS
  tready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !s_axis_tready_o)
  else $error("tready asserted during reset");
`endif

endmodule
