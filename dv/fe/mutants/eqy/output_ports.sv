module output_ports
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

    // m_bb: zero while valid is low, data, user and last plus one on a valid beat
    input logic m_bb_tready,
    output logic [SampleW+BbUserW+1:0] m_bb_beat
);

  enm_fe_rec_if rec ();
  enm_fe_ring_rd_if rd ();
  enm_fe_ring_stat_if stat ();
  enm_fe_samp_if samp ();
  enm_fe_ctrl_if ctrl ();
  enm_axis_if #(
      .DataW(SampleW),
      .UserW(BbUserW)
  ) m_bb ();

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
  assign m_bb.tready = m_bb_tready;

  // Valid and the masked fields are compared as one value. A port bit equal to valid would
  // be matched on its own and cut the mask off from the output register.
  assign m_bb_beat = m_bb.tvalid ? {1'b0, m_bb.tdata, m_bb.tuser, m_bb.tlast} + 1'b1 : '0;

  enm_fe_resamp u_resamp (
      .clk(clk),
      .rst_n(rst_n),
      .rec(rec.sink),
      .rd(rd.reader),
      .stat(stat.reader),
      .samp(samp.source),
      .ctrl(ctrl.resamp)
  );

  enm_fe_out u_out (
      .clk  (clk),
      .rst_n(rst_n),
      .samp (samp.sink),
      .m_bb (m_bb.source)
  );

endmodule
