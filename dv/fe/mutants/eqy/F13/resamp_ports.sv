module resamp_ports
  import enm_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // record queue, ring and control
    input logic rec_valid,
    input record_t rec_in,
    output logic rec_ready,
    output logic rd_req,
    output logic [RingAddrW-1:0] rd_addr,
    input logic rd_gnt,
    input logic rd_rvalid,
    input logic [RingWordW-1:0] rd_rdata,
    input logic stat_written,
    input logic [TimeW-1:0] stat_newest,
    input logic [FillW-1:0] stat_fill,
    input logic enable,
    output logic burst_busy,
    output logic ev_cut_burst,

    // samp: zero while valid is low, start, last, cut and sample plus one on a valid beat
    input logic samp_ready,
    output logic [SampleW+2:0] samp_beat,
    output record_t samp_rec,
    output logic [LengthW-1:0] samp_delivered
);

  enm_fe_rec_if rec ();
  enm_fe_ring_rd_if rd ();
  enm_fe_ring_stat_if stat ();
  enm_fe_samp_if samp ();
  enm_fe_ctrl_if ctrl ();

  assign rec.valid = rec_valid;
  assign rec.rec = rec_in;
  assign rec_ready = rec.ready;
  assign rd_req = rd.req;
  assign rd_addr = rd.addr;
  assign rd.gnt = rd_gnt;
  assign rd.rvalid = rd_rvalid;
  assign rd.rdata = rd_rdata;
  assign stat.written = stat_written;
  assign stat.newest = stat_newest;
  assign stat.fill = stat_fill;
  assign ctrl.enable = enable;
  assign burst_busy = ctrl.burst_busy;
  assign ev_cut_burst = ctrl.ev_cut_burst;

  // The second copy sees ready only out of reset and with a beat offered, which is all
  // that the original output unit ever drives.
`ifdef READY_GATED
  assign samp.ready = samp_ready && samp.valid && rst_n;
`else
  assign samp.ready = samp_ready;
`endif

  // Valid and the masked fields are compared as one value. A port bit equal to valid would
  // be matched on its own and cut the mask off from the beat register.
  assign samp_beat = samp.valid ?
      {1'b0, samp.start, samp.last, samp.cut, samp.sample_q, samp.sample_i} + 1'b1 : '0;
  assign samp_rec = samp.rec;
  assign samp_delivered = samp.delivered;

  enm_fe_resamp u_resamp (
      .clk(clk),
      .rst_n(rst_n),
      .rec(rec.sink),
      .rd(rd.reader),
      .stat(stat.reader),
      .samp(samp.source),
      .ctrl(ctrl.resamp)
  );

endmodule
