module enm_feedback_out
  import enm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    enm_event_if.feedback event_in,
    enm_axis_if.source    m_pay,

    // payload buffer write
    input logic                            pay_we,
    input logic [$clog2(PayloadWords)-1:0] pay_index,
    input logic [               WordW-1:0] pay_data,

    output logic notice_lost
);

  localparam int unsigned DecDepth = 4;
  localparam int unsigned DecPtrW = $clog2(DecDepth);
  localparam int unsigned NoticeDepth = 32;
  localparam int unsigned NoticePtrW = $clog2(NoticeDepth);
  localparam int unsigned PayIdxW = $clog2(PayloadWords);

  // headers are queued without the reserved bits, notices also without the type
  localparam int HdrReservedW = 4;
  localparam int DecEntryW = $bits(dec_hdr_t) - HdrReservedW;
  localparam int NoticeEntryW = DecEntryW - $bits(dec_type_e);

  typedef logic [DecEntryW-1:0] dec_entry_t;
  typedef logic [NoticeEntryW-1:0] notice_entry_t;

  dec_entry_t dec_mem[DecDepth];
  logic [DecPtrW-1:0] dec_wr_q;
  logic [DecPtrW-1:0] dec_rd_q;
  logic [DecPtrW:0] dec_count_q;
  logic [DecPtrW:0] dec_count_next;
  logic dec_push;
  logic dec_pop;
  dec_hdr_t dec_head;

  notice_entry_t notice_mem[NoticeDepth];
  logic [NoticePtrW-1:0] notice_wr_q;
  logic [NoticePtrW-1:0] notice_rd_q;
  logic [NoticePtrW:0] notice_count_q;
  logic notice_in;
  logic notice_push;
  logic notice_pop;
  dec_hdr_t notice_head;
  logic out_notice_q;
  logic [NoticePtrW:0] notice_held;

  logic [WordW-1:0] pay_mem[PayloadWords];
  logic pay_pending_q;
  logic pay_pending_next;
  logic pay_send_q;
  logic [PayIdxW-1:0] pay_word_q;

  logic out_valid_q;
  logic [WordW-1:0] out_data_q;
  logic out_start_q;
  logic out_last_q;
  logic out_load;

  logic room_q;

  // event sorting
  assign notice_in = event_in.valid && event_in.hdr.dtype == DecTimeout;
  assign dec_push = event_in.valid && event_in.hdr.dtype != DecTimeout &&
      event_in.hdr.dtype != DecNone && dec_count_q != (DecPtrW + 1)'(DecDepth);
  assign notice_push = notice_in && (notice_held != (NoticePtrW + 1)'(NoticeDepth) || (out_notice_q && m_pay.tready));
  assign notice_lost = notice_in && !notice_push;

  // output scheduling
  assign out_load = !out_valid_q || m_pay.tready;
  assign dec_pop = out_load && !pay_send_q && dec_count_q != '0;
  assign notice_pop = out_load && !pay_send_q && dec_count_q == '0 && notice_count_q != '0;

  assign dec_head = dec_hdr_t'({HdrReservedW'(0), dec_mem[dec_rd_q]});
  assign notice_head = dec_hdr_t'({HdrReservedW'(0), notice_mem[notice_rd_q], DecTimeout});

  // decision queue
  always_ff @(posedge clk) begin
    if (dec_push) begin
      dec_mem[dec_wr_q] <= event_in.hdr[DecEntryW-1:0];
    end
  end

  assign dec_count_next = dec_count_q + (DecPtrW + 1)'(dec_push) - (DecPtrW + 1)'(dec_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_wr_q <= '0;
      dec_rd_q <= '0;
      dec_count_q <= '0;
    end else begin
      if (dec_push) begin
        dec_wr_q <= dec_wr_q + 1'b1;
      end
      if (dec_pop) begin
        dec_rd_q <= dec_rd_q + 1'b1;
      end
      dec_count_q <= dec_count_next;
    end
  end

  // notice queue
  always_ff @(posedge clk) begin
    if (notice_push) begin
      notice_mem[notice_wr_q] <= event_in.hdr[DecEntryW-1:$bits(dec_type_e)];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      notice_wr_q <= '0;
      notice_rd_q <= '0;
      notice_count_q <= '0;
    end else begin
      if (notice_push) begin
        notice_wr_q <= notice_wr_q + 1'b1;
      end
      if (notice_pop) begin
        notice_rd_q <= notice_rd_q + 1'b1;
      end
      notice_count_q <= notice_count_q + (NoticePtrW + 1)'(notice_push) -
          (NoticePtrW + 1)'(notice_pop);
    end
  end

  // payload buffer, frozen while an ack waits
  always_ff @(posedge clk) begin
    if (pay_we && !pay_pending_q) begin
      pay_mem[pay_index] <= pay_data;
    end
  end

  always_comb begin
    pay_pending_next = pay_pending_q;
    if (dec_push && event_in.hdr.dtype == DecAck) begin
      pay_pending_next = 1'b1;
    end else if (out_load && pay_send_q && pay_word_q == PayIdxW'(PayloadWords - 1)) begin
      pay_pending_next = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pay_pending_q <= 1'b0;
      room_q <= 1'b1;
    end else begin
      pay_pending_q <= pay_pending_next;
      room_q <= dec_count_next != (DecPtrW + 1)'(DecDepth) && !pay_pending_next;
    end
  end

  assign event_in.room = room_q;

  // output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_start_q <= 1'b0;
      out_last_q  <= 1'b0;
      pay_send_q  <= 1'b0;
      pay_word_q  <= '0;
    end else if (out_load) begin
      if (pay_send_q) begin
        out_valid_q <= 1'b1;
        out_start_q <= 1'b0;
        out_last_q  <= pay_word_q == PayIdxW'(PayloadWords - 1);
        pay_send_q  <= pay_word_q != PayIdxW'(PayloadWords - 1);
        pay_word_q  <= pay_word_q + 1'b1;
      end else if (dec_pop) begin
        out_valid_q <= 1'b1;
        out_start_q <= 1'b1;
        out_last_q  <= dec_head.dtype != DecAck;
        pay_send_q  <= dec_head.dtype == DecAck;
        pay_word_q  <= '0;
      end else if (notice_pop) begin
        out_valid_q <= 1'b1;
        out_start_q <= 1'b1;
        out_last_q  <= 1'b1;
      end else begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      if (pay_send_q) begin
        out_data_q <= pay_mem[pay_word_q];
      end else if (dec_pop) begin
        out_data_q <= dec_head;
      end else begin
        out_data_q <= notice_head;
      end
    end
  end

  // a notice in the output register still counts as held until it is sent
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_notice_q <= 1'b0;
    end else if (out_load) begin
      out_notice_q <= !pay_send_q && !dec_pop && notice_pop;
    end
  end

  assign notice_held  = notice_count_q + (NoticePtrW + 1)'(out_notice_q);

  // tvalid is forced low while reset is asserted
  assign m_pay.tvalid = out_valid_q && rst_n;
  assign m_pay.tdata  = out_data_q;
  assign m_pay.tuser  = out_start_q;
  assign m_pay.tlast  = out_last_q;

endmodule
