`include "vn_assert.svh"

module vn_axil_slave
  import vn_eq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                   s_axil_awvalid_i,
    output logic                   s_axil_awready_o,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr_i,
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
    output logic                   s_axil_rvalid_o,
    input  logic                   s_axil_rready_i,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata_o,
    output logic [            1:0] s_axil_rresp_o,

    output logic                   wr_valid_o,
    output logic [AXIL_ADDR_W-1:0] wr_addr_o,
    output logic [AXIL_DATA_W-1:0] wr_data_o,
    output logic [AXIL_STRB_W-1:0] wr_strb_o,
    input  logic                   wr_err_i,
    output logic                   rd_valid_o,
    output logic [AXIL_ADDR_W-1:0] rd_addr_o,
    input  logic                   rd_done_i,
    input  logic [AXIL_DATA_W-1:0] rd_data_i,
    input  logic                   rd_err_i
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic aw_hold_d, aw_hold_q;
  logic [AXIL_ADDR_W-1:0] aw_addr_q;
  logic                   awready_q;
  logic w_hold_d, w_hold_q;
  logic [AXIL_DATA_W-1:0] w_data_q;
  logic [AXIL_STRB_W-1:0] w_strb_q;
  logic                   wready_q;
  logic bvalid_d, bvalid_q;
  logic [1:0] bresp_q;
  logic       wr_fire;

  logic rd_busy_d, rd_busy_q;
  logic [AXIL_ADDR_W-1:0] ar_addr_q;
  logic                   arready_q;
  logic                   rd_issue_q;
  logic rvalid_d, rvalid_q;
  logic [AXIL_DATA_W-1:0] rdata_q;
  logic [            1:0] rresp_q;

  // write channels
  assign wr_fire = aw_hold_q && w_hold_q && !bvalid_q;

  always_comb begin
    aw_hold_d = aw_hold_q;
    w_hold_d  = w_hold_q;
    bvalid_d  = bvalid_q;

    if (s_axil_bvalid_o && s_axil_bready_i) begin
      bvalid_d = 1'b0;
    end
    if (wr_fire) begin
      aw_hold_d = 1'b0;
      w_hold_d  = 1'b0;
      bvalid_d  = 1'b1;
    end
    if (s_axil_awvalid_i && awready_q) begin
      aw_hold_d = 1'b1;
    end
    if (s_axil_wvalid_i && wready_q) begin
      w_hold_d = 1'b1;
    end
  end

  // ready outputs are registers so that they stay low in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_hold_q <= 1'b0;
      awready_q <= 1'b0;
      w_hold_q  <= 1'b0;
      wready_q  <= 1'b0;
      bvalid_q  <= 1'b0;
      bresp_q   <= RESP_OKAY;
      aw_addr_q <= '0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
    end else begin
      aw_hold_q <= aw_hold_d;
      awready_q <= !aw_hold_d;
      w_hold_q  <= w_hold_d;
      wready_q  <= !w_hold_d;
      bvalid_q  <= bvalid_d;
      if (wr_fire) begin
        bresp_q <= wr_err_i ? RESP_SLVERR : RESP_OKAY;
      end
      if (s_axil_awvalid_i && awready_q) begin
        aw_addr_q <= s_axil_awaddr_i;
      end
      if (s_axil_wvalid_i && wready_q) begin
        w_data_q <= s_axil_wdata_i;
        w_strb_q <= s_axil_wstrb_i;
      end
    end
  end

  assign s_axil_awready_o = awready_q;
  assign s_axil_wready_o = wready_q;
  assign s_axil_bvalid_o = bvalid_q;
  assign s_axil_bresp_o = bresp_q;

  assign wr_valid_o = wr_fire;
  assign wr_addr_o = aw_addr_q;
  assign wr_data_o = w_data_q;
  assign wr_strb_o = w_strb_q;

  // read channels, one read in flight
  always_comb begin
    rd_busy_d = rd_busy_q;
    rvalid_d  = rvalid_q;

    if (s_axil_arvalid_i && arready_q) begin
      rd_busy_d = 1'b1;
    end
    if (rd_done_i) begin
      rvalid_d = 1'b1;
    end
    if (rvalid_q && s_axil_rready_i) begin
      rvalid_d  = 1'b0;
      rd_busy_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_busy_q  <= 1'b0;
      arready_q  <= 1'b0;
      rd_issue_q <= 1'b0;
      rvalid_q   <= 1'b0;
      ar_addr_q  <= '0;
      rdata_q    <= '0;
      rresp_q    <= RESP_OKAY;
    end else begin
      rd_busy_q  <= rd_busy_d;
      arready_q  <= !rd_busy_d;
      rd_issue_q <= s_axil_arvalid_i && arready_q;
      rvalid_q   <= rvalid_d;
      if (s_axil_arvalid_i && arready_q) begin
        ar_addr_q <= s_axil_araddr_i;
      end
      if (rd_done_i) begin
        rdata_q <= rd_data_i;
        rresp_q <= rd_err_i ? RESP_SLVERR : RESP_OKAY;
      end
    end
  end

  assign s_axil_arready_o = arready_q;
  assign s_axil_rvalid_o = rvalid_q;
  assign s_axil_rdata_o = rdata_q;
  assign s_axil_rresp_o = rresp_q;

  assign rd_valid_o = rd_issue_q;
  assign rd_addr_o = ar_addr_q;

  // verilator lint_off SYNCASYNCNET
  // disable iff in the assertions samples the asynchronous reset
  // host side of the handshakes
  `VN_ASSUME(aw_hold_by_host, s_axil_awvalid_i && !s_axil_awready_o |=> s_axil_awvalid_i && $stable
                              (s_axil_awaddr_i))
  `VN_ASSUME(w_hold_by_host, s_axil_wvalid_i && !s_axil_wready_o |=> s_axil_wvalid_i && $stable
                             ({s_axil_wdata_i, s_axil_wstrb_i}))
  `VN_ASSUME(ar_hold_by_host, s_axil_arvalid_i && !s_axil_arready_o |=> s_axil_arvalid_i && $stable
                              (s_axil_araddr_i))

  // slave side of the handshakes
  `VN_ASSERT_HANDSHAKE(b_chan, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o)
  `VN_ASSERT_HANDSHAKE(r_chan, s_axil_rvalid_o, s_axil_rready_i, {s_axil_rdata_o, s_axil_rresp_o})
  `VN_ASSERT(rd_done_expected, rd_done_i |-> rd_busy_q && !rvalid_q)
  `VN_ASSERT(rd_one_in_flight, rd_valid_o |-> rd_busy_q && !rvalid_q)
  `VN_ASSERT(aw_no_accept_held, s_axil_awready_o |-> !aw_hold_q)
  `VN_ASSERT(w_no_accept_held, s_axil_wready_o |-> !w_hold_q)
  `VN_ASSERT_KNOWN(outputs_known, {s_axil_awready_o, s_axil_wready_o, s_axil_bvalid_o,
                                   s_axil_arready_o, s_axil_rvalid_o})
  // verilator lint_on SYNCASYNCNET

endmodule
