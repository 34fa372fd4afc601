module enm_bf_in
  import enm_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic               s_arr_tvalid,
    output logic               s_arr_tready,
    input  logic [SampleW-1:0] s_arr_tdata,
    input  logic               s_arr_tlast,

    enm_bf_ctrl_if.in ctrl,
    enm_bf_line_wr_if.source line_wr,
    enm_bf_pass_if.in pass
);

  localparam int unsigned BufferW = $clog2(FrameBuffers);
  localparam int unsigned FramesW = $clog2(FrameBuffers + 1);
  localparam logic [ChannelW-1:0] LastChannel = ChannelW'(Channels - 1);

  // receive state
  logic skip_q;
  logic filling_q;
  logic [ChannelW-1:0] beat_q;
  logic [BufferW-1:0] fill_buffer_q;

  // complete frames, oldest at head_q
  logic [FramesW-1:0] frames_q;
  logic [BufferW-1:0] head_q;
  logic [FrameBuffers-1:0][Channels-1:0][SampleW-1:0] buffer_q;

  // line write and wait for the pass
  logic writing_q;
  logic [ChannelW-1:0] channel_q;
  logic ready_q;

  logic overrun_q;
  logic frame_err_q;

  // beat decode
  logic beat;
  logic skipping;
  logic first_beat;
  logic both_held;
  logic overrun;
  logic claim;
  logic store;
  logic [BufferW-1:0] store_buffer;
  logic [ChannelW-1:0] store_index;
  logic early_last;
  logic missing_last;
  logic frame_err;
  logic complete;

  // line write decode
  logic start_write;
  logic write_active;
  logic [ChannelW-1:0] write_channel;
  logic write_end;

  assign s_arr_tready = rst_n;

  assign beat = s_arr_tvalid && ctrl.enable;
  assign skipping = ctrl.enable_rise || skip_q;
  assign first_beat = beat && !skipping && !filling_q;
  assign both_held = frames_q == FramesW'(FrameBuffers);

  // A frame claims the buffer after the complete ones. The head buffer stays claimed through
  // the last cycle of its line write, so a frame that arrives then finds both held.
  assign overrun = first_beat && both_held;
  assign claim = first_beat && !both_held;
  assign store = claim || (beat && !skipping && filling_q);
  assign store_buffer = filling_q ? fill_buffer_q : head_q + BufferW'(frames_q);
  assign store_index = filling_q ? beat_q : '0;

  assign early_last = store && s_arr_tlast && (store_index != LastChannel);
  assign missing_last = store && !s_arr_tlast && (store_index == LastChannel);
  assign frame_err = early_last || missing_last;
  assign complete = store && s_arr_tlast && (store_index == LastChannel);

  // frame assembly
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skip_q <= 1'b0;
      filling_q <= 1'b0;
      beat_q <= '0;
      fill_buffer_q <= '0;
    end else if (!ctrl.enable) begin
      skip_q <= 1'b0;
      filling_q <= 1'b0;
      beat_q <= '0;
    end else if (skipping) begin
      skip_q <= !(beat && s_arr_tlast);
    end else if (beat) begin
      if (overrun) begin
        skip_q <= !s_arr_tlast;
      end else begin
        skip_q <= missing_last;
        filling_q <= !frame_err && !complete;
        beat_q <= store_index + 1'b1;
        fill_buffer_q <= store_buffer;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (store) begin
      buffer_q[store_buffer][store_index] <= s_arr_tdata;
    end
  end

  // line write of the head frame
  assign start_write = ctrl.enable && (frames_q != '0) && !writing_q && !ready_q && !pass.running;
  assign write_active = ctrl.enable && (writing_q || start_write);
  assign write_channel = writing_q ? channel_q : '0;
  assign write_end = write_active && (write_channel == LastChannel);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writing_q <= 1'b0;
      channel_q <= '0;
    end else if (!ctrl.enable || write_end) begin
      writing_q <= 1'b0;
      channel_q <= '0;
    end else if (write_active) begin
      writing_q <= 1'b1;
      channel_q <= write_channel + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frames_q <= '0;
      head_q   <= '0;
    end else if (!ctrl.enable) begin
      frames_q <= '0;
      head_q   <= '0;
    end else begin
      frames_q <= frames_q + FramesW'(complete) - FramesW'(write_end);
      if (write_end) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  assign line_wr.valid = write_active;
  assign line_wr.channel = write_channel;
  assign line_wr.sample = buffer_q[head_q][write_channel];
  assign line_wr.last = write_end;

  // frame waiting for its pass
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else if (!ctrl.enable) begin
      ready_q <= 1'b0;
    end else if (write_end) begin
      ready_q <= 1'b1;
    end else if (pass.take) begin
      ready_q <= 1'b0;
    end
  end

  // The waiting frame is discarded in the first cycle with enable clear, so ready is gated
  // rather than left for the register to drop a cycle late.
  assign pass.ready = ready_q && ctrl.enable;

  // event pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overrun_q   <= 1'b0;
      frame_err_q <= 1'b0;
    end else begin
      overrun_q   <= overrun;
      frame_err_q <= frame_err;
    end
  end

  assign ctrl.ev_overrun   = overrun_q;
  assign ctrl.ev_frame_err = frame_err_q;

endmodule
