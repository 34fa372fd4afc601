/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off DECLFILENAME */
// class members read through handles are reported unused by the linter
/* verilator lint_off UNUSEDSIGNAL */
package enm_fe_tb_env_pkg;
  import enm_fe_tb_pkg::*;
  import enm_fe_tb_check_pkg::*;

  class enm_fe_env;
    sys_vif_t sys;
    apb_vif_t apb;
    adc_vif_t adc;
    bb_vif_t bb;
    enm_fe_apb_host host;
    enm_fe_sink sink;
    enm_fe_monitor monitor;
    enm_fe_scoreboard scoreboard;
    string folder = ".";
    longint watchdog = 50_000_000;
    bit checked;

    // input beats by stimulus index
    longint beat_cycle[$];
    longint last_beat;
    longint late_beats;
    bit other_work;
    longint resets;

    // cycles counted from the end of the last reset, irq marks by name, timed writes in flight
    longint epoch;
    longint marks[string];
    int timed_pending;

    // cycle targets
    longint limit_latency = -1;
    longint limit_gap = -1;
    longint limit_rate = -1;
    longint rate_first_cycle = -1;
    longint rate_spacing_max;
    longint rate_beats;

    function new(sys_vif_t sys_port, apb_vif_t apb_port, adc_vif_t adc_port, bb_vif_t bb_port);
      sys = sys_port;
      apb = apb_port;
      adc = adc_port;
      bb = bb_port;
      host = new(apb, sys);
      sink = new(bb, sys);
      monitor = new(bb, sys, host, sink);
      scoreboard = new();
    endfunction

    task start();
      host.init();
      adc.tvalid <= 0;
      adc.tdata  <= '0;
      sys.rst_n  <= 0;
      fork
        sink.run();
        monitor.run();
        monitor.run_writes();
      join_none
    endtask

    task run();
      int file;
      string line;
      string word;
      int number = 0;
      string path = {folder, "/stimulus.txt"};
      if (!scoreboard.load(folder)) return;
      file = $fopen(path, "r");
      if (file == 0) begin
        tb_error($sformatf("cannot open %s", path));
        return;
      end
      @(posedge sys.clk);
      while ($fgets(
          line, file
      ) > 0) begin
        bit ok;
        number++;
        if ($sscanf(line, "%s", word) != 1) continue;
        if (word != "s") other_work = 1;
        step(word, line, ok);
        if (!ok) begin
          tb_error($sformatf("%s:%0d: unread line: %s", path, number, line));
          break;
        end
      end
      $fclose(file);
      if (!checked) tb_error("the stimulus ended without its final check");
    endtask

    task automatic step(string word, string line, output bit ok);
      longint a;
      longint b;
      string name;
      bit [31:0] addr;
      bit [31:0] data;
      bit [31:0] mask;
      int expect_error;
      ok = 1;
      if (word == "w" || word == "r" || word == "reset" || word == "drain" || word == "check")
        settle();
      case (word)
        "s": begin
          ok = $sscanf(line, "%s %d %d", word, a, b) == 3;
          if (ok) sample (int'(a), b);
        end
        "w": begin
          ok = $sscanf(line, "%s %h %h %h %d", word, addr, data, mask, expect_error) == 5;
          if (ok) host.write(addr[11:0], data, mask[3:0], expect_error);
        end
        "r": begin
          ok = $sscanf(line, "%s %h %h %h %d", word, addr, data, mask, expect_error) == 5;
          if (ok) read_check(addr[11:0], data, mask, expect_error);
        end
        "pause": begin
          ok = $sscanf(line, "%s %d", word, a) == 2;
          if (ok) repeat (a) @(posedge sys.clk);
        end
        "reset": begin
          ok = $sscanf(line, "%s %d %d %h %h %h %d", word, a, b, addr, data, mask, expect_error) ==
              7;
          if (ok) reset(a, int'(b), addr[11:0], data, mask, expect_error);
        end
        "ready": begin
          ok = $sscanf(line, "%s %d", word, a) == 2;
          if (ok) sink.percent = int'(a);
        end
        "stall": begin
          ok = $sscanf(line, "%s %d", word, a) == 2;
          if (ok) sink.stall(a);
        end
        "release": sink.stall_until = -1;
        "align": begin
          ok = $sscanf(line, "%s %d %d", word, a, b) == 3 && a > 0;
          if (ok) align(a, b);
        end
        "on": ok = add_trigger(line);
        "watch": begin
          ok = $sscanf(line, "%s %s", word, name) == 2;
          if (ok) watch(name);
        end
        "mark": begin
          ok = $sscanf(line, "%s %s", word, name) == 2 && beat_cycle.size() > 0;
          if (ok) mark_beat(name);
        end
        "at": timed_write(line, ok);
        "target": ok = set_target(line);
        "drain": begin
          ok = $sscanf(line, "%s %d %d", word, a, b) == 3;
          if (ok) drain(a, b);
        end
        "check": final_check();
        "watchdog": ok = $sscanf(line, "%s %d", word, watchdog) == 2;
        "note": tb_note(line.substr(5, line.len() - 2));
        "#": ;
        default: ok = 0;
      endcase
    endtask

    // one converter beat, gap cycles after the previous one
    task automatic sample (int value, longint gap);
      longint target;
      if (gap < 1) gap = 1;
      target = last_beat + gap;
      if (target <= sys.cycle && !other_work) begin
        late_beats++;
        if (late_beats <= 3)
          tb_error($sformatf("input beat %0d due at cycle %0d is late", beat_cycle.size(), target));
      end
      if (target <= sys.cycle) target = sys.cycle + 1;
      other_work = 0;
      while (sys.cycle < target - 1) @(posedge sys.clk);
      adc.tvalid <= 1;
      adc.tdata  <= value[15:0];
      @(posedge sys.clk);
      if (sys.cycle != target)
        tb_error($sformatf("input beat at cycle %0d, due at %0d", sys.cycle, target));
      if (!adc.tready)
        tb_error($sformatf("input beat %0d refused at cycle %0d", beat_cycle.size(), sys.cycle));
      if (rate_first_cycle >= 0) begin
        if (sys.cycle - last_beat > rate_spacing_max) rate_spacing_max = sys.cycle - last_beat;
        rate_beats++;
      end
      beat_cycle.push_back(sys.cycle);
      adc.tvalid <= 0;
      last_beat = sys.cycle;
    endtask

    // the first cycle from here on, counted from the end of reset, in which irq is high
    task automatic watch(string name);
      longint from = epoch;
      marks.delete(name);
      if (sys.irq !== 1'b0) tb_error($sformatf("irq not low when watch %s starts", name));
      fork
        begin
          forever begin
            @(posedge sys.clk);
            if (epoch != from) break;
            if (sys.irq === 1'b1) begin
              marks[name] = sys.cycle - epoch;
              tb_note($sformatf("irq mark %s in cycle %0d after reset", name, marks[name]));
              break;
            end
          end
        end
      join_none
    endtask

    // the cycle of the last input beat, in the count of watch marks
    function automatic void mark_beat(string name);
      marks[name] = last_beat - epoch;
      tb_note($sformatf("beat mark %s in cycle %0d after reset", name, marks[name]));
    endfunction

    // A write whose access phase is a given number of cycles after a mark, in the same count
    // from the end of reset. A read may follow it back to back, with its access phase two
    // cycles after that of the write.
    function automatic int word_count(string line);
      int count = 0;
      bit in_word = 0;
      for (int i = 0; i < line.len(); i++) begin
        if (line[i] inside {8'h20, 8'h09, 8'h0a, 8'h0d}) begin
          in_word = 0;
        end else if (!in_word) begin
          in_word = 1;
          count++;
        end
      end
      return count;
    endfunction

    task automatic timed_write(string line, output bit ok);
      string word;
      string name;
      string action;
      string then_action;
      longint offset;
      longint target;
      bit [31:0] addr;
      bit [31:0] data;
      bit [31:0] strb;
      int expect_error;
      bit [31:0] read_addr;
      bit [31:0] read_value;
      bit [31:0] read_mask;
      int read_error;
      int fields;
      // The words are counted first, because $sscanf in Verilator returns -1 instead of the
      // fields matched on a line that ends early.
      fields = word_count(line);
      if (fields == 13) begin
        ok = $sscanf(line, "%s %s %d %s %h %h %h %d %s %h %h %h %d", word, name, offset, action,
                     addr, data, strb, expect_error, then_action, read_addr, read_value,
                     read_mask, read_error) == 13 && then_action == "r";
      end else begin
        ok = fields == 8 && $sscanf(line, "%s %s %d %s %h %h %h %d", word, name, offset, action,
                                    addr, data, strb, expect_error) == 8;
      end
      ok = ok && action == "w";
      if (!ok) return;
      if (!marks.exists(name)) begin
        tb_error($sformatf("no mark %s for a timed write", name));
        return;
      end
      target = epoch + marks[name] + offset;
      timed_pending++;
      fork
        begin
          while (sys.cycle < target - 2) @(posedge sys.clk);
          if (sys.cycle != target - 2 || host.busy) begin
            tb_error($sformatf("write to 0x%03h cannot have its access phase in cycle %0d",
                               addr[11:0], target));
          end else begin
            host.write(addr[11:0], data, strb[3:0], expect_error);
            if (sys.cycle != target)
              tb_error($sformatf("write to 0x%03h had its access phase in cycle %0d, not %0d",
                                 addr[11:0], sys.cycle, target));
            if (fields == 13) begin
              read_check(read_addr[11:0], read_value, read_mask, read_error);
              if (sys.cycle != target + 2)
                tb_error($sformatf("read of 0x%03h had its access phase in cycle %0d, not %0d",
                                   read_addr[11:0], sys.cycle, target + 2));
            end
          end
          timed_pending--;
        end
      join_none
    endtask

    // until the next cycle's number, counting the first cycle after reset as 0, is phase modulo
    // frame, so that a beat after other work arrives in that cycle
    task automatic align(longint frame, longint phase);
      while ((sys.cycle - epoch) % frame != phase) @(posedge sys.clk);
    endtask

    task automatic settle();
      while (timed_pending > 0) @(posedge sys.clk);
    endtask

    task automatic read_check(bit [11:0] addr, bit [31:0] value, bit [31:0] mask, int expect_error);
      bit [31:0] data;
      host.read(addr, data, expect_error);
      // STATUS bit 0 from the cycle rule, the other bits from the model
      if (addr == RegStatus && expect_error == 0) begin
        if (data[0] != host.detecting())
          tb_error($sformatf(
                   "STATUS bit 0 is %0b at cycle %0d, expected %0b (ENABLE set at cycle %0d, R %0d)",
                   data[0],
                   sys.cycle,
                   host.detecting(),
                   host.enable_cycle,
                   host.measure_length
                   ));
        mask[0] = 0;
      end
      if ((data & mask) != (value & mask))
        tb_error($sformatf(
                 "read of 0x%03h at cycle %0d gave 0x%08h, expected 0x%08h under 0x%08h",
                 addr,
                 sys.cycle,
                 data,
                 value,
                 mask
                 ));
    endtask

    // Reset for the given cycles, with an input beat and m_bb ready in the first cycle after it.
    // Kinds 1 (read) and 2 (write) put the setup phase of an access in the last reset cycle,
    // kinds 3 and 4 its access phase in the first. Either way the access must complete in the
    // first cycle after reset.
    task automatic reset(longint cycles, int kind, bit [11:0] addr, bit [31:0] value,
                         bit [31:0] mask, int expect_error);
      bit early = kind >= 3;
      bit is_write = kind == 2 || kind == 4;
      if (cycles < 2) cycles = 2;
      host.acquire();
      if (early) begin
        host.setup(is_write, addr, value, 4'hF);
        @(posedge sys.clk);
        apb.penable <= 1;
      end
      sys.rst_n  <= 0;
      adc.tvalid <= 0;
      repeat (cycles - 1) begin
        @(posedge sys.clk);
        if (early && apb.pready) tb_error($sformatf("APB access completed in reset at cycle %0d",
                                                    sys.cycle));
      end
      if (kind == 1 || kind == 2) host.setup(is_write, addr, value, 4'hF);
      sink.force_until = sys.cycle + 2;
      @(posedge sys.clk);
      if (early && apb.pready) tb_error($sformatf("APB access completed in reset at cycle %0d",
                                                  sys.cycle));
      sys.rst_n <= 1;
      resets++;
      last_beat = sys.cycle;
      epoch = sys.cycle;
      host.reset_registers();
      if (kind == 0) begin
        host.busy = 0;
      end else begin
        apb.penable <= 1;
        fork
          begin
            bit [31:0] data;
            bit slverr;
            @(posedge sys.clk);
            if (apb.pready !== 1'b1)
              tb_error("APB access across reset not completed in the first cycle after it");
            // compared in four states, because the host's two-state copies would hide an unknown
            if (apb.pslverr !== 1'b0 || (!is_write && (apb.prdata & mask) !== (value & mask)))
              tb_error($sformatf(
                       "access to 0x%03h across reset answered pslverr %b, read data %h",
                       addr,
                       apb.pslverr,
                       apb.prdata
                       ));
            host.finish(data, slverr);
            host.check_error("access across reset", addr, slverr, expect_error);
          end
        join_none
      end
    endtask

    function automatic bit add_trigger(string line);
      enm_fe_trigger trigger = new();
      string word;
      bit [31:0] addr;
      bit [31:0] data;
      bit [31:0] strb;
      if ($sscanf(line, "%s %d %d %s", word, trigger.burst, trigger.beat, trigger.action) != 4)
        return 0;
      if (trigger.action == "stall") begin
        if ($sscanf(
                line,
                "%s %d %d %s %d",
                word,
                trigger.burst,
                trigger.beat,
                trigger.action,
                trigger.cycles
            ) != 5)
          return 0;
      end else if (trigger.action == "w") begin
        if ($sscanf(
                line,
                "%s %d %d %s %h %h %h %d",
                word,
                trigger.burst,
                trigger.beat,
                trigger.action,
                addr,
                data,
                strb,
                trigger.expect_error
            ) != 8)
          return 0;
        trigger.addr = addr[11:0];
        trigger.data = data;
        trigger.strb = strb[3:0];
      end else begin
        return 0;
      end
      monitor.add_trigger(trigger);
      return 1;
    endfunction

    function automatic bit set_target(string line);
      string  word;
      string  name;
      longint limit;
      if ($sscanf(line, "%s %s %d", word, name, limit) != 3) return 0;
      case (name)
        "latency": limit_latency = limit;
        "gap": limit_gap = limit;
        "rate": begin
          limit_rate = limit;
          rate_first_cycle = sys.cycle;
        end
        default: return 0;
      endcase
      return 1;
    endfunction

    // until m_bb has offered nothing for quiet cycles
    task automatic drain(longint quiet, longint most);
      longint begin_cycle = sys.cycle;
      longint since;
      forever begin
        @(posedge sys.clk);
        since = sys.cycle - (monitor.last_valid > begin_cycle ? monitor.last_valid : begin_cycle);
        if (since >= quiet && monitor.open == null && monitor.writes.size() == 0 && !host.busy)
          break;
        if (sys.cycle - begin_cycle > most) begin
          tb_error($sformatf(
                   "m_bb still busy %0d cycles after the stimulus, at cycle %0d", most, sys.cycle));
          break;
        end
      end
    endtask

    // the counter and cause differences of one outcome, empty when it fits
    function automatic string counter_difference(enm_fe_world world, enm_fe_match result,
                                                 const ref bit [31:0] counters[NumCounters],
                                                 input bit [31:0] irq_status);
      bit [31:0] want_irq = world.irq;
      for (int c = 0; c < NumCounters; c++) begin
        longint want = world.counters[c];
        if (c == CounterCut && world.cut_add) want += result.cuts + result.drops;
        if (want > 65535) want = 65535;
        if (counters[c] != 32'(want))
          return $sformatf("%s reads %0d, expected %0d", CounterNames[c], counters[c], want);
      end
      if (world.cut_add)
        want_irq[CounterCut] = world.counters[CounterCut] + result.cuts + result.drops > 0;
      if ((irq_status & world.irq_mask) != (want_irq & world.irq_mask))
        return $sformatf(
            "IRQ_STATUS reads 0x%02h, expected 0x%02h under 0x%02h",
            irq_status,
            want_irq,
            world.irq_mask
        );
      return "";
    endfunction

    task automatic final_check();
      bit [31:0] counters[NumCounters];
      bit [31:0] irq_status;
      enm_fe_match results[$];
      string differences[$];
      int chosen_world = -1;
      checked = 1;

      foreach (counters[c]) host.read(RegCounterBase + 12'(4 * c), counters[c]);
      host.read(RegIrqStatus, irq_status);

      // the first outcome that fits both the bursts and the counters
      foreach (scoreboard.worlds[w]) begin
        enm_fe_match result = scoreboard.match(scoreboard.worlds[w], monitor.bursts);
        string difference = result.ok ? counter_difference(
            scoreboard.worlds[w], result, counters, irq_status
        ) : result.message;
        results.push_back(result);
        differences.push_back(difference);
        if (difference == "" && chosen_world < 0) chosen_world = w;
      end
      if (chosen_world < 0) begin
        foreach (differences[w])
        tb_error($sformatf(
                 "%s%s",
                 scoreboard.worlds.size() > 1 ? $sformatf(
                     "outcome %0d: ", w
                 ) : "",
                 differences[w]
                 ));
      end
      tb_note($sformatf(
              "bursts seen %0d, %s, beats %0d",
              monitor.bursts.size(),
              chosen_world < 0 ? "no outcome matched" : $sformatf(
                  "matched outcome %0d of %0d with %0d cut and %0d dropped",
                  chosen_world,
                  scoreboard.worlds.size(),
                  results[chosen_world].cuts,
                  results[chosen_world].drops
              ),
              monitor.beats
              ));
      if (monitor.unfired() > 0)
        tb_error($sformatf("%0d output triggers never fired", monitor.unfired()));
      if (late_beats > 0) tb_error($sformatf("%0d input beats were late", late_beats));

      if (chosen_world < 0) chosen_world = 0;
      targets(results[chosen_world], counters[CounterOverrun], scoreboard.worlds[chosen_world]);
    endtask

    function automatic void targets(enm_fe_match chosen, bit [31:0] overruns, enm_fe_world world);
      longint latency_max = -1;
      longint gap_max = -1;
      longint first_gap_max = -1;
      int latency_bursts = 0;
      int gap_bursts = 0;
      int rate_bursts = 0;
      foreach (chosen.matched_to[i]) begin
        enm_fe_seen_burst seen = monitor.bursts[chosen.matched_to[i]];
        enm_fe_expected_burst want = chosen.expected_of[i];
        if ((want.flags & FlagMeasure) == 0) continue;
        if (want.complete_index >= 0 && want.complete_index < beat_cycle.size()) begin
          longint latency = seen.cycle[0] - beat_cycle[want.complete_index];
          if (latency > latency_max) latency_max = latency;
          latency_bursts++;
        end
        if (seen.ending == EndLast && seen.data.size() > HeaderBeats) begin
          longint first_gap = seen.cycle[HeaderBeats] - seen.cycle[HeaderBeats-1];
          if (first_gap > first_gap_max) first_gap_max = first_gap;
          for (int j = HeaderBeats + 1; j < seen.data.size(); j++) begin
            if (seen.cycle[j] - seen.cycle[j-1] > gap_max)
              gap_max = seen.cycle[j] - seen.cycle[j-1];
          end
          gap_bursts++;
        end
        if (rate_first_cycle >= 0 && seen.ending == EndLast && seen.cycle[0] > rate_first_cycle)
          rate_bursts++;
      end
      if (limit_latency >= 0) begin
        if (latency_bursts == 0) tb_error("header latency target: no burst measured");
        else
          tb_note($sformatf(
                  "target header latency: %0d cycles worst over %0d bursts, limit %0d: %s",
                  latency_max,
                  latency_bursts,
                  limit_latency,
                  latency_max <= limit_latency ? "met" : "MISSED"
                  ));
        if (latency_max > limit_latency) tb_error("header latency target missed");
      end
      if (limit_gap >= 0) begin
        if (gap_bursts == 0) tb_error("output gap target: no burst measured");
        else
          tb_note($sformatf(
                  {
                    "target output gap: %0d cycles worst between samples over %0d bursts ",
                    "(%0d from the header to the first sample), limit %0d: %s"
                  },
                  gap_max,
                  gap_bursts,
                  first_gap_max,
                  limit_gap,
                  gap_max <= limit_gap ? "met" : "MISSED"
                  ));
        if (gap_max > limit_gap) tb_error("output gap target missed");
      end
      if (limit_rate >= 0) begin
        bit met = rate_beats > 0 && rate_spacing_max <= limit_rate && overruns == 0 &&
            rate_bursts > 0 && chosen.drops == 0 && chosen.cuts == 0 &&
            chosen.matched_to.size() == world.bursts.size();
        tb_note($sformatf(
                {
                  "target input rate: a beat every %0d cycles or less over %0d beats, ",
                  "%0d bursts output meanwhile, OVERRUN %0d, limit %0d: %s"
                },
                rate_spacing_max,
                rate_beats,
                rate_bursts,
                overruns,
                limit_rate,
                met ? "met" : "MISSED"
                ));
        if (!met) tb_error("input rate target missed");
      end
    endfunction

    function automatic void summary();
      tb_note($sformatf(
              "input beats %0d, resets %0d, APB accesses %0d (%0d answered with pslverr), m_bb stalled %0d cycles",
              beat_cycle.size(),
              resets,
              host.accesses,
              host.errors_answered,
              sink.stalled_cycles
              ));
    endfunction
  endclass

endpackage
