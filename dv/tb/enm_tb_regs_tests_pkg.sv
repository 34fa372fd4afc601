// testbench code mixes the package's sized constants with int on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package enm_tb_regs_tests_pkg;
  import enm_pkg::*;
  import enm_code_pkg::*;
  import enm_code_model_pkg::*;
  import enm_harq_model_pkg::*;
  import enm_tb_pkg::*;
  import enm_tb_tests_pkg::*;

  // events whose counter and cause are raced against a clear
  typedef enum int {
    RaceMalformed,
    RaceTxError,
    RaceLate
  } race_e;

  class enm_reg_tests extends enm_tests;

    // what the registers must hold when no traffic changes them
    bit [31:0] shadow[bit [ApbAddrW-1:0]];
    bit [NumIrqs-1:0] enable_shadow;

    // irq checking of the interrupt test
    bit poll_stop;
    bit poll_running;
    int irq_changes;
    bit irq_written;
    bit [NumIrqs-1:0] status_seen;
    int polls;
    int poll_gap = 1;

    // pool readings under traffic
    bit pool_stop;
    int pool_reads;
    int pool_high_seen;

    function new(enm_env env);
      super.new(env);
    endfunction

    virtual task run_test(string name, output bit found);
      found = 1;
      case (name)
        "regs_map": regs_map();
        "regs_counters": regs_counters();
        "regs_saturate": regs_saturate();
        "regs_saturate_link": regs_saturate_link();
        "regs_clear_race": regs_clear_race();
        "regs_pool": regs_pool();
        "irq_causes": irq_causes();
        default: found = 0;
      endcase
    endtask

    // apb

    // An access whose setup phase is the cycle after the edge the caller has just
    // waited on, so that a test can place its access cycle exactly. The response and
    // irq are sampled at the edge that ends the access cycle.
    task automatic apb_now(bit write, bit [ApbAddrW-1:0] addr, bit [31:0] wdata, bit [3:0] strb,
                           bit [2:0] prot, output bit [31:0] rdata, output bit slverr,
                           output bit irq);
      apb_vif_t vif = env.apb.vif;
      env.apb.busy = 1;
      vif.psel <= 1;
      vif.penable <= 0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= write ? wdata : $urandom;
      vif.pstrb <= write ? strb : 4'b0;
      vif.pprot <= prot;
      @(posedge env.sys.clk);
      vif.penable <= 1;
      @(posedge env.sys.clk);
      if (!vif.pready) tb_error($sformatf("access to %h without pready in its access cycle", addr));
      rdata  = vif.prdata;
      slverr = vif.pslverr;
      irq    = env.sys.irq;
      vif.psel <= 0;
      vif.penable <= 0;
      env.apb.accesses++;
      env.apb.busy = 0;
    endtask

    task automatic apb_wait();
      do @(posedge env.sys.clk); while (env.apb.busy);
    endtask

    task automatic write(bit [ApbAddrW-1:0] addr, bit [31:0] data, bit expect_error = 0,
                         bit [3:0] strb = 4'hF, bit [2:0] prot = 3'($urandom));
      bit [31:0] unused;
      bit slverr;
      bit irq;
      apb_wait();
      apb_now(1, addr, data, strb, prot, unused, slverr, irq);
      if (addr == RegIrqStatus || addr == RegIrqEnable) irq_written = 1;
      if (slverr != expect_error) begin
        tb_error($sformatf(
                 "write %h to %h with strobes %b: pslverr %0d, expected %0d",
                 data,
                 addr,
                 strb,
                 slverr,
                 expect_error
                 ));
      end
    endtask

    task automatic read(bit [ApbAddrW-1:0] addr, output bit [31:0] data, input bit expect_error = 0,
                        input bit [2:0] prot = 3'($urandom));
      bit slverr;
      bit irq;
      apb_wait();
      apb_now(0, addr, '0, '0, prot, data, slverr, irq);
      if (slverr != expect_error) begin
        tb_error($sformatf("read of %h: pslverr %0d, expected %0d", addr, slverr, expect_error));
      end
      if (addr == RegIrqStatus) check_irq(data, irq, "read of IRQ_STATUS");
    endtask

    task automatic expect_reg(bit [ApbAddrW-1:0] addr, bit [31:0] expected, string name);
      bit [31:0] data;
      read(addr, data);
      if (data != expected) tb_error($sformatf("%s reads %h, expected %h", name, data, expected));
    endtask

    function void check_irq(bit [31:0] status, bit irq, string when);
      if (irq != |(status[NumIrqs-1:0] & enable_shadow)) begin
        tb_error($sformatf(
                 "%s: irq %0d with IRQ_STATUS %h and IRQ_ENABLE %h",
                 when,
                 irq,
                 status,
                 enable_shadow
                 ));
      end
    endfunction

    task automatic set_enable(bit [NumIrqs-1:0] enable);
      write(RegIrqEnable, enable);
      enable_shadow  = enable;
      env.irq_enable = enable;
    endtask

    task automatic clear_status(bit [NumIrqs-1:0] bits);
      write(RegIrqStatus, bits);
      env.model.irq_status &= ~bits;
    endtask

    task automatic clear_counters();
      write(RegCounterClear, 1);
      env.model.clear_counters();
    endtask

    function bit [ApbAddrW-1:0] counter_addr(int link, int index);
      return RegCounterBase + LinkCounterStride * link + 4 * index;
    endfunction

    // single beats driven straight onto the streams

    task automatic malformed_beat();
      enm_burst b = burst(clean, urange(0, NumLinks - 1), urange(0, 31), 0, 0, '0);
      b.erase.delete();
      b.malformed = MalHeaderLast;
      env.demod.send(b);
    endtask

    task automatic error_command();
      env.host.send(command(CmdNone, urange(0, NumSlots - 1), 0));
    endtask

    // register map

    task automatic init_shadow();
      shadow.delete();
      shadow[RegMaxTx] = MaxTxReset;
      shadow[RegLifetime] = LifetimeReset;
      shadow[RegTickDiv] = TickDivReset;
      shadow[RegShare] = ShareReset;
      shadow[RegIrqEnable] = 0;
      shadow[RegFlush] = 0;
      enable_shadow = 0;
    endtask

    function bit [31:0] field_mask(bit [ApbAddrW-1:0] addr);
      case (addr)
        RegMaxTx: return 32'h0000_000F;
        RegLifetime: return 32'h0000_FFFF;
        RegTickDiv: return 32'h00FF_FFFF;
        RegShare: return 32'h0000_003F;
        RegIrqEnable: return 32'h0000_00FF;
        RegFlush: return 32'h0000_0007;
        default: return 0;
      endcase
    endfunction

    function bit legal(bit [ApbAddrW-1:0] addr, bit [31:0] value);
      case (addr)
        RegMaxTx, RegLifetime, RegTickDiv: return value != 0;
        RegShare: return value <= 32;
        default: return 1;
      endcase
    endfunction

    function bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] strb);
      bit [31:0] merged = old;
      for (int i = 0; i < 4; i++) if (strb[i]) merged[8*i+:8] = data[8*i+:8];
      return merged;
    endfunction

    // a write to a writable register with the outcome predicted from the shadow
    task automatic write_rw(bit [ApbAddrW-1:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
      bit [31:0] merged = merge(shadow[addr], data, strb) & field_mask(addr);
      bit ok = legal(addr, merged);
      write(addr, data, !ok, strb);
      if (ok) begin
        shadow[addr] = merged;
        if (addr == RegIrqEnable) begin
          enable_shadow  = merged;
          env.irq_enable = merged;
        end
      end
    endtask

    // every register and every counter address against the shadow and the model
    task automatic check_map(string when);
      bit [31:0] data;
      expect_reg(RegVersion, SpecVersion, {"VERSION ", when});
      foreach (shadow[addr]) begin
        expect_reg(addr, shadow[addr], $sformatf("register %h %s", addr, when));
      end
      expect_reg(RegIrqStatus, env.model.irq_status, {"IRQ_STATUS ", when});
      expect_reg(RegPool, env.model.pool_register(), {"POOL ", when});
      expect_reg(RegMalformed, env.model.malformed, {"MALFORMED ", when});
      expect_reg(RegTxError, env.model.tx_error, {"TX_ERROR ", when});
      expect_reg(RegNoticeLost, env.model.notice_lost, {"NOTICE_LOST ", when});
      expect_reg(RegCounterClear, 0, {"COUNTER_CLEAR ", when});
      for (int l = 0; l < NumLinks; l++) begin
        for (int c = 0; c < 16; c++) begin
          bit [31:0] expected = c < NumLinkCounters ? env.model.counters[l][c] : 0;
          expect_reg(counter_addr(l, c), expected, $sformatf("counter %0d of link %0d %s", c, l, when
                     ));
        end
      end
    endtask

    task automatic regs_map();
      bit [ApbAddrW-1:0] read_only[$];
      bit [ApbAddrW-1:0] writable[$] = '{RegMaxTx, RegLifetime, RegTickDiv, RegShare, RegIrqEnable};
      bit [ApbAddrW-1:0] mapped[$];
      bit [31:0] data;
      int unmapped = 0;

      init_shadow();
      env.sink.ready_percent = 100;

      // reset values
      check_map("after reset");
      @(posedge env.sys.clk);
      if (env.sys.irq) tb_error("irq high after reset");

      // counters and causes to read back: bits 0, 1 and 5, link 0 counters 3 and 4
      malformed_beat();
      error_command();
      step(clean, 0, 9, 0, 3, random_payload(), DecNack, 0);
      env.wait_quiet();
      check_map("with counters");

      // read-only registers and every counter address, 13 to 15 included, with every strobe
      // pattern, none included
      read_only = '{RegVersion, RegPool, RegMalformed, RegTxError, RegNoticeLost};
      for (int l = 0; l < NumLinks; l++) for (int c = 0; c < 16; c++) read_only.push_back(counter_addr(l, c));
      foreach (read_only[i]) begin
        for (int strb = 0; strb < 16; strb++) write(read_only[i], 32'hFFFF_FFFF, 1, 4'(strb));
        write(read_only[i], $urandom, 1, 4'($urandom_range(0, 15)));
        write(read_only[i], 32'h0, 1);
        write(read_only[i], 32'h0, 1, 4'b0000);
      end
      check_map("after writes to read-only registers");

      // round trips with legal values, bits outside the fields ignored
      for (int round = 0; round < 40; round++) begin
        foreach (writable[i]) begin
          bit [31:0] value = $urandom;
          if (writable[i] == RegMaxTx) value[3:0] = urange(1, 15);
          if (writable[i] == RegLifetime) value[15:0] = urange(1, 65535);
          if (writable[i] == RegTickDiv) value[23:0] = urange(1, 24'hFFFFFF);
          if (writable[i] == RegShare) value[5:0] = urange(0, 32);
          write_rw(writable[i], value);
          expect_reg(writable[i], shadow[writable[i]], $sformatf(
                     "register %h after writing %h", writable[i], value));
        end
      end
      foreach (writable[i]) begin
        write_rw(writable[i], 32'hFFFF_FFFF);
        expect_reg(writable[i], shadow[writable[i]], "register after writing all ones");
      end
      write_rw(RegShare, 32);
      write_rw(RegShare, 0);
      expect_reg(RegShare, 0, "SHARE of zero");

      // illegal values, also when only bits outside the field are set
      foreach (writable[i]) write_rw(writable[i], 1);
      write_rw(RegMaxTx, 0);
      write_rw(RegMaxTx, 32'hFFFF_FFF0);
      write_rw(RegLifetime, 0);
      write_rw(RegLifetime, 32'hFFFF_0000);
      write_rw(RegTickDiv, 0);
      write_rw(RegTickDiv, 32'hFF00_0000);
      for (int s = 33; s < 64; s++) write_rw(RegShare, s);
      write_rw(RegShare, 32'hFFFF_FF21);
      write_rw(RegShare, 32'h0000_0040);
      check_map("after illegal values");

      // strobes: the merged value is checked, a byte without field bits changes nothing
      write_rw(RegTickDiv, 32'h0000_0100);
      write_rw(RegTickDiv, 32'h0, 4'b0001);
      write_rw(RegTickDiv, 32'h0, 4'b0010);
      write_rw(RegTickDiv, 32'h00AB_0000, 4'b0100);
      write_rw(RegTickDiv, 32'hFF00_0000, 4'b1000);
      write_rw(RegLifetime, 32'h0000_0001);
      write_rw(RegLifetime, 32'h0, 4'b0001);
      write_rw(RegLifetime, 32'h0000_1200, 4'b0010);
      write_rw(RegLifetime, 32'h0, 4'b0001);
      write_rw(RegMaxTx, 32'h0000_0A05);
      write_rw(RegMaxTx, 32'h0000_0A00, 4'b0010);
      write_rw(RegMaxTx, 32'h0, 4'b0001);
      write_rw(RegMaxTx, 32'h3, 4'b0001);
      write_rw(RegShare, 32);
      write_rw(RegShare, 32'h21, 4'b0001);
      write_rw(RegShare, 32'h1F00, 4'b0010);
      write_rw(RegIrqEnable, 32'h5A);
      write_rw(RegIrqEnable, 32'hFFFF_FFFF, 4'b1110);
      check_map("after byte writes");
      for (int round = 0; round < 150; round++) begin
        bit [ApbAddrW-1:0] addr = writable[urange(0, writable.size() - 1)];
        bit [31:0] value = chance(30) ? 32'h0 : $urandom;
        if (chance(30)) value[7:0] = urange(0, 40);
        write_rw(addr, value, 4'($urandom));
        expect_reg(addr, shadow[addr], $sformatf("register %h after a byte write", addr));
      end

      // no strobe: even a zero, a legal new value or a go bit changes nothing
      foreach (writable[i]) begin
        write(writable[i], 32'h0, 0, 4'b0000);
        write(writable[i], ~shadow[writable[i]], 0, 4'b0000);
        write(writable[i], 32'hFFFF_FFFF, 0, 4'b0000);
      end
      write(RegShare, 32'hFFFF_FFFF, 0, 4'b0000);
      write(RegIrqStatus, 32'hFF, 0, 4'b0000);
      write(RegCounterClear, 32'h1, 0, 4'b0000);
      write(RegFlush, 32'h107, 0, 4'b0000);
      read(RegFlush, data);
      if (data != 0) tb_error($sformatf("FLUSH reads %h after a write without strobes", data));
      check_map("after writes without strobes");

      // pprot has no effect on any access
      for (int prot = 0; prot < 8; prot++) begin
        bit [31:0] value = urange(1, 15);
        write(RegMaxTx, value, 0, 4'hF, 3'(prot));
        shadow[RegMaxTx] = value;
        read(RegMaxTx, data, 0, 3'(prot));
        if (data != value) tb_error($sformatf("MAX_TX reads %h with pprot %0d", data, prot));
        read(RegVersion, data, 0, 3'(prot));
        if (data != SpecVersion) tb_error($sformatf("VERSION reads %h with pprot %0d", data, prot));
        read(counter_addr(0, CntLate), data, 0, 3'(prot));
        if (data != env.model.counters[0][CntLate])
          tb_error($sformatf("late counter reads %h with pprot %0d", data, prot));
        write(RegVersion, 0, 1, 4'hF, 3'(prot));
        write(RegMaxTx, 0, 1, 4'hF, 3'(prot));
        read(12'h004, data, 1, 3'(prot));
        write(12'h03A, 0, 1, 4'hF, 3'(prot));
      end

      // unmapped and unaligned addresses, read data zero
      mapped = '{
          RegVersion, RegMaxTx, RegLifetime, RegTickDiv, RegShare, RegIrqStatus,
          RegIrqEnable, RegPool, RegMalformed, RegTxError, RegNoticeLost, RegCounterClear, RegFlush
      };
      for (int l = 0; l < NumLinks; l++) for (int c = 0; c < 16; c++) mapped.push_back(counter_addr(l, c));
      for (int addr = 0; addr < (1 << ApbAddrW); addr += 4) begin
        bit known = 0;
        foreach (mapped[i]) if (mapped[i] == addr) known = 1;
        if (known) continue;
        unmapped++;
        read(addr, data, 1);
        if (data != 0) tb_error($sformatf("unmapped address %h reads %h", addr, data));
        write(addr, 32'hFFFF_FFFF, 1);
        write(addr, 32'h1, 1, 4'($urandom_range(1, 15)));
      end
      if (unmapped != (1 << ApbAddrW) / 4 - 13 - NumLinks * 16)
        tb_error($sformatf("%0d unmapped words", unmapped));
      foreach (mapped[i]) begin
        for (int offset = 1; offset < 4; offset++) begin
          read(mapped[i] + offset, data, 1);
          write(mapped[i] + offset, 32'h1, 1);
        end
      end
      write(RegCounterClear + 1, 32'h1, 1);
      write(RegIrqStatus + 2, 32'hFF, 1);
      write(RegFlush + 1, 32'h101, 1);
      check_map("after unmapped and unaligned accesses");

      // COUNTER_CLEAR is write-only and acts on bit 0 alone
      write(RegCounterClear, 32'hFFFF_FFFE);
      expect_reg(RegCounterClear, 0, "COUNTER_CLEAR");
      check_map("after COUNTER_CLEAR without bit 0");
      clear_back_to_back();
      expect_reg(RegCounterClear, 0, "COUNTER_CLEAR after a clear");
      check_map("after COUNTER_CLEAR");

      // IRQ_STATUS is write-one-to-clear in byte 0
      malformed_beat();
      step(clean, 1, 9, 0, 2, random_payload(), DecNack, 0);
      error_command();
      env.wait_quiet();
      expect_reg(RegIrqStatus, 8'h23, "IRQ_STATUS with three causes");
      write(RegIrqStatus, 32'h0);
      write(RegIrqStatus, 32'hFFFF_FF00);
      write(RegIrqStatus, 32'hFF, 0, 4'b1110);
      expect_reg(RegIrqStatus, 8'h23, "IRQ_STATUS after writes of zero to its bits");
      write(RegIrqStatus, 32'hDE);
      env.model.irq_status &= ~8'hDE;
      expect_reg(RegIrqStatus, 8'h21, "IRQ_STATUS after clearing bit 1");
      for (int enable = 0; enable < 256; enable += 17) begin
        set_enable(enable);
        shadow[RegIrqEnable] = enable;
        expect_reg(RegIrqStatus, 8'h21, "IRQ_STATUS");
      end
      write(RegIrqStatus, 32'hFF);
      env.model.irq_status = 0;
      expect_reg(RegIrqStatus, 0, "IRQ_STATUS after clearing every bit");

      // FLUSH: link field, busy bit, a second write refused whatever its strobes
      flush_checks();
      check_map("at the end");
      env.configure(MaxTxReset, LifetimeReset, TickDivReset, ShareReset);
      env.final_check();
    endtask

    // reads right behind the clear, of a per-link and a global counter
    task automatic clear_back_to_back();
      bit [31:0] data;
      bit slverr;
      bit irq;
      if (env.model.counters[0][CntLate] == 0 || env.model.malformed == 0)
        tb_error("counters to clear are zero");
      apb_wait();
      apb_now(1, RegCounterClear, 32'hFFFF_FFFF, 4'hF, 3'($urandom), data, slverr, irq);
      if (slverr) tb_error("COUNTER_CLEAR refused");
      env.model.clear_counters();
      apb_now(0, counter_addr(0, CntLate), '0, '0, 3'($urandom), data, slverr, irq);
      if (data != 0 || slverr) tb_error($sformatf("late counter reads %h right after the clear", data));
      apb_now(0, RegMalformed, '0, '0, 3'($urandom), data, slverr, irq);
      if (data != 0 || slverr) tb_error($sformatf("MALFORMED reads %h right after the clear", data));
    endtask

    task automatic flush_checks();
      bit [31:0] data;
      bit [31:0] unused;
      bit slverr;
      bit irq;
      write_rw(RegFlush, 32'h0000_0005);
      expect_reg(RegFlush, 5, "FLUSH link field");
      write_rw(RegFlush, 32'hFFFF_FEFA);
      expect_reg(RegFlush, 2, "FLUSH link field with high bits");

      // writes back to back with the one that starts the flush
      apb_wait();
      apb_now(1, RegFlush, 32'h103, 4'hF, 3'($urandom), unused, slverr, irq);
      if (slverr) tb_error("flush start refused");
      apb_now(0, RegFlush, '0, '0, 3'($urandom), data, slverr, irq);
      if (!data[8]) tb_error($sformatf("FLUSH reads %h in the cycle after a flush start", data));
      if (data[2:0] != 3) tb_error($sformatf("FLUSH link field %0d while its flush runs", data[2:0]));
      apb_now(1, RegFlush, 32'h106, 4'hF, 3'($urandom), unused, slverr, irq);
      if (!slverr) tb_error("FLUSH written while a flush runs without pslverr");
      apb_now(1, RegFlush, 32'h106, 4'b0000, 3'($urandom), unused, slverr, irq);
      if (!slverr) tb_error("FLUSH written without strobes while a flush runs without pslverr");
      apb_now(1, RegFlush, 32'h004, 4'b0001, 3'($urandom), unused, slverr, irq);
      if (!slverr) tb_error("FLUSH link written while a flush runs without pslverr");
      apb_now(0, RegFlush, '0, '0, 3'($urandom), data, slverr, irq);
      if (data[2:0] != 3) tb_error("a refused FLUSH write changed the link field");
      do read(RegFlush, data); while (data[8]);
      if (data != 3) tb_error($sformatf("FLUSH reads %h after its flush", data));
      env.model.flush(3);
      shadow[RegFlush] = 3;

      // a flush started by the byte that holds bit 8 takes the link field as it is
      write_rw(RegFlush, 32'h0000_0006);
      write(RegFlush, 32'h0000_0100, 0, 4'b0010);
      do read(RegFlush, data); while (data[8]);
      if (data != 6) tb_error($sformatf("FLUSH reads %h after a byte-wide flush start", data));
      env.model.flush(6);
    endtask

    // counters after random traffic

    task automatic regs_counters();
      int frames = 2;
      bit ranks[ListSize+1];
      $value$plusargs("FRAMES=%d", frames);

      // a lifetime of 6.5 million cycles, longer than the run
      env.configure(urange(4, 6), 65535, 100, ShareReset);
      env.sink.ready_percent = 80;
      env.mod_monitor.ready_percent = 70;
      env.demod.gap_percent = 10;
      fork
        pool_watch();
      join_none

      // first round: injected bursts on every link, checked and cleared at a quiet point
      inject_bursts(30);
      env.wait_quiet();
      $display("first round over at cycle %0d", env.sys.cycle);
      env.settle_timeouts();
      check_counters("after the first round");
      clear_counters();
      check_counters("after COUNTER_CLEAR");

      // second round: remote nodes on processes 0 to 15, injected bursts on 16 to 23
      for (int l = 0; l < NumLinks; l++) begin
        enm_channel c = new();
        enm_node n;
        c.noisy = 1;
        c.esn0_db = real'(urange(15, 60)) / 10.0;
        c.qpsk = chance(50);
        c.erase_percent = urange(0, 10);
        c.fade_percent = 20;
        c.erased_burst_percent = 10;
        n = env.add_node(l, c, frames);
        n.first_proc = 0;
        n.procs = 16;
        n.start_gap_min = 1000;
        n.start_gap_max = 20000;
        n.delay_min = 8000;
        n.delay_max = 30000;
        n.busy_backoff = 20000;
        n.run();
      end
      fork
        random_commands(30);
        inject_bursts(40);
      join
      env.wait_nodes(3000000);
      env.wait_quiet();
      $display("second round over at cycle %0d", env.sys.cycle);
      list_rank_frames(ranks);
      $display("list ranks over at cycle %0d", env.sys.cycle);

      // busy refusals on link 7 with a share of 4, on processes without a buffer
      env.configure(env.model.max_tx, 65535, 100, 4);
      for (int p = 16; p < 32; p++) begin
        if (env.model.processes[7][p].state == ProcActive) continue;
        if (env.model.held(7) < 4) begin
          env.demod.send(burst(junk, 7, p, 5, 0, random_payload()));
          env.wait_quiet();
        end else begin
          step(clean, 7, p, 5, 0, random_payload(), DecBusy, 0);
          break;
        end
      end
      if (env.scoreboard.type_seen[DecBusy] == 0) tb_error("no busy refusal");

      // every buffer still held times out
      env.wait_quiet();
      env.settle_timeouts();
      write(RegLifetime, 1);
      env.model.lifetime = 1;
      env.wait_cycles(2000);
      pool_stop = 1;
      env.final_check();
      for (int l = 0; l < NumLinks; l++) begin
        for (int c = 0; c < NumLinkCounters; c++) begin
          if (env.model.counters[l][c] == 0 && c < int'(CntRank2))
            $display("note: counter %0d of link %0d stayed zero", c, l);
        end
      end
      for (int rank = 2; rank <= ListSize; rank++) begin
        if (!ranks[rank]) $display("note: no frame passing at rank %0d in this run", rank);
      end
      $display("POOL read %0d times under traffic, high-water %0d", pool_reads, pool_high_seen);
    endtask

    task automatic check_counters(string when);
      for (int l = 0; l < NumLinks; l++) begin
        for (int c = 0; c < 16; c++) begin
          bit [31:0] expected = c < NumLinkCounters ? env.model.counters[l][c] : 0;
          env.check_reg(counter_addr(l, c), expected, $sformatf(
                        "counter %0d of link %0d %s", c, l, when));
        end
      end
      env.check_reg(RegMalformed, env.model.malformed, {"MALFORMED ", when});
      env.check_reg(RegTxError, env.model.tx_error, {"TX_ERROR ", when});
      env.check_reg(RegNoticeLost, env.model.notice_lost, {"NOTICE_LOST ", when});
      env.check_reg(RegPool, env.model.pool_register(), {"POOL ", when});
    endtask

    // single bursts on processes 16 to 23 of every link: late, duplicate, erased,
    // restarting, failing, malformed, and frames that hold their buffer
    int injected_link[$];
    int injected_proc[$];
    int injected_seq[$];

    task automatic inject_bursts(int count);
      for (int i = 0; i < count; i++) begin
        int link = urange(0, NumLinks - 1);
        int proc_id = urange(16, 23);
        int seq = urange(0, 2);
        int pick = urange(0, 99);
        payload_t p;
        enm_channel c;
        enm_burst b;

        // a repeat of an earlier frame, a duplicate once that frame is delivered
        if (injected_link.size() > 0 && chance(20)) begin
          int earlier = urange(0, injected_link.size() - 1);
          link = injected_link[earlier];
          proc_id = injected_proc[earlier];
          seq = injected_seq[earlier];
        end
        injected_link.push_back(link);
        injected_proc.push_back(proc_id);
        injected_seq.push_back(seq);

        p = storm_payload(link, proc_id, seq);
        c = chance(50) || env.model.allocated() > 12 ? clean.copy() : junk.copy();
        c.qpsk = chance(50);
        if (pick < 15) b = burst(erased, link, proc_id, seq, urange(0, 4), p);
        else if (pick < 30) b = burst(clean, link, proc_id, seq, urange(1, 4), p);
        else if (pick < 60) b = burst(c, link, proc_id, seq, 0, p);
        else if (pick < 75) b = burst(clean, link, proc_id, seq, urange(0, 4), p);
        else begin
          b = burst(clean, link, proc_id, seq, urange(0, 4), p);
          case (urange(0, 3))
            0: begin
              b.inc = urange(5, 7);
              b.malformed = MalIncRange;
            end
            1: begin
              void'(b.erase.pop_back());
              b.malformed = MalShort;
            end
            2: begin
              b.erase.push_back(0);
              b.llr.push_back(8'sd20);
              if (b.fmt) b.llr.push_back(8'sd20);
              b.malformed = MalLong;
            end
            default: begin
              b.erase.delete();
              b.malformed = MalHeaderLast;
            end
          endcase
        end
        env.demod.send(b);
        while (env.demod.queue.size() > 3) @(posedge env.sys.clk);
        if (chance(20)) env.wait_cycles(urange(0, 20000));
      end
    endtask

    // frames whose first candidate fails the crc, sent on link 5 process 16 and up
    task automatic list_rank_frames(output bit found[ListSize+1]);
      enm_channel c = clean.copy();
      int attempts = 3000;
      int next_proc = 16;
      $value$plusargs("ATTEMPTS=%d", attempts);
      c.noisy   = 1;
      c.esn0_db = 3.0;
      foreach (found[i]) found[i] = 0;
      for (int attempt = 0; attempt < attempts; attempt++) begin
        payload_t p = random_payload();
        enm_burst b = burst(c, 5, 16, 0, 0, p);
        llr_buffer_t combined;
        decode_result_t result;
        for (int i = 0; i < NumPositions; i++) combined[i] = 0;
        for (int i = 0; i < enm_code::inc_length(0); i++) begin
          combined[enm_code::tx_position(0, i)] = byte'(b.scaled(i));
        end
        result = enm_decoder_ref::predict(combined, 5'b00001);
        if (result.pass && result.rank > 1 && !found[result.rank] && next_proc < 32) begin
          found[result.rank] = 1;
          b.proc_id = next_proc++;
          b.seq = 7;
          env.demod.send(b);
          env.wait_quiet();
          if (found[2] && found[3] && found[4]) break;
        end
      end
    endtask

    // POOL under traffic: occupancy within the pool, a high-water mark that never falls
    task automatic pool_watch();
      int high = 0;
      pool_stop = 0;
      pool_reads = 0;
      while (!pool_stop) begin
        bit [31:0] data;
        env.wait_cycles(urange(100, 600));
        if (pool_stop) break;
        env.read_reg(RegPool, data);
        pool_reads++;
        if (data[31:14] != 0 || data[7:6] != 0) tb_error($sformatf("POOL reads %h", data));
        if (data[5:0] > NumBufs || data[13:8] > NumBufs)
          tb_error($sformatf("POOL reads %h, beyond the pool", data));
        if (data[13:8] < data[5:0])
          tb_error($sformatf("POOL reads %h, high-water mark below the occupancy", data));
        if (data[13:8] < high)
          tb_error($sformatf("POOL high-water mark fell from %0d to %0d", high, data[13:8]));
        high = data[13:8];
        if (high > pool_high_seen) pool_high_seen = high;
      end
    endtask

    // pool occupancy and its high-water mark

    task automatic regs_pool();
      bit [31:0] data;
      env.sink.ready_percent = 100;
      env.configure(MaxTxReset, LifetimeReset, TickDivReset, 4);
      fork
        pool_watch();
      join_none

      // five failing frames back to back on five links
      env.demod.burst_gap_max = 0;
      for (int l = 0; l < 5; l++) env.demod.send(burst(junk, l, 0, 1, 0, random_payload()));
      env.wait_quiet();
      expect_pool(5, 5, "after five failing frames");

      // an erased new frame abandons one, a delivery leaves the count alone
      step(erased, 0, 0, 2, 0, random_payload(), DecNack, 0);
      step(clean, 6, 3, 0, 0, random_payload(), DecAck);
      expect_pool(4, 5, "after a frame abandoned");

      // COUNTER_CLEAR keeps the high-water mark
      clear_counters();
      expect_pool(4, 5, "after COUNTER_CLEAR");
      check_counters("after COUNTER_CLEAR");

      // a flush frees the link's buffer
      write(RegFlush, 32'h101);
      do env.read_reg(RegFlush, data); while (data[8]);
      env.model.flush(1);
      expect_pool(3, 5, "after a flush");

      // three more raise the mark, a repeat on link 2 combines into its own buffer
      for (int l = 5; l < 8; l++) env.demod.send(burst(junk, l, 1, 1, 0, random_payload()));
      env.demod.send(burst(junk, 2, 0, 1, 1, random_payload()));
      env.wait_quiet();
      expect_pool(6, 6, "after three more");
      clear_counters();
      expect_pool(6, 6, "after a second COUNTER_CLEAR");
      pool_stop = 1;
      env.final_check();

      // reset clears the mark
      env.reset_dut();
      expect_pool(0, 0, "after reset");
      env.final_check();
    endtask

    task automatic expect_pool(int used, int high, string when);
      bit [31:0] data;
      env.read_reg(RegPool, data);
      if (data != {18'b0, 6'(high), 2'b0, 6'(used)}) begin
        tb_error($sformatf(
                 "POOL %s reads %0d used, high-water %0d (%h), expected %0d and %0d",
                 when,
                 data[5:0],
                 data[13:8],
                 data,
                 used,
                 high
                 ));
      end
      if (env.model.pool_register() != {18'b0, 6'(high), 2'b0, 6'(used)}) begin
        tb_error($sformatf("model pool %h %s disagrees with the test", env.model.pool_register(),
                           when));
      end
    endtask

    // saturation

    // one-beat packets back to back: a header with tlast on s_llr is malformed, a
    // command header with cmd 0 on s_pay is a command error
    task automatic stream_errors(int malformed_count, int error_count);
      fork
        if (malformed_count > 0) begin
          llr_vif_t vif = env.demod.vif;
          int taken = 0;
          @(posedge env.sys.clk);
          vif.tvalid <= 1;
          vif.tuser  <= 2'b01;
          vif.tlast  <= 1;
          vif.tdata  <= 32'h0000_0000;
          while (taken < malformed_count) begin
            @(posedge env.sys.clk);
            if (vif.tready) begin
              taken++;
              env.model.note_malformed();
              vif.tdata <= {16'h0, 16'($urandom)};
            end
            if (taken == malformed_count) vif.tvalid <= 0;
          end
        end
        if (error_count > 0) begin
          axis_vif_t vif = env.host.vif;
          int taken = 0;
          @(posedge env.sys.clk);
          vif.tvalid <= 1;
          vif.tuser  <= 1'b1;
          vif.tlast  <= 1;
          vif.tdata  <= 32'h0000_0000;
          while (taken < error_count) begin
            @(posedge env.sys.clk);
            if (vif.tready) begin
              taken++;
              env.model.note_tx_error();
              vif.tdata <= {11'h0, 19'($urandom), 2'b00};
            end
            if (taken == error_count) vif.tvalid <= 0;
          end
        end
      join
    endtask

    task automatic regs_saturate();
      bit [31:0] data;
      env.sink.ready_percent = 100;
      set_enable(8'h03);

      // just below the limit, then at it, then past it
      stream_errors(16'hFFFE, 16'hFFFE);
      env.wait_cycles(20);
      expect_reg(RegMalformed, 16'hFFFE, "MALFORMED below saturation");
      expect_reg(RegTxError, 16'hFFFE, "TX_ERROR below saturation");
      stream_errors(1, 1);
      env.wait_cycles(20);
      expect_reg(RegMalformed, 16'hFFFF, "MALFORMED at saturation");
      expect_reg(RegTxError, 16'hFFFF, "TX_ERROR at saturation");
      stream_errors(300, 300);
      env.wait_cycles(20);
      expect_reg(RegMalformed, 16'hFFFF, "MALFORMED past saturation");
      expect_reg(RegTxError, 16'hFFFF, "TX_ERROR past saturation");
      expect_reg(RegIrqStatus, 8'h03, "IRQ_STATUS after the errors");

      // traffic still decodes, and the counters restart from a clear
      step(clean, 3, 3, 3, 0, random_payload(), DecAck);
      check_counters("at saturation");
      clear_counters();
      stream_errors(3, 2);
      env.wait_cycles(20);
      expect_reg(RegMalformed, 3, "MALFORMED after a clear");
      expect_reg(RegTxError, 2, "TX_ERROR after a clear");
      env.final_check();
    endtask

    // Late bursts of increment 1 (264 LLRs, no decode) on one link, until its late
    // and NACK counters saturate. Outside CI: about 18 million cycles.
    task automatic regs_saturate_link();
      int total = 16'hFFFF + 4;
      int link = 4;
      enm_burst b = burst(clean, link, 7, 2, 1, random_payload());
      $value$plusargs("EVENTS=%d", total);
      env.sink.ready_percent = 100;
      set_enable(1 << IrqLate);
      for (int i = 0; i < total; i++) begin
        late_burst(b);
        if (i == 16'hFFFD || i == 16'hFFFE || i == total - 1) begin
          bit [31:0] expected = i < 16'hFFFF ? i + 1 : 16'hFFFF;
          env.wait_quiet();
          expect_reg(counter_addr(link, CntLate), expected, $sformatf(
                     "late counter after %0d late bursts", i + 1));
          expect_reg(counter_addr(link, CntNack), expected, $sformatf(
                     "NACK counter after %0d late bursts", i + 1));
        end
        if (i % 8192 == 0) $display("%0d late bursts at cycle %0d", i, env.sys.cycle);
      end
      env.wait_quiet();
      check_counters("at saturation");
      clear_counters();
      late_burst(b);
      env.wait_quiet();
      expect_reg(counter_addr(link, CntLate), 1, "late counter after a clear");
      env.final_check();
    endtask

    // a late burst driven without gaps, admitted to the scoreboard at its last beat
    task automatic late_burst(enm_burst b);
      llr_vif_t vif = env.demod.vif;
      enm_burst copy = new b;
      @(posedge env.sys.clk);
      vif.tvalid <= 1;
      vif.tuser  <= 2'b01;
      vif.tlast  <= 0;
      vif.tdata  <= b.header();
      for (int i = 0; i <= b.beats(); i++) begin
        do @(posedge env.sys.clk); while (!vif.tready);
        if (i < b.beats()) begin
          vif.tuser <= 2'b00;
          vif.tdata <= {24'h0, b.llr[i]};
          vif.tlast <= i == b.beats() - 1;
        end
      end
      vif.tvalid <= 0;
      copy.admit_cycle = env.sys.cycle;
      env.scoreboard.admit(copy);
    endtask

    // clears in the same cycle as an event

    // The beats of one event, the last presented in cycle lead + beats - 1 after the
    // edge the caller has just waited on, and an apb write whose access cycle is
    // offset from that last beat. placed is cleared when a beat waited for tready.
    task automatic race_trial(race_e kind, bit do_write, bit [ApbAddrW-1:0] addr,
                              bit [31:0] data, int offset, output bit placed,
                              output int irq_rise);
      int lead = 16;
      int beats;
      bit [31:0] beat_data[$];
      bit [1:0] beat_user[$];
      enm_burst b;
      enm_tx_command c;
      bit slverr;
      bit irq;
      bit [31:0] unused;

      case (kind)
        RaceMalformed: begin
          b = burst(clean, 2, 5, 0, 0, '0);
          b.erase.delete();
          b.malformed = MalHeaderLast;
          beat_data.push_back(b.header());
          beat_user.push_back(2'b01);
        end
        RaceTxError: begin
          c = command(CmdNone, 4, 0);
          beat_data.push_back(c.header());
          beat_user.push_back(2'b01);
        end
        default: begin
          b = burst(clean, 6, 20, 0, 1, '0);
          beat_data.push_back(b.header());
          beat_user.push_back(2'b01);
          for (int i = 0; i < b.beats(); i++) begin
            beat_data.push_back({24'h0, b.llr[i]});
            beat_user.push_back(2'b00);
          end
        end
      endcase
      beats = beat_data.size();
      placed = 1;
      irq_rise = -1;

      fork
        begin
          repeat (lead) @(posedge env.sys.clk);
          for (int i = 0; i < beats; i++) begin
            if (kind == RaceTxError) begin
              env.host.vif.tvalid <= 1;
              env.host.vif.tdata  <= beat_data[i];
              env.host.vif.tuser  <= beat_user[i][0];
              env.host.vif.tlast  <= i == beats - 1;
              @(posedge env.sys.clk);
              while (!env.host.vif.tready) begin
                placed = 0;
                @(posedge env.sys.clk);
              end
            end else begin
              env.demod.vif.tvalid <= 1;
              env.demod.vif.tdata  <= beat_data[i];
              env.demod.vif.tuser  <= beat_user[i];
              env.demod.vif.tlast  <= i == beats - 1;
              @(posedge env.sys.clk);
              while (!env.demod.vif.tready) begin
                placed = 0;
                @(posedge env.sys.clk);
              end
            end
          end
          env.host.vif.tvalid  <= 0;
          env.demod.vif.tvalid <= 0;
          if (kind == RaceMalformed) env.scoreboard.malformed(b);
          else if (kind == RaceTxError) env.scoreboard.command(c);
          else begin
            b.admit_cycle = env.sys.cycle;
            env.scoreboard.admit(b);
          end
        end
        if (do_write) begin
          repeat (lead + beats - 2 + offset) @(posedge env.sys.clk);
          apb_now(1, addr, data, 4'hF, 3'($urandom), unused, slverr, irq);
          if (slverr) tb_error($sformatf("write of %h to %h refused", data, addr));
        end
        begin
          // edges from the cycle of the last beat to the first irq sampled high
          int edges = 0;
          repeat (lead + beats - 1) @(posedge env.sys.clk);
          while (edges < 400 && irq_rise < 0) begin
            @(posedge env.sys.clk);
            edges++;
            if (env.sys.irq) irq_rise = edges;
          end
        end
      join
    endtask

    function bit [ApbAddrW-1:0] race_counter(race_e kind);
      case (kind)
        RaceMalformed: return RegMalformed;
        RaceTxError: return RegTxError;
        default: return counter_addr(6, CntLate);
      endcase
    endfunction

    function int race_cause(race_e kind);
      case (kind)
        RaceMalformed: return IrqMalformed;
        RaceTxError: return IrqTxError;
        default: return IrqLate;
      endcase
    endfunction

    // one trial of a sweep, repeated when a beat had to wait, returning what the
    // counter or the cause bit holds afterwards
    task automatic race_point(race_e kind, bit counter, int offset, output int result);
      bit placed = 0;
      int rise;
      bit [31:0] data;
      for (int attempt = 0; attempt < 3 && !placed; attempt++) begin
        env.wait_quiet();
        if (counter) begin
          // two events before, so that a lost clear or a lost event shows
          clear_counters();
          for (int i = 0; i < 2; i++) begin
            @(posedge env.sys.clk);
            race_trial(kind, 0, '0, '0, 0, placed, rise);
          end
          env.wait_quiet();
          env.wait_cycles(20);
          read(race_counter(kind), data);
          if (data != 2) tb_error($sformatf("%s counter reads %0d after two events", kind.name(), data));
        end else begin
          clear_status(8'hFF);
        end
        @(posedge env.sys.clk);
        if (counter) race_trial(kind, 1, RegCounterClear, 32'h1, offset, placed, rise);
        else race_trial(kind, 1, RegIrqStatus, 32'(1) << race_cause(kind), offset, placed, rise);
        env.wait_quiet();
        env.wait_cycles(20);
      end
      if (!placed) tb_error($sformatf("%s trial could not be placed", kind.name()));
      if (counter) begin
        read(race_counter(kind), data);
        result = data;
        if (kind == RaceLate) begin
          read(counter_addr(6, CntNack), data);
          if (data != result)
            tb_error($sformatf("NACK counter %0d differs from the late counter %0d", data, result));
        end
      end else begin
        read(RegIrqStatus, data);
        result = data[race_cause(kind)];
        if ((data & ~(32'(1) << race_cause(kind))) != 0)
          tb_error($sformatf("IRQ_STATUS %h holds another cause", data));
      end
    endtask

    task automatic race_sweep(race_e kind);
      int rise;
      bit placed;
      int first;
      int last;
      int counter_results[$];
      int status_results[$];
      int counter_boundary = -100;
      int status_boundary = -100;
      string line_counter = "";
      string line_status = "";

      // where the cause shows on irq
      env.wait_quiet();
      clear_status(8'hFF);
      set_enable(1 << race_cause(kind));
      @(posedge env.sys.clk);
      race_trial(kind, 0, '0, '0, 0, placed, rise);
      env.wait_quiet();
      if (!placed || rise < 0) begin
        tb_error($sformatf("%s raised no irq (placed %0d)", kind.name(), placed));
        return;
      end
      clear_status(8'hFF);
      set_enable(0);
      first = rise - 8;
      last  = rise + 3;

      for (int offset = first; offset <= last; offset++) begin
        int result;
        race_point(kind, 1, offset, result);
        counter_results.push_back(result);
        line_counter = {line_counter, $sformatf(" %0d", result)};
        race_point(kind, 0, offset, result);
        status_results.push_back(result);
        line_status = {line_status, $sformatf(" %0d", result)};
      end
      $display("%s: irq %0d cycles after the last beat; offsets %0d to %0d", kind.name(), rise,
               first, last);
      $display("  counter after COUNTER_CLEAR:%s", line_counter);
      $display("  cause after IRQ_STATUS clear:%s", line_status);

      // the counter reads 1 while the clear comes first and 0 from the event's cycle on
      foreach (counter_results[i]) begin
        if (counter_results[i] > 1) begin
          tb_error($sformatf(
                   "%s: counter %0d with the clear at offset %0d, the clear was lost",
                   kind.name(),
                   counter_results[i],
                   first + i
                   ));
        end
        if (i > 0 && counter_results[i] > counter_results[i-1])
          tb_error($sformatf("%s: counter results not monotonic", kind.name()));
        if (counter_results[i] == 0 && counter_boundary == -100) counter_boundary = first + i;
      end

      // the cause stays set while the clear is not later than the cause
      foreach (status_results[i]) begin
        if (i > 0 && status_results[i] > status_results[i-1])
          tb_error($sformatf("%s: cause results not monotonic", kind.name()));
        if (status_results[i] == 1) status_boundary = first + i;
      end
      // irq rises in the cycle after the one in which the cause is taken
      if (status_boundary != rise - 2) begin
        tb_error($sformatf(
                 "%s: cause taken at offset %0d, irq first sampled high %0d cycles after the last beat",
                 kind.name(),
                 status_boundary,
                 rise
                 ));
      end
      if (counter_boundary == -100 || counter_boundary == first)
        tb_error($sformatf("%s: the sweep does not reach both sides of the event", kind.name()));
      if (status_boundary == -100 || status_boundary == last)
        tb_error($sformatf("%s: the sweep does not reach both sides of the cause", kind.name()));

      // the event and its cause share a cycle, so both rules meet at that cycle
      if (counter_boundary != status_boundary) begin
        tb_error($sformatf(
                 "%s: first clear that loses the event at offset %0d, last clear that keeps the cause at %0d",
                 kind.name(),
                 counter_boundary,
                 status_boundary
                 ));
      end

      env.wait_quiet();
      clear_counters();
      clear_status(8'hFF);
    endtask

    task automatic regs_clear_race();
      env.sink.ready_percent = 100;
      env.demod.gap_percent = 0;
      init_shadow();
      race_sweep(RaceMalformed);
      race_sweep(RaceTxError);
      race_sweep(RaceLate);
      env.final_check();
    endtask

    // interrupt causes

    // IRQ_STATUS read back to back, irq compared with every reading, and irq allowed
    // to change at most once between two readings unless a write came between them
    task automatic irq_poll();
      bit last_irq = env.sys.irq;
      bit [31:0] previous = 0;
      poll_stop = 0;
      poll_running = 1;
      fork
        begin
          while (!poll_stop) begin
            @(posedge env.sys.clk);
            if (env.sys.irq != last_irq) begin
              irq_changes++;
              last_irq = env.sys.irq;
            end
          end
        end
        begin
          // a pause between readings lets the test's own accesses in
          while (!poll_stop) begin
            bit [31:0] data;
            bit slverr;
            bit irq;
            repeat (poll_gap) @(posedge env.sys.clk);
            if (env.apb.busy) continue;
            apb_now(0, RegIrqStatus, '0, '0, 3'($urandom), data, slverr, irq);
            polls++;
            if (slverr) tb_error("read of IRQ_STATUS refused");
            check_irq(data, irq, "IRQ_STATUS polled");
            if (irq_changes > 1 && !irq_written)
              tb_error($sformatf("irq changed %0d times between two readings", irq_changes));
            if ((previous & ~data) != 0 && !irq_written)
              tb_error($sformatf("IRQ_STATUS fell from %h to %h without a write", previous, data));
            status_seen |= data[NumIrqs-1:0];
            previous = data;
            irq_changes = 0;
            irq_written = 0;
          end
        end
      join
      poll_running = 0;
    endtask

    task automatic wait_cause(int cause, longint limit = 400000);
      longint start = env.sys.cycle;
      status_seen = 0;
      while (!status_seen[cause] && env.sys.cycle - start < limit) @(posedge env.sys.clk);
      if (!status_seen[cause]) tb_error($sformatf("interrupt cause %0d never raised", cause));
    endtask

    // a cause raised with its enable off, then on, then cleared
    task automatic cause_checks(int cause);
      bit [31:0] data;
      set_enable(8'hFF & ~(8'(1) << cause));
      read(RegIrqStatus, data);
      if (!data[cause]) tb_error($sformatf("cause %0d not in IRQ_STATUS", cause));
      if (env.sys.irq && (data & ~(32'(1) << cause)) == 0) tb_error("irq high with its cause masked");
      clear_status(~(8'(1) << cause));
      irq_edge_write(RegIrqEnable, 32'(1) << cause, 0, 1, $sformatf("cause %0d enabled", cause));
      enable_shadow  = 1 << cause;
      env.irq_enable = enable_shadow;
      env.scoreboard.coverage.irq_cg.sample(cause);
      write(RegIrqStatus, 32'hFF, 0, 4'b1110);
      write(RegIrqStatus, 32'hFF & ~(32'(1) << cause));
      expect_reg(RegIrqStatus, 32'(1) << cause, $sformatf("IRQ_STATUS with cause %0d", cause));
      set_enable(0);
      set_enable(8'hFF);
      @(posedge env.sys.clk);
      if (!env.sys.irq) tb_error("irq low with every cause enabled");
      irq_edge_write(RegIrqStatus, 32'(1) << cause, 1, 0, $sformatf("cause %0d cleared", cause));
      env.model.irq_status[cause] = 0;
      read(RegIrqStatus, data);
      if (data[cause]) tb_error($sformatf("cause %0d survived its clear", cause));
      set_enable(0);
    endtask

    // irq in the access cycle of a write and in the cycle after it, when the write
    // has taken effect
    task automatic irq_edge_write(bit [ApbAddrW-1:0] addr, bit [31:0] data, bit during,
                                  bit later, string when);
      bit [31:0] unused;
      bit slverr;
      bit irq;
      apb_wait();
      apb_now(1, addr, data, 4'hF, 3'($urandom), unused, slverr, irq);
      irq_written = 1;
      if (slverr) tb_error($sformatf("%s: write refused", when));
      if (irq != during) tb_error($sformatf("%s: irq %0d in the access cycle", when, irq));
      @(posedge env.sys.clk);
      if (env.sys.irq != later) begin
        tb_error($sformatf("%s: irq %0d in the cycle after the write", when, env.sys.irq));
      end
    endtask

    task automatic irq_causes();
      longint start;
      longint deadline;
      env.sink.ready_percent = 100;
      env.configure(MaxTxReset, 760, 1000, 0);
      set_enable(0);
      fork
        irq_poll();
      join_none

      // malformed burst, command error, late burst, delivery, failure
      malformed_beat();
      wait_cause(IrqMalformed);
      cause_checks(IrqMalformed);
      error_command();
      wait_cause(IrqTxError);
      cause_checks(IrqTxError);
      env.demod.send(burst(clean, 1, 1, 1, 4, random_payload()));
      wait_cause(IrqLate);
      env.wait_quiet();
      cause_checks(IrqLate);
      env.demod.send(burst(clean, 2, 2, 2, 0, random_payload()));
      wait_cause(IrqDelivered);
      env.wait_quiet();
      cause_checks(IrqDelivered);
      write(RegMaxTx, 1);
      env.model.max_tx = 1;
      env.demod.send(burst(erased, 3, 3, 3, 0, random_payload()));
      wait_cause(IrqFail);
      env.wait_quiet();
      cause_checks(IrqFail);
      write(RegMaxTx, MaxTxReset);
      env.model.max_tx = MaxTxReset;

      // busy refusal with the pool full and no share, irq read sparsely over long waits
      poll_gap = 64;
      env.demod.burst_gap_max = 0;
      for (int b = 0; b < NumBufs; b++) begin
        env.demod.send(burst(junk, b % NumLinks, 8 + b / NumLinks, 0, 0, random_payload()));
      end
      env.wait_quiet(3000000);
      check_pool(NumBufs);
      poll_gap = 1;
      env.demod.send(burst(clean, 0, 30, 0, 0, random_payload()));
      wait_cause(IrqBusy);
      env.wait_quiet();
      cause_checks(IrqBusy);

      // m_pay stalled: the first timeout, then a new frame whose notice finds the
      // queue full once the other 32 have timed out
      env.sink.stall = 1;
      poll_gap = 64;
      start = env.sys.cycle;
      wait_cause(IrqTimeout, 1000000);
      cause_checks(IrqTimeout);
      deadline = env.model.deadline_last(0) + 100;
      while (env.sys.cycle < deadline) @(posedge env.sys.clk);
      env.demod.send(burst(junk, 0, 31, 0, 0, random_payload()));
      start = env.sys.cycle;
      while (env.scoreboard.admitted.size() == 0 && env.sys.cycle - start < 100000) begin
        @(posedge env.sys.clk);
      end
      if (env.scoreboard.admitted.size() == 0) tb_error("burst not admitted with notices queued");
      wait_cause(IrqNoticeLost, 1000000);
      cause_checks(IrqNoticeLost);
      check_pool(0);
      env.sink.stall = 0;
      env.wait_quiet();
      for (int b = 0; b < NumBufs; b++) begin
        while (env.model.deadline_uncertain(b, env.sys.cycle)) @(posedge env.sys.clk);
      end
      env.model.advance(env.sys.cycle);
      env.scoreboard.match_notices();
      if (env.model.notices.size() != 1) begin
        tb_error($sformatf("%0d notices left, expected the one lost", env.model.notices.size()));
      end else begin
        void'(env.model.notices.pop_back());
        env.model.notice_lost++;
      end

      // the causes were cleared as they were checked
      poll_stop = 1;
      wait (!poll_running);
      clear_status(8'hFF);
      env.model.irq_status = 0;
      $display("IRQ_STATUS read %0d times", polls);
      env.final_check();
    endtask

  endclass

endpackage
