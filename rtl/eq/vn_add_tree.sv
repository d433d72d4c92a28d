`include "vn_assert.svh"

module vn_add_tree #(
    parameter int unsigned LANES = 1,
    parameter int unsigned N     = 8,
    parameter int unsigned IN_W  = 16,
    parameter int unsigned OUT_W = 19,
    parameter int unsigned TAG_W = 1
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  clear_i,
    input  logic [TAG_W-1:0]                      tag_i,
    input  logic [LANES-1:0][    N-1:0][IN_W-1:0] term_i,
    output logic [TAG_W-1:0]                      tag_o,
    output logic [LANES-1:0][OUT_W-1:0]           sum_o
);

  localparam int unsigned LEVELS = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned STAGES = (LEVELS + 1) / 2;

  function automatic int unsigned level_count(int unsigned level);
    int unsigned count;
    count = N;
    for (int unsigned l = 0; l < level; l++) begin
      count = (count + 1) / 2;
    end
    return count;
  endfunction

  // a register follows every second level and the last one
  function automatic bit level_registered(int unsigned level);
    return (level % 2 == 0) || (level == LEVELS);
  endfunction

  logic [TAG_W-1:0] tag_q[STAGES];

  // place of a registered level's first node among the registered nodes of a lane
  function automatic int unsigned level_offset(int unsigned level);
    int unsigned offset;
    offset = 0;
    for (int unsigned l = 1; l < level; l++) begin
      if (level_registered(l)) offset += level_count(l);
    end
    return offset;
  endfunction

  localparam int unsigned NODES = level_offset(LEVELS) + 1;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic signed [OUT_W-1:0] node[NODES];

    // Only the registered levels hold nodes. A registered level after an unregistered one adds
    // up to four nodes of the level below that in carry-save form and ends in one carry-select
    // add, because two ripple adders in series miss the clock.
    for (genvar l = 1; l <= LEVELS; l++) begin : g_level
      if (level_registered(l)) begin : g_kept
        localparam int unsigned DOWN = level_registered(l - 1) ? 1 : 2;
        localparam int unsigned BELOW = level_count(l - DOWN);

        for (genvar i = 0; i < level_count(l); i++) begin : g_node
          localparam int unsigned FIRST = i << DOWN;
          localparam int unsigned COUNT = (BELOW - FIRST < (1 << DOWN)) ? BELOW - FIRST : (1 << DOWN);
          logic [COUNT-1:0][OUT_W-1:0] child;
          logic [OUT_W-1:0] sum;

          for (genvar j = 0; j < COUNT; j++) begin : g_child
            if (l == DOWN) begin : g_term
              assign child[j] = OUT_W'($signed(term_i[lane][FIRST+j]));
            end else begin : g_reg
              assign child[j] = node[level_offset(l-DOWN)+FIRST+j];
            end
          end

          if (COUNT == 1) begin : g_single
            assign sum = child[0];
          end else if (COUNT == 2) begin : g_pair
            assign sum = child[0] + child[1];
          end else begin : g_wide
            logic [OUT_W-1:0] save_sum;
            logic [OUT_W-1:0] save_carry;

            vn_carry_save_chain #(
                .N    (COUNT),
                .WIDTH(OUT_W)
            ) u_chain (
                .term_i (child),
                .sum_o  (save_sum),
                .carry_o(save_carry)
            );

            vn_csel_add #(
                .WIDTH(OUT_W)
            ) u_add (
                .a_i    (save_sum),
                .b_i    (save_carry),
                .carry_i(1'b0),
                .sum_o  (sum)
            );
          end

          always_ff @(posedge clk_i) begin
            node[level_offset(l)+i] <= sum;
          end
        end
      end
    end

    assign sum_o[lane] = node[level_offset(LEVELS)];
  end

  // tag travels with the registered levels
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < STAGES; s++) begin
        tag_q[s] <= '0;
      end
    end else if (clear_i) begin
      for (int s = 0; s < STAGES; s++) begin
        tag_q[s] <= '0;
      end
    end else begin
      tag_q[0] <= tag_i;
      for (int s = 1; s < STAGES; s++) begin
        tag_q[s] <= tag_q[s-1];
      end
    end
  end

  assign tag_o = tag_q[STAGES-1];

  if (OUT_W < IN_W + $clog2(N)) begin : g_width_check
    $error("vn_add_tree: OUT_W too small for N terms");
  end

  `VN_ASSERT_KNOWN(tag_known_a, tag_o)

endmodule
