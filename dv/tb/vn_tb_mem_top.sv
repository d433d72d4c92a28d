module vn_tb_mem_top;

  import vn_eq_pkg::*;
  import vn_tb_pkg::*;
  import vn_tb_env_pkg::*;
  import vn_tb_tests_pkg::*;

  vn_tb_sys_if sys ();
  vn_tb_axil_if host_if (
      .clk_i (sys.clk_i),
      .rst_ni(sys.rst_ni)
  );
  vn_tb_axi_if mem_if (
      .clk_i (sys.clk_i),
      .rst_ni(sys.rst_ni)
  );

  initial begin
    sys.clk_i = 1'b0;
    forever #1.25 sys.clk_i = ~sys.clk_i;
  end

  vn_eq_mem_top u_dut (
      .clk_i           (sys.clk_i),
      .rst_ni          (sys.rst_ni),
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
      .m_axi_arvalid_o (mem_if.arvalid),
      .m_axi_arready_i (mem_if.arready),
      .m_axi_arid_o    (mem_if.arid),
      .m_axi_araddr_o  (mem_if.araddr),
      .m_axi_arlen_o   (mem_if.arlen),
      .m_axi_arsize_o  (mem_if.arsize),
      .m_axi_arburst_o (mem_if.arburst),
      .m_axi_arcache_o (mem_if.arcache),
      .m_axi_arprot_o  (mem_if.arprot),
      .m_axi_rvalid_i  (mem_if.rvalid),
      .m_axi_rready_o  (mem_if.rready),
      .m_axi_rid_i     (mem_if.rid),
      .m_axi_rdata_i   (mem_if.rdata),
      .m_axi_rresp_i   (mem_if.rresp),
      .m_axi_rlast_i   (mem_if.rlast),
      .m_axi_awvalid_o (mem_if.awvalid),
      .m_axi_awready_i (mem_if.awready),
      .m_axi_awid_o    (mem_if.awid),
      .m_axi_awaddr_o  (mem_if.awaddr),
      .m_axi_awlen_o   (mem_if.awlen),
      .m_axi_awsize_o  (mem_if.awsize),
      .m_axi_awburst_o (mem_if.awburst),
      .m_axi_awcache_o (mem_if.awcache),
      .m_axi_awprot_o  (mem_if.awprot),
      .m_axi_wvalid_o  (mem_if.wvalid),
      .m_axi_wready_i  (mem_if.wready),
      .m_axi_wdata_o   (mem_if.wdata),
      .m_axi_wstrb_o   (mem_if.wstrb),
      .m_axi_wlast_o   (mem_if.wlast),
      .m_axi_bvalid_i  (mem_if.bvalid),
      .m_axi_bready_o  (mem_if.bready),
      .m_axi_bid_i     (mem_if.bid),
      .m_axi_bresp_i   (mem_if.bresp),
      .irq_o           (sys.irq_o)
  );

  `include "vn_tb_binds.svh"

  initial begin
    automatic longint unsigned seed = 1;
    vn_host_bfm host;
    vn_mem_slave mem;
    vn_tb_env env;
    vn_tb_tests tests;

    void'($value$plusargs("SEED=%d", seed));
    sys.rst_ni = 1'b1;
    #0.5 sys.rst_ni = 1'b0;
    host = new(host_if, seed);
    mem = new(mem_if, seed + 1);
    mem.rd_lat_min = 20;
    mem.rd_lat_max = 260;
    mem.ar_stall_pct = 10;
    mem.r_stall_pct = 10;
    mem.aw_stall_pct = 10;
    mem.w_stall_pct = 10;
    mem.b_stall_pct = 10;
    env = new(sys, 1'b0, host, mem, null, null);
    tests = new(env);
    host.idle();
    fork
      mem.run();
      env.watchdog();
    join_none

    env.clocks(10);
    sys.rst_ni <= 1'b1;
    env.clocks(4);
    tests.run();
    env.finish();
  end

endmodule
