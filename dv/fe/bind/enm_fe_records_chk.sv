module enm_fe_records_chk
  import enm_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,

    // sync unit and its queue
    input logic push,
    input logic [SeqW-1:0] seq,
    input logic [LengthW-1:0] push_length,
    input logic [1:0] queue_depth,
    input logic ev_sync,
    input logic ev_busy,
    input logic ev_cut_queue,
    input logic rec_valid,
    input logic rec_ready,
    input logic [SeqW-1:0] rec_seq,
    input logic [LengthW-1:0] rec_length,

    // resampler
    input logic burst_busy,
    input logic ev_cut_burst,
    input logic samp_valid,
    input logic samp_ready,
    input logic samp_start,
    input logic samp_last,
    input logic samp_cut,
    input logic [SeqW-1:0] samp_seq,
    input logic farrow_start,
    input logic farrow_done,
    input logic farrow_flush,

    // output unit and m_bb
    input logic [1:0] out_state,
    input logic m_bb_tvalid,
    input logic m_bb_tready,
    input logic [31:0] m_bb_tdata,
    input logic [BbUserW-1:0] m_bb_tuser,
    input logic m_bb_tlast,

    // counter clears and the counters
    input logic [ApbAddrW-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [CounterW-1:0] syncs,
    input logic [CounterW-1:0] busy,
    input logic [CounterW-1:0] cut
);

  localparam int unsigned BeatW = LengthW + 1;
  localparam int unsigned StartBound = 18;
  localparam int unsigned PushStartBound = 19;
  localparam logic [CounterW-1:0] CounterMax = '1;
  localparam logic [1:0] OutIdle = 2'd0;

  typedef struct packed {
    logic [SeqW-1:0] seq;
    logic [LengthW-1:0] length;
    logic cut;
  } record_model_t;

  logic pop;
  logic samp_fire;
  logic start_fire;
  logic sample_fire;
  logic cut_fire;
  logic bb_fire;
  logic bb_start;
  logic bb_end;

  assign pop = rec_valid && rec_ready;
  assign samp_fire = samp_valid && samp_ready;
  assign start_fire = samp_fire && samp_start;
  assign sample_fire = samp_fire && !samp_start && !samp_cut;
  assign cut_fire = samp_fire && samp_cut;
  assign bb_fire = m_bb_tvalid && m_bb_tready;
  assign bb_start = bb_fire && m_bb_tuser[UserStart];
  assign bb_end = bb_fire && m_bb_tlast;

  // pushes, answered one cycle later
  logic push_q;
  logic push_full_q;
  logic [SeqW-1:0] push_seq_q;
  logic [LengthW-1:0] push_length_q;
  logic enable_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_q <= 1'b0;
    end else begin
      push_q <= push;
    end
    push_full_q <= (queue_depth == 2'(QueueDepth)) && !pop;
    push_seq_q <= seq;
    push_length_q <= push_length;
    enable_q <= enable;
  end

  // Queue model. A drop seen on ev_cut_queue leaves the head and a record seen on ev_sync joins,
  // both a cycle after the queue acted, then a pop takes the head.
  logic [1:0] queue_count;
  record_model_t [QueueDepth-1:0] queue;
  logic [1:0] view_count;
  record_model_t [QueueDepth-1:0] view;
  logic [1:0] queue_left;
  record_model_t [QueueDepth-1:0] queue_next;

  always_comb begin
    view = queue;
    view_count = queue_count;
    if (ev_cut_queue && (view_count != '0)) begin
      view[0] = queue[1];
      view_count = view_count - 1'b1;
    end
    if (ev_sync && (view_count < 2'(QueueDepth))) begin
      view[view_count[0]] = '{seq: push_seq_q, length: push_length_q, cut: 1'b0};
      view_count = view_count + 1'b1;
    end
    queue_next = view;
    queue_left = view_count;
    if (pop && (view_count != '0)) begin
      queue_next[0] = view[1];
      queue_left = view_count - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count <= '0;
    end else begin
      queue_count <= queue_left;
    end
    queue <= queue_next;
  end

  // resampler model: the record taken until its start beat is passed on, and whether its burst
  // is still open in the resampler
  logic taken_valid;
  record_model_t taken;
  logic resamp_open;
  logic dropped;
  logic cut_seen;

  assign dropped  = ev_cut_burst && taken_valid;
  assign cut_seen = ev_cut_burst && !taken_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_valid <= 1'b0;
      resamp_open <= 1'b0;
    end else if (pop) begin
      taken_valid <= 1'b1;
      resamp_open <= 1'b1;
    end else begin
      if (dropped || start_fire) begin
        taken_valid <= 1'b0;
      end
      if (dropped || cut_fire || (sample_fire && samp_last)) begin
        resamp_open <= 1'b0;
      end
    end
    if (pop) begin
      taken <= '{seq: rec_seq, length: rec_length, cut: 1'b0};
    end
  end

  // output model: records whose start beat the output unit took, until their last m_bb beat
  logic [1:0] out_count;
  record_model_t [1:0] out_q;
  logic tail;
  logic [1:0] out_left;
  record_model_t [1:0] out_next;

  assign tail = out_count == 2'd2;

  always_comb begin
    out_next = out_q;
    out_left = out_count;
    if (cut_seen && (out_count != '0)) begin
      out_next[tail].cut = 1'b1;
    end
    if (bb_end && (out_count != '0)) begin
      out_next[0] = out_next[1];
      out_left = out_count - 1'b1;
    end
    if (start_fire && (out_left < 2'd2)) begin
      out_next[out_left[0]] = taken;
      out_left = out_left + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_count <= '0;
    end else begin
      out_count <= out_left;
    end
    out_q <= out_next;
  end

  // m_bb framing
  logic in_burst;
  logic [BeatW-1:0] beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_burst <= 1'b0;
      beat <= '0;
    end else if (bb_fire) begin
      if (m_bb_tuser[UserStart]) begin
        in_burst <= 1'b1;
        beat <= BeatW'(1);
      end else begin
        beat <= beat + 1'b1;
      end
      if (m_bb_tlast) begin
        in_burst <= 1'b0;
      end
    end
  end

  // every pairing is queued or dropped as busy, and only on a full queue that nothing leaves
  a_push_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |=> ev_sync == !push_full_q && ev_busy == push_full_q);

  a_outcome_pushed :
  assert property (@(posedge clk) disable iff (!rst_n) ev_sync || ev_busy |-> push_q);

  // every queued record leaves the queue once: taken in order, or dropped while disabled
  a_join_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_sync |-> (queue_count - 2'(ev_cut_queue && queue_count != '0)) < 2'(QueueDepth));

  a_queue_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_cut_queue |-> queue_count != '0 && !enable_q);

  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) view_count == queue_depth);

  a_pop_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop |-> view_count != '0 && rec_seq == view[0].seq && rec_length == view[0].length);

  // the resampler holds one record, passes its start beat on once or drops it, and ends it
  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !resamp_open || dropped);

  a_start_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_fire |-> taken_valid && samp_seq == taken.seq);

  a_beat_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      sample_fire || cut_fire |-> resamp_open && !taken_valid);

  a_resamp_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !burst_busy |-> !resamp_open || dropped);

  a_cut_owned :
  assert property (@(posedge clk) disable iff (!rst_n) cut_seen |-> resamp_open &&
      out_count != '0 && !out_q[tail].cut && !(bb_end && !tail));

  // the output unit ends each record once on m_bb, in full or with the cut beat
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_fire |-> (out_count - 2'(bb_end && out_count != '0)) < 2'd2);

  a_out_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_count == '0) == (out_state == OutIdle && !m_bb_tvalid));

  a_bb_start_order :
  assert property (@(posedge clk) disable iff (!rst_n) bb_start |-> !in_burst &&
      out_count != '0 && m_bb_tdata[SeqW-1:0] == out_q[0].seq);

  a_bb_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      bb_fire && in_burst && beat == BeatW'(2) |-> m_bb_tdata[LengthW-1:0] == out_q[0].length);

  a_bb_end :
  assert property (@(posedge clk) disable iff (!rst_n) bb_end |-> in_burst && out_count != '0 &&
      (m_bb_tuser[UserAbort] ? out_q[0].cut && beat >= BeatW'(HeaderBeats) : !out_q[0].cut &&
      beat == BeatW'(HeaderBeats) + BeatW'(out_q[0].length) - 1'b1));

  // a taken record starts on m_bb, or is dropped, within its bound while m_bb is ready
  a_start_within :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> ##[0:StartBound]
      (bb_start || dropped || !m_bb_tready));

  a_push_start_within :
  assert property (@(posedge clk) disable iff (!rst_n)
      push && queue_depth == '0 && !burst_busy |-> ##[0:PushStartBound]
      (bb_start || dropped || ev_cut_queue || !m_bb_tready));

  // the interpolator answers each start once, and a flush forgets what it owed
  logic [1:0] farrow_owed;

  always_ff @(posedge clk) begin
    if (!rst_n || farrow_flush) begin
      farrow_owed <= '0;
    end else begin
      farrow_owed <= farrow_owed + 2'(farrow_start) - 2'(farrow_done);
    end
  end

  a_farrow_owed :
  assert property (@(posedge clk) disable iff (!rst_n) farrow_done |-> farrow_owed != '0);

  // SYNCS, BUSY and CUT count the outcomes since reset or their clear, saturating
  logic setup_q;
  logic [NumCounters-1:0] clear;
  logic [CounterW-1:0] syncs_model;
  logic [CounterW-1:0] busy_model;
  logic [CounterW-1:0] cut_model;

  function automatic logic [CounterW-1:0] count_up(input logic [CounterW-1:0] value,
                                                   input logic [1:0] events);
    logic [CounterW:0] sum;
    sum = {1'b0, value} + (CounterW + 1)'(events);
    return sum[CounterW] ? CounterMax : sum[CounterW-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_q <= 1'b0;
    end else begin
      setup_q <= psel && !penable;
    end
  end

  assign clear = (setup_q && psel && penable && pwrite && (paddr == RegCounterClear) &&
      pstrb[0]) ? pwdata[NumCounters-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || clear[EvSync]) begin
      syncs_model <= '0;
    end else begin
      syncs_model <= count_up(syncs_model, 2'(ev_sync && push_q));
    end
    if (!rst_n || clear[EvBusy]) begin
      busy_model <= '0;
    end else begin
      busy_model <= count_up(busy_model, 2'(ev_busy && push_q));
    end
    if (!rst_n || clear[EvCut]) begin
      cut_model <= '0;
    end else begin
      cut_model <= count_up(
          cut_model,
          2'(ev_cut_queue && queue_count != '0) + 2'(dropped || (cut_seen && out_count != '0))
      );
    end
  end

  a_syncs :
  assert property (@(posedge clk) disable iff (!rst_n) syncs == syncs_model);

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) busy == busy_model);

  a_cut :
  assert property (@(posedge clk) disable iff (!rst_n) cut == cut_model);

  c_busy_drop :
  cover property (@(posedge clk) disable iff (!rst_n) ev_busy);

  c_queue_drop :
  cover property (@(posedge clk) disable iff (!rst_n) ev_cut_queue);

  c_check_drop :
  cover property (@(posedge clk) disable iff (!rst_n) dropped);

  c_cut_burst :
  cover property (@(posedge clk) disable iff (!rst_n) bb_end && m_bb_tuser[UserAbort]);

  c_full_burst :
  cover property (@(posedge clk) disable iff (!rst_n) bb_end && !m_bb_tuser[UserAbort]);

endmodule

bind enm_fe_top enm_fe_records_chk u_records_chk (
    .clk(clk),
    .rst_n(rst_n),
    .enable(ctrl_if.enable),
    .push(u_sync.push),
    .seq(u_sync.seq),
    .push_length(u_sync.record.length),
    .queue_depth(ctrl_if.queue_depth),
    .ev_sync(ctrl_if.ev_sync),
    .ev_busy(ctrl_if.ev_busy),
    .ev_cut_queue(ctrl_if.ev_cut_queue),
    .rec_valid(rec_if.valid),
    .rec_ready(rec_if.ready),
    .rec_seq(rec_if.rec.seq),
    .rec_length(rec_if.rec.length),
    .burst_busy(ctrl_if.burst_busy),
    .ev_cut_burst(ctrl_if.ev_cut_burst),
    .samp_valid(samp_if.valid),
    .samp_ready(samp_if.ready),
    .samp_start(samp_if.start),
    .samp_last(samp_if.last),
    .samp_cut(samp_if.cut),
    .samp_seq(samp_if.rec.seq),
    .farrow_start(u_resamp.go),
    .farrow_done(u_resamp.farrow_done),
    .farrow_flush(u_resamp.flush),
    .out_state(u_out.state),
    .m_bb_tvalid(m_bb_tvalid),
    .m_bb_tready(m_bb_tready),
    .m_bb_tdata(m_bb_tdata),
    .m_bb_tuser(m_bb_tuser),
    .m_bb_tlast(m_bb_tlast),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .syncs(u_control.counter_q[enm_fe_pkg::EvSync]),
    .busy(u_control.counter_q[enm_fe_pkg::EvBusy]),
    .cut(u_control.counter_q[enm_fe_pkg::EvCut])
);
