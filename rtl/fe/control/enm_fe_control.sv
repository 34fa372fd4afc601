module enm_fe_control
  import enm_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [ApbAddrW-1:0] paddr,
    input  logic                psel,
    input  logic                penable,
    input  logic                pwrite,
    input  logic [        31:0] pwdata,
    input  logic [         3:0] pstrb,
    input  logic [         2:0] pprot,
    output logic [        31:0] prdata,
    output logic                pready,
    output logic                pslverr,

    output logic irq,

    enm_fe_ctrl_if.control ctrl
);

  localparam int unsigned FormatIdxW = $clog2(NumClasses);
  localparam int unsigned FieldSpacing = 0;
  localparam int unsigned FieldLength = 2;

  // configuration registers
  logic enable_q;
  logic [PhaseW-1:0] carrier_q;
  logic [ThreshW-1:0] threshold_q;
  logic [TolW-1:0] tol_q;
  logic [RepLenW-1:0] rep_len_q;
  logic [RepAddrW-1:0] rep_addr_q;
  logic [RepLenW-1:0] rep_count_q;
  logic [KW-1:0] k_q;
  logic [SpanW-1:0] span_q;
  logic [RatioW-1:0] ratio_q;
  format_t [NumClasses-1:0] formats_q;
  logic [NumIrqs-1:0] irq_status_q;
  logic [NumIrqs-1:0] irq_enable_q;
  logic [NumCounters-1:0][CounterW-1:0] counter_q;
  logic irq_q;

  // access decode
  logic setup_q;
  logic access;
  logic wr_access;
  logic aligned;
  logic [31:0] byte_mask;
  logic [31:0] old_value;
  logic [31:0] new_value;
  logic in_format;
  logic [FormatIdxW-1:0] format_idx;
  logic [1:0] format_field;
  logic format_gap;
  logic in_counters;
  logic [2:0] counter_idx;

  logic mapped;
  logic read_only;
  logic illegal;
  logic write_ok;
  logic [31:0] read_value;

  logic hit_ctrl;
  logic hit_carrier;
  logic hit_threshold;
  logic hit_tol;
  logic hit_rep_len;
  logic hit_rep_addr;
  logic hit_rep_data;
  logic hit_k;
  logic hit_span;
  logic hit_ratio;
  logic hit_count;
  logic hit_irq_status;
  logic hit_irq_enable;
  logic hit_clear;

  logic rep_write;
  logic unused_prot;
  logic [NumIrqs-1:0] events;
  logic [NumIrqs-1:0] irq_status_d;
  logic [NumIrqs-1:0] irq_enable_d;
  logic [NumCounters-1:0] counter_clear;
  logic [NumCounters-1:0][1:0] counter_inc;

  assign unused_prot = ^pprot;

  // An access phase counts only after a setup phase seen out of reset. The one that follows a
  // setup phase in reset completes in the first cycle after it, reads zero and changes nothing.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_q <= 1'b0;
    end else begin
      setup_q <= psel && !penable;
    end
  end

  assign access = psel && penable && rst_n && setup_q;
  assign wr_access = access && pwrite;
  assign aligned = (paddr[1:0] == 2'b00);

  for (genvar b = 0; b < 4; b++) begin : g_mask
    assign byte_mask[8*b+:8] = {8{pstrb[b]}};
  end

  assign in_format = (paddr >= RegFormatBase) &&
      (paddr < RegFormatBase + ApbAddrW'(NumClasses * FormatStride));
  assign format_idx = FormatIdxW'((paddr - RegFormatBase) >> 4);
  assign format_field = paddr[3:2];
  assign format_gap = (format_field == 2'd3);

  assign in_counters = (paddr >= RegCounterBase) &&
      (paddr < RegCounterBase + ApbAddrW'(4 * NumCounters));
  assign counter_idx = 3'((paddr - RegCounterBase) >> 2);

  assign hit_ctrl = (paddr == RegCtrl);
  assign hit_carrier = (paddr == RegCarrier);
  assign hit_threshold = (paddr == RegThreshold);
  assign hit_tol = (paddr == RegDopplerTol);
  assign hit_rep_len = (paddr == RegReplicaLen);
  assign hit_rep_addr = (paddr == RegReplicaAddr);
  assign hit_rep_data = (paddr == RegReplicaData);
  assign hit_k = (paddr == RegReplicaK);
  assign hit_span = (paddr == RegClusterSpan);
  assign hit_ratio = (paddr == RegRefRatio);
  assign hit_count = (paddr == RegSampleCount);
  assign hit_irq_status = (paddr == RegIrqStatus);
  assign hit_irq_enable = (paddr == RegIrqEnable);
  assign hit_clear = (paddr == RegCounterClear);

  // current value of the addressed register
  always_comb begin
    read_value = '0;
    mapped = aligned;
    read_only = 1'b0;
    if (in_format) begin
      mapped = aligned && !format_gap;
      case (format_field)
        2'd0: read_value = 32'(formats_q[format_idx].spacing);
        2'd1: read_value = 32'(formats_q[format_idx].offset);
        2'd2: read_value = 32'(formats_q[format_idx].length);
        default: read_value = '0;
      endcase
    end else if (in_counters) begin
      for (int i = 0; i < NumCounters; i++) begin
        if (counter_idx == 3'(i)) begin
          read_value = 32'(counter_q[i]);
        end
      end
      read_only = 1'b1;
    end else begin
      unique case (paddr)
        RegVersion: begin
          read_value = VersionValue;
          read_only  = 1'b1;
        end
        RegCtrl: read_value = 32'(enable_q);
        RegStatus: begin
          read_value = 32'({ctrl.burst_busy, ctrl.hist_count, ctrl.queue_depth, ctrl.active});
          read_only  = 1'b1;
        end
        RegCarrier: read_value = carrier_q;
        RegThreshold: read_value = 32'(threshold_q);
        RegDopplerTol: read_value = 32'(tol_q);
        RegReplicaLen: read_value = 32'(rep_len_q);
        RegReplicaAddr: read_value = 32'(rep_addr_q);
        RegReplicaData: read_value = '0;
        RegReplicaCount: begin
          read_value = 32'(rep_count_q);
          read_only  = 1'b1;
        end
        RegReplicaK: read_value = 32'(k_q);
        RegClusterSpan: read_value = 32'(span_q);
        RegRefRatio: read_value = 32'(ratio_q);
        RegSampleCount: read_value = ctrl.next_count;
        RegFill: begin
          read_value = 32'(ctrl.fill);
          read_only  = 1'b1;
        end
        RegIrqStatus: read_value = 32'(irq_status_q);
        RegIrqEnable: read_value = 32'(irq_enable_q);
        RegCounterClear: read_value = '0;
        default: mapped = 1'b0;
      endcase
    end
  end

  // strobed write value, checked before it is taken
  assign old_value = read_value;
  assign new_value = (old_value & ~byte_mask) | (pwdata & byte_mask);

  // a write with no strobe set changes nothing, so no value of it is illegal
  always_comb begin
    illegal = 1'b0;
    if (pstrb == 4'b0000) begin
      illegal = 1'b0;
    end else if (in_format) begin
      if (format_field == 2'(FieldSpacing)) begin
        illegal = (new_value[SpacingW-1:0] != '0) &&
            ((new_value[SpacingW-1:0] < SpacingW'(SpacingMin)) ||
             (new_value[SpacingW-1:0] > SpacingW'(SpacingMax)));
      end else if (format_field == 2'(FieldLength)) begin
        illegal = (new_value[LengthW-1:0] == '0);
      end
    end else if (hit_ctrl) begin
      illegal = new_value[0] && !enable_q && (rep_count_q < rep_len_q);
    end else if (hit_rep_len) begin
      illegal = enable_q || (new_value[RepLenW-1:0] < RepLenW'(RepLenMin)) ||
          (new_value[RepLenW-1:0] > RepLenW'(RepLenMax)) || (new_value[RepLenW-1:0] > rep_count_q);
    end else if (hit_rep_addr || hit_rep_data || hit_count) begin
      illegal = enable_q;
    end else if (hit_span) begin
      illegal = (new_value[SpanW-1:0] < SpanW'(SpanMin));
    end
  end

  assign write_ok = wr_access && mapped && !read_only && !illegal;

  // apb response
  assign pready   = rst_n;
  assign pslverr  = access && (!mapped || (pwrite && (read_only || illegal)));
  assign prdata   = (access && !pwrite && mapped) ? read_value : '0;

  // configuration writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      carrier_q <= CarrierReset;
      threshold_q <= ThresholdReset;
      tol_q <= DopplerTolReset;
      rep_len_q <= ReplicaLenReset;
      k_q <= ReplicaKReset;
      span_q <= ClusterSpanReset;
      ratio_q <= RefRatioReset;
      for (int c = 0; c < NumClasses; c++) begin
        formats_q[c] <= '0;
      end
      formats_q[0] <= '{
          spacing: Class0SpacingReset,
          offset: Class0OffsetReset,
          length: Class0LengthReset
      };
      irq_enable_q <= '0;
    end else if (write_ok) begin
      if (in_format) begin
        case (format_field)
          2'd0: formats_q[format_idx].spacing <= new_value[SpacingW-1:0];
          2'd1: formats_q[format_idx].offset <= new_value[OffsetW-1:0];
          2'd2: formats_q[format_idx].length <= new_value[LengthW-1:0];
          default: ;
        endcase
      end
      if (hit_ctrl) enable_q <= new_value[0];
      if (hit_carrier) carrier_q <= new_value;
      if (hit_threshold) threshold_q <= new_value[ThreshW-1:0];
      if (hit_tol) tol_q <= new_value[TolW-1:0];
      if (hit_rep_len) rep_len_q <= new_value[RepLenW-1:0];
      if (hit_k) k_q <= new_value[KW-1:0];
      if (hit_span) span_q <= new_value[SpanW-1:0];
      if (hit_ratio) ratio_q <= new_value[RatioW-1:0];
      if (hit_irq_enable) irq_enable_q <= new_value[NumIrqs-1:0];
    end
  end

  // Replica load port; an entry with no strobe on its two bytes is not written. The only
  // check on this address is ENABLE, so the write is decoded here without the value checks.
  assign rep_write = wr_access && hit_rep_data && !enable_q && (pstrb[1:0] != 2'b00);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rep_addr_q  <= '0;
      rep_count_q <= '0;
    end else if (rep_write) begin
      rep_addr_q <= rep_addr_q + 1'b1;
      if (RepLenW'(rep_addr_q) == rep_count_q) begin
        rep_count_q <= rep_count_q + 1'b1;
      end
    end else if (write_ok && hit_rep_addr) begin
      rep_addr_q <= new_value[RepAddrW-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl.rep_we <= 1'b0;
      ctrl.rep_addr <= '0;
      ctrl.rep_data <= '0;
      ctrl.count_load <= 1'b0;
      ctrl.count_value <= '0;
    end else begin
      ctrl.rep_we <= rep_write;
      ctrl.count_load <= write_ok && hit_count && (pstrb != 4'b0000);
      if (rep_write) begin
        ctrl.rep_addr <= rep_addr_q;
        ctrl.rep_data <= pwdata[RepWordW-1:0] & byte_mask[RepWordW-1:0];
      end
      if (write_ok && hit_count) begin
        ctrl.count_value <= new_value;
      end
    end
  end

  // events
  assign events[EvSync] = ctrl.ev_sync;
  assign events[EvUnpaired] = ctrl.ev_unpaired;
  assign events[EvBusy] = ctrl.ev_busy;
  assign events[EvCut] = ctrl.ev_cut_queue || ctrl.ev_cut_burst;
  assign events[EvOverrun] = ctrl.ev_overrun;

  assign counter_inc[EvSync] = 2'(ctrl.ev_sync);
  assign counter_inc[EvUnpaired] = 2'(ctrl.ev_unpaired);
  assign counter_inc[EvBusy] = 2'(ctrl.ev_busy);
  assign counter_inc[EvCut] = 2'(ctrl.ev_cut_queue) + 2'(ctrl.ev_cut_burst);
  assign counter_inc[EvOverrun] = 2'(ctrl.ev_overrun);

  assign counter_clear = (write_ok && hit_clear) ?
      (pwdata[NumCounters-1:0] & byte_mask[NumCounters-1:0]) : '0;

  // saturating counters, a clear wins over an event in its cycle
  for (genvar i = 0; i < NumCounters; i++) begin : g_counters
    logic [CounterW:0] sum;

    assign sum = {1'b0, counter_q[i]} + (CounterW + 1)'(counter_inc[i]);

    always_ff @(posedge clk) begin
      if (!rst_n || counter_clear[i]) begin
        counter_q[i] <= '0;
      end else if (sum[CounterW]) begin
        counter_q[i] <= '1;
      end else begin
        counter_q[i] <= sum[CounterW-1:0];
      end
    end
  end

  // interrupt status, an event wins over a clear in its cycle
  always_comb begin
    irq_status_d = irq_status_q;
    if (write_ok && hit_irq_status) begin
      irq_status_d = irq_status_q & ~(pwdata[NumIrqs-1:0] & byte_mask[NumIrqs-1:0]);
    end
    irq_status_d = irq_status_d | events;
    irq_enable_d = (write_ok && hit_irq_enable) ? new_value[NumIrqs-1:0] : irq_enable_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_q <= |(irq_status_d & irq_enable_d);
    end
  end

  assign irq = irq_q;

  // configuration out
  assign ctrl.enable = enable_q;
  assign ctrl.carrier_inc = carrier_q;
  assign ctrl.threshold = threshold_q;
  assign ctrl.doppler_tol = tol_q;
  assign ctrl.replica_len = rep_len_q;
  assign ctrl.replica_k = k_q;
  assign ctrl.cluster_span = span_q;
  assign ctrl.ref_ratio = ratio_q;
  assign ctrl.formats = formats_q;

endmodule
