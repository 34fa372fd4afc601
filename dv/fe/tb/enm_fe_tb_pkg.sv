// testbench code mixes sized port values with int on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off DECLFILENAME */
// class members read through handles are reported unused by the linter
/* verilator lint_off UNUSEDSIGNAL */
package enm_fe_tb_pkg;

  typedef virtual enm_fe_tb_sys_if sys_vif_t;
  typedef virtual enm_fe_tb_apb_if apb_vif_t;
  typedef virtual enm_fe_tb_adc_if adc_vif_t;
  typedef virtual enm_fe_tb_bb_if bb_vif_t;

  // register map
  localparam bit [11:0] RegCtrl = 12'h004;
  localparam bit [11:0] RegStatus = 12'h008;
  localparam bit [11:0] RegReplicaLen = 12'h018;
  localparam bit [11:0] RegIrqStatus = 12'h03C;
  localparam bit [11:0] RegCounterBase = 12'h048;
  localparam int NumCounters = 5;
  localparam int ReplicaLenReset = 64;
  localparam int MeasureCycles = 10;
  localparam int CounterCut = 3;
  localparam int CounterOverrun = 4;

  // output stream
  localparam int HeaderBeats = 8;
  localparam int UserStart = 0;
  localparam int UserAbort = 1;

  // expected burst flags
  localparam int FlagCutOk = 1;
  localparam int FlagDropOk = 2;
  localparam int FlagResetOk = 4;
  localparam int FlagMeasure = 8;
  localparam int FlagMustCut = 16;

  // how an observed burst ended
  typedef enum int {
    EndOpen,
    EndLast,
    EndCut,
    EndReset
  } ending_e;

  const string CounterNames[NumCounters] = '{"SYNCS", "UNPAIRED", "BUSY", "CUT", "OVERRUN"};

  int error_count;
  int error_limit = 40;

  function automatic void tb_error(string message);
    error_count++;
    if (error_count <= error_limit) $display("ERROR: %s", message);
  endfunction

  function automatic void tb_note(string message);
    $display("%s", message);
  endfunction

  class enm_fe_apb_host;
    apb_vif_t vif;
    sys_vif_t sys;
    bit busy;
    int accesses;
    int errors_answered;

    // ENABLE and REPLICA_LEN as written, for STATUS bit 0
    bit enabled;
    longint enable_cycle;
    int replica_length = ReplicaLenReset;
    int measure_length;

    function new(apb_vif_t apb_port, sys_vif_t sys_port);
      vif = apb_port;
      sys = sys_port;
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

    task automatic acquire();
      while (busy) @(posedge sys.clk);
      busy = 1;
    endtask

    function automatic void setup(bit is_write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb);
      vif.psel <= 1;
      vif.penable <= 0;
      vif.pwrite <= is_write;
      vif.paddr <= addr;
      vif.pwdata <= is_write ? wdata : $urandom;
      vif.pstrb <= is_write ? strb : 4'b0;
      vif.pprot <= 3'($urandom);
    endfunction

    // called at the edge that ends the access phase
    function automatic void finish(output bit [31:0] rdata, output bit slverr);
      rdata  = vif.prdata;
      slverr = vif.pslverr;
      vif.psel <= 0;
      vif.penable <= 0;
      accesses++;
      if (slverr) errors_answered++;
      busy = 0;
    endfunction

    // setup phase from the current edge, access phase from the next
    task automatic access (bit is_write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                           output bit [31:0] rdata, output bit slverr);
      int waits = 0;
      acquire();
      setup(is_write, addr, wdata, strb);
      @(posedge sys.clk);
      vif.penable <= 1;
      do begin
        @(posedge sys.clk);
        waits++;
      end while (!vif.pready && waits < 16);
      if (!vif.pready) tb_error($sformatf("APB access to 0x%03h not completed in 16 cycles", addr));
      finish(rdata, slverr);
    endtask

    task automatic write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, int expect_error);
      bit [31:0] unused;
      bit slverr;
      access (1, addr, data, strb, unused, slverr);
      check_error("write", addr, slverr, expect_error);
      if (!slverr) track(addr, data, strb);
    endtask

    // called at the end of the access phase of a write that took effect
    function automatic void track(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
      bit [31:0] bytes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
      if (addr == RegCtrl && strb[0]) begin
        if (data[0] && !enabled) begin
          enable_cycle = sys.cycle;
          measure_length = replica_length;
        end
        enabled = data[0];
      end
      if (addr == RegReplicaLen)
        replica_length = int'((32'(replica_length) & ~bytes | data & bytes) & 32'h7FF);
    endfunction

    function automatic void reset_registers();
      enabled = 0;
      replica_length = ReplicaLenReset;
    endfunction

    // STATUS bit 0 for a read whose access phase ends at this edge: the replica energy
    // measurement takes REPLICA_LEN + 10 cycles from the access phase that set ENABLE
    function automatic bit detecting();
      return enabled && sys.cycle >= enable_cycle + measure_length + MeasureCycles;
    endfunction

    task automatic read(bit [11:0] addr, output bit [31:0] data, input int expect_error = 0);
      bit slverr;
      access (0, addr, '0, '0, data, slverr);
      check_error("read", addr, slverr, expect_error);
    endtask

    function automatic void check_error(string kind, bit [11:0] addr, bit slverr, int expect_error);
      if (expect_error < 2 && slverr != expect_error[0])
        tb_error($sformatf(
                 "%s of 0x%03h at cycle %0d: pslverr %0b, expected %0b",
                 kind,
                 addr,
                 sys.cycle,
                 slverr,
                 expect_error[0]
                 ));
    endfunction
  endclass

  class enm_fe_sink;
    bb_vif_t vif;
    sys_vif_t sys;
    int percent = 100;
    longint stall_until = -1;
    longint force_until = -1;
    longint stalled_cycles;

    function new(bb_vif_t bb_port, sys_vif_t sys_port);
      vif = bb_port;
      sys = sys_port;
    endfunction

    function automatic void stall(longint cycles);
      if (sys.cycle + cycles > stall_until) stall_until = sys.cycle + cycles;
    endfunction

    // a stall from the next cycle on, whether or not run() has already decided that cycle
    function automatic void stall_now(longint cycles);
      stall(cycles);
      if (sys.cycle + 1 > force_until) vif.tready <= 0;
    endfunction

    // tready for the cycle that ends at the next edge
    task run();
      vif.tready <= 0;
      forever begin
        bit ready;
        @(posedge sys.clk);
        if (sys.cycle + 1 <= force_until) ready = 1;
        else if (sys.cycle + 1 <= stall_until) ready = 0;
        else ready = int'($urandom % 100) < percent;
        if (!ready) stalled_cycles++;
        vif.tready <= ready;
      end
    endtask
  endclass

  class enm_fe_seen_burst;
    bit [31:0] data[$];
    bit [1:0] user[$];
    bit last[$];
    longint cycle[$];
    ending_e ending = EndOpen;
    int index;
  endclass

  class enm_fe_trigger;
    int burst;
    int beat;
    string action;
    longint cycles;
    bit [11:0] addr;
    bit [31:0] data;
    bit [3:0] strb;
    int expect_error;
    bit fired;
  endclass

  class enm_fe_monitor;
    bb_vif_t vif;
    sys_vif_t sys;
    enm_fe_apb_host host;
    enm_fe_sink sink;
    enm_fe_seen_burst bursts[$];
    enm_fe_seen_burst open;
    enm_fe_trigger triggers[$];
    enm_fe_trigger writes[$];
    longint last_valid = 0;
    longint beats;

    function new(bb_vif_t bb_port, sys_vif_t sys_port, enm_fe_apb_host apb_host,
                 enm_fe_sink bb_sink);
      vif  = bb_port;
      sys  = sys_port;
      host = apb_host;
      sink = bb_sink;
    endfunction

    task run();
      forever begin
        @(posedge sys.clk);
        if (!sys.rst_n) begin
          if (open != null) begin
            open.ending = EndReset;
            open = null;
          end
        end else begin
          if (vif.tvalid) last_valid = sys.cycle;
          if (vif.tvalid && vif.tready) take(vif.tdata, vif.tuser, vif.tlast);
        end
      end
    endtask

    // register writes set off by output beats
    task run_writes();
      forever begin
        enm_fe_trigger trigger;
        wait (writes.size() > 0);
        trigger = writes.pop_front();
        host.write(trigger.addr, trigger.data, trigger.strb, trigger.expect_error);
      end
    endtask

    function automatic void take(bit [31:0] data, bit [1:0] user, bit last);
      if (open == null) begin
        open = new();
        open.index = bursts.size();
        bursts.push_back(open);
      end
      open.data.push_back(data);
      open.user.push_back(user);
      open.last.push_back(last);
      open.cycle.push_back(sys.cycle);
      beats++;
      fire(open.index, open.data.size() - 1);
      if (last) begin
        open.ending = user[UserAbort] ? EndCut : EndLast;
        open = null;
      end
    endfunction

    function automatic void fire(int burst, int beat);
      foreach (triggers[i]) begin
        enm_fe_trigger trigger = triggers[i];
        if (!trigger.fired && trigger.burst == burst && trigger.beat == beat) begin
          trigger.fired = 1;
          if (trigger.action == "stall") sink.stall_now(trigger.cycles);
          else writes.push_back(trigger);
        end
      end
    endfunction

    function automatic void add_trigger(enm_fe_trigger trigger);
      int seen = bursts.size();
      if (trigger.burst < seen - 1 || (trigger.burst == seen - 1 &&
                                       (bursts[seen-1].data.size() > trigger.beat ||
                                        bursts[seen-1].ending != EndOpen)))
        tb_error($sformatf(
                 "trigger on beat %0d of burst %0d set after that beat", trigger.beat, trigger.burst
                 ));
      triggers.push_back(trigger);
    endfunction

    function automatic int unfired();
      int count = 0;
      foreach (triggers[i]) if (!triggers[i].fired) count++;
      return count;
    endfunction
  endclass

endpackage
