// baseband samples from the ddc to the ring
interface enm_fe_bb_if;
  import enm_fe_pkg::*;

  logic valid;
  logic ready;
  logic [SampleW-1:0] sample;
  logic [TimeW-1:0] count;

  modport source(output valid, output sample, output count, input ready);

  modport sink(input valid, input sample, input count, output ready);

  modport monitor(input valid, input ready, input sample, input count);

endinterface
