`include "vn_assert.svh"

module vn_side_delay
  import vn_eq_pkg::*;
#(
    parameter int unsigned LOOKAHEAD = 1
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     clear_i,
    input  logic     valid_i,
    input  vn_side_t side_i,
    output vn_side_t side_o
);

  localparam vn_side_t LeadinSlot = '{leadin: 1'b1, default: '0};

  vn_side_t line_q  [LOOKAHEAD];
  logic     data_in;
  logic     sor_in;

  assign data_in = valid_i && !side_i.leadin;
  assign sor_in  = data_in && side_i.sor;

  // lead-in passes straight through, and sor restarts the line with lead-in slots
  assign side_o  = (side_i.leadin || sor_in) ? LeadinSlot : line_q[LOOKAHEAD-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int j = 0; j < LOOKAHEAD; j++) begin
        line_q[j] <= LeadinSlot;
      end
    end else if (clear_i) begin
      for (int j = 0; j < LOOKAHEAD; j++) begin
        line_q[j] <= LeadinSlot;
      end
    end else if (data_in) begin
      line_q[0] <= side_i;
      for (int j = 1; j < LOOKAHEAD; j++) begin
        line_q[j] <= sor_in ? LeadinSlot : line_q[j-1];
      end
    end
  end

  `VN_ASSERT(side_leadin_alone_a, valid_i && side_i.leadin |-> side_i == LeadinSlot)
  `VN_ASSERT(side_commit_on_data_a, valid_i && side_i.commit |-> !side_i.flush && !side_i.leadin)
  `VN_ASSERT(side_nvalid_range_a, valid_i |-> side_i.nvalid <= NVALID_W'(VEC_SAMPLES))

endmodule
