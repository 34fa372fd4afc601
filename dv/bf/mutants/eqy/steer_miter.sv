module steer_miter
  import enm_bf_pkg::*;
#(
    parameter int unsigned PassAgeW = $clog2(PassCycles)
) (
    input logic clk,
    input logic rst_n,
    input logic commit,
    input logic [Beams-1:0] beam_mask,
    input logic [Channels-1:0] chan_mask,
    input logic tbl_wr,
    input logic tbl_rd,
    input logic [PairW-1:0] tbl_addr,
    input entry_t tbl_wdata,
    input logic pass_running,
    input logic rd_en,
    input logic rd_bank,
    input logic [TapAddrW-1:0] rd_addr,
    input logic [PairW-1:0] delay_pair
);

  logic gold_running;
  logic gate_running;
  logic [PassAgeW-1:0] gold_age;
  logic [PassAgeW-1:0] gate_age;
  logic gold_left;
  logic gate_left;

  steer_gold u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .commit(commit),
      .beam_mask(beam_mask),
      .chan_mask(chan_mask),
      .tbl_wr(tbl_wr),
      .tbl_rd(tbl_rd),
      .tbl_addr(tbl_addr),
      .tbl_wdata(tbl_wdata),
      .pass_running(pass_running),
      .rd_en(rd_en),
      .rd_bank(rd_bank),
      .rd_addr(rd_addr),
      .delay_pair(delay_pair),
      .running(gold_running),
      .pass_age(gold_age),
      .pass_left(gold_left)
  );

  steer_gate u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .commit(commit),
      .beam_mask(beam_mask),
      .chan_mask(chan_mask),
      .tbl_wr(tbl_wr),
      .tbl_rd(tbl_rd),
      .tbl_addr(tbl_addr),
      .tbl_wdata(tbl_wdata),
      .pass_running(pass_running),
      .rd_en(rd_en),
      .rd_bank(rd_bank),
      .rd_addr(rd_addr),
      .delay_pair(delay_pair),
      .running(gate_running),
      .pass_age(gate_age),
      .pass_left(gate_left)
  );

  // both copies power up in the same state
  logic first_q;

  initial first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      a_same_start : assume ((gold_running == gate_running) && (gold_age == gate_age));
    end
  end

  // After any clock edge a nonzero age implies a pass seen running last cycle, so running_q
  // is read only where it is 1 in both copies.
  always_comb begin
    a_left : assert (gold_left == gate_left);
    a_age : assert (gold_age == gate_age);
    if (!first_q) begin
      a_running : assert ((gold_age == '0) || (gold_running && gate_running));
    end
  end

endmodule
