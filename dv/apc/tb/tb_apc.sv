// Top-level testbench of the adaptive engine: the engine, its four ports and the test named by +TEST
module tb_apc;
  timeunit 1ns;
  timeprecision 1ps;

  import fbk_apc_tb_pkg::*;
  import fbk_apc_tests_pkg::*;

  // 533 MHz
  localparam realtime HALF_PERIOD = 0.938ns;

  logic clk_i = 1'b0;

  always #(HALF_PERIOD) clk_i = ~clk_i;

  fbk_sys_if sys (.clk_i(clk_i));
  fbk_axis_in_if axis_in (.clk_i(clk_i), .rst_ni(sys.rst_ni));
  fbk_axis_out_if axis_out (.clk_i(clk_i), .rst_ni(sys.rst_ni));
  fbk_apb_if apb (.clk_i(clk_i), .rst_ni(sys.rst_ni));

  // Reset falls just after time zero, so that it acts on whatever state the flops start in
  initial begin
    sys.rst_ni = 1'b1;
    #1ps sys.rst_ni = 1'b0;
  end

  // The engine's own assertions start once its reset stages have seen the reset
  initial begin
    $assertoff(0, u_dut);
    repeat (2) @(posedge clk_i);
    #0.1ns $asserton(0, u_dut);
  end

  fbk_apc_top u_dut (
    .clk_i           (clk_i),
    .rst_ni          (sys.rst_ni),
    .s_axis_tdata_i  (axis_in.tdata),
    .s_axis_tuser_i  (axis_in.tuser),
    .s_axis_tlast_i  (axis_in.tlast),
    .s_axis_tvalid_i (axis_in.tvalid),
    .s_axis_tready_o (axis_in.tready),
    .m_axis_tdata_o  (axis_out.tdata),
    .m_axis_tuser_o  (axis_out.tuser),
    .m_axis_tlast_o  (axis_out.tlast),
    .m_axis_tvalid_o (axis_out.tvalid),
    .m_axis_tready_i (axis_out.tready),
    .paddr_i         (apb.paddr),
    .psel_i          (apb.psel),
    .penable_i       (apb.penable),
    .pwrite_i        (apb.pwrite),
    .pwdata_i        (apb.pwdata),
    .pstrb_i         (apb.pstrb),
    .pprot_i         (apb.pprot),
    .pready_o        (apb.pready),
    .prdata_o        (apb.prdata),
    .pslverr_o       (apb.pslverr),
    .irq_o           (sys.irq)
  );

  initial begin
    apc_env  env;
    apc_test test;
    string   name;
    string   dump;
    longint  limit;

    if (!$value$plusargs("TEST=%s", name)) $fatal(1, "no test given, use +TEST=name");
    env = new(sys, axis_in, axis_out, apb);
    if ($value$plusargs("WATCHDOG=%d", limit)) env.watchdog = limit;
    if ($value$plusargs("DUMP=%s", dump)) begin
      env.model.dump_fd = $fopen(dump, "w");
      if (env.model.dump_fd == 0) $fatal(1, "cannot open %s", dump);
    end
    test = create_test(name, env);
    if (test == null) $fatal(1, "unknown test %s", name);
    $display("test %s, watchdog at %0d cycles", name, env.watchdog);
    // after the reset edge at 1 ps, so that Verilator sees two separate changes of rst_ni
    #2ps;
    env.start();
    test.run();
    if (env.model.dump_fd != 0) $fclose(env.model.dump_fd);
    env.finish();
    $finish;
  end
endmodule
