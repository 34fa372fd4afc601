module tb_sync;
  import enm_fe_pkg::*;

  // 96 MHz
  logic clk = 1'b0;
  always #5208 clk = ~clk;

  logic   rst_n = 1'b0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  enm_fe_metric_if metric ();
  enm_fe_rec_if rec ();
  enm_fe_ctrl_if ctrl ();

  enm_fe_sync dut (
      .clk(clk),
      .rst_n(rst_n),
      .metric(metric.sink),
      .rec(rec.source),
      .ctrl(ctrl.sync)
  );

  string test_name = "sync_single_pair";
  string vector_dir = "../vectors";
  longint watchdog = 4000000;
  int test_errors = 0;
  int seed = 1;

  // sink and source behaviour
  logic sink_open = 1'b1;
  int sink_percent = 60;
  int gap_percent = 30;

  // expected records, in order
  record_t expected[$];
  int records_seen = 0;

  // event pulses since the last check
  int seen_unpaired = 0;
  int seen_sync = 0;
  int seen_busy = 0;
  int seen_cut = 0;

  // expectations of the sample last handed over
  logic pending_valid = 1'b0;
  int pending_unpaired;
  int pending_record;
  int pending_busy;
  int pending_hist;
  longint pending_count;
  int samples_driven = 0;
  int line_number = 0;

  function automatic void tb_error(string message);
    test_errors++;
    if (test_errors <= 30) $error("[%0d] line %0d: %s", cycle, line_number, message);
  endfunction

  // the testbench drives and samples at the falling edge, so that it never races the
  // registers of the unit in either simulator
  logic metric_taken = 1'b0;
  logic record_taken = 1'b0;
  record_t record_head;

  always_ff @(posedge clk) begin
    metric_taken <= metric.valid && metric.ready;
    record_taken <= rec.valid && rec.ready;
    record_head  <= rec.rec;
  end

  // cycles from taking a sample to being ready for the next one
  longint busy_start = -1;
  longint busy_longest = 0;
  longint busy_shortest = 0;
  longint paired_longest = 0;
  logic   busy_paired = 1'b0;

  always @(negedge clk) begin
    if (rst_n && ctrl.enable) begin
      if (metric_taken) begin
        busy_start  = cycle - 1;
        busy_paired = 1'b0;
      end else if (busy_start >= 0 && metric.ready) begin
        if (cycle - busy_start > busy_longest) busy_longest = cycle - busy_start;
        if (busy_shortest == 0 || cycle - busy_start < busy_shortest) begin
          busy_shortest = cycle - busy_start;
        end
        if (busy_paired && cycle - busy_start > paired_longest) begin
          paired_longest = cycle - busy_start;
        end
        busy_start = -1;
      end else if (ctrl.ev_sync || ctrl.ev_busy) begin
        busy_paired = 1'b1;
      end
    end else begin
      busy_start = -1;
    end
  end

  // enable cleared a set number of cycles after the next sample is taken
  localparam int HaltSettle = 1000;
  logic   halt_armed = 1'b0;
  logic   halt_busy = 1'b0;
  longint halt_delay = 0;
  longint halt_taken = -1;

  always @(negedge clk) begin
    if (halt_armed && halt_taken < 0 && metric_taken) halt_taken = cycle - 1;
    if (halt_armed && halt_taken >= 0 && cycle >= halt_taken + halt_delay) begin
      halt_busy   = !metric.ready;
      ctrl.enable = 1'b0;
      halt_armed  = 1'b0;
    end
  end

  // monitors
  always @(negedge clk) begin
    if (rst_n) begin
      if (ctrl.ev_unpaired) seen_unpaired++;
      if (ctrl.ev_sync) seen_sync++;
      if (ctrl.ev_busy) seen_busy++;
      if (ctrl.ev_cut_queue) seen_cut++;
      if (record_taken) begin
        records_seen++;
        if (expected.size() == 0) begin
          tb_error($sformatf("record seq %0d not expected", record_head.seq));
        end else begin
          record_t want;
          want = expected.pop_front();
          if (record_head !== want) begin
            tb_error($sformatf("record mismatch\n  got  %p\n  want %p", record_head, want));
          end
        end
      end
      if (cycle == watchdog) begin
        tb_error($sformatf("watchdog: %0d cycles", watchdog));
        finish_test();
      end
    end
  end

  // an armed take raises ready in the cycle of the next push, which must meet a full queue
  logic take_armed = 1'b0;
  int   takes_at_push = 0;

  always @(negedge clk) begin
    rec.ready = sink_open && ($urandom_range(99) < sink_percent);
    if (rst_n && take_armed && dut.push) begin
      if (ctrl.queue_depth != 2'(QueueDepth) || !rec.valid) begin
        tb_error($sformatf("push with a take armed meets a queue of %0d", ctrl.queue_depth));
      end
      rec.ready  = 1'b1;
      take_armed = 1'b0;
      takes_at_push++;
    end
  end

  function automatic void check_pending();
    if (!pending_valid) return;
    if (seen_unpaired != pending_unpaired) begin
      tb_error(
          $sformatf(
          "sample %08h: %0d unpaired, expected %0d", pending_count, seen_unpaired, pending_unpaired
          ));
    end
    if (seen_sync != pending_record) begin
      tb_error(
          $sformatf(
          "sample %08h: %0d records queued, expected %0d", pending_count, seen_sync, pending_record
          ));
    end
    if (seen_busy != pending_busy) begin
      tb_error($sformatf(
               "sample %08h: %0d busy drops, expected %0d", pending_count, seen_busy, pending_busy
               ));
    end
    if (int'(ctrl.hist_count) != pending_hist) begin
      tb_error($sformatf(
               "sample %08h: history holds %0d, expected %0d",
               pending_count,
               ctrl.hist_count,
               pending_hist
               ));
    end
    if (seen_cut != 0) begin
      tb_error($sformatf("sample %08h: %0d cut pulses while enabled", pending_count, seen_cut));
    end
    seen_unpaired = 0;
    seen_sync = 0;
    seen_busy = 0;
    seen_cut = 0;
    pending_valid = 1'b0;
  endfunction

  // the unit is idle once it takes a beat again, and its event pulses are out
  task automatic wait_idle();
    repeat (3) @(negedge clk);
    while (metric.ready !== 1'b1) @(negedge clk);
    repeat (3) @(negedge clk);
  endtask

  task automatic drive_sample(input logic [TimeW-1:0] count, input logic [CorrW-1:0] corr_i,
                              input logic [CorrW-1:0] corr_q, input logic [MetricW-1:0] value,
                              input logic [EnergyW-1:0] energy, input logic above);
    while ($urandom_range(99) < gap_percent) @(negedge clk);
    metric.valid  = 1'b1;
    metric.count  = count;
    metric.corr_i = corr_i;
    metric.corr_q = corr_q;
    metric.metric = value;
    metric.energy = energy;
    metric.above  = above;
    do @(negedge clk); while (!metric_taken);
    check_pending();
    metric.valid = 1'b0;
    samples_driven++;
  endtask

  task automatic finish_test();
    $display("%0d samples, %0d records checked, %0d cycles", samples_driven, records_seen, cycle);
    if (takes_at_push != 0) $display("%0d heads taken in the cycle of a push", takes_at_push);
    $display("cycles per sample: shortest %0d, longest %0d, longest with a pairing %0d",
             busy_shortest, busy_longest, paired_longest);
    if (test_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", test_errors);
    $finish;
  endtask

  task automatic run_vectors(input string path);
    int file;
    string line;
    string word;
    longint unsigned values[12];
    record_t want;
    file = $fopen(path, "r");
    if (file == 0) begin
      tb_error($sformatf("cannot open %s", path));
      return;
    end
    while (!$feof(
        file
    )) begin
      if ($fgets(line, file) == 0) break;
      line_number++;
      word = "";
      void'($sscanf(
          line,
          "%s %h %h %h %h %h %h %h %h %h %h %h %h",
          word,
          values[0],
          values[1],
          values[2],
          values[3],
          values[4],
          values[5],
          values[6],
          values[7],
          values[8],
          values[9],
          values[10],
          values[11]
      ));
      // the count of fields read differs between simulators on a short line, so it is not used
      if (word.len() == 0) continue;
      if (word == "cfg") begin
        wait_idle();
        check_pending();
        ctrl.cluster_span = SpanW'(values[0]);
        ctrl.ref_ratio = RatioW'(values[1]);
        ctrl.doppler_tol = TolW'(values[2]);
        ctrl.replica_k = KW'(values[3]);
        ctrl.carrier_inc = PhaseW'(values[4]);
        @(negedge clk);
      end else if (word == "fmt") begin
        wait_idle();
        check_pending();
        ctrl.formats[values[0]] = '{
            spacing: SpacingW'(values[1]),
            offset: OffsetW'(values[2]),
            length: LengthW'(values[3])
        };
        @(negedge clk);
      end else if (word == "enable") begin
        wait_idle();
        check_pending();
        ctrl.enable = 1'b1;
        repeat (2) @(negedge clk);
      end else if (word == "disable") begin
        wait_idle();
        check_pending();
        ctrl.enable = 1'b0;
        repeat (8) @(negedge clk);
        if (seen_cut != int'(values[0])) begin
          tb_error($sformatf("%0d queued records cut, expected %0d", seen_cut, values[0]));
        end
        if (ctrl.queue_depth != 0 || ctrl.hist_count != 0) begin
          tb_error($sformatf(
                   "queue %0d and history %0d after disable", ctrl.queue_depth, ctrl.hist_count));
        end
        seen_cut = 0;
      end else if (word == "halt") begin
        // arm after the previous sample's taken flag has fallen
        @(negedge clk);
        halt_delay = longint'(values[0]);
        halt_taken = -1;
        halt_armed = 1'b1;
      end else if (word == "halted") begin
        // wait past the longest completion, so that a push that was not abandoned shows
        while (halt_taken < 0 || cycle < halt_taken + HaltSettle) @(negedge clk);
        if (halt_armed || ctrl.enable) tb_error("enable not cleared by the halt");
        if (!halt_busy) tb_error("enable cleared after the completion had ended");
        if (seen_cut != int'(values[0])) begin
          tb_error($sformatf("%0d queued records cut, expected %0d", seen_cut, values[0]));
        end
        seen_cut = 0;
        check_pending();
        if (ctrl.queue_depth != 0 || ctrl.hist_count != 0 || rec.valid) begin
          tb_error($sformatf(
                   "queue %0d and history %0d after halt", ctrl.queue_depth, ctrl.hist_count));
        end
        if (metric.ready !== 1'b1) tb_error("metric ready low while disabled");
      end else if (word == "reset") begin
        // somewhere in the work on the last sample, often inside its completion
        repeat ($urandom_range(600)) @(negedge clk);
        rst_n = 1'b0;
        ctrl.enable = 1'b0;
        repeat (3) @(negedge clk);
        if (metric.ready !== 1'b0) tb_error("metric ready high in reset");
        rst_n = 1'b1;
        @(negedge clk);
        if (ctrl.queue_depth != 0 || ctrl.hist_count != 0 || rec.valid) begin
          tb_error($sformatf(
                   "queue %0d and history %0d after reset", ctrl.queue_depth, ctrl.hist_count));
        end
        pending_valid = 1'b0;
        seen_unpaired = 0;
        seen_sync = 0;
        seen_busy = 0;
        seen_cut = 0;
      end else if (word == "take_at_push") begin
        take_armed = 1'b1;
      end else if (word == "sink") begin
        sink_open = values[0] != 0;
      end else if (word == "drain") begin
        wait_idle();
        check_pending();
        while (ctrl.queue_depth != 0) @(negedge clk);
      end else if (word == "smp") begin
        drive_sample(TimeW'(values[0]), CorrW'(values[1]), CorrW'(values[2]), MetricW'(values[3]),
                     EnergyW'(values[4]), values[5] != 0);
        pending_valid = 1'b1;
        pending_count = longint'(values[0]);
        pending_unpaired = int'(values[6]);
        pending_record = int'(values[7]);
        pending_busy = int'(values[8]);
        pending_hist = int'(values[9]);
      end else if (word == "rec") begin
        want.cls = ClassW'(values[0]);
        want.seq = SeqW'(values[1]);
        want.first_time = PosW'(values[2]);
        want.step = StepW'(values[3]);
        want.doppler = StepW'(values[4]);
        want.start = PosW'(values[5]);
        want.rot_inc = PhaseW'(values[6]);
        want.length = LengthW'(values[7]);
        want.metric1 = MetricW'(values[8]);
        want.metric2 = MetricW'(values[9]);
        want.energy = EnergyW'(values[10]);
        expected.push_back(want);
      end else if (word == "end") begin
        wait_idle();
        check_pending();
        while (expected.size() != 0 && ctrl.queue_depth != 0) @(negedge clk);
        repeat (4) @(negedge clk);
        if (expected.size() != 0) begin
          tb_error($sformatf("%0d expected records never delivered", expected.size()));
        end
        if (take_armed) tb_error("a take armed at a push was never reached");
        break;
      end else begin
        tb_error($sformatf("unknown vector line: %s", line));
      end
    end
    $fclose(file);
    if (word != "end") tb_error("vector file ends without its end line");
    if (samples_driven == 0) tb_error("no sample driven");
  endtask

  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("VECTORS=%s", vector_dir));
    void'($value$plusargs("WATCHDOG=%d", watchdog));
    void'($value$plusargs("SINK=%d", sink_percent));
    void'($value$plusargs("GAP=%d", gap_percent));

    metric.valid = 1'b0;
    ctrl.enable = 1'b0;
    ctrl.carrier_inc = CarrierReset;
    ctrl.threshold = ThresholdReset;
    ctrl.doppler_tol = DopplerTolReset;
    ctrl.replica_len = ReplicaLenReset;
    ctrl.replica_k = ReplicaKReset;
    ctrl.cluster_span = ClusterSpanReset;
    ctrl.ref_ratio = RefRatioReset;
    ctrl.formats = '0;
    ctrl.count_load = 1'b0;
    ctrl.count_value = '0;
    ctrl.rep_we = 1'b0;
    ctrl.rep_addr = '0;
    ctrl.rep_data = '0;

    repeat (5) @(negedge clk);
    if (metric.ready !== 1'b0) tb_error("metric ready high in reset");
    rst_n = 1'b1;
    @(negedge clk);

    run_vectors({vector_dir, "/", test_name, ".vec"});
    finish_test();
  end

endmodule
