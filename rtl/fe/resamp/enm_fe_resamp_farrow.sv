module enm_fe_resamp_farrow
  import enm_fe_pkg::*;
#(
    parameter int unsigned MacBudget = 52,
    parameter int unsigned Lanes = ((enm_fe_tables_pkg::FarrowOrder + 1) *
        enm_fe_tables_pkg::FarrowTaps <= MacBudget) ? 1 : 2
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic start,
    input logic [FracW-1:0] mu,
    input logic [enm_fe_tables_pkg::FarrowTaps-1:0][SampleW-1:0] window,
    output logic running,
    output logic done,
    output logic [SampleW-1:0] result
);

  localparam int unsigned Taps = enm_fe_tables_pkg::FarrowTaps;
  localparam int unsigned Order = enm_fe_tables_pkg::FarrowOrder;
  localparam int unsigned Rails = 2;
  localparam int unsigned CoefW = 16;
  localparam int unsigned ProductW = IqW + CoefW;
  localparam int unsigned Group = Taps / Lanes;
  localparam int unsigned GroupW = (Group > 1) ? $clog2(Group) : 1;
  localparam int unsigned OrderW = $clog2(Order + 1);
  localparam int unsigned SumShift = 10;
  localparam int unsigned AccW = ProductW + $clog2(Taps) + 1;
  localparam int unsigned WW = AccW - SumShift;
  localparam int unsigned YW = WW + $clog2(Order + 1) + 1;
  localparam int unsigned LowW = 16;
  localparam int unsigned HighW = YW - LowW;
  localparam int unsigned OutShift = 4;

  typedef enum logic [3:0] {
    HornerIdle  = 4'd0,
    HornerSum   = 4'd1,
    HornerHigh  = 4'd2,
    HornerMul   = 4'd3,
    HornerPart  = 4'd4,
    HornerRound = 4'd5,
    HornerAdd   = 4'd6,
    HornerWait  = 4'd7,
    HornerOut   = 4'd8,
    HornerSat   = 4'd9
  } horner_state_e;

  // horner keeps pace with the tap sums only when a sum takes 7 cycles or more
  if (Taps % Lanes != 0 || Group < 7 || Order < 1) begin : g_shape_check
    $error("farrow shape %0d taps, order %0d, %0d lanes is not supported", Taps, Order, Lanes);
  end
  if ((Order + 1) * Group > MacBudget) begin : g_budget_check
    $error("farrow needs %0d cycles per sample", (Order + 1) * Group);
  end
  if (HighW > 16) begin : g_width_check
    $error("horner value of %0d bits needs a wider split", YW);
  end

  localparam logic signed [YW-1:0] OutMax = YW'(2 ** (IqW - 1) - 1);
  localparam logic signed [YW-1:0] OutMin = -YW'(2 ** (IqW - 1));

  function automatic logic signed [IqW-1:0] saturate(input logic signed [YW-1:0] value);
    if (value > OutMax) begin
      return OutMax[IqW-1:0];
    end else if (value < OutMin) begin
      return OutMin[IqW-1:0];
    end
    return value[IqW-1:0];
  endfunction

  // tap issue
  logic issue;
  logic [OrderW-1:0] issue_m;
  logic [GroupW-1:0] issue_k;
  logic [FracW-1:0] issue_mu;

  assign issue = start || running;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      running <= 1'b0;
      issue_m <= OrderW'(Order);
      issue_k <= '0;
    end else if (issue) begin
      if (issue_k == GroupW'(Group - 1)) begin
        issue_k <= '0;
        if (issue_m == '0) begin
          running <= 1'b0;
          issue_m <= OrderW'(Order);
        end else begin
          running <= 1'b1;
          issue_m <= issue_m - 1'b1;
        end
      end else begin
        running <= 1'b1;
        issue_k <= issue_k + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      issue_mu <= mu;
    end
  end

  // tags along the multiply-accumulate pipeline, from the operand registers on
  logic op_valid_q;
  logic op_first_q;
  logic op_last_q;
  logic [2:0] tag_valid;
  logic [1:0] tag_first;
  logic [2:0] tag_last;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      op_valid_q <= 1'b0;
      tag_valid  <= '0;
    end else begin
      op_valid_q <= issue;
      tag_valid  <= {tag_valid[1:0], op_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    op_first_q <= issue_k == '0;
    op_last_q  <= issue_k == GroupW'(Group - 1);
    tag_first  <= {tag_first[0], op_first_q};
    tag_last   <= {tag_last[1:0], op_last_q};
  end

  // coefficients and window of each lane, padded to the index range
  typedef logic [2**OrderW-1:0][2**GroupW-1:0][CoefW-1:0] coef_table_t;

  function automatic coef_table_t lane_table(input int unsigned lane);
    coef_table_t table_out;
    for (int unsigned m = 0; m < 2 ** OrderW; m++) begin
      for (int unsigned k = 0; k < 2 ** GroupW; k++) begin
        table_out[m][k] = '0;
        if (m <= Order && k < Group) begin
          table_out[m][k] = enm_fe_tables_pkg::FarrowCoef[m][lane*Group+k];
        end
      end
    end
    return table_out;
  endfunction

  logic signed [CoefW-1:0] coef_q[Lanes];
  logic [Lanes-1:0][2**GroupW-1:0][SampleW-1:0] lane_window;

  for (genvar l = 0; l < Lanes; l++) begin : g_lane_tables
    localparam coef_table_t LaneCoef = lane_table(l);

    assign lane_window[l] = (2 ** GroupW * SampleW)'(window[l*Group+:Group]);

    always_ff @(posedge clk) begin
      if (issue) begin
        coef_q[l] <= $signed(LaneCoef[issue_m][issue_k]);
      end
    end
  end

  // tap sums w_m, one rail per half of the sample
  logic w_valid;
  logic w_set;
  logic w_take;
  logic signed [WW-1:0] w_q[Rails];

  assign w_set = tag_valid[2] && tag_last[2];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      w_valid <= 1'b0;
    end else if (w_set) begin
      w_valid <= 1'b1;
    end else if (w_take) begin
      w_valid <= 1'b0;
    end
  end

  // Products from 8 x 8 quarters, each operand split into a signed high and an unsigned low
  // byte, and joined a stage later with the outer quarters side by side and the inner two
  // added to them.
  // The accumulators keep a low and a high part with the carry between them registered, and
  // the tap sum adds the last carry in as it is taken.
  localparam int unsigned ByteW = 8;
  localparam int unsigned QuarterW = 2 * ByteW + 1;
  localparam int unsigned AccLowW = AccW / 2 + 1;
  localparam int unsigned AccHighW = AccW - AccLowW;

  for (genvar r = 0; r < Rails; r++) begin : g_mac
    logic signed [IqW-1:0] x_q[Lanes];
    logic signed [2*ByteW-1:0] part_hh_q[Lanes];
    logic signed [QuarterW-1:0] part_hl_q[Lanes];
    logic signed [QuarterW-1:0] part_lh_q[Lanes];
    logic [2*ByteW-1:0] part_ll_q[Lanes];
    logic signed [ProductW-1:0] product_q[Lanes];
    logic [AccLowW-1:0] acc_low_q[Lanes];
    logic [AccHighW-1:0] acc_high_q[Lanes];
    logic carry_q[Lanes];
    logic signed [AccW-1:0] acc_total[Lanes];
    logic signed [AccW-1:0] lane_sum;

    for (genvar l = 0; l < Lanes; l++) begin : g_lane
      localparam logic [AccLowW-1:0] RoundLow = (l == 0) ? AccLowW'(2 ** (SumShift - 1)) : '0;

      logic [AccW-1:0] product_wide;
      logic [AccLowW-1:0] base_low;
      logic [AccHighW-1:0] base_high;
      logic carry_in;
      logic [AccLowW:0] sum_low;

      always_ff @(posedge clk) begin
        if (issue) begin
          x_q[l] <= lane_window[l][issue_k][r*IqW+:IqW];
        end
        part_hh_q[l] <= (2 * ByteW)'($signed(
            coef_q[l][CoefW-1:ByteW]
        ) * $signed(
            x_q[l][IqW-1:ByteW]
        ));
        part_hl_q[l] <= QuarterW'($signed(
            coef_q[l][CoefW-1:ByteW]
        ) * $signed(
            {1'b0, x_q[l][ByteW-1:0]}
        ));
        part_lh_q[l] <= QuarterW'($signed(
            {1'b0, coef_q[l][ByteW-1:0]}
        ) * $signed(
            x_q[l][IqW-1:ByteW]
        ));
        part_ll_q[l] <= coef_q[l][ByteW-1:0] * x_q[l][ByteW-1:0];
        product_q[l] <= $signed(
            {part_hh_q[l], part_ll_q[l]}
        ) + (ProductW'(part_hl_q[l]) <<< ByteW) + (ProductW'(part_lh_q[l]) <<< ByteW);
      end

      assign product_wide = AccW'(product_q[l]);
      assign base_low = tag_first[1] ? RoundLow : acc_low_q[l];
      assign base_high = tag_first[1] ? '0 : acc_high_q[l];
      assign carry_in = !tag_first[1] && carry_q[l];
      assign sum_low = {1'b0, base_low} + {1'b0, product_wide[AccLowW-1:0]};

      always_ff @(posedge clk) begin
        acc_low_q[l]  <= sum_low[AccLowW-1:0];
        acc_high_q[l] <= base_high + product_wide[AccW-1:AccLowW] + AccHighW'(carry_in);
        carry_q[l]    <= sum_low[AccLowW];
      end

      assign acc_total[l] = {acc_high_q[l] + AccHighW'(carry_q[l]), acc_low_q[l]};
    end

    if (Lanes == 1) begin : g_one_lane
      assign lane_sum = acc_total[0];
    end else begin : g_two_lanes
      assign lane_sum = acc_total[0] + acc_total[1];
    end

    always_ff @(posedge clk) begin
      if (w_set) begin
        w_q[r] <= WW'(lane_sum >>> SumShift);
      end
    end
  end

  // horner in the fraction
  horner_state_e horner_state;
  logic [OrderW-1:0] horner_m;
  logic horner_last_q;
  logic [FracW-1:0] horner_mu;

  assign w_take = w_valid && ((horner_state == HornerIdle) || (horner_state == HornerWait));

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      horner_state <= HornerIdle;
      done <= 1'b0;
    end else begin
      done <= horner_state == HornerSat;
      unique case (horner_state)
        HornerIdle: begin
          if (w_valid) begin
            horner_state <= HornerSum;
          end
        end
        HornerSum:   horner_state <= HornerHigh;
        HornerHigh:  horner_state <= horner_last_q ? HornerOut : HornerMul;
        HornerMul:   horner_state <= HornerPart;
        HornerPart:  horner_state <= HornerRound;
        HornerRound: horner_state <= HornerAdd;
        HornerAdd:   horner_state <= HornerWait;
        HornerWait: begin
          if (w_valid) begin
            horner_state <= HornerSum;
          end
        end
        HornerOut:   horner_state <= HornerSat;
        HornerSat:   horner_state <= HornerIdle;
        default:     horner_state <= HornerIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (horner_state == HornerIdle) begin
      horner_m      <= OrderW'(Order - 1);
      horner_last_q <= 1'b0;
      horner_mu     <= issue_mu;
    end else if ((horner_state == HornerWait) && w_valid) begin
      if (horner_m == '0) begin
        horner_last_q <= 1'b1;
      end else begin
        horner_m <= horner_m - 1'b1;
      end
    end
  end

  // y * mu from 8 x 8 quarters of the unsigned low and the signed high part of y, with
  // (y * mu + 2^15) >>> 16 = high + (low[31:16] + low[15]). The last step also adds the
  // output rounding 2^3, which only the final y carries.
  localparam int unsigned RoundW = LowW + 2;
  localparam logic [RoundW-1:0] OutRound = RoundW'(2 ** (OutShift - 1));

  logic last_product;

  assign last_product = horner_m == '0;

  for (genvar r = 0; r < Rails; r++) begin : g_horner
    logic signed [YW-1:0] taken_q;
    logic [LowW:0] y_low_q;
    logic [HighW-1:0] y_high_q;
    logic signed [YW-1:0] y;
    logic [2*ByteW-1:0] low_hh_q;
    logic [2*ByteW-1:0] low_hl_q;
    logic [2*ByteW-1:0] low_lh_q;
    logic [2*ByteW-1:0] low_ll_q;
    logic signed [2*ByteW-1:0] high_hh_q;
    logic signed [2*ByteW-1:0] high_hl_q;
    logic [2*ByteW-1:0] high_lh_q;
    logic [2*ByteW-1:0] high_ll_q;
    logic [2*LowW-1:0] low_q;
    logic signed [YW-1:0] high_q;
    logic [RoundW-1:0] round_low_q;
    logic [HighW-1:0] round_high_q;
    logic signed [YW-1:0] carry_q;
    logic signed [YW-1:0] rounded_q;

    always_ff @(posedge clk) begin
      if (w_take) begin
        taken_q <= YW'(w_q[r]);
      end
    end

    // the carry is zero until the first product, so the sum needs no select
    always_ff @(posedge clk) begin
      if (!rst_n || flush || (horner_state == HornerOut)) begin
        carry_q <= '0;
      end else if (horner_state == HornerAdd) begin
        carry_q <= {round_high_q + HighW'(round_low_q[RoundW-1:LowW]), round_low_q[LowW-1:0]};
      end
    end

    // y = w + carry in two halves, the high half a cycle after the low one
    always_ff @(posedge clk) begin
      y_low_q  <= (LowW + 1)'(taken_q[LowW-1:0]) + (LowW + 1)'(carry_q[LowW-1:0]);
      y_high_q <= taken_q[YW-1:LowW] + carry_q[YW-1:LowW] + HighW'(y_low_q[LowW]);
    end

    assign y = {y_high_q, y_low_q[LowW-1:0]};

    always_ff @(posedge clk) begin
      if (horner_state == HornerMul) begin
        low_hh_q <= y[LowW-1:ByteW] * horner_mu[FracW-1:ByteW];
        low_hl_q <= y[LowW-1:ByteW] * horner_mu[ByteW-1:0];
        low_lh_q <= y[ByteW-1:0] * horner_mu[FracW-1:ByteW];
        low_ll_q <= y[ByteW-1:0] * horner_mu[ByteW-1:0];
        high_hh_q <= (2 * ByteW)'($signed(
            y[YW-1:LowW+ByteW]
        ) * $signed(
            {1'b0, horner_mu[FracW-1:ByteW]}
        ));
        high_hl_q <= (2 * ByteW)'($signed(
            y[YW-1:LowW+ByteW]
        ) * $signed(
            {1'b0, horner_mu[ByteW-1:0]}
        ));
        high_lh_q <= y[LowW+ByteW-1:LowW] * horner_mu[FracW-1:ByteW];
        high_ll_q <= y[LowW+ByteW-1:LowW] * horner_mu[ByteW-1:0];
      end
      if (horner_state == HornerPart) begin
        low_q <= {low_hh_q, low_ll_q} + ((2 * LowW)'(low_hl_q) << ByteW) +
            ((2 * LowW)'(low_lh_q) << ByteW);
        high_q <= YW'($signed(
            {high_hh_q, high_ll_q}
        )) + (YW'(high_hl_q) <<< ByteW) + (YW'(high_lh_q) << ByteW);
      end
      if (horner_state == HornerRound) begin
        round_low_q <= RoundW'(high_q[LowW-1:0]) + RoundW'(low_q[2*LowW-1:LowW]) +
            RoundW'(low_q[LowW-1]) + (last_product ? OutRound : '0);
        round_high_q <= HighW'(high_q[YW-1:LowW]);
      end
    end

    // rounded at the last step, saturated a cycle after the shift
    always_ff @(posedge clk) begin
      if (horner_state == HornerOut) begin
        rounded_q <= y >>> OutShift;
      end
      if (horner_state == HornerSat) begin
        result[r*IqW+:IqW] <= saturate(rounded_q);
      end
    end
  end

endmodule
