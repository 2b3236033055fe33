// Top-level testbench: the engine, its five ports and the test named by +TEST
module tb_top;
  timeunit 1ns;
  timeprecision 1ps;

  import fbk_pkg::*;
  import fbk_tb_pkg::*;
  import fbk_tb_feature_pkg::*;
  import fbk_tb_cover_pkg::*;
  import fbk_tb_soak_pkg::*;
  import fbk_tb_range_pkg::*;

  // 533 MHz
  localparam realtime HALF_PERIOD = 0.938ns;

  logic clk_i = 1'b0;

  always #(HALF_PERIOD) clk_i = ~clk_i;

  fbk_sys_if sys (.clk_i(clk_i));
  fbk_axis_in_if axis_in (.clk_i(clk_i), .rst_ni(sys.rst_ni));
  fbk_axis_out_if axis_out (.clk_i(clk_i), .rst_ni(sys.rst_ni));
  fbk_apb_if apb (.clk_i(clk_i), .rst_ni(sys.rst_ni));
  fbk_axi_w_if axi (.clk_i(clk_i), .rst_ni(sys.rst_ni));

  // Reset falls just after time zero so that the asynchronous reset acts at once on whatever random state
  // the flops start in, as a reset pin does in silicon.
  initial begin
    sys.rst_ni = 1'b1;
    #1ps sys.rst_ni = 1'b0;
  end

  // A unit's reset stage that starts at 1 behind a synchronizer that starts at 0 sees no falling edge, so
  // it only clears at the first clock edge, as a level-sensitive clear pin would have done at once. The
  // engine's assertions therefore wait for two edges of the reset before they start.
  initial begin
    $assertoff(0, u_dut);
    repeat (2) @(posedge clk_i);
    #0.1ns $asserton(0, u_dut);
  end

  fbk_top u_dut (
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
    .s_axi_awid_i    (axi.awid),
    .s_axi_awaddr_i  (axi.awaddr),
    .s_axi_awlen_i   (axi.awlen),
    .s_axi_awsize_i  (axi.awsize),
    .s_axi_awburst_i (axi.awburst),
    .s_axi_awvalid_i (axi.awvalid),
    .s_axi_awready_o (axi.awready),
    .s_axi_wdata_i   (axi.wdata),
    .s_axi_wstrb_i   (axi.wstrb),
    .s_axi_wlast_i   (axi.wlast),
    .s_axi_wvalid_i  (axi.wvalid),
    .s_axi_wready_o  (axi.wready),
    .s_axi_bid_o     (axi.bid),
    .s_axi_bresp_o   (axi.bresp),
    .s_axi_bvalid_o  (axi.bvalid),
    .s_axi_bready_i  (axi.bready),
    .irq_o           (sys.irq)
  );

  initial begin
    fbk_env  env;
    fbk_test test;
    string   name;
    int      seed;
    longint  limit;

    if (!$value$plusargs("TEST=%s", name)) $fatal(1, "no test given, use +TEST=name");
    if ($value$plusargs("SEED=%d", seed)) $display("seed %0d", seed);
    env = new(sys, axis_in, axis_out, apb, axi);
    if ($value$plusargs("WATCHDOG=%d", limit)) env.watchdog = limit;
    test = create_test(name, env);
    if (test == null) test = create_feature_test(name, env);
    if (test == null) test = create_cover_test(name, env);
    if (test == null) test = create_soak_test(name, env);
    if (test == null) test = create_range_test(name, env);
    if (test == null) $fatal(1, "unknown test %s", name);
    $display("test %s, watchdog at %0d cycles", name, env.watchdog);
    // The test's own reset must come after the reset edge at 1 ps. Verilator merges assignments of one
    // time step, so a reset set at time zero by both blocks can leave no edge, and flops that start at
    // random values then miss the asynchronous reset.
    #2ps;
    test.run();
  end
endmodule
