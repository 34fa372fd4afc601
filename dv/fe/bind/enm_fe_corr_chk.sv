module enm_fe_corr_chk
  import enm_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic active,
    input logic rep_we,
    input logic written,
    input logic [TimeW-1:0] newest,
    input logic processable,
    input logic corr_ready,
    input logic ring_gnt,
    input logic [RingAddrW-1:0] ring_addr,
    input logic window_run,
    input logic [TimeW-1:0] window_count,
    input logic [RepLenW-1:0] length,
    input logic valid,
    input logic ready,
    input logic [TimeW-1:0] count,
    input logic [2*CorrW+MetricW+EnergyW:0] fields
);

  localparam int unsigned Backlog = 3;

  // replica load
  a_no_replica_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(rep_we && enable));

  // detection state
  a_active_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> enable);

  a_ready_when_off :
  assert property (@(posedge clk) disable iff (!rst_n) !active |-> corr_ready);

  a_processable :
  assert property (@(posedge clk) disable iff (!rst_n) processable |-> written && active);

  a_hold_back :
  assert property (@(posedge clk) disable iff (!rst_n) processable |-> !corr_ready);

  // metric stream
  a_valid_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> enable);

  a_valid_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !enable) valid && !ready |=> valid);

  a_fields_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !enable) valid && !ready |=> $stable(
      {count, fields}
  ));

  // window reads stay inside the window of the sample in work
  logic [RingAddrW-1:0] first_word;
  logic [RingAddrW-1:0] last_word;

  assign first_word = RingAddrW'((window_count - TimeW'(length) + 1'b1) >> 1);
  assign last_word  = window_count[RingAddrW:1];

  a_read_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_gnt |-> window_run && (ring_addr - first_word) <= (last_word - first_word));

  // one metric per processed sample, in order
  logic [TimeW-1:0] expected[$];

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      expected.delete();
    end else begin
      if (valid && ready) begin
        a_metric_expected : assert (expected.size() != 0 && count == expected[0]);
        if (expected.size() != 0) begin
          void'(expected.pop_front());
        end
      end
      if (processable) begin
        expected.push_back(newest);
      end
    end
  end

  a_backlog :
  assert property (@(posedge clk) disable iff (!rst_n) expected.size() <= Backlog);

endmodule

bind enm_fe_corr enm_fe_corr_chk u_corr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .enable(ctrl.enable),
    .active(ctrl.active),
    .rep_we(ctrl.rep_we),
    .written(stat.written),
    .newest(stat.newest),
    .processable(processable),
    .corr_ready(stat.corr_ready),
    .ring_gnt(rd.gnt),
    .ring_addr(rd.addr),
    .window_run(state_q == CorrRun),
    .window_count(window_count_q),
    .length(length_q),
    .valid(metric.valid),
    .ready(metric.ready),
    .count(metric.count),
    .fields({metric.corr_i, metric.corr_q, metric.metric, metric.energy, metric.above})
);
