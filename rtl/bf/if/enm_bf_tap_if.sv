// steering set to the engine: the active tap bank, integer delays and beam mask, and the swap
interface enm_bf_tap_if;
  import enm_bf_pkg::*;

  // bank the engine reads, swapped only between passes
  logic swap;
  logic active_bank;
  logic [Beams-1:0] beam_mask;

  // tap words, TapRdLatency cycles after rd_en
  logic rd_en;
  logic rd_bank;
  logic [TapAddrW-1:0] rd_addr;
  logic [TapWordW-1:0] rd_data;

  // integer delay of a pair in the engine's bank, same cycle
  logic [PairW-1:0] delay_pair;
  logic [IntDelayW-1:0] delay_value;

  modport steer(
      output swap,
      output active_bank,
      output beam_mask,
      input rd_en,
      input rd_bank,
      input rd_addr,
      output rd_data,
      input delay_pair,
      output delay_value
  );

  modport engine(
      input swap,
      input active_bank,
      input beam_mask,
      output rd_en,
      output rd_bank,
      output rd_addr,
      input rd_data,
      output delay_pair,
      input delay_value
  );

  modport monitor(
      input swap,
      input active_bank,
      input beam_mask,
      input rd_en,
      input rd_bank,
      input rd_addr,
      input rd_data,
      input delay_pair,
      input delay_value
  );

endinterface
