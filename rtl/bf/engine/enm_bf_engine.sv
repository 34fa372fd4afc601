module enm_bf_engine
  import enm_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    enm_bf_ctrl_if.engine ctrl,
    enm_bf_pass_if.engine pass,
    enm_bf_line_rd_if.engine line_rd,
    enm_bf_tap_if.engine tap,
    enm_bf_beam_if.source beam
);

  localparam int unsigned IssueW = TapAddrW;
  localparam int unsigned PairSelW = IssueW - TapGroupW;
  localparam int unsigned OffsetW = FillW;
  localparam int unsigned HalfW = SampleW / 2;
  localparam int unsigned PartialW = 2 * HalfW;
  localparam int unsigned LanePairs = Lanes / 2;
  localparam int unsigned PartialPairW = PartialW + 1;
  localparam int unsigned OuterSumW = PartialW + 2;
  localparam int unsigned MiddleSumW = PartialW + 3;
  localparam int unsigned AccLowW = AccW / 2;
  localparam int unsigned AccHighW = AccW - AccLowW;
  localparam int unsigned GroupCarryW = 2;
  localparam int unsigned MiddleSplitW = AccLowW - HalfW;
  localparam int unsigned HighSplitW = AccLowW - PartialW;
  localparam int unsigned GroupTopW = OuterSumW - HighSplitW + 1;
  localparam int unsigned GroupHighW = GroupTopW + 1;
  localparam logic [AccLowW-1:0] RoundBias = AccLowW'(2 ** (OutShift - 1));

  // pipeline stages, counted in cycles after the issue cycle
  localparam int unsigned TapStage = TapRdLatency;
  localparam int unsigned LineStage = LineRdLatency;
  localparam int unsigned MulStage = LineStage + 1;
  localparam int unsigned PairStage = MulStage + 1;
  localparam int unsigned SumStage = PairStage + 1;
  localparam int unsigned GroupStage = SumStage + 1;
  localparam int unsigned AccLowStage = GroupStage + 1;
  localparam int unsigned AccHighStage = AccLowStage + 1;
  localparam int unsigned SatStage = AccHighStage + 1;

  // pass start and capture
  logic take;
  logic running_q;
  logic issuing;
  logic [IssueW-1:0] issue_q;
  logic [FrameIndexW-1:0] frame_q;
  logic [FillW-1:0] fill_q;
  logic bank_q;
  logic [Beams-1:0] mask_q;
  logic [FrameIndexW-1:0] frame_now;
  logic [FillW-1:0] fill_now;
  logic bank_now;
  logic [Beams-1:0] mask_now;

  assign take = pass.ready && ctrl.enable && !running_q && !tap.swap;
  assign issuing = take || running_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      issue_q   <= '0;
    end else begin
      if (issuing) begin
        issue_q <= issue_q + 1'b1;
      end
      if (take) begin
        running_q <= 1'b1;
      end else if (issue_q == IssueW'(PassCycles - 1)) begin
        running_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_q <= '0;
      fill_q  <= '0;
      bank_q  <= 1'b0;
      mask_q  <= '0;
    end else if (take) begin
      frame_q <= line_rd.frame_index;
      fill_q  <= line_rd.fill;
      bank_q  <= tap.active_bank;
      mask_q  <= tap.beam_mask;
    end
  end

  // the first issue cycle is the take itself, before the capture registers load
  assign frame_now = take ? line_rd.frame_index : frame_q;
  assign fill_now = take ? line_rd.fill : fill_q;
  assign bank_now = take ? tap.active_bank : bank_q;
  assign mask_now = take ? tap.beam_mask : mask_q;

  assign pass.take = take;
  assign pass.running = issuing;
  assign pass.beam_mask = mask_now;

  // issue: beam, channel and tap group of the cycle
  logic [TapGroupW-1:0] issue_group;
  logic [ChannelW-1:0] issue_channel;
  logic [BeamW-1:0] issue_beam;
  logic issue_first;
  logic issue_last;
  logic [OffsetW-1:0] offset;

  assign issue_group = issue_q[TapGroupW-1:0];
  assign issue_channel = issue_q[TapGroupW+:ChannelW];
  assign issue_beam = issue_q[IssueW-1-:BeamW];
  assign issue_first = issue_q[IssueW-BeamW-1:0] == '0;
  assign issue_last = &issue_q[IssueW-BeamW-1:0];

  // The delay is used in the cycle it is read. Reading it a cycle ahead would give the old
  // bank to a pass that starts in the cycle after a swap.
  assign tap.delay_pair = issue_q[IssueW-1-:PairSelW];
  assign offset = OffsetW'(tap.delay_value) + OffsetW'({issue_group, {LaneW{1'b0}}});

  assign line_rd.req = issuing;
  assign line_rd.channel = issue_channel;
  assign line_rd.index = frame_now - offset[FrameIndexW-1:0];

  always_comb begin
    for (int unsigned k = 0; k < Lanes; k++) begin
      line_rd.lane_en[k] = (offset + OffsetW'(k)) < fill_now;
    end
  end

  assign tap.rd_en   = issuing;
  assign tap.rd_bank = bank_now;
  assign tap.rd_addr = issue_q;

  // control along the pipeline
  logic [SatStage:1] valid_q;
  logic [AccHighStage:1] first_q;
  logic [SatStage:1] last_q;
  logic [SatStage:1] enabled_q;
  logic [SatStage:1][BeamW-1:0] beam_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      first_q <= '0;
      last_q <= '0;
      enabled_q <= '0;
      beam_q <= '0;
    end else begin
      valid_q <= {valid_q[SatStage-1:1], issuing};
      first_q <= {first_q[AccHighStage-1:1], issue_first};
      last_q <= {last_q[SatStage-1:1], issue_last};
      enabled_q <= {enabled_q[SatStage-1:1], mask_now[issue_beam]};
      beam_q <= {beam_q[SatStage-1:1], issue_beam};
    end
  end

  // operands: the tap word waits a cycle for the line data
  logic [TapWordW-1:0] tap_word_q;
  logic signed [SampleW-1:0] sample_op_q[Lanes];
  logic signed [TapW-1:0] tap_op_q[Lanes];

  always_ff @(posedge clk) begin
    if (valid_q[TapStage]) begin
      tap_word_q <= tap.rd_data;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[LineStage]) begin
      for (int unsigned k = 0; k < Lanes; k++) begin
        sample_op_q[k] <= line_rd.data[k];
        tap_op_q[k] <= tap_word_q[k*TapW+:TapW];
      end
    end
  end

  // multipliers: four 8 x 8 partial products per lane
  logic signed [PartialW-1:0] high_high_q[Lanes];
  logic signed [PartialW-1:0] high_low_q[Lanes];
  logic signed [PartialW-1:0] low_high_q[Lanes];
  logic [PartialW-1:0] low_low_q[Lanes];

  always_ff @(posedge clk) begin
    if (valid_q[MulStage]) begin
      for (int unsigned k = 0; k < Lanes; k++) begin
        high_high_q[k] <= $signed(
            sample_op_q[k][SampleW-1-:HalfW]
        ) * $signed(
            tap_op_q[k][TapW-1-:HalfW]
        );
        high_low_q[k] <= $signed(
            sample_op_q[k][SampleW-1-:HalfW]
        ) * $signed(
            {1'b0, tap_op_q[k][HalfW-1:0]}
        );
        low_high_q[k] <= $signed(
            {1'b0, sample_op_q[k][HalfW-1:0]}
        ) * $signed(
            tap_op_q[k][TapW-1-:HalfW]
        );
        low_low_q[k] <= sample_op_q[k][HalfW-1:0] * tap_op_q[k][HalfW-1:0];
      end
    end
  end

  // partial product sums by weight: high (2^16), middle (2^8) and low (1)
  logic signed [PartialPairW-1:0] high_pair_q[LanePairs];
  logic [PartialPairW-1:0] low_pair_q[LanePairs];
  logic signed [PartialPairW-1:0] middle_lane_q[Lanes];
  logic signed [OuterSumW-1:0] high_sum_q;
  logic [OuterSumW-1:0] low_sum_q;
  logic signed [MiddleSumW-1:0] middle_sum_q;

  always_ff @(posedge clk) begin
    if (valid_q[PairStage]) begin
      for (int unsigned p = 0; p < LanePairs; p++) begin
        high_pair_q[p] <= PartialPairW'(high_high_q[2*p]) + PartialPairW'(high_high_q[2*p+1]);
        low_pair_q[p]  <= PartialPairW'(low_low_q[2*p]) + PartialPairW'(low_low_q[2*p+1]);
      end
      for (int unsigned k = 0; k < Lanes; k++) begin
        middle_lane_q[k] <= PartialPairW'(high_low_q[k]) + PartialPairW'(low_high_q[k]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[SumStage]) begin
      high_sum_q <= OuterSumW'(high_pair_q[0]) + OuterSumW'(high_pair_q[1]);
      low_sum_q <= OuterSumW'(low_pair_q[0]) + OuterSumW'(low_pair_q[1]);
      middle_sum_q <= MiddleSumW'(middle_lane_q[0]) + MiddleSumW'(middle_lane_q[1]) +
          MiddleSumW'(middle_lane_q[2]) + MiddleSumW'(middle_lane_q[3]);
    end
  end

  // The group sum is split at the accumulator's halves and never formed whole. The
  // low 20 bits of the three sums can carry 2 into the top part, which takes the
  // carry one cycle later.
  logic [AccLowW+GroupCarryW-1:0] group_low_sum;
  logic [AccLowW-1:0] group_low_q;
  logic [GroupCarryW-1:0] group_carry_q;
  logic signed [GroupTopW-1:0] group_top_q;
  logic signed [GroupHighW-1:0] group_high_q;

  assign group_low_sum = (AccLowW + GroupCarryW)'(low_sum_q) +
      (AccLowW + GroupCarryW)'({middle_sum_q[MiddleSplitW-1:0], {HalfW{1'b0}}}) +
      (AccLowW + GroupCarryW)'({high_sum_q[HighSplitW-1:0], {PartialW{1'b0}}});

  always_ff @(posedge clk) begin
    if (valid_q[GroupStage]) begin
      group_low_q <= group_low_sum[AccLowW-1:0];
      group_carry_q <= group_low_sum[AccLowW+:GroupCarryW];
      group_top_q <= GroupTopW'($signed(
          middle_sum_q[MiddleSumW-1:MiddleSplitW]
      )) + GroupTopW'($signed(
          high_sum_q[OuterSumW-1:HighSplitW]
      ));
    end
  end

  // Accumulate in two halves with the carry registered between them. The high half
  // adds a group one cycle after the low half, so the low half of a beam's last group
  // is held for the saturation stage while the next beam starts. The first group loads
  // the rounding bias into the low half, which leaves the rounding a plain shift.
  logic [AccLowW:0] acc_low_sum;
  logic [AccLowW-1:0] acc_low_q;
  logic [AccLowW-1:0] acc_low_final_q;
  logic carry_q;
  logic [AccHighW-1:0] acc_high_q;
  logic [AccHighW-1:0] acc_high_base;

  assign acc_low_sum = {1'b0, first_q[AccLowStage] ? RoundBias : acc_low_q} + {1'b0, group_low_q};

  always_ff @(posedge clk) begin
    if (valid_q[AccLowStage]) begin
      acc_low_q <= acc_low_sum[AccLowW-1:0];
      carry_q <= acc_low_sum[AccLowW];
      group_high_q <= GroupHighW'(group_top_q) + GroupHighW'($signed({1'b0, group_carry_q}));
    end
  end

  assign acc_high_base = first_q[AccHighStage] ? '0 : acc_high_q;

  always_ff @(posedge clk) begin
    if (valid_q[AccHighStage]) begin
      acc_high_q <= acc_high_base + AccHighW'(group_high_q) + AccHighW'(carry_q);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[AccHighStage] && last_q[AccHighStage]) begin
      acc_low_final_q <= acc_low_q;
    end
  end

  // saturation into the output register
  logic signed [AccW-1:0] beam_sum;
  logic round_fits;
  logic beam_done;
  logic [SampleW-1:0] saturated;

  assign beam_sum = {acc_high_q, acc_low_final_q};
  assign round_fits = (beam_sum[AccW-1:OutShift+SampleW-1] == '0) ||
      (beam_sum[AccW-1:OutShift+SampleW-1] == '1);
  assign saturated = round_fits ? beam_sum[OutShift+:SampleW] :
      {beam_sum[AccW-1], {(SampleW - 1) {!beam_sum[AccW-1]}}};
  assign beam_done = valid_q[SatStage] && last_q[SatStage];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beam.valid   <= 1'b0;
      ctrl.ev_clip <= 1'b0;
    end else begin
      beam.valid   <= beam_done;
      ctrl.ev_clip <= beam_done && !round_fits && enabled_q[SatStage];
    end
  end

  always_ff @(posedge clk) begin
    if (beam_done) begin
      beam.beam   <= beam_q[SatStage];
      beam.sample <= saturated;
      beam.clip   <= !round_fits;
    end
  end

  assign ctrl.engine_busy = issuing || (|valid_q) || beam.valid;

endmodule
