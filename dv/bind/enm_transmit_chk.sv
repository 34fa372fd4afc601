module enm_transmit_chk
  import enm_pkg::*;
  import enm_code_pkg::*;
  import enm_tx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // streams
    input logic s_pay_tready,
    input logic m_mod_tvalid,
    input logic m_mod_tready,
    input logic [WordW-1:0] m_mod_tdata,
    input logic m_mod_tuser,
    input logic m_mod_tlast,

    // parser and slots
    input logic load_begin,
    input logic load_done,
    input logic word_write,
    input logic [SlotW-1:0] load_slot,
    input logic [NumSlots-1:0] slot_valid,
    input logic job_valid,
    input logic [SlotW-1:0] job_slot,

    // encoder and banks
    input logic enc_busy,
    input logic [SlotW-1:0] enc_slot,
    input logic enc_rd_en,
    input logic enc_start,
    input logic enc_done,
    input logic [LenW-1:0] enc_fill,
    input logic [IncW-1:0] enc_inc,
    input logic enc_wr_en,
    input logic wr_bank,
    input logic [NumIlvBanks-1:0] bank_full
);

  logic mod_xfer;
  // only the length and increment fields are checked
  /* verilator lint_off UNUSEDSIGNAL */
  mod_hdr_t mod_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LenW-1:0] beats_left_q;
  logic [WordIdxW:0] words_q;
  logic [NumSlots-1:0] slot_valid_q;
  logic [NumSlots-1:0] slot_rose;
  logic load_done_q;
  logic [SlotW-1:0] load_slot_q;

  assign mod_xfer  = m_mod_tvalid && m_mod_tready;
  assign mod_hdr   = mod_hdr_t'(m_mod_tdata);
  assign slot_rose = slot_valid & ~slot_valid_q;

  // reference counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_left_q <= '0;
      words_q <= '0;
      slot_valid_q <= '0;
      load_done_q <= 1'b0;
    end else begin
      slot_valid_q <= slot_valid;
      load_done_q  <= load_done;
      if (mod_xfer) begin
        if (m_mod_tuser) begin
          beats_left_q <= (mod_hdr.length + LenW'(WordW - 1)) >> $clog2(WordW);
        end else begin
          beats_left_q <= beats_left_q - LenW'(1'b1);
        end
      end
      if (load_begin) begin
        words_q <= '0;
      end else if (word_write) begin
        words_q <= words_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    load_slot_q <= load_slot;
  end

  // code tables fit the interleave banks
  for (genvar k = 0; k < NumIncs; k++) begin : g_table
    initial begin
      assert (IncLen[k] > 0 && IncLen[k] <= LenW'(IlvDepth))
      else $error("increment %0d length %0d does not fit a bank", k, IncLen[k]);
      assert (IlvStart[k] < IncLen[k] && IlvStep[k] < IncLen[k])
      else $error("increment %0d interleaver constants out of range", k);
    end
  end

  // ready and valid low in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_pay_tready && !m_mod_tvalid);

  // axi4-stream source rules on m_mod
  a_mod_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mod_tvalid && !m_mod_tready |=> m_mod_tvalid && $stable(
      m_mod_tdata
  ) && $stable(
      m_mod_tuser
  ) && $stable(
      m_mod_tlast
  ));

  // packet framing, 1 + ceil(n/32) beats
  a_mod_header_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      mod_xfer && m_mod_tuser |-> beats_left_q == '0 && !m_mod_tlast);

  a_mod_header_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      mod_xfer && m_mod_tuser |-> mod_hdr.inc < IncW'(NumIncs)
      && mod_hdr.length == IncLen[mod_hdr.inc] && mod_hdr.reserved == '0);

  a_mod_data_in_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      mod_xfer && !m_mod_tuser |-> beats_left_q != '0);

  a_mod_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      mod_xfer && !m_mod_tuser |-> m_mod_tlast == (beats_left_q == LenW'(1'b1)));

  // a slot turns valid only on the 32nd word of its load
  a_load_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_done |-> word_write && words_q == (WordIdxW + 1)'(PayloadWords - 1));

  a_slot_valid_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_rose != '0 |-> load_done_q && slot_rose == (NumSlots'(1'b1) << load_slot_q));

  // payload ram port and slot hazard
  a_ram_single_user :
  assert property (@(posedge clk) disable iff (!rst_n) !(enc_rd_en && word_write));

  a_load_hazard :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_write |-> !(enc_busy && enc_slot == load_slot) && !(job_valid && job_slot == load_slot));

  // banks
  a_start_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n) enc_start |-> !bank_full[wr_bank]);

  a_write_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n) enc_wr_en |-> !bank_full[wr_bank]);

  a_fill_length :
  assert property (@(posedge clk) disable iff (!rst_n) enc_done |-> enc_fill == IncLen[enc_inc]);

endmodule

bind enm_transmit enm_transmit_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_pay_tready(s_pay.tready),
    .m_mod_tvalid(m_mod.tvalid),
    .m_mod_tready(m_mod.tready),
    .m_mod_tdata(m_mod.tdata),
    .m_mod_tuser(m_mod.tuser[TuserStart]),
    .m_mod_tlast(m_mod.tlast),
    .load_begin(load_begin),
    .load_done(load_done),
    .word_write(word_write),
    .load_slot(load_slot_q),
    .slot_valid(slot_valid_q),
    .job_valid(job_valid_q),
    .job_slot(job_q.slot),
    .enc_busy(enc_busy),
    .enc_slot(enc_slot),
    .enc_rd_en(enc_rd_en),
    .enc_start(enc_start),
    .enc_done(enc_done),
    .enc_fill(u_encoder.fill_q),
    .enc_inc(enc_job_q.inc),
    .enc_wr_en(enc_wr_en),
    .wr_bank(wr_bank_q),
    .bank_full(bank_full_q)
);
