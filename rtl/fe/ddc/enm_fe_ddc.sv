module enm_fe_ddc
  import enm_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    enm_axis_if.sink s_adc,
    enm_fe_bb_if.source bb,
    enm_fe_ctrl_if.ddc ctrl
);

  localparam int unsigned MixW = AdcW + 2;
  localparam int unsigned MixOutW = MixW + 2;
  localparam int unsigned MixShift = 3;
  localparam int unsigned FifoPtrW = $clog2(AdcFifoDepth);
  localparam int unsigned FifoCountW = $clog2(AdcFifoDepth + 1);
  localparam int unsigned PhaseCountW = $clog2(DecimFactor);

  // input fifo
  logic [AdcW-1:0] fifo_data[AdcFifoDepth];
  logic [FifoPtrW-1:0] fifo_wr;
  logic [FifoPtrW-1:0] fifo_rd;
  logic [FifoCountW-1:0] fifo_count;
  logic fifo_full;
  logic fifo_push;
  logic fifo_pop;
  logic overrun;

  // the converter stream carries no framing
  logic unused_framing;

  assign unused_framing = s_adc.tlast ^ (|s_adc.tuser);

  // tready is gated by the reset alone, because a converter cannot wait
  assign s_adc.tready = rst_n;

  assign fifo_full = fifo_count == FifoCountW'(AdcFifoDepth);
  assign fifo_push = s_adc.tvalid && s_adc.tready && !fifo_full;
  assign overrun = s_adc.tvalid && s_adc.tready && fifo_full;

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo_data[fifo_wr] <= s_adc.tdata;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_wr    <= '0;
      fifo_rd    <= '0;
      fifo_count <= '0;
    end else begin
      if (fifo_push) begin
        fifo_wr <= fifo_wr + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd <= fifo_rd + 1'b1;
      end
      fifo_count <= fifo_count + FifoCountW'(fifo_push) - FifoCountW'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl.ev_overrun <= 1'b0;
    end else begin
      ctrl.ev_overrun <= overrun;
    end
  end

  // one sample in flight, held back while the output waits
  logic work_q;
  logic [PhaseCountW-1:0] phase_count_q;
  logic decimate;
  logic filter_done;

  assign fifo_pop = (fifo_count != '0) && !work_q && !bb.valid;
  assign decimate = phase_count_q == PhaseCountW'(DecimFactor - 1);

  // nco, kept negated for the mixer
  localparam int unsigned HalfW = PhaseW / 2;

  logic [PhaseW-1:0] angle_q;
  logic [PhaseW-1:0] angle_next;
  logic [HalfW:0] angle_low_q;
  logic [HalfW-1:0] angle_high_q;
  logic [PhaseW-1:0] carrier_q;
  logic [2:0] advance_q;

  // The phase steps three cycles after the pop, which is safe because the next pop waits
  // for the mixer. The difference is formed in halves over two cycles, and the fifo
  // control stays off the adder.
  always_ff @(posedge clk) begin
    if (fifo_pop) begin
      carrier_q <= ctrl.carrier_inc;
    end
  end

  always_ff @(posedge clk) begin
    angle_low_q <= {1'b0, angle_q[HalfW-1:0]} - {1'b0, carrier_q[HalfW-1:0]};
    angle_high_q <= angle_q[PhaseW-1:HalfW] - carrier_q[PhaseW-1:HalfW] -
        HalfW'(angle_low_q[HalfW]);
  end

  assign angle_next = {angle_high_q, angle_low_q[HalfW-1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      angle_q   <= '0;
      advance_q <= '0;
    end else begin
      advance_q <= {advance_q[1:0], fifo_pop};
      if (advance_q[2]) begin
        angle_q <= angle_next;
      end
    end
  end

  // mixer
  logic mix_done;
  logic signed [MixOutW-1:0] mix_x;
  logic signed [MixOutW-1:0] mix_y;

  // the rounded mixer output fits 16 bits, because the input is at most 2^17 before the gain
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [MixOutW-1:0] round_x;
  logic signed [MixOutW-1:0] round_y;
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off PINCONNECTEMPTY */
  enm_fe_cordic #(
      .DataW(MixW),
      .Vectoring(1'b0)
  ) u_mixer (
      .clk  (clk),
      .rst_n(rst_n),
      .start(fifo_pop),
      .x_in ({fifo_data[fifo_rd], 2'b00}),
      .y_in ('0),
      .angle(angle_q),
      .busy (),
      .done (mix_done),
      .x_out(mix_x),
      .y_out(mix_y)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign round_x = (mix_x + MixOutW'(4)) >>> MixShift;
  assign round_y = (mix_y + MixOutW'(4)) >>> MixShift;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      work_q        <= 1'b0;
      phase_count_q <= '0;
    end else begin
      if (fifo_pop) begin
        work_q <= 1'b1;
      end else if ((mix_done && !decimate) || filter_done) begin
        work_q <= 1'b0;
      end
      if (mix_done) begin
        phase_count_q <= phase_count_q + 1'b1;
      end
    end
  end

  // decimating low-pass
  logic signed [IqW-1:0] filter_i;
  logic signed [IqW-1:0] filter_q;

  enm_fe_ddc_filter u_filter (
      .clk(clk),
      .rst_n(rst_n),
      .push(mix_done),
      .run(decimate),
      .push_i(IqW'(round_x)),
      .push_q(IqW'(round_y)),
      .done(filter_done),
      .result_i(filter_i),
      .result_q(filter_q)
  );

  // output register and sample count
  localparam int unsigned CountHalfW = TimeW / 2;

  logic [TimeW-1:0] sample_count;
  logic [CountHalfW-1:0] count_q;
  logic [CountHalfW-1:0] count_high_q;
  logic [CountHalfW-1:0] count_high_one_q;

  assign sample_count = {count_high_q, count_q};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bb.valid <= 1'b0;
    end else if (filter_done) begin
      bb.valid <= 1'b1;
    end else if (bb.ready) begin
      bb.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (filter_done) begin
      bb.sample <= {filter_q, filter_i};
      bb.count  <= sample_count;
    end
  end

  // A sample that completes in the cycle of a load, or waits on the output when a load comes,
  // keeps the old numbering and is marked stale.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bb.stale <= 1'b0;
    end else if (filter_done) begin
      bb.stale <= ctrl.count_load;
    end else if (ctrl.count_load) begin
      bb.stale <= 1'b1;
    end
  end

  // A load in the cycle of an output applies to the sample after it. The count steps in
  // halves, count_q low and count_high_q high, with the high half one ahead registered from
  // the value the count takes.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_high_q <= '0;
      count_q <= '0;
    end else if (ctrl.count_load) begin
      {count_high_q, count_q} <= ctrl.count_value;
    end else if (filter_done) begin
      count_q <= count_q + 1'b1;
      if (&count_q) begin
        count_high_q <= count_high_one_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_high_one_q <= CountHalfW'(1);
    end else if (ctrl.count_load) begin
      count_high_one_q <= ctrl.count_value[TimeW-1:CountHalfW] + 1'b1;
    end else begin
      count_high_one_q <= count_high_q + 1'b1;
    end
  end

  assign ctrl.next_count = sample_count;

endmodule
