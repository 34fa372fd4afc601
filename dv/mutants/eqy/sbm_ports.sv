module sbm_ports
  import enm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic desc_valid,
    output logic desc_ready,
    input logic [LinkW-1:0] desc_link,
    input logic [ProcW-1:0] desc_proc,
    input logic [SeqW-1:0] desc_seq,
    input logic [IncW-1:0] desc_inc,
    input logic desc_erased,
    input logic desc_bank,
    output logic rd_en,
    output logic rd_bank,
    output logic [StageAddrW-1:0] rd_index,
    input logic signed [LlrW-1:0] rd_data,
    output logic bank_free,
    output logic admit,

    input logic soft_req_valid,
    output logic soft_req_ready,
    input logic [SoftAddrW-1:0] soft_req_addr,
    output logic soft_rsp_valid,
    output logic [SoftWordW-1:0] soft_rsp_data,

    output logic job_valid,
    input logic job_ready,
    output logic [BufW-1:0] job_buf_id,
    output logic [MaskW-1:0] job_mask,

    input logic release_valid,
    output logic release_ready,
    input logic release_pass,
    input logic [RankW-1:0] release_rank,

    output logic event_valid,
    output dec_hdr_t event_hdr,
    input logic event_room,

    input logic [CountW-1:0] max_tx,
    input logic [LifetimeW-1:0] lifetime,
    input logic [ShareW-1:0] share,
    input logic tick,
    output logic [BufW:0] pool_used,
    input logic flush_start,
    input logic [LinkW-1:0] flush_link,
    output logic flush_busy
);

  enm_burst_if burst_if ();
  enm_soft_rd_if soft_rd_if ();
  enm_job_if job_if ();
  enm_release_if release_if ();
  enm_event_if event_if ();
  enm_ctrl_if ctrl_if ();

  assign burst_if.desc_valid = desc_valid;
  assign desc_ready = burst_if.desc_ready;
  assign burst_if.desc_link = desc_link;
  assign burst_if.desc_proc = desc_proc;
  assign burst_if.desc_seq = desc_seq;
  assign burst_if.desc_inc = desc_inc;
  assign burst_if.desc_erased = desc_erased;
  assign burst_if.desc_bank = desc_bank;
  assign rd_en = burst_if.rd_en;
  assign rd_bank = burst_if.rd_bank;
  assign rd_index = burst_if.rd_index;
  assign burst_if.rd_data = rd_data;
  assign bank_free = burst_if.bank_free;
  assign admit = burst_if.admit;

  assign soft_rd_if.req_valid = soft_req_valid;
  assign soft_req_ready = soft_rd_if.req_ready;
  assign soft_rd_if.req_addr = soft_req_addr;
  assign soft_rsp_valid = soft_rd_if.rsp_valid;
  assign soft_rsp_data = soft_rd_if.rsp_data;

  assign job_valid = job_if.valid;
  assign job_if.ready = job_ready;
  assign job_buf_id = job_if.buf_id;
  assign job_mask = job_if.mask;

  assign release_if.valid = release_valid;
  assign release_ready = release_if.ready;
  assign release_if.pass = release_pass;
  assign release_if.rank = release_rank;

  assign event_valid = event_if.valid;
  assign event_hdr = event_if.hdr;
  assign event_if.room = event_room;

  assign ctrl_if.max_tx = max_tx;
  assign ctrl_if.lifetime = lifetime;
  assign ctrl_if.share = share;
  assign ctrl_if.tick = tick;
  assign pool_used = ctrl_if.pool_used;
  assign ctrl_if.flush_start = flush_start;
  assign ctrl_if.flush_link = flush_link;
  assign flush_busy = ctrl_if.flush_busy;

  enm_sbm u_sbm (
      .clk(clk),
      .rst_n(rst_n),
      .burst(burst_if),
      .soft_rd(soft_rd_if),
      .job(job_if),
      .release_in(release_if),
      .event_out(event_if),
      .ctrl(ctrl_if)
  );

endmodule
