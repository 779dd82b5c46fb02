// Testbench of the register file, the queues and the interrupt unit together.
module tb_plat;
  import kfec_pkg::*;
  import tb_plat_pkg::*;

  localparam realtime CLOCK_PERIOD = 10ns;
  localparam int unsigned RING_LOG2_W = 4;
  localparam int unsigned IRQ_W = 2 * NUM_QUEUES;

  logic clk = 1'b0;
  always #(CLOCK_PERIOD / 2) clk = ~clk;

  tb_plat_if vif (.clk_i(clk));

  // UNIT WIRING
  logic [NUM_QUEUES-1:0][ADDR_W-1:0] csr_sched_sq_base;
  logic [NUM_QUEUES-1:0][ADDR_W-1:0] csr_sched_cq_base;
  logic [NUM_QUEUES-1:0][RING_LOG2_W-1:0] csr_sched_sq_log2;
  logic [NUM_QUEUES-1:0][RING_LOG2_W-1:0] csr_sched_cq_log2;
  logic [NUM_QUEUES-1:0] csr_sched_ring_write;
  logic [NUM_QUEUES-1:0] csr_sched_sq_tail_write;
  logic [NUM_QUEUES-1:0] csr_sched_cq_head_write;
  logic [SQ_INDEX_W-1:0] csr_sched_index;
  logic [NUM_QUEUES-1:0] csr_sched_ctrl_write;
  logic csr_sched_ctrl_enable;
  logic csr_sched_ctrl_abort;
  kfec_queue_state_e [NUM_QUEUES-1:0] sched_csr_state;
  logic [NUM_QUEUES-1:0][SQ_INDEX_W-1:0] sched_csr_sq_head;
  logic [NUM_QUEUES-1:0][SQ_INDEX_W-1:0] sched_csr_sq_tail;
  logic [NUM_QUEUES-1:0][SQ_INDEX_W-1:0] sched_csr_cq_head;
  logic [NUM_QUEUES-1:0][SQ_INDEX_W-1:0] sched_csr_cq_tail;
  logic [NUM_QUEUES-1:0][2:0] sched_csr_in_flight;
  logic [NUM_QUEUES-1:0][7:0] sched_csr_dropped;
  logic [NUM_QUEUES-1:0] sched_csr_phase;
  logic [NUM_QUEUES-1:0][ADDR_W-1:0] sched_csr_err_addr;
  logic [NUM_QUEUES-1:0][2:0] sched_csr_err_kind;
  logic [NUM_QUEUES-1:0][SQ_INDEX_W-1:0] sched_csr_err_index;
  logic [NUM_QUEUES-1:0] sched_csr_err_valid;
  logic [IRQ_W-1:0] csr_irq_enable;
  logic [IRQ_W-1:0] csr_irq_clear;
  logic [NUM_QUEUES-1:0][7:0] csr_irq_coal_count;
  logic [NUM_QUEUES-1:0][23:0] csr_irq_coal_timer;
  logic [IRQ_W-1:0] irq_csr_status;
  logic [NUM_QUEUES-1:0] sched_irq_entry;
  logic [NUM_QUEUES-1:0] sched_irq_entry_error;
  logic [NUM_QUEUES-1:0] sched_irq_entry_full;
  logic [NUM_QUEUES-1:0] sched_irq_queue_error;
  logic sched_csr_retire_valid;
  logic [QUEUE_W-1:0] sched_csr_retire_queue;
  kfec_cqe_t sched_csr_retire_entry;
  kfec_logmap_table_t [NUM_LOGMAP_TABLES-1:0] csr_fetch_logmap;

  kfec_csr u_csr (
      .clk_i                    (clk),
      .rst_ni                   (vif.rst_ni),
      .s_axil_awvalid_i         (vif.awvalid),
      .s_axil_awready_o         (vif.awready),
      .s_axil_awaddr_i          (vif.awaddr),
      .s_axil_awprot_i          (vif.awprot),
      .s_axil_wvalid_i          (vif.wvalid),
      .s_axil_wready_o          (vif.wready),
      .s_axil_wdata_i           (vif.wdata),
      .s_axil_wstrb_i           (vif.wstrb),
      .s_axil_bvalid_o          (vif.bvalid),
      .s_axil_bready_i          (vif.bready),
      .s_axil_bresp_o           (vif.bresp),
      .s_axil_arvalid_i         (vif.arvalid),
      .s_axil_arready_o         (vif.arready),
      .s_axil_araddr_i          (vif.araddr),
      .s_axil_arprot_i          (vif.arprot),
      .s_axil_rvalid_o          (vif.rvalid),
      .s_axil_rready_i          (vif.rready),
      .s_axil_rdata_o           (vif.rdata),
      .s_axil_rresp_o           (vif.rresp),
      .csr_port_close_i         (vif.port_close),
      .csr_port_idle_o          (vif.port_idle),
      .csr_access_pending_o     (vif.access_pending),
      .csr_sched_sq_base_o      (csr_sched_sq_base),
      .csr_sched_cq_base_o      (csr_sched_cq_base),
      .csr_sched_sq_log2_o      (csr_sched_sq_log2),
      .csr_sched_cq_log2_o      (csr_sched_cq_log2),
      .csr_sched_ring_write_o   (csr_sched_ring_write),
      .csr_sched_sq_tail_write_o(csr_sched_sq_tail_write),
      .csr_sched_cq_head_write_o(csr_sched_cq_head_write),
      .csr_sched_index_o        (csr_sched_index),
      .csr_sched_ctrl_write_o   (csr_sched_ctrl_write),
      .csr_sched_ctrl_enable_o  (csr_sched_ctrl_enable),
      .csr_sched_ctrl_abort_o   (csr_sched_ctrl_abort),
      .sched_csr_state_i        (sched_csr_state),
      .sched_csr_sq_head_i      (sched_csr_sq_head),
      .sched_csr_sq_tail_i      (sched_csr_sq_tail),
      .sched_csr_cq_head_i      (sched_csr_cq_head),
      .sched_csr_cq_tail_i      (sched_csr_cq_tail),
      .sched_csr_in_flight_i    (sched_csr_in_flight),
      .sched_csr_dropped_i      (sched_csr_dropped),
      .sched_csr_phase_i        (sched_csr_phase),
      .sched_csr_err_addr_i     (sched_csr_err_addr),
      .sched_csr_err_kind_i     (sched_csr_err_kind),
      .sched_csr_err_index_i    (sched_csr_err_index),
      .sched_csr_err_valid_i    (sched_csr_err_valid),
      .csr_fetch_logmap_o       (csr_fetch_logmap),
      .csr_irq_enable_o         (csr_irq_enable),
      .csr_irq_clear_o          (csr_irq_clear),
      .csr_irq_coal_count_o     (csr_irq_coal_count),
      .csr_irq_coal_timer_o     (csr_irq_coal_timer),
      .irq_csr_status_i         (irq_csr_status),
      .sched_csr_retire_valid_i (sched_csr_retire_valid),
      .sched_csr_retire_queue_i (sched_csr_retire_queue),
      .sched_csr_retire_entry_i (sched_csr_retire_entry)
  );

  kfec_queue_sched u_queue_sched (
      .clk_i                     (clk),
      .rst_ni                    (vif.rst_ni),
      .csr_sched_sq_base_i       (csr_sched_sq_base),
      .csr_sched_cq_base_i       (csr_sched_cq_base),
      .csr_sched_sq_log2_i       (csr_sched_sq_log2),
      .csr_sched_cq_log2_i       (csr_sched_cq_log2),
      .csr_sched_ring_write_i    (csr_sched_ring_write),
      .csr_sched_sq_tail_write_i (csr_sched_sq_tail_write),
      .csr_sched_cq_head_write_i (csr_sched_cq_head_write),
      .csr_sched_index_i         (csr_sched_index),
      .csr_sched_ctrl_write_i    (csr_sched_ctrl_write),
      .csr_sched_ctrl_enable_i   (csr_sched_ctrl_enable),
      .csr_sched_ctrl_abort_i    (csr_sched_ctrl_abort),
      .sched_csr_state_o         (sched_csr_state),
      .sched_csr_sq_head_o       (sched_csr_sq_head),
      .sched_csr_sq_tail_o       (sched_csr_sq_tail),
      .sched_csr_cq_head_o       (sched_csr_cq_head),
      .sched_csr_cq_tail_o       (sched_csr_cq_tail),
      .sched_csr_in_flight_o     (sched_csr_in_flight),
      .sched_csr_dropped_o       (sched_csr_dropped),
      .sched_csr_phase_o         (sched_csr_phase),
      .sched_csr_err_addr_o      (sched_csr_err_addr),
      .sched_csr_err_kind_o      (sched_csr_err_kind),
      .sched_csr_err_index_o     (sched_csr_err_index),
      .sched_csr_err_valid_o     (sched_csr_err_valid),
      .sched_fetch_valid_o       (vif.fetch_valid),
      .fetch_sched_ready_i       (vif.fetch_ready),
      .sched_fetch_dispatch_o    (vif.dispatch),
      .fetch_sched_result_valid_i(vif.fetch_result_valid),
      .fetch_sched_result_i      (vif.fetch_result),
      .tx_sched_result_valid_i   (vif.tx_result_valid),
      .tx_sched_result_i         (vif.tx_result),
      .rx_sched_result_valid_i   (vif.rx_result_valid),
      .rx_sched_result_i         (vif.rx_result),
      .dma_sched_rd_error_valid_i(vif.rd_error_valid),
      .dma_sched_rd_error_i      (vif.rd_error),
      .dma_sched_wr_error_valid_i(vif.wr_error_valid),
      .dma_sched_wr_error_i      (vif.wr_error),
      .dma_rd_tag_busy_i         (vif.rd_busy),
      .dma_wr_tag_busy_i         (vif.wr_busy),
      .job_kill_o                (vif.job_kill),
      .sched_dma_wr_req_valid_o  (vif.req_valid),
      .dma_sched_wr_req_ready_i  (vif.req_ready),
      .sched_dma_wr_req_o        (vif.req),
      .sched_dma_wr_beat_valid_o (vif.beat_valid),
      .dma_sched_wr_beat_ready_i (vif.beat_ready),
      .sched_dma_wr_beat_o       (vif.beat),
      .dma_sched_wr_done_valid_i (vif.done_valid),
      .dma_sched_wr_done_i       (vif.done),
      .sched_irq_entry_o         (sched_irq_entry),
      .sched_irq_entry_error_o   (sched_irq_entry_error),
      .sched_irq_entry_full_o    (sched_irq_entry_full),
      .sched_irq_queue_error_o   (sched_irq_queue_error),
      .sched_csr_retire_valid_o  (sched_csr_retire_valid),
      .sched_csr_retire_queue_o  (sched_csr_retire_queue),
      .sched_csr_retire_entry_o  (sched_csr_retire_entry),
      .sched_jobs_in_flight_o    (vif.jobs_in_flight),
      .sched_work_pending_o      (vif.work_pending)
  );

  kfec_irq u_irq (
      .clk_i                  (clk),
      .rst_ni                 (vif.rst_ni),
      .sched_irq_entry_i      (sched_irq_entry),
      .sched_irq_entry_error_i(sched_irq_entry_error),
      .sched_irq_entry_full_i (sched_irq_entry_full),
      .sched_irq_queue_error_i(sched_irq_queue_error),
      .csr_irq_enable_i       (csr_irq_enable),
      .csr_irq_clear_i        (csr_irq_clear),
      .csr_irq_coal_count_i   (csr_irq_coal_count),
      .csr_irq_coal_timer_i   (csr_irq_coal_timer),
      .irq_csr_status_o       (irq_csr_status),
      .irq_timer_running_o    (vif.timer_running),
      .irq_o                  (vif.irq)
  );

  assign vif.irq_clear  = csr_irq_clear;
  assign vif.irq_entry  = sched_irq_entry;
  assign vif.irq_status = irq_csr_status;

  // TESTBENCH STATE
  plat_rng rng;
  plat_env env;
  plat_axil axil;
  plat_queue queues[NUM_QUEUES];
  int unsigned errors;
  int unsigned next_sw_tag = 32'h100;
  int unsigned seed;
  string test_name;

  function automatic void check(bit condition, string message);
    if (!condition) begin
      errors++;
      $error("%0t: %s", $time, message);
    end
  endfunction

  function automatic plat_plan new_plan();
    plat_plan plan;
    plan = new(next_sw_tag);
    next_sw_tag += 7;
    plan.randomize_result(rng);
    return plan;
  endfunction

  function automatic plat_plan quick_plan(int unsigned latency = 4);
    plat_plan plan;
    plan = new_plan();
    plan.fetch_latency = 1;
    plan.path_latency = latency;
    plan.write_tail = 0;
    return plan;
  endfunction

  task automatic cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic new_queues();
    foreach (queues[q]) queues[q] = new(q, env, axil);
  endtask

  task automatic apply_reset(int unsigned length = 4);
    vif.rst_ni <= 1'b0;
    axil.idle();
    vif.port_close <= 1'b0;
    cycles(length);
    vif.rst_ni <= 1'b1;
  endtask

  function automatic longint unsigned sq_region(int unsigned q, int unsigned generation = 0);
    return 64'h0000_0001_0000_0000 + 64'h0010_0000 * q + 64'h0100_0000 * generation;
  endfunction

  function automatic longint unsigned cq_region(int unsigned q, int unsigned generation = 0);
    return 64'h0000_0002_0000_0000 + 64'h0010_0000 * q + 64'h0100_0000 * generation;
  endfunction

  task automatic read_field(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] value);
    axil.read_value(addr, value);
  endtask

  task automatic expect_reg(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] value);
    axil.read_expect(addr, value, OKAY);
  endtask

  task automatic wait_dispatched(plat_plan plans[$], int unsigned limit = 20000);
    int unsigned waited;
    waited = 0;
    foreach (plans[i]) begin
      while (!plans[i].dispatched && waited < limit) begin
        cycles(1);
        waited++;
      end
      check(plans[i].dispatched, $sformatf("job 0x%0h never dispatched", plans[i].sw_tag));
    end
  endtask

  task automatic wait_written(plat_plan plans[$], int unsigned limit = 20000);
    int unsigned waited;
    waited = 0;
    foreach (plans[i]) begin
      while (!plans[i].cqe_written && waited < limit) begin
        cycles(1);
        waited++;
      end
      check(plans[i].cqe_written, $sformatf("job 0x%0h never completed", plans[i].sw_tag));
    end
    cycles(4);
  endtask

  task automatic wait_quiet(int unsigned limit = 20000);
    int unsigned waited;
    waited = 0;
    while ((vif.jobs_in_flight || !env.quiet()) && waited < limit) begin
      cycles(1);
      waited++;
    end
    check(!vif.jobs_in_flight, "jobs still in flight");
  endtask

  // TEST: REGISTER RESET VALUES
  task automatic test_reset_values();
    logic [AXIL_ADDR_W-1:0] unmapped[$];
    check(vif.irq === 1'b0, "interrupt high after reset");
    check(vif.port_idle === 1'b1, "register port not idle after reset");
    check(vif.jobs_in_flight === 1'b0 && vif.work_pending === 1'b0, "work reported after reset");
    check(vif.timer_running === 1'b0, "coalescing timer running after reset");
    expect_reg(REG_ID, ID_VALUE);
    expect_reg(REG_VERSION, VERSION_VALUE);
    expect_reg(REG_IRQ_STATUS, 32'h0);
    expect_reg(REG_IRQ_ENABLE, 32'h0);
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      expect_reg(queue_reg(q, SQ_BASE_LO), 32'h0);
      expect_reg(queue_reg(q, SQ_BASE_HI), 32'h0);
      expect_reg(queue_reg(q, CQ_BASE_LO), 32'h0);
      expect_reg(queue_reg(q, CQ_BASE_HI), 32'h0);
      expect_reg(queue_reg(q, RING_SIZE), 32'h0000_0101);
      expect_reg(queue_reg(q, SQ_TAIL), 32'h0);
      expect_reg(queue_reg(q, SQ_HEAD), 32'h0);
      expect_reg(queue_reg(q, CQ_TAIL), 32'h0);
      expect_reg(queue_reg(q, CQ_HEAD), 32'h0);
      expect_reg(queue_reg(q, CTRL), 32'h0);
      expect_reg(queue_reg(q, STATUS), 32'h0001_0000);
      expect_reg(queue_reg(q, COAL_COUNT), 32'h0);
      expect_reg(queue_reg(q, COAL_TIMER), 32'h0);
      expect_reg(queue_reg(q, ERR_ADDR_LO), 32'h0);
      expect_reg(queue_reg(q, ERR_ADDR_HI), 32'h0);
      expect_reg(queue_reg(q, ERR_INFO), 32'h0);
      for (int unsigned offset = STAT_JOBS; offset <= STAT_HALF_ITERS; offset += 4) begin
        expect_reg(queue_reg(q, offset), 32'h0);
      end
      expect_reg(queue_reg(q, STAT_CLEAR), 32'h0);
      for (
          int unsigned offset = STAT_RESERVED_FIRST; offset <= STAT_RESERVED_LAST; offset += 4
      ) begin
        axil.read_expect(queue_reg(q, offset), 32'h0, SLVERR);
      end
    end
    unmapped = '{12'h008, 12'h00C, 12'h018, 12'h0FC, 12'h300, 12'h37C, 12'h400, 12'h800, 12'hFFC};
    foreach (unmapped[i]) axil.read_expect(unmapped[i], 32'h0, SLVERR);
    check(vif.irq === 1'b0, "interrupt high after register reads");
  endtask

  // TEST: ACCESS RULES
  task automatic write_read_same_cycle(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                                       output logic [31:0] read_data);
    bit aw_done;
    bit w_done;
    bit ar_done;
    axil.lock.get(1);
    vif.awvalid <= 1'b1;
    vif.awaddr  <= addr;
    vif.wvalid  <= 1'b1;
    vif.wdata   <= data;
    vif.wstrb   <= 4'hF;
    vif.arvalid <= 1'b1;
    vif.araddr  <= addr;
    @(posedge clk);
    aw_done = vif.awready;
    w_done  = vif.wready;
    ar_done = vif.arready;
    check(aw_done && w_done && ar_done, "idle port did not take a write and a read in one cycle");
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.bready  <= 1'b1;
    vif.rready  <= 1'b1;
    fork
      do @(posedge clk); while (!vif.bvalid);
      begin
        do @(posedge clk); while (!vif.rvalid);
        read_data = vif.rdata;
      end
    join
    vif.bready <= 1'b0;
    vif.rready <= 1'b0;
    axil.lock.put(1);
  endtask

  task automatic test_access_rules();
    logic [31:0] value;
    logic [1:0] resp;
    plat_plan plans[$];
    plat_plan long_job;
    logic [AXIL_ADDR_W-1:0] read_only[$];

    // read-only and unmapped writes
    read_only = '{
        REG_ID,
        REG_VERSION,
        queue_reg(1, SQ_HEAD),
        queue_reg(1, CQ_TAIL),
        queue_reg(1, STATUS),
        queue_reg(1, ERR_ADDR_LO),
        queue_reg(1, ERR_ADDR_HI),
        queue_reg(1, ERR_INFO),
        queue_reg(1, STAT_RESERVED_FIRST),
        queue_reg(1, 'h68),
        queue_reg(1, STAT_RESERVED_LAST),
        12'h008,
        12'h300,
        12'hFFC
    };
    foreach (read_only[i]) axil.write_expect(read_only[i], 32'hFFFF_FFFF, SLVERR);
    expect_reg(REG_ID, ID_VALUE);
    expect_reg(REG_VERSION, VERSION_VALUE);
    expect_reg(queue_reg(1, SQ_HEAD), 32'h0);
    expect_reg(queue_reg(1, STATUS), 32'h0001_0000);
    expect_reg(queue_reg(1, ERR_INFO), 32'h0);

    // field widths of writable registers
    axil.write_ok(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    expect_reg(REG_IRQ_ENABLE, 32'h0000_00FF);
    axil.write_ok(queue_reg(2, SQ_BASE_LO), 32'hFFFF_FFFF);
    expect_reg(queue_reg(2, SQ_BASE_LO), 32'hFFFF_FFC0);
    axil.write_ok(queue_reg(2, SQ_BASE_HI), 32'hDEAD_BEEF);
    expect_reg(queue_reg(2, SQ_BASE_HI), 32'hDEAD_BEEF);
    axil.write_ok(queue_reg(2, CQ_BASE_LO), 32'hFFFF_FFFF);
    expect_reg(queue_reg(2, CQ_BASE_LO), 32'hFFFF_FFF0);
    axil.write_ok(queue_reg(2, CQ_BASE_HI), 32'h1234_5678);
    expect_reg(queue_reg(2, CQ_BASE_HI), 32'h1234_5678);
    axil.write_ok(queue_reg(2, RING_SIZE), 32'hFFFF_F8F8);
    expect_reg(queue_reg(2, RING_SIZE), 32'h0000_0808);
    axil.write_ok(queue_reg(2, COAL_COUNT), 32'hFFFF_FFFF);
    expect_reg(queue_reg(2, COAL_COUNT), 32'h0000_00FF);
    axil.write_ok(queue_reg(2, COAL_TIMER), 32'hFFFF_FFFF);
    expect_reg(queue_reg(2, COAL_TIMER), 32'h00FF_FFFF);

    // illegal ring sizes
    axil.write_expect(queue_reg(2, RING_SIZE), 32'h0000_0800, SLVERR);
    axil.write_expect(queue_reg(2, RING_SIZE), 32'h0000_0009, SLVERR);
    axil.write_expect(queue_reg(2, RING_SIZE), 32'h0000_0008, SLVERR);
    axil.write_expect(queue_reg(2, RING_SIZE), 32'h0000_0908, SLVERR);
    expect_reg(queue_reg(2, RING_SIZE), 32'h0000_0808);

    // partial strobes
    axil.write(REG_IRQ_ENABLE, 32'h0, 4'h7, resp);
    check(resp == SLVERR, "write with a partial strobe was not refused");
    axil.write(queue_reg(2, COAL_COUNT), 32'h0, 4'h1, resp);
    check(resp == SLVERR, "write with a partial strobe was not refused");
    axil.write(queue_reg(2, SQ_BASE_LO), 32'h0, 4'h0, resp);
    check(resp == SLVERR, "write with no strobe was not refused");
    expect_reg(REG_IRQ_ENABLE, 32'h0000_00FF);
    expect_reg(queue_reg(2, COAL_COUNT), 32'h0000_00FF);
    expect_reg(queue_reg(2, SQ_BASE_LO), 32'hFFFF_FFC0);

    // index masking and the clear on a ring write
    axil.write_ok(queue_reg(2, SQ_TAIL), 32'h0000_01FF);
    expect_reg(queue_reg(2, SQ_TAIL), 32'h0000_00FF);
    axil.write_ok(queue_reg(2, RING_SIZE), 32'h0000_0302);
    expect_reg(queue_reg(2, SQ_TAIL), 32'h0);
    axil.write_ok(queue_reg(2, SQ_TAIL), 32'h0000_0017);
    expect_reg(queue_reg(2, SQ_TAIL), 32'h0000_0003);
    axil.write_ok(queue_reg(2, CQ_HEAD), 32'h0000_00FE);
    expect_reg(queue_reg(2, CQ_HEAD), 32'h0000_0006);
    axil.write_ok(queue_reg(2, CQ_BASE_HI), 32'h0);
    expect_reg(queue_reg(2, SQ_TAIL), 32'h0);
    expect_reg(queue_reg(2, CQ_HEAD), 32'h0);
    expect_reg(queue_reg(2, STATUS), 32'h0001_0000);

    // a read and a write in one cycle
    axil.write_ok(queue_reg(3, COAL_COUNT), 32'h11);
    write_read_same_cycle(queue_reg(3, COAL_COUNT), 32'h22, value);
    check(value == 32'h11, $sformatf("read beside a write returned 0x%0h, not the old 0x11", value
          ));
    expect_reg(queue_reg(3, COAL_COUNT), 32'h22);

    // states and CTRL
    axil.write_ok(queue_reg(1, CTRL), 32'h2);
    expect_reg(queue_reg(1, STATUS), 32'h0001_0000);
    expect_reg(queue_reg(1, CTRL), 32'h0);
    queues[1].configure(sq_region(1), cq_region(1), 3, 3);
    queues[1].enable();
    expect_reg(queue_reg(1, CTRL), 32'h1);
    expect_reg(queue_reg(1, STATUS), 32'h0001_0001);
    axil.write_ok(queue_reg(1, CTRL), 32'h1);
    axil.write_expect(queue_reg(1, SQ_BASE_LO), 32'h0, SLVERR);
    axil.write_expect(queue_reg(1, SQ_BASE_HI), 32'h0, SLVERR);
    axil.write_expect(queue_reg(1, CQ_BASE_LO), 32'h0, SLVERR);
    axil.write_expect(queue_reg(1, CQ_BASE_HI), 32'h0, SLVERR);
    axil.write_expect(queue_reg(1, RING_SIZE), 32'h0101, SLVERR);
    expect_reg(queue_reg(1, SQ_BASE_LO), 32'(sq_region(1)));
    expect_reg(queue_reg(1, RING_SIZE), 32'h0303);

    // DRAINING refuses an enable, and an abort there kills the job in flight
    long_job = quick_plan(100000);
    plans = '{long_job};
    queues[1].submit(plans);
    wait_dispatched(plans);
    queues[1].stop();
    expect_reg(queue_reg(1, STATUS), 32'h0001_0012);
    axil.write_expect(queue_reg(1, CTRL), 32'h1, SLVERR);
    axil.write_expect(queue_reg(1, CQ_BASE_LO), 32'h0, SLVERR);
    expect_reg(queue_reg(1, STATUS), 32'h0001_0012);
    long_job.aborted = 1'b1;
    axil.write_ok(queue_reg(1, CTRL), 32'h3);
    queues[1].wait_state(STATE_IDLE);
    check(long_job.killed, "abort in DRAINING did not kill the job");
    queues[1].drain();
    expect_reg(queue_reg(1, STATUS), 32'h0001_0000);
    expect_reg(queue_reg(1, CQ_TAIL), 32'h1);
    axil.write_ok(queue_reg(1, RING_SIZE), 32'h0303);
    expect_reg(queue_reg(1, CQ_TAIL), 32'h0);
  endtask

  // TEST: ACCESS IN THE FIRST CYCLE AFTER RESET
  task automatic test_first_cycle();
    bit aw_done;
    bit w_done;
    bit ar_done;
    logic [31:0] read_data;

    for (int pass = 0; pass < 2; pass++) begin
      vif.rst_ni <= 1'b0;
      axil.idle();
      @(posedge clk);
      vif.awvalid <= 1'b1;
      vif.awaddr  <= REG_IRQ_ENABLE;
      vif.wvalid  <= 1'b1;
      vif.wdata   <= 32'h5A + pass;
      vif.wstrb   <= 4'hF;
      vif.arvalid <= 1'b1;
      vif.araddr  <= pass == 0 ? REG_ID : REG_IRQ_ENABLE;
      vif.bready  <= 1'b1;
      vif.rready  <= 1'b1;
      repeat (3) begin
        @(posedge clk);
        check(!vif.awready && !vif.wready && !vif.arready, "register port ready in reset");
      end
      vif.rst_ni <= 1'b1;
      #1;
      check(!vif.awready && !vif.wready && !vif.arready,
            "register port ready in the first cycle after reset");
      @(posedge clk);
      check(!vif.awready && !vif.wready && !vif.arready,
            "register port took a transfer in the first cycle after reset");
      aw_done = 1'b0;
      w_done  = 1'b0;
      ar_done = 1'b0;
      fork
        begin
          do @(posedge clk); while (!vif.awready);
          vif.awvalid <= 1'b0;
        end
        begin
          do @(posedge clk); while (!vif.wready);
          vif.wvalid <= 1'b0;
        end
        begin
          do @(posedge clk); while (!vif.arready);
          vif.arvalid <= 1'b0;
        end
      join
      fork
        begin
          do @(posedge clk); while (!vif.bvalid);
          check(vif.bresp == OKAY, "first write after reset refused");
        end
        begin
          do @(posedge clk); while (!vif.rvalid);
          read_data = vif.rdata;
          check(vif.rresp == OKAY, "first read after reset refused");
        end
      join
      vif.bready <= 1'b0;
      vif.rready <= 1'b0;
      if (pass == 0) begin
        check(read_data == ID_VALUE, $sformatf("first read after reset gave 0x%0h", read_data));
      end else begin
        check(read_data == 32'h0, "read beside the first write did not return the reset value");
      end
      expect_reg(REG_IRQ_ENABLE, 32'h5A + pass);
    end
  endtask

  // TEST: RING REWRITE WHILE ABORTED JOBS OWE COMPLETIONS
  task automatic test_ring_rewrite();
    plat_plan plans[$];
    plat_plan owed[$];
    longint unsigned old_cq;
    longint unsigned new_cq;
    int unsigned count;

    old_cq = cq_region(1);
    new_cq = cq_region(1, 1);
    queues[1].configure(sq_region(1), old_cq, 8, 8);
    queues[1].enable();
    env.fetch_ready_percent = 100;
    for (int batch = 0; batch < 10; batch++) begin
      plans.delete();
      repeat (20) plans.push_back(quick_plan(2));
      queues[1].submit(plans);
      queues[1].drain();
    end
    expect_reg(queue_reg(1, CQ_TAIL), 32'd200);

    env.hold_mask[1] = 1'b1;
    repeat (3) owed.push_back(quick_plan(20));
    queues[1].submit(owed);
    wait_dispatched(owed);
    queues[1].abort();
    axil.write_expect(queue_reg(1, CQ_BASE_LO), new_cq[31:0], SLVERR);
    axil.write_expect(queue_reg(1, CQ_BASE_HI), new_cq[63:32], SLVERR);
    axil.write_expect(queue_reg(1, RING_SIZE), 32'h0000_0408, SLVERR);
    axil.write_expect(queue_reg(1, SQ_BASE_LO), 32'h0, SLVERR);
    expect_reg(queue_reg(1, CQ_BASE_LO), old_cq[31:0]);
    expect_reg(queue_reg(1, RING_SIZE), 32'h0000_0808);
    queues[1].wait_state(STATE_IDLE);
    queues[1].drain();
    foreach (owed[i]) check(owed[i].killed, $sformatf("owed job %0d was not killed", i));
    for (int i = 0; i < 3; i++) begin
      longint unsigned addr;
      longint unsigned expected;
      int unsigned offset;
      addr = env.cqe_addr_log[env.cqe_addr_log.size()-3+i];
      offset = 16 * (200 + i);
      expected = old_cq + 64'(offset);
      check(addr == expected, $sformatf("aborted completion %0d landed at 0x%0h", i, addr));
    end
    foreach (env.cqe_addr_log[i]) begin
      check(env.cqe_addr_log[i] < new_cq || env.cqe_addr_log[i] >= new_cq + 256,
            "a completion landed in the new ring");
    end
    expect_reg(queue_reg(1, CQ_TAIL), 32'd203);
    env.hold_mask[1] = 1'b0;

    // once IDLE the rewrite is taken and every index starts again
    queues[1].configure(sq_region(1, 1), new_cq, 4, 4);
    expect_reg(queue_reg(1, CQ_TAIL), 32'h0);
    expect_reg(queue_reg(1, SQ_HEAD), 32'h0);
    queues[1].enable();
    plans.delete();
    repeat (5) plans.push_back(quick_plan(3));
    queues[1].submit(plans);
    queues[1].drain();
    queues[1].poll(count);
    check(env.cqe_addr_log[env.cqe_addr_log.size()-1] == new_cq + 16 * 4,
          "completion after the rewrite not in the new ring");
  endtask

  // TEST: STRICT PRIORITY
  task automatic test_priority();
    plat_plan plans[NUM_QUEUES][$];
    int unsigned expected[$];
    int unsigned jobs_per_queue;
    longint unsigned gap;

    jobs_per_queue = 6;
    foreach (queues[q]) begin
      queues[q].configure(sq_region(q), cq_region(q), 4, 8);
      queues[q].enable();
    end
    env.fetch_stall = 1'b1;
    env.fetch_ready_percent = 100;
    for (int q = NUM_QUEUES - 1; q >= 0; q--) begin
      repeat (jobs_per_queue) plans[q].push_back(quick_plan(6));
      foreach (plans[q][i]) plans[q][i].fetch_latency = 0;
      queues[q].submit(plans[q]);
    end
    cycles(20);
    check(env.dispatch_queue_log.size() == 0, "dispatch while fetch was stalled");
    env.fetch_stall = 1'b0;
    foreach (queues[q]) queues[q].drain();

    // queue 3 rang first and its job waited in the dispatch register
    expected.push_back(3);
    foreach (queues[q]) begin
      repeat (jobs_per_queue - (q == 3 ? 1 : 0)) expected.push_back(q);
    end
    check(env.dispatch_queue_log.size() == expected.size(), "dispatch count");
    foreach (expected[i]) begin
      if (i < env.dispatch_queue_log.size()) begin
        check(env.dispatch_queue_log[i] == expected[i], $sformatf(
              "dispatch %0d from queue %0d, expected queue %0d",
              i,
              env.dispatch_queue_log[i],
              expected[i]
              ));
      end
    end

    // the first four dispatches find free tags and follow each other closely
    for (int i = 1; i < NUM_TAGS; i++) begin
      gap = env.dispatch_cycle_log[i] - env.dispatch_cycle_log[i-1];
      check(gap <= 2, $sformatf("dispatch %0d came %0d cycles after the one before", i, gap));
    end
  endtask

  // TEST: CQ CREDIT
  task automatic test_cq_credit();
    plat_plan plans[$];
    logic [31:0] value;
    int unsigned count;

    queues[0].configure(sq_region(0), cq_region(0), 4, 2);
    queues[0].enable();
    repeat (8) plans.push_back(quick_plan(30));
    queues[0].submit(plans);
    cycles(1500);
    check(env.dispatch_queue_log.size() == 3, $sformatf(
          "%0d jobs dispatched into a CQ of four entries", env.dispatch_queue_log.size()));
    expect_reg(queue_reg(0, CQ_TAIL), 32'h3);
    expect_reg(queue_reg(0, SQ_HEAD), 32'h3);
    check(vif.work_pending, "undispatched descriptors not reported as pending work");

    // every consumed entry lets exactly one more job go
    for (int step = 0; step < 5; step++) begin
      kfec_cqe_t entry;
      entry = env.read_cqe(queues[0].cq_base + CQE_BYTES * queues[0].cq_head);
      check(entry.flags[CQE_FLAG_PHASE] == queues[0].phase, "completion missing");
      queues[0].check_entry(entry);
      queues[0].cq_head = (queues[0].cq_head + 1) & queues[0].cq_mask();
      if (queues[0].cq_head == 0) queues[0].phase = !queues[0].phase;
      axil.write_ok(queue_reg(0, CQ_HEAD), queues[0].cq_head);
      cycles(600);
      check(
          env.dispatch_queue_log.size() == 4 + step, $sformatf(
          "%0d jobs dispatched after %0d entries consumed", env.dispatch_queue_log.size(), step + 1
          ));
      axil.read_value(queue_reg(0, STATUS), value);
      check(value[6:4] == 0, "job in flight with a full CQ");
    end
    queues[0].drain();
    queues[0].poll(count);
    check(!vif.work_pending, "pending work after the queue emptied");
  endtask

  // TEST: RING WRAP AND PHASE
  task automatic test_ring_wrap();
    plat_plan plans[$];
    logic [31:0] value;
    int unsigned count;

    queues[2].configure(sq_region(2), cq_region(2), 1, 1);
    queues[2].enable();
    for (int i = 0; i < 12; i++) begin
      plans = '{quick_plan(3)};
      queues[2].submit(plans);
      queues[2].drain();
    end
    axil.read_value(queue_reg(2, STATUS), value);
    check(value[16] == queues[2].phase, "STATUS.PHASE differs from the phase software expects");
    queues[2].stop();
    queues[2].wait_state(STATE_IDLE);

    queues[2].configure(sq_region(2, 1), cq_region(2, 1), 3, 2);
    queues[2].enable();
    for (int batch = 0; batch < 10; batch++) begin
      plans.delete();
      repeat (rng.range(1, 7)) plans.push_back(quick_plan(rng.range(1, 30)));
      queues[2].submit(plans);
      queues[2].poll(count);
    end
    queues[2].drain();
    axil.read_value(queue_reg(2, STATUS), value);
    check(value[16] == queues[2].phase, "STATUS.PHASE differs from the phase software expects");
    axil.read_value(queue_reg(2, CQ_TAIL), value);
    check(value == queues[2].cq_head, "CQ_TAIL differs from the consumed entries");
    axil.read_value(queue_reg(2, SQ_HEAD), value);
    check(value == queues[2].sq_tail, "SQ_HEAD did not reach SQ_TAIL");
  endtask

  // TEST: IN-ORDER COMPLETION
  task automatic test_in_order();
    plat_plan plans[$];
    plat_plan other[$];
    int unsigned latency[4] = '{400, 300, 200, 100};

    queues[0].configure(sq_region(0), cq_region(0), 4, 4);
    queues[1].configure(sq_region(1), cq_region(1), 4, 4);
    queues[0].enable();
    queues[1].enable();
    foreach (latency[i]) begin
      plans.push_back(quick_plan(latency[i]));
      plans[i].rx = i[0];
    end
    queues[0].submit(plans);
    other = '{quick_plan(5), quick_plan(5)};
    queues[1].submit(other);
    queues[0].drain();
    queues[1].drain();
    check(env.cqe_done_cycle_log.size() == 6, "completion count");
  endtask

  // TEST: BUS ERROR ON DESCRIPTOR FETCH AND DESCRIPTOR ERROR
  task automatic test_fetch_error();
    plat_plan plans[$];
    logic [31:0] value;

    queues[0].configure(sq_region(0), cq_region(0), 4, 4);
    queues[0].coalesce(50, 0);
    axil.write_ok(REG_IRQ_ENABLE, 32'hFF);
    queues[0].enable();
    plans = '{quick_plan(5), quick_plan(5), quick_plan(5)};
    plans[1].fetch_status = STATUS_BUS_ERROR;
    queues[0].submit(plans);
    queues[0].drain();
    expect_reg(queue_reg(0, ERR_INFO), 32'h8000_0000 | (KIND_FETCH << 8) | 1);
    expect_reg(queue_reg(0, ERR_ADDR_LO), 32'((sq_region(0) + 64) & 32'hFFFF_FFFF));
    expect_reg(queue_reg(0, ERR_ADDR_HI), 32'((sq_region(0) + 64) >> 32));
    expect_reg(REG_IRQ_STATUS, 32'h11);
    check(vif.irq, "no interrupt for a fetch bus error");
    axil.write_ok(REG_IRQ_STATUS, 32'h11);
    expect_reg(REG_IRQ_STATUS, 32'h0);
    cycles(2);
    check(!vif.irq, "interrupt stays after its status was cleared");

    // a descriptor error also interrupts at once, with no bus error logged
    plans = '{quick_plan(5)};
    plans[0].fetch_status = STATUS_DESC_ERROR;
    queues[0].submit(plans);
    queues[0].drain();
    expect_reg(REG_IRQ_STATUS, 32'h11);
    expect_reg(queue_reg(0, ERR_INFO), 32'h8000_0000 | (KIND_FETCH << 8) | 1);
    axil.write_ok(REG_IRQ_ENABLE, 32'h0);
    cycles(2);
    check(!vif.irq, "masked status still interrupts");
    expect_reg(REG_IRQ_STATUS, 32'h11);
  endtask

  // TEST: BUS ERROR ON A DATA READ AND A DATA WRITE
  task automatic test_data_error();
    plat_plan plans[$];
    logic [31:0] value;

    queues[1].configure(sq_region(1), cq_region(1), 4, 4);
    queues[1].coalesce(50, 0);
    queues[1].enable();
    plans = '{quick_plan(60), quick_plan(60), quick_plan(60)};
    plans[1].read_error_at = 10;
    plans[1].rx = 1'b1;
    queues[1].submit(plans);
    wait_dispatched(plans);
    while (!plans[1].killed && !plans[2].cqe_written) cycles(1);
    expect_reg(REG_IRQ_STATUS, 32'h20);
    queues[1].drain();
    check(plans[1].killed, "data read error did not kill the job");
    check(!plans[0].killed && !plans[2].killed, "data read error killed another job");
    expect_reg(queue_reg(1, ERR_INFO), 32'h8000_0000 | (KIND_READ << 8) | 1);
    value = 32'((64'h0000_0040_0000_0000 + 64'(plans[1].sw_tag) * 64'h100) & 32'hFFFF_FFFF);
    expect_reg(queue_reg(1, ERR_ADDR_LO), value);
    expect_reg(queue_reg(1, ERR_ADDR_HI), 32'h40);
    expect_reg(REG_IRQ_STATUS, 32'h22);
    axil.write_ok(REG_IRQ_STATUS, 32'hFF);

    plans = '{quick_plan(60), quick_plan(60)};
    plans[0].write_error_at = 30;
    plans[0].rx = 1'b0;
    plans[0].write_tail = 15;
    queues[1].submit(plans);
    queues[1].drain();
    check(plans[0].killed, "data write error did not kill the job");
    expect_reg(queue_reg(1, ERR_INFO), 32'h8000_0000 | (KIND_WRITE << 8) | 3);
    expect_reg(queue_reg(1, ERR_ADDR_HI), 32'h50);
    expect_reg(REG_IRQ_STATUS, 32'h22);

    // the last write response fails after the result, as busy falls; and a busy that
    // rises a cycle after the result still holds the completion back
    for (int round = 0; round < 8; round++) begin
      plans = '{quick_plan(20), quick_plan(40)};
      plans[0].late_write = 1'b1;
      plans[0].write_tail = 1 + round;
      plans[1].tail_error = 1'b1;
      plans[1].write_tail = 1 + round;
      queues[1].submit(plans);
      queues[1].drain();
    end
    expect_reg(queue_reg(1, ERR_INFO), 32'h8000_0000 | (KIND_WRITE << 8) | ((5 + 15) % 16));
    expect_reg(queue_reg(1, ERR_ADDR_HI), 32'h60);
  endtask

  // TEST: BUS ERROR ON A COMPLETION WRITE
  task automatic test_cqe_error();
    plat_plan plans[$];
    plat_plan others[$];
    plat_plan late[$];
    logic [31:0] value;
    int unsigned count;

    queues[2].configure(sq_region(2), cq_region(2), 4, 4);
    queues[0].configure(sq_region(0), cq_region(0), 4, 4);
    queues[2].coalesce(50, 0);
    queues[2].enable();
    queues[0].enable();
    plans = '{quick_plan(5), quick_plan(300), quick_plan(300), quick_plan(300)};
    plans[0].cqe_fail = 1'b1;
    queues[2].submit(plans);
    wait_dispatched(plans);
    late = '{quick_plan(5)};
    queues[2].submit(late);
    queues[2].wait_state(STATE_ERROR);
    expect_reg(REG_IRQ_STATUS, 32'h40);
    expect_reg(queue_reg(2, CQ_TAIL), 32'h0);
    expect_reg(queue_reg(2, ERR_INFO), 32'h8000_0000 | (KIND_CQE << 8) | 0);
    expect_reg(queue_reg(2, ERR_ADDR_LO), 32'(cq_region(2) & 32'hFFFF_FFFF));
    axil.write_expect(queue_reg(2, CTRL), 32'h1, SLVERR);

    // other queues carry on while queue 2 is stopped
    others = '{quick_plan(10), quick_plan(10), quick_plan(10)};
    queues[0].submit(others);
    queues[0].drain();

    wait_quiet();
    axil.read_value(queue_reg(2, STATUS), value);
    check(int'(value[1:0]) == STATE_ERROR, "queue left ERROR by itself");
    check(value[15:8] == 3, $sformatf("DROPPED is %0d, expected 3", value[15:8]));
    check(value[6:4] == 0, "jobs in flight after the queue was retired");
    expect_reg(queue_reg(2, CQ_TAIL), 32'h0);
    expect_reg(queue_reg(2, SQ_HEAD), 32'h4);
    check(!late[0].dispatched, "a job was dispatched from a queue in ERROR");
    queues[2].poll(count);
    check(count == 0, "a dropped job left a completion entry");

    // ERROR to DRAINING to IDLE, then the waiting descriptor runs
    queues[2].stop();
    queues[2].wait_state(STATE_IDLE);
    axil.read_value(queue_reg(2, STATUS), value);
    check(value[15:8] == 3, "DROPPED lost on the way to IDLE");
    queues[2].pending = late;
    queues[2].enable();
    queues[2].drain();
    expect_reg(queue_reg(2, CQ_TAIL), 32'h1);

    // a failed completion write while DRAINING drops the later jobs and still reaches IDLE
    axil.write_ok(REG_IRQ_STATUS, 32'hFF);
    plans = '{quick_plan(60), quick_plan(300), quick_plan(300)};
    plans[0].cqe_fail = 1'b1;
    queues[2].submit(plans);
    wait_dispatched(plans);
    queues[2].stop();
    queues[2].wait_state(STATE_IDLE);
    axil.read_value(queue_reg(2, STATUS), value);
    check(value[15:8] == 3 + 2, $sformatf(
          "DROPPED is %0d after a failure while DRAINING, expected 5", value[15:8]));
    expect_reg(queue_reg(2, CQ_TAIL), 32'h1);
    expect_reg(queue_reg(2, ERR_INFO), 32'h8000_0000 | (KIND_CQE << 8) | 5);
    expect_reg(REG_IRQ_STATUS, 32'h40);
    queues[2].poll(count);
    check(count == 0, "a job dropped while DRAINING left a completion entry");
  endtask

  // TRAFFIC
  // Each queue process submits bursts, consumes completions and leaves gaps.
  task automatic traffic(int unsigned q, int unsigned job_count, int unsigned error_percent,
                         int unsigned gap_max);
    int unsigned submitted;
    int unsigned count;
    plat_plan plans[$];
    submitted = 0;
    while (submitted < job_count) begin
      plans.delete();
      repeat (rng.range(
          1, queues[q].sq_mask() < 4 ? queues[q].sq_mask() : 4
      )) begin
        if (submitted < job_count) begin
          plat_plan plan;
          plan = new_plan();
          plan.randomize_errors(rng, error_percent);
          plans.push_back(plan);
          submitted++;
        end
      end
      queues[q].submit(plans);
      queues[q].poll(count);
      cycles(rng.range(0, gap_max));
    end
    queues[q].drain();
  endtask

  task automatic configure_random(int unsigned q, int unsigned generation = 0);
    int unsigned sq_log2;
    int unsigned cq_log2;
    sq_log2 = rng.range(1, 5);
    cq_log2 = rng.range(1, 5);
    queues[q].configure(sq_region(q, generation), cq_region(q, generation), sq_log2, cq_log2);
    queues[q].coalesce(rng.range(0, 4), rng.chance(50) ? rng.range(10, 300) : 0);
  endtask

  // Software clears what it sees, as an interrupt handler would.
  bit handler_stop;
  bit handler_running;

  task automatic interrupt_handler();
    logic [31:0] value;
    handler_running = 1'b1;
    while (!handler_stop) begin
      @(posedge clk);
      if (vif.irq && !handler_stop) begin
        axil.read_value(REG_IRQ_STATUS, value);
        check(value[7:0] != 0, "interrupt with no status bit set");
        axil.write_ok(REG_IRQ_STATUS, value);
      end
    end
    handler_running = 1'b0;
  endtask

  task automatic start_handler();
    handler_stop = 1'b0;
    fork
      interrupt_handler();
    join_none
  endtask

  task automatic stop_handler();
    handler_stop = 1'b1;
    wait (!handler_running);
  endtask

  // TEST: ABORT IN MID-TRAFFIC
  task automatic test_abort();
    plat_plan held[$];
    plat_plan rest[$];
    int unsigned dispatched;
    int unsigned count;
    logic [31:0] value;

    foreach (queues[q]) configure_random(q);
    queues[1].configure(sq_region(1), cq_region(1), 4, 4);
    axil.write_ok(REG_IRQ_ENABLE, 32'hFF);
    foreach (queues[q]) queues[q].enable();
    env.hold_mask[1] = 1'b1;
    repeat (6) held.push_back(new_plan());
    held[0].read_error_at = 5;
    held[0].path_latency = 50;
    held[0].write_tail = 1500;
    start_handler();
    fork
      traffic(0, 30, 0, 60);
      traffic(2, 40, 0, 10);
      traffic(3, 40, 0, 10);
      begin
        // the first job has its bus error and still owes write responses when the abort comes
        queues[1].submit(held);
        while (!held[0].dispatched) cycles(1);
        cycles(rng.range(100, 300));
        check(held[0].killed, "bus error did not kill the job");
        queues[1].abort();
        queues[1].wait_state(STATE_IDLE);
        dispatched = 0;
        foreach (held[i]) dispatched += held[i].dispatched;
        axil.read_value(queue_reg(1, SQ_HEAD), value);
        check(value == dispatched, "SQ_HEAD is not the count of dispatched jobs after an abort");
        foreach (held[i]) begin
          if (held[i].dispatched) check(held[i].killed, "aborted job not killed");
        end
        queues[1].poll(count);
        check(count == dispatched, $sformatf(
              "%0d completions for %0d aborted jobs", count, dispatched));
        env.hold_mask[1] = 1'b0;
        queues[1].enable();
        queues[1].drain();
        rest = '{new_plan(), new_plan()};
        queues[1].submit(rest);
        queues[1].drain();
      end
    join
    stop_handler();
  endtask

  // TEST: ABORT WHILE A COMPLETION WRITE IS OUTSTANDING
  task automatic test_abort_issued();
    plat_plan plans[$];
    plat_plan later[$];
    queues[0].configure(sq_region(0), cq_region(0), 4, 4);
    queues[0].enable();
    env.done_latency_min = 150;
    env.done_latency_max = 150;
    plans = '{quick_plan(5), quick_plan(1000), quick_plan(1000)};
    plans[1].rx = 1'b0;
    queues[0].submit(plans);
    while (!env.done_wait) cycles(1);
    check(!plans[0].cqe_written, "completion write finished too early for the test");
    plans[1].aborted = 1'b1;
    plans[2].aborted = 1'b1;
    queues[0].abort();
    cycles(5);
    check(!plans[0].killed, "abort killed a job whose completion write was issued");
    check(plans[1].killed && plans[2].killed, "abort did not kill the later jobs");
    queues[0].wait_state(STATE_IDLE);
    queues[0].drain();

    // the undispatched descriptor waits for the next enable
    env.done_latency_min = 0;
    env.done_latency_max = 6;
    later = '{quick_plan(5)};
    queues[0].stop();
    queues[0].submit(later);
    cycles(100);
    check(!later[0].dispatched, "descriptor dispatched from an IDLE queue");
    queues[0].enable();
    queues[0].drain();
  endtask

  // TEST: ABORT IN THE CYCLE OF A DISPATCH
  // The dispatch register waits on a stalled fetch while the abort is written, and the
  // stall is released at a swept offset, so one sweep step meets the abort exactly.
  int unsigned abort_dispatch_count;

  always @(posedge clk) begin
    if (vif.rst_ni && u_queue_sched.dispatch_load && u_queue_sched.queue_abort[0]) begin
      abort_dispatch_count++;
    end
  end

  task automatic test_abort_race();
    plat_plan plans[$];
    int unsigned count;
    queues[0].configure(sq_region(0), cq_region(0), 5, 5);
    env.hold_mask[0] = 1'b1;
    env.fetch_ready_percent = 100;
    axil.delay_max = 0;
    axil.ready_percent = 100;
    for (int delay = 0; delay < 12; delay++) begin
      env.fetch_stall = 1'b1;
      queues[0].enable();
      plans = '{quick_plan(5), quick_plan(5)};
      queues[0].submit(plans);
      cycles(4);
      fork
        begin
          cycles(delay);
          queues[0].abort();
        end
        begin
          cycles(3);
          env.fetch_stall = 1'b0;
        end
      join
      queues[0].wait_state(STATE_IDLE);
      queues[0].poll(count);
      while (queues[0].pending.size() > 0 && queues[0].pending[0].dispatched) begin
        queues[0].poll(count);
        cycles(4);
      end
    end
    env.hold_mask[0] = 1'b0;
    queues[0].enable();
    queues[0].drain();
    check(abort_dispatch_count > 0, "no dispatch met an abort in one cycle");
  endtask

  // TEST: COALESCING BY COUNT
  task automatic run_jobs(int unsigned q, int unsigned count);
    plat_plan plans[$];
    repeat (count) plans.push_back(quick_plan(3));
    queues[q].submit(plans);
    queues[q].drain();
  endtask

  task automatic test_coalesce_count();
    queues[3].configure(sq_region(3), cq_region(3), 4, 4);
    queues[3].coalesce(3, 0);
    axil.write_ok(REG_IRQ_ENABLE, 32'h08);
    queues[3].enable();
    run_jobs(3, 2);
    cycles(50);
    expect_reg(REG_IRQ_STATUS, 32'h0);
    check(!vif.irq, "interrupt before the count was reached");
    run_jobs(3, 1);
    cycles(2);
    expect_reg(REG_IRQ_STATUS, 32'h08);
    check(vif.irq, "no interrupt at the count");
    axil.write_ok(REG_IRQ_STATUS, 32'h08);
    run_jobs(3, 2);
    cycles(50);
    expect_reg(REG_IRQ_STATUS, 32'h0);
    run_jobs(3, 1);
    expect_reg(REG_IRQ_STATUS, 32'h08);
    axil.write_ok(REG_IRQ_STATUS, 32'h08);
    queues[3].coalesce(0, 0);
    run_jobs(3, 1);
    expect_reg(REG_IRQ_STATUS, 32'h08);
    check(vif.irq, "COAL_COUNT of zero did not act as one");
  endtask

  // TEST: COALESCING BY TIMER

  task automatic test_coalesce_timer();
    int unsigned timers[3] = '{1, 7, 40};
    int unsigned timer;
    longint unsigned done_cycle;
    plat_plan plans[$];

    queues[3].configure(sq_region(3), cq_region(3), 4, 4);
    axil.write_ok(REG_IRQ_ENABLE, 32'h08);
    queues[3].enable();
    foreach (timers[round]) begin
      timer = timers[round];
      queues[3].coalesce(50, timer);
      env.irq_rise_cycle = 0;
      plans = '{quick_plan(3)};
      if (round == 2) plans.push_back(quick_plan(6));
      queues[3].submit(plans);
      wait_written(plans);
      done_cycle = env.cqe_done_cycle_log[env.cqe_done_cycle_log.size()-plans.size()];
      check(vif.timer_running || env.irq_rise_cycle != 0, "coalescing timer not running");
      cycles(timer + 10);

      // The entry counts at the edge after its write response, and the interrupt set
      // COAL_TIMER edges later is sampled one edge after that.
      check(env.irq_rise_cycle == done_cycle + 64'(2 + timer), $sformatf(
            "timer interrupt %0d cycles after the entry, timer %0d",
            env.irq_rise_cycle - done_cycle,
            timer
            ));
      check(!vif.timer_running, "timer still running after it fired");
      queues[3].drain();
      axil.write_ok(REG_IRQ_STATUS, 32'h08);
    end

    // with the timer off, an entry below the count never interrupts
    queues[3].coalesce(50, 0);
    env.irq_rise_cycle = 0;
    run_jobs(3, 1);
    cycles(200);
    check(env.irq_rise_cycle == 0, "interrupt with the timer off and the count not reached");
    check(!vif.timer_running, "timer running while off");
  endtask

  // TEST: ERROR INTERRUPTS AT ONCE
  task automatic test_error_irq();
    plat_plan plans[$];
    queues[0].configure(sq_region(0), cq_region(0), 4, 4);
    queues[0].coalesce(50, 1000);
    axil.write_ok(REG_IRQ_ENABLE, 32'h10);
    queues[0].enable();
    run_jobs(0, 2);
    cycles(20);
    expect_reg(REG_IRQ_STATUS, 32'h0);
    check(vif.timer_running, "coalescing timer not started");
    plans = '{quick_plan(3)};
    plans[0].fetch_status = STATUS_DESC_ERROR;
    env.irq_rise_cycle = 0;
    queues[0].submit(plans);
    wait_written(plans);
    check(env.irq_rise_cycle == env.cqe_done_cycle_log[$] + 2, $sformatf(
          "descriptor error interrupt at %0d, entry at %0d",
          env.irq_rise_cycle,
          env.cqe_done_cycle_log[$]
          ));
    expect_reg(REG_IRQ_STATUS, 32'h11);
    check(!vif.timer_running, "timer kept running after CQ_DONE was set");
    queues[0].drain();
  endtask

  // TEST: HARDWARE SET AND SOFTWARE CLEAR IN ONE CYCLE
  int unsigned race_count;
  int unsigned race_errors;

  always @(posedge clk) begin
    if (vif.rst_ni && vif.irq_clear[0] && vif.irq_entry[0]) begin
      race_count++;
      @(posedge clk);
      if (!vif.irq_status[0]) race_errors++;
    end
  end

  task automatic test_w1c_race();
    plat_plan plans[$];
    queues[0].configure(sq_region(0), cq_region(0), 4, 8);
    queues[0].coalesce(1, 0);
    queues[0].enable();
    env.done_latency_max = 0;
    env.req_ready_percent = 100;
    env.beat_ready_percent = 100;
    env.fetch_ready_percent = 100;
    axil.ready_percent = 100;
    axil.delay_max = 0;
    for (int delay = 0; delay < 40 && race_count < 4; delay++) begin
      plans = '{quick_plan(20)};
      plans[0].fetch_latency = 0;
      queues[0].submit(plans);
      cycles(delay);
      axil.write_ok(REG_IRQ_STATUS, 32'h01);
      wait_written(plans);
      queues[0].drain();
      axil.write_ok(REG_IRQ_STATUS, 32'hFF);
    end
    check(race_count > 0, "no cycle with both a set and a clear was reached");
    check(race_errors == 0, "a clear in the cycle of a set cleared the bit");
  endtask

  // TEST: REGISTER PORT CLOSED BY THE POWER CONTROLLER
  task automatic test_port_close();
    logic [31:0] value;
    axil.write_ok(REG_IRQ_ENABLE, 32'h03);
    vif.port_close <= 1'b1;
    cycles(2);
    fork
      axil.read_value(REG_IRQ_ENABLE, value);
      begin
        cycles(20);
        check(vif.access_pending, "waiting read not reported");
        check(vif.port_idle, "closed port with nothing accepted not idle");
        vif.port_close <= 1'b0;
      end
    join
    check(value == 32'h03, "read after the port reopened");

    // a write that arrives while the port is closed waits whole
    vif.port_close <= 1'b1;
    cycles(2);
    fork
      axil.write_ok(REG_IRQ_ENABLE, 32'h05);
      begin
        repeat (20) begin
          @(posedge clk);
          check(!vif.awready && !vif.wready, "closed port took part of a new write");
        end
        check(vif.access_pending && vif.port_idle, "waiting write not reported");
        vif.port_close <= 1'b0;
      end
    join
    expect_reg(REG_IRQ_ENABLE, 32'h05);

    // a write whose address was taken before the close still finishes
    axil.lock.get(1);
    vif.awvalid <= 1'b1;
    vif.awaddr  <= REG_IRQ_ENABLE;
    do @(posedge clk); while (!vif.awready);
    vif.awvalid <= 1'b0;
    vif.port_close <= 1'b1;
    cycles(3);
    check(!vif.port_idle, "port idle with half a write accepted");
    vif.wvalid <= 1'b1;
    vif.wdata  <= 32'h0C;
    vif.wstrb  <= 4'hF;
    vif.bready <= 1'b1;
    do @(posedge clk); while (!vif.wready);
    vif.wvalid <= 1'b0;
    do @(posedge clk); while (!vif.bvalid);
    vif.bready <= 1'b0;
    cycles(1);
    check(vif.port_idle, "port not idle once the write finished");
    vif.port_close <= 1'b0;
    axil.lock.put(1);
    expect_reg(REG_IRQ_ENABLE, 32'h0C);
  endtask

  // TEST: RESET IN MID-TRAFFIC
  task automatic test_reset_traffic();
    foreach (queues[q]) configure_random(q);
    axil.write_ok(REG_IRQ_ENABLE, 32'hFF);
    foreach (queues[q]) queues[q].enable();
    start_handler();
    fork
      traffic(0, 1000, 10, 20);
      traffic(1, 1000, 10, 20);
      traffic(2, 1000, 10, 20);
      traffic(3, 1000, 10, 20);
      begin
        while (env.cqe_count < 30) cycles(1);
        cycles(rng.range(0, 7));
      end
    join_any
    disable fork;

    // asynchronous assertion between clock edges
    #3;
    vif.rst_ni = 1'b0;
    #1;
    check(vif.jobs_in_flight === 1'b0 && vif.req_valid === 1'b0 && vif.fetch_valid === 1'b0,
          "outputs not cleared by the asynchronous reset");
    axil = new(vif, rng);
    axil.idle();
    new_queues();
    cycles(3);
    vif.rst_ni <= 1'b1;
    test_reset_values();

    // everything works again from scratch
    foreach (queues[q]) configure_random(q, 1);
    foreach (queues[q]) queues[q].enable();
    fork
      traffic(0, 20, 10, 20);
      traffic(1, 20, 10, 20);
      traffic(2, 20, 10, 20);
      traffic(3, 20, 10, 20);
    join
  endtask

  // TEST: RANDOM TRAFFIC
  task automatic test_random_traffic();
    int unsigned job_count;
    logic [31:0] value;
    if (!$value$plusargs("jobs=%d", job_count)) job_count = 60;
    env.fetch_ready_percent = rng.range(30, 100);
    env.req_ready_percent = rng.range(30, 100);
    env.beat_ready_percent = rng.range(30, 100);
    env.done_latency_max = rng.range(0, 20);
    foreach (queues[q]) configure_random(q);
    axil.write_ok(REG_IRQ_ENABLE, 32'hFF);
    foreach (queues[q]) queues[q].enable();
    start_handler();
    fork
      traffic(0, job_count, 10, 40);
      traffic(1, job_count, 10, 40);
      traffic(2, job_count, 10, 40);
      traffic(3, job_count, 10, 40);
    join
    stop_handler();
    wait_quiet();
    check_all_stats("after random traffic");
    foreach (queues[q]) begin
      axil.read_value(queue_reg(q, STATUS), value);
      check(int'(value[1:0]) == STATE_ENABLED && value[6:4] == 0, $sformatf(
            "queue %0d status 0x%0h", q, value));
      check(value[16] == queues[q].phase, "STATUS.PHASE differs from the phase software expects");
      queues[q].stop();
      queues[q].wait_state(STATE_IDLE);
    end
  endtask

  // STATISTICS EDGES
  // The write of a register takes effect at the edge where its response becomes valid, and a
  // counter update at the edge where the scheduler takes a good completion-write response.
  longint unsigned edge_count;
  longint unsigned write_edge;
  longint unsigned retire_edge;
  bit bvalid_before;
  bit timer_before;  // a coalescing timer ran in the cycle before the edge
  bit retire_timer_running;  // the same, for the last retire edge

  always @(negedge clk) timer_before = vif.timer_running;

  always @(posedge clk) begin
    edge_count++;
    if (vif.bvalid && !bvalid_before) write_edge = edge_count - 1;
    bvalid_before = vif.bvalid;
    if (vif.rst_ni && vif.done_valid && !vif.done.err) begin
      retire_edge = edge_count;
      retire_timer_running = timer_before;
    end
  end

  // GATED CLOCK EDGES
  int unsigned bank_edges;
  int unsigned sched_edges;
  int unsigned stats_edges;

  always @(posedge u_csr.bank_clk) bank_edges++;
  always @(posedge u_queue_sched.sched_clk) sched_edges++;
  always @(posedge u_csr.u_stats.stats_clk) stats_edges++;

  task automatic check_all_stats(string when);
    foreach (queues[q]) queues[q].check_stats(when);
  endtask

  // TEST: STATISTICS OF EVERY STATUS
  task automatic test_stats_status();
    plat_plan plans[$];
    plat_plan held [$];

    queues[1].configure(sq_region(1), cq_region(1), 4, 4);
    queues[1].enable();
    plans = '{quick_plan(5), quick_plan(5), quick_plan(5), quick_plan(5), quick_plan(40)};
    plans[0].path_status = STATUS_OK;
    plans[1].path_status = STATUS_CRC_FAIL;
    plans[2].fetch_status = STATUS_DESC_ERROR;
    plans[3].fetch_status = STATUS_BUS_ERROR;
    plans[4].read_error_at = 10;
    queues[1].submit(plans);
    queues[1].drain();
    check_all_stats("after OK, CRC_FAIL, DESC_ERROR and BUS_ERROR entries");

    // aborted jobs
    env.hold_mask[1] = 1'b1;
    held = '{quick_plan(40), quick_plan(40)};
    queues[1].submit(held);
    wait_dispatched(held);
    queues[1].abort();
    queues[1].wait_state(STATE_IDLE);
    queues[1].drain();
    env.hold_mask[1] = 1'b0;
    check_all_stats("after ABORTED entries");

    // a failed completion write and the jobs dropped behind it count nothing
    queues[1].enable();
    plans = '{quick_plan(5), quick_plan(200), quick_plan(200)};
    plans[0].cqe_fail = 1'b1;
    queues[1].submit(plans);
    wait_dispatched(plans);
    queues[1].wait_state(STATE_ERROR);
    wait_quiet();
    queues[1].pending.delete();
    check_all_stats("after a failed completion write and two dropped jobs");
    queues[1].stop();
    queues[1].wait_state(STATE_IDLE);

    // each queue counts only its own entries
    foreach (queues[q]) configure_random(q, 1);
    foreach (queues[q]) queues[q].enable();
    fork
      traffic(0, 40, 40, 10);
      traffic(1, 40, 40, 10);
      traffic(3, 40, 40, 10);
    join
    wait_quiet();
    check_all_stats("after traffic on queues 0, 1 and 3");
  endtask

  // TEST: SATURATION FROM A PRESET
  task automatic test_stats_saturate();
    plat_plan plans[$];
    logic [1:0] resp;
    logic [31:0] presets[NUM_STATS];

    presets = '{32'hFFFF_FFFE, 32'hFFFF_FFF0, 32'hFFFF_FFFF, 32'hFFFF_FFFE, 32'hFFFF_FF00};
    queues[2].configure(sq_region(2), cq_region(2), 4, 4);
    queues[2].enable();
    foreach (presets[s]) queues[2].stat_write(s, presets[s]);
    check_all_stats("after the presets");

    plans = '{quick_plan(5), quick_plan(5), quick_plan(5)};
    foreach (plans[i]) begin
      plans[i].cb_count   = 8'd16;
      plans[i].half_iters = 16'd128;
    end
    plans[0].path_status  = STATUS_CRC_FAIL;
    plans[1].fetch_status = STATUS_DESC_ERROR;
    plans[2].path_status  = STATUS_CRC_FAIL;
    queues[2].submit(plans);
    queues[2].drain();
    foreach (queues[2].stats[s]) begin
      check(queues[2].stats[s] == STAT_MAX, $sformatf("counter %0d not driven to saturation", s));
    end
    check_all_stats("after saturation");

    plans = '{quick_plan(5), quick_plan(5)};
    plans[0].path_status = STATUS_CRC_FAIL;
    plans[1].fetch_status = STATUS_BUS_ERROR;
    queues[2].submit(plans);
    queues[2].drain();
    check_all_stats("after more entries at saturation");

    // refused writes change nothing
    axil.write(queues[2].stat_addr(0), 32'h0, 4'h7, resp);
    check(resp == SLVERR, "counter write with a partial strobe was not refused");
    axil.write(queue_reg(2, STAT_CLEAR), 32'h1, 4'h1, resp);
    check(resp == SLVERR, "clear with a partial strobe was not refused");
    check_all_stats("after refused writes");

    // a clear needs bit 0 and touches only its own queue
    queues[0].stat_write(1, 32'h1234_5678);
    queues[3].stat_write(4, 32'h8765_4321);
    axil.write_ok(queue_reg(2, STAT_CLEAR), 32'hFFFF_FFFE);
    check_all_stats("after a clear write with bit 0 low");
    queues[2].stat_clear();
    check_all_stats("after a clear of queue 2");
    expect_reg(queue_reg(2, STAT_CLEAR), 32'h0);

    // the counters keep counting after a clear
    plans = '{quick_plan(5), quick_plan(5)};
    queues[2].submit(plans);
    queues[2].drain();
    check_all_stats("after entries following a clear");
  endtask

  // TEST: WRITE OR CLEAR IN THE CYCLE OF AN UPDATE
  // The write is swept against the completion, so one step of each round meets it exactly.
  // Rounds 0 to 4 write one counter each, round 5 clears and round 6 writes a value that
  // the update saturates.
  localparam int unsigned COLLIDE_ROUNDS = NUM_STATS + 2;

  task automatic test_stats_collide();
    int unsigned hits[COLLIDE_ROUNDS];
    string names[COLLIDE_ROUNDS];

    foreach (names[round]) names[round] = $sformatf("write of counter %0d", round);
    names[NUM_STATS]   = "clear";
    names[NUM_STATS+1] = "saturating write";

    queues[0].configure(sq_region(0), cq_region(0), 4, 4);
    queues[0].enable();
    env.done_latency_min = 0;
    env.done_latency_max = 0;
    env.fetch_ready_percent = 100;
    env.req_ready_percent = 100;
    env.beat_ready_percent = 100;
    axil.delay_max = 0;
    axil.ready_percent = 100;
    for (int round = 0; round < COLLIDE_ROUNDS; round++) begin
      for (int delay = 0; delay < 32; delay++) begin
        plat_plan plans[$];
        longint unsigned increment[NUM_STATS];
        longint unsigned written_at;
        int unsigned index;
        logic [31:0] value;

        index = (round < NUM_STATS) ? round : NUM_STATS - 1;
        value = (round == NUM_STATS + 1) ? 32'hFFFF_FFC0 : rng.next();
        plans = '{quick_plan(10)};
        plans[0].fetch_latency = 0;
        plans[0].half_iters = 16'd100;
        queues[0].submit(plans);
        fork
          begin
            cycles(delay);
            if (round == NUM_STATS) axil.write_ok(queue_reg(0, STAT_CLEAR), 32'h1);
            else axil.write_ok(queues[0].stat_addr(index), value);

            // The edge monitor may run after this process at the response edge.
            #1;
            written_at = write_edge;
          end
          wait_written(plans);
        join
        queues[0].drain();

        // the model counted the entry on top of the old values; redo it from the order seen
        plat_queue::entry_increments(plans[0].expected(1'b0), increment);
        if (round == NUM_STATS) begin
          foreach (increment[s]) queues[0].stats[s] = (written_at > retire_edge) ? 0 : increment[s];
        end else begin
          queues[0].stats[index] = (written_at > retire_edge) ? value :
              plat_queue::saturate(longint'(value) + increment[index]);
        end
        if (written_at == retire_edge) hits[round]++;
        queues[0].check_stats($sformatf(
                              "after a %s %0d cycles from the update",
                              names[round],
                              int'(written_at) - int'(retire_edge)
                              ));
      end
    end
    foreach (hits[round]) begin
      check(hits[round] > 0, $sformatf("no %s met an update in one cycle", names[round]));
    end
    $display("steps that met an update in one cycle, by round: %p", hits);
  endtask

  // TEST: AN ENTRY THAT LEAVES THE CQ FULL
  task automatic wait_irq_rise(int unsigned limit = 20000);
    int unsigned waited;
    waited = 0;
    while (env.irq_rise_cycle == 0 && waited < limit) begin
      cycles(1);
      waited++;
    end
  endtask

  // An entry that sets CQ_DONE at once is seen on irq_o two steps after its response.
  task automatic expect_full_irq(int unsigned q, int unsigned entries, string when);
    logic [31:0] value;
    check(env.irq_rise_cycle != 0, $sformatf("no interrupt %s", when));
    check(env.cqe_count == entries, $sformatf(
          "%0d completion entries at the interrupt %s, expected %0d", env.cqe_count, when, entries
          ));
    if (env.irq_rise_cycle != 0) begin
      check(env.irq_rise_cycle == env.cqe_done_cycle_log[$] + 2, $sformatf(
            "interrupt %s at step %0d, filling entry at step %0d",
            when,
            env.irq_rise_cycle,
            env.cqe_done_cycle_log[$]
            ));
    end
    axil.read_value(REG_IRQ_STATUS, value);
    check(value == 32'(1 << q), $sformatf("IRQ_STATUS 0x%02h %s", value, when));
  endtask

  // Software consumes entries only on an interrupt, clearing the status before it reads.
  task automatic service_irq(int unsigned q, int unsigned expected_count);
    int unsigned count;
    axil.write_ok(REG_IRQ_STATUS, 32'(1 << q));
    queues[q].poll(count);
    check(count == expected_count, $sformatf(
          "queue %0d: %0d entries consumed at the interrupt, expected %0d", q, count, expected_count
          ));
  endtask

  task automatic test_cq_full_irq();
    plat_plan plans[$];
    plat_plan more[$];
    logic [31:0] value;
    int unsigned base;
    int unsigned coalesced;
    int unsigned early;
    int unsigned hits;

    axil.write_ok(REG_IRQ_ENABLE, 32'h0F);

    // CQ of four with COAL_COUNT 4 and the timer off: five jobs at once
    queues[2].configure(sq_region(2), cq_region(2), 4, 2);
    queues[2].coalesce(4, 0);
    queues[2].enable();
    env.irq_rise_cycle = 0;
    base = env.cqe_count;
    repeat (5) plans.push_back(quick_plan(3));
    queues[2].submit(plans);
    wait_irq_rise();
    expect_full_irq(2, base + 3, "with three entries in a CQ of four");
    check(!retire_timer_running, "coalescing timer running with COAL_TIMER 0");
    cycles(100);
    check(env.cqe_count == base + 3, "entry written to a full CQ");
    expect_reg(queue_reg(2, CQ_TAIL), 32'h3);

    // The full set cleared the count, so two more entries stay below it.
    env.irq_rise_cycle = 0;
    service_irq(2, 3);
    wait_written(plans);
    cycles(50);
    check(env.irq_rise_cycle == 0, "interrupt from two entries after a full CQ was serviced");
    expect_reg(REG_IRQ_STATUS, 32'h0);
    more = '{quick_plan(3)};
    queues[2].submit(more);
    wait_irq_rise();
    expect_full_irq(2, base + 6, "when the CQ fills a second time");
    service_irq(2, 3);
    check(queues[2].pending.size() == 0, "queue 2 still owes entries");

    // CQ of two with COAL_COUNT 2: every entry fills it.
    queues[1].configure(sq_region(1), cq_region(1), 4, 1);
    queues[1].coalesce(2, 0);
    queues[1].enable();
    plans = '{quick_plan(3), quick_plan(3), quick_plan(3)};
    base = env.cqe_count;
    env.irq_rise_cycle = 0;
    queues[1].submit(plans);
    for (int unsigned i = 1; i <= 3; i++) begin
      wait_irq_rise();
      expect_full_irq(1, base + i, $sformatf("for entry %0d in a CQ of two", i));
      env.irq_rise_cycle = 0;
      service_irq(1, 1);
    end
    cycles(50);
    check(env.irq_rise_cycle == 0, "interrupt with the CQ of two empty");

    // The full set stops a running timer.
    queues[3].configure(sq_region(3), cq_region(3), 4, 2);
    queues[3].coalesce(4, 2000);
    queues[3].enable();
    plans = '{quick_plan(3), quick_plan(3), quick_plan(3)};
    base = env.cqe_count;
    env.irq_rise_cycle = 0;
    queues[3].submit(plans);
    wait_irq_rise();
    expect_full_irq(3, base + 3, "with the timer running");
    check(retire_timer_running, "coalescing timer not running when the entry filled the CQ");
    check(!vif.timer_running, "coalescing timer still running after the CQ filled");
    env.irq_rise_cycle = 0;
    service_irq(3, 3);
    cycles(2500);
    check(env.irq_rise_cycle == 0, "stopped timer raised an interrupt");

    // CQ_HEAD write swept across the edge of the filling entry. Two entries wait in the CQ
    // of four and software has read them, so the write frees both. The full check uses the
    // head from before any write at the same edge.
    env.done_latency_min = 0;
    env.done_latency_max = 0;
    env.fetch_ready_percent = 100;
    env.req_ready_percent = 100;
    env.beat_ready_percent = 100;
    axil.delay_max = 0;
    axil.ready_percent = 100;
    queues[0].configure(sq_region(0), cq_region(0), 4, 2);
    queues[0].coalesce(255, 0);
    queues[0].enable();
    coalesced = 0;
    early = 0;
    hits = 0;
    for (int delay = 0; delay < 32; delay++) begin
      longint unsigned written_at;
      int unsigned count;
      bit expected;

      plans = '{quick_plan(3), quick_plan(3)};
      queues[0].submit(plans);
      wait_written(plans);
      queues[0].poll(count, 1'b0);
      check(count == 2, $sformatf("%0d entries read before the sweep step, expected 2", count));
      coalesced += 2;
      plans = '{quick_plan(10)};
      plans[0].fetch_latency = 0;
      queues[0].submit(plans);
      fork
        begin
          cycles(delay);
          axil.write_ok(queue_reg(0, CQ_HEAD), queues[0].cq_head);

          // The edge monitor may run after this process at the response edge.
          #1;
          written_at = write_edge;
        end
        wait_written(plans);
      join
      coalesced += 1;
      expected = written_at >= retire_edge || coalesced >= 255;
      if (written_at < retire_edge) early++;
      if (written_at == retire_edge) hits++;
      axil.read_value(REG_IRQ_STATUS, value);
      check(value[0] == expected, $sformatf(
            "CQ_DONE %0d for the filling entry with the CQ_HEAD write %0d edges from it",
            value[0],
            int'(written_at) - int'(retire_edge)
            ));
      if (value[0]) coalesced = 0;
      axil.write_ok(REG_IRQ_STATUS, 32'h1);
      queues[0].drain();
    end
    check(early > 0 && early + hits < 32, "the sweep did not reach both sides of the entry");
    check(hits > 0, "no CQ_HEAD write met the filling entry at one edge");
    $display("CQ_HEAD writes before, at and after the filling entry's edge: %0d, %0d, %0d", early,
             hits, 32 - early - hits);
  endtask

  // TEST: REGISTER-BANK CLOCK GATE
  task automatic write_at_release(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data);
    vif.rst_ni <= 1'b0;
    axil.idle();
    @(posedge clk);
    axil.lock.get(1);
    vif.awvalid <= 1'b1;
    vif.awaddr  <= addr;
    vif.wvalid  <= 1'b1;
    vif.wdata   <= data;
    vif.wstrb   <= 4'hF;
    vif.bready  <= 1'b1;
    cycles(3);
    vif.rst_ni <= 1'b1;
    fork
      begin
        do @(posedge clk); while (!vif.awready);
        vif.awvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!vif.wready);
        vif.wvalid <= 1'b0;
      end
    join
    do @(posedge clk); while (!vif.bvalid);
    check(vif.bresp == OKAY, $sformatf("write to 0x%03h at the reset release refused", addr));
    vif.bready <= 1'b0;
    axil.lock.put(1);
    new_queues();
  endtask

  task automatic test_bank_gate();
    logic [31:0] expected[logic [AXIL_ADDR_W-1:0]];
    logic [AXIL_ADDR_W-1:0] addr;
    logic [1:0] resp;
    int unsigned bank_before;
    int unsigned sched_before;
    int unsigned stats_before;
    int unsigned writes;
    int unsigned gap;

    // a write presented in the first cycle after reset, to the bank and to a counter
    write_at_release(queue_reg(2, SQ_BASE_LO), 32'hABCD_E5C0);
    expect_reg(queue_reg(2, SQ_BASE_LO), 32'hABCD_E5C0);
    write_at_release(queue_reg(1, STAT_CBS), 32'h0BAD_F00D);
    expect_reg(queue_reg(1, STAT_CBS), 32'h0BAD_F00D);
    expect_reg(queue_reg(2, SQ_BASE_LO), 32'h0);

    for (int round = 0; round < 6; round++) begin
      bit enabled;

      // every bank register, back to back
      bank_before = bank_edges;
      writes = 0;
      expected[REG_IRQ_ENABLE] = rng.next() & 32'hFF;
      axil.write_ok(REG_IRQ_ENABLE, expected[REG_IRQ_ENABLE]);
      writes++;
      foreach (queues[q]) begin
        int unsigned sq_log2;
        int unsigned cq_log2;
        logic [31:0] value;
        if (round > 0) begin
          queues[q].stop();
          queues[q].wait_state(STATE_IDLE);
        end
        value = rng.next();
        expected[queue_reg(q, SQ_BASE_LO)] = value & 32'hFFFF_FFC0;
        axil.write_ok(queue_reg(q, SQ_BASE_LO), value);
        expected[queue_reg(q, SQ_BASE_HI)] = rng.next();
        axil.write_ok(queue_reg(q, SQ_BASE_HI), expected[queue_reg(q, SQ_BASE_HI)]);
        value = rng.next();
        expected[queue_reg(q, CQ_BASE_LO)] = value & 32'hFFFF_FFF0;
        axil.write_ok(queue_reg(q, CQ_BASE_LO), value);
        expected[queue_reg(q, CQ_BASE_HI)] = rng.next();
        axil.write_ok(queue_reg(q, CQ_BASE_HI), expected[queue_reg(q, CQ_BASE_HI)]);
        sq_log2 = rng.range(1, 8);
        cq_log2 = rng.range(1, 8);
        expected[queue_reg(q, RING_SIZE)] = (cq_log2 << 8) | sq_log2;
        axil.write_ok(queue_reg(q, RING_SIZE), expected[queue_reg(q, RING_SIZE)]);
        value = rng.next();
        expected[queue_reg(q, COAL_COUNT)] = value & 32'hFF;
        axil.write_ok(queue_reg(q, COAL_COUNT), value);
        value = rng.next();
        expected[queue_reg(q, COAL_TIMER)] = value & 32'hFF_FFFF;
        axil.write_ok(queue_reg(q, COAL_TIMER), value);
        writes += 7;
      end
      check(bank_edges - bank_before == writes, $sformatf(
            "%0d bank clock edges for %0d bank writes", bank_edges - bank_before, writes));

      // refused writes, doorbells, counters and reads leave the bank clock off
      bank_before  = bank_edges;
      stats_before = stats_edges;
      axil.write(queue_reg(1, COAL_TIMER), 32'h0, 4'h3, resp);
      check(resp == SLVERR, "bank write with a partial strobe was not refused");
      axil.write_expect(queue_reg(1, RING_SIZE), 32'h0000_0009, SLVERR);
      axil.write_ok(queue_reg(0, STAT_JOBS), round);
      axil.write_ok(queue_reg(3, CQ_HEAD), 32'h0);
      foreach (expected[a]) expect_reg(a, expected[a]);
      check(bank_edges == bank_before, $sformatf(
            "%0d bank clock edges without a bank write", bank_edges - bank_before));
      check(stats_edges - stats_before == 1, $sformatf(
            "%0d statistics clock edges for one counter write", stats_edges - stats_before));

      // an idle gap, with some queues enabled but empty
      enabled = round[0];
      if (enabled) foreach (queues[q]) queues[q].enable();
      cycles(4);
      bank_before = bank_edges;
      sched_before = sched_edges;
      stats_before = stats_edges;
      gap = rng.range(50, 600);
      cycles(gap);
      check(bank_edges == bank_before && sched_edges == sched_before && stats_edges == stats_before,
            $sformatf(
            "clock edges in an idle gap of %0d cycles: bank %0d, queues %0d, statistics %0d",
            gap,
            bank_edges - bank_before,
            sched_edges - sched_before,
            stats_edges - stats_before
            ));
      foreach (expected[a]) expect_reg(a, expected[a]);
      expect_reg(queue_reg(0, STAT_JOBS), round);
      expect_reg(queue_reg(1, STAT_CBS), round == 0 ? 32'h0BAD_F00D : 32'h0);
      if (round == 0) axil.write_ok(queue_reg(1, STAT_CBS), 32'h0);
    end

    // a job still runs through the queues after the gaps
    queues[0].stop();
    queues[0].wait_state(STATE_IDLE);
    queues[0].configure(sq_region(0), cq_region(0), 3, 3);
    queues[0].enable();
    sched_before = sched_edges;
    run_jobs(0, 3);
    check(sched_edges > sched_before, "queue clock did not run for a job");
  endtask

  // RUN
  initial begin
    int unsigned watchdog;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random_traffic";
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 400000;
    rng  = new(seed);
    env  = new(vif, rng);
    axil = new(vif, rng);
    new_queues();

    // A definite falling edge resets every flop before the first clock edge, whatever the
    // random initial state.
    vif.rst_ni = 1'b1;
    #1;
    vif.rst_ni = 1'b0;
    vif.port_close = 1'b0;
    axil.idle();
    fork
      env.run();
    join_none
    apply_reset();

    fork
      begin
        case (test_name)
          "reset_values": test_reset_values();
          "access_rules": test_access_rules();
          "first_cycle": test_first_cycle();
          "ring_rewrite": test_ring_rewrite();
          "priority": test_priority();
          "cq_credit": test_cq_credit();
          "ring_wrap": test_ring_wrap();
          "in_order": test_in_order();
          "fetch_error": test_fetch_error();
          "data_error": test_data_error();
          "cqe_error": test_cqe_error();
          "abort": test_abort();
          "abort_issued": test_abort_issued();
          "abort_race": test_abort_race();
          "coalesce_count": test_coalesce_count();
          "coalesce_timer": test_coalesce_timer();
          "error_irq": test_error_irq();
          "cq_full_irq": test_cq_full_irq();
          "w1c_race": test_w1c_race();
          "port_close": test_port_close();
          "reset_traffic": test_reset_traffic();
          "random_traffic": test_random_traffic();
          "stats_status": test_stats_status();
          "stats_saturate": test_stats_saturate();
          "stats_collide": test_stats_collide();
          "bank_gate": test_bank_gate();
          default: check(0, {"unknown test ", test_name});
        endcase
      end
      begin
        cycles(watchdog);
        foreach (queues[q]) begin
          $display("queue %0d: state %0d, sq %0d/%0d/%0d, cq %0d/%0d, in flight %0d, owed %0d", q,
                   sched_csr_state[q], sched_csr_sq_head[q], u_queue_sched.sq_next_q[q],
                   sched_csr_sq_tail[q], sched_csr_cq_head[q], sched_csr_cq_tail[q],
                   sched_csr_in_flight[q], queues[q].pending.size());
        end
        $display("tags used %b, head %0d, writer %0d, fetch %0d, jobs %0d, dispatches %0d",
                 u_queue_sched.tag_used_q, u_queue_sched.head_tag_q, u_queue_sched.writer_state_q,
                 env.fetch_active, env.jobs.size(), env.dispatch_queue_log.size());
        check(0, $sformatf("watchdog after %0d cycles", watchdog));
      end
    join_any
    disable fork;

    errors += env.errors + axil.errors;
    foreach (queues[q]) errors += queues[q].errors;
    if (errors == 0) begin
      $display("TEST PASSED: %s, seed %0d, %0d completions", test_name, seed, env.cqe_count);
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %s, seed %0d, %0d errors", test_name, seed, errors);
    end
  end

endmodule
