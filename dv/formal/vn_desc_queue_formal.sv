`include "vn_assert.svh"

module vn_desc_queue_formal
  import vn_eq_pkg::*;
#(
    // push and pop tallies are kept modulo 2**TALLY_W, above twice the depth
    parameter int unsigned TALLY_W = 5
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the checks
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic clear_i,

    input logic        push_i,
    input vn_desc_t    push_desc_i,
    input vn_rec_cfg_t push_cfg_i,
    input logic        pop_i,

    input logic [TALLY_W-1:0] watch_i
);

  localparam int unsigned DEPTH = DESC_QUEUE_DEPTH;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned ENTRY_W = $bits(vn_desc_t) + $bits(vn_rec_cfg_t);

  vn_desc_t                  head_desc;
  vn_rec_cfg_t               head_cfg;
  logic        [COUNT_W-1:0] count;
  logic                      full;
  logic                      empty;

  vn_desc_queue u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .push_i     (push_i),
      .push_desc_i(push_desc_i),
      .push_cfg_i (push_cfg_i),
      .pop_i      (pop_i),
      .head_desc_o(head_desc),
      .head_cfg_o (head_cfg),
      .count_o    (count),
      .full_o     (full),
      .empty_o    (empty)
  );

  // entries held, judged on the count before the clock
  logic [TALLY_W-1:0] pushed_q;
  logic [TALLY_W-1:0] popped_q;
  logic [COUNT_W-1:0] held_q;
  logic               accept;
  logic               drop;
  logic               pop;
  logic [ENTRY_W-1:0] entry_in;
  logic [ENTRY_W-1:0] entry_head;

  assign accept     = push_i && !clear_i && held_q != COUNT_W'(DEPTH);
  assign drop       = push_i && !clear_i && held_q == COUNT_W'(DEPTH);
  assign pop        = pop_i && !clear_i;
  assign entry_in   = {push_desc_i, push_cfg_i};
  assign entry_head = {head_desc, head_cfg};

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
      pushed_q <= pushed_q + TALLY_W'(accept);
      popped_q <= popped_q + TALLY_W'(pop);
      held_q   <= held_q + COUNT_W'(accept) - COUNT_W'(pop);
    end
  end

  // the entry accepted as number watch_i, taken modulo the tally
  logic [ENTRY_W-1:0] watch_entry_q;
  logic               watch_held_q;
  logic               watch_pop;

  assign watch_pop = pop && popped_q == watch_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_held_q <= 1'b0;
    end else if (clear_i) begin
      watch_held_q <= 1'b0;
    end else if (accept && pushed_q == watch_i) begin
      watch_held_q <= 1'b1;
    end else if (watch_pop) begin
      watch_held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept && pushed_q == watch_i) begin
      watch_entry_q <= entry_in;
    end
  end

  // previous clock, for the dropped push
  logic               drop_prev_q;
  logic               pop_prev_q;
  logic [COUNT_W-1:0] count_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_prev_q  <= 1'b0;
      pop_prev_q   <= 1'b0;
      count_prev_q <= '0;
    end else begin
      drop_prev_q  <= drop;
      pop_prev_q   <= pop;
      count_prev_q <= count;
    end
  end

  // reachability, read by the cover task and counted by the simulation testbench
  // verilator lint_off UNUSEDSIGNAL
  logic [3:0] covers;
  // verilator lint_on UNUSEDSIGNAL

  assign covers[0] = full;
  assign covers[1] = drop && pop;
  assign covers[2] = watch_pop && watch_held_q && watch_i > TALLY_W'(DEPTH + 2);
  assign covers[3] = clear_i && held_q > COUNT_W'(2);

  // environment
  `VN_ASSUME(env_pop_held, pop_i |-> !empty)

  // checks
  `VN_ASSERT(dq_count, count == held_q)
  `VN_ASSERT(dq_full_empty, full == (held_q == COUNT_W'(DEPTH)) && empty == (held_q == '0))
  `VN_ASSERT(dq_overflow_flag, drop |-> full)
  `VN_ASSERT(dq_drop_keeps_count, drop_prev_q |-> count == count_prev_q - COUNT_W'(pop_prev_q))
  `VN_ASSERT(dq_order, watch_pop && watch_held_q |-> entry_head == watch_entry_q)
  `VN_ASSERT(dq_watch_popped, watch_pop |-> watch_held_q)

`ifdef FORMAL
  vn_formal_start #(
      .WATCH_W(TALLY_W)
  ) u_start (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .watch_i(watch_i)
  );

  always_comb begin
    if (pop_i) begin
      assume (!empty);
    end
  end

  // where the watched entry lives
  localparam int unsigned PTR_W = $clog2(DEPTH);

  logic [PTR_W-1:0] watch_slot;
  logic             watch_stored;

  assign watch_slot   = PTR_W'(watch_i);
  assign watch_stored = TALLY_W'(watch_i - popped_q) < TALLY_W'(held_q);

  always_comb begin
    if (rst_ni) begin
      dq_count_f : assert (count == held_q);
      dq_full_empty_f : assert (full == (held_q == COUNT_W'(DEPTH)) && empty == (held_q == '0));
      dq_overflow_flag_f : assert (!drop || full);
      dq_drop_keeps_count_f : assert (!drop_prev_q || count == count_prev_q - COUNT_W'(pop_prev_q));
      dq_order_f : assert (!(watch_pop && watch_held_q) || entry_head == watch_entry_q);
      dq_watch_popped_f : assert (!watch_pop || watch_held_q);

      // links between the model and the unit, for the induction
      link_pointers_f :
      assert (u_dut.wr_ptr_q == PTR_W'(pushed_q) && u_dut.rd_ptr_q == PTR_W'(popped_q) &&
              TALLY_W'(pushed_q - popped_q) == TALLY_W'(held_q) && held_q <= COUNT_W'(DEPTH));
      link_watch_held_f : assert (watch_held_q == watch_stored);
      link_watch_slot_f :
      assert (!watch_held_q ||
              {u_dut.desc_q[watch_slot], u_dut.cfg_q[watch_slot]} == watch_entry_q);
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover_full : cover (covers[0]);
      cover_drop_with_pop : cover (covers[1]);
      cover_watch_after_wrap : cover (covers[2]);
      cover_clear_held : cover (covers[3]);
    end
  end
`endif

endmodule
