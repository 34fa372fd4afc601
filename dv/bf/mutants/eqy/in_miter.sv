module in_miter
  import enm_bf_pkg::*;
#(
    parameter int unsigned BufferW = $clog2(FrameBuffers),
    parameter int unsigned FramesW = $clog2(FrameBuffers + 1),
    parameter int unsigned BufferBits = FrameBuffers * Channels * SampleW
) (
    input logic clk,
    input logic rst_n,
    input logic s_arr_tvalid,
    input logic [SampleW-1:0] s_arr_tdata,
    input logic s_arr_tlast,
    input logic enable,
    input logic enable_rise,
    input logic pass_take,
    input logic pass_running
);

  typedef struct packed {
    logic s_arr_tready;
    logic ev_overrun;
    logic ev_frame_err;
    logic line_valid;
    logic [ChannelW-1:0] line_channel;
    logic [SampleW-1:0] line_sample;
    logic line_last;
    logic pass_ready;
  } ports_t;

  typedef struct packed {
    logic filling;
    logic [ChannelW-1:0] beat;
    logic [BufferW-1:0] fill_buffer;
    logic [FramesW-1:0] frames;
    logic [BufferW-1:0] head;
    logic [BufferBits-1:0] buffer;
    logic [ChannelW-1:0] channel;
    logic ready;
    logic overrun;
    logic frame_err;
  } state_t;

  ports_t gold_ports;
  ports_t gate_ports;
  state_t gold_state;
  state_t gate_state;
  logic gold_skip;
  logic gate_skip;
  logic gold_writing;
  logic gate_writing;

  in_gold u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .s_arr_tvalid(s_arr_tvalid),
      .s_arr_tready(gold_ports.s_arr_tready),
      .s_arr_tdata(s_arr_tdata),
      .s_arr_tlast(s_arr_tlast),
      .enable(enable),
      .enable_rise(enable_rise),
      .ev_overrun(gold_ports.ev_overrun),
      .ev_frame_err(gold_ports.ev_frame_err),
      .line_valid(gold_ports.line_valid),
      .line_channel(gold_ports.line_channel),
      .line_sample(gold_ports.line_sample),
      .line_last(gold_ports.line_last),
      .pass_ready(gold_ports.pass_ready),
      .pass_take(pass_take),
      .pass_running(pass_running),
      .skip(gold_skip),
      .filling(gold_state.filling),
      .beat(gold_state.beat),
      .fill_buffer(gold_state.fill_buffer),
      .frames(gold_state.frames),
      .head(gold_state.head),
      .buffer(gold_state.buffer),
      .writing(gold_writing),
      .channel(gold_state.channel),
      .ready(gold_state.ready),
      .overrun(gold_state.overrun),
      .frame_err(gold_state.frame_err)
  );

  in_gate u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .s_arr_tvalid(s_arr_tvalid),
      .s_arr_tready(gate_ports.s_arr_tready),
      .s_arr_tdata(s_arr_tdata),
      .s_arr_tlast(s_arr_tlast),
      .enable(enable),
      .enable_rise(enable_rise),
      .ev_overrun(gate_ports.ev_overrun),
      .ev_frame_err(gate_ports.ev_frame_err),
      .line_valid(gate_ports.line_valid),
      .line_channel(gate_ports.line_channel),
      .line_sample(gate_ports.line_sample),
      .line_last(gate_ports.line_last),
      .pass_ready(gate_ports.pass_ready),
      .pass_take(pass_take),
      .pass_running(pass_running),
      .skip(gate_skip),
      .filling(gate_state.filling),
      .beat(gate_state.beat),
      .fill_buffer(gate_state.fill_buffer),
      .frames(gate_state.frames),
      .head(gate_state.head),
      .buffer(gate_state.buffer),
      .writing(gate_writing),
      .channel(gate_state.channel),
      .ready(gate_state.ready),
      .overrun(gate_state.overrun),
      .frame_err(gate_state.frame_err)
  );

  // both copies power up in the same state
  logic first_q;
  logic reset_q;
  logic enable_q;

  initial first_q = 1'b1;
  initial reset_q = 1'b0;
  initial enable_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q  <= 1'b0;
    reset_q  <= !rst_n;
    enable_q <= enable;
  end

  always_comb begin
    if (first_q) begin
      a_same_start : assume ((gold_state == gate_state) && (gold_skip == gate_skip) &&
                             (gold_writing == gate_writing));
    end
  end

  // ENABLE as the control unit drives it, proved in control_env.sv
  always_comb begin
    if (reset_q) begin
      a_enable_after_reset : assume (!enable);
    end
    if (enable && !enable_q) begin
      a_enable_rise : assume (enable_rise);
    end
  end

  // skip_q may differ only after a cycle with ENABLE low, and writing_q only after a reset
  // cycle, where channel_q is zero
  always_comb begin
    a_ports : assert (gold_ports == gate_ports);
    a_state : assert (gold_state == gate_state);
    a_skip : assert (!enable_q || (gold_skip == gate_skip));
    a_writing : assert (reset_q || (gold_writing == gate_writing));
    a_channel : assert (!reset_q || (gold_state.channel == '0));
  end

endmodule
