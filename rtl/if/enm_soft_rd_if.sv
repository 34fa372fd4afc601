// decoder reads of the soft-buffer ram through the manager's port
interface enm_soft_rd_if;
  import enm_pkg::*;

  // request is taken in the cycle it is valid and ready
  logic req_valid;
  logic req_ready;
  logic [SoftAddrW-1:0] req_addr;

  // data returns in request order, one rsp_valid per request
  logic rsp_valid;
  logic [SoftWordW-1:0] rsp_data;

  modport reader(
      output req_valid,
      output req_addr,
      input req_ready,
      input rsp_valid,
      input rsp_data
  );

  modport server(
      input req_valid,
      input req_addr,
      output req_ready,
      output rsp_valid,
      output rsp_data
  );

  modport monitor(
      input req_valid,
      input req_ready,
      input req_addr,
      input rsp_valid,
      input rsp_data
  );

endinterface
