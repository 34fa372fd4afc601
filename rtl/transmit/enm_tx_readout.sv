module enm_tx_readout
  import enm_pkg::*;
  import enm_code_pkg::*;
  import enm_tx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // filled bank
    input logic bank_ready,
    input tx_job_t bank_job,
    output logic bank_done,

    // interleave bank read
    output logic [IlvIdxW-1:0] rd_idx,
    input logic rd_bit,

    enm_axis_if.source m_mod
);

  localparam int unsigned BitIdxW = $clog2(WordW);

  typedef enum logic [1:0] {
    RdIdle = 2'd0,
    RdFill = 2'd1,
    RdPush = 2'd2
  } rd_state_e;

  rd_state_e state_q;
  logic [LenW-1:0] pos_q;
  logic [LenW-1:0] stride_q;
  logic [LenW:0] stride_wrap_q;
  logic [LenW-1:0] count_q;
  logic [LenW-1:0] last_count_q;
  logic final_q;
  logic bit_valid_q;
  logic bit_q;
  logic [BitIdxW-1:0] bit_pos_q;
  logic [WordW-1:0] pack_q;
  logic out_valid_q;
  logic [WordW-1:0] out_data_q;
  logic out_start_q;
  logic out_last_q;

  logic out_free;
  logic load_header;
  logic push_beat;
  logic issue;
  logic beat_end;
  logic last_bit;
  logic [LenW-1:0] pos_step;
  logic [LenW:0] pos_wrap;
  logic [LenW-1:0] inc_len;
  logic [LenW-1:0] inc_start;
  logic [LenW-1:0] inc_stride;
  mod_hdr_t header;

  assign out_free = !out_valid_q || m_mod.tready;

  // code constants of the increment
  always_comb begin
    inc_len = '0;
    inc_start = '0;
    inc_stride = '0;
    for (int unsigned k = 0; k < NumIncs; k++) begin
      if (bank_job.inc == IncW'(k)) begin
        inc_len = IncLen[k];
        inc_start = IlvStart[k];
        inc_stride = IlvStep[k];
      end
    end
  end

  // increment header
  always_comb begin
    header = '0;
    header.link = bank_job.meta.link;
    header.proc_id = bank_job.meta.proc_id;
    header.seq = bank_job.meta.seq;
    header.inc = bank_job.inc;
    header.slot = bank_job.slot;
    header.length = inc_len;
  end

  assign load_header = (state_q == RdIdle) && bank_ready && out_free;
  assign issue = state_q == RdFill;
  assign push_beat = (state_q == RdPush) && !bit_valid_q && out_free;
  assign bank_done = push_beat && final_q;

  // next interleaver index, both sums in parallel
  assign pos_step = pos_q + stride_q;
  assign pos_wrap = {1'b0, pos_q} + stride_wrap_q;
  assign rd_idx = pos_q[IlvIdxW-1:0];

  assign last_bit = count_q == last_count_q;
  assign beat_end = (count_q[BitIdxW-1:0] == '1) || last_bit;

  // control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= RdIdle;
      bit_valid_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      bit_valid_q <= issue;

      case (state_q)
        RdIdle: begin
          if (load_header) begin
            state_q <= RdFill;
          end
        end
        RdFill: begin
          if (beat_end) begin
            state_q <= RdPush;
          end
        end
        RdPush: begin
          if (push_beat) begin
            state_q <= final_q ? RdIdle : RdFill;
          end
        end
        default: state_q <= RdIdle;
      endcase

      if (load_header || push_beat) begin
        out_valid_q <= 1'b1;
      end else if (m_mod.tready) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // index walk and packing
  always_ff @(posedge clk) begin
    if (load_header) begin
      pos_q <= inc_start;
      stride_q <= inc_stride;
      stride_wrap_q <= {1'b0, inc_stride} - {1'b0, inc_len};
      count_q <= '0;
      last_count_q <= inc_len - LenW'(1'b1);
    end else if (issue) begin
      pos_q   <= pos_wrap[LenW] ? pos_step : pos_wrap[LenW-1:0];
      count_q <= count_q + LenW'(1'b1);
      if (beat_end) begin
        final_q <= last_bit;
      end
    end

    bit_q <= rd_bit;
    bit_pos_q <= count_q[BitIdxW-1:0];

    if (load_header || push_beat) begin
      pack_q <= '0;
    end else if (bit_valid_q) begin
      pack_q[bit_pos_q] <= bit_q;
    end
  end

  // output register
  always_ff @(posedge clk) begin
    if (load_header) begin
      out_data_q  <= header;
      out_start_q <= 1'b1;
      out_last_q  <= 1'b0;
    end else if (push_beat) begin
      out_data_q  <= pack_q;
      out_start_q <= 1'b0;
      out_last_q  <= final_q;
    end
  end

  assign m_mod.tvalid = rst_n && out_valid_q;
  assign m_mod.tdata  = out_data_q;
  assign m_mod.tuser  = out_start_q;
  assign m_mod.tlast  = out_last_q;

endmodule
