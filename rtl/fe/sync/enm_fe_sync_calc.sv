module enm_fe_sync_calc
  import enm_fe_pkg::*;
  import enm_fe_sync_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic op_start,
    input calc_op_e op,
    output logic op_done,

    // registers copied at the completion
    input format_t [NumClasses-1:0] formats,
    input logic [TolW-1:0] doppler_tol,
    input logic [KW-1:0] replica_k,
    input logic [PhaseW-1:0] carrier_inc,
    input logic [RatioW-1:0] ref_ratio,

    // candidates of the completed cluster
    input logic  [CandCountW-1:0] cand_count,
    input cand_t [  NumCands-1:0] cands,

    // pair from the history
    input entry_t pair_entry,
    input logic [ClassW-1:0] pair_class,
    input logic [SeqW-1:0] seq,

    output logic [NumClasses-1:0] class_used,
    output logic [NumClasses-1:0][BoundW-1:0] class_low,
    output logic [NumClasses-1:0][BoundW-1:0] class_high,
    output logic [BoundW-1:0] age_span,
    output entry_t new_entry,
    output record_t record
);

  localparam int unsigned FracLimit = 1 << (FracW - 1);
  localparam int unsigned DiffW = MagW + 2;
  localparam int unsigned DenomW = MagW + 4;
  localparam int unsigned SignedFracW = FracW + 1;
  localparam int unsigned RatioShift = 16;
  localparam int unsigned StepShift = 14;
  localparam int unsigned ScaleShift = 46;
  localparam int unsigned TermShift = 14;
  localparam int unsigned RotShift = 28;
  localparam int unsigned TermW = PosW - TermShift;
  localparam int unsigned StepOffW = StepW + 1;
  localparam int unsigned DeltaW = DividerNumW - StepShift;
  localparam logic [StepW-1:0] StepOne = 32'h4000_0000;

  typedef enum logic [4:0] {
    CalcIdle    = 5'd0,
    SpanMul     = 5'd1,
    SpanWait    = 5'd2,
    SpanBound   = 5'd3,
    SpanMax     = 5'd4,
    RatioMul    = 5'd5,
    RatioWait   = 5'd6,
    RefScan     = 5'd7,
    MagStart    = 5'd8,
    MagWait     = 5'd9,
    FracDiff    = 5'd10,
    FracDenom   = 5'd11,
    FracDiv     = 5'd12,
    FracWait    = 5'd13,
    FracSign    = 5'd14,
    FracTime    = 5'd15,
    DeltaSub    = 5'd16,
    StepDiv     = 5'd17,
    StepWait    = 5'd18,
    ScaleDiv    = 5'd19,
    ScaleWait   = 5'd20,
    OffsetMul   = 5'd21,
    OffsetWait  = 5'd22,
    DopplerMul  = 5'd23,
    DopplerWait = 5'd24,
    StartSum    = 5'd25,
    StartAdd    = 5'd26,
    RotMul      = 5'd27,
    RotWait     = 5'd28
  } calc_state_e;

  calc_state_e state;

  // shared units
  logic mul_start;
  logic [MulAW-1:0] mul_a;
  logic mul_a_signed;
  logic [1:0] mul_a_chunks;
  logic [MulBW-1:0] mul_b;
  logic mul_b_signed;
  logic mul_b_wide;
  logic mul_done;
  logic [MulProdW-1:0] mul_product;

  logic cordic_start;
  logic signed [CorrW-1:0] cordic_x;
  logic signed [CorrW-1:0] cordic_y;
  logic cordic_done;
  logic signed [MagW-1:0] cordic_mag;

  logic div_start;
  logic [DividerNumW-1:0] div_numer;
  logic [DividerDenW-1:0] div_denom;
  logic div_done;
  logic [DividerNumW-1:0] div_quotient;

  // span
  logic [ClassW-1:0] class_index;
  logic [BoundW-1:0] tau;
  logic [SpacingW-1:0] span_spacing;

  // reference choice
  logic [RatioW+MetricW-1:0] ratio_product;
  logic [CandCountW-1:0] scan_index;
  logic scan_strong;
  cand_t scan_cand;
  logic scan_take;
  logic [Neighbours-1:0][CorrW-1:0] ref_corr_i;
  logic [Neighbours-1:0][CorrW-1:0] ref_corr_q;
  logic [1:0] mag_index;

  // refinement
  logic frac_second;
  logic [Neighbours-1:0][MagW-1:0] frac_mag_in;
  logic [TimeW-1:0] frac_count;
  logic signed [DiffW-1:0] frac_p;
  logic signed [DiffW-1:0] frac_half;
  logic [DiffW-1:0] frac_sum;
  logic signed [DenomW-1:0] frac_q;
  logic [DiffW-1:0] frac_p_abs;
  logic frac_p_neg;
  logic [FracW-1:0] frac_mag;
  logic signed [SignedFracW-1:0] frac;
  logic [PosW-1:0] time1;
  logic [PosW-1:0] time2;
  logic [DeltaW-1:0] delta;

  // scale, start and rotator
  format_t pair_format;
  logic [StepW-1:0] step;
  logic [StepW-1:0] doppler;
  logic signed [StepOffW-1:0] step_off;
  logic [TermW-1:0] offset_term;
  logic [TermW-1:0] doppler_term;
  logic [PosW-1:0] start_pos;
  logic [PhaseW-1:0] rot_inc;

  assign span_spacing = formats[class_index].spacing;
  assign pair_format  = formats[pair_class];

  // sequencer
  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      state <= CalcIdle;
    end else begin
      unique case (state)
        CalcIdle: begin
          if (op_start) begin
            unique case (op)
              OpSpan:  state <= SpanMul;
              OpEntry: state <= RatioMul;
              default: state <= FracDiff;
            endcase
          end
        end
        SpanMul: state <= SpanWait;
        SpanWait: begin
          if (mul_done) begin
            state <= SpanBound;
          end
        end
        SpanBound: state <= SpanMax;
        SpanMax: state <= (class_index == ClassW'(NumClasses - 1)) ? CalcIdle : SpanMul;
        RatioMul: state <= RatioWait;
        RatioWait: begin
          if (mul_done) begin
            state <= RefScan;
          end
        end
        RefScan: begin
          if (scan_take) begin
            state <= MagStart;
          end
        end
        MagStart: state <= MagWait;
        MagWait: begin
          if (cordic_done) begin
            state <= (mag_index == 2'd2) ? CalcIdle : MagStart;
          end
        end
        FracDiff: state <= FracDenom;
        FracDenom: state <= FracDiv;
        FracDiv: begin
          if (frac_q[DenomW-1] || (frac_q == '0)) begin
            state <= FracTime;
          end else begin
            state <= FracWait;
          end
        end
        FracWait: begin
          if (div_done) begin
            state <= FracSign;
          end
        end
        FracSign: state <= FracTime;
        FracTime: state <= frac_second ? DeltaSub : FracDiff;
        DeltaSub: state <= StepDiv;
        StepDiv: state <= StepWait;
        StepWait: begin
          if (div_done) begin
            state <= ScaleDiv;
          end
        end
        ScaleDiv: state <= ScaleWait;
        ScaleWait: begin
          if (div_done) begin
            state <= OffsetMul;
          end
        end
        OffsetMul: state <= OffsetWait;
        OffsetWait: begin
          if (mul_done) begin
            state <= DopplerMul;
          end
        end
        DopplerMul: state <= DopplerWait;
        DopplerWait: begin
          if (mul_done) begin
            state <= StartSum;
          end
        end
        StartSum: state <= StartAdd;
        StartAdd: state <= RotMul;
        RotMul: state <= RotWait;
        RotWait: begin
          if (mul_done) begin
            state <= CalcIdle;
          end
        end
        default: state <= CalcIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      op_done <= 1'b0;
    end else begin
      op_done <= ((state == SpanMax) && (class_index == ClassW'(NumClasses - 1))) ||
          ((state == MagWait) && cordic_done && (mag_index == 2'd2)) ||
          ((state == RotWait) && mul_done);
    end
  end

  // multiplier operands
  always_comb begin
    mul_start = 1'b0;
    mul_a = '0;
    mul_a_signed = 1'b0;
    mul_a_chunks = 2'd1;
    mul_b = '0;
    mul_b_signed = 1'b0;
    mul_b_wide = 1'b0;
    unique case (state)
      SpanMul: begin
        mul_start = 1'b1;
        mul_a = MulAW'(span_spacing);
        mul_b = MulBW'(doppler_tol);
      end
      RatioMul: begin
        mul_start = 1'b1;
        mul_a = MulAW'(cands[StrongSlot].metric);
        mul_a_chunks = 2'd3;
        mul_b = MulBW'(ref_ratio);
      end
      OffsetMul: begin
        mul_start = 1'b1;
        mul_a = MulAW'(step);
        mul_a_chunks = 2'd2;
        mul_b = MulBW'(pair_format.offset);
      end
      DopplerMul: begin
        mul_start = 1'b1;
        mul_a = MulAW'(signed'(doppler));
        mul_a_signed = 1'b1;
        mul_a_chunks = 2'd2;
        mul_b = MulBW'(signed'(replica_k));
        mul_b_signed = 1'b1;
      end
      RotMul: begin
        mul_start = 1'b1;
        mul_a = MulAW'(step_off);
        mul_a_signed = 1'b1;
        mul_a_chunks = 2'd2;
        mul_b = carrier_inc;
        mul_b_wide = 1'b1;
      end
      default: ;
    endcase
  end

  enm_fe_sync_mul u_mul (
      .clk(clk),
      .rst_n(rst_n),
      .start(mul_start),
      .a(mul_a),
      .a_signed(mul_a_signed),
      .a_chunks(mul_a_chunks),
      .b(mul_b),
      .b_signed(mul_b_signed),
      .b_wide(mul_b_wide),
      .done(mul_done),
      .product(mul_product)
  );

  // tolerance and bounds of each class, then the ageing span
  always_ff @(posedge clk) begin
    if ((state == CalcIdle) && op_start) begin
      class_index <= '0;
    end else if (state == SpanMax) begin
      class_index <= class_index + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if ((state == SpanWait) && mul_done) begin
      tau <= BoundW'(mul_product[SpacingW+TolW-1:TolShift]) + BoundW'(TolGuard);
    end
  end

  always_ff @(posedge clk) begin
    if (state == SpanBound) begin
      class_used[class_index] <= span_spacing != '0;
      class_low[class_index]  <= BoundW'(span_spacing) - tau;
      class_high[class_index] <= BoundW'(span_spacing) + tau;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_span <= '0;
    end else if ((state == CalcIdle) && op_start && (op == OpSpan)) begin
      age_span <= '0;
    end else if ((state == SpanMax) && class_used[class_index] &&
                 (class_high[class_index] > age_span)) begin
      age_span <= class_high[class_index];
    end
  end

  // reference arrival: the earliest candidate with M * 2^16 >= ratio * M_max
  assign scan_strong = scan_index == cand_count;
  assign scan_cand   = scan_strong ? cands[StrongSlot] : cands[scan_index[CandIndexW-2:0]];
  assign scan_take   = scan_strong || ({scan_cand.metric, RatioShift'(0)} >= ratio_product);

  always_ff @(posedge clk) begin
    if ((state == RatioWait) && mul_done) begin
      ratio_product <= mul_product[RatioW+MetricW-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (state == RatioWait) begin
      scan_index <= '0;
    end else if (state == RefScan) begin
      scan_index <= scan_index + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if ((state == RefScan) && scan_take) begin
      ref_corr_i <= scan_cand.corr_i;
      ref_corr_q <= scan_cand.corr_q;
    end
  end

  // magnitudes at t - 1, t, t + 1
  always_ff @(posedge clk) begin
    if (state == RefScan) begin
      mag_index <= '0;
    end else if ((state == MagWait) && cordic_done) begin
      mag_index <= mag_index + 1'b1;
    end
  end

  assign cordic_start = state == MagStart;
  always_comb begin
    unique case (mag_index)
      2'd0: begin
        cordic_x = ref_corr_i[0];
        cordic_y = ref_corr_q[0];
      end
      2'd1: begin
        cordic_x = ref_corr_i[1];
        cordic_y = ref_corr_q[1];
      end
      default: begin
        cordic_x = ref_corr_i[2];
        cordic_y = ref_corr_q[2];
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if ((state == RefScan) && scan_take) begin
      new_entry.count  <= scan_cand.count;
      new_entry.energy <= scan_cand.energy;
      new_entry.metric <= cands[StrongSlot].metric;
    end else if ((state == MagWait) && cordic_done) begin
      new_entry.mag[mag_index] <= cordic_mag;
    end
  end

  // the sequencer knows when each unit is running, and y ends near zero
  /* verilator lint_off PINCONNECTEMPTY */
  enm_fe_cordic #(
      .DataW(CorrW),
      .Vectoring(1'b1)
  ) u_cordic (
      .clk  (clk),
      .rst_n(rst_n),
      .start(cordic_start),
      .x_in (cordic_x),
      .y_in (cordic_y),
      .angle('0),
      .busy (),
      .done (cordic_done),
      .x_out(cordic_mag),
      .y_out()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // refinement of the first, then the second cluster
  assign frac_mag_in = frac_second ? new_entry.mag : pair_entry.mag;
  assign frac_count  = frac_second ? new_entry.count : pair_entry.count;

  always_ff @(posedge clk) begin
    if ((state == CalcIdle) && op_start) begin
      frac_second <= 1'b0;
    end else if (state == FracTime) begin
      frac_second <= 1'b1;
    end
  end

  assign frac_sum = frac_half - DiffW'(frac_mag_in[2]);

  always_ff @(posedge clk) begin
    unique case (state)
      FracDiff: begin
        frac_p <= DiffW'(frac_mag_in[2]) - DiffW'(frac_mag_in[0]);
        frac_half <= (DiffW'(frac_mag_in[1]) <<< 1) - DiffW'(frac_mag_in[0]);
      end
      FracDenom: begin
        frac_q <= {frac_sum[DiffW-1], frac_sum, 1'b0};
        frac_p_abs <= frac_p[DiffW-1] ? -frac_p : frac_p;
        frac_p_neg <= frac_p[DiffW-1];
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (state == FracDiv) begin
      frac_mag <= '0;
    end else if ((state == FracWait) && div_done) begin
      if (div_quotient >= DividerNumW'(FracLimit)) begin
        frac_mag <= FracW'(FracLimit);
      end else begin
        frac_mag <= div_quotient[FracW-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == FracDiv) begin
      frac <= '0;
    end else if (state == FracSign) begin
      frac <= frac_p_neg ? -$signed({1'b0, frac_mag}) : $signed({1'b0, frac_mag});
    end
  end

  // T = count * 2^16 + f, which is the count less one ahead of the low bits of a negative f.
  // The count and its halves less one are registered when the refinement starts.
  localparam int unsigned CountHalfW = TimeW / 2;

  logic [TimeW-1:0] time_count_q;
  logic [CountHalfW:0] time_low_less_q;
  logic [CountHalfW-1:0] time_high_less_q;
  logic [TimeW-1:0] time_count_less;
  logic [PosW-1:0] frac_time;

  always_ff @(posedge clk) begin
    if (state == FracDiff) begin
      time_count_q     <= frac_count;
      time_low_less_q  <= {1'b0, frac_count[CountHalfW-1:0]} - 1'b1;
      time_high_less_q <= frac_count[TimeW-1:CountHalfW] - 1'b1;
    end
  end

  assign time_count_less = {
    time_low_less_q[CountHalfW] ? time_high_less_q : time_count_q[TimeW-1:CountHalfW],
    time_low_less_q[CountHalfW-1:0]
  };
  assign frac_time = {frac[SignedFracW-1] ? time_count_less : time_count_q, frac[FracW-1:0]};

  always_ff @(posedge clk) begin
    if (state == FracTime) begin
      if (frac_second) begin
        time2 <= frac_time;
      end else begin
        time1 <= frac_time;
      end
    end
  end

  // divisions
  always_comb begin
    div_start = 1'b0;
    div_numer = '0;
    div_denom = '0;
    unique case (state)
      FracDiv: begin
        div_start = !frac_q[DenomW-1] && (frac_q != '0);
        div_numer = DividerNumW'(frac_p_abs) << FracW;
        div_denom = DividerDenW'(frac_q);
      end
      StepDiv: begin
        div_start = 1'b1;
        div_numer = {delta, StepShift'(0)};
        div_denom = DividerDenW'(pair_format.spacing);
      end
      ScaleDiv: begin
        div_start = 1'b1;
        div_numer = DividerNumW'({pair_format.spacing, ScaleShift'(0)});
        div_denom = delta[DividerDenW-1:0];
      end
      default: ;
    endcase
  end

  /* verilator lint_off PINCONNECTEMPTY */
  enm_fe_divider u_divider (
      .clk(clk),
      .rst_n(rst_n),
      .start(div_start),
      .numer(div_numer),
      .denom(div_denom),
      .busy(),
      .done(div_done),
      .quotient(div_quotient)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk) begin
    if (state == DeltaSub) begin
      delta <= DeltaW'(time2 - time1);
    end
  end

  always_ff @(posedge clk) begin
    if ((state == StepWait) && div_done) begin
      step <= div_quotient[StepW-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (state == ScaleDiv) begin
      step_off <= StepOffW'(step) - StepOffW'(StepOne);
    end
  end

  always_ff @(posedge clk) begin
    if ((state == ScaleWait) && div_done) begin
      doppler <= div_quotient[StepW-1:0] - StepOne;
    end
  end

  // start = T1 + (L * step >>> 14) + (K * a >>> 14)
  always_ff @(posedge clk) begin
    if ((state == OffsetWait) && mul_done) begin
      offset_term <= mul_product[PosW-1:TermShift];
    end
  end

  always_ff @(posedge clk) begin
    if ((state == DopplerWait) && mul_done) begin
      doppler_term <= mul_product[PosW-1:TermShift];
    end
  end

  // The sum is kept in halves with the carry between them registered, so each step adds
  // 24 bits. The last carry is taken in RotMul, long before the record leaves.
  localparam int unsigned StartHalfW = PosW / 2;

  logic [PosW-1:0] start_addend;
  logic [PosW-1:0] start_base;
  logic [StartHalfW:0] start_low_sum;
  logic [StartHalfW-1:0] start_low_q;
  logic [StartHalfW-1:0] start_high_q;
  logic start_carry_q;

  assign start_addend = (state == StartSum) ? PosW'(offset_term) : PosW'(signed'(doppler_term));
  assign start_base = (state == StartSum) ? time1 : {start_high_q, start_low_q};
  assign start_low_sum = {1'b0, start_base[StartHalfW-1:0]} + {1'b0, start_addend[StartHalfW-1:0]};

  always_ff @(posedge clk) begin
    unique case (state)
      StartSum, StartAdd: begin
        start_low_q <= start_low_sum[StartHalfW-1:0];
        start_high_q  <= start_base[PosW-1:StartHalfW] + start_addend[PosW-1:StartHalfW] +
            StartHalfW'((state == StartAdd) && start_carry_q);
        start_carry_q <= start_low_sum[StartHalfW];
      end
      RotMul: begin
        start_high_q  <= start_high_q + StartHalfW'(start_carry_q);
        start_carry_q <= 1'b0;
      end
      default: ;
    endcase
  end

  assign start_pos = {start_high_q, start_low_q};

  // rot = CARRIER * (step - 2^30) >>> 28, modulo 2^32
  always_ff @(posedge clk) begin
    if ((state == RotWait) && mul_done) begin
      rot_inc <= mul_product[PhaseW+RotShift-1:RotShift];
    end
  end

  always_comb begin
    record.cls = pair_class;
    record.seq = seq;
    record.first_time = time1;
    record.step = step;
    record.doppler = doppler;
    record.start = start_pos;
    record.rot_inc = rot_inc;
    record.length = pair_format.length;
    record.metric1 = pair_entry.metric;
    record.metric2 = new_entry.metric;
    record.energy = pair_entry.energy;
  end

endmodule
