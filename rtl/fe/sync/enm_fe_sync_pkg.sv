package enm_fe_sync_pkg;
  import enm_fe_pkg::*;

  // candidate store: the first arrivals, then the strongest
  localparam int unsigned NumCands = FirstArrivals + 1;
  localparam int unsigned StrongSlot = FirstArrivals;
  localparam int unsigned CandCountW = $clog2(FirstArrivals + 1);
  localparam int unsigned CandIndexW = $clog2(NumCands);

  // samples t - 1, t, t + 1 around an arrival
  localparam int unsigned Neighbours = 3;

  // refinement: five magnitudes a half sample apart, fraction in 2^-16 samples with its sign
  localparam int unsigned GridPoints = 5;
  localparam int unsigned HalfCoefW = 16;
  localparam int unsigned HalfSumW = 36;
  localparam int unsigned FractionW = FracW + 1;

  // class bounds and ageing span, D + tau below 2^14 for any 13-bit D
  localparam int unsigned BoundW = SpacingW + 1;

  // serial multiplier: 16-bit chunks, three of a, two of b, product modulo 2^60
  localparam int unsigned ChunkW = 16;
  localparam int unsigned MulAW = 3 * ChunkW;
  localparam int unsigned MulBW = 2 * ChunkW;
  localparam int unsigned MulProdW = 60;

  typedef struct packed {
    logic [TimeW-1:0] count;
    logic [MetricW-1:0] metric;
    logic [EnergyW-1:0] energy;
    logic [Neighbours-1:0][CorrW-1:0] corr_i;
    logic [Neighbours-1:0][CorrW-1:0] corr_q;
  } cand_t;

  typedef struct packed {
    logic [TimeW-1:0] count;
    logic [FractionW-1:0] fraction;
    logic [MetricW-1:0] metric;
    logic [EnergyW-1:0] energy;
  } entry_t;

  typedef enum logic [1:0] {
    OpSpan   = 2'd0,
    OpEntry  = 2'd1,
    OpRecord = 2'd2
  } calc_op_e;

  // calculator sequence, also read by the refinement datapath
  typedef enum logic [5:0] {
    CalcIdle     = 6'd0,
    SpanMul      = 6'd1,
    SpanWait     = 6'd2,
    SpanBound    = 6'd3,
    SpanMax      = 6'd4,
    RatioMul     = 6'd5,
    RatioWait    = 6'd6,
    RefScan      = 6'd7,
    NormMeasure  = 6'd8,
    NormShift    = 6'd9,
    HalfMul      = 6'd10,
    HalfWait     = 6'd11,
    HalfAdd      = 6'd12,
    HalfCarry    = 6'd13,
    HalfTake     = 6'd14,
    MagStart     = 6'd15,
    MagWait      = 6'd16,
    VertexCentre = 6'd17,
    VertexSelect = 6'd18,
    VertexDiff   = 6'd19,
    VertexDenom  = 6'd20,
    VertexCurve  = 6'd21,
    VertexDiv    = 6'd22,
    VertexWait   = 6'd23,
    VertexOffset = 6'd24,
    FracAbs      = 6'd25,
    FracTable    = 6'd26,
    FracSum      = 6'd27,
    TimeLess     = 6'd28,
    TimeJoin     = 6'd29,
    DeltaSub     = 6'd30,
    StepDiv      = 6'd31,
    StepWait     = 6'd32,
    ScaleDiv     = 6'd33,
    ScaleWait    = 6'd34,
    OffsetMul    = 6'd35,
    OffsetWait   = 6'd36,
    DopplerMul   = 6'd37,
    DopplerWait  = 6'd38,
    StartSum     = 6'd39,
    StartAdd     = 6'd40,
    RotMul       = 6'd41,
    RotWait      = 6'd42
  } calc_state_e;

endpackage
