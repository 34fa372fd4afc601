module enm_bf_steer_chk
  import enm_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic commit,
    input logic tbl_wr,
    input logic tbl_rd,
    input logic tbl_rd_valid,
    input logic commit_pending,
    input logic bank_valid,
    input logic ev_commit_done,
    input logic running,
    input logic swap,
    input logic active_bank,
    input logic rd_en,
    input logic rd_bank,
    input logic word_we,
    input logic write_bank,
    input logic load_pair,
    input logic next_valid
);

  localparam int unsigned SinceW = GenCountW + 1;
  localparam int unsigned WordCountW = TapAddrW + 1;

  // requests from control
  a_commit_idle :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> !$past(commit_pending));

  a_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_wr |-> !commit_pending);

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) !(tbl_wr && tbl_rd));

  // table reads answered two cycles later, also during generation
  logic [1:0] read_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_age <= '0;
    end else begin
      read_age <= {read_age[0], tbl_rd};
    end
  end

  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_rd_valid == read_age[1]);

  // bank ownership
  a_write_inactive :
  assert property (@(posedge clk) disable iff (!rst_n) word_we |-> write_bank != active_bank);

  a_read_not_written :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en && word_we |-> rd_bank != write_bank);

  a_read_active_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_en && commit_pending |-> rd_bank == active_bank);

  a_write_pending :
  assert property (@(posedge clk) disable iff (!rst_n) word_we |-> commit_pending);

  // swap
  a_swap_idle :
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> !running);

  a_swap_pending :
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> commit_pending);

  a_swap_event :
  assert property (@(posedge clk) disable iff (!rst_n) ev_commit_done == swap);

  a_swap_flips :
  assert property (@(posedge clk) disable iff (!rst_n) swap |=> active_bank != $past(active_bank));

  a_bank_held :
  assert property (@(posedge clk) disable iff (!rst_n) !swap |=> $stable(active_bank));

  a_swap_ends_pending :
  assert property (@(posedge clk) disable iff (!rst_n) swap |=> !commit_pending);

  a_pending_held :
  assert property (@(posedge clk) disable iff (!rst_n) commit_pending && !swap |=> commit_pending);

  a_pending_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(commit_pending) |-> commit);

  a_commit_pending :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> commit_pending);

  a_valid_set :
  assert property (@(posedge clk) disable iff (!rst_n) swap |=> bank_valid);

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) bank_valid |=> bank_valid);

  a_valid_rise :
  assert property (@(posedge clk) disable iff (!rst_n) !bank_valid && !swap |=> !bank_valid);

  a_reset_state :
  assert property (@(posedge clk) !rst_n |=> !bank_valid && !active_bank && !swap && !word_we);

  // generation count, from the COMMIT access phase one cycle before the pulse
  logic [SinceW-1:0] since;
  logic [WordCountW-1:0] words;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since <= '0;
      words <= '0;
    end else if (commit) begin
      since <= SinceW'(2);
      words <= '0;
    end else begin
      if (commit_pending && since != '1) begin
        since <= since + 1'b1;
      end
      if (word_we) begin
        words <= words + 1'b1;
      end
    end
  end

  a_swap_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> since >= SinceW'(GenCycles));

  a_swap_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_pending && !commit && since >= SinceW'(GenCycles) && !$past(
      running
  ) |-> swap);

  a_words_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_pending && !commit && since == SinceW'(GenCycles) |-> words == WordCountW'(TapBankWords));

  a_words_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) word_we |-> since < SinceW'(GenCycles));

  // the generator's schedule never waits for its table fetch
  a_fetch_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) load_pair |-> next_valid);

endmodule

bind enm_bf_steer enm_bf_steer_chk u_steer_chk (
    .clk(clk),
    .rst_n(rst_n),
    .commit(ctrl.commit),
    .tbl_wr(ctrl.tbl_wr),
    .tbl_rd(ctrl.tbl_rd),
    .tbl_rd_valid(ctrl.tbl_rd_valid),
    .commit_pending(ctrl.commit_pending),
    .bank_valid(ctrl.bank_valid),
    .ev_commit_done(ctrl.ev_commit_done),
    .running(pass.running),
    .swap(tap.swap),
    .active_bank(tap.active_bank),
    .rd_en(tap.rd_en),
    .rd_bank(tap.rd_bank),
    .word_we(word_we),
    .write_bank(write_bank),
    .load_pair(load_pair),
    .next_valid(next_valid)
);
