/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off DECLFILENAME */
// class members read through handles are reported unused by the linter
/* verilator lint_off UNUSEDSIGNAL */
package enm_bf_tb_check_pkg;
  import enm_bf_tb_pkg::*;

  // every accepted m_beam beat against the model, in order and in its cycle
  class enm_bf_scoreboard;
    beam_vif_t vif;
    sys_vif_t sys;
    enm_bf_reset_driver reset;
    out_beat_t expected[$];
    longint seen_cycle[$];
    int index;
    int extra;
    int mismatches;
    int groups;
    int marked_groups;

    // latency of beats with a measured frame
    longint latency_worst = -1;
    longint latency_beats;

    // previous cycle, for the hold rule
    bit held_valid;
    bit [15:0] held_data;
    bit [2:0] held_dest;
    bit held_user;
    bit held_last;

    function new(beam_vif_t beam_port, sys_vif_t sys_port, enm_bf_reset_driver reset_driver);
      vif   = beam_port;
      sys   = sys_port;
      reset = reset_driver;
    endfunction

    function automatic void take(longint t);
      out_beat_t want;
      seen_cycle.push_back(t);
      if (vif.tlast === 1'b1) groups++;
      if (vif.tlast === 1'b1 && vif.tuser === 1'b1) marked_groups++;
      if (index >= expected.size()) begin
        extra++;
        tb_error($sformatf(
                 "extra m_beam beat in cycle %0d: data 0x%04h dest %0d user %b last %b",
                 t,
                 vif.tdata,
                 vif.tdest,
                 vif.tuser,
                 vif.tlast
                 ));
        return;
      end
      want = expected[index];
      if (t != want.cycle || vif.tdata !== want.data || vif.tdest !== want.dest ||
          vif.tuser !== want.user || vif.tlast !== want.last) begin
        mismatches++;
        tb_error($sformatf(
                 {
                   "m_beam beat %0d in cycle %0d: data 0x%04h dest %0d user %b last %b, ",
                   "expected cycle %0d data 0x%04h dest %0d user %b last %b"
                 },
                 index,
                 t,
                 vif.tdata,
                 vif.tdest,
                 vif.tuser,
                 vif.tlast,
                 want.cycle,
                 want.data,
                 want.dest,
                 want.user,
                 want.last
                 ));
      end
      if (want.origin >= 0) begin
        latency_beats++;
        if (t - want.origin > latency_worst) latency_worst = t - want.origin;
      end
      index++;
    endfunction

    task run();
      forever begin
        longint t;
        bit in_reset;
        @(posedge sys.clk);
        t = sys.cycle;
        in_reset = reset.in_reset(t);

        if (in_reset && t > -InitialReset && vif.tvalid !== 1'b0)
          tb_error($sformatf("m_beam_tvalid is %b in reset, cycle %0d", vif.tvalid, t));
        if (!in_reset && !reset.in_reset(t - 1) && held_valid &&
            (vif.tvalid !== 1'b1 || vif.tdata !== held_data || vif.tdest !== held_dest ||
             vif.tuser !== held_user || vif.tlast !== held_last))
          tb_error($sformatf("m_beam beat changed or withdrawn before acceptance in cycle %0d", t));
        if (!in_reset && vif.tvalid === 1'b1 &&
            $isunknown({vif.tdata, vif.tdest, vif.tuser, vif.tlast}))
          tb_error($sformatf("m_beam beat with unknown bits in cycle %0d", t));

        if (vif.tvalid === 1'b1 && vif.tready === 1'b1) take(t);

        held_valid = vif.tvalid === 1'b1 && vif.tready !== 1'b1;
        held_data  = vif.tdata;
        held_dest  = vif.tdest;
        held_user  = vif.tuser;
        held_last  = vif.tlast;
      end
    endtask

    function automatic void final_check();
      if (index < expected.size())
        tb_error($sformatf(
                 "%0d expected m_beam beats never came, the first due in cycle %0d",
                 expected.size() - index,
                 expected[index].cycle
                 ));
    endfunction
  endclass

  // irq in every cycle from cycle 0 against the model's list of changes
  class enm_bf_irq_checker;
    sys_vif_t sys;
    level_t expected[$];
    longint rises[$];
    int index;
    bit want;
    bit previous;
    longint wrong_cycles;
    longint changes;

    function new(sys_vif_t sys_port);
      sys = sys_port;
    endfunction

    task run();
      forever begin
        longint t;
        @(posedge sys.clk);
        t = sys.cycle;
        if (t < 0) continue;
        while (index < expected.size() && expected[index].cycle <= t) begin
          want = expected[index].value;
          index++;
        end
        if (t > 0 && sys.irq === 1'b1 && previous !== 1'b1) rises.push_back(t);
        if (t > 0 && sys.irq !== previous) changes++;
        previous = sys.irq;
        if (sys.irq !== want) begin
          wrong_cycles++;
          if (wrong_cycles <= 10)
            tb_error($sformatf("irq is %b in cycle %0d, expected %b", sys.irq, t, want));
        end
      end
    endtask

    function automatic void final_check();
      if (wrong_cycles > 0) tb_error($sformatf("irq wrong in %0d cycles", wrong_cycles));
    endfunction
  endclass

  // fails a test still running at the cycle limit
  class enm_bf_watchdog;
    sys_vif_t sys;
    longint limit = 10_000_000;

    function new(sys_vif_t sys_port);
      sys = sys_port;
    endfunction

    task run();
      while (sys.cycle < limit) @(posedge sys.clk);
      tb_error($sformatf("watchdog: test still running in cycle %0d", limit));
    endtask
  endclass

  // the block's cycle targets, measured on the RTL
  class enm_bf_targets;
    longint latency_limit = -1;
    longint commit_limit = -1;
    int commit_access = -1;
    longint rate_period = -1;
    int drops_read = -1;
    int overruns_read = -1;
    longint frames;

    function automatic void report(enm_bf_scoreboard scoreboard, enm_bf_apb_host host,
                                   enm_bf_irq_checker irq);
      if (latency_limit >= 0) begin
        bit met = scoreboard.latency_beats > 0 && scoreboard.latency_worst <= latency_limit;
        tb_note($sformatf(
                "target latency: worst %0d cycles from a frame's last beat over %0d beats, limit %0d: %s",
                scoreboard.latency_worst,
                scoreboard.latency_beats,
                latency_limit,
                met ? "met" : "MISSED"
                ));
        if (!met) tb_error("latency target missed");
      end

      if (commit_limit >= 0) begin
        longint written = -1;
        longint swap = -1;
        if (commit_access >= 0 && commit_access < host.completed_in.size())
          written = host.completed_in[commit_access];
        foreach (irq.rises[i]) if (swap < 0 && written >= 0 && irq.rises[i] > written)
            swap = irq.rises[i] - 1;
        if (written < 0 || swap < 0) begin
          tb_error("commit target: the COMMIT write or the COMMIT_DONE interrupt was not seen");
        end else begin
          tb_note($sformatf(
                  "target commit: COMMIT written in cycle %0d, swap in cycle %0d, %0d cycles, limit %0d: %s",
                  written,
                  swap,
                  swap - written,
                  commit_limit,
                  swap - written <= commit_limit ? "met" : "MISSED"
                  ));
          if (swap - written > commit_limit) tb_error("commit target missed");
        end
      end

      if (rate_period >= 0) begin
        bit read_back = drops_read >= 0 && drops_read < host.read_data.size() &&
            overruns_read >= 0 && overruns_read < host.read_data.size();
        bit met = read_back && host.read_data[drops_read] == 0 &&
            host.read_data[overruns_read] == 0 && scoreboard.groups == frames &&
            scoreboard.mismatches == 0 && scoreboard.extra == 0;
        tb_note($sformatf(
                {
                  "target rate: a frame every %0d cycles, %0d frames taken, %0d groups out, ",
                  "DROPS %0d, OVERRUNS %0d: %s"
                },
                rate_period,
                frames,
                scoreboard.groups,
                read_back ? int'(host.read_data[drops_read]) : -1,
                read_back ? int'(host.read_data[overruns_read]) : -1,
                met ? "met" : "MISSED"
                ));
        if (!met) tb_error("rate target missed");
      end
    endfunction
  endclass

endpackage
