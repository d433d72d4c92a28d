`include "vn_assert.svh"

module vn_stats
  import vn_eq_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic clear_i,

    // verilator lint_off UNUSEDSIGNAL
    // only the modulation and the three statistics settings are used here
    input vn_rec_cfg_t rec_cfg_i,
    input vn_blk_cfg_t blk_act_i,
    input vn_blk_cfg_t blk_pend_i,
    // verilator lint_on UNUSEDSIGNAL
    input vn_vec_out_t vec_i,
    input logic        snap_trigger_i,
    input logic        stats_clear_i,

    // host
    input  vn_win_req_t    win_req_i,
    output vn_win_rsp_t    win_rsp_o,
    output vn_stats_stat_t stat_o,
    output logic           clearing_o,

    // events
    output logic [NUM_POL-1:0] lock_o,
    output logic [NUM_POL-1:0] loss_o,
    output logic [NUM_POL-1:0] slip_o,
    output logic               snap_done_o
);

  localparam int unsigned HIST_BINS = 4096;
  localparam int unsigned HIST_COUNT_W = 32;
  localparam int unsigned SWEEP_W = $clog2(HIST_BINS);
  localparam int unsigned SNAP_VECTORS = 1024;
  localparam int unsigned SNAP_ADDR_W = $clog2(SNAP_VECTORS);
  localparam int unsigned SNAP_WORD_W = NUM_POL * VEC_SYMBOLS * AXIL_DATA_W;
  localparam int unsigned SNAP_SEL_W = $clog2(NUM_POL * VEC_SYMBOLS);
  localparam int unsigned NSYM_W = 3;

  typedef struct packed {
    logic          hist_run;
    logic          snap_arm;
    vn_snap_trig_e snap_trig;
  } vn_stats_cfg_t;

  typedef enum logic [1:0] {
    SNAP_IDLE,
    SNAP_CAPTURE,
    SNAP_DONE
  } vn_snap_state_e;

  vn_stats_cfg_t act_cfg;
  vn_stats_cfg_t pend_cfg;

  assign act_cfg = '{
          hist_run: blk_act_i.stats_hist_run,
          snap_arm: blk_act_i.stats_snap_arm,
          snap_trig: blk_act_i.stats_snap_trig
      };
  assign pend_cfg = '{
          hist_run: blk_pend_i.stats_hist_run,
          snap_arm: blk_pend_i.stats_snap_arm,
          snap_trig: blk_pend_i.stats_snap_trig
      };

  logic clear_all;
  assign clear_all = clear_i || stats_clear_i;

  // data vectors and their settings copies
  logic data_in;
  logic data_q;
  // verilator lint_off UNUSEDSIGNAL
  // the record marks are used on entry, the other sideband bits not at all
  vn_side_t side_q;
  // verilator lint_on UNUSEDSIGNAL
  vn_sym_t [NUM_POL-1:0][VEC_SYMBOLS-1:0] sym_q;
  logic [NUM_POL-1:0][VEC_SYMBOLS-1:0][7:0] dec_q;
  logic [NUM_POL-1:0][VEC_SYMBOLS-1:0] slip_q;
  logic [NUM_POL-1:0] lock_q;
  vn_stats_cfg_t cfg_q;
  logic open_q;
  logic [NSYM_W-1:0] nsym;
  logic [VEC_SYMBOLS-1:0] slot_valid;
  logic [VEC_SYMBOLS-1:0] slot_valid_q;

  assign data_in = vec_i.valid && !vec_i.side.leadin && !vec_i.side.flush;
  assign nsym = NSYM_W'((vec_i.side.nvalid + NVALID_W'(1)) >> 1);

  always_comb begin
    for (int s = 0; s < VEC_SYMBOLS; s++) begin
      slot_valid[s] = NSYM_W'(s) < nsym;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_q <= 1'b0;
      cfg_q  <= '0;
      open_q <= 1'b0;
    end else if (clear_i) begin
      data_q <= 1'b0;
      cfg_q  <= '0;
      open_q <= 1'b0;
    end else begin
      data_q <= data_in;
      if (data_in) begin
        if (vec_i.side.commit) begin
          cfg_q <= pend_cfg;
        end else if (vec_i.side.sor) begin
          cfg_q <= act_cfg;
        end
        open_q <= (open_q || vec_i.side.sor) && !vec_i.side.eor;
      end
    end
  end

  // The slot mask is decoded before its register, so that the decode stays off its wide
  // fan-out.
  always_ff @(posedge clk_i) begin
    side_q       <= vec_i.side;
    slot_valid_q <= slot_valid;
    sym_q        <= vec_i.sym;
    dec_q        <= vec_i.dec;
    slip_q       <= vec_i.slip;
    lock_q       <= vec_i.lock;
  end

  // valid slots, events and triggers
  logic [NUM_POL-1:0] lock_prev_q;
  logic [NUM_POL-1:0] lock_prev;
  logic [NUM_POL-1:0] lock_rise;
  logic [NUM_POL-1:0] lock_fall;
  logic [NUM_POL-1:0] slip_seen;
  logic [VIDX_W-1:0] vidx_q;
  logic [VIDX_W-1:0] vidx;
  logic host_pend_q;
  logic trigger;

  assign lock_prev = side_q.sor ? '0 : lock_prev_q;
  assign lock_rise = lock_q & ~lock_prev;
  assign lock_fall = ~lock_q & lock_prev;
  assign vidx = side_q.sor ? '0 : vidx_q;

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      slip_seen[p] = |(slip_q[p] & slot_valid_q);
    end
    unique case (cfg_q.snap_trig)
      SNAP_TRIG_SOR:  trigger = side_q.sor;
      SNAP_TRIG_SLIP: trigger = |slip_seen;
      SNAP_TRIG_LOSS: trigger = |lock_fall;
      default:        trigger = host_pend_q;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_prev_q <= '0;
      vidx_q      <= '0;
      lock_o      <= '0;
      loss_o      <= '0;
      slip_o      <= '0;
    end else if (clear_i) begin
      lock_prev_q <= '0;
      vidx_q      <= '0;
      lock_o      <= '0;
      loss_o      <= '0;
      slip_o      <= '0;
    end else begin
      lock_o <= data_q ? lock_rise : '0;
      loss_o <= data_q ? lock_fall : '0;
      slip_o <= data_q ? slip_seen : '0;
      if (data_q) begin
        lock_prev_q <= lock_q;
        vidx_q      <= vidx + VIDX_W'(1);
      end
    end
  end

  // the host trigger waits for the next data vector, which uses or drops it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_pend_q <= 1'b0;
    end else begin
      host_pend_q <= !clear_all && (snap_trigger_i || (host_pend_q && !data_q));
    end
  end

  // clear sweep of both RAMs
  logic clearing_q;
  logic [SWEEP_W-1:0] sweep_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clearing_q   <= 1'b1;
      sweep_addr_q <= '0;
    end else if (clear_all) begin
      clearing_q   <= 1'b1;
      sweep_addr_q <= '0;
    end else if (clearing_q) begin
      clearing_q   <= !(&sweep_addr_q);
      sweep_addr_q <= sweep_addr_q + SWEEP_W'(1);
    end
  end

  // accumulators
  vn_stats_pol_t [NUM_POL-1:0] acc;

  vn_stats_acc u_acc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .stats_clear_i(stats_clear_i),
      .valid_i      (data_q),
      .sor_i        (side_q.sor),
      .slot_valid_i (slot_valid_q),
      .modulation_i (rec_cfg_i.modulation),
      .sym_i        (sym_q),
      .dec_i        (dec_q),
      .pol_o        (acc)
  );

  // histogram
  logic                    hist_run;
  logic                    hist_count;
  logic                    hist_busy;
  logic                    hist_rd;
  logic [HIST_COUNT_W-1:0] hist_sum;

  assign hist_run   = open_q ? cfg_q.hist_run : act_cfg.hist_run;
  assign hist_count = data_q && cfg_q.hist_run;

  vn_stats_hist #(
      .BINS   (HIST_BINS),
      .COUNT_W(HIST_COUNT_W)
  ) u_hist (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .count_i     (hist_count),
      .slot_valid_i(slot_valid_q),
      .sym_i       (sym_q),
      .sweep_i     (clearing_q),
      .sweep_addr_i(sweep_addr_q),
      .rd_i        (hist_rd),
      .rd_pol_i    (win_req_i.index[WIN_INDEX_W-1]),
      .rd_bin_i    (win_req_i.index[SWEEP_W-1:0]),
      .rd_sum_o    (hist_sum),
      .busy_o      (hist_busy)
  );

  // snapshot capture
  vn_snap_state_e                   snap_state_q;
  vn_snap_state_e                   snap_state;
  logic                             snap_start;
  logic                             snap_write;
  logic           [SNAP_ADDR_W-1:0] snap_next_q;
  logic           [SNAP_ADDR_W-1:0] snap_addr;
  logic                             snap_full_q;
  logic           [     VIDX_W-1:0] snap_vidx_q;
  logic                             snap_we_q;
  logic           [SNAP_ADDR_W-1:0] snap_addr_q;
  logic           [SNAP_WORD_W-1:0] snap_word;
  logic           [SNAP_WORD_W-1:0] snap_word_q;

  assign snap_state = side_q.sor && snap_state_q == SNAP_DONE ? SNAP_IDLE : snap_state_q;
  assign snap_start = data_q && !clearing_q && snap_state == SNAP_IDLE && cfg_q.snap_arm && trigger;
  assign snap_write = snap_start || (data_q && snap_state == SNAP_CAPTURE);
  assign snap_addr = snap_start ? '0 : snap_next_q;

  always_comb begin
    for (int s = 0; s < VEC_SYMBOLS; s++) begin
      for (int p = 0; p < NUM_POL; p++) begin
        snap_word[AXIL_DATA_W*(NUM_POL*s+p)+:AXIL_DATA_W] =
            slot_valid_q[s] ? {sym_q[p][s].im, sym_q[p][s].re} : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_state_q <= SNAP_IDLE;
      snap_next_q  <= '0;
      snap_full_q  <= 1'b0;
      snap_vidx_q  <= '0;
      snap_we_q    <= 1'b0;
      snap_done_o  <= 1'b0;
    end else if (clear_all) begin
      snap_state_q <= SNAP_IDLE;
      snap_next_q  <= '0;
      snap_full_q  <= 1'b0;
      snap_vidx_q  <= '0;
      snap_we_q    <= 1'b0;
      snap_done_o  <= 1'b0;
    end else begin
      snap_we_q   <= snap_write;
      snap_done_o <= 1'b0;
      if (snap_start) begin
        snap_full_q <= 1'b0;
        snap_vidx_q <= vidx;
      end
      if (snap_write) begin
        snap_next_q <= snap_addr + SNAP_ADDR_W'(1);
        if (&snap_addr) begin
          snap_state_q <= SNAP_DONE;
          snap_full_q  <= 1'b1;
          snap_done_o  <= 1'b1;
        end else begin
          snap_state_q <= SNAP_CAPTURE;
        end
      end else if (data_q) begin
        snap_state_q <= snap_state;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    snap_addr_q <= snap_addr;
    snap_word_q <= snap_word;
  end

  // snapshot RAM port
  logic                   snap_rd;
  logic                   snap_ram_en;
  logic                   snap_ram_we;
  logic [SNAP_ADDR_W-1:0] snap_ram_addr;
  logic [SNAP_WORD_W-1:0] snap_ram_wdata;
  logic [SNAP_WORD_W-1:0] snap_ram_rdata;
  logic                   snap_sweep;

  assign snap_sweep = clearing_q && sweep_addr_q < SWEEP_W'(SNAP_VECTORS);

  always_comb begin
    snap_ram_en    = snap_sweep || snap_we_q || snap_rd;
    snap_ram_we    = snap_sweep || snap_we_q;
    snap_ram_addr  = win_req_i.index[WIN_INDEX_W-1:SNAP_SEL_W];
    snap_ram_wdata = '0;
    if (snap_sweep) begin
      snap_ram_addr = sweep_addr_q[SNAP_ADDR_W-1:0];
    end else if (snap_we_q) begin
      snap_ram_addr  = snap_addr_q;
      snap_ram_wdata = snap_word_q;
    end
  end

  vn_ram_1rw #(
      .WIDTH(SNAP_WORD_W),
      .DEPTH(SNAP_VECTORS)
  ) u_snap (
      .clk_i  (clk_i),
      .en_i   (snap_ram_en),
      .we_i   (snap_ram_we),
      .addr_i (snap_ram_addr),
      .wdata_i(snap_ram_wdata),
      .rdata_o(snap_ram_rdata)
  );

  // host window reads, answered four clocks after the request
  logic                          win_mine;
  logic                          win_hist;
  logic                          win_err;
  logic                          r1_valid_q;
  logic                          r1_hist_q;
  logic                          r1_err_q;
  logic        [ SNAP_SEL_W-1:0] r1_sel_q;
  logic                          r2_valid_q;
  logic                          r2_hist_q;
  logic                          r2_err_q;
  logic        [AXIL_DATA_W-1:0] r2_snap_q;
  logic                          r3_valid_q;
  logic                          r3_hist_q;
  logic                          r3_err_q;
  logic        [AXIL_DATA_W-1:0] r3_snap_q;
  vn_win_rsp_t                   rsp_q;

  assign win_mine = win_req_i.valid && win_req_i.win inside {WIN_SNAP, WIN_HIST};
  assign win_hist = win_req_i.win == WIN_HIST;
  assign win_err = win_hist ? clearing_q || hist_run || hist_count || hist_busy :
                   clearing_q || snap_state_q == SNAP_CAPTURE || snap_we_q;
  assign hist_rd = win_mine && win_hist && !win_err;
  assign snap_rd = win_mine && !win_hist && !win_err;

  // a read must not be lost in the clock after clear_i, so only rst_ni resets this pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
      r1_hist_q  <= 1'b0;
      r1_err_q   <= 1'b0;
      r1_sel_q   <= '0;
      r2_valid_q <= 1'b0;
      r2_hist_q  <= 1'b0;
      r2_err_q   <= 1'b0;
      r2_snap_q  <= '0;
      r3_valid_q <= 1'b0;
      r3_hist_q  <= 1'b0;
      r3_err_q   <= 1'b0;
      r3_snap_q  <= '0;
      rsp_q      <= '0;
    end else begin
      r1_valid_q <= win_mine;
      r1_hist_q <= win_hist;
      r1_err_q <= win_err;
      r1_sel_q <= win_req_i.index[SNAP_SEL_W-1:0];
      r2_valid_q <= r1_valid_q;
      r2_hist_q <= r1_hist_q;
      r2_err_q <= r1_err_q;
      r2_snap_q  <= r1_valid_q && !r1_err_q && !r1_hist_q ?
                    snap_ram_rdata[AXIL_DATA_W*r1_sel_q+:AXIL_DATA_W] : '0;
      r3_valid_q <= r2_valid_q;
      r3_hist_q <= r2_hist_q;
      r3_err_q <= r2_err_q;
      r3_snap_q <= r2_snap_q;
      rsp_q.valid <= r3_valid_q;
      rsp_q.err <= r3_valid_q && r3_err_q;
      rsp_q.data <= !r3_valid_q || r3_err_q ? '0 : r3_hist_q ? hist_sum : r3_snap_q;
    end
  end

  assign win_rsp_o = rsp_q;

  // host view
  logic snap_arm_now;

  assign snap_arm_now = open_q ? cfg_q.snap_arm : act_cfg.snap_arm;

  always_comb begin
    stat_o                = '0;
    stat_o.pol            = acc;
    stat_o.hist_counting  = hist_run;
    stat_o.snap_armed     = snap_state_q == SNAP_IDLE && snap_arm_now && !clearing_q;
    stat_o.snap_capturing = snap_state_q == SNAP_CAPTURE;
    stat_o.snap_full      = snap_full_q;
    stat_o.snap_vidx      = snap_vidx_q;
  end

  assign clearing_o = clearing_q;

  `VN_ASSERT_KNOWN(control_known, {data_q, clearing_q, snap_state_q, snap_we_q, host_pend_q})
  `VN_ASSERT_KNOWN(events_known, {lock_o, loss_o, slip_o, snap_done_o, win_rsp_o.valid})
  `VN_ASSERT(snap_state_legal, snap_state_q inside {SNAP_IDLE, SNAP_CAPTURE, SNAP_DONE})
  `VN_ASSERT(snap_port_single,
             !(snap_sweep && snap_we_q) && !(snap_rd && (snap_sweep || snap_we_q)))
  `VN_ASSERT(snap_write_in_capture, snap_we_q |-> $past(snap_write))
  `VN_ASSERT(snap_done_full, snap_done_o |-> snap_full_q && snap_state_q == SNAP_DONE)
  `VN_ASSERT(snap_done_after_last_word, snap_done_o |-> snap_we_q && snap_addr_q == '1)
  `VN_ASSERT(host_read_one_in_flight, win_mine |-> !r1_valid_q && !r2_valid_q && !r3_valid_q)
  `VN_ASSERT(answer_after_four, win_mine |-> ##4 win_rsp_o.valid)
  `VN_ASSERT(answer_only_when_asked, win_rsp_o.valid |-> $past(win_mine, 4))
  `VN_ASSERT(sweep_wraps_once, clearing_q && &sweep_addr_q && !clear_all |=> !clearing_q)

endmodule
