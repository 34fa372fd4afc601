module enm_bf_control
  import enm_bf_pkg::*;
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

    enm_bf_ctrl_if.control ctrl
);

  localparam int unsigned CounterIdxW = $clog2(NumCounters);
  localparam int unsigned MeterSelW = 5;
  localparam int unsigned FieldW = Channels;

  // configuration registers
  logic enable_q;
  logic enable_rise_q;
  logic commit_q;
  logic [Beams-1:0] beam_mask_q;
  logic [Channels-1:0] chan_mask_q;
  logic [MeterKW-1:0] meter_k_q;
  logic [NumIrqs-1:0] irq_status_q;
  logic [NumIrqs-1:0] irq_enable_q;
  logic [NumCounters-1:0][CounterW-1:0] counter_q;
  logic irq_q;

  // steering table port
  logic tbl_wr_q;
  logic [PairW-1:0] tbl_wr_addr_q;
  entry_t tbl_wdata_q;
  logic steer_wait_q;
  logic steer_done_q;

  // setup phase decode
  logic setup_q;
  logic setup;
  logic aligned;
  logic [31:0] byte_mask;
  logic [31:0] fixed_value;
  logic [FieldW-1:0] new_value;
  logic commit_request;

  logic in_steer;
  logic [PairW-1:0] steer_pair;
  logic in_meter;
  logic in_counters;
  logic [CounterIdxW-1:0] counter_idx;

  logic mapped;
  logic read_only;
  logic read_meter;
  logic read_counter;
  logic read_status;
  logic read_seq;
  logic read_irq_status;
  logic illegal_value;
  logic refuse_pending;
  logic refuse_unbanked;

  logic hit_ctrl;
  logic hit_commit;
  logic hit_beam_mask;
  logic hit_chan_mask;
  logic hit_meter_window;
  logic hit_irq_status;
  logic hit_irq_enable;
  logic hit_clear;

  // decode held for the access phase
  logic error_q;
  logic refuse_pending_q;
  logic refuse_unbanked_q;
  logic steer_read_q;
  logic steer_write_q;
  logic read_meter_q;
  logic read_counter_q;
  logic read_status_q;
  logic read_seq_q;
  logic read_irq_status_q;
  logic hit_ctrl_q;
  logic hit_commit_q;
  logic hit_beam_mask_q;
  logic hit_chan_mask_q;
  logic hit_meter_window_q;
  logic hit_irq_status_q;
  logic hit_irq_enable_q;
  logic hit_clear_q;
  logic [31:0] fixed_value_q;
  logic [FieldW-1:0] new_value_q;
  logic [PairW-1:0] steer_pair_q;
  logic [CounterIdxW-1:0] counter_idx_q;
  logic [MeterSelW-1:0] meter_sel_q;

  // access phase
  logic access;
  logic wr_access;
  logic pending;
  logic refused;
  logic write_ok;
  logic steer_read;
  logic steer_done;
  logic [31:0] live_value;

  logic unused_prot;
  logic [NumIrqs-1:0] events;
  logic [NumIrqs-1:0] irq_status_d;
  logic [NumIrqs-1:0] irq_enable_d;
  logic [NumCounters-1:0] counter_clear;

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

  assign setup   = psel && !penable;
  assign aligned = (paddr[1:0] == 2'b00);

  for (genvar b = 0; b < 4; b++) begin : g_mask
    assign byte_mask[8*b+:8] = {8{pstrb[b]}};
  end

  // address ranges
  assign in_steer = (paddr >= RegSteerBase) && (paddr < RegSteerBase + ApbAddrW'(4 * Pairs));
  assign steer_pair = PairW'((paddr - RegSteerBase) >> 2);

  assign in_meter = (paddr >= RegMeterChanBase) &&
      (paddr < RegMeterBeamBase + ApbAddrW'(4 * Beams));

  assign in_counters = (paddr >= RegCounterBase) &&
      (paddr < RegCounterBase + ApbAddrW'(4 * NumCounters));
  assign counter_idx = CounterIdxW'((paddr - RegCounterBase) >> 2);

  assign hit_ctrl = (paddr == RegCtrl);
  assign hit_commit = (paddr == RegCommit);
  assign hit_beam_mask = (paddr == RegBeamMask);
  assign hit_chan_mask = (paddr == RegChanMask);
  assign hit_meter_window = (paddr == RegMeterWindow);
  assign hit_irq_status = (paddr == RegIrqStatus);
  assign hit_irq_enable = (paddr == RegIrqEnable);
  assign hit_clear = (paddr == RegCounterClear);

  // Registers written only by an access keep their value from the setup phase to the access
  // phase, so they are read in the setup phase. The others are selected there and read live.
  always_comb begin
    fixed_value = '0;
    mapped = aligned;
    read_only = 1'b0;
    read_meter = 1'b0;
    read_counter = 1'b0;
    read_status = 1'b0;
    read_seq = 1'b0;
    read_irq_status = 1'b0;
    if (in_steer) begin
      fixed_value = '0;
    end else if (in_meter) begin
      read_meter = 1'b1;
      read_only  = 1'b1;
    end else if (in_counters) begin
      read_counter = 1'b1;
      read_only = 1'b1;
    end else begin
      unique case (paddr)
        RegVersion: begin
          fixed_value = VersionValue;
          read_only   = 1'b1;
        end
        RegCtrl: fixed_value = 32'(enable_q);
        RegCommit: fixed_value = '0;
        RegStatus: begin
          read_status = 1'b1;
          read_only   = 1'b1;
        end
        RegBeamMask: fixed_value = 32'(beam_mask_q);
        RegChanMask: fixed_value = 32'(chan_mask_q);
        RegMeterWindow: fixed_value = 32'(meter_k_q);
        RegMeterSeq: begin
          read_seq  = 1'b1;
          read_only = 1'b1;
        end
        RegIrqStatus: read_irq_status = 1'b1;
        RegIrqEnable: fixed_value = 32'(irq_enable_q);
        RegCounterClear: fixed_value = '0;
        default: mapped = 1'b0;
      endcase
    end
  end

  // strobed write value of the widest writable field, checked before it is taken
  assign new_value = FieldW'((fixed_value & ~byte_mask) | (pwdata & byte_mask));
  assign commit_request = pwdata[0] && pstrb[0];

  // A write with no strobe set changes nothing, so it is never refused. The refusals that
  // depend on a pending commit or on bank_valid are settled in the access phase.
  always_comb begin
    illegal_value   = 1'b0;
    refuse_pending  = 1'b0;
    refuse_unbanked = 1'b0;
    if (pstrb == 4'b0000) begin
      illegal_value = 1'b0;
    end else if (in_steer) begin
      illegal_value  = (pstrb != 4'b1111) || (pwdata[DelayW-1:0] > DelayW'(DelayMax));
      refuse_pending = 1'b1;
    end else if (hit_ctrl) begin
      refuse_unbanked = new_value[0] && !enable_q;
    end else if (hit_commit) begin
      refuse_pending = commit_request;
    end else if (hit_beam_mask) begin
      illegal_value  = (new_value[Beams-1:0] == '0);
      refuse_pending = 1'b1;
    end else if (hit_chan_mask) begin
      refuse_pending = 1'b1;
    end else if (hit_meter_window) begin
      illegal_value = (new_value[MeterKW-1:0] < MeterKW'(MeterKMin)) ||
          (new_value[MeterKW-1:0] > MeterKW'(MeterKMax));
    end
  end

  // decode registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_q <= 1'b0;
      refuse_pending_q <= 1'b0;
      refuse_unbanked_q <= 1'b0;
      steer_read_q <= 1'b0;
      steer_write_q <= 1'b0;
      read_meter_q <= 1'b0;
      read_counter_q <= 1'b0;
      read_status_q <= 1'b0;
      read_seq_q <= 1'b0;
      read_irq_status_q <= 1'b0;
      hit_ctrl_q <= 1'b0;
      hit_commit_q <= 1'b0;
      hit_beam_mask_q <= 1'b0;
      hit_chan_mask_q <= 1'b0;
      hit_meter_window_q <= 1'b0;
      hit_irq_status_q <= 1'b0;
      hit_irq_enable_q <= 1'b0;
      hit_clear_q <= 1'b0;
    end else if (setup) begin
      error_q <= !mapped || (pwrite && (read_only || illegal_value));
      refuse_pending_q <= pwrite && refuse_pending;
      refuse_unbanked_q <= pwrite && refuse_unbanked;
      steer_read_q <= !pwrite && in_steer && aligned;
      steer_write_q <= pwrite && in_steer && (pstrb != 4'b0000);
      read_meter_q <= !pwrite && mapped && read_meter;
      read_counter_q <= !pwrite && mapped && read_counter;
      read_status_q <= !pwrite && mapped && read_status;
      read_seq_q <= !pwrite && mapped && read_seq;
      read_irq_status_q <= !pwrite && mapped && read_irq_status;
      hit_ctrl_q <= hit_ctrl;
      hit_commit_q <= hit_commit;
      hit_beam_mask_q <= hit_beam_mask;
      hit_chan_mask_q <= hit_chan_mask;
      hit_meter_window_q <= hit_meter_window;
      hit_irq_status_q <= hit_irq_status;
      hit_irq_enable_q <= hit_irq_enable;
      hit_clear_q <= hit_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (setup) begin
      fixed_value_q <= (!pwrite && mapped) ? fixed_value : '0;
      new_value_q   <= new_value;
      steer_pair_q  <= steer_pair;
      counter_idx_q <= counter_idx;
      meter_sel_q   <= in_meter ? MeterSelW'((paddr - RegMeterChanBase) >> 2) : '0;
    end
  end

  // channel results 0 to 15, then beams 16 to 23, straight from the word address
  assign ctrl.meter_sel = meter_sel_q;

  // access phase
  assign access = psel && penable && rst_n && setup_q;
  assign wr_access = access && pwrite;

  // the commit pulse cycle counts as pending, whatever the steering unit shows
  assign pending = ctrl.commit_pending || commit_q;

  assign refused = error_q || (refuse_pending_q && pending) ||
      (refuse_unbanked_q && !ctrl.bank_valid);
  assign write_ok = wr_access && !refused;

  // A steering table read holds pready low for two cycles and completes with the entry that
  // the steering unit returns in the third access cycle.
  assign steer_read = access && steer_read_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      steer_wait_q <= 1'b0;
      steer_done_q <= 1'b0;
    end else begin
      steer_wait_q <= steer_read;
      steer_done_q <= steer_wait_q;
    end
  end

  assign steer_done = steer_done_q && psel && penable && !pwrite;

  // apb response
  assign pready = rst_n && !steer_read && !steer_wait_q;
  assign pslverr = access && refused;

  always_comb begin
    live_value = fixed_value_q;
    if (read_meter_q) begin
      live_value = 32'(ctrl.meter_value);
    end
    if (read_counter_q) begin
      live_value = 32'(counter_q[counter_idx_q]);
    end
    if (read_status_q) begin
      live_value = 32'({!enable_q && ctrl.engine_busy, ctrl.bank_valid, pending});
    end
    if (read_seq_q) begin
      live_value = 32'(ctrl.meter_seq);
    end
    if (read_irq_status_q) begin
      live_value = 32'(irq_status_q);
    end
  end

  always_comb begin
    prdata = '0;
    if (steer_done && ctrl.tbl_rd_valid) begin
      prdata = ctrl.tbl_rdata;
    end else if (access) begin
      prdata = live_value;
    end
  end

  // configuration writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      beam_mask_q <= '1;
      chan_mask_q <= '1;
      meter_k_q <= MeterKReset;
      irq_enable_q <= '0;
    end else if (write_ok) begin
      if (hit_ctrl_q) enable_q <= new_value_q[0];
      if (hit_beam_mask_q) beam_mask_q <= new_value_q[Beams-1:0];
      if (hit_chan_mask_q) chan_mask_q <= new_value_q[Channels-1:0];
      if (hit_meter_window_q) meter_k_q <= new_value_q[MeterKW-1:0];
      if (hit_irq_enable_q) irq_enable_q <= new_value_q[NumIrqs-1:0];
    end
  end

  // pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_rise_q <= 1'b0;
      commit_q <= 1'b0;
      tbl_wr_q <= 1'b0;
    end else begin
      enable_rise_q <= write_ok && hit_ctrl_q && new_value_q[0] && !enable_q;
      commit_q <= write_ok && hit_commit_q && commit_request;
      tbl_wr_q <= write_ok && steer_write_q;
    end
  end

  // steering table write, held until the next one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tbl_wr_addr_q <= '0;
      tbl_wdata_q   <= '0;
    end else if (write_ok && steer_write_q) begin
      tbl_wr_addr_q <= steer_pair_q;
      tbl_wdata_q   <= '{weight: pwdata[DelayW+:WeightW], delay: pwdata[DelayW-1:0]};
    end
  end

  // events
  assign events[EvOverrun] = ctrl.ev_overrun;
  assign events[EvFrameErr] = ctrl.ev_frame_err;
  assign events[EvDrop] = ctrl.ev_drop;
  assign events[EvClip] = ctrl.ev_clip;
  assign events[EvCommitDone] = ctrl.ev_commit_done;
  assign events[EvMeterReady] = ctrl.ev_meter_ready;

  assign counter_clear = (write_ok && hit_clear_q) ?
      (pwdata[NumCounters-1:0] & byte_mask[NumCounters-1:0]) : '0;

  // saturating counters, a clear wins over an event in its cycle
  for (genvar i = 0; i < NumCounters; i++) begin : g_counters
    always_ff @(posedge clk) begin
      if (!rst_n || counter_clear[i]) begin
        counter_q[i] <= '0;
      end else if (events[i] && (counter_q[i] != '1)) begin
        counter_q[i] <= counter_q[i] + 1'b1;
      end
    end
  end

  // interrupt status, an event wins over a clear in its cycle
  always_comb begin
    irq_status_d = irq_status_q;
    if (write_ok && hit_irq_status_q) begin
      irq_status_d = irq_status_q & ~(pwdata[NumIrqs-1:0] & byte_mask[NumIrqs-1:0]);
    end
    irq_status_d = irq_status_d | events;
    irq_enable_d = (write_ok && hit_irq_enable_q) ? new_value_q[NumIrqs-1:0] : irq_enable_q;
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
  assign ctrl.enable_rise = enable_rise_q;
  assign ctrl.commit = commit_q;
  assign ctrl.beam_mask = beam_mask_q;
  assign ctrl.chan_mask = chan_mask_q;
  assign ctrl.meter_k = meter_k_q;

  // a read takes the address in its first access cycle, a write holds its own
  assign ctrl.tbl_wr = tbl_wr_q;
  assign ctrl.tbl_rd = steer_read;
  assign ctrl.tbl_addr = steer_read ? steer_pair_q : tbl_wr_addr_q;
  assign ctrl.tbl_wdata = tbl_wdata_q;

endmodule
