module enm_sbm_pool
  import enm_pkg::*;
  import enm_sbm_pkg::*;
#(
    parameter int unsigned PoolBufs = NumBufs,
    parameter int unsigned TableLinks = NumLinks,
    parameter int unsigned AgeW = LifetimeW
) (
    input logic clk,
    input logic rst_n,
    input logic tick,
    input logic [LifetimeW-1:0] lifetime,
    input logic [ShareW-1:0] share,

    input pool_cmd_t cmd,

    input logic [LinkW-1:0] grant_link,
    output logic grant_ok,
    output logic [BufW-1:0] free_buf,

    output logic cand_valid,
    output logic [BufW-1:0] cand_buf,
    output logic [PidW-1:0] cand_pid,

    output logic [PoolBufs-1:0] alloc,
    output logic [PoolBufs-1:0] locked,
    output logic [PoolBufs-1:0] reached,
    output logic [PoolBufs-1:0][PidW-1:0] owner,
    output logic [BufW:0] used
);

  localparam int unsigned HeldW = BufW + 1;
  localparam int unsigned OwedW = ShareW + LinkW;
  localparam int unsigned LinkIdxW = (TableLinks > 1) ? $clog2(TableLinks) : 1;
  localparam logic [AgeW-1:0] AgeMax = '1;

  logic [PoolBufs-1:0] alloc_q;
  logic [PoolBufs-1:0] locked_q;
  logic [PoolBufs-1:0] reached_q;
  logic [PoolBufs-1:0][PidW-1:0] owner_q;
  logic [PoolBufs-1:0][AgeW-1:0] age_q;
  logic [TableLinks-1:0][HeldW-1:0] held_q;
  logic [HeldW-1:0] used_q;

  logic [TableLinks-1:0][ShareW-1:0] owed_q;
  logic [OwedW-1:0] owed_total_q;
  logic any_free_q;
  logic [BufW-1:0] free_buf_q;
  logic cand_valid_q;
  logic [BufW-1:0] cand_buf_q;
  logic [PidW-1:0] cand_pid_q;

  logic [LinkIdxW-1:0] cmd_link;
  logic [LinkIdxW-1:0] check_link;
  logic [PoolBufs-1:0] eligible;

  // a free always names the owner, so the link comes from the command
  assign cmd_link   = LinkIdxW'(cmd.pid[PidW-1:ProcW]);
  assign check_link = LinkIdxW'(grant_link);

  // buffer state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_q <= '0;
      locked_q <= '0;
      reached_q <= '0;
      owner_q <= '0;
      age_q <= '0;
    end else begin
      for (int b = 0; b < PoolBufs; b++) begin
        if (alloc_q[b] && tick && age_q[b] != AgeMax) begin
          age_q[b] <= age_q[b] + AgeW'(1);
        end
        reached_q[b] <= alloc_q[b] && (LifetimeW'(age_q[b]) >= lifetime);
      end

      if (cmd.alloc) begin
        alloc_q[cmd.buf_id] <= 1'b1;
        owner_q[cmd.buf_id] <= cmd.pid;
      end
      if (cmd.free) begin
        alloc_q[cmd.buf_id] <= 1'b0;
      end
      if (cmd.lock || cmd.alloc) begin
        locked_q[cmd.buf_id] <= 1'b1;
      end
      if (cmd.unlock || cmd.free) begin
        locked_q[cmd.buf_id] <= 1'b0;
      end

      // the compare above still sees the old age, so clear the flag here
      if (cmd.alloc || cmd.restart || cmd.free) begin
        age_q[cmd.buf_id] <= '0;
        reached_q[cmd.buf_id] <= 1'b0;
      end
    end
  end

  // buffers held, per link and in all
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
      used_q <= '0;
    end else begin
      if (cmd.alloc) begin
        held_q[cmd_link] <= held_q[cmd_link] + HeldW'(1);
        used_q <= used_q + HeldW'(1);
      end else if (cmd.free) begin
        held_q[cmd_link] <= held_q[cmd_link] - HeldW'(1);
        used_q <= used_q - HeldW'(1);
      end
    end
  end

  // shares still owed, summed one cycle later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q <= '0;
      owed_total_q <= '0;
    end else begin
      for (int l = 0; l < TableLinks; l++) begin
        if (HeldW'(share) > held_q[l]) begin
          owed_q[l] <= share - ShareW'(held_q[l]);
        end else begin
          owed_q[l] <= '0;
        end
      end
      owed_total_q <= owed_sum(owed_q);
    end
  end

  function automatic logic [OwedW-1:0] owed_sum(input logic [TableLinks-1:0][ShareW-1:0] owed);
    logic [OwedW-1:0] sum;
    sum = '0;
    for (int l = 0; l < TableLinks; l++) begin
      sum = sum + OwedW'(owed[l]);
    end
    return sum;
  endfunction

  // lowest free buffer and lowest timeout candidate
  assign eligible = alloc_q & reached_q & ~locked_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      any_free_q   <= 1'b0;
      free_buf_q   <= '0;
      cand_valid_q <= 1'b0;
      cand_buf_q   <= '0;
      cand_pid_q   <= '0;
    end else begin
      any_free_q <= ~&alloc_q;
      free_buf_q <= '0;
      for (int b = PoolBufs - 1; b >= 0; b--) begin
        if (!alloc_q[b]) begin
          free_buf_q <= BufW'(b);
        end
      end

      cand_valid_q <= |eligible;
      cand_buf_q   <= '0;
      cand_pid_q   <= '0;
      for (int b = PoolBufs - 1; b >= 0; b--) begin
        if (eligible[b]) begin
          cand_buf_q <= BufW'(b);
          cand_pid_q <= owner_q[b];
        end
      end
    end
  end

  // share rule
  logic [HeldW-1:0] free_count;
  logic [  OwedW:0] owed_others;

  assign free_count = HeldW'(PoolBufs) - used_q;
  assign owed_others = {1'b0, owed_total_q} - (OwedW + 1)'(owed_q[check_link]);
  assign grant_ok = any_free_q &&
      ((held_q[check_link] < HeldW'(share)) || ((OwedW + 1)'(free_count) > owed_others));

  assign free_buf = free_buf_q;
  assign cand_valid = cand_valid_q;
  assign cand_buf = cand_buf_q;
  assign cand_pid = cand_pid_q;
  assign alloc = alloc_q;
  assign locked = locked_q;
  assign reached = reached_q;
  assign owner = owner_q;
  assign used = used_q;

endmodule
