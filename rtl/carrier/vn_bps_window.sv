`include "vn_assert.svh"

module vn_bps_window
  import vn_eq_pkg::*;
#(
    parameter int unsigned PHASES = 2 * BPS_LANES,
    parameter int unsigned DIST_W = 15,
    parameter int unsigned SUM_W  = 21
) (
    input  logic                                                     clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input  logic                                                     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                                     clear_i,
    input  logic                                                     valid_i,
    input  logic                                                     sor_i,
    input  logic           [VEC_SYMBOLS-1:0][PHASES-1:0][DIST_W-1:0] dist_i,
    input  logic           [            5:0]                         half_i,
    input  vn_bps_phases_e                                           phases_i,
    output logic                                                     valid_o,
    output logic           [VEC_SYMBOLS-1:0][       5:0]             estimate_o
);

  localparam int unsigned LOOKAHEAD = 8;
  localparam int unsigned PRE_W = DIST_W + 2;
  localparam int unsigned WORD_W = PHASES * SUM_W;
  localparam int unsigned RIGHT_DEPTH = 16;
  localparam int unsigned LEFT_DEPTH = 32;
  localparam int unsigned RIGHT_AW = $clog2(RIGHT_DEPTH);
  localparam int unsigned LEFT_AW = $clog2(LEFT_DEPTH);
  localparam int unsigned AGE_W = 5;
  localparam int unsigned OLDEST = 2 * LOOKAHEAD + 1;
  localparam int unsigned ARGMIN_LATENCY = 3;
  localparam int unsigned TAIL = 2 + ARGMIN_LATENCY;

  typedef logic [PHASES-1:0][SUM_W-1:0] prefix_slot_t;

  // partial sums inside the vector
  logic pre_valid_q, pre_sor_q;
  logic [VEC_SYMBOLS-1:0][PHASES-1:0][PRE_W-1:0] pre_q;

  // one record-start flag per test phase for the accumulator reset
  (* keep *) logic [PHASES-1:0] restart_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_valid_q <= 1'b0;
      pre_sor_q   <= 1'b0;
      restart_q   <= '0;
    end else if (clear_i) begin
      pre_valid_q <= 1'b0;
      pre_sor_q   <= 1'b0;
      restart_q   <= '0;
    end else begin
      pre_valid_q <= valid_i;
      pre_sor_q   <= valid_i && sor_i;
      restart_q   <= {PHASES{valid_i && sor_i}};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < PHASES; k++) begin
      pre_q[0][k] <= PRE_W'(dist_i[0][k]);
      pre_q[1][k] <= PRE_W'(dist_i[0][k]) + PRE_W'(dist_i[1][k]);
      pre_q[2][k] <= PRE_W'(dist_i[0][k]) + PRE_W'(dist_i[1][k]) + PRE_W'(dist_i[2][k]);
      pre_q[3][k] <= PRE_W'(dist_i[0][k]) + PRE_W'(dist_i[1][k]) + PRE_W'(dist_i[2][k])
                   + PRE_W'(dist_i[3][k]);
    end
  end

  // running prefix, modulo 2**SUM_W
  logic [PHASES-1:0][SUM_W-1:0] acc_q, acc_base;
  prefix_slot_t [VEC_SYMBOLS-1:0] prefix_new;

  always_comb begin
    for (int k = 0; k < PHASES; k++) begin
      acc_base[k] = restart_q[k] ? '0 : acc_q[k];
      for (int s = 0; s < VEC_SYMBOLS; s++) begin
        prefix_new[s][k] = acc_base[k] + SUM_W'(pre_q[s][k]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) acc_q <= '0;
    else if (clear_i) acc_q <= '0;
    else if (pre_valid_q) acc_q <= prefix_new[VEC_SYMBOLS-1];
  end

  // history write pointer and the number of vectors written since the record start
  logic [LEFT_AW-1:0] write_ptr_q;
  logic [AGE_W-1:0] fill_q, fill_d;
  logic written_q;

  always_comb begin
    fill_d = fill_q;
    if (pre_sor_q) fill_d = AGE_W'(1);
    else if (fill_q <= AGE_W'(OLDEST)) fill_d = fill_q + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      fill_q      <= '0;
      written_q   <= 1'b0;
    end else if (clear_i) begin
      write_ptr_q <= '0;
      fill_q      <= '0;
      written_q   <= 1'b0;
    end else begin
      written_q <= pre_valid_q;
      if (pre_valid_q) begin
        write_ptr_q <= write_ptr_q + 1'b1;
        fill_q      <= fill_d;
      end
    end
  end

  // read ages of the window ends for the output vector
  // Slot s of output vector n needs the prefix at 4n + h + s (right end) and at 4n - h - 1 + s
  // (left end). Bank b holds slot b of every vector, so each end reads every bank once, from
  // the vector that holds the one position of its four that falls in that bank. The settings
  // arrive with the write of vector n + 8, so the read addresses are registered ahead of the
  // read in the next clock.
  logic [3:0][AGE_W-1:0] right_age, left_age;
  logic [3:0][RIGHT_AW-1:0] right_addr_q;
  logic [3:0][LEFT_AW-1:0] left_addr_q;
  logic [3:0] left_live_q;
  logic [1:0] half_low_q;
  vn_bps_phases_e phases_q;

  always_comb begin
    int position;
    for (int b = 0; b < 4; b++) begin
      position = int'(half_i) + ((b - int'(half_i)) & 3);
      right_age[b] = AGE_W'(LOOKAHEAD - (position >>> 2));
      position = -int'(half_i) - 1 + ((b + int'(half_i) + 1) & 3);
      left_age[b] = AGE_W'(LOOKAHEAD - (position >>> 2));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_low_q  <= '0;
      phases_q    <= BPS_PHASES_8;
      left_live_q <= '0;
    end else if (clear_i) begin
      half_low_q  <= '0;
      phases_q    <= BPS_PHASES_8;
      left_live_q <= '0;
    end else if (pre_valid_q) begin
      half_low_q <= half_i[1:0];
      phases_q   <= phases_i;
      for (int b = 0; b < 4; b++) left_live_q[b] <= left_age[b] < fill_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < 4; b++) begin
      right_addr_q[b] <= RIGHT_AW'(write_ptr_q - right_age[b]);
      left_addr_q[b]  <= LEFT_AW'(write_ptr_q - left_age[b]);
    end
  end

  // prefix history, one bank per slot, each end a copy of its own
  logic [3:0][WORD_W-1:0] right_word, left_word;

  for (genvar b = 0; b < 4; b++) begin : g_bank
    vn_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(RIGHT_DEPTH)
    ) u_right (
        .clk_i  (clk_i),
        .re_i   (written_q),
        .raddr_i(right_addr_q[b]),
        .rdata_o(right_word[b]),
        .we_i   (pre_valid_q),
        .waddr_i(write_ptr_q[RIGHT_AW-1:0]),
        .wdata_i(prefix_new[b])
    );

    vn_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(LEFT_DEPTH)
    ) u_left (
        .clk_i  (clk_i),
        .re_i   (written_q),
        .raddr_i(left_addr_q[b]),
        .rdata_o(left_word[b]),
        .we_i   (pre_valid_q),
        .waddr_i(write_ptr_q),
        .wdata_i(prefix_new[b])
    );
  end

  // selects for the fetched words, one copy per bank and test phase
  // The left word paired with right bank b comes from bank b + 1 when h is odd and from bank
  // b + 3 when h is even (W = 2h + 1 apart). A left position before the record start reads 0.
  (* keep *) logic [3:0][PHASES-1:0] take_next_q, take_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_next_q <= '0;
      take_prev_q <= '0;
    end else if (clear_i) begin
      take_next_q <= '0;
      take_prev_q <= '0;
    end else begin
      for (int b = 0; b < 4; b++) begin
        take_next_q[b] <= {PHASES{half_low_q[0] && left_live_q[(b+1)&3]}};
        take_prev_q[b] <= {PHASES{!half_low_q[0] && left_live_q[(b+3)&3]}};
      end
    end
  end

  // test phases outside the settings, per tree level and half of each argmin tree
  logic [2:0] phase_mask;
  logic [1:0][2:0] narrow_fetch_q;
  (* keep *) logic [3:0][1:0][2:0] narrow_q;

  always_comb begin
    unique case (phases_q)
      BPS_PHASES_8:  phase_mask = 3'b111;
      BPS_PHASES_16: phase_mask = 3'b011;
      BPS_PHASES_32: phase_mask = 3'b001;
      default:       phase_mask = 3'b000;
    endcase
  end

  always_ff @(posedge clk_i) begin
    narrow_fetch_q <= {2{phase_mask}};
    narrow_q       <= {4{narrow_fetch_q}};
  end

  // window sums per right bank
  prefix_slot_t [3:0] window_d, window_q;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      for (int k = 0; k < PHASES; k++) begin
        window_d[b][k] = right_word[b][k*SUM_W+:SUM_W]
                       - ({SUM_W{take_next_q[b][k]}} & left_word[(b+1)&3][k*SUM_W+:SUM_W]
                        | {SUM_W{take_prev_q[b][k]}} & left_word[(b+3)&3][k*SUM_W+:SUM_W]);
      end
    end
  end

  always_ff @(posedge clk_i) window_q <= window_d;

  // best test phase per bank
  logic [3:0][5:0] bank_estimate;

  for (genvar b = 0; b < 4; b++) begin : g_argmin
    vn_bps_argmin #(
        .SUM_W(SUM_W)
    ) u_argmin (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .sum_i   (window_q[b]),
        .narrow_i(narrow_q[b]),
        .index_o (bank_estimate[b])
    );
  end

  // slot s was summed in right bank (s + h) mod 4, with one select copy per slot
  logic [TAIL-1:0] tail_valid_q;
  logic [TAIL-2:0][1:0] tail_turn_q;
  (* keep *) logic [VEC_SYMBOLS-1:0][1:0] turn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_valid_q <= '0;
      tail_turn_q  <= '0;
      turn_q       <= '0;
    end else if (clear_i) begin
      tail_valid_q <= '0;
      tail_turn_q  <= '0;
      turn_q       <= '0;
    end else begin
      tail_valid_q <= {tail_valid_q[TAIL-2:0], written_q};
      tail_turn_q  <= {tail_turn_q[TAIL-3:0], half_low_q};
      turn_q       <= {VEC_SYMBOLS{tail_turn_q[TAIL-2]}};
    end
  end

  always_comb begin
    for (int s = 0; s < VEC_SYMBOLS; s++) begin
      estimate_o[s] = bank_estimate[(s+int'(turn_q[s]))&3];
    end
  end

  assign valid_o = tail_valid_q[TAIL-1];

  // checks
  for (genvar b = 0; b < 4; b++) begin : g_check
    `VN_ASSERT(window_right_age, pre_valid_q |-> right_age[b] < AGE_W'(LOOKAHEAD))
    `VN_ASSERT(window_left_age,
               pre_valid_q |-> right_age[b] < left_age[b] && left_age[b] <= AGE_W'(OLDEST))
    `VN_ASSERT(window_right_apart,
               written_q && pre_valid_q |-> right_addr_q[b] != write_ptr_q[RIGHT_AW-1:0])
    `VN_ASSERT(window_left_apart, written_q && pre_valid_q |-> left_addr_q[b] != write_ptr_q)
  end

  `VN_ASSERT(window_half_range, pre_valid_q |-> half_i >= 6'd4 && half_i <= 6'd32)
  `VN_ASSERT_KNOWN(window_valid_known, valid_o)

endmodule
