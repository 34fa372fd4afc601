interface enm_axis_if #(
    parameter int unsigned DataW = 32,
    parameter int unsigned UserW = 1
);

  logic tvalid;
  logic tready;
  logic [DataW-1:0] tdata;
  logic [UserW-1:0] tuser;
  logic tlast;

  modport source(output tvalid, output tdata, output tuser, output tlast, input tready);

  modport sink(input tvalid, input tdata, input tuser, input tlast, output tready);

  modport monitor(input tvalid, input tready, input tdata, input tuser, input tlast);

endinterface
