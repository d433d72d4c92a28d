`include "vn_assert.svh"

module vn_rs_buffer_formal
  import vn_eq_pkg::*;
#(
    parameter int unsigned DEPTH   = 64,
    parameter int unsigned WINDOW  = 32,
    // sample tallies are kept modulo 2**TALLY_W, far above the fill level
    parameter int unsigned TALLY_W = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input vn_grp_t grp_i,

    input logic                       read_i,
    input logic [                2:0] skip_i,
    input logic [$clog2(DEPTH+1)-1:0] retire_i,

    input logic [TALLY_W-1:0] watch_i
);

  localparam int unsigned OCC_W = $clog2(DEPTH + 1);
  localparam int unsigned BANK_W = $clog2(GRP_SAMPLES);
  localparam int unsigned PTR_W = $clog2(DEPTH);

  logic     [   OCC_W-1:0]             occupancy;
  // verilator lint_off UNUSEDSIGNAL
  // the end flags are not part of these checks
  logic                                ended;
  logic                                error;
  // verilator lint_on UNUSEDSIGNAL
  vn_rs_samp_t [NUM_TRIB-1:0][WINDOW-1:0] window;
  vn_rs_samp_t [NUM_TRIB-1:0]             head;

  vn_rs_buffer #(
      .DEPTH (DEPTH),
      .WINDOW(WINDOW)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .grp_i      (grp_i),
      .read_i     (read_i),
      .skip_i     (skip_i),
      .retire_i   (retire_i),
      .occupancy_o(occupancy),
      .ended_o    (ended),
      .error_o    (error),
      .window_o   (window),
      .head_o     (head)
  );

  // samples that arrived, wait in the input register, and were retired
  logic [TALLY_W-1:0] arrived_q;
  logic [TALLY_W-1:0] waiting_q;
  logic [TALLY_W-1:0] retired_q;
  logic [TALLY_W-1:0] stored;
  logic [TALLY_W-1:0] held;
  logic [TALLY_W-1:0] group_count;
  logic [TALLY_W-1:0] retire_count;

  assign group_count  = grp_i.valid ? TALLY_W'(grp_i.count) : '0;
  assign retire_count = read_i ? TALLY_W'(retire_i) : '0;
  assign stored       = arrived_q - waiting_q;

  // taken modulo the tally, since a cast would widen the operands first
  assign held         = stored - retired_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= '0;
      waiting_q <= '0;
      retired_q <= '0;
    end else if (clear_i) begin
      arrived_q <= '0;
      waiting_q <= '0;
      retired_q <= '0;
    end else begin
      arrived_q <= arrived_q + group_count;
      waiting_q <= group_count;
      retired_q <= retired_q + retire_count;
    end
  end

  // one watched sample index, taken modulo the tally
  logic     [ TALLY_W-1:0] arrive_offset;
  logic     [ TALLY_W-1:0] watch_ahead;
  logic     [ TALLY_W-1:0] skip_count;
  logic     [ TALLY_W-1:0] window_offset;
  vn_rs_samp_t [NUM_TRIB-1:0] watch_value_q;
  logic                    watch_stored;

  // a skip moves the window of a read that starts at a retired count of 0 (modulo the depth);
  // the sample ahead of the window leaves on the head port
  assign skip_count    = TALLY_W'(skip_i);
  assign arrive_offset = watch_i - arrived_q;
  assign watch_ahead   = watch_i - retired_q;
  assign window_offset = watch_ahead - skip_count;
  assign watch_stored  = watch_ahead < stored - retired_q;

  always_ff @(posedge clk_i) begin
    if (grp_i.valid && arrive_offset < TALLY_W'(grp_i.count)) begin
      for (int k = 0; k < NUM_TRIB; k++) begin
        watch_value_q[k] <= grp_i.samp[k][arrive_offset[BANK_W-1:0]];
      end
    end
  end

  // window and head of a read, two clocks later
  logic [        1:0] check_q;
  logic [        1:0] head_check_q;
  logic [TALLY_W-1:0] check_offset_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q      <= '0;
      head_check_q <= '0;
    end else begin
      check_q[0] <= read_i && !clear_i && watch_stored && watch_ahead >= skip_count &&
          (window_offset < TALLY_W'(WINDOW));
      check_q[1] <= check_q[0];
      head_check_q[0] <= read_i && !clear_i && watch_stored && skip_i != '0 &&
          watch_ahead == skip_count - TALLY_W'(1);
      head_check_q[1] <= head_check_q[0];
    end
  end

  always_ff @(posedge clk_i) begin
    check_offset_q[0] <= window_offset;
    check_offset_q[1] <= check_offset_q[0];
  end

  logic window_match;

  always_comb begin
    window_match = 1'b1;
    for (int k = 0; k < NUM_TRIB; k++) begin
      if (window[k][check_offset_q[1][$clog2(WINDOW)-1:0]] != watch_value_q[k]) begin
        window_match = 1'b0;
      end
    end
  end

  // reachability, read by the cover task and counted by the simulation testbench
  // verilator lint_off UNUSEDSIGNAL
  logic [3:0] covers;
  // verilator lint_on UNUSEDSIGNAL

  assign covers[0] = occupancy == OCC_W'(DEPTH);
  assign covers[1] = check_q[1] && check_offset_q[1] == TALLY_W'(WINDOW - 1) && u_dut.rd_ptr_q > PTR_W'(DEPTH - WINDOW);
  assign covers[2] = check_q[1] && retired_q > TALLY_W'(DEPTH);
  assign covers[3] = head_check_q[1];

  // environment
  `VN_ASSUME(env_group_size, grp_i.valid |-> grp_i.count <= GRP_COUNT_W'(GRP_SAMPLES))
  `VN_ASSUME(env_credit_bound, 32'(held) + 32'(waiting_q) + 32'(group_count) <= DEPTH)
  `VN_ASSUME(env_retire_held, read_i |-> retire_i <= occupancy)
  `VN_ASSUME(env_skip_first, read_i && skip_i != '0 |-> retired_q[PTR_W-1:0] == '0 && skip_i <= 3'd4)

  // accounting
  `VN_ASSERT(rsb_conserved, arrived_q == retired_q + TALLY_W'(occupancy) + waiting_q)
  `VN_ASSERT(rsb_occupancy_bound, occupancy <= OCC_W'(DEPTH))
  `VN_ASSERT(rsb_window_order, check_q[1] |-> window_match)
  `VN_ASSERT(rsb_head, head_check_q[1] |-> head == watch_value_q)

`ifdef FORMAL
  vn_formal_start #(
      .WATCH_W(TALLY_W)
  ) u_start (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .watch_i(watch_i)
  );

  always_comb begin
    if (grp_i.valid) begin
      assume (grp_i.count <= GRP_COUNT_W'(GRP_SAMPLES));
    end
    assume (32'(held) + 32'(waiting_q) + 32'(group_count) <= DEPTH);
    if (read_i) begin
      assume (retire_i <= occupancy);
    end
    if (read_i && skip_i != '0) begin
      assume (retired_q[PTR_W-1:0] == '0 && skip_i <= 3'd4);
    end
  end

  // where the watched sample lives
  logic [ PTR_W-1:0] watch_slot;

  logic              store_match;

  logic              bank_match;
  logic [BANK_W-1:0] read_bank;

  assign watch_slot = PTR_W'(watch_i);
  assign read_bank = u_dut.bank_offset_q + BANK_W'(check_offset_q[0]);
  assign bank_match = u_dut.bank_q[read_bank][check_offset_q[0][$clog2(
      WINDOW
  )-1:BANK_W]] == watch_value_q;
  assign store_match = u_dut.store_q[watch_slot[PTR_W-1:BANK_W]][watch_slot[BANK_W-1:0]] ==
                       watch_value_q;

  always_comb begin
    if (rst_ni) begin
      rsb_conserved_f : assert (arrived_q == retired_q + TALLY_W'(occupancy) + waiting_q);
      rsb_occupancy_bound_f : assert (occupancy <= OCC_W'(DEPTH));
      rsb_window_order_f : assert (!check_q[1] || window_match);
      rsb_head_f : assert (!head_check_q[1] || head == watch_value_q);

      rsb_write_pointer_f : assert (u_dut.wr_ptr_q == PTR_W'(stored));
      rsb_read_pointer_f : assert (u_dut.rd_ptr_q == PTR_W'(retired_q));
      rsb_waiting_f : assert (TALLY_W'(u_dut.wr_count_q) == waiting_q);
      rsb_store_holds_f : assert (!watch_stored || store_match);
      rsb_read_stage_f : assert (!check_q[0] || (bank_match && u_dut.read_q));
      rsb_head_stage_f : assert (!head_check_q[0] || (u_dut.head_q == watch_value_q && u_dut.read_q));
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover_full : cover (covers[0]);
      cover_wrap_read : cover (covers[1]);
      cover_watch_checked : cover (covers[2]);
      cover_head_checked : cover (covers[3]);
    end
  end
`endif

endmodule
