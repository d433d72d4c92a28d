`include "vn_assert.svh"

module vn_foe_track
  import vn_eq_pkg::*;
  import vn_foe_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic clear_i,

    // records counted at the unit's input
    input vn_foe_record_t record_i,
    input logic           block_valid_i,
    input vn_foe_block_t  block_i,

    // only valid, the sideband and the phases are used
    // verilator lint_off UNUSEDSIGNAL
    input vn_vec_bps_t bps_vec_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic           result_valid_o,
    output vn_foe_result_t result_o
);

  localparam int unsigned P_W = 8;
  localparam int unsigned TOTAL_W = P_W + 3;
  localparam int unsigned SPAN_W = 25;
  localparam int unsigned ROUND_W = SPAN_W + 1;
  localparam int unsigned STEP_BASE = 21;
  localparam int unsigned BLOCK_DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(BLOCK_DEPTH + 1);

  typedef logic signed [P_W-1:0] delta_t;
  typedef logic signed [TOTAL_W-1:0] total_t;
  typedef logic signed [SPAN_W-1:0] span_t;
  typedef logic signed [ROUND_W-1:0] round_t;

  // block ends in index order
  vn_foe_block_t head;
  logic head_empty;
  logic head_full;
  logic head_pop;
  logic head_drop;
  logic [COUNT_W-1:0] head_count;

  vn_fifo_flop #(
      .WIDTH($bits(vn_foe_block_t)),
      .DEPTH(BLOCK_DEPTH)
  ) u_blocks (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .push_i (block_valid_i),
      .data_i (block_i),
      .full_o (head_full),
      .pop_i  (head_pop || head_drop),
      .data_o (head),
      .empty_o(head_empty),
      .count_o(head_count)
  );

  // record and vector index at the phase-search output
  logic [VIDX_W-1:0] vidx;
  logic [VIDX_W-1:0] out_next;
  logic bps_sor;
  logic indexed;
  vn_foe_record_t out_record_q;
  vn_foe_record_t out_record;
  vn_foe_record_t out_age;
  vn_foe_record_t head_age;
  logic head_current;

  assign bps_sor = bps_vec_i.valid && bps_vec_i.side.sor;
  assign out_record = bps_sor ? out_record_q + 1'b1 : out_record_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_record_q <= '0;
    else if (clear_i) out_record_q <= '0;
    else out_record_q <= out_record;
  end

  // The previous record's vectors still leave the phase search after the next record's first
  // block ends are queued. A block end is therefore popped only by its own record's vector, and
  // it is dropped once a later record reaches the output, because the phase search never emits
  // the flush vectors that the next record start overtakes.
  assign out_age      = record_i - out_record;
  assign head_age     = record_i - head.record;
  assign head_current = !head_empty && head_age == out_age;
  assign head_drop    = !head_empty && head_age > out_age;
  assign head_pop     = indexed && head_current && head.vidx == vidx;

  vn_foe_vidx u_vidx (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .valid_i    (bps_vec_i.valid),
      .sor_i      (bps_vec_i.side.sor),
      .leadin_i   (bps_vec_i.side.leadin),
      .indexed_o  (indexed),
      .vidx_o     (vidx),
      // verilator lint_off PINCONNECTEMPTY
      .in_record_o(),
      // verilator lint_on PINCONNECTEMPTY
      .next_vidx_o(out_next)
  );

  // unwrap steps, the phase before a record being 0
  logic [NUM_POL-1:0][P_W-1:0] prior_q;
  delta_t delta1_q[NUM_POL][VEC_SYMBOLS];
  logic valid1_q;
  logic start1_q;
  logic end1_q;
  vn_foe_block_t block1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prior_q <= '0;
    end else if (clear_i) begin
      prior_q <= '0;
    end else if (indexed) begin
      for (int p = 0; p < NUM_POL; p++) begin
        prior_q[p] <= bps_vec_i.phase[p][VEC_SYMBOLS-1][PHASE_W-1-:P_W];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_POL; p++) begin
      for (int s = 0; s < VEC_SYMBOLS; s++) begin
        logic [P_W-1:0] now, earlier;
        now = bps_vec_i.phase[p][s][PHASE_W-1-:P_W];
        if (s != 0) earlier = bps_vec_i.phase[p][s-1][PHASE_W-1-:P_W];
        else if (bps_sor) earlier = '0;
        else earlier = prior_q[p];
        delta1_q[p][s] <= delta_t'(now - earlier);
      end
    end
    start1_q <= bps_sor;
    end1_q   <= head_pop;
    block1_q <= head;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else if (clear_i) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= indexed;
    end
  end

  // advance of the vector, both polarizations
  logic valid2_q;
  logic start2_q;
  logic end2_q;
  vn_foe_block_t block2_q;
  total_t total2_q;

  always_ff @(posedge clk_i) begin
    total_t total;
    total = '0;
    for (int p = 0; p < NUM_POL; p++) begin
      for (int s = 0; s < VEC_SYMBOLS; s++) begin
        total = total + TOTAL_W'(delta1_q[p][s]);
      end
    end
    total2_q <= total;
    start2_q <= start1_q;
    end2_q   <= end1_q;
    block2_q <= block1_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
    end else if (clear_i) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q;
    end
  end

  // advance since the previous block end
  span_t span_q;
  span_t span_next;
  logic cap_valid_q;
  span_t cap_span_q;
  vn_foe_block_t cap_block_q;

  assign span_next = (start2_q ? '0 : span_q) + SPAN_W'(total2_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_q      <= '0;
      cap_valid_q <= 1'b0;
    end else if (clear_i) begin
      span_q      <= '0;
      cap_valid_q <= 1'b0;
    end else begin
      if (valid2_q) begin
        span_q <= end2_q ? '0 : span_next;
      end
      cap_valid_q <= valid2_q && end2_q && block2_q.write;
    end
  end

  always_ff @(posedge clk_i) begin
    cap_span_q  <= span_next;
    cap_block_q <= block2_q;
  end

  // rounding term of the right shift
  logic round_valid_q;
  logic right_q;
  logic [FOE_SHIFT_W-1:0] right_shift_q;
  logic [FOE_SHIFT_W-1:0] left_shift_q;
  round_t rounded_q;
  span_t plain_q;
  // the write flag and the shift are spent by now
  // verilator lint_off UNUSEDSIGNAL
  vn_foe_block_t round_block_q;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_valid_q <= 1'b0;
    end else if (clear_i) begin
      round_valid_q <= 1'b0;
    end else begin
      round_valid_q <= cap_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    logic [FOE_SHIFT_W-1:0] excess;
    excess = cap_block_q.shift - FOE_SHIFT_W'(STEP_BASE);
    right_q       <= cap_block_q.shift > FOE_SHIFT_W'(STEP_BASE);
    right_shift_q <= excess;
    left_shift_q  <= FOE_SHIFT_W'(STEP_BASE) - cap_block_q.shift;
    plain_q       <= cap_span_q;
    if (cap_block_q.shift > FOE_SHIFT_W'(STEP_BASE)) begin
      rounded_q <= ROUND_W'(cap_span_q) + (ROUND_W'(1) <<< (excess - FOE_SHIFT_W'(1)));
    end else begin
      rounded_q <= ROUND_W'(cap_span_q);
    end
    round_block_q <= cap_block_q;
  end

  // step, truncated to the word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_o <= 1'b0;
    end else if (clear_i) begin
      result_valid_o <= 1'b0;
    end else begin
      result_valid_o <= round_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (right_q) begin
      result_o.value <= FREQ_W'(rounded_q >>> right_shift_q);
    end else begin
      result_o.value <= FREQ_W'(plain_q) << left_shift_q;
    end
    result_o.vidx  <= round_block_q.vidx + VIDX_W'(FOE_DELAY);
    result_o.epoch <= round_block_q.epoch;
  end

  `VN_ASSERT(foe_track_no_missed_block, indexed && head_current |-> head.vidx >= vidx)
  `VN_ASSERT(foe_track_block_room, block_valid_i |-> !head_full)
  `VN_ASSERT(foe_track_record_span, out_age < vn_foe_record_t'(FOE_RECORD_SPAN))
  `VN_ASSERT_KNOWN(foe_track_valid_known, result_valid_o)
  `VN_COVER(foe_track_cover_depth, head_count == COUNT_W'(BLOCK_DEPTH - 1))
  `VN_COVER(foe_track_cover_wait, !head_empty && head_age < out_age)
  `VN_COVER(foe_track_cover_drop, head_drop)

`ifndef SYNTHESIS
  // block ends with whole record numbers, checked apart from the tags
  vn_foe_record_t record_last_q;
  int unsigned in_count_q, out_count_q;
  int unsigned in_count, out_count;
  int unsigned shadow_head;
  logic [VIDX_W-1:0] reached_q, reached;
  logic shadow_empty;
  // verilator lint_off UNUSEDSIGNAL
  logic shadow_full;
  logic [COUNT_W-1:0] shadow_count;
  // verilator lint_on UNUSEDSIGNAL

  assign in_count  = in_count_q + int'(vn_foe_record_t'(record_i - record_last_q));
  assign out_count = out_count_q + int'(bps_sor);
  assign reached   = bps_sor ? out_next : reached_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_last_q <= '0;
      in_count_q    <= 0;
      out_count_q   <= 0;
      reached_q     <= '0;
    end else if (clear_i) begin
      record_last_q <= '0;
      in_count_q    <= 0;
      out_count_q   <= 0;
      reached_q     <= '0;
    end else begin
      record_last_q <= record_i;
      in_count_q    <= in_count;
      out_count_q   <= out_count;
      reached_q     <= reached;
    end
  end

  vn_fifo_flop #(
      .WIDTH(32),
      .DEPTH(BLOCK_DEPTH)
  ) u_shadow (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .push_i (block_valid_i),
      .data_i (in_count),
      .full_o (shadow_full),
      .pop_i  (head_pop || head_drop),
      .data_o (shadow_head),
      .empty_o(shadow_empty),
      .count_o(shadow_count)
  );

  // a pop belongs to the output's record, and a drop to the record before it, unreached
  `VN_ASSERT(foe_track_pop_record, head_pop |-> !shadow_empty && shadow_head == out_count)
  `VN_ASSERT(foe_track_drop_record,
             head_drop |-> !shadow_empty && shadow_head + 1 == out_count && head.vidx >= reached)
`endif

endmodule
