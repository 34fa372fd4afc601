// testbench code mixes the package's sized constants with int on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package enm_tb_pkg;
  import enm_pkg::*;
  import enm_code_pkg::*;
  import enm_code_model_pkg::*;
  import enm_harq_model_pkg::*;

  typedef virtual enm_axis_if #(
      .DataW(32),
      .UserW(2)
  ) llr_vif_t;
  typedef virtual enm_axis_if #(
      .DataW(32),
      .UserW(1)
  ) axis_vif_t;
  typedef virtual enm_tb_sys_if sys_vif_t;
  typedef virtual enm_tb_apb_if apb_vif_t;

  int error_count;
  int error_limit = 30;
  int next_burst_id;

  // VERSION of this release, from the register map
  localparam logic [31:0] SpecVersion = 32'h0001_0001;

  function automatic void tb_error(string message);
    error_count++;
    if (error_count <= error_limit) $display("ERROR: %s", message);
  endfunction

  function automatic int urange(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  function automatic payload_t random_payload();
    payload_t payload;
    for (int w = 0; w < PayloadWords; w++) payload[32*w+:32] = $urandom;
    return payload;
  endfunction

  function automatic real gaussian();
    real u1 = (real'($urandom) + 1.0) / 4294967297.0;
    real u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  function automatic int clip8(real value);
    int v = $rtoi(value >= 0.0 ? value + 0.5 : value - 0.5);
    if (v > 127) return 127;
    if (v < -128) return -128;
    return v;
  endfunction

  // demodulator channel: noise, fades, impulse bursts
  class enm_channel;
    bit qpsk;
    bit noisy;
    real esn0_db = 6.0;
    real llr_gain = 12.0;
    int clean_llr = 96;
    int scale = 128;
    int fade_percent;
    real fade_amplitude = 0.4;
    int erase_percent;
    int impulse_runs = 2;
    int wrong_sign;
    bit junk;
    int junk_magnitude = 6;
    bit erase_all;
    int erased_burst_percent;

    function enm_channel copy();
      enm_channel c = new();
      c.qpsk = qpsk;
      c.noisy = noisy;
      c.esn0_db = esn0_db;
      c.llr_gain = llr_gain;
      c.clean_llr = clean_llr;
      c.scale = scale;
      c.fade_percent = fade_percent;
      c.fade_amplitude = fade_amplitude;
      c.erase_percent = erase_percent;
      c.impulse_runs = impulse_runs;
      c.wrong_sign = wrong_sign;
      c.junk = junk;
      c.junk_magnitude = junk_magnitude;
      c.erase_all = erase_all;
      c.erased_burst_percent = erased_burst_percent;
      return c;
    endfunction

    function enm_burst make(const ref bit bits[$], input int link, input int proc_id, input int seq,
                            input int inc, input payload_t payload);
      enm_burst b = new();
      int n = bits.size();
      int lanes = qpsk ? 2 : 1;
      int beats = (n + lanes - 1) / lanes;
      real sigma = $sqrt(1.0 / (2.0 * (10.0 ** (esn0_db / 10.0))));
      real amplitude = chance(fade_percent) ? fade_amplitude : 1.0;
      int erased_beats = beats * erase_percent / 100;
      bit whole = erase_all || chance(erased_burst_percent);

      b.id = next_burst_id++;
      b.link = link;
      b.proc_id = proc_id;
      b.seq = seq;
      b.inc = inc;
      b.fmt = qpsk;
      b.scale = scale;
      b.payload = payload;
      b.malformed = MalNone;

      for (int i = 0; i < lanes * beats; i++) begin
        int value;
        if (i >= n) value = urange(-128, 127);
        else if (junk) value = urange(-junk_magnitude, junk_magnitude);
        else if (!noisy) value = bits[i] ? -clean_llr : clean_llr;
        else begin
          real y = amplitude * (bits[i] ? -1.0 : 1.0) + sigma * gaussian();
          value = clip8(llr_gain * 2.0 * y / (sigma * sigma));
        end
        b.llr.push_back(byte'(value));
      end
      for (int i = 0; i < beats; i++) b.erase.push_back(whole);

      // impulse bursts carry garbage that only the flag may hide
      if (!whole && erased_beats > 0 && impulse_runs > 0) begin
        int run = (erased_beats + impulse_runs - 1) / impulse_runs;
        int left = erased_beats;
        while (left > 0) begin
          int start = urange(0, beats - 1);
          for (int i = start; i < beats && left > 0 && i < start + run; i++) begin
            if (!b.erase[i]) begin
              b.erase[i] = 1;
              left--;
              for (int j = 0; j < lanes; j++) b.llr[lanes*i+j] = byte'(urange(-128, 127));
            end
          end
        end
      end

      for (int w = 0; w < wrong_sign; w++) begin
        int i = urange(0, n - 1);
        b.llr[i] = bits[i] ? 8'sd127 : -8'sd128;
        b.erase[i/lanes] = 0;
      end
      return b;
    endfunction

    function enm_burst make_frame(payload_t payload, int link, int proc_id, int seq, int inc);
      bit bits[$];
      enm_code::tx_bits(payload, inc, bits);
      return make(bits, link, proc_id, seq, inc, payload);
    endfunction
  endclass

  // cover points of the test plan
  class enm_coverage;

    covergroup rule_cg with function sample (harq_row_e row, outcome_e outcome);
      row_cp: coverpoint row {
        bins rows[] = {
          RowDup,
          RowFreshLate,
          RowFreshErased,
          RowFreshNew,
          RowFreshBusy,
          RowCountingLate,
          RowCountingErased,
          RowCountingNew,
          RowCountingBusy,
          RowActiveErased,
          RowActiveCombined,
          RowActiveLate,
          RowActiveOtherErased,
          RowActiveRestart
        };
      }
      outcome_cp: coverpoint outcome {
        bins outcomes[] = {OutcomePass, OutcomeFail, OutcomeNack, OutcomeNackRepeat};
      }
    endgroup

    covergroup decision_cg with function sample (dec_hdr_t hdr);
      type_cp: coverpoint hdr.dtype {
        bins types[] = {DecAck, DecDup, DecNack, DecFail, DecBusy, DecTimeout};
      }
      rank_cp: coverpoint hdr.rank iff (hdr.dtype == DecAck) {bins ranks[] = {[0 : 3]};}
      named_cp: coverpoint hdr.next_inc iff (hdr.dtype == DecNack) {bins named[] = {[0 : 4]};}
      count_cp: coverpoint hdr.count iff (hdr.dtype != DecTimeout) {
        bins counts[] = {[0 : 5]}; bins high = {[6 : 15]};
      }
      late_cp: coverpoint hdr.late;
      erased_cp: coverpoint hdr.erased;
      abandoned_cp: coverpoint hdr.abandoned;
      expired_cp: coverpoint hdr.expired;
      flags_cp: coverpoint {
        hdr.dtype, hdr.erased, hdr.abandoned, hdr.expired
      } {
        bins nack_erased = {{DecNack, 3'b100}};
        bins fail_erased = {{DecFail, 3'b100}};
        bins nack_abandoned = {{DecNack, 3'b010}};
        bins nack_erased_abandoned = {{DecNack, 3'b110}};
        bins ack_abandoned = {{DecAck, 3'b010}};
        bins ack_expired = {{DecAck, 3'b001}};
        bins fail_expired = {{DecFail, 3'b001}};
      }
    endgroup

    covergroup burst_cg with function sample (int inc, bit fmt, malformed_e kind, bit erasures);
      inc_cp: coverpoint inc {bins incs[] = {[0 : 4]}; bins out_of_range = {[5 : 7]};}
      fmt_cp: coverpoint fmt;
      kind_cp: coverpoint kind {
        bins kinds[] = {MalNone, MalIncRange, MalShort, MalLong, MalCut, MalHeaderLast};
      }
      erasure_cp: coverpoint erasures;
      inc_fmt: cross inc_cp, fmt_cp;
    endgroup

    covergroup command_cg with function sample (int cmd, bit error, bit cut);
      cmd_cp: coverpoint cmd {bins commands[] = {[0 : 3]};}
      error_cp: coverpoint error;
      cut_cp: coverpoint cut;
      cmd_error: coverpoint {
        cmd[1:0], error
      } {
        bins load_ok = {3'b010};
        bins load_error = {3'b011};
        bins send_ok = {3'b100};
        bins send_error = {3'b101};
        bins release_ok = {3'b110};
        bins release_error = {3'b111};
        bins reserved = {3'b001};
      }
    endgroup

    covergroup flow_cg with function sample (int in_flight, int allocated, int latency);
      in_flight_cp: coverpoint in_flight iff (in_flight > 0) {
        bins few = {[1 : 8]}; bins many = {[9 : 32]};
      }
      pool_cp: coverpoint allocated iff (in_flight == 0) {
        bins empty = {0}; bins some = {[1 : 31]}; bins full = {32};
      }
      latency_cp: coverpoint latency iff (in_flight == 0) {
        bins short_decode = {[0 : 12000]}; bins long_decode = {[12001 : 30000]};
      }
    endgroup

    // a cause seen on irq with only its own enable set
    covergroup irq_cg with function sample (int cause);
      cause_cp: coverpoint cause {bins causes[] = {[0 : NumIrqs - 1]};}
    endgroup

    function new();
      rule_cg = new();
      decision_cg = new();
      burst_cg = new();
      command_cg = new();
      flow_cg = new();
      irq_cg = new();
    endfunction

  endclass

  typedef class enm_scoreboard;

  // demodulator side of s_llr
  class enm_llr_driver;
    llr_vif_t vif;
    sys_vif_t sys;
    enm_scoreboard scoreboard;
    enm_burst queue[$];
    int gap_percent = 10;
    int max_gap = 3;
    int burst_gap_max = 20;
    bit hold;
    bit busy;
    int sent;
    int malformed_sent;

    function new(llr_vif_t vif, sys_vif_t sys);
      this.vif = vif;
      this.sys = sys;
    endfunction

    function void send(enm_burst b);
      queue.push_back(b);
    endfunction

    function bit idle();
      return queue.size() == 0 && !busy;
    endfunction

    task automatic put_beat(bit [31:0] data, bit [1:0] user, bit last, output bit ok);
      vif.tvalid <= 1;
      vif.tdata  <= data;
      vif.tuser  <= user;
      vif.tlast  <= last;
      forever begin
        @(posedge sys.clk);
        if (!sys.rst_n) begin
          vif.tvalid <= 0;
          ok = 0;
          return;
        end
        if (vif.tready) break;
      end
      ok = 1;
    endtask

    // a gap with tvalid low, cut short by reset
    task automatic gap(output bit ok);
      ok = 1;
      if (chance(gap_percent)) begin
        vif.tvalid <= 0;
        repeat (urange(
            1, max_gap
        )) begin
          @(posedge sys.clk);
          if (!sys.rst_n) ok = 0;
        end
      end
    endtask

    task run();
      vif.tvalid <= 0;
      vif.tlast  <= 0;
      vif.tuser  <= '0;
      vif.tdata  <= '0;
      forever begin
        @(posedge sys.clk);
        if (hold || queue.size() == 0) continue;
        busy = 1;
        drive(queue.pop_front());
        busy = 0;
      end
    endtask

    task automatic drive(enm_burst b);
      bit ok = 1;
      int lanes = b.lanes();
      int beats = b.beats();
      bit cut = b.malformed == MalCut;

      if (!b.headerless) put_beat(b.header(), 2'b01, beats == 0 && !cut, ok);
      if (!ok) return;
      for (int i = 0; i < beats; i++) begin
        bit [31:0] data = '0;
        gap(ok);
        if (!ok) return;
        for (int j = 0; j < lanes; j++) data[8*j+:8] = b.llr[lanes*i+j];
        put_beat(data, {b.erase[i], 1'b0}, i == beats - 1 && !cut, ok);
        if (!ok) return;
      end
      vif.tvalid <= 0;

      // beats outside a packet are neither counted nor answered
      if (b.headerless) return;
      sent++;
      if (b.malformed != MalNone) begin
        malformed_sent++;
        scoreboard.malformed(b);
      end else begin
        b.admit_cycle = sys.cycle;
        scoreboard.admit(b);
      end

      // the next start beat of a cut burst must follow at once
      if (!cut && burst_gap_max > 0) repeat (urange(0, burst_gap_max)) @(posedge sys.clk);
    endtask
  endclass

  // host side of s_pay
  class enm_pay_driver;
    axis_vif_t vif;
    sys_vif_t sys;
    enm_scoreboard scoreboard;
    enm_tx_command queue[$];
    int gap_percent = 10;
    int max_gap = 4;
    bit hold;
    bit busy;

    function new(axis_vif_t vif, sys_vif_t sys);
      this.vif = vif;
      this.sys = sys;
    endfunction

    function void send(enm_tx_command c);
      queue.push_back(c);
    endfunction

    function bit idle();
      return queue.size() == 0 && !busy;
    endfunction

    task automatic put_beat(bit [31:0] data, bit start, bit last, output bit ok);
      vif.tvalid <= 1;
      vif.tdata  <= data;
      vif.tuser  <= start;
      vif.tlast  <= last;
      forever begin
        @(posedge sys.clk);
        if (!sys.rst_n) begin
          vif.tvalid <= 0;
          ok = 0;
          return;
        end
        if (vif.tready) break;
      end
      ok = 1;
    endtask

    task run();
      vif.tvalid <= 0;
      vif.tlast  <= 0;
      vif.tuser  <= '0;
      vif.tdata  <= '0;
      forever begin
        @(posedge sys.clk);
        if (hold || queue.size() == 0) continue;
        busy = 1;
        drive(queue.pop_front());
        busy = 0;
      end
    endtask

    task automatic drive(enm_tx_command c);
      bit ok;
      int words = c.cmd == CmdLoad ? c.words : (c.header_last ? 0 : 1);
      ok = 1;
      if (!c.headerless) put_beat(c.header(), 1, words == 0 && c.header_last && !c.cut, ok);
      if (!ok) return;
      for (int w = 0; w < words; w++) begin
        if (chance(gap_percent)) begin
          vif.tvalid <= 0;
          repeat (urange(
              1, max_gap
          )) begin
            @(posedge sys.clk);
            if (!sys.rst_n) return;
          end
        end
        put_beat(w < PayloadWords ? c.payload[32*w+:32] : $urandom, 0,
                 w == c.last_word - 1 && !c.cut, ok);
        if (!ok) return;
      end
      vif.tvalid <= 0;
      if (!c.headerless) scoreboard.command(c);
    endtask
  endclass

  // modulator side of m_mod, with an optional loop back into the demodulator
  class enm_mod_monitor;
    axis_vif_t vif;
    sys_vif_t sys;
    enm_increment expected[$];
    int ready_percent = 80;
    bit loopback;
    enm_llr_driver demod;
    enm_channel loop_channel;
    int received;
    bit in_packet;
    mod_hdr_t hdr;
    bit bits[$];
    int data_beats;

    function new(axis_vif_t vif, sys_vif_t sys);
      this.vif = vif;
      this.sys = sys;
      loop_channel = new();
    endfunction

    function void clear();
      expected.delete();
      in_packet = 0;
    endfunction

    task run();
      vif.tready <= 0;
      forever begin
        @(posedge sys.clk);
        if (sys.rst_n && vif.tvalid && vif.tready) beat(vif.tdata, vif.tuser[0], vif.tlast);
        vif.tready <= chance(ready_percent);
      end
    endtask

    function void beat(bit [31:0] data, bit start, bit last);
      if (start) begin
        if (in_packet) tb_error("m_mod packet cut by a start beat");
        hdr = mod_hdr_t'(data);
        bits.delete();
        data_beats = 0;
        in_packet  = 1;
        if (last) begin
          tb_error("m_mod header with tlast");
          in_packet = 0;
        end
        return;
      end
      if (!in_packet) begin
        tb_error("m_mod beat outside a packet");
        return;
      end
      for (int i = 0; i < 32; i++) begin
        if (bits.size() < int'(hdr.length)) bits.push_back(data[i]);
        else if (data[i]) begin
          tb_error($sformatf("m_mod pad bit %0d set past length %0d", bits.size() + i, hdr.length));
          break;
        end
      end
      data_beats++;
      if (last != (bits.size() >= int'(hdr.length))) begin
        tb_error($sformatf("m_mod tlast on data beat %0d for length %0d", data_beats, hdr.length));
      end
      if (last) begin
        in_packet = 0;
        finish();
      end
    endfunction

    function void finish();
      enm_increment e;
      received++;
      if (expected.size() == 0) begin
        tb_error($sformatf("unexpected m_mod increment, header %h", hdr));
        return;
      end
      e = expected.pop_front();
      if (hdr != e.hdr) begin
        tb_error($sformatf("m_mod header %h, expected %h (%s)", hdr, e.hdr, e.describe()));
        return;
      end
      foreach (e.bits[i]) begin
        if (bits[i] != e.bits[i]) begin
          tb_error($sformatf("m_mod bit %0d differs in %s", i, e.describe()));
          return;
        end
      end
      if (loopback) begin
        enm_burst b = loop_channel.make(
            bits, e.hdr.link, e.hdr.proc_id, e.hdr.seq, e.hdr.inc, e.payload
        );
        demod.send(b);
      end
    endfunction
  endclass

  // host side of m_pay
  class enm_pay_sink;
    axis_vif_t vif;
    sys_vif_t sys;
    enm_scoreboard scoreboard;
    int ready_percent = 90;
    bit stall;
    longint last_ready_low;
    bit in_packet;
    enm_decision current;
    int words;
    int packets;

    function new(axis_vif_t vif, sys_vif_t sys);
      this.vif = vif;
      this.sys = sys;
    endfunction

    function void clear();
      in_packet = 0;
    endfunction

    task run();
      vif.tready <= 0;
      forever begin
        @(posedge sys.clk);
        if (!vif.tready) last_ready_low = sys.cycle;
        if (sys.rst_n && vif.tvalid && vif.tready) beat(vif.tdata, vif.tuser[0], vif.tlast);
        vif.tready <= !stall && chance(ready_percent);
      end
    endtask

    function void beat(bit [31:0] data, bit start, bit last);
      if (start) begin
        if (in_packet) tb_error("m_pay packet cut by a start beat");
        current = new();
        current.hdr = dec_hdr_t'(data);
        current.cycle = sys.cycle;
        current.has_payload = current.hdr.dtype == DecAck;
        words = 0;
        in_packet = 1;
        if (last != !current.has_payload)
          tb_error($sformatf("m_pay header tlast %0d for %s", last, current.describe()));
        if (last) begin
          in_packet = 0;
          packets++;
          scoreboard.decision(current);
        end
        return;
      end
      if (!in_packet) begin
        tb_error("m_pay beat outside a packet");
        return;
      end
      current.payload[32*words+:32] = data;
      words++;
      if (last != (words == PayloadWords)) begin
        tb_error($sformatf("m_pay tlast on payload word %0d", words));
      end
      if (last || words == PayloadWords) begin
        in_packet = 0;
        packets++;
        scoreboard.decision(current);
      end
    endfunction
  endclass

  class enm_apb_host;
    apb_vif_t vif;
    sys_vif_t sys;
    bit busy;
    int accesses;

    function new(apb_vif_t vif, sys_vif_t sys);
      this.vif = vif;
      this.sys = sys;
    endfunction

    task init();
      vif.psel <= 0;
      vif.penable <= 0;
      vif.pwrite <= 0;
      vif.paddr <= '0;
      vif.pwdata <= '0;
      vif.pstrb <= '0;
      vif.pprot <= '0;
    endtask

    task automatic access (bit write, bit [ApbAddrW-1:0] addr, bit [31:0] wdata, bit [3:0] strb,
                           output bit [31:0] rdata, output bit slverr);
      while (busy) @(posedge sys.clk);
      busy = 1;
      @(posedge sys.clk);
      vif.psel <= 1;
      vif.penable <= 0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= write ? wdata : $urandom;
      vif.pstrb <= write ? strb : 4'b0;
      vif.pprot <= 3'($urandom);
      @(posedge sys.clk);
      vif.penable <= 1;
      do @(posedge sys.clk); while (!vif.pready);
      rdata  = vif.prdata;
      slverr = vif.pslverr;
      vif.psel <= 0;
      vif.penable <= 0;
      accesses++;
      busy = 0;
    endtask

    task automatic write(bit [ApbAddrW-1:0] addr, bit [31:0] data, output bit slverr,
                         input bit [3:0] strb = 4'hF);
      bit [31:0] unused;
      access (1, addr, data, strb, unused, slverr);
    endtask

    task automatic read(bit [ApbAddrW-1:0] addr, output bit [31:0] data, output bit slverr);
      access (0, addr, '0, '0, data, slverr);
    endtask
  endclass

  typedef class enm_node;

  class enm_scoreboard;
    enm_harq_model model;
    enm_tx_model tx_model;
    enm_mod_monitor mod_monitor;
    enm_pay_sink sink;
    sys_vif_t sys;
    enm_node nodes[NumLinks];
    enm_burst admitted[$];
    enm_decision notices_seen[$];
    enm_decision log[$];
    bit keep_log;
    longint max_latency;
    int latency_checked;
    int decisions;
    int type_seen[16];
    int rank_seen[ListSize];
    int flags_seen[4];
    int tx_errors_predicted;
    int increments_expected;
    enm_coverage coverage;

    function new(sys_vif_t sys);
      this.sys = sys;
      model = new();
      tx_model = new();
      coverage = new();
    endfunction

    function void clear();
      admitted.delete();
      notices_seen.delete();
    endfunction

    function void admit(enm_burst b);
      bit erasures = 0;
      foreach (b.erase[i]) erasures |= b.erase[i];
      coverage.burst_cg.sample(b.inc, b.fmt, b.malformed, erasures);
      admitted.push_back(b);
    endfunction

    function void malformed(enm_burst b);
      coverage.burst_cg.sample(b.inc, b.fmt, b.malformed, 0);
      model.note_malformed();
    endfunction

    function void command(enm_tx_command c);
      bit error;
      enm_increment item = tx_model.apply(c, error);
      coverage.command_cg.sample(c.cmd, error, c.cut);
      if (error) begin
        tx_errors_predicted++;
        model.note_tx_error();
      end
      if (item != null) begin
        increments_expected++;
        mod_monitor.expected.push_back(item);
      end
    endfunction

    function void decision(enm_decision d);
      enm_burst b;
      enm_expectation e;
      decisions++;
      type_seen[d.hdr.dtype]++;
      coverage.decision_cg.sample(d.hdr);
      if (keep_log) log.push_back(d);
      if (d.hdr.dtype == DecTimeout) begin
        notices_seen.push_back(d);
        match_notices();
        forward(d);
        return;
      end
      if (admitted.size() == 0) begin
        tb_error($sformatf("unexpected m_pay packet %s", d.describe()));
        return;
      end
      b = admitted.pop_front();
      e = model.resolve(b, d);
      coverage.rule_cg.sample(e.row, e.outcome);
      if (e.error != "") tb_error($sformatf("%s: %s", b.describe(), e.error));
      if (d.hdr != e.hdr) begin
        tb_error($sformatf(
                 "%s at cycle %0d: seen %s, expected %s",
                 b.describe(),
                 d.cycle,
                 d.describe(),
                 describe_header(
                     e.hdr
                 )
                 ));
      end else if (e.has_payload && d.payload != e.payload) begin
        tb_error($sformatf("%s: delivered payload differs from the one sent", b.describe()));
      end
      if (d.hdr.dtype == DecAck) rank_seen[d.hdr.rank]++;
      if (d.hdr.late) flags_seen[0]++;
      if (d.hdr.erased) flags_seen[1]++;
      if (d.hdr.abandoned) flags_seen[2]++;
      if (d.hdr.expired) flags_seen[3]++;

      // latency counts only while m_pay was ready since the last beat
      if (sink.last_ready_low < b.admit_cycle) begin
        longint latency = d.cycle - b.admit_cycle;
        latency_checked++;
        if (latency > max_latency) max_latency = latency;
        coverage.flow_cg.sample(0, model.allocated(), int'(latency));
        if (latency > 30000) begin
          tb_error($sformatf("%s: decision %0d cycles after the last beat", b.describe(), latency));
        end
      end
      forward(d);
    endfunction

    function void forward(enm_decision d);
      if (nodes[d.hdr.link] != null) nodes[d.hdr.link].feedback(d);
    endfunction

    function void match_notices();
      for (int i = 0; i < model.notices.size(); i++) begin
        foreach (notices_seen[j]) begin
          if (notices_seen[j].hdr == model.notices[i]) begin
            notices_seen.delete(j);
            model.notices.delete(i);
            i--;
            break;
          end
        end
      end
    endfunction

    function string describe_header(dec_hdr_t hdr);
      enm_decision d = new();
      d.hdr = hdr;
      return d.describe();
    endfunction
  endclass

  // remote node running its own harq over one link
  class enm_node;
    int link;
    sys_vif_t sys;
    enm_llr_driver demod;
    enm_channel channel;
    int frames;
    int first_proc;
    int procs = ProcsPerLink;
    int start_gap_min = 500;
    int start_gap_max = 4000;
    int delay_min = 2000;
    int delay_max = 8000;
    int busy_backoff = 3000;
    bit open[ProcsPerLink];
    int frame_seq[ProcsPerLink];
    int next_seq[ProcsPerLink];
    payload_t frame_payload[ProcsPerLink];
    int started;
    int finished;
    int in_flight;
    int max_in_flight;
    int delivered;
    int failed;
    int timed_out;
    int busy_seen;
    int nacks;
    int stale;
    enm_coverage coverage;
    enm_decision pending[$];
    longint due[$];
    int retry_proc[$];
    longint retry_due[$];

    function new(int link, sys_vif_t sys, enm_llr_driver demod, enm_channel channel);
      this.link = link;
      this.sys = sys;
      this.demod = demod;
      this.channel = channel;
      for (int p = 0; p < ProcsPerLink; p++) next_seq[p] = urange(0, 7);
    endfunction

    function void feedback(enm_decision d);
      pending.push_back(d);
      due.push_back(sys.cycle + urange(delay_min, delay_max));
    endfunction

    function bit done();
      return finished == frames;
    endfunction

    virtual function void send(int p, int inc);
      demod.send(channel.make_frame(frame_payload[p], link, p, frame_seq[p], inc));
    endfunction

    function int pick();
      int choices[$];
      for (int p = first_proc; p < first_proc + procs; p++) if (!open[p]) choices.push_back(p);
      if (choices.size() == 0) return -1;
      return choices[urange(0, choices.size()-1)];
    endfunction

    task run();
      fork
        starter();
        responder();
      join_none
    endtask

    task starter();
      while (started < frames) begin
        int p;
        repeat (urange(start_gap_min, start_gap_max)) @(posedge sys.clk);
        p = pick();
        while (p < 0) begin
          @(posedge sys.clk);
          p = pick();
        end
        open[p] = 1;
        frame_seq[p] = next_seq[p];
        next_seq[p] = (next_seq[p] + 1) % 8;
        frame_payload[p] = random_payload();
        started++;
        in_flight++;
        if (in_flight > max_in_flight) max_in_flight = in_flight;
        if (coverage != null) coverage.flow_cg.sample(in_flight, 0, 0);
        send(p, 0);
      end
    endtask

    task responder();
      forever begin
        @(posedge sys.clk);
        for (int i = 0; i < pending.size(); i++) begin
          if (due[i] <= sys.cycle) begin
            enm_decision d = pending[i];
            pending.delete(i);
            due.delete(i);
            i--;
            handle(d);
          end
        end
        for (int i = 0; i < retry_proc.size(); i++) begin
          if (retry_due[i] <= sys.cycle) begin
            send(retry_proc[i], 0);
            retry_proc.delete(i);
            retry_due.delete(i);
            i--;
          end
        end
      end
    endtask

    function void close(int p);
      open[p] = 0;
      finished++;
      in_flight--;
    endfunction

    virtual function void handle(enm_decision d);
      int p = d.hdr.proc_id;
      if (!open[p] || d.hdr.seq != frame_seq[p][SeqW-1:0]) begin
        stale++;
        return;
      end
      case (d.hdr.dtype)
        DecAck, DecDup: begin
          delivered++;
          close(p);
        end
        DecFail: begin
          failed++;
          close(p);
        end
        DecTimeout: begin
          timed_out++;
          close(p);
        end
        DecNack: begin
          nacks++;
          send(p, d.hdr.next_inc);
        end
        DecBusy: begin
          busy_seen++;
          retry_proc.push_back(p);
          retry_due.push_back(sys.cycle + busy_backoff);
        end
        default: stale++;
      endcase
    endfunction
  endclass

  class enm_env;
    sys_vif_t sys;
    enm_llr_driver demod;
    enm_pay_driver host;
    enm_mod_monitor mod_monitor;
    enm_pay_sink sink;
    enm_apb_host apb;
    enm_scoreboard scoreboard;
    enm_harq_model model;
    enm_node nodes[NumLinks];
    bit [NumIrqs-1:0] irq_enable;

    function new(sys_vif_t sys, llr_vif_t llr, axis_vif_t mod, axis_vif_t pay_in,
                 axis_vif_t pay_out, apb_vif_t apb_vif);
      this.sys = sys;
      demod = new(llr, sys);
      host = new(pay_in, sys);
      mod_monitor = new(mod, sys);
      sink = new(pay_out, sys);
      apb = new(apb_vif, sys);
      scoreboard = new(sys);
      model = scoreboard.model;
      demod.scoreboard = scoreboard;
      host.scoreboard = scoreboard;
      sink.scoreboard = scoreboard;
      scoreboard.sink = sink;
      scoreboard.mod_monitor = mod_monitor;
      mod_monitor.demod = demod;
    endfunction

    task start();
      apb.init();
      fork
        demod.run();
        host.run();
        mod_monitor.run();
        sink.run();
        check_irq();
      join_none
    endtask

    task check_irq();
      forever begin
        @(posedge sys.clk);
        if (!sys.rst_n && sys.irq) tb_error("irq high in reset");
      end
    endtask

    // synchronous reset, the state of every model cleared with it
    task reset_dut(int cycles = 8);
      @(posedge sys.clk);
      sys.rst_n <= 0;
      @(posedge sys.clk);
      clear_models();
      repeat (cycles) @(posedge sys.clk);
      sys.rst_n <= 1;
      @(posedge sys.clk);
    endtask

    function void clear_models();
      scoreboard.clear();
      model.reset();
      scoreboard.tx_model.reset();
      mod_monitor.clear();
      sink.clear();
      demod.queue.delete();
      host.queue.delete();
      irq_enable = '0;
    endfunction

    function enm_node add_node(int link, enm_channel channel, int frames);
      nodes[link] = new(link, sys, demod, channel);
      nodes[link].frames = frames;
      nodes[link].coverage = scoreboard.coverage;
      scoreboard.nodes[link] = nodes[link];
      return nodes[link];
    endfunction

    // configuration

    task write_reg(bit [ApbAddrW-1:0] addr, bit [31:0] data, bit expect_error = 0);
      bit slverr;
      apb.write(addr, data, slverr);
      if (slverr != expect_error) begin
        tb_error($sformatf(
                 "write %h to %h: pslverr %0d, expected %0d", data, addr, slverr, expect_error));
      end
    endtask

    task read_reg(bit [ApbAddrW-1:0] addr, output bit [31:0] data);
      bit slverr;
      apb.read(addr, data, slverr);
      if (slverr) tb_error($sformatf("read of %h: pslverr", addr));
    endtask

    task check_reg(bit [ApbAddrW-1:0] addr, bit [31:0] expected, string name);
      bit [31:0] data;
      read_reg(addr, data);
      if (data != expected) tb_error($sformatf("%s reads %h, expected %h", name, data, expected));
    endtask

    task configure(int max_tx = MaxTxReset, int lifetime = LifetimeReset,
                   int tick_div = TickDivReset, int share = ShareReset);
      settle_timeouts();
      write_reg(RegMaxTx, max_tx);
      write_reg(RegLifetime, lifetime);
      write_reg(RegTickDiv, tick_div);
      write_reg(RegShare, share);
      model.max_tx = max_tx;
      model.lifetime = lifetime;
      model.tick_div = tick_div;
      model.share = share;
    endtask

    task set_irq_enable(bit [NumIrqs-1:0] enable);
      write_reg(RegIrqEnable, enable);
      irq_enable = enable;
    endtask

    // waiting

    task wait_cycles(int cycles);
      repeat (cycles) @(posedge sys.clk);
    endtask

    function bit quiet();
      return demod.idle() && host.idle() && scoreboard.admitted.size() == 0 &&
          mod_monitor.expected.size() == 0 && !mod_monitor.in_packet && !sink.in_packet;
    endfunction

    task wait_quiet(longint limit = 2000000);
      longint start = sys.cycle;
      int calm = 0;
      while (calm < 64) begin
        @(posedge sys.clk);
        calm = quiet() ? calm + 1 : 0;
        if (sys.cycle - start > limit) begin
          tb_error($sformatf(
                   "traffic still pending after %0d cycles: %0d bursts, %0d increments",
                   limit,
                   scoreboard.admitted.size(),
                   mod_monitor.expected.size()
                   ));
          return;
        end
      end
    endtask

    task wait_nodes(longint limit);
      longint start = sys.cycle;
      forever begin
        bit all_done = 1;
        foreach (nodes[l]) if (nodes[l] != null && !nodes[l].done()) all_done = 0;
        if (all_done) break;
        if (sys.cycle - start > limit) begin
          tb_error("remote nodes did not finish their frames");
          break;
        end
        repeat (100) @(posedge sys.clk);
      end
    endtask

    // wait until no buffer is near its lifetime boundary, then apply certain timeouts
    task settle_timeouts(longint limit = 4000000);
      longint start = sys.cycle;
      forever begin
        bit uncertain = 0;
        for (int b = 0; b < NumBufs; b++) begin
          if (model.deadline_uncertain(b, sys.cycle)) uncertain = 1;
        end
        if (!uncertain || sys.cycle - start > limit) break;
        repeat (50) @(posedge sys.clk);
      end
      model.advance(sys.cycle);
      start = sys.cycle;
      while (model.notices.size() > 0 && sys.cycle - start < 100000) begin
        repeat (50) @(posedge sys.clk);
        scoreboard.match_notices();
      end
    endtask

    // end-of-test comparison of the model with the registers
    task final_check(bit counters = 1);
      bit [31:0] data;
      wait_quiet();
      settle_timeouts();
      scoreboard.match_notices();
      foreach (model.notices[i]) begin
        tb_error($sformatf(
                 "TIMEOUT notice never seen: %s", scoreboard.describe_header(model.notices[i])));
      end
      foreach (scoreboard.notices_seen[i]) begin
        tb_error($sformatf("TIMEOUT notice not predicted: %s", scoreboard.notices_seen[i].describe()
                 ));
      end
      if (model.timing_errors > 0) tb_error("test built without its timing margins");
      if (!counters) return;

      for (int l = 0; l < NumLinks; l++) begin
        for (int c = 0; c < 16; c++) begin
          bit [31:0] expected = c < NumLinkCounters ? model.counters[l][c] : 0;
          check_reg(RegCounterBase + LinkCounterStride * l + 4 * c, expected, $sformatf(
                    "counter %0d of link %0d", c, l));
        end
      end
      check_reg(RegMalformed, model.malformed, "MALFORMED");
      check_reg(RegTxError, model.tx_error, "TX_ERROR");
      check_reg(RegNoticeLost, model.notice_lost, "NOTICE_LOST");
      check_reg(RegPool, model.pool_register(), "POOL");
      check_reg(RegIrqStatus, model.irq_status, "IRQ_STATUS");
      @(posedge sys.clk);
      if (sys.irq != |(model.irq_status & irq_enable)) tb_error("irq differs from the causes");
    endtask

    function void summary();
      $display("decisions %0d (ACK %0d DUP %0d NACK %0d FAIL %0d BUSY %0d TIMEOUT %0d)",
               scoreboard.decisions, scoreboard.type_seen[DecAck], scoreboard.type_seen[DecDup],
               scoreboard.type_seen[DecNack], scoreboard.type_seen[DecFail],
               scoreboard.type_seen[DecBusy], scoreboard.type_seen[DecTimeout]);
      $display("ranks %0d %0d %0d %0d, flags late %0d erased %0d abandoned %0d expired %0d",
               scoreboard.rank_seen[0], scoreboard.rank_seen[1], scoreboard.rank_seen[2],
               scoreboard.rank_seen[3], scoreboard.flags_seen[0], scoreboard.flags_seen[1],
               scoreboard.flags_seen[2], scoreboard.flags_seen[3]);
      $display("increments %0d, bursts %0d (malformed %0d), latency checked %0d, worst %0d cycles",
               mod_monitor.received, demod.sent, demod.malformed_sent, scoreboard.latency_checked,
               scoreboard.max_latency);
      foreach (nodes[l]) begin
        if (nodes[l] != null) begin
          $display(
              "link %0d: %0d frames, delivered %0d failed %0d timed out %0d, %0d NACKs, %0d BUSY, most in flight %0d",
              l, nodes[l].started, nodes[l].delivered, nodes[l].failed, nodes[l].timed_out,
              nodes[l].nacks, nodes[l].busy_seen, nodes[l].max_in_flight);
        end
      end
    endfunction
  endclass

endpackage
