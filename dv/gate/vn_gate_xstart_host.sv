module vn_gate_xstart_host
  import vn_eq_pkg::*;
  import vn_tb_pkg::*;
  import vn_gate_pkg::*;
(
    output logic                          clk_o,
    output logic                          rst_no,
           vn_tb_axil_if                  host_if,
    input  logic         [AXI_DATA_W-1:0] data_i
);

  logic clk;
  logic rst_n;
  int unsigned checked = 0;

  assign clk_o  = clk;
  assign rst_no = rst_n;

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  // register port outputs known from the first clock after reset
  known_host_controls :
  assert property (@(posedge clk) rst_n |-> !$isunknown(
      {
        host_if.awready,
        host_if.wready,
        host_if.bvalid,
        host_if.bresp,
        host_if.arready,
        host_if.rvalid,
        host_if.rresp
      }
  ))
  else
    fail($sformatf(
         "unknown control output: axil aw %b w %b b %b/%b ar %b r %b/%b",
         host_if.awready,
         host_if.wready,
         host_if.bvalid,
         host_if.bresp,
         host_if.arready,
         host_if.rvalid,
         host_if.rresp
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
             $isunknown(data_i));
    if (error_count == 0) $display("PASS xstart");
    else $display("FAIL xstart: %0d errors", error_count);
    $finish;
  end

endmodule
