module enm_bf_in_chk
  import enm_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic s_arr_tvalid,
    input logic s_arr_tready,
    input logic enable,
    input logic enable_rise,
    input logic ev_overrun,
    input logic ev_frame_err,
    input logic wr_valid,
    input logic [ChannelW-1:0] wr_channel,
    input logic wr_last,
    input logic ready,
    input logic take,
    input logic running,
    input logic [1:0] frames,
    input logic filling,
    input logic claim,
    input logic overrun,
    input logic store
);

  localparam logic [ChannelW-1:0] LastChannel = ChannelW'(Channels - 1);

  // stream port
  a_tready :
  assert property (@(posedge clk) s_arr_tready == rst_n);

  // enable pulse
  a_rise_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) enable_rise |-> enable);

  a_rise_aligns :
  assert property (@(posedge clk) disable iff (!rst_n) enable_rise |-> !store && !overrun);

  a_disabled_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> !store && !overrun && !wr_valid);

  // frame buffers
  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(frames) + 32'(filling) <= FrameBuffers);

  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n) claim |-> frames < 2'(FrameBuffers));

  a_overrun_full :
  assert property (@(posedge clk) disable iff (!rst_n) overrun |-> frames == 2'(FrameBuffers));

  // events, one pulse per beat
  a_events_reset :
  assert property (@(posedge clk) !rst_n |=> !ev_overrun && !ev_frame_err);

  a_overrun_beat :
  assert property (@(posedge clk) disable iff (!rst_n) ev_overrun |-> $past(
      s_arr_tvalid && enable
  ));

  a_frame_err_beat :
  assert property (@(posedge clk) disable iff (!rst_n) ev_frame_err |-> $past(
      s_arr_tvalid && enable
  ));

  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) !(ev_overrun && ev_frame_err));

  // line write, channels 0 to 15 in consecutive cycles
  a_write_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> enable && !running && !ready);

  a_write_last :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> wr_last == (wr_channel == LastChannel));

  a_write_first :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && !$past(
      wr_valid
  ) |-> wr_channel == '0);

  a_write_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && !wr_last |=> !enable || (wr_valid && wr_channel == $past(
      wr_channel
  ) + 1'b1));

  a_write_ends :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && wr_last |=> !wr_valid && (ready || !enable));

  // frame waiting for its pass
  a_ready_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) ready && !$past(
      ready
  ) |-> $past(
      wr_valid && wr_last
  ));

  a_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n) ready && !take |=> ready || !enable);

  a_ready_taken :
  assert property (@(posedge clk) disable iff (!rst_n) ready && take |=> !ready);

  a_ready_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) ready |-> enable);

endmodule

bind enm_bf_in enm_bf_in_chk u_in_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_arr_tvalid(s_arr_tvalid),
    .s_arr_tready(s_arr_tready),
    .enable(ctrl.enable),
    .enable_rise(ctrl.enable_rise),
    .ev_overrun(ctrl.ev_overrun),
    .ev_frame_err(ctrl.ev_frame_err),
    .wr_valid(line_wr.valid),
    .wr_channel(line_wr.channel),
    .wr_last(line_wr.last),
    .ready(pass.ready),
    .take(pass.take),
    .running(pass.running),
    .frames(frames_q),
    .filling(filling_q),
    .claim(claim),
    .overrun(overrun),
    .store(store)
);
