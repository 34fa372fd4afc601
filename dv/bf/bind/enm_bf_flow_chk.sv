module enm_bf_flow_chk
  import enm_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [ApbAddrW-1:0] paddr,
    input logic                psel,
    input logic                penable,
    input logic                pwrite,
    input logic [        31:0] pwdata,
    input logic [         3:0] pstrb,
    input logic                pready,
    input logic                pslverr,

    input logic               m_beam_tvalid,
    input logic               m_beam_tready,
    input logic [SampleW-1:0] m_beam_tdata,
    input logic [  BeamW-1:0] m_beam_tdest,
    input logic               m_beam_tlast,

    input logic enable,
    input logic commit,
    input logic commit_pending,
    input logic ev_drop,

    input logic                wr_valid,
    input logic [ChannelW-1:0] wr_channel,
    input logic                wr_last,

    input logic                   rd_req,
    input logic [   ChannelW-1:0] rd_channel,
    input logic [FrameIndexW-1:0] rd_index,
    input logic [      Lanes-1:0] rd_lane_en,
    input logic [FrameIndexW-1:0] rd_frame_index,
    input logic [      FillW-1:0] rd_fill,

    input logic             frame_ready,
    input logic             take,
    input logic             running,
    input logic [Beams-1:0] take_mask,

    input logic             swap,
    input logic             active_bank,
    input logic [Beams-1:0] committed_mask,
    input logic             tap_rd_en,
    input logic             tap_rd_bank,

    input logic               beam_valid,
    input logic [  BeamW-1:0] beam_index,
    input logic [SampleW-1:0] beam_sample
);

  localparam int unsigned PassSpacing = PassCycles + Channels;
  localparam int unsigned FirstBeamSlot = FifoWriteOffset % BeamSpacing;
  localparam int unsigned OrdinalW = 32;
  localparam int unsigned ElapsedW = GenCountW + 1;
  localparam int unsigned ShadowDepth = 2 * OutDepth;
  localparam int unsigned ShadowW = $clog2(ShadowDepth);
  localparam int unsigned FrameCountW = FillW + 1;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic beat;
  logic unused;

  assign beat   = m_beam_tvalid && m_beam_tready;
  assign unused = ^{pwdata[31:1], pstrb[3:1]};

  // pass position: cycles since the last take
  logic                  seen_q;
  logic [PassCountW-1:0] since_q;
  logic                  prev_running;
  logic                  beam_slot;
  logic [     BeamW-1:0] slot_beam;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_q  <= 1'b0;
      since_q <= '0;
    end else if (take) begin
      seen_q  <= 1'b1;
      since_q <= PassCountW'(1);
    end else if (since_q != '1) begin
      since_q <= since_q + 1'b1;
    end
  end

  assign prev_running = seen_q && since_q < PassCountW'(PassCycles);
  assign beam_slot = seen_q && !take && since_q >= PassCountW'(FifoWriteOffset) &&
      since_q <= PassCountW'(PassBusyLast) && since_q[5:0] == 6'(FirstBeamSlot);
  assign slot_beam = BeamW'((since_q - PassCountW'(FifoWriteOffset)) >> 6);

  // commit: accepted COMMIT access, pending through the swap
  logic                setup_q;
  logic                commit_ok;
  logic                commit_q;
  logic                pending_q;
  logic [ElapsedW-1:0] elapsed_q;
  logic                swap_due;

  assign commit_ok = psel && penable && setup_q && pready && !pslverr && pwrite &&
      paddr == RegCommit && pstrb[0] && pwdata[0];
  assign swap_due = pending_q && elapsed_q >= ElapsedW'(GenCycles) && !prev_running;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_q   <= 1'b0;
      commit_q  <= 1'b0;
      pending_q <= 1'b0;
      elapsed_q <= '0;
    end else begin
      setup_q  <= psel && !penable;
      commit_q <= commit_ok;
      if (commit_ok) begin
        pending_q <= 1'b1;
        elapsed_q <= ElapsedW'(1);
      end else begin
        if (swap) begin
          pending_q <= 1'b0;
        end
        if (pending_q && elapsed_q != '1) begin
          elapsed_q <= elapsed_q + 1'b1;
        end
      end
    end
  end

  // frames written since reset and since the last enable rise
  logic                   enable_q;
  logic                   enable_rise;
  logic [   OrdinalW-1:0] total_q;
  logic [   OrdinalW-1:0] base_q;
  logic [   OrdinalW-1:0] since_enable;
  logic [FrameCountW-1:0] frames_enabled;
  logic                   wr_prev_q;

  assign enable_rise = enable && !enable_q;
  assign since_enable = total_q - base_q;
  assign frames_enabled = since_enable > FillMax ?
      FrameCountW'(FillMax) : FrameCountW'(since_enable);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q  <= 1'b0;
      total_q   <= '0;
      base_q    <= '0;
      wr_prev_q <= 1'b0;
    end else begin
      enable_q  <= enable;
      wr_prev_q <= wr_valid;
      if (wr_valid && wr_last) begin
        total_q <= total_q + 1'b1;
      end
      if (enable_rise) begin
        base_q <= total_q + OrdinalW'(wr_valid && wr_last);
      end
    end
  end

  // shadow of the line: the ordinal of the frame each sample slot last took
  logic [   OrdinalW-1:0] stamp_q      [Channels][LineDepth];
  logic [FrameIndexW-1:0] frame_slot_q;
  logic [FrameIndexW-1:0] write_slot;

  assign write_slot = wr_channel == '0 ? rd_frame_index + 1'b1 : frame_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_slot_q <= '0;
      for (int c = 0; c < Channels; c++) begin
        for (int s = 0; s < LineDepth; s++) begin
          stamp_q[c][s] <= '0;
        end
      end
    end else if (wr_valid) begin
      frame_slot_q <= write_slot;
      stamp_q[wr_channel][write_slot] <= total_q + 1'b1;
    end
  end

  // what the pass of the frame being read took
  logic [   OrdinalW-1:0] take_total_q;
  logic [   OrdinalW-1:0] take_base_q;
  logic [      FillW-1:0] take_fill_q;
  logic [FrameIndexW-1:0] take_index_q;
  logic [   OrdinalW-1:0] pass_total;
  logic [   OrdinalW-1:0] pass_base;
  logic [      FillW-1:0] pass_fill;
  logic [FrameIndexW-1:0] pass_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_total_q <= '0;
      take_base_q  <= '0;
      take_fill_q  <= '0;
      take_index_q <= '0;
    end else if (take) begin
      take_total_q <= total_q;
      take_base_q  <= base_q;
      take_fill_q  <= rd_fill;
      take_index_q <= rd_frame_index;
    end
  end

  assign pass_total = take ? total_q : take_total_q;
  assign pass_base  = take ? base_q : take_base_q;
  assign pass_fill  = take ? rd_fill : take_fill_q;
  assign pass_index = take ? rd_frame_index : take_index_q;

  // age of each lane of a line read, counted back from the pass's frame
  logic [Lanes-1:0] lane_young;
  logic [Lanes-1:0] lane_fresh;
  logic [Lanes-1:0] lane_enabled_epoch;

  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      logic [FrameIndexW-1:0] slot;
      logic [FrameIndexW-1:0] age;
      logic [   OrdinalW-1:0] stamp;
      slot = rd_index - FrameIndexW'(k);
      age = pass_index - slot;
      stamp = stamp_q[rd_channel][slot];
      lane_young[k] = FillW'(age) < pass_fill;
      lane_fresh[k] = stamp == pass_total - OrdinalW'(age);
      lane_enabled_epoch[k] = stamp > pass_base;
    end
  end

  // groups holding places in the output fifo
  logic [OutGroupW:0] groups_q;
  logic               group_done;
  logic               take_dropped_q;
  logic               mask_due_q;
  logic [  Beams-1:0] pass_mask_q;
  logic [  Beams-1:0] pass_mask;
  logic               take_bank_q;
  logic [  Beams-1:0] take_committed_q;

  assign group_done = beat && m_beam_tlast;
  assign pass_mask  = mask_due_q ? take_mask : pass_mask_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      groups_q         <= '0;
      take_dropped_q   <= 1'b0;
      take_committed_q <= '0;
      take_bank_q      <= 1'b0;
      mask_due_q       <= 1'b0;
      pass_mask_q      <= '0;
    end else begin
      groups_q   <= groups_q + (OutGroupW + 1)'(take && !ev_drop) - (OutGroupW + 1)'(group_done);
      mask_due_q <= take;
      if (take) begin
        take_dropped_q   <= ev_drop;
        take_committed_q <= committed_mask;
        take_bank_q      <= active_bank;
      end
      if (mask_due_q) begin
        pass_mask_q <= take_mask;
      end
    end
  end

  // shadow of the output fifo: beats in entry order, with the last enabled beam marked
  logic               entry;
  logic               entry_last;
  logic [  BeamW-1:0] shadow_beam_q  [ShadowDepth];
  logic [SampleW-1:0] shadow_sample_q[ShadowDepth];
  logic               shadow_last_q  [ShadowDepth];
  logic [ShadowW-1:0] shadow_head_q;
  logic [ShadowW-1:0] shadow_tail_q;
  logic [  ShadowW:0] beats_q;

  assign entry = beam_valid && !take_dropped_q && pass_mask[beam_index];

  always_comb begin
    entry_last = 1'b1;
    for (int b = 0; b < Beams; b++) begin
      if (BeamW'(b) > beam_index && pass_mask[b]) begin
        entry_last = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_head_q <= '0;
      shadow_tail_q <= '0;
      beats_q       <= '0;
    end else begin
      if (entry) begin
        shadow_beam_q[shadow_tail_q]   <= beam_index;
        shadow_sample_q[shadow_tail_q] <= beam_sample;
        shadow_last_q[shadow_tail_q]   <= entry_last;
        shadow_tail_q                  <= shadow_tail_q + 1'b1;
      end
      if (beat && beats_q != '0) begin
        shadow_head_q <= shadow_head_q + 1'b1;
      end
      beats_q <= beats_q + (ShadowW + 1)'(entry) - (ShadowW + 1)'(beat && beats_q != '0);
    end
  end

  // tap bank ownership and the swap
  a_tap_read_active :
  assert property (tap_rd_en |-> tap_rd_bank == active_bank)
  else $error("engine read the tap bank that is not active");

  a_swap_not_running :
  assert property (swap |-> !running)
  else $error("steering set swapped while a pass runs");

  a_take_not_at_swap :
  assert property (!(take && swap))
  else $error("pass started in the cycle of a swap");

  a_bank_flip :
  assert property (swap |=> active_bank != $past(active_bank))
  else $error("swap did not change the active bank");

  a_bank_held :
  assert property (!swap |=> $stable(active_bank) && $stable(committed_mask))
  else $error("active bank or committed mask changed without a swap");

  a_bank_held_in_pass :
  assert property (mask_due_q |-> active_bank == take_bank_q && committed_mask == take_committed_q)
  else $error("active bank changed in the cycle after a take");

  // pass schedule
  a_take_spacing :
  assert property (take |-> !seen_q || since_q >= PassCountW'(PassSpacing))
  else $error("pass started less than 528 cycles after the previous one");

  a_take_rule :
  assert property (take |-> frame_ready && enable && !prev_running && !swap)
  else $error("pass started without a waiting frame, with ENABLE clear, or over a running pass");

  a_take_first :
  assert property (frame_ready && enable && !prev_running && !swap |-> take)
  else $error("pass did not start in the first cycle it could");

  a_take_clears_ready :
  assert property (take |=> !frame_ready)
  else $error("frame still waiting after its take");

  a_running :
  assert property (running == (take || prev_running))
  else $error("pass running outside cycles P to P + 511");

  a_beam_slot :
  assert property (beam_valid == beam_slot)
  else $error("beam sample not exactly in cycle P + 64b + 74");

  a_beam_index :
  assert property (beam_valid |-> beam_index == slot_beam)
  else $error("beam sample with the wrong beam index for its cycle");

  a_pass_mask_taken :
  assert property (mask_due_q |-> take_mask == take_committed_q && take_mask != '0)
  else $error("pass captured a beam mask other than the committed one");

  a_pass_mask_held :
  assert property (running && !take && !mask_due_q |-> $stable(take_mask))
  else $error("pass beam mask changed while the pass runs");

  // frame writes into the line
  a_write_first :
  assert property (wr_valid && !wr_prev_q |-> wr_channel == '0)
  else $error("line write does not start at channel 0");

  a_write_sequence :
  assert property (wr_valid && !wr_last |=> !enable || (wr_valid && wr_channel == $past(
      wr_channel
  ) + 1'b1))
  else $error("line write not in 16 consecutive cycles");

  a_write_last :
  assert property (wr_valid |-> wr_last == (wr_channel == ChannelW'(Channels - 1)))
  else $error("line write last flag not on channel 15");

  a_write_enabled :
  assert property (wr_valid |-> enable && !running && !frame_ready)
  else $error("line write with ENABLE clear, in a pass or over a waiting frame");

  a_write_waits :
  assert property (wr_valid && wr_last |=> frame_ready || take || !enable)
  else $error("written frame not waiting in the cycle after its last write");

  // the line rule
  a_line_young :
  assert property (rd_req |-> (rd_lane_en & ~lane_young) == '0)
  else $error("line read of a sample at or beyond the fill captured at the take");

  a_line_fresh :
  assert property (rd_req |-> (rd_lane_en & ~lane_fresh) == '0)
  else $error("line read of a slot overwritten or never written for its frame");

  a_line_since_enable :
  assert property (rd_req |-> (rd_lane_en & ~lane_enabled_epoch) == '0)
  else $error("line read of a sample written before ENABLE was last set");

  a_fill_bound :
  assert property (!enable_rise |-> {1'b0, rd_fill} <= frames_enabled)
  else $error("fill above the frames written since ENABLE was set");

  a_fill_at_take :
  assert property (take |-> rd_fill != '0 && {1'b0, rd_fill} <= frames_enabled)
  else $error("pass took a fill of zero or above the frames written since ENABLE was set");

  a_frame_index_at_take :
  assert property (take |-> rd_frame_index == frame_slot_q)
  else $error("pass took a frame index other than the last frame written");

  // exactly once, in order
  a_drop_at_take :
  assert property (ev_drop |-> take)
  else $error("drop outside a pass start");

  a_drop_when_full :
  assert property (take |-> ev_drop == (groups_q == (OutGroupW + 1)'(OutGroups)))
  else $error("group dropped with a place free, or kept with four groups holding places");

  a_groups_bound :
  assert property (groups_q <= (OutGroupW + 1)'(OutGroups))
  else $error("more than four groups hold places");

  a_group_owed :
  assert property (group_done |-> groups_q != '0)
  else $error("group left m_beam without a take");

  a_valid_when_entered :
  assert property (m_beam_tvalid == (beats_q != '0))
  else $error("m_beam_tvalid not high exactly while an entered beat waits");

  a_beat_beam :
  assert property (beat && beats_q != '0 |-> m_beam_tdest == shadow_beam_q[shadow_head_q])
  else $error("m_beam beam index out of take order");

  a_beat_sample :
  assert property (beat && beats_q != '0 |-> m_beam_tdata == shadow_sample_q[shadow_head_q])
  else $error("m_beam sample differs from the engine's sample");

  a_beat_last :
  assert property (beat && beats_q != '0 |-> m_beam_tlast == shadow_last_q[shadow_head_q])
  else $error("m_beam TLAST not on the last enabled beam of the group");

  a_fifo_bound :
  assert property (beats_q <= (ShadowW + 1)'(OutDepth))
  else $error("more beats waiting than the output fifo holds");

  // commit and swap
  a_commit_pulse :
  assert property (commit == commit_q)
  else $error("commit pulse not in the cycle after the COMMIT access phase");

  a_commit_refused :
  assert property (commit_ok |-> !pending_q)
  else $error("COMMIT accepted while a commit is pending");

  a_commit_pending :
  assert property (commit_pending == pending_q)
  else $error("commit pending not from the cycle after COMMIT through the swap");

  a_swap_rule :
  assert property (swap == swap_due)
  else $error("swap not in the first cycle from COMMIT + 14400 with no pass running");

  // cover points
  c_swap_after_pass :
  cover property (swap && pending_q && elapsed_q > ElapsedW'(GenCycles));
  c_take_after_swap :
  cover property (swap ##1 take);
  c_drop :
  cover property (take && ev_drop);
  c_fifo_full :
  cover property (groups_q == (OutGroupW + 1)'(OutGroups));
  c_fill_full :
  cover property (take && rd_fill == FillW'(FillMax));
  c_enable_in_pass :
  cover property (enable_rise && prev_running);

  // cover points of the test plan
  c_swap_disabled :
  cover property (swap && !enable && elapsed_q == ElapsedW'(GenCycles));
  c_write_abandoned :
  cover property (wr_valid && !wr_last ##1 !wr_valid);
  c_frame_discarded :
  cover property ((frame_ready && !take || wr_valid && wr_last) ##1 !frame_ready && !take);
  c_first_pass_dropped :
  cover property (swap ##1 (!take) [*0:2000] ##1 take && ev_drop);
  c_write_in_swap :
  cover property (swap && psel && penable && pwrite);
  c_write_after_swap :
  cover property (swap ##1 psel && penable && pwrite);
  c_enable_clear_at_take :
  cover property (take && psel && penable && pwrite && paddr == RegCtrl && pstrb[0] && !pwdata[0]);
  c_take_at_group_done :
  cover property (take && group_done && groups_q == (OutGroupW + 1)'(OutGroups));
  c_take_after_group_done :
  cover property (group_done && groups_q == (OutGroupW + 1)'(OutGroups) ##1 take);
  c_steer_read_pending :
  cover property (pending_q && psel && penable && !pwrite && paddr >= RegSteerBase &&
      paddr < RegSteerBase + ApbAddrW'(4 * Pairs));

endmodule

bind enm_bf_top enm_bf_flow_chk u_flow_chk (
    .clk(clk),
    .rst_n(rst_n),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pready(pready),
    .pslverr(pslverr),
    .m_beam_tvalid(m_beam_tvalid),
    .m_beam_tready(m_beam_tready),
    .m_beam_tdata(m_beam_tdata),
    .m_beam_tdest(m_beam_tdest),
    .m_beam_tlast(m_beam_tlast),
    .enable(ctrl.enable),
    .commit(ctrl.commit),
    .commit_pending(ctrl.commit_pending),
    .ev_drop(ctrl.ev_drop),
    .wr_valid(line_wr.valid),
    .wr_channel(line_wr.channel),
    .wr_last(line_wr.last),
    .rd_req(line_rd.req),
    .rd_channel(line_rd.channel),
    .rd_index(line_rd.index),
    .rd_lane_en(line_rd.lane_en),
    .rd_frame_index(line_rd.frame_index),
    .rd_fill(line_rd.fill),
    .frame_ready(pass.ready),
    .take(pass.take),
    .running(pass.running),
    .take_mask(pass.beam_mask),
    .swap(tap.swap),
    .active_bank(tap.active_bank),
    .committed_mask(tap.beam_mask),
    .tap_rd_en(tap.rd_en),
    .tap_rd_bank(tap.rd_bank),
    .beam_valid(beam.valid),
    .beam_index(beam.beam),
    .beam_sample(beam.sample)
);
