// driven by the testbench classes through a virtual interface
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface enm_fe_tb_adc_if (
    input logic clk
);

  logic        tvalid;
  logic        tready;
  logic [15:0] tdata;

endinterface
