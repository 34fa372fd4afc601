// one correlator result per processed baseband sample
interface enm_fe_metric_if;
  import enm_fe_pkg::*;

  logic valid;
  logic ready;
  logic [TimeW-1:0] count;
  logic signed [CorrW-1:0] corr_i;
  logic signed [CorrW-1:0] corr_q;
  logic [MetricW-1:0] metric;
  logic [EnergyW-1:0] energy;
  logic above;

  modport source(
      output valid,
      output count,
      output corr_i,
      output corr_q,
      output metric,
      output energy,
      output above,
      input ready
  );

  modport sink(
      input valid,
      input count,
      input corr_i,
      input corr_q,
      input metric,
      input energy,
      input above,
      output ready
  );

  modport monitor(
      input valid,
      input ready,
      input count,
      input corr_i,
      input corr_q,
      input metric,
      input energy,
      input above
  );

endinterface
