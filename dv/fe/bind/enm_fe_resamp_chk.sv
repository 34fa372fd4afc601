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
    input logic shift,
    input logic [TimeW-1:0] win_next,
    input logic go,
    input logic [FracW-1:0] mu,
    input logic rd_req,
    input logic rd_gnt,
    input logic rd_rvalid,
    input logic [TimeW-1:0] fetch_count,
    input logic fetch_pair,
    input logic [2:0] fetch_level,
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

  function automatic logic readable(input logic [TimeW-1:0] count);
    logic [TimeW-1:0] age;
    logic [FillW-1:0] limit;
    age   = newest - count;
    limit = (fill < FillW'(RingSafe)) ? fill : FillW'(RingSafe);
    return !age[TimeW-1] && (age < TimeW'(limit));
  endfunction

  function automatic logic written(input logic [TimeW-1:0] count);
    logic [TimeW-1:0] age;
    age = newest - count;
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
  assert property (@(posedge clk) disable iff (!rst_n) shift |-> readable(entry_count));

  a_entry_count :
  assert property (@(posedge clk) disable iff (!rst_n) shift |-> win_next == entry_count);

  a_read_readable :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req && rd_gnt |-> readable(fetch_count));

  a_read_partner :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req && rd_gnt && fetch_pair |-> !fetch_count[0] && written(
      fetch_count + 1'b1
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
    .shift(shift),
    .win_next(win_next),
    .go(go),
    .mu(frac[StepFrac-1-:FracW]),
    .rd_req(rd.req),
    .rd_gnt(rd.gnt),
    .rd_rvalid(rd.rvalid),
    .fetch_count(u_fetch.next_count),
    .fetch_pair(u_fetch.take_pair),
    .fetch_level(u_fetch.count),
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
