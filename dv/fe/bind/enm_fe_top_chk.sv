module enm_fe_top_chk (
    input logic clk,
    input logic rst_n,

    input logic        s_adc_tvalid,
    input logic        s_adc_tready,
    input logic [15:0] s_adc_tdata,

    input logic        m_bb_tvalid,
    input logic        m_bb_tready,
    input logic [31:0] m_bb_tdata,
    input logic [ 1:0] m_bb_tuser,
    input logic        m_bb_tlast,

    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        irq
);

  localparam logic [11:0] IrqStatusAddr = 12'h03C;
  localparam logic [11:0] IrqEnableAddr = 12'h040;
  localparam int NumCauses = 5;
  localparam int HeaderBeats = 8;
  localparam logic [7:0] Marker = 8'hF5;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic access;
  logic setup_q;
  logic counted;
  logic bb_beat;
  logic unused;
  assign unused  = ^{pwdata[31:NumCauses], pstrb[3:1]};
  assign access  = psel && penable;
  assign counted = access && setup_q;
  assign bb_beat = m_bb_tvalid && m_bb_tready;

  // an access phase counts only after a setup phase seen out of reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_q <= 1'b0;
    end else begin
      setup_q <= psel && !penable;
    end
  end

  // burst position of the next m_bb beat
  logic        in_burst_q;
  logic [16:0] beat_q;
  logic [15:0] length_q;
  logic [16:0] samples_done;
  logic        cut_beat;
  logic        last_sample;

  assign samples_done = beat_q - 17'(HeaderBeats);
  assign cut_beat = m_bb_tuser[1];
  assign last_sample = in_burst_q && beat_q >= 17'(HeaderBeats) && length_q != '0 &&
      samples_done == 17'(length_q) - 17'd1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_burst_q <= 1'b0;
      beat_q <= '0;
      length_q <= '0;
    end else if (bb_beat) begin
      if (m_bb_tlast) begin
        in_burst_q <= 1'b0;
        beat_q <= '0;
      end else begin
        in_burst_q <= 1'b1;
        beat_q <= in_burst_q ? beat_q + 17'd1 : 17'd1;
      end
      if (in_burst_q && beat_q == 17'd2) length_q <= m_bb_tdata[15:0];
    end
  end

  // interrupt enable as written
  logic [NumCauses-1:0] irq_enable_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (counted && pwrite && !pslverr && paddr == IrqEnableAddr && pstrb[0]) begin
      irq_enable_q <= pwdata[NumCauses-1:0];
    end
  end

  // converter port
  a_adc_ready_out_of_reset :
  assert property (@(posedge clk) rst_n |-> s_adc_tready)
  else $error("s_adc_tready low out of reset");

  a_adc_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_adc_tready)
  else $error("s_adc_tready high in reset");

  a_adc_beat_known :
  assert property (s_adc_tvalid |-> !$isunknown(s_adc_tdata))
  else $error("s_adc beat with unknown data");

  // output stream
  a_bb_idle_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n && $past(!rst_n) |-> !m_bb_tvalid)
  else $error("m_bb_tvalid high in reset");

  a_bb_held :
  assert property (m_bb_tvalid && !m_bb_tready |=> m_bb_tvalid && $stable(
      {m_bb_tdata, m_bb_tuser, m_bb_tlast}
  ))
  else $error("m_bb beat dropped or changed before its transfer");

  a_bb_known :
  assert property (!$isunknown(
      m_bb_tvalid
  ) && (!m_bb_tvalid || !$isunknown(
      {m_bb_tdata, m_bb_tuser, m_bb_tlast}
  )))
  else $error("m_bb valid or beat unknown");

  a_bb_start_first :
  assert property (bb_beat |-> m_bb_tuser[0] == !in_burst_q)
  else $error("start bit on a beat other than the first header beat, or missing");

  a_bb_marker :
  assert property (bb_beat && !in_burst_q |-> m_bb_tdata[31:24] == Marker && m_bb_tdata[23:19] == '0)
  else $error("first header beat without its marker or with unused bits set");

  a_bb_header_unused :
  assert property (bb_beat && in_burst_q && beat_q == 17'd2 |-> m_bb_tdata[15:0] != '0)
  else $error("header gives a burst of no samples");

  a_bb_no_last_in_header :
  assert property (bb_beat && (!in_burst_q || beat_q < 17'(HeaderBeats)) |-> !m_bb_tlast)
  else $error("TLAST inside a header");

  a_bb_abort_with_last :
  assert property (bb_beat && cut_beat |-> m_bb_tlast)
  else $error("abort bit without TLAST");

  a_bb_last_on_last_sample :
  assert property (bb_beat && last_sample |-> m_bb_tlast)
  else $error("last sample beat without TLAST");

  a_bb_last_only_at_end :
  assert property (bb_beat && m_bb_tlast && !cut_beat |-> last_sample)
  else $error("TLAST on a beat other than the last sample");

  a_bb_cut_count :
  assert property (bb_beat && cut_beat && in_burst_q |-> beat_q >= 17'(HeaderBeats) &&
      m_bb_tdata == {15'd0, samples_done} && samples_done < 17'(length_q))
  else $error("cut beat with a wrong count, inside the header or after a full burst");

  // register port
  // sampled reset, so that the release edge itself is not checked
  a_apb_ready :
  assert property (@(posedge clk) disable iff (1'b0) rst_n |-> pready)
  else $error("pready low out of reset");

  // sampled reset in the antecedent, so that an access held through reset is checked in the
  // first cycle after it and not at the release edge
  a_apb_setup_in_reset :
  assert property (@(posedge clk) disable iff (1'b0)
      rst_n && access && !setup_q |-> pready && !pslverr && prdata == '0)
  else $error("access phase after a setup phase in reset not answered as an access in reset");

  a_apb_error_in_access :
  assert property (pslverr |-> access)
  else $error("pslverr outside an access phase");

  a_apb_read_known :
  assert property (access && !pwrite |-> !$isunknown(prdata) && !$isunknown(pslverr))
  else $error("unknown APB read response");

  a_apb_host_setup :
  assert property (psel && !penable |=> psel && penable)
  else $error("testbench APB host left out its access phase");

  a_apb_host_enable :
  assert property (penable |-> psel)
  else $error("testbench APB host raised penable without psel");

  // interrupt
  a_irq_known :
  assert property (!$isunknown(irq))
  else $error("irq unknown");

  a_irq_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n && $past(!rst_n) |-> !irq)
  else $error("irq high in reset");

  // irq is registered from the values that the registers take, so it matches a read in
  // its own cycle
  a_irq_follows_status :
  assert property (counted && !pwrite && !pslverr && paddr == IrqStatusAddr |->
      irq == |(prdata[NumCauses-1:0] & irq_enable_q))
  else $error("irq differs from IRQ_STATUS and IRQ_ENABLE as read");

  // cover points
  c_bb_backpressure :
  cover property (m_bb_tvalid && !m_bb_tready);
  c_bb_cut :
  cover property (bb_beat && cut_beat);
  c_bb_full :
  cover property (bb_beat && m_bb_tlast && !cut_beat);
  c_bb_reset_in_burst :
  cover property (@(posedge clk) disable iff (1'b0) in_burst_q && !rst_n);
  c_apb_setup_in_reset :
  cover property (@(posedge clk) disable iff (1'b0) rst_n && access && !setup_q);
  c_apb_error :
  cover property (access && pslverr);
  c_irq :
  cover property (!irq ##1 irq);

endmodule

bind enm_fe_top enm_fe_top_chk u_top_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_adc_tvalid(s_adc_tvalid),
    .s_adc_tready(s_adc_tready),
    .s_adc_tdata(s_adc_tdata),
    .m_bb_tvalid(m_bb_tvalid),
    .m_bb_tready(m_bb_tready),
    .m_bb_tdata(m_bb_tdata),
    .m_bb_tuser(m_bb_tuser),
    .m_bb_tlast(m_bb_tlast),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq)
);
