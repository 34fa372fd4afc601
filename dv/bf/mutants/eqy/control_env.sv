module control_env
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

    input logic tbl_rd_valid,
    input entry_t tbl_rdata,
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

  assign ctrl.tbl_rd_valid = tbl_rd_valid;
  assign ctrl.tbl_rdata = tbl_rdata;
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

  // registers are arbitrary until the first reset cycle
  logic armed_q;
  logic reset_q;
  logic enable_q;

  initial armed_q = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q <= 1'b1;
    end
    reset_q  <= !rst_n;
    enable_q <= ctrl.enable;
  end

  // ENABLE is low after a reset cycle and rises only with enable_rise, and a meter read
  // forwards meter_value only with a select below 24
  always_comb begin
    if (armed_q) begin
      a_enable_after_reset : assert (!reset_q || !ctrl.enable);
      a_enable_rise : assert (!(ctrl.enable && !enable_q) || ctrl.enable_rise);
      a_meter_sel : assert (!u_control.read_meter_q || (ctrl.meter_sel < 5'd24));
    end
  end

endmodule
