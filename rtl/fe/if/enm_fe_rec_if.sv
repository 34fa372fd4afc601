// head of the sync record queue to the resampler
interface enm_fe_rec_if;
  import enm_fe_pkg::*;

  logic valid;
  logic ready;
  record_t rec;

  modport source(output valid, output rec, input ready);

  modport sink(input valid, input rec, output ready);

  modport monitor(input valid, input ready, input rec);

endinterface
