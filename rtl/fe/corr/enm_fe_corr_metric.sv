module enm_fe_corr_metric
  import enm_fe_pkg::*;
#(
    parameter int unsigned AccW = RepW + IqW + 1 + RepAddrW
) (
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic start,
    input logic signed [AccW-1:0] acc_i,
    input logic signed [AccW-1:0] acc_q,
    input logic [EnergyW-1:0] acc_e,
    input logic [RepEnergyW-1:0] rep_energy,
    input logic [ThreshW-1:0] threshold,
    output logic done,
    output logic signed [CorrW-1:0] corr_i,
    output logic signed [CorrW-1:0] corr_q,
    output logic [MetricW-1:0] metric,
    output logic [EnergyW-1:0] energy,
    output logic above
);

  localparam int unsigned RoundW = AccW - CorrShift;
  localparam int unsigned OperandW = 18;
  localparam int unsigned MulW = 2 * OperandW;
  localparam int unsigned ScaleW = RepEnergyW + EnergyW;
  localparam int unsigned ScaledW = ScaleW - 32;
  localparam int unsigned LimitW = ThreshW + ScaledW;
  localparam int unsigned CompareW = MetricW + 16;
  localparam int unsigned ScheduleW = 5;

  // schedule
  localparam logic [ScheduleW-1:0] StepRound = 5'd0;
  localparam logic [ScheduleW-1:0] StepSaturate = 5'd1;
  localparam logic [ScheduleW-1:0] StepAbs = 5'd2;
  localparam logic [ScheduleW-1:0] StepCompare = 5'd22;
  localparam logic [ScheduleW-1:0] StepLast = 5'd23;

  typedef enum logic [1:0] {
    TargetNone   = 2'd0,
    TargetMetric = 2'd1,
    TargetScale  = 2'd2,
    TargetLimit  = 2'd3
  } target_e;

  logic run_q;
  logic [ScheduleW-1:0] step_q;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      run_q  <= 1'b0;
      step_q <= '0;
      done   <= 1'b0;
    end else begin
      done <= run_q && (step_q == StepLast);
      if (start) begin
        run_q  <= 1'b1;
        step_q <= '0;
      end else if (run_q) begin
        step_q <= step_q + 1'b1;
        if (step_q == StepLast) begin
          run_q <= 1'b0;
        end
      end
    end
  end

  // rounding and saturation
  logic signed [AccW-1:0] round_i_q;
  logic signed [AccW-1:0] round_q_q;
  logic signed [RoundW-1:0] shifted_i;
  logic signed [RoundW-1:0] shifted_q;
  logic [OperandW-1:0] abs_i_q;
  logic [OperandW-1:0] abs_q_q;

  function automatic logic signed [CorrW-1:0] saturate(input logic signed [RoundW-1:0] value);
    if (value > RoundW'(2 ** (CorrW - 1) - 1)) begin
      return {1'b0, {(CorrW - 1) {1'b1}}};
    end else if (value < -RoundW'(2 ** (CorrW - 1))) begin
      return {1'b1, {(CorrW - 1) {1'b0}}};
    end
    return value[CorrW-1:0];
  endfunction

  assign shifted_i = RoundW'(round_i_q >>> CorrShift);
  assign shifted_q = RoundW'(round_q_q >>> CorrShift);

  always_ff @(posedge clk) begin
    if (run_q && step_q == StepRound) begin
      round_i_q <= acc_i + AccW'(2 ** (CorrShift - 1));
      round_q_q <= acc_q + AccW'(2 ** (CorrShift - 1));
      energy <= acc_e;
    end
    if (run_q && step_q == StepSaturate) begin
      corr_i <= saturate(shifted_i);
      corr_q <= saturate(shifted_q);
    end
    if (run_q && step_q == StepAbs) begin
      abs_i_q <= $unsigned(corr_i[CorrW-1] ? -corr_i : corr_i);
      abs_q_q <= $unsigned(corr_q[CorrW-1] ? -corr_q : corr_q);
    end
  end

  // operand issue, one product a cycle, the scale products first because the limit reads them
  logic [ScaledW-1:0] scaled;
  logic [LimitW-1:0] limit;
  logic issue;
  logic [OperandW-1:0] operand_a;
  logic [OperandW-1:0] operand_b;
  target_e issue_target;
  logic [1:0] issue_shift;

  // only the bits from 32 up scale the threshold
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ScaleW-1:0] scale;
  /* verilator lint_on UNUSEDSIGNAL */

  assign scaled = scale[ScaleW-1:32];

  always_comb begin
    issue = run_q;
    issue_target = TargetScale;
    issue_shift = 2'd0;
    operand_a = rep_energy[OperandW-1:0];
    operand_b = energy[OperandW-1:0];
    case (step_q)
      5'd1: begin
      end
      5'd2: begin
        operand_b   = energy[2*OperandW-1:OperandW];
        issue_shift = 2'd1;
      end
      5'd3: begin
        operand_b   = OperandW'(energy[EnergyW-1:2*OperandW]);
        issue_shift = 2'd2;
      end
      5'd4: begin
        operand_a   = OperandW'(rep_energy[RepEnergyW-1:OperandW]);
        issue_shift = 2'd1;
      end
      5'd5: begin
        operand_a   = OperandW'(rep_energy[RepEnergyW-1:OperandW]);
        operand_b   = energy[2*OperandW-1:OperandW];
        issue_shift = 2'd2;
      end
      5'd6: begin
        operand_a   = OperandW'(rep_energy[RepEnergyW-1:OperandW]);
        operand_b   = OperandW'(energy[EnergyW-1:2*OperandW]);
        issue_shift = 2'd3;
      end
      5'd7: begin
        issue_target = TargetMetric;
        operand_a = abs_i_q;
        operand_b = abs_i_q;
      end
      5'd8: begin
        issue_target = TargetMetric;
        operand_a = abs_q_q;
        operand_b = abs_q_q;
      end
      5'd14: begin
        issue_target = TargetLimit;
        operand_a = OperandW'(threshold);
        operand_b = scaled[OperandW-1:0];
      end
      5'd15: begin
        issue_target = TargetLimit;
        operand_a = OperandW'(threshold);
        operand_b = scaled[ScaledW-1:OperandW];
        issue_shift = 2'd1;
      end
      default: begin
        issue = 1'b0;
        issue_target = TargetNone;
      end
    endcase
  end

  // Multiplier in four 9 x 9 quarters, registered on both sides. The outer quarters sit
  // side by side and only the inner two are added before the product is placed.
  localparam int unsigned QuarterW = OperandW / 2;
  localparam int unsigned MiddleW = 2 * QuarterW + 1;

  logic [OperandW-1:0] mul_a_q;
  logic [OperandW-1:0] mul_b_q;
  logic [2*QuarterW-1:0] quarter_ll_q;
  logic [2*QuarterW-1:0] quarter_lh_q;
  logic [2*QuarterW-1:0] quarter_hl_q;
  logic [2*QuarterW-1:0] quarter_hh_q;
  logic [MulW-1:0] outer_q;
  logic [MiddleW-1:0] middle_q;
  target_e mul_target_q;
  target_e quarter_target_q;
  target_e pair_target_q;
  logic [1:0] mul_shift_q;
  logic [1:0] quarter_shift_q;
  logic [1:0] pair_shift_q;

  always_ff @(posedge clk) begin
    if (!rst_n || abort || start) begin
      mul_target_q <= TargetNone;
      quarter_target_q <= TargetNone;
      pair_target_q <= TargetNone;
    end else begin
      mul_target_q <= issue ? issue_target : TargetNone;
      quarter_target_q <= mul_target_q;
      pair_target_q <= quarter_target_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      mul_a_q <= operand_a;
      mul_b_q <= operand_b;
      mul_shift_q <= issue_shift;
    end
    quarter_ll_q <= mul_a_q[QuarterW-1:0] * mul_b_q[QuarterW-1:0];
    quarter_lh_q <= mul_a_q[QuarterW-1:0] * mul_b_q[OperandW-1:QuarterW];
    quarter_hl_q <= mul_a_q[OperandW-1:QuarterW] * mul_b_q[QuarterW-1:0];
    quarter_hh_q <= mul_a_q[OperandW-1:QuarterW] * mul_b_q[OperandW-1:QuarterW];
    quarter_shift_q <= mul_shift_q;
    outer_q <= {quarter_hh_q, quarter_ll_q};
    middle_q <= MiddleW'(quarter_lh_q) + MiddleW'(quarter_hl_q);
    pair_shift_q <= quarter_shift_q;
  end

  // the placed product goes to the inputs of its target's accumulator, zero at the others
  logic [ ScaleW-1:0] placed_outer;
  logic [ ScaleW-1:0] placed_middle;
  logic [ ScaleW-1:0] scale_outer_q;
  logic [ ScaleW-1:0] scale_middle_q;
  logic [MetricW-1:0] metric_outer_q;
  logic [MetricW-1:0] metric_middle_q;
  logic [ LimitW-1:0] limit_outer_q;
  logic [ LimitW-1:0] limit_middle_q;

  assign placed_outer  = ScaleW'(outer_q) << (OperandW * pair_shift_q);
  assign placed_middle = ScaleW'(middle_q) << (QuarterW + OperandW * pair_shift_q);

  always_ff @(posedge clk) begin
    if (!rst_n || abort || start) begin
      scale_outer_q   <= '0;
      scale_middle_q  <= '0;
      metric_outer_q  <= '0;
      metric_middle_q <= '0;
      limit_outer_q   <= '0;
      limit_middle_q  <= '0;
    end else begin
      scale_outer_q   <= (pair_target_q == TargetScale) ? placed_outer : '0;
      scale_middle_q  <= (pair_target_q == TargetScale) ? placed_middle : '0;
      metric_outer_q  <= (pair_target_q == TargetMetric) ? MetricW'(placed_outer) : '0;
      metric_middle_q <= (pair_target_q == TargetMetric) ? MetricW'(placed_middle) : '0;
      limit_outer_q   <= (pair_target_q == TargetLimit) ? LimitW'(placed_outer) : '0;
      limit_middle_q  <= (pair_target_q == TargetLimit) ? LimitW'(placed_middle) : '0;
    end
  end

  // accumulators in 18-bit segments, each settled before it is read
  enm_fe_corr_acc #(
      .Width(ScaleW),
      .SegmentW(OperandW)
  ) u_scale_acc (
      .clk  (clk),
      .clear(start),
      .add_a(scale_outer_q),
      .add_b(scale_middle_q),
      .sum  (scale)
  );

  enm_fe_corr_acc #(
      .Width(MetricW),
      .SegmentW(OperandW)
  ) u_metric_acc (
      .clk  (clk),
      .clear(start),
      .add_a(metric_outer_q),
      .add_b(metric_middle_q),
      .sum  (metric)
  );

  enm_fe_corr_acc #(
      .Width(LimitW),
      .SegmentW(OperandW)
  ) u_limit_acc (
      .clk  (clk),
      .clear(start),
      .add_a(limit_outer_q),
      .add_b(limit_middle_q),
      .sum  (limit)
  );

  // threshold test
  logic [CompareW-1:0] metric_scaled;

  assign metric_scaled = {metric, 16'b0};

  always_ff @(posedge clk) begin
    if (run_q && step_q == StepCompare) begin
      above <= metric_scaled >= limit;
    end
  end

endmodule
