// driven by the testbench classes through a virtual interface
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface enm_bf_tb_beam_if (
    input logic clk
);

  logic        tvalid;
  logic        tready;
  logic [15:0] tdata;
  logic [ 2:0] tdest;
  logic        tuser;
  logic        tlast;

endinterface
