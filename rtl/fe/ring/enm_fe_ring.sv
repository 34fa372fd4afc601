module enm_fe_ring
  import enm_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    enm_fe_bb_if.sink bb,
    enm_fe_ring_rd_if.ring corr_rd,
    enm_fe_ring_rd_if.ring resamp_rd,
    enm_fe_ring_stat_if.ring stat,
    enm_fe_ctrl_if.ring ctrl
);

  localparam int unsigned SlotW = $clog2(RingSlots);
  localparam logic [SlotW-1:0] SlotCorrA = 2'd0;
  localparam logic [SlotW-1:0] SlotWrite = 2'd1;
  localparam logic [SlotW-1:0] SlotCorrB = 2'd2;
  localparam logic [SlotW-1:0] SlotResamp = 2'd3;
  localparam int unsigned RamRdLatency = 2;

  // slot frame
  logic [SlotW-1:0] slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_q <= SlotCorrA;
    end else begin
      slot_q <= slot_q + 1'b1;
    end
  end

  // write side
  logic sample_odd;
  logic write_due;
  logic accept;
  logic write_word;
  logic [RingAddrW-1:0] write_addr;

  logic hold_valid_q;
  logic [RingAddrW-1:0] hold_addr_q;
  logic [SampleW-1:0] hold_q;

  // An even sample only goes into the hold register, so it is taken in any cycle. An odd
  // sample completes its word and is taken only in the write slot.
  assign sample_odd = bb.count[0];
  assign write_due = slot_q == SlotWrite;
  assign bb.ready = rst_n && stat.corr_ready && (!sample_odd || write_due);
  assign accept = bb.valid && bb.ready;
  assign write_word = accept && sample_odd;
  assign write_addr = bb.count[RingAddrW:1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else if (ctrl.count_load) begin
      hold_valid_q <= 1'b0;
    end else if (accept) begin
      hold_valid_q <= !sample_odd;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && !sample_odd) begin
      hold_q <= bb.sample;
      hold_addr_q <= write_addr;
    end
  end

  // ring state
  logic written_q;
  logic [TimeW-1:0] newest_q;
  logic [FillW-1:0] fill_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q <= 1'b0;
      newest_q <= '1;
      fill_q <= '0;
    end else begin
      written_q <= accept;
      if (accept) begin
        newest_q <= bb.count;
      end
      if (ctrl.count_load) begin
        fill_q <= '0;
      end else if (accept && !bb.stale && (fill_q != FillW'(RingSamples))) begin
        fill_q <= fill_q + 1'b1;
      end
    end
  end

  assign stat.written = written_q;
  assign stat.newest = newest_q;
  assign stat.fill = fill_q;
  assign ctrl.fill = fill_q;

  // port arbitration
  logic corr_slot;
  logic resamp_slot;
  logic corr_take;
  logic resamp_take;
  logic ram_en;
  logic ram_we;
  logic [RingAddrW-1:0] ram_addr;
  logic [RingWordW-1:0] ram_wdata;
  logic [RingWordW-1:0] ram_rdata;

  assign corr_slot = (slot_q == SlotCorrA) || (slot_q == SlotCorrB);
  assign resamp_slot = slot_q == SlotResamp;
  assign corr_take = corr_slot && corr_rd.req;
  assign resamp_take = resamp_slot && resamp_rd.req;
  assign corr_rd.gnt = corr_take;
  assign resamp_rd.gnt = resamp_take;

  always_comb begin
    ram_en   = 1'b0;
    ram_we   = 1'b0;
    ram_addr = write_addr;
    if (write_due) begin
      ram_en = write_word;
      ram_we = 1'b1;
    end else if (corr_slot) begin
      ram_en   = corr_rd.req;
      ram_addr = corr_rd.addr;
    end else begin
      ram_en   = resamp_rd.req;
      ram_addr = resamp_rd.addr;
    end
  end

  assign ram_wdata = {bb.sample, hold_q};

  enm_ram_sp #(
      .Words(RingWords),
      .Width(RingWordW)
  ) u_ram (
      .clk(clk),
      .en(ram_en),
      .we(ram_we),
      .addr(ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // read return
  // The even half of a word still in the hold register is taken from a copy made at the
  // grant, because the register may take the next even sample before the data returns.
  logic [RamRdLatency-1:0] corr_pipe_q;
  logic [RamRdLatency-1:0] resamp_pipe_q;
  logic [RamRdLatency-1:0] forward_pipe_q;
  logic [RamRdLatency-1:0][SampleW-1:0] forward_data_q;
  logic forward;
  logic corr_rvalid_q;
  logic resamp_rvalid_q;
  logic [RingWordW-1:0] rdata_q;

  assign forward = hold_valid_q && (hold_addr_q == ram_addr);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corr_pipe_q <= '0;
      resamp_pipe_q <= '0;
      corr_rvalid_q <= 1'b0;
      resamp_rvalid_q <= 1'b0;
    end else begin
      corr_pipe_q <= {corr_pipe_q[RamRdLatency-2:0], corr_take};
      resamp_pipe_q <= {resamp_pipe_q[RamRdLatency-2:0], resamp_take};
      corr_rvalid_q <= corr_pipe_q[RamRdLatency-1];
      resamp_rvalid_q <= resamp_pipe_q[RamRdLatency-1];
    end
  end

  always_ff @(posedge clk) begin
    forward_pipe_q <= {forward_pipe_q[RamRdLatency-2:0], forward};
    forward_data_q <= {forward_data_q[RamRdLatency-2:0], hold_q};
    if (forward_pipe_q[RamRdLatency-1]) begin
      rdata_q <= {ram_rdata[RingWordW-1:SampleW], forward_data_q[RamRdLatency-1]};
    end else begin
      rdata_q <= ram_rdata;
    end
  end

  assign corr_rd.rvalid = corr_rvalid_q;
  assign corr_rd.rdata = rdata_q;
  assign resamp_rd.rvalid = resamp_rvalid_q;
  assign resamp_rd.rdata = rdata_q;

endmodule
