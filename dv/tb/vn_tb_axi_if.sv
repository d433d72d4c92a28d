interface vn_tb_axi_if
  import vn_eq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);

  logic                  arvalid;
  logic                  arready;
  logic [  AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [ AXI_LEN_W-1:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic [           3:0] arcache;
  logic [           2:0] arprot;
  logic                  rvalid;
  logic                  rready;
  logic [  AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;

  logic                  awvalid;
  logic                  awready;
  logic [  AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [ AXI_LEN_W-1:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic [           3:0] awcache;
  logic [           2:0] awprot;
  logic                  wvalid;
  logic                  wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  bvalid;
  logic                  bready;
  logic [  AXI_ID_W-1:0] bid;
  logic [           1:0] bresp;

  // master side rules
  ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arvalid && !arready |=> arvalid
      && $stable(
      {arid, araddr, arlen, arsize, arburst, arcache, arprot}
  ))
  else $error("axi: arvalid dropped or address changed before arready");
  aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    awvalid && !awready |=> awvalid
      && $stable(
      {awid, awaddr, awlen, awsize, awburst, awcache, awprot}
  ))
  else $error("axi: awvalid dropped or address changed before awready");
  w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else $error("axi: wvalid dropped or payload changed before wready");
  known_master :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {arvalid, rready, awvalid, wvalid, bready}
  ))
  else $error("axi: unknown master handshake");
  known_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (arvalid |-> !$isunknown(
      {araddr, arlen, arsize, arburst}
  )) and(awvalid |-> !$isunknown(
      {awaddr, awlen, awsize, awburst}
  )))
  else $error("axi: unknown address payload");
  known_wdata :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid |-> !$isunknown({wstrb, wlast}))
  else $error("axi: unknown write strobe or last");

  // slave side rules, kept on the model as well
  r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ))
  else $error("axi: rvalid dropped before rready");
  b_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ))
  else $error("axi: bvalid dropped before bready");

  // Nothing is offered while reset is asserted. The first clock of reset is skipped, because a
  // flop started at random whose asynchronous reset comes from another flop sees no edge.
  reset_quiet :
  assert property (@(posedge clk_i) !rst_ni && $past(
      !rst_ni
  ) |-> !(arvalid || rready || awvalid || wvalid || bready))
  else
    $error(
        "axi: master handshake active during reset (arvalid %b rready %b awvalid %b wvalid %b bready %b)",
        arvalid,
        rready,
        awvalid,
        wvalid,
        bready
    );

endinterface
