module enm_fe_ring_chk
  import enm_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [1:0] slot,
    input logic accept,
    input logic sample_odd,
    input logic [TimeW-1:0] sample_count,
    input logic corr_ready,
    input logic count_load,
    input logic ram_en,
    input logic ram_we,
    input logic write_word,
    input logic corr_req,
    input logic corr_gnt,
    input logic corr_rvalid,
    input logic resamp_req,
    input logic resamp_gnt,
    input logic resamp_rvalid,
    input logic written,
    input logic [TimeW-1:0] newest,
    input logic [FillW-1:0] fill
);

  // slot frame
  a_slot_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> slot == $past(slot) + 2'd1);

  a_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n) write_word |-> slot == 2'd1);

  a_corr_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_gnt |-> corr_req && (slot == 2'd0 || slot == 2'd2));

  a_resamp_slot :
  assert property (@(posedge clk) disable iff (!rst_n) resamp_gnt |-> resamp_req && slot == 2'd3);

  a_corr_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_req && (slot == 2'd0 || slot == 2'd2) |-> corr_gnt);

  a_resamp_granted :
  assert property (@(posedge clk) disable iff (!rst_n) resamp_req && slot == 2'd3 |-> resamp_gnt);

  // one access a cycle on the ram port
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {write_word, corr_gnt, resamp_gnt}
  ));

  a_port_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_en |-> (ram_we ? write_word : (corr_gnt || resamp_gnt)));

  a_port_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_word || corr_gnt || resamp_gnt |-> ram_en);

  // read data latency
  a_corr_latency :
  assert property (@(posedge clk) disable iff (!rst_n) corr_gnt |-> ##RingRdLatency corr_rvalid);

  a_corr_returns :
  assert property (@(posedge clk) disable iff (!rst_n) corr_rvalid |-> $past(
      corr_gnt, RingRdLatency
  ));

  a_resamp_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      resamp_gnt |-> ##RingRdLatency resamp_rvalid);

  a_resamp_returns :
  assert property (@(posedge clk) disable iff (!rst_n) resamp_rvalid |-> $past(
      resamp_gnt, RingRdLatency
  ));

  // flow control
  a_accept_ready :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> corr_ready);

  a_odd_writes :
  assert property (@(posedge clk) disable iff (!rst_n) accept && sample_odd |-> write_word);

  a_written_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 written == $past(accept));

  // newest and fill
  logic [FillW-1:0] fill_expect;

  assign fill_expect = (accept && (fill != FillW'(RingSamples))) ? fill + 1'b1 : fill;

  a_next_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && (fill != '0) |-> sample_count == newest + 1'b1);

  a_newest :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> newest == $past(sample_count));

  a_newest_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !accept |=> $stable(newest));

  a_fill_limit :
  assert property (@(posedge clk) disable iff (!rst_n) fill <= FillW'(RingSamples));

  a_fill_load :
  assert property (@(posedge clk) disable iff (!rst_n) count_load |=> fill == '0);

  a_fill_step :
  assert property (@(posedge clk) disable iff (!rst_n) !count_load |=> fill == $past(fill_expect));

endmodule

bind enm_fe_ring enm_fe_ring_chk u_ring_chk (
    .clk(clk),
    .rst_n(rst_n),
    .slot(slot_q),
    .accept(accept),
    .sample_odd(sample_odd),
    .sample_count(bb.count),
    .corr_ready(stat.corr_ready),
    .count_load(ctrl.count_load),
    .ram_en(ram_en),
    .ram_we(ram_we),
    .write_word(write_word),
    .corr_req(corr_rd.req),
    .corr_gnt(corr_rd.gnt),
    .corr_rvalid(corr_rd.rvalid),
    .resamp_req(resamp_rd.req),
    .resamp_gnt(resamp_rd.gnt),
    .resamp_rvalid(resamp_rd.rvalid),
    .written(stat.written),
    .newest(stat.newest),
    .fill(stat.fill)
);
