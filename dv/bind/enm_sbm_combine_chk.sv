module enm_sbm_combine_chk
  import enm_pkg::*;
#(
    parameter int unsigned MaxOpen   = 4,
    parameter int unsigned MaxCycles = 4 * NumPositions
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic [BufW-1:0] start_buf,
    input logic [IncW-1:0] start_inc,
    input logic done,
    input logic stage_rd_en,
    input logic ram_req,
    input logic ram_we,
    input logic [SoftAddrW-1:0] ram_addr,
    input logic ram_gnt,
    input logic ram_rvalid,
    input logic [$clog2(MaxOpen+1)-1:0] open_words,
    input logic [$clog2(MaxOpen+1)-1:0] fifo_count,
    input logic word_expected
);

  localparam int unsigned CycleW = $clog2(MaxCycles + 1);

  logic active;
  logic [SoftAddrW-1:0] low_addr;
  logic [CycleW-1:0] elapsed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active  <= 1'b0;
      elapsed <= '0;
    end else if (start) begin
      active   <= 1'b1;
      elapsed  <= '0;
      low_addr <= SoftAddrW'(start_buf) * SoftAddrW'(WordsPerBuf);
    end else if (done) begin
      active <= 1'b0;
    end else if (active && (elapsed != CycleW'(MaxCycles))) begin
      elapsed <= elapsed + 1'b1;
    end
  end

  // start and done
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !active);

  a_start_inc :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> start_inc < IncW'(NumIncs));

  a_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> active);

  a_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> elapsed < CycleW'(MaxCycles));

  // no traffic while idle
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !active |-> !ram_req && !stage_rd_en);

  // every access stays inside the buffer of the combine in progress
  a_write_range :
  assert property (@(posedge clk) disable iff (!rst_n) active && ram_req && ram_we |->
      (ram_addr >= low_addr) && (ram_addr <= low_addr + SoftAddrW'(WordsUsed - 1)));

  a_read_range :
  assert property (@(posedge clk) disable iff (!rst_n) active && ram_req && !ram_we |->
      (ram_addr >= low_addr) && (ram_addr <= low_addr + SoftAddrW'(WordsUsed - 1)));

  // word queue and read return
  a_open_limit :
  assert property (@(posedge clk) disable iff (!rst_n) open_words <= ($bits(open_words))'(MaxOpen));

  // queued words are always open words
  a_fifo_limit :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= open_words);

  a_word_return :
  assert property (@(posedge clk) disable iff (!rst_n) ram_rvalid == word_expected);

  a_grant_request :
  assert property (@(posedge clk) disable iff (!rst_n) ram_gnt |-> ram_req);

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> open_words == '0 && fifo_count == '0);

endmodule

bind enm_sbm_combine enm_sbm_combine_chk #(
    .MaxOpen(MaxOpen)
) u_combine_chk (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .start_buf(start_buf),
    .start_inc(start_inc),
    .done(done),
    .stage_rd_en(stage_rd_en),
    .ram_req(ram_req),
    .ram_we(ram_we),
    .ram_addr(ram_addr),
    .ram_gnt(ram_gnt),
    .ram_rvalid(ram_rvalid),
    .open_words(open_words),
    .fifo_count(fifo_count),
    .word_expected(pipe_valid[RamRdLatency-1] && pipe_new_word[RamRdLatency-1])
);
