module enm_list_chk
  import enm_pkg::*;
#(
    parameter int unsigned NumEntries = ListSize - 1
) (
    input logic clk,
    input logic rst_n,

    input logic job_valid,
    input logic job_ready,
    input logic [BufW-1:0] job_buf_id,
    input logic [MaskW-1:0] job_mask,

    input logic fwd_start,
    input logic fwd_done,
    input logic trace_start,
    input logic trace_idle,
    input logic node_valid,
    input logic [StepW-1:0] node_step,
    input logic node_last,

    input logic word_valid,
    input logic [CandWordIdxW-1:0] word_index,
    input logic word_last,
    input logic [RankW-1:0] rank,
    input logic final_cand,
    input logic crc_valid,
    input logic crc_pass,

    input logic list_clear,
    input logic list_pop,
    input logic list_insert,
    input logic [NumEntries-1:0] list_valid,
    input logic [NumEntries-1:0][CumW-1:0] list_cum
);

  localparam logic [CandWordIdxW-1:0] LastWord = CandWordIdxW'(CandWords - 1);
  localparam logic [RankW-1:0] LastRank = RankW'(ListSize - 1);
  localparam int unsigned ListCountW = $clog2(NumEntries + 1);
  localparam logic [ListCountW-1:0] FullCount = ListCountW'(NumEntries);

  // candidate and job tracking
  logic verdict_due_q;
  logic fwd_seen_q;
  logic busy_q;
  logic [RankW-1:0] next_rank_q;
  logic [ListCountW-1:0] list_count;

  logic [1:0] list_ops;
  logic [ListCountW-1:0] list_count_grown;

  assign list_count = ListCountW'($countones(list_valid));
  assign list_ops   = 2'(list_clear) + 2'(list_pop) + 2'(list_insert);

  // previous cycle
  logic [BufW+MaskW-1:0] job_fields_q;
  logic [ListCountW-1:0] list_count_q;
  logic word_valid_q;
  logic word_last_q;
  logic [CandWordIdxW-1:0] word_index_q;
  logic [RankW-1:0] rank_q;

  always_ff @(posedge clk) begin
    job_fields_q <= {job_buf_id, job_mask};
    list_count_q <= list_count;
    word_valid_q <= word_valid;
    word_last_q <= word_last;
    word_index_q <= word_index;
    rank_q <= rank;
  end

  // a full list stays full on an insertion
  assign list_count_grown = (list_count_q == FullCount) ? list_count_q : list_count_q + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict_due_q <= 1'b0;
      fwd_seen_q <= 1'b0;
      busy_q <= 1'b0;
      next_rank_q <= '0;
    end else begin
      if (word_last) begin
        verdict_due_q <= 1'b1;
      end else if (crc_valid) begin
        verdict_due_q <= 1'b0;
      end

      if (job_valid && job_ready) begin
        busy_q <= 1'b1;
        fwd_seen_q <= 1'b0;
        next_rank_q <= '0;
      end else if (crc_valid && (crc_pass || final_cand)) begin
        busy_q <= 1'b0;
      end

      if (fwd_start) begin
        fwd_seen_q <= 1'b1;
      end

      if (crc_valid && !crc_pass) begin
        next_rank_q <= rank + 1'b1;
      end
    end
  end

  // job handshake
  ap_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready |=> job_valid && (job_fields_q == {job_buf_id, job_mask}));

  ap_job_one :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && job_ready |=> !job_ready);

  ap_job_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_ready == !busy_q);

  // core starts
  ap_fwd_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      fwd_start |-> trace_idle && busy_q && !fwd_seen_q);

  ap_trace_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) trace_start |-> trace_idle && fwd_seen_q);

  ap_node_last_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      node_valid |-> node_last == (node_step == '0));

  ap_fwd_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_done |-> fwd_seen_q);

  // candidate list
  for (genvar e = 1; e < NumEntries; e++) begin : g_entry
    ap_list_packed :
    assert property (@(posedge clk) disable iff (!rst_n) list_valid[e] |-> list_valid[e-1]);

    ap_list_sorted :
    assert property (@(posedge clk) disable iff (!rst_n)
        list_valid[e] |-> list_cum[e-1] <= list_cum[e]);
  end

  ap_list_single_op :
  assert property (@(posedge clk) disable iff (!rst_n) list_ops <= 2'd1);

  ap_list_pop_entry :
  assert property (@(posedge clk) disable iff (!rst_n) list_pop |-> list_valid[0]);

  ap_list_pop_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      list_pop |=> list_count + 1'b1 == list_count_q);

  ap_list_insert_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      list_insert |=> list_count == list_count_grown);

  ap_list_clear :
  assert property (@(posedge clk) disable iff (!rst_n) list_clear |=> list_valid == '0);

  // candidate words
  ap_word_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_valid && (!word_valid_q || word_last_q) |-> word_index == '0);

  ap_word_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_valid && !word_last |=> word_valid && (word_index == word_index_q + 1'b1));

  ap_word_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_valid |-> word_last == (word_index == LastWord));

  ap_word_range :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |-> word_index <= LastWord);

  ap_word_last_valid :
  assert property (@(posedge clk) disable iff (!rst_n) word_last |-> word_valid);

  ap_rank_stable :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid && !word_last |=> rank == rank_q);

  ap_rank_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_valid && (word_index == '0) |-> busy_q && (rank == next_rank_q));

  ap_final_rank :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_valid |-> final_cand == (rank == LastRank));

  // one verdict per candidate
  ap_verdict_after_words :
  assert property (@(posedge clk) disable iff (!rst_n) crc_valid |-> verdict_due_q);

  ap_words_after_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_valid && (word_index == '0) |-> !verdict_due_q);

endmodule

bind enm_list enm_list_chk u_list_chk (
    .clk(clk),
    .rst_n(rst_n),
    .job_valid(job.valid),
    .job_ready(job.ready),
    .job_buf_id(job.buf_id),
    .job_mask(job.mask),
    .fwd_start(trace.fwd_start),
    .fwd_done(trace.fwd_done),
    .trace_start(trace.trace_start),
    .trace_idle(trace.idle),
    .node_valid(trace.node_valid),
    .node_step(trace.node_step),
    .node_last(trace.node_last),
    .word_valid(cand.word_valid),
    .word_index(cand.word_index),
    .word_last(cand.word_last),
    .rank(cand.rank),
    .final_cand(cand.final_cand),
    .crc_valid(cand.crc_valid),
    .crc_pass(cand.crc_pass),
    .list_clear(list_clear),
    .list_pop(list_pop),
    .list_insert(offer_valid_q),
    .list_valid(list_valid),
    .list_cum(list_cum)
);
