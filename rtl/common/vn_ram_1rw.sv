`include "vn_assert.svh"

module vn_ram_1rw #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

  localparam int unsigned FLOPS = 0;
  localparam int unsigned RAM_64X28 = 1;
  localparam int unsigned RAM_128X64 = 2;
  localparam int unsigned RAM_256X256 = 3;
  localparam int unsigned RAM_2048X39 = 4;
  localparam int unsigned KINDS = 5;

  localparam int unsigned MAX_FLOP_BITS = 4096;
  localparam int unsigned TILE_OVERHEAD = 100;

  function automatic int unsigned tile_depth(int unsigned kind);
    case (kind)
      RAM_64X28: return 64;
      RAM_128X64: return 128;
      RAM_256X256: return 256;
      RAM_2048X39: return 2048;
      default: return DEPTH;
    endcase
  endfunction

  function automatic int unsigned tile_width(int unsigned kind);
    case (kind)
      RAM_64X28: return 28;
      RAM_128X64: return 64;
      RAM_256X256: return 256;
      RAM_2048X39: return 39;
      default: return WIDTH;
    endcase
  endfunction

  // Liberty cell area in um2, rounded up
  function automatic int unsigned tile_area(int unsigned kind);
    case (kind)
      RAM_64X28: return 76;
      RAM_128X64: return 344;
      RAM_256X256: return 2752;
      RAM_2048X39: return 3354;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned tile_count(int unsigned kind);
    return ((DEPTH + tile_depth(kind) - 1) / tile_depth(kind)) *
        ((WIDTH + tile_width(kind) - 1) / tile_width(kind));
  endfunction

  // arrays over 4,096 bits take the one macro type of least total area, counting 100 um2 a tile
  // for halo and pin access, and the earlier type on a tie; smaller arrays stay flops
  function automatic int unsigned pick_kind();
    int unsigned best = FLOPS;
    int unsigned best_cost = 0;
    if (WIDTH * DEPTH <= MAX_FLOP_BITS) return FLOPS;
    for (int unsigned kind = 1; kind < KINDS; kind++) begin
      int unsigned cost = tile_count(kind) * (tile_area(kind) + TILE_OVERHEAD);
      if (best == FLOPS || cost < best_cost) begin
        best = kind;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  localparam int unsigned KIND = pick_kind();

  if (KIND == FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros
    localparam int unsigned TILE_DEPTH = tile_depth(KIND);
    localparam int unsigned TILE_WIDTH = tile_width(KIND);
    localparam int unsigned TILE_AW = $clog2(TILE_DEPTH);
    localparam int unsigned BANKS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned PAD_W = COLUMNS * TILE_WIDTH;
    localparam int unsigned BANK_W = BANKS > 1 ? $clog2(BANKS) : 1;

    logic [TILE_AW-1:0] row;
    logic [ BANK_W-1:0] bank;
    logic [  PAD_W-1:0] wdata_pad;
    // the padding columns are written with zeros and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [  PAD_W-1:0] bank_rdata[BANKS];
    /* verilator lint_on UNUSEDSIGNAL */

    assign row = TILE_AW'(addr_i);
    assign bank = BANK_W'(32'(addr_i) >> TILE_AW);
    assign wdata_pad = PAD_W'(wdata_i);

    if (BANKS == 1) begin : g_one_bank
      assign rdata_o = bank_rdata[0][WIDTH-1:0];
    end else begin : g_read_mux
      // the bank select follows reads only, so after a write rdata_o still shows the word last
      // read, which the macros hold through a write
      logic [BANK_W-1:0] bank_q;

      always_ff @(posedge clk_i) begin
        if (en_i && !we_i) begin
          bank_q <= bank;
        end
      end

      assign rdata_o = bank_rdata[bank_q][WIDTH-1:0];
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic select;

      assign select = en_i && bank == BANK_W'(b);

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (KIND == RAM_64X28) begin : g_64x28
          fakeram7_64x28 u_macro (
              .rd_out (bank_rdata[b][c*TILE_WIDTH+:TILE_WIDTH]),
              .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .addr_in(row),
              .we_in  (we_i),
              .ce_in  (select),
              .clk    (clk_i)
          );
        end else if (KIND == RAM_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .rd_out (bank_rdata[b][c*TILE_WIDTH+:TILE_WIDTH]),
              .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .addr_in(row),
              .we_in  (we_i),
              .ce_in  (select),
              .clk    (clk_i)
          );
        end else if (KIND == RAM_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .rd_out (bank_rdata[b][c*TILE_WIDTH+:TILE_WIDTH]),
              .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .addr_in(row),
              .we_in  (we_i),
              .ce_in  (select),
              .clk    (clk_i)
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .rd_out (bank_rdata[b][c*TILE_WIDTH+:TILE_WIDTH]),
              .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .addr_in(row),
              .we_in  (we_i),
              .ce_in  (select),
              .clk    (clk_i)
          );
        end
      end
    end
  end

`ifndef SYNTHESIS
  // the macro has no reset pin, so these checks run from time zero
  wire rst_ni = 1'b1;

  `VN_ASSERT(addr_in_range, en_i |-> 32'(addr_i) < DEPTH)
  `VN_ASSERT(access_known, en_i |-> !$isunknown({we_i, addr_i}))
`endif

endmodule
