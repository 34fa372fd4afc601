// control unit to the others: configuration, replica load, status and event pulses
interface enm_fe_ctrl_if;
  import enm_fe_pkg::*;

  // configuration
  logic enable;
  logic [PhaseW-1:0] carrier_inc;
  logic [ThreshW-1:0] threshold;
  logic [TolW-1:0] doppler_tol;
  logic [RepLenW-1:0] replica_len;
  logic [KW-1:0] replica_k;
  logic [SpanW-1:0] cluster_span;
  logic [RatioW-1:0] ref_ratio;
  format_t [NumClasses-1:0] formats;

  // sample count load, only while disabled
  logic count_load;
  logic [TimeW-1:0] count_value;

  // replica load, only while disabled
  logic rep_we;
  logic [RepAddrW-1:0] rep_addr;
  logic [RepWordW-1:0] rep_data;

  // status
  logic [TimeW-1:0] next_count;
  logic [FillW-1:0] fill;
  logic active;
  logic [1:0] queue_depth;
  logic [HistCountW-1:0] hist_count;
  logic burst_busy;

  // event pulses
  logic ev_overrun;
  logic ev_sync;
  logic ev_unpaired;
  logic ev_busy;
  logic ev_cut_queue;
  logic ev_cut_burst;

  modport control(
      output enable,
      output carrier_inc,
      output threshold,
      output doppler_tol,
      output replica_len,
      output replica_k,
      output cluster_span,
      output ref_ratio,
      output formats,
      output count_load,
      output count_value,
      output rep_we,
      output rep_addr,
      output rep_data,
      input next_count,
      input fill,
      input active,
      input queue_depth,
      input hist_count,
      input burst_busy,
      input ev_overrun,
      input ev_sync,
      input ev_unpaired,
      input ev_busy,
      input ev_cut_queue,
      input ev_cut_burst
  );

  modport ddc(
      input carrier_inc,
      input count_load,
      input count_value,
      output next_count,
      output ev_overrun
  );

  modport ring(input count_load, output fill);

  modport corr(
      input enable,
      input threshold,
      input replica_len,
      input rep_we,
      input rep_addr,
      input rep_data,
      output active
  );

  modport sync(
      input enable,
      input carrier_inc,
      input doppler_tol,
      input replica_k,
      input cluster_span,
      input ref_ratio,
      input formats,
      output queue_depth,
      output hist_count,
      output ev_sync,
      output ev_unpaired,
      output ev_busy,
      output ev_cut_queue
  );

  modport resamp(input enable, output burst_busy, output ev_cut_burst);

endinterface
