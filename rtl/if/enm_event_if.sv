// soft-buffer manager to feedback: one event per decision or timeout
interface enm_event_if;
  import enm_pkg::*;

  // never stalled: decisions have room by admission, notices queue or are counted lost
  logic valid;
  dec_hdr_t hdr;

  // the output can take one more decision and one payload
  logic room;

  modport manager(output valid, output hdr, input room);

  modport feedback(input valid, input hdr, output room);

  modport monitor(input valid, input hdr, input room);

endinterface
