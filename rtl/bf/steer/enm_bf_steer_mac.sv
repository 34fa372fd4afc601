module enm_bf_steer_mac
  import enm_bf_pkg::*;
  import enm_bf_farrow_pkg::*;
#(
    parameter int unsigned RoundW = 3
) (
    input logic clk,
    input logic rst_n,
    input logic issue,
    input logic [RoundW-1:0] round,
    input logic [TapIndexW-1:0] tap_index,
    input logic [PairW-1:0] pair,
    input logic [DelayFracW-1:0] frac,
    input logic signed [WeightW-1:0] weight,
    output logic word_we,
    output logic [TapAddrW-1:0] word_addr,
    output logic [TapWordW-1:0] word_data
);

  localparam int unsigned OperandW = WeightW;
  localparam int unsigned MulW = CoefW + OperandW;
  localparam int unsigned SumW = MulW + 1;
  localparam int unsigned HalfW = OperandW / 2;
  localparam int unsigned PartW = CoefW + HalfW + 1;
  localparam int unsigned ScaledW = SumW - CoefFrac;
  localparam logic [RoundW-1:0] WeightRound = RoundW'(FarrowOrder);
  localparam logic [RoundW-1:0] TopPower = RoundW'(FarrowOrder - 1);

  // the loop holds one value per tap: multiplier input, two product stages, sum, then the delay
  localparam int unsigned LoopDepth = Taps - 4;

  localparam logic signed [SumW-1:0] WeightOffset = SumW'(2 ** (CoefFrac - 1));
  localparam logic signed [SumW-1:0] HornerHalf = SumW'(2 ** (DelayFracW - 1));
  localparam logic signed [ScaledW-1:0] TapMax = ScaledW'(2 ** (TapW - 1) - 1);
  localparam logic signed [ScaledW-1:0] TapMin = -ScaledW'(2 ** (TapW - 1));

  if (RoundW != $clog2(FarrowOrder + 1)) begin : g_round_check
    $error("round counter of %0d bits for order %0d", RoundW, FarrowOrder);
  end

  function automatic logic signed [TapW-1:0] saturate(input logic signed [ScaledW-1:0] value);
    if (value > TapMax) begin
      return TapMax[TapW-1:0];
    end else if (value < TapMin) begin
      return TapMin[TapW-1:0];
    end
    return value[TapW-1:0];
  endfunction

  // issue
  logic weight_round;
  logic [RoundW-1:0] power;
  logic signed [CoefW-1:0] top_coef;
  logic signed [CoefW-1:0] add_coef;
  logic signed [CoefW-1:0] loop_out;

  assign weight_round = round == WeightRound;
  assign power = weight_round ? '0 : TopPower - round;
  assign top_coef = CoefW'(Coef[tap_index][FarrowOrder]);

  // power never passes the order, so the select is written out to keep every read inside the table
  always_comb begin
    add_coef = '0;
    for (int p = 0; p <= FarrowOrder; p++) begin
      if (power == RoundW'(p)) begin
        add_coef = CoefW'(Coef[tap_index][p]);
      end
    end
  end

  // multiplier inputs
  logic signed [CoefW-1:0] mul_a;
  logic signed [OperandW-1:0] mul_b;
  logic signed [SumW-1:0] offset_1;

  always_ff @(posedge clk) begin
    mul_a <= (round == '0) ? top_coef : loop_out;
    mul_b <= weight_round ? weight : OperandW'({1'b0, frac});

    // the rounding half is the only bit below the coefficient, so it is concatenated
    offset_1 <= weight_round ? WeightOffset :
        {{(SumW - CoefW - DelayFracW) {add_coef[CoefW-1]}}, add_coef, HornerHalf[DelayFracW-1:0]};
  end

  // partial products of the low and high halves of the second operand
  logic signed [PartW-1:0] part_low;
  logic signed [PartW-1:0] part_high;
  logic signed [ SumW-1:0] offset_2;

  always_ff @(posedge clk) begin
    part_low  <= mul_a * $signed({1'b0, mul_b[HalfW-1:0]});
    part_high <= mul_a * $signed(mul_b[OperandW-1:HalfW]);
    offset_2  <= offset_1;
  end

  // multiplier output
  logic signed [MulW-1:0] product;
  logic signed [SumW-1:0] offset_3;

  always_ff @(posedge clk) begin
    product  <= (MulW'(part_high) <<< HalfW) + MulW'(part_low);
    offset_3 <= offset_2;
  end

  // round and saturate
  logic signed [SumW-1:0] sum;
  logic signed [CoefW-1:0] horner_q;
  logic signed [TapW-1:0] tap_q;

  // bits below the horner result only carry the rounding
  logic unused_sum;

  assign sum = SumW'(product) + offset_3;
  assign unused_sum = ^sum[DelayFracW-1:0];

  always_ff @(posedge clk) begin
    horner_q <= sum[DelayFracW+:CoefW];
    tap_q <= saturate(sum[SumW-1:CoefFrac]);
  end

  // horner loop
  logic signed [CoefW-1:0] loop_q[LoopDepth];

  always_ff @(posedge clk) begin
    loop_q[0] <= horner_q;
    for (int stage = 1; stage < LoopDepth; stage++) begin
      loop_q[stage] <= loop_q[stage-1];
    end
  end

  assign loop_out = loop_q[LoopDepth-1];

  // control alongside the data
  logic valid_1;
  logic valid_2;
  logic valid_3;
  logic valid_4;
  logic weight_1;
  logic weight_2;
  logic weight_3;
  logic weight_4;
  logic [TapIndexW-1:0] tap_1;
  logic [TapIndexW-1:0] tap_2;
  logic [TapIndexW-1:0] tap_3;
  logic [TapIndexW-1:0] tap_4;
  logic [PairW-1:0] pair_1;
  logic [PairW-1:0] pair_2;
  logic [PairW-1:0] pair_3;
  logic [PairW-1:0] pair_4;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_1 <= 1'b0;
      valid_2 <= 1'b0;
      valid_3 <= 1'b0;
      valid_4 <= 1'b0;
    end else begin
      valid_1 <= issue;
      valid_2 <= valid_1;
      valid_3 <= valid_2;
      valid_4 <= valid_3;
    end
  end

  always_ff @(posedge clk) begin
    weight_1 <= weight_round;
    weight_2 <= weight_1;
    weight_3 <= weight_2;
    weight_4 <= weight_3;
    tap_1 <= tap_index;
    tap_2 <= tap_1;
    tap_3 <= tap_2;
    tap_4 <= tap_3;
    pair_1 <= pair;
    pair_2 <= pair_1;
    pair_3 <= pair_2;
    pair_4 <= pair_3;
  end

  // tap words
  logic tap_out;
  logic [Lanes-2:0][TapW-1:0] lanes_q;

  assign tap_out = valid_4 && weight_4;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes - 1; lane++) begin
      if (tap_out && tap_4[LaneW-1:0] == LaneW'(lane)) begin
        lanes_q[lane] <= tap_q;
      end
    end
  end

  assign word_we   = tap_out && tap_4[LaneW-1:0] == LaneW'(Lanes - 1);
  assign word_addr = {pair_4, tap_4[TapIndexW-1:LaneW]};
  assign word_data = {tap_q, lanes_q};

endmodule
