`include "vn_assert.svh"

module vn_fifo_sp_formal #(
    parameter int unsigned WIDTH = 2,
    parameter int unsigned DEPTH = 8,
    // push and pop tallies are kept modulo 2**TALLY_W, above the depth
    parameter int unsigned TALLY_W = 5,
    // clocks a held word may take to reach the head
    parameter int unsigned HEAD_WAIT = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic             push_i,
    input logic [WIDTH-1:0] data_i,
    input logic             pop_i,

    input logic [TALLY_W-1:0] watch_i
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic               full;
  logic [  WIDTH-1:0] data;
  logic               empty;
  logic [COUNT_W-1:0] count;

  vn_fifo_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .push_i (push_i),
      .data_i (data_i),
      .full_o (full),
      .pop_i  (pop_i),
      .data_o (data),
      .empty_o(empty),
      .count_o(count)
  );

  // pushes and pops since the last clear
  logic [TALLY_W-1:0] pushed_q;
  logic [TALLY_W-1:0] popped_q;
  logic [COUNT_W-1:0] held_q;
  logic               push;
  logic               pop;

  assign push = push_i && !clear_i;
  assign pop  = pop_i && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= '0;
      popped_q <= '0;
      held_q   <= '0;
    end else if (clear_i) begin
      pushed_q <= '0;
      popped_q <= '0;
      held_q   <= '0;
    end else begin
      pushed_q <= pushed_q + TALLY_W'(push);
      popped_q <= popped_q + TALLY_W'(pop);
      held_q   <= held_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // the word pushed as number watch_i, taken modulo the tally
  logic [WIDTH-1:0] watch_word_q;
  logic             watch_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_held_q <= 1'b0;
    end else if (clear_i) begin
      watch_held_q <= 1'b0;
    end else if (push && pushed_q == watch_i) begin
      watch_held_q <= 1'b1;
    end else if (pop && popped_q == watch_i) begin
      watch_held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push && pushed_q == watch_i) begin
      watch_word_q <= data_i;
    end
  end

  // clocks in a row with a held word and no head
  logic [$clog2(HEAD_WAIT+2)-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (clear_i || !empty || held_q == '0) begin
      wait_q <= '0;
    end else if (32'(wait_q) <= HEAD_WAIT) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  logic push_into_empty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_into_empty_q <= 1'b0;
    end else begin
      push_into_empty_q <= push && held_q == '0 && !clear_i;
    end
  end

  // reachability, read by the cover task and counted by the simulation testbench
  // verilator lint_off UNUSEDSIGNAL
  logic [2:0] covers;
  // verilator lint_on UNUSEDSIGNAL

  assign covers[0] = full;
  assign covers[1] = pop && popped_q == watch_i && watch_held_q && watch_i > TALLY_W'(2 * DEPTH);
  assign covers[2] = push && pop && held_q == COUNT_W'(DEPTH - 1);

  // environment
  `VN_ASSUME(env_push_room, push_i |-> !full)
  `VN_ASSUME(env_pop_word, pop_i |-> !empty)

  // checks
  `VN_ASSERT(fifo_count, count == held_q)
  `VN_ASSERT(fifo_full, full == (held_q == COUNT_W'(DEPTH)))
  `VN_ASSERT(fifo_empty_count, held_q == '0 |-> empty)
  `VN_ASSERT(fifo_order, pop && popped_q == watch_i && watch_held_q |-> data == watch_word_q)
  `VN_ASSERT(fifo_watch_popped, pop && popped_q == watch_i |-> watch_held_q)
  `VN_ASSERT(fifo_first_word, push_into_empty_q |-> !empty)
  `VN_ASSERT(fifo_head_wait, 32'(wait_q) <= HEAD_WAIT)

`ifdef FORMAL
  vn_formal_start #(
      .WATCH_W(TALLY_W)
  ) u_start (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .watch_i(watch_i)
  );

  always_comb begin
    if (push_i) begin
      assume (!full);
    end
    if (pop_i) begin
      assume (!empty);
    end
  end

  always_comb begin
    if (rst_ni) begin
      fifo_count_f : assert (count == held_q);
      fifo_full_f : assert (full == (held_q == COUNT_W'(DEPTH)));
      fifo_empty_count_f : assert (held_q != '0 || empty);
      fifo_order_f : assert (!(pop && popped_q == watch_i && watch_held_q) || data == watch_word_q);
      fifo_watch_popped_f : assert (!(pop && popped_q == watch_i) || watch_held_q);
      fifo_first_word_f : assert (!push_into_empty_q || !empty);
      fifo_head_wait_f : assert (32'(wait_q) <= HEAD_WAIT);
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover_full : cover (covers[0]);
      cover_watch_after_wrap : cover (covers[1]);
      cover_push_pop_full : cover (covers[2]);
    end
  end
`endif

endmodule
