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
    input logic [TimeW-1:0] bb_count,
    input logic bb_stale,
    input logic count_load,
    input logic [TimeW-1:0] count_value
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

  // sample numbering, from 0 after reset or the loaded value, one up for each completed sample
  logic [TimeW-1:0] count_expect;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_expect <= '0;
    end else if (count_load) begin
      count_expect <= count_value;
    end else if (filter_done) begin
      count_expect <= count_expect + 1'b1;
    end
  end

  a_count_next :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && filter_done |=> bb_count == $past(
      count_expect
  ));

  // A sample is stale when a load meets its completion or its wait on the output, and
  // otherwise not.
  a_stale_completion :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && filter_done |=> bb_stale == $past(
      count_load
  ));

  a_stale_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && bb_valid && !bb_ready && count_load |=> bb_stale);

  a_stale_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && bb_valid && !bb_ready && !count_load |=> $stable(
      bb_stale
  ));

  // the rule that the ring proof assumes: a stale sample only after a load, and before the first
  // sample of the new numbering
  logic loaded;
  logic fresh_taken;

  always_ff @(posedge clk) begin
    loaded <= rst_n && (loaded || count_load);
    if (!rst_n || count_load) begin
      fresh_taken <= 1'b0;
    end else if (bb_valid && bb_ready && !bb_stale) begin
      fresh_taken <= 1'b1;
    end
  end

  a_stale_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && bb_valid && bb_stale |-> loaded && !fresh_taken);

  c_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) ev_overrun);

  c_output_stall :
  cover property (@(posedge clk) disable iff (!rst_n) bb_valid && !bb_ready && fifo_full);

  c_stale_taken :
  cover property (@(posedge clk) disable iff (!rst_n) bb_valid && bb_ready && bb_stale);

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
    .bb_count(bb.count),
    .bb_stale(bb.stale),
    .count_load(ctrl.count_load),
    .count_value(ctrl.count_value)
);
