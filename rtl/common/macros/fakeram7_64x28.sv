module fakeram7_64x28 (
    output logic [27:0] rd_out,
    input  logic [27:0] wd_in,
    input  logic [ 5:0] addr_in,
    input  logic        we_in,
    input  logic        ce_in,
    input  logic        clk
);

  vn_sram_model #(
      .WIDTH(28),
      .DEPTH(64)
  ) u_model (
      .clk_i  (clk),
      .ce_i   (ce_in),
      .we_i   (we_in),
      .addr_i (addr_in),
      .wdata_i(wd_in),
      .rdata_o(rd_out)
  );

endmodule
