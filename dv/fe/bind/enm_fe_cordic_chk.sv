module enm_fe_cordic_chk
  import enm_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic busy,
    input logic done
);

  // cycles since the last start, saturating
  localparam int unsigned SinceMax = CordicLatency + 1;

  int unsigned since_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_start <= SinceMax;
    end else if (start) begin
      since_start <= 1;
    end else if (since_start < SinceMax) begin
      since_start <= since_start + 1;
    end
  end

  a_done_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && start ##1 !start [* CordicLatency - 1] |=> done);

  a_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> since_start == CordicLatency);

  a_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy);

endmodule

bind enm_fe_cordic enm_fe_cordic_chk u_cordic_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .start(start),
    .busy (busy),
    .done (done)
);
