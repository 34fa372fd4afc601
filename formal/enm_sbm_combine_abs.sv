// formal stand-in for the combine engine, without staging or ram traffic
module enm_sbm_combine
  import enm_pkg::*;
#(
    parameter int unsigned MaxOpen = 4
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic [BufW-1:0] start_buf,
    input logic [IncW-1:0] start_inc,
    input logic start_first,
    input logic start_bank,
    output logic busy,
    output logic done,

    output logic stage_rd_en,
    output logic stage_rd_bank,
    output logic [StageAddrW-1:0] stage_rd_index,
    input logic signed [LlrW-1:0] stage_rd_data,

    output logic ram_req,
    output logic ram_we,
    output logic [SoftAddrW-1:0] ram_addr,
    output logic [SoftWordW-1:0] ram_wdata,
    input logic ram_gnt,
    input logic ram_rvalid,
    input logic [SoftWordW-1:0] ram_rdata
);

  // done may come in any busy cycle, taken from a free input of the harness
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
    end else if (start) begin
      busy <= 1'b1;
    end else if (done) begin
      busy <= 1'b0;
    end
  end

  assign done = busy && enm_sbm_formal.combine_done_free;

  assign stage_rd_en = 1'b0;
  assign stage_rd_bank = 1'b0;
  assign stage_rd_index = '0;
  assign ram_req = 1'b0;
  assign ram_we = 1'b0;
  assign ram_addr = '0;
  assign ram_wdata = '0;

endmodule
