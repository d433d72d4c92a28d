module vn_gate_xstart_stream;

  import vn_eq_pkg::*;
  import vn_tb_pkg::*;
  import vn_gate_pkg::*;

  logic clk;
  logic rst_n;
  logic irq;
  logic in_ready;
  logic out_valid;
  logic [AXI_DATA_W-1:0] out_data;
  logic [AXI_STRB_W-1:0] out_keep;
  logic out_last;
  logic [STREAM_USER_W-1:0] out_user;
  int unsigned checked = 0;

  vn_tb_axil_if host_if (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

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
  assert property (@(posedge clk) rst_n |-> !$isunknown(
      {
        host_if.awready,
        host_if.wready,
        host_if.bvalid,
        host_if.bresp,
        host_if.arready,
        host_if.rvalid,
        host_if.rresp,
        in_ready,
        out_valid,
        irq
      }
  ))
  else
    fail($sformatf(
         "unknown control output: axil aw %b w %b b %b/%b ar %b r %b/%b, axis in %b out %b, irq %b",
         host_if.awready,
         host_if.wready,
         host_if.bvalid,
         host_if.bresp,
         host_if.arready,
         host_if.rvalid,
         host_if.rresp,
         in_ready,
         out_valid,
         irq
         ));
  known_read_data :
  assert property (@(posedge clk) rst_n && host_if.rvalid |-> !$isunknown(host_if.rdata))
  else fail($sformatf("unknown read data 0x%08h", host_if.rdata));

  always @(posedge clk) if (rst_n) checked++;

  initial begin
    automatic longint unsigned seed = 1;
    vn_host_bfm host;

    void'($value$plusargs("SEED=%d", seed));
    rst_n = 1'b0;
    host  = new(host_if, seed);
    host.idle();
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;

    host_accesses(host);
    repeat (20) @(posedge clk);

    if (checked < 40) fail($sformatf("control outputs checked on %0d clocks only", checked));
    $display("xstart: control outputs known on %0d clocks after reset, %0d writes, %0d reads",
             checked, host.writes, host.reads);
    $display("xstart: data output unknown after reset (no reset on the data path): %0b",
             $isunknown(out_data));
    if (error_count == 0) $display("PASS xstart");
    else $display("FAIL xstart: %0d errors", error_count);
    $finish;
  end

endmodule
