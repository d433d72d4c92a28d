module vn_wdma_formal_tb;

  import vn_eq_pkg::*;
  import vn_formal_sim_pkg::*;

  localparam int unsigned TALLY_W = 6;
  localparam int unsigned COVERS = 5;
  localparam int unsigned CLOCKS = 200000;
  localparam int unsigned STALL_LIMIT = 20000;

  logic                          clk;
  logic                          rst_n = 1'b0;
  logic                          clear = 1'b0;
  logic                          start = 1'b0;
  vn_desc_t                      desc = '0;
  logic                          abort = 1'b0;
  logic                          entry_valid = 1'b0;
  vn_outq_entry_t                entry = '0;
  logic                          awready = 1'b0;
  logic                          wready = 1'b0;
  logic                          bvalid = 1'b0;
  logic           [AXI_ID_W-1:0] bid = '0;
  logic           [         1:0] bresp = '0;
  logic           [ TALLY_W-1:0] watch = '0;

  vn_wdma_formal #(
      .TALLY_W(TALLY_W)
  ) u_wrap (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .clear_i        (clear),
      .start_i        (start),
      .desc_i         (desc),
      .abort_i        (abort),
      .entry_valid_i  (entry_valid),
      .entry_i        (entry),
      .m_axi_awready_i(awready),
      .m_axi_wready_i (wready),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp),
      .watch_i        (watch)
  );

  vn_formal_sim_harness #(
      .COVERS(COVERS),
      .CLOCKS(CLOCKS),
      .NAME  ("vn_wdma_formal_tb")
  ) u_harness (
      .clk_o   (clk),
      .rst_ni  (rst_n),
      .covers_i(u_wrap.covers)
  );

  // the limit of 16 outstanding writes and full bursts, which the bounded cover task cannot reach
  int unsigned outstanding_full = 0;
  int unsigned full_bursts = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      outstanding_full <= outstanding_full + 32'(32'(u_wrap.b_owed) == MAX_OUTSTANDING);
      full_bursts <= full_bursts + 32'(u_wrap.w_fire && u_wrap.wlast && u_wrap.beat_q == 5'd15);
    end
  end

  // a started record must return to idle once its entries are in
  int unsigned stall = 0;

  always @(posedge clk) begin
    stall <= (start || u_wrap.idle || u_wrap.open_q) ? 0 : stall + 1;
    if (stall > STALL_LIMIT) begin
      $fatal(1, "no idle within %0d clocks of the last entry", STALL_LIMIT);
    end
  end

  // records of random length, entries held until taken, and a memory that answers every
  // completed burst once
  int unsigned missed = 0;
  int unsigned records = 0;
  int unsigned entries_left = 0;
  int unsigned entry_pct = 50;
  int unsigned aw_pct = 50;
  int unsigned w_pct = 50;
  int unsigned b_pct = 50;

  initial begin
    seed_random();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned clock = 0; clock < CLOCKS; clock++) begin
      @(negedge clk);
      if (clock % 512 == 0) begin
        entry_pct = $urandom_range(10, 100);
        aw_pct = $urandom_range(5, 100);
        w_pct = $urandom_range(5, 100);
        b_pct = ($urandom_range(3) == 0) ? $urandom_range(3) : $urandom_range(10, 100);
      end

      clear = u_wrap.idle && !u_wrap.open_q && $urandom_range(999) < 2;
      start = !clear && u_wrap.idle && !u_wrap.open_q && $urandom_range(19) == 0;
      desc  = '0;
      if (start) begin
        desc.dst_sym_addr = AXI_ADDR_W'($urandom_range(4095) * 64);
        desc.dst_dec_addr = AXI_ADDR_W'($urandom_range(4095) * 64);
        entries_left = ($urandom_range(3) == 0) ? $urandom_range(500, 3000) :
            $urandom_range(1, 100);
        watch = u_wrap.w_count_q + TALLY_W'($urandom_range(3));
        records++;
      end
      abort = u_wrap.open_q && $urandom_range(9999) < 3;

      if (!u_wrap.entry_wait_q) begin
        entry_valid = u_wrap.open_q && !start && $urandom_range(99) < entry_pct;
        entry = vn_outq_entry_t'(random_bits(1024));
        entry.eor = entries_left == 1;
        entry.nvalid = entry.eor ? NVALID_W'($urandom_range(VEC_SAMPLES)) : NVALID_W'(VEC_SAMPLES);
      end
      if (entry_valid && u_wrap.entry_ready) begin
        entries_left--;
      end

      awready = $urandom_range(99) < aw_pct;
      wready = $urandom_range(99) < w_pct;
      bvalid = u_wrap.b_open != '0 && $urandom_range(99) < b_pct;
      bid = '0;
      bresp = ($urandom_range(99) == 0) ? 2'b10 : 2'b00;
    end
    @(negedge clk);

    missed = u_harness.covers_missed();
    $display("records %0d, clocks at 16 outstanding %0d, full bursts %0d", records,
             outstanding_full, full_bursts);
    if (outstanding_full == 0 || full_bursts == 0) begin
      missed++;
    end
    u_harness.finish(missed);
  end

endmodule
