module out_miter
  import enm_fe_pkg::*;
#(
    parameter int unsigned HeaderIndexW = $clog2(HeaderBeats),
    parameter int unsigned IterW = $clog2(CordicIters + 1),
    parameter int unsigned HeaderW = HeaderBeats * SampleW + PhaseW,
    // pending_last, then x, y, z halves, carry, selects, angles and direction
    parameter int unsigned RotatorW = 171
) (
    input logic clk,
    input logic rst_n,
    input logic samp_valid,
    input logic samp_start,
    input logic samp_last,
    input logic samp_cut,
    input record_t samp_rec,
    input logic signed [IqW-1:0] samp_sample_i,
    input logic signed [IqW-1:0] samp_sample_q,
    input logic [LengthW-1:0] samp_delivered,
    input logic idle_start,
    input logic idle_last,
    input logic idle_cut,
    input record_t idle_rec,
    input logic signed [IqW-1:0] idle_sample_i,
    input logic signed [IqW-1:0] idle_sample_q,
    input logic [LengthW-1:0] idle_delivered,
    input logic m_bb_tready
);

  localparam logic [1:0] OutIdle = 2'd0;

  typedef struct packed {
    logic samp_ready;
    logic m_bb_tvalid;
    logic [SampleW-1:0] m_bb_tdata;
    logic [BbUserW-1:0] m_bb_tuser;
    logic m_bb_tlast;
    logic [1:0] state;
    logic [1:0] advance;
    logic [HeaderIndexW-1:0] header_index;
    logic rotating;
    logic pending;
    logic rotator_run;
    logic [IterW-1:0] rotator_iter;
    logic rotator_done;
    logic bb_valid;
    logic [HeaderW-1:0] header;
    logic [PhaseW-1:0] theta;
    logic [PhaseW/2:0] theta_low;
    logic [PhaseW/2-1:0] theta_high;
    logic [RotatorW-1:0] rotator;
    logic [SampleW+BbUserW:0] beat;
  } copy_t;

  copy_t gold;
  copy_t gate;

  // the mutant sees the gold beat while valid is high and its own fields otherwise
  logic gate_start;
  logic gate_last;
  logic gate_cut;
  record_t gate_rec;
  logic signed [IqW-1:0] gate_sample_i;
  logic signed [IqW-1:0] gate_sample_q;
  logic [LengthW-1:0] gate_delivered;

  assign gate_start = samp_valid ? samp_start : idle_start;
  assign gate_last = samp_valid ? samp_last : idle_last;
  assign gate_cut = samp_valid ? samp_cut : idle_cut;
  assign gate_rec = samp_valid ? samp_rec : idle_rec;
  assign gate_sample_i = samp_valid ? samp_sample_i : idle_sample_i;
  assign gate_sample_q = samp_valid ? samp_sample_q : idle_sample_q;
  assign gate_delivered = samp_valid ? samp_delivered : idle_delivered;

  out_gold u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .samp_valid(samp_valid),
      .samp_ready(gold.samp_ready),
      .samp_start(samp_start),
      .samp_last(samp_last),
      .samp_cut(samp_cut),
      .samp_rec(samp_rec),
      .samp_sample_i(samp_sample_i),
      .samp_sample_q(samp_sample_q),
      .samp_delivered(samp_delivered),
      .m_bb_tvalid(gold.m_bb_tvalid),
      .m_bb_tready(m_bb_tready),
      .m_bb_tdata(gold.m_bb_tdata),
      .m_bb_tuser(gold.m_bb_tuser),
      .m_bb_tlast(gold.m_bb_tlast),
      .state(gold.state),
      .advance(gold.advance),
      .header_index(gold.header_index),
      .rotating(gold.rotating),
      .pending(gold.pending),
      .rotator_run(gold.rotator_run),
      .rotator_iter(gold.rotator_iter),
      .rotator_done(gold.rotator_done),
      .bb_valid(gold.bb_valid),
      .header(gold.header),
      .theta(gold.theta),
      .theta_low(gold.theta_low),
      .theta_high(gold.theta_high),
      .rotator(gold.rotator),
      .beat(gold.beat)
  );

  out_gate u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .samp_valid(samp_valid),
      .samp_ready(gate.samp_ready),
      .samp_start(gate_start),
      .samp_last(gate_last),
      .samp_cut(gate_cut),
      .samp_rec(gate_rec),
      .samp_sample_i(gate_sample_i),
      .samp_sample_q(gate_sample_q),
      .samp_delivered(gate_delivered),
      .m_bb_tvalid(gate.m_bb_tvalid),
      .m_bb_tready(m_bb_tready),
      .m_bb_tdata(gate.m_bb_tdata),
      .m_bb_tuser(gate.m_bb_tuser),
      .m_bb_tlast(gate.m_bb_tlast),
      .state(gate.state),
      .advance(gate.advance),
      .header_index(gate.header_index),
      .rotating(gate.rotating),
      .pending(gate.pending),
      .rotator_run(gate.rotator_run),
      .rotator_iter(gate.rotator_iter),
      .rotator_done(gate.rotator_done),
      .bb_valid(gate.bb_valid),
      .header(gate.header),
      .theta(gate.theta),
      .theta_low(gate.theta_low),
      .theta_high(gate.theta_high),
      .rotator(gate.rotator),
      .beat(gate.beat)
  );

  // registers are arbitrary until the first reset cycle
  logic armed;

  initial armed = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b1;
    end
  end

  // ports
  logic ready_equal;
  logic valid_equal;
  logic beat_equal;

  assign ready_equal = !(rst_n && samp_valid) || (gold.samp_ready == gate.samp_ready);
  assign valid_equal = gold.m_bb_tvalid == gate.m_bb_tvalid;
  assign beat_equal = !gold.m_bb_tvalid ||
      ({gold.m_bb_tdata, gold.m_bb_tuser, gold.m_bb_tlast} ==
       {gate.m_bb_tdata, gate.m_bb_tuser, gate.m_bb_tlast});

  // Registers that are reset match always. The others match only while they will be read:
  // the header words, rot_inc and theta out of idle, the halves of the theta sum in the two
  // cycles after a sample, the rotator while it runs or holds a result, and the output
  // register while its beat is valid.
  logic control_equal;
  logic header_equal;
  logic sum_low_equal;
  logic sum_equal;
  logic rotator_equal;
  logic register_equal;
  logic rotator_busy;

  assign rotator_busy = gold.rotating || gold.pending || gold.rotator_run || gold.rotator_done;
  assign control_equal = (gold.state == gate.state) && (gold.advance == gate.advance) &&
      (gold.header_index == gate.header_index) && (gold.rotating == gate.rotating) &&
      (gold.pending == gate.pending) && (gold.rotator_run == gate.rotator_run) &&
      (gold.rotator_iter == gate.rotator_iter) && (gold.rotator_done == gate.rotator_done) &&
      (gold.bb_valid == gate.bb_valid);
  assign header_equal = (gold.state == OutIdle) ||
      ((gold.header == gate.header) && (gold.theta == gate.theta));
  assign sum_low_equal = !gold.advance[0] ||
      ((gold.header[PhaseW-1:0] == gate.header[PhaseW-1:0]) && (gold.theta == gate.theta) &&
       (gold.theta_low == gate.theta_low));
  assign sum_equal = !gold.advance[1] ||
      ((gold.theta_low == gate.theta_low) && (gold.theta_high == gate.theta_high));
  assign rotator_equal = !rotator_busy || (gold.rotator == gate.rotator);
  assign register_equal = !gold.bb_valid || (gold.beat == gate.beat);

  always_comb begin
    if (armed) begin
      a_ready : assert (ready_equal);
      a_valid : assert (valid_equal);
      a_beat : assert (beat_equal);
      a_control : assert (control_equal);
      a_header : assert (header_equal);
      a_sum_low : assert (sum_low_equal);
      a_sum : assert (sum_equal);
      a_rotator : assert (rotator_equal);
      a_register : assert (register_equal);
    end
  end

endmodule
