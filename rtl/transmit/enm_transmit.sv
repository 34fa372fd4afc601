module enm_transmit
  import enm_pkg::*;
  import enm_tx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    enm_axis_if.sink s_pay,
    enm_axis_if.source m_mod,
    enm_ctrl_if.transmit ctrl
);

  typedef enum logic {
    ParseHeader = 1'b0,
    ParseWords  = 1'b1
  } parse_state_e;

  // input register
  logic in_valid_q;
  logic [WordW-1:0] in_data_q;
  logic in_start_q;
  logic in_last_q;
  logic in_take;

  // parser
  parse_state_e parse_q;
  parse_state_e parse_d;
  logic [WordIdxW-1:0] word_q;
  logic [SlotW-1:0] load_slot_q;
  logic [IncW-1:0] load_inc_q;
  logic tx_error_q;
  // reserved header bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  tx_cmd_hdr_t cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cmd_inc_ok;
  logic cmd_slot_valid;
  logic cmd_slot_busy;
  logic cmd_error;
  logic load_begin;
  logic load_done;
  logic word_write;
  logic send_go;
  logic release_go;
  logic last_word;

  // slots
  logic [NumSlots-1:0] slot_valid_q;
  slot_meta_t [NumSlots-1:0] slot_meta_q;

  // pending job
  logic job_valid_q;
  tx_job_t job_q;
  logic job_free;

  // encoder and banks
  logic enc_start;
  logic enc_busy;
  logic [SlotW-1:0] enc_slot;
  logic enc_done;
  logic enc_rd_en;
  logic [PayAddrW-1:0] enc_rd_addr;
  logic enc_wr_en;
  logic [IlvIdxW-1:0] enc_wr_idx;
  logic [2:0] enc_wr_bits;
  logic [2:0] enc_wr_mask;
  logic [NumIlvBanks-1:0] bank_full_q;
  tx_job_t [NumIlvBanks-1:0] bank_job_q;
  tx_job_t enc_job_q;
  logic wr_bank_q;
  logic rd_bank_q;
  logic read_done;
  logic ilv_bit;
  logic [IlvIdxW-1:0] ilv_rd_idx;

  // payload ram
  logic ram_en;
  logic ram_we;
  logic [PayAddrW-1:0] ram_addr;
  logic [WordW-1:0] ram_rdata;

  // input register, ready gated by the reset input to be low before the first reset edge
  assign s_pay.tready = rst_n && (!in_valid_q || in_take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else if (s_pay.tready) begin
      in_valid_q <= s_pay.tvalid;
    end
  end

  always_ff @(posedge clk) begin
    if (s_pay.tvalid && s_pay.tready) begin
      in_data_q  <= s_pay.tdata;
      in_start_q <= s_pay.tuser[TuserStart];
      in_last_q  <= s_pay.tlast;
    end
  end

  // command decode
  assign cmd = tx_cmd_hdr_t'(in_data_q);
  assign cmd_inc_ok = cmd.inc < IncW'(NumIncs);
  assign cmd_slot_valid = slot_valid_q[cmd.slot];
  // a load waits while a queued or running job still has to read the slot's words
  assign cmd_slot_busy = (job_valid_q && (job_q.slot == cmd.slot))
      || (enc_busy && (enc_slot == cmd.slot));
  assign job_free = !job_valid_q || enc_start;
  assign last_word = word_q == WordIdxW'(PayloadWords - 1);

  always_comb begin
    parse_d = parse_q;
    in_take = 1'b0;
    cmd_error = 1'b0;
    load_begin = 1'b0;
    load_done = 1'b0;
    word_write = 1'b0;
    send_go = 1'b0;
    release_go = 1'b0;

    if (in_valid_q) begin
      unique case (parse_q)
        ParseHeader: begin
          if (!in_start_q) begin
            in_take = 1'b1;
          end else begin
            unique case (cmd.cmd)
              CmdLoad: begin
                if (!cmd_inc_ok) begin
                  in_take   = 1'b1;
                  cmd_error = 1'b1;
                end else if (!cmd_slot_busy) begin
                  in_take = 1'b1;
                  load_begin = 1'b1;
                  if (in_last_q) begin
                    cmd_error = 1'b1;
                  end else begin
                    parse_d = ParseWords;
                  end
                end
              end
              CmdSend: begin
                if (!cmd_inc_ok || !in_last_q || !cmd_slot_valid) begin
                  in_take   = 1'b1;
                  cmd_error = 1'b1;
                end else if (job_free) begin
                  in_take = 1'b1;
                  send_go = 1'b1;
                end
              end
              CmdRelease: begin
                in_take = 1'b1;
                if (!in_last_q || !cmd_slot_valid) begin
                  cmd_error = 1'b1;
                end else begin
                  release_go = 1'b1;
                end
              end
              CmdNone: begin
                in_take   = 1'b1;
                cmd_error = 1'b1;
              end
            endcase
          end
        end

        ParseWords: begin
          // a start beat cuts the load and is parsed as a header next cycle
          if (in_start_q) begin
            cmd_error = 1'b1;
            parse_d   = ParseHeader;
          end else if (!enc_rd_en && (!last_word || job_free)) begin
            in_take = 1'b1;
            word_write = 1'b1;
            if (last_word) begin
              parse_d = ParseHeader;
              if (in_last_q) begin
                load_done = 1'b1;
              end else begin
                cmd_error = 1'b1;
              end
            end else if (in_last_q) begin
              parse_d   = ParseHeader;
              cmd_error = 1'b1;
            end
          end
        end

      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parse_q <= ParseHeader;
      word_q <= '0;
      tx_error_q <= 1'b0;
    end else begin
      parse_q <= parse_d;
      tx_error_q <= cmd_error;
      if (load_begin) begin
        word_q <= '0;
      end else if (word_write) begin
        word_q <= word_q + WordIdxW'(1'b1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_begin) begin
      load_slot_q <= cmd.slot;
      load_inc_q  <= cmd.inc;
    end
  end

  assign ctrl.tx_error = tx_error_q;

  // slot table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
    end else begin
      if (load_begin || release_go) begin
        slot_valid_q[cmd.slot] <= 1'b0;
      end
      if (load_done) begin
        slot_valid_q[load_slot_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_begin) begin
      slot_meta_q[cmd.slot] <= '{link: cmd.link, proc_id: cmd.proc_id, seq: cmd.seq};
    end
  end

  // pending job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
    end else if (send_go || load_done) begin
      job_valid_q <= 1'b1;
    end else if (enc_start) begin
      job_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (send_go) begin
      job_q <= '{meta: slot_meta_q[cmd.slot], slot: cmd.slot, inc: cmd.inc};
    end else if (load_done) begin
      job_q <= '{meta: slot_meta_q[load_slot_q], slot: load_slot_q, inc: load_inc_q};
    end
  end

  // payload ram, encoder reads first
  assign ram_en   = enc_rd_en || word_write;
  assign ram_we   = !enc_rd_en;
  assign ram_addr = enc_rd_en ? enc_rd_addr : {load_slot_q, word_q};

  enm_ram_sp #(
      .Words(NumSlots * PayloadWords),
      .Width(WordW)
  ) u_payload (
      .clk(clk),
      .en(ram_en),
      .we(ram_we),
      .addr(ram_addr),
      .wdata(in_data_q),
      .rdata(ram_rdata)
  );

  // encoder
  assign enc_start = job_valid_q && !enc_busy && !bank_full_q[wr_bank_q];

  enm_tx_encoder u_encoder (
      .clk(clk),
      .rst_n(rst_n),
      .start(enc_start),
      .start_slot(job_q.slot),
      .start_inc(job_q.inc),
      .busy(enc_busy),
      .busy_slot(enc_slot),
      .done(enc_done),
      .rd_en(enc_rd_en),
      .rd_addr(enc_rd_addr),
      .rd_data(ram_rdata),
      .wr_en(enc_wr_en),
      .wr_idx(enc_wr_idx),
      .wr_bits(enc_wr_bits),
      .wr_mask(enc_wr_mask)
  );

  always_ff @(posedge clk) begin
    if (enc_start) begin
      enc_job_q <= job_q;
    end
  end

  // bank hand-over
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_full_q <= '0;
      wr_bank_q   <= 1'b0;
      rd_bank_q   <= 1'b0;
    end else begin
      if (enc_done) begin
        bank_full_q[wr_bank_q] <= 1'b1;
        wr_bank_q <= !wr_bank_q;
      end
      if (read_done) begin
        bank_full_q[rd_bank_q] <= 1'b0;
        rd_bank_q <= !rd_bank_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enc_done) begin
      bank_job_q[wr_bank_q] <= enc_job_q;
    end
  end

  enm_tx_ilv u_ilv (
      .clk(clk),
      .wr_en(enc_wr_en),
      .wr_bank(wr_bank_q),
      .wr_idx(enc_wr_idx),
      .wr_bits(enc_wr_bits),
      .wr_mask(enc_wr_mask),
      .rd_bank(rd_bank_q),
      .rd_idx(ilv_rd_idx),
      .rd_bit(ilv_bit)
  );

  enm_tx_readout u_readout (
      .clk(clk),
      .rst_n(rst_n),
      .bank_ready(bank_full_q[rd_bank_q]),
      .bank_job(bank_job_q[rd_bank_q]),
      .bank_done(read_done),
      .rd_idx(ilv_rd_idx),
      .rd_bit(ilv_bit),
      .m_mod(m_mod)
  );

endmodule
