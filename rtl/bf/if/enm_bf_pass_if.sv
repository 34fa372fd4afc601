// pass sequencing: a written frame waiting, its take at pass start, and the pass's span
interface enm_bf_pass_if;
  import enm_bf_pkg::*;

  // receiver: a frame is written into the line and not yet taken
  logic ready;

  // engine: take in cycle P, running in P to P + 511, mask captured at P
  logic take;
  logic running;
  logic [Beams-1:0] beam_mask;

  modport in(output ready, input take, input running);

  modport engine(input ready, output take, output running, output beam_mask);

  modport out(input take, input beam_mask);

  modport meter(input take);

  modport steer(input running);

  modport monitor(input ready, input take, input running, input beam_mask);

endinterface
