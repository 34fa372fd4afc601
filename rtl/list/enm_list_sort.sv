module enm_list_sort
  import enm_pkg::*;
#(
    parameter int unsigned NumEntries = ListSize - 1
) (
    input logic clk,
    input logic rst_n,

    input logic clear,
    input logic pop,

    input logic ins_valid,
    input logic [CumW-1:0] ins_cum,
    input logic [RankW-1:0] ins_parent,
    input logic [StepW-1:0] ins_step,
    input logic [StateW-1:0] ins_state,

    output logic head_valid,
    output logic [CumW-1:0] head_cum,
    output logic [RankW-1:0] head_parent,
    output logic [StepW-1:0] head_step,
    output logic [StateW-1:0] head_state,

    output logic [NumEntries-1:0] entry_valid,
    output logic [NumEntries-1:0][CumW-1:0] entry_cum
);

  typedef struct packed {
    logic [CumW-1:0]   cum;
    logic [RankW-1:0]  parent;
    logic [StepW-1:0]  step;
    logic [StateW-1:0] state;
  } cand_t;

  cand_t [NumEntries-1:0] entry_q;
  cand_t [NumEntries-1:0] entry_d;
  logic [NumEntries-1:0] valid_q;
  logic [NumEntries-1:0] valid_d;
  cand_t incoming;
  cand_t [NumEntries-1:0] entry_behind;
  logic [NumEntries-1:0] valid_behind;
  logic [NumEntries-1:0] stays;
  logic [NumEntries-1:0] ahead_stays;

  assign incoming = '{cum: ins_cum, parent: ins_parent, step: ins_step, state: ins_state};

  // entries of equal or smaller value stay ahead of the new one
  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      stays[e] = valid_q[e] && (entry_q[e].cum <= ins_cum);
    end
  end

  // slot e takes the new entry when every slot ahead of it stays
  assign ahead_stays = {stays[NumEntries-2:0], 1'b1};

  always_comb begin
    entry_behind[0] = incoming;
    valid_behind[0] = 1'b1;
    for (int unsigned e = 1; e < NumEntries; e++) begin
      entry_behind[e] = entry_q[e-1];
      valid_behind[e] = valid_q[e-1];
    end
  end

  always_comb begin
    entry_d = entry_q;
    valid_d = valid_q;

    if (clear) begin
      valid_d = '0;
    end else if (pop) begin
      for (int unsigned e = 0; e + 1 < NumEntries; e++) begin
        entry_d[e] = entry_q[e+1];
        valid_d[e] = valid_q[e+1];
      end
      valid_d[NumEntries-1] = 1'b0;
    end else if (ins_valid) begin
      // a new entry behind the last slot, or the last entry, falls off
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (stays[e]) begin
          entry_d[e] = entry_q[e];
          valid_d[e] = 1'b1;
        end else if (ahead_stays[e]) begin
          entry_d[e] = incoming;
          valid_d[e] = 1'b1;
        end else begin
          entry_d[e] = entry_behind[e];
          valid_d[e] = valid_behind[e];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk) begin
    entry_q <= entry_d;
  end

  assign head_valid = valid_q[0];
  assign head_cum = entry_q[0].cum;
  assign head_parent = entry_q[0].parent;
  assign head_step = entry_q[0].step;
  assign head_state = entry_q[0].state;

  assign entry_valid = valid_q;

  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      entry_cum[e] = entry_q[e].cum;
    end
  end

endmodule
