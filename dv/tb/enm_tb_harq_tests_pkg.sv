// testbench code mixes the package's sized constants with int on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package enm_tb_harq_tests_pkg;
  import enm_pkg::*;
  import enm_code_pkg::*;
  import enm_code_model_pkg::*;
  import enm_harq_model_pkg::*;
  import enm_tb_pkg::*;
  import enm_tb_tests_pkg::*;

  // Reference model that settles races from the packets seen. Where a timeout or a flush
  // visit may have come before or after a burst, each order is tried on a copy of the
  // model and the first one that gives the packet seen is kept. A packet that no order
  // explains is still reported by the scoreboard.
  class enm_race_model extends enm_harq_model;
    bit trial;

    // boundaries moved by a register write, valid for one allocation of the buffer
    bit moved[NumBufs];
    longint moved_alloc[NumBufs];
    longint moved_first[NumBufs];
    longint moved_last[NumBufs];

    // flush in progress, processes from flush_next on not yet visited
    bit flush_open[NumLinks];
    int flush_next[NumLinks];
    longint flush_from[NumLinks];
    longint flush_to[NumLinks];

    int timeouts_first;
    int visits_first;
    int visits_later;

    function new();
      super.new();
      accept_races = 1;
    endfunction

    function void copy_from(enm_race_model other);
      max_tx = other.max_tx;
      lifetime = other.lifetime;
      tick_div = other.tick_div;
      share = other.share;
      deadline_early = other.deadline_early;
      deadline_late = other.deadline_late;
      processes = other.processes;
      owner = other.owner;
      alloc_cycle = other.alloc_cycle;
      combined = other.combined;
      sent_payload = other.sent_payload;
      counters = other.counters;
      malformed = other.malformed;
      tx_error = other.tx_error;
      notice_lost = other.notice_lost;
      pool_high = other.pool_high;
      irq_status = other.irq_status;
      notices = other.notices;
      timing_errors = other.timing_errors;
      races_settled = other.races_settled;
      moved = other.moved;
      moved_alloc = other.moved_alloc;
      moved_first = other.moved_first;
      moved_last = other.moved_last;
      flush_open = other.flush_open;
      flush_next = other.flush_next;
      flush_from = other.flush_from;
      flush_to = other.flush_to;
    endfunction

    function bit is_moved(int b);
      return moved[b] && moved_alloc[b] == alloc_cycle[b];
    endfunction

    virtual function longint deadline_first(int b);
      if (is_moved(b)) return moved_first[b];
      return super.deadline_first(b);
    endfunction

    virtual function longint deadline_last(int b);
      if (is_moved(b)) return moved_last[b];
      return super.deadline_last(b);
    endfunction

    // a lifetime write makes this buffer time out somewhere in the given cycles
    function void move_deadline(int b, longint alloc, longint first, longint last);
      moved[b] = 1;
      moved_alloc[b] = alloc;
      moved_first[b] = first;
      moved_last[b] = last;
    endfunction

    // flush

    function void flush_begin(int link, longint cycle);
      flush_open[link] = 1;
      flush_next[link] = 0;
      flush_from[link] = cycle;
      flush_to[link] = 64'h7FFF_FFFF_FFFF_FFFF;
    endfunction

    function void flush_seen_done(int link, longint cycle);
      flush_to[link] = cycle;
    endfunction

    function void visit(int link, int last);
      for (int p = flush_next[link]; p <= last && p < ProcsPerLink; p++) begin
        process_t e = processes[link][p];
        if (e.state == ProcActive) begin
          free_buffer(e.buffer);
          count(link, CntAbandoned);
        end
        e.state = ProcIdle;
        e.record_valid = 0;
        e.buffer = -1;
        processes[link][p] = e;
      end
      if (last + 1 > flush_next[link]) flush_next[link] = last + 1;
      if (flush_next[link] >= ProcsPerLink) flush_open[link] = 0;
    endfunction

    function void flush_finish(int link);
      if (flush_open[link]) visit(link, ProcsPerLink - 1);
    endfunction

    function void apply(const ref int uncertain[$], input int timeouts, input int link,
                        input int visit_to);
      for (int i = 0; i < timeouts; i++) begin
        if (owner[uncertain[i]] >= 0) time_out(uncertain[i]);
      end
      if (visit_to >= 0) visit(link, visit_to);
    endfunction

    virtual function enm_expectation resolve(enm_burst burst, enm_decision seen);
      int uncertain[$];
      int link = burst.link;
      longint cycle = burst.admit_cycle;
      bit can_visit;
      int chosen_timeouts = 0;
      int chosen_visit = 0;
      bit found = 0;

      if (trial) return super.resolve(burst, seen);
      advance(cycle);
      if (flush_open[link] && cycle > flush_to[link]) visit(link, ProcsPerLink - 1);
      can_visit = flush_open[link] && cycle >= flush_from[link] &&
          burst.proc_id >= flush_next[link];
      for (int b = 0; b < NumBufs; b++) if (deadline_uncertain(b, cycle)) uncertain.push_back(b);
      uncertain.sort() with (deadline_first(item));

      if (uncertain.size() > 0 || can_visit) begin
        for (int v = 0; v <= int'(can_visit) && !found; v++) begin
          for (int k = 0; k <= uncertain.size() && !found; k++) begin
            enm_race_model copy = new();
            enm_expectation e;
            copy.copy_from(this);
            copy.trial = 1;
            copy.apply(uncertain, k, link, v ? burst.proc_id : -1);
            e = copy.resolve(burst, seen);
            if (e.error == "" && e.hdr == seen.hdr && (!e.has_payload || e.payload == seen.payload))
            begin
              found = 1;
              chosen_timeouts = k;
              chosen_visit = v;
            end
          end
        end
        apply(uncertain, chosen_timeouts, link, chosen_visit ? burst.proc_id : -1);
        timeouts_first += chosen_timeouts;
        if (chosen_visit) visits_first++;
        else if (can_visit) visits_later++;
      end
      return super.resolve(burst, seen);
    endfunction
  endclass

  class enm_harq_tests extends enm_tests;
    // longer than a decode may take by the specification, so the opening decode ends first
    localparam int BurstLifetime = 34000;

    enm_race_model race;
    enm_harq_model trial_model;
    enm_channel heavy;

    function new(enm_env env);
      super.new(env);
      trial_model = new();
      heavy = new();
      heavy.junk = 1;
      heavy.junk_magnitude = 100;
    endfunction

    virtual task run_test(string name, output bit found);
      found = 1;
      case (name)
        "harq_late_reassigned": harq_late_reassigned();
        "harq_erased_cases": harq_erased_cases();
        "harq_share_mixed": harq_share_mixed();
        "harq_sbm_cases": harq_sbm_cases();
        "harq_restart_mask": harq_restart_mask();
        "harq_config_aging": harq_config_aging();
        "harq_max_tx_decode": harq_max_tx_decode();
        "harq_flush_race": harq_flush_race();
        "harq_mpay_stall": harq_mpay_stall();
        "race_release_grant": race_release_grant();
        "race_release_timeout": race_release_timeout();
        "race_burst_timeout": race_burst_timeout();
        "race_free_grant": race_free_grant();
        "harq_random_timeouts": harq_random_timeouts();
        default: found = 0;
      endcase
    endtask

    // helpers

    function void use_race_model();
      race = new();
      env.model = race;
      env.scoreboard.model = race;
    endfunction

    function enm_burst copy_burst(enm_burst from, int proc_id);
      enm_burst b = new();
      b.id = next_burst_id++;
      b.link = from.link;
      b.proc_id = proc_id;
      b.seq = from.seq;
      b.inc = from.inc;
      b.fmt = from.fmt;
      b.scale = from.scale;
      b.llr = from.llr;
      b.erase = from.erase;
      b.malformed = MalNone;
      b.payload = from.payload;
      return b;
    endfunction

    // decoder model outcome of bursts combined into one buffer in the given order
    function bit decodes(enm_burst bursts[$]);
      bit [NumIncs-1:0] mask = '0;
      trial_model.restart(0, 0);
      foreach (bursts[i]) begin
        trial_model.combine(0, bursts[i], !mask[bursts[i].inc]);
        mask[bursts[i].inc] = 1;
      end
      return enm_decoder_ref::predict(trial_model.combined[0], mask).pass;
    endfunction

    // send one burst and return its decision
    task automatic send_wait(enm_burst b, output enm_decision d, input dec_type_e expected,
                             input int next_inc = -1);
      int earlier = env.scoreboard.log.size();
      env.demod.send(b);
      env.wait_quiet();
      d = decision_of(earlier, b.link, b.proc_id);
      if (d == null) begin
        tb_error($sformatf("%s: no decision, expected %s", b.describe(), expected.name()));
      end else if (d.hdr.dtype != expected) begin
        tb_error($sformatf("%s: decision %s, the test expects %s", b.describe(), d.describe(),
                           expected.name()));
      end else if (next_inc >= 0 && d.hdr.next_inc != next_inc) begin
        tb_error($sformatf("%s: decision %s, the test expects increment %0d", b.describe(),
                           d.describe(), next_inc));
      end
    endtask

    function int decision_index(int from, int link, int proc_id);
      for (int i = from; i < env.scoreboard.log.size(); i++) begin
        enm_decision d = env.scoreboard.log[i];
        if (d.hdr.dtype != DecTimeout && d.hdr.link == link && d.hdr.proc_id == proc_id) return i;
      end
      return -1;
    endfunction

    function enm_decision decision_of(int from, int link, int proc_id);
      int i = decision_index(from, link, proc_id);
      if (i < 0) return null;
      return env.scoreboard.log[i];
    endfunction

    function int notice_index(int from, int link, int proc_id);
      for (int i = from; i < env.scoreboard.log.size(); i++) begin
        enm_decision d = env.scoreboard.log[i];
        if (d.hdr.dtype == DecTimeout && d.hdr.link == link && d.hdr.proc_id == proc_id) return i;
      end
      return -1;
    endfunction

    task automatic wait_notice(int from, int link, int proc_id, longint limit);
      longint start = env.sys.cycle;
      while (notice_index(from, link, proc_id) < 0 && env.sys.cycle - start < limit) begin
        env.wait_cycles(50);
      end
    endtask

    task check_pool_model();
      check_pool(env.model.allocated());
    endtask

    // the decision came without a decode
    function void check_quick(enm_burst b, enm_decision d);
      if (d != null && d.cycle - b.admit_cycle > 1000) begin
        tb_error($sformatf("%s: decision %0d cycles after the last beat, as if decoded",
                           b.describe(), d.cycle - b.admit_cycle));
      end
    endfunction

    task write_lifetime(int lifetime);
      env.write_reg(RegLifetime, lifetime);
    endtask

    // tests

    // The late burst carries strong soft values of another frame. Had it been combined into
    // the buffer that now belongs to another process, that frame would no longer decode.
    task harq_late_reassigned();
      payload_t old_payload = random_payload();
      payload_t new_payload = random_payload();
      enm_channel faint = clean.copy();
      enm_burst late;
      enm_burst parts[3];
      enm_decision d;
      longint start;
      bit found = 0;

      faint.noisy = 1;
      faint.esn0_db = 0.0;
      late = burst(clean, 2, 3, 5, 1, old_payload);
      for (int attempt = 0; attempt < 400 && !found; attempt++) begin
        bit [2:0] partial;
        bit [1:0] spoiled;
        for (int k = 0; k < 3; k++) parts[k] = burst(faint, 2, 4, 6, k, new_payload);
        partial[0] = decodes('{parts[0]});
        partial[1] = decodes('{parts[0], parts[1]});
        partial[2] = decodes('{parts[0], parts[1], parts[2]});
        spoiled[0] = decodes('{parts[0], parts[1], late, parts[2]});
        spoiled[1] = decodes('{parts[0], late, parts[2]});
        found = partial == 3'b100 && spoiled == 2'b00;
        if (partial[1:0] != 2'b00) faint.esn0_db -= 0.1;
        else if (!partial[2]) faint.esn0_db += 0.1;
      end
      if (!found) begin
        tb_error("no faint frame that a spoiled increment would break");
        return;
      end
      $display("faint frame at Es/N0 %0.1f dB", faint.esn0_db);

      // old frame times out after 60,000 cycles
      env.configure(MaxTxReset, 600, 100, ShareReset);
      step(junk, 2, 3, 5, 0, old_payload, DecNack, 1);
      start = env.scoreboard.log[env.scoreboard.log.size()-1].cycle;
      env.wait_cycles(int'(start + 65000 - env.sys.cycle));
      check_pool(0);
      if (notice_index(0, 2, 3) < 0) tb_error("no TIMEOUT notice for the old frame");

      // its buffer goes to another process, which sees a late burst of the old frame
      env.configure(MaxTxReset, 65535, 100, ShareReset);
      send_wait(parts[0], d, DecNack, 1);
      send_wait(parts[1], d, DecNack, 2);
      send_wait(late, d, DecNack, 0);
      if (d != null && !d.hdr.late) tb_error("retransmission of a timed-out frame not late");
      check_quick(late, d);
      check_pool(1);
      send_wait(parts[2], d, DecAck);
      env.final_check();
    endtask

    // Erased bursts never take a buffer, count as transmissions and are neither combined
    // nor decoded. The faint frame decodes from increments 0 and 1 only, so increment 0
    // overwritten by an erased repeat would fail it.
    task harq_erased_cases();
      payload_t p = random_payload();
      enm_channel faint = clean.copy();
      enm_channel zero_scale = clean.copy();
      enm_burst parts[2];
      enm_burst b;
      enm_decision d;
      bit found = 0;

      zero_scale.scale = 0;
      faint.noisy = 1;
      faint.esn0_db = 1.0;
      for (int attempt = 0; attempt < 400 && !found; attempt++) begin
        bit [2:0] outcome;
        for (int k = 0; k < 2; k++) parts[k] = burst(faint, 3, 10, 2, k, p);
        outcome[0] = decodes('{parts[0]});
        outcome[1] = decodes('{parts[1]});
        outcome[2] = decodes('{parts[0], parts[1]});
        found = outcome == 3'b100;
        if (outcome[1:0] != 2'b00) faint.esn0_db -= 0.1;
        else if (!outcome[2]) faint.esn0_db += 0.1;
      end
      if (!found) begin
        tb_error("no faint frame that needs both increments");
        return;
      end

      // new frame, no buffer taken
      b = burst(erased, 3, 0, 1, 0, p);
      send_wait(b, d, DecNack, 0);
      check_quick(b, d);
      check_pool(0);
      b = burst(zero_scale, 3, 1, 1, 0, p);
      send_wait(b, d, DecNack, 0);
      check_quick(b, d);
      check_pool(0);
      env.configure(1, LifetimeReset, TickDivReset, ShareReset);
      b = burst(erased, 3, 2, 1, 0, p);
      send_wait(b, d, DecFail);
      check_quick(b, d);
      check_pool(0);
      env.configure(MaxTxReset, LifetimeReset, TickDivReset, ShareReset);

      // active frame: erased repeat and erased new increment, then the missing one
      send_wait(parts[0], d, DecNack, 1);
      b = burst(erased, 3, 10, 2, 0, p);
      send_wait(b, d, DecNack, 1);
      check_quick(b, d);
      b = burst(erased, 3, 10, 2, 1, p);
      send_wait(b, d, DecNack, 1);
      check_quick(b, d);
      check_pool(1);
      send_wait(parts[1], d, DecAck);
      if (d != null && d.hdr.count != 4) tb_error("erased bursts not counted as transmissions");

      // erased at the last allowed transmission, after all five increments
      env.configure(7, LifetimeReset, TickDivReset, ShareReset);
      for (int k = 0; k < NumIncs; k++) step(junk, 3, 11, 4, k, p, DecNack, k < 4 ? k + 1 : 0);
      b = burst(erased, 3, 11, 4, 0, p);
      send_wait(b, d, DecNack, 1);
      check_quick(b, d);
      b = burst(erased, 3, 11, 4, 1, p);
      send_wait(b, d, DecFail);
      check_quick(b, d);
      if (d != null && !(d.hdr.erased && d.hdr.count == 7)) tb_error("FAIL without erased count 7");
      check_pool(0);

      // a burst on the failed process is late
      step(erased, 3, 11, 4, 2, p, DecNack, 0);
      env.final_check();
    endtask

    // Links 0 and 1 fade and hold buffers with failing decodes, links 2 to 7 are clear.
    // With a share of 3 the faded links reach 14 buffers, seven each, and the 18 left stay
    // owed to the clear links.
    task harq_share_mixed();
      enm_decision d;
      int held[2];
      bit refused[2];
      int next_proc[NumLinks];
      env.configure(3, LifetimeReset, TickDivReset, 3);
      env.sink.ready_percent = 100;

      // faded links fill what the clear links are not owed
      while (!(refused[0] && refused[1])) begin
        for (int l = 0; l < 2; l++) begin
          if (refused[l]) continue;
          send_wait(burst(junk, l, next_proc[l], 1, 0, random_payload()), d,
                    held[0] + held[1] < 14 ? DecNack : DecBusy);
          if (d != null && d.hdr.dtype == DecBusy) refused[l] = 1;
          else held[l]++;
          next_proc[l]++;
          if (next_proc[l] > 12) begin
            tb_error("faded links never refused");
            return;
          end
        end
      end
      if (held[0] + held[1] != 14) tb_error($sformatf("faded links hold %0d buffers", held[0] + held[1]));
      check_pool(14);

      // every clear link is served, and link 2 fills its share
      for (int l = 2; l < NumLinks; l++) step(clean, l, 0, 1, 0, random_payload(), DecAck);
      for (int i = 1; i <= 3; i++) step(junk, 2, i, 1, 0, random_payload(), DecNack, 1);
      step(junk, 2, 4, 1, 0, random_payload(), DecBusy, 0);
      step(junk, 0, next_proc[0], 1, 0, random_payload(), DecBusy, 0);
      check_pool(17);

      // a faded frame fails, and its buffer goes back to a faded link
      step(junk, 0, 0, 1, 1, random_payload(), DecNack, 2);
      step(junk, 0, 0, 1, 2, random_payload(), DecFail);
      check_pool(16);
      step(junk, 1, next_proc[1], 1, 0, random_payload(), DecNack, 1);
      step(junk, 0, next_proc[0] + 1, 1, 0, random_payload(), DecBusy, 0);
      step(clean, 7, 1, 1, 0, random_payload(), DecAck);
      check_pool(17);
      env.final_check();
    endtask

    // the top-level cases of the manager's unit document, and sequence wrap after failed decodes
    task harq_sbm_cases();
      payload_t p = random_payload();
      payload_t q = random_payload();
      enm_decision d;
      enm_burst b;

      // record cleared by a refused burst
      env.configure(MaxTxReset, LifetimeReset, TickDivReset, 4);
      step(clean, 1, 10, 3, 0, p, DecAck);
      for (int i = 0; i < 4; i++) step(junk, 1, i, 0, 0, random_payload(), DecNack, 1);
      step(clean, 1, 10, 4, 0, q, DecBusy, 0);
      env.configure(MaxTxReset, LifetimeReset, TickDivReset, 5);
      b = burst(clean, 1, 10, 3, 0, q);
      send_wait(b, d, DecAck);

      // duplicates of the delivered frame are never delivered again
      for (int k = 0; k < NumIncs; k++) step(clean, 1, 10, 3, k, q, DecDup);
      step(erased, 1, 10, 3, 0, q, DecDup);
      env.configure(MaxTxReset, LifetimeReset, TickDivReset, ShareReset);

      // sequence number reused while active combines into the same buffer
      step(junk, 1, 11, 2, 0, p, DecNack, 1);
      b = burst(junk, 1, 11, 2, 0, q);
      send_wait(b, d, DecNack, 1);
      if (d != null && (d.hdr.count != 2 || d.hdr.abandoned)) tb_error("reused seq not combined");

      // count carried in counting
      step(erased, 1, 12, 5, 0, p, DecNack, 0);
      step(erased, 1, 12, 5, 0, p, DecNack, 0);
      b = burst(clean, 1, 12, 5, 0, p);
      send_wait(b, d, DecAck);
      if (d != null && d.hdr.count != 3) tb_error("count not carried from counting");

      // sequence wrap after seven failed decodes
      env.configure(1, LifetimeReset, TickDivReset, ShareReset);
      step(clean, 1, 13, 3, 0, p, DecAck);
      for (int s = 4; s < 11; s++) step(junk, 1, 13, s % 8, 0, random_payload(), DecFail);
      step(clean, 1, 13, 3, 0, q, DecAck);
      step(clean, 1, 13, 3, 2, q, DecDup);
      env.final_check();
      if (env.scoreboard.type_seen[DecAck] != 5) tb_error("a frame delivered twice or not at all");
    endtask

    // A restart resets the age, the count and the received mask. The lifetime is 80,000
    // cycles, and the restart comes 50,000 cycles into the old frame's life.
    task harq_restart_mask();
      payload_t p = random_payload();
      enm_decision d;
      enm_burst b;
      longint start;
      longint restart;
      env.configure(MaxTxReset, 800, 100, ShareReset);
      b = burst(junk, 4, 7, 1, 0, p);
      send_wait(b, d, DecNack, 1);
      start = b.admit_cycle;
      step(junk, 4, 7, 1, 1, p, DecNack, 2);
      env.wait_cycles(int'(start + 50000 - env.sys.cycle));
      b = burst(junk, 4, 7, 2, 0, random_payload());
      send_wait(b, d, DecNack, 1);
      if (d != null && !(d.hdr.abandoned && d.hdr.count == 1)) tb_error("restart kept the count");
      restart = b.admit_cycle;

      // past the old frame's lifetime the new frame is still held
      env.wait_cycles(int'(start + 90000 - env.sys.cycle));
      check_pool(1);
      if (notice_index(0, 4, 7) >= 0) tb_error("TIMEOUT for the restarted buffer");
      b = burst(junk, 4, 7, 2, 3, p);
      send_wait(b, d, DecNack, 1);
      if (d != null && d.hdr.count != 2) tb_error("count after the restart differs from 2");
      env.wait_cycles(int'(restart + 86000 - env.sys.cycle));
      check_pool(0);
      if (notice_index(0, 4, 7) < 0) tb_error("restarted frame never timed out");
      env.final_check();
    endtask

    // configuration written while buffers age
    task harq_config_aging();
      payload_t p = random_payload();
      enm_decision d;
      enm_burst b;
      use_race_model();

      // MAX_TX lowered below the count of an active and a counting frame
      env.configure(MaxTxReset, LifetimeReset, TickDivReset, ShareReset);
      step(junk, 0, 1, 1, 0, p, DecNack, 1);
      step(junk, 0, 1, 1, 1, p, DecNack, 2);
      step(junk, 0, 2, 1, 0, p, DecNack, 1);
      step(erased, 0, 3, 1, 0, p, DecNack, 0);
      step(erased, 0, 3, 1, 0, p, DecNack, 0);
      env.configure(2, LifetimeReset, TickDivReset, ShareReset);
      step(junk, 0, 1, 1, 2, p, DecFail);
      step(erased, 0, 2, 1, 1, p, DecFail);
      b = burst(clean, 0, 3, 1, 0, p);
      send_wait(b, d, DecAck);
      if (d != null && d.hdr.count != 3) tb_error("count lost by a lowered MAX_TX");
      check_pool(0);

      // LIFETIME lowered below the age of a buffer that a decode holds
      lifetime_during_decode(junk, 7, 0, DecFail);
      lifetime_during_decode(clean, 7, 1, DecAck);

      // SHARE changed while a link holds buffers
      env.configure(MaxTxReset, LifetimeReset, TickDivReset, 4);
      for (int i = 0; i < 4; i++) step(junk, 5, i, 1, 0, p, DecNack, 1);
      step(junk, 5, 4, 1, 0, p, DecBusy, 0);
      env.configure(MaxTxReset, LifetimeReset, TickDivReset, 3);
      step(junk, 5, 4, 1, 0, p, DecNack, 1);
      env.configure(MaxTxReset, LifetimeReset, TickDivReset, 32);
      step(junk, 5, 5, 1, 0, p, DecNack, 1);
      env.configure(MaxTxReset, LifetimeReset, TickDivReset, 0);
      step(junk, 6, 0, 1, 0, p, DecNack, 1);
      env.configure(MaxTxReset, LifetimeReset, TickDivReset, 4);
      step(junk, 5, 6, 1, 0, p, DecBusy, 0);
      check_pool(7);
      env.final_check();
    endtask

    // MAX_TX written 4,000 cycles after the last beat, past the combine and well before the
    // earliest end of a decode, and left at the new value until the outcome
    task automatic max_tx_during_decode(enm_channel channel, int link, int proc_id, int seq,
                                        int inc, payload_t payload, int at_start, int written_value,
                                        dec_type_e expected, int count, int next_inc = -1);
      enm_burst b = burst(channel, link, proc_id, seq, inc, payload);
      int earlier = env.scoreboard.log.size();
      enm_decision d;
      longint written;

      env.configure(at_start, LifetimeReset, TickDivReset, ShareReset);
      env.demod.send(b);
      while (env.scoreboard.admitted.size() == 0) @(posedge env.sys.clk);
      env.wait_cycles(4000);
      if (decision_index(earlier, link, proc_id) >= 0) tb_error("decision before the MAX_TX write");
      env.write_reg(RegMaxTx, written_value);
      written = env.sys.cycle;
      env.model.max_tx = written_value;
      env.wait_quiet();

      d = decision_of(earlier, link, proc_id);
      if (d == null) begin
        tb_error($sformatf("MAX_TX %0d to %0d during a decode: no decision", at_start,
                           written_value));
        return;
      end
      if (d.cycle < written + 2000) begin
        tb_error($sformatf("decision %0d cycles after the MAX_TX write, not inside the decode",
                           d.cycle - written));
      end
      if (d.hdr.dtype != expected || d.hdr.count != count ||
          (next_inc >= 0 && d.hdr.next_inc != next_inc)) begin
        tb_error($sformatf("MAX_TX %0d to %0d during a decode: %s, expected %s with count %0d",
                           at_start, written_value, d.describe(), expected.name(), count));
      end
    endtask

    // A failing decode whose count reaches MAX_TX lowered while it runs fails, and one whose
    // count stays below MAX_TX, lowered or raised, gets its NACK. A passing decode delivers.
    task harq_max_tx_decode();
      payload_t p = random_payload();
      env.sink.ready_percent = 100;

      // lowered to the count: third transmission, then the first
      step(junk, 4, 3, 2, 0, p, DecNack, 1);
      step(junk, 4, 3, 2, 1, p, DecNack, 2);
      max_tx_during_decode(junk, 4, 3, 2, 2, p, MaxTxReset, 3, DecFail, 3);
      check_pool(0);
      max_tx_during_decode(junk, 4, 4, 6, 0, p, MaxTxReset, 1, DecFail, 1);
      check_pool(0);

      // lowered below the count
      env.configure(MaxTxReset, LifetimeReset, TickDivReset, ShareReset);
      step(junk, 4, 5, 1, 0, p, DecNack, 1);
      step(junk, 4, 5, 1, 1, p, DecNack, 2);
      max_tx_during_decode(junk, 4, 5, 1, 2, p, MaxTxReset, 2, DecFail, 3);
      check_pool(0);

      // the failed frame's process is idle without a record
      env.configure(MaxTxReset, LifetimeReset, TickDivReset, ShareReset);
      step(junk, 4, 3, 2, 0, p, DecNack, 1);

      // lowered and raised, still above the count, then lowered to it
      step(junk, 4, 6, 3, 0, p, DecNack, 1);
      max_tx_during_decode(junk, 4, 6, 3, 1, p, MaxTxReset, 3, DecNack, 2, 2);
      max_tx_during_decode(junk, 4, 6, 3, 2, p, 3, 9, DecNack, 3, 3);
      max_tx_during_decode(junk, 4, 6, 3, 3, p, 9, 4, DecFail, 4);
      check_pool(1);

      // a passing decode delivers whatever MAX_TX says
      max_tx_during_decode(clean, 4, 7, 5, 0, p, MaxTxReset, 1, DecAck, 1);
      check_pool(1);

      env.configure(MaxTxReset, LifetimeReset, TickDivReset, ShareReset);
      env.final_check();
    endtask

    // The lower LIFETIME is written about 2,000 cycles into the decode and kept until its
    // outcome, so the timeout waits for the outcome, which reports the lifetime as passed.
    task automatic lifetime_during_decode(enm_channel channel, int link, int proc_id,
                                          dec_type_e expected);
      enm_burst b = burst(channel, link, proc_id, 1, 0, random_payload());
      int earlier = env.scoreboard.log.size();
      int buffer = lowest_free();
      enm_decision d;
      longint first;
      env.configure(MaxTxReset, 65535, 1, 0);
      env.demod.send(b);
      while (env.scoreboard.admitted.size() == 0) @(posedge env.sys.clk);
      env.wait_cycles(2000);
      first = env.sys.cycle;
      write_lifetime(100);
      race.move_deadline(buffer, b.admit_cycle, first, first + 300);
      env.wait_quiet();
      write_lifetime(65535);
      d = decision_of(earlier, link, proc_id);
      if (d == null || d.hdr.dtype != expected || !d.hdr.expired) begin
        tb_error($sformatf("lifetime lowered during a decode: %s, expected %s with expired",
                           d == null ? "no decision" : d.describe(), expected.name()));
      end
      env.wait_cycles(1000);
      if (notice_index(earlier, link, proc_id) >= 0) tb_error("TIMEOUT for a decoded frame");
      check_pool_model();
    endtask

    // the model takes the lowest free buffer when it resolves the next new frame
    function int lowest_free();
      for (int i = 0; i < NumBufs; i++) if (env.model.owner[i] < 0) return i;
      return -1;
    endfunction

    // A flush meets bursts of its link. The flush waits at process 0, whose decode runs, and
    // the burst queued behind that decode is resolved while the flush visits the rest. The
    // burst finds its counting process with count 1 before the visit and idle after it.
    task harq_flush_race();
      bit [31:0] data;
      int racing[8] = '{1, 2, 3, 5, 8, 13, 21, 30};
      use_race_model();
      env.configure(10, LifetimeReset, TickDivReset, 8);
      env.sink.ready_percent  = 100;
      env.demod.burst_gap_max = 0;
      env.demod.gap_percent   = 0;

      foreach (racing[r]) begin
        payload_t p = random_payload();
        int earlier;
        int locked_at;
        longint write_cycle;
        longint last_busy;
        int before_visit = race.visits_later;
        int after_visit = race.visits_first;
        step(erased, 6, racing[r], 1, 0, p, DecNack, 0);
        step(erased, 6, 31, 1, 0, p, DecNack, 0);
        earlier = env.scoreboard.log.size();
        env.demod.send(burst(junk, 6, 0, 3, 0, p));
        env.demod.send(burst(erased, 6, racing[r], 1, 0, p));
        env.demod.send(burst(erased, 6, 31, 1, 0, p));
        while (env.scoreboard.admitted.size() == 0) @(posedge env.sys.clk);
        env.wait_cycles(3000);
        write_cycle = env.sys.cycle;
        env.write_reg(RegFlush, 32'h106);
        race.flush_begin(6, write_cycle);
        do begin
          env.wait_cycles(5);
          env.read_reg(RegFlush, data);
          if (data[8]) last_busy = env.sys.cycle;
        end while (data[8]);
        race.flush_seen_done(6, env.sys.cycle);
        env.wait_quiet();
        race.flush_finish(6);
        locked_at = decision_index(earlier, 6, 0);
        if (locked_at < 0 || env.scoreboard.log[locked_at].hdr.dtype != DecNack) begin
          tb_error("decision of the process locked during the flush missing");
        end else if (last_busy + 200 < env.scoreboard.log[locked_at].cycle) begin
          tb_error("flush ended before the outcome of the decode it met");
        end
        check_pool(0);
        $display("flush with the burst on process %0d: %0d bursts before their visit, %0d after",
                 racing[r], race.visits_later - before_visit, race.visits_first - after_visit);
      end
      $display("bursts resolved during flushes: %0d before the visit, %0d after",
               race.visits_later, race.visits_first);
      if (race.visits_later == 0 || race.visits_first == 0) begin
        tb_error("the racing bursts did not fall on both sides of the visits");
      end
      env.final_check();
    endtask

    // m_pay held past the lifetime with an ACK waiting and a DUP behind it, while three
    // buffers time out and their notices queue
    task harq_mpay_stall();
      payload_t p = random_payload();
      longint start;
      int timeouts;
      env.configure(MaxTxReset, 1000, 100, ShareReset);
      env.sink.ready_percent = 100;
      step(clean, 3, 3, 3, 0, p, DecAck);
      for (int i = 0; i < 3; i++) step(junk, i, 20 + i, 0, 0, random_payload(), DecNack, 1);
      start = env.scoreboard.log[env.scoreboard.log.size()-1].cycle;

      env.sink.stall = 1;
      env.demod.send(burst(clean, 5, 5, 1, 0, random_payload()));
      env.demod.send(burst(clean, 3, 3, 3, 1, p));
      env.wait_cycles(int'(start + 110000 - env.sys.cycle));
      if (env.sink.packets != 4) tb_error("m_pay moved while stalled");
      check_pool(0);
      env.sink.stall = 0;
      env.final_check();
      timeouts = env.scoreboard.type_seen[DecTimeout];
      if (timeouts != 3) tb_error($sformatf("%0d TIMEOUT notices, expected 3", timeouts));
      if (env.scoreboard.type_seen[DecAck] != 2 || env.scoreboard.type_seen[DecDup] != 1) begin
        tb_error("decisions held on m_pay lost or repeated");
      end
    endtask

    // Back-to-back operations on one process: the next burst of the process streams in
    // while the decode runs and its last beat is taken right after the release.
    task race_release_grant();
      payload_t p[8];
      enm_burst bursts[$];
      int earlier;
      int back_to_back = 0;
      foreach (p[i]) p[i] = random_payload();
      env.configure(3, LifetimeReset, TickDivReset, ShareReset);
      env.sink.ready_percent  = 100;
      env.demod.burst_gap_max = 0;
      env.demod.gap_percent   = 0;

      // NACK, then a combine into the same buffer
      bursts.push_back(burst(junk, 0, 0, 1, 0, p[0]));
      bursts.push_back(burst(clean, 0, 0, 1, 1, p[0]));

      // FAIL at the maximum count, then inc 0 of the same frame as a new one
      bursts.push_back(burst(junk, 0, 1, 2, 0, p[1]));
      bursts.push_back(burst(junk, 0, 1, 2, 1, p[1]));
      bursts.push_back(burst(junk, 0, 1, 2, 2, p[1]));
      bursts.push_back(burst(clean, 0, 1, 2, 0, p[1]));

      // ACK, then duplicates
      bursts.push_back(burst(clean, 0, 2, 3, 0, p[2]));
      bursts.push_back(burst(clean, 0, 2, 3, 0, p[2]));
      bursts.push_back(burst(clean, 0, 2, 3, 3, p[2]));

      // NACK, then a restart with a new frame
      bursts.push_back(burst(junk, 0, 3, 4, 0, p[3]));
      bursts.push_back(burst(clean, 0, 3, 5, 0, p[4]));

      // NACK, then an erased increment and a restart that is erased
      bursts.push_back(burst(junk, 0, 4, 6, 0, p[5]));
      bursts.push_back(burst(erased, 0, 4, 6, 1, p[5]));
      bursts.push_back(burst(erased, 0, 4, 7, 0, p[5]));

      // a failed frame's release and a new frame of the same link
      bursts.push_back(burst(junk, 1, 1, 1, 0, p[6]));
      bursts.push_back(burst(junk, 1, 1, 1, 1, p[6]));
      bursts.push_back(burst(junk, 1, 1, 1, 2, p[6]));
      bursts.push_back(burst(junk, 1, 2, 1, 0, p[7]));

      earlier = env.scoreboard.log.size();
      foreach (bursts[i]) env.demod.send(bursts[i]);
      env.wait_quiet();
      if (env.scoreboard.log.size() - earlier != bursts.size()) begin
        tb_error("decisions missing");
        return;
      end

      // a burst after a decoded one is admitted within 100 cycles of that decision
      for (int i = 1; i < bursts.size(); i++) begin
        enm_decision previous = env.scoreboard.log[earlier+i-1];
        longint gap = bursts[i].admit_cycle - previous.cycle;
        if (previous.cycle - bursts[i-1].admit_cycle < 1000) continue;
        back_to_back++;
        if (gap > 100 || gap < -100) begin
          tb_error($sformatf("%s admitted %0d cycles from the decision before it",
                             bursts[i].describe(), gap));
        end
      end
      $display("%0d bursts admitted right after a decode", back_to_back);
      check_pool_model();
      env.final_check();
    endtask

    // Lifetime in cycles (TICK_DIV 1) swept across the end of a failing decode. Below the
    // boundary the decode reports FAIL with expired, above it NACK and then TIMEOUT.
    task race_release_timeout();
      enm_burst model_burst;
      enm_decision d;
      longint decode_cycles;
      int low;
      int high;
      int trials = 0;
      bit expired;
      bit again;
      use_race_model();
      env.sink.ready_percent = 100;
      env.demod.gap_percent  = 0;

      // decode length of one fixed junk burst, failed at once with MAX_TX 1
      env.configure(1, 65535, 1, ShareReset);
      model_burst = burst(junk, 1, 0, 0, 0, random_payload());
      send_wait(model_burst, d, DecFail);
      if (d == null) return;
      decode_cycles = d.cycle - model_burst.admit_cycle;
      $display("failing decode: %0d cycles from the last beat to the decision", decode_cycles);
      env.configure(MaxTxReset, 65535, 1, ShareReset);

      low  = int'(decode_cycles) - 400;
      high = int'(decode_cycles) + 400;
      release_timeout_trial(model_burst, low, ++trials, expired);
      if (!expired) tb_error("lifetime well inside the decode did not fail the frame");
      release_timeout_trial(model_burst, high, ++trials, expired);
      if (expired) tb_error("lifetime well after the decode did not give NACK");
      while (high - low > 1 && trials < 16) begin
        int middle = (low + high) / 2;
        release_timeout_trial(model_burst, middle, ++trials, expired);
        if (expired) low = middle;
        else high = middle;
      end
      $display("boundary between lifetimes %0d and %0d cycles after %0d trials", low, high, trials);
      if (high - low > 1) tb_error("sweep did not converge");
      release_timeout_trial(model_burst, low, ++trials, expired);
      release_timeout_trial(model_burst, high, ++trials, again);
      if (!expired || again) tb_error("outcome at the boundary not repeatable");
      if (high > decode_cycles + 64 || high < decode_cycles - 64) begin
        tb_error("boundary far from the decision");
      end
      env.configure(MaxTxReset, LifetimeReset, TickDivReset, ShareReset);
      env.final_check();
    endtask

    task automatic release_timeout_trial(enm_burst model_burst, int lifetime, int trial,
                                         output bit expired);
      enm_burst b = copy_burst(model_burst, trial);
      enm_decision d;
      int earlier = env.scoreboard.log.size();
      int decision_at;
      int notice_at;
      write_lifetime(lifetime);
      env.model.lifetime = lifetime;
      env.demod.send(b);
      env.wait_quiet();
      decision_at = decision_index(earlier, b.link, b.proc_id);
      expired = 0;
      if (decision_at < 0) begin
        tb_error("trial burst without a decision");
        return;
      end
      d = env.scoreboard.log[decision_at];
      wait_notice(earlier, b.link, b.proc_id, 3000);
      env.wait_cycles(300);
      notice_at = notice_index(earlier, b.link, b.proc_id);
      if (d.hdr.dtype == DecFail && d.hdr.expired) begin
        expired = 1;
        if (notice_at >= 0) tb_error("TIMEOUT after a FAIL with expired");
      end else if (d.hdr.dtype == DecNack && !d.hdr.expired) begin
        if (notice_at < 0) tb_error("NACK at the lifetime without a TIMEOUT");
        else if (notice_at < decision_at) tb_error("TIMEOUT before the decision of its decode");
      end else begin
        tb_error($sformatf("lifetime at the decode's end: %s", d.describe()));
      end
      $display("lifetime %0d: %s", lifetime, d.describe());
      check_pool(0);
    endtask

    // A burst of an active frame swept across the cycle in which its buffer reaches the
    // lifetime of 34,000 cycles. Before it, the burst locks the buffer and its decode
    // reports expired with no TIMEOUT. After it, the notice comes and the burst is late.
    task race_burst_timeout();
      int lateness[2];
      int low = -400;
      int high = 400;
      int trials = 0;
      bit first;
      use_race_model();
      env.sink.ready_percent = 100;
      env.demod.gap_percent  = 0;
      env.configure(MaxTxReset, BurstLifetime, 1, ShareReset);

      // cycles from handing a burst of increment 0 or 1 to the driver to its last beat
      for (int k = 0; k < 2; k++) begin
        enm_burst probe = burst(k == 0 ? erased : junk, 2, 31, 7, k, random_payload());
        longint sent = env.sys.cycle;
        enm_decision d;
        send_wait(probe, d, DecNack, 0);
        lateness[k] = int'(probe.admit_cycle - sent);
      end

      burst_timeout_trial(low, lateness, ++trials, junk, first);
      if (!first) tb_error("burst well before the lifetime lost to the timeout");
      burst_timeout_trial(high, lateness, ++trials, junk, first);
      if (first) tb_error("burst well after the lifetime resolved before the timeout");
      while (high - low > 1 && trials < 14) begin
        int middle = (low + high) / 2;
        burst_timeout_trial(middle, lateness, ++trials, junk, first);
        if (first) low = middle;
        else high = middle;
      end
      $display("burst and timeout meet between offsets %0d and %0d", low, high);
      if (high - low > 1) tb_error("sweep did not converge");

      // a passing decode during which the lifetime passes still delivers
      burst_timeout_trial(-400, lateness, ++trials, clean, first);
      if (!first) tb_error("clean repeat well before the lifetime lost to the timeout");
      env.configure(MaxTxReset, LifetimeReset, TickDivReset, ShareReset);
      env.final_check();
    endtask

    task automatic burst_timeout_trial(int offset, int lateness[2], int proc_id,
                                       enm_channel second, output bit burst_first);
      payload_t p = random_payload();
      int inc = second == clean ? 0 : 1;
      enm_burst opening = burst(junk, 2, proc_id, 1, 0, p);
      enm_burst b = burst(second, 2, proc_id, 1, inc, p);
      enm_decision d;
      int earlier = env.scoreboard.log.size();
      int middle;
      int notice_at;
      send_wait(opening, d, DecNack, 1);
      middle = env.scoreboard.log.size();
      if (opening.admit_cycle + BurstLifetime + offset - lateness[inc] < env.sys.cycle) begin
        tb_error("opening decode too long for the lifetime");
      end
      env.wait_cycles(int'(opening.admit_cycle + BurstLifetime + offset - lateness[inc] -
                           env.sys.cycle));
      env.demod.send(b);
      env.wait_quiet();
      wait_notice(earlier, 2, proc_id, 2000);
      env.wait_cycles(500);
      d = decision_of(middle, 2, proc_id);
      notice_at = notice_index(earlier, 2, proc_id);
      burst_first = d != null && !d.hdr.late;
      if (d == null) tb_error("no decision for the burst at the lifetime");
      else if (burst_first) begin
        if (!d.hdr.expired || d.hdr.dtype != (second == clean ? DecAck : DecFail)) begin
          tb_error($sformatf("burst before its timeout: %s", d.describe()));
        end
        if (notice_at >= 0) tb_error("TIMEOUT for a buffer locked by a decode");
      end else begin
        if (d.hdr.dtype != DecNack || d.hdr.next_inc != 0) begin
          tb_error($sformatf("burst after its timeout: %s", d.describe()));
        end
        if (notice_at < 0) tb_error("late burst without a TIMEOUT of its frame");
      end
      $display("offset %0d (last beat %0d cycles after the opening burst): %s", offset,
               b.admit_cycle - opening.admit_cycle, d == null ? "none" : d.describe());
      check_pool(0);
    endtask

    // A timeout forced by a lowered LIFETIME frees a buffer of link 1, swept across a new
    // frame of link 0 at its share. Links 2 to 7 are owed 18 of the 18 free buffers, so the
    // burst is granted only after the free.
    task race_free_grant();
      int lateness;
      int low = -100;
      int high = 400;
      int trials = 0;
      int next_y = 0;
      int next_x = 0;
      bit granted;
      bit [31:0] data;
      enm_decision d;
      use_race_model();
      env.sink.ready_percent = 100;
      env.demod.gap_percent  = 0;
      env.configure(15, 65535, 64, 3);

      // link 1 first, so that its buffers are the oldest
      for (int i = 0; i < 11; i++) begin
        send_wait(burst(junk, 1, next_y++, 1, 0, random_payload()), d, DecNack, 1);
      end
      for (int i = 0; i < 3; i++) begin
        enm_burst b = burst(heavy, 0, next_x++, 1, 0, random_payload());
        longint sent = env.sys.cycle;
        send_wait(b, d, DecNack, 1);
        lateness = int'(b.admit_cycle - sent);
      end
      check_pool(14);
      send_wait(burst(junk, 1, next_y++, 1, 0, random_payload()), d, DecBusy, 0);
      send_wait(burst(heavy, 0, next_x++, 1, 0, random_payload()), d, DecBusy, 0);

      free_grant_trial(low, lateness, next_x++, next_y, granted);
      if (granted) tb_error("burst well before the free granted");
      free_grant_trial(high, lateness, next_x++, next_y, granted);
      if (!granted) tb_error("burst well after the free refused");
      while (high - low > 1 && trials < 9) begin
        int middle = (low + high) / 2;
        trials++;
        free_grant_trial(middle, lateness, next_x++, next_y, granted);
        if (granted) high = middle;
        else low = middle;
      end
      $display("grant follows the free between offsets %0d and %0d", low, high);
      if (high - low > 1) tb_error("sweep did not converge");

      // every frame of link 1 still decodes from its own buffer
      for (int i = 0; i < NumBufs; i++) begin
        int holder = env.model.owner[i];
        if (holder / ProcsPerLink == 1) begin
          step(clean, 1, holder % ProcsPerLink, 1, 0, env.model.sent_payload[i], DecAck);
        end
      end
      env.write_reg(RegFlush, 32'h100);
      do env.read_reg(RegFlush, data); while (data[8]);
      env.model.flush(0);
      check_pool(0);
      env.configure(MaxTxReset, LifetimeReset, TickDivReset, ShareReset);
      env.final_check();
    endtask

    task automatic free_grant_trial(int offset, int lateness, int x_proc, ref int next_y,
                                    output bit granted);
      enm_burst b = burst(heavy, 0, x_proc, 1, 0, random_payload());
      enm_decision d;
      int earlier = env.scoreboard.log.size();
      int oldest = -1;
      int second = -1;
      int freed_proc;
      longint now = env.sys.cycle;
      longint first;
      longint age;
      longint younger;

      foreach (env.model.owner[i]) begin
        if (env.model.owner[i] < 0) continue;
        if (oldest < 0 || env.model.alloc_cycle[i] < env.model.alloc_cycle[oldest]) oldest = i;
      end
      foreach (env.model.owner[i]) begin
        if (env.model.owner[i] < 0 || i == oldest) continue;
        if (second < 0 || env.model.alloc_cycle[i] < env.model.alloc_cycle[second]) second = i;
      end
      if (env.model.owner[oldest] / ProcsPerLink != 1) tb_error("oldest buffer not of link 1");
      freed_proc = env.model.owner[oldest] % ProcsPerLink;
      age = now - env.model.alloc_cycle[oldest];
      younger = now - env.model.alloc_cycle[second];

      // the burst's last beat lands offset cycles after the write, and the lower lifetime
      // stays long enough for the timeout to be taken
      fork
        begin
          env.wait_cycles(200 + offset);
          env.demod.send(b);
        end
        begin
          env.wait_cycles(lateness + 200);
          first = env.sys.cycle;
          write_lifetime(int'((age + younger) / 2 / 64));
          race.move_deadline(oldest, env.model.alloc_cycle[oldest], first, first + 300);
          env.wait_cycles(400);
          write_lifetime(65535);
        end
      join
      env.wait_quiet();
      d = decision_of(earlier, 0, x_proc);
      granted = d != null && d.hdr.dtype == DecNack;
      if (d == null || !(d.hdr.dtype == DecNack || d.hdr.dtype == DecBusy)) begin
        tb_error("burst at the free neither granted nor refused");
      end
      if (notice_index(earlier, 1, freed_proc) < 0) tb_error("forced timeout not seen");
      $display("offset %0d (last beat %0d cycles after the write): %s", offset,
               b.admit_cycle - first, d == null ? "none" : d.hdr.dtype.name());

      // a refusal leaves one buffer more free than the others are owed, so link 1 takes it
      if (!granted) begin
        enm_decision refill;
        send_wait(burst(junk, 1, next_y++, 1, 0, random_payload()), refill, DecNack, 1);
      end
      check_pool(14);
    endtask

    // Random nodes with a lifetime of 4 seconds and answers delayed by 1 to 3 seconds, so
    // frames time out, late bursts follow and the nodes start new frames on those processes.
    task harq_random_timeouts();
      int nodes = 2;
      int frames = 10;
      int gap_max = 3000;
      int lifetime = 4000;
      int esn0_low = 10;
      int esn0_high = 30;
      int timeouts = 0;
      int most = 0;
      $value$plusargs("NODES=%d", nodes);
      $value$plusargs("ESN0_LOW=%d", esn0_low);
      $value$plusargs("ESN0_HIGH=%d", esn0_high);
      $value$plusargs("FRAMES=%d", frames);
      $value$plusargs("GAP=%d", gap_max);
      $value$plusargs("LIFETIME=%d", lifetime);
      use_race_model();
      env.configure(MaxTxReset, lifetime, 32, ShareReset);
      env.sink.ready_percent = 80;
      env.demod.gap_percent  = 20;
      for (int l = 0; l < nodes; l++) begin
        enm_channel c = new();
        enm_node n;
        c.noisy = 1;
        c.esn0_db = real'(urange(esn0_low, esn0_high)) / 10.0;
        c.qpsk = chance(50);
        c.erased_burst_percent = 5;
        n = env.add_node(l, c, frames);
        n.start_gap_min = 500;
        n.start_gap_max = gap_max;
        n.delay_min = 32000;
        n.delay_max = 96000;
        n.busy_backoff = 32000;
        n.run();
      end
      env.wait_nodes(8000000);
      env.final_check();
      for (int l = 0; l < nodes; l++) begin
        timeouts += env.nodes[l].timed_out;
        if (env.nodes[l].max_in_flight > most) most = env.nodes[l].max_in_flight;
      end
      $display("timeouts %0d, races settled %0d, timeouts placed before a burst %0d", timeouts,
               race.races_settled, race.timeouts_first);
      if (timeouts == 0) tb_error("no frame timed out");
      if (most <= 8) tb_error("never more than eight frames in flight on a link");
    endtask

  endclass

endpackage
