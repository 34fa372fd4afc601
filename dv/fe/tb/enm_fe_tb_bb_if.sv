// driven by the testbench classes through a virtual interface
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface enm_fe_tb_bb_if (
    input logic clk
);

  logic        tvalid;
  logic        tready;
  logic [31:0] tdata;
  logic [ 1:0] tuser;
  logic        tlast;

endinterface
