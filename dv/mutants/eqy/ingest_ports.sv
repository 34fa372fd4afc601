module ingest_ports
  import enm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic llr_tvalid,
    input logic [31:0] llr_tdata,
    input logic [1:0] llr_tuser,
    input logic llr_tlast,
    output logic llr_tready,

    output logic desc_valid,
    input logic desc_ready,
    output logic [LinkW-1:0] desc_link,
    output logic [ProcW-1:0] desc_proc,
    output logic [SeqW-1:0] desc_seq,
    output logic [IncW-1:0] desc_inc,
    output logic desc_erased,
    output logic desc_bank,
    input logic rd_en,
    input logic rd_bank,
    input logic [StageAddrW-1:0] rd_index,
    output logic signed [LlrW-1:0] rd_data,
    input logic bank_free,
    input logic admit,

    output logic malformed
);

  enm_axis_if #(
      .DataW(32),
      .UserW(2)
  ) llr_if ();
  enm_burst_if burst_if ();
  enm_ctrl_if ctrl_if ();

  assign llr_if.tvalid = llr_tvalid;
  assign llr_if.tdata = llr_tdata;
  assign llr_if.tuser = llr_tuser;
  assign llr_if.tlast = llr_tlast;
  assign llr_tready = llr_if.tready;

  assign desc_valid = burst_if.desc_valid;
  assign burst_if.desc_ready = desc_ready;
  assign desc_link = burst_if.desc_link;
  assign desc_proc = burst_if.desc_proc;
  assign desc_seq = burst_if.desc_seq;
  assign desc_inc = burst_if.desc_inc;
  assign desc_erased = burst_if.desc_erased;
  assign desc_bank = burst_if.desc_bank;
  assign burst_if.rd_en = rd_en;
  assign burst_if.rd_bank = rd_bank;
  assign burst_if.rd_index = rd_index;
  assign rd_data = burst_if.rd_data;
  assign burst_if.bank_free = bank_free;
  assign burst_if.admit = admit;

  assign malformed = ctrl_if.malformed;

  enm_ingest u_ingest (
      .clk(clk),
      .rst_n(rst_n),
      .s_llr(llr_if),
      .burst(burst_if),
      .ctrl(ctrl_if)
  );

endmodule
