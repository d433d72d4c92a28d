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

  localparam bit USE_MACROS = vn_ram_pkg::use_macros(WIDTH, DEPTH);
  localparam vn_ram_pkg::vn_ram_macro_e KIND = vn_ram_pkg::pick_macro(
      vn_ram_pkg::PORTS_1RW, WIDTH, DEPTH
  );

  // arrays of 4,096 bits or less stay flops
  if (!USE_MACROS) begin : g_flops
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
    localparam int unsigned TILE_DEPTH = vn_ram_pkg::MACROS[KIND].depth;
    localparam int unsigned TILE_WIDTH = vn_ram_pkg::MACROS[KIND].width;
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
        if (KIND == vn_ram_pkg::RAM_64X28) begin : g_64x28
          fakeram7_64x28 u_macro (
              .rd_out (bank_rdata[b][c*TILE_WIDTH+:TILE_WIDTH]),
              .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .addr_in(row),
              .we_in  (we_i),
              .ce_in  (select),
              .clk    (clk_i)
          );
        end else if (KIND == vn_ram_pkg::RAM_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .rd_out (bank_rdata[b][c*TILE_WIDTH+:TILE_WIDTH]),
              .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .addr_in(row),
              .we_in  (we_i),
              .ce_in  (select),
              .clk    (clk_i)
          );
        end else if (KIND == vn_ram_pkg::RAM_256X256) begin : g_256x256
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
