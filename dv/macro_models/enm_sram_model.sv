// behavioural sram: read data changes only after a read, x after a read-write clash
module enm_sram_model #(
    parameter int unsigned Depth = 1024,
    parameter int unsigned Width = 64
) (
    input logic clk,
    input logic men,
    input logic wen,
    input logic ren,
    input logic [$clog2(Depth)-1:0] addr,
    input logic [Width-1:0] din,
    input logic [Width-1:0] bit_mask,
    output logic [Width-1:0] dout
);

  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk) begin
    if (men && wen) begin
      mem[addr] <= (mem[addr] & ~bit_mask) | (din & bit_mask);
    end
    if (men && ren && !wen) begin
      dout <= mem[addr];
    end else if (men && ren && wen) begin
      dout <= 'x;
    end
  end

endmodule
