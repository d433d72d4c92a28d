`include "vn_assert.svh"

module vn_outq_formal
  import vn_eq_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the checks
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic clear_i,

    input vn_vec_out_t vec_i,
    input logic        entry_ready_i
);

  // output credits in entries, loaded with the queue depth less the margin of two
  localparam int unsigned CREDITS = OUTQ_DEPTH - 2;
  localparam int unsigned COUNT_W = $clog2(OUTQ_DEPTH + 1);

  logic           entry_valid;
  // verilator lint_off UNUSEDSIGNAL
  // the head entry is checked by the FIFO proof and the testbench's scoreboard
  vn_outq_entry_t entry;
  // verilator lint_on UNUSEDSIGNAL
  logic           pop_credit;

  vn_outq u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .vec_i        (vec_i),
      .entry_valid_o(entry_valid),
      .entry_o      (entry),
      .entry_ready_i(entry_ready_i),
      .pop_credit_o (pop_credit)
  );

  logic data_vec;
  logic pop;

  assign data_vec = vec_i.valid && !vec_i.side.leadin && !vec_i.side.flush && !clear_i;
  assign pop      = entry_valid && entry_ready_i && !clear_i;

  // entries held and the credit counter of ingest, which every data vector charges and every
  // credit pulse refills
  logic [COUNT_W-1:0] held_q;
  logic [COUNT_W-1:0] credits_q;
  logic               pop_prev_q;
  logic               eor_pop_q;
  logic               eor_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q     <= '0;
      credits_q  <= COUNT_W'(CREDITS);
      pop_prev_q <= 1'b0;
      eor_pop_q  <= 1'b0;
      eor_done_q <= 1'b0;
    end else if (clear_i) begin
      held_q     <= '0;
      credits_q  <= COUNT_W'(CREDITS);
      pop_prev_q <= 1'b0;
      eor_pop_q  <= 1'b0;
      eor_done_q <= 1'b0;
    end else begin
      held_q     <= held_q + COUNT_W'(data_vec) - COUNT_W'(pop);
      credits_q  <= credits_q - COUNT_W'(data_vec) + COUNT_W'(pop_credit);
      pop_prev_q <= pop;
      eor_pop_q  <= pop && entry.eor;
      eor_done_q <= eor_pop_q;
    end
  end

  // the entry built from a data vector
  vn_outq_entry_t entry_expected;

  always_comb begin
    entry_expected.sor    = vec_i.side.sor;
    entry_expected.eor    = vec_i.side.eor;
    entry_expected.err    = vec_i.side.err;
    entry_expected.nvalid = vec_i.side.nvalid;
    entry_expected.lock   = vec_i.lock;
    entry_expected.slip   = vec_i.slip;
    entry_expected.sym    = vec_i.sym;
    entry_expected.dec    = vec_i.dec;
  end

  // reachability, read by the cover task and counted by the simulation testbench
  // verilator lint_off UNUSEDSIGNAL
  logic [3:0] covers;
  // verilator lint_on UNUSEDSIGNAL

  assign covers[0] = credits_q == COUNT_W'(CREDITS - 16);
  assign covers[1] = eor_done_q && held_q == '0 && !pop_credit;
  assign covers[2] = data_vec && pop && pop_credit;
  assign covers[3] = clear_i && held_q != '0 && pop_credit;

  // ingest and the sink
  `VN_ASSUME(env_credit, data_vec |-> credits_q != '0)
  `VN_ASSUME(env_nvalid, data_vec |-> 32'(vec_i.side.nvalid) <= VEC_SAMPLES)
  `VN_ASSUME(env_partial_at_end,
             data_vec && !vec_i.side.eor |-> 32'(vec_i.side.nvalid) == VEC_SAMPLES)
  `VN_ASSUME(
      env_dropped_unmarked,
      vec_i.valid && (vec_i.side.leadin || vec_i.side.flush) |-> !vec_i.side.sor && !vec_i.side.eor && !vec_i.side.err)

  // credits
  `VN_ASSERT(outq_credit_once, pop_credit == pop_prev_q)
  `VN_ASSERT(outq_balance, 32'(credits_q) + 32'(held_q) + 32'(pop_credit) == CREDITS)
  `VN_ASSERT(outq_credit_restored,
             eor_done_q && held_q == '0 && !pop_credit |-> 32'(credits_q) == CREDITS)
  `VN_ASSERT(outq_valid_held, entry_valid |-> held_q != '0)

  // entries
  `VN_ASSERT(outq_fifo_count, u_dut.count == held_q)
  `VN_ASSERT(outq_push_once, u_dut.u_fifo.push_i == data_vec)
  `VN_ASSERT(outq_push_fields, data_vec |-> u_dut.entry_in == entry_expected)
  `VN_ASSERT(outq_no_overflow, data_vec |-> !u_dut.full)

`ifdef FORMAL
  vn_formal_start u_start (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .watch_i(1'b0)
  );

  always_comb begin
    if (data_vec) begin
      assume (credits_q != '0);
      assume (32'(vec_i.side.nvalid) <= VEC_SAMPLES);
      if (!vec_i.side.eor) begin
        assume (32'(vec_i.side.nvalid) == VEC_SAMPLES);
      end
    end
    if (vec_i.valid && (vec_i.side.leadin || vec_i.side.flush)) begin
      assume (!vec_i.side.sor && !vec_i.side.eor && !vec_i.side.err);
    end
  end

  always_comb begin
    if (rst_ni) begin
      outq_credit_once_f : assert (pop_credit == pop_prev_q);
      outq_balance_f : assert (32'(credits_q) + 32'(held_q) + 32'(pop_credit) == CREDITS);
      outq_credit_restored_f :
      assert (!(eor_done_q && held_q == '0 && !pop_credit) || 32'(credits_q) == CREDITS);
      outq_valid_held_f : assert (!entry_valid || held_q != '0);
      outq_fifo_count_f : assert (u_dut.count == held_q);
      outq_push_once_f : assert (u_dut.u_fifo.push_i == data_vec);
      outq_push_fields_f : assert (!data_vec || u_dut.entry_in == entry_expected);
      outq_no_overflow_f : assert (!data_vec || !u_dut.full);
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover_sixteen_held : cover (covers[0]);
      cover_record_end : cover (covers[1]);
      cover_push_pop_credit : cover (covers[2]);
      cover_clear_busy : cover (covers[3]);
    end
  end
`endif

endmodule
