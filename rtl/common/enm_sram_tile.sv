// one sg13g2 single-port sram macro, bist and bit mask unused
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

  localparam int unsigned AddrW = $clog2(Depth);

  logic men;
  logic wen;
  logic ren;
  logic [Width-1:0] bit_mask;
  logic [AddrW-1:0] bist_addr;
  logic [Width-1:0] bist_data;

  assign men = en;
  assign wen = en && we;
  assign ren = en && !we;
  assign bit_mask = '1;
  assign bist_addr = '0;
  assign bist_data = '0;

  `define ENM_SRAM_TILE(NAME) \
      NAME u_macro ( \
          .A_CLK(clk), \
          .A_MEN(men), \
          .A_WEN(wen), \
          .A_REN(ren), \
          .A_ADDR(addr), \
          .A_DIN(wdata), \
          .A_DLY(1'b1), \
          .A_DOUT(rdata), \
          .A_BM(bit_mask), \
          .A_BIST_CLK(1'b0), \
          .A_BIST_EN(1'b0), \
          .A_BIST_MEN(1'b0), \
          .A_BIST_WEN(1'b0), \
          .A_BIST_REN(1'b0), \
          .A_BIST_ADDR(bist_addr), \
          .A_BIST_DIN(bist_data), \
          .A_BIST_BM(bist_data) \
      );

  if (Depth == 1024 && Width == 64) begin : g_1024x64
    `ENM_SRAM_TILE(RM_IHPSG13_1P_1024x64_c2_bm_bist)
  end else if (Depth == 1024 && Width == 32) begin : g_1024x32
    `ENM_SRAM_TILE(RM_IHPSG13_1P_1024x32_c2_bm_bist)
  end else if (Depth == 1024 && Width == 16) begin : g_1024x16
    `ENM_SRAM_TILE(RM_IHPSG13_1P_1024x16_c2_bm_bist)
  end else if (Depth == 1024 && Width == 8) begin : g_1024x8
    `ENM_SRAM_TILE(RM_IHPSG13_1P_1024x8_c2_bm_bist)
  end else if (Depth == 512 && Width == 64) begin : g_512x64
    `ENM_SRAM_TILE(RM_IHPSG13_1P_512x64_c2_bm_bist)
  end else if (Depth == 512 && Width == 32) begin : g_512x32
    `ENM_SRAM_TILE(RM_IHPSG13_1P_512x32_c2_bm_bist)
  end else if (Depth == 512 && Width == 16) begin : g_512x16
    `ENM_SRAM_TILE(RM_IHPSG13_1P_512x16_c2_bm_bist)
  end else if (Depth == 512 && Width == 8) begin : g_512x8
    `ENM_SRAM_TILE(RM_IHPSG13_1P_512x8_c3_bm_bist)
  end else if (Depth == 256 && Width == 64) begin : g_256x64
    `ENM_SRAM_TILE(RM_IHPSG13_1P_256x64_c2_bm_bist)
  end else if (Depth == 256 && Width == 32) begin : g_256x32
    `ENM_SRAM_TILE(RM_IHPSG13_1P_256x32_c2_bm_bist)
  end else if (Depth == 256 && Width == 16) begin : g_256x16
    `ENM_SRAM_TILE(RM_IHPSG13_1P_256x16_c2_bm_bist)
  end else if (Depth == 256 && Width == 8) begin : g_256x8
    `ENM_SRAM_TILE(RM_IHPSG13_1P_256x8_c3_bm_bist)
  end else begin : g_unsupported
    $error("enm_sram_tile: no macro of this shape");
  end

  `undef ENM_SRAM_TILE

endmodule
