module enm_tx_ilv
  import enm_tx_pkg::*;
(
    input logic clk,
    input logic wr_en,
    input logic wr_bank,
    input logic [IlvIdxW-1:0] wr_idx,
    input logic [2:0] wr_bits,
    input logic [2:0] wr_mask,
    input logic rd_bank,
    input logic [IlvIdxW-1:0] rd_idx,
    output logic rd_bit
);

  localparam int unsigned ColW = 2;
  localparam int unsigned NumCols = 2 ** ColW;
  localparam int unsigned RowW = IlvIdxW - ColW;
  localparam int unsigned NumRows = IlvDepth / NumCols;

  logic [NumIlvBanks-1:0][NumRows-1:0][NumCols-1:0] bank_q;
  logic [RowW-1:0] row;
  logic [ColW-1:0] col;
  logic [RowW-1:0] next_row;
  logic [NumCols-1:0] here_en;
  logic [NumCols-1:0] here_bit;
  logic [NumCols-1:0] next_en;
  logic [NumCols-1:0] next_bit;

  assign row = wr_idx[IlvIdxW-1:ColW];
  assign col = wr_idx[ColW-1:0];

  // lanes to columns of the addressed row and the row after it
  always_comb begin
    here_en  = '0;
    here_bit = '0;
    next_en  = '0;
    next_bit = '0;
    for (int unsigned c = 0; c < NumCols; c++) begin
      for (int unsigned lane = 0; lane < 3; lane++) begin
        if ((ColW + 1)'(col) + (ColW + 1)'(lane) == (ColW + 1)'(c)) begin
          here_en[c]  = wr_mask[lane];
          here_bit[c] = wr_bits[lane];
        end
        if ((ColW + 1)'(col) + (ColW + 1)'(lane) == (ColW + 1)'(c + NumCols)) begin
          next_en[c]  = wr_mask[lane];
          next_bit[c] = wr_bits[lane];
        end
      end
    end
  end

  assign next_row = row + RowW'(1'b1);

  always_ff @(posedge clk) begin
    if (wr_en) begin
      for (int unsigned c = 0; c < NumCols; c++) begin
        if (here_en[c]) begin
          bank_q[wr_bank][row][c] <= here_bit[c];
        end
        if (next_en[c]) begin
          bank_q[wr_bank][next_row][c] <= next_bit[c];
        end
      end
    end
  end

  assign rd_bit = bank_q[rd_bank][rd_idx[IlvIdxW-1:ColW]][rd_idx[ColW-1:0]];

endmodule
