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

  // valid and last along the pipeline, done once the last carries have settled
  logic [2:0] valid_q;
  logic [4:0] last_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_q <= '0;
      last_q <= '0;
      done <= 1'b0;
    end else begin
      valid_q <= {valid_q[1:0], in_valid};
      last_q <= {last_q[3:0], in_last};
      done <= last_q[4];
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

  // Each sample splits into a signed high and an unsigned low byte. A product takes two
  // 8 x 8 parts and a square three, because the high and low squares sit side by side.
  localparam int unsigned ByteW = 8;
  localparam int unsigned PartW = 2 * ByteW + 1;

  logic signed [PartW-1:0] part_ii_hi_q;
  logic signed [PartW-1:0] part_ii_lo_q;
  logic signed [PartW-1:0] part_qq_hi_q;
  logic signed [PartW-1:0] part_qq_lo_q;
  logic signed [PartW-1:0] part_iq_hi_q;
  logic signed [PartW-1:0] part_iq_lo_q;
  logic signed [PartW-1:0] part_qi_hi_q;
  logic signed [PartW-1:0] part_qi_lo_q;
  logic [2*ByteW-1:0] square_i_hh_q;
  logic signed [PartW-1:0] square_i_hl_q;
  logic [2*ByteW-1:0] square_i_ll_q;
  logic [2*ByteW-1:0] square_q_hh_q;
  logic signed [PartW-1:0] square_q_hl_q;
  logic [2*ByteW-1:0] square_q_ll_q;

  function automatic logic signed [PartW-1:0] high_part(input logic signed [RepW-1:0] r,
                                                        input logic signed [ByteW-1:0] x_high);
    return PartW'(r * x_high);
  endfunction

  function automatic logic signed [PartW-1:0] low_part(input logic signed [RepW-1:0] r,
                                                       input logic [ByteW-1:0] x_low);
    return PartW'(r * $signed({1'b0, x_low}));
  endfunction

  function automatic logic [2*ByteW-1:0] high_square(input logic signed [ByteW-1:0] x_high);
    logic signed [2*ByteW-1:0] wide;
    wide = (2 * ByteW)'(x_high);
    return wide * wide;
  endfunction

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      part_ii_hi_q  <= high_part(r_i_q, x_i_q[IqW-1:ByteW]);
      part_ii_lo_q  <= low_part(r_i_q, x_i_q[ByteW-1:0]);
      part_qq_hi_q  <= high_part(r_q_q, x_q_q[IqW-1:ByteW]);
      part_qq_lo_q  <= low_part(r_q_q, x_q_q[ByteW-1:0]);
      part_iq_hi_q  <= high_part(r_i_q, x_q_q[IqW-1:ByteW]);
      part_iq_lo_q  <= low_part(r_i_q, x_q_q[ByteW-1:0]);
      part_qi_hi_q  <= high_part(r_q_q, x_i_q[IqW-1:ByteW]);
      part_qi_lo_q  <= low_part(r_q_q, x_i_q[ByteW-1:0]);
      square_i_hh_q <= high_square(x_i_q[IqW-1:ByteW]);
      square_i_hl_q <= low_part(x_i_q[IqW-1:ByteW], x_i_q[ByteW-1:0]);
      square_i_ll_q <= x_i_q[ByteW-1:0] * x_i_q[ByteW-1:0];
      square_q_hh_q <= high_square(x_q_q[IqW-1:ByteW]);
      square_q_hl_q <= low_part(x_q_q[IqW-1:ByteW], x_q_q[ByteW-1:0]);
      square_q_ll_q <= x_q_q[ByteW-1:0] * x_q_q[ByteW-1:0];
    end
  end

  // products and squares
  logic signed [ProductW-1:0] prod_ii_q;
  logic signed [ProductW-1:0] prod_qq_q;
  logic signed [ProductW-1:0] prod_iq_q;
  logic signed [ProductW-1:0] prod_qi_q;
  logic [SquareW-1:0] square_i_q;
  logic [SquareW-1:0] square_q_q;

  function automatic logic signed [ProductW-1:0] join_product(input logic signed [PartW-1:0] high,
                                                              input logic signed [PartW-1:0] low);
    return (ProductW'(high) <<< ByteW) + ProductW'(low);
  endfunction

  function automatic logic [SquareW-1:0] join_square(input logic [2*ByteW-1:0] hh,
                                                     input logic signed [PartW-1:0] hl,
                                                     input logic [2*ByteW-1:0] ll);
    return {hh, ll} + (SquareW'(hl) << (ByteW + 1));
  endfunction

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      prod_ii_q  <= join_product(part_ii_hi_q, part_ii_lo_q);
      prod_qq_q  <= join_product(part_qq_hi_q, part_qq_lo_q);
      prod_iq_q  <= join_product(part_iq_hi_q, part_iq_lo_q);
      prod_qi_q  <= join_product(part_qi_hi_q, part_qi_lo_q);
      square_i_q <= join_square(square_i_hh_q, square_i_hl_q, square_i_ll_q);
      square_q_q <= join_square(square_q_hh_q, square_q_hl_q, square_q_ll_q);
    end
  end

  // term sums and the energy term in two 16-bit halves, zero between terms so that the
  // accumulators add them without a select
  localparam int unsigned TermHalfW = SquareW / 2;

  logic signed [ProductW:0] term_i_q;
  logic signed [ProductW:0] term_q_q;
  logic [TermHalfW:0] term_e_low_q;
  logic [TermHalfW:0] term_e_high_q;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      term_i_q <= (ProductW + 1)'(prod_ii_q) + (ProductW + 1)'(prod_qq_q);
      term_q_q <= (ProductW + 1)'(prod_iq_q) - (ProductW + 1)'(prod_qi_q);
      term_e_low_q <= (TermHalfW + 1)'(square_i_q[TermHalfW-1:0]) +
          (TermHalfW + 1)'(square_q_q[TermHalfW-1:0]);
      term_e_high_q <= (TermHalfW + 1)'(square_i_q[SquareW-1:TermHalfW]) +
          (TermHalfW + 1)'(square_q_q[SquareW-1:TermHalfW]);
    end else begin
      term_i_q <= '0;
      term_q_q <= '0;
      term_e_low_q <= '0;
      term_e_high_q <= '0;
    end
  end

  // Each accumulator is a low and a high part with the carry between them registered, so
  // the high part takes a carry one cycle late and the sum settles a cycle after the last term.
  localparam int unsigned AccLowW = AccW / 2 + 1;
  localparam int unsigned AccHighW = AccW - AccLowW;
  localparam int unsigned EnergyHighW = EnergyW - TermHalfW;

  logic [AccW-1:0] add_i;
  logic [AccW-1:0] add_q;
  logic [TermHalfW:0] add_e_low;
  logic [TermHalfW:0] add_e_high;
  logic [AccLowW:0] sum_i_low;
  logic [AccLowW:0] sum_q_low;
  logic [TermHalfW+1:0] sum_e_low;
  logic [AccLowW-1:0] acc_i_low;
  logic [AccLowW-1:0] acc_q_low;
  logic [TermHalfW-1:0] acc_e_low;
  logic [AccHighW-1:0] acc_i_high;
  logic [AccHighW-1:0] acc_q_high;
  logic [EnergyHighW-1:0] acc_e_high;
  logic carry_i_q;
  logic carry_q_q;
  logic [1:0] carry_e_q;

  assign add_i = AccW'(term_i_q);
  assign add_q = AccW'(term_q_q);
  assign add_e_low = term_e_low_q;
  assign add_e_high = term_e_high_q;
  assign sum_i_low = {1'b0, acc_i_low} + {1'b0, add_i[AccLowW-1:0]};
  assign sum_q_low = {1'b0, acc_q_low} + {1'b0, add_q[AccLowW-1:0]};
  assign sum_e_low = (TermHalfW + 2)'(acc_e_low) + (TermHalfW + 2)'(add_e_low);

  always_ff @(posedge clk) begin
    if (clear) begin
      acc_i_low  <= '0;
      acc_q_low  <= '0;
      acc_e_low  <= '0;
      acc_i_high <= '0;
      acc_q_high <= '0;
      acc_e_high <= '0;
      carry_i_q  <= 1'b0;
      carry_q_q  <= 1'b0;
      carry_e_q  <= '0;
    end else begin
      acc_i_low  <= sum_i_low[AccLowW-1:0];
      acc_q_low  <= sum_q_low[AccLowW-1:0];
      acc_e_low  <= sum_e_low[TermHalfW-1:0];
      acc_i_high <= acc_i_high + add_i[AccW-1:AccLowW] + AccHighW'(carry_i_q);
      acc_q_high <= acc_q_high + add_q[AccW-1:AccLowW] + AccHighW'(carry_q_q);
      acc_e_high <= acc_e_high + EnergyHighW'(add_e_high) + EnergyHighW'(carry_e_q);
      carry_i_q  <= sum_i_low[AccLowW];
      carry_q_q  <= sum_q_low[AccLowW];
      carry_e_q  <= sum_e_low[TermHalfW+1:TermHalfW];
    end
  end

  assign acc_i = {acc_i_high, acc_i_low};
  assign acc_q = {acc_q_high, acc_q_low};
  assign acc_e = {acc_e_high, acc_e_low};

endmodule
