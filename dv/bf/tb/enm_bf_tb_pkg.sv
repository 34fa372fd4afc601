// testbench code mixes sized port values with int on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off DECLFILENAME */
// class members read through handles are reported unused by the linter
/* verilator lint_off UNUSEDSIGNAL */
package enm_bf_tb_pkg;

  typedef virtual enm_bf_tb_sys_if sys_vif_t;
  typedef virtual enm_bf_tb_apb_if apb_vif_t;
  typedef virtual enm_bf_tb_arr_if arr_vif_t;
  typedef virtual enm_bf_tb_beam_if beam_vif_t;

  localparam int InitialReset = 4;

  // stimulus and expected outcome, one entry per file line
  typedef struct {
    longint cycle;
    bit [15:0] data;
    bit last;
  } in_beat_t;

  typedef struct {
    longint request;
    bit write;
    bit [11:0] addr;
    bit [31:0] wdata;
    bit [3:0] strb;
    longint complete;
    bit [31:0] prdata;
    bit pslverr;
  } access_t;

  typedef struct {
    longint first;
    longint last;
  } span_t;

  typedef struct {
    longint cycle;
    bit [15:0] data;
    bit [2:0] dest;
    bit user;
    bit last;
    longint origin;
  } out_beat_t;

  typedef struct {
    longint cycle;
    bit value;
  } level_t;

  int error_count;
  int error_limit = 50;

  function automatic void tb_error(string message);
    error_count++;
    if (error_count <= error_limit) $display("ERROR: %s", message);
  endfunction

  function automatic void tb_note(string message);
    $display("%s", message);
  endfunction

  // one stimulus file: a count line, then one entry a line
  class enm_bf_reader;
    string path;
    int fd;
    int line_number;
    longint declared = -1;
    longint entries;

    function new(string folder, string name);
      string line;
      path = {folder, "/", name};
      fd   = $fopen(path, "r");
      if (fd == 0) begin
        tb_error($sformatf("cannot open %s", path));
        return;
      end
      if (!next(line) || $sscanf(line, "count %d", declared) != 1) begin
        tb_error($sformatf("%s: no count line", path));
        declared = -1;
      end
      entries = 0;
    endfunction

    function automatic bit next(output string line);
      if (fd == 0) return 0;
      while ($fgets(line, fd) > 0) begin
        line_number++;
        if (line.len() <= 1 || line[0] == "#") continue;
        entries++;
        return 1;
      end
      return 0;
    endfunction

    function automatic void unparsed(string line);
      tb_error($sformatf("%s:%0d: unparsed line: %s", path, line_number, line));
    endfunction

    function automatic void close();
      if (fd == 0) return;
      $fclose(fd);
      fd = 0;
      if (entries != declared)
        tb_error($sformatf("%s: %0d entries read, %0d declared", path, entries, declared));
    endfunction
  endclass

  // rst_n for every cycle, low before cycle 0 and in the stimulus intervals
  class enm_bf_reset_driver;
    sys_vif_t sys;
    span_t spans[$];
    longint resets;

    function new(sys_vif_t sys_port);
      sys = sys_port;
    endfunction

    function automatic bit in_reset(longint t);
      if (t < 0) return 1;
      foreach (spans[i]) if (t >= spans[i].first && t <= spans[i].last) return 1;
      return 0;
    endfunction

    // Drive rst_n at the falling edge, half a cycle ahead of the edge that samples it. A change
    // in the same time step as the rising edge would race the disable condition of assertions.
    task run();
      sys.rst_n = 0;
      forever begin
        @(negedge sys.clk);
        if (!in_reset(sys.cycle) && in_reset(sys.cycle - 1) && sys.cycle > 0) resets++;
        sys.rst_n <= !in_reset(sys.cycle);
      end
    endtask
  endclass

  // the converter: every beat in its own cycle, noise on the idle bus
  class enm_bf_converter;
    arr_vif_t vif;
    sys_vif_t sys;
    enm_bf_reset_driver reset;
    in_beat_t beats[$];
    int index;
    int ready_errors;

    function new(arr_vif_t arr_port, sys_vif_t sys_port, enm_bf_reset_driver reset_driver);
      vif   = arr_port;
      sys   = sys_port;
      reset = reset_driver;
    endfunction

    function automatic void drive(longint t);
      if (index < beats.size() && beats[index].cycle == t) begin
        vif.tvalid <= 1;
        vif.tdata  <= beats[index].data;
        vif.tlast  <= beats[index].last;
        index++;
      end else begin
        vif.tvalid <= 0;
        vif.tdata  <= 16'($urandom);
        vif.tlast  <= 1'($urandom);
      end
    endfunction

    task run();
      vif.tvalid = 0;
      vif.tdata  = '0;
      vif.tlast  = 0;
      forever begin
        longint t;
        @(posedge sys.clk);
        t = sys.cycle;

        // the first cycle holds power-up state
        if (t > -InitialReset && vif.tready !== !reset.in_reset(t)) begin
          ready_errors++;
          if (ready_errors <= 5)
            tb_error($sformatf(
                     "s_arr_tready is %b in cycle %0d, %s reset",
                     vif.tready,
                     t,
                     reset.in_reset(t) ? "in" : "out of"
                     ));
        end
        while (index < beats.size() && beats[index].cycle <= t) begin
          tb_error($sformatf("input beat of cycle %0d not played", beats[index].cycle));
          index++;
        end
        drive(t + 1);
      end
    endtask
  endclass

  // APB host: setup phase in max(request, previous completion + 1), access phase until pready
  class enm_bf_apb_host;
    typedef enum int {
      Idle,
      Setup,
      Access
    } phase_e;

    apb_vif_t vif;
    sys_vif_t sys;
    access_t accesses[$];
    longint completed_in[$];
    bit [31:0] read_data[$];
    bit answered_error[$];
    int index;
    phase_e phase = Idle;
    longint previous_complete = -1;
    longint setup_cycle;
    bit late_reported;
    int slverr_count;

    function new(apb_vif_t apb_port, sys_vif_t sys_port);
      vif = apb_port;
      sys = sys_port;
    endfunction

    function automatic void idle();
      vif.psel <= 0;
      vif.penable <= 0;
      vif.pwrite <= 1'($urandom);
      vif.paddr <= 12'($urandom);
      vif.pwdata <= $urandom;
      vif.pstrb <= 4'($urandom);
      vif.pprot <= 3'($urandom);
    endfunction

    function automatic void setup(access_t access);
      vif.psel <= 1;
      vif.penable <= 0;
      vif.pwrite <= access.write;
      vif.paddr <= access.addr;
      vif.pwdata <= access.write ? access.wdata : $urandom;
      vif.pstrb <= access.write ? access.strb : 4'b0;
      vif.pprot <= 3'($urandom);
    endfunction

    function automatic void complete(longint t);
      access_t want = accesses[index];
      string kind = want.write ? "write" : "read";
      completed_in.push_back(t);
      read_data.push_back(vif.prdata);
      answered_error.push_back(vif.pslverr === 1'b1);
      if (vif.pslverr === 1'b1) slverr_count++;
      if (t != want.complete)
        tb_error($sformatf(
                 "APB %0d, %s of 0x%03h set up in %0d: completed in cycle %0d, expected %0d",
                 index,
                 kind,
                 want.addr,
                 setup_cycle,
                 t,
                 want.complete
                 ));
      if (vif.pslverr !== want.pslverr)
        tb_error($sformatf(
                 "APB %0d, %s of 0x%03h completed in %0d: pslverr %b, expected %b",
                 index,
                 kind,
                 want.addr,
                 t,
                 vif.pslverr,
                 want.pslverr
                 ));
      if (!want.write && vif.prdata !== want.prdata)
        tb_error($sformatf(
                 "APB %0d, read of 0x%03h completed in %0d: 0x%08h, expected 0x%08h",
                 index,
                 want.addr,
                 t,
                 vif.prdata,
                 want.prdata
                 ));
      previous_complete = t;
      late_reported = 0;
      index++;
    endfunction

    task run();
      vif.psel = 0;
      vif.penable = 0;
      vif.pwrite = 0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
      forever begin
        longint t;
        @(posedge sys.clk);
        t = sys.cycle;

        // phase of the cycle that ends now
        case (phase)
          Setup: phase = Access;
          Access: begin
            if (vif.pready === 1'b1) begin
              complete(t);
              phase = Idle;
            end else if (t >= accesses[index].complete && !late_reported) begin
              late_reported = 1;
              tb_error($sformatf(
                       "APB %0d to 0x%03h not completed by cycle %0d",
                       index,
                       accesses[index].addr,
                       accesses[index].complete
                       ));
            end
          end
          default: ;
        endcase

        // drive the next cycle
        if (phase == Access) begin
          vif.penable <= 1;
        end else if (index < accesses.size() && t + 1 >= accesses[index].request &&
                     t + 1 > previous_complete) begin
          setup(accesses[index]);
          setup_cycle = t + 1;
          phase = Setup;
        end else begin
          idle();
        end
      end
    endtask
  endclass

  // m_beam_tready low in the stall intervals
  class enm_bf_sink;
    beam_vif_t vif;
    sys_vif_t sys;
    span_t stalls[$];
    longint stalled_cycles;

    function new(beam_vif_t beam_port, sys_vif_t sys_port);
      vif = beam_port;
      sys = sys_port;
    endfunction

    function automatic bit stalled(longint t);
      foreach (stalls[i]) if (t >= stalls[i].first && t <= stalls[i].last) return 1;
      return 0;
    endfunction

    task run();
      vif.tready = 1;
      forever begin
        @(posedge sys.clk);
        if (stalled(sys.cycle + 1)) stalled_cycles++;
        vif.tready <= !stalled(sys.cycle + 1);
      end
    endtask
  endclass

endpackage
