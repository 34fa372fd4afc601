module enm_fe_ddc_filter
  import enm_fe_pkg::*;
  import enm_fe_tables_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic run,
    input logic signed [IqW-1:0] push_i,
    input logic signed [IqW-1:0] push_q,
    output logic done,
    output logic signed [IqW-1:0] result_i,
    output logic signed [IqW-1:0] result_q
);

  localparam int unsigned TapW = $clog2(FilterTaps);
  localparam int unsigned ProductW = 2 * IqW;
  localparam int unsigned AccW = ProductW + TapW;
  localparam int unsigned RoundShift = 15;
  localparam int unsigned RoundW = AccW - RoundShift;
  localparam logic signed [AccW-1:0] RoundHalf = AccW'(1) <<< (RoundShift - 1);

  // delay line, entry 0 newest
  logic signed [IqW-1:0] line_i[FilterTaps];
  logic signed [IqW-1:0] line_q[FilterTaps];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k < FilterTaps; k++) begin
        line_i[k] <= '0;
        line_q[k] <= '0;
      end
    end else if (push) begin
      line_i[0] <= push_i;
      line_q[0] <= push_q;
      for (int unsigned k = 1; k < FilterTaps; k++) begin
        line_i[k] <= line_i[k-1];
        line_q[k] <= line_q[k-1];
      end
    end
  end

  // tap sequencer, starts the cycle after the push that asks for a pass
  logic pending;
  logic issue;
  logic [TapW-1:0] tap;
  logic tap_last;

  assign tap_last = tap == TapW'(FilterTaps - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
      issue   <= 1'b0;
      tap     <= '0;
    end else begin
      pending <= push && run;
      if (pending) begin
        issue <= 1'b1;
        tap   <= '0;
      end else if (issue) begin
        tap <= tap + 1'b1;
        if (tap_last) begin
          issue <= 1'b0;
        end
      end
    end
  end

  // tap select, defined for every counter value because 48 is not a power of two
  logic signed [IqW-1:0] select_i;
  logic signed [IqW-1:0] select_q;
  logic signed [IqW-1:0] select_coef;

  always_comb begin
    select_i = '0;
    select_q = '0;
    select_coef = '0;
    for (int unsigned k = 0; k < FilterTaps; k++) begin
      if (tap == TapW'(k)) begin
        select_i = line_i[k];
        select_q = line_q[k];
        select_coef = FilterCoef[k];
      end
    end
  end

  // multiplier inputs
  logic signed [IqW-1:0] operand_i;
  logic signed [IqW-1:0] operand_q;
  logic signed [IqW-1:0] coef;
  logic operand_valid;
  logic operand_last;

  always_ff @(posedge clk) begin
    operand_i <= select_i;
    operand_q <= select_q;
    coef    <= select_coef;
  end

  // products in two stages, the coefficient split into a signed high and an unsigned low byte
  localparam int unsigned ByteW = 8;
  localparam int unsigned PartW = IqW + ByteW + 1;

  logic signed [PartW-1:0] part_hi_i;
  logic signed [PartW-1:0] part_lo_i;
  logic signed [PartW-1:0] part_hi_q;
  logic signed [PartW-1:0] part_lo_q;
  logic part_valid;
  logic part_last;

  always_ff @(posedge clk) begin
    part_hi_i <= operand_i * $signed(coef[IqW-1:ByteW]);
    part_lo_i <= operand_i * $signed({1'b0, coef[ByteW-1:0]});
    part_hi_q <= operand_q * $signed(coef[IqW-1:ByteW]);
    part_lo_q <= operand_q * $signed({1'b0, coef[ByteW-1:0]});
  end

  logic signed [ProductW-1:0] product_i;
  logic signed [ProductW-1:0] product_q;
  logic product_valid;
  logic product_last;

  always_ff @(posedge clk) begin
    product_i <= (ProductW'(part_hi_i) <<< ByteW) + ProductW'(part_lo_i);
    product_q <= (ProductW'(part_hi_q) <<< ByteW) + ProductW'(part_lo_q);
  end

  // accumulators, cleared as the result is taken so that no select sits before the adder
  logic signed [AccW-1:0] acc_i;
  logic signed [AccW-1:0] acc_q;
  logic acc_done;

  always_ff @(posedge clk) begin
    if (!rst_n || acc_done) begin
      acc_i <= '0;
      acc_q <= '0;
    end else if (product_valid) begin
      acc_i <= acc_i + AccW'(product_i);
      acc_q <= acc_q + AccW'(product_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      operand_valid <= 1'b0;
      operand_last  <= 1'b0;
      part_valid    <= 1'b0;
      part_last     <= 1'b0;
      product_valid <= 1'b0;
      product_last  <= 1'b0;
      acc_done      <= 1'b0;
      done          <= 1'b0;
    end else begin
      operand_valid <= issue;
      operand_last  <= issue && tap_last;
      part_valid    <= operand_valid;
      part_last     <= operand_last;
      product_valid <= part_valid;
      product_last  <= part_last;
      acc_done      <= product_valid && product_last;
      done          <= acc_done;
    end
  end

  // round and saturate, the range test on the top bits keeps one adder in the stage
  function automatic logic signed [IqW-1:0] round_sat(input logic signed [AccW-1:0] acc);
    logic signed [RoundW-1:0] rounded;
    logic [RoundW-IqW:0] top;
    rounded = RoundW'((acc + RoundHalf) >>> RoundShift);
    top = rounded[RoundW-1:IqW-1];
    if (top == '0 || top == '1) begin
      return rounded[IqW-1:0];
    end
    return rounded[RoundW-1] ? {1'b1, {(IqW - 1) {1'b0}}} : {1'b0, {(IqW - 1) {1'b1}}};
  endfunction

  always_ff @(posedge clk) begin
    if (acc_done) begin
      result_i <= round_sat(acc_i);
      result_q <= round_sat(acc_q);
    end
  end

endmodule
