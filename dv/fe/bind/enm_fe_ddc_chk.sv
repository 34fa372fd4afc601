module enm_fe_ddc_chk
  import enm_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic adc_tvalid,
    input logic adc_tready,
    input logic [$clog2(AdcFifoDepth+1)-1:0] fifo_count,
    input logic fifo_push,
    input logic fifo_pop,
    input logic ev_overrun,
    input logic work,
    input logic mix_done,
    input logic filter_done,
    input logic bb_valid,
    input logic bb_ready,
    input logic [SampleW-1:0] bb_sample,
    input logic [TimeW-1:0] bb_count
);

  logic fifo_full;

  assign fifo_full = fifo_count == $bits(fifo_count)'(AdcFifoDepth);

  // Every antecedent also takes the sampled reset, because a reset released at a clock edge
  // is already high for disable iff at that edge while the design still saw it low.

  // converter stream
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !adc_tready);

  a_ready_out_of_reset :
  assert property (@(posedge clk) rst_n |-> adc_tready);

  // input fifo
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= $bits(
      fifo_count
  )'(AdcFifoDepth));

  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && fifo_push |-> !fifo_full);

  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && fifo_pop |-> fifo_count != '0);

  a_overrun_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) ev_overrun |-> $past(
      adc_tvalid && fifo_full
  ));

  a_full_drops :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && adc_tvalid && fifo_full |=> ev_overrun);

  // one sample in flight
  a_pop_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && fifo_pop |-> !work && !bb_valid);

  a_mix_in_work :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && mix_done |-> work);

  a_filter_free_output :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && filter_done |-> !bb_valid);

  // baseband stream
  a_bb_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && bb_valid && !bb_ready |=> bb_valid);

  a_bb_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && bb_valid && !bb_ready |=> $stable(
      {bb_sample, bb_count}
  ));

  c_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) ev_overrun);

  c_output_stall :
  cover property (@(posedge clk) disable iff (!rst_n) bb_valid && !bb_ready && fifo_full);

endmodule

bind enm_fe_ddc enm_fe_ddc_chk u_ddc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .adc_tvalid(s_adc.tvalid),
    .adc_tready(s_adc.tready),
    .fifo_count(fifo_count),
    .fifo_push(fifo_push),
    .fifo_pop(fifo_pop),
    .ev_overrun(ctrl.ev_overrun),
    .work(work_q),
    .mix_done(mix_done),
    .filter_done(filter_done),
    .bb_valid(bb.valid),
    .bb_ready(bb.ready),
    .bb_sample(bb.sample),
    .bb_count(bb.count)
);
