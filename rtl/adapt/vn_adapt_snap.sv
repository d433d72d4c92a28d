`include "vn_assert.svh"

module vn_adapt_snap
  import vn_eq_pkg::*;
  import vn_adapt_pkg::*;
(
    input  logic                clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input  logic                rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                clear_i,
    input  logic                req_i,

    // data vectors accepted by the mimo, any vector accepted by the butterfly
    input  logic                rs_data_i,
    input  logic                rs_sor_i,
    input  logic [VIDX_W-1:0]   rs_idx_i,
    input  logic                bf_valid_i,
    input  logic [VIDX_W-1:0]   bf_idx_i,

    // only the upper halves are kept
    // verilator lint_off UNUSEDSIGNAL
    input  vn_mimo_acc_t        mimo_coef_i,
    input  vn_bfly_acc_t        bfly_coef_i,
    // verilator lint_on UNUSEDSIGNAL

    input  vn_win_req_t         win_req_i,
    output vn_win_rsp_t         win_rsp_o,

    output logic                snap_valid_o,
    output logic [VIDX_W-1:0]   snap_vidx_o
);

  localparam int unsigned MIMO_WORDS = MIMO_FILTERS * (MIMO_TAPS_MAX + 1);
  localparam int unsigned BFLY_WORDS = BFLY_FILTERS * (BFLY_TAPS_MAX + 1);
  localparam int unsigned MIMO_TAP_W = $clog2(MIMO_TAPS_MAX + 1);
  localparam int unsigned BFLY_TAP_W = $clog2(BFLY_TAPS_MAX + 1);
  localparam int unsigned MIMO_FILTER_W = $clog2(MIMO_FILTERS);
  localparam int unsigned BFLY_FILTER_W = $clog2(BFLY_FILTERS);

  typedef enum logic [1:0] {
    SNAP_IDLE,
    SNAP_WAIT_MIMO,
    SNAP_WAIT_BFLY,
    SNAP_TAKE_BFLY
  } snap_state_e;

  snap_state_e           state_q;
  logic [VIDX_W-1:0]     vidx_q;
  logic [VIDX_W-1:0]     snap_vidx_q;
  logic                  valid_q;
  logic [COEF_O_LAT-1:0] mimo_take_q;
  logic [COEF_O_LAT-1:0] bfly_take_q;
  logic                  mimo_hit;
  logic                  bfly_hit;

  assign mimo_hit = state_q == SNAP_WAIT_MIMO && rs_data_i && !rs_sor_i;
  assign bfly_hit = state_q == SNAP_WAIT_BFLY && bf_valid_i && bf_idx_i == vidx_q + VIDX_W'(2);

  // request, mimo copy, butterfly copy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= SNAP_IDLE;
      vidx_q      <= '0;
      snap_vidx_q <= '0;
      valid_q     <= 1'b0;
      mimo_take_q <= '0;
      bfly_take_q <= '0;
    end else if (clear_i) begin
      state_q     <= SNAP_IDLE;
      mimo_take_q <= '0;
      bfly_take_q <= '0;
    end else begin
      mimo_take_q <= {mimo_take_q[COEF_O_LAT-2:0], mimo_hit};
      bfly_take_q <= {bfly_take_q[COEF_O_LAT-2:0], bfly_hit};
      unique case (state_q)
        SNAP_IDLE: begin
          if (req_i) begin
            state_q <= SNAP_WAIT_MIMO;
            valid_q <= 1'b0;
          end
        end
        SNAP_WAIT_MIMO: begin
          if (mimo_hit) begin
            state_q <= SNAP_WAIT_BFLY;
            vidx_q  <= rs_idx_i - 1'b1;
          end
        end
        SNAP_WAIT_BFLY: begin
          if (bfly_hit) state_q <= SNAP_TAKE_BFLY;
        end
        default: begin
          if (bfly_take_q[COEF_O_LAT-1]) begin
            state_q     <= SNAP_IDLE;
            valid_q     <= 1'b1;
            snap_vidx_q <= vidx_q;
          end
        end
      endcase
    end
  end

  // readout copy, upper halves of the registers
  vn_coef_t  [MIMO_FILTERS-1:0][MIMO_TAPS_MAX-1:0] mimo_copy_q;
  vn_ccoef_t [BFLY_FILTERS-1:0][BFLY_TAPS_MAX-1:0] bfly_copy_q;

  always_ff @(posedge clk_i) begin
    if (mimo_take_q[COEF_O_LAT-1]) begin
      for (int f = 0; f < MIMO_FILTERS; f++) begin
        for (int k = 0; k < MIMO_TAPS_MAX; k++) begin
          mimo_copy_q[f][k] <= mimo_coef_i[f][k][COEF_ACC_W-1-:COEF_W];
        end
      end
    end
    if (bfly_take_q[COEF_O_LAT-1]) begin
      for (int f = 0; f < BFLY_FILTERS; f++) begin
        for (int k = 0; k < BFLY_TAPS_MAX; k++) begin
          bfly_copy_q[f][k].re <= bfly_coef_i[f][k].re[COEF_ACC_W-1-:COEF_W];
          bfly_copy_q[f][k].im <= bfly_coef_i[f][k].im[COEF_ACC_W-1-:COEF_W];
        end
      end
    end
  end

  assign snap_valid_o = valid_q;
  assign snap_vidx_o  = snap_vidx_q;

  // window reads, answered two clocks after the request
  logic                      read_q;
  logic                      read_err_q;
  logic                      read_bfly_q;
  logic [MIMO_FILTER_W-1:0]  mimo_filter_q;
  logic [MIMO_TAP_W-1:0]     mimo_tap_q;
  logic [BFLY_FILTER_W-1:0]  bfly_filter_q;
  logic [BFLY_TAP_W-1:0]     bfly_tap_q;
  logic                      mimo_req;
  logic                      bfly_req;
  logic                      mimo_bad;
  logic                      bfly_bad;

  assign mimo_req = win_req_i.valid && win_req_i.win == WIN_MIMO_RD;
  assign bfly_req = win_req_i.valid && win_req_i.win == WIN_BFLY_RD;
  assign mimo_bad = win_req_i.index >= WIN_INDEX_W'(MIMO_WORDS)
                 || win_req_i.index[MIMO_TAP_W-1:0] == MIMO_TAP_W'(MIMO_TAPS_MAX);
  assign bfly_bad = win_req_i.index >= WIN_INDEX_W'(BFLY_WORDS)
                 || win_req_i.index[BFLY_TAP_W-1:0] == BFLY_TAP_W'(BFLY_TAPS_MAX);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= (mimo_req || bfly_req) && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    read_err_q    <= !valid_q || (mimo_req ? mimo_bad : bfly_bad);
    read_bfly_q   <= bfly_req;
    mimo_filter_q <= win_req_i.index[MIMO_TAP_W+:MIMO_FILTER_W];
    mimo_tap_q    <= win_req_i.index[MIMO_TAP_W-1:0];
    bfly_filter_q <= win_req_i.index[BFLY_TAP_W+:BFLY_FILTER_W];
    bfly_tap_q    <= win_req_i.index[BFLY_TAP_W-1:0];
  end

  vn_win_rsp_t rsp_q;
  vn_coef_t    mimo_word;
  vn_ccoef_t   bfly_word;

  // rows padded to a power of two, the padding word is answered as an error
  vn_coef_t  [(1<<MIMO_TAP_W)-1:0] mimo_row;
  vn_ccoef_t [(1<<BFLY_TAP_W)-1:0] bfly_row;

  assign mimo_row  = {COEF_W'(0), mimo_copy_q[mimo_filter_q]};
  assign bfly_row  = {$bits(vn_ccoef_t)'(0), bfly_copy_q[bfly_filter_q]};
  assign mimo_word = mimo_row[mimo_tap_q];
  assign bfly_word = bfly_row[bfly_tap_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else if (!read_q || clear_i) begin
      rsp_q <= '0;
    end else begin
      rsp_q.valid <= 1'b1;
      rsp_q.err   <= read_err_q;
      if (read_err_q) rsp_q.data <= '0;
      else if (read_bfly_q) rsp_q.data <= {bfly_word.im, bfly_word.re};
      else rsp_q.data <= AXIL_DATA_W'(mimo_word);
    end
  end

  assign win_rsp_o = rsp_q;

  `VN_ASSERT_KNOWN(snap_state_known, state_q)
  `VN_ASSERT_KNOWN(snap_rsp_valid_known, win_rsp_o.valid)
  `VN_ASSERT(snap_rsp_after_read, win_rsp_o.valid |-> $past(read_q))
  `VN_ASSERT(snap_valid_idle, valid_q |-> state_q == SNAP_IDLE)
  `VN_COVER(snap_done_c, state_q == SNAP_TAKE_BFLY && bfly_take_q[COEF_O_LAT-1])
  `VN_COVER(snap_read_c, win_rsp_o.valid && !win_rsp_o.err)

endmodule
