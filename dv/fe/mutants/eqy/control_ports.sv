module control_ports
  import enm_fe_pkg::*;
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
    output logic [PhaseW-1:0] carrier_inc,
    output logic [ThreshW-1:0] threshold,
    output logic [TolW-1:0] doppler_tol,
    output logic [RepLenW-1:0] replica_len,
    output logic [KW-1:0] replica_k,
    output logic [SpanW-1:0] cluster_span,
    output logic [RatioW-1:0] ref_ratio,
    output format_t [NumClasses-1:0] formats,
    output logic count_load,
    output logic [TimeW-1:0] count_value,
    output logic rep_we,
    output logic [RepAddrW-1:0] rep_addr,
    output logic [RepWordW-1:0] rep_data,

    input logic [TimeW-1:0] next_count,
    input logic [FillW-1:0] fill,
    input logic active,
    input logic [1:0] queue_depth,
    input logic [HistCountW-1:0] hist_count,
    input logic burst_busy,
    input logic ev_overrun,
    input logic ev_sync,
    input logic ev_unpaired,
    input logic ev_busy,
    input logic ev_cut_queue,
    input logic ev_cut_burst
);

  enm_fe_ctrl_if ctrl_if ();

  assign enable = ctrl_if.enable;
  assign carrier_inc = ctrl_if.carrier_inc;
  assign threshold = ctrl_if.threshold;
  assign doppler_tol = ctrl_if.doppler_tol;
  assign replica_len = ctrl_if.replica_len;
  assign replica_k = ctrl_if.replica_k;
  assign cluster_span = ctrl_if.cluster_span;
  assign ref_ratio = ctrl_if.ref_ratio;
  assign formats = ctrl_if.formats;
  assign count_load = ctrl_if.count_load;
  assign count_value = ctrl_if.count_value;
  assign rep_we = ctrl_if.rep_we;
  assign rep_addr = ctrl_if.rep_addr;
  assign rep_data = ctrl_if.rep_data;

  assign ctrl_if.next_count = next_count;
  assign ctrl_if.fill = fill;
  assign ctrl_if.active = active;
  assign ctrl_if.queue_depth = queue_depth;
  assign ctrl_if.hist_count = hist_count;
  assign ctrl_if.burst_busy = burst_busy;
  assign ctrl_if.ev_overrun = ev_overrun;
  assign ctrl_if.ev_sync = ev_sync;
  assign ctrl_if.ev_unpaired = ev_unpaired;
  assign ctrl_if.ev_busy = ev_busy;
  assign ctrl_if.ev_cut_queue = ev_cut_queue;
  assign ctrl_if.ev_cut_burst = ev_cut_burst;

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
      .ctrl(ctrl_if)
  );

endmodule
