// beam samples of a pass, beam b in cycle P + 64b + FifoWriteOffset
interface enm_bf_beam_if;
  import enm_bf_pkg::*;

  logic valid;
  logic [BeamW-1:0] beam;
  logic [SampleW-1:0] sample;
  logic clip;

  modport source(output valid, output beam, output sample, output clip);

  modport sink(input valid, input beam, input sample, input clip);

  modport monitor(input valid, input beam, input sample, input clip);

endinterface
