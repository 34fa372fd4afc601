// control unit to the others: configuration, steering table port, status and event pulses
interface enm_bf_ctrl_if;
  import enm_bf_pkg::*;

  // configuration, each a register's value from the cycle after its write
  logic enable;
  logic enable_rise;
  logic commit;
  logic [Beams-1:0] beam_mask;
  logic [Channels-1:0] chan_mask;
  logic [MeterKW-1:0] meter_k;

  // shadow steering table access, one request at a time
  logic tbl_wr;
  logic tbl_rd;
  logic [PairW-1:0] tbl_addr;
  entry_t tbl_wdata;
  logic tbl_rd_valid;
  entry_t tbl_rdata;

  // meter results, index 0 to 15 channels, 16 to 23 beams
  logic [4:0] meter_sel;
  logic [MeterResultW-1:0] meter_value;
  logic [MeterSeqW-1:0] meter_seq;

  // status
  logic commit_pending;
  logic bank_valid;
  logic engine_busy;

  // event pulses, each in its event cycle
  logic ev_overrun;
  logic ev_frame_err;
  logic ev_drop;
  logic ev_clip;
  logic ev_commit_done;
  logic ev_meter_ready;

  modport control(
      output enable,
      output enable_rise,
      output commit,
      output beam_mask,
      output chan_mask,
      output meter_k,
      output tbl_wr,
      output tbl_rd,
      output tbl_addr,
      output tbl_wdata,
      input tbl_rd_valid,
      input tbl_rdata,
      output meter_sel,
      input meter_value,
      input meter_seq,
      input commit_pending,
      input bank_valid,
      input engine_busy,
      input ev_overrun,
      input ev_frame_err,
      input ev_drop,
      input ev_clip,
      input ev_commit_done,
      input ev_meter_ready
  );

  modport in(input enable, input enable_rise, output ev_overrun, output ev_frame_err);

  modport line(input enable_rise);

  modport steer(
      input commit,
      input beam_mask,
      input chan_mask,
      input tbl_wr,
      input tbl_rd,
      input tbl_addr,
      input tbl_wdata,
      output tbl_rd_valid,
      output tbl_rdata,
      output commit_pending,
      output bank_valid,
      output ev_commit_done
  );

  modport engine(input enable, output engine_busy, output ev_clip);

  modport out(
      input enable_rise,
      input ev_overrun,
      input ev_frame_err,
      input ev_commit_done,
      output ev_drop
  );

  modport meter(
      input enable_rise,
      input ev_commit_done,
      input meter_k,
      input meter_sel,
      output meter_value,
      output meter_seq,
      output ev_meter_ready
  );

  modport monitor(
      input enable,
      input enable_rise,
      input commit,
      input beam_mask,
      input chan_mask,
      input meter_k,
      input tbl_wr,
      input tbl_rd,
      input tbl_addr,
      input tbl_wdata,
      input tbl_rd_valid,
      input tbl_rdata,
      input commit_pending,
      input bank_valid,
      input engine_busy,
      input ev_overrun,
      input ev_frame_err,
      input ev_drop,
      input ev_clip,
      input ev_commit_done,
      input ev_meter_ready
  );

endinterface
