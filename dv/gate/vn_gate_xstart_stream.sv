module vn_gate_xstart_stream;

  import vn_eq_pkg::*;
  import vn_tb_pkg::*;

  logic clk;
  logic rst_n;
  logic irq;
  logic in_ready;
  logic out_valid;
  logic [AXI_DATA_W-1:0] out_data;
  logic [AXI_STRB_W-1:0] out_keep;
  logic out_last;
  logic [STREAM_USER_W-1:0] out_user;

  vn_tb_axil_if host_if (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  vn_gate_xstart_host u_host (
      .clk_o  (clk),
      .rst_no (rst_n),
      .host_if(host_if),
      .data_i (out_data)
  );

  // The stream ports stay idle with their inputs known, so only the netlist's own state can
  // leave an output unknown.
  vn_eq_stream_top u_dut (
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
      .s_axis_tvalid_i (1'b0),
      .s_axis_tready_o (in_ready),
      .s_axis_tdata_i  ('0),
      .s_axis_tkeep_i  ('0),
      .s_axis_tlast_i  (1'b0),
      .m_axis_tvalid_o (out_valid),
      .m_axis_tready_i (1'b1),
      .m_axis_tdata_o  (out_data),
      .m_axis_tkeep_o  (out_keep),
      .m_axis_tlast_o  (out_last),
      .m_axis_tuser_o  (out_user),
      .irq_o           (irq)
  );

  // control outputs known from the first clock after reset
  known_controls :
  assert property (@(posedge clk) rst_n |-> !$isunknown({in_ready, out_valid, irq}))
  else
    fail($sformatf("unknown control output: axis in %b out %b, irq %b", in_ready, out_valid, irq));

endmodule
