module tb_sbm;
  import enm_pkg::*;
  import enm_code_model_pkg::*;
  import sbm_tb_pkg::*;

  // 96 MHz
  logic clk = 1'b0;
  always #5208 clk = ~clk;

  logic   rst_n = 1'b0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  enm_burst_if burst ();
  enm_soft_rd_if soft_rd ();
  enm_job_if job ();
  enm_release_if release_if ();
  enm_event_if event_if ();
  enm_ctrl_if ctrl ();

  enm_sbm dut (
      .clk(clk),
      .rst_n(rst_n),
      .burst(burst.manager),
      .soft_rd(soft_rd.server),
      .job(job.manager),
      .release_in(release_if.manager),
      .event_out(event_if.manager),
      .ctrl(ctrl.manager)
  );

  sbm_scoreboard sb = new();
  sbm_ingest ingest = new();
  sbm_decoder decoder = new();
  sbm_feedback feedback = new();
  sbm_control control = new();

  string test_name = "sbm_rules";
  longint watchdog = 400000;
  int test_errors = 0;
  sbm_sample_t sample;

  function automatic void tb_error(string message);
    test_errors++;
    if (test_errors <= 30) $display("[%0d] ERROR %s", cycle, message);
  endfunction

  // sample, check, then drive the next cycle
  always @(posedge clk) begin
    sample.cycle = cycle;
    sample.desc_valid = burst.desc_valid;
    sample.desc_ready = burst.desc_ready === 1'b1;
    sample.desc_link = int'(burst.desc_link);
    sample.desc_proc = int'(burst.desc_proc);
    sample.desc_seq = int'(burst.desc_seq);
    sample.desc_inc = int'(burst.desc_inc);
    sample.desc_erased = burst.desc_erased;
    sample.desc_bank = int'(burst.desc_bank);
    sample.rd_en = burst.rd_en === 1'b1;
    sample.rd_bank = int'(burst.rd_bank);
    sample.rd_index = int'(burst.rd_index);
    sample.bank_free = burst.bank_free === 1'b1;
    sample.admit = burst.admit === 1'b1;
    sample.job_valid = job.valid === 1'b1;
    sample.job_ready = job.ready;
    sample.job_buf = int'(job.buf_id);
    sample.job_mask = job.mask;
    sample.req_valid = soft_rd.req_valid;
    sample.req_ready = soft_rd.req_ready === 1'b1;
    sample.req_addr = int'(soft_rd.req_addr);
    sample.rsp_valid = soft_rd.rsp_valid === 1'b1;
    sample.rsp_data = soft_rd.rsp_data;
    sample.release_valid = release_if.valid;
    sample.release_ready = release_if.ready === 1'b1;
    sample.release_pass = release_if.pass;
    sample.release_rank = int'(release_if.rank);
    sample.event_valid = event_if.valid === 1'b1;
    sample.event_hdr = event_if.hdr;
    sample.room = event_if.room;
    sample.max_tx = int'(ctrl.max_tx);
    sample.lifetime = int'(ctrl.lifetime);
    sample.share = int'(ctrl.share);
    sample.tick = ctrl.tick;
    sample.pool_used = int'(ctrl.pool_used);
    sample.flush_start = ctrl.flush_start;
    sample.flush_link = int'(ctrl.flush_link);
    sample.flush_busy = ctrl.flush_busy === 1'b1;

    if (rst_n) begin
      sb.observe(sample);
      ingest.step(sample, sb);
      decoder.step(sample, sb);
      feedback.step(sample, sb, decoder);
    end
    control.step(sample);

    burst.desc_valid <= ingest.desc_valid;
    burst.desc_link <= LinkW'(ingest.desc_link);
    burst.desc_proc <= ProcW'(ingest.desc_proc);
    burst.desc_seq <= SeqW'(ingest.desc_seq);
    burst.desc_inc <= IncW'(ingest.desc_inc);
    burst.desc_erased <= ingest.desc_erased;
    burst.desc_bank <= ingest.desc_bank[0];
    burst.rd_data <= LlrW'(ingest.rd_data);
    job.ready <= decoder.ready;
    soft_rd.req_valid <= decoder.req_valid;
    soft_rd.req_addr <= SoftAddrW'(decoder.req_addr);
    release_if.valid <= feedback.valid;
    release_if.pass <= feedback.valid ? feedback.pass : 1'($urandom);
    release_if.rank <= feedback.valid ? RankW'(feedback.rank) : RankW'($urandom);
    event_if.room <= control.room;
    ctrl.max_tx <= CountW'(control.max_tx);
    ctrl.lifetime <= LifetimeW'(control.lifetime);
    ctrl.share <= ShareW'(control.share);
    ctrl.tick <= control.tick;
    ctrl.flush_start <= control.flush_start;
    ctrl.flush_link <= LinkW'(control.flush_link);

    if (cycle == watchdog) begin
      tb_error($sformatf("watchdog: %0d cycles", watchdog));
      finish_test();
    end
  end

  // protocol expectations of the neighbours
  a_desc_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) burst.desc_ready |-> burst.desc_valid);

  a_release_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) release_if.ready |-> release_if.valid);

  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n) job.valid && !job.ready |=> job.valid &&
      $stable(
      job.buf_id
  ) && $stable(
      job.mask
  ));

  a_admit_not_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) burst.admit |-> !burst.desc_valid &&
      event_if.room && !event_if.valid);

  a_bank_free_not_idle :
  assert property (@(posedge clk) disable iff (!rst_n) burst.bank_free |-> !burst.desc_ready);

  a_event_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) event_if.valid |-> event_if.hdr.reserved == '0);

  a_pool_range :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl.pool_used <= (BufW + 1)'(NumBufs));

  a_strobes_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        burst.desc_ready,
        burst.rd_en,
        burst.bank_free,
        burst.admit,
        job.valid,
        release_if.ready,
        event_if.valid,
        soft_rd.req_ready,
        soft_rd.rsp_valid,
        ctrl.flush_busy,
        ctrl.pool_used
      }
  ));

  a_event_known :
  assert property (@(posedge clk) disable iff (!rst_n) event_if.valid |-> !$isunknown(
      event_if.hdr
  ));

  a_job_known :
  assert property (@(posedge clk) disable iff (!rst_n) job.valid |-> !$isunknown(
      {job.buf_id, job.mask}
  ));

  a_read_known :
  assert property (@(posedge clk) disable iff (!rst_n) burst.rd_en |-> !$isunknown(
      {burst.rd_bank, burst.rd_index}
  ));

  // helpers

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic sbm_burst make(int link, int proc_id, int seq, int inc, bit erased = 0,
                                    bit pass = 0, int rank = 0);
    sbm_burst b = new(link, proc_id, seq, inc, erased);
    b.pass = pass;
    b.rank = rank;
    b.release_delay = $urandom_range(8);
    b.job_delay = $urandom_range(3);
    b.present_delay = $urandom_range(6);
    b.read_other = $urandom_range(3) == 0;
    return b;
  endfunction

  task automatic wait_answer(sbm_burst b);
    while (!b.answered) @(posedge clk);
  endtask

  task automatic run(input int link, input int proc_id, input int seq, input int inc,
                     input bit erased, input bit pass, output sbm_burst b);
    b = make(link, proc_id, seq, inc, erased, pass, $urandom_range(3));
    ingest.push(b);
    wait_answer(b);
  endtask

  // the burst is in its decode: the release is placed from here
  task automatic wait_decode(sbm_burst b);
    while (!(sb.flight == FlightDecode && sb.burst == b)) @(posedge clk);
  endtask

  task automatic wait_idle();
    do
      @(posedge clk);
    while (!ingest.idle() || sb.busy() || !decoder.idle() || feedback.valid || feedback.due >= 0);
    wait_cycles(8);
  endtask

  task automatic configure(int max_tx, int lifetime, int share);
    control.max_tx = max_tx;
    control.lifetime = lifetime;
    control.share = share;
    wait_cycles(3);
  endtask

  task automatic tick_in(int n);
    control.tick_at.push_back(cycle + n);
    wait_cycles(n + 1);
  endtask

  task automatic ticks(int n);
    repeat (n) tick_in(8);
  endtask

  task automatic flush(int link, int delay);
    control.flush_link_next = link;
    control.flush_at = cycle + delay;
  endtask

  task automatic wait_flush();
    wait_cycles(6);
    while (ctrl.flush_busy === 1'b1 || sb.model.flush_active) @(posedge clk);
  endtask

  task automatic check_pool(int expected, string where);
    wait_cycles(6);
    if (sb.model.allocated() != expected)
      tb_error(
          $sformatf(
          "%s: the model holds %0d buffers, expected %0d", where, sb.model.allocated(), expected));
    if (int'(ctrl.pool_used) != expected)
      tb_error($sformatf("%s: pool_used %0d, expected %0d", where, ctrl.pool_used, expected));
  endtask

  task automatic expect_answer(sbm_burst b, dec_type_e dtype, string what);
    if (b.answer.dtype != dtype)
      tb_error($sformatf("%s: %s answered %s", what, b.describe(), header_text(b.answer)));
  endtask

  // every row of the harq rules and of the decode outcome
  task automatic test_rules();
    sbm_burst b;
    configure(5, 1000, 4);

    run(0, 0, 1, 0, 0, 0, b);
    run(0, 0, 1, 1, 1, 0, b);
    run(0, 0, 1, 1, 0, 1, b);
    run(0, 0, 1, 0, 0, 0, b);
    run(0, 0, 2, 3, 0, 0, b);
    run(0, 0, 1, 0, 0, 0, b);
    run(0, 0, 2, 2, 0, 0, b);

    run(0, 1, 3, 0, 1, 0, b);
    run(0, 1, 3, 1, 0, 0, b);
    run(0, 1, 3, 0, 1, 0, b);
    run(0, 1, 3, 0, 0, 0, b);
    run(0, 1, 4, 0, 0, 0, b);
    run(0, 1, 5, 0, 1, 0, b);
    run(0, 1, 6, 0, 1, 0, b);

    // link 0 at a share of 4 with nothing else held is refused
    for (int p = 10; p < 13; p++) run(0, p, 0, 0, 0, 0, b);
    run(0, 2, 0, 0, 0, 0, b);
    expect_answer(b, DecBusy, "fifth buffer of a link at its share");
    run(0, 1, 6, 0, 0, 0, b);
    expect_answer(b, DecBusy, "counting process at its share");

    // every increment, then repeats with saturation, then the maximum
    configure(8, 1000, 4);
    for (int k = 1; k < NumIncs; k++) begin
      b = make(0, 0, 1, k, 0, 0);
      b.fill_random(60);
      ingest.push(b);
      wait_answer(b);
    end
    for (int k = 0; k < 2; k++) begin
      b = make(0, 0, 1, k, 0, 0);
      b.fill_random(60);
      ingest.push(b);
      wait_answer(b);
    end
    configure(7, 1000, 4);
    run(0, 0, 1, 2, 0, 0, b);
    expect_answer(b, DecFail, "decode failing at the maximum count");

    // lifetime passing in the decode
    configure(7, 2, 4);
    for (int pass = 0; pass < 2; pass++) begin
      b = make(0, 3 + pass, 0, 0, 0, pass);
      b.release_delay = 200;
      ingest.push(b);
      wait_decode(b);
      ticks(2);
      wait_answer(b);
      if (!b.answer.expired) tb_error($sformatf("%s: no expired flag", b.describe()));
    end
    wait_idle();
    flush(0, 2);
    wait_flush();
    wait_idle();

    for (int r = 0; r < NumRows; r++) begin
      if (sb.model.row_hits[r] == 0) tb_error($sformatf("rule row %s not reached", row_e'(r)));
    end
    for (int o = 0; o < NumOutcomes; o++) begin
      if (sb.model.outcome_hits[o] == 0)
        tb_error($sformatf("decode outcome %s not reached", outcome_e'(o)));
    end
  endtask

  // a burst presented around the tick that takes its own buffer to the lifetime
  task automatic test_expiry_race();
    sbm_burst b;
    int order[2][12];
    int index = 0;
    configure(15, 3, 2);
    for (int pass = 0; pass < 2; pass++) begin
      for (int offset = -3; offset <= 8; offset++) begin
        longint tick_cycle;
        int timeouts_before;
        run(2, index, 1, 0, 0, 0, b);
        ticks(2);
        wait_idle();
        timeouts_before = sb.timeouts;
        tick_cycle = cycle + 20;
        control.tick_at.push_back(tick_cycle);
        b = make(2, index, 1, 1, 0, pass);
        b.present_cycle = tick_cycle + offset;
        ingest.push(b);
        wait_answer(b);
        if (b.answer.late) begin
          order[pass][offset+3] = 1;
          if (sb.timeouts == timeouts_before)
            tb_error($sformatf("%s: late without a TIMEOUT before it", b.describe()));
        end else begin
          order[pass][offset+3] = 2;
          if (!b.answer.expired)
            tb_error($sformatf(
                     "%s: combined into an expired buffer without the expired flag", b.describe()));
        end
        wait_idle();
        check_pool(0, $sformatf("offset %0d", offset));
        index++;
      end
    end
    for (int pass = 0; pass < 2; pass++) begin
      string line = "";
      for (int offset = 0; offset < 12; offset++)
      line = {line, order[pass][offset] == 1 ? " timeout" : " burst"};
      $display("expiry race, %s, first at offsets -3 to 8:%s", pass ? "pass" : "fail", line);
    end
  endtask

  // release of one process and the next burst of the same process through the table pipeline
  task automatic test_release_grant();
    sbm_burst first;
    sbm_burst second;
    int index = 0;
    configure(15, 1000, 2);
    decoder.gap_percent = 0;
    for (int variant = 0; variant < 2; variant++) begin
      for (int offset = 0; offset <= 6; offset++) begin
        longint release_at;
        first = make(3, index, 1, 0, 0, variant);
        first.read_other = 0;
        ingest.push(first);
        wait_decode(first);
        release_at = cycle + 500;
        first.release_cycle = release_at;
        second = variant ? make(3, index, 2, 0, 0, 1) : make(3, index, 1, 1, 0, 1);
        second.present_cycle = release_at + offset;
        ingest.push(second);
        wait_answer(first);
        if (sb.last_release_handshake != release_at)
          tb_error($sformatf(
                   "offset %0d: release taken at %0d, offered at %0d",
                   offset,
                   sb.last_release_handshake,
                   release_at
                   ));
        wait_answer(second);
        $display(
            "release and grant, %s, offset %0d: release %0d, its event %0d, next descriptor %0d",
            variant ? "ACK then new frame" : "NACK then repeat", offset, release_at,
            first.decision, second.handshake);
        if (second.handshake < first.decision)
          tb_error($sformatf("%s taken before the release's decision", second.describe()));
        expect_answer(second, DecAck, $sformatf("offset %0d", offset));
        wait_idle();
        check_pool(0, $sformatf("variant %0d offset %0d", variant, offset));
        index++;
      end
    end
    decoder.gap_percent = 10;
  endtask

  // a failing release within three cycles of the tick that reaches the lifetime
  task automatic test_release_timeout();
    sbm_burst b;
    configure(15, 3, 2);
    for (int offset = -3; offset <= 3; offset++) begin
      longint release_at;
      int timeouts_before;
      int p = offset + 3;
      run(4, p, 1, 0, 0, 0, b);
      ticks(2);
      timeouts_before = sb.timeouts;
      b = make(4, p, 1, 1, 0, 0);
      b.read_other = 0;
      ingest.push(b);
      wait_decode(b);
      release_at = cycle + 500;
      b.release_cycle = release_at;
      control.tick_at.push_back(release_at + offset);
      wait_answer(b);
      if (b.answer.dtype == DecNack) begin
        if (sb.timeouts != timeouts_before)
          tb_error($sformatf("offset %0d: TIMEOUT before the decision", offset));
        wait_cycles(TimeoutBound + 20);
        if (sb.timeouts != timeouts_before + 1)
          tb_error($sformatf("offset %0d: NACK without a TIMEOUT after it", offset));
      end else if (!(b.answer.dtype == DecFail && b.answer.expired)) begin
        tb_error($sformatf("offset %0d: %s", offset, header_text(b.answer)));
      end
      $display("release and timeout, offset %0d: %s", offset,
               b.answer.dtype == DecNack ? "NACK, then TIMEOUT" : "FAIL with expired");
      wait_idle();
      check_pool(0, $sformatf("offset %0d", offset));
    end
  endtask

  // a timeout on another link frees a buffer just before a burst of a link at its share
  task automatic test_free_grant();
    sbm_burst b;
    int offsets[10] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 40};
    int busy = 0;
    int granted = 0;
    configure(15, 12, 3);
    for (int i = 0; i <= 10; i++) begin
      run(1, i, 1, 0, 0, 0, b);
      tick_in(4);
    end
    for (int p = 0; p < 3; p++) run(0, p, 1, 0, 0, 0, b);
    wait_idle();
    check_pool(14, "set-up");
    for (int j = 0; j < 10; j++) begin
      longint tick_cycle = cycle + 20;
      control.tick_at.push_back(tick_cycle);
      b = make(0, 3 + j, 1, 0, 0, 1);
      b.present_cycle = tick_cycle + offsets[j];
      ingest.push(b);
      wait_answer(b);
      if (b.answer.dtype == DecBusy) busy++;
      else granted++;
      $display("free before grant, offset %0d: %s", offsets[j],
               b.answer.dtype == DecBusy ? "BUSY" : "granted");
      wait_idle();
      while (sb.model.held(1) == 11) @(posedge clk);
      run(1, 11 + j, 1, 0, 0, 0, b);
      wait_idle();
      check_pool(14, $sformatf("offset %0d", offsets[j]));
    end
    if (busy == 0 || granted == 0)
      tb_error($sformatf("share rule seen only one way (%0d busy, %0d granted)", busy, granted));
    configure(15, 1, 3);
    wait_cycles(TimeoutBound);
    tick_in(4);
    wait_cycles(TimeoutBound);
    check_pool(0, "end");
  endtask

  // flush of a link while one of its processes decodes, and a flush request while one runs
  task automatic test_flush_locked();
    sbm_burst b;
    sbm_burst locked_burst;
    int frees_before;
    configure(15, 1000, 4);
    run(5, 1, 1, 0, 0, 0, b);
    run(5, 2, 1, 0, 0, 1, b);
    run(5, 3, 1, 0, 1, 0, b);
    run(6, 0, 1, 0, 0, 0, b);
    frees_before = sb.flush_frees;
    locked_burst = make(5, 5, 1, 0, 0, 0);
    locked_burst.release_delay = 150;
    ingest.push(locked_burst);
    wait_decode(locked_burst);
    flush(5, 5);
    wait_cycles(12);
    flush(6, 2);
    wait_answer(locked_burst);
    wait_flush();
    wait_idle();
    if (sb.flush_frees != frees_before + 2)
      tb_error($sformatf("flush freed %0d buffers, expected 2", sb.flush_frees - frees_before));
    if (sb.model.held(5) != 0) tb_error("link 5 holds buffers after its flush");
    if (sb.model.held(6) != 1) tb_error("a flush request during a flush was taken");
    check_pool(1, "after the flush of link 5");
    flush(6, 2);
    wait_flush();
    check_pool(0, "after the flush of link 6");
  endtask

  // bursts of a link at offsets from its flush, to processes with a record and counting
  task automatic test_flush_burst();
    sbm_burst b;
    int offsets[7] = '{0, 2, 4, 8, 16, 24, 40};
    configure(15, 1000, 4);
    for (int i = 0; i < 7; i++) begin
      int seen_before;
      run(6, 4, i, 0, 0, 1, b);
      run(6, 6, i, 0, 1, 0, b);
      run(6, 9, i, 0, 0, 0, b);
      wait_idle();
      flush(6, 4);
      b = make(6, i % 2 ? 6 : 4, i, 0, 0, 1);
      b.present_cycle = cycle + 4 + offsets[i];
      ingest.push(b);
      wait_answer(b);
      seen_before = b.answer.dtype == DecDup || (b.answer.count == 2);
      $display("flush meeting a burst, offset %0d, %s: %s", offsets[i],
               i % 2 ? "counting" : "record", seen_before ? "before the visit" : "after the visit");
      wait_flush();
      wait_idle();
      if (sb.model.held(6) != 0) tb_error("link 6 holds buffers after its flush");
      check_pool(0, $sformatf("offset %0d", offsets[i]));
    end
  endtask

  // lifetime written below the age of held buffers
  task automatic test_lifetime_lower();
    sbm_burst b;
    int timeouts_before;
    configure(15, 1000, 4);
    control.tick_period = 16;
    for (int p = 0; p < 3; p++) run(7, p, 1, 0, 0, 0, b);
    wait_cycles(16 * 10);
    timeouts_before = sb.timeouts;
    configure(15, 5, 4);
    wait_cycles(TimeoutBound);
    if (sb.timeouts != timeouts_before + 3)
      tb_error(
          $sformatf(
          "%0d TIMEOUTs after the lifetime was lowered, expected 3", sb.timeouts - timeouts_before
          ));
    check_pool(0, "after the lowered lifetime");

    configure(15, 1000, 4);
    b = make(7, 3, 1, 0, 0, 0);
    b.release_delay = 300;
    ingest.push(b);
    wait_decode(b);
    wait_cycles(100);
    configure(15, 1, 4);
    wait_answer(b);
    if (!(b.answer.dtype == DecFail && b.answer.expired))
      tb_error($sformatf("lifetime lowered in the decode: %s", header_text(b.answer)));
    control.tick_period = 0;
    check_pool(0, "end");
  endtask

  // faded links fill the pool, clear links keep their share
  task automatic test_pool_exhaust();
    sbm_burst b;
    int busy = 0;
    configure(15, 1000, 2);
    for (int round = 0; round < 6; round++) begin
      for (int link = 1; link <= 6; link++) begin
        run(link, round, 1, 0, 0, 0, b);
        if (b.answer.dtype == DecBusy) busy++;
      end
    end
    if (busy == 0) tb_error("faded links were never refused");
    if (sb.model.allocated() != NumBufs - 4)
      tb_error($sformatf(
               "faded links hold %0d buffers, expected %0d", sb.model.allocated(), NumBufs - 4));
    for (int i = 0; i < 2; i++) begin
      run(0, i, 1, 0, 0, 1, b);
      expect_answer(b, DecAck, "clear link 0");
    end
    for (int i = 0; i < 2; i++) begin
      run(7, i, 1, 0, 0, 0, b);
      expect_answer(b, DecNack, "clear link 7 within its share");
    end
    run(7, 2, 1, 0, 0, 0, b);
    expect_answer(b, DecBusy, "link 7 beyond its share with the pool exhausted");
    for (int link = 1; link < NumLinks; link++) begin
      flush(link, 2);
      wait_flush();
    end
    check_pool(0, "end");
  endtask

  // sequence numbers wrap after failed frames
  task automatic test_seq_wrap();
    sbm_burst b;
    configure(1, 1000, 2);
    for (int erased = 0; erased < 2; erased++) begin
      int p = 20 + erased;
      run(0, p, 3, 0, 0, 1, b);
      for (int i = 1; i < 8; i++) begin
        run(0, p, (3 + i) % 8, 0, erased, 0, b);
        expect_answer(b, DecFail, "failed frame");
      end
      run(0, p, 3, 0, 0, 1, b);
      expect_answer(b, DecAck, "new frame reusing the delivered sequence number");
    end
    check_pool(0, "end");
  endtask

  // erased bursts at the maximum count and after all five increments
  task automatic test_erased_max();
    sbm_burst b;
    configure(5, 1000, 2);
    for (int k = 0; k < 4; k++) run(0, 22, 1, k, 0, 0, b);
    run(0, 22, 1, 4, 1, 0, b);
    if (!(b.answer.dtype == DecFail && b.answer.erased && b.answer.count == 5))
      tb_error($sformatf("erased fifth transmission: %s", header_text(b.answer)));

    configure(8, 1000, 2);
    for (int k = 0; k < NumIncs; k++) run(0, 23, 1, k, 0, 0, b);
    if (b.answer.next_inc != 0)
      tb_error($sformatf("after five increments: %s", header_text(b.answer)));
    run(0, 23, 1, 0, 1, 0, b);
    if (!(b.answer.dtype == DecNack && b.answer.next_inc == 1 && b.answer.erased))
      tb_error($sformatf("erased repeat after five increments: %s", header_text(b.answer)));
    run(0, 23, 1, 1, 0, 1, b);

    configure(2, 1000, 2);
    run(0, 24, 1, 0, 1, 0, b);
    run(0, 24, 1, 0, 1, 0, b);
    expect_answer(b, DecFail, "second erased transmission at a maximum of 2");
    check_pool(0, "end");
  endtask

  // lifetime passing in a decode, with a pass and a fail
  task automatic test_expiry_decode();
    sbm_burst b;
    configure(15, 2, 2);
    for (int pass = 0; pass < 2; pass++) begin
      b = make(0, 25 + pass, 1, 0, 0, pass);
      b.release_delay = 200;
      ingest.push(b);
      wait_decode(b);
      ticks(2);
      wait_answer(b);
      if (!b.answer.expired) tb_error($sformatf("%s: no expired flag", b.describe()));
      expect_answer(b, pass ? DecAck : DecFail, "lifetime passed in the decode");
    end
    run(0, 27, 1, 0, 0, 0, b);
    expect_answer(b, DecNack, "decode before the lifetime");
    ticks(2);
    wait_cycles(TimeoutBound);
    check_pool(0, "end");
  endtask

  // a new frame restarts an active process, with its age
  task automatic test_restart();
    sbm_burst b;
    int timeouts_before;
    configure(15, 6, 2);
    run(0, 28, 1, 0, 0, 0, b);
    ticks(4);
    b = make(0, 28, 2, 0, 0, 0);
    b.fill_random(60);
    ingest.push(b);
    wait_answer(b);
    if (!(b.answer.abandoned && b.answer.count == 1 && b.answer.next_inc == 1))
      tb_error($sformatf("restart: %s", header_text(b.answer)));
    timeouts_before = sb.timeouts;
    ticks(4);
    wait_cycles(TimeoutBound);
    if (sb.timeouts != timeouts_before) tb_error("restarted buffer kept its age");
    run(0, 28, 2, 1, 0, 0, b);
    ticks(2);
    wait_cycles(TimeoutBound);
    if (sb.timeouts != timeouts_before + 1) tb_error("restarted buffer never timed out");
    check_pool(0, "end");
  endtask

  // MAX_TX and SHARE written in the cycles around a burst's issue
  task automatic test_config_race();
    sbm_burst b;
    string lines[2];
    for (int kind = 0; kind < 2; kind++) begin
      int old_seen = 0;
      lines[kind] = "";
      if (kind == 1) begin
        configure(15, 1000, 4);
        for (int p = 0; p < 4; p++) run(2, p, 1, 0, 0, 0, b);
      end
      for (int offset = -4; offset <= 6; offset++) begin
        longint issue;
        bit new_used;
        int p = 10 + offset + 4;
        if (kind == 0) begin
          configure(2, 1000, 2);
          run(1, p, 1, 0, 1, 0, b);
          control.write_max_tx = 3;
          control.write_share  = 2;
        end else begin
          configure(15, 1000, 4);
          control.write_max_tx = 15;
          control.write_share  = 5;
        end
        wait_idle();
        issue = cycle + 20;
        b = kind == 0 ? make(1, p, 1, 0, 1, 0) : make(2, p, 1, 0, 0, 1);
        b.present_cycle = issue;
        control.write_at = issue + offset;
        ingest.push(b);
        wait_answer(b);
        if (b.handshake != issue) tb_error($sformatf("%s not taken when presented", b.describe()));
        new_used = kind == 0 ? b.answer.dtype == DecNack : b.answer.dtype != DecBusy;
        if (old_seen && new_used)
          tb_error($sformatf("offset %0d used the new value after an earlier write did not", offset
                   ));
        old_seen = old_seen || !new_used;
        lines[kind] = {lines[kind], new_used ? " new" : " old"};
        wait_idle();
      end
      $display("%s written at offsets -4 to 6 from the issue:%s", kind ? "SHARE" : "MAX_TX",
               lines[kind]);
    end
    for (int link = 1; link <= 2; link++) begin
      flush(link, 2);
      wait_flush();
    end
    check_pool(0, "end");
  endtask

  // a tick around the decision that allocates or restarts a buffer, at a lifetime of one tick
  task automatic test_alloc_tick();
    sbm_burst b;
    string lines[2];
    configure(15, 1, 2);
    for (int restart = 0; restart < 2; restart++) begin
      lines[restart] = "";
      for (int offset = -3; offset <= 3; offset++) begin
        longint issue;
        bit expired;
        int p = 4 + 7 * restart + offset;
        if (restart) run(5, p, 1, 0, 0, 0, b);
        wait_idle();
        issue = cycle + 20;
        b = make(5, p, restart ? 2 : 1, 0, 0, 0);
        b.read_other = 0;
        b.present_cycle = issue;
        b.release_cycle = issue + 600;
        control.tick_at.push_back(issue + 3 + offset);
        ingest.push(b);
        wait_answer(b);
        if (b.handshake != issue) tb_error($sformatf("%s not taken when presented", b.describe()));
        expired = b.answer.dtype == DecFail && b.answer.expired;
        if (expired != (offset >= 1))
          tb_error($sformatf("tick %0d cycles from the decision: %s", offset, header_text(b.answer)));
        lines[restart] = {lines[restart], expired ? " FAIL" : " NACK"};
        if (!expired) begin
          tick_in(4);
          wait_cycles(TimeoutBound);
        end
        wait_idle();
        check_pool(0, $sformatf("offset %0d", offset));
      end
      $display("tick at offsets -3 to 3 from the %s decision:%s",
               restart ? "restarting" : "allocating", lines[restart]);
    end
  endtask

  // reset in the middle of a combine, a decode and a flush
  task automatic reset_models();
    ingest.reset();
    decoder.reset();
    feedback.reset();
    control.reset();
    sb.reset();
    sb.model.reset();
  endtask

  task automatic cut(string where);
    rst_n <= 1'b0;
    wait_cycles(1);
    reset_models();
    wait_cycles(4);
    reset_models();
    rst_n <= 1'b1;
    wait_cycles(3);
    if (ctrl.flush_busy !== 1'b0 || burst.admit !== 1'b1)
      tb_error($sformatf(
               "after a reset %s: flush_busy %b admit %b", where, ctrl.flush_busy, burst.admit));
    check_pool(0, $sformatf("after a reset %s", where));
  endtask

  task automatic test_reset();
    sbm_burst b;
    configure(5, 1000, 2);
    for (int round = 0; round < 3; round++) begin
      run(0, 0, 1, 0, 0, 1, b);
      run(0, 1, 2, 0, 1, 0, b);
      run(0, 2, 3, 0, 0, 0, b);
      run(1, 0, 3, 0, 0, 0, b);
      b = make(0, 3, 1, 0, 0, 0);
      ingest.push(b);
      case (round)
        0: begin
          while (sb.flight != FlightCombine) @(posedge clk);
          wait_cycles(200);
          cut("in a combine");
        end
        1: begin
          wait_decode(b);
          wait_cycles(100);
          cut("in a decode");
        end
        default: begin
          wait_answer(b);
          flush(0, 2);
          wait_cycles(4);
          cut("in a flush");
        end
      endcase
      run(0, 0, 1, 0, 0, 1, b);
      expect_answer(b, DecAck, "delivered sequence number after a reset");
      run(0, 1, 2, 0, 1, 0, b);
      if (!(b.answer.dtype == DecNack && b.answer.count == 1))
        tb_error($sformatf("counting process after a reset: %s", header_text(b.answer)));
      run(0, 2, 3, 1, 0, 0, b);
      if (!b.answer.late)
        tb_error($sformatf("active process after a reset: %s", header_text(b.answer)));
      run(0, 1, 2, 0, 0, 1, b);
      wait_idle();
      check_pool(0, "end of a round");
    end
  endtask

  // cases listed for the top level that the ports of the manager reach directly
  task automatic test_plan_cases();
    sbm_burst b;
    configure(15, 1000, 4);
    run(1, 0, 3, 0, 0, 1, b);
    for (int p = 1; p <= 4; p++) run(1, p, 1, 0, 0, 0, b);
    run(1, 0, 4, 0, 0, 0, b);
    expect_answer(b, DecBusy, "new frame with the link's pool exhausted");
    for (int p = 1; p <= 4; p++) run(1, p, 1, 1, 0, 1, b);
    run(1, 0, 3, 0, 0, 1, b);
    expect_answer(b, DecAck, "record cleared by a refused burst");

    run(1, 5, 2, 0, 0, 0, b);
    run(1, 5, 2, 0, 0, 1, b);
    if (!(b.answer.dtype == DecAck && b.answer.count == 2))
      tb_error($sformatf("sequence reused while active: %s", header_text(b.answer)));

    run(1, 6, 5, 0, 1, 0, b);
    run(1, 6, 5, 0, 1, 0, b);
    run(1, 6, 5, 0, 0, 1, b);
    if (!(b.answer.dtype == DecAck && b.answer.count == 3))
      tb_error($sformatf("count carried in counting: %s", header_text(b.answer)));
    check_pool(0, "end");
  endtask

  // random traffic on a few processes per link, with ticks, flushes and configuration writes
  int node_seq[NumLinks][8];
  int node_inc[NumLinks][8];

  // mostly several decodes long, sometimes shorter than one
  function automatic int random_lifetime();
    int cycles = $urandom_range(
        9
    ) == 0 ? 500 + $urandom_range(
        1500
    ) : 10000 + $urandom_range(
        50000
    );
    return 1 + cycles / control.tick_period;
  endfunction

  task automatic test_random(int bursts);
    sbm_burst b;
    int link;
    int slot;
    longint next_config;
    longint next_flush;
    control.tick_period = 40 + $urandom_range(120);
    control.room_drop_percent = 5;
    configure(1 + $urandom_range(9), random_lifetime(), 1 + $urandom_range(3));
    next_config = cycle + 3000;
    next_flush  = cycle + 8000;
    for (int n = 0; n < bursts; n++) begin
      link = $urandom_range(3);
      slot = $urandom_range(5);
      if ($urandom_range(99) < 6) begin
        node_seq[link][slot] = (node_seq[link][slot] + 1) % 8;
        node_inc[link][slot] = 0;
      end
      b = make(
          link,
          slot * 4,
          node_seq[link][slot],
          node_inc[link][slot],
          $urandom_range(
              99
          ) < 20,
          $urandom_range(
              99
          ) < 25,
          $urandom_range(
              3)
      );
      b.release_delay = $urandom_range(40);
      b.job_delay = $urandom_range(10);
      b.present_delay = $urandom_range(12);
      if ($urandom_range(9) == 0) b.inc = $urandom_range(NumIncs - 1);
      if ($urandom_range(19) == 0) b.seq = $urandom_range(7);
      if (b.inc != node_inc[link][slot] || b.seq != node_seq[link][slot]) b.fill_random(20);
      ingest.push(b);
      wait_answer(b);

      // the node follows the answer
      case (b.answer.dtype)
        DecNack:
        if (!b.answer.late) node_inc[link][slot] = b.answer.next_inc;
        else node_inc[link][slot] = 0;
        DecBusy: node_inc[link][slot] = 0;
        default: begin
          node_seq[link][slot] = (node_seq[link][slot] + 1) % 8;
          node_inc[link][slot] = 0;
        end
      endcase

      if (cycle >= next_config) begin
        configure(1 + $urandom_range(9), random_lifetime(), 1 + $urandom_range(3));
        next_config = cycle + 2000 + $urandom_range(4000);
      end
      if (cycle >= next_flush) begin
        flush($urandom_range(3), 1 + $urandom_range(20));
        next_flush = cycle + 15000 + $urandom_range(20000);
      end
    end
    wait_idle();
    control.tick_period = 0;
    control.room_drop_percent = 0;
    $display("random: %0d timeouts, %0d flush frees", sb.timeouts, sb.flush_frees);
  endtask

  task automatic finish_test();
    int errors;
    string rows = "";
    $display("%0d decisions, %0d combines, %0d timeouts, %0d words and %0d llrs checked",
             sb.decisions, sb.combined, sb.timeouts, sb.words_checked, sb.llrs_checked);
    for (int r = 0; r < NumRows; r++) rows = {rows, $sformatf(" %0d", sb.model.row_hits[r])};
    $display("rule rows:%s", rows);
    rows = "";
    for (int o = 0; o < NumOutcomes; o++)
      rows = {rows, $sformatf(" %0d", sb.model.outcome_hits[o])};
    $display("decode outcomes:%s", rows);
    errors = sb.errors + test_errors;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

  int bursts = 200;

  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("BURSTS=%d", bursts));
    if (test_name == "sbm_random") watchdog = 2500 * bursts;
    void'($value$plusargs("WATCHDOG=%d", watchdog));

    ingest.reset();
    decoder.reset();
    feedback.reset();
    control.reset();
    wait_cycles(10);
    rst_n <= 1'b1;
    wait_cycles(2);

    case (test_name)
      "sbm_rules": test_rules();
      "sbm_expiry_race": test_expiry_race();
      "sbm_release_grant": test_release_grant();
      "sbm_release_timeout": test_release_timeout();
      "sbm_free_grant": test_free_grant();
      "sbm_flush_locked": test_flush_locked();
      "sbm_flush_burst": test_flush_burst();
      "sbm_lifetime_lower": test_lifetime_lower();
      "sbm_pool_exhaust": test_pool_exhaust();
      "sbm_seq_wrap": test_seq_wrap();
      "sbm_erased_max": test_erased_max();
      "sbm_expiry_decode": test_expiry_decode();
      "sbm_restart": test_restart();
      "sbm_plan_cases": test_plan_cases();
      "sbm_config_race": test_config_race();
      "sbm_alloc_tick": test_alloc_tick();
      "sbm_reset": test_reset();
      "sbm_random": test_random(bursts);
      default: tb_error($sformatf("unknown test %s", test_name));
    endcase
    wait_idle();
    if (sb.read_addr.size() != 0) tb_error("soft-buffer reads without a response");
    finish_test();
  end

endmodule
