`include "vn_assert.svh"

module vn_bps
  import vn_eq_pkg::*;
  import vn_carrier_tab_pkg::*;
(
    input  logic        clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input  logic        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic        clear_i,
    // only the modulation and the phase-search fields are used
    // verilator lint_off UNUSEDSIGNAL
    input  vn_rec_cfg_t rec_cfg_i,
    input  vn_blk_cfg_t blk_pend_i,
    input  vn_blk_cfg_t blk_act_i,
    // verilator lint_on UNUSEDSIGNAL
    input  vn_vec_ceq_t vec_i,
    output vn_vec_bps_t vec_o
);

  localparam int unsigned LOOKAHEAD = 8;
  localparam int unsigned DIST_LATENCY = 9;
  localparam int unsigned LINE_DELAY = DIST_LATENCY + 1;
  localparam int unsigned SEARCH_LATENCY = 5;
  localparam int unsigned DIST_W = 15;
  localparam int unsigned SUM_W = 21;
  localparam int unsigned ROT_LATENCY = 4;
  localparam int unsigned LATENCY = 1 + LINE_DELAY + 1 + SEARCH_LATENCY + 1 + ROT_LATENCY;

  typedef vn_ceq_t [NUM_POL-1:0][VEC_SYMBOLS-1:0] sym_block_t;

  typedef struct packed {
    vn_bps_phases_e phases;
    logic [5:0]     half;
  } search_cfg_t;

  function automatic search_cfg_t take_cfg(vn_bps_phases_e phases, logic [BPS_WIN_W-1:0] window);
    search_cfg_t                 cfg;
    logic        [BPS_WIN_W-1:0] clamped;
    clamped = window;
    if (clamped < BPS_WIN_W'(BPS_WIN_MIN)) clamped = BPS_WIN_W'(BPS_WIN_MIN);
    if (clamped > BPS_WIN_W'(BPS_WIN_MAX)) clamped = BPS_WIN_W'(BPS_WIN_MAX);
    cfg.phases = phases;
    cfg.half   = clamped[6:1];
    return cfg;
  endfunction

  localparam search_cfg_t CFG_RESET = '{phases: BPS_PHASES_8, half: 6'd4};
  localparam vn_side_t LEADIN_SIDE = '{leadin: 1'b1, default: '0};

  // settings copy, taken as a vector enters; lead-in slots run ahead of the record start,
  // at the new record's issue rate, so they take the new record's set as well
  search_cfg_t cfg_q, cfg_d;

  always_comb begin
    cfg_d = cfg_q;
    if (vec_i.side.commit) begin
      cfg_d = take_cfg(blk_pend_i.bps_phases, blk_pend_i.bps_window);
    end else if (vec_i.side.sor || vec_i.side.leadin) begin
      cfg_d = take_cfg(blk_act_i.bps_phases, blk_act_i.bps_window);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cfg_q <= CFG_RESET;
    else if (clear_i) cfg_q <= CFG_RESET;
    else if (vec_i.valid) cfg_q <= cfg_d;
  end

  // input stage
  logic        in_valid_q;
  vn_side_t    in_side_q;
  search_cfg_t in_cfg_q;
  vn_mod_e     in_mod_q;
  sym_block_t  in_sym_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_side_q  <= '0;
      in_cfg_q   <= CFG_RESET;
      in_mod_q   <= MOD_QPSK;
    end else if (clear_i) begin
      in_valid_q <= 1'b0;
      in_side_q  <= '0;
      in_cfg_q   <= CFG_RESET;
      in_mod_q   <= MOD_QPSK;
    end else begin
      in_valid_q <= vec_i.valid;
      in_side_q  <= vec_i.side;
      in_cfg_q   <= cfg_d;
      in_mod_q   <= rec_cfg_i.modulation;
    end
  end

  always_ff @(posedge clk_i) in_sym_q <= vec_i.sym;

  // test-phase distances per polarization
  logic [NUM_POL-1:0]                                               distance_valid;
  logic [NUM_POL-1:0][VEC_SYMBOLS-1:0][2*BPS_LANES-1:0][DIST_W-1:0] distance;

  for (genvar p = 0; p < NUM_POL; p++) begin : g_dist
    vn_bps_dist #(
        .DIST_W(DIST_W)
    ) u_dist (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .clear_i (clear_i),
        .valid_i (in_valid_q),
        .double_i(in_cfg_q.phases == BPS_PHASES_64),
        .mod_i   (in_mod_q),
        .sym_i   (in_sym_q[p]),
        .valid_o (distance_valid[p]),
        .dist_o  (distance[p])
    );
  end

  // carry the vector alongside the lanes up to the history write
  logic        [LINE_DELAY-1:0] carry_valid_q;
  vn_side_t    [LINE_DELAY-1:0] carry_side_q;
  search_cfg_t [LINE_DELAY-1:0] carry_cfg_q;
  sym_block_t  [LINE_DELAY-1:0] carry_sym_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_valid_q <= '0;
      carry_side_q  <= '0;
    end else if (clear_i) begin
      carry_valid_q <= '0;
      carry_side_q  <= '0;
    end else begin
      carry_valid_q <= {carry_valid_q[LINE_DELAY-2:0], in_valid_q};
      carry_side_q  <= {carry_side_q[LINE_DELAY-2:0], in_side_q};
    end
  end

  always_ff @(posedge clk_i) begin
    carry_cfg_q <= {carry_cfg_q[LINE_DELAY-2:0], in_cfg_q};
    carry_sym_q <= {carry_sym_q[LINE_DELAY-2:0], in_sym_q};
  end

  // look-ahead delay lines, cleared behind a record start
  // The settings line is one vector shorter: the window takes the copy of output vector n in
  // the clock that vector n + 8 is written, which is the next value of the last entry.
  logic write_valid, write_sor;
  vn_side_t    line_side_q[LOOKAHEAD+1];
  search_cfg_t line_cfg_q [LOOKAHEAD];
  sym_block_t  line_sym_q [LOOKAHEAD+1];
  search_cfg_t search_cfg;

  assign write_valid = carry_valid_q[LINE_DELAY-1];
  assign write_sor   = carry_side_q[LINE_DELAY-1].sor;
  assign search_cfg  = write_sor ? carry_cfg_q[LINE_DELAY-1] : line_cfg_q[LOOKAHEAD-1];

  // slots that leave before any record start, or after a clear, are lead-in
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int v = 0; v <= LOOKAHEAD; v++) line_side_q[v] <= LEADIN_SIDE;
      for (int v = 0; v < LOOKAHEAD; v++) line_cfg_q[v] <= CFG_RESET;
    end else if (clear_i) begin
      for (int v = 0; v <= LOOKAHEAD; v++) line_side_q[v] <= LEADIN_SIDE;
      for (int v = 0; v < LOOKAHEAD; v++) line_cfg_q[v] <= CFG_RESET;
    end else if (write_valid) begin
      line_side_q[0] <= carry_side_q[LINE_DELAY-1];
      line_cfg_q[0]  <= carry_cfg_q[LINE_DELAY-1];
      for (int v = 1; v <= LOOKAHEAD; v++) begin
        line_side_q[v] <= write_sor ? LEADIN_SIDE : line_side_q[v-1];
      end
      for (int v = 1; v < LOOKAHEAD; v++) begin
        line_cfg_q[v] <= write_sor ? carry_cfg_q[LINE_DELAY-1] : line_cfg_q[v-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_valid) begin
      line_sym_q[0] <= carry_sym_q[LINE_DELAY-1];
      for (int v = 1; v <= LOOKAHEAD; v++) begin
        line_sym_q[v] <= write_sor ? '0 : line_sym_q[v-1];
      end
    end
  end

  // window sums and estimates
  logic [NUM_POL-1:0]                       search_valid;
  logic [NUM_POL-1:0][VEC_SYMBOLS-1:0][5:0] estimate;

  for (genvar p = 0; p < NUM_POL; p++) begin : g_window
    vn_bps_window #(
        .DIST_W(DIST_W),
        .SUM_W (SUM_W)
    ) u_window (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .clear_i   (clear_i),
        .valid_i   (distance_valid[p]),
        .sor_i     (carry_side_q[LINE_DELAY-2].sor),
        .dist_i    (distance[p]),
        .half_i    (search_cfg.half),
        .phases_i  (search_cfg.phases),
        .valid_o   (search_valid[p]),
        .estimate_o(estimate[p])
    );
  end

  // output vector alongside the search
  logic                            written_q;
  logic       [SEARCH_LATENCY-1:0] search_valid_q;
  vn_side_t   [SEARCH_LATENCY-1:0] search_side_q;
  sym_block_t [SEARCH_LATENCY-1:0] search_sym_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q      <= 1'b0;
      search_valid_q <= '0;
      search_side_q  <= '0;
    end else if (clear_i) begin
      written_q      <= 1'b0;
      search_valid_q <= '0;
      search_side_q  <= '0;
    end else begin
      written_q      <= write_valid;
      search_valid_q <= {search_valid_q[SEARCH_LATENCY-2:0], written_q};
      search_side_q  <= {search_side_q[SEARCH_LATENCY-2:0], line_side_q[LOOKAHEAD]};
    end
  end

  always_ff @(posedge clk_i) begin
    search_sym_q <= {search_sym_q[SEARCH_LATENCY-2:0], line_sym_q[LOOKAHEAD]};
  end

  // unwrap and slips
  logic                                         found_valid;
  vn_side_t                                     found_side;
  logic     [NUM_POL-1:0][VEC_SYMBOLS-1:0][7:0] unwrapped;
  logic     [NUM_POL-1:0][VEC_SYMBOLS-1:0]      slip;

  assign found_valid = search_valid_q[SEARCH_LATENCY-1];
  assign found_side  = search_side_q[SEARCH_LATENCY-1];

  for (genvar p = 0; p < NUM_POL; p++) begin : g_unwrap
    vn_bps_unwrap u_unwrap (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .clear_i   (clear_i),
        .valid_i   (found_valid),
        .side_i    (found_side),
        .estimate_i(estimate[p]),
        .phase_o   (unwrapped[p]),
        .slip_o    (slip[p])
    );
  end

  logic       rotate_valid_q;
  vn_side_t   rotate_side_q;
  sym_block_t rotate_sym_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rotate_valid_q <= 1'b0;
      rotate_side_q  <= '0;
    end else if (clear_i) begin
      rotate_valid_q <= 1'b0;
      rotate_side_q  <= '0;
    end else begin
      rotate_valid_q <= found_valid;
      rotate_side_q  <= found_side;
    end
  end

  always_ff @(posedge clk_i) rotate_sym_q <= search_sym_q[SEARCH_LATENCY-1];

  // final derotation
  vn_sym_t [NUM_POL-1:0][VEC_SYMBOLS-1:0] sym_out;

  for (genvar p = 0; p < NUM_POL; p++) begin : g_pol
    for (genvar s = 0; s < VEC_SYMBOLS; s++) begin : g_slot
      vn_carrier_rot #(
          .OUT_W(SYM_W)
      ) u_rot (
          .clk_i     (clk_i),
          .rst_ni    (rst_ni),
          .sym_i     (rotate_sym_q[p][s]),
          .quadrant_i(unwrapped[p][s][7:6]),
          .cos_i     (ROT_COS[unwrapped[p][s][5:0]]),
          .sin_i     (ROT_SIN[unwrapped[p][s][5:0]]),
          .re_o      (sym_out[p][s].re),
          .im_o      (sym_out[p][s].im)
      );
    end
  end

  logic     [ROT_LATENCY-1:0]                                    out_valid_q;
  vn_side_t [ROT_LATENCY-1:0]                                    out_side_q;
  logic     [ROT_LATENCY-1:0][NUM_POL-1:0][VEC_SYMBOLS-1:0][7:0] out_phase_q;
  logic     [ROT_LATENCY-1:0][NUM_POL-1:0][VEC_SYMBOLS-1:0]      out_slip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
      out_side_q  <= '0;
    end else if (clear_i) begin
      out_valid_q <= '0;
      out_side_q  <= '0;
    end else begin
      out_valid_q <= {out_valid_q[ROT_LATENCY-2:0], rotate_valid_q};
      out_side_q  <= {out_side_q[ROT_LATENCY-2:0], rotate_side_q};
    end
  end

  always_ff @(posedge clk_i) begin
    out_phase_q <= {out_phase_q[ROT_LATENCY-2:0], unwrapped};
    out_slip_q  <= {out_slip_q[ROT_LATENCY-2:0], slip};
  end

  // lead-in slots leave with zero payload, whatever the line held before the record
  logic out_leadin;

  assign out_leadin  = out_side_q[ROT_LATENCY-1].leadin;
  assign vec_o.valid = out_valid_q[ROT_LATENCY-1];
  assign vec_o.side  = out_side_q[ROT_LATENCY-1];
  assign vec_o.sym   = out_leadin ? '0 : sym_out;
  assign vec_o.slip  = out_leadin ? '0 : out_slip_q[ROT_LATENCY-1];

  for (genvar p = 0; p < NUM_POL; p++) begin : g_phase
    for (genvar s = 0; s < VEC_SYMBOLS; s++) begin : g_slot
      assign vec_o.phase[p][s] = out_leadin ? '0 : {out_phase_q[ROT_LATENCY-1][p][s], 8'd0};
    end
  end

  // checks
  `VN_ASSERT(bps_half_rate, vec_i.valid && cfg_d.phases == BPS_PHASES_64 |=> !vec_i.valid)
  `VN_ASSERT(bps_lanes_agree,
             distance_valid[0] == distance_valid[1] && search_valid[0] == search_valid[1])
  `VN_ASSERT(bps_lanes_aligned, distance_valid[0] == carry_valid_q[LINE_DELAY-2])
  `VN_ASSERT(bps_search_aligned, search_valid[0] == found_valid)
  `VN_ASSERT(bps_latency, vec_i.valid && !clear_i ##1 !clear_i [* LATENCY] |-> vec_o.valid)
  `VN_ASSERT_KNOWN(bps_valid_known, vec_o.valid)

`ifndef SYNTHESIS
  // sideband order, checked apart from the delay lines
  // Output k is a lead-in slot when a record starts at any of inputs k-7 to k, and otherwise it
  // carries the sideband of input k-8.
  localparam int unsigned HIST = 64;

  vn_side_t side_hist[HIST];
  int unsigned in_count, out_count;
  logic     side_known;
  vn_side_t side_expect;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_count  <= 0;
      out_count <= 0;
    end else if (clear_i) begin
      in_count  <= 0;
      out_count <= 0;
    end else begin
      if (vec_i.valid) begin
        side_hist[in_count%HIST] <= vec_i.side;
        in_count <= in_count + 1;
      end
      if (vec_o.valid) out_count <= out_count + 1;
    end
  end

  always_comb begin
    logic leadin;
    leadin = 1'b0;
    for (int j = 0; j < LOOKAHEAD; j++) begin
      if (out_count >= j && side_hist[(out_count-j)%HIST].sor) leadin = 1'b1;
    end
    side_known  = leadin || out_count >= LOOKAHEAD;
    side_expect = leadin ? LEADIN_SIDE : side_hist[(out_count-LOOKAHEAD)%HIST];
  end

  `VN_ASSERT(bps_out_count, vec_o.valid |-> out_count < in_count)
  `VN_ASSERT(bps_side_delay, vec_o.valid && side_known |-> vec_o.side == side_expect)
`endif

endmodule
