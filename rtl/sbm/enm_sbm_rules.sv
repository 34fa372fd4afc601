module enm_sbm_rules
  import enm_pkg::*;
  import enm_sbm_pkg::*;
(
    input sbm_op_e op,
    input logic [PidW-1:0] pid,
    input proc_entry_t entry,
    input logic entry_valid,

    input logic [SeqW-1:0] burst_seq,
    input logic [IncW-1:0] burst_inc,
    input logic burst_erased,
    input logic release_pass,
    input logic [RankW-1:0] release_rank,
    input logic release_abandoned,
    input logic [BufW-1:0] timeout_buf,
    input logic timeout_ok,

    input logic [CountW-1:0] max_tx,
    input logic grant_ok,
    input logic [BufW-1:0] free_buf,
    input logic buf_reached,

    output logic write,
    output proc_entry_t new_entry,
    output pool_cmd_t cmd,
    output logic event_valid,
    output dec_hdr_t event_hdr,
    output logic combine,
    output logic combine_first,
    output logic abandoned
);

  localparam logic [IncW-1:0] LastInc = IncW'(NumIncs - 1);
  localparam logic [MaskW-1:0] FullMask = '1;

  proc_entry_t base;
  logic [MaskW-1:0] inc_bit;
  logic received;
  logic [CountW-1:0] count_next;
  logic [IncW-1:0] named;
  logic has_record;
  logic record_hit;
  logic same_seq;
  logic at_max;

  // next increment a nack names
  always_comb begin
    if (entry.mask == FullMask) begin
      named = (entry.last_named == LastInc) ? '0 : entry.last_named + IncW'(1);
    end else begin
      named = '0;
      for (int k = NumIncs - 1; k >= 0; k--) begin
        if (!entry.mask[k]) begin
          named = IncW'(k);
        end
      end
    end
  end

  // an increment number past the mask reads as not received, so the read stays inside it
  assign inc_bit = MaskW'(1) << burst_inc;
  assign received = |(entry.mask & inc_bit);
  assign has_record = entry_valid && entry.state == ProcIdle && entry.dlv_valid;
  assign record_hit = has_record && entry.dlv_seq == burst_seq;
  assign same_seq = entry_valid && entry.state != ProcIdle && entry.seq == burst_seq;
  assign count_next = (entry.count == '1) ? entry.count : entry.count + CountW'(1);
  assign at_max = count_next >= max_tx;

  // an invalid entry reads as idle without a record
  always_comb begin
    base = entry;
    if (!entry_valid) begin
      base = '0;
    end
    if (has_record && entry.dlv_seq != burst_seq) begin
      base.dlv_valid = 1'b0;
      base.dlv_seq   = '0;
    end
  end

  always_comb begin
    write = 1'b1;
    new_entry = base;
    cmd = '0;
    cmd.pid = pid;
    cmd.buf_id = entry.buf_id;
    event_valid = 1'b0;
    event_hdr = '0;
    event_hdr.link = pid[PidW-1:ProcW];
    event_hdr.proc_id = pid[ProcW-1:0];
    combine = 1'b0;
    combine_first = 1'b0;
    abandoned = 1'b0;

    unique case (op)
      OpBurst: begin
        event_valid   = 1'b1;
        event_hdr.seq = burst_seq;

        if (record_hit) begin
          event_hdr.dtype = DecDup;
        end else if (burst_inc != '0 && !(entry.state == ProcActive && same_seq)) begin
          // late increment of a frame the process does not hold
          event_hdr.dtype = DecNack;
          event_hdr.late  = 1'b1;
        end else if (entry_valid && entry.state == ProcActive && same_seq) begin
          if (burst_erased) begin
            event_hdr.erased = 1'b1;
            event_hdr.count  = count_next;
            if (at_max) begin
              event_hdr.dtype = DecFail;
              new_entry = '0;
              cmd.free = 1'b1;
            end else begin
              event_hdr.dtype = DecNack;
              event_hdr.next_inc = named;
              new_entry.count = count_next;
              new_entry.last_named = named;
            end
          end else begin
            event_valid = 1'b0;
            combine = 1'b1;
            combine_first = !received;
            new_entry.count = count_next;
            new_entry.mask = entry.mask | inc_bit;
            cmd.lock = 1'b1;
          end
        end else if (entry_valid && entry.state == ProcActive) begin
          // first increment of a new frame abandons the old one
          abandoned = 1'b1;
          if (burst_erased) begin
            cmd.free = 1'b1;
            event_hdr.abandoned = 1'b1;
            event_hdr.erased = 1'b1;
            event_hdr.count = CountW'(1);
            new_entry = '0;
            if (max_tx <= CountW'(1)) begin
              event_hdr.dtype = DecFail;
            end else begin
              event_hdr.dtype = DecNack;
              new_entry.state = ProcCounting;
              new_entry.seq   = burst_seq;
              new_entry.count = CountW'(1);
            end
          end else begin
            event_valid = 1'b0;
            combine = 1'b1;
            combine_first = 1'b1;
            cmd.restart = 1'b1;
            cmd.lock = 1'b1;
            new_entry.seq = burst_seq;
            new_entry.count = CountW'(1);
            new_entry.mask = inc_bit;
            new_entry.last_named = LastInc;
          end
        end else begin
          // idle, or counting with this or another sequence number
          if (burst_erased) begin
            event_hdr.erased = 1'b1;
            new_entry = base;
            new_entry.count = same_seq ? count_next : CountW'(1);
            event_hdr.count = new_entry.count;
            if (new_entry.count >= max_tx) begin
              event_hdr.dtype = DecFail;
              new_entry = '0;
            end else begin
              event_hdr.dtype = DecNack;
              new_entry.state = ProcCounting;
              new_entry.seq = burst_seq;
              new_entry.dlv_valid = 1'b0;
              new_entry.dlv_seq = '0;
            end
          end else if (grant_ok) begin
            event_valid = 1'b0;
            combine = 1'b1;
            combine_first = 1'b1;
            cmd.alloc = 1'b1;
            cmd.buf_id = free_buf;
            new_entry = '0;
            new_entry.state = ProcActive;
            new_entry.seq = burst_seq;
            new_entry.buf_id = free_buf;
            new_entry.count = same_seq ? count_next : CountW'(1);
            new_entry.mask = inc_bit;
            new_entry.last_named = LastInc;
          end else begin
            event_hdr.dtype = DecBusy;
          end
        end
      end

      OpRelease: begin
        event_valid = 1'b1;
        event_hdr.seq = entry.seq;
        event_hdr.count = entry.count;
        event_hdr.abandoned = release_abandoned;
        event_hdr.expired = buf_reached;
        cmd.unlock = 1'b1;
        if (release_pass) begin
          event_hdr.dtype = DecAck;
          event_hdr.rank = release_rank;
          cmd.unlock = 1'b0;
          cmd.free = 1'b1;
          new_entry = '0;
          new_entry.dlv_valid = 1'b1;
          new_entry.dlv_seq = entry.seq;
        end else if (entry.count >= max_tx || buf_reached) begin
          event_hdr.dtype = DecFail;
          cmd.unlock = 1'b0;
          cmd.free = 1'b1;
          new_entry = '0;
        end else begin
          event_hdr.dtype = DecNack;
          event_hdr.next_inc = named;
          event_hdr.expired = 1'b0;
          new_entry.last_named = named;
        end
      end

      OpTimeout: begin
        write = timeout_ok;
        event_valid = timeout_ok;
        event_hdr.dtype = DecTimeout;
        event_hdr.seq = entry.seq;
        cmd.buf_id = timeout_buf;
        cmd.free = timeout_ok;
        new_entry = '0;
      end

      OpFlush: begin
        new_entry = '0;
        if (entry_valid && entry.state == ProcActive) begin
          // counted as abandoned, no packet
          event_valid = 1'b1;
          event_hdr.dtype = DecNone;
          event_hdr.seq = entry.seq;
          event_hdr.abandoned = 1'b1;
          cmd.free = 1'b1;
        end
      end

      default: begin
        write = 1'b0;
      end
    endcase
  end

endmodule
