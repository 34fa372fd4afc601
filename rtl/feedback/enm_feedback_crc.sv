module enm_feedback_crc
  import enm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    enm_cand_if.checker_side cand,
    enm_release_if.feedback  release_out,

    // payload buffer write
    output logic                            pay_we,
    output logic [$clog2(PayloadWords)-1:0] pay_index,
    output logic [               WordW-1:0] pay_data
);

  localparam logic [CandWordIdxW-1:0] CrcWordIndex = CandWordIdxW'(CandWords - 1);

  logic [CrcBits-1:0] crc_q;
  logic [CrcBits-1:0] crc_start;
  logic [CrcBits-1:0] crc_next;
  logic crc_word;

  logic verdict_valid_q;
  logic verdict_pass_q;

  logic release_valid_q;
  logic release_pass_q;
  logic [RankW-1:0] release_rank_q;

  // crc over one word, lsb first
  assign crc_word  = cand.word_index == CrcWordIndex;
  assign crc_start = (cand.word_index == '0) ? CrcInit : crc_q;

  always_comb begin
    logic feedback;
    crc_next = crc_start;
    for (int unsigned bit_index = 0; bit_index < WordW; bit_index++) begin
      if (!crc_word || bit_index < CrcBits) begin
        feedback = crc_next[CrcBits-1] ^ cand.word_data[bit_index];
        crc_next = {crc_next[CrcBits-2:0], 1'b0} ^ (feedback ? CrcPoly : '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crc_q <= CrcInit;
    end else if (cand.word_valid) begin
      crc_q <= crc_next;
    end
  end

  // verdict
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict_valid_q <= 1'b0;
      verdict_pass_q  <= 1'b0;
    end else begin
      verdict_valid_q <= cand.word_valid && cand.word_last;
      verdict_pass_q  <= crc_next == '0;
    end
  end

  assign cand.crc_valid = verdict_valid_q;
  assign cand.crc_pass  = verdict_pass_q;

  // outcome to the manager
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
      release_pass_q  <= 1'b0;
      release_rank_q  <= '0;
    end else if (cand.word_valid && cand.word_last && (crc_next == '0 || cand.final_cand)) begin
      release_valid_q <= 1'b1;
      release_pass_q  <= crc_next == '0;
      release_rank_q  <= cand.rank;
    end else if (release_out.ready) begin
      release_valid_q <= 1'b0;
    end
  end

  assign release_out.valid = release_valid_q;
  assign release_out.pass  = release_pass_q;
  assign release_out.rank  = release_rank_q;

  // payload capture
  assign pay_we    = cand.word_valid && cand.word_index < CandWordIdxW'(PayloadWords);
  assign pay_index = cand.word_index[$clog2(PayloadWords)-1:0];
  assign pay_data  = cand.word_data;

endmodule
