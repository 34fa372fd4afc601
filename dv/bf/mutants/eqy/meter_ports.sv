module meter_ports
  import enm_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic enable_rise,
    input  logic ev_commit_done,
    input  logic [MeterKW-1:0] meter_k,
    input  logic [4:0] meter_sel_in,
    output logic [MeterResultW-1:0] meter_value,
    output logic [MeterSeqW-1:0] meter_seq,
    output logic ev_meter_ready,

    input logic line_valid,
    input logic [ChannelW-1:0] line_channel,
    input logic [SampleW-1:0] line_sample,
    input logic line_last,

    input logic pass_take,

    input logic beam_valid,
    input logic [BeamW-1:0] beam_beam,
    input logic [SampleW-1:0] beam_sample,
    input logic beam_clip
);

  enm_bf_ctrl_if ctrl ();
  enm_bf_line_wr_if line_wr ();
  enm_bf_pass_if pass ();
  enm_bf_beam_if beam ();

  // The control unit reads meter_value only with a select below 24 (control_env.sv), and
  // the select reaches nothing else, so every other select is mapped to 0 here.
  assign ctrl.meter_sel = (meter_sel_in < 5'd24) ? meter_sel_in : 5'd0;
  assign ctrl.enable_rise = enable_rise;
  assign ctrl.ev_commit_done = ev_commit_done;
  assign ctrl.meter_k = meter_k;
  assign meter_value = ctrl.meter_value;
  assign meter_seq = ctrl.meter_seq;
  assign ev_meter_ready = ctrl.ev_meter_ready;
  assign line_wr.valid = line_valid;
  assign line_wr.channel = line_channel;
  assign line_wr.sample = line_sample;
  assign line_wr.last = line_last;
  assign pass.take = pass_take;
  assign beam.valid = beam_valid;
  assign beam.beam = beam_beam;
  assign beam.sample = beam_sample;
  assign beam.clip = beam_clip;

  enm_bf_meter u_meter (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl.meter),
      .line_wr(line_wr.monitor),
      .pass(pass.meter),
      .beam(beam.monitor)
  );

endmodule
