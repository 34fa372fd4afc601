module enm_ingest_chk
  import enm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic tvalid,
    input logic tready,
    input logic tstart,
    input logic tlast,
    input logic body_last,
    input logic admit,
    input logic desc_valid,
    input logic desc_ready,
    input logic [LinkW+ProcW+SeqW+IncW+1:0] desc_fields,
    input logic desc_pending,
    input logic rd_en,
    input logic rd_bank,
    input logic bank_free,
    input logic [NumStageBanks-1:0] bank_held,
    input logic [NumStageBanks-1:0] bank_write,
    input logic [1:0] malformed_backlog
);

  // stream side
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !tready);

  a_last_admitted :
  assert property (@(posedge clk) disable iff (!rst_n)
      tvalid && tready && !tstart && tlast && body_last |-> admit && !desc_pending);

  // descriptor handshake
  a_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid && !desc_ready |=> desc_valid);

  a_desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid && !desc_ready |=> $stable(
      desc_fields
  ));

  a_desc_pending :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> desc_pending);

  // banks
  a_free_held :
  assert property (@(posedge clk) disable iff (!rst_n) bank_free |-> |bank_held);

  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> bank_held[rd_bank]);

  a_read_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> !bank_write[rd_bank]);

  a_malformed_backlog :
  assert property (@(posedge clk) disable iff (!rst_n) malformed_backlog <= 2'd2);

endmodule

bind enm_ingest enm_ingest_chk u_ingest_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tvalid(s_llr.tvalid),
    .tready(s_llr.tready),
    .tstart(beat_start),
    .tlast(s_llr.tlast),
    .body_last((rx_state == RxBody) && at_last),
    .admit(burst.admit),
    .desc_valid(burst.desc_valid),
    .desc_ready(burst.desc_ready),
    .desc_fields({
      burst.desc_link,
      burst.desc_proc,
      burst.desc_seq,
      burst.desc_inc,
      burst.desc_erased,
      burst.desc_bank
    }),
    .desc_pending(desc_pending),
    .rd_en(burst.rd_en),
    .rd_bank(burst.rd_bank),
    .bank_free(burst.bank_free),
    .bank_held(bank_held),
    .bank_write({write_valid && write_bank, write_valid && !write_bank}),
    .malformed_backlog(malformed_backlog)
);
