// testbench code mixes the package's sized constants with int on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package enm_tb_reset_tests_pkg;
  import enm_pkg::*;
  import enm_code_pkg::*;
  import enm_code_model_pkg::*;
  import enm_harq_model_pkg::*;
  import enm_tb_pkg::*;
  import enm_tb_tests_pkg::*;

  class enm_reset_tests extends enm_tests;

    // transfers on the input streams
    int llr_beats;
    int pay_beats;
    longint llr_last_cycle;
    int reset_edges;

    // state left before each reset, checked after it
    int round;
    int frame_seq;
    payload_t kept;
    int first_decision;

    // packets cut by reset, whose rest a source that missed the reset sends
    enm_burst cut_burst;
    enm_tx_command cut_load;
    int llr_mark;
    int pay_mark;
    enm_burst burst_rest;
    enm_tx_command load_rest;

    function new(enm_env env);
      super.new(env);
    endfunction

    virtual task run_test(string name, output bit found);
      found = 1;
      case (name)
        "reset_mid_burst": reset_mid_burst();
        "reset_mid_combine": reset_mid_combine();
        "reset_mid_decode": reset_mid_decode();
        "reset_mid_load": reset_mid_load();
        "reset_mid_payload": reset_mid_payload();
        "reset_mid_increment": reset_mid_increment();
        "reset_mid_flush": reset_mid_flush();
        "reset_resync": reset_resync();
        "reset_apb_across": reset_apb_across();
        default: found = 0;
      endcase
    endtask

    // monitors

    task watch();
      forever begin
        @(posedge env.sys.clk);
        if (env.sys.rst_n) begin
          if (env.demod.vif.tvalid && env.demod.vif.tready) begin
            llr_beats++;
            if (env.demod.vif.tlast) llr_last_cycle = env.sys.cycle;
          end
          if (env.host.vif.tvalid && env.host.vif.tready) pay_beats++;
        end else begin
          reset_edges++;
          if (env.demod.vif.tready || env.host.vif.tready) tb_error("s_llr or s_pay tready high in reset");
          if (env.mod_monitor.vif.tvalid || env.sink.vif.tvalid) tb_error("m_mod or m_pay tvalid high in reset");
        end
      end
    endtask

    task start_watch();
      fork
        watch();
      join_none
    endtask

    // true, with an error, once a wait has passed its limit
    function bit overdue(longint start, int limit, string what);
      if (env.sys.cycle - start <= limit) return 0;
      tb_error($sformatf("%s not seen within %0d cycles", what, limit));
      return 1;
    endfunction

    // Registers away from their reset values, a delivery record, an active and a
    // counting process, a loaded slot, counters and interrupt causes.
    task prepare();
      enm_burst b;
      round++;
      frame_seq = (frame_seq + 1) % 8;
      kept = random_payload();
      env.configure(3, 60000, 400, 3);
      env.set_irq_enable('1);
      step(clean, 1, 1, frame_seq, 0, kept, DecAck);
      step(junk, 2, 2, frame_seq, 0, random_payload(), DecNack, 1);
      step(erased, 3, 3, frame_seq, 0, random_payload(), DecNack, 0);
      env.host.send(command(CmdLoad, 5, 0, 4, 4, 4));
      env.host.send(command(CmdNone, 7, 0));
      b = burst(clean, 0, 0, 0, 0, random_payload());
      b.inc = 5;
      b.malformed = MalIncRange;
      env.demod.send(b);
      env.wait_quiet();
      check_pool(1);
      if (!env.sys.irq) tb_error("irq low before reset with every cause enabled");
    endtask

    // the testbench's own state after it was cleared for reset
    function void check_models_clean();
      bit kept_state = 0;
      if (env.model.allocated() != 0 || env.model.pool_high != 0 || env.model.notices.size() != 0)
        kept_state = 1;
      if (env.model.irq_status != 0 || env.model.malformed != 0 || env.model.tx_error != 0 ||
          env.model.notice_lost != 0)
        kept_state = 1;
      if (env.model.max_tx != MaxTxReset || env.model.lifetime != LifetimeReset ||
          env.model.tick_div != TickDivReset || env.model.share != ShareReset)
        kept_state = 1;
      foreach (env.model.processes[l, p]) begin
        if (env.model.processes[l][p].state != ProcIdle || env.model.processes[l][p].record_valid)
          kept_state = 1;
      end
      foreach (env.model.counters[l, c]) if (env.model.counters[l][c] != 0) kept_state = 1;
      foreach (env.scoreboard.tx_model.valid[s]) if (env.scoreboard.tx_model.valid[s]) kept_state = 1;
      if (env.scoreboard.admitted.size() != 0 || env.scoreboard.notices_seen.size() != 0 ||
          env.mod_monitor.expected.size() != 0 || env.mod_monitor.in_packet || env.sink.in_packet)
        kept_state = 1;
      if (env.demod.queue.size() != 0 || env.host.queue.size() != 0) kept_state = 1;
      if (kept_state) tb_error("the model or the scoreboard kept state across reset");
    endfunction

    // every register at its reset value but IRQ_ENABLE, which the first write set
    task check_registers_clean();
      env.check_reg(RegPool, 0, "POOL after reset");
      env.check_reg(RegVersion, SpecVersion, "VERSION after reset");
      env.check_reg(RegMaxTx, MaxTxReset, "MAX_TX after reset");
      env.check_reg(RegLifetime, LifetimeReset, "LIFETIME after reset");
      env.check_reg(RegTickDiv, TickDivReset, "TICK_DIV after reset");
      env.check_reg(RegShare, ShareReset, "SHARE after reset");
      env.check_reg(RegIrqStatus, 0, "IRQ_STATUS after reset");
      env.check_reg(RegMalformed, 0, "MALFORMED after reset");
      env.check_reg(RegTxError, 0, "TX_ERROR after reset");
      env.check_reg(RegNoticeLost, 0, "NOTICE_LOST after reset");
      env.check_reg(RegFlush, 0, "FLUSH after reset");
      for (int l = 0; l < NumLinks; l++) begin
        for (int c = 0; c < 16; c++) begin
          env.check_reg(RegCounterBase + LinkCounterStride * l + 4 * c, 0, $sformatf(
                        "counter %0d of link %0d after reset", c, l));
        end
      end
      if (env.sys.irq) tb_error("irq high after reset with no cause set");
    endtask

    // The reset lasts a few cycles with an APB write and read inside it. A start beat on
    // s_llr and on s_pay, tready on both outputs and the setup phase of an APB write
    // all fall in the first cycle after it. With resync set, both sources first send the
    // rest of the packet that the reset cut.
    task reset_with_access(bit resync = 0);
      bit [31:0] data;
      bit slverr;
      int ready_sink = env.sink.ready_percent;
      int ready_mod = env.mod_monitor.ready_percent;
      int edges = reset_edges;
      int cycles = urange(0, 12);

      env.demod.hold = 1;
      env.host.hold  = 1;
      @(posedge env.sys.clk);
      env.sys.rst_n <= 0;
      @(posedge env.sys.clk);
      env.clear_models();
      check_models_clean();
      first_decision = env.scoreboard.log.size();
      if (resync) make_rests();

      // accesses in reset complete, read zero and change nothing
      env.apb.write(RegMaxTx, 9, slverr);
      if (slverr) tb_error("APB write in reset answered with pslverr");
      env.apb.read(RegVersion, data, slverr);
      if (data != 0 || slverr) tb_error($sformatf("APB read in reset returned %h", data));
      repeat (cycles) @(posedge env.sys.clk);

      // a driver may still sit in its gap after a burst, which reset does not cut short
      while (env.demod.busy || env.host.busy) @(posedge env.sys.clk);

      // the rest of a cut packet comes without the drivers' random gaps, so that its first
      // beat falls in the first cycle
      if (resync) begin
        env.demod.gap_percent = 0;
        env.host.gap_percent = 0;
        env.demod.send(burst_rest);
        env.host.send(load_rest);
      end
      env.demod.send(burst(clean, 1, 1, frame_seq, 0, kept));
      env.host.send(command(CmdLoad, 6, 2, 6, 6, 6));
      env.sink.stall = 0;
      env.sink.ready_percent = 100;
      env.mod_monitor.ready_percent = 100;

      // the drivers and the APB host start on the edge that releases reset
      @(negedge env.sys.clk);
      env.demod.hold = 0;
      env.host.hold  = 0;
      fork
        begin
          @(posedge env.sys.clk);
          env.sys.rst_n <= 1;
          @(posedge env.sys.clk);
          check_first_cycle(resync);
        end
        begin
          env.apb.write(RegIrqEnable, '1, slverr);
          if (slverr) tb_error("APB write in the first cycle after reset answered with pslverr");
          env.irq_enable = '1;
          env.apb.read(RegIrqEnable, data, slverr);
          if (slverr || data != {NumIrqs{1'b1}}) begin
            tb_error($sformatf("IRQ_ENABLE reads %h after the first write", data));
          end
        end
      join
      $display("round %0d: reset for %0d edges", round, reset_edges - edges);

      env.demod.gap_percent = 10;
      env.host.gap_percent = 10;
      check_registers_clean();
      env.sink.ready_percent = ready_sink;
      env.mod_monitor.ready_percent = ready_mod;
    endtask

    function void check_first_cycle(bit resync);
      if (!(env.demod.vif.tvalid && env.demod.vif.tready && env.demod.vif.tuser[0] != resync))
        tb_error("s_llr beat not taken in the first cycle after reset");
      if (!(env.host.vif.tvalid && env.host.vif.tready && env.host.vif.tuser[0] != resync))
        tb_error("s_pay beat not taken in the first cycle after reset");
      if (!env.sink.vif.tready || !env.mod_monitor.vif.tready)
        tb_error("sinks not ready in the first cycle after reset");
      if (env.sink.vif.tvalid || env.mod_monitor.vif.tvalid)
        tb_error("an output offers a beat in the first cycle after reset");
      if (!(env.apb.vif.psel && !env.apb.vif.penable && env.apb.vif.pwrite))
        tb_error("APB write not in its setup phase in the first cycle after reset");
    endfunction

    // Traffic after reset. The delivered frame is new again, the active frame's next
    // increment is late, the counting frame starts its count over and the loaded slot
    // is empty. Then a frame on another link.
    task after_reset();
      env.demod.send(burst(clean, 2, 2, frame_seq, 1, random_payload()));
      env.demod.send(burst(erased, 3, 3, frame_seq, 0, random_payload()));
      env.host.send(command(CmdSend, 5, 1));
      env.host.send(command(CmdSend, 6, 1));
      env.demod.send(burst(clean, 4, 9, 0, 0, random_payload()));
      env.wait_quiet();
      expect_decision(0, DecAck, 1, "the frame delivered before reset");
      expect_decision(1, DecNack, 0, "the increment of the frame active before reset");
      expect_decision(2, DecNack, 1, "the erased frame counting before reset");
      expect_decision(3, DecAck, 1, "a new frame");
      if (env.scoreboard.log.size() != first_decision + 4) begin
        tb_error($sformatf("%0d decisions after reset, expected 4",
                           env.scoreboard.log.size() - first_decision));
      end
      env.final_check();
    endtask

    function void expect_decision(int index, dec_type_e dtype, int count, string what);
      enm_decision d;
      if (env.scoreboard.log.size() <= first_decision + index) begin
        tb_error($sformatf("no decision for %s", what));
        return;
      end
      d = env.scoreboard.log[first_decision+index];
      if (d.hdr.dtype != dtype || d.hdr.count != count) begin
        tb_error($sformatf("%s: %s, the test expects %s with count %0d", what, d.describe(),
                           dtype.name(), count));
      end
    endfunction

    // placements

    task reset_mid_burst();
      int cut = urange(1, 1300);
      int mark;
      longint start;
      start_watch();
      prepare();
      mark  = llr_beats;
      start = env.sys.cycle;
      env.demod.send(burst(clean, 0, 4, 5, 0, random_payload()));
      while (llr_beats < mark + 1 + cut) begin
        @(posedge env.sys.clk);
        if (overdue(start, 20000, "the burst's beats")) return;
      end
      $display("reset after %0d of 1318 LLR beats", cut);
      reset_with_access();
      after_reset();
    endtask

    // The combine runs from about 11 to 1,335 cycles after the last beat of a rate-4/5
    // burst by the decision budget, so the reset falls 20 to 1,200 cycles after it.
    task reset_mid_combine();
      int delay = urange(20, 1200);
      int packets;
      longint last;
      longint start;
      start_watch();
      prepare();
      last = llr_last_cycle;
      start = env.sys.cycle;
      packets = env.sink.packets;
      env.demod.send(burst(clean, 0, 4, 5, 0, random_payload()));
      while (llr_last_cycle == last) begin
        @(posedge env.sys.clk);
        if (overdue(start, 20000, "the burst's last beat")) return;
      end
      env.wait_cycles(delay);
      if (env.sink.packets != packets || env.sink.vif.tvalid)
        tb_error("the decision came before the reset");
      $display("reset %0d cycles after the last beat", delay);
      reset_with_access();
      after_reset();
    endtask

    // A failing decode takes between about 9,600 and 22,500 cycles, so the burst is
    // decoded once to time it, and the reset falls inside the decode of a copy of it
    // on another process. The decode time depends on the LLRs alone.
    task reset_mid_decode();
      enm_burst timed = burst(junk, 0, 4, 5, 0, random_payload());
      enm_burst copy = new();
      int packets;
      int earlier;
      int delay;
      longint decode_time;
      longint last;
      longint start;
      start_watch();
      prepare();

      earlier = env.scoreboard.log.size();
      env.demod.send(timed);
      env.wait_quiet();
      check_last(earlier, DecNack, 1);
      decode_time = env.scoreboard.log[env.scoreboard.log.size()-1].cycle - timed.admit_cycle;

      copy.id = next_burst_id++;
      copy.link = 0;
      copy.proc_id = 12;
      copy.seq = timed.seq;
      copy.inc = timed.inc;
      copy.fmt = timed.fmt;
      copy.scale = timed.scale;
      copy.payload = timed.payload;
      copy.llr = timed.llr;
      copy.erase = timed.erase;
      copy.malformed = MalNone;

      delay = urange(1500, int'(decode_time) - 600);
      last = llr_last_cycle;
      start = env.sys.cycle;
      packets = env.sink.packets;
      env.demod.send(copy);
      while (llr_last_cycle == last) begin
        @(posedge env.sys.clk);
        if (overdue(start, 20000, "the burst's last beat")) return;
      end
      env.wait_cycles(delay);
      if (env.sink.packets != packets || env.sink.vif.tvalid)
        tb_error("the decision came before the reset");
      $display("reset %0d cycles into a decode of %0d cycles", delay, decode_time);
      reset_with_access();
      after_reset();
    endtask

    task reset_mid_load();
      int cut = urange(1, 32);
      int mark;
      longint start;
      start_watch();
      prepare();
      env.host.gap_percent = 40;
      env.host.max_gap = 10;
      mark = pay_beats;
      start = env.sys.cycle;
      env.host.send(command(CmdLoad, 9, 0, 5, 5, 5));
      while (pay_beats < mark + cut) begin
        @(posedge env.sys.clk);
        if (overdue(start, 5000, "the load's words")) return;
      end
      $display("reset after the header and %0d of 32 words", cut - 1);
      reset_with_access();
      env.host.gap_percent = 10;
      env.host.max_gap = 4;
      after_reset();
    endtask

    // late bursts queue decisions behind the ACK, and none of them may appear
    task reset_mid_payload();
      int cut = urange(1, 31);
      longint start;
      start_watch();
      prepare();
      env.sink.ready_percent = 20;
      start = env.sys.cycle;
      env.demod.send(burst(clean, 0, 4, 5, 0, random_payload()));
      env.demod.send(burst(clean, 0, 10, 5, 3, random_payload()));
      env.demod.send(burst(clean, 0, 11, 5, 2, random_payload()));
      while (!(env.sink.in_packet && env.sink.words >= cut)) begin
        @(posedge env.sys.clk);
        if (overdue(start, 40000, "the ACK's payload")) return;
      end
      $display("reset after %0d of 32 payload words", cut);
      reset_with_access();
      env.sink.ready_percent = 90;
      after_reset();
    endtask

    task reset_mid_increment();
      int cut = urange(0, 41);
      longint start;
      start_watch();
      prepare();
      env.mod_monitor.ready_percent = 15;
      start = env.sys.cycle;
      env.host.send(command(CmdLoad, 9, 0, 5, 5, 5));
      env.host.send(command(CmdSend, 9, 4));
      while (!(env.mod_monitor.in_packet && env.mod_monitor.data_beats >= cut)) begin
        @(posedge env.sys.clk);
        if (overdue(start, 40000, "the increment's beats")) return;
      end
      $display("reset after %0d of 42 data beats", cut);
      reset_with_access();
      env.mod_monitor.ready_percent = 80;
      after_reset();
    endtask

    // A sweep of 32 processes takes at least 32 cycles, because the manager applies one
    // operation a cycle, so a reset within 24 cycles of the write lands inside it. The
    // second sweep waits for a running decode of its link, and the reset comes before
    // 9,000 cycles after the burst's last beat, which no failing decode ends sooner.
    task reset_mid_flush();
      bit [31:0] data;
      int delay;
      longint last;
      longint start;
      start_watch();

      prepare();
      delay = urange(0, 20);
      env.write_reg(RegFlush, 32'h101);
      env.read_reg(RegFlush, data);
      if (!data[8]) tb_error("FLUSH not busy just after the write");
      env.wait_cycles(delay);
      $display("reset %0d cycles after the flush was seen busy", delay);
      reset_with_access();
      after_reset();

      prepare();
      last  = llr_last_cycle;
      start = env.sys.cycle;
      env.demod.send(burst(junk, 2, 8, 1, 0, random_payload()));
      while (llr_last_cycle == last) begin
        @(posedge env.sys.clk);
        if (overdue(start, 20000, "the burst's last beat")) return;
      end
      env.wait_cycles(1500);
      env.write_reg(RegFlush, 32'h102);
      delay = urange(0, 5000);
      env.wait_cycles(delay);
      env.read_reg(RegFlush, data);
      if (!data[8] || env.sink.vif.tvalid) tb_error("the flush ended before the reset");
      $display("reset %0d cycles into a flush that waits for a decode", delay);
      reset_with_access();
      after_reset();
    endtask

    // The demodulator and the host miss the reset and go on with the packets it cut,
    // without a start beat. The block must drop those beats without counting them.
    // The load's words are SEND headers for a slot that reset emptied.
    task reset_resync();
      tx_cmd_hdr_t header = '0;
      int cut_words = urange(1, 20);
      longint start;
      start_watch();
      prepare();

      cut_burst = burst(clean, 0, 4, 5, 0, random_payload());
      cut_load = command(CmdLoad, 9, 0, 5, 5, 5);
      header.cmd = CmdSend;
      header.slot = 5;
      for (int w = 0; w < PayloadWords; w++) cut_load.payload[32*w+:32] = header;
      env.host.gap_percent = 100;
      env.host.max_gap = 40;
      llr_mark = llr_beats;
      pay_mark = pay_beats;
      start = env.sys.cycle;
      env.demod.send(cut_burst);
      env.host.send(cut_load);
      while (pay_beats < pay_mark + 1 + cut_words) begin
        @(posedge env.sys.clk);
        if (overdue(start, 20000, "the load's words")) return;
      end
      if (!env.demod.busy || !env.host.busy) tb_error("a packet ended before the reset");
      env.host.gap_percent = 10;
      env.host.max_gap = 4;
      reset_with_access(1);
      after_reset();
    endtask

    // APB access across the end of reset

    task drive_setup(bit write, bit [ApbAddrW-1:0] addr, bit [31:0] data);
      env.apb.vif.psel <= 1;
      env.apb.vif.penable <= 0;
      env.apb.vif.pwrite <= write;
      env.apb.vif.paddr <= addr;
      env.apb.vif.pwdata <= write ? data : $urandom;
      env.apb.vif.pstrb <= write ? 4'hF : 4'h0;
      env.apb.vif.pprot <= 3'($urandom);
    endtask

    // The setup phase falls in the last cycle of a reset and the access phase in the first
    // cycle after it. A read of follow_addr follows back to back, its setup phase in the
    // second cycle after reset, and must be answered as a normal access.
    task access_across(bit write, bit [ApbAddrW-1:0] addr, bit [31:0] data,
                       bit [ApbAddrW-1:0] follow_addr, bit [31:0] follow_data, bit follow_error);
      string what = $sformatf("%s %h across the end of reset", write ? "write to" : "read of", addr);
      while (env.apb.busy) @(posedge env.sys.clk);
      env.apb.busy = 1;
      @(posedge env.sys.clk);
      env.sys.rst_n <= 0;
      @(posedge env.sys.clk);
      env.clear_models();
      repeat (urange(0, 3)) @(posedge env.sys.clk);

      drive_setup(write, addr, data);
      @(posedge env.sys.clk);
      env.sys.rst_n <= 1;
      env.apb.vif.penable <= 1;
      @(posedge env.sys.clk);
      if (env.apb.vif.pready !== 1'b1) tb_error($sformatf("%s: pready low", what));
      if (env.apb.vif.pslverr !== 1'b0) tb_error($sformatf("%s: pslverr high", what));
      if (env.apb.vif.prdata !== '0)
        tb_error($sformatf("%s: read data %h", what, env.apb.vif.prdata));

      drive_setup(0, follow_addr, 0);
      @(posedge env.sys.clk);
      env.apb.vif.penable <= 1;
      @(posedge env.sys.clk);
      if (env.apb.vif.pready !== 1'b1 || env.apb.vif.pslverr !== follow_error) begin
        tb_error($sformatf("%s: the read of %h behind it had pready %b pslverr %b", what,
                           follow_addr, env.apb.vif.pready, env.apb.vif.pslverr));
      end else if (!follow_error && env.apb.vif.prdata !== follow_data) begin
        tb_error($sformatf("%s: %h reads %h behind it, expected %h", what, follow_addr,
                           env.apb.vif.prdata, follow_data));
      end
      env.apb.vif.psel <= 0;
      env.apb.vif.penable <= 0;
      env.apb.busy = 0;
    endtask

    // Each access has a reset of its own. Every write would change its register or fail
    // with pslverr as a normal access, and every read would return data.
    task reset_apb_across();
      bit [31:0] data;
      env.configure(3, 60000, 400, 3);
      env.set_irq_enable('1);
      step(clean, 1, 1, 1, 0, random_payload(), DecAck);

      access_across(1, RegMaxTx, 9, RegMaxTx, MaxTxReset, 0);
      access_across(1, RegLifetime, 77, RegLifetime, LifetimeReset, 0);
      access_across(1, RegTickDiv, 5, RegTickDiv, TickDivReset, 0);
      access_across(1, RegShare, 7, RegShare, ShareReset, 0);
      access_across(1, RegIrqEnable, 'hFF, RegIrqEnable, 0, 0);
      access_across(1, RegFlush, 'h103, RegFlush, 0, 0);
      access_across(1, RegCounterClear, 1, RegCounterClear, 0, 0);
      access_across(1, RegVersion, 'h1234, RegVersion, SpecVersion, 0);
      access_across(1, RegMaxTx, 0, RegMaxTx, MaxTxReset, 0);
      access_across(1, 12'h004, 1, 12'h004, 0, 1);
      access_across(0, RegVersion, 0, RegVersion, SpecVersion, 0);
      access_across(0, RegCounterBase, 0, RegPool, 0, 0);
      access_across(0, 12'h006, 0, RegFlush, 0, 0);

      // no flush started, and the block works on
      env.wait_cycles(100);
      env.read_reg(RegFlush, data);
      if (data != 0) tb_error($sformatf("FLUSH reads %h after the accesses", data));
      step(clean, 1, 1, 2, 0, random_payload(), DecAck);
      step(clean, 3, 7, 0, 0, random_payload(), DecAck);
      env.final_check();
    endtask

    // the beats that the block took before reset are left out
    function void make_rests();
      int beats_taken = llr_beats - llr_mark - 1;
      int words_taken = pay_beats - pay_mark - 1;
      burst_rest = new();
      burst_rest.headerless = 1;
      burst_rest.fmt = cut_burst.fmt;
      for (int i = beats_taken; i < cut_burst.beats(); i++) begin
        burst_rest.erase.push_back(cut_burst.erase[i]);
        for (int j = 0; j < cut_burst.lanes(); j++) begin
          burst_rest.llr.push_back(cut_burst.llr[cut_burst.lanes()*i+j]);
        end
      end
      load_rest = command(CmdLoad, 9, 0);
      load_rest.headerless = 1;
      load_rest.words = PayloadWords - words_taken;
      load_rest.last_word = load_rest.words;
      load_rest.payload = cut_load.payload;
      $display("reset after %0d of %0d LLR beats and %0d of 32 load words", beats_taken,
               cut_burst.beats(), words_taken);
      if (burst_rest.beats() == 0 || load_rest.words == 0) tb_error("a packet ended before the reset");
    endfunction

  endclass

endpackage
