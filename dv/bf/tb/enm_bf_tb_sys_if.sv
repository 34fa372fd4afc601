// driven by the testbench classes through a virtual interface
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface enm_bf_tb_sys_if (
    input logic clk
);

  // cycle 0 is the first cycle after the initial reset
  localparam int InitialReset = 4;

  logic   rst_n;
  logic   irq;
  longint cycle;

  initial cycle = -InitialReset;

  always @(posedge clk) cycle <= cycle + 1;

endinterface
