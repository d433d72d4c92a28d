module vn_rs_buffer_formal_tb;

  import vn_eq_pkg::*;
  import vn_formal_sim_pkg::*;

  localparam int unsigned DEPTH = 64;
  localparam int unsigned WINDOW = 32;
  localparam int unsigned TALLY_W = 8;
  localparam int unsigned OCC_W = $clog2(DEPTH + 1);
  localparam int unsigned COVERS = 4;
  localparam int unsigned CLOCKS = 40000;

  logic                  clk;
  logic                  rst_n = 1'b0;
  logic                  clear = 1'b0;
  vn_grp_t               grp = '0;
  logic                  read = 1'b0;
  logic    [        2:0] skip = '0;
  logic    [  OCC_W-1:0] retire = '0;
  logic    [TALLY_W-1:0] watch = '0;

  vn_rs_buffer_formal #(
      .DEPTH  (DEPTH),
      .WINDOW (WINDOW),
      .TALLY_W(TALLY_W)
  ) u_wrap (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .clear_i (clear),
      .grp_i   (grp),
      .read_i  (read),
      .skip_i  (skip),
      .retire_i(retire),
      .watch_i (watch)
  );

  vn_formal_sim_harness #(
      .COVERS(COVERS),
      .CLOCKS(CLOCKS),
      .NAME  ("vn_rs_buffer_formal_tb")
  ) u_harness (
      .clk_o   (clk),
      .rst_ni  (rst_n),
      .covers_i(u_wrap.covers)
  );

  // groups of one record between clears, within the credits the wrapper counts
  int unsigned send_pct = 50;
  int unsigned read_pct = 50;
  int unsigned retire_max = 4;
  int unsigned room;
  logic        seen = 1'b0;
  logic        ended = 1'b0;

  initial begin
    seed_random();
    watch = TALLY_W'($urandom);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned clock = 0; clock < CLOCKS; clock++) begin
      @(negedge clk);
      if (clock % 128 == 0) begin
        send_pct   = $urandom_range(100);
        read_pct   = $urandom_range(100);
        retire_max = $urandom_range(1, 24);
      end

      clear = $urandom_range(999) == 0;
      if (clear) begin
        // half the records watch one of the first four samples, which a skip can make the head
        watch = $urandom_range(1) ? TALLY_W'($urandom_range(3)) : TALLY_W'($urandom);
        seen  = 1'b0;
        ended = 1'b0;
      end

      room = DEPTH - 32'(u_wrap.held) - 32'(u_wrap.waiting_q);
      grp  = '0;
      if (!clear && !ended && room > 0 && $urandom_range(99) < send_pct) begin
        grp.valid = 1'b1;
        grp.count = GRP_COUNT_W'($urandom_range((room < GRP_SAMPLES) ? room : GRP_SAMPLES));
        grp.first = !seen;
        grp.last  = $urandom_range(1999) == 0;
        grp.err   = grp.last && $urandom_range(1);
        for (int k = 0; k < NUM_TRIB; k++) begin
          for (int s = 0; s < GRP_SAMPLES; s++) begin
            grp.samp[k][s] = vn_rs_samp_t'($urandom);
          end
        end
        seen  = 1'b1;
        ended = grp.last;
      end

      read = $urandom_range(99) < read_pct;
      // a skip of up to 4 samples comes only with a read at a retired count of 0 modulo the depth
      skip = (read && u_wrap.retired_q[$clog2(DEPTH)-1:0] == '0 && $urandom_range(1)) ?
          3'($urandom_range(4)) : 3'd0;
      retire = OCC_W'($urandom_range((32'(u_wrap.occupancy) < retire_max) ? 32'(u_wrap.occupancy) :
                                     retire_max));
    end
    @(negedge clk);

    u_harness.finish(u_harness.covers_missed());
  end

endmodule
