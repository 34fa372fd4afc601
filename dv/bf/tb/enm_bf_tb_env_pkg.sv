/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off DECLFILENAME */
// class members read through handles are reported unused by the linter
/* verilator lint_off UNUSEDSIGNAL */
package enm_bf_tb_env_pkg;
  import enm_bf_tb_pkg::*;
  import enm_bf_tb_check_pkg::*;

  class enm_bf_env;
    sys_vif_t sys;
    enm_bf_reset_driver reset;
    enm_bf_converter converter;
    enm_bf_apb_host host;
    enm_bf_sink sink;
    enm_bf_scoreboard scoreboard;
    enm_bf_irq_checker irq;
    enm_bf_watchdog watchdog;
    enm_bf_targets targets;
    string folder = ".";
    longint end_cycle = -1;

    function new(sys_vif_t sys_port, apb_vif_t apb_port, arr_vif_t arr_port,
                 beam_vif_t beam_port);
      sys = sys_port;
      reset = new(sys);
      converter = new(arr_port, sys, reset);
      host = new(apb_port, sys);
      sink = new(beam_port, sys);
      scoreboard = new(beam_port, sys, reset);
      irq = new(sys);
      watchdog = new(sys);
      targets = new();
    endfunction

    // the files that the generator wrote into the test's folder
    function automatic bit load();
      int errors_before = error_count;
      load_settings();
      load_spans("resets.txt", reset.spans);
      load_spans("stalls.txt", sink.stalls);
      load_input();
      load_apb();
      load_output();
      load_irq();
      if (end_cycle <= 0) tb_error("the stimulus gives no end cycle");
      return error_count == errors_before;
    endfunction

    function automatic void load_settings();
      enm_bf_reader file = new(folder, "stim.txt");
      string line;
      string word;
      string name;
      longint a;
      longint b;
      longint c;
      while (file.next(line)) begin
        bit ok = $sscanf(line, "%s", word) == 1;
        case (word)
          "end": ok = $sscanf(line, "%s %d", word, end_cycle) == 2;
          "watchdog": ok = $sscanf(line, "%s %d", word, watchdog.limit) == 2;
          "note": tb_note(line.substr(5, line.len() - 2));
          "target": begin
            ok = $sscanf(line, "%s %s", word, name) == 2;
            if (ok && name == "latency")
              ok = $sscanf(line, "%s %s %d", word, name, targets.latency_limit) == 3;
            else if (ok && name == "commit") begin
              ok = $sscanf(line, "%s %s %d %d", word, name, a, b) == 4;
              targets.commit_limit  = a;
              targets.commit_access = int'(b);
            end else if (ok && name == "rate") begin
              ok = $sscanf(line, "%s %s %d %d %d %d", word, name, a, b, c, targets.frames) == 6;
              targets.rate_period = a;
              targets.drops_read = int'(b);
              targets.overruns_read = int'(c);
            end else ok = 0;
          end
          default: ok = 0;
        endcase
        if (!ok) file.unparsed(line);
      end
      file.close();
    endfunction

    function automatic void load_spans(string name, ref span_t spans[$]);
      enm_bf_reader file = new(folder, name);
      string line;
      while (file.next(line)) begin
        span_t span;
        if ($sscanf(line, "%d %d", span.first, span.last) == 2) spans.push_back(span);
        else file.unparsed(line);
      end
      file.close();
    endfunction

    function automatic void load_input();
      enm_bf_reader file = new(folder, "beats.txt");
      string line;
      while (file.next(line)) begin
        in_beat_t beat;
        int last;
        if ($sscanf(line, "%d %h %d", beat.cycle, beat.data, last) == 3) begin
          beat.last = last[0];
          converter.beats.push_back(beat);
        end else file.unparsed(line);
      end
      file.close();
    endfunction

    function automatic void load_apb();
      enm_bf_reader file = new(folder, "apb.txt");
      string line;
      while (file.next(line)) begin
        access_t access;
        int write;
        int slverr;
        bit [31:0] addr;
        bit [31:0] strb;
        if ($sscanf(
                line,
                "%d %d %h %h %h %d %h %d",
                access.request,
                write,
                addr,
                access.wdata,
                strb,
                access.complete,
                access.prdata,
                slverr
            ) == 8) begin
          access.write = write[0];
          access.addr = addr[11:0];
          access.strb = strb[3:0];
          access.pslverr = slverr[0];
          host.accesses.push_back(access);
        end else file.unparsed(line);
      end
      file.close();
    endfunction

    function automatic void load_output();
      enm_bf_reader file = new(folder, "expect_beats.txt");
      string line;
      while (file.next(line)) begin
        out_beat_t beat;
        int dest;
        int user;
        int last;
        if ($sscanf(
                line, "%d %h %d %d %d %d", beat.cycle, beat.data, dest, user, last, beat.origin
            ) == 6) begin
          beat.dest = dest[2:0];
          beat.user = user[0];
          beat.last = last[0];
          scoreboard.expected.push_back(beat);
        end else file.unparsed(line);
      end
      file.close();
    endfunction

    function automatic void load_irq();
      enm_bf_reader file = new(folder, "expect_irq.txt");
      string line;
      while (file.next(line)) begin
        level_t level;
        int value;
        if ($sscanf(line, "%d %d", level.cycle, value) == 2) begin
          level.value = value[0];
          irq.expected.push_back(level);
        end else file.unparsed(line);
      end
      file.close();
      if (irq.expected.size() == 0 || irq.expected[0].cycle != 0)
        tb_error("the irq list does not start in cycle 0");
    endfunction

    task run();
      fork
        reset.run();
        converter.run();
        host.run();
        sink.run();
        scoreboard.run();
        irq.run();
      join_none
      while (sys.cycle < end_cycle) @(posedge sys.clk);
    endtask

    function automatic void final_check();
      scoreboard.final_check();
      irq.final_check();
      if (host.index < host.accesses.size())
        tb_error($sformatf(
                 "%0d APB accesses not completed by the end, cycle %0d",
                 host.accesses.size() - host.index,
                 end_cycle
                 ));
      targets.report(scoreboard, host, irq);
    endfunction

    function automatic void summary();
      tb_note($sformatf(
              {
                "cycles %0d, input beats %0d, resets %0d, APB accesses %0d (%0d with pslverr), ",
                "m_beam beats %0d in %0d groups (%0d marked), m_beam stalled %0d cycles, ",
                "irq changes %0d"
              },
              sys.cycle,
              converter.index,
              reset.resets,
              host.index,
              host.slverr_count,
              scoreboard.index + scoreboard.extra,
              scoreboard.groups,
              scoreboard.marked_groups,
              sink.stalled_cycles,
              irq.changes
              ));
    endfunction
  endclass

endpackage
