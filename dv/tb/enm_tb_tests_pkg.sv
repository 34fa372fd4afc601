// testbench code mixes the package's sized constants with int on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package enm_tb_tests_pkg;
  import enm_pkg::*;
  import enm_code_pkg::*;
  import enm_code_model_pkg::*;
  import enm_harq_model_pkg::*;
  import enm_tb_pkg::*;

  class enm_tests;
    enm_env env;
    enm_channel clean;
    enm_channel junk;
    enm_channel erased;

    function new(enm_env env);
      this.env = env;
      clean = new();
      junk = new();
      junk.junk = 1;
      erased = new();
      erased.erase_all = 1;
    endfunction

    // one test by name, found cleared when this group has none of that name
    virtual task run_test(string name, output bit found);
      found = 1;
      case (name)
        "smoke": smoke();
        "tx_loopback": tx_loopback();
        "tx_errors": tx_errors();
        "harq_dup": harq_dup();
        "harq_late": harq_late();
        "harq_erased": harq_erased();
        "harq_max_count": harq_max_count();
        "harq_naming": harq_naming();
        "harq_restart": harq_restart();
        "harq_busy": harq_busy();
        "pool_exhaust": pool_exhaust();
        "seq_wrap": seq_wrap();
        "flush": flush();
        "timeout": timeout();
        "expiry": expiry();
        "wrong_sign": wrong_sign();
        "list_rank": list_rank();
        "malformed": malformed();
        "latency": latency();
        "mpay_stall": mpay_stall();
        "notice_lost": notice_lost();
        "reset_traffic": reset_traffic();
        "regs": regs();
        "model_check": model_check();
        "tx_storm": tx_storm();
        "storm": storm();
        "reset_storm": reset_storm();
        "regs_read_only": regs_read_only();
        "tx_ready_after_valid": tx_ready_after_valid();
        "harq_stale_buffer": harq_stale_buffer();
        "harq_chase": harq_chase();
        default:
        if (name.substr(0, 5) == "random") random_traffic();
        else found = 0;
      endcase
    endtask

    // stimulus

    function enm_burst burst(enm_channel channel, int link, int proc_id, int seq, int inc,
                             payload_t payload);
      return channel.make_frame(payload, link, proc_id, seq, inc);
    endfunction

    // send one burst, wait for its decision and check the type the test aims at
    task step(enm_channel channel, int link, int proc_id, int seq, int inc, payload_t payload,
              dec_type_e expected, int next_inc = -1);
      int seen = env.scoreboard.log.size();
      env.demod.send(burst(channel, link, proc_id, seq, inc, payload));
      env.wait_quiet();
      check_last(seen, expected, next_inc);
    endtask

    task check_last(int earlier, dec_type_e expected, int next_inc = -1);
      enm_decision d;
      if (env.scoreboard.log.size() <= earlier) begin
        tb_error($sformatf("no decision, expected %s", expected.name()));
        return;
      end
      d = env.scoreboard.log[env.scoreboard.log.size()-1];
      if (d.hdr.dtype != expected) begin
        tb_error($sformatf("decision %s, the test expects %s", d.describe(), expected.name()));
      end else if (next_inc >= 0 && d.hdr.next_inc != next_inc) begin
        tb_error($sformatf("decision %s, the test expects increment %0d", d.describe(), next_inc));
      end
    endtask

    function dec_type_e last_type();
      if (env.scoreboard.log.size() == 0) return DecNone;
      return env.scoreboard.log[env.scoreboard.log.size()-1].hdr.dtype;
    endfunction

    function enm_tx_command command(int cmd, int slot, int inc, int link = 0, int proc_id = 0,
                                    int seq = 0);
      enm_tx_command c = new();
      c.cmd = cmd;
      c.slot = slot;
      c.inc = inc;
      c.link = link;
      c.proc_id = proc_id;
      c.seq = seq;
      c.payload = random_payload();
      c.header_last = cmd != CmdLoad;
      return c;
    endfunction

    task check_pool(int allocated);
      bit [31:0] data;
      env.read_reg(RegPool, data);
      if (data[5:0] != allocated)
        tb_error($sformatf("POOL holds %0d buffers, expected %0d", data[5:0], allocated));
    endtask

    // tests

    task smoke();
      env.sink.ready_percent = 100;
      step(clean, 0, 0, 0, 0, random_payload(), DecAck);
      env.final_check();
    endtask

    task tx_loopback();
      payload_t first = random_payload();
      enm_tx_command c;
      int earlier;

      env.mod_monitor.loopback = 1;

      // clean frame through the transmit path and back
      c = command(CmdLoad, 3, 0, 2, 7, 5);
      c.payload = first;
      earlier = env.scoreboard.log.size();
      env.host.send(c);
      env.wait_quiet();
      check_last(earlier, DecAck);
      for (int k = 0; k < NumIncs; k++) begin
        earlier = env.scoreboard.log.size();
        env.host.send(command(CmdSend, 3, k));
        env.wait_quiet();
        check_last(earlier, DecDup);
      end
      env.host.send(command(CmdRelease, 3, 0));
      env.host.send(command(CmdSend, 3, 0));

      // weak first increment, then every other increment from the slot
      env.mod_monitor.loop_channel = junk;
      c = command(CmdLoad, 9, 0, 4, 1, 2);
      earlier = env.scoreboard.log.size();
      env.host.send(c);
      env.wait_quiet();
      check_last(earlier, DecNack, 1);
      env.mod_monitor.loop_channel = clean;
      for (int k = 1; k < NumIncs; k++) begin
        earlier = env.scoreboard.log.size();
        env.host.send(command(CmdSend, 9, k));
        env.wait_quiet();
        if (last_type() == DecAck) break;
      end
      check_last(earlier, DecAck);

      // qpsk loop back with backpressure on both outputs
      env.mod_monitor.ready_percent = 30;
      env.sink.ready_percent = 40;
      env.mod_monitor.loop_channel = clean.copy();
      env.mod_monitor.loop_channel.qpsk = 1;
      earlier = env.scoreboard.log.size();
      env.host.send(command(CmdLoad, 31, 0, 7, 31, 7));
      env.wait_quiet();
      check_last(earlier, DecAck);
      env.final_check();
    endtask

    task tx_errors();
      enm_tx_command c;
      env.set_irq_enable(1 << IrqTxError);
      env.host.send(command(CmdNone, 0, 0));
      env.host.send(command(CmdLoad, 1, 5));
      env.host.send(command(CmdSend, 1, 0));
      env.host.send(command(CmdRelease, 1, 0));
      env.host.send(command(CmdLoad, 2, 0, 1, 1, 1));
      env.host.send(command(CmdSend, 2, 7));
      c = command(CmdSend, 2, 1);
      c.header_last = 0;
      c.last_word = 1;
      env.host.send(c);
      c = command(CmdRelease, 2, 0);
      c.header_last = 0;
      c.last_word = 1;
      env.host.send(c);
      env.host.send(command(CmdSend, 2, 4));

      // loads of the wrong length
      c = command(CmdLoad, 4, 0);
      c.words = 31;
      c.last_word = 31;
      env.host.send(c);
      c = command(CmdLoad, 5, 0);
      c.words = 33;
      c.last_word = 33;
      env.host.send(c);
      env.host.send(command(CmdSend, 4, 0));
      env.host.send(command(CmdSend, 5, 0));

      // a cut load empties a valid slot
      env.host.send(command(CmdLoad, 6, 2, 3, 3, 3));
      c = command(CmdLoad, 6, 0);
      c.cut = 1;
      c.words = 10;
      env.host.send(c);
      env.host.send(command(CmdSend, 6, 0));
      env.host.send(command(CmdRelease, 2, 0));
      c = command(CmdLoad, 0, 0);
      c.headerless = 1;
      env.host.send(c);
      env.host.send(command(CmdLoad, 7, 3, 2, 9, 4));
      env.host.send(command(CmdLoad, 7, 6));
      env.host.send(command(CmdSend, 7, 1));
      env.wait_quiet();
      env.final_check();
      if (!env.sys.irq) tb_error("irq low with a transmit error enabled");
    endtask

    task harq_dup();
      payload_t p = random_payload();
      step(clean, 1, 3, 1, 0, p, DecAck);
      step(clean, 1, 3, 1, 0, p, DecDup);
      step(clean, 1, 3, 1, 2, p, DecDup);
      step(erased, 1, 3, 1, 1, p, DecDup);
      step(clean, 1, 3, 2, 1, p, DecNack, 0);
      step(clean, 1, 3, 1, 0, p, DecAck);
      env.final_check();
    endtask

    task harq_late();
      payload_t p = random_payload();
      step(clean, 2, 4, 0, 3, p, DecNack, 0);
      step(junk, 2, 4, 4, 0, p, DecNack, 1);
      step(clean, 2, 4, 5, 2, p, DecNack, 0);
      step(clean, 2, 4, 4, 0, p, DecAck);
      step(clean, 2, 5, 6, 0, p, DecAck);
      env.final_check();
    endtask

    task harq_erased();
      payload_t   p = random_payload();
      enm_channel zero_scale = clean.copy();
      zero_scale.scale = 0;

      // idle and counting
      step(erased, 3, 0, 2, 0, p, DecNack, 0);
      step(zero_scale, 3, 0, 2, 0, p, DecNack, 0);
      step(clean, 3, 0, 2, 0, p, DecAck);
      step(erased, 3, 1, 1, 0, p, DecNack, 0);
      step(erased, 3, 1, 2, 0, p, DecNack, 0);
      step(clean, 3, 1, 2, 2, p, DecNack, 0);
      step(clean, 3, 1, 2, 0, p, DecAck);

      // active
      step(junk, 3, 2, 5, 0, p, DecNack, 1);
      step(erased, 3, 2, 5, 1, p, DecNack, 1);
      step(clean, 3, 2, 5, 1, p, DecNack, 2);
      step(clean, 3, 2, 5, 0, p, DecAck);
      env.final_check();
    endtask

    task harq_max_count();
      payload_t p = random_payload();
      env.configure(3, LifetimeReset, TickDivReset, ShareReset);
      step(erased, 4, 0, 0, 0, p, DecNack, 0);
      step(erased, 4, 0, 0, 0, p, DecNack, 0);
      step(erased, 4, 0, 0, 0, p, DecFail);
      env.configure(1, LifetimeReset, TickDivReset, ShareReset);
      step(erased, 4, 1, 0, 0, p, DecFail);
      env.configure(2, LifetimeReset, TickDivReset, ShareReset);
      step(junk, 4, 2, 0, 0, p, DecNack, 1);
      step(junk, 4, 2, 0, 1, p, DecFail);

      // erased burst at the last allowed transmission
      env.configure(5, LifetimeReset, TickDivReset, ShareReset);
      step(junk, 4, 3, 6, 0, p, DecNack, 1);
      step(junk, 4, 3, 6, 1, p, DecNack, 2);
      step(junk, 4, 3, 6, 2, p, DecNack, 3);
      step(junk, 4, 3, 6, 3, p, DecNack, 4);
      step(erased, 4, 3, 6, 4, p, DecFail);
      env.final_check();
    endtask

    task harq_naming();
      payload_t p = random_payload();
      env.configure(10, LifetimeReset, TickDivReset, ShareReset);
      step(junk, 5, 9, 3, 0, p, DecNack, 1);
      step(junk, 5, 9, 3, 3, p, DecNack, 1);
      step(junk, 5, 9, 3, 1, p, DecNack, 2);
      step(junk, 5, 9, 3, 2, p, DecNack, 4);
      step(junk, 5, 9, 3, 4, p, DecNack, 0);
      step(junk, 5, 9, 3, 0, p, DecNack, 1);
      step(erased, 5, 9, 3, 1, p, DecNack, 2);
      step(junk, 5, 9, 3, 2, p, DecNack, 3);
      step(junk, 5, 9, 3, 3, p, DecNack, 4);
      step(junk, 5, 9, 3, 4, p, DecFail);
      env.final_check();
    endtask

    task harq_restart();
      payload_t p = random_payload();
      step(junk, 6, 1, 1, 0, p, DecNack, 1);
      step(clean, 6, 1, 2, 0, p, DecAck);
      step(junk, 6, 1, 3, 0, p, DecNack, 1);
      step(erased, 6, 1, 4, 0, p, DecNack, 0);
      check_pool(0);
      step(clean, 6, 1, 4, 0, p, DecAck);
      env.final_check();
    endtask

    task harq_busy();
      payload_t p = random_payload();
      env.configure(MaxTxReset, LifetimeReset, TickDivReset, 4);
      for (int i = 0; i < 4; i++) step(junk, 0, i, 1, 0, p, DecNack, 1);
      step(junk, 0, 4, 1, 0, p, DecBusy, 0);
      step(clean, 1, 0, 1, 0, p, DecAck);

      // counting process refused as busy keeps its count
      step(erased, 0, 9, 2, 0, p, DecNack, 0);
      step(clean, 0, 9, 2, 0, p, DecBusy, 0);
      env.configure(MaxTxReset, LifetimeReset, TickDivReset, 2);
      step(clean, 0, 9, 2, 0, p, DecAck);
      step(junk, 0, 5, 1, 0, p, DecNack, 1);
      check_pool(5);
      env.final_check();
    endtask

    task pool_exhaust();
      payload_t p[NumBufs];
      env.configure(MaxTxReset, LifetimeReset, TickDivReset, 0);
      env.sink.ready_percent  = 100;
      env.demod.burst_gap_max = 0;
      for (int b = 0; b < NumBufs; b++) begin
        p[b] = random_payload();
        env.demod.send(burst(junk, b % NumLinks, b / NumLinks, 0, 0, p[b]));
      end
      env.wait_quiet(3000000);
      check_pool(NumBufs);
      step(clean, 3, 20, 0, 0, random_payload(), DecBusy, 0);
      step(clean, 5, 1, 0, 0, p[13], DecAck);
      step(clean, 3, 20, 0, 0, random_payload(), DecAck);
      env.final_check();
    endtask

    task seq_wrap();
      payload_t p = random_payload();
      step(clean, 7, 2, 3, 0, p, DecAck);
      env.configure(1, LifetimeReset, TickDivReset, ShareReset);
      for (int s = 4; s < 11; s++) step(erased, 7, 2, s % 8, 0, random_payload(), DecFail);
      step(clean, 7, 2, 3, 0, random_payload(), DecAck);
      env.final_check();
    endtask

    task flush();
      payload_t p = random_payload();
      bit [31:0] data;
      step(clean, 2, 5, 2, 0, p, DecAck);
      step(junk, 2, 6, 1, 0, p, DecNack, 1);
      step(erased, 2, 7, 1, 0, p, DecNack, 0);
      step(clean, 3, 5, 2, 0, p, DecAck);
      env.write_reg(RegFlush, 32'h102);
      do env.read_reg(RegFlush, data); while (data[8]);
      env.model.flush(2);
      check_pool(0);
      step(clean, 2, 5, 2, 0, p, DecAck);
      step(clean, 2, 6, 1, 1, p, DecNack, 0);
      step(clean, 2, 7, 1, 0, p, DecAck);
      step(clean, 3, 5, 2, 0, p, DecDup);

      // a second flush while one runs is refused
      env.write_reg(RegFlush, 32'h103);
      env.read_reg(RegFlush, data);
      if (data[8]) begin
        bit slverr;
        env.apb.write(RegFlush, 32'h102, slverr);
        if (!slverr) tb_error("FLUSH written while a flush runs without pslverr");
      end
      do env.read_reg(RegFlush, data); while (data[8]);
      env.wait_quiet();
      env.model.flush(3);

      // a flush that meets a decode waits for its outcome
      env.demod.send(burst(junk, 2, 8, 3, 0, p));
      while (env.scoreboard.admitted.size() == 0) @(posedge env.sys.clk);
      env.wait_cycles(6000);
      env.write_reg(RegFlush, 32'h102);
      do env.read_reg(RegFlush, data); while (data[8]);
      env.wait_quiet();
      check_last(env.scoreboard.log.size() - 1, DecNack, 1);
      env.model.flush(2);
      check_pool(0);
      step(clean, 2, 8, 3, 1, p, DecNack, 0);
      env.final_check();
    endtask

    // lifetime of 60,000 cycles. Every burst here is placed at least 5,000 cycles from a
    // lifetime boundary, because the tick phase and the timeout scan are not visible.
    task timeout();
      payload_t p = random_payload();
      payload_t q = random_payload();
      longint   start;
      env.configure(MaxTxReset, 600, 100, ShareReset);
      env.set_irq_enable(1 << IrqTimeout);
      step(junk, 0, 0, 1, 0, p, DecNack, 1);
      start = env.demod.scoreboard.log[env.scoreboard.log.size()-1].cycle;
      env.wait_cycles(int'(start + 65000 - env.sys.cycle));
      check_pool(0);
      if (!env.sys.irq) tb_error("irq low after a timeout");

      // the freed buffer goes to another process, the old frame's increment is late
      step(junk, 0, 1, 4, 0, q, DecNack, 1);
      step(clean, 0, 0, 1, 1, p, DecNack, 0);
      step(clean, 0, 1, 4, 0, q, DecAck);

      // a restart resets the age
      step(junk, 1, 2, 1, 0, p, DecNack, 1);
      start = env.sys.cycle;
      env.wait_cycles(25000);
      step(junk, 1, 2, 2, 0, q, DecNack, 1);
      env.wait_cycles(int'(start + 52000 - env.sys.cycle));
      step(clean, 1, 2, 2, 1, q, DecNack, 2);
      env.wait_cycles(70000);
      check_pool(0);

      // a lifetime lowered below a buffer's age times it out at once
      env.configure(MaxTxReset, 65535, 100, ShareReset);
      step(junk, 2, 3, 0, 0, p, DecNack, 1);
      env.wait_cycles(20000);
      env.write_reg(RegLifetime, 100);
      env.model.lifetime = 100;
      env.wait_cycles(1000);
      check_pool(0);
      env.final_check();
    endtask

    // lifetime of about 2,000 cycles passes during the decode
    task expiry();
      env.configure(MaxTxReset, 200, 10, ShareReset);
      step(clean, 5, 3, 0, 0, random_payload(), DecAck);
      step(junk, 5, 4, 0, 0, random_payload(), DecFail);
      check_pool(0);
      env.final_check();
    endtask

    task wrong_sign();
      enm_channel c = clean.copy();
      c.wrong_sign = 6;
      step(c, 6, 30, 6, 0, random_payload(), DecAck);
      c.qpsk = 1;
      step(c, 6, 31, 6, 0, random_payload(), DecAck);
      env.final_check();
    endtask

    // frames whose best path fails the crc and a later candidate passes, one for each
    // rank from 2 to 4, found with the decoder model
    task list_rank();
      enm_channel c = clean.copy();
      bit found[ListSize+1];
      int attempts = 20000;
      $value$plusargs("ATTEMPTS=%d", attempts);
      c.noisy   = 1;
      c.esn0_db = 3.0;
      for (int attempt = 0; attempt < attempts; attempt++) begin
        payload_t p = random_payload();
        enm_burst b = burst(c, 1, 1, 0, 0, p);
        llr_buffer_t combined;
        decode_result_t result;
        for (int i = 0; i < NumPositions; i++) combined[i] = 0;
        for (int i = 0; i < enm_code::inc_length(0); i++) begin
          combined[enm_code::tx_position(0, i)] = byte'(b.scaled(i));
        end
        result = enm_decoder_ref::predict(combined, 5'b00001);
        if (result.pass && result.rank > 1 && !found[result.rank]) begin
          int earlier = env.scoreboard.log.size();
          found[result.rank] = 1;
          b.proc_id = result.rank;
          $display("rank %0d frame after %0d attempts", result.rank, attempt + 1);
          env.demod.send(b);
          env.wait_quiet();
          check_last(earlier, DecAck);
          if (found[2] && found[3] && found[4]) break;
        end
      end
      for (int rank = 2; rank <= ListSize; rank++) begin
        if (!found[rank]) tb_error($sformatf("no frame passing at rank %0d was found", rank));
      end
      env.final_check();
    endtask

    task malformed();
      payload_t   p = random_payload();
      enm_channel qpsk;
      enm_burst   b;
      env.set_irq_enable(1 << IrqMalformed);

      b = burst(clean, 0, 0, 0, 0, p);
      b.inc = 5;
      b.malformed = MalIncRange;
      env.demod.send(b);
      b = burst(clean, 0, 0, 0, 0, p);
      void'(b.erase.pop_back());
      b.malformed = MalShort;
      env.demod.send(b);
      b = burst(clean, 0, 0, 0, 1, p);
      b.erase.push_back(0);
      b.llr.push_back(8'sd20);
      b.malformed = MalLong;
      env.demod.send(b);
      b = burst(clean, 0, 0, 0, 0, p);
      b.erase = b.erase[0:99];
      b.malformed = MalCut;
      env.demod.send(b);
      step(clean, 0, 1, 0, 0, p, DecAck);
      b = burst(clean, 0, 0, 0, 0, p);
      b.erase.delete();
      b.malformed = MalHeaderLast;
      env.demod.send(b);
      b = burst(clean, 0, 0, 0, 1, p);
      b.headerless = 1;
      env.demod.send(b);
      qpsk = clean.copy();
      qpsk.qpsk = 1;
      b = burst(qpsk, 0, 0, 0, 3, p);
      b.inc = 6;
      b.malformed = MalIncRange;
      env.demod.send(b);
      b = burst(qpsk, 0, 0, 0, 2, p);
      void'(b.erase.pop_back());
      b.malformed = MalShort;
      env.demod.send(b);
      step(clean, 0, 0, 0, 0, p, DecAck);
      env.final_check();
      if (!env.sys.irq) tb_error("irq low with a malformed burst enabled");
    endtask

    // worst-case decodes on eight links ending together
    task latency();
      env.sink.ready_percent  = 100;
      env.demod.burst_gap_max = 0;
      env.demod.gap_percent   = 0;
      for (int l = 0; l < NumLinks; l++) env.demod.send(burst(junk, l, l, 0, 0, random_payload()));
      env.wait_quiet();
      for (int l = 0; l < NumLinks; l++) begin
        enm_channel c = clean.copy();
        c.qpsk = l % 2;
        env.demod.send(burst(c, l, l + 8, 0, 0, random_payload()));
      end
      env.wait_quiet();
      if (env.scoreboard.latency_checked < 2 * NumLinks) tb_error("latency not measured");
      $display("worst latency %0d cycles", env.scoreboard.max_latency);
      env.final_check();
    endtask

    // m_pay stalled past the lifetime of 80,000 cycles
    task mpay_stall();
      bit [31:0] data;
      longint start;
      env.configure(MaxTxReset, 800, 100, ShareReset);
      for (int i = 0; i < 3; i++) step(junk, i, i, 0, 0, random_payload(), DecNack, 1);
      start = env.scoreboard.log[env.scoreboard.log.size()-1].cycle;
      env.sink.stall = 1;
      env.demod.send(burst(clean, 4, 4, 4, 0, random_payload()));
      env.wait_cycles(int'(start + 90000 - env.sys.cycle));
      check_pool(0);
      if (env.sink.packets != 3) tb_error("m_pay moved while stalled");
      env.sink.stall = 0;
      env.final_check();
      if (env.scoreboard.type_seen[DecTimeout] != 3) tb_error("TIMEOUT notices lost");
    endtask

    // Fill the pool, stall m_pay until all 32 buffers time out, then time out one more
    // buffer. Its notice finds the queue full. The lifetime of 760,000 cycles is longer
    // than the fill.
    task notice_lost();
      longint start;
      env.configure(MaxTxReset, 760, 1000, 0);
      env.sink.ready_percent  = 100;
      env.demod.burst_gap_max = 0;
      for (int b = 0; b < NumBufs; b++) begin
        env.demod.send(burst(junk, b % NumLinks, b / NumLinks, 0, 0, random_payload()));
      end
      env.wait_quiet(3000000);
      check_pool(NumBufs);
      env.sink.stall = 1;
      env.wait_cycles(770000);
      check_pool(0);

      env.demod.send(burst(junk, 0, 31, 0, 0, random_payload()));
      start = env.sys.cycle;
      while (env.scoreboard.admitted.size() == 0 && env.sys.cycle - start < 100000) begin
        @(posedge env.sys.clk);
      end
      if (env.scoreboard.admitted.size() == 0) tb_error("burst not admitted with notices queued");
      env.wait_cycles(800000);
      check_pool(0);
      env.sink.stall = 0;
      env.wait_quiet();
      env.model.advance(env.sys.cycle);
      if (env.model.notices.size() != 1) begin
        tb_error($sformatf("%0d notices left, expected the one lost", env.model.notices.size()));
      end else begin
        void'(env.model.notices.pop_back());
        env.model.notice_lost++;
        env.model.irq_status[IrqNoticeLost] = 1;
      end
      env.final_check();
      if (env.scoreboard.type_seen[DecTimeout] != NumBufs)
        tb_error("not every held notice was sent");
    endtask

    task random_traffic();
      int nodes = 8;
      int frames = 4;
      int esn0_low = 30;
      int esn0_high = 80;
      int erase_percent = 0;
      int fade_percent = 0;
      int qpsk_percent = 50;
      int ready = 90;
      int gap_max = 30000;
      int erased_bursts = 0;
      int commands = 0;
      $value$plusargs("NODES=%d", nodes);
      $value$plusargs("FRAMES=%d", frames);
      $value$plusargs("ESN0_LOW=%d", esn0_low);
      $value$plusargs("ESN0_HIGH=%d", esn0_high);
      $value$plusargs("ERASE=%d", erase_percent);
      $value$plusargs("FADE=%d", fade_percent);
      $value$plusargs("QPSK=%d", qpsk_percent);
      $value$plusargs("READY=%d", ready);
      $value$plusargs("GAP=%d", gap_max);
      $value$plusargs("ERASED=%d", erased_bursts);
      $value$plusargs("TX=%d", commands);

      // one second is 1,000 ticks of 32 cycles, the lifetime about 65 seconds
      env.configure(MaxTxReset, 65535, 32, ShareReset);
      env.sink.ready_percent = ready;
      env.demod.gap_percent  = 20;
      for (int l = 0; l < nodes; l++) begin
        enm_channel c = new();
        enm_node n;
        c.noisy = 1;
        c.esn0_db = real'(urange(esn0_low, esn0_high)) / 10.0;
        c.qpsk = chance(qpsk_percent);
        c.erase_percent = erase_percent;
        c.fade_percent = fade_percent;
        c.erased_burst_percent = erased_bursts;
        n = env.add_node(l, c, frames);
        n.start_gap_min = 1000;
        n.start_gap_max = gap_max;
        n.delay_min = 32000;
        n.delay_max = 96000;
        n.busy_backoff = 32000;
        n.run();
      end
      env.mod_monitor.ready_percent = 70;
      fork
        random_commands(commands);
      join_none
      env.wait_nodes(5000000);
      env.final_check();
      for (int l = 0; l < nodes; l++) begin
        if (env.nodes[l].timed_out > 0) tb_error($sformatf("link %0d saw a timeout", l));
      end
    endtask

    // host commands, a fifth of them errors
    task random_commands(int count);
      for (int i = 0; i < count; i++) begin
        int pick = urange(0, 99);
        int slot = urange(0, 7);
        enm_tx_command c;
        env.wait_cycles(urange(0, 6000));
        if (stop_traffic) break;
        if (pick < 40)
          c = command(CmdLoad, slot, urange(0, 4), urange(0, 7), urange(0, 31), urange(0, 7));
        else if (pick < 70) c = command(CmdSend, slot, urange(0, 4));
        else if (pick < 80) c = command(CmdRelease, slot, 0);
        else if (pick < 84) c = command(CmdNone, slot, 0);
        else if (pick < 88) c = command(urange(1, 2), slot, urange(5, 7));
        else if (pick < 92) begin
          c = command(CmdSend, slot, urange(0, 4));
          c.header_last = 0;
          c.last_word = 1;
        end else if (pick < 96) begin
          c = command(CmdLoad, slot, 0);
          c.words = urange(1, 31);
          c.last_word = c.words;
          c.cut = chance(50);
        end else begin
          c = command(CmdLoad, slot, 0);
          c.words = 33;
          c.last_word = 33;
        end
        env.host.send(c);
        if (c.cut) env.host.send(command(CmdRelease, slot, 0));
      end
    endtask

    // back-to-back commands on a few slots, increments queued behind slow m_mod
    task tx_storm();
      int count = 80;
      $value$plusargs("COMMANDS=%d", count);
      env.host.gap_percent = 0;
      env.mod_monitor.ready_percent = 25;
      for (int i = 0; i < count; i++) begin
        int slot = urange(0, 2);
        int pick = urange(0, 99);
        enm_tx_command c;
        if (pick < 35)
          c = command(CmdLoad, slot, urange(0, 4), urange(0, 7), urange(0, 31), urange(0, 7));
        else if (pick < 80) c = command(CmdSend, slot, urange(0, 4));
        else if (pick < 92) c = command(CmdRelease, slot, 0);
        else begin
          c = command(CmdLoad, slot, 0);
          c.words = urange(1, 31);
          c.last_word = c.words;
          c.cut = 1;
        end
        env.host.send(c);
      end
      env.host.send(command(CmdRelease, 3, 0));
      env.wait_quiet();
      env.final_check();
    endtask

    // bursts back to back on a few processes, every rule row and malformed bursts mixed in
    task storm();
      int count = 150;
      $value$plusargs("BURSTS=%d", count);
      env.configure(urange(2, 6), LifetimeReset, TickDivReset, urange(0, 1));
      env.sink.ready_percent  = 70;
      env.demod.burst_gap_max = 2;
      env.demod.gap_percent   = 5;
      storm_bursts(count, 30);
      env.demod.send(burst(clean, 7, 31, 0, 0, random_payload()));
      env.wait_quiet(8000000);
      env.final_check();
    endtask

    bit stop_traffic;

    task storm_bursts(int count, int erased_percent);
      for (int i = 0; i < count && !stop_traffic; i++) begin
        int link = urange(0, 1);
        int proc_id = urange(0, 2);
        int seq = urange(0, 1);
        int inc = chance(50) ? 0 : urange(1, 4);
        int pick = urange(0, 99);
        enm_channel c = pick < erased_percent ? erased : pick < 50 ? clean : pick < 85 ? junk : clean;
        enm_burst b;
        c = c.copy();
        c.qpsk = chance(50);
        if (pick >= 85) begin
          c.noisy   = 1;
          c.esn0_db = 3.0;
        end
        b = burst(c, link, proc_id, seq, inc, storm_payload(link, proc_id, seq));
        if (chance(5)) begin
          b.malformed = chance(50) ? MalShort : MalCut;
          if (b.malformed == MalShort) void'(b.erase.pop_back());
          else begin
            int keep = urange(1, b.erase.size() - 1);
            while (b.erase.size() > keep) void'(b.erase.pop_back());
          end
        end
        env.demod.send(b);

        // keep the queue short so that m_pay backpressure still matters
        while (env.demod.queue.size() > 4 && !stop_traffic) @(posedge env.sys.clk);
      end
    endtask

    // resets at random points of back-to-back traffic on both paths
    task reset_storm();
      for (int round = 0; round < 4; round++) begin
        env.configure(urange(2, 6), LifetimeReset, TickDivReset, urange(0, 1));
        env.sink.ready_percent = 70;
        env.mod_monitor.ready_percent = 50;
        env.demod.burst_gap_max = 2;
        stop_traffic = 0;
        if (round == 3) begin
          fork
            storm_bursts(40, 0);
            random_commands(10);
          join
          env.demod.send(burst(clean, 7, 31, 0, 0, random_payload()));
          env.wait_quiet(8000000);
          env.final_check();
          return;
        end
        fork
          storm_bursts(1000, 0);
          random_commands(1000);
        join_none
        env.wait_cycles(urange(20000, 120000));
        stop_traffic   = 1;
        env.demod.hold = 1;
        env.host.hold  = 1;
        env.reset_dut(urange(1, 10));
        env.demod.hold = 0;
        env.host.hold  = 0;

        // the traffic threads see the stop before the next round clears it
        env.wait_cycles(6100);
      end
    endtask

    // one payload per frame, so that repeats of a frame combine
    payload_t storm_payloads[int];

    function payload_t storm_payload(int link, int proc_id, int seq);
      int key = (link * ProcsPerLink + proc_id) * 8 + seq;
      if (!storm_payloads.exists(key)) storm_payloads[key] = random_payload();
      return storm_payloads[key];
    endfunction

    // reset with a packet in flight on every stream, then traffic in the first cycle
    task reset_traffic();
      payload_t p = random_payload();
      bit [31:0] data;
      bit slverr;
      longint start;

      step(clean, 1, 1, 1, 0, p, DecAck);
      env.host.send(command(CmdLoad, 0, 0, 1, 1, 1));
      env.wait_quiet();

      // a decision held on m_pay and a slow burst behind it
      env.sink.stall = 1;
      env.demod.send(burst(clean, 2, 2, 2, 0, random_payload()));
      env.demod.gap_percent = 60;
      env.demod.send(burst(clean, 3, 3, 3, 0, random_payload()));
      start = env.sys.cycle;
      while (!env.sink.vif.tvalid && env.sys.cycle - start < 40000) @(posedge env.sys.clk);
      env.sink.ready_percent = 100;
      env.sink.stall = 0;
      repeat (4) @(posedge env.sys.clk);
      env.sink.stall = 1;

      // slow increments and a slow load
      env.mod_monitor.ready_percent = 3;
      env.host.send(command(CmdSend, 0, 0));
      start = env.sys.cycle;
      while (!env.mod_monitor.in_packet && env.sys.cycle - start < 20000) @(posedge env.sys.clk);
      env.host.gap_percent = 100;
      env.host.max_gap = 60;
      env.host.send(command(CmdLoad, 1, 0, 2, 2, 2));
      start = env.sys.cycle;
      while (!(env.demod.busy && env.host.busy && env.mod_monitor.in_packet && env.sink.in_packet)
             && env.sys.cycle - start < 20000) begin
        @(posedge env.sys.clk);
      end
      $display("in flight at reset: s_llr %0d, s_pay %0d, m_mod %0d, m_pay %0d", env.demod.busy,
               env.host.busy, env.mod_monitor.in_packet, env.sink.in_packet);
      if (!(env.demod.busy && env.host.busy && env.mod_monitor.in_packet && env.sink.in_packet))
      begin
        tb_error("not every stream was in the middle of a packet at reset");
      end

      // reset held for a few cycles, with an apb read inside it
      env.demod.hold = 1;
      env.host.hold  = 1;
      @(posedge env.sys.clk);
      env.sys.rst_n <= 0;
      @(posedge env.sys.clk);
      env.clear_models();
      env.apb.read(RegVersion, data, slverr);
      if (data != 0) tb_error("APB read in reset returned data");
      env.demod.gap_percent = 10;
      env.host.gap_percent = 10;
      env.host.max_gap = 4;
      env.demod.send(burst(clean, 4, 4, 4, 0, p));
      env.host.send(command(CmdLoad, 2, 0, 4, 4, 5));
      env.mod_monitor.ready_percent = 100;
      env.sink.ready_percent = 100;
      env.sink.stall = 0;
      repeat (3) @(posedge env.sys.clk);

      // drivers and the apb host start on the edge that releases reset
      @(negedge env.sys.clk);
      env.demod.hold = 0;
      env.host.hold  = 0;
      fork
        begin
          @(posedge env.sys.clk);
          env.sys.rst_n <= 1;
          @(posedge env.sys.clk);
          if (!(env.demod.vif.tvalid && env.demod.vif.tready && env.host.vif.tvalid &&
                env.host.vif.tready)) begin
            tb_error($sformatf(
                     "first cycle after reset: s_llr valid %0d ready %0d, s_pay valid %0d ready %0d",
                     env.demod.vif.tvalid,
                     env.demod.vif.tready,
                     env.host.vif.tvalid,
                     env.host.vif.tready
                     ));
          end
        end
        begin
          env.apb.read(RegVersion, data, slverr);
          if (data != SpecVersion || slverr) tb_error("APB read in the first cycle failed");
        end
      join
      env.mod_monitor.ready_percent = 60;
      env.wait_quiet();
      step(clean, 5, 5, 5, 0, random_payload(), DecAck);
      env.final_check();
    endtask

    task regs();
      bit [31:0] data;
      bit slverr;
      check_reset_values();
      env.write_reg(RegVersion, 32'h1234, 1);
      env.write_reg(RegPool, 32'h1, 1);
      env.write_reg(12'h004, 32'h1, 1);
      env.write_reg(12'h038, 32'h1, 1);
      env.write_reg(12'h0FC, 32'h1, 1);
      env.apb.read(12'h004, data, slverr);
      if (!slverr) tb_error("read of an unmapped address without pslverr");
      env.apb.read(12'h300, data, slverr);
      if (!slverr) tb_error("read past the counters without pslverr");
      env.apb.read(12'h00A, data, slverr);
      if (!slverr) tb_error("read of an unaligned address without pslverr");
      env.write_reg(RegCounterBase + 4, 32'h1, 1);
      env.check_reg(RegCounterClear, 0, "COUNTER_CLEAR");
      env.apb.write(RegMaxTx, 32'h0, slverr, 4'b0000);
      if (slverr) tb_error("write without strobes answered with pslverr");
      env.write_reg(RegMaxTx, 0, 1);
      env.write_reg(RegLifetime, 0, 1);
      env.write_reg(RegTickDiv, 0, 1);
      env.write_reg(RegShare, 33, 1);
      check_reset_values();

      // legal values and byte strobes
      env.write_reg(RegMaxTx, 15);
      env.check_reg(RegMaxTx, 15, "MAX_TX");
      env.write_reg(RegLifetime, 65535);
      env.check_reg(RegLifetime, 65535, "LIFETIME");
      env.write_reg(RegTickDiv, 24'hFFFFFF);
      env.check_reg(RegTickDiv, 24'hFFFFFF, "TICK_DIV");
      env.write_reg(RegShare, 32);
      env.check_reg(RegShare, 32, "SHARE");
      env.apb.write(RegTickDiv, 32'h00AB_CDEF, slverr, 4'b0010);
      env.check_reg(RegTickDiv, 24'hFFCDFF, "TICK_DIV after a byte write");
      env.apb.write(RegLifetime, 32'h0000_1200, slverr, 4'b0010);
      env.check_reg(RegLifetime, 16'h12FF, "LIFETIME after a byte write");
      env.write_reg(RegIrqEnable, 8'hA5);
      env.check_reg(RegIrqEnable, 8'hA5, "IRQ_ENABLE");

      // bits outside the fields
      env.write_reg(RegMaxTx, 32'hFFFF_FFF7);
      env.check_reg(RegMaxTx, 7, "MAX_TX after a write with high bits");
      env.write_reg(RegShare, 32'hFFFF_FF20);
      env.check_reg(RegShare, 32, "SHARE after a write with high bits");
      env.write_reg(RegIrqEnable, 32'hFFFF_FF00);
      env.check_reg(RegIrqEnable, 0, "IRQ_ENABLE after a write with high bits");
      env.configure(MaxTxReset, LifetimeReset, TickDivReset, ShareReset);

      // causes, enable, write-one-to-clear, counter clear
      env.set_irq_enable(1 << IrqLate);
      step(clean, 0, 0, 0, 2, random_payload(), DecNack, 0);
      @(posedge env.sys.clk);
      if (!env.sys.irq) tb_error("irq low with a late burst enabled");
      env.check_reg(RegIrqStatus, 1 << IrqLate, "IRQ_STATUS");
      env.write_reg(RegIrqStatus, 1 << IrqLate);
      env.model.irq_status = '0;
      env.check_reg(RegIrqStatus, 0, "IRQ_STATUS after clear");
      @(posedge env.sys.clk);
      if (env.sys.irq) tb_error("irq high after its cause was cleared");
      env.check_reg(RegCounterBase + 4 * CntLate, 1, "late counter");
      env.write_reg(RegCounterClear, 1);
      env.model.clear_counters();
      env.check_reg(RegCounterBase + 4 * CntLate, 0, "late counter after clear");
      env.check_reg(RegFlush, 0, "FLUSH");
      env.final_check();
    endtask

    // every read-only register refuses a write and keeps its value
    task regs_read_only();
      bit [31:0] previous;
      bit slverr;
      bit [ApbAddrW-1:0] read_only[$] = '{
          RegVersion, RegPool, RegMalformed, RegTxError, RegNoticeLost,
          RegCounterBase, RegCounterBase + 12'h0C4
      };

      env.set_irq_enable(1 << IrqLate);
      step(clean, 1, 2, 0, 3, random_payload(), DecNack, 0);
      foreach (read_only[i]) begin
        env.read_reg(read_only[i], previous);
        env.write_reg(read_only[i], 32'hFFFF_FFFF, 1);
        env.write_reg(read_only[i], 32'h0, 1);
        env.apb.write(read_only[i], 32'hFFFF_FFFF, slverr, 4'b0000);
        if (!slverr)
          tb_error($sformatf("write without strobes to read-only %h accepted", read_only[i]));
        env.check_reg(read_only[i], previous, $sformatf("read-only register %h after a write",
                                                        read_only[i]));
      end
      env.final_check();
    endtask

    // a sink that raises tready only in answer to tvalid
    task tx_ready_after_valid();
      enm_tx_command c;
      std::process driver;
      int earlier;

      // the monitor still drives tready low at every rising edge, so the answer is
      // driven at the falling edge and overrides it until the next sample
      env.mod_monitor.loopback = 1;
      env.mod_monitor.ready_percent = 0;
      fork
        begin
          driver = std::process::self();
          forever begin
            bit offered;
            bit taken;
            @(posedge env.sys.clk);
            offered = env.mod_monitor.vif.tvalid;
            taken = offered && env.mod_monitor.vif.tready;
            @(negedge env.sys.clk);
            env.mod_monitor.vif.tready = offered && !taken;
          end
        end
      join_none
      wait (driver != null);

      c = command(CmdLoad, 12, 0, 5, 3, 9);
      earlier = env.scoreboard.log.size();
      env.host.send(c);
      env.wait_quiet(200000);
      check_last(earlier, DecAck);
      for (int k = 1; k < NumIncs; k++) begin
        earlier = env.scoreboard.log.size();
        env.host.send(command(CmdSend, 12, k));
        env.wait_quiet(200000);
        check_last(earlier, DecDup);
      end

      driver.kill();
      env.mod_monitor.ready_percent = 80;
      env.final_check();
    endtask

    // a buffer freed by one frame and taken by the next holds the old frame's words
    task harq_stale_buffer();
      payload_t old_payload = random_payload();
      payload_t new_payload = random_payload();
      enm_channel moderate = clean.copy();
      moderate.noisy = 1;
      moderate.esn0_db = 3.0;

      step(junk, 5, 1, 1, 0, old_payload, DecNack, 1);
      for (int k = 1; k < NumIncs && last_type() != DecAck; k++) begin
        env.demod.send(burst(clean, 5, 1, 1, k, old_payload));
        env.wait_quiet();
      end
      if (last_type() != DecAck) tb_error("first frame not delivered");

      step(junk, 5, 1, 2, 0, new_payload, DecNack, 1);
      for (int k = 1; k < NumIncs && last_type() != DecAck; k++) begin
        env.demod.send(burst(moderate, 5, 1, 2, k, new_payload));
        env.wait_quiet();
      end
      env.final_check();
    endtask

    // two faint copies of increment 0 that decode only when added
    task harq_chase();
      payload_t p = random_payload();
      enm_channel faint = clean.copy();
      enm_harq_model trial = new();
      enm_burst first_copy;
      enm_burst second_copy;
      bit found = 0;

      faint.noisy = 1;
      faint.esn0_db = 2.0;
      for (int attempt = 0; attempt < 400 && !found; attempt++) begin
        bit [1:0] single;
        bit both;
        first_copy = burst(faint, 6, 0, 3, 0, p);
        second_copy = burst(faint, 6, 0, 3, 0, p);
        trial.restart(0, 0);
        trial.combine(0, first_copy, 1);
        single[0] = enm_decoder_ref::predict(trial.combined[0], NumIncs'(1)).pass;
        trial.restart(0, 0);
        trial.combine(0, second_copy, 1);
        single[1] = enm_decoder_ref::predict(trial.combined[0], NumIncs'(1)).pass;
        trial.combine(0, first_copy, 0);
        both = enm_decoder_ref::predict(trial.combined[0], NumIncs'(1)).pass;
        found = !single[0] && !single[1] && both;
        if (single != 2'b00) faint.esn0_db -= 0.1;
        else if (!both) faint.esn0_db += 0.1;
      end
      if (!found) begin
        tb_error("no pair of copies that decodes only when added");
        return;
      end

      env.demod.send(first_copy);
      env.wait_quiet();
      check_last(0, DecNack, 1);
      env.demod.send(second_copy);
      env.wait_quiet();
      check_last(1, DecAck);
      env.final_check();
    endtask

    // the code model against the decoder model's own encoder and scaling
    task model_check();
      int mismatches = 0;
      for (int trial = 0; trial < 20; trial++) begin
        payload_t p = random_payload();
        int unsigned words[PayloadWords];
        for (int w = 0; w < PayloadWords; w++) words[w] = p[32*w+:32];
        if (enm_ref_crc24(words) != enm_code::crc24(p)) mismatches++;
        for (int k = 0; k < NumIncs; k++) begin
          byte reference[1318];
          bit bits[$];
          int length = enm_ref_tx_increment(words, k, reference);
          enm_code::tx_bits(p, k, bits);
          if (length != bits.size()) mismatches++;
          else foreach (bits[i]) if (bits[i] != reference[i][0]) mismatches++;
        end
      end
      for (int x = -128; x < 128; x++) begin
        for (int s = 0; s < 256; s += 5) begin
          if (int'(enm_ref_scale_llr(byte'(x), byte'(s))) != enm_code::scale_llr(x, s)) begin
            mismatches++;
          end
        end
      end
      if (mismatches > 0)
        tb_error($sformatf("code model differs from the decoder model in %0d places", mismatches));
    endtask

    task check_reset_values();
      env.check_reg(RegVersion, SpecVersion, "VERSION");
      env.check_reg(RegMaxTx, MaxTxReset, "MAX_TX");
      env.check_reg(RegLifetime, LifetimeReset, "LIFETIME");
      env.check_reg(RegTickDiv, TickDivReset, "TICK_DIV");
      env.check_reg(RegShare, ShareReset, "SHARE");
      env.check_reg(RegIrqStatus, 0, "IRQ_STATUS");
      env.check_reg(RegIrqEnable, 0, "IRQ_ENABLE");
      env.check_reg(RegPool, 0, "POOL");
    endtask

  endclass

endpackage
