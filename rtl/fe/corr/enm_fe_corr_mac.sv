module enm_fe_corr_mac
  import enm_fe_pkg::*;
#(
    parameter int unsigned AccW = RepW + IqW + 1 + RepAddrW
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic clear,
    input logic in_valid,
    input logic in_last,
    input logic signed [IqW-1:0] x_i,
    input logic signed [IqW-1:0] x_q,
    input logic signed [RepW-1:0] r_i,
    input logic signed [RepW-1:0] r_q,
    output logic signed [AccW-1:0] acc_i,
    output logic signed [AccW-1:0] acc_q,
    output logic [EnergyW-1:0] acc_e,
    output logic done
);

  localparam int unsigned ProductW = RepW + IqW;
  localparam int unsigned SquareW = 2 * IqW;

  // valid and last along the pipeline
  logic [3:0] valid_q;
  logic [3:0] last_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_q <= '0;
      last_q <= '0;
      done <= 1'b0;
    end else begin
      valid_q <= {valid_q[2:0], in_valid};
      last_q <= {last_q[2:0], in_last};
      done <= last_q[3];
    end
  end

  // operand registers
  logic signed [ IqW-1:0] x_i_q;
  logic signed [ IqW-1:0] x_q_q;
  logic signed [RepW-1:0] r_i_q;
  logic signed [RepW-1:0] r_q_q;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      x_i_q <= x_i;
      x_q_q <= x_q;
      r_i_q <= r_i;
      r_q_q <= r_q;
    end
  end

  // products, the squares in two 16 x 8 halves
  localparam int unsigned ByteW = 8;
  localparam int unsigned HalfW = IqW + ByteW + 1;

  logic signed [ProductW-1:0] prod_ii_q;
  logic signed [ProductW-1:0] prod_qq_q;
  logic signed [ProductW-1:0] prod_iq_q;
  logic signed [ProductW-1:0] prod_qi_q;
  logic signed [HalfW-1:0] square_i_hi_q;
  logic signed [HalfW-1:0] square_i_lo_q;
  logic signed [HalfW-1:0] square_q_hi_q;
  logic signed [HalfW-1:0] square_q_lo_q;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      prod_ii_q <= r_i_q * x_i_q;
      prod_qq_q <= r_q_q * x_q_q;
      prod_iq_q <= r_i_q * x_q_q;
      prod_qi_q <= r_q_q * x_i_q;
      square_i_hi_q <= x_i_q * $signed(x_i_q[IqW-1:ByteW]);
      square_i_lo_q <= x_i_q * $signed({1'b0, x_i_q[ByteW-1:0]});
      square_q_hi_q <= x_q_q * $signed(x_q_q[IqW-1:ByteW]);
      square_q_lo_q <= x_q_q * $signed({1'b0, x_q_q[ByteW-1:0]});
    end
  end

  // term sums and squares
  logic signed [ProductW:0] term_i_q;
  logic signed [ProductW:0] term_q_q;
  logic [SquareW-1:0] square_i_q;
  logic [SquareW-1:0] square_q_q;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      term_i_q   <= (ProductW + 1)'(prod_ii_q) + (ProductW + 1)'(prod_qq_q);
      term_q_q   <= (ProductW + 1)'(prod_iq_q) - (ProductW + 1)'(prod_qi_q);
      square_i_q <= SquareW'((SquareW'(square_i_hi_q) <<< ByteW) + SquareW'(square_i_lo_q));
      square_q_q <= SquareW'((SquareW'(square_q_hi_q) <<< ByteW) + SquareW'(square_q_lo_q));
    end
  end

  // energy term, a stage after the correlation terms
  logic [SquareW-1:0] term_e_q;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      term_e_q <= square_i_q + square_q_q;
    end
  end

  // accumulators
  always_ff @(posedge clk) begin
    if (clear) begin
      acc_i <= '0;
      acc_q <= '0;
      acc_e <= '0;
    end else begin
      if (valid_q[2]) begin
        acc_i <= acc_i + AccW'(term_i_q);
        acc_q <= acc_q + AccW'(term_q_q);
      end
      if (valid_q[3]) begin
        acc_e <= acc_e + EnergyW'(term_e_q);
      end
    end
  end

endmodule
