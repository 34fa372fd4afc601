module enm_fe_records_props
  import enm_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,

    // sync unit
    input logic take,
    input logic [2:0] seq_state,
    input logic [1:0] track_state,
    input logic sample_done,
    input logic push,
    input logic [SeqW-1:0] seq,
    input logic [LengthW-1:0] push_length,
    input logic [1:0] queue_depth,
    input logic ev_sync,
    input logic ev_busy,
    input logic ev_cut_queue,

    // queue head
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

    // output unit and m_bb
    input logic out_idle,
    input logic bb_valid,
    input logic bb_ready,
    input logic [31:0] bb_data,
    input logic [BbUserW-1:0] bb_user,
    input logic bb_last,

    // state for the invariants
    input logic [1:0][SeqW-1:0] slot_seq,
    input logic [1:0][LengthW-1:0] slot_length,
    input logic [2:0] resamp_state,
    input logic [SeqW-1:0] resamp_seq,
    input logic [LengthW-1:0] resamp_length,
    input logic [LengthW-1:0] issued,
    input logic [LengthW-1:0] loaded,
    input logic [LengthW-1:0] delivered,
    input logic [1:0] in_flight,
    input logic [1:0] results,
    input logic [1:0] owed,
    input logic [1:0] out_state,
    input logic [2:0] header_index,
    input logic [SeqW-1:0] header_seq,
    input logic [LengthW-1:0] header_length,
    input logic rotating,
    input logic pending,
    input logic pending_last,
    input logic [4:0] rotator_age
);

  localparam int unsigned BeatW = LengthW + 1;

  // state codes of the resampler and the output unit
  localparam logic [2:0] ResampIdle = 3'd0;
  localparam logic [2:0] ResampCheck = 3'd1;
  localparam logic [2:0] ResampRun = 3'd2;
  localparam logic [2:0] ResampCut = 3'd3;
  localparam logic [2:0] ResampDrain = 3'd4;
  localparam logic [1:0] OutIdle = 2'd0;
  localparam logic [1:0] OutHeader = 2'd1;
  localparam logic [1:0] OutBody = 2'd2;

  typedef struct packed {
    logic [SeqW-1:0] seq;
    logic [LengthW-1:0] length;
    logic [LengthW-1:0] fed;
    logic cut;
  } ghost_t;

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
  assign bb_fire = bb_valid && bb_ready;
  assign bb_start = bb_fire && bb_user[UserStart];
  assign bb_end = bb_fire && bb_last;

  // one push at most for each sample taken
  localparam logic [2:0] SeqIdle = 3'd0;
  localparam logic [2:0] SeqPush = 3'd5;
  localparam logic [2:0] SeqAge = 3'd6;
  localparam logic [1:0] TrackIdle = 2'd0;
  localparam logic [1:0] TrackWait = 2'd3;

  logic pushed;

  always_ff @(posedge clk) begin
    if (!rst_n || take) begin
      pushed <= 1'b0;
    end else if (push) begin
      pushed <= 1'b1;
    end
  end

  // pushes, answered by ev_sync or ev_busy in the next cycle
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

  // Queue model. A drop seen on ev_cut_queue removes the head and a record seen on ev_sync
  // joins at the tail, both one cycle after the queue acted, then a pop removes the record
  // that the resampler takes in this cycle.
  logic [1:0] queue_count;
  ghost_t [QueueDepth-1:0] queue;
  logic [1:0] view_count;
  ghost_t [QueueDepth-1:0] view;
  ghost_t joined;
  logic join_room;
  logic pop_head;
  logic pop_second;
  logic [1:0] queue_count_d;
  ghost_t [QueueDepth-1:0] queue_d;

  assign joined = '{seq: push_seq_q, length: push_length_q, fed: '0, cut: 1'b0};

  always_comb begin
    view = queue;
    view_count = queue_count;
    join_room = 1'b1;
    if (ev_cut_queue && (queue_count != '0)) begin
      view[0] = queue[1];
      view_count = queue_count - 1'b1;
    end
    if (ev_sync) begin
      if (view_count == '0) begin
        view[0] = joined;
      end else begin
        view[1] = joined;
      end
      join_room  = view_count < 2'(QueueDepth);
      view_count = view_count + 1'b1;
    end
  end

  assign pop_head   = (view_count != '0) && (view[0].seq == rec_seq);
  assign pop_second = (view_count == 2'd2) && (view[1].seq == rec_seq) && !pop_head;

  always_comb begin
    queue_d = view;
    queue_count_d = view_count;
    if (pop && pop_head) begin
      queue_d[0] = view[1];
      queue_count_d = view_count - 1'b1;
    end else if (pop && pop_second) begin
      queue_count_d = view_count - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count <= '0;
    end else begin
      queue_count <= queue_count_d;
    end
    queue <= queue_d;
  end

  // resampler model: the record taken until its start beat is passed on, and whether its
  // burst is still open in the resampler
  logic   taken_valid;
  ghost_t taken;
  logic   resamp_open;
  logic   dropped;
  logic   resamp_view;
  logic   feeding;

  assign dropped = ev_cut_burst && taken_valid;
  assign resamp_view = resamp_open && !dropped;
  assign feeding = resamp_open && !taken_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_valid <= 1'b0;
      resamp_open <= 1'b0;
    end else begin
      if (pop) begin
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
    end
    if (pop) begin
      taken <= '{seq: rec_seq, length: rec_length, fed: '0, cut: 1'b0};
    end
  end

  // Output model: records whose start beat the output unit took, until their last m_bb beat.
  // The tail is the record that the resampler feeds, and a cut event not owed to a drop
  // belongs to it.
  logic [1:0] out_count;
  ghost_t [1:0] out_q;
  logic cut_seen;
  logic tail;
  logic [1:0] out_left;
  ghost_t [1:0] out_left_q;

  assign cut_seen = ev_cut_burst && !taken_valid;
  assign tail = (out_count == 2'd2);

  always_comb begin
    out_left_q = out_q;
    out_left   = out_count;
    if (cut_seen && (out_count != '0)) begin
      out_left_q[tail].cut = 1'b1;
    end
    if (sample_fire && (out_count != '0)) begin
      out_left_q[tail].fed = out_q[tail].fed + 1'b1;
    end
    if (bb_end && (out_count != '0)) begin
      out_left_q[0] = out_left_q[1];
      out_left = out_count - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_count <= '0;
    end else begin
      out_count <= out_left + 2'(start_fire);
    end
    out_q <= out_left_q;
    if (start_fire) begin
      out_q[out_left[0]] <= taken;
    end
  end

  // m_bb framing: beats of the burst in progress
  logic in_burst;
  logic [BeatW-1:0] beat;
  logic [BeatW-1:0] emitted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_burst <= 1'b0;
      beat <= '0;
    end else if (bb_fire) begin
      if (bb_user[UserStart]) begin
        in_burst <= 1'b1;
        beat <= BeatW'(1);
      end else begin
        beat <= beat + 1'b1;
      end
      if (bb_last) begin
        in_burst <= 1'b0;
      end
    end
  end

  assign emitted = in_burst ? beat : '0;

  // records: each push has one outcome, and each record in the model leaves it once
  f_push_outcome :
  assert property (@(posedge clk) !rst_n ||
      ((ev_sync == (push_q && !push_full_q)) && (ev_busy == (push_q && push_full_q))));

  f_push_once :
  assert property (@(posedge clk) !rst_n || !push || !pushed);

  f_join_room :
  assert property (@(posedge clk) !rst_n || !ev_sync || join_room);

  f_cut_queue_owned :
  assert property (@(posedge clk) !rst_n || !ev_cut_queue || ((queue_count != '0) && !enable_q));

  f_queue_depth :
  assert property (@(posedge clk) !rst_n || (view_count == queue_depth));

  f_pop_member :
  assert property (@(posedge clk) !rst_n || !pop || pop_head || pop_second);

  f_take_free :
  assert property (@(posedge clk) !rst_n || !pop || !resamp_view);

  f_start_owned :
  assert property (@(posedge clk) !rst_n || !start_fire || (taken_valid && samp_seq == taken.seq));

  f_beat_owned :
  assert property (@(posedge clk) !rst_n || !(sample_fire || cut_fire) || feeding);

  f_resamp_idle :
  assert property (@(posedge clk) !rst_n || burst_busy || !resamp_view);

  f_cut_owned :
  assert property (@(posedge clk) !rst_n || !cut_seen || (feeding && (out_count != '0) &&
      !out_q[tail].cut && !(bb_end && !tail)));

  f_out_room :
  assert property (@(posedge clk) !rst_n || !start_fire || (out_left < 2'd2));

  f_out_idle :
  assert property (@(posedge clk) !rst_n || ((out_count == '0) == (out_idle && !bb_valid)));

  f_bb_start_member :
  assert property (@(posedge clk) !rst_n || !bb_start || (!in_burst && (out_count != '0) &&
      ((bb_data[SeqW-1:0] == out_q[0].seq) ||
      ((out_count == 2'd2) && (bb_data[SeqW-1:0] == out_q[1].seq)))));

  f_bb_inside :
  assert property (@(posedge clk) !rst_n || !bb_fire || bb_user[UserStart] || in_burst);

  f_bb_length :
  assert property (@(posedge clk) !rst_n || !(bb_fire && in_burst && beat == BeatW'(2)) ||
      (bb_data[LengthW-1:0] == out_q[0].length));

  f_bb_end :
  assert property (@(posedge clk) !rst_n || !bb_end || (in_burst && (out_count != '0) &&
      (bb_user[UserAbort] ? out_q[0].cut && beat >= BeatW'(HeaderBeats) :
      !out_q[0].cut && beat == BeatW'(HeaderBeats) + BeatW'(out_q[0].length) - 1'b1)));

  // order: records leave the queue, and bursts start on m_bb, in push order
  f_pop_order :
  assert property (@(posedge clk) !rst_n || !pop || pop_head);

  f_bb_start_order :
  assert property (@(posedge clk) !rst_n || !bb_start || ((out_count != '0) &&
      (bb_data[SeqW-1:0] == out_q[0].seq)));

  // every record outcome reached from reset, so that a passing proof is not vacuous
  c_burst :
  cover property (@(posedge clk) rst_n && bb_end && !bb_user[UserAbort]);

  c_cut_burst :
  cover property (@(posedge clk) rst_n && bb_end && bb_user[UserAbort]);

  c_drop_queued :
  cover property (@(posedge clk) rst_n && ev_cut_queue);

  c_drop_check :
  cover property (@(posedge clk) rst_n && dropped);

  c_busy_drop :
  cover property (@(posedge clk) rst_n && ev_busy);

  // invariants of the queue
  i_pushed :
  assert property (@(posedge clk) !rst_n || !pushed || ((seq_state == SeqAge ||
      seq_state == SeqIdle) && (track_state == TrackIdle || track_state == TrackWait) &&
      !sample_done));

  i_sample :
  assert property (@(posedge clk) !rst_n || ((seq_state == SeqIdle || track_state == TrackWait) &&
      (!sample_done || (track_state == TrackWait && seq_state == SeqIdle))));

  i_depth_max :
  assert property (@(posedge clk) !rst_n || queue_depth <= 2'(QueueDepth));

  i_queue_slots :
  assert property (@(posedge clk) !rst_n ||
      ((view_count == '0 || (view[0].seq == slot_seq[0] && view[0].length == slot_length[0])) &&
      (view_count != 2'd2 || (view[1].seq == slot_seq[1] && view[1].length == slot_length[1]))));

  i_lengths :
  assert property (@(posedge clk) !rst_n || ((view_count == '0 || view[0].length != '0) &&
      (view_count != 2'd2 || view[1].length != '0) && (!taken_valid || taken.length != '0) &&
      (out_count == '0 || (out_q[0].length != '0 && out_q[0].fed <= out_q[0].length)) &&
      (out_count != 2'd2 || (out_q[1].length != '0 && out_q[1].fed <= out_q[1].length)) &&
      out_count <= 2'd2));

  // invariants of the resampler
  logic resamp_active;
  logic sample_held;

  assign resamp_active = resamp_state inside {ResampCheck, ResampRun, ResampCut};
  assign sample_held   = samp_valid && !samp_start && !samp_cut;

  i_resamp_state :
  assert property (@(posedge clk) !rst_n || (resamp_state <= ResampDrain &&
      (resamp_state != ResampIdle || !samp_valid) &&
      (resamp_state != ResampDrain || !samp_valid || samp_cut) &&
      (!(samp_valid && samp_cut) || resamp_state == ResampDrain) &&
      !(samp_valid && samp_start && (samp_cut || samp_last)) &&
      !(samp_valid && samp_cut && samp_last) &&
      (!(samp_valid && samp_start) || resamp_state inside {ResampRun, ResampCut})));

  i_taken :
  assert property (@(posedge clk) !rst_n || (taken_valid == (resamp_state == ResampCheck ||
      (samp_valid && samp_start) || (resamp_state == ResampIdle && ev_cut_burst))));

  i_taken_record :
  assert property (@(posedge clk) !rst_n || !taken_valid ||
      (taken.seq == resamp_seq && taken.length == resamp_length && taken.fed == '0 && !taken.cut));

  i_open :
  assert property (@(posedge clk) !rst_n || (resamp_open == (resamp_active ||
      (resamp_state == ResampIdle && ev_cut_burst) ||
      (resamp_state == ResampDrain && samp_valid))));

  i_taken_counts :
  assert property (@(posedge clk) !rst_n || !taken_valid ||
      (loaded == '0 && delivered == '0 && issued <= resamp_length));

  i_check_clear :
  assert property (@(posedge clk) !rst_n || resamp_state != ResampCheck ||
      (issued == '0 && loaded == '0 && delivered == '0 && !samp_valid));

  i_feeding :
  assert property (@(posedge clk) !rst_n || !feeding || ((out_count != '0) &&
      out_state != OutIdle &&
      out_q[tail].seq == resamp_seq && out_q[tail].length == resamp_length &&
      out_q[tail].fed == delivered && delivered < resamp_length &&
      out_q[tail].cut == (samp_valid && samp_cut && !ev_cut_burst)));

  i_loaded :
  assert property (@(posedge clk) !rst_n ||
      !(feeding && resamp_state inside {ResampRun, ResampCut}) ||
      (loaded == delivered + LengthW'(sample_held) && loaded <= issued &&
      issued <= resamp_length));

  i_last :
  assert property (@(posedge clk) !rst_n || !sample_held ||
      (samp_last == (loaded == resamp_length)));

  i_flight :
  assert property (@(posedge clk) !rst_n || resamp_state != ResampRun ||
      (2'(issued - loaded) == in_flight && in_flight <= 2'd2 && results <= in_flight &&
      owed == in_flight - results && 16'(issued - loaded) <= 16'd2));

  // invariants of the output unit
  logic [LengthW-1:0] in_rotator;
  logic [  BeatW-1:0] loaded_beats;

  assign in_rotator = LengthW'(rotating || pending);
  assign loaded_beats = (out_state == OutHeader) ? BeatW'(header_index) :
      BeatW'(HeaderBeats) + BeatW'(out_q[tail].fed) - BeatW'(in_rotator);

  i_out_count :
  assert property (@(posedge clk) !rst_n || (out_state <= OutBody &&
      out_count == 2'(out_state != OutIdle) + 2'(bb_valid && bb_last) &&
      (!bb_valid || !bb_user[UserAbort] || bb_last) && !(rotating && pending) &&
      (!bb_valid || !bb_user[UserStart] || (!bb_last && !bb_user[UserAbort] &&
      out_state == OutHeader && header_index == 3'd1)) &&
      (out_state != OutIdle || !(rotating || pending)) && (rotating == (rotator_age != '0)) &&
      rotator_age <= 5'(CordicLatency)));

  i_out_tail :
  assert property (@(posedge clk) !rst_n || out_state == OutIdle ||
      ((out_state != OutHeader || (header_seq == out_q[tail].seq &&
      header_length == out_q[tail].length && out_q[tail].fed == in_rotator)) &&
      (!(rotating || pending) || pending_last == (out_q[tail].fed == out_q[tail].length)) &&
      (out_state != OutBody || out_q[tail].fed - in_rotator < out_q[tail].length) &&
      (feeding || (out_q[tail].fed == out_q[tail].length && !out_q[tail].cut))));

  i_framing :
  assert property (@(posedge clk) !rst_n || ((!in_burst || (beat != '0)) &&
      (out_count != '0 || !in_burst)));

  i_out_beats :
  assert property (@(posedge clk) !rst_n || out_state == OutIdle || out_count != 2'd1 ||
      (loaded_beats >= BeatW'(bb_valid) && emitted == loaded_beats - BeatW'(bb_valid) &&
      (!bb_valid || out_state != OutHeader || ((bb_user[UserStart] == (header_index == 3'd1)) &&
      (header_index != 3'd1 || bb_data[SeqW-1:0] == header_seq) &&
      (header_index != 3'd3 || bb_data[LengthW-1:0] == header_length)))));

  i_out_final :
  assert property (@(posedge clk) !rst_n || !(bb_valid && bb_last) || (in_burst &&
      (out_count == 2'd1 || (out_state == OutHeader && header_index == '0)) &&
      (bb_user[UserAbort] ? (out_q[0].cut && beat >= BeatW'(HeaderBeats)) :
      (!out_q[0].cut && beat == BeatW'(HeaderBeats) + BeatW'(out_q[0].length) - 1'b1))));

  i_out_cut :
  assert property (@(posedge clk) !rst_n || !(out_state == OutIdle || out_count == 2'd2) ||
      (out_count == '0) || (out_q[0].cut == (bb_valid && bb_user[UserAbort])));

endmodule
