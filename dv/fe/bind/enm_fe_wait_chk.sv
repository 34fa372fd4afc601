module enm_fe_wait_chk
  import enm_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic [RepLenW-1:0] replica_len,
    input logic sample_valid,
    input logic corr_ready
);

  // the sample in work and one cluster completion of the sync unit
  localparam int unsigned WorkExtra = 41;
  localparam int unsigned CompletionMax = 595;

  logic   waiting;
  longint wait_run;
  longint wait_max;
  longint waits;

  assign waiting = rst_n && sample_valid && !corr_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_run <= 0;
      wait_max <= 0;
      waits <= 0;
    end else if (waiting) begin
      wait_run <= wait_run + 1;
      if (wait_run == 0) waits <= waits + 1;
      if (wait_run + 1 > wait_max) wait_max <= wait_run + 1;
    end else begin
      wait_run <= 0;
    end
  end

  a_corr_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      waiting |-> wait_run < longint'(replica_len) + WorkExtra + CompletionMax);

  c_corr_wait_long :
  cover property (@(posedge clk) disable iff (!rst_n) wait_run > longint'(replica_len) / 2);

  // a test that must hold samples back names itself with +CORR_WAIT
  final begin
    if (waits != 0) begin
      $display("correlator wait: %0d cycles worst over %0d waits, bound %0d", wait_max, waits,
               longint'(replica_len) + WorkExtra + CompletionMax);
    end
    if ($test$plusargs("CORR_WAIT") && waits == 0) begin
      $error("correlator wait: the ring never held a sample back");
    end
  end

endmodule

bind enm_fe_top enm_fe_wait_chk u_wait_chk (
    .clk(clk),
    .rst_n(rst_n),
    .enable(ctrl_if.enable),
    .replica_len(ctrl_if.replica_len),
    .sample_valid(bb_if.valid),
    .corr_ready(stat_if.corr_ready)
);
