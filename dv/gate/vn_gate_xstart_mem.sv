module vn_gate_xstart_mem;

  import vn_eq_pkg::*;
  import vn_tb_pkg::*;

  logic clk;
  logic rst_n;
  logic irq;
  logic arvalid;
  logic rready;
  logic awvalid;
  logic wvalid;
  logic bready;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;

  vn_tb_axil_if host_if (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  vn_gate_xstart_host u_host (
      .clk_o  (clk),
      .rst_no (rst_n),
      .host_if(host_if),
      .data_i (wdata)
  );

  // The memory port stays idle with its inputs known, so only the netlist's own state can
  // leave an output unknown.
  vn_eq_mem_top u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axil_awvalid_i(host_if.awvalid),
      .s_axil_awready_o(host_if.awready),
      .s_axil_awaddr_i (host_if.awaddr),
      .s_axil_awprot_i (host_if.awprot),
      .s_axil_wvalid_i (host_if.wvalid),
      .s_axil_wready_o (host_if.wready),
      .s_axil_wdata_i  (host_if.wdata),
      .s_axil_wstrb_i  (host_if.wstrb),
      .s_axil_bvalid_o (host_if.bvalid),
      .s_axil_bready_i (host_if.bready),
      .s_axil_bresp_o  (host_if.bresp),
      .s_axil_arvalid_i(host_if.arvalid),
      .s_axil_arready_o(host_if.arready),
      .s_axil_araddr_i (host_if.araddr),
      .s_axil_arprot_i (host_if.arprot),
      .s_axil_rvalid_o (host_if.rvalid),
      .s_axil_rready_i (host_if.rready),
      .s_axil_rdata_o  (host_if.rdata),
      .s_axil_rresp_o  (host_if.rresp),
      .m_axi_arvalid_o (arvalid),
      .m_axi_arready_i (1'b1),
      .m_axi_arid_o    (arid),
      .m_axi_araddr_o  (araddr),
      .m_axi_arlen_o   (arlen),
      .m_axi_arsize_o  (arsize),
      .m_axi_arburst_o (arburst),
      .m_axi_arcache_o (arcache),
      .m_axi_arprot_o  (arprot),
      .m_axi_rvalid_i  (1'b0),
      .m_axi_rready_o  (rready),
      .m_axi_rid_i     ('0),
      .m_axi_rdata_i   ('0),
      .m_axi_rresp_i   ('0),
      .m_axi_rlast_i   (1'b0),
      .m_axi_awvalid_o (awvalid),
      .m_axi_awready_i (1'b1),
      .m_axi_awid_o    (awid),
      .m_axi_awaddr_o  (awaddr),
      .m_axi_awlen_o   (awlen),
      .m_axi_awsize_o  (awsize),
      .m_axi_awburst_o (awburst),
      .m_axi_awcache_o (awcache),
      .m_axi_awprot_o  (awprot),
      .m_axi_wvalid_o  (wvalid),
      .m_axi_wready_i  (1'b1),
      .m_axi_wdata_o   (wdata),
      .m_axi_wstrb_o   (wstrb),
      .m_axi_wlast_o   (wlast),
      .m_axi_bvalid_i  (1'b0),
      .m_axi_bready_o  (bready),
      .m_axi_bid_i     ('0),
      .m_axi_bresp_i   ('0),
      .irq_o           (irq)
  );

  // control outputs known from the first clock after reset
  known_controls :
  assert property (@(posedge clk) rst_n |-> !$isunknown(
      {arvalid, rready, awvalid, wvalid, bready, irq}
  ))
  else
    fail($sformatf(
         "unknown control output: axi ar %b r %b aw %b w %b b %b, irq %b",
         arvalid,
         rready,
         awvalid,
         wvalid,
         bready,
         irq
         ));

endmodule
