module in_probe
  import enm_bf_pkg::*;
#(
    parameter int unsigned BufferW = $clog2(FrameBuffers),
    parameter int unsigned FramesW = $clog2(FrameBuffers + 1),
    parameter int unsigned BufferBits = FrameBuffers * Channels * SampleW
) (
    input logic clk,
    input logic rst_n,

    // s_arr
    input  logic               s_arr_tvalid,
    output logic               s_arr_tready,
    input  logic [SampleW-1:0] s_arr_tdata,
    input  logic               s_arr_tlast,

    // ctrl
    input  logic enable,
    input  logic enable_rise,
    output logic ev_overrun,
    output logic ev_frame_err,

    // line_wr
    output logic                line_valid,
    output logic [ChannelW-1:0] line_channel,
    output logic [ SampleW-1:0] line_sample,
    output logic                line_last,

    // pass
    output logic pass_ready,
    input  logic pass_take,
    input  logic pass_running,

    // registers of the unit
    output logic skip,
    output logic filling,
    output logic [ChannelW-1:0] beat,
    output logic [BufferW-1:0] fill_buffer,
    output logic [FramesW-1:0] frames,
    output logic [BufferW-1:0] head,
    output logic [BufferBits-1:0] buffer,
    output logic writing,
    output logic [ChannelW-1:0] channel,
    output logic ready,
    output logic overrun,
    output logic frame_err
);

  enm_bf_ctrl_if ctrl ();
  enm_bf_line_wr_if line_wr ();
  enm_bf_pass_if pass ();

  assign ctrl.enable = enable;
  assign ctrl.enable_rise = enable_rise;
  assign ev_overrun = ctrl.ev_overrun;
  assign ev_frame_err = ctrl.ev_frame_err;
  assign line_valid = line_wr.valid;
  assign line_channel = line_wr.channel;
  assign line_sample = line_wr.sample;
  assign line_last = line_wr.last;
  assign pass_ready = pass.ready;
  assign pass.take = pass_take;
  assign pass.running = pass_running;

  enm_bf_in u_in (
      .clk(clk),
      .rst_n(rst_n),
      .s_arr_tvalid(s_arr_tvalid),
      .s_arr_tready(s_arr_tready),
      .s_arr_tdata(s_arr_tdata),
      .s_arr_tlast(s_arr_tlast),
      .ctrl(ctrl.in),
      .line_wr(line_wr.source),
      .pass(pass.in)
  );

  assign skip = u_in.skip_q;
  assign filling = u_in.filling_q;
  assign beat = u_in.beat_q;
  assign fill_buffer = u_in.fill_buffer_q;
  assign frames = u_in.frames_q;
  assign head = u_in.head_q;
  assign buffer = u_in.buffer_q;
  assign writing = u_in.writing_q;
  assign channel = u_in.channel_q;
  assign ready = u_in.ready_q;
  assign overrun = u_in.overrun_q;
  assign frame_err = u_in.frame_err_q;

endmodule
