module enm_bf_tb_top;
  import enm_bf_tb_pkg::*;
  import enm_bf_tb_check_pkg::*;
  import enm_bf_tb_env_pkg::*;

  // 96 MHz
  logic clk;
  initial clk = 0;
  always #5208 clk = ~clk;

  enm_bf_tb_sys_if sys (.clk(clk));
  enm_bf_tb_apb_if apb (.clk(clk));
  enm_bf_tb_arr_if arr (.clk(clk));
  enm_bf_tb_beam_if beam (.clk(clk));

  enm_bf_top dut (
      .clk(clk),
      .rst_n(sys.rst_n),
      .s_arr_tvalid(arr.tvalid),
      .s_arr_tready(arr.tready),
      .s_arr_tdata(arr.tdata),
      .s_arr_tlast(arr.tlast),
      .m_beam_tvalid(beam.tvalid),
      .m_beam_tready(beam.tready),
      .m_beam_tdata(beam.tdata),
      .m_beam_tdest(beam.tdest),
      .m_beam_tuser(beam.tuser),
      .m_beam_tlast(beam.tlast),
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

  enm_bf_env env;
  string test_name;
  string folder;

  initial begin
    sys.rst_n = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unnamed";
    if (!$value$plusargs("FOLDER=%s", folder)) folder = ".";
    env = new(sys, apb, arr, beam);
    env.folder = folder;
    $display("test %s, stimulus in %s", test_name, folder);
    if (!env.load()) begin
      tb_error("the stimulus could not be read");
      finish_test();
    end
    fork
      env.watchdog.run();
      env.run();
    join_any
    env.final_check();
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
