// serial restoring divider in radix 4, two quotient bits every two cycles, and a zero
// divisor gives all ones
module enm_fe_divider
  import enm_fe_pkg::*;
#(
    parameter int unsigned NumW = DividerNumW,
    parameter int unsigned DenW = DividerDenW
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic [NumW-1:0] numer,
    input logic [DenW-1:0] denom,
    output logic busy,
    output logic done,
    output logic [NumW-1:0] quotient
);

  localparam int unsigned BitW = $clog2(NumW + 1);
  localparam int unsigned TrialW = DenW + 2;
  localparam int unsigned LowW = TrialW / 2;
  localparam int unsigned HighW = TrialW - LowW;

  if (NumW % 2 != 0) begin : g_shape_check
    $error("divider needs an even numerator width, not %0d", NumW);
  end

  logic [NumW-1:0] numer_q;
  logic [DenW-1:0] denom_q;
  logic [DenW-1:0] rem_q;
  logic [BitW-1:0] left_q;
  logic run_q;
  logic second_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_q    <= 1'b0;
      left_q   <= '0;
      second_q <= 1'b0;
      done     <= 1'b0;
    end else begin
      done <= run_q && (left_q == BitW'(1));
      if (start) begin
        run_q    <= 1'b1;
        left_q   <= BitW'(NumW);
        second_q <= 1'b0;
      end else if (run_q) begin
        left_q   <= left_q - 1'b1;
        second_q <= !second_q;
        if (left_q == BitW'(1)) begin
          run_q <= 1'b0;
        end
      end
    end
  end

  // divisor multiples 1, 2 and 3, with 3 D summed in halves, the upper one in the first cycle
  logic [LowW:0] triple_low_q;
  logic [HighW-1:0] triple_high_q;
  logic [TrialW-1:0] multiple[3];

  always_ff @(posedge clk) begin
    if (start) begin
      triple_low_q <= (LowW + 1)'(denom[LowW-1:0]) + (LowW + 1)'({denom[LowW-2:0], 1'b0});
    end
    triple_high_q <= HighW'(denom_q[DenW-1:LowW]) + HighW'(denom_q[DenW-1:LowW-1]) +
        HighW'(triple_low_q[LowW]);
  end

  assign multiple[0] = TrialW'(denom_q);
  assign multiple[1] = TrialW'({denom_q, 1'b0});
  assign multiple[2] = {triple_high_q, triple_low_q[LowW-1:0]};

  // A step takes two cycles. The first subtracts the three multiples from the low half of the
  // trial value 4 r + two numerator bits, the second the high half with the borrows, and picks
  // the largest multiple that fits. No cycle holds more than a half-width subtraction.
  logic [TrialW-1:0] trial;
  logic [LowW:0] low_q[3];
  logic [HighW:0] high[3];
  logic [2:0] fits;
  logic [1:0] digit;
  logic [DenW-1:0] rem_next;

  assign trial = {rem_q, numer_q[NumW-1-:2]};

  for (genvar k = 0; k < 3; k++) begin : g_trial
    always_ff @(posedge clk) begin
      low_q[k] <= {1'b0, trial[LowW-1:0]} - {1'b0, multiple[k][LowW-1:0]};
    end

    assign high[k] = {1'b0, trial[TrialW-1:LowW]} - {1'b0, multiple[k][TrialW-1:LowW]} -
        (HighW + 1)'(low_q[k][LowW]);
    assign fits[k] = !high[k][HighW];
  end

  always_comb begin
    digit = 2'd0;
    rem_next = trial[DenW-1:0];
    for (int unsigned k = 0; k < 3; k++) begin
      if (fits[k]) begin
        digit = 2'(k + 1);
        rem_next = DenW'({high[k][HighW-1:0], low_q[k][LowW-1:0]});
      end
    end
  end

  // datapath
  always_ff @(posedge clk) begin
    if (start) begin
      numer_q  <= numer;
      denom_q  <= denom;
      rem_q    <= '0;
      quotient <= '0;
    end else if (run_q && second_q) begin
      numer_q  <= numer_q << 2;
      rem_q    <= rem_next;
      quotient <= {quotient[NumW-3:0], digit};
    end
  end

  assign busy = run_q;

endmodule
