// ring state seen by its readers: the newest sample written and the fill since
// reset; the correlator holds back the next write while it is behind
interface enm_fe_ring_stat_if;
  import enm_fe_pkg::*;

  logic written;
  logic [TimeW-1:0] newest;
  logic [FillW-1:0] fill;
  logic corr_ready;

  modport ring(output written, output newest, output fill, input corr_ready);

  modport corr(input written, input newest, input fill, output corr_ready);

  modport reader(input written, input newest, input fill);

endinterface
