module enm_fe_top
  import enm_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // converter samples
    input logic s_adc_tvalid,
    output logic s_adc_tready,
    input logic [AdcW-1:0] s_adc_tdata,

    // bursts to the demodulator
    output logic m_bb_tvalid,
    input logic m_bb_tready,
    output logic [SampleW-1:0] m_bb_tdata,
    output logic [BbUserW-1:0] m_bb_tuser,
    output logic m_bb_tlast,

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

  enm_axis_if #(
      .DataW(AdcW),
      .UserW(1)
  ) adc_if ();
  enm_axis_if #(
      .DataW(SampleW),
      .UserW(BbUserW)
  ) bb_out_if ();

  enm_fe_bb_if bb_if ();
  enm_fe_ring_rd_if corr_rd_if ();
  enm_fe_ring_rd_if resamp_rd_if ();
  enm_fe_ring_stat_if stat_if ();
  enm_fe_metric_if metric_if ();
  enm_fe_rec_if rec_if ();
  enm_fe_samp_if samp_if ();
  enm_fe_ctrl_if ctrl_if ();

  // flat ports
  assign adc_if.tvalid = s_adc_tvalid;
  assign adc_if.tdata = s_adc_tdata;
  assign adc_if.tuser = '0;
  assign adc_if.tlast = 1'b0;
  assign s_adc_tready = adc_if.tready;

  assign m_bb_tvalid = bb_out_if.tvalid;
  assign m_bb_tdata = bb_out_if.tdata;
  assign m_bb_tuser = bb_out_if.tuser;
  assign m_bb_tlast = bb_out_if.tlast;
  assign bb_out_if.tready = m_bb_tready;

  enm_fe_ddc u_ddc (
      .clk(clk),
      .rst_n(rst_n),
      .s_adc(adc_if.sink),
      .bb(bb_if.source),
      .ctrl(ctrl_if.ddc)
  );

  enm_fe_ring u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .bb(bb_if.sink),
      .corr_rd(corr_rd_if.ring),
      .resamp_rd(resamp_rd_if.ring),
      .stat(stat_if.ring),
      .ctrl(ctrl_if.ring)
  );

  enm_fe_corr u_corr (
      .clk(clk),
      .rst_n(rst_n),
      .rd(corr_rd_if.reader),
      .stat(stat_if.corr),
      .metric(metric_if.source),
      .ctrl(ctrl_if.corr)
  );

  enm_fe_sync u_sync (
      .clk(clk),
      .rst_n(rst_n),
      .metric(metric_if.sink),
      .rec(rec_if.source),
      .ctrl(ctrl_if.sync)
  );

  enm_fe_resamp u_resamp (
      .clk(clk),
      .rst_n(rst_n),
      .rec(rec_if.sink),
      .rd(resamp_rd_if.reader),
      .stat(stat_if.reader),
      .samp(samp_if.source),
      .ctrl(ctrl_if.resamp)
  );

  enm_fe_out u_out (
      .clk  (clk),
      .rst_n(rst_n),
      .samp (samp_if.sink),
      .m_bb (bb_out_if.source)
  );

  enm_fe_control u_control (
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
      .ctrl(ctrl_if.control)
  );

endmodule
