module enm_bf_out_chk
  import enm_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic tvalid,
    input logic tready,
    input logic [SampleW-1:0] tdata,
    input logic [BeamW-1:0] tdest,
    input logic tuser,
    input logic tlast,
    input logic take,
    input logic [Beams-1:0] take_mask,
    input logic beam_valid,
    input logic [BeamW-1:0] beam_index,
    input logic [SampleW-1:0] beam_sample,
    input logic enable_rise,
    input logic ev_overrun,
    input logic ev_frame_err,
    input logic ev_commit_done,
    input logic ev_drop,
    input logic push
);

  localparam int unsigned GroupCountW = OutGroupW + 1;
  localparam int unsigned BeatCountW = OutAddrW + 1;

  typedef struct packed {
    logic [SampleW-1:0] sample;
    logic [BeamW-1:0] beam;
    logic mark;
    logic last;
  } beat_t;

  logic fire;
  assign fire = tvalid && tready;

  // stream rules
  a_valid_in_reset :
  assert property (@(posedge clk) !rst_n |=> !tvalid);

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid);

  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
      {tdata, tdest, tuser, tlast}
  ));

  // own reading of places, mark and group contexts
  logic [GroupCountW-1:0] groups;
  logic room;
  logic mark;
  logic [BeamW-1:0] last_beam_seen;
  logic seen_beam;

  logic take_kept;
  logic take_mark;
  logic [Beams-1:0] take_mask_q;
  logic group_kept;
  logic group_mark;
  logic [Beams-1:0] group_mask;
  logic kept_now;
  logic mark_now;
  logic [Beams-1:0] mask_now;
  logic expect_push;

  assign room = groups < GroupCountW'(OutGroups);
  assign kept_now = (beam_index == '0) ? take_kept : group_kept;
  assign mark_now = (beam_index == '0) ? take_mark : group_mark;
  assign mask_now = (beam_index == '0) ? take_mask_q : group_mask;
  assign expect_push = beam_valid && kept_now && mask_now[beam_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      groups <= '0;
      mark <= 1'b0;
      take_kept <= 1'b0;
      group_kept <= 1'b0;
      seen_beam <= 1'b0;
    end else begin
      groups <= groups + GroupCountW'(take && room) - GroupCountW'(fire && tlast);
      mark <= ev_overrun || ev_frame_err || ev_commit_done || enable_rise || (take && !room) ||
          (mark && !(take && room));
      if (take) begin
        take_kept   <= room;
        take_mark   <= mark;
        take_mask_q <= take_mask;
      end
      if (beam_valid && (beam_index == '0)) begin
        group_kept <= take_kept;
        group_mark <= take_mark;
        group_mask <= take_mask_q;
      end
      if (beam_valid) begin
        seen_beam <= 1'b1;
        last_beam_seen <= beam_index;
      end
    end
  end

  // takes and drops
  a_drop_at_take :
  assert property (@(posedge clk) disable iff (!rst_n) ev_drop |-> take);

  a_drop_rule :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> ev_drop == !room);

  a_groups_max :
  assert property (@(posedge clk) disable iff (!rst_n) groups <= GroupCountW'(OutGroups));

  a_mask_set :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> take_mask != '0);

  // beams arrive in order, one pass at a time
  a_beam_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      beam_valid && seen_beam |-> beam_index == last_beam_seen + 1'b1);

  a_beam_first :
  assert property (@(posedge clk) disable iff (!rst_n) beam_valid && !seen_beam |-> beam_index == '0);

  // a beat enters exactly when its beam is enabled and its group has a place
  a_push :
  assert property (@(posedge clk) disable iff (!rst_n) push == expect_push);

  // Shadow fifo of the expected beats. The stream must give them back in order, valid from
  // the cycle after they enter and only then.
  beat_t shadow[OutDepth];
  logic [OutAddrW-1:0] shadow_wr;
  logic [OutAddrW-1:0] shadow_rd;
  logic [BeatCountW-1:0] outstanding;
  beat_t expected;

  assign expected = shadow[shadow_rd];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_wr   <= '0;
      shadow_rd   <= '0;
      outstanding <= '0;
    end else begin
      if (expect_push) begin
        shadow[shadow_wr] <= '{
            sample : beam_sample,
            beam: beam_index,
            mark: mark_now,
            last: (mask_now >> beam_index) == Beams'(1)
        };
        shadow_wr <= shadow_wr + 1'b1;
      end
      if (fire) begin
        shadow_rd <= shadow_rd + 1'b1;
      end
      outstanding <= outstanding + BeatCountW'(expect_push) - BeatCountW'(fire);
    end
  end

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      outstanding + BeatCountW'(expect_push) <= BeatCountW'(OutDepth) + BeatCountW'(fire));

  a_valid_exact :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid == (outstanding != '0));

  a_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire |-> tdata == expected.sample && tdest == expected.beam && tuser == expected.mark &&
      tlast == expected.last);

endmodule

bind enm_bf_out enm_bf_out_chk u_out_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tvalid(m_beam_tvalid),
    .tready(m_beam_tready),
    .tdata(m_beam_tdata),
    .tdest(m_beam_tdest),
    .tuser(m_beam_tuser),
    .tlast(m_beam_tlast),
    .take(pass.take),
    .take_mask(pass.beam_mask),
    .beam_valid(beam.valid),
    .beam_index(beam.beam),
    .beam_sample(beam.sample),
    .enable_rise(ctrl.enable_rise),
    .ev_overrun(ctrl.ev_overrun),
    .ev_frame_err(ctrl.ev_frame_err),
    .ev_commit_done(ctrl.ev_commit_done),
    .ev_drop(ctrl.ev_drop),
    .push(push)
);
