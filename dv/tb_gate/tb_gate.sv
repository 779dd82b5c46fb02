`timescale 1ns / 100ps

module tb_gate;
  import kfec_pkg::*;

  localparam realtime HALF_PERIOD = 7.8ns;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned IDLE_CYCLES = 32;

  logic clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // IDLE INPUTS
  logic                   rst_ni;
  logic                   s_axil_awvalid = 1'b0;
  logic [AXIL_ADDR_W-1:0] s_axil_awaddr = '0;
  logic [            2:0] s_axil_awprot = '0;
  logic                   s_axil_wvalid = 1'b0;
  logic [AXIL_DATA_W-1:0] s_axil_wdata = '0;
  logic [AXIL_STRB_W-1:0] s_axil_wstrb = '0;
  logic                   s_axil_bready = 1'b1;
  logic                   s_axil_arvalid = 1'b0;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr = '0;
  logic [            2:0] s_axil_arprot = '0;
  logic                   s_axil_rready = 1'b1;
  logic                   m_axi_awready = 1'b1;
  logic                   m_axi_wready = 1'b1;
  logic [   AXI_ID_W-1:0] m_axi_bid = '0;
  logic [            1:0] m_axi_bresp = '0;
  logic                   m_axi_bvalid = 1'b0;
  logic                   m_axi_arready = 1'b1;
  logic [   AXI_ID_W-1:0] m_axi_rid = '0;
  logic [ AXI_DATA_W-1:0] m_axi_rdata = '0;
  logic [            1:0] m_axi_rresp = '0;
  logic                   m_axi_rlast = 1'b0;
  logic                   m_axi_rvalid = 1'b0;
  logic                   qreqn = 1'b1;

  // OUTPUTS
  logic                  s_axil_awready;
  logic                  s_axil_wready;
  logic                  s_axil_bvalid;
  logic [           1:0] s_axil_bresp;
  logic                  s_axil_arready;
  logic                  s_axil_rvalid;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [           1:0] s_axil_rresp;
  logic [  AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [           7:0] m_axi_awlen;
  logic [           2:0] m_axi_awsize;
  logic [           1:0] m_axi_awburst;
  logic                  m_axi_awlock;
  logic [           3:0] m_axi_awcache;
  logic [           2:0] m_axi_awprot;
  logic                  m_axi_awvalid;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_STRB_W-1:0] m_axi_wstrb;
  logic                  m_axi_wlast;
  logic                  m_axi_wvalid;
  logic                  m_axi_bready;
  logic [  AXI_ID_W-1:0] m_axi_arid;
  logic [AXI_ADDR_W-1:0] m_axi_araddr;
  logic [           7:0] m_axi_arlen;
  logic [           2:0] m_axi_arsize;
  logic [           1:0] m_axi_arburst;
  logic                  m_axi_arlock;
  logic [           3:0] m_axi_arcache;
  logic [           2:0] m_axi_arprot;
  logic                  m_axi_arvalid;
  logic                  m_axi_rready;
  logic                  irq;
  logic                  qacceptn;
  logic                  qdeny;
  logic                  qactive;

  // DEVICE UNDER TEST
  kfec_top dut (
      .clk_i           (clk),
      .rst_ni          (rst_ni),
      .s_axil_awvalid_i(s_axil_awvalid),
      .s_axil_awready_o(s_axil_awready),
      .s_axil_awaddr_i (s_axil_awaddr),
      .s_axil_awprot_i (s_axil_awprot),
      .s_axil_wvalid_i (s_axil_wvalid),
      .s_axil_wready_o (s_axil_wready),
      .s_axil_wdata_i  (s_axil_wdata),
      .s_axil_wstrb_i  (s_axil_wstrb),
      .s_axil_bvalid_o (s_axil_bvalid),
      .s_axil_bready_i (s_axil_bready),
      .s_axil_bresp_o  (s_axil_bresp),
      .s_axil_arvalid_i(s_axil_arvalid),
      .s_axil_arready_o(s_axil_arready),
      .s_axil_araddr_i (s_axil_araddr),
      .s_axil_arprot_i (s_axil_arprot),
      .s_axil_rvalid_o (s_axil_rvalid),
      .s_axil_rready_i (s_axil_rready),
      .s_axil_rdata_o  (s_axil_rdata),
      .s_axil_rresp_o  (s_axil_rresp),
      .m_axi_awid_o    (m_axi_awid),
      .m_axi_awaddr_o  (m_axi_awaddr),
      .m_axi_awlen_o   (m_axi_awlen),
      .m_axi_awsize_o  (m_axi_awsize),
      .m_axi_awburst_o (m_axi_awburst),
      .m_axi_awlock_o  (m_axi_awlock),
      .m_axi_awcache_o (m_axi_awcache),
      .m_axi_awprot_o  (m_axi_awprot),
      .m_axi_awvalid_o (m_axi_awvalid),
      .m_axi_awready_i (m_axi_awready),
      .m_axi_wdata_o   (m_axi_wdata),
      .m_axi_wstrb_o   (m_axi_wstrb),
      .m_axi_wlast_o   (m_axi_wlast),
      .m_axi_wvalid_o  (m_axi_wvalid),
      .m_axi_wready_i  (m_axi_wready),
      .m_axi_bid_i     (m_axi_bid),
      .m_axi_bresp_i   (m_axi_bresp),
      .m_axi_bvalid_i  (m_axi_bvalid),
      .m_axi_bready_o  (m_axi_bready),
      .m_axi_arid_o    (m_axi_arid),
      .m_axi_araddr_o  (m_axi_araddr),
      .m_axi_arlen_o   (m_axi_arlen),
      .m_axi_arsize_o  (m_axi_arsize),
      .m_axi_arburst_o (m_axi_arburst),
      .m_axi_arlock_o  (m_axi_arlock),
      .m_axi_arcache_o (m_axi_arcache),
      .m_axi_arprot_o  (m_axi_arprot),
      .m_axi_arvalid_o (m_axi_arvalid),
      .m_axi_arready_i (m_axi_arready),
      .m_axi_rid_i     (m_axi_rid),
      .m_axi_rdata_i   (m_axi_rdata),
      .m_axi_rresp_i   (m_axi_rresp),
      .m_axi_rlast_i   (m_axi_rlast),
      .m_axi_rvalid_i  (m_axi_rvalid),
      .m_axi_rready_o  (m_axi_rready),
      .irq_o           (irq),
      .qreqn_i         (qreqn),
      .qacceptn_o      (qacceptn),
      .qdeny_o         (qdeny),
      .qactive_o       (qactive)
  );

  // CONTROL OUTPUTS
  logic [9:0] handshake;
  logic [3:0] status;
  assign handshake = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready
  };
  assign status = {irq, qacceptn, qdeny, qactive};

  int unsigned errors = 0;
  int unsigned checks = 0;
  string dump_file;
  int unsigned idle_length = 20000;

  // No port may offer a valid or a ready while the block is in reset.
  task automatic check_control(string phase, int unsigned cycle, bit in_reset);
    checks++;
    if ($isunknown({handshake, status})) begin
      errors++;
      $display("%s cycle %0d: unknown control outputs, valid and ready %b, irq and Q-channel %b",
               phase, cycle, handshake, status);
    end else if (in_reset && handshake != '0) begin
      errors++;
      $display("%s cycle %0d: valid or ready %b in reset", phase, cycle, handshake);
    end
  endtask

  // TEST
  // Every flop starts unknown. Reset falls after time zero so that each asynchronous
  // reset sees an edge, and the clock runs throughout. With +dump=<file> the block
  // then idles for +idle_cycles=<n> cycles with its activity recorded.
  initial begin
    rst_ni = 1'b1;
    #(1ns);
    rst_ni = 1'b0;
    for (int unsigned cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(posedge clk);
      #(1ns);
      check_control("reset", cycle, 1);
    end
    rst_ni = 1'b1;
    for (int unsigned cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(posedge clk);
      #(1ns);
      check_control("after reset", cycle, 0);
    end
    if ($value$plusargs("dump=%s", dump_file)) begin
      void'($value$plusargs("idle_cycles=%d", idle_length));
      $dumpfile(dump_file);
      $dumpvars(0, dut);
      repeat (idle_length) @(posedge clk);
      $dumpflush;
      $display("tb_gate: activity of %0d idle cycles written to %s", idle_length, dump_file);
    end
    $display("tb_gate: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
