// soft-buffer manager to list extension: one decode job at a time
interface enm_job_if;
  import enm_pkg::*;

  logic valid;
  logic ready;
  logic [BufW-1:0] buf_id;
  logic [MaskW-1:0] mask;

  modport manager(output valid, output buf_id, output mask, input ready);

  modport decoder(input valid, input buf_id, input mask, output ready);

  modport monitor(input valid, input ready, input buf_id, input mask);

endinterface
