// formal model of the ram wrapper for the ring proof: one watched word is kept and every
// other word reads a free value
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

  logic [AddrW-1:0] watch_addr;
  logic [Width-1:0] watch_word;
  logic [Width-1:0] array_q;
  logic [Width-1:0] out_q;

  // The watched address has no initial value and never changes, so the solver picks it.
  always_ff @(posedge clk) begin
    watch_addr <= watch_addr;
    if (en && we && (addr == watch_addr)) begin
      watch_word <= wdata;
    end
    if (en && !we) begin
      array_q <= (addr == watch_addr) ? watch_word : enm_fe_ring_formal.free_word[Width-1:0];
    end
    out_q <= array_q;
  end

  assign rdata = out_q;

endmodule
