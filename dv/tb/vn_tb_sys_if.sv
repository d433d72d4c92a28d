interface vn_tb_sys_if;

  logic clk_i;
  logic rst_ni;
  logic irq_o;

endinterface
