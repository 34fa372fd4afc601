// control unit to the others: configuration, timebase, status and counter read-out
interface enm_ctrl_if;
  import enm_pkg::*;

  // configuration and timebase
  logic [CountW-1:0] max_tx;
  logic [LifetimeW-1:0] lifetime;
  logic [ShareW-1:0] share;
  logic tick;

  // pool status and link flush
  logic [BufW:0] pool_used;
  logic flush_start;
  logic [LinkW-1:0] flush_link;
  logic flush_busy;

  // error pulses
  logic malformed;
  logic tx_error;

  // interrupt cause pulses from feedback
  logic [NumIrqs-1:0] cause;

  // per-link counter read, data registered one cycle after the address
  logic [LinkW-1:0] cnt_link;
  logic [CntIdxW-1:0] cnt_index;
  logic [CounterW-1:0] cnt_data;
  logic cnt_clear;

  modport control(
      output max_tx,
      output lifetime,
      output share,
      output tick,
      input pool_used,
      output flush_start,
      output flush_link,
      input flush_busy,
      input malformed,
      input tx_error,
      input cause,
      output cnt_link,
      output cnt_index,
      input cnt_data,
      output cnt_clear
  );

  modport manager(
      input max_tx,
      input lifetime,
      input share,
      input tick,
      output pool_used,
      input flush_start,
      input flush_link,
      output flush_busy
  );

  modport ingest(output malformed);

  modport transmit(output tx_error);

  modport feedback(output cause, input cnt_link, input cnt_index, output cnt_data, input cnt_clear);

endinterface
