interface vn_tb_axis_if
  import vn_eq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);

  logic                     tvalid;
  logic                     tready;
  logic [   AXI_DATA_W-1:0] tdata;
  logic [   AXI_STRB_W-1:0] tkeep;
  logic                     tlast;
  logic [STREAM_USER_W-1:0] tuser;

  // transmitter rules, whichever side drives
  tvalid_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid && !tready |=> tvalid && $stable(
      {tdata, tkeep, tlast, tuser}
  ))
  else $error("axis %m: tvalid dropped or payload changed before tready");
  known_handshake :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({tvalid, tready}))
  else $error("axis %m: unknown tvalid or tready");
  known_payload :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid |-> !$isunknown(
      {tkeep, tlast, tuser}
  ))
  else $error("axis %m: unknown tkeep, tlast or tuser");

endinterface
