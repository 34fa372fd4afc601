module enm_bf_engine_chk
  import enm_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic engine_busy,
    input logic ev_clip,
    input logic ready,
    input logic take,
    input logic running,
    input logic [Beams-1:0] pass_mask,
    input logic line_req,
    input logic [ChannelW-1:0] line_channel,
    input logic [FrameIndexW-1:0] line_index,
    input logic [Lanes-1:0] lane_en,
    input logic [FrameIndexW-1:0] frame_index,
    input logic [FillW-1:0] fill,
    input logic swap,
    input logic active_bank,
    input logic [Beams-1:0] tap_mask,
    input logic rd_en,
    input logic rd_bank,
    input logic [TapAddrW-1:0] rd_addr,
    input logic [PairW-1:0] delay_pair,
    input logic [IntDelayW-1:0] delay_value,
    input logic beam_valid,
    input logic [BeamW-1:0] beam_index,
    input logic beam_clip
);

  localparam int unsigned AgeW = 11;
  localparam int unsigned AgeMax = 2 ** AgeW - 1;
  localparam int unsigned OffsetW = FillW;

  // ages of the latest pass and the one before it, counted from their takes
  logic [AgeW-1:0] age;
  logic [AgeW-1:0] age_prev;
  logic started;
  logic [FrameIndexW-1:0] frame_q;
  logic [FillW-1:0] fill_q;
  logic bank_q;
  logic [Beams-1:0] mask_q;
  logic [Beams-1:0] mask_prev;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age <= AgeW'(AgeMax);
      age_prev <= AgeW'(AgeMax);
      started <= 1'b0;
      mask_q <= '0;
      mask_prev <= '0;
    end else if (take) begin
      age <= AgeW'(1);
      age_prev <= (age == AgeW'(AgeMax)) ? age : age + 1'b1;
      started <= 1'b1;
      mask_q <= tap_mask;
      mask_prev <= mask_q;
    end else begin
      if (age != AgeW'(AgeMax)) begin
        age <= age + 1'b1;
      end
      if (age_prev != AgeW'(AgeMax)) begin
        age_prev <= age_prev + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      frame_q <= frame_index;
      fill_q  <= fill;
      bank_q  <= active_bank;
    end
  end

  // a running pass, not counting the cycle of a take
  logic running_before;
  logic [AgeW-1:0] issue;
  logic [FrameIndexW-1:0] frame_now;
  logic [FillW-1:0] fill_now;
  logic bank_now;

  assign running_before = started && age < AgeW'(PassCycles);
  assign issue = take ? '0 : age;
  assign frame_now = take ? frame_index : frame_q;
  assign fill_now = take ? fill : fill_q;
  assign bank_now = take ? active_bank : bank_q;

  // take, running and busy
  a_take_when_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
      take == (ready && enable && !swap && !running_before));

  a_running_span :
  assert property (@(posedge clk) disable iff (!rst_n) running == (take || running_before));

  a_no_take_while_running :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !running_before);

  a_busy_span :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_busy == (take || (started && age <= AgeW'(PassBusyLast))));

  a_mask_held :
  assert property (@(posedge clk) disable iff (!rst_n) started && !take |-> pass_mask == mask_q);

  a_mask_at_take :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> pass_mask == tap_mask);

  // issue order and addresses
  logic [OffsetW-1:0] offset;

  assign offset = OffsetW'(delay_value) + OffsetW'({issue[TapGroupW-1:0], {LaneW{1'b0}}});

  a_req_span :
  assert property (@(posedge clk) disable iff (!rst_n) line_req == running && rd_en == running);

  a_tap_addr :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> rd_addr == TapAddrW'(issue));

  a_tap_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_en |-> rd_bank == bank_now && rd_bank == active_bank);

  a_delay_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_req |-> delay_pair == PairW'(issue >> TapGroupW));

  a_line_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_req |-> line_channel == issue[TapGroupW+:ChannelW]);

  a_line_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_req |-> line_index == frame_now - offset[FrameIndexW-1:0]);

  for (genvar k = 0; k < Lanes; k++) begin : g_lane
    a_lane_fill :
    assert property (@(posedge clk) disable iff (!rst_n)
        line_req |-> lane_en[k] == ((offset + OffsetW'(k)) < fill_now));
  end

  // Beam outputs, each at its own offset from the take of its pass. Beam 7 of a pass can
  // leave after the next take, so the pass before the latest is followed too.
  logic at_beam;
  logic at_beam_prev;
  logic [AgeW-1:0] beam_age;
  logic [AgeW-1:0] beam_age_prev;

  assign beam_age = age - AgeW'(FifoWriteOffset);
  assign beam_age_prev = age_prev - AgeW'(FifoWriteOffset);
  assign at_beam = started && age >= AgeW'(FifoWriteOffset) && age <= AgeW'(PassBusyLast) &&
      beam_age % AgeW'(BeamSpacing) == '0;
  assign at_beam_prev = age_prev >= AgeW'(FifoWriteOffset) && age_prev <= AgeW'(PassBusyLast) &&
      beam_age_prev % AgeW'(BeamSpacing) == '0;

  a_beam_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) beam_valid == (at_beam || at_beam_prev));

  a_beam_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_beam |-> beam_index == BeamW'(beam_age / AgeW'(BeamSpacing)));

  a_beam_order_prev :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_beam_prev && !at_beam |-> beam_index == BeamW'(beam_age_prev / AgeW'(BeamSpacing)));

  a_clip_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_clip == (beam_valid && beam_clip && (at_beam ? mask_q[beam_index] : mask_prev[beam_index])));

  a_clip_event_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ev_clip |-> beam_valid && beam_clip);

endmodule

bind enm_bf_engine enm_bf_engine_chk u_engine_chk (
    .clk(clk),
    .rst_n(rst_n),
    .enable(ctrl.enable),
    .engine_busy(ctrl.engine_busy),
    .ev_clip(ctrl.ev_clip),
    .ready(pass.ready),
    .take(pass.take),
    .running(pass.running),
    .pass_mask(pass.beam_mask),
    .line_req(line_rd.req),
    .line_channel(line_rd.channel),
    .line_index(line_rd.index),
    .lane_en(line_rd.lane_en),
    .frame_index(line_rd.frame_index),
    .fill(line_rd.fill),
    .swap(tap.swap),
    .active_bank(tap.active_bank),
    .tap_mask(tap.beam_mask),
    .rd_en(tap.rd_en),
    .rd_bank(tap.rd_bank),
    .rd_addr(tap.rd_addr),
    .delay_pair(tap.delay_pair),
    .delay_value(tap.delay_value),
    .beam_valid(beam.valid),
    .beam_index(beam.beam),
    .beam_clip(beam.clip)
);
