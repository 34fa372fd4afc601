module enm_tx_encoder
  import enm_pkg::*;
  import enm_code_pkg::*;
  import enm_tx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job
    input logic start,
    input logic [SlotW-1:0] start_slot,
    input logic [IncW-1:0] start_inc,
    output logic busy,
    output logic [SlotW-1:0] busy_slot,
    output logic done,

    // payload ram read
    output logic rd_en,
    output logic [PayAddrW-1:0] rd_addr,
    input logic [WordW-1:0] rd_data,

    // interleave bank write
    output logic wr_en,
    output logic [IlvIdxW-1:0] wr_idx,
    output logic [2:0] wr_bits,
    output logic [2:0] wr_mask
);

  localparam int unsigned LastStep = NumSteps - 1;
  localparam int unsigned LastWord = PayloadWords - 1;

  typedef enum logic [1:0] {
    EncIdle  = 2'd0,
    EncPrime = 2'd1,
    EncRun   = 2'd2
  } enc_state_e;

  enc_state_e state_q;
  logic [StepW-1:0] step_q;
  logic [SlotW-1:0] slot_q;
  logic [PeriodPositions-1:0] keep_q;
  logic [CrcBits-1:0] crc_q;
  logic [ConstraintLen-2:0] history_q;
  logic [WordW-1:0] word_q;
  logic [WordW-1:0] next_word_q;
  logic [RamRdLatency-1:0] rd_pending_q;
  logic [LenW-1:0] fill_q;
  logic wr_en_q;
  logic [IlvIdxW-1:0] wr_idx_q;
  logic [2:0] wr_bits_q;
  logic [2:0] wr_mask_q;
  logic done_q;

  logic in_payload;
  logic in_crc;
  logic last_step;
  logic word_end;
  logic fetch_next;
  logic data_bit;
  logic [ConstraintLen-1:0] window;
  logic [MotherRate-1:0] code;
  logic [MotherRate-1:0] keep;
  logic [2:0] packed_bits;
  logic [2:0] packed_mask;
  logic [1:0] packed_count;
  logic [PeriodPositions-1:0] start_keep;

  // step phases
  assign in_payload = step_q < StepW'(PayloadBits);
  assign in_crc = !in_payload && (step_q < StepW'(InfoBits));
  assign last_step = step_q == StepW'(LastStep);
  assign word_end = step_q[WordIdxW-1:0] == '1;
  assign fetch_next = (state_q == EncRun) && in_payload && (step_q[WordIdxW-1:0] == '0)
      && (step_q[WordIdxW+:WordIdxW] != WordIdxW'(LastWord));

  // payload ram read
  assign rd_en = start || fetch_next;
  always_comb begin
    if (start) begin
      rd_addr = {start_slot, WordIdxW'(0)};
    end else begin
      rd_addr = {slot_q, step_q[WordIdxW+:WordIdxW] + WordIdxW'(1'b1)};
    end
  end

  // puncturing pattern of the job's increment
  always_comb begin
    for (int unsigned q = 0; q < PeriodPositions; q++) begin
      start_keep[q] = PunctInc[q] == start_inc;
    end
  end

  // information bit and mother code
  always_comb begin
    if (in_payload) begin
      data_bit = word_q[0];
    end else if (in_crc) begin
      data_bit = crc_q[CrcBits-1];
    end else begin
      data_bit = 1'b0;
    end
  end

  assign window = {data_bit, history_q};
  assign code[0] = ^(window & Gen0);
  assign code[1] = ^(window & Gen1);
  assign code[2] = ^(window & Gen2);
  assign keep = keep_q[MotherRate-1:0];

  // kept bits to consecutive lanes
  always_comb begin
    packed_bits  = '0;
    packed_mask  = '0;
    packed_count = '0;
    case (keep)
      3'b001: begin
        packed_bits  = {2'b00, code[0]};
        packed_mask  = 3'b001;
        packed_count = 2'd1;
      end
      3'b010: begin
        packed_bits  = {2'b00, code[1]};
        packed_mask  = 3'b001;
        packed_count = 2'd1;
      end
      3'b100: begin
        packed_bits  = {2'b00, code[2]};
        packed_mask  = 3'b001;
        packed_count = 2'd1;
      end
      3'b011: begin
        packed_bits  = {1'b0, code[1], code[0]};
        packed_mask  = 3'b011;
        packed_count = 2'd2;
      end
      3'b101: begin
        packed_bits  = {1'b0, code[2], code[0]};
        packed_mask  = 3'b011;
        packed_count = 2'd2;
      end
      3'b110: begin
        packed_bits  = {1'b0, code[2], code[1]};
        packed_mask  = 3'b011;
        packed_count = 2'd2;
      end
      3'b111: begin
        packed_bits  = code;
        packed_mask  = 3'b111;
        packed_count = 2'd3;
      end
      default: begin
        packed_bits  = '0;
        packed_mask  = '0;
        packed_count = '0;
      end
    endcase
  end

  // control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= EncIdle;
      step_q <= '0;
      rd_pending_q <= '0;
      fill_q <= '0;
      wr_en_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      rd_pending_q <= {rd_pending_q[RamRdLatency-2:0], rd_en};
      wr_en_q <= (state_q == EncRun) && (keep != '0);
      done_q <= (state_q == EncRun) && last_step;

      case (state_q)
        EncIdle: begin
          if (start) begin
            state_q <= EncPrime;
            fill_q  <= '0;
          end
        end
        EncPrime: begin
          if (rd_pending_q[RamRdLatency-1]) begin
            state_q <= EncRun;
            step_q  <= '0;
          end
        end
        EncRun: begin
          step_q <= step_q + StepW'(1'b1);
          fill_q <= fill_q + LenW'(packed_count);
          if (last_step) begin
            state_q <= EncIdle;
          end
        end
        default: state_q <= EncIdle;
      endcase
    end
  end

  // datapath
  always_ff @(posedge clk) begin
    if (start) begin
      slot_q <= start_slot;
      keep_q <= start_keep;
      crc_q <= CrcInit;
      history_q <= '0;
    end

    if (rd_pending_q[RamRdLatency-1]) begin
      if (state_q == EncPrime) begin
        word_q <= rd_data;
      end else begin
        next_word_q <= rd_data;
      end
    end

    if (state_q == EncRun) begin
      keep_q <= {keep_q[MotherRate-1:0], keep_q[PeriodPositions-1:MotherRate]};
      history_q <= {data_bit, history_q[ConstraintLen-2:1]};

      if (in_payload) begin
        word_q <= word_end ? next_word_q : {1'b0, word_q[WordW-1:1]};
        crc_q  <= {crc_q[CrcBits-2:0], 1'b0} ^ ((crc_q[CrcBits-1] ^ data_bit) ? CrcPoly : '0);
      end else begin
        crc_q <= {crc_q[CrcBits-2:0], 1'b0};
      end

      wr_idx_q  <= fill_q[IlvIdxW-1:0];
      wr_bits_q <= packed_bits;
      wr_mask_q <= packed_mask;
    end
  end

  assign busy = (state_q != EncIdle) || done_q;
  assign busy_slot = slot_q;
  assign done = done_q;
  assign wr_en = wr_en_q;
  assign wr_idx = wr_idx_q;
  assign wr_bits = wr_bits_q;
  assign wr_mask = wr_mask_q;

endmodule
