module enm_fe_sync
  import enm_fe_pkg::*;
  import enm_fe_sync_pkg::*;
(
    input logic clk,
    input logic rst_n,
    enm_fe_metric_if.sink metric,
    enm_fe_rec_if.source rec,
    enm_fe_ctrl_if.sync ctrl
);

  typedef enum logic [2:0] {
    SeqIdle   = 3'd0,
    SeqSpan   = 3'd1,
    SeqEntry  = 3'd2,
    SeqPair   = 3'd3,
    SeqRecord = 3'd4,
    SeqPush   = 3'd5,
    SeqAge    = 3'd6
  } seq_state_e;

  seq_state_e state;
  logic enable;

  // tracking
  logic sample_release;
  logic cands_clear;
  logic sample_done;
  logic sample_first;
  logic sample_complete;
  logic [TimeW-1:0] age_base;
  logic has_arrival;
  logic [CandCountW-1:0] cand_count;
  cand_t [NumCands-1:0] cands;

  // registers copied at a completion or at the start of detection
  logic copy_take;
  format_t [NumClasses-1:0] copy_formats;
  logic [TolW-1:0] copy_tol;
  logic [KW-1:0] copy_k;
  logic [PhaseW-1:0] copy_carrier;
  logic [RatioW-1:0] copy_ratio;

  // arithmetic
  logic calc_start;
  calc_op_e calc_op;
  logic calc_done;
  logic [NumClasses-1:0] class_used;
  logic [NumClasses-1:0][BoundW-1:0] class_low;
  logic [NumClasses-1:0][BoundW-1:0] class_high;
  logic [BoundW-1:0] age_span;
  entry_t new_entry;
  record_t record;

  // history
  logic pair_start;
  logic pair_done;
  logic pair_found;
  logic [ClassW-1:0] pair_class;
  entry_t pair_entry;
  logic age_start;
  logic age_done;

  logic push;
  logic [SeqW-1:0] seq;

  assign enable = ctrl.enable;

  enm_fe_sync_track u_track (
      .clk(clk),
      .rst_n(rst_n),
      .metric(metric),
      .enable(enable),
      .cluster_span(ctrl.cluster_span),
      .sample_release(sample_release),
      .cands_clear(cands_clear),
      .sample_done(sample_done),
      .sample_first(sample_first),
      .sample_complete(sample_complete),
      .age_base(age_base),
      .has_arrival(has_arrival),
      .cand_count(cand_count),
      .cands(cands)
  );

  // register copy
  assign copy_take = (state == SeqIdle) && sample_done && (sample_first || sample_complete);

  always_ff @(posedge clk) begin
    if (copy_take) begin
      copy_formats <= ctrl.formats;
      copy_tol     <= ctrl.doppler_tol;
      copy_k       <= ctrl.replica_k;
      copy_carrier <= ctrl.carrier_inc;
      copy_ratio   <= ctrl.ref_ratio;
    end
  end

  // sequencer, one sample and its completion at a time
  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      state <= SeqIdle;
    end else begin
      unique case (state)
        SeqIdle: begin
          if (sample_done) begin
            state <= (sample_first || sample_complete) ? SeqSpan : SeqAge;
          end
        end
        SeqSpan: begin
          if (calc_done) begin
            state <= (sample_complete && has_arrival) ? SeqEntry : SeqAge;
          end
        end
        SeqEntry: begin
          if (calc_done) begin
            state <= SeqPair;
          end
        end
        SeqPair: begin
          if (pair_done) begin
            state <= pair_found ? SeqRecord : SeqAge;
          end
        end
        SeqRecord: begin
          if (calc_done) begin
            state <= SeqPush;
          end
        end
        SeqPush: state <= SeqAge;
        SeqAge: begin
          if (age_done) begin
            state <= SeqIdle;
          end
        end
        default: state <= SeqIdle;
      endcase
    end
  end

  // start pulses, one cycle after the state is entered
  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      calc_start     <= 1'b0;
      calc_op        <= OpSpan;
      pair_start     <= 1'b0;
      age_start      <= 1'b0;
      sample_release <= 1'b0;
    end else begin
      calc_start     <= 1'b0;
      pair_start     <= 1'b0;
      age_start      <= 1'b0;
      sample_release <= 1'b0;
      unique case (state)
        SeqIdle: begin
          if (sample_done) begin
            calc_start <= sample_first || sample_complete;
            calc_op    <= OpSpan;
            age_start  <= !(sample_first || sample_complete);
          end
        end
        SeqSpan: begin
          if (calc_done) begin
            calc_start <= sample_complete && has_arrival;
            calc_op    <= OpEntry;
            age_start  <= !(sample_complete && has_arrival);
          end
        end
        SeqEntry: pair_start <= calc_done;
        SeqPair: begin
          if (pair_done) begin
            calc_start <= pair_found;
            calc_op    <= OpRecord;
            age_start  <= !pair_found;
          end
        end
        SeqPush:  age_start <= 1'b1;
        SeqAge:   sample_release <= age_done;
        default:  ;
      endcase
    end
  end

  assign cands_clear = (state == SeqAge) && age_done && sample_complete;
  assign push = enable && (state == SeqPush);

  // sequence number, kept over a disable
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq <= '0;
    end else if (push) begin
      seq <= seq + 1'b1;
    end
  end

  enm_fe_sync_calc u_calc (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .op_start(calc_start),
      .op(calc_op),
      .op_done(calc_done),
      .formats(copy_formats),
      .doppler_tol(copy_tol),
      .replica_k(copy_k),
      .carrier_inc(copy_carrier),
      .ref_ratio(copy_ratio),
      .cand_count(cand_count),
      .cands(cands),
      .pair_entry(pair_entry),
      .pair_class(pair_class),
      .seq(seq),
      .class_used(class_used),
      .class_low(class_low),
      .class_high(class_high),
      .age_span(age_span),
      .new_entry(new_entry),
      .record(record)
  );

  enm_fe_sync_hist u_hist (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .class_used(class_used),
      .class_low(class_low),
      .class_high(class_high),
      .age_span(age_span),
      .pair_start(pair_start),
      .new_entry(new_entry),
      .pair_done(pair_done),
      .pair_found(pair_found),
      .pair_class(pair_class),
      .pair_entry(pair_entry),
      .age_start(age_start),
      .age_base(age_base),
      .age_done(age_done),
      .ev_unpaired(ctrl.ev_unpaired),
      .count(ctrl.hist_count)
  );

  enm_fe_sync_queue u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .push(push),
      .push_record(record),
      .rec(rec),
      .depth(ctrl.queue_depth),
      .ev_sync(ctrl.ev_sync),
      .ev_busy(ctrl.ev_busy),
      .ev_cut(ctrl.ev_cut_queue)
  );

endmodule
