module enm_sbm_soft
  import enm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    enm_soft_rd_if.server dec,
    input logic ram_req,
    input logic ram_we,
    input logic [SoftAddrW-1:0] ram_addr,
    input logic [SoftWordW-1:0] ram_wdata,
    output logic ram_gnt,
    output logic ram_rvalid,
    output logic [SoftWordW-1:0] ram_rdata
);

  logic ram_en;
  logic ram_write;
  logic [SoftAddrW-1:0] ram_sel_addr;
  logic [SoftWordW-1:0] ram_out;
  logic [RamRdLatency-1:0] dec_pending;
  logic [RamRdLatency-1:0] combine_pending;

  // decoder reads always win
  assign dec.req_ready = 1'b1;
  assign ram_gnt = ram_req && !dec.req_valid;

  assign ram_en = dec.req_valid || ram_req;
  assign ram_write = ram_gnt && ram_we;
  assign ram_sel_addr = dec.req_valid ? dec.req_addr : ram_addr;

  enm_ram_sp #(
      .Words(SoftWords),
      .Width(SoftWordW)
  ) u_ram (
      .clk(clk),
      .en(ram_en),
      .we(ram_write),
      .addr(ram_sel_addr),
      .wdata(ram_wdata),
      .rdata(ram_out)
  );

  // response routing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_pending <= '0;
      combine_pending <= '0;
    end else begin
      dec_pending <= {dec_pending[RamRdLatency-2:0], dec.req_valid};
      combine_pending <= {combine_pending[RamRdLatency-2:0], ram_gnt && !ram_we};
    end
  end

  assign dec.rsp_valid = dec_pending[RamRdLatency-1];
  assign dec.rsp_data = ram_out;
  assign ram_rvalid = combine_pending[RamRdLatency-1];
  assign ram_rdata = ram_out;

endmodule
