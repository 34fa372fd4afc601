module enm_sbm_chk
  import enm_pkg::*;
  import enm_sbm_pkg::*;
#(
    parameter int unsigned PoolBufs   = NumBufs,
    parameter int unsigned TableWords = NumProcs,
    parameter int unsigned TableAddrW = $clog2(NumProcs),
    parameter int unsigned FreeBound  = 256
) (
    input logic clk,
    input logic rst_n,

    input logic desc_valid,
    input logic desc_ready,
    input logic [PidW+SeqW+IncW+1:0] desc_fields,
    input logic [IncW-1:0] desc_inc,
    input logic bank_free,
    input logic admit,
    input logic job_valid,
    input logic job_ready,
    input logic [BufW-1:0] job_buf,
    input logic [MaskW-1:0] job_mask,
    input logic release_valid,
    input logic release_ready,
    input logic event_valid,
    input dec_hdr_t event_hdr,

    input logic burst_busy,
    input logic decode_wait,
    input logic [PidW-1:0] cur_pid,
    input logic [BufW-1:0] cur_buf,

    input logic table_write,
    input logic [TableAddrW-1:0] table_addr,
    input logic write_active,
    input logic [BufW-1:0] write_buf,
    input logic decide_release,
    input pool_cmd_t cmd,
    input logic [PoolBufs-1:0] alloc,
    input logic [PoolBufs-1:0] locked,
    input logic [PoolBufs-1:0] reached,
    input logic [PoolBufs-1:0][PidW-1:0] owner,
    input logic [BufW:0] used,

    input logic ram_req,
    input logic ram_we,
    input logic ram_gnt,
    input logic [SoftAddrW-1:0] ram_addr
);

  localparam int unsigned BoundW = $clog2(FreeBound + 1);
  localparam int unsigned HolderW = $clog2(TableWords + 1);

  // buffers named by active table entries
  logic [TableWords-1:0] shadow_active;
  logic [TableWords-1:0][BufW-1:0] shadow_buf;
  logic [PoolBufs-1:0][HolderW-1:0] holders;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_active <= '0;
      shadow_buf <= '0;
    end else if (table_write) begin
      shadow_active[table_addr] <= write_active;
      shadow_buf[table_addr] <= write_buf;
    end
  end

  always_comb begin
    holders = '0;
    for (int p = 0; p < TableWords; p++) begin
      if (shadow_active[p]) begin
        holders[shadow_buf[p]] = holders[shadow_buf[p]] + HolderW'(1);
      end
    end
  end

  logic one_owner_ok;
  logic table_pool_ok;

  always_comb begin
    one_owner_ok  = 1'b1;
    table_pool_ok = 1'b1;
    for (int b = 0; b < PoolBufs; b++) begin
      if (holders[b] > HolderW'(1)) begin
        one_owner_ok = 1'b0;
      end
      if ((holders[b] == HolderW'(1)) != alloc[b]) begin
        table_pool_ok = 1'b0;
      end
    end
  end

  // cycles each buffer has waited since its age reached the lifetime while unlocked
  logic [PoolBufs-1:0][BoundW-1:0] overdue;
  logic freed_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overdue <= '0;
    end else begin
      for (int b = 0; b < PoolBufs; b++) begin
        if (alloc[b] && reached[b] && !locked[b]) begin
          if (overdue[b] != BoundW'(FreeBound)) begin
            overdue[b] <= overdue[b] + BoundW'(1);
          end
        end else begin
          overdue[b] <= '0;
        end
      end
    end
  end

  always_comb begin
    freed_ok = 1'b1;
    for (int b = 0; b < PoolBufs; b++) begin
      if (overdue[b] == BoundW'(FreeBound)) begin
        freed_ok = 1'b0;
      end
    end
  end

  // pool ownership
  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) one_owner_ok);

  a_table_pool :
  assert property (@(posedge clk) disable iff (!rst_n) table_pool_ok);

  a_used_count :
  assert property (@(posedge clk) disable iff (!rst_n) used == ($bits(used))'($countones(alloc)));

  a_grant_free :
  assert property (@(posedge clk) disable iff (!rst_n) cmd.alloc |-> !alloc[cmd.buf_id] &&
      !locked[cmd.buf_id]);

  a_free_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) cmd.free && locked[cmd.buf_id] |->
      decide_release);

  a_free_owned :
  assert property (@(posedge clk) disable iff (!rst_n) cmd.free |-> alloc[cmd.buf_id] &&
      owner[cmd.buf_id] == cmd.pid);

  a_lock_owned :
  assert property (@(posedge clk) disable iff (!rst_n) cmd.lock |-> alloc[cmd.buf_id] &&
      owner[cmd.buf_id] == cmd.pid && !locked[cmd.buf_id]);

  a_locked_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) locked == '0 || (burst_busy &&
      locked == (PoolBufs'(1) << cur_buf) && owner[cur_buf] == cur_pid));

  a_freed_in_bound :
  assert property (@(posedge clk) disable iff (!rst_n) freed_ok);

  // combining stays inside the buffer locked for the burst's process
  a_combine_locked :
  assert property (@(posedge clk) disable iff (!rst_n) ram_req && ram_we && ram_gnt |->
      locked[cur_buf] && owner[cur_buf] == cur_pid &&
      ram_addr >= SoftAddrW'(cur_buf) * SoftAddrW'(WordsPerBuf) &&
      ram_addr < SoftAddrW'(cur_buf) * SoftAddrW'(WordsPerBuf) + SoftAddrW'(WordsUsed));

  // burst handshake
  a_desc_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) desc_ready |-> desc_valid);

  a_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid && !desc_ready |=> desc_valid &&
      $stable(
      desc_fields
  ));

  a_desc_idle :
  assert property (@(posedge clk) disable iff (!rst_n) desc_ready |-> !burst_busy);

  a_admit_idle :
  assert property (@(posedge clk) disable iff (!rst_n) admit |-> !burst_busy && !desc_valid);

  // the combine length table is zero past the last increment, so ingest must keep these out
  a_desc_inc :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> desc_inc < IncW'(NumIncs));

  // one bank release and one decision per descriptor
  logic bank_owed;
  logic decision_owed;
  logic decision_event;

  assign decision_event = event_valid && !(event_hdr.dtype inside {DecNone, DecTimeout});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_owed <= 1'b0;
      decision_owed <= 1'b0;
    end else begin
      if (desc_valid && desc_ready) begin
        bank_owed <= 1'b1;
        decision_owed <= 1'b1;
      end
      if (bank_free) begin
        bank_owed <= 1'b0;
      end
      if (decision_event) begin
        decision_owed <= 1'b0;
      end
    end
  end

  a_bank_free_owed :
  assert property (@(posedge clk) disable iff (!rst_n) bank_free |-> bank_owed);

  a_decision_owed :
  assert property (@(posedge clk) disable iff (!rst_n) decision_event |-> decision_owed);

  a_desc_answered :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid && desc_ready |->
      !bank_owed && !decision_owed);

  // job handshake
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && !job_ready |=> job_valid &&
      $stable(
      job_buf
  ) && $stable(
      job_mask
  ));

  a_job_locked :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> locked[job_buf] &&
      job_buf == cur_buf && job_mask != '0);

  // release handshake: an outcome is expected only while a decode runs
  a_release_expected :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> decode_wait);

  a_release_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) release_ready |-> release_valid);

  a_release_hold :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid && !release_ready |=>
      release_valid);

  // events
  a_event_type :
  assert property (@(posedge clk) disable iff (!rst_n) event_valid |->
      event_hdr.dtype inside {DecNone, DecAck, DecDup, DecNack, DecFail, DecBusy, DecTimeout});

  a_event_rank :
  assert property (@(posedge clk) disable iff (!rst_n) event_valid && event_hdr.dtype != DecAck |->
      event_hdr.rank == '0);

  a_event_count :
  assert property (@(posedge clk) disable iff (!rst_n) event_valid &&
      (event_hdr.dtype inside {DecDup, DecBusy, DecTimeout} || event_hdr.late) |->
      event_hdr.count == '0);

endmodule

bind enm_sbm enm_sbm_chk #(
    .PoolBufs  (PoolBufs),
    .TableWords(TableWords),
    .TableAddrW(TableAddrW)
) u_sbm_chk (
    .clk(clk),
    .rst_n(rst_n),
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
    .desc_inc(burst.desc_inc),
    .bank_free(burst.bank_free),
    .admit(burst.admit),
    .job_valid(job.valid),
    .job_ready(job.ready),
    .job_buf(job.buf_id),
    .job_mask(job.mask),
    .release_valid(release_in.valid),
    .release_ready(release_in.ready),
    .event_valid(event_out.valid),
    .event_hdr(event_out.hdr),
    .burst_busy(ctx_q != CtxIdle),
    .decode_wait(ctx_q == CtxDecode),
    .cur_pid(cur_pid_q),
    .cur_buf(cur_buf_q),
    .table_write(table_we),
    .table_addr(table_addr),
    .write_active(table_wdata.state == ProcActive),
    .write_buf(table_wdata.buf_id),
    .decide_release(s3_q.valid && s3_q.op == OpRelease),
    .cmd(pool_cmd),
    .alloc(pool_alloc),
    .locked(pool_locked),
    .reached(pool_reached),
    .owner(pool_owner),
    .used(pool_used),
    .ram_req(ram_req),
    .ram_we(ram_we),
    .ram_gnt(ram_gnt),
    .ram_addr(ram_addr)
);
