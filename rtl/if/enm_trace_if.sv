// list extension to viterbi core: forward pass and path traces
interface enm_trace_if;
  import enm_pkg::*;

  // forward pass over the locked buffer
  logic fwd_start;
  logic [BufW-1:0] fwd_buf;
  logic [MaskW-1:0] fwd_mask;
  logic fwd_done;

  // trace from node (start_step, start_state) down to step 0
  logic trace_start;
  logic [StepW-1:0] trace_step;
  logic [StateW-1:0] trace_state;

  // one node per valid cycle, steps descending, no backpressure
  logic node_valid;
  logic [StepW-1:0] node_step;
  logic [StateW-1:0] node_state;
  logic node_dec;
  logic [DiffW-1:0] node_diff;
  logic node_last;

  // the core accepts a start only while idle
  logic idle;

  modport list(
      output fwd_start,
      output fwd_buf,
      output fwd_mask,
      input fwd_done,
      output trace_start,
      output trace_step,
      output trace_state,
      input node_valid,
      input node_step,
      input node_state,
      input node_dec,
      input node_diff,
      input node_last,
      input idle
  );

  modport core(
      input fwd_start,
      input fwd_buf,
      input fwd_mask,
      output fwd_done,
      input trace_start,
      input trace_step,
      input trace_state,
      output node_valid,
      output node_step,
      output node_state,
      output node_dec,
      output node_diff,
      output node_last,
      output idle
  );

  modport monitor(
      input fwd_start,
      input fwd_buf,
      input fwd_mask,
      input fwd_done,
      input trace_start,
      input trace_step,
      input trace_state,
      input node_valid,
      input node_step,
      input node_state,
      input node_dec,
      input node_diff,
      input node_last,
      input idle
  );

endinterface
