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

  // Products in two stages from 8 x 8 quarters, each operand split into a signed high and an
  // unsigned low byte. The outer quarters sit side by side and the inner two are added to them.
  localparam int unsigned ByteW = 8;
  localparam int unsigned QuarterW = 2 * ByteW + 1;

  typedef struct packed {
    logic signed [2*ByteW-1:0] hh;
    logic signed [QuarterW-1:0] hl;
    logic signed [QuarterW-1:0] lh;
    logic [2*ByteW-1:0] ll;
  } quarters_t;

  function automatic quarters_t quarters(input logic signed [IqW-1:0] a,
                                         input logic signed [IqW-1:0] b);
    quarters_t q;
    q.hh = (2 * ByteW)'($signed(a[IqW-1:ByteW]) * $signed(b[IqW-1:ByteW]));
    q.hl = QuarterW'($signed(a[IqW-1:ByteW]) * $signed({1'b0, b[ByteW-1:0]}));
    q.lh = QuarterW'($signed({1'b0, a[ByteW-1:0]}) * $signed(b[IqW-1:ByteW]));
    q.ll = a[ByteW-1:0] * b[ByteW-1:0];
    return q;
  endfunction

  function automatic logic signed [ProductW-1:0] join_quarters(input quarters_t q);
    return $signed({q.hh, q.ll}) + (ProductW'(q.hl) <<< ByteW) + (ProductW'(q.lh) <<< ByteW);
  endfunction

  quarters_t part_i;
  quarters_t part_q;
  logic part_valid;
  logic part_last;

  always_ff @(posedge clk) begin
    part_i <= quarters(operand_i, coef);
    part_q <= quarters(operand_q, coef);
  end

  logic signed [ProductW-1:0] product_i;
  logic signed [ProductW-1:0] product_q;
  logic product_valid;
  logic product_last;

  always_ff @(posedge clk) begin
    product_i <= join_quarters(part_i);
    product_q <= join_quarters(part_q);
  end

  // Accumulators, cleared to the rounding half as the result is taken, so that no select sits
  // before the adder and no adder before the output. Each keeps a low and a high half with
  // the carry between them registered, so the sum settles a cycle after the last product.
  localparam int unsigned AccLowW = AccW / 2;
  localparam int unsigned AccHighW = AccW - AccLowW;

  logic signed [AccW-1:0] acc_i;
  logic signed [AccW-1:0] acc_q;
  logic [AccW-1:0] add_i;
  logic [AccW-1:0] add_q;
  logic [AccLowW:0] sum_i_low;
  logic [AccLowW:0] sum_q_low;
  logic [AccLowW-1:0] acc_i_low;
  logic [AccLowW-1:0] acc_q_low;
  logic [AccHighW-1:0] acc_i_high;
  logic [AccHighW-1:0] acc_q_high;
  logic carry_i;
  logic carry_q;
  logic acc_settle;
  logic acc_done;

  assign add_i = product_valid ? AccW'(product_i) : '0;
  assign add_q = product_valid ? AccW'(product_q) : '0;
  assign sum_i_low = {1'b0, acc_i_low} + {1'b0, add_i[AccLowW-1:0]};
  assign sum_q_low = {1'b0, acc_q_low} + {1'b0, add_q[AccLowW-1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n || acc_done) begin
      acc_i_low  <= AccLowW'(RoundHalf);
      acc_q_low  <= AccLowW'(RoundHalf);
      acc_i_high <= '0;
      acc_q_high <= '0;
      carry_i    <= 1'b0;
      carry_q    <= 1'b0;
    end else begin
      acc_i_low  <= sum_i_low[AccLowW-1:0];
      acc_q_low  <= sum_q_low[AccLowW-1:0];
      acc_i_high <= acc_i_high + add_i[AccW-1:AccLowW] + AccHighW'(carry_i);
      acc_q_high <= acc_q_high + add_q[AccW-1:AccLowW] + AccHighW'(carry_q);
      carry_i    <= sum_i_low[AccLowW];
      carry_q    <= sum_q_low[AccLowW];
    end
  end

  assign acc_i = {acc_i_high, acc_i_low};
  assign acc_q = {acc_q_high, acc_q_low};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      operand_valid <= 1'b0;
      operand_last  <= 1'b0;
      part_valid    <= 1'b0;
      part_last     <= 1'b0;
      product_valid <= 1'b0;
      product_last  <= 1'b0;
      acc_settle    <= 1'b0;
      acc_done      <= 1'b0;
      done          <= 1'b0;
    end else begin
      operand_valid <= issue;
      operand_last  <= issue && tap_last;
      part_valid    <= operand_valid;
      part_last     <= operand_last;
      product_valid <= part_valid;
      product_last  <= part_last;
      acc_settle    <= product_valid && product_last;
      acc_done      <= acc_settle;
      done          <= acc_done;
    end
  end

  // round and saturate, the rounding half already in the sum and the range tested on the top bits
  function automatic logic signed [IqW-1:0] round_sat(input logic signed [AccW-1:0] acc);
    logic signed [RoundW-1:0] rounded;
    logic [RoundW-IqW:0] top;
    rounded = RoundW'(acc >>> RoundShift);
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
