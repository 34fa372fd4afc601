module control_ports
  import enm_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [ApbAddrW-1:0] paddr,
    input  logic                psel,
    input  logic                penable,
    input  logic                pwrite,
    input  logic [        31:0] pwdata,
    input  logic [         3:0] pstrb,
    input  logic [         2:0] pprot,
    output logic [        31:0] prdata,
    output logic                pready,
    output logic                pslverr,
    output logic                irq,

    output logic enable,
    output logic enable_rise,
    output logic commit,
    output logic [Beams-1:0] beam_mask,
    output logic [Channels-1:0] chan_mask,
    output logic [MeterKW-1:0] meter_k,
    output logic tbl_wr,
    output logic tbl_rd,
    output logic [PairW-1:0] tbl_addr,
    output entry_t tbl_wdata,
    input logic tbl_rd_valid,
    input entry_t tbl_rdata,
    output logic [4:0] meter_sel,
    input logic [MeterResultW-1:0] meter_value,
    input logic [MeterSeqW-1:0] meter_seq,
    input logic commit_pending,
    input logic bank_valid,
    input logic engine_busy,
    input logic ev_overrun,
    input logic ev_frame_err,
    input logic ev_drop,
    input logic ev_clip,
    input logic ev_commit_done,
    input logic ev_meter_ready
);

  enm_bf_ctrl_if ctrl ();

  assign enable = ctrl.enable;
  assign enable_rise = ctrl.enable_rise;
  assign commit = ctrl.commit;
  assign beam_mask = ctrl.beam_mask;
  assign chan_mask = ctrl.chan_mask;
  assign meter_k = ctrl.meter_k;
  assign tbl_wr = ctrl.tbl_wr;
  assign tbl_rd = ctrl.tbl_rd;
  assign tbl_addr = ctrl.tbl_addr;
  assign tbl_wdata = ctrl.tbl_wdata;
  assign ctrl.tbl_rd_valid = tbl_rd_valid;
  assign ctrl.tbl_rdata = tbl_rdata;
  assign meter_sel = ctrl.meter_sel;
  assign ctrl.meter_value = meter_value;
  assign ctrl.meter_seq = meter_seq;
  assign ctrl.commit_pending = commit_pending;
  assign ctrl.bank_valid = bank_valid;
  assign ctrl.engine_busy = engine_busy;
  assign ctrl.ev_overrun = ev_overrun;
  assign ctrl.ev_frame_err = ev_frame_err;
  assign ctrl.ev_drop = ev_drop;
  assign ctrl.ev_clip = ev_clip;
  assign ctrl.ev_commit_done = ev_commit_done;
  assign ctrl.ev_meter_ready = ev_meter_ready;

  enm_bf_control u_control (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .ctrl(ctrl.control)
  );

endmodule
