module enm_vit_acs
  import enm_pkg::*;
#(
    parameter int unsigned RowW = $clog2(WindowSteps),
    parameter int unsigned NumCodes = 1 << MotherRate
) (
    input logic clk,
    input logic rst_n,

    // forward pass from step 0, or recomputation from window start_win down to 0
    input logic               start,
    input logic               start_fwd,
    input logic [WindowW-1:0] start_win,
    input logic [   RowW-1:0] start_last_row,

    input  logic                         bm_valid,
    input  logic [NumCodes-1:0][BmW-1:0] bm_data,
    output logic                         bm_pop,

    // window of the next node of the trace
    input logic [WindowW-1:0] trace_win,

    // decisions and differences of one group of 16 states
    output logic                         wr_valid,
    output logic                         wr_bank,
    output logic [  RowW-1:0]            wr_row,
    output logic [       1:0]            wr_group,
    output logic [NumAcs-1:0]            wr_dec,
    output logic [NumAcs-1:0][DiffW-1:0] wr_diff,

    output logic               win_start,
    output logic               win_start_bank,
    output logic               win_done,
    output logic [WindowW-1:0] win_done_id,
    output logic [   RowW-1:0] win_done_row
);

  localparam int unsigned GroupW = $clog2(CyclesPerStep);
  localparam int unsigned HalfLanes = NumAcs / 2;
  localparam int unsigned LastWindow = NumWindows - 1;
  localparam logic [RowW-1:0] LastRow = RowW'(WindowSteps - 1);
  localparam logic [RowW-1:0] LastRowTail = RowW'(NumSteps - LastWindow * WindowSteps - 1);
  localparam int unsigned CkptWords = NumWindows * CyclesPerStep;
  localparam int unsigned CkptAddrW = $clog2(CkptWords);
  localparam logic [GroupW-1:0] LastGroup = GroupW'(CyclesPerStep - 1);

  typedef logic [CyclesPerStep-1:0][NumAcs-1:0][1:0][2:0] code_table_t;

  // code bits of the branch into state 8g + l[2:0] + 32 l[3] from predecessor b
  function automatic code_table_t code_table();
    int unsigned state;
    logic [ConstraintLen-1:0] taps;
    for (int unsigned g = 0; g < CyclesPerStep; g++) begin
      for (int unsigned l = 0; l < NumAcs; l++) begin
        for (int unsigned b = 0; b < 2; b++) begin
          state = HalfLanes * g + (l % HalfLanes) + (NumStates / 2) * (l / HalfLanes);
          taps = ConstraintLen'(((state / 32) << 6) | ((state % 32) << 1) | b);
          code_table[g][l][b] = {^(taps & Gen2), ^(taps & Gen1), ^(taps & Gen0)};
        end
      end
    end
  endfunction

  localparam code_table_t CodeSel = code_table();

  logic run_q;
  logic fwd_q;
  logic [WindowW-1:0] next_win_q;
  logic [RowW-1:0] next_row_q;
  logic [RowW-1:0] next_last_row_q;
  logic next_first;
  logic next_last;
  logic bank_free;
  logic go;

  logic step_q;
  logic [GroupW-1:0] group_q;
  logic [WindowW-1:0] ex_win_q;
  logic [RowW-1:0] ex_row_q;
  logic ex_first_q;
  logic ex_last_q;
  logic [NumCodes-1:0][BmW-1:0] bm_cur_q;

  logic [NumStates-1:0][PmW-1:0] pm_q;
  logic [CyclesPerStep-2:0][NumAcs-1:0][PmW-1:0] pm_part_q;
  logic commit;

  logic [NumAcs-1:0][PmW-1:0] acs_pm_even;
  logic [NumAcs-1:0][PmW-1:0] acs_pm_odd;
  logic [NumAcs-1:0][BmW-1:0] acs_bm_even;
  logic [NumAcs-1:0][BmW-1:0] acs_bm_odd;
  logic [NumAcs-1:0][PmW-1:0] acs_pm_new;
  logic [NumAcs-1:0][PmW-1:0] acs_pm_diff;
  logic [NumAcs-1:0] acs_dec;

  logic load_q;
  logic [GroupW-1:0] load_group_q;
  logic [WindowW-1:0] load_win_q;
  logic [1:0] land_valid_q;
  logic [1:0][GroupW-1:0] land_group_q;
  logic ckpt_ready_q;

  logic ckpt_en;
  logic ckpt_we;
  logic [CkptAddrW-1:0] ckpt_addr;
  logic [NumAcs-1:0][PmW-1:0] ckpt_wdata;
  logic [NumAcs-1:0][PmW-1:0] ckpt_rdata;

  logic s1_valid_q;
  logic s1_bank_q;
  logic [RowW-1:0] s1_row_q;
  logic [GroupW-1:0] s1_group_q;
  logic s1_last_q;
  logic [WindowW-1:0] s1_win_q;
  logic [NumAcs-1:0] s1_dec_q;
  logic [NumAcs-1:0][PmW-1:0] s1_diff_q;

  // step sequencing
  assign next_first = next_row_q == '0;
  assign next_last = next_row_q == next_last_row_q;

  // a window may overwrite its bank once the trace has left the window two above
  assign bank_free = {1'b0, trace_win} <= {1'b0, next_win_q} + (WindowW + 1)'(1);

  assign go = run_q && (!step_q || group_q == LastGroup) && bm_valid &&
      (fwd_q || !next_first || (ckpt_ready_q && bank_free));
  assign bm_pop = go;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      fwd_q <= 1'b0;
      next_win_q <= '0;
      next_row_q <= '0;
      next_last_row_q <= '0;
    end else if (start) begin
      run_q <= 1'b1;
      fwd_q <= start_fwd;
      next_win_q <= start_fwd ? '0 : start_win;
      next_row_q <= '0;
      next_last_row_q <= start_last_row;
    end else if (go) begin
      if (!next_last) begin
        next_row_q <= next_row_q + RowW'(1);
      end else if (fwd_q && next_win_q != WindowW'(LastWindow)) begin
        next_win_q <= next_win_q + WindowW'(1);
        next_row_q <= '0;
        next_last_row_q <= (next_win_q == WindowW'(LastWindow - 1)) ? LastRowTail : LastRow;
      end else if (!fwd_q && next_win_q != '0) begin
        next_win_q <= next_win_q - WindowW'(1);
        next_row_q <= '0;
        next_last_row_q <= LastRow;
      end else begin
        run_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_q  <= 1'b0;
      group_q <= '0;
    end else if (go) begin
      step_q  <= 1'b1;
      group_q <= '0;
    end else if (step_q) begin
      step_q  <= group_q != LastGroup;
      group_q <= group_q + GroupW'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      ex_win_q   <= next_win_q;
      ex_row_q   <= next_row_q;
      ex_first_q <= next_first;
      ex_last_q  <= next_last;
      bm_cur_q   <= bm_data;
    end
  end

  // add-compare-select over the butterflies of group g
  always_comb begin
    for (int unsigned l = 0; l < NumAcs; l++) begin
      acs_pm_even[l] = pm_q[{group_q, 3'(l%HalfLanes), 1'b0}];
      acs_pm_odd[l]  = pm_q[{group_q, 3'(l%HalfLanes), 1'b1}];
      acs_bm_even[l] = bm_cur_q[CodeSel[group_q][l][0]];
      acs_bm_odd[l]  = bm_cur_q[CodeSel[group_q][l][1]];
    end
  end

  for (genvar l = 0; l < NumAcs; l++) begin : g_acs
    enm_vit_acs_unit u_unit (
        .pm_even(acs_pm_even[l]),
        .pm_odd (acs_pm_odd[l]),
        .bm_even(acs_bm_even[l]),
        .bm_odd (acs_bm_odd[l]),
        .pm_new (acs_pm_new[l]),
        .pm_diff(acs_pm_diff[l]),
        .dec    (acs_dec[l])
    );
  end

  // path metrics, the last step of a recomputed window is not kept
  assign commit = step_q && group_q == LastGroup && (fwd_q || !ex_last_q);

  always_ff @(posedge clk) begin
    if (step_q && group_q != LastGroup) begin
      pm_part_q[group_q] <= acs_pm_new;
    end
  end

  always_ff @(posedge clk) begin
    if (start && start_fwd) begin
      for (int unsigned n = 0; n < NumStates; n++) begin
        pm_q[n] <= (n == 0) ? '0 : PmInitOther;
      end
    end else begin
      if (commit) begin
        for (int unsigned n = 0; n < NumStates; n++) begin
          if (n[4:3] == LastGroup) begin
            pm_q[n] <= acs_pm_new[{n[5], n[2:0]}];
          end else begin
            pm_q[n] <= pm_part_q[n[4:3]][{n[5], n[2:0]}];
          end
        end
      end
      if (land_valid_q[1]) begin
        pm_q[land_group_q[1]*NumAcs+:NumAcs] <= ckpt_rdata;
      end
    end
  end

  // checkpoint loads, word g lands in time for group g of the next step
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_q <= 1'b0;
      load_group_q <= '0;
      load_win_q <= '0;
    end else if (start && !start_fwd) begin
      load_q <= 1'b1;
      load_group_q <= '0;
      load_win_q <= start_win;
    end else if (go && !fwd_q && next_last && next_win_q != '0) begin
      load_q <= 1'b1;
      load_group_q <= '0;
      load_win_q <= next_win_q - WindowW'(1);
    end else if (load_q) begin
      load_q <= load_group_q != LastGroup;
      load_group_q <= load_group_q + GroupW'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      land_valid_q <= '0;
    end else begin
      land_valid_q <= {land_valid_q[0], load_q};
    end
  end

  always_ff @(posedge clk) begin
    land_group_q <= {land_group_q[0], load_group_q};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ckpt_ready_q <= 1'b0;
    end else if (start) begin
      ckpt_ready_q <= 1'b0;
    end else if (land_valid_q[1] && land_group_q[1] == '0) begin
      ckpt_ready_q <= 1'b1;
    end else if (go && next_first) begin
      ckpt_ready_q <= 1'b0;
    end
  end

  // the forward pass stores the metrics before the first step of every window
  always_comb begin
    ckpt_en = 1'b0;
    ckpt_we = 1'b0;
    ckpt_addr = {load_win_q, load_group_q};
    ckpt_wdata = pm_q[group_q*NumAcs+:NumAcs];
    if (step_q && fwd_q && ex_first_q) begin
      ckpt_en   = 1'b1;
      ckpt_we   = 1'b1;
      ckpt_addr = {ex_win_q, group_q};
    end else if (load_q) begin
      ckpt_en = 1'b1;
    end
  end

  enm_ram_sp #(
      .Words(CkptWords),
      .Width(NumAcs * PmW)
  ) u_ckpt (
      .clk  (clk),
      .en   (ckpt_en),
      .we   (ckpt_we),
      .addr (ckpt_addr),
      .wdata(ckpt_wdata),
      .rdata(ckpt_rdata)
  );

  // decisions and differences one cycle later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= step_q;
    end
  end

  always_ff @(posedge clk) begin
    if (step_q) begin
      s1_bank_q  <= ex_win_q[0];
      s1_row_q   <= ex_row_q;
      s1_group_q <= group_q;
      s1_last_q  <= ex_last_q;
      s1_win_q   <= ex_win_q;
      s1_dec_q   <= acs_dec;
      s1_diff_q  <= acs_pm_diff;
    end
  end

  always_comb begin
    logic [PmW-1:0] magnitude;
    for (int unsigned l = 0; l < NumAcs; l++) begin
      magnitude  = s1_diff_q[l][PmW-1] ? -s1_diff_q[l] : s1_diff_q[l];
      wr_diff[l] = (magnitude > PmW'(DiffMax)) ? DiffW'(DiffMax) : magnitude[DiffW-1:0];
    end
  end

  assign wr_valid = s1_valid_q;
  assign wr_bank = s1_bank_q;
  assign wr_row = s1_row_q;
  assign wr_group = s1_group_q;
  assign wr_dec = s1_dec_q;

  assign win_start = go && next_first;
  assign win_start_bank = next_win_q[0];
  assign win_done = s1_valid_q && s1_group_q == LastGroup && s1_last_q;
  assign win_done_id = s1_win_q;
  assign win_done_row = s1_row_q;

endmodule
