package enm_bf_pkg;

  // array and beams
  localparam int unsigned Channels = 16;
  localparam int unsigned ChannelW = 4;
  localparam int unsigned Beams = 8;
  localparam int unsigned BeamW = 3;
  localparam int unsigned Pairs = Beams * Channels;
  localparam int unsigned PairW = 7;
  localparam int unsigned Taps = 16;
  localparam int unsigned TapIndexW = 4;
  localparam int unsigned Lanes = 4;
  localparam int unsigned LaneW = 2;
  localparam int unsigned TapGroups = Taps / Lanes;
  localparam int unsigned TapGroupW = 2;
  localparam int unsigned BulkDelay = 7;

  // samples
  localparam int unsigned SampleW = 16;

  // steering set: delay in 1/256 sample, weight Q1.15
  localparam int unsigned DelayW = 16;
  localparam int unsigned DelayFracW = 8;
  localparam int unsigned IntDelayW = 8;
  localparam int unsigned DelayMax = 49152;
  localparam int unsigned WeightW = 16;
  localparam int unsigned EntryW = DelayW + WeightW;
  localparam logic [WeightW-1:0] WeightReset = 16'h0800;
  localparam logic [DelayW-1:0] DelayReset = 16'h0000;

  // taps: Q1.15, four to a bank word, tap 4g+k in bits 16k+15:16k of word 64b+4c+g
  localparam int unsigned TapW = 16;
  localparam int unsigned TapWordW = Lanes * TapW;
  localparam int unsigned TapBankWords = Pairs * TapGroups;
  localparam int unsigned TapAddrW = 9;
  localparam int unsigned TapRdLatency = 2;

  // delay line: sample s of channel c in bank s mod 4, word 64c + (s / 4) mod 64
  localparam int unsigned LineBanks = Lanes;
  localparam int unsigned LineDepth = 256;
  localparam int unsigned LineBankWords = Channels * LineDepth / LineBanks;
  localparam int unsigned LineAddrW = 10;
  localparam int unsigned FrameIndexW = 8;
  localparam int unsigned FillW = 9;
  localparam int unsigned FillMax = 256;
  localparam int unsigned LineRdLatency = 3;

  // frame buffers
  localparam int unsigned FrameBuffers = 2;

  // engine: one pass of 512 issue cycles, read (b, c, g) in cycle 64b + 4c + g
  localparam int unsigned PassCycles = Beams * Channels * TapGroups;
  localparam int unsigned PassCountW = 10;
  localparam int unsigned ProductW = 2 * SampleW;
  localparam int unsigned AccW = 40;
  localparam int unsigned OutShift = 15;

  // cycle offsets from a pass start P, fixed by the specification
  localparam int unsigned FifoWriteOffset = 74;
  localparam int unsigned BeamSpacing = Channels * TapGroups;
  localparam int unsigned PassBusyLast = (Beams - 1) * BeamSpacing + FifoWriteOffset;
  localparam int unsigned MeterLatchOffset = 526;

  // steering generation: COMMIT access phase c, generation done in c + GenCycles
  localparam int unsigned GenCycles = 14400;
  localparam int unsigned GenCountW = 14;

  // output fifo
  localparam int unsigned OutGroups = 4;
  localparam int unsigned OutGroupW = 2;
  localparam int unsigned OutDepth = OutGroups * Beams;
  localparam int unsigned OutAddrW = 5;

  // meter: mean square over 2^k passes
  localparam int unsigned MeterKW = 5;
  localparam int unsigned MeterKMin = 4;
  localparam int unsigned MeterKMax = 16;
  localparam logic [MeterKW-1:0] MeterKReset = 5'd10;
  localparam int unsigned SquareW = 2 * SampleW - 1;
  localparam int unsigned MeterSumW = SquareW + MeterKMax;
  localparam int unsigned MeterResultW = SquareW;
  localparam int unsigned MeterSeqW = 16;

  // counters and interrupt causes
  localparam int unsigned CounterW = 16;
  localparam int unsigned NumCounters = 4;
  localparam int unsigned NumIrqs = 6;
  localparam int unsigned EvOverrun = 0;
  localparam int unsigned EvFrameErr = 1;
  localparam int unsigned EvDrop = 2;
  localparam int unsigned EvClip = 3;
  localparam int unsigned EvCommitDone = 4;
  localparam int unsigned EvMeterReady = 5;

  // status bits
  localparam int unsigned StatusCommitPending = 0;
  localparam int unsigned StatusBankValid = 1;
  localparam int unsigned StatusDraining = 2;

  // register map
  localparam int unsigned ApbAddrW = 12;
  localparam logic [ApbAddrW-1:0] RegVersion = 12'h000;
  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h004;
  localparam logic [ApbAddrW-1:0] RegCommit = 12'h008;
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h00C;
  localparam logic [ApbAddrW-1:0] RegBeamMask = 12'h010;
  localparam logic [ApbAddrW-1:0] RegChanMask = 12'h014;
  localparam logic [ApbAddrW-1:0] RegMeterWindow = 12'h018;
  localparam logic [ApbAddrW-1:0] RegMeterSeq = 12'h01C;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h020;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h024;
  localparam logic [ApbAddrW-1:0] RegCounterClear = 12'h028;
  localparam logic [ApbAddrW-1:0] RegCounterBase = 12'h030;
  localparam logic [ApbAddrW-1:0] RegMeterChanBase = 12'h100;
  localparam logic [ApbAddrW-1:0] RegMeterBeamBase = 12'h140;
  localparam logic [ApbAddrW-1:0] RegSteerBase = 12'h400;

  localparam logic [31:0] VersionValue = 32'h0000_0100;

  // one shadow table entry
  typedef struct packed {
    logic [WeightW-1:0] weight;
    logic [DelayW-1:0]  delay;
  } entry_t;

endpackage
