module enm_fe_records_progress
  import enm_fe_pkg::*;
  import enm_fe_records_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // sync unit
    input logic take,
    input logic metric_ready,
    input logic [1:0] track_state,
    input logic sample_done,
    input logic sample_release,
    input logic [2:0] seq_state,
    input logic calc_start,
    input logic [1:0] calc_op,
    input logic calc_busy,
    input logic [8:0] calc_waited,
    input logic [1:0] calc_op_q,
    input logic calc_done,
    input logic pair_start,
    input logic pair_done,
    input logic age_start,
    input logic age_done,
    input logic [2:0] hist_state,
    input logic [2:0] hist_index,
    input logic [HistCountW-1:0] hist_count,

    // queue
    input logic push,
    input logic [SeqW-1:0] seq,
    input logic [1:0] queue_depth,
    input logic [SeqW-1:0] head_seq,
    input logic ev_cut_queue,
    input logic rec_valid,
    input logic rec_ready,
    input logic [SeqW-1:0] rec_seq,

    // resampler
    input logic burst_busy,
    input logic [2:0] resamp_state,
    input logic [SeqW-1:0] resamp_seq,
    input logic ev_cut_burst,
    input logic samp_valid,
    input logic samp_ready,
    input logic samp_start,

    // output unit and m_bb
    input logic [1:0] out_state,
    input logic [2:0] header_index,
    input logic [SeqW-1:0] header_seq,
    input logic rotating,
    input logic pending,
    input logic [4:0] rotator_age,
    input logic bb_valid,
    input logic bb_ready,
    input logic [31:0] bb_data,
    input logic [BbUserW-1:0] bb_user
);

  localparam int unsigned SinceW = 10;
  localparam int unsigned WaitW = 5;

  // state codes
  localparam logic [1:0] TrackIdle = 2'd0;
  localparam logic [1:0] TrackCompare = 2'd1;
  localparam logic [1:0] TrackUpdate = 2'd2;
  localparam logic [1:0] TrackWait = 2'd3;
  localparam logic [2:0] SeqIdle = 3'd0;
  localparam logic [2:0] SeqSpan = 3'd1;
  localparam logic [2:0] SeqEntry = 3'd2;
  localparam logic [2:0] SeqPair = 3'd3;
  localparam logic [2:0] SeqRecord = 3'd4;
  localparam logic [2:0] SeqPush = 3'd5;
  localparam logic [2:0] SeqAge = 3'd6;
  localparam logic [1:0] OpSpan = 2'd0;
  localparam logic [1:0] OpEntry = 2'd1;
  localparam logic [1:0] OpRecord = 2'd2;
  localparam logic [2:0] HistIdle = 3'd0;
  localparam logic [2:0] HistDistance = 3'd1;
  localparam logic [2:0] HistFit = 3'd2;
  localparam logic [2:0] HistStore = 3'd3;
  localparam logic [2:0] HistAgeDiff = 3'd4;
  localparam logic [2:0] HistAgeCheck = 3'd5;
  localparam logic [2:0] ResampIdle = 3'd0;
  localparam logic [2:0] ResampCheck = 3'd1;
  localparam logic [2:0] ResampRun = 3'd2;
  localparam logic [2:0] ResampCut = 3'd3;
  localparam logic [1:0] OutIdle = 2'd0;
  localparam logic [1:0] OutHeader = 2'd1;
  localparam logic [1:0] OutBody = 2'd2;

  // latest cycle, counted from the take, at which each step of a completion is entered
  localparam int unsigned SpanEnter = 4;
  localparam int unsigned EntryEnter = SpanEnter + CalcSpanCycles + 1;
  localparam int unsigned PairEnter = EntryEnter + CalcEntryMax + 1;
  localparam int unsigned PairCycles = 2 * HistDepth + 2;
  localparam int unsigned RecordEnter = PairEnter + PairCycles + 1;
  localparam int unsigned PushEnter = RecordEnter + CalcRecordMax + 1;
  localparam int unsigned AgeEnter = PushEnter + 1;

  // cycles since the last sample taken
  logic [SinceW-1:0] since;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since <= '1;
    end else if (take) begin
      since <= SinceW'(1);
    end else if (since != '1) begin
      since <= since + 1'b1;
    end
  end

  f_seq_idle_bound :
  assert property (@(posedge clk) !rst_n || seq_state == SeqIdle ||
      (since < SinceW'(SeqIdleBound)));

  f_ready_bound :
  assert property (@(posedge clk) !rst_n || metric_ready || (since < SinceW'(ReadyBound)));

  // invariants of the sample pipeline
  logic calc_step;
  logic [1:0] step_op;

  assign calc_step = seq_state inside {SeqSpan, SeqEntry, SeqRecord};
  assign step_op   = (seq_state == SeqSpan) ? OpSpan : (seq_state == SeqEntry) ? OpEntry : OpRecord;

  function automatic logic by_cycle(input int unsigned bound);
    return since <= SinceW'(bound);
  endfunction

  i_track :
  assert property (@(posedge clk) !rst_n || (
      (track_state != TrackCompare || since == SinceW'(1)) &&
      (track_state != TrackUpdate || since == SinceW'(2)) &&
      (!sample_done || (since == SinceW'(3) && track_state == TrackWait && seq_state == SeqIdle)) &&
      (!sample_release || (by_cycle(
      SeqIdleBound
  ) && track_state == TrackWait && seq_state == SeqIdle && !sample_done)) &&
      (track_state != TrackWait || seq_state != SeqIdle || sample_done || sample_release) &&
      (seq_state == SeqIdle || track_state == TrackWait) &&
      (track_state == TrackIdle || since != '1)));

  i_calc :
  assert property (@(posedge clk) !rst_n || (calc_step ?
      ((32'(calc_start) + 32'(calc_busy) + 32'(calc_done) == 1) &&
      (!calc_start || calc_op == step_op) && (!calc_busy || (calc_op_q == step_op &&
      calc_waited != '0 && calc_waited < ((calc_op_q == OpSpan) ? 9'(CalcSpanCycles) :
      (calc_op_q == OpEntry) ? 9'(CalcEntryMax) : 9'(CalcRecordMax))))) :
      (!calc_start && !calc_busy && !calc_done)));

  i_span :
  assert property (@(posedge clk) !rst_n || seq_state != SeqSpan || (
      (!calc_start || since == SinceW'(SpanEnter)) &&
      (!calc_busy || since == SinceW'(SpanEnter) + SinceW'(calc_waited)) &&
      (!calc_done || by_cycle(
      SpanEnter + CalcSpanCycles
  ))));

  i_entry :
  assert property (@(posedge clk) !rst_n || seq_state != SeqEntry || ((!calc_start || by_cycle(
      EntryEnter
  )) && (!calc_busy || since <= SinceW'(EntryEnter) + SinceW'(calc_waited)) &&
      (!calc_done || by_cycle(
      EntryEnter + CalcEntryMax
  ))));

  i_record :
  assert property (@(posedge clk) !rst_n || seq_state != SeqRecord || ((!calc_start || by_cycle(
      RecordEnter
  )) && (!calc_busy || since <= SinceW'(RecordEnter) + SinceW'(calc_waited)) &&
      (!calc_done || by_cycle(
      RecordEnter + CalcRecordMax
  ))));

  i_hist :
  assert property (@(posedge clk) !rst_n || (hist_state <= HistAgeCheck &&
      hist_count <= HistCountW'(HistDepth) &&
      (!(hist_state inside {HistDistance, HistFit}) || {1'b0, hist_index} < hist_count) &&
      ((seq_state == SeqPair) ?
      ((32'(pair_start) + 32'(hist_state inside {HistDistance, HistFit, HistStore}) +
      32'(pair_done) == 1) && !age_start && !age_done) :
      (seq_state == SeqAge) ?
      ((32'(age_start) + 32'(hist_state inside {HistAgeDiff, HistAgeCheck}) +
      32'(age_done) == 1) && !pair_start && !pair_done) :
      (hist_state == HistIdle && !pair_start && !pair_done && !age_start && !age_done))));

  i_pair :
  assert property (@(posedge clk) !rst_n || seq_state != SeqPair || ((!pair_start || by_cycle(
      PairEnter
  )) && (hist_state != HistDistance || since <= SinceW'(PairEnter + 1) + 2 * SinceW'(hist_index)) &&
      (hist_state != HistFit || since <= SinceW'(PairEnter + 2) + 2 * SinceW'(hist_index)) &&
      (hist_state != HistStore || since <= SinceW'(PairEnter + 1) + 2 * SinceW'(hist_count)) &&
      (!pair_done || by_cycle(
      PairEnter + PairCycles
  ))));

  i_push_age :
  assert property (@(posedge clk) !rst_n || ((seq_state != SeqPush || by_cycle(
      PushEnter
  )) && (seq_state != SeqAge || ((!age_start || by_cycle(
      AgeEnter
  )) && (hist_state != HistAgeDiff || by_cycle(
      AgeEnter + 1
  )) && (hist_state != HistAgeCheck || by_cycle(
      AgeEnter + 2
  )) && (!age_done || by_cycle(
      AgeEnter + 3
  )))) && seq_state <= SeqAge));

  // progress of a taken record to its first header beat while m_bb is ready
  logic pop;
  logic bb_start;
  logic start_armed;
  logic start_passed;
  logic [WaitW-1:0] start_wait;
  logic [SeqW-1:0] start_seq;
  logic push_armed;
  logic [WaitW-1:0] push_wait;
  logic [SeqW-1:0] push_seq;
  logic armed_dropped;

  assign pop = rec_valid && rec_ready;
  assign bb_start = bb_valid && bb_ready && bb_user[UserStart];
  assign armed_dropped = start_armed && !start_passed && ev_cut_burst;

  function automatic logic reached(input logic [SeqW-1:0] armed_seq);
    return (bb_start && bb_data[SeqW-1:0] == armed_seq) ||
        (armed_dropped && start_seq == armed_seq) || !bb_ready;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_armed  <= 1'b0;
      start_passed <= 1'b0;
      start_wait   <= '0;
    end else if (pop && bb_ready) begin
      start_armed <= 1'b1;
      start_passed <= 1'b0;
      start_wait <= WaitW'(1);
      start_seq <= rec_seq;
    end else if (start_armed) begin
      if (reached(start_seq)) begin
        start_armed <= 1'b0;
      end else if (start_wait != '1) begin
        start_wait <= start_wait + 1'b1;
      end
      if (samp_valid && samp_ready && samp_start) begin
        start_passed <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_armed <= 1'b0;
      push_wait  <= '0;
    end else if (push && (queue_depth == '0) && !burst_busy && bb_ready) begin
      push_armed <= 1'b1;
      push_wait  <= WaitW'(1);
      push_seq   <= seq;
    end else if (push_armed) begin
      if (reached(push_seq) || ev_cut_queue) begin
        push_armed <= 1'b0;
      end else if (push_wait != '1) begin
        push_wait <= push_wait + 1'b1;
      end
    end
  end

  f_start_bound :
  assert property (@(posedge clk) !rst_n || !start_armed || (start_wait <= WaitW'(StartBound)));

  f_push_start_bound :
  assert property (@(posedge clk) !rst_n || !push_armed || (push_wait <= WaitW'(PushStartBound)));

  // cycles until the output unit is idle with m_bb ready, for the last record it holds
  logic [WaitW-1:0] out_left;
  logic [WaitW-1:0] header_left;
  logic [WaitW-1:0] rotator_left;

  assign header_left  = (out_state == OutHeader) ? WaitW'(HeaderBeats) - WaitW'(header_index) : '0;
  assign rotator_left = rotating ? WaitW'(CordicLatency) - WaitW'(rotator_age) : '0;

  always_comb begin
    if (out_state == OutIdle) begin
      out_left = '0;
    end else if (header_left > rotator_left) begin
      out_left = header_left + 1'b1;
    end else begin
      out_left = rotator_left + 1'b1;
    end
  end

  i_resamp_idle_rotator :
  assert property (@(posedge clk) !rst_n || !(resamp_state == ResampIdle && rotating) ||
      rotator_age >= 5'd2);

  i_start_wait :
  assert property (@(posedge clk) !rst_n || !start_armed || (start_wait != '0 &&
      (start_passed ?
      (out_state == OutHeader && header_seq == start_seq &&
      ((header_index == '0 && !bb_valid && start_wait <= WaitW'(StartBound - 1)) ||
      (header_index == 3'd1 && bb_valid && bb_user[UserStart] &&
      bb_data[SeqW-1:0] == header_seq && start_wait <= WaitW'(StartBound)))) :
      (resamp_seq == start_seq &&
      {1'b0, start_wait} + {1'b0, out_left} <= (WaitW + 1)'(StartBound - 2) &&
      (start_wait == WaitW'(1) ? resamp_state == ResampCheck :
      ((samp_valid && samp_start && resamp_state inside {ResampRun, ResampCut}) ||
      (start_wait == WaitW'(2) && ev_cut_burst && resamp_state == ResampIdle)))))));

  i_push_wait :
  assert property (@(posedge clk) !rst_n || !push_armed || (push_wait != '0 &&
      (push_wait == WaitW'(1) ? (queue_depth == 2'd1 && head_seq == push_seq &&
      resamp_state == ResampIdle && !(start_armed && start_seq == push_seq)) :
      (ev_cut_queue || (start_armed && start_seq == push_seq &&
      start_wait + 1'b1 == push_wait)))));

endmodule
