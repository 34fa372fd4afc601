module enm_feedback
  import enm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    enm_cand_if.checker_side cand,
    enm_release_if.feedback  release_out,
    enm_event_if.feedback    event_in,
    enm_axis_if.source       m_pay,
    enm_ctrl_if.feedback     ctrl
);

  logic pay_we;
  logic [$clog2(PayloadWords)-1:0] pay_index;
  logic [WordW-1:0] pay_data;
  logic notice_lost;

  // crc check and outcome
  enm_feedback_crc u_crc (
      .clk(clk),
      .rst_n(rst_n),
      .cand(cand),
      .release_out(release_out),
      .pay_we(pay_we),
      .pay_index(pay_index),
      .pay_data(pay_data)
  );

  // queues and packets
  enm_feedback_out u_out (
      .clk(clk),
      .rst_n(rst_n),
      .event_in(event_in),
      .m_pay(m_pay),
      .pay_we(pay_we),
      .pay_index(pay_index),
      .pay_data(pay_data),
      .notice_lost(notice_lost)
  );

  // counters and causes
  enm_feedback_counters u_counters (
      .clk(clk),
      .rst_n(rst_n),
      .event_valid(event_in.valid),
      .event_hdr(event_in.hdr),
      .notice_lost(notice_lost),
      .ctrl(ctrl)
  );

endmodule
