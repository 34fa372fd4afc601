module enm_control
  import enm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [ApbAddrW-1:0] paddr,
    input  logic                psel,
    input  logic                penable,
    input  logic                pwrite,
    input  logic [        31:0] pwdata,
    input  logic [         3:0] pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // protection attributes are ignored
    input  logic [         2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [        31:0] prdata,
    output logic                pready,
    output logic                pslverr,

    output logic irq,

    enm_ctrl_if.control ctrl
);

  localparam logic [ApbAddrW-1:0] CounterEnd = ApbAddrW'(RegCounterBase + NumLinks * LinkCounterStride);
  localparam int unsigned FlushGoBit = 8;
  localparam logic [ShareW-1:0] ShareMax = ShareW'(NumBufs);

  logic access;
  logic setup_q;
  logic write;
  logic read;
  logic [31:0] byte_mask;
  logic [31:0] write_data;

  logic [LinkW+CntIdxW-1:0] counter_word;
  logic counter_space;

  logic [31:0] read_data;
  logic addr_error;
  logic write_error;
  logic write_ok;

  logic [CountW-1:0] max_tx_q;
  logic [LifetimeW-1:0] lifetime_q;
  logic [TickDivW-1:0] tick_div_q;
  logic [ShareW-1:0] share_q;
  logic [NumIrqs-1:0] irq_status_q;
  logic [NumIrqs-1:0] irq_enable_q;
  logic [NumIrqs-1:0] irq_set;
  logic [NumIrqs-1:0] irq_status_next;
  logic [NumIrqs-1:0] irq_enable_next;
  logic irq_q;
  logic [BufW:0] pool_high_q;
  logic [BufW:0] pool_high;
  logic [CounterW-1:0] malformed_q;
  logic [CounterW-1:0] tx_error_q;
  logic [CounterW-1:0] notice_lost_q;
  logic [LinkW-1:0] flush_link_q;
  logic flush_start_q;
  logic flush_busy;
  logic counter_clear;
  logic clear_armed_q;

  logic [TickDivW-1:0] tick_count_q;
  logic tick_q;

  logic [CountW-1:0] max_tx_new;
  logic [LifetimeW-1:0] lifetime_new;
  logic [TickDivW-1:0] tick_div_new;
  logic [ShareW-1:0] share_new;
  logic [NumIrqs-1:0] irq_enable_new;
  logic [LinkW-1:0] flush_new;

  // bus phases
  // An access phase counts only after a setup phase seen out of reset. The one that
  // follows a setup phase in reset completes without effect, like an access in reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_q <= 1'b0;
    end else begin
      setup_q <= psel && !penable;
    end
  end

  assign access = psel && penable && rst_n && setup_q;
  assign write  = access && pwrite;
  assign read   = access && !pwrite;

  always_comb begin
    for (int unsigned lane = 0; lane < 4; lane++) begin
      byte_mask[8*lane+:8] = {8{pstrb[lane]}};
    end
  end

  assign write_data = pwdata & byte_mask;

  // merged values after byte strobes
  assign max_tx_new = (max_tx_q & ~byte_mask[CountW-1:0]) | write_data[CountW-1:0];
  assign lifetime_new = (lifetime_q & ~byte_mask[LifetimeW-1:0]) | write_data[LifetimeW-1:0];
  assign tick_div_new = (tick_div_q & ~byte_mask[TickDivW-1:0]) | write_data[TickDivW-1:0];
  assign share_new = (share_q & ~byte_mask[ShareW-1:0]) | write_data[ShareW-1:0];
  assign irq_enable_new = (irq_enable_q & ~byte_mask[NumIrqs-1:0]) | write_data[NumIrqs-1:0];
  assign flush_new = (flush_link_q & ~byte_mask[LinkW-1:0]) | write_data[LinkW-1:0];

  // counter window, driven in the setup phase so the data is registered by the access phase
  assign counter_word = paddr[LinkW+CntIdxW+1:2] - RegCounterBase[LinkW+CntIdxW+1:2];
  assign counter_space = paddr >= RegCounterBase && paddr < CounterEnd;
  assign ctrl.cnt_link = counter_word[CntIdxW+:LinkW];
  assign ctrl.cnt_index = counter_word[CntIdxW-1:0];

  assign flush_busy = ctrl.flush_busy || flush_start_q;

  // read mux and decode
  always_comb begin
    read_data   = '0;
    addr_error  = 1'b0;
    write_error = 1'b0;
    if (paddr[1:0] != 2'b00) begin
      addr_error = 1'b1;
    end else if (counter_space) begin
      read_data   = 32'(ctrl.cnt_data);
      write_error = 1'b1;
    end else begin
      case (paddr)
        RegVersion: begin
          read_data   = VersionValue;
          write_error = 1'b1;
        end
        RegMaxTx: begin
          read_data   = 32'(max_tx_q);
          write_error = max_tx_new == '0;
        end
        RegLifetime: begin
          read_data   = 32'(lifetime_q);
          write_error = lifetime_new == '0;
        end
        RegTickDiv: begin
          read_data   = 32'(tick_div_q);
          write_error = tick_div_new == '0;
        end
        RegShare: begin
          read_data   = 32'(share_q);
          write_error = share_new > ShareMax;
        end
        RegIrqStatus: begin
          read_data = 32'(irq_status_q);
        end
        RegIrqEnable: begin
          read_data = 32'(irq_enable_q);
        end
        RegPool: begin
          read_data   = {18'b0, pool_high, 2'b0, ctrl.pool_used};
          write_error = 1'b1;
        end
        RegMalformed: begin
          read_data   = 32'(malformed_q);
          write_error = 1'b1;
        end
        RegTxError: begin
          read_data   = 32'(tx_error_q);
          write_error = 1'b1;
        end
        RegNoticeLost: begin
          read_data   = 32'(notice_lost_q);
          write_error = 1'b1;
        end
        RegCounterClear: begin
          read_data = '0;
        end
        RegFlush: begin
          read_data = 32'(flush_link_q);
          read_data[FlushGoBit] = flush_busy;
          write_error = flush_busy;
        end
        default: begin
          addr_error = 1'b1;
        end
      endcase
    end
  end

  assign pready   = 1'b1;
  assign pslverr  = access && (addr_error || (pwrite && write_error));
  assign prdata   = (read && !addr_error) ? read_data : '0;

  // accepted write
  assign write_ok = write && !addr_error && !write_error;

  // configuration
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      max_tx_q <= MaxTxReset;
      lifetime_q <= LifetimeReset;
      tick_div_q <= TickDivReset;
      share_q <= ShareReset;
      flush_link_q <= '0;
    end else begin
      if (write_ok && paddr == RegMaxTx) begin
        max_tx_q <= max_tx_new;
      end
      if (write_ok && paddr == RegLifetime) begin
        lifetime_q <= lifetime_new;
      end
      if (write_ok && paddr == RegTickDiv) begin
        tick_div_q <= tick_div_new;
      end
      if (write_ok && paddr == RegShare) begin
        share_q <= share_new;
      end
      if (write_ok && paddr == RegFlush) begin
        flush_link_q <= flush_new;
      end
    end
  end

  assign ctrl.max_tx = max_tx_q;
  assign ctrl.lifetime = lifetime_q;
  assign ctrl.share = share_q;

  // The counter clear is decoded in the setup phase and leaves a register in the access
  // phase, which always follows, so no port logic lies in front of the 1,712 counter bits.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_armed_q <= 1'b0;
    end else begin
      clear_armed_q <= psel && !penable && pwrite && paddr == RegCounterClear && pstrb[0] &&
          pwdata[0];
    end
  end

  assign counter_clear = clear_armed_q;

  // flush pulse
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_start_q <= 1'b0;
    end else begin
      flush_start_q <= write_ok && paddr == RegFlush && write_data[FlushGoBit];
    end
  end

  assign ctrl.flush_start = flush_start_q;
  assign ctrl.flush_link  = flush_link_q;
  assign ctrl.cnt_clear   = counter_clear;

  // timebase
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_count_q <= TickDivW'(1);
      tick_q <= 1'b0;
    end else if (tick_count_q >= tick_div_q) begin
      tick_count_q <= TickDivW'(1);
      tick_q <= 1'b1;
    end else begin
      tick_count_q <= tick_count_q + 1'b1;
      tick_q <= 1'b0;
    end
  end

  assign ctrl.tick = tick_q;

  // pool high-water mark, including the current occupancy so that it never reads below it
  assign pool_high = (ctrl.pool_used > pool_high_q) ? ctrl.pool_used : pool_high_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pool_high_q <= '0;
    end else begin
      pool_high_q <= pool_high;
    end
  end

  // global counters
  always_ff @(posedge clk) begin
    if (!rst_n || counter_clear) begin
      malformed_q <= '0;
      tx_error_q <= '0;
      notice_lost_q <= '0;
    end else begin
      if (ctrl.malformed && malformed_q != '1) begin
        malformed_q <= malformed_q + 1'b1;
      end
      if (ctrl.tx_error && tx_error_q != '1) begin
        tx_error_q <= tx_error_q + 1'b1;
      end
      if (ctrl.cause[IrqNoticeLost] && notice_lost_q != '1) begin
        notice_lost_q <= notice_lost_q + 1'b1;
      end
    end
  end

  // interrupt
  always_comb begin
    irq_set = ctrl.cause;
    irq_set[IrqMalformed] = ctrl.malformed;
    irq_set[IrqTxError] = ctrl.tx_error;
  end

  always_comb begin
    irq_status_next = irq_status_q | irq_set;
    if (write_ok && paddr == RegIrqStatus) begin
      irq_status_next = (irq_status_q & ~write_data[NumIrqs-1:0]) | irq_set;
    end
    irq_enable_next = irq_enable_q;
    if (write_ok && paddr == RegIrqEnable) begin
      irq_enable_next = irq_enable_new;
    end
  end

  // irq is registered from the next register state, so it changes with IRQ_STATUS and IRQ_ENABLE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= irq_status_next;
      irq_enable_q <= irq_enable_next;
      irq_q <= |(irq_status_next & irq_enable_next);
    end
  end

  // irq is forced low while reset is asserted
  assign irq = irq_q && rst_n;

endmodule
