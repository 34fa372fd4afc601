// list extension to feedback: candidates in step order and their crc verdicts
interface enm_cand_if;
  import enm_pkg::*;

  // 33 words a candidate, word 32 holds crc bits in [23:0]
  logic word_valid;
  logic [WordW-1:0] word_data;
  logic [CandWordIdxW-1:0] word_index;
  logic word_last;
  logic [RankW-1:0] rank;
  logic final_cand;

  // verdict after the last word of each candidate
  logic crc_valid;
  logic crc_pass;

  modport list(
      output word_valid,
      output word_data,
      output word_index,
      output word_last,
      output rank,
      output final_cand,
      input crc_valid,
      input crc_pass
  );

  modport checker_side(
      input word_valid,
      input word_data,
      input word_index,
      input word_last,
      input rank,
      input final_cand,
      output crc_valid,
      output crc_pass
  );

  modport monitor(
      input word_valid,
      input word_data,
      input word_index,
      input word_last,
      input rank,
      input final_cand,
      input crc_valid,
      input crc_pass
  );

endinterface
