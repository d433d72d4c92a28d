`include "vn_assert.svh"

module vn_fifo_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256
) (
    input  logic                       clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input  logic                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                       clear_i,
    input  logic                       push_i,
    input  logic [          WIDTH-1:0] data_i,
    output logic                       full_o,
    input  logic                       pop_i,
    output logic [          WIDTH-1:0] data_o,
    output logic                       empty_o,
    output logic [$clog2(DEPTH+1)-1:0] count_o
);

  localparam int unsigned PAIRS = DEPTH / 2;
  localparam int unsigned PAIR_PTR_W = (PAIRS > 1) ? $clog2(PAIRS) : 1;
  localparam int unsigned PAIR_COUNT_W = $clog2(PAIRS + 1);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PAIR_PTR_W-1:0] LAST_PAIR = PAIR_PTR_W'(PAIRS - 1);

  // staging sizes, see the read and write slot rules below
  localparam int unsigned WSTAGE = 4;
  localparam int unsigned RSTAGE = 5;
  localparam int unsigned WCOUNT_W = $clog2(WSTAGE + 1);
  localparam int unsigned RCOUNT_W = $clog2(RSTAGE + 1);

  logic [       WIDTH-1:0] wstage_q          [WSTAGE];
  logic [       WIDTH-1:0] wstage_d          [WSTAGE];
  logic [    WCOUNT_W-1:0] wcount_q;
  logic [    WCOUNT_W-1:0] wcount_d;
  logic [       WIDTH-1:0] rstage_q          [RSTAGE];
  logic [       WIDTH-1:0] rstage_d          [RSTAGE];
  logic [    RCOUNT_W-1:0] rcount_q;
  logic [    RCOUNT_W-1:0] rcount_d;

  logic [  PAIR_PTR_W-1:0] ram_wr_ptr_q;
  logic [  PAIR_PTR_W-1:0] ram_rd_ptr_q;
  logic [PAIR_COUNT_W-1:0] ram_pairs_q;
  logic                    read_pending_q;
  logic                    write_slot_q;
  logic [     COUNT_W-1:0] count_q;

  logic                    push;
  logic                    pop;
  logic                    bypass_open;
  logic                    bypass;
  logic                    bypass_from_stage;
  logic [       WIDTH-1:0] bypass_word;
  logic                    write_now;
  logic                    read_now;

  logic                    ram_en;
  logic [  PAIR_PTR_W-1:0] ram_addr;
  logic [     2*WIDTH-1:0] ram_wdata;
  logic [     2*WIDTH-1:0] ram_rdata;

  assign push = push_i && !full_o;
  assign pop  = pop_i && !empty_o;

  // slot decisions
  always_comb begin
    // a full pair always goes to the RAM in its slot, or the write stage would creep up
    write_now = write_slot_q && (wcount_q >= WCOUNT_W'(2));

    bypass_open = (ram_pairs_q == '0) && !read_pending_q && !write_now &&
                  ((rcount_q < RCOUNT_W'(RSTAGE)) || pop);
    bypass_from_stage = bypass_open && (wcount_q != '0);
    bypass = bypass_from_stage || (bypass_open && push);
    bypass_word = bypass_from_stage ? wstage_q[0] : data_i;

    // issue a read only if the pair still fits when it lands, even with no pop in between
    read_now = !write_slot_q && (ram_pairs_q != '0) && (rcount_q <= RCOUNT_W'(RSTAGE - 2));
  end

  // write staging
  always_comb begin
    logic [WCOUNT_W-1:0] taken;
    logic [WCOUNT_W-1:0] base;

    taken = write_now ? WCOUNT_W'(2) : (bypass_from_stage ? WCOUNT_W'(1) : '0);
    base  = wcount_q - taken;

    for (int i = 0; i < WSTAGE; i++) begin
      if (i + 2 < WSTAGE && write_now) begin
        wstage_d[i] = wstage_q[i+2];
      end else if (i + 1 < WSTAGE && bypass_from_stage) begin
        wstage_d[i] = wstage_q[i+1];
      end else begin
        wstage_d[i] = wstage_q[i];
      end
      if (push && !(bypass && !bypass_from_stage) && base == WCOUNT_W'(i)) begin
        wstage_d[i] = data_i;
      end
    end

    wcount_d = base + WCOUNT_W'(push && !(bypass && !bypass_from_stage));
  end

  // read staging, data_o is the head
  always_comb begin
    logic [RCOUNT_W-1:0] base;

    base = rcount_q - RCOUNT_W'(pop);

    for (int i = 0; i < RSTAGE; i++) begin
      if (i + 1 < RSTAGE && pop) begin
        rstage_d[i] = rstage_q[i+1];
      end else begin
        rstage_d[i] = rstage_q[i];
      end
      if (read_pending_q && base == RCOUNT_W'(i)) begin
        rstage_d[i] = ram_rdata[WIDTH-1:0];
      end else if (read_pending_q && base + 1'b1 == RCOUNT_W'(i)) begin
        rstage_d[i] = ram_rdata[2*WIDTH-1:WIDTH];
      end else if (bypass && base == RCOUNT_W'(i)) begin
        rstage_d[i] = bypass_word;
      end
    end

    rcount_d = base + (read_pending_q ? RCOUNT_W'(2) : RCOUNT_W'(bypass));
  end

  always_ff @(posedge clk_i) begin
    wstage_q <= wstage_d;
    rstage_q <= rstage_d;
  end

  // control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wcount_q       <= '0;
      rcount_q       <= '0;
      ram_wr_ptr_q   <= '0;
      ram_rd_ptr_q   <= '0;
      ram_pairs_q    <= '0;
      read_pending_q <= 1'b0;
      write_slot_q   <= 1'b1;
      count_q        <= '0;
    end else if (clear_i) begin
      wcount_q       <= '0;
      rcount_q       <= '0;
      ram_wr_ptr_q   <= '0;
      ram_rd_ptr_q   <= '0;
      ram_pairs_q    <= '0;
      read_pending_q <= 1'b0;
      write_slot_q   <= 1'b1;
      count_q        <= '0;
    end else begin
      wcount_q       <= wcount_d;
      rcount_q       <= rcount_d;
      read_pending_q <= read_now;
      write_slot_q   <= !write_slot_q;
      if (write_now) begin
        ram_wr_ptr_q <= (ram_wr_ptr_q == LAST_PAIR) ? '0 : ram_wr_ptr_q + 1'b1;
      end
      if (read_now) begin
        ram_rd_ptr_q <= (ram_rd_ptr_q == LAST_PAIR) ? '0 : ram_rd_ptr_q + 1'b1;
      end
      if (write_now && !read_now) begin
        ram_pairs_q <= ram_pairs_q + 1'b1;
      end else if (read_now && !write_now) begin
        ram_pairs_q <= ram_pairs_q - 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // pair store
  assign ram_en    = write_now || read_now;
  assign ram_addr  = write_now ? ram_wr_ptr_q : ram_rd_ptr_q;
  assign ram_wdata = {wstage_q[1], wstage_q[0]};

  vn_ram_1rw #(
      .WIDTH(2 * WIDTH),
      .DEPTH(PAIRS)
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (write_now),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  assign data_o  = rstage_q[0];
  assign empty_o = (rcount_q == '0);
  assign full_o  = (count_q == COUNT_W'(DEPTH));
  assign count_o = count_q;

  `VN_ASSERT(no_push_when_full, !(push_i && full_o && !clear_i))
  `VN_ASSERT(no_pop_when_empty, !(pop_i && empty_o && !clear_i))
  `VN_ASSERT(one_access_per_clock, !(write_now && read_now))
  `VN_ASSERT(write_stage_bound, wcount_q <= WCOUNT_W'(WSTAGE))
  `VN_ASSERT(read_stage_bound, rcount_q <= RCOUNT_W'(RSTAGE))
  `VN_ASSERT(ram_bound, ram_pairs_q <= PAIR_COUNT_W'(PAIRS))
  `VN_ASSERT(
      words_accounted,
      32'(count_q) == 32'(wcount_q) + 32'(rcount_q) + 2 * 32'(ram_pairs_q) + 2 * 32'(read_pending_q))
  `VN_ASSERT(count_in_range, count_q <= COUNT_W'(DEPTH))
  `VN_ASSERT_KNOWN(control_known, {push_i, pop_i, clear_i})

`ifndef SYNTHESIS
  initial begin
    if (DEPTH < 4 || DEPTH % 2 != 0) begin
      $error("vn_fifo_sp needs an even DEPTH of at least 4");
    end
  end
`endif

endmodule
