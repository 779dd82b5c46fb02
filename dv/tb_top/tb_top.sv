`timescale 1ns / 100ps

module tb_top;
  import kfec_pkg::*;
  import kfec_tb_pkg::*;

  localparam realtime HALF_PERIOD = 7.8ns;

  logic clk = 1'b0;

  // The clock stays low while sys.clk_stop is set, as under a stopped clock tree.
  always #(HALF_PERIOD) clk = sys.clk_stop ? 1'b0 : ~clk;

  kfec_sys_if sys (.clk_i(clk));
  kfec_axi_if axi (
      .clk_i (clk),
      .rst_ni(sys.rst_ni)
  );
  kfec_axil_if axil (
      .clk_i (clk),
      .rst_ni(sys.rst_ni)
  );

  // Reset falls after time zero, so that every asynchronous reset sees an edge.
  initial begin
    sys.rst_ni = 1'b1;
    sys.qreqn = 1'b1;
    sys.clk_stop = 1'b0;
    sys.cycle = 0;
    #(1ns);
    sys.rst_ni = 1'b0;
  end

  always @(posedge clk) sys.cycle <= sys.cycle + 1;

  // DEVICE UNDER TEST
  kfec_top dut (
      .clk_i           (clk),
      .rst_ni          (sys.rst_ni),
      .s_axil_awvalid_i(axil.awvalid),
      .s_axil_awready_o(axil.awready),
      .s_axil_awaddr_i (axil.awaddr),
      .s_axil_awprot_i (axil.awprot),
      .s_axil_wvalid_i (axil.wvalid),
      .s_axil_wready_o (axil.wready),
      .s_axil_wdata_i  (axil.wdata),
      .s_axil_wstrb_i  (axil.wstrb),
      .s_axil_bvalid_o (axil.bvalid),
      .s_axil_bready_i (axil.bready),
      .s_axil_bresp_o  (axil.bresp),
      .s_axil_arvalid_i(axil.arvalid),
      .s_axil_arready_o(axil.arready),
      .s_axil_araddr_i (axil.araddr),
      .s_axil_arprot_i (axil.arprot),
      .s_axil_rvalid_o (axil.rvalid),
      .s_axil_rready_i (axil.rready),
      .s_axil_rdata_o  (axil.rdata),
      .s_axil_rresp_o  (axil.rresp),
      .m_axi_awid_o    (axi.awid),
      .m_axi_awaddr_o  (axi.awaddr),
      .m_axi_awlen_o   (axi.awlen),
      .m_axi_awsize_o  (axi.awsize),
      .m_axi_awburst_o (axi.awburst),
      .m_axi_awlock_o  (axi.awlock),
      .m_axi_awcache_o (axi.awcache),
      .m_axi_awprot_o  (axi.awprot),
      .m_axi_awvalid_o (axi.awvalid),
      .m_axi_awready_i (axi.awready),
      .m_axi_wdata_o   (axi.wdata),
      .m_axi_wstrb_o   (axi.wstrb),
      .m_axi_wlast_o   (axi.wlast),
      .m_axi_wvalid_o  (axi.wvalid),
      .m_axi_wready_i  (axi.wready),
      .m_axi_bid_i     (axi.bid),
      .m_axi_bresp_i   (axi.bresp),
      .m_axi_bvalid_i  (axi.bvalid),
      .m_axi_bready_o  (axi.bready),
      .m_axi_arid_o    (axi.arid),
      .m_axi_araddr_o  (axi.araddr),
      .m_axi_arlen_o   (axi.arlen),
      .m_axi_arsize_o  (axi.arsize),
      .m_axi_arburst_o (axi.arburst),
      .m_axi_arlock_o  (axi.arlock),
      .m_axi_arcache_o (axi.arcache),
      .m_axi_arprot_o  (axi.arprot),
      .m_axi_arvalid_o (axi.arvalid),
      .m_axi_arready_i (axi.arready),
      .m_axi_rid_i     (axi.rid),
      .m_axi_rdata_i   (axi.rdata),
      .m_axi_rresp_i   (axi.rresp),
      .m_axi_rlast_i   (axi.rlast),
      .m_axi_rvalid_i  (axi.rvalid),
      .m_axi_rready_o  (axi.rready),
      .irq_o           (sys.irq),
      .qreqn_i         (sys.qreqn),
      .qacceptn_o      (sys.qacceptn),
      .qdeny_o         (sys.qdeny),
      .qactive_o       (sys.qactive)
  );

  // PROTOCOL CHECKERS
  kfec_axi_checker u_axi_checker (
      .clk_i    (clk),
      .rst_ni   (sys.rst_ni),
      .awid_i   (axi.awid),
      .awaddr_i (axi.awaddr),
      .awlen_i  (axi.awlen),
      .awsize_i (axi.awsize),
      .awburst_i(axi.awburst),
      .awlock_i (axi.awlock),
      .awcache_i(axi.awcache),
      .awprot_i (axi.awprot),
      .awvalid_i(axi.awvalid),
      .awready_i(axi.awready),
      .wdata_i  (axi.wdata),
      .wstrb_i  (axi.wstrb),
      .wlast_i  (axi.wlast),
      .wvalid_i (axi.wvalid),
      .wready_i (axi.wready),
      .bid_i    (axi.bid),
      .bresp_i  (axi.bresp),
      .bvalid_i (axi.bvalid),
      .bready_i (axi.bready),
      .arid_i   (axi.arid),
      .araddr_i (axi.araddr),
      .arlen_i  (axi.arlen),
      .arsize_i (axi.arsize),
      .arburst_i(axi.arburst),
      .arlock_i (axi.arlock),
      .arcache_i(axi.arcache),
      .arprot_i (axi.arprot),
      .arvalid_i(axi.arvalid),
      .arready_i(axi.arready),
      .rid_i    (axi.rid),
      .rdata_i  (axi.rdata),
      .rresp_i  (axi.rresp),
      .rlast_i  (axi.rlast),
      .rvalid_i (axi.rvalid),
      .rready_i (axi.rready)
  );

  kfec_axil_checker u_axil_checker (
      .clk_i    (clk),
      .rst_ni   (sys.rst_ni),
      .awvalid_i(axil.awvalid),
      .awready_i(axil.awready),
      .awaddr_i (axil.awaddr),
      .awprot_i (axil.awprot),
      .wvalid_i (axil.wvalid),
      .wready_i (axil.wready),
      .wdata_i  (axil.wdata),
      .wstrb_i  (axil.wstrb),
      .bvalid_i (axil.bvalid),
      .bready_i (axil.bready),
      .bresp_i  (axil.bresp),
      .arvalid_i(axil.arvalid),
      .arready_i(axil.arready),
      .araddr_i (axil.araddr),
      .arprot_i (axil.arprot),
      .rvalid_i (axil.rvalid),
      .rready_i (axil.rready),
      .rdata_i  (axil.rdata),
      .rresp_i  (axil.rresp)
  );

  kfec_tb_cover u_cover (.*);

  // Q-CHANNEL
  kfec_qchannel_checker u_qchannel_checker (
      .clk_i           (clk),
      .rst_ni          (sys.rst_ni),
      .qreqn_i         (sys.qreqn),
      .qacceptn_i      (sys.qacceptn),
      .qdeny_i         (sys.qdeny),
      .qactive_i       (sys.qactive),
      .s_axil_awvalid_i(axil.awvalid),
      .s_axil_awready_i(axil.awready),
      .s_axil_wvalid_i (axil.wvalid),
      .s_axil_wready_i (axil.wready),
      .s_axil_arvalid_i(axil.arvalid),
      .s_axil_arready_i(axil.arready),
      .m_axi_awvalid_i (axi.awvalid),
      .m_axi_wvalid_i  (axi.wvalid),
      .m_axi_arvalid_i (axi.arvalid)
  );

  // With no quiescence request the block never accepts or denies one.
  logic [3:0] qreqn_high_q;

  always_ff @(posedge clk or negedge sys.rst_ni) begin
    if (!sys.rst_ni) qreqn_high_q <= '0;
    else qreqn_high_q <= sys.qreqn ? {qreqn_high_q[2:0], 1'b1} : '0;
  end

  assert property (@(posedge clk) disable iff (!sys.rst_ni)
    &qreqn_high_q |-> sys.qacceptn && !sys.qdeny)
  else $error("Q-channel accepts or denies with QREQn high");

  assert property (@(posedge clk) disable iff (!sys.rst_ni) !$isunknown(
      {sys.irq, sys.qacceptn, sys.qdeny, sys.qactive}
  ))
  else $error("irq_o or a Q-channel output unknown");

  // MEMORY MODEL AND INTERRUPT MONITOR CLOCK
  kfec_tb_env tb_env;

  always @(posedge clk) if (tb_env != null) tb_env.axi.rising();

  always @(negedge clk) begin
    if (tb_env != null) begin
      tb_env.axi.falling();
      tb_env.irq_sample();
    end
  end

  // TEST
  longint unsigned max_cycles = 4_000_000;

  initial begin
    kfec_tb_env env;
`ifdef KFEC_POWER_TESTS
    kfec_power_pkg::kfec_power_tests tests;
`else
    kfec_tb_abort_count_tests tests;
`endif
    static string name = "smoke";
    static longint unsigned seed = 1;
    void'($value$plusargs("test=%s", name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    kfec_tb_log::verbose = $test$plusargs("verbose");
    void'($urandom(32'(seed)));
    $display("tb_top: test %s seed %0d", name, seed);

    env = new(sys, axi, axil, seed);
    tb_env = env;
    env.regs.drive_idle();
    env.start();
    tests = new(env, seed ^ 64'h5a5a_1234_9876_abcd);
    repeat (5) @(posedge clk);
    #(1ns);
    sys.rst_ni = 1'b1;
    @(posedge clk);

    tests.run(name);
    repeat (10) @(posedge clk);

    $display("%s", env.axi.summary());
    $display("tb_top: %0d jobs submitted, %0d completed, %0d checks, %0d errors",
             env.jobs_submitted, env.jobs_completed, kfec_tb_log::checks, kfec_tb_log::errors);
    if (kfec_tb_log::errors == 0 && kfec_tb_log::checks > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", kfec_tb_log::errors, kfec_tb_log::checks);
      $fatal(1, "test failed");
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (sys.cycle >= max_cycles) begin
      $display("TEST FAILED: watchdog after %0d cycles", sys.cycle);
      $fatal(1, "watchdog");
    end
  end
endmodule
