module vn_tb_stream_top;

  import vn_eq_pkg::*;
  import vn_tb_pkg::*;
  import vn_tb_env_pkg::*;
  import vn_tb_tests_pkg::*;

  vn_tb_sys_if sys ();
  vn_tb_axil_if host_if (
      .clk_i (sys.clk_i),
      .rst_ni(sys.rst_ni)
  );
  vn_tb_axis_if in_if (
      .clk_i (sys.clk_i),
      .rst_ni(sys.rst_ni)
  );
  vn_tb_axis_if out_if (
      .clk_i (sys.clk_i),
      .rst_ni(sys.rst_ni)
  );

  initial begin
    sys.clk_i = 1'b0;
    forever #1.25 sys.clk_i = ~sys.clk_i;
  end

  vn_eq_stream_top u_dut (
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
      .s_axis_tvalid_i (in_if.tvalid),
      .s_axis_tready_o (in_if.tready),
      .s_axis_tdata_i  (in_if.tdata),
      .s_axis_tkeep_i  (in_if.tkeep),
      .s_axis_tlast_i  (in_if.tlast),
      .m_axis_tvalid_o (out_if.tvalid),
      .m_axis_tready_i (out_if.tready),
      .m_axis_tdata_o  (out_if.tdata),
      .m_axis_tkeep_o  (out_if.tkeep),
      .m_axis_tlast_o  (out_if.tlast),
      .m_axis_tuser_o  (out_if.tuser),
      .irq_o           (sys.irq_o)
  );

  // neither stream port moves while the block is in reset, from its second clock
  in_quiet :
  assert property (@(posedge sys.clk_i) !sys.rst_ni && $past(!sys.rst_ni) |-> !in_if.tready)
  else $error("stream input ready during reset");
  out_quiet :
  assert property (@(posedge sys.clk_i) !sys.rst_ni && $past(!sys.rst_ni) |-> !out_if.tvalid)
  else $error("stream output valid during reset");

  `include "vn_tb_binds.svh"

  initial begin
    automatic longint unsigned seed = 1;
    vn_host_bfm host;
    vn_stream_source src;
    vn_stream_sink snk;
    vn_tb_env env;
    vn_tb_tests tests;

    void'($value$plusargs("SEED=%d", seed));
    sys.rst_ni = 1'b1;
    #0.5 sys.rst_ni = 1'b0;
    host = new(host_if, seed);
    src = new(in_if, seed + 2);
    snk = new(out_if, seed + 3);
    src.gap_pct = 15;
    snk.stall_pct = 15;
    env = new(sys, 1'b1, host, null, src, snk);
    tests = new(env);
    host.idle();
    fork
      src.run();
      snk.run();
      env.watchdog();
    join_none

    env.clocks(10);
    sys.rst_ni <= 1'b1;
    env.clocks(4);
    tests.run();
    env.finish();
  end

endmodule
