// single-port ram, read data RamRdLatency cycles after a read request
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

  localparam int unsigned FlopMaxBits = 4096;
  localparam bit UseMacro = (Words * Width) > FlopMaxBits;

  if (!UseMacro) begin : g_flops
    logic [Width-1:0] mem[Words];
    logic [Width-1:0] array_q;
    logic [Width-1:0] out_q;

    logic in_range;

    // addresses past the last word write nothing and read zero
    assign in_range = 32'(addr) < Words;

    always_ff @(posedge clk) begin
      if (en && we && in_range) begin
        mem[addr] <= wdata;
      end
      if (en && !we) begin
        array_q <= in_range ? mem[addr] : '0;
      end
      out_q <= array_q;
    end

    assign rdata = out_q;
  end else begin : g_macro
    // tile shape from the kit's single-port macros
    localparam int unsigned TileW = (Width <= 8) ? 8 : (Width <= 16) ? 16 : (Width <= 32) ? 32 : 64;
    localparam int unsigned TileD = (Words <= 256) ? 256 : (Words <= 512) ? 512 : 1024;
    localparam int unsigned TileAddrW = $clog2(TileD);
    localparam int unsigned Cols = (Width + TileW - 1) / TileW;
    localparam int unsigned Rows = (Words + TileD - 1) / TileD;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Cols*TileW-1:0] wide_wdata;
    logic [ TileAddrW-1:0] tile_addr;
    localparam int unsigned RowSlots = 2 ** RowW;

    logic [RowSlots-1:0][Cols*TileW-1:0] tile_q;
    logic [RowW-1:0] row;
    logic [RowW-1:0] row_d1;
    logic [RowW-1:0] row_d2;

    assign wide_wdata = {{(Cols * TileW - Width) {1'b0}}, wdata};

    // a ram shallower than its tile sees zeros on the upper address bits
    if (AddrW >= TileAddrW) begin : g_tile_addr
      assign tile_addr = addr[TileAddrW-1:0];
    end else begin : g_tile_addr_pad
      assign tile_addr = {{(TileAddrW - AddrW) {1'b0}}, addr};
    end

    if (Rows > 1) begin : g_row
      assign row = addr[AddrW-1:TileAddrW];
    end else begin : g_one_row
      assign row = '0;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_rows
      logic row_en;
      logic [Cols*TileW-1:0] row_dout;

      assign row_en = en && (row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_cols
        enm_sram_tile #(
            .Depth(TileD),
            .Width(TileW)
        ) u_tile (
            .clk(clk),
            .en(row_en),
            .we(we),
            .addr(tile_addr),
            .wdata(wide_wdata[c*TileW+:TileW]),
            .rdata(row_dout[c*TileW+:TileW])
        );
      end

      // macro outputs are registered before the row multiplexer
      always_ff @(posedge clk) begin
        tile_q[r] <= row_dout;
      end
    end

    // unused row slots read zero, so the multiplexer never indexes past the tiles
    for (genvar r = Rows; r < RowSlots; r++) begin : g_spare_rows
      assign tile_q[r] = '0;
    end

    always_ff @(posedge clk) begin
      row_d1 <= row;
      row_d2 <= row_d1;
    end

    assign rdata = tile_q[row_d2][Width-1:0];
  end

endmodule
