module enm_fe_sync_refine
  import enm_fe_pkg::*;
  import enm_fe_sync_pkg::*;
(
    input logic clk,
    input calc_state_e state,

    // reference arrival, loaded while the candidates are scanned
    input logic [Neighbours-1:0][CorrW-1:0] cand_corr_i,
    input logic [Neighbours-1:0][CorrW-1:0] cand_corr_q,

    // half-sample products on the shared multiplier
    output logic [CorrW-1:0] half_corr,
    output logic [HalfCoefW-1:0] half_coef,
    input logic mul_done,
    input logic [HalfSumW-1:0] half_product,
    output logic half_last,
    output logic half_rail_last,

    // magnitudes on the shared cordic
    output logic [CorrW-1:0] mag_x,
    output logic [CorrW-1:0] mag_y,
    input logic cordic_done,
    input logic [MagW-1:0] cordic_mag,
    output logic mag_last,

    // vertex offset on the shared divider, the divisor formed in VertexCurve
    output logic vertex_divide,
    output logic [DividerNumW-1:0] vertex_numer,
    output logic [DividerDenW-1:0] vertex_denom,
    input logic div_done,
    input logic [DividerNumW-1:0] div_quotient,

    output logic [FractionW-1:0] fraction
);

  localparam int unsigned NormTop = CorrW - 3;
  localparam int unsigned ShiftW = $clog2(NormTop + 1);
  localparam int unsigned HalfShift = 15;
  localparam int unsigned SumPartW = HalfSumW / 2;
  localparam int unsigned HalfProducts = 5;
  localparam int unsigned HalfIndexW = $clog2(HalfProducts);
  localparam int unsigned GridIndexW = $clog2(GridPoints);
  localparam int unsigned DiffW = MagW + 1;
  localparam int unsigned TwiceW = MagW + 2;
  localparam int unsigned DenomW = MagW + 4;
  localparam int unsigned OffsetShift = 15;
  localparam int unsigned OffsetLimit = 1 << 14;
  localparam int unsigned VertexOffsetW = $clog2(OffsetLimit) + 1;
  localparam int unsigned TableIndexW = $clog2(enm_fe_tables_pkg::CorrectionSize);

  // the two sides of the peak: H+ half a sample after t, H- half a sample before
  localparam int unsigned After = 0;
  localparam int unsigned Before = 1;

  logic [Neighbours-1:0][CorrW-1:0] corr_i;
  logic [Neighbours-1:0][CorrW-1:0] corr_q;

  // common shift s = 15 - floor(log2 m) for a largest magnitude m, from 15 left down to 2 right,
  // and none for m = 0
  function automatic logic [CorrW-1:0] magnitude(input logic [CorrW-1:0] value);
    return value[CorrW-1] ? -value : value;
  endfunction

  logic [CorrW-1:0] level;
  logic [CorrW-1:0] level_next;
  logic [ShiftW-1:0] shift;
  logic [1:0] shift_right;

  always_comb begin
    level_next = '0;
    for (int k = 0; k < Neighbours; k++) begin
      level_next = level_next | magnitude(corr_i[k]) | magnitude(corr_q[k]);
    end
  end

  always_ff @(posedge clk) begin
    if (state == NormMeasure) begin
      level <= level_next;
    end
  end

  always_comb begin
    shift = '0;
    shift_right = '0;
    if (level[CorrW-1]) begin
      shift_right = 2'd2;
    end else if (level[CorrW-2]) begin
      shift_right = 2'd1;
    end else if (!level[NormTop]) begin
      for (int b = 0; b < NormTop; b++) begin
        if (level[b]) begin
          shift = ShiftW'(NormTop - b);
        end
      end
    end
  end

  // the right shift is arithmetic and rounds toward minus infinity
  function automatic logic [CorrW-1:0] scale(input logic [CorrW-1:0] value,
                                             input logic [ShiftW-1:0] up, input logic [1:0] down);
    logic signed [CorrW-1:0] signed_value;
    signed_value = value;
    if (down != '0) begin
      return signed_value >>> down;
    end
    return value << up;
  endfunction

  // reference correlation, scaled in place
  always_ff @(posedge clk) begin
    if (state == RefScan) begin
      corr_i <= cand_corr_i;
      corr_q <= cand_corr_q;
    end else if (state == NormShift) begin
      for (int k = 0; k < Neighbours; k++) begin
        corr_i[k] <= scale(corr_i[k], shift, shift_right);
        corr_q[k] <= scale(corr_q[k], shift, shift_right);
      end
    end
  end

  // Products of a rail in the order h1 C(t), h0 C(t-1), h2 C(t-1), h2 C(t+1), h0 C(t+1). The
  // first goes to both sides, then they alternate, so H+ takes the odd ones and H- the even.
  logic [HalfIndexW-1:0] half_index;
  logic half_rail;
  logic [Neighbours-1:0][CorrW-1:0] rail_corr;
  logic [1:0] half_side;

  assign half_last = half_index == HalfIndexW'(HalfProducts - 1);
  assign half_rail_last = half_rail;
  assign rail_corr = half_rail ? corr_q : corr_i;

  always_comb begin
    unique case (half_index)
      3'd0: begin
        half_corr = rail_corr[1];
        half_coef = enm_fe_tables_pkg::HalfCoef[1];
        half_side = 2'b11;
      end
      3'd1: begin
        half_corr = rail_corr[0];
        half_coef = enm_fe_tables_pkg::HalfCoef[0];
        half_side = 2'b01;
      end
      3'd2: begin
        half_corr = rail_corr[0];
        half_coef = enm_fe_tables_pkg::HalfCoef[2];
        half_side = 2'b10;
      end
      3'd3: begin
        half_corr = rail_corr[2];
        half_coef = enm_fe_tables_pkg::HalfCoef[2];
        half_side = 2'b01;
      end
      default: begin
        half_corr = rail_corr[2];
        half_coef = enm_fe_tables_pkg::HalfCoef[0];
        half_side = 2'b10;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if ((state == NormShift) || (state == HalfTake)) begin
      half_index <= '0;
    end else if ((state == HalfWait) && mul_done) begin
      half_index <= half_index + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state == NormShift) begin
      half_rail <= 1'b0;
    end else if (state == HalfTake) begin
      half_rail <= 1'b1;
    end
  end

  // Each side sums in 18-bit halves with the carry registered. A product is registered, gated
  // by its side, in the cycle it is done, added in the next, and its carry is taken in the one
  // after, so the sum has settled two cycles after the last product. The adders take only
  // registers, since synthesis would otherwise share one adder and put the select ahead of it.
  // The sums start at the rounding half 2^14.
  localparam int unsigned RoundedW = HalfSumW - HalfShift;

  logic [1:0] add_side;
  logic accumulate;
  logic [1:0][HalfSumW-1:0] addend_q;
  logic [1:0][SumPartW-1:0] sum_low_q;
  logic [1:0][SumPartW-1:0] sum_high_q;
  logic [1:0] sum_carry_q;
  logic [1:0][CorrW-1:0] half_value;

  always_ff @(posedge clk) begin
    if (state == HalfMul) begin
      add_side <= half_side;
    end
  end

  assign accumulate = (state == HalfMul) || (state == HalfWait) || (state == HalfAdd) ||
      (state == HalfCarry);

  function automatic logic [CorrW-1:0] round_half(input logic [RoundedW-1:0] value);
    if (value[RoundedW-1:CorrW-1] == '0 || value[RoundedW-1:CorrW-1] == '1) begin
      return value[CorrW-1:0];
    end
    return value[RoundedW-1] ? {1'b1, (CorrW - 1)'(0)} : {1'b0, {(CorrW - 1) {1'b1}}};
  endfunction

  for (genvar side = 0; side < 2; side++) begin : g_side
    logic [  SumPartW:0] low_sum;
    logic [RoundedW-1:0] rounded;

    always_ff @(posedge clk) begin
      addend_q[side] <= (mul_done && add_side[side]) ? half_product : '0;
    end

    assign low_sum = {1'b0, sum_low_q[side]} + {1'b0, addend_q[side][SumPartW-1:0]};

    always_ff @(posedge clk) begin
      if ((state == NormShift) || (state == HalfTake)) begin
        sum_low_q[side]   <= SumPartW'(1 << (HalfShift - 1));
        sum_high_q[side]  <= '0;
        sum_carry_q[side] <= 1'b0;
      end else if (accumulate) begin
        sum_low_q[side] <= low_sum[SumPartW-1:0];
        sum_high_q[side]  <= sum_high_q[side] + addend_q[side][HalfSumW-1:SumPartW] +
            SumPartW'(sum_carry_q[side]);
        sum_carry_q[side] <= low_sum[SumPartW];
      end
    end

    assign rounded = {sum_high_q[side], sum_low_q[side][SumPartW-1:HalfShift]};
    assign half_value[side] = round_half(rounded);
  end

  logic [1:0][CorrW-1:0] half_i;
  logic [1:0][CorrW-1:0] half_q;

  always_ff @(posedge clk) begin
    if (state == HalfTake) begin
      if (half_rail) begin
        half_q <= half_value;
      end else begin
        half_i <= half_value;
      end
    end
  end

  // magnitudes at -1, -1/2, 0, +1/2 and +1 sample
  logic [GridIndexW-1:0] mag_index;
  logic [GridPoints-1:0][MagW-1:0] grid;

  assign mag_last = mag_index == GridIndexW'(GridPoints - 1);

  always_ff @(posedge clk) begin
    if (state == HalfTake) begin
      mag_index <= '0;
    end else if ((state == MagWait) && cordic_done) begin
      mag_index <= mag_index + 1'b1;
    end
  end

  always_comb begin
    unique case (mag_index)
      3'd0: begin
        mag_x = corr_i[0];
        mag_y = corr_q[0];
      end
      3'd1: begin
        mag_x = half_i[Before];
        mag_y = half_q[Before];
      end
      3'd2: begin
        mag_x = corr_i[1];
        mag_y = corr_q[1];
      end
      3'd3: begin
        mag_x = half_i[After];
        mag_y = half_q[After];
      end
      default: begin
        mag_x = corr_i[2];
        mag_y = corr_q[2];
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if ((state == MagWait) && cordic_done) begin
      grid[mag_index] <= cordic_mag;
    end
  end

  // centre j and the three magnitudes around it
  logic centre_zero;
  logic centre_up;
  logic signed [1:0] centre;
  logic signed [MagW-1:0] left;
  logic signed [MagW-1:0] middle;
  logic signed [MagW-1:0] right;
  logic signed [MagW-1:0] grid_before;
  logic signed [MagW-1:0] grid_centre;
  logic signed [MagW-1:0] grid_after;

  assign grid_before = grid[1];
  assign grid_centre = grid[2];
  assign grid_after  = grid[3];

  always_ff @(posedge clk) begin
    if (state == VertexCentre) begin
      centre_zero <= (grid_centre >= grid_before) && (grid_centre >= grid_after);
      centre_up   <= grid_after > grid_before;
    end
  end

  always_ff @(posedge clk) begin
    if (state == VertexSelect) begin
      if (centre_zero) begin
        centre <= 2'sd0;
        left   <= grid[1];
        middle <= grid[2];
        right  <= grid[3];
      end else if (centre_up) begin
        centre <= 2'sd1;
        left   <= grid[2];
        middle <= grid[3];
        right  <= grid[4];
      end else begin
        centre <= -2'sd1;
        left   <= grid[0];
        middle <= grid[1];
        right  <= grid[2];
      end
    end
  end

  // p = B(j+1) - B(j-1) and q = 2 (2 B(j) - B(j-1) - B(j+1)), the latter in halves over two
  // cycles with the borrow registered. These registers follow the three magnitudes every cycle
  // and settle in VertexDiff, VertexDenom and VertexCurve. Enabled in one state each, they
  // would let synthesis share one adder between them behind a state-decoded operand select.
  localparam int unsigned CurveW = DenomW - 1;
  localparam int unsigned CurveLowW = CurveW / 2;

  logic signed [DiffW-1:0] p_value;
  logic signed [DiffW-1:0] p_next;
  logic signed [TwiceW-1:0] twice_middle;
  logic signed [TwiceW-1:0] twice_next;
  logic [DiffW-1:0] p_abs;
  logic [DiffW-1:0] p_abs_next;
  logic p_negative;
  logic signed [CurveW-1:0] twice_wide;
  logic signed [CurveW-1:0] right_wide;
  logic [CurveLowW:0] q_low;
  logic [CurveLowW:0] q_low_next;
  logic signed [DenomW-1:0] q_value;
  logic signed [DenomW-1:0] q_next;

  assign p_next = DiffW'(right) - DiffW'(left);
  assign twice_next = (TwiceW'(middle) <<< 1) - TwiceW'(left);
  assign p_abs_next = p_value[DiffW-1] ? -p_value : p_value;
  assign twice_wide = CurveW'(twice_middle);
  assign right_wide = CurveW'(right);
  assign q_low_next = {1'b0, twice_wide[CurveLowW-1:0]} - {1'b0, right_wide[CurveLowW-1:0]};
  assign q_next = {
    twice_wide[CurveW-1:CurveLowW] - right_wide[CurveW-1:CurveLowW] -
        (CurveW - CurveLowW)'(q_low[CurveLowW]),
    q_low[CurveLowW-1:0],
    1'b0
  };

  always_ff @(posedge clk) begin
    p_value <= p_next;
    twice_middle <= twice_next;
    q_low <= q_low_next;
    p_abs <= p_abs_next;
    p_negative <= p_value[DiffW-1];
    q_value <= q_next;
  end

  assign vertex_divide = !q_value[DenomW-1] && (q_value != '0);
  assign vertex_numer  = DividerNumW'(p_abs) << OffsetShift;
  assign vertex_denom  = DividerDenW'(q_next);

  // v = min(|p| 2^15 / q, 2^14) with the sign of p. When q <= 0 it is zero at the centre and
  // the clamp beside it.
  logic [VertexOffsetW-1:0] offset;

  always_ff @(posedge clk) begin
    if (state == VertexDiv) begin
      offset <= (centre != '0) ? VertexOffsetW'(OffsetLimit) : '0;
    end else if ((state == VertexWait) && div_done) begin
      if (div_quotient >= DividerNumW'(OffsetLimit)) begin
        offset <= VertexOffsetW'(OffsetLimit);
      end else begin
        offset <= div_quotient[VertexOffsetW-1:0];
      end
    end
  end

  // u = j 2^15 + v, then f = u + W[|u| >> 9] with the sign of u
  logic signed [FractionW-1:0] vertex;
  logic signed [FractionW-1:0] vertex_next;
  logic [FractionW-1:0] vertex_abs;
  logic vertex_negative;
  logic signed [HalfCoefW-1:0] correction;
  logic [TableIndexW-1:0] table_index;
  logic signed [FractionW-1:0] fraction_next;

  assign vertex_next = (FractionW'(centre) <<< OffsetShift) +
      (p_negative ? -FractionW'(offset) : FractionW'(offset));
  // rows past the table cannot occur, since |u| is at most 3 * 2^14
  function automatic logic [HalfCoefW-1:0] correction_of(input logic [TableIndexW-1:0] row);
    correction_of = '0;
    for (int k = 0; k < enm_fe_tables_pkg::CorrectionSize; k++) begin
      if (row == TableIndexW'(k)) begin
        correction_of = enm_fe_tables_pkg::FractionCorrection[k];
      end
    end
  endfunction

  assign vertex_abs = vertex[FractionW-1] ? -vertex : vertex;
  assign fraction_next = vertex_negative ? vertex - FractionW'(correction) :
      vertex + FractionW'(correction);

  always_ff @(posedge clk) begin
    if (state == VertexOffset) begin
      vertex <= vertex_next;
    end
  end

  always_ff @(posedge clk) begin
    if (state == FracAbs) begin
      table_index <= TableIndexW'(vertex_abs >> enm_fe_tables_pkg::CorrectionShift);
      vertex_negative <= vertex[FractionW-1];
    end
  end

  always_ff @(posedge clk) begin
    if (state == FracTable) begin
      correction <= correction_of(table_index);
    end
  end

  always_ff @(posedge clk) begin
    if (state == FracSum) begin
      fraction <= fraction_next;
    end
  end

endmodule
