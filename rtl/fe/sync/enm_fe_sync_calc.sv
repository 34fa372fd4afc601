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

  localparam int unsigned RatioShift = 16;
  localparam int unsigned StepShift = 14;
  localparam int unsigned ScaleShift = 46;
  localparam int unsigned TermShift = 14;
  localparam int unsigned RotShift = 28;
  localparam int unsigned TermW = PosW - TermShift;
  localparam int unsigned StepOffW = StepW + 1;
  localparam int unsigned DeltaW = DividerNumW - StepShift;
  localparam logic [StepW-1:0] StepOne = 32'h4000_0000;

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
  logic [DividerDenW-1:0] div_denom_q;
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
  logic scan_take;

  // refinement
  logic [CorrW-1:0] half_corr;
  logic [HalfCoefW-1:0] half_coef;
  logic half_last;
  logic half_rail_last;
  logic mag_last;
  logic vertex_divide;
  logic [DividerNumW-1:0] vertex_numer;
  logic [DividerDenW-1:0] vertex_denom;
  logic [FractionW-1:0] fraction;

  // refined times and their difference
  logic [PosW-1:0] time1;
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
              default: state <= TimeLess;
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
            state <= NormMeasure;
          end
        end
        NormMeasure: state <= NormShift;
        NormShift: state <= HalfMul;
        HalfMul: state <= HalfWait;
        HalfWait: begin
          if (mul_done) begin
            state <= half_last ? HalfAdd : HalfMul;
          end
        end
        HalfAdd: state <= HalfCarry;
        HalfCarry: state <= HalfTake;
        HalfTake: state <= half_rail_last ? MagStart : HalfMul;
        MagStart: state <= MagWait;
        MagWait: begin
          if (cordic_done) begin
            state <= mag_last ? VertexCentre : MagStart;
          end
        end
        VertexCentre: state <= VertexSelect;
        VertexSelect: state <= VertexDiff;
        VertexDiff: state <= VertexDenom;
        VertexDenom: state <= VertexCurve;
        VertexCurve: state <= VertexDiv;
        VertexDiv: state <= vertex_divide ? VertexWait : VertexOffset;
        VertexWait: begin
          if (div_done) begin
            state <= VertexOffset;
          end
        end
        VertexOffset: state <= FracAbs;
        FracAbs: state <= FracTable;
        FracTable: state <= FracSum;
        FracSum: state <= CalcIdle;
        TimeLess: state <= TimeJoin;
        TimeJoin: state <= DeltaSub;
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
          (state == FracSum) || ((state == RotWait) && mul_done);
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
      HalfMul: begin
        mul_start = 1'b1;
        mul_a = MulAW'(signed'(half_corr));
        mul_a_signed = 1'b1;
        mul_a_chunks = 2'd2;
        mul_b = MulBW'(signed'(half_coef));
        mul_b_signed = 1'b1;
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
      class_used[class_index] <= (span_spacing != '0) && (formats[class_index].length != '0);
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

  // Reference arrival: the earliest candidate with M * 2^16 >= ratio * M_max. The metric of
  // the candidate tried next is registered a cycle ahead, so the compare starts from a register.
  logic [CandCountW-1:0] scan_next;
  logic [MetricW-1:0] scan_metric;

  function automatic cand_t candidate(input cand_t [NumCands-1:0] store,
                                      input logic [CandCountW-1:0] count,
                                      input logic [CandCountW-1:0] index);
    return (index == count) ? store[StrongSlot] : store[index[CandIndexW-2:0]];
  endfunction

  assign scan_strong = scan_index == cand_count;
  assign scan_take   = scan_strong || ({scan_metric, RatioShift'(0)} >= ratio_product);
  assign scan_next   = (state == RefScan) ? scan_index + 1'b1 : '0;

  always_ff @(posedge clk) begin
    scan_metric <= candidate(cands, cand_count, scan_next).metric;
  end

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

  // the entry: count, M_max and E_w at the take, the fraction from the refinement
  logic [  TimeW-1:0] entry_count;
  logic [MetricW-1:0] entry_metric;
  logic [EnergyW-1:0] entry_energy;

  always_ff @(posedge clk) begin
    if ((state == RefScan) && scan_take) begin
      entry_count  <= candidate(cands, cand_count, scan_index).count;
      entry_energy <= candidate(cands, cand_count, scan_index).energy;
      entry_metric <= cands[StrongSlot].metric;
    end
  end

  always_comb begin
    new_entry.count = entry_count;
    new_entry.fraction = fraction;
    new_entry.metric = entry_metric;
    new_entry.energy = entry_energy;
  end

  enm_fe_sync_refine u_refine (
      .clk(clk),
      .state(state),
      .cand_corr_i(candidate(cands, cand_count, scan_index).corr_i),
      .cand_corr_q(candidate(cands, cand_count, scan_index).corr_q),
      .half_corr(half_corr),
      .half_coef(half_coef),
      .mul_done(mul_done),
      .half_product(mul_product[HalfSumW-1:0]),
      .half_last(half_last),
      .half_rail_last(half_rail_last),
      .mag_x(cordic_x),
      .mag_y(cordic_y),
      .cordic_done(cordic_done),
      .cordic_mag(cordic_mag),
      .mag_last(mag_last),
      .vertex_divide(vertex_divide),
      .vertex_numer(vertex_numer),
      .vertex_denom(vertex_denom),
      .div_done(div_done),
      .div_quotient(div_quotient),
      .fraction(fraction)
  );

  // the sequencer knows when each unit is running, and y ends near zero
  assign cordic_start = state == MagStart;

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

  // T = count * 2^16 + f, which is the count less one ahead of the low bits of a negative f.
  // The counts and their halves less one are registered a cycle ahead. The difference of the
  // two times is formed in halves, the low one with the times and the high one a cycle later
  // with the registered borrow.
  localparam int unsigned CountHalfW = TimeW / 2;
  localparam int unsigned DeltaHalfW = DeltaW / 2;

  entry_t [1:0] time_entry;
  logic [1:0][TimeW-1:0] time_count_q;
  logic [1:0][CountHalfW:0] time_low_less_q;
  logic [1:0][CountHalfW-1:0] time_high_less_q;
  logic [1:0] time_negative_q;
  logic [1:0][FracW-1:0] time_frac_q;
  logic [1:0][PosW-1:0] joined;
  logic [DeltaW-DeltaHalfW-1:0] time2_high_q;
  logic [DeltaHalfW:0] delta_low_q;

  assign time_entry = {new_entry, pair_entry};

  for (genvar k = 0; k < 2; k++) begin : g_time
    logic [TimeW-1:0] count_less;

    always_ff @(posedge clk) begin
      if (state == TimeLess) begin
        time_count_q[k] <= time_entry[k].count;
        time_low_less_q[k] <= {1'b0, time_entry[k].count[CountHalfW-1:0]} - 1'b1;
        time_high_less_q[k] <= time_entry[k].count[TimeW-1:CountHalfW] - 1'b1;
        time_negative_q[k] <= time_entry[k].fraction[FractionW-1];
        time_frac_q[k] <= time_entry[k].fraction[FracW-1:0];
      end
    end

    assign count_less = {
      time_low_less_q[k][CountHalfW] ? time_high_less_q[k] : time_count_q[k][TimeW-1:CountHalfW],
      time_low_less_q[k][CountHalfW-1:0]
    };

    assign joined[k] = {time_negative_q[k] ? count_less : time_count_q[k], time_frac_q[k]};
  end

  always_ff @(posedge clk) begin
    if (state == TimeJoin) begin
      time1 <= joined[0];
      time2_high_q <= joined[1][DeltaW-1:DeltaHalfW];
      delta_low_q <= {1'b0, joined[1][DeltaHalfW-1:0]} - {1'b0, joined[0][DeltaHalfW-1:0]};
    end
  end

  // Divisions. The divisor is registered in the state before each start, because the divider
  // adds it to its double in the start cycle.
  always_ff @(posedge clk) begin
    unique case (state)
      VertexCurve: div_denom_q <= vertex_denom;
      DeltaSub: div_denom_q <= DividerDenW'(pair_format.spacing);
      StepWait: div_denom_q <= delta[DividerDenW-1:0];
      default: ;
    endcase
  end

  assign div_denom = div_denom_q;

  always_comb begin
    div_start = 1'b0;
    div_numer = '0;
    unique case (state)
      VertexDiv: begin
        div_start = vertex_divide;
        div_numer = vertex_numer;
      end
      StepDiv: begin
        div_start = 1'b1;
        div_numer = {delta, StepShift'(0)};
      end
      ScaleDiv: begin
        div_start = 1'b1;
        div_numer = DividerNumW'({pair_format.spacing, ScaleShift'(0)});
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
      delta[DeltaW-1:DeltaHalfW] <= time2_high_q - time1[DeltaW-1:DeltaHalfW] -
          DeltaHalfW'(delta_low_q[DeltaHalfW]);
      delta[DeltaHalfW-1:0] <= delta_low_q[DeltaHalfW-1:0];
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
  // 24 bits. The base and the first addend are loaded with the product for K * a, and each
  // step adds two registers and the registered carry. RotMul adds zero to take the last carry,
  // long before the record leaves.
  localparam int unsigned StartHalfW = PosW / 2;

  logic [PosW-1:0] start_addend_q;
  logic [StartHalfW:0] start_low_sum;
  logic [StartHalfW-1:0] start_low_q;
  logic [StartHalfW-1:0] start_high_q;
  logic start_carry_q;

  assign start_low_sum = {1'b0, start_low_q} + {1'b0, start_addend_q[StartHalfW-1:0]};

  always_ff @(posedge clk) begin
    unique case (state)
      DopplerWait: begin
        if (mul_done) begin
          start_low_q <= time1[StartHalfW-1:0];
          start_high_q <= time1[PosW-1:StartHalfW];
          start_addend_q <= PosW'(offset_term);
          start_carry_q <= 1'b0;
        end
      end
      StartSum, StartAdd, RotMul: begin
        start_low_q <= start_low_sum[StartHalfW-1:0];
        start_high_q <= start_high_q + start_addend_q[PosW-1:StartHalfW] +
            StartHalfW'(start_carry_q);
        start_carry_q <= start_low_sum[StartHalfW];
        start_addend_q <= (state == StartSum) ? PosW'(signed'(doppler_term)) : '0;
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
