// formal stand-in for the shared CORDIC: done exactly CordicLatency cycles after start,
// with free results
module enm_fe_cordic
  import enm_fe_pkg::*;
#(
    parameter int unsigned DataW = 18,
    parameter bit Vectoring = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic signed [DataW-1:0] x_in,
    input logic signed [DataW-1:0] y_in,
    input logic [PhaseW-1:0] angle,
    output logic busy,
    output logic done,
    output logic signed [DataW+1:0] x_out,
    output logic signed [DataW+1:0] y_out
);

  localparam int unsigned AgeW = $clog2(CordicLatency + 1);

  logic [AgeW-1:0] age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age <= '0;
    end else if (start) begin
      age <= AgeW'(1);
    end else if (age == AgeW'(CordicLatency)) begin
      age <= '0;
    end else if (age != '0) begin
      age <= age + 1'b1;
    end
  end

  assign busy  = age != '0;
  assign done  = age == AgeW'(CordicLatency);
  assign x_out = (DataW + 2)'(enm_fe_records_formal.rot_x_free);
  assign y_out = (DataW + 2)'(enm_fe_records_formal.rot_y_free);

endmodule
