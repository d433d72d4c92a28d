`include "vn_assert.svh"

module vn_axil_slave_formal
  import vn_eq_pkg::*;
#(
    // transfers are numbered modulo 2**TALLY_W
    parameter int unsigned TALLY_W = 4
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the checks
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic                   awvalid_i,
    input logic [AXIL_ADDR_W-1:0] awaddr_i,
    input logic                   wvalid_i,
    input logic [AXIL_DATA_W-1:0] wdata_i,
    input logic [AXIL_STRB_W-1:0] wstrb_i,
    input logic                   bready_i,
    input logic                   arvalid_i,
    input logic [AXIL_ADDR_W-1:0] araddr_i,
    input logic                   rready_i,

    input logic                   wr_err_i,
    input logic                   rd_done_i,
    input logic [AXIL_DATA_W-1:0] rd_data_i,
    input logic                   rd_err_i,

    input logic [TALLY_W-1:0] watch_i
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic                   awready;
  logic                   wready;
  logic                   bvalid;
  logic [            1:0] bresp;
  logic                   arready;
  logic                   rvalid;
  logic [AXIL_DATA_W-1:0] rdata;
  logic [            1:0] rresp;
  logic                   wr_valid;
  logic [AXIL_ADDR_W-1:0] wr_addr;
  logic [AXIL_DATA_W-1:0] wr_data;
  logic [AXIL_STRB_W-1:0] wr_strb;
  logic                   rd_valid;
  logic [AXIL_ADDR_W-1:0] rd_addr;

  vn_axil_slave u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awvalid_i(awvalid_i),
      .s_axil_awready_o(awready),
      .s_axil_awaddr_i (awaddr_i),
      .s_axil_wvalid_i (wvalid_i),
      .s_axil_wready_o (wready),
      .s_axil_wdata_i  (wdata_i),
      .s_axil_wstrb_i  (wstrb_i),
      .s_axil_bvalid_o (bvalid),
      .s_axil_bready_i (bready_i),
      .s_axil_bresp_o  (bresp),
      .s_axil_arvalid_i(arvalid_i),
      .s_axil_arready_o(arready),
      .s_axil_araddr_i (araddr_i),
      .s_axil_rvalid_o (rvalid),
      .s_axil_rready_i (rready_i),
      .s_axil_rdata_o  (rdata),
      .s_axil_rresp_o  (rresp),
      .wr_valid_o      (wr_valid),
      .wr_addr_o       (wr_addr),
      .wr_data_o       (wr_data),
      .wr_strb_o       (wr_strb),
      .wr_err_i        (wr_err_i),
      .rd_valid_o      (rd_valid),
      .rd_addr_o       (rd_addr),
      .rd_done_i       (rd_done_i),
      .rd_data_i       (rd_data_i),
      .rd_err_i        (rd_err_i)
  );

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  assign aw_fire = awvalid_i && awready;
  assign w_fire  = wvalid_i && wready;
  assign b_fire  = bvalid && bready_i;
  assign ar_fire = arvalid_i && arready;
  assign r_fire  = rvalid && rready_i;

  // transfers counted on every channel
  logic [TALLY_W-1:0] aw_count_q;
  logic [TALLY_W-1:0] w_count_q;
  logic [TALLY_W-1:0] wr_count_q;
  logic [TALLY_W-1:0] b_count_q;
  logic [TALLY_W-1:0] ar_count_q;
  logic [TALLY_W-1:0] rd_count_q;
  logic [TALLY_W-1:0] done_count_q;
  logic [TALLY_W-1:0] r_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count_q   <= '0;
      w_count_q    <= '0;
      wr_count_q   <= '0;
      b_count_q    <= '0;
      ar_count_q   <= '0;
      rd_count_q   <= '0;
      done_count_q <= '0;
      r_count_q    <= '0;
    end else begin
      aw_count_q   <= aw_count_q + TALLY_W'(aw_fire);
      w_count_q    <= w_count_q + TALLY_W'(w_fire);
      wr_count_q   <= wr_count_q + TALLY_W'(wr_valid);
      b_count_q    <= b_count_q + TALLY_W'(b_fire);
      ar_count_q   <= ar_count_q + TALLY_W'(ar_fire);
      rd_count_q   <= rd_count_q + TALLY_W'(rd_valid);
      done_count_q <= done_count_q + TALLY_W'(rd_done_i);
      r_count_q    <= r_count_q + TALLY_W'(r_fire);
    end
  end

  // requests not yet answered, taken modulo the tally
  logic [TALLY_W-1:0] aw_open;
  logic [TALLY_W-1:0] w_open;
  logic [TALLY_W-1:0] b_owed;
  logic [TALLY_W-1:0] ar_open;
  logic [TALLY_W-1:0] rd_open;
  logic [TALLY_W-1:0] r_owed;

  assign aw_open = aw_count_q - wr_count_q;
  assign w_open  = w_count_q - wr_count_q;
  assign b_owed  = wr_count_q - b_count_q;
  assign ar_open = ar_count_q - rd_count_q;
  assign rd_open = rd_count_q - done_count_q;
  assign r_owed  = done_count_q - r_count_q;

  // previous clock of each channel
  logic                   past_valid_q;
  logic                   aw_wait_q;
  logic                   w_wait_q;
  logic                   ar_wait_q;
  logic                   b_wait_q;
  logic                   r_wait_q;
  logic                   done_prev_q;
  logic                   wr_prev_q;
  logic [AXIL_ADDR_W-1:0] awaddr_q;
  logic [AXIL_DATA_W-1:0] wdata_q;
  logic [AXIL_STRB_W-1:0] wstrb_q;
  logic [AXIL_ADDR_W-1:0] araddr_q;
  logic [            1:0] bresp_q;
  logic [AXIL_DATA_W-1:0] rdata_q;
  logic [            1:0] rresp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
      aw_wait_q    <= 1'b0;
      w_wait_q     <= 1'b0;
      ar_wait_q    <= 1'b0;
      b_wait_q     <= 1'b0;
      r_wait_q     <= 1'b0;
      done_prev_q  <= 1'b0;
      wr_prev_q    <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
      aw_wait_q    <= awvalid_i && !awready;
      w_wait_q     <= wvalid_i && !wready;
      ar_wait_q    <= arvalid_i && !arready;
      b_wait_q     <= bvalid && !bready_i;
      r_wait_q     <= rvalid && !rready_i;
      done_prev_q  <= rd_done_i;
      wr_prev_q    <= wr_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    awaddr_q <= awaddr_i;
    wdata_q  <= wdata_i;
    wstrb_q  <= wstrb_i;
    araddr_q <= araddr_i;
    bresp_q  <= bresp;
    rdata_q  <= rdata;
    rresp_q  <= rresp;
  end

  // the write and the read numbered watch_i, followed through the unit
  logic                   watch_aw_q;
  logic                   watch_w_q;
  logic                   watch_wr_q;
  logic                   watch_ar_q;
  logic                   watch_done_q;
  logic [AXIL_ADDR_W-1:0] watch_awaddr_q;
  logic [AXIL_DATA_W-1:0] watch_wdata_q;
  logic [AXIL_STRB_W-1:0] watch_wstrb_q;
  logic                   watch_wr_err_q;
  logic [AXIL_ADDR_W-1:0] watch_araddr_q;
  logic [AXIL_DATA_W-1:0] watch_rdata_q;
  logic                   watch_rd_err_q;
  logic                   watch_wr;
  logic                   watch_b;
  logic                   watch_rd;
  logic                   watch_r;

  assign watch_wr = wr_valid && wr_count_q == watch_i;
  assign watch_b  = b_fire && b_count_q == watch_i;
  assign watch_rd = rd_valid && rd_count_q == watch_i;
  assign watch_r  = r_fire && r_count_q == watch_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_aw_q   <= 1'b0;
      watch_w_q    <= 1'b0;
      watch_wr_q   <= 1'b0;
      watch_ar_q   <= 1'b0;
      watch_done_q <= 1'b0;
    end else begin
      if (aw_fire && aw_count_q == watch_i) begin
        watch_aw_q <= 1'b1;
      end
      if (w_fire && w_count_q == watch_i) begin
        watch_w_q <= 1'b1;
      end
      if (watch_wr) begin
        watch_wr_q <= 1'b1;
      end
      if (ar_fire && ar_count_q == watch_i) begin
        watch_ar_q <= 1'b1;
      end
      if (rd_done_i && done_count_q == watch_i) begin
        watch_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_fire && aw_count_q == watch_i) begin
      watch_awaddr_q <= awaddr_i;
    end
    if (w_fire && w_count_q == watch_i) begin
      watch_wdata_q <= wdata_i;
      watch_wstrb_q <= wstrb_i;
    end
    if (watch_wr) begin
      watch_wr_err_q <= wr_err_i;
    end
    if (ar_fire && ar_count_q == watch_i) begin
      watch_araddr_q <= araddr_i;
    end
    if (rd_done_i && done_count_q == watch_i) begin
      watch_rdata_q  <= rd_data_i;
      watch_rd_err_q <= rd_err_i;
    end
  end

  logic wr_match;
  logic b_match;
  logic rd_match;
  logic r_match;

  assign wr_match = watch_aw_q && watch_w_q && wr_addr == watch_awaddr_q &&
                    wr_data == watch_wdata_q && wr_strb == watch_wstrb_q;
  assign b_match = watch_wr_q && bresp == (watch_wr_err_q ? RESP_SLVERR : RESP_OKAY);
  assign rd_match = watch_ar_q && rd_addr == watch_araddr_q;
  assign r_match  = watch_done_q && rdata == watch_rdata_q &&
                    rresp == (watch_rd_err_q ? RESP_SLVERR : RESP_OKAY);

  // reachability, read by the cover task and counted by the simulation testbench
  // verilator lint_off UNUSEDSIGNAL
  logic [4:0] covers;
  // verilator lint_on UNUSEDSIGNAL

  assign covers[0] = watch_b && watch_i > TALLY_W'(2);
  assign covers[1] = watch_r && watch_i > TALLY_W'(2);
  assign covers[2] = b_wait_q && r_wait_q && aw_wait_q;
  assign covers[3] = wr_valid && rd_valid;
  assign covers[4] = w_fire && !aw_fire && aw_open == '0;

  // host and register file
  `VN_ASSUME(env_aw_hold, aw_wait_q |-> awvalid_i && awaddr_i == awaddr_q)
  `VN_ASSUME(env_w_hold, w_wait_q |-> wvalid_i && wdata_i == wdata_q && wstrb_i == wstrb_q)
  `VN_ASSUME(env_ar_hold, ar_wait_q |-> arvalid_i && araddr_i == araddr_q)
  `VN_ASSUME(env_done_owed, rd_done_i |-> rd_open == TALLY_W'(1))

  // handshakes
  `VN_ASSERT(axil_b_hold, b_wait_q |-> bvalid && bresp == bresp_q)
  `VN_ASSERT(axil_r_hold, r_wait_q |-> rvalid && rdata == rdata_q && rresp == rresp_q)
  `VN_ASSERT(axil_reset_quiet,
             !past_valid_q |-> !awready && !wready && !arready && !bvalid && !rvalid)

  // one response per request, in order
  `VN_ASSERT(axil_wr_after_aw_w, wr_valid |-> aw_open != '0 && w_open != '0)
  `VN_ASSERT(axil_b_after_wr, bvalid |-> b_owed != '0)
  `VN_ASSERT(axil_b_follows_wr, wr_prev_q |-> bvalid)
  `VN_ASSERT(axil_rd_after_ar, rd_valid |-> ar_open != '0)
  `VN_ASSERT(axil_r_after_done, rvalid |-> r_owed != '0)
  `VN_ASSERT(axil_r_follows_done, done_prev_q |-> rvalid)
  `VN_ASSERT(axil_owed_bound, 32'(b_owed) <= 1 && 32'(r_owed) <= 1 && 32'(rd_open) <= 1)
  `VN_ASSERT(axil_wr_order, watch_wr |-> wr_match)
  `VN_ASSERT(axil_b_order, watch_b |-> b_match)
  `VN_ASSERT(axil_rd_order, watch_rd |-> rd_match)
  `VN_ASSERT(axil_r_order, watch_r |-> r_match)

`ifdef FORMAL
  vn_formal_start #(
      .WATCH_W(TALLY_W)
  ) u_start (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .watch_i(watch_i)
  );

  always_comb begin
    if (rst_ni) begin
      if (aw_wait_q) begin
        assume (awvalid_i && awaddr_i == awaddr_q);
      end
      if (w_wait_q) begin
        assume (wvalid_i && wdata_i == wdata_q && wstrb_i == wstrb_q);
      end
      if (ar_wait_q) begin
        assume (arvalid_i && araddr_i == araddr_q);
      end
      if (rd_done_i) begin
        assume (rd_open == TALLY_W'(1));
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      axil_b_hold_f : assert (!b_wait_q || (bvalid && bresp == bresp_q));
      axil_r_hold_f : assert (!r_wait_q || (rvalid && rdata == rdata_q && rresp == rresp_q));
      axil_reset_quiet_f :
      assert (past_valid_q || (!awready && !wready && !arready && !bvalid && !rvalid));
      axil_wr_after_aw_w_f : assert (!wr_valid || (aw_open != '0 && w_open != '0));
      axil_b_after_wr_f : assert (!bvalid || b_owed != '0);
      axil_b_follows_wr_f : assert (!wr_prev_q || bvalid);
      axil_rd_after_ar_f : assert (!rd_valid || ar_open != '0);
      axil_r_after_done_f : assert (!rvalid || r_owed != '0);
      axil_r_follows_done_f : assert (!done_prev_q || rvalid);
      axil_owed_bound_f : assert (32'(b_owed) <= 1 && 32'(r_owed) <= 1 && 32'(rd_open) <= 1);
      axil_wr_order_f : assert (!watch_wr || wr_match);
      axil_b_order_f : assert (!watch_b || b_match);
      axil_rd_order_f : assert (!watch_rd || rd_match);
      axil_r_order_f : assert (!watch_r || r_match);

      // links between the model and the unit, for the induction
      link_write_f :
      assert (u_dut.aw_hold_q == (aw_open != '0) && u_dut.w_hold_q == (w_open != '0) &&
              32'(aw_open) <= 1 && 32'(w_open) <= 1 && bvalid == (b_owed != '0) &&
              (!past_valid_q || (awready == !u_dut.aw_hold_q && wready == !u_dut.w_hold_q)));
      link_read_f :
      assert (u_dut.rd_issue_q == (ar_open != '0) && 32'(ar_open) <= 1 &&
              rvalid == (r_owed != '0) &&
              u_dut.rd_busy_q == (ar_open != '0 || rd_open != '0 || r_owed != '0) &&
              32'(ar_open) + 32'(rd_open) + 32'(r_owed) <= 1 &&
              (!past_valid_q || arready == !u_dut.rd_busy_q));
      link_write_watch_f :
      assert ((!(aw_open != '0 && wr_count_q == watch_i) ||
               (watch_aw_q && u_dut.aw_addr_q == watch_awaddr_q)) &&
              (!(w_open != '0 && wr_count_q == watch_i) ||
               (watch_w_q && u_dut.w_data_q == watch_wdata_q &&
                u_dut.w_strb_q == watch_wstrb_q)) &&
              (!(bvalid && b_count_q == watch_i) || b_match));
      link_read_watch_f :
      assert ((!(ar_open != '0 && rd_count_q == watch_i) ||
               (watch_ar_q && u_dut.ar_addr_q == watch_araddr_q)) &&
              (!(rvalid && r_count_q == watch_i) || r_match));
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover_write_order : cover (covers[0]);
      cover_read_order : cover (covers[1]);
      cover_all_waiting : cover (covers[2]);
      cover_write_with_read : cover (covers[3]);
      cover_w_ahead_of_aw : cover (covers[4]);
    end
  end
`endif

endmodule
