module enm_sram_tile #(
    parameter int unsigned Depth = 1024,
    parameter int unsigned Width = 64
) (
    input logic clk,
    input logic en,
    input logic we,
    input logic [$clog2(Depth)-1:0] addr,
    input logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);
endmodule
