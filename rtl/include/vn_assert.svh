`ifndef VN_ASSERT_SVH
`define VN_ASSERT_SVH

// concurrent checks on clk_i, disabled while rst_ni is low
`ifdef SYNTHESIS
`define VN_ASSERT(name, prop)
`define VN_ASSUME(name, prop)
`define VN_COVER(name, prop)
`define VN_ASSERT_KNOWN(name, sig)
`else
`define VN_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("assertion %s failed in %m", `"name`");
`define VN_ASSUME(name, prop) \
  name : assume property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`define VN_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`define VN_ASSERT_KNOWN(name, sig) \
  `VN_ASSERT(name, !$isunknown(sig))
`endif

// valid and ready channel: payload held and valid kept until accepted
`define VN_ASSERT_HANDSHAKE(name, valid, ready, payload) \
  `VN_ASSERT(name``_hold, (valid) && !(ready) |=> (valid) && $stable(payload))

`endif
