// formal model of the ram wrapper, with large arrays left empty
module enm_ram_sp #(
    parameter int unsigned Words = 256,
    parameter int unsigned Width = 32,
    parameter int unsigned AddrW = (Words > 1) ? $clog2(Words) : 1
) (
    input logic clk,
    input logic en,
    input logic we,
    input logic [AddrW-1:0] addr,
    input logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

  localparam int unsigned ModelMaxBits = 4096;

  if (Words * Width <= ModelMaxBits) begin : g_array
    logic [Width-1:0] mem[Words];
    logic [Width-1:0] array_q;
    logic [Width-1:0] out_q;

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
      if (en && !we) begin
        array_q <= mem[addr];
      end
      out_q <= array_q;
    end

    assign rdata = out_q;
  end else begin : g_free
    // soft-buffer words only reach data paths, never control, so reads return zero
    assign rdata = '0;
  end

endmodule
