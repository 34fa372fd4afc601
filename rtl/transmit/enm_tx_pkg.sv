package enm_tx_pkg;
  import enm_pkg::*;

  // interleave banks
  localparam int unsigned IlvDepth = 2048;
  localparam int unsigned IlvIdxW = $clog2(IlvDepth);
  localparam int unsigned NumIlvBanks = 2;

  // payload ram addressing
  localparam int unsigned WordIdxW = $clog2(PayloadWords);
  localparam int unsigned PayAddrW = SlotW + WordIdxW;

  typedef struct packed {
    logic [LinkW-1:0] link;
    logic [ProcW-1:0] proc_id;
    logic [SeqW-1:0]  seq;
  } slot_meta_t;

  typedef struct packed {
    slot_meta_t meta;
    logic [SlotW-1:0] slot;
    logic [IncW-1:0] inc;
  } tx_job_t;

endpackage
