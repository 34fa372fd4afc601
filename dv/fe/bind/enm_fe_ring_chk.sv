module enm_fe_ring_chk
  import enm_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [1:0] slot,
    input logic accept,
    input logic sample_odd,
    input logic [TimeW-1:0] sample_count,
    input logic [SampleW-1:0] sample,
    input logic stale,
    input logic corr_ready,
    input logic count_load,
    input logic ram_en,
    input logic ram_we,
    input logic write_word,
    input logic corr_req,
    input logic [RingAddrW-1:0] corr_addr,
    input logic corr_gnt,
    input logic corr_rvalid,
    input logic resamp_req,
    input logic [RingAddrW-1:0] resamp_addr,
    input logic resamp_gnt,
    input logic resamp_rvalid,
    input logic [RingWordW-1:0] rdata,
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

  assign fill_expect = (accept && !stale && (fill != FillW'(RingSamples))) ? fill + 1'b1 : fill;

  a_next_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && (fill != '0) |-> sample_count == newest + 1'b1);

  a_stale_empty :
  assert property (@(posedge clk) disable iff (!rst_n) accept && stale |-> fill == '0);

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

  // every sample accepted, kept until the sample 8,192 counts later replaces it, and
  // valid only in the numbering it was accepted in. A stale sample belongs to no numbering
  // that can be read, so its slot is marked empty.
  localparam int unsigned SlotW = $clog2(RingSamples);

  logic [SampleW-1:0] shadow_data[RingSamples];
  logic [TimeW-1:0] shadow_count[RingSamples];
  logic [TimeW-1:0] shadow_epoch[RingSamples];
  logic [RingSamples-1:0] shadow_valid;
  logic [TimeW-1:0] epoch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= '0;
      epoch <= '0;
    end else begin
      if (accept) begin
        shadow_data[sample_count[SlotW-1:0]] <= sample;
        shadow_count[sample_count[SlotW-1:0]] <= sample_count;
        shadow_epoch[sample_count[SlotW-1:0]] <= epoch;
        shadow_valid[sample_count[SlotW-1:0]] <= !stale;
      end
      if (count_load) begin
        epoch <= epoch + 1'b1;
      end
    end
  end

  // Under the ring rule, the half h of word A is readable for the one count t with those
  // low bits whose age newest - t lies in 0 to 8,191, when that age is below the limit.
  // Such a count must still be in the ring and be returned with its own data.
  function automatic logic half_readable(input logic [RingAddrW-1:0] addr, input logic odd);
    logic [SlotW-1:0] age;
    logic [FillW-1:0] limit;
    age   = newest[SlotW-1:0] - {addr, odd};
    limit = (fill < FillW'(RingSafe)) ? fill : FillW'(RingSafe);
    return FillW'(age) < limit;
  endfunction

  function automatic logic half_kept(input logic [RingAddrW-1:0] addr, input logic odd);
    logic [SlotW-1:0] age;
    logic [SlotW-1:0] slot;
    age  = newest[SlotW-1:0] - {addr, odd};
    slot = {addr, odd};
    return shadow_valid[slot] && (shadow_epoch[slot] == epoch) &&
        (shadow_count[slot] == newest - TimeW'(age));
  endfunction

  logic [1:0] resamp_readable;
  logic [1:0] corr_readable;
  logic [1:0] resamp_kept;
  logic [1:0] corr_kept;
  logic [RingWordW-1:0] resamp_word;
  logic [RingWordW-1:0] corr_word;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      resamp_readable[h] = half_readable(resamp_addr, h[0]);
      corr_readable[h] = half_readable(corr_addr, h[0]);
      resamp_kept[h] = half_kept(resamp_addr, h[0]);
      corr_kept[h] = half_kept(corr_addr, h[0]);
      resamp_word[h*SampleW+:SampleW] = shadow_data[{resamp_addr, h[0]}];
      corr_word[h*SampleW+:SampleW] = shadow_data[{corr_addr, h[0]}];
    end
  end

  function automatic logic word_matches(input logic [RingWordW-1:0] word,
                                        input logic [1:0] readable,
                                        input logic [RingWordW-1:0] expected);
    return (!readable[0] || (word[SampleW-1:0] == expected[SampleW-1:0])) &&
        (!readable[1] || (word[RingWordW-1:SampleW] == expected[RingWordW-1:SampleW]));
  endfunction

  // a sample that the ring rule allows has not been overwritten
  a_resamp_rule_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      resamp_gnt |-> (resamp_kept | ~resamp_readable) == 2'b11);

  a_corr_rule_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_gnt |-> (corr_kept | ~corr_readable) == 2'b11);

  // and a read returns it as written, from the ram or from the hold register
  a_resamp_read_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      resamp_gnt |-> ##RingRdLatency word_matches(
      rdata, $past(resamp_readable, RingRdLatency), $past(resamp_word, RingRdLatency)
  ));

  a_corr_read_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_gnt |-> ##RingRdLatency word_matches(
      rdata, $past(corr_readable, RingRdLatency), $past(corr_word, RingRdLatency)
  ));

endmodule

bind enm_fe_ring enm_fe_ring_chk u_ring_chk (
    .clk(clk),
    .rst_n(rst_n),
    .slot(slot_q),
    .accept(accept),
    .sample_odd(sample_odd),
    .sample_count(bb.count),
    .sample(bb.sample),
    .stale(bb.stale),
    .corr_ready(stat.corr_ready),
    .count_load(ctrl.count_load),
    .ram_en(ram_en),
    .ram_we(ram_we),
    .write_word(write_word),
    .corr_req(corr_rd.req),
    .corr_addr(corr_rd.addr),
    .corr_gnt(corr_rd.gnt),
    .corr_rvalid(corr_rd.rvalid),
    .resamp_req(resamp_rd.req),
    .resamp_addr(resamp_rd.addr),
    .resamp_gnt(resamp_rd.gnt),
    .resamp_rvalid(resamp_rd.rvalid),
    .rdata(resamp_rd.rdata),
    .written(stat.written),
    .newest(stat.newest),
    .fill(stat.fill)
);
