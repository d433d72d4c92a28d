package vn_gate_pkg;

  import vn_eq_regs_pkg::*;
  import vn_tb_pkg::*;

  // reset values and masks of the register map
  localparam logic [31:0] ID_RESET = 32'h564E_4551;
  localparam logic [31:0] STATUS_RESET = 32'h0000_2000;
  localparam logic [31:0] RATIO_RESET = 32'h1000_0000;
  // bits 10:0 and 24:16 of the register map
  localparam logic [31:0] INT_ENABLE_MASK = 32'h01FF_07FF;
  localparam logic [19:0] UNMAPPED = 20'h00018;

  // a few reads and writes of each kind while the tops watch their control outputs
  task automatic host_accesses(vn_host_bfm host);
    logic [31:0] data;

    host.rd_expect(REG_ID, ID_RESET, '1, "ID");
    host.rd_expect(REG_STATUS, STATUS_RESET, '1, "STATUS");
    host.rd_expect(REG_REC_RATIO, RATIO_RESET, '1, "REC_RATIO");

    host.wr(REG_INT_ENABLE, '1);
    host.rd_expect(REG_INT_ENABLE, INT_ENABLE_MASK, '1, "INT_ENABLE written");
    host.wr(REG_INT_STATUS, '1);
    host.rd(REG_INT_STATUS, data);

    host.wr(UNMAPPED, '1, RESP_SLVERR);
    host.rd(UNMAPPED, data, RESP_SLVERR);

    host.wr(REG_INT_ENABLE, '0);
    host.rd_expect(REG_INT_ENABLE, '0, '1, "INT_ENABLE cleared");
  endtask

endpackage
