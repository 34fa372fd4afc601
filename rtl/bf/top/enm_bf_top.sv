module enm_bf_top
  import enm_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // array frames from the converter
    input logic s_arr_tvalid,
    output logic s_arr_tready,
    input logic [SampleW-1:0] s_arr_tdata,
    input logic s_arr_tlast,

    // beam samples
    output logic m_beam_tvalid,
    input logic m_beam_tready,
    output logic [SampleW-1:0] m_beam_tdata,
    output logic [BeamW-1:0] m_beam_tdest,
    output logic m_beam_tuser,
    output logic m_beam_tlast,

    // apb4 registers
    input logic [ApbAddrW-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,

    output logic irq
);

  enm_bf_ctrl_if ctrl ();
  enm_bf_line_wr_if line_wr ();
  enm_bf_line_rd_if line_rd ();
  enm_bf_pass_if pass ();
  enm_bf_tap_if tap ();
  enm_bf_beam_if beam ();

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

  enm_bf_line u_line (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl.line),
      .line_wr(line_wr.sink),
      .line_rd(line_rd.line)
  );

  enm_bf_steer u_steer (
      .clk  (clk),
      .rst_n(rst_n),
      .ctrl (ctrl.steer),
      .pass (pass.steer),
      .tap  (tap.steer)
  );

  enm_bf_engine u_engine (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl.engine),
      .pass(pass.engine),
      .line_rd(line_rd.engine),
      .tap(tap.engine),
      .beam(beam.source)
  );

  enm_bf_out u_out (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl.out),
      .pass(pass.out),
      .beam(beam.sink),
      .m_beam_tvalid(m_beam_tvalid),
      .m_beam_tready(m_beam_tready),
      .m_beam_tdata(m_beam_tdata),
      .m_beam_tdest(m_beam_tdest),
      .m_beam_tuser(m_beam_tuser),
      .m_beam_tlast(m_beam_tlast)
  );

  enm_bf_meter u_meter (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl.meter),
      .line_wr(line_wr.monitor),
      .pass(pass.meter),
      .beam(beam.monitor)
  );

  enm_bf_control u_control (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .ctrl(ctrl.control)
  );

endmodule
