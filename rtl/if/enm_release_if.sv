// feedback to soft-buffer manager: outcome of the decode in progress
interface enm_release_if;
  import enm_pkg::*;

  logic valid;
  logic ready;
  logic pass;
  logic [RankW-1:0] rank;

  modport feedback(output valid, output pass, output rank, input ready);

  modport manager(input valid, input pass, input rank, output ready);

  modport monitor(input valid, input ready, input pass, input rank);

endinterface
