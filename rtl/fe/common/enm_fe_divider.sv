// serial restoring divider, one quotient bit a cycle; a zero divisor gives all ones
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

  logic [NumW-1:0] numer_q;
  logic [DenW-1:0] denom_q;
  logic [DenW-1:0] rem_q;
  logic [BitW-1:0] left_q;
  logic run_q;

  logic [DenW:0] rem_shift;
  logic [DenW+1:0] rem_diff;
  logic fits;

  assign rem_shift = {rem_q, numer_q[NumW-1]};
  assign rem_diff = {1'b0, rem_shift} - {2'b0, denom_q};
  assign fits = !rem_diff[DenW+1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_q  <= 1'b0;
      left_q <= '0;
      done   <= 1'b0;
    end else begin
      done <= run_q && (left_q == BitW'(1));
      if (start) begin
        run_q  <= 1'b1;
        left_q <= BitW'(NumW);
      end else if (run_q) begin
        left_q <= left_q - 1'b1;
        if (left_q == BitW'(1)) begin
          run_q <= 1'b0;
        end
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
    end else if (run_q) begin
      numer_q  <= numer_q << 1;
      rem_q    <= fits ? rem_diff[DenW-1:0] : rem_shift[DenW-1:0];
      quotient <= {quotient[NumW-2:0], fits};
    end
  end

  assign busy = run_q;

endmodule
