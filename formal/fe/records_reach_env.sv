// narrowed inputs of the reach task, which shorten the search for a trace from reset. Every
// trace they allow is also a trace of the proof tasks' model.
module enm_fe_records_reach_env
  import enm_fe_pkg::*;
  import enm_fe_sync_pkg::*;
(
    input logic clk,
    input logic first,
    input logic rst_free,
    input logic calc_done_free,
    input logic [SpanW-1:0] cluster_span,
    input logic [LengthW-1:0] rec_length_free
);

  assume_no_reset :
  assume property (@(posedge clk) first || rst_free);

  assume_calc_fast :
  assume property (@(posedge clk) calc_done_free);

  assume_span :
  assume property (@(posedge clk) cluster_span == SpanW'(1));

  assume_length_one :
  assume property (@(posedge clk) rec_length_free == LengthW'(1));

endmodule

bind enm_fe_records_formal enm_fe_records_reach_env u_reach_env (
    .clk(clk),
    .first(first_q),
    .rst_free(rst_free),
    .calc_done_free(calc_done_free),
    .cluster_span(cluster_span),
    .rec_length_free(rec_length_free)
);
