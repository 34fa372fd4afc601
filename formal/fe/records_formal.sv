module enm_fe_records_formal
  import enm_fe_pkg::*;
  import enm_fe_sync_pkg::*;
  import enm_fe_records_pkg::*;
#(
    parameter bit BoundedWaits = 1'b0
) (
    input logic clk,
    input logic rst_free,
    input logic enable,
    input logic [SpanW-1:0] cluster_span,

    // correlator results
    input logic metric_valid,
    input logic [TimeW-1:0] metric_count,
    input logic [MetricW-1:0] metric_value,
    input logic metric_above,

    // calculator stand-in
    input logic calc_done_free,
    input logic [NumClasses-1:0] class_used_free,
    input logic [NumClasses-1:0][BoundW-1:0] class_low_free,
    input logic [NumClasses-1:0][BoundW-1:0] class_high_free,
    input logic [BoundW-1:0] age_span_free,
    input logic [TimeW-1:0] entry_count_free,
    input logic [ClassW-1:0] rec_class_free,
    input logic [StepW-1:0] rec_step_free,
    input logic [PosW-1:0] rec_start_free,
    input logic [LengthW-1:0] rec_length_free,

    // ring
    input logic rd_gnt,
    input logic rd_rvalid,
    input logic stat_written,
    input logic [TimeW-1:0] stat_newest,
    input logic [FillW-1:0] stat_fill,

    // interpolator and rotator stand-ins
    input logic farrow_issued_free,
    input logic farrow_done_free,
    input logic [SampleW-1:0] farrow_result_free,
    input logic [19:0] rot_x_free,
    input logic [19:0] rot_y_free,

    input logic m_bb_tready
);

  // state code of the output unit
  localparam logic [1:0] OutIdleCode = 2'd0;

  // reset in the first cycle, and at any time after
  logic first_q = 1'b1;
  logic rst_n;
  logic calc_bounded;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assign rst_n = !first_q && rst_free;
  assign calc_bounded = BoundedWaits;

  enm_fe_metric_if metric ();
  enm_fe_rec_if rec ();
  enm_fe_ring_rd_if rd ();
  enm_fe_ring_stat_if stat ();
  enm_fe_samp_if samp ();
  enm_fe_ctrl_if ctrl ();
  enm_axis_if #(
      .DataW(SampleW),
      .UserW(BbUserW)
  ) m_bb ();

  assign metric.valid = metric_valid;
  assign metric.count = metric_count;
  assign metric.corr_i = '0;
  assign metric.corr_q = '0;
  assign metric.metric = metric_value;
  assign metric.energy = '0;
  assign metric.above = metric_above;

  assign rd.gnt = rd_gnt;
  assign rd.rvalid = rd_rvalid;
  assign rd.rdata = '0;

  assign stat.written = stat_written;
  assign stat.newest = stat_newest;
  assign stat.fill = stat_fill;

  // registers read by the sync unit; the calculator stand-in ignores the copied ones
  assign ctrl.enable = enable;
  assign ctrl.cluster_span = cluster_span;
  assign ctrl.carrier_inc = '0;
  assign ctrl.doppler_tol = '0;
  assign ctrl.replica_k = '0;
  assign ctrl.ref_ratio = '0;
  assign ctrl.formats = '0;

  assign m_bb.tready = m_bb_tready;

  enm_fe_sync u_sync (
      .clk(clk),
      .rst_n(rst_n),
      .metric(metric.sink),
      .rec(rec.source),
      .ctrl(ctrl.sync)
  );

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

  // a format class has at least one sample
  assume_length :
  assume property (@(posedge clk) rec_length_free != '0);

  enm_fe_records_props u_props (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .take(metric.valid && metric.ready && enable),
      .seq_state(u_sync.state),
      .track_state(u_sync.u_track.state),
      .sample_done(u_sync.sample_done),
      .push(u_sync.push),
      .seq(u_sync.seq),
      .push_length(u_sync.record.length),
      .queue_depth(ctrl.queue_depth),
      .ev_sync(ctrl.ev_sync),
      .ev_busy(ctrl.ev_busy),
      .ev_cut_queue(ctrl.ev_cut_queue),
      .rec_valid(rec.valid),
      .rec_ready(rec.ready),
      .rec_seq(rec.rec.seq),
      .rec_length(rec.rec.length),
      .burst_busy(ctrl.burst_busy),
      .ev_cut_burst(ctrl.ev_cut_burst),
      .samp_valid(samp.valid),
      .samp_ready(samp.ready),
      .samp_start(samp.start),
      .samp_last(samp.last),
      .samp_cut(samp.cut),
      .samp_seq(samp.rec.seq),
      .out_idle(u_out.state == OutIdleCode),
      .bb_valid(m_bb.tvalid),
      .bb_ready(m_bb.tready),
      .bb_data(m_bb.tdata),
      .bb_user(m_bb.tuser),
      .bb_last(m_bb.tlast),
      .slot_seq({u_sync.u_queue.slots[1].seq, u_sync.u_queue.slots[0].seq}),
      .slot_length({u_sync.u_queue.slots[1].length, u_sync.u_queue.slots[0].length}),
      .resamp_state(u_resamp.state),
      .resamp_seq(u_resamp.rec_q.seq),
      .resamp_length(u_resamp.rec_q.length),
      .issued(u_resamp.issued),
      .loaded(u_resamp.loaded),
      .delivered(u_resamp.delivered),
      .in_flight(u_resamp.in_flight),
      .results(u_resamp.out_count),
      .owed(u_resamp.u_farrow.owed),
      .out_state(u_out.state),
      .header_index(u_out.header_index),
      .header_seq(u_out.header[0][SeqW-1:0]),
      .header_length(u_out.header[2][LengthW-1:0]),
      .rotating(u_out.rotating),
      .pending(u_out.pending),
      .pending_last(u_out.pending_last),
      .rotator_age(u_out.u_rotator.age)
  );

  enm_fe_records_progress u_progress (
      .clk(clk),
      .rst_n(rst_n),
      .take(metric.valid && metric.ready && enable),
      .metric_ready(metric.ready),
      .track_state(u_sync.u_track.state),
      .sample_done(u_sync.sample_done),
      .sample_release(u_sync.sample_release),
      .seq_state(u_sync.state),
      .calc_start(u_sync.calc_start),
      .calc_op(u_sync.calc_op),
      .calc_busy(u_sync.u_calc.busy),
      .calc_waited(u_sync.u_calc.waited),
      .calc_op_q(u_sync.u_calc.op_q),
      .calc_done(u_sync.calc_done),
      .pair_start(u_sync.pair_start),
      .pair_done(u_sync.pair_done),
      .age_start(u_sync.age_start),
      .age_done(u_sync.age_done),
      .hist_state(u_sync.u_hist.state),
      .hist_index(u_sync.u_hist.index),
      .hist_count(ctrl.hist_count),
      .push(u_sync.push),
      .seq(u_sync.seq),
      .queue_depth(ctrl.queue_depth),
      .head_seq(u_sync.u_queue.slots[0].seq),
      .ev_cut_queue(ctrl.ev_cut_queue),
      .rec_valid(rec.valid),
      .rec_ready(rec.ready),
      .rec_seq(rec.rec.seq),
      .burst_busy(ctrl.burst_busy),
      .resamp_state(u_resamp.state),
      .resamp_seq(u_resamp.rec_q.seq),
      .ev_cut_burst(ctrl.ev_cut_burst),
      .samp_valid(samp.valid),
      .samp_ready(samp.ready),
      .samp_start(samp.start),
      .out_state(u_out.state),
      .header_index(u_out.header_index),
      .header_seq(u_out.header[0][SeqW-1:0]),
      .rotating(u_out.rotating),
      .pending(u_out.pending),
      .rotator_age(u_out.u_rotator.age),
      .bb_valid(m_bb.tvalid),
      .bb_ready(m_bb.tready),
      .bb_data(m_bb.tdata),
      .bb_user(m_bb.tuser)
  );

endmodule
