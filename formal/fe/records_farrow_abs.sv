// formal stand-in for the Farrow interpolator: no datapath, one result per start in order,
// issue and results taking as long as the harness chooses
module enm_fe_resamp_farrow
  import enm_fe_pkg::*;
#(
    parameter int unsigned MacBudget = 52,
    parameter int unsigned Lanes = 1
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

  logic [1:0] owed;

  assign done   = (owed != '0) && enm_fe_records_formal.farrow_done_free;
  assign result = enm_fe_records_formal.farrow_result_free;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      running <= 1'b0;
      owed <= '0;
    end else begin
      if (start) begin
        running <= 1'b1;
      end else if (enm_fe_records_formal.farrow_issued_free) begin
        running <= 1'b0;
      end
      owed <= owed + 2'(start) - 2'(done);
    end
  end

endmodule
