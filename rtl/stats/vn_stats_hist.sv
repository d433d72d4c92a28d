`include "vn_assert.svh"

module vn_stats_hist
  import vn_eq_pkg::*;
#(
    parameter int unsigned BINS = 4096,
    parameter int unsigned COUNT_W = 32,
    localparam int unsigned BIN_W = $clog2(BINS)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic clear_i,

    // symbols to count
    input logic                                       count_i,
    input logic    [VEC_SYMBOLS-1:0]                  slot_valid_i,
    input vn_sym_t [    NUM_POL-1:0][VEC_SYMBOLS-1:0] sym_i,

    // clear sweep, owns every port while high
    input logic             sweep_i,
    input logic [BIN_W-1:0] sweep_addr_i,

    // host read, answered three clocks later on rd_sum_o
    input  logic               rd_i,
    input  logic               rd_pol_i,
    input  logic [  BIN_W-1:0] rd_bin_i,
    output logic [COUNT_W-1:0] rd_sum_o,
    output logic               busy_o
);

  localparam int unsigned COPIES = 2 * VEC_SYMBOLS;
  localparam int unsigned AXIS_BITS = BIN_W / 2;
  localparam int unsigned BIN_SHIFT = 7;
  localparam int unsigned HALF_W = COUNT_W + $clog2(COPIES / 2);
  localparam int unsigned SUM_W = COUNT_W + $clog2(COPIES);

  typedef logic signed [SYM_W-BIN_SHIFT-1:0] vn_coarse_t;

  // bin index of one dimension, clamped to the axis
  function automatic logic [AXIS_BITS-1:0] axis_bin(logic signed [SYM_W-1:0] v);
    vn_coarse_t coarse;
    coarse = vn_coarse_t'(v >>> BIN_SHIFT);
    if (coarse < -vn_coarse_t'(2 ** (AXIS_BITS - 1))) begin
      return '0;
    end else if (coarse > vn_coarse_t'(2 ** (AXIS_BITS - 1) - 1)) begin
      return '1;
    end
    return AXIS_BITS'(coarse) ^ AXIS_BITS'(2 ** (AXIS_BITS - 1));
  endfunction

  // count reads
  logic [NUM_POL-1:0][VEC_SYMBOLS-1:0]            rd_valid_q;
  logic [NUM_POL-1:0][VEC_SYMBOLS-1:0][BIN_W-1:0] rd_bin_q;
  logic                                           parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= '0;
      parity_q   <= 1'b0;
    end else begin
      parity_q <= !parity_q;
      for (int p = 0; p < NUM_POL; p++) begin
        for (int s = 0; s < VEC_SYMBOLS; s++) begin
          rd_valid_q[p][s] <= count_i && slot_valid_i[s] && !sweep_i && !clear_i;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int s = 0; s < VEC_SYMBOLS; s++) begin
        rd_bin_q[p][s] <= {axis_bin(sym_i[p][s].re), axis_bin(sym_i[p][s].im)};
      end
    end
  end

  // count writes to the copy read in the clock before
  logic [NUM_POL-1:0][VEC_SYMBOLS-1:0]            wr_valid_q;
  logic [NUM_POL-1:0][VEC_SYMBOLS-1:0][BIN_W-1:0] wr_bin_q;
  logic                                           wr_parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= '0;
    end else begin
      wr_valid_q <= sweep_i || clear_i ? '0 : rd_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    wr_bin_q    <= rd_bin_q;
    wr_parity_q <= parity_q;
  end

  // copies by polarization, slot and clock parity
  logic [NUM_POL-1:0][VEC_SYMBOLS-1:0][1:0]              ram_en;
  logic [NUM_POL-1:0][VEC_SYMBOLS-1:0][1:0]              ram_we;
  logic [NUM_POL-1:0][VEC_SYMBOLS-1:0][1:0][  BIN_W-1:0] ram_addr;
  logic [NUM_POL-1:0][VEC_SYMBOLS-1:0][1:0][COUNT_W-1:0] ram_wdata;
  logic [NUM_POL-1:0][VEC_SYMBOLS-1:0][1:0][COUNT_W-1:0] ram_rdata;
  logic [NUM_POL-1:0][VEC_SYMBOLS-1:0][1:0]              count_read;
  logic [NUM_POL-1:0][VEC_SYMBOLS-1:0][1:0]              count_write;

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int s = 0; s < VEC_SYMBOLS; s++) begin
        for (int k = 0; k < 2; k++) begin
          count_read[p][s][k]  = rd_valid_q[p][s] && parity_q == 1'(k);
          count_write[p][s][k] = wr_valid_q[p][s] && wr_parity_q == 1'(k);
          ram_en[p][s][k]      = 1'b0;
          ram_we[p][s][k]      = 1'b0;
          ram_addr[p][s][k]    = rd_bin_q[p][s];
          ram_wdata[p][s][k]   = '0;
          if (sweep_i) begin
            ram_en[p][s][k]   = 1'b1;
            ram_we[p][s][k]   = 1'b1;
            ram_addr[p][s][k] = sweep_addr_i;
          end else if (count_write[p][s][k]) begin
            ram_en[p][s][k] = 1'b1;
            ram_we[p][s][k] = 1'b1;
            ram_addr[p][s][k] = wr_bin_q[p][s];
            ram_wdata[p][s][k] = &ram_rdata[p][s][k] ? ram_rdata[p][s][k] :
                                 ram_rdata[p][s][k] + COUNT_W'(1);
          end else if (count_read[p][s][k]) begin
            ram_en[p][s][k] = 1'b1;
          end else if (rd_i && rd_pol_i == 1'(p)) begin
            ram_en[p][s][k]   = 1'b1;
            ram_addr[p][s][k] = rd_bin_i;
          end
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_POL; p++) begin : g_pol
    for (genvar s = 0; s < VEC_SYMBOLS; s++) begin : g_slot
      for (genvar k = 0; k < 2; k++) begin : g_parity
        vn_ram_1rw #(
            .WIDTH(COUNT_W),
            .DEPTH(BINS)
        ) u_copy (
            .clk_i  (clk_i),
            .en_i   (ram_en[p][s][k]),
            .we_i   (ram_we[p][s][k]),
            .addr_i (ram_addr[p][s][k]),
            .wdata_i(ram_wdata[p][s][k]),
            .rdata_o(ram_rdata[p][s][k])
        );
      end
    end
  end

  // host read, eight copies summed in three steps
  logic                                         host_q;
  logic                                         host_pol_q;
  logic [ COPIES-1:0][COUNT_W-1:0]              word_q;
  logic [        1:0][ HALF_W-1:0]              half_q;
  logic [NUM_POL-1:0][ COPIES-1:0][COUNT_W-1:0] copy_word;
  logic [  SUM_W-1:0]                           sum;

  always_comb begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int s = 0; s < VEC_SYMBOLS; s++) begin
        for (int k = 0; k < 2; k++) begin
          copy_word[p][2*s+k] = ram_rdata[p][s][k];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_q     <= 1'b0;
      host_pol_q <= 1'b0;
    end else begin
      host_q     <= rd_i;
      host_pol_q <= rd_pol_i;
    end
  end

  // The read words are registered before the adders, which keeps the macros' bank select off
  // the adder path. The four-word sums then take the clock that the pair sums took.
  always_ff @(posedge clk_i) begin
    word_q <= copy_word[host_pol_q];
    for (int h = 0; h < 2; h++) begin
      half_q[h] <= HALF_W'(word_q[4*h]) + HALF_W'(word_q[4*h+1]) + HALF_W'(word_q[4*h+2]) +
                   HALF_W'(word_q[4*h+3]);
    end
  end

  assign sum = SUM_W'(half_q[0]) + SUM_W'(half_q[1]);
  assign rd_sum_o = |sum[SUM_W-1:COUNT_W] ? '1 : sum[COUNT_W-1:0];
  assign busy_o = |rd_valid_q || |wr_valid_q;

  // a copy is never read and written in one clock, and the host reads only an idle histogram
  `VN_ASSERT(copy_single_access, (count_read & count_write) == '0)
  `VN_ASSERT(host_read_idle, rd_i |-> !sweep_i && !busy_o)
  `VN_ASSERT(read_then_write, wr_valid_q != '0 |-> $past(rd_valid_q) == wr_valid_q)
  `VN_ASSERT(parity_alternates, wr_valid_q != '0 |-> wr_parity_q != parity_q)
  `VN_ASSERT_KNOWN(count_known, wr_valid_q != '0 ? {wr_bin_q, wr_parity_q} : '0)
  `VN_ASSERT(host_pair_known, host_q |-> !$isunknown(copy_word[host_pol_q]))

endmodule
