module enm_fe_sync_chk
  import enm_fe_pkg::*;
  import enm_fe_sync_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,

    // metric stream
    input logic metric_valid,
    input logic metric_ready,
    input logic [TimeW-1:0] metric_count,
    input logic [2*CorrW+MetricW+EnergyW:0] metric_fields,

    // record queue
    input logic push,
    input logic pop,
    input logic rec_valid,
    input logic rec_ready,
    input record_t rec_head,
    input logic [1:0] queue_depth,
    input logic ev_sync,
    input logic ev_busy,
    input logic ev_cut,
    input logic [SeqW-1:0] seq,

    // history
    input logic [HistCountW-1:0] hist_count,
    input entry_t [HistDepth-1:0] hist_entries,
    input logic pair_check,
    input logic age_check,
    input logic [TimeW-1:0] hist_distance,

    // open cluster
    input logic cluster_open,
    input logic cluster_check,
    input logic [TimeW-1:0] cluster_start,
    input logic [TimeW-1:0] sample_count,

    // sequencer and calculator
    input logic seq_idle,
    input logic calc_start,
    input logic [1:0] calc_op,
    input logic calc_done,
    input logic [LengthW-1:0] push_length,

    // copied format table and the span step's results
    input format_t [NumClasses-1:0] formats,
    input logic [TolW-1:0] doppler_tol,
    input logic [NumClasses-1:0] class_used,
    input logic [NumClasses-1:0] class_fits,
    input logic [BoundW-1:0] age_span,

    // shared units
    input logic cordic_start,
    input logic cordic_done,
    input logic div_start,
    input logic div_done
);

  logic was_running;

  always_ff @(posedge clk) begin
    was_running <= rst_n;
  end

  // metric stream
  a_metric_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !metric_ready);

  // the correlator drops a waiting result when enable falls
  a_metric_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      metric_valid && !metric_ready |=> metric_valid && $stable(
      metric_count
  ) && $stable(
      metric_fields
  ));

  // processed samples follow each other while detection runs
  logic metric_seen;
  logic [TimeW-1:0] metric_last;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      metric_seen <= 1'b0;
    end else if (metric_valid && metric_ready) begin
      metric_seen <= 1'b1;
      metric_last <= metric_count;
    end
  end

  a_metric_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable && metric_seen && metric_valid && metric_ready |-> metric_count == metric_last + 1'b1);

  // record queue: every pairing is queued or dropped as busy, and every queued record
  // leaves once, to the resampler or cut
  a_queue_depth :
  assert property (@(posedge clk) disable iff (!rst_n) queue_depth <= 2'(QueueDepth));

  a_push_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) push |=> ev_sync != ev_busy);

  a_outcome_push :
  assert property (@(posedge clk) disable iff (!rst_n) ev_sync || ev_busy |-> $past(push));

  a_queue_balance :
  assert property (@(posedge clk) disable iff (!rst_n || !was_running) queue_depth == $past(
      queue_depth
  ) + 2'(ev_sync) - 2'(ev_cut) - 2'($past(
      pop
  )));

  a_cut_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) ev_cut |-> $past(!enable));

  a_cut_empties :
  assert property (@(posedge clk) disable iff (!rst_n) !enable && queue_depth != '0 |=> ev_cut);

  a_head_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && !rec_ready |=> !enable || (rec_valid && $stable(
      rec_head
  )));

  a_head_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid == (enable && queue_depth != '0));

  a_seq_step :
  assert property (@(posedge clk) disable iff (!rst_n || !was_running) seq == $past(
      seq
  ) + SeqW'($past(
      push
  )));

  // history
  a_hist_count :
  assert property (@(posedge clk) disable iff (!rst_n) hist_count <= HistCountW'(HistDepth));

  for (genvar e = 0; e + 1 < HistDepth; e++) begin : g_hist_order
    logic [TimeW-1:0] gap;
    assign gap = hist_entries[e+1].count - hist_entries[e].count;

    a_hist_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        hist_count > HistCountW'(e + 1) |-> !gap[TimeW-1] && (gap != '0));
  end

  // sample-time compares see the older time first, read as signed
  a_pair_distance :
  assert property (@(posedge clk) disable iff (!rst_n) pair_check |-> !hist_distance[TimeW-1]);

  a_age_distance :
  assert property (@(posedge clk) disable iff (!rst_n)
      age_check && hist_count != '0 |-> !hist_distance[TimeW-1]);

  logic [TimeW-1:0] cluster_age;
  assign cluster_age = sample_count - cluster_start;

  a_cluster_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      cluster_check && cluster_open |-> !cluster_age[TimeW-1]);

  // shared units finish in their cycle counts
  a_cordic_done :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      cordic_start |-> ##CordicLatency cordic_done);

  a_cordic_started :
  assert property (@(posedge clk) disable iff (!rst_n || !enable) cordic_done |-> $past(
      cordic_start, CordicLatency
  ));

  a_divider_done :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      div_start |-> ##DividerLatency div_done);

  a_divider_started :
  assert property (@(posedge clk) disable iff (!rst_n || !enable) div_done |-> $past(
      div_start, DividerLatency
  ));

  // each pairing is dropped as busy exactly when two records wait and none leaves
  a_busy_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |=> ev_busy == $past(
      queue_depth == 2'(QueueDepth) && !pop
  ));

  // one pairing, and so one push at most, for each sample taken
  logic pushed;

  always_ff @(posedge clk) begin
    if (!rst_n || (metric_valid && metric_ready && enable)) begin
      pushed <= 1'b0;
    end else if (push) begin
      pushed <= 1'b1;
    end
  end

  a_push_once :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !pushed);

  a_push_length :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> push_length != '0);

  // Queue model. A drop seen on ev_cut leaves the head and a record seen on ev_sync joins, both
  // a cycle after the queue acted, then a pop takes the head.
  logic [1:0] model_count;
  logic [QueueDepth-1:0][SeqW-1:0] model_seq;
  logic [SeqW-1:0] queued_seq;
  logic [1:0] view_count;
  logic [QueueDepth-1:0][SeqW-1:0] view_seq;
  logic [1:0] model_left;
  logic [QueueDepth-1:0][SeqW-1:0] model_next;

  always_ff @(posedge clk) begin
    queued_seq <= seq;
  end

  always_comb begin
    view_seq   = model_seq;
    view_count = model_count;
    if (ev_cut && (view_count != '0)) begin
      view_seq[0] = model_seq[1];
      view_count  = view_count - 1'b1;
    end
    if (ev_sync) begin
      view_seq[view_count[0]] = queued_seq;
      view_count = view_count + 1'b1;
    end
    model_next = view_seq;
    model_left = view_count;
    if (pop && (view_count != '0)) begin
      model_next[0] = view_seq[1];
      model_left = view_count - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_count <= '0;
    end else begin
      model_count <= model_left;
    end
    model_seq <= model_next;
  end

  a_model_depth :
  assert property (@(posedge clk) disable iff (!rst_n) view_count == queue_depth);

  a_pop_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop |-> view_count != '0 && rec_head.seq == view_seq[0]);

  // the calculator answers each start once, within its latency
  localparam int unsigned CalcSpanCycles = 97;
  localparam int unsigned CalcEntryMax = 301;
  localparam int unsigned CalcRecordMax = 165;
  localparam logic [1:0] CalcSpan = 2'd0;
  localparam logic [1:0] CalcEntry = 2'd1;

  logic calc_busy;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      calc_busy <= 1'b0;
    end else if (calc_start) begin
      calc_busy <= 1'b1;
    end else if (calc_done) begin
      calc_busy <= 1'b0;
    end
  end

  a_calc_single :
  assert property (@(posedge clk) disable iff (!rst_n || !enable) calc_start |-> !calc_busy);

  a_calc_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !enable) calc_done |-> calc_busy);

  a_calc_span :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      calc_start && calc_op == CalcSpan |=> ##[0:CalcSpanCycles-1] calc_done);

  a_calc_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      calc_start && calc_op == CalcEntry |=> ##[0:CalcEntryMax-1] calc_done);

  a_calc_record :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      calc_start && calc_op != CalcSpan && calc_op != CalcEntry |=> ##[0:CalcRecordMax-1]
      calc_done);

  // A class is in use when its copied D and N are both non-zero. The span step marks exactly
  // those, and the ageing span is the largest D + tau among them.
  function automatic logic [BoundW-1:0] class_reach(input logic [SpacingW-1:0] spacing,
                                                    input logic [TolW-1:0] tol);
    logic [SpacingW+TolW-1:0] product;
    product = (SpacingW + TolW)'(spacing) * (SpacingW + TolW)'(tol);
    return BoundW'(spacing) + BoundW'(product >> 20) + BoundW'(2);
  endfunction

  logic [NumClasses-1:0] in_use;
  logic [BoundW-1:0] span_want;

  always_comb begin
    span_want = '0;
    for (int c = 0; c < NumClasses; c++) begin
      in_use[c] = (formats[c].spacing != '0) && (formats[c].length != '0);
      if (in_use[c] && (class_reach(formats[c].spacing, doppler_tol) > span_want)) begin
        span_want = class_reach(formats[c].spacing, doppler_tol);
      end
    end
  end

  a_used_rule :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      calc_done && calc_op == CalcSpan |-> class_used == in_use);

  a_span_rule :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      calc_done && calc_op == CalcSpan |-> age_span == span_want);

  // a class out of use never fits, so it never pairs
  a_fit_used :
  assert property (@(posedge clk) disable iff (!rst_n) pair_check |-> (class_fits & ~in_use) == '0);

  // the sequencer is idle again, and takes the next sample, within its bound of a sample
  localparam int unsigned SeqIdleBound = 594;
  localparam int unsigned ReadyBound = 595;

  logic take;
  assign take = metric_valid && metric_ready && enable;

  a_seq_idle_within :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      take |-> ##[4:SeqIdleBound] seq_idle);

  a_ready_within :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      take |-> ##[1:ReadyBound] metric_ready);

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) queue_depth == 2'(QueueDepth));

  c_busy :
  cover property (@(posedge clk) disable iff (!rst_n) ev_busy);

  c_hist_full :
  cover property (@(posedge clk) disable iff (!rst_n) hist_count == HistCountW'(HistDepth));

endmodule

bind enm_fe_sync enm_fe_sync_chk u_sync_chk (
    .clk(clk),
    .rst_n(rst_n),
    .enable(ctrl.enable),
    .metric_valid(metric.valid),
    .metric_ready(metric.ready),
    .metric_count(metric.count),
    .metric_fields({metric.corr_i, metric.corr_q, metric.metric, metric.energy, metric.above}),
    .push(push),
    .pop(rec.valid && rec.ready),
    .rec_valid(rec.valid),
    .rec_ready(rec.ready),
    .rec_head(rec.rec),
    .queue_depth(ctrl.queue_depth),
    .ev_sync(ctrl.ev_sync),
    .ev_busy(ctrl.ev_busy),
    .ev_cut(ctrl.ev_cut_queue),
    .seq(seq),
    .hist_count(ctrl.hist_count),
    .hist_entries({
      u_hist.entries[7],
      u_hist.entries[6],
      u_hist.entries[5],
      u_hist.entries[4],
      u_hist.entries[3],
      u_hist.entries[2],
      u_hist.entries[1],
      u_hist.entries[0]
    }),
    .pair_check(u_hist.state == u_hist.HistFit),
    .age_check(u_hist.state == u_hist.HistAgeCheck),
    .hist_distance(u_hist.distance),
    .cluster_open(u_track.cluster_open),
    .cluster_check(u_track.state == u_track.TrackUpdate),
    .cluster_start(u_track.cluster_start),
    .sample_count(u_track.cur_count),
    .seq_idle(state == SeqIdle),
    .calc_start(calc_start),
    .calc_op(calc_op),
    .calc_done(calc_done),
    .push_length(record.length),
    .formats(copy_formats),
    .doppler_tol(copy_tol),
    .class_used(class_used),
    .class_fits(u_hist.fits),
    .age_span(age_span),
    .cordic_start(u_calc.cordic_start),
    .cordic_done(u_calc.cordic_done),
    .div_start(u_calc.div_start),
    .div_done(u_calc.div_done)
);
