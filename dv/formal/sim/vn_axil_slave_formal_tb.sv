module vn_axil_slave_formal_tb;

  import vn_eq_pkg::*;
  import vn_formal_sim_pkg::*;

  localparam int unsigned TALLY_W = 4;
  localparam int unsigned COVERS = 5;
  localparam int unsigned CLOCKS = 50000;
  localparam int unsigned ANSWER_MAX = 16;

  logic                   clk;
  logic                   rst_n = 1'b0;
  logic                   awvalid = 1'b0;
  logic [AXIL_ADDR_W-1:0] awaddr = '0;
  logic                   wvalid = 1'b0;
  logic [AXIL_DATA_W-1:0] wdata = '0;
  logic [AXIL_STRB_W-1:0] wstrb = '0;
  logic                   bready = 1'b0;
  logic                   arvalid = 1'b0;
  logic [AXIL_ADDR_W-1:0] araddr = '0;
  logic                   rready = 1'b0;
  logic                   wr_err = 1'b0;
  logic                   rd_done = 1'b0;
  logic [AXIL_DATA_W-1:0] rd_data = '0;
  logic                   rd_err = 1'b0;
  logic [    TALLY_W-1:0] watch = '0;

  vn_axil_slave_formal #(
      .TALLY_W(TALLY_W)
  ) u_wrap (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awvalid_i(awvalid),
      .awaddr_i (awaddr),
      .wvalid_i (wvalid),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .bready_i (bready),
      .arvalid_i(arvalid),
      .araddr_i (araddr),
      .rready_i (rready),
      .wr_err_i (wr_err),
      .rd_done_i(rd_done),
      .rd_data_i(rd_data),
      .rd_err_i (rd_err),
      .watch_i  (watch)
  );

  vn_formal_sim_harness #(
      .COVERS(COVERS),
      .CLOCKS(CLOCKS),
      .NAME  ("vn_axil_slave_formal_tb")
  ) u_harness (
      .clk_o   (clk),
      .rst_ni  (rst_n),
      .covers_i(u_wrap.covers)
  );

  // every host request is answered within a bound while the host keeps its ready inputs busy
  int unsigned aw_stall = 0;
  int unsigned ar_stall = 0;

  always @(posedge clk) begin
    aw_stall <= (!awvalid || u_wrap.aw_fire) ? 0 : aw_stall + 1;
    ar_stall <= (!arvalid || u_wrap.ar_fire) ? 0 : ar_stall + 1;
    if (aw_stall > 200 || ar_stall > 200) begin
      $fatal(1, "a request waited over 200 clocks for its ready");
    end
  end

  // a request is changed only once the wrapper saw it accepted; the host keeps to the handshake
  // rules, the register file answers a read 1 to 16 clocks later
  int unsigned missed = 0;
  int unsigned valid_pct = 50;
  int unsigned ready_pct = 50;
  int unsigned answer_wait = 0;
  int unsigned writes = 0;
  int unsigned reads = 0;

  initial begin
    seed_random();
    watch = TALLY_W'($urandom);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned clock = 0; clock < CLOCKS; clock++) begin
      @(negedge clk);
      if (clock % 128 == 0) begin
        valid_pct = $urandom_range(10, 100);
        ready_pct = $urandom_range(10, 100);
      end

      if (!u_wrap.aw_wait_q) begin
        awvalid = $urandom_range(99) < valid_pct;
        awaddr  = AXIL_ADDR_W'($urandom);
      end
      if (!u_wrap.w_wait_q) begin
        wvalid = $urandom_range(99) < valid_pct;
        wdata  = $urandom;
        wstrb  = AXIL_STRB_W'($urandom);
      end
      if (!u_wrap.ar_wait_q) begin
        arvalid = $urandom_range(99) < valid_pct;
        araddr  = AXIL_ADDR_W'($urandom);
      end
      bready = $urandom_range(99) < ready_pct;
      rready = $urandom_range(99) < ready_pct;
      wr_err = $urandom_range(3) == 0;
      writes += 32'(u_wrap.wr_valid);
      reads += 32'(u_wrap.rd_valid);

      if (u_wrap.rd_valid) begin
        answer_wait = $urandom_range(1, ANSWER_MAX);
      end
      rd_done = 1'b0;
      if (u_wrap.rd_open == TALLY_W'(1)) begin
        answer_wait--;
        rd_done = answer_wait == 0;
      end
      rd_data = $urandom;
      rd_err  = $urandom_range(3) == 0;
    end
    @(negedge clk);

    missed = u_harness.covers_missed();
    $display("writes %0d reads %0d", writes, reads);
    u_harness.finish(missed);
  end

endmodule
