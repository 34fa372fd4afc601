package enm_fe_pkg;

  // sample streams
  localparam int unsigned AdcW = 16;
  localparam int unsigned IqW = 16;
  localparam int unsigned SampleW = 2 * IqW;
  localparam int unsigned TimeW = 32;
  localparam int unsigned FracW = 16;
  localparam int unsigned PosW = TimeW + FracW;
  localparam int unsigned PhaseW = 32;
  localparam int unsigned DecimFactor = 4;
  localparam int unsigned AdcFifoDepth = 4;

  // shared cordic: 16 iterations, angles of a full turn in 2^32
  localparam int unsigned CordicIters = 16;
  localparam int unsigned CordicLatency = CordicIters + 1;

  // sample ring
  localparam int unsigned RingSamples = 8192;
  localparam int unsigned RingWords = RingSamples / 2;
  localparam int unsigned RingWordW = 2 * SampleW;
  localparam int unsigned RingAddrW = 12;
  localparam int unsigned FillW = 14;
  localparam int unsigned RingRdLatency = 3;
  localparam int unsigned RingSlots = 4;
  localparam int unsigned RingSafe = 8160;

  // correlator
  localparam int unsigned RepW = 8;
  localparam int unsigned RepWordW = 2 * RepW;
  localparam int unsigned RepDepth = 1024;
  localparam int unsigned RepAddrW = 10;
  localparam int unsigned RepLenW = 11;
  localparam int unsigned RepLenMin = 64;
  localparam int unsigned RepLenMax = 1024;
  localparam int unsigned CorrW = 18;
  localparam int unsigned CorrShift = 16;
  localparam int unsigned MetricW = 36;
  localparam int unsigned EnergyW = 42;
  localparam int unsigned RepEnergyW = 26;
  localparam int unsigned ThreshW = 16;
  localparam int unsigned MagW = CorrW + 2;

  // sync
  localparam int unsigned NumClasses = 8;
  localparam int unsigned ClassW = 3;
  localparam int unsigned HistDepth = 8;
  localparam int unsigned HistCountW = 4;
  localparam int unsigned FirstArrivals = 8;
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned SpacingW = 13;
  localparam int unsigned SpacingMin = 64;
  localparam int unsigned SpacingMax = 6144;
  localparam int unsigned OffsetW = 16;
  localparam int unsigned LengthW = 16;
  localparam int unsigned TolW = 16;
  localparam int unsigned TolShift = 20;
  localparam int unsigned TolGuard = 2;
  localparam int unsigned SpanW = 16;
  localparam int unsigned SpanMin = 8;
  localparam int unsigned RatioW = 16;
  localparam int unsigned KW = 16;
  localparam int unsigned SeqW = 16;
  localparam int unsigned StepW = 32;
  localparam int unsigned StepFrac = 30;
  localparam int unsigned DividerNumW = 60;
  localparam int unsigned DividerDenW = 32;
  localparam int unsigned DividerLatency = DividerNumW + 1;

  // output stream
  localparam int unsigned HeaderBeats = 8;
  localparam logic [7:0] HeaderMarker = 8'hF5;
  localparam int unsigned UserStart = 0;
  localparam int unsigned UserAbort = 1;
  localparam int unsigned BbUserW = 2;

  // counters and interrupt causes
  localparam int unsigned CounterW = 16;
  localparam int unsigned NumCounters = 5;
  localparam int unsigned NumIrqs = 5;
  localparam int unsigned EvSync = 0;
  localparam int unsigned EvUnpaired = 1;
  localparam int unsigned EvBusy = 2;
  localparam int unsigned EvCut = 3;
  localparam int unsigned EvOverrun = 4;

  // register map
  localparam int unsigned ApbAddrW = 12;
  localparam logic [ApbAddrW-1:0] RegVersion = 12'h000;
  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h004;
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h008;
  localparam logic [ApbAddrW-1:0] RegCarrier = 12'h00C;
  localparam logic [ApbAddrW-1:0] RegThreshold = 12'h010;
  localparam logic [ApbAddrW-1:0] RegDopplerTol = 12'h014;
  localparam logic [ApbAddrW-1:0] RegReplicaLen = 12'h018;
  localparam logic [ApbAddrW-1:0] RegReplicaAddr = 12'h01C;
  localparam logic [ApbAddrW-1:0] RegReplicaData = 12'h020;
  localparam logic [ApbAddrW-1:0] RegReplicaCount = 12'h024;
  localparam logic [ApbAddrW-1:0] RegReplicaK = 12'h028;
  localparam logic [ApbAddrW-1:0] RegClusterSpan = 12'h02C;
  localparam logic [ApbAddrW-1:0] RegRefRatio = 12'h030;
  localparam logic [ApbAddrW-1:0] RegSampleCount = 12'h034;
  localparam logic [ApbAddrW-1:0] RegFill = 12'h038;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h03C;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h040;
  localparam logic [ApbAddrW-1:0] RegCounterClear = 12'h044;
  localparam logic [ApbAddrW-1:0] RegCounterBase = 12'h048;
  localparam logic [ApbAddrW-1:0] RegFormatBase = 12'h080;
  localparam int unsigned FormatStride = 16;

  localparam logic [31:0] VersionValue = 32'h0001_0001;

  // reset values
  localparam logic [PhaseW-1:0] CarrierReset = 32'h4000_0000;
  localparam logic [ThreshW-1:0] ThresholdReset = 16'd1100;
  localparam logic [TolW-1:0] DopplerTolReset = 16'd4211;
  localparam logic [RepLenW-1:0] ReplicaLenReset = 11'd64;
  localparam logic [KW-1:0] ReplicaKReset = 16'd1024;
  localparam logic [SpanW-1:0] ClusterSpanReset = 16'd480;
  localparam logic [RatioW-1:0] RefRatioReset = 16'd26090;
  localparam logic [SpacingW-1:0] Class0SpacingReset = 13'd4096;
  localparam logic [OffsetW-1:0] Class0OffsetReset = 16'd64;
  localparam logic [LengthW-1:0] Class0LengthReset = 16'd2944;

  // one format class
  typedef struct packed {
    logic [SpacingW-1:0] spacing;
    logic [OffsetW-1:0]  offset;
    logic [LengthW-1:0]  length;
  } format_t;

  // sync record, from a pairing to the output header
  typedef struct packed {
    logic [ClassW-1:0]  cls;
    logic [SeqW-1:0]    seq;
    logic [PosW-1:0]    first_time;
    logic [StepW-1:0]   step;
    logic [StepW-1:0]   doppler;
    logic [PosW-1:0]    start;
    logic [PhaseW-1:0]  rot_inc;
    logic [LengthW-1:0] length;
    logic [MetricW-1:0] metric1;
    logic [MetricW-1:0] metric2;
    logic [EnergyW-1:0] energy;
  } record_t;

endpackage
