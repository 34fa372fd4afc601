// resampler to output: a record start, then interpolated samples, the last with
// last set, or a cut beat that ends the burst early
interface enm_fe_samp_if;
  import enm_fe_pkg::*;

  logic valid;
  logic ready;
  logic start;
  logic last;
  logic cut;
  record_t rec;
  logic signed [IqW-1:0] sample_i;
  logic signed [IqW-1:0] sample_q;
  logic [LengthW-1:0] delivered;

  modport source(
      output valid,
      output start,
      output last,
      output cut,
      output rec,
      output sample_i,
      output sample_q,
      output delivered,
      input ready
  );

  modport sink(
      input valid,
      input start,
      input last,
      input cut,
      input rec,
      input sample_i,
      input sample_q,
      input delivered,
      output ready
  );

  modport monitor(
      input valid,
      input ready,
      input start,
      input last,
      input cut,
      input rec,
      input sample_i,
      input sample_q,
      input delivered
  );

endinterface
