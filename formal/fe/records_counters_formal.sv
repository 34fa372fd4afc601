module enm_fe_records_counters_formal
  import enm_fe_pkg::*;
(
    input logic clk,
    input logic rst_free,

    input logic [ApbAddrW-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,

    input logic ev_sync,
    input logic ev_unpaired,
    input logic ev_busy,
    input logic ev_cut_queue,
    input logic ev_cut_burst,
    input logic ev_overrun
);

  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assign rst_n = !first_q && rst_free;

  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  enm_fe_ctrl_if ctrl ();

  assign ctrl.next_count = '0;
  assign ctrl.fill = '0;
  assign ctrl.active = 1'b0;
  assign ctrl.queue_depth = '0;
  assign ctrl.hist_count = '0;
  assign ctrl.burst_busy = 1'b0;
  assign ctrl.ev_overrun = ev_overrun;
  assign ctrl.ev_sync = ev_sync;
  assign ctrl.ev_unpaired = ev_unpaired;
  assign ctrl.ev_busy = ev_busy;
  assign ctrl.ev_cut_queue = ev_cut_queue;
  assign ctrl.ev_cut_burst = ev_cut_burst;

  enm_fe_control u_control (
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

  enm_fe_records_counters_props u_props (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pslverr(pslverr),
      .ev_sync(ev_sync),
      .ev_busy(ev_busy),
      .ev_cut_queue(ev_cut_queue),
      .ev_cut_burst(ev_cut_burst),
      .syncs(u_control.counter_q[EvSync]),
      .busy(u_control.counter_q[EvBusy]),
      .cut(u_control.counter_q[EvCut])
  );

endmodule
