module tb_engine;
  import enm_bf_pkg::*;

  localparam int unsigned FlagDropEnable = 0;
  localparam int unsigned FlagSwapAtReady = 1;
  localparam int unsigned FlagEnableLate = 2;
  localparam int TakeTimeout = 5000;
  localparam int DrainCycles = 600;

  // 96 MHz
  logic clk = 1'b0;
  always #5208 clk = ~clk;

  logic   rst_n = 1'b0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  enm_bf_ctrl_if ctrl ();
  enm_bf_pass_if pass ();
  enm_bf_line_rd_if line_rd ();
  enm_bf_tap_if tap ();
  enm_bf_beam_if beam ();

  enm_bf_engine dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl.engine),
      .pass(pass.engine),
      .line_rd(line_rd.engine),
      .tap(tap.engine),
      .beam(beam.source)
  );

  string test_name = "engine_basic";
  longint watchdog = 400000;
  int test_errors = 0;
  int line_number = 0;

  function automatic void tb_error(string message);
    test_errors++;
    if (test_errors <= 30) $error("[%0d] line %0d: %s", cycle, line_number, message);
  endfunction

  // delay line: sample s of channel c at ring[c][s mod 256], read LineRdLatency cycles after
  // the request, lane k holding sample index - k and zero when the lane is off
  logic [SampleW-1:0] ring[Channels][LineDepth];
  logic [Lanes-1:0][SampleW-1:0] line_pipe[LineRdLatency];

  always @(posedge clk) begin
    logic [Lanes-1:0][SampleW-1:0] word;
    for (int k = 0; k < Lanes; k++) begin
      if (line_rd.req) begin
        word[k] = line_rd.lane_en[k] ? ring[line_rd.channel][8'(line_rd.index-8'(k))] : '0;
      end else begin
        word[k] = SampleW'($urandom);
      end
    end
    line_pipe[0] <= word;
    for (int s = 1; s < LineRdLatency; s++) line_pipe[s] <= line_pipe[s-1];
  end

  assign line_rd.data = line_pipe[LineRdLatency-1];

  // steering set: two tap banks with their integer delays and beam masks
  logic [TapWordW-1:0] tap_mem[2][TapBankWords];
  logic [IntDelayW-1:0] delay_mem[2][Pairs];
  logic [Beams-1:0] mask_mem[2];
  logic bank_active = 1'b0;
  logic [TapWordW-1:0] tap_pipe[TapRdLatency];

  always @(posedge clk) begin
    if (tap.swap) bank_active <= !bank_active;
    tap_pipe[0] <= tap.rd_en ? tap_mem[tap.rd_bank][tap.rd_addr] : {$urandom, $urandom};
    for (int s = 1; s < TapRdLatency; s++) tap_pipe[s] <= tap_pipe[s-1];
  end

  assign tap.active_bank = bank_active;
  assign tap.beam_mask = mask_mem[bank_active];
  assign tap.delay_value = delay_mem[bank_active][tap.delay_pair];
  assign tap.rd_data = tap_pipe[TapRdLatency-1];

  // enable, low in the window [enable_low_from, enable_low_to)
  longint enable_low_from = 0;
  longint enable_low_to = 0;
  assign ctrl.enable = !(cycle >= enable_low_from && cycle < enable_low_to);

  // expectations
  typedef struct {
    logic [Beams-1:0] mask;
    logic [SampleW-1:0] y[Beams];
    logic clip[Beams];
    int flags;
  } pass_t;

  typedef struct {
    longint due;
    logic [BeamW-1:0] beam;
    logic [SampleW-1:0] y;
    logic clip;
    logic event_clip;
  } beam_t;

  pass_t waiting[$];
  beam_t beams_due[$];
  logic taken = 1'b0;
  longint last_take = 0;
  int passes_taken = 0;
  int beams_checked = 0;
  int clip_events = 0;
  int enable_drops = 0;
  int swap_holds = 0;
  int late_enables = 0;
  int back_to_back = 0;

  // monitor, sampling the values of the cycle that ends at the edge
  always @(posedge clk) begin
    if (rst_n) begin
      logic   running_before;
      logic   eligible;
      longint age;
      age = cycle - last_take;
      running_before = taken && age < PassCycles;
      eligible = pass.ready && ctrl.enable && !tap.swap && !running_before;

      if (pass.take !== eligible) begin
        tb_error($sformatf(
                 "take %b, expected %b (ready %b, enable %b, swap %b, running %b)",
                 pass.take,
                 eligible,
                 pass.ready,
                 ctrl.enable,
                 tap.swap,
                 running_before
                 ));
      end
      if (pass.running !== (pass.take || running_before)) begin
        tb_error($sformatf("running %b, expected %b", pass.running, pass.take || running_before));
      end
      if (ctrl.engine_busy !== (pass.take || (taken && age >= 1 && age <= PassBusyLast))) begin
        tb_error($sformatf("engine_busy %b, pass taken %0d cycles ago", ctrl.engine_busy, age));
      end
      if (!tap.swap && pass.ready && ctrl.enable && running_before && age == PassCycles - 1) begin
        back_to_back++;
      end
      if (tap.swap && pass.ready && ctrl.enable && !running_before) swap_holds++;

      if (pass.take) begin
        if (waiting.size() == 0) begin
          tb_error("take without a waiting pass");
        end else begin
          pass_t p;
          p = waiting.pop_front();
          if (pass.beam_mask !== p.mask || tap.beam_mask !== p.mask) begin
            tb_error(
                $sformatf(
                "mask at take %h (steering %h), expected %h", pass.beam_mask, tap.beam_mask, p.mask
                ));
          end
          for (int b = 0; b < Beams; b++) begin
            beam_t e;
            e.due = cycle + longint'(b * BeamSpacing + FifoWriteOffset);
            e.beam = BeamW'(b);
            e.y = p.y[b];
            e.clip = p.clip[b];
            e.event_clip = p.clip[b] && p.mask[b];
            beams_due.push_back(e);
          end
          if (p.flags[FlagDropEnable]) begin
            enable_low_from = cycle + 1 + longint'($urandom_range(500));
            enable_low_to   = enable_low_from + 1 + longint'($urandom_range(80));
            enable_drops++;
          end
        end
        taken = 1'b1;
        last_take = cycle;
        passes_taken++;
      end

      // beams
      while (beams_due.size() != 0 && beams_due[0].due < cycle) begin
        tb_error($sformatf(
                 "beam %0d due in cycle %0d never came", beams_due[0].beam, beams_due[0].due));
        void'(beams_due.pop_front());
      end
      if (beams_due.size() != 0 && beams_due[0].due == cycle) begin
        beam_t e;
        e = beams_due.pop_front();
        if (beam.valid !== 1'b1) begin
          tb_error($sformatf("beam %0d missing", e.beam));
        end else begin
          beams_checked++;
          if (beam.beam !== e.beam || beam.sample !== e.y || beam.clip !== e.clip) begin
            tb_error($sformatf(
                     "beam %0d sample %h clip %b, expected beam %0d sample %h clip %b",
                     beam.beam,
                     beam.sample,
                     beam.clip,
                     e.beam,
                     e.y,
                     e.clip
                     ));
          end
        end
        if (ctrl.ev_clip !== e.event_clip) begin
          tb_error($sformatf("ev_clip %b, expected %b", ctrl.ev_clip, e.event_clip));
        end
        if (ctrl.ev_clip === 1'b1) clip_events++;
      end else begin
        if (beam.valid !== 1'b0) tb_error("beam valid out of its cycle");
        if (ctrl.ev_clip !== 1'b0) tb_error("ev_clip without a beam");
      end

      if (cycle >= watchdog) begin
        tb_error($sformatf("watchdog: %0d cycles", watchdog));
        finish_test();
      end
    end
  end

  task automatic finish_test();
    $display("%0d passes, %0d beams checked, %0d clip events, %0d cycles", passes_taken,
             beams_checked, clip_events, cycle);
    $display("back to back %0d, held by swap %0d, enable dropped in a pass %0d, enable late %0d",
             back_to_back, swap_holds, enable_drops, late_enables);
    if (test_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", test_errors);
    $finish;
  endtask

  // no pass running in the current cycle, seen from its falling edge
  function automatic logic idle_now();
    return !taken || (cycle - last_take >= PassCycles);
  endfunction

  task automatic swap_now(input logic with_ready);
    while (!idle_now()) @(negedge clk);
    tap.swap = 1'b1;
    if (with_ready) pass.ready = 1'b1;
    @(negedge clk);
    tap.swap = 1'b0;
  endtask

  task automatic run_pass(input int delay, input int flags, input pass_t p);
    int waited;
    int taken_before;
    repeat (delay) @(negedge clk);
    p.flags = flags;
    waiting.push_back(p);
    taken_before = passes_taken;
    if (flags[FlagEnableLate]) begin
      enable_low_from = cycle;
      enable_low_to   = cycle + 1 + longint'($urandom_range(40));
      late_enables++;
    end
    if (flags[FlagSwapAtReady]) begin
      swap_now(1'b1);
    end else begin
      pass.ready = 1'b1;
      @(negedge clk);
    end
    waited = 0;
    while (passes_taken == taken_before && waited < TakeTimeout) begin
      @(negedge clk);
      waited++;
    end
    if (passes_taken == taken_before) begin
      tb_error("pass never taken");
      finish_test();
    end
    pass.ready = 1'b0;
  endtask

  task automatic read_word(input int file, output logic [63:0] value);
    if ($fscanf(file, "%h", value) != 1) begin
      tb_error("short vector line");
      value = '0;
    end
  endtask

  task automatic run_vectors(input string path);
    int file;
    string word;
    logic [63:0] value;
    logic [FrameIndexW-1:0] frame_index;
    logic [FillW-1:0] fill;
    int lines_read;
    file = $fopen(path, "r");
    if (file == 0) begin
      tb_error($sformatf("cannot open %s", path));
      return;
    end
    frame_index = '0;
    fill = '0;
    lines_read = 0;
    word = "";
    while ($fscanf(
        file, "%s", word
    ) == 1) begin
      line_number++;
      if (word == "end") begin
        break;
      end else if (word == "start") begin
        read_word(file, value);
        frame_index = FrameIndexW'(value);
        fill = '0;
      end else if (word == "frame") begin
        frame_index = frame_index + 1'b1;
        for (int c = 0; c < Channels; c++) begin
          read_word(file, value);
          ring[c][frame_index] = SampleW'(value);
        end
        if (fill < FillW'(FillMax)) fill = fill + 1'b1;
      end else if (word == "restart") begin
        fill = '0;
      end else if (word == "wait") begin
        read_word(file, value);
        repeat (int'(value)) @(negedge clk);
      end else if (word == "bank") begin
        read_word(file, value);
        mask_mem[!bank_active] = Beams'(value);
        for (int a = 0; a < TapBankWords; a++) begin
          read_word(file, value);
          tap_mem[!bank_active][a] = value;
        end
        for (int a = 0; a < Pairs; a++) begin
          read_word(file, value);
          delay_mem[!bank_active][a] = IntDelayW'(value);
        end
      end else if (word == "idle") begin
        while (!idle_now()) @(negedge clk);
      end else if (word == "swap") begin
        swap_now(1'b0);
      end else if (word == "pass") begin
        int delay;
        int flags;
        pass_t p;
        read_word(file, value);
        delay = int'(value);
        read_word(file, value);
        flags = int'(value);
        read_word(file, value);
        p.mask = Beams'(value);
        for (int b = 0; b < Beams; b++) begin
          read_word(file, value);
          p.y[b] = SampleW'(value);
        end
        for (int b = 0; b < Beams; b++) begin
          read_word(file, value);
          p.clip[b] = value[0];
        end
        line_rd.frame_index = frame_index;
        line_rd.fill = fill;
        run_pass(delay, flags, p);
        lines_read++;
        continue;
      end else begin
        tb_error($sformatf("unknown vector word %s", word));
        break;
      end
      line_rd.frame_index = frame_index;
      line_rd.fill = fill;
    end
    $fclose(file);
    if (word != "end") tb_error("vector file ends without its end line");
    if (lines_read == 0) tb_error("no pass in the vector file");
  endtask

  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("WATCHDOG=%d", watchdog));

    pass.ready = 1'b0;
    tap.swap = 1'b0;
    line_rd.frame_index = '0;
    line_rd.fill = '0;
    for (int c = 0; c < Channels; c++) begin
      for (int a = 0; a < LineDepth; a++) ring[c][a] = SampleW'($urandom);
    end
    for (int bank = 0; bank < 2; bank++) begin
      mask_mem[bank] = Beams'($urandom);
      for (int a = 0; a < TapBankWords; a++) tap_mem[bank][a] = {$urandom, $urandom};
      for (int a = 0; a < Pairs; a++) delay_mem[bank][a] = IntDelayW'($urandom);
    end

    repeat (5) @(negedge clk);
    if (pass.running !== 1'b0 || beam.valid !== 1'b0 || ctrl.engine_busy !== 1'b0) begin
      tb_error("engine active in reset");
    end
    rst_n = 1'b1;
    @(negedge clk);

    run_vectors({test_name, ".vec"});

    repeat (DrainCycles) @(negedge clk);
    if (waiting.size() != 0) tb_error($sformatf("%0d passes never taken", waiting.size()));
    if (beams_due.size() != 0) tb_error($sformatf("%0d beams never came", beams_due.size()));
    if (passes_taken == 0) tb_error("no pass taken");
    finish_test();
  end

endmodule
