module enm_vit_trace
  import enm_pkg::*;
#(
    parameter int unsigned RowW = $clog2(WindowSteps)
) (
    input logic clk,
    input logic rst_n,

    // window writes from the acs array
    input logic                         wr_valid,
    input logic                         wr_bank,
    input logic [  RowW-1:0]            wr_row,
    input logic [       1:0]            wr_group,
    input logic [NumAcs-1:0]            wr_dec,
    input logic [NumAcs-1:0][DiffW-1:0] wr_diff,

    // window held by each bank
    input logic [1:0]              bank_valid,
    input logic [1:0][WindowW-1:0] bank_win,
    input logic [1:0][   RowW-1:0] bank_top,

    input logic              start,
    input logic [ StepW-1:0] start_step,
    input logic [StateW-1:0] start_state,

    output logic [WindowW-1:0] trace_win,

    output logic              node_valid,
    output logic [ StepW-1:0] node_step,
    output logic [StateW-1:0] node_state,
    output logic              node_dec,
    output logic [ DiffW-1:0] node_diff,
    output logic              node_last
);

  localparam int unsigned DiffWords = WindowSteps * CyclesPerStep;
  localparam int unsigned DiffRowW = $clog2(DiffWords);
  // the wrapper slices a full macro address even when the array is shallower
  localparam int unsigned MacroAddrW = 8;
  localparam int unsigned DiffAddrW = (DiffRowW < MacroAddrW) ? MacroAddrW : DiffRowW;
  localparam int unsigned LaneW = $clog2(NumAcs);

  logic [1:0][WindowSteps-1:0][NumStates-1:0] dec_mem_q;

  logic walk_q;
  logic [StepW-1:0] step_q;
  logic [StateW-1:0] state_q;
  logic word_valid_q;
  logic [NumStates-1:0] word_q;

  logic emit;
  logic emit_dec;
  logic [StepW-1:0] read_step;
  logic read_ready;
  logic word_load;

  logic [1:0] pipe_valid_q;
  logic [1:0][StepW-1:0] pipe_step_q;
  logic [1:0][StateW-1:0] pipe_state_q;
  logic [1:0] pipe_dec_q;

  logic [1:0] diff_en;
  logic [1:0] diff_we;
  logic [1:0][DiffAddrW-1:0] diff_addr;
  logic [1:0][NumAcs-1:0][DiffW-1:0] diff_rdata;
  logic [NumAcs-1:0][DiffW-1:0] diff_word;
  logic [LaneW-1:0] diff_lane;

  // decision words in flops, so the state recursion never waits on a ram
  always_ff @(posedge clk) begin
    if (wr_valid) begin
      for (int unsigned l = 0; l < NumAcs; l++) begin
        dec_mem_q[wr_bank][wr_row][{l[3], wr_group, l[2:0]}] <= wr_dec[l];
      end
    end
  end

  // state recursion, one node a cycle while the window is held
  assign emit = walk_q && word_valid_q;
  assign emit_dec = word_q[state_q];
  assign read_step = emit ? step_q - StepW'(1) : step_q;
  assign read_ready = bank_valid[read_step[RowW]] && bank_win[read_step[RowW]] == read_step[StepW-1:RowW] &&
      bank_top[read_step[RowW]] >= read_step[RowW-1:0];
  assign word_load = walk_q && read_ready && !(emit && step_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_q <= 1'b0;
      word_valid_q <= 1'b0;
      step_q <= '0;
      state_q <= '0;
    end else if (start) begin
      walk_q <= 1'b1;
      word_valid_q <= 1'b0;
      step_q <= start_step;
      state_q <= start_state;
    end else if (walk_q) begin
      word_valid_q <= word_load;
      if (emit) begin
        walk_q  <= step_q != '0;
        step_q  <= read_step;
        state_q <= {state_q[StateW-2:0], emit_dec};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (word_load) begin
      word_q <= dec_mem_q[read_step[RowW]][read_step[RowW-1:0]];
    end
  end

  assign trace_win = walk_q ? step_q[StepW-1:RowW] : '0;

  // difference rams, one bank written while the other is read
  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      diff_en[b]   = 1'b0;
      diff_we[b]   = 1'b0;
      diff_addr[b] = DiffAddrW'({step_q[RowW-1:0], state_q[4:3]});
      if (wr_valid && wr_bank == b[0]) begin
        diff_en[b]   = 1'b1;
        diff_we[b]   = 1'b1;
        diff_addr[b] = DiffAddrW'({wr_row, wr_group});
      end else if (emit && step_q[RowW] == b[0]) begin
        diff_en[b] = 1'b1;
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    enm_ram_sp #(
        .Words(DiffWords),
        .Width(NumAcs * DiffW),
        .AddrW(DiffAddrW)
    ) u_diff (
        .clk  (clk),
        .en   (diff_en[b]),
        .we   (diff_we[b]),
        .addr (diff_addr[b]),
        .wdata(wr_diff),
        .rdata(diff_rdata[b])
    );
  end

  // node outputs wait for the difference read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[0], emit};
    end
  end

  always_ff @(posedge clk) begin
    pipe_step_q  <= {pipe_step_q[0], step_q};
    pipe_state_q <= {pipe_state_q[0], state_q};
    pipe_dec_q   <= {pipe_dec_q[0], emit_dec};
  end

  assign diff_word = diff_rdata[pipe_step_q[1][RowW]];
  assign diff_lane = {pipe_state_q[1][5], pipe_state_q[1][2:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      node_valid <= 1'b0;
      node_last  <= 1'b0;
    end else begin
      node_valid <= pipe_valid_q[1];
      node_last  <= pipe_valid_q[1] && pipe_step_q[1] == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_valid_q[1]) begin
      node_step  <= pipe_step_q[1];
      node_state <= pipe_state_q[1];
      node_dec   <= pipe_dec_q[1];
      node_diff  <= diff_word[diff_lane];
    end
  end

endmodule
