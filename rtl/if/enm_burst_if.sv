// ingest to soft-buffer manager: burst descriptor, staging read port, bank release
interface enm_burst_if;
  import enm_pkg::*;

  // descriptor, one per admitted burst that is not malformed
  logic desc_valid;
  logic desc_ready;
  logic [LinkW-1:0] desc_link;
  logic [ProcW-1:0] desc_proc;
  logic [SeqW-1:0] desc_seq;
  logic [IncW-1:0] desc_inc;
  logic desc_erased;
  logic desc_bank;

  // staging read, data valid RamRdLatency cycles after rd_en
  logic rd_en;
  logic rd_bank;
  logic [StageAddrW-1:0] rd_index;
  logic signed [LlrW-1:0] rd_data;

  // the bank named by the descriptor may be refilled
  logic bank_free;

  // last-beat admission: the decode path and the output both have room
  logic admit;

  modport ingest(
      output desc_valid,
      output desc_link,
      output desc_proc,
      output desc_seq,
      output desc_inc,
      output desc_erased,
      output desc_bank,
      input desc_ready,
      input rd_en,
      input rd_bank,
      input rd_index,
      output rd_data,
      input bank_free,
      input admit
  );

  modport manager(
      input desc_valid,
      input desc_link,
      input desc_proc,
      input desc_seq,
      input desc_inc,
      input desc_erased,
      input desc_bank,
      output desc_ready,
      output rd_en,
      output rd_bank,
      output rd_index,
      input rd_data,
      output bank_free,
      output admit
  );

  modport monitor(
      input desc_valid,
      input desc_ready,
      input desc_link,
      input desc_proc,
      input desc_seq,
      input desc_inc,
      input desc_erased,
      input desc_bank,
      input rd_en,
      input rd_bank,
      input rd_index,
      input rd_data,
      input bank_free,
      input admit
  );

endinterface
