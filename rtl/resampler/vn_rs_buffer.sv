`include "vn_assert.svh"

module vn_rs_buffer
  import vn_eq_pkg::*;
#(
    parameter int unsigned DEPTH  = RS_BUF_SAMPLES,
    parameter int unsigned WINDOW = 32
) (
    input logic clk_i,
    // the checks sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic clear_i,

    input vn_grp_t grp_i,

    input logic                       read_i,
    input logic [                2:0] skip_i,
    input logic [$clog2(DEPTH+1)-1:0] retire_i,

    output logic        [$clog2(DEPTH+1)-1:0]             occupancy_o,
    output logic                                          ended_o,
    output logic                                          error_o,
    output vn_rs_samp_t [       NUM_TRIB-1:0][WINDOW-1:0] window_o,
    output vn_rs_samp_t [       NUM_TRIB-1:0]             head_o
);

  localparam int unsigned BANKS = GRP_SAMPLES;
  localparam int unsigned ROWS = DEPTH / BANKS;
  localparam int unsigned PORTS = WINDOW / BANKS;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned OCC_W = $clog2(DEPTH + 1);

  typedef vn_rs_samp_t [NUM_TRIB-1:0] column_t;

  column_t [       ROWS-1:0][BANKS-1:0] store_q;

  logic                                 wr_valid_q;
  logic                                 wr_last_q;
  logic                                 wr_err_q;
  logic    [GRP_COUNT_W-1:0]            wr_count_q;
  column_t [      BANKS-1:0]            wr_samp_q;
  logic    [      PTR_W-1:0]            wr_ptr_q;
  logic    [      PTR_W-1:0]            rd_ptr_q;
  logic    [      OCC_W-1:0]            occupancy_q;
  logic                                 ended_q;
  logic                                 error_q;

  column_t [      BANKS-1:0][PORTS-1:0] bank_q;
  logic    [     BANK_W-1:0]            bank_offset_q;

  // input register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
      wr_last_q  <= 1'b0;
      wr_err_q   <= 1'b0;
      wr_count_q <= '0;
    end else if (clear_i) begin
      wr_valid_q <= 1'b0;
      wr_last_q  <= 1'b0;
      wr_err_q   <= 1'b0;
      wr_count_q <= '0;
    end else begin
      wr_valid_q <= grp_i.valid;
      wr_last_q  <= grp_i.valid && grp_i.last;
      wr_err_q   <= grp_i.valid && grp_i.err;
      wr_count_q <= grp_i.valid ? grp_i.count : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grp_i.valid) begin
      for (int s = 0; s < BANKS; s++) begin
        for (int k = 0; k < NUM_TRIB; k++) begin
          wr_samp_q[s][k] <= grp_i.samp[k][s];
        end
      end
    end
  end

  // write, rotated so every bank takes at most one sample
  always_ff @(posedge clk_i) begin
    if (wr_valid_q) begin
      for (int b = 0; b < BANKS; b++) begin
        logic [BANK_W-1:0] slot;
        logic [ ROW_W-1:0] row;
        slot = BANK_W'(b) - wr_ptr_q[BANK_W-1:0];
        row  = wr_ptr_q[PTR_W-1:BANK_W] + ROW_W'(BANK_W'(b) < wr_ptr_q[BANK_W-1:0]);
        if (GRP_COUNT_W'(slot) < wr_count_q) begin
          store_q[row][b] <= wr_samp_q[slot];
        end
      end
    end
  end

  // pointers and occupancy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      occupancy_q <= '0;
      ended_q     <= 1'b0;
      error_q     <= 1'b0;
    end else if (clear_i) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      occupancy_q <= '0;
      ended_q     <= 1'b0;
      error_q     <= 1'b0;
    end else begin
      wr_ptr_q    <= wr_ptr_q + PTR_W'(wr_count_q);
      rd_ptr_q    <= rd_ptr_q + (read_i ? PTR_W'(retire_i) : '0);
      occupancy_q <= occupancy_q + OCC_W'(wr_count_q) - (read_i ? retire_i : '0);
      if (wr_last_q) begin
        ended_q <= 1'b1;
        error_q <= wr_err_q;
      end
    end
  end

  assign occupancy_o = occupancy_q;
  assign ended_o     = ended_q;
  assign error_o     = error_q;

  // read: each bank gives the two rows the window can touch
  // A skip moves the window of the first vector of a record and leaves the retired count alone.
  // It comes only with a read pointer of 0, so an OR adds it, and the sample ahead of the window
  // is taken from row 0.
  logic [PTR_W-1:0] window_ptr;
  column_t head_q;

  assign window_ptr = rd_ptr_q | PTR_W'(skip_i);

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int t = 0; t < PORTS; t++) begin
          logic [ROW_W-1:0] row;
          row = window_ptr[PTR_W-1:BANK_W] + ROW_W'(BANK_W'(b) < window_ptr[BANK_W-1:0]) +
              ROW_W'(t);
          bank_q[b][t] <= store_q[row][b];
        end
      end
      bank_offset_q <= window_ptr[BANK_W-1:0];
      head_q <= (skip_i == '0) ? '0 : store_q[0][BANK_W'(skip_i-3'd1)];
    end
  end

  // rotate into window order
  logic read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= read_i && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      for (int i = 0; i < WINDOW; i++) begin
        logic [BANK_W-1:0] bank;
        bank = bank_offset_q + BANK_W'(i);
        for (int k = 0; k < NUM_TRIB; k++) begin
          window_o[k][i] <= bank_q[bank][i/BANKS][k];
        end
      end
      head_o <= head_q;
    end
  end

  // checks
`ifndef SYNTHESIS
  logic [31:0] written_q;
  logic [31:0] retired_q;
  logic        group_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q    <= '0;
      retired_q    <= '0;
      group_seen_q <= 1'b0;
    end else if (clear_i) begin
      written_q    <= '0;
      retired_q    <= '0;
      group_seen_q <= 1'b0;
    end else begin
      group_seen_q <= group_seen_q || grp_i.valid;
      written_q <= written_q + (grp_i.valid ? 32'(grp_i.count) : '0);
      retired_q <= retired_q + (read_i ? 32'(retire_i) : '0);
    end
  end

  `VN_ASSERT(rs_buf_occupancy_max, occupancy_q <= OCC_W'(DEPTH))
  `VN_ASSERT(rs_buf_retire_held, read_i |-> retire_i <= occupancy_q)
  `VN_ASSERT(rs_buf_skip_first, read_i && skip_i != '0 |-> rd_ptr_q == '0 && skip_i <= 3'd4)
  `VN_ASSERT(rs_buf_no_loss, written_q == retired_q + 32'(occupancy_q) + 32'(wr_count_q))
  `VN_ASSERT(rs_buf_pointers, PTR_W'(wr_ptr_q - rd_ptr_q) == PTR_W'(occupancy_q))
  `VN_ASSERT(rs_buf_group_count, grp_i.valid |-> grp_i.count <= GRP_COUNT_W'(GRP_SAMPLES))
  `VN_ASSERT(rs_buf_first, grp_i.valid |-> grp_i.first == !group_seen_q)
  `VN_ASSERT(rs_buf_after_end, grp_i.valid |-> !ended_q && !wr_last_q)
  `VN_ASSERT_KNOWN(rs_buf_known, {wr_valid_q, read_i, occupancy_q})
`endif

endmodule
