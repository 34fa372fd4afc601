module enm_harq_top
  import enm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // demodulator llrs
    input logic s_llr_tvalid,
    output logic s_llr_tready,
    input logic [31:0] s_llr_tdata,
    input logic [1:0] s_llr_tuser,
    input logic s_llr_tlast,

    // coded increments to the modulator
    output logic m_mod_tvalid,
    input logic m_mod_tready,
    output logic [31:0] m_mod_tdata,
    output logic [0:0] m_mod_tuser,
    output logic m_mod_tlast,

    // transmit commands and payloads from the host
    input logic s_pay_tvalid,
    output logic s_pay_tready,
    input logic [31:0] s_pay_tdata,
    input logic [0:0] s_pay_tuser,
    input logic s_pay_tlast,

    // decisions and payloads to the host
    output logic m_pay_tvalid,
    input logic m_pay_tready,
    output logic [31:0] m_pay_tdata,
    output logic [0:0] m_pay_tuser,
    output logic m_pay_tlast,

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
      .DataW(32),
      .UserW(2)
  ) llr_if ();
  enm_axis_if #(
      .DataW(32),
      .UserW(1)
  ) mod_if ();
  enm_axis_if #(
      .DataW(32),
      .UserW(1)
  ) pay_in_if ();
  enm_axis_if #(
      .DataW(32),
      .UserW(1)
  ) pay_out_if ();
  enm_burst_if burst_if ();
  enm_soft_rd_if soft_rd_if ();
  enm_job_if job_if ();
  enm_trace_if trace_if ();
  enm_cand_if cand_if ();
  enm_release_if release_if ();
  enm_event_if event_if ();
  enm_ctrl_if ctrl_if ();

  // flat ports to stream interfaces
  assign llr_if.tvalid = s_llr_tvalid;
  assign llr_if.tdata = s_llr_tdata;
  assign llr_if.tuser = s_llr_tuser;
  assign llr_if.tlast = s_llr_tlast;
  assign s_llr_tready = llr_if.tready;

  assign m_mod_tvalid = mod_if.tvalid;
  assign m_mod_tdata = mod_if.tdata;
  assign m_mod_tuser = mod_if.tuser;
  assign m_mod_tlast = mod_if.tlast;
  assign mod_if.tready = m_mod_tready;

  assign pay_in_if.tvalid = s_pay_tvalid;
  assign pay_in_if.tdata = s_pay_tdata;
  assign pay_in_if.tuser = s_pay_tuser;
  assign pay_in_if.tlast = s_pay_tlast;
  assign s_pay_tready = pay_in_if.tready;

  assign m_pay_tvalid = pay_out_if.tvalid;
  assign m_pay_tdata = pay_out_if.tdata;
  assign m_pay_tuser = pay_out_if.tuser;
  assign m_pay_tlast = pay_out_if.tlast;
  assign pay_out_if.tready = m_pay_tready;

  // receive path
  enm_ingest u_ingest (
      .clk  (clk),
      .rst_n(rst_n),
      .s_llr(llr_if),
      .burst(burst_if),
      .ctrl (ctrl_if)
  );

  enm_sbm u_sbm (
      .clk(clk),
      .rst_n(rst_n),
      .burst(burst_if),
      .soft_rd(soft_rd_if),
      .job(job_if),
      .release_in(release_if),
      .event_out(event_if),
      .ctrl(ctrl_if)
  );

  enm_vit_core u_vit_core (
      .clk(clk),
      .rst_n(rst_n),
      .trace(trace_if),
      .soft_rd(soft_rd_if)
  );

  enm_list u_list (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job_if),
      .trace(trace_if),
      .cand (cand_if)
  );

  enm_feedback u_feedback (
      .clk(clk),
      .rst_n(rst_n),
      .cand(cand_if),
      .release_out(release_if),
      .event_in(event_if),
      .m_pay(pay_out_if),
      .ctrl(ctrl_if)
  );

  // transmit path
  enm_transmit u_transmit (
      .clk  (clk),
      .rst_n(rst_n),
      .s_pay(pay_in_if),
      .m_mod(mod_if),
      .ctrl (ctrl_if)
  );

  // registers and interrupt
  enm_control u_control (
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
      .ctrl(ctrl_if)
  );

endmodule
