module tb_decoder;
  import enm_pkg::*;
  import dec_tb_pkg::*;

  localparam longint DecodeBudget = 27000;

  // cycle budget of the decode steps, with a soft-buffer port that is always ready
  localparam longint TakeToForward = 1;
  localparam longint ForwardPass = 4225;
  localparam longint ForwardToTrace = 1;
  localparam longint TraceFirst = 4037;
  localparam longint TraceLater = 4257;
  localparam int TraceLaterStep = 1052;
  localparam longint CyclesPerStep = 4;
  localparam int HeldSteps = 2 * WindowSteps;
  localparam longint HeldTraceExtra = 5;
  localparam longint NodeToWord = 5;
  localparam longint WordSpan = 32;
  localparam longint VerdictToTrace = 1;
  localparam longint VerdictToReady = 1;
  localparam longint JobTimeout = 60000;
  localparam int LastWord = CandWords - 1;
  localparam int SharedNodeMin = 4;

  // 96 MHz
  logic clk = 1'b0;
  always #5208 clk = ~clk;

  logic   rst_n = 1'b0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  enm_trace_if trace ();
  enm_soft_rd_if soft_rd ();
  enm_job_if job ();
  enm_cand_if cand ();

  enm_vit_core vit_core (
      .clk(clk),
      .rst_n(rst_n),
      .trace(trace.core),
      .soft_rd(soft_rd.reader)
  );

  enm_list list_ext (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job.decoder),
      .trace(trace.list),
      .cand (cand.list)
  );

  // settings
  string test_name = "";
  int stall_percent = 10;
  int first_stall_max = 0;
  int verdict_delay_max = 4;
  int gap_max = 20;
  longint deadline = 20000;

  int error_count = 0;

  function automatic void tb_error(string message);
    error_count++;
    if (error_count <= 40) $display("[%0d] ERROR %s", cycle, message);
  endfunction

  // soft-buffer ram behind the manager's port
  logic [SoftWordW-1:0] soft_mem[SoftWords];
  logic read_valid_q1 = 1'b0;
  logic read_valid_q2 = 1'b0;
  logic [SoftWordW-1:0] read_data_q1 = '0;
  logic [SoftWordW-1:0] read_data_q2 = '0;
  int stall_left = 0;
  int first_left = 0;
  longint stall_cycles = 0;

  initial soft_rd.req_ready = 1'b0;
  assign soft_rd.rsp_valid = read_valid_q2;
  assign soft_rd.rsp_data  = read_data_q2;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q1 <= 1'b0;
      read_valid_q2 <= 1'b0;
    end else begin
      logic taken;
      taken = soft_rd.req_valid && soft_rd.req_ready;
      read_valid_q1 <= taken;
      read_data_q1  <= {$urandom, $urandom};
      if (taken && int'(soft_rd.req_addr) < SoftWords) read_data_q1 <= soft_mem[soft_rd.req_addr];
      read_valid_q2 <= read_valid_q1;
      read_data_q2  <= read_valid_q1 ? read_data_q1 : {$urandom, $urandom};
    end

    // the first read of a forward pass or trace is refused while nothing else is in flight
    if (first_stall_max > 0 && rst_n && (trace.fwd_start || trace.trace_start) && trace.idle)
      first_left = $urandom_range(first_stall_max, 1);

    // ready drops in short random runs
    if (first_left > 0) begin
      if (soft_rd.req_valid && !soft_rd.req_ready) first_left--;
      soft_rd.req_ready <= first_left == 0;
    end else if (stall_left > 0) begin
      stall_left--;
      soft_rd.req_ready <= 1'b0;
    end else if ($urandom_range(99) < stall_percent) begin
      stall_left = $urandom_range(7);
      soft_rd.req_ready <= 1'b0;
    end else begin
      soft_rd.req_ready <= 1'b1;
    end
  end

  // crc check of the feedback unit
  cand_words_t stand_words;
  bit verdict_pending = 1'b0;
  bit verdict_value = 1'b0;
  bit verdict_final = 1'b0;
  int final_verdicts_driven = 0;
  int verdict_timer = 0;

  initial begin
    cand.crc_valid = 1'b0;
    cand.crc_pass  = 1'b0;
  end

  always @(posedge clk) begin
    cand.crc_valid <= 1'b0;
    cand.crc_pass  <= 1'($urandom);
    if (!rst_n) begin
      verdict_pending = 1'b0;
    end else begin
      if (cand.word_valid && int'(cand.word_index) < CandWords)
        stand_words[cand.word_index] = cand.word_data;
      if (cand.word_valid && cand.word_last) begin
        if (verdict_pending)
          tb_error("candidate ended while the verdict of the previous one was due");
        verdict_pending = 1'b1;
        verdict_value   = crc_passes(stand_words);
        verdict_final   = cand.final_cand;
        verdict_timer   = $urandom_range(verdict_delay_max);
      end
      if (verdict_pending) begin
        if (verdict_timer == 0) begin
          cand.crc_valid <= 1'b1;
          cand.crc_pass  <= verdict_value;
          verdict_pending = 1'b0;
          if (verdict_value || verdict_final) final_verdicts_driven++;
        end else begin
          verdict_timer--;
        end
      end
    end
  end

  // job under check
  dec_frame frame_now;
  dec_expect expect_now;
  dec_trellis trellis_now;
  dec_frame frame_offered;
  dec_expect expect_offered;
  dec_trellis trellis_offered;
  bit job_active = 1'b0;
  bit job_final = 1'b0;
  longint accept_cycle;
  longint final_cycle = 0;
  longint step_cycle;
  longint step_stalls;
  longint allowed_cycles;
  longint budget_cycles;
  bit offer_waited = 1'b0;
  bit fwd_held;
  longint accept_stalls;
  longint decode_cycles;
  longint job_stalls;
  longint max_decode_cycles = 0;
  bit fwd_started;
  bit fwd_finished;
  int traces_started;
  int traces_finished;
  bit tracing;
  int node_step_next;
  logic [StateW-1:0] node_state_next;
  int cands_done;
  int word_next;
  int verdicts;
  int fails;
  bit outcome_pass;
  int outcome_rank;
  cand_words_t words_seen;
  cand_words_t presented[ListSize];
  bit cand_shared[ListSize];
  bit cand_ok;

  // counts over the test
  int jobs_done = 0;
  int jobs_passed = 0;
  int rank_count[ListSize + 1] = '{default: 0};
  int mismatch_jobs = 0;
  int cover_window_first = 0;
  int cover_window_last = 0;
  int cover_low_trace = 0;
  int cover_top_trace = 0;
  longint min_budget_slack = JobTimeout;
  longint max_forward = 0;
  longint max_trace_first = 0;
  longint max_trace_later = 0;
  int early_offers = 0;
  longint offer_wait_cycles = 0;
  int later_paths = 0;
  int repeated_nodes = 0;
  int repeated_jobs = 0;
  int repeated_starts = 0;
  logic [StepW-1:0] start_steps[ListSize];
  logic [StateW-1:0] start_states[ListSize];
  int shared_presented = 0;
  int shared_delivered = 0;
  int combined_positions = 0;
  int unsaturated_positions = 0;

  function automatic void start_job_check();
    frame_now = frame_offered;
    expect_now = expect_offered;
    trellis_now = trellis_offered;
    job_active = 1'b1;
    job_final = 1'b0;
    accept_cycle = cycle;
    accept_stalls = stall_cycles;
    step_cycle = cycle;
    step_stalls = stall_cycles;
    allowed_cycles = 0;
    fwd_held = 1'b1;
    fwd_started = 1'b0;
    fwd_finished = 1'b0;
    traces_started = 0;
    traces_finished = 0;
    tracing = 1'b0;
    cands_done = 0;
    cand_shared = '{default: 1'b0};
    word_next = 0;
    verdicts = 0;
    fails = 0;
    cand_ok = 1'b1;
  endfunction

  function automatic bit model_bit(int path, int step);
    if (step >= InfoBits) return 1'b0;
    return expect_now.words[path][step/WordW][step%WordW];
  endfunction

  // state (u_t .. u_t-5) of the model's path
  function automatic logic [StateW-1:0] model_state(int path, int step);
    logic [StateW-1:0] state;
    for (int i = 0; i < StateW; i++)
    state[StateW-1-i] = step >= i ? model_bit(path, step - i) : 1'b0;
    return state;
  endfunction

  // state at a step of a presented candidate, whose tail bits are zero
  function automatic logic [StateW-1:0] presented_state(int path, int step);
    logic [StateW-1:0] state;
    for (int i = 0; i < StateW; i++) begin
      int bit_step = step - i;
      state[StateW-1-i] = bit_step >= 0 && bit_step < InfoBits
          ? presented[path][bit_step/WordW][bit_step%WordW] : 1'b0;
    end
    return state;
  endfunction

  // every candidate a different path, and the ones that start on an earlier candidate's node
  function automatic void check_distinct();
    int k = cands_done;
    int step = int'(start_steps[k]) + 1;
    logic [StateW-1:0] state;
    presented[k] = words_seen;
    for (int j = 0; j < k; j++) begin
      if (presented[j] == words_seen)
        tb_error($sformatf("%s: candidate %0d repeats candidate %0d", job_tag(), k + 1, j + 1));
    end
    state = presented_state(k, step);
    for (int j = 1; j < k; j++) begin
      if (int'(start_steps[j]) + 1 == step && presented_state(j, step) == state) begin
        cand_shared[k] = 1'b1;
        shared_presented++;
        break;
      end
    end
  endfunction

  function automatic string job_tag();
    return $sformatf("%s buf %0d mask %05b", frame_now.label, frame_now.buf_id, frame_now.mask);
  endfunction

  // one step of the decode against its budget figure, plus the reads refused meanwhile
  function automatic longint budget_step(string name, longint figure);
    longint taken = cycle - step_cycle;
    longint refused = stall_cycles - step_stalls;
    if (taken > figure + refused)
      tb_error($sformatf(
               "%s: %s took %0d cycles, budget %0d with %0d refused",
               job_tag(),
               name,
               taken,
               figure + refused,
               refused
               ));
    allowed_cycles += figure;
    step_cycle  = cycle;
    step_stalls = stall_cycles;
    return taken - refused;
  endfunction

  // a later trace follows a full one, which leaves windows 1 and 0 in the banks
  function automatic longint later_trace_budget(int start_step);
    if (start_step < HeldSteps) return longint'(start_step) + HeldTraceExtra;
    return TraceLater - CyclesPerStep * (longint'(TraceLaterStep) - longint'(start_step));
  endfunction

  // the testbench's own verdict delay counts in full
  function automatic void verdict_step();
    allowed_cycles += cycle - step_cycle;
    step_cycle  = cycle;
    step_stalls = stall_cycles;
  endfunction

  int jobs_taken = 0;

  // monitors of the job, trace and candidate interfaces
  always @(posedge clk) begin
    if (!rst_n) begin
      job_active = 1'b0;
      tracing = 1'b0;
      offer_waited = 1'b0;
    end else begin
      bit busy;
      busy = job_active && !job_final;
      if (busy && soft_rd.req_valid && !soft_rd.req_ready) stall_cycles++;

      if (busy && job.valid && !offer_waited) begin
        offer_waited = 1'b1;
        early_offers++;
      end
      if (busy && job.valid) offer_wait_cycles++;

      if (job.valid && job.ready) begin
        if (busy) tb_error("decoder took a job while one was running");
        else if (frame_offered == null) tb_error("job taken with no frame loaded");
        else begin
          if (offer_waited && cycle != final_cycle + VerdictToReady)
            tb_error($sformatf(
                     "job offered during a decode taken %0d cycles after the final verdict",
                     cycle - final_cycle
                     ));
          start_job_check();
        end
        offer_waited = 1'b0;
        jobs_taken++;
      end

      if (busy && fwd_started && fwd_held
          && (int'(trace.fwd_buf) != frame_now.buf_id || int'(trace.fwd_mask) != frame_now.mask)) begin
        tb_error($sformatf(
                 "%s: forward buffer and mask changed to %0d %05b during the decode",
                 job_tag(),
                 trace.fwd_buf,
                 trace.fwd_mask
                 ));
        fwd_held = 1'b0;
      end

      if (soft_rd.req_valid && soft_rd.req_ready) begin
        if (!busy)
          tb_error($sformatf("soft-buffer read of word %0d outside a decode", soft_rd.req_addr));
        else if (int'(soft_rd.req_addr) < WordsPerBuf * frame_now.buf_id
                 || int'(soft_rd.req_addr) >= WordsPerBuf * frame_now.buf_id + WordsUsed)
          tb_error(
              $sformatf(
              "soft-buffer read of word %0d outside buffer %0d", soft_rd.req_addr, frame_now.buf_id
              ));
      end

      if (trace.fwd_start && trace.idle) begin
        if (!busy) tb_error("forward pass started outside a decode");
        else if (fwd_started) tb_error("second forward pass in one decode");
        else begin
          fwd_started = 1'b1;
          void'(budget_step("job to forward start", TakeToForward));
          if (int'(trace.fwd_buf) != frame_now.buf_id || int'(trace.fwd_mask) != frame_now.mask)
            tb_error($sformatf(
                     "forward pass on buffer %0d mask %05b, job has %0d %05b",
                     trace.fwd_buf,
                     trace.fwd_mask,
                     frame_now.buf_id,
                     frame_now.mask
                     ));
        end
      end

      if (trace.fwd_done) begin
        if (!busy || !fwd_started || fwd_finished) tb_error("unexpected forward pass done");
        else begin
          longint net;
          net = budget_step("forward pass", ForwardPass);
          if (net > max_forward) max_forward = net;
        end
        fwd_finished = 1'b1;
      end

      if (trace.trace_start && trace.idle) begin
        int expected_step;
        if (!busy) tb_error("trace started outside a decode");
        else if (!fwd_finished) tb_error("trace started before the forward pass was done");
        else if (tracing) tb_error("trace started during a trace");
        else if (traces_started >= ListSize) tb_error("more than four traces in one decode");
        else if (traces_started > fails)
          tb_error($sformatf(
                   "path %0d traced before path %0d failed", traces_started + 1, traces_started));
        else begin
          expected_step = traces_started == 0 ? NumSteps - 1 : expect_now.div_step[traces_started] - 1;
          if (traces_started == 0 && trace.trace_state != 0)
            tb_error($sformatf("path 1 traced from state %0d", trace.trace_state));
          if (traces_started < expect_now.paths && int'(trace.trace_step) != expected_step)
            tb_error($sformatf(
                     "%s: path %0d traced from step %0d, model from %0d",
                     job_tag(),
                     traces_started + 1,
                     trace.trace_step,
                     expected_step
                     ));
          if (traces_started > 0) begin
            if (trace.trace_step % WindowSteps == 0) cover_window_first++;
            if (trace.trace_step % WindowSteps == WindowSteps - 1) cover_window_last++;
            if (trace.trace_step < WindowSteps) cover_low_trace++;
            if (trace.trace_step >= NumSteps - WindowSteps) cover_top_trace++;
          end
          if (traces_started == 0)
            void'(budget_step("forward done to trace start", ForwardToTrace));
          else void'(budget_step("failing verdict to trace start", VerdictToTrace));
          start_steps[traces_started]  = trace.trace_step;
          start_states[traces_started] = trace.trace_state;
          for (int k = 1; k < traces_started; k++) begin
            if (start_steps[k] == trace.trace_step && start_states[k] == trace.trace_state) begin
              repeated_starts++;
              break;
            end
          end
          tracing = 1'b1;
          node_step_next = int'(trace.trace_step);
          node_state_next = trace.trace_state;
          traces_started++;
        end
      end

      if (trace.node_valid) begin
        if (!busy || !tracing) tb_error("node outside a trace");
        else begin
          int path;
          path = traces_started - 1;
          if (int'(trace.node_step) != node_step_next || trace.node_state != node_state_next) begin
            if (cand_ok)
              tb_error($sformatf(
                       "%s: path %0d node (%0d, %0d), expected (%0d, %0d)",
                       job_tag(),
                       path + 1,
                       trace.node_step,
                       trace.node_state,
                       node_step_next,
                       node_state_next
                       ));
            cand_ok = 1'b0;
          end else if (path < expect_now.paths && trace.node_state != model_state(
                  path, int'(trace.node_step)
              )) begin
            if (cand_ok)
              tb_error($sformatf(
                       "%s: path %0d state of step %0d is %0d, model %0d",
                       job_tag(),
                       path + 1,
                       trace.node_step,
                       trace.node_state,
                       model_state(
                           path, int'(trace.node_step)
                       )
                       ));
            cand_ok = 1'b0;
          end else if (trace.node_dec != trellis_now.decision[trace.node_step][trace.node_state]
                       || trace.node_diff != trellis_now.diff[trace.node_step][trace.node_state]) begin
            if (cand_ok)
              tb_error($sformatf(
                       "%s: node (%0d, %0d) has decision %0d difference %0d, forward pass %0d %0d",
                       job_tag(),
                       trace.node_step,
                       trace.node_state,
                       trace.node_dec,
                       trace.node_diff,
                       trellis_now.decision[trace.node_step][trace.node_state],
                       trellis_now.diff[trace.node_step][trace.node_state]
                       ));
            cand_ok = 1'b0;
          end
          if (trace.node_last != (trace.node_step == 0))
            tb_error($sformatf("node_last on step %0d", trace.node_step));
          node_step_next  = int'(trace.node_step) - 1;
          node_state_next = {trace.node_state[StateW-2:0], trace.node_dec};
          if (trace.node_last) begin
            longint net;
            if (path == 0) begin
              net = budget_step("trace of path 1", TraceFirst);
              if (net > max_trace_first) max_trace_first = net;
            end else begin
              net = budget_step(
                $sformatf(
                    "trace of path %0d from step %0d", path + 1, start_steps[path]
                ),
                later_trace_budget(
                  int'(start_steps[path]))
              );
              if (net > max_trace_later) max_trace_later = net;
            end
            tracing = 1'b0;
            traces_finished++;
          end
        end
      end

      if (cand.word_valid) begin
        if (!busy) tb_error("candidate word outside a decode");
        else if (cands_done >= traces_finished)
          tb_error("candidate presented before its trace ended");
        else if (cands_done >= ListSize) tb_error("fifth candidate");
        else begin
          if (int'(cand.word_index) != word_next)
            tb_error($sformatf(
                     "candidate %0d word index %0d, expected %0d",
                     cands_done + 1,
                     cand.word_index,
                     word_next
                     ));
          if (cand.word_last != (word_next == LastWord))
            tb_error(
                $sformatf(
                "candidate %0d word_last %0d on word %0d", cands_done + 1, cand.word_last, word_next
                ));
          if (int'(cand.rank) != cands_done)
            tb_error($sformatf("candidate %0d carries rank field %0d", cands_done + 1, cand.rank));
          if (cand.final_cand != (cands_done == ListSize - 1))
            tb_error($sformatf("candidate %0d final_cand %0d", cands_done + 1, cand.final_cand));
          if (word_next < CandWords) words_seen[word_next] = cand.word_data;
          if (word_next == 0) void'(budget_step("last node to word 0", NodeToWord));
          if (word_next == LastWord) void'(budget_step("candidate words", WordSpan));
          if (word_next == LastWord) begin
            if (cands_done < expect_now.paths) begin
              int first_bad;
              first_bad = -1;
              for (int w = CandWords - 1; w >= 0; w--) begin
                if (words_seen[w] != expect_now.words[cands_done][w]) first_bad = w;
              end
              if (first_bad >= 0) begin
                tb_error($sformatf(
                         "%s: candidate %0d word %0d is %08h, model %08h",
                         job_tag(),
                         cands_done + 1,
                         first_bad,
                         words_seen[first_bad],
                         expect_now.words[cands_done][first_bad]
                         ));
                cand_ok = 1'b0;
              end
            end else begin
              tb_error($sformatf(
                       "%s: candidate %0d presented, model delivers at rank %0d",
                       job_tag(),
                       cands_done + 1,
                       expect_now.rank
                       ));
              cand_ok = 1'b0;
            end
            check_distinct();
            cands_done++;
            word_next = 0;
          end else begin
            word_next++;
          end
        end
      end

      if (cand.crc_valid && busy) begin
        int path;
        path = verdicts;
        verdicts++;
        verdict_step();
        if (path < expect_now.paths && cand_ok && int'(cand.crc_pass) != expect_now.crc_ok[path])
          tb_error($sformatf(
                   "crc check gives %0d on candidate %0d, model %0d",
                   cand.crc_pass,
                   path + 1,
                   expect_now.crc_ok[path]
                   ));
        if (!cand.crc_pass) fails++;
        if (cand.crc_pass && path < ListSize && cand_shared[path]) shared_delivered++;
        if (cand.crc_pass || path == ListSize - 1) begin
          job_final = 1'b1;
          outcome_pass = cand.crc_pass;
          outcome_rank = cand.crc_pass ? path + 1 : 0;
          final_cycle = cycle;
          job_stalls = stall_cycles - accept_stalls;
          decode_cycles = cycle - accept_cycle - job_stalls;
          budget_cycles = allowed_cycles + job_stalls;
          if (decode_cycles > max_decode_cycles) max_decode_cycles = decode_cycles;
          check_outcome();
        end
      end
    end
  end

  // interface rules
  assert property (@(posedge clk) disable iff (!rst_n) trace.fwd_start |-> trace.idle)
  else tb_error("forward pass start while the core is busy");

  assert property (@(posedge clk) disable iff (!rst_n) trace.trace_start |-> trace.idle)
  else tb_error("trace start while the core is busy");

  assert property (@(posedge clk) disable iff (!rst_n) !(trace.fwd_start && trace.trace_start))
  else tb_error("forward pass and trace started together");

  assert property (@(posedge clk) disable iff (!rst_n) job_active && !job_final |-> !job.ready)
  else tb_error("job ready during a decode");

  assert property (@(posedge clk) disable iff (!rst_n) job.valid && !job.ready |=> job.valid && $stable(
      {job.buf_id, job.mask}
  ))
  else tb_error("job driver dropped or changed a waiting offer");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        job.ready,
        soft_rd.req_valid,
        trace.fwd_start,
        trace.fwd_done,
        trace.trace_start,
        trace.node_valid,
        trace.idle,
        cand.word_valid
      }
  ))
  else tb_error("unknown handshake or strobe");

  assert property (@(posedge clk) disable iff (!rst_n) soft_rd.req_valid |-> !$isunknown(
      soft_rd.req_addr
  ))
  else tb_error("unknown soft-buffer address");

  assert property (@(posedge clk) disable iff (!rst_n) cand.word_valid |-> !$isunknown(
      {cand.word_data, cand.word_index, cand.word_last, cand.rank, cand.final_cand}
  ))
  else tb_error("unknown candidate word");

  assert property (@(posedge clk) disable iff (!rst_n) trace.node_valid |-> !$isunknown(
      {trace.node_step, trace.node_state, trace.node_dec, trace.node_diff, trace.node_last}
  ))
  else tb_error("unknown node");

  // buffer contents and job hand-over
  task automatic load_buffer(dec_frame frame);
    int base = WordsPerBuf * frame.buf_id;
    for (int w = 0; w < WordsPerBuf; w++)
      soft_mem[base+w] = w < WordsUsed ? frame.soft_word(w) : {$urandom, $urandom};
  endtask

  task automatic reset_pulse(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic offer_job(dec_frame frame, bit wait_gap = 1'b1, bit drop_valid = 1'b1);
    int gap = wait_gap ? $urandom_range(gap_max) : 0;
    int taken_before;
    taken_before = jobs_taken;
    load_buffer(frame);
    frame_offered   = frame;
    expect_offered  = new(frame);
    trellis_offered = new(frame);
    repeat (gap) @(posedge clk);
    job.valid  <= 1'b1;
    job.buf_id <= BufW'(frame.buf_id);
    job.mask   <= MaskW'(frame.mask);
    wait (jobs_taken != taken_before);

    // an offer that follows at once keeps valid high, with one assignment per signal in the step
    if (drop_valid) begin
      job.valid  <= 1'b0;
      job.buf_id <= BufW'($urandom);
      job.mask   <= MaskW'($urandom);
    end
  endtask

  // one decode, checked against the model
  task automatic run_job(dec_frame frame, int abort_after = -1);
    deadline = cycle + longint'(gap_max) + JobTimeout;
    offer_job(frame);

    if (abort_after >= 0) begin
      repeat (abort_after) @(posedge clk);
      if (!job_final) begin
        $display("[%0d] reset during %s after %0d cycles", cycle, job_tag(), abort_after);
        deadline = cycle + 1000;
        reset_pulse($urandom_range(8, 2));
        quiet_check(200);
        return;
      end
    end

    while (!job_final) @(posedge clk);

    // late activity after the final verdict
    repeat (4) @(posedge clk);
  endtask

  function automatic void check_outcome();
    bit job_ok = cand_ok;
    jobs_done++;
    if (outcome_pass != expect_now.pass || outcome_rank != expect_now.rank) begin
      tb_error($sformatf(
               "%s: decoder %s at rank %0d, model %s at rank %0d",
               job_tag(),
               outcome_pass ? "passes" : "fails",
               outcome_rank,
               expect_now.pass ? "passes" : "fails",
               expect_now.rank
               ));
      job_ok = 1'b0;
    end
    if (decode_cycles > DecodeBudget) begin
      tb_error($sformatf(
               "%s: decode took %0d cycles, budget %0d", job_tag(), decode_cycles, DecodeBudget));
      job_ok = 1'b0;
    end
    if (decode_cycles + job_stalls > budget_cycles) begin
      tb_error($sformatf(
               "%s: decode took %0d cycles, budget of its steps %0d with %0d refused",
               job_tag(),
               decode_cycles + job_stalls,
               budget_cycles,
               job_stalls
               ));
      job_ok = 1'b0;
    end
    if (budget_cycles - decode_cycles - job_stalls < min_budget_slack)
      min_budget_slack = budget_cycles - decode_cycles - job_stalls;
    count_repeated_nodes();
    if (!job_ok) mismatch_jobs++;
    if (outcome_pass) jobs_passed++;
    rank_count[outcome_rank]++;
    $display("[%0d] %s: %s rank %0d, %0d cycles, reads refused in %0d%s", cycle, job_tag(),
             outcome_pass ? "pass" : "fail", outcome_rank, decode_cycles + job_stalls, job_stalls,
             job_ok ? string'("") : string'(", MISMATCH"));
  endfunction

  // later candidates whose divergence node (step, state) is an earlier candidate's
  function automatic void count_repeated_nodes();
    bit repeated = 1'b0;
    for (int k = 1; k < expect_now.paths; k++) begin
      int step = expect_now.div_step[k];
      later_paths++;
      for (int j = 1; j < k; j++) begin
        if (expect_now.div_step[j] == step && model_state(j, step) == model_state(k, step)) begin
          repeated_nodes++;
          repeated = 1'b1;
          break;
        end
      end
    end
    if (repeated) repeated_jobs++;
  endfunction

  // after a reset nothing moves until a job is offered
  task automatic quiet_check(int cycles);
    repeat (cycles) begin
      @(posedge clk);
      if (cand.word_valid || trace.node_valid || trace.fwd_start || soft_rd.req_valid)
        tb_error("decoder active after reset with no job");
    end
    if (!job.ready) tb_error("decoder not ready for a job 200 cycles after reset");
  endtask

  // cases
  function automatic dec_frame clean_frame(int unsigned mask, string label);
    dec_frame frame = new(label);
    frame.mask = mask;
    frame.random_payload();
    frame.fill_clean();
    frame.fill_stale();
    return frame;
  endfunction

  function automatic dec_frame noisy_frame(int unsigned mask, real ebn0_db, string label);
    dec_frame frame = new(label);
    frame.mask = mask;
    frame.random_payload();
    frame.fill_noisy(ebn0_db);
    frame.fill_stale();
    return frame;
  endfunction

  function automatic int unsigned random_mask();
    return 1 | ($urandom_range(15) << 1);
  endfunction

  task automatic test_clean(int frames);
    foreach (CumulativeMasks[m]) begin
      for (int i = 0; i < frames; i++) begin
        dec_frame frame = clean_frame(CumulativeMasks[m], "clean");
        run_job(frame);
        if (!outcome_pass || outcome_rank != 1 || words_seen_payload() != frame.payload)
          tb_error($sformatf("%s: clean frame not delivered at rank 1", job_tag()));
      end
    end
  endtask

  function automatic bit [PayloadBits-1:0] words_seen_payload();
    bit [PayloadBits-1:0] payload;
    for (int w = 0; w < PayloadWords; w++) payload[w*WordW+:WordW] = words_seen[w];
    return payload;
  endfunction

  task automatic test_noisy(int frames, int unsigned mask, real ebn0_db, bit mixed_masks);
    for (int i = 0; i < frames; i++) begin
      dec_frame frame = noisy_frame(
          mixed_masks ? random_mask() : mask, ebn0_db, $sformatf("noisy %0d at %.2f dB", i, ebn0_db)
      );
      run_job(frame);
    end
  endtask

  // noisy frames whose lists often hold two candidates on one node
  task automatic test_shared_node(int frames, int unsigned mask, real ebn0_db);
    test_noisy(frames, mask, ebn0_db, 1'b0);
    $display("candidates on an earlier candidate's node %0d, delivered %0d", shared_presented,
             shared_delivered);
    if (shared_presented < SharedNodeMin)
      tb_error($sformatf(
               "only %0d candidates on an earlier candidate's node, at least %0d needed",
               shared_presented,
               SharedNodeMin
               ));
  endtask

  task automatic test_zero();
    dec_frame frame;
    foreach (CumulativeMasks[m]) begin
      frame = new("all-zero");
      frame.mask = CumulativeMasks[m];
      frame.fill_zero();
      run_job(frame);
      must_fail();
    end
  endtask

  task automatic test_erased(int frames);
    for (int i = 0; i < frames; i++) begin
      dec_frame frame = new("erased first transmission");
      frame.mask = 1;
      frame.random_payload();
      frame.fill_zero();
      frame.fill_stale();
      run_job(frame);
      must_fail();
    end
  endtask

  task automatic must_fail();
    if (outcome_pass) tb_error($sformatf("%s: delivered a frame that must fail", job_tag()));
    if (expect_now.pass)
      tb_error($sformatf("%s: model delivers a frame that must fail", job_tag()));
  endtask

  task automatic test_wrong_sign(int frames);
    for (int i = 0; i < frames; i++) begin
      dec_frame frame = new($sformatf("wrong-sign bursts %0d", i));
      frame.mask = CumulativeMasks[$urandom_range(NumIncs-1)];
      frame.random_payload();
      case (i % 3)
        0: frame.fill_saturated();
        1: frame.fill_clean();
        default: frame.fill_noisy(5.0);
      endcase
      frame.add_wrong_bursts($urandom_range(3, 1), $urandom_range(16, 2));
      frame.fill_stale();
      run_job(frame);
    end
  endtask

  // saturated frame with a stretch of zero or weak llrs at either end or inside
  task automatic test_edges(int frames);
    for (int i = 0; i < frames; i++) begin
      dec_frame frame = new($sformatf("weak stretch %0d", i));
      int length = $urandom_range(24, 1);
      int first;
      int faint = $urandom_range(1);
      case (i % 3)
        0: first = 0;
        1: first = NumSteps - length;
        default: first = $urandom_range(NumSteps - length);
      endcase
      frame.mask = CumulativeMasks[$urandom_range(NumIncs-1)];
      frame.random_payload();
      frame.fill_saturated();
      for (int p = MotherRate * first; p < MotherRate * (first + length); p++)
      if (frame.received(p)) frame.llr[p] = byte'(faint ? (frame.code[p] ? -1 : 1) : 0);
      frame.fill_stale();
      run_job(frame);
    end
  endtask

  task automatic test_latency(int frames);
    dec_frame frame = new("all-zero");
    frame.mask = 31;
    frame.fill_zero();
    run_job(frame);
    for (int i = 0; i < frames; i++) begin
      frame = new($sformatf("pure noise %0d", i));
      frame.mask = CumulativeMasks[i%NumIncs];
      frame.fill_random(LlrMax);
      run_job(frame);
      must_fail();
    end
    $display("longest decode %0d cycles, budget %0d", max_decode_cycles, DecodeBudget);
  endtask

  task automatic test_reset(int frames, real ebn0_db);
    for (int i = 0; i < frames; i++) begin
      dec_frame frame = noisy_frame(random_mask(), ebn0_db, $sformatf("reset %0d", i));
      run_job(frame, i % 2 == 0 ? $urandom_range(15000, 1) : -1);
    end
  endtask

  task automatic test_combined(int frames, int unsigned mask, real ebn0_db, bit mixed_masks,
                               int copies);
    for (int i = 0; i < frames; i++) begin
      dec_frame frame = new($sformatf("combined %0d at %.2f dB", i, ebn0_db));
      int combined;
      int unsaturated;
      frame.mask = mixed_masks ? random_mask() : mask;
      frame.random_payload();
      frame.fill_combined(ebn0_db, copies, combined, unsaturated);
      frame.fill_stale();
      combined_positions += combined;
      unsaturated_positions += unsaturated;
      run_job(frame);
    end
    $display("combined llrs %0d, unsaturated %0d", combined_positions, unsaturated_positions);
    if (unsaturated_positions * 4 < combined_positions)
      tb_error("fewer than a quarter of the combined llrs are unsaturated");
  endtask

  task automatic wait_in_decode(int cycles);
    for (int c = 0; c < cycles && !job_final; c++) @(posedge clk);
  endtask

  task automatic wait_last_words(int count);
    int seen = 0;
    while (!job_final && seen < count) begin
      @(posedge clk);
      if (cand.word_valid && cand.word_last) seen++;
    end
  endtask

  // each next job is offered at a random point of the running decode and held until taken
  task automatic test_overlap(int frames, real ebn0_db);
    dec_frame frame = noisy_frame(random_mask(), ebn0_db, "overlap 0");
    int kinds[5] = '{default: 0};
    int kind = $urandom_range(4);
    deadline = cycle + longint'(gap_max) + JobTimeout;
    offer_job(frame, 1'b1, kind != 0);
    for (int i = 1; i <= frames; i++) begin
      dec_frame next = noisy_frame(random_mask(), ebn0_db, $sformatf("overlap %0d", i));
      int next_kind = $urandom_range(4);
      int verdicts_before;
      verdicts_before = final_verdicts_driven;
      while (next.buf_id == frame.buf_id) next.buf_id = $urandom_range(NumBufs - 1);
      case (kind)
        0: ;
        1: wait_in_decode($urandom_range(int'(ForwardPass)));
        2: begin
          while (!job_final && !fwd_finished) @(posedge clk);
          wait_in_decode($urandom_range(int'(TraceFirst + TraceLater)));
        end
        3: wait_last_words($urandom_range(ListSize, 1));
        default: if (!job_final) wait (final_verdicts_driven != verdicts_before);
      endcase
      kinds[kind]++;
      deadline = cycle + 2 * JobTimeout;
      offer_job(next, 1'b0, next_kind != 0 || i == frames);
      frame = next;
      kind  = next_kind;
    end
    while (!job_final) @(posedge clk);
    repeat (4) @(posedge clk);
    $display(
        "offers held through a take %0d, in the forward pass %0d, in a trace %0d, after a candidate %0d, with the final verdict %0d",
        kinds[0], kinds[1], kinds[2], kinds[3], kinds[4]);
    $display("offers waiting during a decode %0d, for %0d cycles in all", early_offers,
             offer_wait_cycles);
    if (early_offers * 2 < frames)
      tb_error("fewer than half of the jobs were offered during a decode");
  endtask

  // saved decoder cases
  function automatic int open_case(string name);
    string prefixes[$] = '{"", "../", "../../", "../../../", "../../../../", "../../../../../"};
    string dir = "";
    int handle;
    if ($value$plusargs("CASES=%s", dir)) return $fopen({dir, "/", name}, "r");
    foreach (prefixes[i]) begin
      handle = $fopen({prefixes[i], "dv/tests/cases/", name}, "r");
      if (handle != 0) return handle;
    end
    return 0;
  endfunction

  // one case file: keyed sections, payloads in hex words, llrs in mother order
  task automatic run_saved(string name);
    dec_frame frame = new(name);
    int handle = open_case(name);
    string key;
    int pass;
    int rank;
    int paths;
    int crc_ok[ListSize];
    int div_step[ListSize];
    bit [WordW-1:0] payload[PayloadWords];
    bit [WordW-1:0] sent[PayloadWords];
    bit seen_llr = 1'b0;

    if (handle == 0) begin
      tb_error($sformatf("cannot open case %s", name));
      return;
    end
    pass  = -1;
    paths = 0;
    forever begin
      int count = 0;
      int needed = 1;
      if ($fscanf(handle, "%s", key) != 1) break;
      case (key)
        "mask":  count = $fscanf(handle, "%d", frame.mask);
        "pass":  count = $fscanf(handle, "%d", pass);
        "rank":  count = $fscanf(handle, "%d", rank);
        "paths": count = $fscanf(handle, "%d", paths);
        "crc_ok": begin
          needed = paths;
          for (int k = 0; k < paths; k++) count += $fscanf(handle, "%d", crc_ok[k]);
        end
        "div_step": begin
          needed = paths;
          for (int k = 0; k < paths; k++) count += $fscanf(handle, "%d", div_step[k]);
        end
        "payload": begin
          needed = PayloadWords;
          for (int w = 0; w < PayloadWords; w++) count += $fscanf(handle, "%h", payload[w]);
        end
        "sent": begin
          needed = PayloadWords;
          for (int w = 0; w < PayloadWords; w++) count += $fscanf(handle, "%h", sent[w]);
        end
        "llr": begin
          needed = NumPositions;
          for (int p = 0; p < NumPositions; p++) begin
            int value;
            count += $fscanf(handle, "%d", value);
            frame.llr[p] = byte'(value);
          end
          seen_llr = 1'b1;
        end
        default: begin
          tb_error($sformatf("case %s: unknown key '%s'", name, key));
          $fclose(handle);
          return;
        end
      endcase
      if (count != needed) begin
        tb_error($sformatf("case %s: %0d of %0d values read after '%s'", name, count, needed, key));
        $fclose(handle);
        return;
      end
    end
    $fclose(handle);
    if (!seen_llr || pass < 0 || paths < 1 || paths > ListSize) begin
      tb_error($sformatf("case %s is incomplete", name));
      return;
    end

    frame.fill_stale();
    run_job(frame);

    // the case's own record against the model and the decoder
    if (expect_now.pass != (pass == 1) || expect_now.rank != rank || expect_now.paths != paths)
      tb_error($sformatf(
               "case %s records pass %0d rank %0d after %0d paths, model now %0d %0d %0d",
               name,
               pass,
               rank,
               paths,
               expect_now.pass,
               expect_now.rank,
               expect_now.paths
               ));
    for (int k = 0; k < paths; k++)
      if (expect_now.crc_ok[k] != crc_ok[k] || (k > 0 && expect_now.div_step[k] != div_step[k]))
        tb_error($sformatf("case %s path %0d differs from the model", name, k + 1));
    if (pass == 1) begin
      for (int w = 0; w < PayloadWords; w++) begin
        if (words_seen[w] != payload[w] || payload[w] != sent[w]) begin
          tb_error($sformatf(
                   "case %s: delivered word %0d is %08h, case has %08h sent as %08h",
                   name,
                   w,
                   words_seen[w],
                   payload[w],
                   sent[w]
                   ));
          break;
        end
      end
    end
  endtask

  task automatic test_saved();
    string names[$] = '{
        "decoder_rank2.txt",
        "decoder_rank3.txt",
        "decoder_rank4.txt",
        "decoder_fail.txt",
        "dec_tie_order_rank2.txt",
        "dec_tie_order_rank3.txt",
        "dec_tie_third_rank4.txt"
    };
    foreach (names[i]) run_saved(names[i]);
  endtask

  // test selection
  initial begin
    int frames;
    int mask;
    int ebn0_centi;
    int mixed;
    int copies;

    frames = 0;
    copies = 3;
    mask = 1;
    ebn0_centi = 400;
    mixed = 0;

    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("STALL=%d", stall_percent));
    void'($value$plusargs("FIRST_STALL=%d", first_stall_max));
    void'($value$plusargs("VERDICT_DELAY=%d", verdict_delay_max));
    void'($value$plusargs("GAP=%d", gap_max));
    void'($value$plusargs("FRAMES=%d", frames));
    void'($value$plusargs("MASK=%d", mask));
    void'($value$plusargs("EBN0=%d", ebn0_centi));
    void'($value$plusargs("MIXED=%d", mixed));
    void'($value$plusargs("COPIES=%d", copies));
    $display("test %s", test_name);

    foreach (soft_mem[w]) soft_mem[w] = {$urandom, $urandom};
    job.valid  = 1'b0;
    job.buf_id = '0;
    job.mask   = '0;
    repeat (2) @(posedge clk);
    reset_pulse(8);

    case (test_name)
      "dec_clean": test_clean(frames > 0 ? frames : 2);
      "dec_zero": test_zero();
      "dec_erased": test_erased(frames > 0 ? frames : 2);
      "dec_wrong_sign": test_wrong_sign(frames > 0 ? frames : 10);
      "dec_latency": test_latency(frames > 0 ? frames : 5);
      "dec_edges": test_edges(frames > 0 ? frames : 30);
      "dec_reset": test_reset(frames > 0 ? frames : 8, real'(ebn0_centi) / 100.0);
      "dec_saved": test_saved();
      "dec_overlap": test_overlap(frames > 0 ? frames : 20, real'(ebn0_centi) / 100.0);
      "dec_shared_node":
      test_shared_node(frames > 0 ? frames : 80, mask, real'(ebn0_centi) / 100.0);
      default:
      if (test_name.len() > 9 && test_name.substr(0, 8) == "dec_noisy")
        test_noisy(frames > 0 ? frames : 20, mask, real'(ebn0_centi) / 100.0, mixed != 0);
      else if (test_name.len() > 12 && test_name.substr(0, 11) == "dec_combined")
        test_combined(frames > 0 ? frames : 20, mask, real'(ebn0_centi) / 100.0, mixed != 0,
                      copies);
      else tb_error($sformatf("unknown test '%s'", test_name));
    endcase
    finish_test();
  end

  // every job must end within its deadline
  initial begin
    #1;
    while (cycle < deadline) @(posedge clk);
    if (job_active && !job_final)
      tb_error($sformatf(
               "watchdog: %s has no final verdict after %0d cycles (%0d traces, %0d candidates)",
               job_tag(),
               cycle - accept_cycle,
               traces_started,
               cands_done
               ));
    else tb_error($sformatf("watchdog: no progress by cycle %0d", cycle));
    finish_test();
  end

  function automatic void finish_test();
    $display(
        "%0d decodes checked, %0d delivered (ranks 1-4: %0d %0d %0d %0d), %0d failed, %0d mismatched",
        jobs_done, jobs_passed, rank_count[1], rank_count[2], rank_count[3], rank_count[4],
        rank_count[0], mismatch_jobs);
    $display("longest decode %0d cycles", max_decode_cycles);
    $display(
        "longest forward pass %0d, trace of path 1 %0d, later trace %0d cycles, less refused reads",
        max_forward, max_trace_first, max_trace_later);
    $display("least budget slack %0d cycles", min_budget_slack);
    $display(
        "later candidates on an earlier candidate's divergence node: %0d of %0d, in %0d decodes",
        repeated_nodes, later_paths, repeated_jobs);
    $display("later traces from an earlier trace's start node: %0d", repeated_starts);
    $display(
        "traces of paths 2 to 4 from a window's first step %0d, last step %0d, window 0 %0d, top window %0d",
        cover_window_first, cover_window_last, cover_low_trace, cover_top_trace);
    if (jobs_done == 0) tb_error("no decode was checked");
    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d errors", error_count);
      $display("TEST FAILED");
      $error("test %s failed", test_name);
    end
    $finish;
  endfunction

endmodule
