module vn_rdma_formal_tb;

  import vn_eq_pkg::*;
  import vn_formal_sim_pkg::*;

  localparam int unsigned COVERS = 6;
  localparam int unsigned CLOCKS = 600000;
  localparam int unsigned STALL_LIMIT = 5000;

  logic                      clk;
  logic                      rst_n = 1'b0;
  logic                      clear = 1'b0;
  logic                      start = 1'b0;
  vn_desc_t                  desc = '0;
  logic                      stop = 1'b0;
  logic                      arready = 1'b0;
  logic                      rvalid = 1'b0;
  logic     [  AXI_ID_W-1:0] rid = '0;
  logic     [AXI_DATA_W-1:0] rdata = '0;
  logic     [           1:0] rresp = '0;
  logic                      rlast = 1'b0;
  logic                      beat_ready = 1'b0;

  vn_rdma_formal u_wrap (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .clear_i        (clear),
      .start_i        (start),
      .desc_i         (desc),
      .stop_i         (stop),
      .m_axi_arready_i(arready),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rid_i    (rid),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (rresp),
      .m_axi_rlast_i  (rlast),
      .beat_ready_i   (beat_ready)
  );

  vn_formal_sim_harness #(
      .COVERS(COVERS),
      .CLOCKS(CLOCKS),
      .NAME  ("vn_rdma_formal_tb")
  ) u_harness (
      .clk_o   (clk),
      .rst_ni  (rst_n),
      .covers_i(u_wrap.covers)
  );

  // clocks since the last record started, so a record that never ends is caught
  int unsigned stall = 0;

  always @(posedge clk) begin
    stall <= (start || u_wrap.idle) ? 0 : stall + 1;
    if (stall > STALL_LIMIT) begin
      $fatal(1, "no idle within %0d clocks of a start", STALL_LIMIT);
    end
  end

  // the memory answers the bursts it owes, in order, from the wrapper's own burst model
  int unsigned missed = 0;
  int unsigned records = 0;
  int unsigned ar_pct = 50;
  int unsigned r_pct = 50;
  int unsigned ready_pct = 50;
  int unsigned err_per_mille = 0;
  int unsigned stop_per_mille = 0;

  initial begin
    seed_random();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned clock = 0; clock < CLOCKS; clock++) begin
      @(negedge clk);
      if (clock % 512 == 0) begin
        ar_pct = $urandom_range(10, 100);
        r_pct = ($urandom_range(3) == 0) ? $urandom_range(5) : $urandom_range(100);
        ready_pct = $urandom_range(100);
        err_per_mille = ($urandom_range(1) == 0) ? 0 : $urandom_range(20);
        stop_per_mille = ($urandom_range(1) == 0) ? 0 : $urandom_range(10);
      end

      clear = u_wrap.idle && $urandom_range(999) < 2;
      start = !clear && u_wrap.idle && u_wrap.u_dut.land_count == '0 && $urandom_range(9) == 0;
      desc  = '0;
      if (start) begin
        desc.src_addr = AXI_ADDR_W'($urandom_range(0, 4095) * 64);
        case ($urandom_range(
            3
        ))
          0: desc.length = REC_LEN_W'($urandom_range(0, 256));
          1: desc.length = REC_LEN_W'($urandom_range(0, 4096));
          default: desc.length = REC_LEN_W'($urandom_range(16384, 40000));
        endcase
        records++;
      end
      stop = !start && $urandom_range(999) < stop_per_mille;

      arready = $urandom_range(99) < ar_pct;
      rvalid = u_wrap.owed_q != '0 && $urandom_range(99) < r_pct;
      rlast = rvalid && u_wrap.head_last;
      rid = '0;
      rdata = {16{$urandom}};
      rresp = ($urandom_range(999) < err_per_mille) ? 2'b10 : 2'b00;
      beat_ready = $urandom_range(99) < ready_pct;
    end
    @(negedge clk);

    missed = u_harness.covers_missed();
    $display("records %0d", records);
    u_harness.finish(missed);
  end

endmodule
