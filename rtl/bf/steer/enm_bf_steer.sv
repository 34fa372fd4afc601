module enm_bf_steer
  import enm_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    enm_bf_ctrl_if.steer ctrl,
    enm_bf_pass_if.steer pass,
    enm_bf_tap_if.steer tap
);

  localparam int unsigned TapBanks = 2;
  localparam int unsigned RoundW = $clog2(enm_bf_farrow_pkg::FarrowOrder + 1);
  localparam int unsigned StepW = RoundW + TapIndexW;
  localparam int unsigned PairSteps = (enm_bf_farrow_pkg::FarrowOrder + 1) * Taps;
  localparam int unsigned PassAgeW = $clog2(PassCycles);
  localparam logic [StepW-1:0] LastStep = StepW'(PairSteps - 1);
  localparam logic [PairW-1:0] LastPair = PairW'(Pairs - 1);
  localparam entry_t ResetEntry = '{weight: WeightReset, delay: DelayReset};

  // gen_count reads c + n in cycle n after a COMMIT access phase in cycle c
  localparam logic [GenCountW-1:0] CountAtPulse = GenCountW'(1);
  localparam logic [GenCountW-1:0] CountDone = GenCountW'(GenCycles);

  // first issue, late enough for the first fetch to lose a cycle to a table read
  localparam int unsigned IssueStart = 8;
  localparam logic [GenCountW-1:0] CountLoad = GenCountW'(IssueStart - 1);

  // the last word leaves the multiplier pipeline five cycles after its issue
  if (IssueStart + Pairs * PairSteps + 5 > GenCycles) begin : g_budget_check
    $error("generation of %0d cycles exceeds its budget", IssueStart + Pairs * PairSteps + 5);
  end

  // commit and swap
  logic pending_q;
  logic [GenCountW-1:0] gen_count;
  logic gen_done;
  logic active_q;
  logic bank_valid_q;
  logic write_bank;
  logic swap;

  // a pass seen running last cycle is still running unless that was its last cycle
  logic running_q;
  logic [PassAgeW-1:0] pass_age;
  logic pass_left;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      pass_age  <= '0;
    end else begin
      running_q <= pass.running;
      pass_age  <= pass.running ? pass_age + 1'b1 : '0;
    end
  end

  // The swap must not see a pass that starts in its own cycle, because that pass yields to
  // it, so the test uses the pass's age from last cycle instead of pass.running.
  assign pass_left = running_q && pass_age != '0;
  assign gen_done = gen_count == CountDone;
  assign swap = rst_n && pending_q && gen_done && !pass_left;
  assign write_bank = !active_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      gen_count <= '0;
      active_q <= 1'b0;
      bank_valid_q <= 1'b0;
    end else begin
      if (ctrl.commit) begin
        pending_q <= 1'b1;
        gen_count <= CountAtPulse + 1'b1;
      end else begin
        if (swap) begin
          pending_q <= 1'b0;
        end
        if (pending_q && !gen_done) begin
          gen_count <= gen_count + 1'b1;
        end
      end
      if (swap) begin
        active_q <= !active_q;
        bank_valid_q <= 1'b1;
      end
    end
  end

  assign ctrl.commit_pending = pending_q || (rst_n && ctrl.commit);
  assign ctrl.bank_valid = bank_valid_q;
  assign ctrl.ev_commit_done = swap;
  assign tap.swap = swap;
  assign tap.active_bank = active_q;

  // masks of the set being generated
  logic [Channels-1:0] chan_mask_q;
  logic [Beams-1:0] beam_masks[TapBanks];

  always_ff @(posedge clk) begin
    if (ctrl.commit) begin
      chan_mask_q <= ctrl.chan_mask;
      beam_masks[write_bank] <= ctrl.beam_mask;
    end
  end

  assign tap.beam_mask = beam_masks[active_q];

  // shadow table
  logic fetch_want;
  logic fetch_req;
  logic fetch_busy;
  logic [PairW:0] fetch_pair;
  logic next_valid;
  entry_t next_entry;
  logic table_en;
  logic [PairW-1:0] table_addr;
  logic [EntryW-1:0] table_rdata;
  entry_t table_entry;

  // the apb read and write take the port, and the generator fetches in a free cycle
  assign fetch_want = pending_q && !fetch_busy && !next_valid && !fetch_pair[PairW];
  assign fetch_req  = fetch_want && !ctrl.tbl_wr && !ctrl.tbl_rd;
  assign table_en   = ctrl.tbl_wr || ctrl.tbl_rd || fetch_req;
  assign table_addr = (ctrl.tbl_wr || ctrl.tbl_rd) ? ctrl.tbl_addr : fetch_pair[PairW-1:0];

  enm_ram_sp #(
      .Words(Pairs),
      .Width(EntryW)
  ) u_table (
      .clk(clk),
      .en(table_en),
      .we(ctrl.tbl_wr),
      .addr(table_addr),
      .wdata(ctrl.tbl_wdata),
      .rdata(table_rdata)
  );

  // the ram has no reset, so an entry not written since reset reads as the reset entry
  logic [Pairs-1:0] written;
  logic written_1;
  logic written_2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
    end else if (ctrl.tbl_wr) begin
      written[ctrl.tbl_addr] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    written_1 <= written[table_addr];
    written_2 <= written_1;
  end

  assign table_entry = written_2 ? entry_t'(table_rdata) : ResetEntry;

  // read answers
  logic read_1;
  logic read_2;
  logic fetch_1;
  logic fetch_2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_1  <= 1'b0;
      read_2  <= 1'b0;
      fetch_1 <= 1'b0;
      fetch_2 <= 1'b0;
    end else begin
      read_1  <= ctrl.tbl_rd;
      read_2  <= read_1;
      fetch_1 <= fetch_req;
      fetch_2 <= fetch_1;
    end
  end

  assign ctrl.tbl_rd_valid = read_2;
  assign ctrl.tbl_rdata = table_entry;

  // issue schedule
  logic issuing;
  logic [StepW-1:0] step;
  logic [PairW-1:0] issue_pair;
  logic load_first;
  logic load_pair;

  assign load_first = pending_q && gen_count == CountLoad;
  assign load_pair  = load_first || (issuing && step == LastStep && issue_pair != LastPair);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issuing <= 1'b0;
      step <= '0;
      issue_pair <= '0;
    end else if (load_first) begin
      issuing <= 1'b1;
      step <= '0;
      issue_pair <= '0;
    end else if (issuing) begin
      if (step == LastStep) begin
        step <= '0;
        issue_pair <= issue_pair + 1'b1;
        if (issue_pair == LastPair) begin
          issuing <= 1'b0;
        end
      end else begin
        step <= step + 1'b1;
      end
    end
  end

  // prefetch of the next pair's entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_busy <= 1'b0;
      fetch_pair <= '0;
      next_valid <= 1'b0;
    end else if (ctrl.commit) begin
      fetch_busy <= 1'b0;
      fetch_pair <= '0;
      next_valid <= 1'b0;
    end else begin
      if (fetch_req) begin
        fetch_busy <= 1'b1;
      end
      if (load_pair) begin
        next_valid <= 1'b0;
      end
      if (fetch_2) begin
        fetch_busy <= 1'b0;
        fetch_pair <= fetch_pair + 1'b1;
        next_valid <= 1'b1;
      end
    end
  end

  // committed integer delays
  logic [IntDelayW-1:0] delays[TapBanks][Pairs];

  always_ff @(posedge clk) begin
    if (fetch_2) begin
      next_entry <= table_entry;
      delays[write_bank][fetch_pair[PairW-1:0]] <= table_entry.delay[DelayW-1:DelayFracW];
    end
  end

  assign tap.delay_value = delays[active_q][tap.delay_pair];

  // pair in the multiplier
  logic [DelayFracW-1:0] frac_q;
  logic signed [WeightW-1:0] weight_q;
  logic signed [WeightW-1:0] issue_weight;

  always_ff @(posedge clk) begin
    if (load_pair) begin
      frac_q   <= next_entry.delay[DelayFracW-1:0];
      weight_q <= next_entry.weight;
    end
  end

  assign issue_weight = chan_mask_q[issue_pair[ChannelW-1:0]] ? weight_q : '0;

  logic word_we;
  logic [TapAddrW-1:0] word_addr;
  logic [TapWordW-1:0] word_data;

  enm_bf_steer_mac #(
      .RoundW(RoundW)
  ) u_mac (
      .clk(clk),
      .rst_n(rst_n),
      .issue(issuing),
      .round(step[StepW-1:TapIndexW]),
      .tap_index(step[TapIndexW-1:0]),
      .pair(issue_pair),
      .frac(frac_q),
      .weight(issue_weight),
      .word_we(word_we),
      .word_addr(word_addr),
      .word_data(word_data)
  );

  // tap banks, the generator in the inactive one and the engine in the bank it names
  logic [TapBanks-1:0][TapWordW-1:0] bank_rdata;
  logic rd_bank_1;
  logic rd_bank_2;

  for (genvar bank = 0; bank < TapBanks; bank++) begin : g_bank
    logic gen_here;
    logic read_here;

    assign gen_here  = word_we && write_bank == 1'(bank);
    assign read_here = tap.rd_en && tap.rd_bank == 1'(bank);

    enm_ram_sp #(
        .Words(TapBankWords),
        .Width(TapWordW)
    ) u_bank (
        .clk(clk),
        .en(gen_here || read_here),
        .we(gen_here),
        .addr(gen_here ? word_addr : tap.rd_addr),
        .wdata(word_data),
        .rdata(bank_rdata[bank])
    );
  end

  always_ff @(posedge clk) begin
    rd_bank_1 <= tap.rd_bank;
    rd_bank_2 <= rd_bank_1;
  end

  assign tap.rd_data = bank_rdata[rd_bank_2];

endmodule
