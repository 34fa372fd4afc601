// formal stand-in for the sync calculator: no arithmetic, free results, and op_done within the
// calculator's latency bound when the harness asks for bounded waits
module enm_fe_sync_calc
  import enm_fe_pkg::*;
  import enm_fe_sync_pkg::*;
  import enm_fe_records_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic op_start,
    input calc_op_e op,
    output logic op_done,

    input format_t [NumClasses-1:0] formats,
    input logic [TolW-1:0] doppler_tol,
    input logic [KW-1:0] replica_k,
    input logic [PhaseW-1:0] carrier_inc,
    input logic [RatioW-1:0] ref_ratio,

    input logic  [CandCountW-1:0] cand_count,
    input cand_t [  NumCands-1:0] cands,

    input entry_t pair_entry,
    input logic [ClassW-1:0] pair_class,
    input logic [SeqW-1:0] seq,

    output logic [NumClasses-1:0] class_used,
    output logic [NumClasses-1:0][BoundW-1:0] class_low,
    output logic [NumClasses-1:0][BoundW-1:0] class_high,
    output logic [BoundW-1:0] age_span,
    output entry_t new_entry,
    output record_t record
);

  localparam int unsigned WaitW = 9;

  logic busy;
  logic [WaitW-1:0] waited;
  logic [WaitW-1:0] limit;
  calc_op_e op_q;
  logic finish;

  always_comb begin
    unique case (op_q)
      OpSpan:  limit = WaitW'(CalcSpanCycles);
      OpEntry: limit = WaitW'(CalcEntryMax);
      default: limit = WaitW'(CalcRecordMax);
    endcase
  end

  // waited counts the cycles since op_start, so op_done comes at most limit cycles after it
  assign finish = enm_fe_records_formal.calc_done_free ||
      (enm_fe_records_formal.calc_bounded && (waited >= limit - 1'b1));

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      busy    <= 1'b0;
      op_done <= 1'b0;
    end else begin
      op_done <= 1'b0;
      if (busy) begin
        if (finish) begin
          busy    <= 1'b0;
          op_done <= 1'b1;
        end else begin
          waited <= waited + 1'b1;
        end
      end else if (op_start) begin
        busy   <= 1'b1;
        waited <= WaitW'(1);
        op_q   <= op;
      end
    end
  end

  // results
  assign class_used = enm_fe_records_formal.class_used_free;
  assign class_low  = enm_fe_records_formal.class_low_free;
  assign class_high = enm_fe_records_formal.class_high_free;
  assign age_span   = enm_fe_records_formal.age_span_free;

  always_comb begin
    new_entry = '0;
    new_entry.count = enm_fe_records_formal.entry_count_free;
  end

  // the record carries its sequence number, and the fields that steer the resampler are free
  always_comb begin
    record = '0;
    record.cls = enm_fe_records_formal.rec_class_free;
    record.seq = seq;
    record.step = enm_fe_records_formal.rec_step_free;
    record.start = enm_fe_records_formal.rec_start_free;
    record.length = enm_fe_records_formal.rec_length_free;
  end

endmodule
