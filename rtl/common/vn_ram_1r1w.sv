`include "vn_assert.svh"

module vn_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256
) (
    input  logic                     clk_i,
    input  logic                     re_i,
    input  logic [$clog2(DEPTH)-1:0] raddr_i,
    output logic [        WIDTH-1:0] rdata_o,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] waddr_i,
    input  logic [        WIDTH-1:0] wdata_i
);

  localparam bit USE_MACROS = vn_ram_pkg::use_macros(WIDTH, DEPTH);
  localparam vn_ram_pkg::vn_ram_macro_e KIND = vn_ram_pkg::pick_macro(
      vn_ram_pkg::PORTS_1R1W, WIDTH, DEPTH
  );

  // arrays of 4,096 bits or less stay flops
  if (!USE_MACROS) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    // a read of the address written in the same clock returns the old word
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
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

    logic [TILE_AW-1:0] read_row;
    logic [TILE_AW-1:0] write_row;
    logic [ BANK_W-1:0] read_bank;
    logic [ BANK_W-1:0] write_bank;
    logic [  PAD_W-1:0] wdata_pad;
    // the padding columns are written with zeros and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [  PAD_W-1:0] bank_rdata [BANKS];
    /* verilator lint_on UNUSEDSIGNAL */

    assign read_row   = TILE_AW'(raddr_i);
    assign write_row  = TILE_AW'(waddr_i);
    assign read_bank  = BANK_W'(32'(raddr_i) >> TILE_AW);
    assign write_bank = BANK_W'(32'(waddr_i) >> TILE_AW);
    assign wdata_pad  = PAD_W'(wdata_i);

    if (BANKS == 1) begin : g_one_bank
      assign rdata_o = bank_rdata[0][WIDTH-1:0];
    end else begin : g_read_mux
      logic [BANK_W-1:0] read_bank_q;

      always_ff @(posedge clk_i) begin
        if (re_i) begin
          read_bank_q <= read_bank;
        end
      end

      assign rdata_o = bank_rdata[read_bank_q][WIDTH-1:0];
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic read_select;
      logic write_select;

      assign read_select  = re_i && read_bank == BANK_W'(b);
      assign write_select = we_i && write_bank == BANK_W'(b);

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (KIND == vn_ram_pkg::REGFILE_32X46) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rdata_out(bank_rdata[b][c*TILE_WIDTH+:TILE_WIDTH]),
              .wdata_in (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .raddr_in (read_row),
              .waddr_in (write_row),
              .wmask_in ('1),
              .wen_in   (write_select),
              .ren_in   (read_select),
              .wclk     (clk_i),
              .rclk     (clk_i)
          );
        end else if (KIND == vn_ram_pkg::REGFILE_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rdata_out(bank_rdata[b][c*TILE_WIDTH+:TILE_WIDTH]),
              .wdata_in (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .raddr_in (read_row),
              .waddr_in (write_row),
              .wmask_in ('1),
              .wen_in   (write_select),
              .ren_in   (read_select),
              .wclk     (clk_i),
              .rclk     (clk_i)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rdata_out(bank_rdata[b][c*TILE_WIDTH+:TILE_WIDTH]),
              .wdata_in (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .raddr_in (read_row),
              .waddr_in (write_row),
              .wmask_in ('1),
              .wen_in   (write_select),
              .ren_in   (read_select),
              .wclk     (clk_i),
              .rclk     (clk_i)
          );
        end
      end
    end
  end

`ifndef SYNTHESIS
  // the macro has no reset pin, so these checks run from time zero
  wire rst_ni = 1'b1;

  `VN_ASSERT(raddr_in_range, re_i |-> 32'(raddr_i) < DEPTH)
  `VN_ASSERT(waddr_in_range, we_i |-> 32'(waddr_i) < DEPTH)
  `VN_ASSERT(read_known, re_i |-> !$isunknown(raddr_i))
  `VN_ASSERT(write_known, we_i |-> !$isunknown(waddr_i))
`endif

endmodule
