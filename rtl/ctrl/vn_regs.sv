`include "vn_assert.svh"

module vn_regs
  import vn_eq_pkg::*;
  import vn_eq_regs_pkg::*;
  import vn_regs_fields_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // register bus from the slave
    input  logic                   wr_valid_i,
    input  logic [AXIL_ADDR_W-1:0] wr_addr_i,
    input  logic [AXIL_DATA_W-1:0] wr_data_i,
    input  logic [AXIL_STRB_W-1:0] wr_strb_i,
    output logic                   wr_err_o,
    input  logic                   rd_valid_i,
    input  logic [AXIL_ADDR_W-1:0] rd_addr_i,
    output logic                   rd_done_o,
    output logic [AXIL_DATA_W-1:0] rd_data_o,
    output logic                   rd_err_o,
    output logic                   irq_o,

    // requests and settings to the sequencer and the datapath
    output logic                             push_o,
    output vn_desc_t                         push_desc_o,
    output vn_rec_cfg_t                      push_cfg_o,
    output logic                             commit_o,
    output vn_blk_cfg_t                      blk_shadow_o,
    output logic                             srst_o,
    output logic                             halt_o,
    output logic                             coef_snap_req_o,
    output logic                             snap_trigger_o,
    output logic                             stats_clear_o,
    output logic          [BLOCK_LOG2_W-1:0] block_log2_o,
    output vn_mimo_coef_t                    mimo_coef_o,
    output vn_bfly_coef_t                    bfly_coef_o,

    // sequencer status
    input logic        [                     INT_W-1:0] event_i,
    input logic                                         running_i,
    input logic                                         srst_busy_i,
    input logic                                         commit_busy_i,
    input logic                                         commit_launched_i,
    input logic                                         src_stop_i,
    input logic        [$clog2(DESC_QUEUE_DEPTH+1)-1:0] queue_count_i,
    input logic                                         queue_full_i,
    input logic                                         queue_empty_i,
    input logic                                         commit_direct_i,
    input logic        [              COMMIT_REJ_W-1:0] commit_rej_i,
    input logic        [                    VIDX_W-1:0] commit_vidx_i,
    input logic        [                           2:0] rec_status_i,
    input logic        [                          31:0] rec_count_i,
    input logic        [                PUSH_REJ_W-1:0] push_rej_i,
    input logic                                         coef_lock_i,
    input vn_blk_cfg_t                                  blk_pend_i,
    input vn_blk_cfg_t                                  blk_act_i,

    // readback from the datapath
    input logic           [NUM_TRIB-1:0][15:0] dc_est_i,
    input logic           [NUM_TRIB-1:0][15:0] gain_est_i,
    input vn_ber_stat_t   [ NUM_POL-1:0]       ber_stat_i,
    input vn_loop_stat_t                       loop_stat_i,
    input vn_adapt_stat_t                      adapt_stat_i,
    input vn_stats_stat_t                      stats_stat_i,
    input logic                                stats_clearing_i,
    input vn_dp_irq_t                          dp_irq_i,

    // readout windows
    output vn_win_req_t win_req_o,
    input  vn_win_rsp_t adapt_win_rsp_i,
    input  vn_win_rsp_t stats_win_rsp_i
);

  typedef enum logic [5:0] {
    T_NONE,
    T_ID,
    T_CTRL,
    T_STATUS,
    T_BLOCK_LOG2,
    T_INT_STATUS,
    T_INT_ENABLE,
    T_COMMIT_STATUS,
    T_COMMIT_VIDX,
    T_REC_STATUS,
    T_REC_COUNT,
    T_PUSH_STATUS,
    T_DESC,
    T_DESC_PUSH,
    T_REC,
    T_BLK_SHADOW,
    T_BLK_PEND,
    T_BLK_ACT,
    T_DC_EST,
    T_GAIN_EST,
    T_BER_STATUS,
    T_BER_LO,
    T_BER_HI,
    T_MIMO,
    T_BFLY,
    T_LOOP,
    T_ADAPT_STATUS,
    T_ADAPT_UPDATES,
    T_ADAPT_DET,
    T_ADAPT_SNAP_VIDX,
    T_ADAPT_STAGE_VIDX,
    T_ADAPT_MEASURE,
    T_TIMING_RATE,
    T_CAL_STATUS,
    T_CAL_SKEW,
    T_CAL_FACTOR,
    T_STATS_LO,
    T_STATS_HI,
    T_STATS_STATUS,
    T_STATS_SNAP_VIDX,
    T_WIN
  } target_e;

  typedef struct packed {
    target_e                target;
    logic                   pol;
    logic [7:0]             index;
    vn_win_e                win;
    logic [WIN_INDEX_W-1:0] win_index;
  } decode_t;

  localparam int unsigned STATS_COUNTERS = 3;
  localparam int unsigned STATS_WORDS = 2 * STATS_COUNTERS;
  localparam int unsigned STATS_INDEX_W = $clog2(STATS_COUNTERS);
  localparam int unsigned WIN_WAIT_MAX = 16;

  localparam int unsigned MIMO_TAP_W = $clog2(MIMO_TAP_STRIDE);
  localparam int unsigned BFLY_TAP_W = $clog2(BFLY_TAP_STRIDE);
  localparam int unsigned COUNTER_W = $clog2(BER_COUNTERS);

  function automatic logic in_window(logic [AXIL_ADDR_W-1:0] addr, logic [AXIL_ADDR_W-1:0] base,
                                     int unsigned words);
    return (addr >= base) && (addr < base + AXIL_ADDR_W'(4 * words));
  endfunction

  function automatic logic [7:0] word_index(logic [AXIL_ADDR_W-1:0] addr,
                                            logic [AXIL_ADDR_W-1:0] base);
    return 8'((addr - base) >> 2);
  endfunction

  function automatic logic [WIN_INDEX_W-1:0] window_index(logic [AXIL_ADDR_W-1:0] addr,
                                                          logic [AXIL_ADDR_W-1:0] base);
    return WIN_INDEX_W'((addr - base) >> 2);
  endfunction

  // address decode shared by reads and writes
  // verilator lint_off UNUSEDSIGNAL
  // the byte offset within a word is ignored
  function automatic decode_t decode(logic [AXIL_ADDR_W-1:0] addr);
    decode_t                   dec;
    logic    [AXIL_ADDR_W-1:0] a;
    logic    [            7:0] ber_word;
    logic    [            7:0] index;
    dec = '{target: T_NONE, pol: 1'b0, index: '0, win: WIN_MIMO_RD, win_index: '0};
    a   = {addr[AXIL_ADDR_W-1:2], 2'b00};
    case (a)
      REG_ID:              dec.target = T_ID;
      REG_CTRL:            dec.target = T_CTRL;
      REG_STATUS:          dec.target = T_STATUS;
      REG_BLOCK_LOG2:      dec.target = T_BLOCK_LOG2;
      REG_INT_STATUS:      dec.target = T_INT_STATUS;
      REG_INT_ENABLE:      dec.target = T_INT_ENABLE;
      REG_COMMIT_STATUS:   dec.target = T_COMMIT_STATUS;
      REG_COMMIT_VIDX:     dec.target = T_COMMIT_VIDX;
      REG_REC_STATUS:      dec.target = T_REC_STATUS;
      REG_REC_COUNT:       dec.target = T_REC_COUNT;
      REG_PUSH_STATUS:     dec.target = T_PUSH_STATUS;
      REG_DESC_PUSH:       dec.target = T_DESC_PUSH;
      REG_DC_EST0, REG_DC_EST1: begin
        dec.target = T_DC_EST;
        dec.index  = word_index(a, REG_DC_EST0);
      end
      REG_GAIN_EST0, REG_GAIN_EST1: begin
        dec.target = T_GAIN_EST;
        dec.index  = word_index(a, REG_GAIN_EST0);
      end
      REG_TIMING_STEP, REG_TIMING_INTEG, REG_FOE_EST, REG_FOE_COARSE: begin
        dec.target = T_LOOP;
        dec.index  = word_index(a, REG_TIMING_STEP);
      end
      REG_TIMING_RATE:      dec.target = T_TIMING_RATE;
      REG_CAL_STATUS:       dec.target = T_CAL_STATUS;
      REG_CAL_SKEW:         dec.target = T_CAL_SKEW;
      REG_CAL_X, REG_CAL_Y: begin
        dec.target = T_CAL_FACTOR;
        dec.index  = word_index(a, REG_CAL_X);
      end
      REG_ADAPT_STAGE_VIDX: dec.target = T_ADAPT_STAGE_VIDX;
      REG_ADAPT_MEASURE:    dec.target = T_ADAPT_MEASURE;
      REG_ADAPT_STATUS:    dec.target = T_ADAPT_STATUS;
      REG_ADAPT_UPDATES:   dec.target = T_ADAPT_UPDATES;
      REG_ADAPT_DET:       dec.target = T_ADAPT_DET;
      REG_ADAPT_SNAP_VIDX: dec.target = T_ADAPT_SNAP_VIDX;
      REG_STATS_STATUS:    dec.target = T_STATS_STATUS;
      REG_STATS_SNAP_VIDX: dec.target = T_STATS_SNAP_VIDX;
      default: begin
        if (in_window(a, REG_DESC_SRC_LO, 8)) begin
          dec.target = T_DESC;
          dec.index  = word_index(a, REG_DESC_SRC_LO);
        end else if (in_window(a, REG_REC_RATIO, 9)) begin
          dec.target = T_REC;
          dec.index  = word_index(a, REG_REC_RATIO);
        end else if (in_window(a, BLK_SHADOW_BASE, BLK_BANK_WORDS)) begin
          dec.target = T_BLK_SHADOW;
          dec.index  = word_index(a, BLK_SHADOW_BASE);
        end else if (in_window(a, BLK_PEND_BASE, BLK_BANK_WORDS)) begin
          dec.target = T_BLK_PEND;
          dec.index  = word_index(a, BLK_PEND_BASE);
        end else if (in_window(a, BLK_ACT_BASE, BLK_BANK_WORDS)) begin
          dec.target = T_BLK_ACT;
          dec.index  = word_index(a, BLK_ACT_BASE);
        end else if (in_window(a, BLK2_SHADOW_BASE, BLK_WORDS - BLK_BANK_WORDS)) begin
          dec.target = T_BLK_SHADOW;
          dec.index  = word_index(a, BLK2_SHADOW_BASE) + 8'(BLK_BANK_WORDS);
        end else if (in_window(a, BLK2_PEND_BASE, BLK_WORDS - BLK_BANK_WORDS)) begin
          dec.target = T_BLK_PEND;
          dec.index  = word_index(a, BLK2_PEND_BASE) + 8'(BLK_BANK_WORDS);
        end else if (in_window(a, BLK2_ACT_BASE, BLK_WORDS - BLK_BANK_WORDS)) begin
          dec.target = T_BLK_ACT;
          dec.index  = word_index(a, BLK2_ACT_BASE) + 8'(BLK_BANK_WORDS);
        end else if (in_window(a, BER_X_BASE, 2 * BER_POL_STRIDE / 4)) begin
          dec.pol  = a >= BER_Y_BASE;
          ber_word = word_index(a, dec.pol ? BER_Y_BASE : BER_X_BASE);
          index    = (ber_word - 8'(BER_BITS_OFS / 4)) >> 1;
          if (ber_word == 8'(BER_STATUS_OFS / 4)) begin
            dec.target = T_BER_STATUS;
          end else if (ber_word >= 8'(BER_BITS_OFS / 4) && index < 8'(BER_COUNTERS)) begin
            dec.target = ber_word[0] ? T_BER_HI : T_BER_LO;
            dec.index  = index;
          end
        end else if (in_window(
                a, STATS_X_BASE, STATS_WORDS
            ) || in_window(
                a, STATS_Y_BASE, STATS_WORDS
            )) begin
          dec.pol    = a >= STATS_Y_BASE;
          index      = word_index(a, dec.pol ? STATS_Y_BASE : STATS_X_BASE);
          dec.target = index[0] ? T_STATS_HI : T_STATS_LO;
          dec.index  = index >> 1;
        end else if (in_window(a, MIMO_COEF_BASE, MIMO_FILTERS * MIMO_TAP_STRIDE)) begin
          dec.index = word_index(a, MIMO_COEF_BASE);
          if (dec.index[MIMO_TAP_W-1:0] < MIMO_TAP_W'(MIMO_TAPS_MAX)) begin
            dec.target = T_MIMO;
          end
        end else if (in_window(a, BFLY_COEF_BASE, BFLY_FILTERS * BFLY_TAP_STRIDE)) begin
          dec.index = word_index(a, BFLY_COEF_BASE);
          if (dec.index[BFLY_TAP_W-1:0] < BFLY_TAP_W'(BFLY_TAPS_MAX)) begin
            dec.target = T_BFLY;
          end
        end else if (in_window(a, MIMO_COEF_RD_BASE, MIMO_FILTERS * MIMO_TAP_STRIDE)) begin
          dec.win       = WIN_MIMO_RD;
          dec.win_index = window_index(a, MIMO_COEF_RD_BASE);
          if (word_index(a, MIMO_COEF_RD_BASE) % 8'(MIMO_TAP_STRIDE) < 8'(MIMO_TAPS_MAX)) begin
            dec.target = T_WIN;
          end
        end else if (in_window(a, BFLY_COEF_RD_BASE, BFLY_FILTERS * BFLY_TAP_STRIDE)) begin
          dec.win       = WIN_BFLY_RD;
          dec.win_index = window_index(a, BFLY_COEF_RD_BASE);
          if (word_index(a, BFLY_COEF_RD_BASE) % 8'(BFLY_TAP_STRIDE) < 8'(BFLY_TAPS_MAX)) begin
            dec.target = T_WIN;
          end
        end else if (in_window(a, SNAP_BASE, NUM_POL * SNAP_SYMBOLS)) begin
          dec.target    = T_WIN;
          dec.win       = WIN_SNAP;
          dec.win_index = window_index(a, SNAP_BASE);
        end else if (in_window(a, HIST_X_BASE, NUM_POL * HIST_BINS)) begin
          dec.target    = T_WIN;
          dec.win       = WIN_HIST;
          dec.win_index = window_index(a, HIST_X_BASE);
        end
      end
    endcase
    return dec;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // verilator lint_off UNUSEDSIGNAL
  // writes have no per-polarization target
  decode_t                    wr_dec;
  // verilator lint_on UNUSEDSIGNAL
  logic    [            31:0] wr_mask;
  logic                       wr_coef;

  logic    [BLOCK_LOG2_W-1:0] block_log2_q;
  logic [INT_W-1:0] int_status_q, int_enable_q;
  logic        [        INT_W-1:0]                                 int_clear;
  vn_desc_t                                                        desc_q;
  vn_rec_cfg_t                                                     rec_q;
  vn_blk_cfg_t                                                     blk_q;
  logic        [    COUNTER_W-1:0]                                 counter;
  logic        [             31:0]                                 ber_low;
  logic        [       CNT_W-33:0]                                 ber_high;
  logic                                                            wr_mimo;
  logic                                                            wr_bfly;
  logic        [  AXIL_DATA_W-1:0]                                 rd_mimo_word;
  logic        [  AXIL_DATA_W-1:0]                                 rd_bfly_word;
  logic        [      NUM_POL-1:0][  BER_COUNTERS-1:0][CNT_W-33:0] hi_q;

  logic        [      NUM_POL-1:0][  BER_COUNTERS-1:0][ CNT_W-1:0] ber_counters;
  logic        [      NUM_POL-1:0][STATS_COUNTERS-1:0][ CNT_W-1:0] stats_counters;
  logic        [      NUM_POL-1:0][STATS_COUNTERS-1:0][CNT_W-33:0] stats_hi_q;
  logic        [STATS_INDEX_W-1:0]                                 stats_index;
  logic        [             31:0]                                 stats_low;
  logic        [       CNT_W-33:0]                                 stats_high;
  logic                                                            rd_s1_q;
  decode_t                                                         rd_dec_q;
  logic        [             31:0]                                 rd_word;

  // write decode
  assign wr_dec   = decode(wr_addr_i);
  assign wr_coef  = wr_dec.target == T_MIMO || wr_dec.target == T_BFLY;
  assign wr_err_o = wr_valid_i && (wr_dec.target == T_NONE || (wr_coef && coef_lock_i));

  always_comb begin
    for (int b = 0; b < AXIL_STRB_W; b++) begin
      wr_mask[8*b+:8] = {8{wr_strb_i[b]}};
    end
  end


  // action bits
  logic ctrl_write;

  assign ctrl_write = wr_valid_i && wr_dec.target == T_CTRL && wr_strb_i[0];
  assign commit_o = ctrl_write && wr_data_i[CTRL_COMMIT];
  assign srst_o = ctrl_write && wr_data_i[CTRL_SOFT_RESET];
  assign coef_snap_req_o = ctrl_write && wr_data_i[CTRL_COEF_SNAP];
  assign snap_trigger_o = ctrl_write && wr_data_i[CTRL_SNAP_TRIGGER];
  assign stats_clear_o = ctrl_write && wr_data_i[CTRL_STATS_CLEAR];
  assign push_o   = wr_valid_i && wr_dec.target == T_DESC_PUSH && wr_strb_i[0] &&
                    wr_data_i[DESC_PUSH_PUSH];

  assign int_clear = (wr_valid_i && wr_dec.target == T_INT_STATUS) ?
                     INT_W'(wr_data_i & wr_mask) : '0;

  // datapath events take bits 16 to 24
  logic [INT_W-1:0] dp_events;

  assign dp_events = INT_W'(dp_irq_i) << INT_PRBS_LOCK_X;

  // storage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_log2_q         <= '0;
      int_status_q         <= '0;
      int_enable_q         <= '0;
      desc_q               <= '0;
      rec_q                <= '0;
      rec_q.ratio          <= RATIO_RESET;
      rec_q.adc_bits       <= ADC_BITS_RESET;
      blk_q                <= blk_reset();
    end else begin
      int_status_q <= ((int_status_q & ~int_clear) | event_i | dp_events) & INT_ENABLE_MASK;

      if (wr_valid_i) begin
        case (wr_dec.target)
          T_BLOCK_LOG2: begin
            if (wr_strb_i[0]) begin
              block_log2_q <= wr_data_i[BLOCK_LOG2_W-1:0];
            end
          end
          T_INT_ENABLE: begin
            int_enable_q <= INT_W'((32'(int_enable_q) & ~wr_mask) | (wr_data_i & wr_mask)) &
                            INT_ENABLE_MASK;
          end
          T_DESC: begin
            desc_q <= desc_set(
                desc_q,
                wr_dec.index[3:0],
                (desc_word(
                    desc_q, wr_dec.index[3:0]) & ~wr_mask) | (wr_data_i & wr_mask)
            );
          end
          T_REC: begin
            rec_q <= rec_set(
                rec_q,
                wr_dec.index[3:0],
                (rec_word(
                    rec_q, wr_dec.index[3:0]) & ~wr_mask) | (wr_data_i & wr_mask)
            );
          end
          T_BLK_SHADOW: begin
            blk_q <= blk_set(
                blk_q,
                wr_dec.index[4:0],
                (blk_word(
                    blk_q, wr_dec.index[4:0]) & ~wr_mask) | (wr_data_i & wr_mask)
            );
          end
          default: ;
        endcase
      end
    end
  end

  assign halt_o       = int_status_q[INT_RD_ERR] || int_status_q[INT_WR_ERR];
  assign irq_o        = |(int_status_q & int_enable_q);
  assign push_desc_o  = desc_q;
  assign push_cfg_o   = rec_q;
  assign blk_shadow_o = blk_q;
  assign block_log2_o = block_log2_q;

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      ber_counters[p] = {
        ber_stat_i[p].slips,
        ber_stat_i[p].lock_losses,
        ber_stat_i[p].sync_attempts,
        ber_stat_i[p].errors,
        ber_stat_i[p].bits
      };
    end
  end

  assign wr_mimo = wr_valid_i && wr_dec.target == T_MIMO && !coef_lock_i;
  assign wr_bfly = wr_valid_i && wr_dec.target == T_BFLY && !coef_lock_i;

  vn_coef_shadow u_coef (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wr_mimo_i  (wr_mimo),
      .wr_bfly_i  (wr_bfly),
      .wr_index_i (wr_dec.index),
      .wr_data_i  (wr_data_i),
      .wr_strb_i  (wr_strb_i),
      .rd_index_i (rd_dec_q.index),
      .rd_mimo_o  (rd_mimo_word),
      .rd_bfly_o  (rd_bfly_word),
      .mimo_coef_o(mimo_coef_o),
      .bfly_coef_o(bfly_coef_o)
  );

  // read decode, registered so that the data mux has its own cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_s1_q  <= 1'b0;
      rd_dec_q <= '{target: T_NONE, pol: 1'b0, index: '0, win: WIN_MIMO_RD, win_index: '0};
    end else begin
      rd_s1_q <= rd_valid_i;
      if (rd_valid_i) begin
        rd_dec_q <= decode(rd_addr_i);
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      stats_counters[p] = {
        stats_stat_i.pol[p].err_pow, stats_stat_i.pol[p].sig_pow, stats_stat_i.pol[p].count
      };
    end
  end

  // counter select by compare, so that no index runs past the five counters
  always_comb begin
    ber_low  = '0;
    ber_high = '0;
    for (int c = 0; c < BER_COUNTERS; c++) begin
      if (counter == COUNTER_W'(c)) begin
        ber_low  = ber_counters[rd_dec_q.pol][c][31:0];
        ber_high = hi_q[rd_dec_q.pol][c];
      end
    end
  end

  assign stats_index = rd_dec_q.index[STATS_INDEX_W-1:0];

  always_comb begin
    stats_low  = '0;
    stats_high = '0;
    for (int c = 0; c < STATS_COUNTERS; c++) begin
      if (stats_index == STATS_INDEX_W'(c)) begin
        stats_low  = stats_counters[rd_dec_q.pol][c][31:0];
        stats_high = stats_hi_q[rd_dec_q.pol][c];
      end
    end
  end

  // read data
  assign counter = rd_dec_q.index[COUNTER_W-1:0];

  always_comb begin
    rd_word = '0;
    case (rd_dec_q.target)
      T_ID: rd_word = ID_VALUE;
      T_STATUS: begin
        rd_word[STATUS_RUNNING]                               = running_i;
        rd_word[STATUS_SRST_BUSY]                             = srst_busy_i;
        rd_word[STATUS_HALTED]                                = halt_o;
        rd_word[STATUS_COMMIT_BUSY]                           = commit_busy_i;
        rd_word[STATUS_COMMIT_LAUNCHED]                       = commit_launched_i;
        rd_word[STATUS_SRC_STOP]                              = src_stop_i;
        rd_word[STATUS_QUEUE_COUNT_LSB+:STATUS_QUEUE_COUNT_W] = queue_count_i;
        rd_word[STATUS_QUEUE_FULL]                            = queue_full_i;
        rd_word[STATUS_QUEUE_EMPTY]                           = queue_empty_i;
      end
      T_CTRL: rd_word[CTRL_SOFT_RESET] = srst_busy_i;
      T_BLOCK_LOG2: rd_word = 32'(block_log2_q);
      T_INT_STATUS: rd_word = 32'(int_status_q);
      T_INT_ENABLE: rd_word = 32'(int_enable_q);
      T_COMMIT_STATUS: begin
        rd_word[COMMIT_DIRECT]                = commit_direct_i;
        rd_word[COMMIT_REJ_LSB+:COMMIT_REJ_W] = commit_rej_i;
      end
      T_COMMIT_VIDX: rd_word = commit_vidx_i;
      T_REC_STATUS: rd_word = 32'(rec_status_i);
      T_REC_COUNT: rd_word = rec_count_i;
      T_PUSH_STATUS: rd_word = 32'(push_rej_i);
      T_DESC: rd_word = desc_word(desc_q, rd_dec_q.index[3:0]);
      T_REC: rd_word = rec_word(rec_q, rd_dec_q.index[3:0]);
      T_BLK_SHADOW: rd_word = blk_word(blk_q, rd_dec_q.index[4:0]);
      T_BLK_PEND: rd_word = blk_word(blk_pend_i, rd_dec_q.index[4:0]);
      T_BLK_ACT: rd_word = blk_word(blk_act_i, rd_dec_q.index[4:0]);
      T_DC_EST:
      rd_word = rd_dec_q.index[0] ? {dc_est_i[3], dc_est_i[2]} : {dc_est_i[1], dc_est_i[0]};
      T_GAIN_EST:
      rd_word = rd_dec_q.index[0] ? {gain_est_i[3], gain_est_i[2]} : {gain_est_i[1], gain_est_i[0]};
      T_BER_STATUS: begin
        rd_word[BER_STATUS_LOCK]       = ber_stat_i[rd_dec_q.pol].lock;
        rd_word[BER_STATUS_HYP_LSB+:4] = ber_stat_i[rd_dec_q.pol].hypothesis;
      end
      T_BER_LO: rd_word = ber_low;
      T_BER_HI: rd_word = 32'(ber_high);
      T_MIMO: rd_word = rd_mimo_word;
      T_BFLY: rd_word = rd_bfly_word;
      T_LOOP: begin
        case (rd_dec_q.index[1:0])
          2'd0:    rd_word = loop_stat_i.timing_step;
          2'd1:    rd_word = loop_stat_i.timing_integ;
          2'd2:    rd_word = loop_stat_i.foe_est;
          default: rd_word = loop_stat_i.foe_coarse;
        endcase
      end
      T_ADAPT_STATUS: begin
        rd_word[ADAPT_STATUS_MODE_LSB+:3]  = adapt_stat_i.mode;
        rd_word[ADAPT_STATUS_GUARD_ACTIVE] = adapt_stat_i.guard_active;
        rd_word[ADAPT_STATUS_SINGULAR]     = adapt_stat_i.singular;
        rd_word[ADAPT_STATUS_SNAP_VALID]   = adapt_stat_i.snap_valid;
        rd_word[ADAPT_STATUS_STAGE_LSB+:3]   = adapt_stat_i.stage;
        rd_word[ADAPT_STATUS_ATTEMPT_LSB+:3] = adapt_stat_i.attempt;
        rd_word[ADAPT_STATUS_AIDED_X]        = adapt_stat_i.aided[0];
        rd_word[ADAPT_STATUS_AIDED_Y]        = adapt_stat_i.aided[1];
        rd_word[ADAPT_STATUS_ACQ_FAILED]     = adapt_stat_i.acq_failed;
        rd_word[ADAPT_STATUS_ACQUIRED]       = adapt_stat_i.acquired;
      end
      T_ADAPT_STAGE_VIDX: rd_word = adapt_stat_i.stage_vidx;
      T_ADAPT_MEASURE: rd_word = adapt_stat_i.measure;
      T_TIMING_RATE: rd_word = loop_stat_i.timing_rate;
      T_CAL_STATUS: begin
        rd_word[CAL_STATUS_DONE]              = adapt_stat_i.cal_done;
        rd_word[CAL_STATUS_WEAK_LSB+:NUM_POL] = adapt_stat_i.cal_weak;
        rd_word[CAL_STATUS_CAND_LSB+:NUM_POL] = adapt_stat_i.cal_cand;
        rd_word[CAL_STATUS_FLIP_LSB+:NUM_POL] = adapt_stat_i.cal_flip;
        rd_word[CAL_STATUS_ALIAS_LSB+:2]      = adapt_stat_i.cal_alias;
        rd_word[CAL_STATUS_STATE_LSB+:3]      = adapt_stat_i.cal_state;
      end
      T_CAL_SKEW: rd_word = adapt_stat_i.cal_skew;
      T_CAL_FACTOR: begin
        rd_word[CAL_FACTOR_CROSS_LSB+:16] = adapt_stat_i.cal_cross[rd_dec_q.index[0]];
        rd_word[CAL_FACTOR_GAIN_LSB+:16]  = adapt_stat_i.cal_gain[rd_dec_q.index[0]];
      end
      T_ADAPT_UPDATES: rd_word = adapt_stat_i.updates;
      T_ADAPT_DET: rd_word = adapt_stat_i.det;
      T_ADAPT_SNAP_VIDX: rd_word = adapt_stat_i.snap_vidx;
      T_STATS_LO: rd_word = stats_low;
      T_STATS_HI: rd_word = 32'(stats_high);
      T_STATS_STATUS: begin
        rd_word[STATS_STATUS_COUNTING]  = stats_stat_i.hist_counting;
        rd_word[STATS_STATUS_ARMED]     = stats_stat_i.snap_armed;
        rd_word[STATS_STATUS_CAPTURING] = stats_stat_i.snap_capturing;
        rd_word[STATS_STATUS_FULL]      = stats_stat_i.snap_full;
        rd_word[STATS_STATUS_CLEARING]  = stats_clearing_i;
      end
      T_STATS_SNAP_VIDX: rd_word = stats_stat_i.snap_vidx;
      default: rd_word = '0;
    endcase
  end

  // high halves latched in the cycle the low half is read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hi_q <= '0;
    end else if (rd_s1_q && rd_dec_q.target == T_BER_LO) begin
      for (int c = 0; c < BER_COUNTERS; c++) begin
        if (counter == COUNTER_W'(c)) begin
          hi_q[rd_dec_q.pol][c] <= ber_counters[rd_dec_q.pol][c][CNT_W-1:32];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stats_hi_q <= '0;
    end else if (rd_s1_q && rd_dec_q.target == T_STATS_LO) begin
      for (int c = 0; c < STATS_COUNTERS; c++) begin
        if (stats_index == STATS_INDEX_W'(c)) begin
          stats_hi_q[rd_dec_q.pol][c] <= stats_counters[rd_dec_q.pol][c][CNT_W-1:32];
        end
      end
    end
  end

  // window reads wait for the unit that owns the window
  logic                   win_start;
  logic                   win_done;
  logic [AXIL_DATA_W-1:0] win_data;
  logic                   win_err;

  assign win_start = rd_s1_q && rd_dec_q.target == T_WIN;

  vn_win_port #(
      .WAIT_MAX(WIN_WAIT_MAX)
  ) u_win (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (win_start),
      .win_i      (rd_dec_q.win),
      .index_i    (rd_dec_q.win_index),
      .done_o     (win_done),
      .data_o     (win_data),
      .err_o      (win_err),
      .win_req_o  (win_req_o),
      .adapt_rsp_i(adapt_win_rsp_i),
      .stats_rsp_i(stats_win_rsp_i)
  );

  assign rd_done_o = (rd_s1_q && !win_start) || win_done;
  assign rd_data_o = win_done ? win_data : rd_word;
  assign rd_err_o  = win_done ? win_err : rd_dec_q.target == T_NONE;

  // verilator lint_off SYNCASYNCNET
  // disable iff in the assertions samples the asynchronous reset
  `VN_ASSERT(status_only_defined_bits, (int_status_q & ~INT_ENABLE_MASK) == '0)
  `VN_ASSERT(enable_only_defined_bits, (int_enable_q & ~INT_ENABLE_MASK) == '0)
  `VN_ASSERT(irq_matches_status, irq_o == |(int_status_q & int_enable_q))
  `VN_ASSERT(coef_write_blocked, wr_valid_i && wr_coef && coef_lock_i |-> wr_err_o)
  `VN_ASSERT(
      counter_index_range,
      rd_s1_q && rd_dec_q.target inside {T_BER_LO, T_BER_HI} |-> rd_dec_q.index < 8'(BER_COUNTERS))
  `VN_ASSERT(
      stats_index_range,
      rd_s1_q && rd_dec_q.target inside {T_STATS_LO, T_STATS_HI} |-> rd_dec_q.index < 8'(STATS_COUNTERS))
  `VN_ASSERT(window_read_waits, win_start |-> !rd_done_o)
  `VN_ASSERT_KNOWN(irq_known, irq_o)
  // verilator lint_on SYNCASYNCNET

endmodule
