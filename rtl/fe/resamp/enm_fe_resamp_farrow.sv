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
    HornerMul   = 4'd2,
    HornerPart  = 4'd3,
    HornerRound = 4'd4,
    HornerAdd   = 4'd5,
    HornerWait  = 4'd6,
    HornerOut   = 4'd7,
    HornerSat   = 4'd8
  } horner_state_e;

  // horner keeps pace with the tap sums only when a sum takes 6 cycles or more
  if (Taps % Lanes != 0 || Group < 6 || Order < 1) begin : g_shape_check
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

  // tags along the multiply-accumulate pipeline
  logic [2:0] tag_valid;
  logic [1:0] tag_first;
  logic [2:0] tag_last;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      tag_valid <= '0;
    end else begin
      tag_valid <= {tag_valid[1:0], issue};
    end
  end

  always_ff @(posedge clk) begin
    tag_first <= {tag_first[0], issue_k == '0};
    tag_last  <= {tag_last[1:0], issue_k == GroupW'(Group - 1)};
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

  for (genvar r = 0; r < Rails; r++) begin : g_mac
    logic signed [IqW-1:0] x_q[Lanes];
    logic signed [ProductW-1:0] product_q[Lanes];
    logic signed [AccW-1:0] acc_q[Lanes];
    logic signed [AccW-1:0] lane_sum;

    for (genvar l = 0; l < Lanes; l++) begin : g_lane
      always_ff @(posedge clk) begin
        if (issue) begin
          x_q[l] <= lane_window[l][issue_k][r*IqW+:IqW];
        end
        product_q[l] <= x_q[l] * coef_q[l];
        if (tag_first[1]) begin
          acc_q[l] <= AccW'(product_q[l]) + ((l == 0) ? AccW'(2 ** (SumShift - 1)) : '0);
        end else begin
          acc_q[l] <= acc_q[l] + AccW'(product_q[l]);
        end
      end
    end

    if (Lanes == 1) begin : g_one_lane
      assign lane_sum = acc_q[0];
    end else begin : g_two_lanes
      assign lane_sum = acc_q[0] + acc_q[1];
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
        HornerSum:  horner_state <= horner_last_q ? HornerOut : HornerMul;
        HornerMul:  horner_state <= HornerPart;
        HornerPart: horner_state <= HornerRound;
        HornerRound: horner_state <= HornerAdd;
        HornerAdd:  horner_state <= HornerWait;
        HornerWait: begin
          if (w_valid) begin
            horner_state <= HornerSum;
          end
        end
        HornerOut:  horner_state <= HornerSat;
        HornerSat:  horner_state <= HornerIdle;
        default:    horner_state <= HornerIdle;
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

  // y * mu in four 16 x 8 parts, (y * mu + 2^15) >>> 16 = high + (low[31:16] + low[15])
  localparam int unsigned ByteW = 8;
  localparam int unsigned HighPartW = HighW + ByteW + 1;
  localparam int unsigned LowPartW = LowW + ByteW;

  for (genvar r = 0; r < Rails; r++) begin : g_horner
    logic signed [YW-1:0] taken_q;
    logic signed [YW-1:0] y_q;
    logic [LowPartW-1:0] low_lo_q;
    logic [LowPartW-1:0] low_hi_q;
    logic signed [HighPartW-1:0] high_lo_q;
    logic signed [HighPartW-1:0] high_hi_q;
    logic [2*LowW-1:0] low_q;
    logic signed [YW:0] high_q;
    logic [LowW:0] low_round_q;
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
        carry_q <= YW'(high_q + (YW + 1)'($signed({1'b0, low_round_q})));
      end
    end

    always_ff @(posedge clk) begin
      y_q <= taken_q + carry_q;
    end

    always_ff @(posedge clk) begin
      if (horner_state == HornerMul) begin
        low_lo_q  <= y_q[LowW-1:0] * horner_mu[ByteW-1:0];
        low_hi_q  <= y_q[LowW-1:0] * horner_mu[FracW-1:ByteW];
        high_lo_q <= $signed(y_q[YW-1:LowW]) * $signed({1'b0, horner_mu[ByteW-1:0]});
        high_hi_q <= $signed(y_q[YW-1:LowW]) * $signed({1'b0, horner_mu[FracW-1:ByteW]});
      end
      if (horner_state == HornerPart) begin
        low_q  <= ((2 * LowW)'(low_hi_q) << ByteW) + (2 * LowW)'(low_lo_q);
        high_q <= ((YW + 1)'(high_hi_q) <<< ByteW) + (YW + 1)'(high_lo_q);
      end
      if (horner_state == HornerRound) begin
        low_round_q <= (LowW + 1)'(low_q[2*LowW-1:LowW]) + (LowW + 1)'(low_q[LowW-1]);
      end
    end

    // round, then saturate a cycle later
    always_ff @(posedge clk) begin
      if (horner_state == HornerOut) begin
        rounded_q <= (y_q + YW'(2 ** (OutShift - 1))) >>> OutShift;
      end
      if (horner_state == HornerSat) begin
        result[r*IqW+:IqW] <= saturate(rounded_q);
      end
    end
  end

endmodule
