module enm_bf_control_chk
  import enm_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [ApbAddrW-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [NumIrqs-1:0] pwdata,
    input logic pstrb,
    input logic [31:0] prdata,
    input logic pready,
    input logic pslverr,
    input logic irq,
    input logic [NumIrqs-1:0] irq_status,
    input logic [NumIrqs-1:0] irq_enable,
    input logic [NumCounters-1:0][CounterW-1:0] counters,
    input logic [NumIrqs-1:0] events,
    input logic enable,
    input logic enable_rise,
    input logic commit,
    input logic commit_pending,
    input logic tbl_wr,
    input logic tbl_rd,
    input logic tbl_rd_valid
);

  // apb phases, tracked here from the bus alone
  logic reset_q;
  logic setup_q;
  logic completes;
  logic write_done;
  logic [NumCounters-1:0] clear;
  logic [NumIrqs-1:0] cause_clear;

  always_ff @(posedge clk) begin
    reset_q <= !rst_n;
    if (!rst_n) begin
      setup_q <= 1'b0;
    end else begin
      setup_q <= psel && !penable;
    end
  end

  assign completes = psel && penable && pready;
  assign write_done = completes && pwrite && setup_q && !pslverr;
  assign clear = (write_done && paddr == RegCounterClear) ?
      (pwdata[NumCounters-1:0] & {NumCounters{pstrb}}) : '0;
  assign cause_clear = (write_done && paddr == RegIrqStatus) ? (pwdata & {NumIrqs{pstrb}}) : '0;

  // apb rules
  a_pready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  a_error_completes :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> completes);

  a_prdata_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !(completes && !pwrite) |-> prdata == '0);

  a_unaligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      completes && setup_q && paddr[1:0] != 2'b00 |-> pslverr);

  a_reset_access_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_q && psel && penable |-> pready && !pslverr && prdata == '0);

  // steering table reads: two wait states, then the entry
  a_tbl_rd_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_rd |-> psel && penable && !pwrite && setup_q && !pready);

  a_tbl_rd_wait :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_rd |=> !pready);

  a_tbl_rd_answer :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_rd |-> ##2 tbl_rd_valid && pready);

  a_tbl_rd_valid_owned :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_rd_valid |-> $past(tbl_rd, 2));

  a_pready_low_only_for_tbl :
  assert property (@(posedge clk) disable iff (!rst_n) !pready |-> tbl_rd || $past(tbl_rd));

  a_tbl_port_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(tbl_wr && tbl_rd));

  a_tbl_wr_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_wr |=> !tbl_wr);

  // enable and commit pulses
  a_rise_with_change :
  assert property (@(posedge clk) disable iff (!rst_n) enable_rise |-> enable && $past(
      rst_n
  ) && !$past(
      enable
  ));

  a_change_with_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && enable && !$past(
      enable
  ) |-> enable_rise);

  a_commit_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> $past(
      rst_n
  ) && !$past(
      commit_pending
  ) && !$past(
      commit
  ));

  a_commit_makes_pending :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> commit_pending);

  // irq is the registered or of the enabled causes
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));

  // counters and causes
  for (genvar i = 0; i < NumCounters; i++) begin : g_counter
    a_clear :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && $past(
        clear[i]
    ) |-> counters[i] == '0);

    a_count :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && !$past(
        clear[i]
    ) && $past(
        events[i]
    ) && $past(
        counters[i]
    ) != '1 |-> counters[i] == $past(
        counters[i]
    ) + 1'b1);

    a_saturate :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && !$past(
        clear[i]
    ) && $past(
        counters[i]
    ) == '1 |-> counters[i] == '1);

    a_hold :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && !$past(
        clear[i]
    ) && !$past(
        events[i]
    ) |-> counters[i] == $past(
        counters[i]
    ));
  end

  for (genvar i = 0; i < NumIrqs; i++) begin : g_cause
    a_set :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && $past(
        events[i]
    ) |-> irq_status[i]);

    a_cleared :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && $past(
        cause_clear[i]
    ) && !$past(
        events[i]
    ) |-> !irq_status[i]);

    a_kept :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && !$past(
        cause_clear[i]
    ) && !$past(
        events[i]
    ) |-> irq_status[i] == $past(
        irq_status[i]
    ));
  end

endmodule

bind enm_bf_control enm_bf_control_chk u_control_chk (
    .clk(clk),
    .rst_n(rst_n),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata[NumIrqs-1:0]),
    .pstrb(pstrb[0]),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .irq_status(irq_status_q),
    .irq_enable(irq_enable_q),
    .counters(counter_q),
    .events(events),
    .enable(ctrl.enable),
    .enable_rise(ctrl.enable_rise),
    .commit(ctrl.commit),
    .commit_pending(ctrl.commit_pending),
    .tbl_wr(ctrl.tbl_wr),
    .tbl_rd(ctrl.tbl_rd),
    .tbl_rd_valid(ctrl.tbl_rd_valid)
);
