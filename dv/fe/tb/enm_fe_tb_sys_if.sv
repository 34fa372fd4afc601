// irq is checked by the bound checker on the DUT's port
/* verilator lint_off UNUSEDSIGNAL */
interface enm_fe_tb_sys_if (
    input logic clk
);

  logic   rst_n;
  logic   irq;
  longint cycle;

  always @(posedge clk) cycle <= cycle + 1;

  initial cycle = 0;

endinterface
