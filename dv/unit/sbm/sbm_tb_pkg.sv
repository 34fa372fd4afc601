// testbench code mixes the package's sized constants with int on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package sbm_tb_pkg;
  import enm_pkg::*;
  import enm_code_pkg::*;
  import enm_code_model_pkg::*;

  // combine cycles from start to done, by increment, with the port free
  localparam int CombineCycles[NumIncs] = '{1324, 427, 610, 636, 639};

  // a buffer past its lifetime and unlocked is freed within this many cycles
  localparam int TimeoutBound = 300;

  // a release waits only for operations of other processes already in the pipeline
  localparam int ReleaseWait = 4;

  typedef enum int {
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
    RowActiveRestart,
    NumRows
  } row_e;

  typedef enum int {
    OutPass,
    OutFailMax,
    OutFailExpired,
    OutNack,
    OutNackRepeat,
    NumOutcomes
  } outcome_e;

  typedef struct {
    proc_state_e state;
    int seq;
    bit record_valid;
    int record_seq;
    int buffer;
    int count;
    bit [NumIncs-1:0] mask;
    int last_named;
  } entry_t;

  // one burst as ingest hands it over, with the plan for its decode
  class sbm_burst;
    int id;
    int link;
    int proc_id;
    int seq;
    int inc;
    bit erased;
    int llr[];

    // presentation: -1 waits for admit plus delay, else the absolute cycle
    longint present_cycle = -1;
    int present_delay = 0;

    // decode plan
    bit pass = 0;
    int rank = 0;
    int job_delay = 0;
    int release_delay = 0;
    longint release_cycle = -1;
    bit read_other = 0;

    // filled in by the scoreboard
    int bank;
    longint handshake = -1;
    longint decision = -1;
    bit answered;
    dec_hdr_t answer;

    function new(int link, int proc_id, int seq, int inc, bit erased);
      this.link = link;
      this.proc_id = proc_id;
      this.seq = seq;
      this.inc = inc;
      this.erased = erased;
      fill_random(20);
    endfunction

    // llrs of a clean burst, a share of them at full scale
    function void fill_random(int full_percent);
      int n = enm_code::inc_length(inc);
      bit nonzero = 0;
      llr = new[n];
      for (int i = 0; i < n; i++) begin
        if (erased) llr[i] = 0;
        else if ($urandom_range(99) < full_percent) llr[i] = $urandom_range(1) ? LlrMax : -LlrMax;
        else llr[i] = int'($urandom_range(2 * LlrMax)) - LlrMax;
        if (llr[i] != 0) nonzero = 1;
      end
      if (!erased && !nonzero) llr[0] = 1;
    endfunction

    function string describe();
      return $sformatf(
          "burst %0d link %0d process %0d seq %0d inc %0d%s",
          id,
          link,
          proc_id,
          seq,
          inc,
          erased ? " erased" : ""
      );
    endfunction
  endclass

  function automatic string header_text(dec_hdr_t hdr);
    return $sformatf(
        "type %0d link %0d process %0d seq %0d next %0d rank %0d count %0d late %0d erased %0d abandoned %0d expired %0d",
        int'(hdr.dtype),
        hdr.link,
        hdr.proc_id,
        hdr.seq,
        hdr.next_inc,
        hdr.rank,
        hdr.count,
        hdr.late,
        hdr.erased,
        hdr.abandoned,
        hdr.expired
    );
  endfunction

  // a configuration register with the cycle of each change
  class sbm_setting;
    int values[$];
    longint cycles[$];

    function new(int value);
      values.push_back(value);
      cycles.push_back(-1000);
    endfunction

    function int now();
      return values[$];
    endfunction

    function void note(longint cycle, int value);
      if (value != values[$]) begin
        values.push_back(value);
        cycles.push_back(cycle);
      end
      while (values.size() > 8) begin
        void'(values.pop_front());
        void'(cycles.pop_front());
      end
    endfunction

    // the value in cycle c
    function int at(longint c);
      for (int i = values.size() - 1; i > 0; i--) begin
        if (cycles[i] <= c) return values[i];
      end
      return values[0];
    endfunction
  endclass

  // the harq rules and the pool, applied one operation at a time
  class sbm_model;
    entry_t entries[NumProcs];
    bit alt_valid[NumProcs];
    entry_t alt_entries[NumProcs];
    int owner[NumBufs];
    bit locked[NumBufs];
    longint alloc_cycle[NumBufs];
    int content[NumBufs][NumPositions];

    sbm_setting max_tx;
    sbm_setting lifetime;
    sbm_setting share;
    longint ticks[$];

    // flush sweep
    bit flush_active;
    int flush_link;
    longint flush_start;
    bit flush_seen_busy;
    bit visited[ProcsPerLink];
    bit ambiguous[ProcsPerLink];

    int row_hits[NumRows];
    int outcome_hits[NumOutcomes];

    function new();
      max_tx = new(MaxTxReset);
      lifetime = new(LifetimeReset);
      share = new(ShareReset);
      reset();
    endfunction

    function void reset();
      foreach (entries[p]) begin
        entries[p]   = idle_entry();
        alt_valid[p] = 0;
      end
      foreach (owner[b]) begin
        owner[b]  = -1;
        locked[b] = 0;
      end
      ticks.delete();
      flush_active = 0;
    endfunction

    static function entry_t idle_entry();
      entry_t e;
      e.state = ProcIdle;
      e.seq = 0;
      e.record_valid = 0;
      e.record_seq = 0;
      e.buffer = -1;
      e.count = 0;
      e.mask = '0;
      e.last_named = NumIncs - 1;
      return e;
    endfunction

    static function bit same_entry(entry_t a, entry_t b);
      if (a.state != b.state || a.record_valid != b.record_valid) return 0;
      if (a.record_valid && a.record_seq != b.record_seq) return 0;
      if (a.state == ProcIdle) return 1;
      if (a.seq != b.seq || a.count != b.count) return 0;
      if (a.state == ProcCounting) return 1;
      return a.buffer == b.buffer && a.mask == b.mask && a.last_named == b.last_named;
    endfunction

    // pool

    function int allocated();
      int n = 0;
      foreach (owner[b]) if (owner[b] >= 0) n++;
      return n;
    endfunction

    function int held(int link);
      int n = 0;
      foreach (owner[b]) if (owner[b] >= 0 && owner[b] / ProcsPerLink == link) n++;
      return n;
    endfunction

    // The own count is compared with SHARE of the decision cycle. The owed shares of the
    // other links are the sum over all links, taken with SHARE of two cycles before, less the
    // link's own owed share, taken with SHARE of one cycle before.
    function bit can_allocate(int link, int share_now, int share_sum, int share_own);
      int free_count = NumBufs - allocated();
      int owed = 0;
      if (free_count == 0) return 0;
      if (held(link) < share_now) return 1;
      for (int l = 0; l < NumLinks; l++) begin
        if (held(l) < share_sum) owed += share_sum - held(l);
      end
      if (held(link) < share_own) owed -= share_own - held(link);
      return free_count > owed;
    endfunction

    function int lowest_free();
      foreach (owner[b]) if (owner[b] < 0) return b;
      return -1;
    endfunction

    // ticks and ages

    function void note_tick(longint cycle);
      ticks.push_back(cycle);
    endfunction

    // ticks with lo <= cycle <= hi
    function int ticks_between(longint lo, longint hi);
      int first;
      int last;
      if (hi < lo || ticks.size() == 0) return 0;
      first = 0;
      last  = ticks.size();
      while (first < last) begin
        int middle = (first + last) / 2;
        if (ticks[middle] < lo) first = middle + 1;
        else last = middle;
      end
      begin
        int low_index = first;
        first = low_index;
        last  = ticks.size();
        while (first < last) begin
          int middle = (first + last) / 2;
          if (ticks[middle] <= hi) first = middle + 1;
          else last = middle;
        end
        return first - low_index;
      end
    endfunction

    // age in cycle c: the ticks after the allocating decision and before cycle c
    function int age(int b, longint c);
      return ticks_between(alloc_cycle[b] + 1, c - 1);
    endfunction

    // the reached flag read in cycle c compares the age with LIFETIME of the cycle before
    function bit reached(int b, longint c);
      return age(b, c - 1) >= lifetime.at(c - 1);
    endfunction

    // flush sweep

    function bit visit_known(int link, int proc_id);
      return !flush_active || link != flush_link || visited[proc_id];
    endfunction

    static function entry_t visit_entry(entry_t e);
      entry_t v = e;
      v.state = ProcIdle;
      v.record_valid = 0;
      v.buffer = -1;
      return v;
    endfunction

    // harq rules

    static function int next_named(entry_t e);
      for (int k = 0; k < NumIncs; k++) if (!e.mask[k]) return k;
      return (e.last_named + 1) % NumIncs;
    endfunction

  endclass

  // one way a burst may have been resolved
  class sbm_result;
    row_e row;
    bit combined;
    dec_hdr_t hdr;
    entry_t entry;
    int grant;
    int freed;
    bit restart;
    bit first;
    bit abandoned;
    bit visit_before;
  endclass

  function automatic sbm_result resolve_burst(sbm_model model, sbm_burst burst, entry_t e,
                                              int max_tx, int share_now, int share_sum,
                                              int share_own);
    sbm_result r = new();
    bit fresh;
    dec_hdr_t hdr = '0;

    hdr.link = burst.link[LinkW-1:0];
    hdr.proc_id = burst.proc_id[ProcW-1:0];
    hdr.seq = burst.seq[SeqW-1:0];
    r.grant = -1;
    r.freed = -1;

    if (e.state == ProcIdle && e.record_valid && e.record_seq == burst.seq) begin
      r.row = RowDup;
      hdr.dtype = DecDup;
      r.entry = e;
      r.hdr = hdr;
      return r;
    end

    if (e.record_valid && e.record_seq != burst.seq) e.record_valid = 0;
    fresh = e.state == ProcIdle || (e.state == ProcCounting && e.seq != burst.seq);

    if (burst.inc != 0 && (e.state != ProcActive || e.seq != burst.seq)) begin
      r.row = fresh ? RowFreshLate : e.state == ProcCounting ? RowCountingLate : RowActiveLate;
      hdr.dtype = DecNack;
      hdr.late = 1;

    end else if (e.state == ProcActive && e.seq == burst.seq) begin
      r.row = burst.erased ? RowActiveErased : RowActiveCombined;
      if (e.count < 15) e.count++;
      if (burst.erased) begin
        hdr.erased = 1;
        hdr.count  = e.count[CountW-1:0];
        if (e.count >= max_tx) begin
          hdr.dtype = DecFail;
          r.freed = e.buffer;
          e = sbm_model::idle_entry();
        end else begin
          int named = sbm_model::next_named(e);
          hdr.dtype = DecNack;
          hdr.next_inc = named[IncW-1:0];
          e.last_named = named;
        end
      end else begin
        r.combined = 1;
        r.first = !e.mask[burst.inc];
        e.mask[burst.inc] = 1;
        hdr.count = e.count[CountW-1:0];
      end

    end else if (burst.erased) begin
      // inc 0, erased, on idle, counting or another frame
      if (e.state == ProcActive) begin
        r.row = RowActiveOtherErased;
        r.abandoned = 1;
        hdr.abandoned = 1;
        r.freed = e.buffer;
        e.buffer = -1;
        e.count = 0;
      end else begin
        r.row = fresh ? RowFreshErased : RowCountingErased;
        if (fresh) e.count = 0;
      end
      e.state = ProcCounting;
      e.seq   = burst.seq;
      if (e.count < 15) e.count++;
      hdr.erased = 1;
      hdr.count  = e.count[CountW-1:0];
      if (e.count >= max_tx) begin
        hdr.dtype = DecFail;
        e = sbm_model::idle_entry();
      end else begin
        hdr.dtype = DecNack;
      end

    end else if (e.state == ProcActive) begin
      // inc 0 of a new frame restarts the buffer
      r.row = RowActiveRestart;
      r.abandoned = 1;
      hdr.abandoned = 1;
      r.combined = 1;
      r.restart = 1;
      r.first = 1;
      e.seq = burst.seq;
      e.count = 1;
      e.mask = 5'b00001;
      e.last_named = NumIncs - 1;
      hdr.count = 1;

    end else if (!model.can_allocate(burst.link, share_now, share_sum, share_own)) begin
      r.row = fresh ? RowFreshBusy : RowCountingBusy;
      hdr.dtype = DecBusy;

    end else begin
      r.row = fresh ? RowFreshNew : RowCountingNew;
      r.combined = 1;
      r.first = 1;
      r.grant = model.lowest_free();
      e.count = fresh ? 1 : (e.count < 15 ? e.count + 1 : 15);
      e.state = ProcActive;
      e.seq = burst.seq;
      e.buffer = r.grant;
      e.mask = 5'b00001;
      e.last_named = NumIncs - 1;
      hdr.count = e.count[CountW-1:0];
    end

    r.entry = e;
    r.hdr   = hdr;
    return r;
  endfunction

  // the manager's ports as sampled at a clock edge
  typedef struct {
    longint cycle;
    bit desc_valid;
    bit desc_ready;
    int desc_link;
    int desc_proc;
    int desc_seq;
    int desc_inc;
    bit desc_erased;
    int desc_bank;
    bit rd_en;
    int rd_bank;
    int rd_index;
    bit bank_free;
    bit admit;
    bit job_valid;
    bit job_ready;
    int job_buf;
    bit [NumIncs-1:0] job_mask;
    bit req_valid;
    bit req_ready;
    int req_addr;
    bit rsp_valid;
    logic [SoftWordW-1:0] rsp_data;
    bit release_valid;
    bit release_ready;
    bit release_pass;
    int release_rank;
    bit event_valid;
    dec_hdr_t event_hdr;
    bit room;
    int max_tx;
    int lifetime;
    int share;
    bit tick;
    int pool_used;
    bit flush_start;
    int flush_link;
    bit flush_busy;
  } sbm_sample_t;

  typedef enum int {
    FlightNone,
    FlightDecide,
    FlightCombine,
    FlightJob,
    FlightDecode,
    FlightRelease
  } flight_e;

  // expected events, buffer contents and handshakes, all from the model
  class sbm_scoreboard;
    sbm_model model;
    longint cycle;
    int errors;

    // burst in flight
    flight_e flight = FlightNone;
    sbm_burst burst;
    sbm_burst bank_burst;
    sbm_burst presented;
    bit bank_freed;
    bit staged[StageDepth];
    int staged_count;
    int job_buf;
    bit [NumIncs-1:0] job_mask;
    bit burst_abandoned;
    int count_alt;
    longint release_cycle;
    bit release_pass;
    int release_rank;

    // soft-buffer reads
    int read_addr[$];
    longint read_cycle[$];
    int words_checked;
    int llrs_checked;

    longint due_since[NumBufs];
    longint desc_wait_since = -1;
    longint release_wait_since = -1;
    bit pool_reported;

    // counts
    int decisions;
    int timeouts;
    int flush_frees;
    int combined;
    longint last_release_handshake = -1;

    function new();
      model = new();
      reset();
    endfunction

    function void reset();
      flight = FlightNone;
      burst = null;
      bank_burst = null;
      presented = null;
      bank_freed = 1;
      read_addr.delete();
      read_cycle.delete();
      foreach (due_since[b]) due_since[b] = -1;
      pool_reported = 0;
    endfunction

    function void error(string message);
      errors++;
      if (errors <= 30) $display("[%0d] ERROR %s", cycle, message);
    endfunction

    function bit busy();
      return flight != FlightNone;
    endfunction

    function void observe(const ref sbm_sample_t s);
      cycle = s.cycle;
      model.max_tx.note(cycle, s.max_tx);
      model.lifetime.note(cycle, s.lifetime);
      model.share.note(cycle, s.share);
      if (s.tick) model.note_tick(cycle);

      // operations decided in the previous cycle
      if (flight == FlightDecide && burst.handshake == cycle - 4) begin
        decide_burst(s);
      end else if (flight == FlightRelease && release_cycle == cycle - 4) begin
        decide_release(s);
      end else if (s.event_valid) begin
        other_event(s);
      end

      staging(s);
      flush_state(s);

      if (s.desc_valid && s.desc_ready) take_descriptor(s);
      job_port(s);
      soft_port(s);

      if (s.release_valid && s.release_ready) begin
        if (flight != FlightDecode) error("release taken while no decode runs");
        flight = FlightRelease;
        release_cycle = cycle;
        release_pass = s.release_pass;
        release_rank = s.release_rank;
        last_release_handshake = cycle;
      end

      admission(s);
      waits(s);
      timeouts_due();
      pool_check(s);
    endfunction

    // burst decision, with every alternative the timing allows
    function void decide_burst(const ref sbm_sample_t s);
      int pid = burst.link * ProcsPerLink + burst.proc_id;
      entry_t options[$];
      bit visit_first[$];
      sbm_result found[$];
      sbm_result first;
      bit either;
      longint d = cycle - 1;

      options.push_back(model.entries[pid]);
      visit_first.push_back(0);
      if (model.alt_valid[pid]) begin
        options.push_back(model.alt_entries[pid]);
        visit_first.push_back(0);
      end
      if (!model.visit_known(
              burst.link, burst.proc_id
          ) && visit_possible(
              burst.link, burst.proc_id, d
          )) begin
        int n = options.size();
        for (int i = 0; i < n; i++) begin
          options.push_back(sbm_model::visit_entry(options[i]));
          visit_first.push_back(1);
        end
      end
      // configuration as the decision cycle and the registered owed shares see it
      foreach (options[i]) begin
        sbm_result r = resolve_burst(
            model,
            burst,
            options[i],
            model.max_tx.at(d),
            model.share.at(d),
            model.share.at(d - 2),
            model.share.at(d - 1)
        );
        r.visit_before = visit_first[i];
        if (first == null) first = r;
        if (s.event_valid ? (!r.combined && r.hdr == s.event_hdr) : r.combined) found.push_back(r);
      end

      if (found.size() == 0) begin
        if (s.event_valid)
          error($sformatf(
                "%s: decision %s, expected %s",
                burst.describe(),
                header_text(
                    s.event_hdr
                ),
                first.combined ? "a combine" : header_text(
                    first.hdr
                )
                ));
        else
          error($sformatf(
                "%s: no decision event, expected %s", burst.describe(), header_text(first.hdr)));
        found.push_back(first);
      end

      either = 0;
      foreach (found[i]) if (found[i].visit_before != found[0].visit_before) either = 1;
      commit_burst(found[0], pid, d, either);
      model.alt_valid[pid] = 0;
      foreach (found[i]) begin
        if (!sbm_model::same_entry(found[i].entry, found[0].entry)) begin
          model.alt_valid[pid]   = 1;
          model.alt_entries[pid] = found[i].entry;
        end
      end
      count_alt = model.alt_valid[pid] ? model.alt_entries[pid].count : -1;

      if (!found[0].combined) begin
        if (!bank_freed && !s.bank_free)
          error($sformatf("%s: bank not freed with the decision", burst.describe()));
        answer(s.event_hdr);
      end
    endfunction

    // the sweep visits in order, so a process can be visited only after every active one below it
    function bit visit_possible(int link, int proc_id, longint d);
      if (d - model.flush_start <= proc_id) return 0;
      for (int q = 0; q < proc_id; q++) begin
        if (!model.visited[q] && model.entries[link*ProcsPerLink+q].state == ProcActive) return 0;
      end
      return model.entries[link*ProcsPerLink+proc_id].state != ProcActive;
    endfunction

    // a process resolved during the sweep may have been visited before its burst
    function void apply_visits(int link, int upto);
      for (int q = 0; q < upto && q < ProcsPerLink; q++) begin
        int pid = link * ProcsPerLink + q;
        entry_t v;
        if (model.visited[q]) continue;
        model.visited[q] = 1;
        v = sbm_model::visit_entry(model.entries[pid]);
        if (model.ambiguous[q]) begin
          if (model.entries[pid].state == ProcActive) continue;
          if (!sbm_model::same_entry(v, model.entries[pid])) begin
            model.alt_valid[pid]   = 1;
            model.alt_entries[pid] = v;
          end
          continue;
        end
        if (model.entries[pid].state == ProcActive)
          error($sformatf("flush passed link %0d process %0d while it was active", link, q));
        model.entries[pid] = v;
        if (model.alt_valid[pid]) begin
          model.alt_entries[pid] = sbm_model::visit_entry(model.alt_entries[pid]);
          if (sbm_model::same_entry(model.alt_entries[pid], model.entries[pid]))
            model.alt_valid[pid] = 0;
        end
      end
    endfunction

    function void commit_burst(sbm_result r, int pid, longint d, bit either);
      int b;
      model.row_hits[r.row]++;
      if (r.visit_before) apply_visits(burst.link, burst.proc_id + 1);
      else if (either) model.ambiguous[burst.proc_id] = 1;
      if (r.freed >= 0) begin
        model.owner[r.freed]  = -1;
        model.locked[r.freed] = 0;
      end
      model.entries[pid] = r.entry;
      burst_abandoned = r.abandoned;
      if (!r.combined) begin
        flight = FlightNone;
        return;
      end

      b = r.entry.buffer;
      if (r.grant >= 0) model.owner[b] = pid;
      if (r.grant >= 0 || r.restart) model.alloc_cycle[b] = d;
      if (model.owner[b] != pid) error($sformatf("model: buffer %0d not owned by %0d", b, pid));
      model.locked[b] = 1;
      combine(b, r.first);
      combined++;
      job_buf = b;
      job_mask = r.entry.mask;
      staged_count = 0;
      foreach (staged[i]) staged[i] = 0;
      flight = FlightCombine;
    endfunction

    function void combine(int b, bit first);
      int n = enm_code::inc_length(burst.inc);
      for (int i = 0; i < n; i++) begin
        int p = enm_code::positions[burst.inc][i];
        int y = burst.llr[i];
        model.content[b][p] = first ? y : enm_code::saturate(model.content[b][p] + y, LlrMax);
      end
    endfunction

    function void answer(dec_hdr_t hdr);
      burst.answered = 1;
      burst.answer   = hdr;
      burst.decision = cycle;
      decisions++;
    endfunction

    // decode outcome
    function void decide_release(const ref sbm_sample_t s);
      int pid = burst.link * ProcsPerLink + burst.proc_id;
      entry_t options[$];
      int b;
      bit matched;
      dec_hdr_t first_hdr;
      bit have_first;
      longint c = cycle - 1;
      int max_tx;
      bit expired;

      options.push_back(model.entries[pid]);
      if (model.alt_valid[pid]) options.push_back(model.alt_entries[pid]);
      b = options[0].buffer;
      if (options[0].state != ProcActive || b < 0 || model.owner[b] != pid || !model.locked[b]) begin
        error($sformatf("model: release of %s without its locked buffer", burst.describe()));
        flight = FlightNone;
        answer(s.event_hdr);
        return;
      end
      max_tx  = model.max_tx.at(c);
      expired = model.reached(b, c);

      foreach (options[i]) begin
        entry_t e = options[i];
        dec_hdr_t hdr = '0;
        outcome_e outcome;
        hdr.link = burst.link[LinkW-1:0];
        hdr.proc_id = burst.proc_id[ProcW-1:0];
        hdr.seq = e.seq[SeqW-1:0];
        hdr.count = e.count[CountW-1:0];
        hdr.abandoned = burst_abandoned;
        if (release_pass) begin
          hdr.dtype = DecAck;
          hdr.rank = release_rank[RankW-1:0];
          hdr.expired = expired;
          outcome = OutPass;
          e = sbm_model::idle_entry();
          e.record_valid = 1;
          e.record_seq = options[i].seq;
        end else if (e.count >= max_tx || expired) begin
          hdr.dtype = DecFail;
          hdr.expired = expired;
          outcome = expired && e.count < max_tx ? OutFailExpired : OutFailMax;
          e = sbm_model::idle_entry();
        end else begin
          int named = sbm_model::next_named(e);
          hdr.dtype = DecNack;
          hdr.next_inc = named[IncW-1:0];
          outcome = &e.mask ? OutNackRepeat : OutNack;
          e.last_named = named;
        end
        if (!have_first) begin
          first_hdr  = hdr;
          have_first = 1;
        end
        if (!matched && s.event_valid && s.event_hdr == hdr) begin
          matched = 1;
          model.outcome_hits[outcome]++;
          model.entries[pid] = e;
        end
      end

      if (!matched) begin
        error($sformatf(
              "%s: outcome %s, expected %s",
              burst.describe(),
              s.event_valid ? header_text(
                  s.event_hdr
              ) : "none",
              header_text(
                  first_hdr
              )
              ));
      end
      model.alt_valid[pid] = 0;
      if (model.entries[pid].state == ProcActive) begin
        model.locked[b] = 0;
      end else begin
        model.owner[b]  = -1;
        model.locked[b] = 0;
      end
      flight = FlightNone;
      answer(s.event_hdr);
    endfunction

    // timeouts and flush steps
    function void other_event(const ref sbm_sample_t s);
      dec_hdr_t hdr = s.event_hdr;
      int link = hdr.link;
      int proc_id = hdr.proc_id;
      int pid = link * ProcsPerLink + proc_id;
      entry_t e = model.entries[pid];
      int b = e.buffer;
      dec_hdr_t expected = '0;

      expected.link = hdr.link;
      expected.proc_id = hdr.proc_id;
      expected.seq = e.seq[SeqW-1:0];

      if (hdr.dtype == DecTimeout) begin
        expected.dtype = DecTimeout;
        if (e.state != ProcActive || b < 0 || model.owner[b] != pid) begin
          error($sformatf("TIMEOUT for link %0d process %0d, which holds no buffer", link, proc_id
                ));
          return;
        end
        if (model.locked[b])
          error($sformatf(
                "TIMEOUT for link %0d process %0d while its buffer %0d is locked", link, proc_id, b
                ));
        else if (!model.reached(b, cycle - 1))
          error($sformatf(
                "TIMEOUT for link %0d process %0d decided at age %0d of lifetime %0d",
                link,
                proc_id,
                model.age(
                    b, cycle - 2
                ),
                model.lifetime.at(
                    cycle - 2
                )
                ));
        if (hdr != expected)
          error($sformatf("TIMEOUT header %s, expected %s", header_text(hdr), header_text(expected)
                ));
        model.owner[b] = -1;
        model.locked[b] = 0;
        model.entries[pid] = sbm_model::idle_entry();
        model.alt_valid[pid] = 0;
        timeouts++;

      end else if (hdr.dtype == DecNone) begin
        expected.abandoned = 1;
        expected.count = hdr.count;
        if (!model.flush_active || link != model.flush_link) begin
          error($sformatf("flush event for link %0d process %0d without a flush", link, proc_id));
          return;
        end
        if (e.state != ProcActive || b < 0 || model.owner[b] != pid) begin
          error($sformatf(
                "flush event for link %0d process %0d, which holds no buffer", link, proc_id));
          return;
        end
        if (model.visited[proc_id])
          error($sformatf("flush visited link %0d process %0d twice", link, proc_id));
        if (model.locked[b])
          error($sformatf(
                "flush freed the locked buffer %0d of link %0d process %0d", b, link, proc_id));
        if (hdr != expected)
          error($sformatf("flush event %s, expected %s", header_text(hdr), header_text(expected)));
        apply_visits(link, proc_id);
        model.owner[b] = -1;
        model.locked[b] = 0;
        model.entries[pid] = sbm_model::visit_entry(e);
        model.alt_valid[pid] = 0;
        model.visited[proc_id] = 1;
        flush_frees++;

      end else begin
        error($sformatf("event %s with no operation to answer", header_text(hdr)));
      end
    endfunction

    function void flush_state(const ref sbm_sample_t s);
      if (model.flush_active) begin
        if (s.flush_busy) begin
          model.flush_seen_busy = 1;
        end else if (model.flush_seen_busy) begin
          apply_visits(model.flush_link, ProcsPerLink);
          model.flush_active = 0;
        end else if (cycle > model.flush_start + 4) begin
          error("flush_busy did not rise after a flush start");
          model.flush_active = 0;
        end
      end else if (s.flush_busy && !s.flush_start && cycle > model.flush_start + 4) begin
        error("flush_busy high without a flush");
      end
      if (s.flush_start && !model.flush_active && !s.flush_busy) begin
        model.flush_active = 1;
        model.flush_link = s.flush_link;
        model.flush_start = cycle;
        model.flush_seen_busy = 0;
        foreach (model.visited[q]) begin
          model.visited[q]   = 0;
          model.ambiguous[q] = 0;
        end
      end
    endfunction

    // staging reads and the bank release
    function void staging(const ref sbm_sample_t s);
      if (s.rd_en) begin
        if (flight != FlightCombine || bank_freed) begin
          error($sformatf(
                "staging read of bank %0d index %0d outside a combine", s.rd_bank, s.rd_index));
        end else if (s.rd_bank != burst.bank || s.rd_index >= burst.llr.size()) begin
          error($sformatf(
                "%s: staging read of bank %0d index %0d", burst.describe(), s.rd_bank, s.rd_index));
        end else if (!staged[s.rd_index]) begin
          staged[s.rd_index] = 1;
          staged_count++;
        end
      end
      if (s.bank_free) begin
        if (bank_burst == null || bank_freed) error("bank_free with no bank held");
        bank_freed = 1;
      end
    endfunction

    function void take_descriptor(const ref sbm_sample_t s);
      if (flight != FlightNone) error("descriptor taken while a burst is in flight");
      if (presented == null) begin
        error("descriptor taken that was never presented");
        return;
      end
      burst = presented;
      presented = null;
      if (s.desc_link != burst.link || s.desc_proc != burst.proc_id || s.desc_seq != burst.seq ||
          s.desc_inc != burst.inc || s.desc_erased != burst.erased || s.desc_bank != burst.bank)
        error($sformatf("%s: descriptor fields changed before the handshake", burst.describe()));
      if (!bank_freed) error("descriptor taken before the previous bank was freed");
      burst.handshake = cycle;
      bank_burst = burst;
      bank_freed = 0;
      flight = FlightDecide;
    endfunction

    function void job_port(const ref sbm_sample_t s);
      if (s.job_valid && flight == FlightCombine) begin
        if (s.job_buf != job_buf || s.job_mask != job_mask)
          error($sformatf(
                "%s: job buffer %0d mask %05b, expected buffer %0d mask %05b",
                burst.describe(),
                s.job_buf,
                s.job_mask,
                job_buf,
                job_mask
                ));
        if (!bank_freed)
          error($sformatf("%s: job offered before the bank was freed", burst.describe()));
        if (staged_count != burst.llr.size())
          error($sformatf(
                "%s: %0d of %0d staged elements read",
                burst.describe(),
                staged_count,
                burst.llr.size()
                ));
        if (cycle > burst.handshake + 3 + CombineCycles[burst.inc] + 4)
          error(
              $sformatf(
              "%s: job %0d cycles after the decision", burst.describe(), cycle - burst.handshake - 3
              ));
        flight = FlightJob;
      end else if (s.job_valid && flight != FlightJob) begin
        error("job offered with no combined burst");
      end
      if (s.job_valid && s.job_ready && flight == FlightJob) begin
        flight = FlightDecode;
      end
    endfunction

    // soft-buffer words against the model's buffer, for the owner's received increments
    function void soft_port(const ref sbm_sample_t s);
      if (s.req_valid && s.req_ready) begin
        read_addr.push_back(s.req_addr);
        read_cycle.push_back(cycle);
      end
      if (!s.rsp_valid) return;
      if (read_addr.size() == 0) begin
        error("soft-buffer response without a request");
        return;
      end
      begin
        int addr = read_addr.pop_front();
        longint asked = read_cycle.pop_front();
        int b = addr / WordsPerBuf;
        int w = addr % WordsPerBuf;
        int pid = b < NumBufs ? model.owner[b] : -1;
        bit any = 0;
        if (cycle != asked + RamRdLatency)
          error($sformatf(
                "soft-buffer word %0d returned %0d cycles after its request", addr, cycle - asked));
        if (pid < 0 || model.entries[pid].state != ProcActive || model.entries[pid].buffer != b)
          return;
        for (int i = 0; i < LlrsPerWord; i++) begin
          int p = w * LlrsPerWord + i;
          logic signed [LlrW-1:0] seen;
          if (p >= NumPositions) break;
          if (!model.entries[pid].mask[enm_code::inc_of_position(p)]) continue;
          seen = s.rsp_data[LlrW*i+:LlrW];
          any  = 1;
          llrs_checked++;
          if ($isunknown(seen) || int'(seen) != model.content[b][p]) begin
            error($sformatf(
                  "buffer %0d position %0d (inc %0d) holds %0d, expected %0d",
                  b,
                  p,
                  enm_code::inc_of_position(
                      p
                  ),
                  seen,
                  model.content[b][p]
                  ));
          end
        end
        if (any) begin
          words_checked++;
          if (s.rsp_data[SoftWordW-1:LlrsPerWord*LlrW] !== '0)
            error(
                $sformatf(
                "buffer %0d word %0d spare bits %h", b, w, s.rsp_data[SoftWordW-1:LlrsPerWord*LlrW]
                ));
        end
      end
    endfunction

    function void admission(const ref sbm_sample_t s);
      if (s.admit && (flight != FlightNone || s.desc_valid || !s.room || s.event_valid))
        error($sformatf(
              "admit high with %s",
              flight != FlightNone ? "a burst in flight" :
                                               s.desc_valid ? "a descriptor waiting" :
                                               !s.room ? "no room" : "an event sent"
              ));
    endfunction

    // a descriptor issues at most three cycles after it is presented to an idle manager, and a
    // release as soon as it is offered, because nothing else of its process can be in the pipeline
    function void waits(const ref sbm_sample_t s);
      if (s.desc_valid && !s.desc_ready && flight == FlightNone) begin
        if (desc_wait_since < 0) desc_wait_since = cycle;
        else if (cycle - desc_wait_since == 3)
          error("descriptor presented to an idle manager not taken within three cycles");
      end else begin
        desc_wait_since = -1;
      end
      if (s.release_valid && !s.release_ready) begin
        if (release_wait_since < 0) release_wait_since = cycle;
        else if (cycle - release_wait_since == ReleaseWait)
          error($sformatf("release offered and not taken for %0d cycles", ReleaseWait));
      end else begin
        release_wait_since = -1;
      end
    endfunction

    // a buffer past its lifetime and unlocked is freed within the bound
    function void timeouts_due();
      for (int b = 0; b < NumBufs; b++) begin
        if (model.owner[b] >= 0 && !model.locked[b] && model.reached(b, cycle)) begin
          if (due_since[b] < 0) due_since[b] = cycle;
          else if (cycle - due_since[b] == TimeoutBound)
            error($sformatf(
                  "buffer %0d past its lifetime and not freed after %0d cycles", b, TimeoutBound));
        end else begin
          due_since[b] = -1;
        end
      end
    endfunction

    // pool_used changes in the cycle after the decision, with its event
    function void pool_check(const ref sbm_sample_t s);
      int n = model.allocated();
      if (s.pool_used == n) begin
        pool_reported = 0;
      end else if (!pool_reported) begin
        error($sformatf("pool_used %0d, model holds %0d buffers", s.pool_used, n));
        pool_reported = 1;
      end
    endfunction

    // a buffer other than the job's with received increments, or -1
    function int other_buffer(int job_buffer);
      int candidates[$];
      for (int b = 0; b < NumBufs; b++) begin
        int pid = model.owner[b];
        if (b != job_buffer && pid >= 0 && !model.locked[b] &&
            model.entries[pid].state == ProcActive)
          candidates.push_back(b);
      end
      if (candidates.size() == 0) return -1;
      return candidates[$urandom_range(candidates.size()-1)];
    endfunction
  endclass

  // ingest stand-in: descriptors after admission and the two staging banks
  class sbm_ingest;
    sbm_burst queue[$];
    int stage[NumStageBanks][StageDepth];
    bit bank_busy[NumStageBanks];
    int bank_order[$];
    longint admit_cycle = -1;
    longint last_handshake = -1;
    int next_id;

    bit desc_valid;
    int desc_link;
    int desc_proc;
    int desc_seq;
    int desc_inc;
    bit desc_erased;
    int desc_bank;
    bit read_q1;
    int data_q1;
    int rd_data;

    function void reset();
      queue.delete();
      bank_order.delete();
      foreach (bank_busy[i]) bank_busy[i] = 0;
      admit_cycle = -1;
      last_handshake = -1;
      desc_valid = 0;
      read_q1 = 0;
      data_q1 = 0;
      rd_data = 0;
    endfunction

    function void push(sbm_burst b);
      b.id = next_id++;
      queue.push_back(b);
    endfunction

    function bit idle();
      return queue.size() == 0 && !desc_valid;
    endfunction

    function void step(const ref sbm_sample_t s, input sbm_scoreboard sb);
      // staging data RamRdLatency cycles after the read
      rd_data = read_q1 ? data_q1 : int'($urandom_range(2 * LlrMax)) - LlrMax;
      read_q1 = s.rd_en;
      data_q1 = s.rd_en ? stage[s.rd_bank][s.rd_index] : 0;

      if (s.bank_free && bank_order.size() > 0) bank_busy[bank_order.pop_front()] = 0;
      if (desc_valid && s.desc_ready) begin
        desc_valid = 0;
        last_handshake = s.cycle;
      end
      if (s.admit && admit_cycle <= last_handshake) admit_cycle = s.cycle;

      if (!desc_valid && queue.size() > 0) begin
        sbm_burst b = queue[0];
        bit go;
        int bank = -1;
        if (b.present_cycle >= 0) go = s.cycle + 1 >= b.present_cycle;
        else go = admit_cycle > last_handshake && s.cycle >= admit_cycle + b.present_delay;
        for (int i = 0; i < NumStageBanks; i++) begin
          if (!bank_busy[i] && bank < 0) bank = i;
        end
        if (go && bank >= 0) begin
          void'(queue.pop_front());
          b.bank = bank;
          foreach (b.llr[i]) stage[bank][i] = b.llr[i];
          bank_busy[bank] = 1;
          bank_order.push_back(bank);
          desc_valid = 1;
          desc_link = b.link;
          desc_proc = b.proc_id;
          desc_seq = b.seq;
          desc_inc = b.inc;
          desc_erased = b.erased;
          desc_bank = bank;
          sb.presented = b;
        end
      end
    endfunction
  endclass

  // decoder stand-in: job handshake, then every word of the job's buffer and sometimes another's
  class sbm_decoder;
    bit ready;
    bit req_valid;
    int req_addr;
    int job_wait = -1;
    bit reading;
    int read_queue[$];
    int outstanding;
    int gap_percent = 10;
    bit read_words = 1;
    longint reads_done = -1;

    function void reset();
      ready = 0;
      req_valid = 0;
      req_addr = 0;
      job_wait = -1;
      reading = 0;
      read_queue.delete();
      outstanding = 0;
      reads_done  = -1;
    endfunction

    function bit idle();
      return !reading && !ready && job_wait < 0;
    endfunction

    function void queue_buffer(int b);
      for (int w = 0; w < WordsUsed; w++) read_queue.push_back(b * WordsPerBuf + w);
    endfunction

    function void step(const ref sbm_sample_t s, input sbm_scoreboard sb);
      if (s.rsp_valid) outstanding--;
      if (s.req_valid && s.req_ready) begin
        outstanding++;
        req_valid = 0;
      end

      if (s.job_valid && s.job_ready) begin
        ready = 0;
        job_wait = -1;
        reading = 1;
        reads_done = -1;
        if (read_words) queue_buffer(s.job_buf);
        if (read_words && sb.burst != null && sb.burst.read_other) begin
          int other = sb.other_buffer(s.job_buf);
          if (other >= 0) queue_buffer(other);
        end
      end else if (s.job_valid && !ready) begin
        if (job_wait < 0) job_wait = sb.burst != null ? sb.burst.job_delay : 0;
        if (job_wait == 0) ready = 1;
        else job_wait--;
      end

      if (!req_valid && read_queue.size() > 0 && $urandom_range(99) >= gap_percent) begin
        req_valid = 1;
        req_addr  = read_queue.pop_front();
      end

      if (reading && read_queue.size() == 0 && !req_valid && outstanding == 0) begin
        reading = 0;
        reads_done = s.cycle;
      end
    endfunction
  endclass

  // feedback stand-in: the outcome of the decode, at the delay the burst names
  class sbm_feedback;
    bit valid;
    bit pass;
    int rank;
    longint due = -1;

    function void reset();
      valid = 0;
      pass  = 0;
      rank  = 0;
      due   = -1;
    endfunction

    function void step(const ref sbm_sample_t s, input sbm_scoreboard sb,
                       input sbm_decoder decoder);
      if (valid && s.release_ready) valid = 0;
      if (decoder.reads_done == s.cycle && sb.burst != null) begin
        due = s.cycle + 1 + sb.burst.release_delay;
        if (sb.burst.release_cycle > due) due = sb.burst.release_cycle;
      end
      if (!valid && due >= 0 && s.cycle + 1 >= due) begin
        valid = 1;
        pass  = sb.burst.pass;
        rank  = sb.burst.rank;
        due   = -1;
      end
    endfunction
  endclass

  // control stand-in: configuration, timebase, flush and output room
  class sbm_control;
    int max_tx = MaxTxReset;
    int lifetime = LifetimeReset;
    int share = ShareReset;
    int tick_period = 0;
    int tick_phase;
    longint tick_at[$];
    longint flush_at = -1;
    int flush_link_next;
    longint write_at = -1;
    int write_max_tx;
    int write_share;
    int room_drop_percent = 0;
    int room_low_left;

    bit tick;
    bit flush_start;
    int flush_link;
    bit room = 1;

    function void reset();
      tick = 0;
      flush_start = 0;
      flush_at = -1;
      write_at = -1;
      tick_at.delete();
      room = 1;
      room_low_left = 0;
    endfunction

    function void step(const ref sbm_sample_t s);
      longint next = s.cycle + 1;
      tick = 0;
      if (tick_period > 0) begin
        tick_phase++;
        if (tick_phase >= tick_period) begin
          tick_phase = 0;
          tick = 1;
        end
      end
      while (tick_at.size() > 0 && tick_at[0] < next) void'(tick_at.pop_front());
      if (tick_at.size() > 0 && tick_at[0] == next) begin
        tick = 1;
        void'(tick_at.pop_front());
      end

      if (write_at == next) begin
        max_tx = write_max_tx;
        share  = write_share;
      end

      flush_start = flush_at == next;
      if (flush_start) flush_link = flush_link_next;

      if (room_low_left > 0) begin
        room_low_left--;
        room = 0;
      end else if ($urandom_range(999) < room_drop_percent) begin
        room_low_left = $urandom_range(30);
        room = 0;
      end else begin
        room = 1;
      end
    endfunction
  endclass

endpackage
