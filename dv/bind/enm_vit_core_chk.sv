module enm_vit_core_chk
  import enm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             fwd_start,
    input logic             fwd_done,
    input logic             trace_start,
    input logic [StepW-1:0] trace_step,
    input logic             idle,
    input logic             node_valid,
    input logic [StepW-1:0] node_step,
    input logic             node_last,

    input logic                 req_valid,
    input logic                 req_ready,
    input logic [SoftAddrW-1:0] req_addr,
    input logic                 rsp_valid,
    input logic [          2:0] word_count,

    input logic                          pm_commit,
    input logic [    StepW-1:0]          pm_step,
    input logic [NumStates-1:0][PmW-1:0] pm,

    input logic diff_write,
    input logic diff_write_bank,
    input logic diff_read,
    input logic diff_read_bank
);

  localparam int unsigned WordFifoDepth = 4;
  localparam int unsigned MergeSteps = ConstraintLen - 1;
  localparam int unsigned SpreadBoundEarly = int'(PmInitOther) + PmSpreadBound;

  function automatic int unsigned pm_spread(logic [NumStates-1:0][PmW-1:0] metrics);
    int signed offset;
    int signed low;
    int signed high;
    low  = 0;
    high = 0;
    for (int unsigned n = 1; n < NumStates; n++) begin
      offset = int'($signed(metrics[n] - metrics[0]));
      if (offset < low) low = offset;
      if (offset > high) high = offset;
    end
    return int'(high - low);
  endfunction

  logic fwd_q;
  logic [StepW-1:0] expect_step_q;
  int unsigned outstanding_q;
  logic spread_check_q;
  logic [StepW:0] spread_step_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fwd_q <= 1'b0;
    end else if (fwd_start && idle) begin
      fwd_q <= 1'b1;
    end else if (fwd_done) begin
      fwd_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (trace_start && idle) begin
      expect_step_q <= trace_step;
    end else if (node_valid) begin
      expect_step_q <= node_step - StepW'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= 0;
    end else begin
      outstanding_q <= outstanding_q + ((req_valid && req_ready) ? 1 : 0) - (rsp_valid ? 1 : 0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spread_check_q <= 1'b0;
    end else begin
      spread_check_q <= pm_commit;
    end
    spread_step_q <= {1'b0, pm_step} + (StepW + 1)'(1);
  end

  // starts
  a_fwd_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_start |-> idle);
  a_trace_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) trace_start |-> idle);
  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) !(fwd_start && trace_start));
  a_trace_step_range :
  assert property (@(posedge clk) disable iff (!rst_n) trace_start |-> trace_step < StepW'(NumSteps));
  a_fwd_done_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_done |-> fwd_q);

  // node stream
  a_node_order :
  assert property (@(posedge clk) disable iff (!rst_n) node_valid |-> node_step == expect_step_q);
  a_node_last :
  assert property (@(posedge clk) disable iff (!rst_n) node_valid |-> node_last == (node_step == '0));
  a_node_in_trace :
  assert property (@(posedge clk) disable iff (!rst_n) node_valid |-> !idle && !fwd_q);
  a_last_alone :
  assert property (@(posedge clk) disable iff (!rst_n) node_last |-> node_valid);

  // soft-buffer reads
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req_addr
  ));
  a_rsp_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> outstanding_q != 0);
  a_rsp_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> word_count < 3'(WordFifoDepth));
  a_idle_drained :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> outstanding_q == 0 && !req_valid);

  // path-metric spread before every step
  a_pm_spread :
  assert property (@(posedge clk) disable iff (!rst_n) spread_check_q |-> pm_spread(
      pm
  ) <= ((spread_step_q < (StepW + 1)'(MergeSteps)) ? SpreadBoundEarly : PmSpreadBound));

  // one bank written while the other is read
  a_diff_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      diff_write && diff_read |-> diff_write_bank != diff_read_bank);

endmodule

bind enm_vit_core enm_vit_core_chk u_vit_core_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .fwd_start      (trace.fwd_start),
    .fwd_done       (trace.fwd_done),
    .trace_start    (trace.trace_start),
    .trace_step     (trace.trace_step),
    .idle           (trace.idle),
    .node_valid     (trace.node_valid),
    .node_step      (trace.node_step),
    .node_last      (trace.node_last),
    .req_valid      (soft_rd.req_valid),
    .req_ready      (soft_rd.req_ready),
    .req_addr       (soft_rd.req_addr),
    .rsp_valid      (soft_rd.rsp_valid),
    .word_count     (u_fetch.fifo_count_q),
    .pm_commit      (u_acs.commit),
    .pm_step        ({u_acs.ex_win_q, u_acs.ex_row_q}),
    .pm             (u_acs.pm_q),
    .diff_write     (u_trace.wr_valid),
    .diff_write_bank(u_trace.wr_bank),
    .diff_read      (u_trace.emit),
    .diff_read_bank (u_trace.step_q[5])
);
