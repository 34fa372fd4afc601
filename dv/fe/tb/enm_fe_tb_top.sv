module enm_fe_tb_top;
  import enm_fe_tb_pkg::*;
  import enm_fe_tb_env_pkg::*;

  // 96 MHz
  logic clk;
  initial clk = 0;
  always #5208 clk = ~clk;

  enm_fe_tb_sys_if sys (.clk(clk));
  enm_fe_tb_apb_if apb (.clk(clk));
  enm_fe_tb_adc_if adc (.clk(clk));
  enm_fe_tb_bb_if bb (.clk(clk));

  enm_fe_top dut (
      .clk(clk),
      .rst_n(sys.rst_n),
      .s_adc_tvalid(adc.tvalid),
      .s_adc_tready(adc.tready),
      .s_adc_tdata(adc.tdata),
      .m_bb_tvalid(bb.tvalid),
      .m_bb_tready(bb.tready),
      .m_bb_tdata(bb.tdata),
      .m_bb_tuser(bb.tuser),
      .m_bb_tlast(bb.tlast),
      .paddr(apb.paddr),
      .psel(apb.psel),
      .penable(apb.penable),
      .pwrite(apb.pwrite),
      .pwdata(apb.pwdata),
      .pstrb(apb.pstrb),
      .pprot(apb.pprot),
      .prdata(apb.prdata),
      .pready(apb.pready),
      .pslverr(apb.pslverr),
      .irq(sys.irq)
  );

  enm_fe_env env;
  string test_name;
  string folder;

  initial begin
    sys.rst_n = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unnamed";
    if (!$value$plusargs("FOLDER=%s", folder)) folder = ".";
    env = new(sys, apb, adc, bb);
    env.folder = folder;
    env.start();
    $display("test %s, stimulus in %s", test_name, folder);
    env.run();
    env.summary();
    finish_test();
  end

  // cycle watchdog, its limit set by the stimulus
  initial begin
    #1;
    while (env == null || sys.cycle < env.watchdog) @(posedge clk);
    tb_error($sformatf("watchdog: test still running after %0d cycles", env.watchdog));
    env.summary();
    finish_test();
  end

  task automatic finish_test();
    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d errors", error_count);
      $display("TEST FAILED");
      $error("test %s failed", test_name);
    end
    $finish;
  endtask

endmodule
