// baseband samples from the ddc to the ring
interface enm_fe_bb_if;
  import enm_fe_pkg::*;

  logic valid;
  logic ready;
  logic [SampleW-1:0] sample;
  logic [TimeW-1:0] count;
  // the sample completed in or before the cycle of the last count_load, so its count is of the
  // old numbering and the ring does not count it in the fill
  logic stale;

  modport source(output valid, output sample, output count, output stale, input ready);

  modport sink(input valid, input sample, input count, input stale, output ready);

  modport monitor(input valid, input ready, input sample, input count, input stale);

endinterface
