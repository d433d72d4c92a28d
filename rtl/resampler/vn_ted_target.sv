`include "vn_assert.svh"

module vn_ted_target
  import vn_eq_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic clear_i,

    input logic                      start_i,
    input logic        [        4:0] ramp_i,
    input logic        [       15:0] clamp_i,
    input logic        [       15:0] final_i,
    input logic                      closed_i,
    input logic                      hold_i,
    input logic        [RATIO_W-1:0] step_rec_i,
    input logic signed [       23:0] predict_i,

    input logic               hand_i,
    input logic               track_i,
    input logic signed [15:0] phase_i,

    output logic signed [15:0] target_o,
    output logic               busy_o
);

  localparam int unsigned TARGET_W = 40;
  // three eighths of a turn, in units of 2**-16 turn
  localparam logic signed [23:0] HELD_LIMIT = 24'sd24576;
  // a quarter of a turn from either end, in units of 2**-16 turn
  localparam logic [15:0] FINAL_LOW = 16'h4000;
  localparam logic [15:0] FINAL_HIGH = 16'hC000;

  typedef logic signed [TARGET_W-1:0] target_t;

  // ramp, derived from the clamp of vector 0 when the field is 0
  logic [4:0] ramp_q;
  logic ramp_search_q;
  logic [47:0] ramp_reach;

  assign ramp_reach = 48'(clamp_i) << ramp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ramp_q        <= 5'd31;
      ramp_search_q <= 1'b0;
    end else if (clear_i) begin
      ramp_q        <= 5'd31;
      ramp_search_q <= 1'b0;
    end else if (start_i) begin
      ramp_q        <= (ramp_i != '0) ? ramp_i : 5'd1;
      ramp_search_q <= (ramp_i == '0);
    end else if (ramp_search_q) begin
      if (ramp_reach >= (48'(step_rec_i) << 1) || ramp_q == 5'd31) begin
        ramp_search_q <= 1'b0;
      end else begin
        ramp_q <= ramp_q + 5'd1;
      end
    end
  end

  // phase of the handover with the turns of the prediction, then the walk to its end or none
  // The next steps up and down are formed ahead, so that a tracked vector only selects one and
  // the walk keeps up with one vector per clock. place_q and distance_q keep the place of the
  // last tracked vector, which the next one repeats while the walk waits.
  logic signed [15:0] wrap_q;
  logic signed [23:0] turns_q, held_turns;
  logic [3:0] hand_step_q;
  target_t place_q, end_q, distance_q;
  target_t up_place_q, down_place_q, up_distance_q, down_distance_q;
  logic up_q, down_q, stay_q;
  logic signed [15:0] lag;
  logic room;
  logic [15:0] final_kept;
  target_t final_place, ramp_step;
  target_t place_now, distance_now;
  target_t up_place_d, down_place_d, up_distance_d, down_distance_d;

  assign final_kept = (final_i < FINAL_LOW) ? FINAL_LOW :
                      (final_i > FINAL_HIGH) ? FINAL_HIGH : final_i;

  // a record closed at vector 0 is measured from half a symbol in, which puts its end half a
  // turn lower
  assign final_place = closed_i ? target_t'($signed({~final_kept[15], final_kept[14:0], 16'd0})) :
                                  target_t'({final_kept, 16'd0});
  assign ramp_step   = target_t'(1) << (6'd32 - 6'(ramp_q));

  // a held target walks back only from beyond three eighths of a turn
  assign held_turns = (turns_q > HELD_LIMIT) ? HELD_LIMIT :
                      (turns_q < -HELD_LIMIT) ? -HELD_LIMIT : turns_q;

  // the walk waits while the loop lags it by an eighth of a turn or more
  assign lag  = target_o - phase_i;
  assign room = (lag[15:13] == 3'b000) || (lag[15:13] == 3'b111 && lag[12:0] != '0);

  always_comb begin
    if (stay_q) begin
      place_now    = place_q;
      distance_now = distance_q;
    end else if (up_q) begin
      place_now    = up_place_q;
      distance_now = up_distance_q;
    end else if (down_q) begin
      place_now    = down_place_q;
      distance_now = down_distance_q;
    end else begin
      place_now    = end_q;
      distance_now = '0;
    end
  end

  vn_csel_add #(
      .WIDTH(TARGET_W)
  ) u_up_place (
      .a_i    (place_now),
      .b_i    (ramp_step),
      .carry_i(1'b0),
      .sum_o  (up_place_d)
  );

  vn_csel_add #(
      .WIDTH(TARGET_W)
  ) u_down_place (
      .a_i    (place_now),
      .b_i    (~ramp_step),
      .carry_i(1'b1),
      .sum_o  (down_place_d)
  );

  vn_csel_add #(
      .WIDTH(TARGET_W)
  ) u_up_distance (
      .a_i    (distance_now),
      .b_i    (~ramp_step),
      .carry_i(1'b1),
      .sum_o  (up_distance_d)
  );

  vn_csel_add #(
      .WIDTH(TARGET_W)
  ) u_down_distance (
      .a_i    (distance_now),
      .b_i    (ramp_step),
      .carry_i(1'b0),
      .sum_o  (down_distance_d)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrap_q          <= '0;
      turns_q         <= '0;
      hand_step_q     <= '0;
      place_q         <= '0;
      end_q           <= '0;
      distance_q      <= '0;
      up_place_q      <= '0;
      down_place_q    <= '0;
      up_distance_q   <= '0;
      down_distance_q <= '0;
      up_q            <= 1'b0;
      down_q          <= 1'b0;
      stay_q          <= 1'b0;
    end else if (clear_i) begin
      wrap_q          <= '0;
      turns_q         <= '0;
      hand_step_q     <= '0;
      place_q         <= '0;
      end_q           <= '0;
      distance_q      <= '0;
      up_place_q      <= '0;
      down_place_q    <= '0;
      up_distance_q   <= '0;
      down_distance_q <= '0;
      up_q            <= 1'b0;
      down_q          <= 1'b0;
      stay_q          <= 1'b0;
    end else begin
      hand_step_q <= {hand_step_q[2:0], hand_i};
      if (hand_i) begin
        wrap_q <= phase_i - predict_i[15:0];
      end
      if (hand_step_q[0]) begin
        turns_q <= predict_i + 24'(wrap_q);
      end
      if (hand_step_q[1]) begin
        place_q <= target_t'({turns_q, 16'd0});
        end_q   <= hold_i ? target_t'({held_turns, 16'd0}) : final_place;
      end
      if (hand_step_q[2]) begin
        distance_q <= end_q - place_q;
      end
      if (track_i) begin
        place_q    <= place_now;
        distance_q <= distance_now;
      end

      // the handover place comes first, then the last tracked place again while the walk waits
      if (hand_step_q[2]) begin
        stay_q <= 1'b1;
      end else if (hand_step_q[3]) begin
        stay_q <= 1'b0;
      end else if (track_i) begin
        stay_q <= !room;
      end

      if (hand_step_q[3] || track_i) begin
        up_place_q      <= up_place_d;
        down_place_q    <= down_place_d;
        up_distance_q   <= up_distance_d;
        down_distance_q <= down_distance_d;
        up_q            <= !up_distance_d[TARGET_W-1] && up_distance_d != '0;
        down_q          <= down_distance_d[TARGET_W-1];
      end
    end
  end

  assign target_o = place_now[31:16];
  assign busy_o   = ramp_search_q || hand_step_q != '0;

`ifndef SYNTHESIS
  // lag of the last tracked vector of the record, for the check of the wait
  logic signed [15:0] lag_seen_q;
  logic lag_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lag_seen_q  <= '0;
      lag_valid_q <= 1'b0;
    end else if (clear_i || hand_i) begin
      lag_seen_q  <= '0;
      lag_valid_q <= 1'b0;
    end else if (track_i) begin
      lag_seen_q  <= lag;
      lag_valid_q <= 1'b1;
    end
  end
`endif

  `VN_ASSERT(target_one_event, !(hand_i && track_i))
  `VN_ASSERT(target_wait, track_i |-> stay_q == (lag_valid_q && (lag_seen_q >= 16'sd8192 ||
                                                                lag_seen_q <= -16'sd8192)))
  `VN_ASSERT(target_wait_kept, track_i && stay_q |-> place_now == place_q)
  `VN_ASSERT(target_walk_step, track_i && (up_q || down_q) |-> place_now != end_q)
  `VN_ASSERT(target_held_end,
             hand_step_q[3] && hold_i |-> (end_q == place_q) ==
             ($signed(place_q[TARGET_W-1:16]) >= -HELD_LIMIT && $signed(place_q[TARGET_W-1:16]) <= HELD_LIMIT))
  `VN_ASSERT_KNOWN(target_known, track_i ? target_o : '0)
  `VN_COVER(target_cover_walk, track_i && (up_q || down_q))
  `VN_COVER(target_cover_landed, track_i && !stay_q && !up_q && !down_q && !hold_i)
  `VN_COVER(target_cover_wait, track_i && stay_q && (up_q || down_q))
  `VN_COVER(target_cover_held_wait, track_i && stay_q && hold_i && (up_q || down_q))
  `VN_COVER(target_cover_held_walk, track_i && hold_i && (up_q || down_q))
  `VN_COVER(target_cover_held, track_i && hold_i)

endmodule
