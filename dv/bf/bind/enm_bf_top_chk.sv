module enm_bf_top_chk
  import enm_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               s_arr_tvalid,
    input logic               s_arr_tready,
    input logic [SampleW-1:0] s_arr_tdata,
    input logic               s_arr_tlast,

    input logic               m_beam_tvalid,
    input logic               m_beam_tready,
    input logic [SampleW-1:0] m_beam_tdata,
    input logic [  BeamW-1:0] m_beam_tdest,
    input logic               m_beam_tuser,
    input logic               m_beam_tlast,

    input logic [ApbAddrW-1:0] paddr,
    input logic                psel,
    input logic                penable,
    input logic                pwrite,
    input logic [        31:0] pwdata,
    input logic [         3:0] pstrb,
    input logic [        31:0] prdata,
    input logic                pready,
    input logic                pslverr,
    input logic                irq,

    input logic             take,
    input logic             drop,
    input logic [Beams-1:0] take_mask
);

  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueW = 3;
  localparam logic [ApbAddrW-1:0] SteerLast = RegSteerBase + ApbAddrW'(4 * (Pairs - 1));

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic beat;
  logic access;
  logic setup_q;
  logic counted;
  logic steer_read;
  logic unused;

  assign beat = m_beam_tvalid && m_beam_tready;
  assign access = psel && penable;
  assign counted = access && setup_q;
  assign steer_read = !pwrite && paddr >= RegSteerBase && paddr <= SteerLast && paddr[1:0] == 2'b00;
  assign unused = ^{s_arr_tdata, s_arr_tlast, m_beam_tdata, pwdata[31:NumIrqs], pstrb[3:1]};

  // an access phase counts only after a setup phase seen out of reset
  logic waiting_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_q   <= 1'b0;
      waiting_q <= 1'b0;
    end else begin
      setup_q   <= psel && !penable;
      waiting_q <= access && !pready;
    end
  end

  // groups owed on m_beam, pushed the cycle after their take
  logic              push_q;
  logic [ Beams-1:0] mask_queue_q[QueueDepth];
  logic [QueueW-1:0] head_q;
  logic [QueueW-1:0] tail_q;
  logic [  QueueW:0] groups_q;
  logic              pop;

  assign pop = beat && m_beam_tlast && groups_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_q   <= 1'b0;
      head_q   <= '0;
      tail_q   <= '0;
      groups_q <= '0;
    end else begin
      push_q <= take && !drop;
      if (push_q) begin
        mask_queue_q[tail_q] <= take_mask;
        tail_q <= tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      groups_q <= groups_q + (QueueW + 1)'(push_q) - (QueueW + 1)'(pop);
    end
  end

  // position inside the group at the head
  logic             in_group_q;
  logic [BeamW-1:0] last_beam_q;
  logic             mark_q;
  logic [Beams-1:0] head_mask;
  logic [Beams-1:0] remaining;
  logic [BeamW-1:0] next_beam;
  logic             last_expected;

  assign head_mask = mask_queue_q[head_q];

  always_comb begin
    next_beam = '0;
    for (int b = 0; b < Beams; b++) begin
      remaining[b] = head_mask[b] && (!in_group_q || BeamW'(b) > last_beam_q);
    end
    for (int b = Beams - 1; b >= 0; b--) begin
      if (remaining[b]) begin
        next_beam = BeamW'(b);
      end
    end
    last_expected = (remaining & (remaining - 1'b1)) == '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_group_q  <= 1'b0;
      last_beam_q <= '0;
      mark_q      <= 1'b0;
    end else if (beat) begin
      in_group_q  <= !m_beam_tlast;
      last_beam_q <= m_beam_tdest;
      if (!in_group_q) begin
        mark_q <= m_beam_tuser;
      end
    end
  end

  // interrupt enable as written
  logic [NumIrqs-1:0] irq_enable_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (counted && pwrite && pready && !pslverr && paddr == RegIrqEnable && pstrb[0]) begin
      irq_enable_q <= pwdata[NumIrqs-1:0];
    end
  end

  // converter port
  a_arr_ready :
  assert property (@(posedge clk) disable iff (1'b0) s_arr_tready == rst_n)
  else $error("s_arr_tready differs from rst_n");

  a_arr_known :
  assert property (!$isunknown(s_arr_tvalid))
  else $error("s_arr_tvalid unknown");

  // output stream
  // a registered valid takes its reset value at the first reset edge, so the reset cycle
  // before it is not checked
  a_beam_idle_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n && $past(!rst_n) |-> !m_beam_tvalid)
  else $error("m_beam_tvalid high in reset");

  a_beam_held :
  assert property (m_beam_tvalid && !m_beam_tready |=> m_beam_tvalid && $stable(
      {m_beam_tdata, m_beam_tdest, m_beam_tuser, m_beam_tlast}
  ))
  else $error("m_beam beat dropped or changed before its transfer");

  a_beam_known :
  assert property (!$isunknown(
      m_beam_tvalid
  ) && (!m_beam_tvalid || !$isunknown(
      {m_beam_tdata, m_beam_tdest, m_beam_tuser, m_beam_tlast}
  )))
  else $error("m_beam valid or beat unknown");

  a_beam_owed :
  assert property (beat |-> groups_q != '0)
  else $error("m_beam beat with no group owed by a take");

  a_beam_increasing :
  assert property (beat && in_group_q |-> m_beam_tdest > last_beam_q)
  else $error("beam index not above the previous beat of its group");

  a_beam_next_enabled :
  assert property (beat && groups_q != '0 |-> m_beam_tdest == next_beam)
  else $error("beat is not the next enabled beam of its group's mask");

  a_beam_mark_group :
  assert property (beat && in_group_q |-> m_beam_tuser == mark_q)
  else $error("discontinuity mark differs within a group");

  a_beam_last :
  assert property (beat && groups_q != '0 |-> m_beam_tlast == last_expected)
  else $error("TLAST not on the last enabled beam of the group");

  a_group_queue :
  assert property (push_q |-> groups_q < (QueueW + 1)'(QueueDepth) || pop)
  else $error("checker group queue overflow");

  // register port
  a_apb_ready_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !pready)
  else $error("pready high in reset");

  a_apb_ready :
  assert property (counted && !steer_read |-> pready)
  else $error("access other than a steering table read not completed in its first cycle");

  a_apb_steer_wait :
  assert property (counted && steer_read |-> !pready ##1 !pready ##1 pready)
  else $error("steering table read not completed in its third access cycle");

  a_apb_error_in_access :
  assert property (pslverr |-> access && pready)
  else $error("pslverr outside a completing access phase");

  a_apb_read_zero :
  assert property (!(access && pready && !pwrite) |-> prdata == '0)
  else $error("prdata not zero outside a completing read");

  a_apb_read_known :
  assert property (access && pready && !pwrite |-> !$isunknown(prdata) && !$isunknown(pslverr))
  else $error("unknown APB read response");

  // sampled reset in the antecedent, so that an access held through reset is checked in the
  // first cycle after it and not at the release edge
  a_apb_setup_in_reset :
  assert property (@(posedge clk) disable iff (1'b0)
      rst_n && access && !setup_q && !waiting_q |-> pready && !pslverr && prdata == '0)
  else $error("access phase after a setup phase in reset not answered as an access in reset");

  a_apb_host_setup :
  assert property (psel && !penable |=> psel && penable)
  else $error("testbench APB host left out its access phase");

  a_apb_host_hold :
  assert property (access && !pready |=> access && $stable({paddr, pwrite, pwdata, pstrb}))
  else $error("testbench APB host changed an access in its wait states");

  // interrupt
  a_irq_known :
  assert property (@(posedge clk) disable iff (1'b0) rst_n |-> !$isunknown(irq))
  else $error("irq unknown out of reset");

  a_irq_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n && $past(!rst_n) |-> !irq)
  else $error("irq high in reset");

  a_irq_follows_status :
  assert property (counted && !pwrite && pready && !pslverr && paddr == RegIrqStatus |->
      irq == |(prdata[NumIrqs-1:0] & irq_enable_q))
  else $error("irq differs from IRQ_STATUS and IRQ_ENABLE as read");

  // cover points
  c_beam_backpressure :
  cover property (m_beam_tvalid && !m_beam_tready);
  c_beam_single :
  cover property (beat && !in_group_q && m_beam_tlast);
  c_beam_full_group :
  cover property (beat && m_beam_tlast && m_beam_tdest == BeamW'(Beams - 1) && head_mask == '1);
  c_beam_mark :
  cover property (beat && m_beam_tuser);
  c_drop :
  cover property (take && drop);
  c_apb_steer_read :
  cover property (counted && steer_read);
  c_apb_error :
  cover property (access && pready && pslverr);
  c_irq :
  cover property (!irq ##1 irq);

  // cover points of the test plan
  c_steer_read_waits :
  cover property (counted && steer_read && !pready ##1 access && !pready ##1 access && pready);
  c_setup_in_reset :
  cover property (@(posedge clk) disable iff (1'b0) !rst_n && psel && !penable ##1 rst_n && access);
  c_access_across_reset :
  cover property (@(posedge clk) disable iff (1'b0) !rst_n && access ##1 rst_n && access);
  c_tlast_first_beat :
  cover property (s_arr_tvalid && s_arr_tlast ##1 (!s_arr_tvalid) [*0:2000] ##1
      s_arr_tvalid && s_arr_tlast);

endmodule

bind enm_bf_top enm_bf_top_chk u_top_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_arr_tvalid(s_arr_tvalid),
    .s_arr_tready(s_arr_tready),
    .s_arr_tdata(s_arr_tdata),
    .s_arr_tlast(s_arr_tlast),
    .m_beam_tvalid(m_beam_tvalid),
    .m_beam_tready(m_beam_tready),
    .m_beam_tdata(m_beam_tdata),
    .m_beam_tdest(m_beam_tdest),
    .m_beam_tuser(m_beam_tuser),
    .m_beam_tlast(m_beam_tlast),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .take(pass.take),
    .drop(ctrl.ev_drop),
    .take_mask(pass.beam_mask)
);
