module tb_steer;
  import enm_bf_pkg::*;

  // 96 MHz
  logic clk = 1'b0;
  always #5208 clk = ~clk;

  logic   rst_n = 1'b0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  enm_bf_ctrl_if ctrl ();
  enm_bf_pass_if pass ();
  enm_bf_tap_if tap ();

  enm_bf_steer dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctrl (ctrl.steer),
      .pass (pass.steer),
      .tap  (tap.steer)
  );

  localparam int HoldNone = 0;
  localparam int HoldStraddle = 1;
  localparam int HoldPeriodic = 2;
  localparam int FrameSpacing = 960;

  string test_name = "steer_reset_values";
  longint watchdog = 400000;
  int test_errors = 0;

  function automatic void tb_error(string message);
    test_errors++;
    if (test_errors <= 30) $error("[%0d] %s", cycle, message);
  endfunction

  // expected state, kept by the monitor
  entry_t exp_table[Pairs];
  logic in_commit = 1'b0;
  longint commit_access = 0;
  longint swap_cycle = -1;
  logic exp_active = 1'b0;
  logic exp_valid = 1'b0;
  int swaps_seen = 0;
  int reads_checked = 0;
  int resets_seen = 0;

  function automatic void reset_table();
    for (int pair = 0; pair < Pairs; pair++) begin
      exp_table[pair] = '{weight: WeightReset, delay: DelayReset};
    end
  endfunction

  // table port driver: queued writes every two cycles and reads every four, like the apb
  typedef struct {
    logic write;
    logic [PairW-1:0] addr;
    entry_t data;
  } table_op_t;

  table_op_t table_ops[$];
  longint op_next = 0;
  logic random_reads = 1'b0;

  always @(negedge clk) begin
    ctrl.tbl_wr = 1'b0;
    ctrl.tbl_rd = 1'b0;
    if (rst_n && cycle >= op_next) begin
      if (table_ops.size() > 0) begin
        table_op_t op;
        op = table_ops.pop_front();
        ctrl.tbl_addr = op.addr;
        if (op.write) begin
          ctrl.tbl_wr = 1'b1;
          ctrl.tbl_wdata = op.data;
          exp_table[op.addr] = op.data;
          op_next = cycle + 2;
        end else begin
          ctrl.tbl_rd = 1'b1;
          op_next = cycle + 4;
        end
      end else if (random_reads && in_commit) begin
        ctrl.tbl_rd = 1'b1;
        ctrl.tbl_addr = PairW'($urandom_range(Pairs - 1, 0));
        op_next = cycle + 4 + longint'($urandom_range(8, 0));
      end
    end
  end

  // passes, as the engine starts them: never while one runs and never in a swap cycle
  longint pass_wanted[$];
  longint pass_end = -1;
  logic old_running;
  int passes_started = 0;
  int passes_deferred = 0;

  // monitor
  logic [1:0] read_valid_hist = '0;
  logic [PairW-1:0] read_addr_hist[2];

  always @(negedge clk) begin
    logic exp_swap;
    #1;
    if (!rst_n) begin
      pass.running = 1'b0;
      pass_end = -1;
      pass_wanted.delete();
      in_commit = 1'b0;
      exp_active = 1'b0;
      exp_valid = 1'b0;
      read_valid_hist = '0;
    end else begin
      old_running = pass_end >= cycle;
      if (pass_wanted.size() > 0 && cycle >= pass_wanted[0] && !old_running) begin
        if (tap.swap) begin
          passes_deferred++;
        end else begin
          void'(pass_wanted.pop_front());
          pass_end = cycle + PassCycles - 1;
          passes_started++;
        end
      end
      pass.running = pass_end >= cycle;
      #1;

      if (ctrl.commit) begin
        if (in_commit) tb_error("commit pulse while a commit is pending");
        in_commit = 1'b1;
        commit_access = cycle - 1;
      end
      exp_swap = in_commit && cycle >= commit_access + GenCycles && !old_running;

      if (ctrl.commit_pending !== in_commit) begin
        tb_error($sformatf("commit_pending %b, expected %b", ctrl.commit_pending, in_commit));
      end
      if (tap.swap !== exp_swap || ctrl.ev_commit_done !== exp_swap) begin
        tb_error($sformatf(
                 "swap %b ev_commit_done %b, expected %b (commit access %0d)",
                 tap.swap,
                 ctrl.ev_commit_done,
                 exp_swap,
                 commit_access
                 ));
      end
      if (tap.active_bank !== exp_active) begin
        tb_error($sformatf("active_bank %b, expected %b", tap.active_bank, exp_active));
      end
      if (ctrl.bank_valid !== exp_valid) begin
        tb_error($sformatf("bank_valid %b, expected %b", ctrl.bank_valid, exp_valid));
      end
      if (exp_swap) begin
        swap_cycle = cycle;
        swaps_seen++;
        in_commit  = 1'b0;
        exp_active = !exp_active;
        exp_valid  = 1'b1;
        pass_wanted.delete();
      end

      // table reads answered two cycles later
      if (ctrl.tbl_rd_valid !== read_valid_hist[1]) begin
        tb_error($sformatf("tbl_rd_valid %b, expected %b", ctrl.tbl_rd_valid, read_valid_hist[1]));
      end else if (read_valid_hist[1]) begin
        reads_checked++;
        if (ctrl.tbl_rdata !== exp_table[read_addr_hist[1]]) begin
          tb_error($sformatf(
                   "table entry %0d read %h, expected %h",
                   read_addr_hist[1],
                   ctrl.tbl_rdata,
                   exp_table[read_addr_hist[1]]
                   ));
        end
      end
      read_valid_hist   = {read_valid_hist[0], ctrl.tbl_rd};
      read_addr_hist[1] = read_addr_hist[0];
      read_addr_hist[0] = ctrl.tbl_addr;
    end
  end

  // watchdog
  always @(posedge clk) begin
    if (cycle == watchdog) begin
      tb_error($sformatf("watchdog: %0d cycles", watchdog));
      finish();
    end
  end

  // vector file
  int vec_file;

  function automatic int read_int();
    int value;
    if ($fscanf(vec_file, "%d", value) != 1) begin
      tb_error("vector file ended early");
      return 0;
    end
    return value;
  endfunction

  function automatic logic [TapWordW-1:0] read_word();
    logic [TapWordW-1:0] value;
    if ($fscanf(vec_file, "%h", value) != 1) begin
      tb_error("vector file ended early");
      return '0;
    end
    return value;
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_table_idle();
    while (table_ops.size() > 0 || cycle < op_next + 2) @(negedge clk);
  endtask

  task automatic apply_reset(int count);
    @(negedge clk);
    rst_n = 1'b0;
    resets_seen++;
    reset_table();
    table_ops.delete();
    wait_cycles(count);
    rst_n = 1'b1;
  endtask

  task automatic read_table();
    int answered_start;
    answered_start = reads_checked;
    for (int pair = 0; pair < Pairs; pair++) begin
      table_ops.push_back('{write: 1'b0, addr: PairW'(pair), data: '0});
    end
    wait_table_idle();
    if (reads_checked - answered_start != Pairs) begin
      tb_error($sformatf("%0d of %0d table reads answered", reads_checked - answered_start, Pairs));
    end
  endtask

  // expected contents of each committed bank
  logic [TapWordW-1:0] bank_words[2][TapBankWords];
  logic [IntDelayW-1:0] bank_delays[2][Pairs];
  logic [Beams-1:0] bank_masks[2];
  logic bank_known[2] = '{1'b0, 1'b0};

  task automatic check_bank(logic bank, string label);
    int mismatches;
    mismatches = 0;
    @(negedge clk);
    for (int index = 0; index < TapBankWords + TapRdLatency; index++) begin
      tap.rd_en   = index < TapBankWords;
      tap.rd_bank = bank;
      tap.rd_addr = TapAddrW'(index);
      if (index >= TapRdLatency) begin
        if (tap.rd_data !== bank_words[bank][index-TapRdLatency]) begin
          mismatches++;
          tb_error($sformatf(
                   "%s bank %0d word %0d read %h, expected %h",
                   label,
                   bank,
                   index - TapRdLatency,
                   tap.rd_data,
                   bank_words[bank][index-TapRdLatency]
                   ));
        end
      end
      @(negedge clk);
    end
    tap.rd_en = 1'b0;
    $display("[%0d] %s: bank %0d, %0d words compared, %0d mismatches", cycle, label, bank,
             TapBankWords, mismatches);
  endtask

  task automatic check_delays(logic bank);
    for (int pair = 0; pair < Pairs; pair++) begin
      tap.delay_pair = PairW'(pair);
      #10;
      if (tap.delay_value !== bank_delays[bank][pair]) begin
        tb_error($sformatf(
                 "bank %0d pair %0d delay %0d, expected %0d",
                 bank,
                 pair,
                 tap.delay_value,
                 bank_delays[bank][pair]
                 ));
      end
    end
    if (tap.beam_mask !== bank_masks[bank]) begin
      tb_error($sformatf("bank %0d beam mask %h, expected %h", bank, tap.beam_mask, bank_masks[bank]
               ));
    end
  endtask

  // one set: write, read back, commit, wait for the swap or reset in the middle, check
  task automatic run_set(int index);
    int abort;
    int hold;
    int lead;
    int back;
    int reads;
    int beam_mask;
    int chan_mask;
    int flags[Pairs];
    int delay;
    int weight;
    int writes;
    string word;
    logic target;
    longint access;
    logic [TapWordW-1:0] words[TapBankWords];
    logic [IntDelayW-1:0] delays[Pairs];
    entry_t final_table[Pairs];

    if ($fscanf(vec_file, " %s", word) != 1 || word != "set") begin
      tb_error($sformatf("set %0d: no set line", index));
      return;
    end
    abort = read_int();
    hold = read_int();
    lead = read_int();
    back = read_int();
    reads = read_int();
    beam_mask = read_int();
    chan_mask = read_int();
    writes = 0;
    for (int pair = 0; pair < Pairs; pair++) begin
      flags[pair] = read_int();
      delay = read_int();
      weight = read_int();
      final_table[pair] = '{weight: WeightW'(weight), delay: DelayW'(delay)};
      if (flags[pair] != 0) writes++;
    end
    for (int w = 0; w < TapBankWords; w++) words[w] = read_word();
    for (int pair = 0; pair < Pairs; pair++) delays[pair] = IntDelayW'(read_int());
    $display("[%0d] set %0d: %0d writes, abort %0d, hold %0d lead %0d back %0d, reads %0d", cycle,
             index, writes, abort, hold, lead, back, reads);

    // the table before the writes, then after them
    read_table();
    for (int pair = 0; pair < Pairs; pair++) begin
      if (flags[pair] == 0 && exp_table[pair] != final_table[pair]) begin
        tb_error($sformatf("pair %0d: table before set %0d differs from the vectors", pair, index));
      end
      if (flags[pair] != 0) begin
        table_ops.push_back('{write: 1'b1, addr: PairW'(pair), data: final_table[pair]});
      end
    end
    wait_table_idle();
    for (int pair = 0; pair < Pairs; pair++) begin
      if (exp_table[pair] != final_table[pair]) begin
        tb_error($sformatf("pair %0d: written table differs from the vectors", pair));
      end
    end
    read_table();

    // commit
    target = !exp_active;
    ctrl.beam_mask = Beams'(beam_mask);
    ctrl.chan_mask = Channels'(chan_mask);
    @(negedge clk);
    ctrl.commit = 1'b1;
    access = cycle - 1;
    if (abort == 1) begin
      rst_n = 1'b0;
    end
    @(negedge clk);
    ctrl.commit = 1'b0;
    random_reads = reads != 0;
    op_next = cycle;
    ctrl.beam_mask = ~Beams'(beam_mask);
    ctrl.chan_mask = ~Channels'(chan_mask);

    if (hold == HoldStraddle) begin
      pass_wanted.push_back(access + GenCycles - lead);
      if (back == 1) pass_wanted.push_back(access + GenCycles - lead + PassCycles);
      if (back == 2) pass_wanted.push_back(access + GenCycles - lead + PassCycles + 1);
    end else if (hold == HoldPeriodic) begin
      longint start;
      start = access + longint'($urandom_range(FrameSpacing - 1, 0));
      while (start < access + GenCycles + 2 * FrameSpacing) begin
        pass_wanted.push_back(start);
        start += FrameSpacing - 40 + longint'($urandom_range(80, 0));
      end
    end

    if (abort != 0) begin
      while (cycle < access + abort) @(negedge clk);
      rst_n = 1'b0;
      resets_seen++;
      reset_table();
      table_ops.delete();
      random_reads = 1'b0;
      wait_cycles(1 + $urandom_range(2, 0));
      rst_n = 1'b1;
      wait_cycles(GenCycles + 2 * PassCycles);
      if (swap_cycle > access) tb_error("swap after a reset in generation");
      $display("[%0d] set %0d: reset %0d cycles after the commit, nothing swapped", cycle, index,
               abort);
      return;
    end

    while (in_commit) @(negedge clk);
    random_reads = 1'b0;
    $display("[%0d] set %0d: swap %0d cycles after the commit, %0d passes deferred", cycle, index,
             swap_cycle - access, passes_deferred);
    if (exp_active != target) tb_error("swap did not activate the generated bank");

    bank_words[target]  = words;
    bank_delays[target] = delays;
    bank_masks[target]  = Beams'(beam_mask);
    wait_table_idle();
    check_bank(target, "new set");
    check_delays(target);

    // the bank of the previous set is untouched
    if (bank_known[!target]) check_bank(!target, "previous set");
    bank_known[target] = 1'b1;
  endtask

  function automatic void finish();
    if (test_errors == 0 && swaps_seen > 0) begin
      $display("TEST PASSED: %0d swaps, %0d table reads, %0d passes, %0d resets", swaps_seen,
               reads_checked, passes_started, resets_seen);
    end else begin
      $display("TEST FAILED: %0d errors, %0d swaps", test_errors, swaps_seen);
    end
    $finish;
  endfunction

  initial begin
    int sets;
    string word;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("WATCHDOG=%d", watchdog));
    ctrl.commit = 1'b0;
    ctrl.tbl_wr = 1'b0;
    ctrl.tbl_rd = 1'b0;
    ctrl.tbl_addr = '0;
    ctrl.tbl_wdata = '0;
    ctrl.beam_mask = '1;
    ctrl.chan_mask = '1;
    pass.running = 1'b0;
    tap.rd_en = 1'b0;
    tap.rd_bank = 1'b0;
    tap.rd_addr = '0;
    tap.delay_pair = '0;
    reset_table();

    vec_file = $fopen("steer.vec", "r");
    if (vec_file == 0) begin
      tb_error("cannot open steer.vec");
      finish();
    end
    if ($fscanf(vec_file, " %s", word) != 1 || word != "sets") tb_error("no sets line");
    sets = read_int();
    $display("test %s: %0d sets", test_name, sets);

    wait_cycles(3);
    apply_reset(5);
    wait_cycles(2);
    for (int index = 0; index < sets && test_errors == 0; index++) begin
      run_set(index);
    end
    wait_cycles(10);
    finish();
  end

endmodule
