package enm_pkg;

  // system sizes
  localparam int unsigned NumLinks = 8;
  localparam int unsigned LinkW = 3;
  localparam int unsigned ProcsPerLink = 32;
  localparam int unsigned ProcW = 5;
  localparam int unsigned NumProcs = NumLinks * ProcsPerLink;
  localparam int unsigned PidW = LinkW + ProcW;
  localparam int unsigned SeqW = 3;
  localparam int unsigned NumIncs = 5;
  localparam int unsigned IncW = 3;
  localparam int unsigned MaskW = NumIncs;
  localparam int unsigned CountW = 4;
  localparam int unsigned RankW = 2;
  localparam int unsigned ListSize = 4;

  // frame and code
  localparam int unsigned PayloadBits = 1024;
  localparam int unsigned CrcBits = 24;
  localparam int unsigned TailBits = 6;
  localparam int unsigned InfoBits = PayloadBits + CrcBits;
  localparam int unsigned NumSteps = InfoBits + TailBits;
  localparam int unsigned StepW = 11;
  localparam int unsigned MotherRate = 3;
  localparam int unsigned NumPositions = NumSteps * MotherRate;
  localparam int unsigned PosW = 12;
  localparam int unsigned ConstraintLen = 7;
  localparam int unsigned NumStates = 64;
  localparam int unsigned StateW = 6;
  localparam logic [6:0] Gen0 = 7'o133;
  localparam logic [6:0] Gen1 = 7'o171;
  localparam logic [6:0] Gen2 = 7'o165;
  localparam int unsigned PeriodSteps = 8;
  localparam int unsigned PeriodPositions = PeriodSteps * MotherRate;
  localparam int unsigned PatternW = 5;
  localparam int unsigned LenW = 12;

  // crc-24, msb first, preset all ones, no final inversion
  localparam logic [23:0] CrcPoly = 24'h864CFB;
  localparam logic [23:0] CrcInit = 24'hFFFFFF;

  // payload words
  localparam int unsigned WordW = 32;
  localparam int unsigned PayloadWords = PayloadBits / WordW;
  localparam int unsigned CandWords = 33;
  localparam int unsigned CandWordIdxW = 6;

  // llr formats
  localparam int unsigned InLlrW = 8;
  localparam int unsigned LlrW = 6;
  localparam int signed LlrMax = 31;
  localparam int unsigned ScaleW = 8;
  localparam int unsigned ScaleShift = 8;

  // soft-buffer pool
  localparam int unsigned NumBufs = 32;
  localparam int unsigned BufW = 5;
  localparam int unsigned LlrsPerWord = 10;
  localparam int unsigned SoftWordW = 64;
  localparam int unsigned WordsPerBuf = 320;
  localparam int unsigned WordsUsed = 317;
  localparam int unsigned SoftWords = NumBufs * WordsPerBuf;
  localparam int unsigned SoftAddrW = 14;
  localparam int unsigned BufWordW = 9;

  // staging
  localparam int unsigned StageDepth = 2048;
  localparam int unsigned StageAddrW = 11;
  localparam int unsigned NumStageBanks = 2;

  // viterbi core
  localparam int unsigned NumAcs = 16;
  localparam int unsigned CyclesPerStep = NumStates / NumAcs;
  localparam int unsigned PmW = 12;
  localparam logic [PmW-1:0] PmInitOther = 12'd1024;
  localparam int unsigned BmW = 7;
  localparam int unsigned BmMax = 3 * LlrMax;
  localparam int unsigned PmSpreadBound = (ConstraintLen - 1) * BmMax;
  localparam int unsigned DiffW = 6;
  localparam int unsigned DiffMax = 63;
  localparam int unsigned CumW = 8;
  localparam int unsigned WindowSteps = 32;
  localparam int unsigned NumWindows = 33;
  localparam int unsigned WindowW = 6;

  // ram wrappers register the read data once after the array
  localparam int unsigned RamRdLatency = 2;

  // timebase and configuration
  localparam int unsigned LifetimeW = 16;
  localparam int unsigned TickDivW = 24;
  localparam int unsigned ShareW = 6;
  localparam int unsigned CounterW = 16;

  // transmit
  localparam int unsigned NumSlots = 32;
  localparam int unsigned SlotW = 5;

  // axi4-stream tuser bits
  localparam int unsigned TuserStart = 0;
  localparam int unsigned TuserErase = 1;

  // burst header on s_llr
  typedef enum logic {
    FmtBpsk = 1'b0,
    FmtQpsk = 1'b1
  } sym_fmt_e;

  typedef struct packed {
    logic [7:0] reserved_hi;
    logic [ScaleW-1:0] scale;
    logic reserved_lo;
    sym_fmt_e fmt;
    logic [IncW-1:0] inc;
    logic [SeqW-1:0] seq;
    logic [ProcW-1:0] proc_id;
    logic [LinkW-1:0] link;
  } burst_hdr_t;

  // transmit commands on s_pay
  typedef enum logic [1:0] {
    CmdNone = 2'd0,
    CmdLoad = 2'd1,
    CmdSend = 2'd2,
    CmdRelease = 2'd3
  } tx_cmd_e;

  typedef struct packed {
    logic [10:0] reserved;
    logic [IncW-1:0] inc;
    logic [SeqW-1:0] seq;
    logic [ProcW-1:0] proc_id;
    logic [LinkW-1:0] link;
    logic [SlotW-1:0] slot;
    tx_cmd_e cmd;
  } tx_cmd_hdr_t;

  // modulator packet header on m_mod
  typedef struct packed {
    logic [LenW-1:0] length;
    logic [0:0] reserved;
    logic [SlotW-1:0] slot;
    logic [IncW-1:0] inc;
    logic [SeqW-1:0] seq;
    logic [ProcW-1:0] proc_id;
    logic [LinkW-1:0] link;
  } mod_hdr_t;

  // decision packet on m_pay
  typedef enum logic [3:0] {
    DecNone = 4'd0,
    DecAck = 4'd1,
    DecDup = 4'd2,
    DecNack = 4'd3,
    DecFail = 4'd4,
    DecBusy = 4'd5,
    DecTimeout = 4'd6
  } dec_type_e;

  typedef struct packed {
    logic [3:0] reserved;
    logic expired;
    logic abandoned;
    logic erased;
    logic late;
    logic [CountW-1:0] count;
    logic [RankW-1:0] rank;
    logic [IncW-1:0] next_inc;
    logic [SeqW-1:0] seq;
    logic [ProcW-1:0] proc_id;
    logic [LinkW-1:0] link;
    dec_type_e dtype;
  } dec_hdr_t;

  // process table entry
  typedef enum logic [1:0] {
    ProcIdle = 2'd0,
    ProcCounting = 2'd1,
    ProcActive = 2'd2
  } proc_state_e;

  typedef struct packed {
    proc_state_e state;
    logic [SeqW-1:0] seq;
    logic dlv_valid;
    logic [SeqW-1:0] dlv_seq;
    logic [BufW-1:0] buf_id;
    logic [CountW-1:0] count;
    logic [MaskW-1:0] mask;
    logic [IncW-1:0] last_named;
  } proc_entry_t;

  localparam int unsigned ProcEntryW = $bits(proc_entry_t);

  // apb register map
  localparam int unsigned ApbAddrW = 12;
  localparam logic [ApbAddrW-1:0] RegVersion = 12'h000;
  localparam logic [ApbAddrW-1:0] RegMaxTx = 12'h008;
  localparam logic [ApbAddrW-1:0] RegLifetime = 12'h00C;
  localparam logic [ApbAddrW-1:0] RegTickDiv = 12'h010;
  localparam logic [ApbAddrW-1:0] RegShare = 12'h014;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h018;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h01C;
  localparam logic [ApbAddrW-1:0] RegPool = 12'h020;
  localparam logic [ApbAddrW-1:0] RegMalformed = 12'h024;
  localparam logic [ApbAddrW-1:0] RegTxError = 12'h028;
  localparam logic [ApbAddrW-1:0] RegNoticeLost = 12'h02C;
  localparam logic [ApbAddrW-1:0] RegCounterClear = 12'h030;
  localparam logic [ApbAddrW-1:0] RegFlush = 12'h034;
  localparam logic [ApbAddrW-1:0] RegCounterBase = 12'h100;
  localparam int unsigned LinkCounterStride = 'h40;

  localparam logic [31:0] VersionValue = 32'h0001_0001;
  localparam logic [CountW-1:0] MaxTxReset = 4'd5;
  localparam logic [LifetimeW-1:0] LifetimeReset = 16'd30000;
  localparam logic [TickDivW-1:0] TickDivReset = 24'd96000;
  localparam logic [ShareW-1:0] ShareReset = 6'd2;

  // per-link counters, index within a link's block
  typedef enum logic [3:0] {
    CntDelivered = 4'd0,
    CntFailed = 4'd1,
    CntTimeout = 4'd2,
    CntNack = 4'd3,
    CntLate = 4'd4,
    CntDup = 4'd5,
    CntBusy = 4'd6,
    CntErased = 4'd7,
    CntAbandoned = 4'd8,
    CntRank1 = 4'd9,
    CntRank2 = 4'd10,
    CntRank3 = 4'd11,
    CntRank4 = 4'd12
  } link_counter_e;

  localparam int unsigned NumLinkCounters = 13;
  localparam int unsigned CntIdxW = 4;

  // interrupt causes
  localparam int unsigned IrqMalformed = 0;
  localparam int unsigned IrqTxError = 1;
  localparam int unsigned IrqTimeout = 2;
  localparam int unsigned IrqFail = 3;
  localparam int unsigned IrqBusy = 4;
  localparam int unsigned IrqLate = 5;
  localparam int unsigned IrqNoticeLost = 6;
  localparam int unsigned IrqDelivered = 7;
  localparam int unsigned NumIrqs = 8;

endpackage
