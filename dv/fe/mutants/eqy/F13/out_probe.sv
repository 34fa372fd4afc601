module out_probe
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

    // samp
    input logic samp_valid,
    output logic samp_ready,
    input logic samp_start,
    input logic samp_last,
    input logic samp_cut,
    input record_t samp_rec,
    input logic signed [IqW-1:0] samp_sample_i,
    input logic signed [IqW-1:0] samp_sample_q,
    input logic [LengthW-1:0] samp_delivered,

    // m_bb
    output logic m_bb_tvalid,
    input logic m_bb_tready,
    output logic [SampleW-1:0] m_bb_tdata,
    output logic [BbUserW-1:0] m_bb_tuser,
    output logic m_bb_tlast,

    // registers of the unit
    output logic [1:0] state,
    output logic [1:0] advance,
    output logic [HeaderIndexW-1:0] header_index,
    output logic rotating,
    output logic pending,
    output logic rotator_run,
    output logic [IterW-1:0] rotator_iter,
    output logic rotator_done,
    output logic bb_valid,
    output logic [HeaderW-1:0] header,
    output logic [PhaseW-1:0] theta,
    output logic [PhaseW/2:0] theta_low,
    output logic [PhaseW/2-1:0] theta_high,
    output logic [RotatorW-1:0] rotator,
    output logic [SampleW+BbUserW:0] beat
);

  enm_fe_samp_if samp ();
  enm_axis_if #(
      .DataW(SampleW),
      .UserW(BbUserW)
  ) m_bb ();

  assign samp.valid = samp_valid;
  assign samp_ready = samp.ready;
  assign samp.start = samp_start;
  assign samp.last = samp_last;
  assign samp.cut = samp_cut;
  assign samp.rec = samp_rec;
  assign samp.sample_i = samp_sample_i;
  assign samp.sample_q = samp_sample_q;
  assign samp.delivered = samp_delivered;
  assign m_bb.tready = m_bb_tready;
  assign m_bb_tvalid = m_bb.tvalid;
  assign m_bb_tdata = m_bb.tdata;
  assign m_bb_tuser = m_bb.tuser;
  assign m_bb_tlast = m_bb.tlast;

  enm_fe_out u_out (
      .clk  (clk),
      .rst_n(rst_n),
      .samp (samp.sink),
      .m_bb (m_bb.source)
  );

  // registers with a reset
  assign state = u_out.state;
  assign advance = u_out.advance;
  assign header_index = u_out.header_index;
  assign rotating = u_out.rotating;
  assign pending = u_out.pending;
  assign rotator_run = u_out.u_rotator.run_q;
  assign rotator_iter = u_out.u_rotator.iter_q;
  assign rotator_done = u_out.u_rotator.done;
  assign bb_valid = u_out.bb_valid;

  // registers without one
  assign header = {
    u_out.header[0],
    u_out.header[1],
    u_out.header[2],
    u_out.header[3],
    u_out.header[4],
    u_out.header[5],
    u_out.header[6],
    u_out.header[7],
    u_out.rot_inc
  };
  assign theta = u_out.theta;
  assign theta_low = u_out.theta_low_q;
  assign theta_high = u_out.theta_high_q;
  assign rotator = {
    u_out.pending_last,
    u_out.u_rotator.x_q,
    u_out.u_rotator.y_q,
    u_out.u_rotator.z_low_q,
    u_out.u_rotator.z_high_q,
    u_out.u_rotator.z_carry_q,
    u_out.u_rotator.x_sel_q,
    u_out.u_rotator.y_sel_q,
    u_out.u_rotator.step_angle_q,
    u_out.u_rotator.step_negated_q,
    u_out.u_rotator.g_dir_rotate.z_negative_q
  };
  assign beat = {u_out.bb_data, u_out.bb_user, u_out.bb_last};

endmodule
