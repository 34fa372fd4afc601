// one reader of the sample ring: a request is taken in the reader's slot (gnt),
// and its word returns RingRdLatency cycles later
interface enm_fe_ring_rd_if;
  import enm_fe_pkg::*;

  logic req;
  logic [RingAddrW-1:0] addr;
  logic gnt;
  logic rvalid;
  logic [RingWordW-1:0] rdata;

  modport reader(output req, output addr, input gnt, input rvalid, input rdata);

  modport ring(input req, input addr, output gnt, output rvalid, output rdata);

  modport monitor(input req, input addr, input gnt, input rvalid, input rdata);

endinterface
