`include "vn_assert.svh"

module vn_ram_1r1w #(
    parameter int unsigned WIDTH       = 32,
    parameter int unsigned DEPTH       = 256,
    // re_i and raddr_i one clock ahead, registered here in copies of at most READ_FANOUT columns
    parameter bit          READ_AHEAD  = 1'b0,
    parameter int unsigned READ_FANOUT = 8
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
    logic [        WIDTH-1:0] mem_q     [DEPTH];
    logic [        WIDTH-1:0] rdata_q;
    logic [$clog2(DEPTH)-1:0] read_addr;
    logic                     read_en;

    if (READ_AHEAD) begin : g_ahead
      always_ff @(posedge clk_i) begin
        read_addr <= raddr_i;
        read_en   <= re_i;
      end
    end else begin : g_now
      assign read_addr = raddr_i;
      assign read_en   = re_i;
    end

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    // a read of the address written in the same clock returns the old word
    always_ff @(posedge clk_i) begin
      if (read_en) begin
        rdata_q <= mem_q[read_addr];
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
    localparam int unsigned COPIES = READ_AHEAD ? (COLUMNS + READ_FANOUT - 1) / READ_FANOUT : 1;
    localparam int unsigned GROUP = (COLUMNS + COPIES - 1) / COPIES;

    logic [ COPIES-1:0][$clog2(DEPTH)-1:0] read_addr;
    logic [ COPIES-1:0]                    read_en;
    logic [ COPIES-1:0][      TILE_AW-1:0] read_row;
    logic [ COPIES-1:0][       BANK_W-1:0] read_bank;
    logic [TILE_AW-1:0]                    write_row;
    logic [ BANK_W-1:0]                    write_bank;
    logic [  PAD_W-1:0]                    wdata_pad;
    // the padding columns are written with zeros and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [  PAD_W-1:0]                    bank_rdata [BANKS];
    /* verilator lint_on UNUSEDSIGNAL */

    // the keep attribute stops synthesis from merging the copies again
    if (READ_AHEAD) begin : g_ahead
      (* keep *)logic [COPIES-1:0][$clog2(DEPTH)-1:0] addr_q;
      (* keep *)logic [COPIES-1:0]                    en_q;

      always_ff @(posedge clk_i) begin
        for (int g = 0; g < COPIES; g++) begin
          addr_q[g] <= raddr_i;
          en_q[g]   <= re_i;
        end
      end

      assign read_addr = addr_q;
      assign read_en   = en_q;
    end else begin : g_now
      assign read_addr = raddr_i;
      assign read_en   = re_i;
    end

    for (genvar g = 0; g < COPIES; g++) begin : g_copy
      assign read_row[g]  = TILE_AW'(read_addr[g]);
      assign read_bank[g] = BANK_W'(32'(read_addr[g]) >> TILE_AW);
    end

    assign write_row  = TILE_AW'(waddr_i);
    assign write_bank = BANK_W'(32'(waddr_i) >> TILE_AW);
    assign wdata_pad  = PAD_W'(wdata_i);

    if (BANKS == 1) begin : g_one_bank
      assign rdata_o = bank_rdata[0][WIDTH-1:0];
    end else begin : g_read_mux
      logic [BANK_W-1:0] read_bank_q;

      always_ff @(posedge clk_i) begin
        if (read_en[0]) begin
          read_bank_q <= read_bank[0];
        end
      end

      assign rdata_o = bank_rdata[read_bank_q][WIDTH-1:0];
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic [COPIES-1:0] read_select;
      logic              write_select;

      for (genvar g = 0; g < COPIES; g++) begin : g_select
        assign read_select[g] = read_en[g] && read_bank[g] == BANK_W'(b);
      end

      assign write_select = we_i && write_bank == BANK_W'(b);

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (KIND == vn_ram_pkg::REGFILE_32X46) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rdata_out(bank_rdata[b][c*TILE_WIDTH+:TILE_WIDTH]),
              .wdata_in (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .raddr_in (read_row[c/GROUP]),
              .waddr_in (write_row),
              .wmask_in ('1),
              .wen_in   (write_select),
              .ren_in   (read_select[c/GROUP]),
              .wclk     (clk_i),
              .rclk     (clk_i)
          );
        end else if (KIND == vn_ram_pkg::REGFILE_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rdata_out(bank_rdata[b][c*TILE_WIDTH+:TILE_WIDTH]),
              .wdata_in (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .raddr_in (read_row[c/GROUP]),
              .waddr_in (write_row),
              .wmask_in ('1),
              .wen_in   (write_select),
              .ren_in   (read_select[c/GROUP]),
              .wclk     (clk_i),
              .rclk     (clk_i)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rdata_out(bank_rdata[b][c*TILE_WIDTH+:TILE_WIDTH]),
              .wdata_in (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .raddr_in (read_row[c/GROUP]),
              .waddr_in (write_row),
              .wmask_in ('1),
              .wen_in   (write_select),
              .ren_in   (read_select[c/GROUP]),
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
