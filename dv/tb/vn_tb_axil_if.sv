interface vn_tb_axil_if
  import vn_eq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);

  logic                   awvalid;
  logic                   awready;
  logic [AXIL_ADDR_W-1:0] awaddr;
  logic [            2:0] awprot;
  logic                   wvalid;
  logic                   wready;
  logic [AXIL_DATA_W-1:0] wdata;
  logic [AXIL_STRB_W-1:0] wstrb;
  logic                   bvalid;
  logic                   bready;
  logic [            1:0] bresp;
  logic                   arvalid;
  logic                   arready;
  logic [AXIL_ADDR_W-1:0] araddr;
  logic [            2:0] arprot;
  logic                   rvalid;
  logic                   rready;
  logic [AXIL_DATA_W-1:0] rdata;
  logic [            1:0] rresp;

  // slave side rules
  bvalid_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else $error("axil: bvalid dropped or bresp changed before bready");
  rvalid_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ))
  else $error("axil: rvalid dropped or payload changed before rready");
  known_slave :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {awready, wready, bvalid, arready, rvalid}
  ))
  else $error("axil: unknown handshake output");
  known_payload :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (bvalid |-> !$isunknown(
      bresp
  )) and(rvalid |-> !$isunknown(
      {rdata, rresp}
  )))
  else $error("axil: unknown response payload");

  // Nothing is offered while reset is asserted. The first clock of reset is skipped, because a
  // flop started at random whose asynchronous reset comes from another flop sees no edge.
  reset_quiet :
  assert property (@(posedge clk_i) !rst_ni && $past(
      !rst_ni
  ) |-> !(awready || wready || bvalid || arready || rvalid))
  else
    $error(
        "axil: handshake output active during reset (awready %b wready %b bvalid %b arready %b rvalid %b)",
        awready,
        wready,
        bvalid,
        arready,
        rvalid
    );

endinterface
