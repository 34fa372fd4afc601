module steer_probe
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
    input logic [PairW-1:0] delay_pair,

    // the pass tracking of the unit
    output logic running,
    output logic [PassAgeW-1:0] pass_age,
    output logic pass_left
);

  enm_bf_ctrl_if ctrl ();
  enm_bf_pass_if pass ();
  enm_bf_tap_if tap ();

  assign ctrl.commit = commit;
  assign ctrl.beam_mask = beam_mask;
  assign ctrl.chan_mask = chan_mask;
  assign ctrl.tbl_wr = tbl_wr;
  assign ctrl.tbl_rd = tbl_rd;
  assign ctrl.tbl_addr = tbl_addr;
  assign ctrl.tbl_wdata = tbl_wdata;
  assign pass.running = pass_running;
  assign tap.rd_en = rd_en;
  assign tap.rd_bank = rd_bank;
  assign tap.rd_addr = rd_addr;
  assign tap.delay_pair = delay_pair;

  enm_bf_steer u_steer (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl.steer),
      .pass(pass.steer),
      .tap(tap.steer)
  );

  assign running = u_steer.running_q;
  assign pass_age = u_steer.pass_age;
  assign pass_left = u_steer.pass_left;

endmodule
