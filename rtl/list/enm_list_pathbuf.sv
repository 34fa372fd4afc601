module enm_list_pathbuf
  import enm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // lane of the path being traced
    input logic path_begin,
    input logic [RankW-1:0] path_lane,
    input logic [StepW-1:0] path_top,
    input logic [RankW-1:0] path_parent,

    // decoded bits in descending step order
    input logic bit_valid,
    input logic [StepW-1:0] bit_step,
    input logic bit_value,

    input  logic present_start,
    output logic present_done,

    output logic word_valid,
    output logic [WordW-1:0] word_data,
    output logic [CandWordIdxW-1:0] word_index,
    output logic word_last,
    output logic [RankW-1:0] rank,
    output logic final_cand
);

  localparam int unsigned NumLanes = ListSize;
  localparam int unsigned BitW = $clog2(WordW);
  localparam int unsigned LaneAddrW = $clog2(CandWords);
  localparam logic [CandWordIdxW-1:0] LastWord = CandWordIdxW'(CandWords - 1);
  localparam logic [RankW-1:0] LastLane = RankW'(NumLanes - 1);
  localparam logic [WordW-1:0] CrcWordMask = {{(WordW - CrcBits) {1'b0}}, {CrcBits{1'b1}}};

  // lane ownership
  logic [NumLanes-1:0][StepW-1:0] lane_top_q;
  logic [NumLanes-1:0][RankW-1:0] lane_parent_q;
  logic [RankW-1:0] write_lane_q;

  // ancestor chain of the new path, the path itself first
  logic [NumLanes-1:0][RankW-1:0] chain_lane;
  logic [NumLanes-1:0][StepW-1:0] chain_top;
  logic [NumLanes-1:0][RankW-1:0] chain_lane_q;
  logic [NumLanes-1:0][CandWordIdxW-1:0] chain_word_q;
  logic [NumLanes-1:0][WordW-1:0] chain_bits_q;
  logic [NumLanes-1:0] chain_member;

  always_comb begin
    logic [RankW-1:0] link;
    link = path_lane;
    for (int unsigned m = 0; m < NumLanes; m++) begin
      chain_lane[m] = link;
      link = (link == path_lane) ? path_parent : lane_parent_q[link];
    end
  end

  always_comb begin
    for (int unsigned m = 0; m < NumLanes; m++) begin
      chain_top[m] = (chain_lane[m] == path_lane) ? path_top : lane_top_q[chain_lane[m]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_top_q <= '0;
      lane_parent_q <= '0;
      write_lane_q <= '0;
      chain_lane_q <= '0;
      chain_word_q <= '0;
      chain_bits_q <= '0;
    end else if (path_begin) begin
      lane_top_q[path_lane] <= path_top;
      lane_parent_q[path_lane] <= path_parent;
      write_lane_q <= path_lane;
      chain_lane_q <= chain_lane;
      for (int unsigned m = 0; m < NumLanes; m++) begin
        chain_word_q[m] <= CandWordIdxW'(chain_top[m][StepW-1:BitW]);
        for (int unsigned b = 0; b < WordW; b++) begin
          chain_bits_q[m][b] <= (BitW'(b) <= chain_top[m][BitW-1:0]);
        end
      end
    end
  end

  always_comb begin
    chain_member = '0;
    for (int unsigned m = 0; m < NumLanes; m++) begin
      chain_member[chain_lane_q[m]] = 1'b1;
    end
  end

  // word assembly
  logic [WordW-2:0] assembly_q;
  logic [WordW-1:0] assembly_next;
  logic write_en;

  // bits above the first, partial word of a path are stale, and no owner mask selects them
  assign assembly_next = {assembly_q, bit_value};
  assign write_en = bit_valid && (bit_step[BitW-1:0] == '0);

  always_ff @(posedge clk) begin
    if (bit_valid) begin
      assembly_q <= assembly_next[WordW-2:0];
    end
  end

  // read sequencing
  logic reading_q;
  logic [CandWordIdxW-1:0] read_word_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading_q   <= 1'b0;
      read_word_q <= '0;
    end else if (present_start) begin
      reading_q   <= 1'b1;
      read_word_q <= '0;
    end else if (reading_q) begin
      reading_q   <= (read_word_q != LastWord);
      read_word_q <= read_word_q + 1'b1;
    end
  end

  assign present_done = reading_q && (read_word_q == LastWord);

  // lanes
  logic [LaneAddrW-1:0] lane_addr;
  logic [NumLanes-1:0][WordW-1:0] lane_rdata;

  assign lane_addr = write_en ? LaneAddrW'(bit_step[StepW-1:BitW]) : read_word_q;

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    logic lane_write;
    logic lane_en;

    assign lane_write = write_en && (write_lane_q == RankW'(unsigned'(l)));
    assign lane_en = lane_write || (reading_q && chain_member[l]);

    enm_ram_sp #(
        .Words(CandWords),
        .Width(WordW)
    ) u_lane (
        .clk(clk),
        .en(lane_en),
        .we(write_en),
        .addr(lane_addr),
        .wdata(assembly_next),
        .rdata(lane_rdata[l])
    );
  end

  // owned bits of the read word, per chain position
  logic [NumLanes-1:0][WordW-1:0] owned;

  always_comb begin
    for (int unsigned m = 0; m < NumLanes; m++) begin
      if (read_word_q < chain_word_q[m]) begin
        owned[m] = '1;
      end else if (read_word_q == chain_word_q[m]) begin
        owned[m] = chain_bits_q[m];
      end else begin
        owned[m] = '0;
      end
    end
  end

  // first chain position owning a bit picks its lane
  logic [NumLanes-1:0][WordW-1:0] owned_q;
  logic [NumLanes-1:0][WordW-1:0] select;
  logic [WordW-1:0] claimed;
  logic [NumLanes-1:0][WordW-1:0] select_q;
  logic [WordW-1:0] word;

  always_comb begin
    select  = '0;
    claimed = '0;
    for (int unsigned m = 0; m < NumLanes; m++) begin
      select[chain_lane_q[m]] = select[chain_lane_q[m]] | (owned_q[m] & ~claimed);
      claimed = claimed | owned_q[m];
    end
  end

  always_comb begin
    word = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      word = word | (select_q[l] & lane_rdata[l]);
    end
  end

  // pipeline aligned to the lane read latency
  logic [RamRdLatency:0] stage_valid_q;
  logic [RamRdLatency:0][CandWordIdxW-1:0] stage_word_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[RamRdLatency-1:0], reading_q};
    end
  end

  always_ff @(posedge clk) begin
    stage_word_q[0] <= read_word_q;
    for (int unsigned s = 1; s <= RamRdLatency; s++) begin
      stage_word_q[s] <= stage_word_q[s-1];
    end
    owned_q <= owned;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      select_q[l] <= (stage_word_q[0] == LastWord) ? (select[l] & CrcWordMask) : select[l];
    end
    word_data <= word;
  end

  assign word_valid = stage_valid_q[RamRdLatency];
  assign word_index = stage_word_q[RamRdLatency];
  assign word_last = word_valid && (word_index == LastWord);

  // the lane stays put until the next path begins, after the verdict
  assign rank = write_lane_q;
  assign final_cand = (write_lane_q == LastLane);

endmodule
