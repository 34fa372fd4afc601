module enm_fe_resamp_chk
  import enm_fe_pkg::*;
#(
    parameter int unsigned Taps = 10
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic rec_valid,
    input logic rec_ready,
    input logic [PosW-1:0] rec_start,
    input logic [StepW-1:0] rec_step,
    input logic [LengthW-1:0] rec_length,
    input logic [TimeW-1:0] newest,
    input logic [FillW-1:0] fill,
    input logic written_pulse,
    input logic [2:0] state,
    input logic flush,
    input logic shift,
    input logic [TimeW-1:0] win_next,
    input logic [SampleW-1:0] head,
    input logic wants_sample,
    input logic win_readable,
    input logic win_stale,
    input logic ring_cut,
    input logic drop,
    input logic go,
    input logic [FracW-1:0] mu,
    input logic rd_req,
    input logic rd_gnt,
    input logic rd_rvalid,
    input logic [RingWordW-1:0] rd_rdata,
    input logic [TimeW-1:0] fetch_count,
    input logic fetch_pair,
    input logic [2:0] fetch_level,
    input logic fetch_readable,
    input logic fetch_partner,
    input logic fetch_in_flight,
    input logic fetch_tag_odd,
    input logic fetch_tag_pair,
    input logic w_set,
    input logic w_valid,
    input logic w_take,
    input logic samp_valid,
    input logic samp_ready,
    input logic samp_start,
    input logic samp_last,
    input logic samp_cut,
    input logic [SampleW-1:0] samp_data,
    input logic [LengthW-1:0] samp_delivered,
    input logic ev_cut_burst,
    input logic burst_busy
);

  localparam int unsigned PosFullW = TimeW + StepFrac;
  localparam int unsigned AgeW = TimeW + 2;
  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateCheck = 3'd1;
  localparam logic [2:0] StateRun = 3'd2;
  localparam logic [2:0] StateCut = 3'd3;

  // newest and fill are passed in, so that an assertion uses their sampled values
  function automatic logic readable(input logic [TimeW-1:0] count, input logic [TimeW-1:0] top,
                                    input logic [FillW-1:0] held);
    logic [TimeW-1:0] age;
    logic [FillW-1:0] limit;
    age   = top - count;
    limit = (held < FillW'(RingSafe)) ? held : FillW'(RingSafe);
    return !age[TimeW-1] && (age < TimeW'(limit));
  endfunction

  function automatic logic written(input logic [TimeW-1:0] count, input logic [TimeW-1:0] top);
    logic [TimeW-1:0] age;
    age = top - count;
    return !age[TimeW-1];
  endfunction

  logic rec_fire;
  logic samp_fire;
  assign rec_fire  = rec_valid && rec_ready;
  assign samp_fire = samp_valid && samp_ready;

  // own position and window count per record
  logic [PosFullW-1:0] position;
  logic [StepW-1:0] step;
  logic [LengthW-1:0] length;
  logic [TimeW-1:0] entry_count;

  always_ff @(posedge clk) begin
    if (rec_fire) begin
      position <= {rec_start, (StepFrac - FracW)'(0)};
      step <= rec_step;
      length <= rec_length;
      entry_count <= rec_start[PosW-1:FracW] - TimeW'(Taps / 2 - 1);
    end else begin
      if (go) begin
        position <= position + PosFullW'(step);
      end
      if (shift) begin
        entry_count <= entry_count + 1'b1;
      end
    end
  end

  // ring rule on every sample entering the window and on every read
  a_entry_readable :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift |-> readable(entry_count, newest, fill));

  a_entry_count :
  assert property (@(posedge clk) disable iff (!rst_n) shift |-> win_next == entry_count);

  a_read_readable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req && rd_gnt |-> readable(fetch_count, newest, fill));

  a_read_partner :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req && rd_gnt && fetch_pair |-> !fetch_count[0] && written(
      fetch_count + 1'b1, newest
  ));

  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req && rd_gnt |-> ##RingRdLatency rd_rvalid);

  a_read_returned :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rvalid |-> $past(
      rd_req && rd_gnt, RingRdLatency
  ));

  a_buffer_level :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_level <= 3'd4);

  // samples fetched from the ring, in order, as the ring returned them
  localparam int unsigned FetchDepth = 8;
  localparam int unsigned FetchPtrW = $clog2(FetchDepth);

  logic [TimeW-1:0] fetched_count[FetchDepth];
  logic [SampleW-1:0] fetched_data[FetchDepth];
  logic [FetchPtrW-1:0] fetched_rd;
  logic [FetchPtrW-1:0] fetched_wr;
  logic [FetchPtrW:0] fetched_level;
  logic [TimeW-1:0] read_count;
  logic read_pair;

  always_ff @(posedge clk) begin
    if (rd_req && rd_gnt) begin
      read_count <= fetch_count;
      read_pair  <= fetch_pair;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || rec_fire) begin
      fetched_rd <= '0;
      fetched_wr <= '0;
      fetched_level <= '0;
    end else begin
      if (rd_rvalid) begin
        fetched_count[fetched_wr] <= read_count;
        fetched_data[fetched_wr] <= read_count[0] ? rd_rdata[RingWordW-1:SampleW] :
            rd_rdata[SampleW-1:0];
        if (read_pair) begin
          fetched_count[fetched_wr+1'b1] <= read_count + 1'b1;
          fetched_data[fetched_wr+1'b1] <= rd_rdata[RingWordW-1:SampleW];
        end
      end
      fetched_wr <= fetched_wr + FetchPtrW'(rd_rvalid) + FetchPtrW'(rd_rvalid && read_pair);
      fetched_rd <= fetched_rd + FetchPtrW'(shift);
      fetched_level <= fetched_level + (FetchPtrW + 1)'(rd_rvalid) +
          (FetchPtrW + 1)'(rd_rvalid && read_pair) - (FetchPtrW + 1)'(shift);
    end
  end

  // a sample enters the window exactly as the ring returned it for its count
  a_entry_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift |-> fetched_level != '0 && fetched_count[fetched_rd] == win_next &&
      fetched_data[fetched_rd] == head);

  // true age of the next window sample: the signed difference when the record is taken,
  // then one more for every sample written and one less for every sample taken
  logic signed [AgeW-1:0] age_q;
  logic signed [AgeW-1:0] win_age;
  logic signed [AgeW-1:0] fetch_age;
  logic signed [AgeW-1:0] limit_age;
  logic [3:0] fetch_ahead;
  logic [TimeW-1:0] first_age;
  logic in_burst;

  assign first_age = newest - (rec_start[PosW-1:FracW] - TimeW'(Taps / 2 - 1));

  always_ff @(posedge clk) begin
    if (rec_fire) begin
      age_q <= AgeW'($signed(first_age));
    end else begin
      age_q <= win_age - AgeW'(shift);
    end
  end

  assign win_age = age_q + AgeW'(written_pulse);
  assign fetch_ahead = 4'(fetch_level) + (!fetch_in_flight ? 4'd0 :
      (!fetch_tag_odd && fetch_tag_pair) ? 4'd2 : 4'd1);
  assign fetch_age = win_age - AgeW'(fetch_ahead);
  assign limit_age = AgeW'((fill < FillW'(RingSafe)) ? fill : FillW'(RingSafe));
  assign in_burst = (state == StateCheck) || (state == StateRun);

  // the modular compares of the window and the fetch give the answer of the true age
  a_window_age :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_burst |-> win_readable == (win_age >= 0 && win_age < limit_age) &&
      win_stale == (win_age >= limit_age));

  a_fetch_age :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == StateRun |-> fetch_readable == (fetch_age >= 0 && fetch_age < limit_age) &&
      fetch_partner == (fetch_age >= 1 && fetch_age < limit_age));

  // A sample is overwritten in the ring once the sample 8,192 counts later has completed
  // its word, which is the later sample itself for an odd count and its odd partner for
  // an even one.
  logic overwritten;

  assign overwritten = win_age >= $signed(AgeW'(RingSamples) + AgeW'(!win_next[0]));

  // a burst is cut, and a record dropped, no later than when it needs an overwritten sample
  a_cut_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == StateRun && wants_sample && overwritten |-> ring_cut ##1 state == StateCut);

  a_drop_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == StateCheck && overwritten |-> drop ##1 (state == StateIdle && ev_cut_burst));

  // after a ring cut, only the sample in the beat register, or loaded into it in the cycle
  // of the cut, goes out before the cut beat
  logic cut_open;
  logic cut_sample_sent;

  always_ff @(posedge clk) begin
    if (!rst_n || !burst_busy) begin
      cut_open <= 1'b0;
      cut_sample_sent <= 1'b0;
    end else if (ring_cut && !cut_open) begin
      cut_open <= 1'b1;
      cut_sample_sent <= 1'b0;
    end else if (cut_open && samp_fire && !samp_start && !samp_cut) begin
      cut_sample_sent <= 1'b1;
    end
  end

  a_cut_prompt :
  assert property (@(posedge clk) disable iff (!rst_n)
      cut_open && samp_fire && !samp_start && !samp_cut |-> !cut_sample_sent);

  // the interpolator's flush, once raised, lasts three cycles, and covers the two cycles
  // after reset
  a_flush_hold :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(flush) |-> flush [* 3]);

  a_flush_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> flush ##1 flush);

  // the window holds x_0 .. x_T-1 of the output at every start
  a_window_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      go |-> entry_count == position[PosFullW-1:StepFrac] + TimeW'(Taps / 2 + 1));

  a_fraction :
  assert property (@(posedge clk) disable iff (!rst_n) go |-> mu == position[StepFrac-1-:FracW]);

  a_tap_sum_taken :
  assert property (@(posedge clk) disable iff (!rst_n) w_set |-> !w_valid || w_take);

  // beats toward the output unit
  a_samp_hold :
  assert property (@(posedge clk) disable iff (!rst_n) samp_valid && !samp_ready |=> samp_valid);

  a_samp_stable :
  assert property (@(posedge clk) disable iff (!rst_n) samp_valid && !samp_ready |=> $stable(
      {samp_start, samp_last, samp_cut, samp_data, samp_delivered}
  ));

  a_samp_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      samp_valid |-> !(samp_start && samp_cut) && !(samp_last && (samp_start || samp_cut)));

  // every record ends in full, cut or dropped, exactly once
  logic open;
  logic started;
  logic full;
  logic [1:0] events;
  logic [LengthW-1:0] sent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= 1'b0;
      started <= 1'b0;
      full <= 1'b0;
      events <= '0;
      sent <= '0;
    end else begin
      if (rec_fire) begin
        open <= 1'b1;
        started <= 1'b0;
        full <= 1'b0;
        events <= '0;
        sent <= '0;
      end else if (!burst_busy) begin
        open <= 1'b0;
      end
      if (ev_cut_burst && !rec_fire && events != 2'd3) begin
        events <= events + 1'b1;
      end
      if (samp_fire && samp_start) begin
        started <= 1'b1;
      end
      if (samp_fire && !samp_start && !samp_cut) begin
        sent <= sent + 1'b1;
        if (samp_last) begin
          full <= 1'b1;
        end
      end
    end
  end

  a_one_record :
  assert property (@(posedge clk) disable iff (!rst_n) rec_fire |-> !burst_busy);

  a_record_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      open && !burst_busy |-> (full && events == 2'd0 && !ev_cut_burst) ||
      (!full && (events + 2'(ev_cut_burst)) == 2'd1));

  a_single_event :
  assert property (@(posedge clk) disable iff (!rst_n) events <= 2'd1);

  a_start_first :
  assert property (@(posedge clk) disable iff (!rst_n) samp_valid && !samp_start |-> started);

  a_start_once :
  assert property (@(posedge clk) disable iff (!rst_n) samp_fire && samp_start |-> !started);

  a_sample_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      samp_valid && !samp_start && !samp_cut |-> sent < length && samp_last == (sent == length - 1'b1));

  a_cut_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      samp_valid && samp_cut |-> samp_delivered == sent && sent < length && !full);

  a_nothing_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) full |-> !samp_valid || samp_start);

  a_no_start_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) rec_fire |-> enable);

endmodule

bind enm_fe_resamp enm_fe_resamp_chk #(
    .Taps(enm_fe_tables_pkg::FarrowTaps)
) u_resamp_chk (
    .clk(clk),
    .rst_n(rst_n),
    .enable(ctrl.enable),
    .rec_valid(rec.valid),
    .rec_ready(rec.ready),
    .rec_start(rec.rec.start),
    .rec_step(rec.rec.step),
    .rec_length(rec.rec.length),
    .newest(stat.newest),
    .fill(stat.fill),
    .written_pulse(stat.written),
    .state(state),
    .flush(flush),
    .shift(shift),
    .win_next(win_next),
    .head(head),
    .wants_sample(wants_sample),
    .win_readable(win_readable),
    .win_stale(win_stale),
    .ring_cut(ring_cut),
    .drop(drop),
    .go(go),
    .mu(frac[StepFrac-1-:FracW]),
    .rd_req(rd.req),
    .rd_gnt(rd.gnt),
    .rd_rvalid(rd.rvalid),
    .rd_rdata(rd.rdata),
    .fetch_count(u_fetch.next_count),
    .fetch_pair(u_fetch.take_pair),
    .fetch_level(u_fetch.count),
    .fetch_readable(u_fetch.next_readable),
    .fetch_partner(u_fetch.next_partner),
    .fetch_in_flight(u_fetch.in_flight),
    .fetch_tag_odd(u_fetch.tag_odd),
    .fetch_tag_pair(u_fetch.tag_pair),
    .w_set(u_farrow.w_set),
    .w_valid(u_farrow.w_valid),
    .w_take(u_farrow.w_take),
    .samp_valid(samp.valid),
    .samp_ready(samp.ready),
    .samp_start(samp.start),
    .samp_last(samp.last),
    .samp_cut(samp.cut),
    .samp_data({samp.sample_q, samp.sample_i}),
    .samp_delivered(samp.delivered),
    .ev_cut_burst(ctrl.ev_cut_burst),
    .burst_busy(ctrl.burst_busy)
);
