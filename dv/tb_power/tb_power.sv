`timescale 1ns / 100ps

module tb_power;

  localparam int unsigned NUM_UNITS = 3;
  localparam int unsigned BOUND = 8;  // answer bound of the interface specification, in cycles
  localparam int unsigned NUM_FLAGS = 5 + NUM_UNITS;

  logic clk = 1'b0;
  logic rst_ni;
  logic qreqn;
  logic qacceptn;
  logic qdeny;
  logic qactive;
  logic access_pending;
  logic port_idle;
  logic port_close;
  logic [NUM_FLAGS-1:0] flags;  // in flight, pending, timer, read, write, units

  always #5ns clk = ~clk;

  kfec_power_ctrl #(
      .NUM_UNITS(NUM_UNITS)
  ) dut (
      .clk_i                 (clk),
      .rst_ni                (rst_ni),
      .qreqn_i               (qreqn),
      .qacceptn_o            (qacceptn),
      .qdeny_o               (qdeny),
      .qactive_o             (qactive),
      .csr_access_pending_i  (access_pending),
      .csr_port_idle_i       (port_idle),
      .power_port_close_o    (port_close),
      .sched_jobs_in_flight_i(flags[0]),
      .sched_work_pending_i  (flags[1]),
      .irq_timer_running_i   (flags[2]),
      .dma_rd_busy_i         (flags[3]),
      .dma_wr_busy_i         (flags[4]),
      .unit_busy_i           (flags[NUM_FLAGS-1:5])
  );

  // LOG
  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("[%0t] ERROR %s", $time, what);
    end
  endfunction

  // STIMULUS
  // Inputs change at the falling edge, the outputs are sampled just before the rising edge.
  task automatic cycles(int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  task automatic do_reset();
    rst_ni = 1'b0;
    qreqn = 1'b1;
    access_pending = 1'b0;
    port_idle = 1'b1;
    flags = '0;
    cycles(3);
    rst_ni = 1'b1;
    cycles(3);
    check(qacceptn && !qdeny, "QACCEPTn high and QDENY low after reset");
    check(!port_close, "register port open after reset");
  endtask

  // Lowers the request and counts the rising edges until an answer, which is returned.
  task automatic request(output int unsigned edges, output bit accepted);
    qreqn = 1'b0;
    edges = 0;
    while (qacceptn && !qdeny && edges < 100) begin
      @(posedge clk);
      #1ns;
      edges++;
    end
    accepted = !qacceptn;
    @(negedge clk);
  endtask

  // Raises the request and checks the exit of STOPPED or DENIED.
  task automatic withdraw(bit accepted);
    int unsigned edges = 0;
    qreqn = 1'b1;
    while ((accepted ? !qacceptn : qdeny) && edges < 10) begin
      @(posedge clk);
      #1ns;
      edges++;
      if (accepted) begin
        check(qacceptn == !port_close, "port opens in the cycle QACCEPTn rises");
      end
    end
    // two synchronizer edges, then one edge to answer
    check(edges == 3, $sformatf("exit took %0d edges, expected 3", edges));
    check(qacceptn && !qdeny && !port_close, "RUN after exit");
    @(negedge clk);
  endtask

  // TESTS
  task automatic test_accept();
    int unsigned edges;
    bit accepted;
    request(edges, accepted);
    check(accepted, "idle block accepts");
    check(edges <= BOUND, $sformatf("accept after %0d edges", edges));
    $display("idle accept after %0d edges", edges);
    repeat (20) begin
      check(!qacceptn && !qdeny && port_close, "STOPPED holds with the port closed");
      cycles(1);
    end
    withdraw(1'b1);
  endtask

  task automatic test_deny_flags();
    int unsigned edges;
    bit accepted;
    for (int unsigned f = 0; f < NUM_FLAGS; f++) begin
      flags = '0;
      flags[f] = 1'b1;
      request(edges, accepted);
      check(!accepted && qdeny, $sformatf("work flag %0d denies", f));
      check(edges <= BOUND, $sformatf("deny after %0d edges", edges));
      check(!port_close, "port open while denied");
      flags = '0;
      repeat (10) begin
        check(qdeny && qacceptn, "DENIED holds while the request stays low");
        cycles(1);
      end
      withdraw(1'b0);
    end
  endtask

  // The port holds a transfer from the cycle after the request until busy edges after it
  // closed.
  task automatic test_drain();
    for (int unsigned busy = 1; busy < 12; busy++) begin
      int unsigned edges = 0;
      int unsigned close_edge = 0;
      int unsigned idle_edge = 0;
      qreqn = 1'b0;
      cycles(1);
      port_idle = 1'b0;
      while (qacceptn && !qdeny && edges < 100) begin
        @(posedge clk);
        #1ns;
        edges++;
        if (qacceptn && !qdeny) begin
          if (port_close && close_edge == 0) close_edge = edges;
          if (close_edge != 0 && edges == close_edge + busy) begin
            @(negedge clk);
            port_idle = 1'b1;
            idle_edge = edges;
          end
        end
      end
      check(!qacceptn, "drained idle block accepts");
      check(idle_edge != 0 && edges - idle_edge <= 2,
            $sformatf("answer %0d edges after the port drained", edges - idle_edge));
      @(negedge clk);
      withdraw(1'b1);
    end
  endtask

  // The port takes a doorbell at the last edge it is open, returns the response in the next
  // two cycles, and the scheduler shows the descriptor one cycle after the write takes effect.
  task automatic test_doorbell();
    int unsigned edges = 0;
    int unsigned close_edge = 0;
    qreqn = 1'b0;
    while (qacceptn && !qdeny && edges < 100) begin
      @(posedge clk);
      #1ns;
      edges++;
      if (port_close && close_edge == 0) begin
        close_edge = edges;
        port_idle  = 1'b0;  // write registered at the closing edge
      end
      if (close_edge != 0 && edges == close_edge + 1) flags[1] = 1'b1;  // descriptor pending
      if (close_edge != 0 && edges == close_edge + 2) port_idle = 1'b1;  // response taken
    end
    check(qdeny, "doorbell in the request cycle is denied");
    check(edges <= BOUND, $sformatf("deny after %0d edges", edges));
    $display("doorbell deny after %0d edges", edges);
    flags = '0;
    @(negedge clk);
    withdraw(1'b0);
  endtask

  task automatic test_qactive();
    int unsigned edges;
    bit accepted;
    access_pending = 1'b1;
    #1ns;
    check(qactive, "QACTIVE follows a port valid at once");
    access_pending = 1'b0;
    #1ns;
    check(!qactive, "QACTIVE low with nothing pending");
    request(edges, accepted);
    check(accepted, "idle block accepts");
    // no clock while stopped
    force clk = 1'b0;
    #20ns;
    access_pending = 1'b1;
    #1ns;
    check(qactive, "QACTIVE rises with the clock stopped");
    release clk;
    @(negedge clk);
    check(port_close, "port stays closed while stopped");
    access_pending = 1'b0;
    withdraw(1'b1);
    for (int unsigned f = 0; f < NUM_FLAGS; f++) begin
      flags = '0;
      cycles(2);
      flags[f] = 1'b1;
      #1ns;
      check(!qactive, "busy flags reach QACTIVE through a flop");
      cycles(1);
      check(qactive, $sformatf("QACTIVE from busy flag %0d", f));
    end
    flags = '0;
    cycles(2);
    check(!qactive, "QACTIVE falls with the busy flags");
  endtask

  // Random work flags, port drain times and request timing. The controller counts work seen
  // in the cycle it decides and in the cycle before, so the answer at edge t is checked
  // against the flags sampled at edges t and t - 1.
  task automatic test_random(int unsigned rounds);
    int unsigned accepts = 0;
    int unsigned denies = 0;
    for (int unsigned r = 0; r < rounds; r++) begin
      int unsigned drain = $urandom_range(0, 6);
      int unsigned edges = 0;
      bit work_now = 1'b0;
      bit work_before = 1'b0;
      flags = ($urandom_range(0, 2) == 0) ? NUM_FLAGS'($urandom) : '0;
      qreqn = 1'b0;
      cycles(1);
      port_idle = (drain == 0);
      while (edges < 100) begin
        @(posedge clk);
        work_before = work_now;
        work_now = |flags;
        #1ns;
        edges++;
        if (!qacceptn || qdeny) break;
        @(negedge clk);
        if (edges == drain) port_idle = 1'b1;
        // work may end or start while the request is open
        if ($urandom_range(0, 3) == 0) flags = '0;
        else if ($urandom_range(0, 15) == 0) flags[$urandom_range(0, NUM_FLAGS - 1)] = 1'b1;
      end
      check(edges <= BOUND + drain, $sformatf("answer after %0d edges", edges));
      if (!qacceptn) begin
        accepts++;
        check(!work_now && !work_before, "accepted with work in the decision window");
      end else begin
        denies++;
        check(work_now || work_before, "denied with no work in the decision window");
      end
      flags = '0;
      @(negedge clk);
      withdraw(!qacceptn);
      cycles($urandom_range(0, 3));
    end
    $display("random: %0d accepts, %0d denies", accepts, denies);
    check(accepts > rounds / 4 && denies > rounds / 8, "both answers seen");
  endtask

  // MAIN
  initial begin
    string test;
    int unsigned seed;
    int unsigned rounds;
    if (!$value$plusargs("test=%s", test)) test = "accept";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 100;
    void'($urandom(seed));
    $display("tb_power: test %s seed %0d", test, seed);
    do_reset();
    case (test)
      "accept": test_accept();
      "deny_flags": test_deny_flags();
      "drain": test_drain();
      "doorbell": test_doorbell();
      "qactive": test_qactive();
      "random": test_random(rounds);
      default: check(1'b0, {"unknown test ", test});
    endcase
    cycles(5);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #10ms;
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
