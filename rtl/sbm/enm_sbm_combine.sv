module enm_sbm_combine
  import enm_pkg::*;
  import enm_code_pkg::*;
#(
    parameter int unsigned MaxOpen = 4
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic [BufW-1:0] start_buf,
    input logic [IncW-1:0] start_inc,
    input logic start_first,
    input logic start_bank,
    output logic busy,
    output logic done,

    output logic stage_rd_en,
    output logic stage_rd_bank,
    output logic [StageAddrW-1:0] stage_rd_index,
    input logic signed [LlrW-1:0] stage_rd_data,

    output logic ram_req,
    output logic ram_we,
    output logic [SoftAddrW-1:0] ram_addr,
    output logic [SoftWordW-1:0] ram_wdata,
    input logic ram_gnt,
    input logic ram_rvalid,
    input logic [SoftWordW-1:0] ram_rdata
);

  localparam int unsigned LaneW = $clog2(LlrsPerWord);
  localparam int unsigned OffsetW = LaneW + 2;
  localparam int unsigned OpenW = $clog2(MaxOpen + 1);
  localparam int unsigned FifoPtrW = $clog2(MaxOpen);
  localparam int unsigned ElemPipe = RamRdLatency + 1;
  localparam int unsigned UsedBits = LlrsPerWord * LlrW;

  // tables are padded to the full index range
  typedef logic [2**PatternW-1:0][PatternW-1:0] gap_table_t;
  typedef logic [2**IncW-1:0][PatternW-1:0] first_table_t;

  // distance from each pattern position to the next one of the same increment
  function automatic gap_table_t next_gap_table();
    gap_table_t table_out;
    table_out = '0;
    for (int unsigned q = 0; q < PeriodPositions; q++) begin
      logic found;
      found = 1'b0;
      table_out[q] = PatternW'(PeriodPositions);
      for (int unsigned d = 1; d < PeriodPositions; d++) begin
        if (!found && (PunctInc[(q+d)%PeriodPositions] == PunctInc[q])) begin
          table_out[q] = PatternW'(d);
          found = 1'b1;
        end
      end
    end
    return table_out;
  endfunction

  function automatic first_table_t first_position_table();
    first_table_t table_out;
    table_out = '0;
    for (int unsigned k = 0; k < NumIncs; k++) begin
      logic found;
      found = 1'b0;
      table_out[k] = '0;
      for (int unsigned q = 0; q < PeriodPositions; q++) begin
        if (!found && (PunctInc[q] == IncW'(k))) begin
          table_out[k] = PatternW'(q);
          found = 1'b1;
        end
      end
    end
    return table_out;
  endfunction

  // next pattern position of the same increment, and the gap after that one
  function automatic gap_table_t next_position_table(input gap_table_t gaps);
    gap_table_t table_out;
    table_out = '0;
    for (int unsigned q = 0; q < PeriodPositions; q++) begin
      table_out[q] = PatternW'((q + 32'(gaps[q])) % PeriodPositions);
    end
    return table_out;
  endfunction

  function automatic gap_table_t following_gap_table(input gap_table_t gaps,
                                                     input gap_table_t nexts);
    gap_table_t table_out;
    table_out = '0;
    for (int unsigned q = 0; q < PeriodPositions; q++) begin
      table_out[q] = gaps[nexts[q]];
    end
    return table_out;
  endfunction

  typedef logic [2**IncW-1:0][LenW-1:0] len_table_t;

  function automatic len_table_t len_table();
    len_table_t table_out;
    table_out = '0;
    for (int unsigned k = 0; k < NumIncs; k++) begin
      table_out[k] = IncLen[k];
    end
    return table_out;
  endfunction

  localparam gap_table_t NextGap = next_gap_table();
  localparam gap_table_t NextPosition = next_position_table(NextGap);
  localparam gap_table_t FollowingGap = following_gap_table(NextGap, NextPosition);
  localparam first_table_t FirstPosition = first_position_table();
  localparam len_table_t LenTable = len_table();

  // the buffer base is formed by two shifts
  if (WordsPerBuf != 320) begin : g_base_check
    $error("enm_sbm_combine: buffer base assumes 320 words a buffer");
  end

  // a step crosses at most three word boundaries
  if (PeriodPositions + LlrsPerWord - 1 >= 4 * LlrsPerWord) begin : g_step_check
    $error("enm_sbm_combine: pattern gap too long for the word step");
  end

  if (MaxOpen < 2 || (MaxOpen & (MaxOpen - 1)) != 0) begin : g_open_check
    $error("enm_sbm_combine: MaxOpen must be a power of two");
  end

  // word step and slot of a mother offset below four words
  function automatic logic [1:0] word_step(input logic [OffsetW-1:0] offset);
    if (offset >= OffsetW'(3 * LlrsPerWord)) begin
      return 2'd3;
    end else if (offset >= OffsetW'(2 * LlrsPerWord)) begin
      return 2'd2;
    end else if (offset >= OffsetW'(LlrsPerWord)) begin
      return 2'd1;
    end
    return 2'd0;
  endfunction

  function automatic logic [LaneW-1:0] word_slot(input logic [OffsetW-1:0] offset,
                                                 input logic [1:0] step);
    logic [OffsetW-1:0] sub;
    case (step)
      2'd0: sub = '0;
      2'd1: sub = OffsetW'(LlrsPerWord);
      2'd2: sub = OffsetW'(2 * LlrsPerWord);
      default: sub = OffsetW'(3 * LlrsPerWord);
    endcase
    return LaneW'(offset - sub);
  endfunction

  // walker over the increment's mother positions
  logic walk_active;
  logic walk_new_word;
  logic first_mode;
  logic walk_bank;
  logic [PatternW-1:0] walk_pattern;
  logic [PatternW-1:0] walk_gap;
  logic [LaneW-1:0] walk_slot;
  logic [SoftAddrW-1:0] walk_addr;
  logic [StageAddrW-1:0] walk_index;
  logic [StageAddrW-1:0] walk_last_index;
  logic walk_last;
  logic walk_step;

  logic read_req;
  logic read_gnt;
  logic write_req;
  logic write_gnt;
  logic [OpenW-1:0] open_words;

  logic [OffsetW-1:0] offset_sum;
  logic [1:0] offset_step;

  logic [SoftAddrW-1:0] buf_base;
  logic [OffsetW-1:0] first_offset;
  logic [1:0] first_step;
  logic [LenW-1:0] start_len;

  assign walk_last = walk_index == walk_last_index;
  assign read_req = walk_active && walk_new_word && (open_words < OpenW'(MaxOpen));
  assign read_gnt = read_req && ram_gnt;
  assign walk_step = walk_active && (!walk_new_word || read_gnt);

  assign offset_sum = OffsetW'(walk_slot) + OffsetW'(walk_gap);
  assign offset_step = word_step(offset_sum);

  // 320 b = 256 b + 64 b
  assign buf_base = (SoftAddrW'(start_buf) << 8) + (SoftAddrW'(start_buf) << 6);
  assign first_offset = OffsetW'(FirstPosition[start_inc]);
  assign first_step = word_step(first_offset);
  assign start_len = LenTable[start_inc];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_active <= 1'b0;
    end else if (start) begin
      walk_active <= 1'b1;
    end else if (walk_step && walk_last) begin
      walk_active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      walk_new_word <= 1'b1;
      first_mode <= start_first;
      walk_bank <= start_bank;
      walk_pattern <= FirstPosition[start_inc];
      walk_gap <= NextGap[FirstPosition[start_inc]];
      walk_slot <= word_slot(first_offset, first_step);
      walk_addr <= buf_base + SoftAddrW'(first_step);
      walk_index <= '0;
      walk_last_index <= StageAddrW'(start_len - 1'b1);
    end else if (walk_step) begin
      walk_new_word <= offset_step != 2'd0;
      walk_pattern <= NextPosition[walk_pattern];
      walk_gap <= FollowingGap[walk_pattern];
      walk_slot <= word_slot(offset_sum, offset_step);
      walk_addr <= walk_addr + SoftAddrW'(offset_step);
      walk_index <= walk_index + 1'b1;
    end
  end

  assign stage_rd_en = walk_step;
  assign stage_rd_bank = walk_bank;
  assign stage_rd_index = walk_index;

  // element pipeline, staging and word data land in the last stage
  logic [ElemPipe-1:0] pipe_valid;
  logic [ElemPipe-1:0] pipe_new_word;
  logic [ElemPipe-1:0] pipe_last;
  logic [ElemPipe-1:0][LaneW-1:0] pipe_slot;
  logic [ElemPipe-1:0][SoftAddrW-1:0] pipe_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid <= {pipe_valid[ElemPipe-2:0], walk_step};
    end
  end

  always_ff @(posedge clk) begin
    pipe_new_word[0] <= walk_new_word;
    pipe_last[0] <= walk_last;
    pipe_slot[0] <= walk_slot;
    pipe_addr[0] <= walk_addr;
    for (int unsigned i = 1; i < ElemPipe; i++) begin
      pipe_new_word[i] <= pipe_new_word[i-1];
      pipe_last[i] <= pipe_last[i-1];
      pipe_slot[i] <= pipe_slot[i-1];
      pipe_addr[i] <= pipe_addr[i-1];
    end
  end

  // register both read ports before the merge arithmetic
  logic signed [LlrW-1:0] elem_llr;
  logic [SoftWordW-1:0] word_in;

  always_ff @(posedge clk) begin
    elem_llr <= stage_rd_data;
    if (ram_rvalid) begin
      word_in <= ram_rdata;
    end
  end

  // merge
  logic merge_valid;
  logic merge_new_word;
  logic merge_last;
  logic [LaneW-1:0] merge_slot;
  logic [SoftAddrW-1:0] merge_addr;
  logic [SoftWordW-1:0] merge_base;
  logic signed [LlrW-1:0] merge_old;
  logic signed [LlrW:0] merge_sum;
  logic signed [LlrW-1:0] merge_value;
  logic [SoftWordW-1:0] merge_word;

  logic cur_valid;
  logic [SoftWordW-1:0] cur_word;
  logic [SoftAddrW-1:0] cur_addr;
  logic flush_pending;
  logic drain;

  assign merge_valid = pipe_valid[ElemPipe-1];
  assign merge_new_word = pipe_new_word[ElemPipe-1];
  assign merge_last = pipe_last[ElemPipe-1];
  assign merge_slot = pipe_slot[ElemPipe-1];
  assign merge_addr = pipe_addr[ElemPipe-1];

  assign merge_base = merge_new_word ? word_in : cur_word;
  assign merge_sum = (LlrW + 1)'(merge_old) + (LlrW + 1)'(elem_llr);

  always_comb begin
    merge_old = '0;
    for (int unsigned i = 0; i < LlrsPerWord; i++) begin
      if (merge_slot == LaneW'(i)) begin
        merge_old = $signed(merge_base[i*LlrW+:LlrW]);
      end
    end
  end

  always_comb begin
    if (first_mode) begin
      merge_value = elem_llr;
    end else if (merge_sum > (LlrW + 1)'(LlrMax)) begin
      merge_value = LlrW'(LlrMax);
    end else if (merge_sum < -(LlrW + 1)'(LlrMax)) begin
      merge_value = -LlrW'(LlrMax);
    end else begin
      merge_value = LlrW'(merge_sum);
    end
  end

  always_comb begin
    merge_word = '0;
    for (int unsigned i = 0; i < LlrsPerWord; i++) begin
      merge_word[i*LlrW+:LlrW] = (merge_slot == LaneW'(i)) ? $unsigned(merge_value) :
          merge_base[i*LlrW+:LlrW];
    end
  end

  // write queue, it only holds open words and never fills
  logic [MaxOpen-1:0][SoftWordW-1:0] fifo_data;
  logic [MaxOpen-1:0][SoftAddrW-1:0] fifo_addr;
  logic [FifoPtrW-1:0] fifo_head;
  logic [FifoPtrW-1:0] fifo_tail;
  logic [OpenW-1:0] fifo_count;
  logic push_word;
  logic push_flush;
  logic push;
  logic [SoftWordW-1:0] push_data;
  logic [SoftAddrW-1:0] push_addr;

  assign push_word = merge_valid && merge_new_word && cur_valid;
  assign push_flush = flush_pending;
  assign push = push_word || push_flush;
  assign push_data = cur_word;
  assign push_addr = cur_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_valid <= 1'b0;
    end else if (merge_valid) begin
      cur_valid <= 1'b1;
    end else if (push_flush) begin
      cur_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_valid) begin
      cur_word <= merge_word;
      if (merge_new_word) begin
        cur_addr <= merge_addr;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_pending <= 1'b0;
      drain <= 1'b0;
    end else if (merge_valid && merge_last) begin
      flush_pending <= 1'b1;
    end else if (push_flush) begin
      flush_pending <= 1'b0;
      drain <= 1'b1;
    end else if (done) begin
      drain <= 1'b0;
    end
  end

  // reads go first, the queue absorbs the writes
  assign write_req = (fifo_count != '0) && !read_req;
  assign write_gnt = write_req && ram_gnt;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_head  <= '0;
      fifo_tail  <= '0;
      fifo_count <= '0;
    end else begin
      if (push) begin
        fifo_tail <= fifo_tail + 1'b1;
      end
      if (write_gnt) begin
        fifo_head <= fifo_head + 1'b1;
      end
      fifo_count <= fifo_count + OpenW'(push) - OpenW'(write_gnt);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      fifo_data[fifo_tail] <= push_data;
      fifo_addr[fifo_tail] <= push_addr;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_words <= '0;
    end else begin
      open_words <= open_words + OpenW'(read_gnt) - OpenW'(write_gnt);
    end
  end

  // ram request
  assign ram_req = read_req || write_req;
  assign ram_we = write_req;
  assign ram_addr = read_req ? walk_addr : fifo_addr[fifo_head];
  assign ram_wdata = {{(SoftWordW - UsedBits) {1'b0}}, fifo_data[fifo_head][UsedBits-1:0]};

  // done after the grant of the last write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= drain && !done && write_gnt && (fifo_count == OpenW'(1'b1));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
    end else if (start) begin
      busy <= 1'b1;
    end else if (done) begin
      busy <= 1'b0;
    end
  end

endmodule
