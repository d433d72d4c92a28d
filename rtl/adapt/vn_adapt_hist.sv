`include "vn_assert.svh"

module vn_adapt_hist
  import vn_eq_pkg::*;
  import vn_adapt_pkg::*;
#(
    parameter int unsigned SAMP_BITS  = RS_SAMP_W,
    parameter int unsigned TAPS       = MIMO_TAPS_MAX,
    parameter int unsigned DEPTH      = 128,
    parameter bit          READ_AHEAD = 1'b0
) (
    input  logic                                                         clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input  logic                                                         rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                                         clear_i,
    input  logic                                                         valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // only sor and leadin mark the history
    input  vn_side_t                                                     side_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic          [NUM_TRIB-1:0][VEC_SAMPLES-1:0][SAMP_BITS-1:0] samp_i,
    input  logic                                                         re_i,
    input  logic                                                         rfirst_i,
    // verilator lint_off UNUSEDSIGNAL
    // the upper bits only feed the assertions
    input  logic          [  VIDX_W-1:0]                                 rvidx_i,
    // With READ_AHEAD, the read of the next clock as it will be with re_i clear (0) or set (1).
    // The history takes only the low bits of the index.
    input  vn_hist_read_t [         1:0]                                 next_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic          [NUM_TRIB-1:0][       TAPS-1:0][SAMP_BITS-1:0] rdata_o
);

  localparam int unsigned CENTER = (TAPS - 1) / 2;
  localparam int unsigned AHEAD = (CENTER + 2 * (VEC_SYMBOLS - 1)) / VEC_SAMPLES;
  localparam int unsigned BEHIND = (CENTER + VEC_SAMPLES - 1) / VEC_SAMPLES;
  localparam int unsigned VECS = AHEAD + BEHIND + 1;
  localparam int unsigned KEPT = VECS - 1;
  localparam int unsigned OFFSET = BEHIND * VEC_SAMPLES - CENTER;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned WORD_W = NUM_TRIB * TAPS * SAMP_BITS;
  localparam int unsigned SEEN_W = $clog2(AHEAD + 1);

  typedef logic [SAMP_BITS-1:0] vn_hsamp_t;
  typedef vn_hsamp_t [NUM_TRIB-1:0][VEC_SAMPLES-1:0] vn_hvec_t;
  typedef vn_hsamp_t [NUM_TRIB-1:0][TAPS-1:0] vn_hword_t;

  // input register
  logic     in_valid_q;
  logic     in_sor_q;
  logic     in_leadin_q;
  vn_hvec_t in_samp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q  <= 1'b0;
      in_sor_q    <= 1'b0;
      in_leadin_q <= 1'b0;
    end else begin
      in_valid_q  <= valid_i && !clear_i;
      in_sor_q    <= side_i.sor;
      in_leadin_q <= side_i.leadin;
    end
  end

  always_ff @(posedge clk_i) begin
    in_samp_q <= samp_i;
  end

  // previous vectors, newest first, cleared at record start
  logic                  data_in;
  logic                  sor_in;
  vn_hvec_t [  KEPT-1:0] prev_q;
  vn_hvec_t [  KEPT-1:0] prev;
  logic     [SEEN_W-1:0] seen_q;
  logic     [SEEN_W-1:0] seen;
  logic     [ADDR_W-1:0] waddr_q;
  logic     [ADDR_W-1:0] nbase_q;
  logic                  fresh_q;
  logic     [       1:0] slot_q;
  logic                  we;

  assign data_in = in_valid_q && !in_leadin_q;
  assign sor_in  = data_in && in_sor_q;
  assign prev    = sor_in ? '0 : prev_q;
  assign seen    = sor_in ? '0 : seen_q;
  assign we      = data_in && seen == SEEN_W'(AHEAD);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_q  <= '0;
      seen_q  <= '0;
      waddr_q <= '0;
      nbase_q <= '0;
      fresh_q <= 1'b0;
      slot_q  <= '0;
    end else if (clear_i) begin
      prev_q  <= '0;
      seen_q  <= '0;
      waddr_q <= '0;
      nbase_q <= '0;
      fresh_q <= 1'b0;
      slot_q  <= '0;
    end else if (data_in) begin
      prev_q[0] <= in_samp_q;
      for (int d = 1; d < KEPT; d++) begin
        prev_q[d] <= prev[d-1];
      end
      if (seen != SEEN_W'(AHEAD)) begin
        seen_q <= seen + 1'b1;
      end
      if (sor_in) begin
        fresh_q <= 1'b1;
        slot_q  <= '0;
      end else if (we) begin
        fresh_q <= 1'b0;
        slot_q  <= slot_q + 1'b1;
        waddr_q <= waddr_q + 1'b1;
        if (fresh_q) begin
          nbase_q <= waddr_q;
        end
      end
    end
  end

  // regressor of vector v = u - AHEAD around sample 8 v + 2 (v mod 4)
  vn_hsamp_t [NUM_TRIB-1:0][VECS*VEC_SAMPLES-1:0] window;
  vn_hword_t                                      wdata;

  always_comb begin
    for (int t = 0; t < NUM_TRIB; t++) begin
      for (int d = 0; d < KEPT; d++) begin
        for (int s = 0; s < VEC_SAMPLES; s++) begin
          window[t][(KEPT-1-d)*VEC_SAMPLES+s] = prev[d][t][s];
        end
      end
      for (int s = 0; s < VEC_SAMPLES; s++) begin
        window[t][KEPT*VEC_SAMPLES+s] = in_samp_q[t][s];
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TRIB; t++) begin
      for (int j = 0; j < TAPS; j++) begin
        wdata[t][j] = window[t][OFFSET+j];
        for (int s = 1; s < VEC_SYMBOLS; s++) begin
          if (slot_q == 2'(s)) begin
            wdata[t][j] = window[t][OFFSET+2*s+j];
          end
        end
      end
    end
  end

  // The write address runs on across records and each record keeps its own base, because the
  // last errors of a record can still read while the next record is being written.
  logic [ADDR_W-1:0] rbase_q;
  logic [ADDR_W-1:0] raddr;

  assign raddr = (rfirst_i ? nbase_q : rbase_q) + rvidx_i[ADDR_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rbase_q <= '0;
    end else if (clear_i) begin
      rbase_q <= '0;
    end else if (re_i && rfirst_i) begin
      rbase_q <= nbase_q;
    end
  end

  // The next read is addressed for both outcomes of re_i, which comes late, from the bases as they
  // will stand. It is enabled whenever a read can follow, because the data of a clock without a
  // read is not used.
  logic              read_en;
  logic [ADDR_W-1:0] read_addr;

  if (READ_AHEAD) begin : g_ahead
    logic                   nbase_take;
    logic [1:0][ADDR_W-1:0] rbase_next;
    logic [1:0][ADDR_W-1:0] next_addr;

    // The new record base is chosen after the sums, because the write enable that it depends on
    // drives every macro and comes late.
    assign nbase_take    = data_in && !sor_in && we && fresh_q;
    assign rbase_next[0] = rbase_q;
    assign rbase_next[1] = rfirst_i ? nbase_q : rbase_q;

    for (genvar k = 0; k < 2; k++) begin : g_case
      logic [ADDR_W-1:0] offset;

      assign offset = next_i[k].vidx[ADDR_W-1:0];

      always_comb begin
        if (clear_i) next_addr[k] = offset;
        else if (!next_i[k].first) next_addr[k] = rbase_next[k] + offset;
        else if (nbase_take) next_addr[k] = waddr_q + offset;
        else next_addr[k] = nbase_q + offset;
      end
    end

    assign read_en   = next_i[re_i].re;
    assign read_addr = next_addr[re_i];

    `VN_ASSERT(read_ahead_a, re_i |-> $past(read_en) && $past(read_addr) == raddr)
  end else begin : g_now
    assign read_en   = re_i;
    assign read_addr = raddr;
  end

  vn_ram_1r1w #(
      .WIDTH     (WORD_W),
      .DEPTH     (DEPTH),
      .READ_AHEAD(READ_AHEAD)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (read_en),
      .raddr_i(read_addr),
      .rdata_o(rdata_o),
      .we_i   (we),
      .waddr_i(waddr_q),
      .wdata_i(wdata)
  );

  if (OFFSET + 2 * (VEC_SYMBOLS - 1) + TAPS > VECS * VEC_SAMPLES) begin : g_window_check
    $error("vn_adapt_hist: window too short for the regressor");
  end

  if (DEPTH % VEC_SYMBOLS != 0 || DEPTH != 2 ** ADDR_W) begin : g_depth_check
    $error("vn_adapt_hist: DEPTH must be a power of two");
  end

`ifndef SYNTHESIS
  // the same bookkeeping in full width, counted in writes since reset
  logic [VIDX_W-1:0] written_q;
  logic [VIDX_W-1:0] nbase_count_q;
  logic [VIDX_W-1:0] rbase_count_q;
  logic              npending_q;
  logic [VIDX_W-1:0] read_count;

  assign read_count = (rfirst_i ? nbase_count_q : rbase_count_q) + rvidx_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q     <= '0;
      nbase_count_q <= '0;
      rbase_count_q <= '0;
      npending_q    <= 1'b0;
    end else if (clear_i) begin
      written_q     <= '0;
      nbase_count_q <= '0;
      rbase_count_q <= '0;
      npending_q    <= 1'b0;
    end else begin
      if (we) begin
        written_q <= written_q + 1'b1;
      end
      if (we && fresh_q) begin
        nbase_count_q <= written_q;
        npending_q    <= 1'b1;
      end else if (re_i && rfirst_i) begin
        npending_q <= 1'b0;
      end
      if (re_i && rfirst_i) begin
        rbase_count_q <= nbase_count_q;
      end
    end
  end

  `VN_ASSERT(read_written_a, re_i |-> read_count < written_q)
  `VN_ASSERT(read_not_overwritten_a, re_i |-> written_q - read_count <= VIDX_W'(DEPTH))
  `VN_ASSERT(base_taken_a, data_in && we && fresh_q |-> !npending_q)
`endif

endmodule
