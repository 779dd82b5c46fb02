// Q-CHANNEL TESTS
class kfec_tb_power_tests extends kfec_tb_figures;
  localparam int unsigned ANSWER_BOUND = 8;  // edges from QREQn falling to QACCEPTn or QDENY
  localparam int unsigned RELEASE_MIN = 2;  // edges from QREQn rising to the exit or continue
  localparam int unsigned RELEASE_MAX = 3;
  localparam int unsigned EDGE_LIMIT = 64;

  // Kinds of register access that meet a request
  localparam int unsigned MEET_NONE = 0;
  localparam int unsigned MEET_READ = 1;
  localparam int unsigned MEET_WRITE = 2;
  localparam int unsigned MEET_DOORBELL = 3;

  int unsigned answer_edges[$];  // every answer measured
  int unsigned run_latency;  // edges from presenting an access to its handshake, in RUN

  // Result of the last request and of the access that met it
  bit last_accepted;
  int unsigned last_edges;
  longint unsigned last_answer_cycle;
  longint unsigned last_release_cycle;
  bit access_done;
  longint unsigned access_cycle;
  longint unsigned access_response_cycle;
  bit [1:0] access_resp;
  bit [31:0] access_data;

  function new(kfec_tb_env env, longint unsigned seed);
    super.new(env, seed);
  endfunction

  // CLOCK
  task automatic negedge_wait(int unsigned count = 1);
    repeat (count) @(negedge env.vsys.clk_i);
  endtask

  // Stops the clock low, just after a falling edge.
  task automatic stop_clock();
    @(negedge env.vsys.clk_i);
    env.vsys.clk_stop = 1'b1;
    #(env.period * 2);
    kfec_tb_log::check(env.vsys.clk_i == 1'b0, "clock not held low by the stop hook");
  endtask

  task automatic start_clock();
    env.vsys.clk_stop = 1'b0;
  endtask

  // RAW REGISTER ACCESS
  // Drives the port at once, from a falling edge or with the clock stopped, and takes the
  // response in the cycle it is offered. Cycles are the numbers of the rising edges.
  task automatic raw_write(bit [11:0] addr, bit [31:0] data);
    bit aw_done = 0;
    bit w_done = 0;
    int unsigned edges = 0;
    env.regs.write_lock.get(1);
    access_done = 0;
    access_resp = AXI_RESP_DECERR;
    env.vaxil.awvalid = 1'b1;
    env.vaxil.awaddr = addr;
    env.vaxil.awprot = 3'b000;
    env.vaxil.wvalid = 1'b1;
    env.vaxil.wdata = data;
    env.vaxil.wstrb = 4'hf;
    env.vaxil.bready = 1'b1;
    forever begin
      @(posedge env.vsys.clk_i);
      if (!env.vsys.rst_ni) break;
      if (!aw_done && env.vaxil.awvalid && env.vaxil.awready) begin
        aw_done = 1;
        access_cycle = env.vsys.cycle;
      end
      if (!w_done && env.vaxil.wvalid && env.vaxil.wready) begin
        w_done = 1;
        access_cycle = env.vsys.cycle;
      end
      if (env.vaxil.bvalid && env.vaxil.bready) begin
        access_resp = env.vaxil.bresp;
        access_response_cycle = env.vsys.cycle;
        break;
      end
      if (++edges > 100_000) begin
        kfec_tb_log::error($sformatf("register write %03h not answered", addr));
        break;
      end
      @(negedge env.vsys.clk_i);
      if (aw_done) env.vaxil.awvalid = 1'b0;
      if (w_done) env.vaxil.wvalid = 1'b0;
    end
    @(negedge env.vsys.clk_i);
    env.vaxil.awvalid = 1'b0;
    env.vaxil.wvalid = 1'b0;
    env.vaxil.bready = 1'b0;
    access_done = 1;
    env.regs.write_lock.put(1);
  endtask

  task automatic raw_read(bit [11:0] addr);
    bit ar_done = 0;
    int unsigned edges = 0;
    env.regs.read_lock.get(1);
    access_done = 0;
    access_resp = AXI_RESP_DECERR;
    access_data = '0;
    env.vaxil.arvalid = 1'b1;
    env.vaxil.araddr = addr;
    env.vaxil.arprot = 3'b000;
    env.vaxil.rready = 1'b1;
    forever begin
      @(posedge env.vsys.clk_i);
      if (!env.vsys.rst_ni) break;
      if (!ar_done && env.vaxil.arvalid && env.vaxil.arready) begin
        ar_done = 1;
        access_cycle = env.vsys.cycle;
      end
      if (env.vaxil.rvalid && env.vaxil.rready) begin
        access_resp = env.vaxil.rresp;
        access_data = env.vaxil.rdata;
        access_response_cycle = env.vsys.cycle;
        break;
      end
      if (++edges > 100_000) begin
        kfec_tb_log::error($sformatf("register read %03h not answered", addr));
        break;
      end
      @(negedge env.vsys.clk_i);
      if (ar_done) env.vaxil.arvalid = 1'b0;
    end
    @(negedge env.vsys.clk_i);
    env.vaxil.arvalid = 1'b0;
    env.vaxil.rready = 1'b0;
    access_done = 1;
    env.regs.read_lock.put(1);
  endtask

  // Edges from presenting a register write in RUN to its handshake, once the port has
  // settled after reset.
  task automatic measure_run_latency();
    string text = "";
    repeat (4) begin
      longint unsigned presented;
      negedge_wait(4);
      presented = env.vsys.cycle;
      raw_write(queue_reg(3, Q_COAL_TIMER), 0);
      run_latency = int'(access_cycle - presented);
      kfec_tb_log::check(access_resp == AXI_RESP_OKAY, "register write in RUN refused");
      text = {text, $sformatf(" %0d", run_latency)};
    end
    kfec_tb_log::info({"register handshake edges after the access is presented in RUN:", text});
  endtask

  // REQUEST AND RELEASE
  // Drops QREQn after delay falling edges, at that edge or 1 ns after the next rising edge,
  // and waits for the answer, which must come within the bound unless check_bound is clear.
  task automatic q_drop(int unsigned delay = 0, bit late_phase = 0, bit check_bound = 1);
    negedge_wait(delay);
    if (late_phase) begin
      @(posedge env.vsys.clk_i);
      #(1ns);
    end
    kfec_tb_log::check(env.vsys.qacceptn && !env.vsys.qdeny,
                       $sformatf("request started outside RUN: qacceptn_o %0d, qdeny_o %0d",
                                 env.vsys.qacceptn, env.vsys.qdeny));
    env.vsys.qreqn = 1'b0;
    last_edges = 0;
    last_accepted = 0;
    forever begin
      @(posedge env.vsys.clk_i);
      last_edges++;
      last_answer_cycle = env.vsys.cycle;
      @(negedge env.vsys.clk_i);
      if (!env.vsys.qacceptn) begin
        last_accepted = 1;
        break;
      end
      if (env.vsys.qdeny) break;
      if (last_edges >= EDGE_LIMIT) begin
        kfec_tb_log::error($sformatf("no Q-channel answer %0d edges after QREQn fell", last_edges));
        break;
      end
    end
    answer_edges.push_back(last_edges);
    if (check_bound)
      kfec_tb_log::check(last_edges <= ANSWER_BOUND,
                         $sformatf("Q-channel %s %0d edges after QREQn fell, bound %0d",
                                   answer_name(), last_edges, ANSWER_BOUND));
  endtask

  // Literals of unequal length in a ?: are padded, so text is chosen here.
  function string pick(bit condition, string yes, string no);
    if (condition) return yes;
    return no;
  endfunction

  function string answer_name();
    if (last_accepted) return "accepted";
    return "denied";
  endfunction

  function string state_name(int unsigned state);
    string names[6] = '{"RUN", "REQUEST", "STOPPED", "EXIT", "DENIED", "CONTINUE"};
    return names[state];
  endfunction

  // Holds the answer for a while and checks that it stays.
  task automatic q_hold(int unsigned count);
    repeat (count) begin
      negedge_wait();
      if (last_accepted ? (env.vsys.qacceptn || env.vsys.qdeny)
                        : (!env.vsys.qacceptn || !env.vsys.qdeny)) begin
        kfec_tb_log::error($sformatf("Q-channel left %s: qacceptn_o %0d, qdeny_o %0d",
                                     state_name(last_accepted ? 2 : 4), env.vsys.qacceptn,
                                     env.vsys.qdeny));
        break;
      end
    end
  endtask

  // Raises QREQn at a falling edge and returns at the falling edge after the exit or the
  // continue, which is the first cycle of RUN.
  task automatic q_raise();
    int unsigned edges = 0;
    negedge_wait();
    env.vsys.qreqn = 1'b1;
    forever begin
      @(posedge env.vsys.clk_i);
      edges++;
      last_release_cycle = env.vsys.cycle;
      @(negedge env.vsys.clk_i);
      if (last_accepted ? env.vsys.qacceptn : !env.vsys.qdeny) break;
      if (edges >= EDGE_LIMIT) begin
        kfec_tb_log::error($sformatf("Q-channel still %s %0d edges after QREQn rose",
                                     state_name(last_accepted ? 2 : 4), edges));
        break;
      end
    end
    kfec_tb_log::check(edges >= RELEASE_MIN && edges <= RELEASE_MAX,
                       $sformatf("%s %0d edges after QREQn rose, expected %0d to %0d",
                                 pick(last_accepted, "qacceptn_o rose", "qdeny_o fell"), edges,
                                 RELEASE_MIN, RELEASE_MAX));
  endtask

  // A whole request that must get the given answer.
  task automatic q_cycle(bit expect_accept, int unsigned hold, string what);
    q_drop(1, rng.chance(50));
    kfec_tb_log::check(last_accepted == expect_accept,
                       $sformatf("%s: request %s after %0d edges, expected %s", what,
                                 answer_name(), last_edges,
                                 pick(expect_accept, "an accept", "a deny")));
    kfec_tb_log::info($sformatf("%s: %s after %0d edges", what,
                                answer_name(), last_edges));
    q_hold(hold);
    q_raise();
  endtask

  // A register access in the first cycle after an exit is taken as in RUN, and works.
  task automatic first_access_after_exit();
    longint unsigned presented = env.vsys.cycle;
    bit [31:0] value = 32'(rng.range(1, 32'hff_ffff));
    if (rng.chance(50)) begin
      raw_write(queue_reg(3, Q_COAL_TIMER), value);
      kfec_tb_log::check(access_resp == AXI_RESP_OKAY,
                         $sformatf("write in the first cycle after the exit: response %0d", access_resp));
      env.reg_expect(queue_reg(3, Q_COAL_TIMER), value, '1, "COAL_TIMER written just after the exit");
      env.reg_write(queue_reg(3, Q_COAL_TIMER), 0);
    end else begin
      raw_read(REG_ID);
      kfec_tb_log::check(access_resp == AXI_RESP_OKAY && access_data == ID_VALUE,
                         $sformatf("ID read in the first cycle after the exit: %08h, response %0d",
                                   access_data, access_resp));
    end
    kfec_tb_log::check(access_cycle - presented == run_latency,
                       $sformatf("access in the first cycle after the exit taken after %0d edges, %0d in RUN",
                                 access_cycle - presented, run_latency));
  endtask

  // Waits until every job is done and the manager port is quiet.
  task automatic settle();
    env.wait_done();
    for (int unsigned waited = 0; waited < 10_000 && !env.axi.idle(); waited++) env.cycles(1);
    env.cycles(20);
    kfec_tb_log::check(env.axi.idle(), "AXI transactions outstanding with every job done");
  endtask

  function void report_answers(string what);
    int unsigned worst = 0;
    string text = "";
    foreach (answer_edges[i]) begin
      if (answer_edges[i] > worst) worst = answer_edges[i];
      text = {text, $sformatf(" %0d", answer_edges[i])};
    end
    kfec_tb_log::info($sformatf("%s: %0d answers, worst %0d edges (bound %0d), edges:%s", what,
                                answer_edges.size(), worst, ANSWER_BOUND, text));
  endfunction

  // ACCEPT WHEN IDLE
  task automatic test_q_accept_idle();
    measure_run_latency();

    // NO QUEUE ENABLED
    for (int unsigned round = 0; round < 4; round++) begin
      q_drop(rng.range(1, 4), round % 2);
      kfec_tb_log::check(last_accepted, $sformatf("idle block with no queue enabled denied (round %0d)",
                                                  round));
      q_hold(rng.range(1, 200));
      q_raise();
      first_access_after_exit();
    end

    // QUEUES ENABLED BUT EMPTY
    // Queue 2 keeps one completion counted towards a COAL_COUNT it never reaches, with the
    // timer off, which holds no work.
    env.setup(4, 3, 3);
    env.reg_write(queue_reg(2, Q_COAL_COUNT), 8);
    repeat (4) env.submit(rng.range(0, 3), cc_block(rng.range(16, 200)));
    env.submit(2, cc_block(rng.range(16, 64), rng.range(8, 100)));
    env.submit(0, turbo_block(rng.range(0, 40), rng.range(40, 400)));
    settle();
    for (int unsigned round = 0; round < 4; round++) begin
      q_drop(rng.range(1, 4), round % 2);
      kfec_tb_log::check(last_accepted,
                         $sformatf("idle block with four empty enabled queues denied (round %0d)", round));
      q_hold(rng.range(1, 200));
      q_raise();
      first_access_after_exit();
    end

    // The block still works.
    repeat (3) env.submit(rng.range(0, 3), cc_block(rng.range(16, 512)));
    env.submit(1, turbo_block(rng.range(0, 60)));
    settle();
    env.check_quiet();
    report_answers("accept when idle");
  endtask

  // DENY
  task automatic test_q_deny();
    kfec_tb_queue sq;
    bit [31:0] value;
    measure_run_latency();

    // A JOB IN FLIGHT
    env.setup(2, 4, 4);
    for (int unsigned round = 0; round < 6; round++) begin
      // Each job runs for well over the 150 cycles before the request.
      kfec_tb_job job;
      case (round % 3)
        0: job = turbo_block(rng.range(60, 120), rng.range(2000, 4000));
        1: job = env.make_decode(1, 1000 - 24, 24, KFEC_REF_CRC24A, 0, rng.range(1100, 3000), 0, 0,
                                 rng.range(1, 32), et_flags(ET_CRC), rng.range(1, 3), 31, 1.5);
        default: begin
          int unsigned k = rng.range(256, 512);
          job = env.decode_job(cc_desc(k, 16, KFEC_REF_CRC16, rng.range(k, 3 * k), rng.range(1, 32)),
                               LLR_CHANNEL, 31, 3.0);
        end
      endcase
      env.submit(round % 2, job);
      env.cycles(rng.range(0, 150));
      q_cycle(0, rng.range(1, 300), $sformatf("job in flight, round %0d", round));
      settle();
    end

    // A DESCRIPTOR WAITING FOR A CQ SLOT
    env.configure_queue(2, 4, 2);
    env.enable_queue(2);
    sq = env.queues[2];
    sq.consume = 0;
    repeat (3) env.submit(2, cc_block(rng.range(16, 64), rng.range(8, 200)));
    settle();
    kfec_tb_log::check(sq.completions == 3, $sformatf("%0d completions in a CQ of 4", sq.completions));
    env.submit(2, cc_block(rng.range(16, 64), rng.range(8, 200)));
    env.cycles(500);
    env.reg_expect(queue_reg(2, Q_SQ_HEAD), 3, 32'hff, "SQ_HEAD with the CQ full");
    kfec_tb_log::check(env.axi.idle(), "AXI busy with the only descriptor waiting for a CQ slot");
    q_cycle(0, rng.range(1, 300), "descriptor waiting for a CQ slot");
    sq.consume = 1;
    env.release_cq(2);
    settle();

    // A COALESCING TIMER RUNNING
    env.configure_queue(3, 3, 3, 200, 6000);
    env.enable_queue(3);
    env.reg_write(REG_IRQ_STATUS, 32'hff);
    env.reg_write(REG_IRQ_ENABLE, 32'h08);
    env.irq_rise_cycles.delete();
    env.axi.cqe_response_cycles.delete();
    env.submit(3, cc_block(rng.range(16, 64), rng.range(8, 100)));
    settle();
    kfec_tb_log::check(env.now() < env.axi.cqe_response_cycles[0] + 5000,
                       "coalescing timer too close to expiry for the request");
    q_cycle(0, rng.range(1, 300), "coalescing timer running");
    while (!env.vsys.irq && env.now() < env.axi.cqe_response_cycles[0] + 6200) env.cycles(1);
    kfec_tb_log::check(env.vsys.irq, "coalescing timer did not signal");
    env.reg_read(REG_IRQ_STATUS, value);
    kfec_tb_log::check(value[3], $sformatf("IRQ_STATUS %08h after the timer of queue 3", value));
    env.reg_write(REG_IRQ_STATUS, value);
    q_cycle(1, rng.range(1, 100), "coalescing timer expired");
    first_access_after_exit();
    env.reg_write(REG_IRQ_ENABLE, 0);

    // Traffic after all the requests is still exact.
    repeat (6) env.submit(rng.range(0, 3), rng.chance(50) ? cc_block(rng.range(16, 512))
                                                          : turbo_block(rng.range(0, 100)));
    settle();
    env.release_cq(3);
    env.check_quiet();
    report_answers("deny");
  endtask

  // A HARQ WRITE-BACK BURST OUTSTANDING
  // Write responses come 300 to 700 cycles late, so the burst is still open at the answer.
  task automatic test_q_harq_burst();
    int unsigned requests = 0;
    measure_run_latency();
    env.setup(2, 4, 4);
    env.axi.cfg.write_response_delay = 1;
    env.axi.cfg.write_response_delay_min = 300;
    env.axi.cfg.write_response_delay_max = 700;
    for (int unsigned round = 0; round < 4; round++) begin
      kfec_tb_job jobs[$];
      bit landed = 0;
      int unsigned k = k_at(rng.range(30, 110));
      if (round == 3) begin
        // New data then combine on one HARQ buffer; the request lands on the first write-back.
        kfec_ref_desc descs[$];
        kfec_ref_desc d = turbo_desc(k - 24, 24, KFEC_REF_CRC24A, 0, rng.range(k, 2 * k), 0, 0,
                                     rng.range(1, 32), et_flags(ET_CRC), 2);
        descs = '{d, d.copy()};
        harq_chain_jobs(descs, LLR_CHANNEL, 1.0, jobs);
      end else begin
        jobs.push_back(env.make_decode(1, k - 24, 24, KFEC_REF_CRC24A, 0, rng.range(k, 3 * k), 0,
                                       rng.range(0, 3), rng.range(1, 32), et_flags(ET_CRC),
                                       rng.range(1, 2), 31, 1.5));
      end
      foreach (jobs[i]) env.submit(0, jobs[i], i + 1 == jobs.size());
      env.submit(1, cc_block(rng.range(16, 512)));
      for (int unsigned waited = 0; waited < 400_000 && !landed; waited++) begin
        landed = env.axi.b_queue[WR_CLIENT_HARQ].size() != 0
                 && env.axi.b_queue[WR_CLIENT_HARQ][0].ready_cycle > env.now() + 40;
        if (!landed) env.cycles(1);
      end
      kfec_tb_log::check(landed, "no HARQ write-back burst held open");
      if (!landed) break;
      q_drop(1, rng.chance(50));
      kfec_tb_log::check(env.axi.write_open(WR_CLIENT_HARQ),
                         "HARQ write-back burst closed before the answer");
      kfec_tb_log::check(!last_accepted, $sformatf("request accepted with a HARQ write-back burst outstanding (round %0d)",
                                                   round));
      kfec_tb_log::info($sformatf("HARQ write-back outstanding, round %0d: %s after %0d edges", round,
                                  answer_name(), last_edges));
      q_hold(rng.range(1, 400));
      q_raise();
      requests++;
      settle();
      foreach (jobs[i])
        kfec_tb_log::check(jobs[i].done, $sformatf("%s not completed", jobs[i].describe()));
    end
    kfec_tb_log::check(requests == 4, $sformatf("%0d of 4 requests under a HARQ write-back", requests));
    env.check_quiet();
    report_answers("HARQ write-back");
  endtask

  // REQUEST MEETING A REGISTER ACCESS
  // The access is presented at falling edge access_step and QREQn falls at falling edge
  // drop_step (1 ns after the next rising edge with late_phase). The outcome is checked
  // against the cycle in which the access was taken: accepted before the answer, it counts,
  // and taken after it, it does not.
  task automatic meet(int unsigned kind, int unsigned access_step, int unsigned drop_step,
                      bit late_phase, bit busy, output int signed taken_at);
    kfec_tb_queue sq = env.queues[0];
    kfec_tb_job job;
    bit [11:0] addr;
    bit [31:0] value = 32'(rng.range(0, 32'hff_ffff));
    bit waiting_seen = 0;
    bit waiting_active = 1;
    longint unsigned first_edge;
    if (kind == MEET_DOORBELL) begin
      job = cc_block(rng.range(16, 64), rng.range(8, 120));
      env.submit(0, job, 0);
      sq.sq_rung = sq.sq_tail;
      addr = queue_reg(0, Q_SQ_TAIL);
      value = sq.sq_tail;
    end else begin
      addr = (kind == MEET_READ) ? REG_ID : queue_reg(3, Q_COAL_TIMER);
    end
    negedge_wait();
    first_edge = env.vsys.cycle + drop_step + (late_phase ? 1 : 0);
    fork
      begin
        negedge_wait(access_step);
        if (kind == MEET_READ) raw_read(addr);
        else if (kind != MEET_NONE) raw_write(addr, value);
      end
      begin
        q_drop(drop_step, late_phase);
        if (last_accepted) begin
          // A refused access waits through STOPPED and holds QACTIVE. The port is sampled
          // 1 ns after the falling edge, once QACTIVE has followed a valid raised there.
          for (int unsigned i = 0; i < 20; i++) begin
            negedge_wait();
            #(1ns);
            if (env.vaxil.awvalid || env.vaxil.arvalid) begin
              waiting_seen = 1;
              if (!env.vsys.qactive) waiting_active = 0;
            end
          end
        end else begin
          q_hold(rng.range(1, 20));
        end
        q_raise();
      end
    join
    taken_at = (kind == MEET_NONE) ? 0 : int'(longint'(access_cycle) - longint'(first_edge));

    // OUTCOME
    if (kind != MEET_NONE) begin
      kfec_tb_log::check(access_resp == AXI_RESP_OKAY,
                         $sformatf("access meeting the request answered %0d", access_resp));
      if (kind == MEET_READ)
        kfec_tb_log::check(access_data == ID_VALUE, $sformatf("ID reads %08h", access_data));
    end
    kfec_tb_log::check(waiting_active, "qactive_o low while an access waits in STOPPED");
    if (busy) begin
      kfec_tb_log::check(!last_accepted, "request accepted with a job in flight");
    end else if (kind == MEET_DOORBELL) begin
      // A doorbell taken before the answer leaves a descriptor pending.
      if (last_accepted)
        kfec_tb_log::check(access_cycle > last_release_cycle,
                           $sformatf("request accepted at edge %0d but the doorbell was taken at edge %0d",
                                     last_answer_cycle, access_cycle));
      else
        kfec_tb_log::check(access_cycle < last_answer_cycle,
                           $sformatf("request denied at edge %0d with the doorbell taken only at edge %0d",
                                     last_answer_cycle, access_cycle));
    end else begin
      kfec_tb_log::check(last_accepted, "request denied on an idle block");
      if (kind != MEET_NONE && access_cycle < last_answer_cycle)
        kfec_tb_log::check(access_response_cycle < last_answer_cycle,
                           "request answered before the access it had taken was answered");
    end
    if (kind != MEET_NONE && last_accepted)
      kfec_tb_log::check(waiting_seen == (access_cycle > last_release_cycle),
                         "access neither taken before the accept nor waiting through STOPPED");
    if (kind == MEET_DOORBELL) begin
      settle();
      kfec_tb_log::check(job.done, "job rung in by the doorbell did not complete");
    end
    if (kind == MEET_WRITE) begin
      env.reg_expect(addr, value, '1, "register written as the request met it");
      env.reg_write(addr, 0);
    end
  endtask

  // THE REVIEW CASE
  // The doorbell's handshake is swept over the cycles around the one in which the
  // synchronized request is seen, at both phases of QREQn.
  task automatic test_q_doorbell_sweep();
    int unsigned denies = 0;
    int unsigned accepts = 0;
    string table_text = "";
    measure_run_latency();
    env.configure_queue(0, 3, 3);
    env.enable_queue(0);
    settle();
    for (int unsigned round = 0; round < (long_run ? 3 : 1); round++) begin
      for (int offset = -3; offset <= 6; offset++) begin
        for (int unsigned phase = 0; phase < 2; phase++) begin
          int signed taken_at;
          int unsigned drop_step = 4;
          meet(MEET_DOORBELL, int'(drop_step) + offset, drop_step, phase, 0, taken_at);
          if (last_accepted) accepts++;
          else denies++;
          table_text = {table_text, $sformatf("\n  offset %2d phase %0d: doorbell taken %2d edges after the first sampling edge, %s after %0d edges",
                                              offset, phase, taken_at,
                                              answer_name(), last_edges)};
        end
      end
    end
    kfec_tb_log::info({"doorbell against a request:", table_text});
    kfec_tb_log::check(denies != 0 && accepts != 0,
                       $sformatf("sweep gave %0d denies and %0d accepts, expected both", denies,
                                 accepts));
    env.check_quiet();
    report_answers("doorbell sweep");
  endtask

  // ANSWER BOUND
  // Requests on an idle and a busy block, at both phases, alone and meeting reads and
  // writes presented around the cycle the request is seen.
  task automatic test_q_answer_bound();
    int unsigned worst = 0;
    measure_run_latency();
    env.setup(2, 4, 4);
    settle();
    for (int unsigned round = 0; round < 24; round++) begin
      int signed taken_at;
      int unsigned kind = round % 3;
      bit busy = (round / 3) % 2;
      kfec_tb_job job;
      if (busy) begin
        job = turbo_block(rng.range(60, 150), rng.range(2000, 6000));
        env.submit(1, job);
        env.cycles(rng.range(50, 300));
      end
      meet(kind, rng.range(0, 8), 4, rng.chance(50), busy, taken_at);
      if (busy) settle();
    end
    foreach (answer_edges[i]) if (answer_edges[i] > worst) worst = answer_edges[i];
    kfec_tb_log::check(worst <= ANSWER_BOUND, $sformatf("worst answer %0d edges", worst));
    env.check_quiet();
    report_answers("answer bound");
  endtask

  // SPLIT WRITE ACROSS THE CLOSE
  // Edges are numbered from the first rising edge that samples QREQn low (edge 1), and a
  // half of a write is presented at edge n when its valid is first sampled there. The
  // request is seen after two synchronizer edges and REQUEST starts at edge 3, so with
  // nothing held the port is empty in the next cycle and the answer comes at edge 5. A held
  // write moves the answer to two edges after its B handshake, the decision cycle following
  // the first empty one.
  localparam int unsigned CLOSE_EDGE = 4;  // first edge that takes no new address or data
  localparam int unsigned EMPTY_ANSWER_EDGE = 5;
  localparam int unsigned RESPONSE_EDGES = 2;  // later handshake to bvalid
  localparam bit [11:0] STAT_JOBS_OFFSET = 12'h40;
  localparam int unsigned SPLIT_DROP_STEP = 4;

  // Last split write, address first and data second in each pair
  longint unsigned split_present_cycle[2];
  longint unsigned split_taken_cycle[2];
  longint unsigned split_response_cycle;
  bit [1:0] split_resp;
  int split_offset[2][2];  // handshake edge less presenting edge in RUN, by order and half
  int unsigned split_held[2][2];  // rounds by order and state with a half held over the close
  int unsigned split_waited[2][2];  // rounds by order and state with a half kept waiting
  kfec_tb_job split_busy_job;
  int unsigned split_busy_entries;  // completion entries written before that job's
  int unsigned split_gaps[4] = '{1, 2, 3, 5};  // edges from the first half to the second

  // Raises the address at falling edge address_step and the data at falling edge data_step,
  // counted from the call, and takes the response in the cycle it is offered.
  task automatic write_apart(bit [11:0] addr, bit [31:0] data, int unsigned address_step,
                             int unsigned data_step);
    int unsigned steps[2] = '{address_step, data_step};
    bit presented[2] = '{0, 0};
    bit taken[2] = '{0, 0};
    bit valid[2];
    bit ready[2];
    int unsigned step = 0;
    env.regs.write_lock.get(1);
    split_resp = AXI_RESP_DECERR;
    split_present_cycle = '{0, 0};
    split_taken_cycle = '{0, 0};
    split_response_cycle = 0;
    env.vaxil.awaddr = addr;
    env.vaxil.awprot = 3'b000;
    env.vaxil.wdata = data;
    env.vaxil.wstrb = 4'hf;
    env.vaxil.bready = 1'b1;
    forever begin
      env.vaxil.awvalid = !taken[0] && step >= steps[0];
      env.vaxil.wvalid = !taken[1] && step >= steps[1];
      @(posedge env.vsys.clk_i);
      valid = '{env.vaxil.awvalid, env.vaxil.wvalid};
      ready = '{env.vaxil.awready, env.vaxil.wready};
      for (int half = 0; half < 2; half++) begin
        if (valid[half] && !presented[half]) begin
          presented[half] = 1;
          split_present_cycle[half] = env.now();
        end
        if (valid[half] && ready[half] && !taken[half]) begin
          taken[half] = 1;
          split_taken_cycle[half] = env.now();
        end
      end
      if (env.vaxil.bvalid) begin
        split_resp = env.vaxil.bresp;
        split_response_cycle = env.now();
        break;
      end
      if (step > 100_000) begin
        kfec_tb_log::error($sformatf("split register write %03h not answered", addr));
        break;
      end
      @(negedge env.vsys.clk_i);
      step++;
    end
    @(negedge env.vsys.clk_i);
    env.vaxil.awvalid = 1'b0;
    env.vaxil.wvalid = 1'b0;
    env.vaxil.bready = 1'b0;
    env.regs.write_lock.put(1);
  endtask

  function string order_name(bit data_first);
    if (data_first) return "data first";
    return "address first";
  endfunction

  function bit [11:0] split_target(int unsigned round);
    if (round % 2 == 0) return queue_reg(3, Q_COAL_TIMER);
    return queue_reg(3, STAT_JOBS_OFFSET);
  endfunction

  // Handshake edges of each half against its presenting edge in RUN, which must not depend
  // on the gap
  task automatic measure_split_offsets();
    string text = "";
    for (int order = 0; order < 2; order++) begin
      foreach (split_gaps[g]) begin
        bit [11:0] addr = split_target(g);
        bit [31:0] value = 32'(rng.range(1, 32'hff_ffff));
        int offset[2];
        negedge_wait(4);
        if (order == 0) write_apart(addr, value, 0, split_gaps[g]);
        else write_apart(addr, value, split_gaps[g], 0);
        foreach (offset[half])
          offset[half] = int'(longint'(split_taken_cycle[half]) - longint'(split_present_cycle[half]));
        kfec_tb_log::check(split_resp == AXI_RESP_OKAY && split_taken_cycle[0] != 0
                           && split_taken_cycle[1] != 0,
                           $sformatf("split write in RUN, %s by %0d: response %0d",
                                     order_name(order), split_gaps[g], split_resp));
        if (g == 0) begin
          split_offset[order] = offset;
        end else begin
          kfec_tb_log::check(offset[0] == split_offset[order][0]
                             && offset[1] == split_offset[order][1],
                             $sformatf("split write in RUN, %s by %0d: address taken %0d and data %0d edges after presented, %0d and %0d by %0d",
                                       order_name(order), split_gaps[g], offset[0], offset[1],
                                       split_offset[order][0], split_offset[order][1],
                                       split_gaps[0]));
        end
        env.reg_expect(addr, value, '1, "split write in RUN");
      end
      text = {text, $sformatf(" %s: address %0d, data %0d;", order_name(order),
                              split_offset[order][0], split_offset[order][1])};
    end
    kfec_tb_log::info({"split write handshake edges after presented, in RUN:", text});
  endtask

  // A turbo decode of K = 6144 at eight fixed iterations keeps a job in flight for far longer
  // than the busy rounds take. A new one is submitted once its entry has been written.
  task automatic keep_busy();
    if (split_busy_job != null && env.axi.cqe_response_cycles.size() == split_busy_entries) return;
    settle();
    split_busy_job = env.make_decode(1, 6144 - 24, 24, KFEC_REF_CRC24A, 0, 3 * 6144 + 12, 0, 0,
                                     rng.range(1, 32), et_flags(ET_OFF), 8);
    split_busy_entries = env.axi.cqe_response_cycles.size();
    env.submit(0, split_busy_job);
    env.cycles(50);
  endtask

  // One request meeting a write whose first half is presented at edge first_edge and the
  // other half gap edges later. QREQn falls at a falling edge, or 1 ns after a rising edge
  // with late_phase. Returns the table line of the round.
  task automatic split_round(bit data_first, int first_edge, int unsigned gap, bit busy,
                             bit late_phase, bit [11:0] addr, output string line);
    bit [31:0] value;
    int unsigned steps[2];
    int first_step = int'(SPLIT_DROP_STEP) + int'(late_phase) + first_edge - 1;
    int first = data_first ? 1 : 0;
    int second = data_first ? 0 : 1;
    bit job_open = 1;
    longint unsigned edge_one;
    int present[2];
    int taken[2];
    int response;
    int answer;
    int release_edge;
    int open_edge;
    int earliest;
    bit held;
    bit waited;
    string what;
    string half_names[2] = '{"address", "data"};

    // A value that the register does not hold yet
    begin
      bit [31:0] current;
      env.reg_read(addr, current);
      do value = 32'(rng.range(1, 32'hff_ffff)); while (value == current);
    end
    steps[first] = first_step;
    steps[second] = first_step + int'(gap);
    negedge_wait();
    fork
      write_apart(addr, value, steps[0], steps[1]);
      begin
        q_drop(SPLIT_DROP_STEP, late_phase, 0);
        if (busy) job_open = env.axi.cqe_response_cycles.size() == split_busy_entries;
        q_hold(busy ? rng.range(8, 20) : rng.range(1, 20));
        q_raise();
      end
    join

    // EDGES OF THE ROUND
    edge_one = last_answer_cycle - last_edges + 1;
    foreach (present[half]) begin
      present[half] = int'(longint'(split_present_cycle[half]) - longint'(edge_one)) + 1;
      taken[half] = int'(longint'(split_taken_cycle[half]) - longint'(edge_one)) + 1;
    end
    response = int'(longint'(split_response_cycle) - longint'(edge_one)) + 1;
    answer = int'(last_edges);
    release_edge = int'(longint'(last_release_cycle) - longint'(edge_one)) + 1;
    open_edge = (last_accepted ? release_edge : answer) + 1;
    earliest = (taken[0] < taken[1]) ? taken[0] : taken[1];
    held = earliest < int'(CLOSE_EDGE);
    what = $sformatf("%s at edge %0d, other half %0d later, %s, phase %0d", order_name(data_first),
                     first_edge, gap, pick(busy, "busy", "idle"), late_phase);
    line = $sformatf("%-13s %3d %3d  %-4s %0d   AW %3d  W %3d  B %3d   %-8s %2d   %-8s %3d",
                     order_name(data_first), first_edge, gap, pick(busy, "busy", "idle"),
                     late_phase, taken[0], taken[1], response, answer_name(), answer,
                     pick(last_accepted, "exit", "continue"), release_edge);

    // OUTCOME
    kfec_tb_log::check(present[first] == first_edge && present[second] == first_edge + int'(gap),
                       $sformatf("%s: halves presented at edges %0d and %0d", what,
                                 present[first], present[second]));
    kfec_tb_log::check(split_taken_cycle[0] != 0 && split_taken_cycle[1] != 0
                       && split_resp == AXI_RESP_OKAY,
                       $sformatf("%s: address taken at %0d, data at %0d, response %0d", what,
                                 taken[0], taken[1], split_resp));
    kfec_tb_log::check(response == (taken[0] > taken[1] ? taken[0] : taken[1]) + int'(RESPONSE_EDGES),
                       $sformatf("%s: bvalid first high at edge %0d, handshakes at %0d and %0d",
                                 what, response, taken[0], taken[1]));
    kfec_tb_log::check(last_accepted == !busy,
                       $sformatf("%s: request %s", what, answer_name()));
    kfec_tb_log::check(job_open, $sformatf("%s: the busy job ended before the answer", what));

    // OPEN UNTIL THE CLOSE
    // A half that RUN would take by edge 3 is taken there, so the close cannot come early.
    foreach (present[half]) begin
      int run_edge = present[half] + split_offset[data_first][half];
      if (run_edge < int'(CLOSE_EDGE))
        kfec_tb_log::check(taken[half] == run_edge,
                           $sformatf("%s: %s presented at edge %0d taken at %0d, before the close, in RUN %0d later",
                                     what, half_names[half], present[half], taken[half],
                                     split_offset[data_first][half]));
    end

    // CLOSE
    // From edge 4 until the port opens again, a half is taken only when the other half is
    // already held.
    foreach (taken[half]) begin
      if (taken[half] >= int'(CLOSE_EDGE) && taken[half] < open_edge)
        kfec_tb_log::check(taken[1 - half] < taken[half],
                           $sformatf("%s: %s taken at edge %0d with the port closed, other half at %0d",
                                     what, half_names[half], taken[half], taken[1 - half]));
    end
    if (held) begin
      // The held write is finished before the answer, each half taken as in RUN.
      foreach (taken[half])
        kfec_tb_log::check(taken[half] == present[half] + split_offset[data_first][half],
                           $sformatf("%s: %s presented at edge %0d taken at %0d, in RUN %0d later",
                                     what, half_names[half], present[half], taken[half],
                                     split_offset[data_first][half]));
      kfec_tb_log::check(response < answer,
                         $sformatf("%s: answer at edge %0d, response of the held write at %0d",
                                   what, answer, response));
      kfec_tb_log::check(answer == (response + 2 > int'(EMPTY_ANSWER_EDGE)
                                    ? response + 2 : int'(EMPTY_ANSWER_EDGE)),
                         $sformatf("%s: answer at edge %0d with the response at %0d", what,
                                   answer, response));
      if (taken[second] >= int'(CLOSE_EDGE)) split_held[data_first][busy]++;
    end else begin
      // Both halves wait for the exit or the deny, and are then taken as in RUN.
      foreach (taken[half]) begin
        int from = (present[half] > open_edge) ? present[half] : open_edge;
        kfec_tb_log::check(taken[half] == from + split_offset[data_first][half],
                           $sformatf("%s: %s presented at edge %0d taken at %0d, port open from %0d, in RUN %0d later",
                                     what, half_names[half], present[half], taken[half],
                                     open_edge, split_offset[data_first][half]));
      end
      kfec_tb_log::check(answer == int'(EMPTY_ANSWER_EDGE),
                         $sformatf("%s: answer at edge %0d with no half held", what, answer));
      waited = present[0] < open_edge || present[1] < open_edge;
      if (waited) split_waited[data_first][busy]++;
    end

    // The answer bound is given for data no later than the cycle after the address. Data
    // first with the address two or more cycles behind fits those words too, but the held
    // data then delays the answer past the bound, so it is checked only for halves one
    // cycle apart.
    if (gap <= 1)
      kfec_tb_log::check(answer <= int'(ANSWER_BOUND),
                         $sformatf("%s: answer at edge %0d, bound %0d", what, answer,
                                   ANSWER_BOUND));
    env.reg_expect(addr, value, '1, $sformatf("%s: register after the round", what));
  endtask

  task automatic test_q_split_write();
    string table_text = "";
    int unsigned round = 0;
    measure_run_latency();
    measure_split_offsets();
    env.configure_queue(0, 3, 3);
    env.enable_queue(0);
    settle();
    for (int unsigned busy = 0; busy < 2; busy++) begin
      for (int unsigned order = 0; order < 2; order++) begin
        for (int first_edge = -1; first_edge <= 7; first_edge++) begin
          foreach (split_gaps[g]) begin
            string line;
            if (busy) keep_busy();
            split_round(order, first_edge, split_gaps[g], busy, rng.chance(50),
                        split_target(round), line);
            table_text = {table_text, "\n  ", line};
            round++;
          end
        end
      end
    end
    kfec_tb_log::info({"split write against a request, edges from the first that samples QREQn low:",
                       "\n  order         first gap  state phase  handshakes           answer",
                       "        release", table_text});
    for (int unsigned busy = 0; busy < 2; busy++) begin
      for (int unsigned order = 0; order < 2; order++) begin
        string what = $sformatf("%s, %s", pick(busy, "busy", "idle"), order_name(order));
        kfec_tb_log::info($sformatf("%s: %0d rounds with a half held over the close, %0d with the write kept waiting",
                                    what, split_held[order][busy], split_waited[order][busy]));
        kfec_tb_log::check(split_held[order][busy] != 0 && split_waited[order][busy] != 0,
                           $sformatf("%s: the sweep missed a held or a waiting write", what));
      end
    end
    settle();
    env.check_quiet();
    report_answers("split write");
  endtask

  // WAKE-UP WITH THE CLOCK STOPPED
  task automatic wake(int unsigned kind);
    kfec_tb_job job;
    kfec_tb_queue sq = env.queues[0];
    bit [11:0] addr;
    bit [31:0] value = 32'(rng.range(1, 32'hff_ffff));
    longint unsigned stopped_cycle;
    if (kind == MEET_DOORBELL) begin
      job = cc_block(rng.range(16, 128));
      env.submit(0, job, 0);
      sq.sq_rung = sq.sq_tail;
      addr = queue_reg(0, Q_SQ_TAIL);
      value = sq.sq_tail;
    end else begin
      addr = (kind == MEET_READ) ? REG_ID : queue_reg(3, Q_COAL_TIMER);
    end
    q_drop(rng.range(1, 3), rng.chance(50));
    kfec_tb_log::check(last_accepted, "idle block denied the request before the clock stop");
    if (!last_accepted) begin
      q_raise();
      return;
    end
    q_hold(rng.range(1, 20));
    stop_clock();
    stopped_cycle = env.vsys.cycle;
    kfec_tb_log::check(!env.vsys.qactive, "qactive_o high on an idle block with the clock stopped");

    // ACCESS WITH THE CLOCK STOPPED
    access_done = 0;
    fork
      if (kind == MEET_READ) raw_read(addr);
      else raw_write(addr, value);
    join_none
    #(1ns);
    kfec_tb_log::check(env.vsys.qactive, "qactive_o did not rise for an access with the clock stopped");
    #(env.period * rng.range(5, 40));
    kfec_tb_log::check(env.vsys.qactive && !access_done && env.vsys.cycle == stopped_cycle,
                       "qactive_o fell or the access moved with the clock stopped");
    env.vsys.qreqn = 1'b1;
    #(env.period * rng.range(1, 10));
    kfec_tb_log::check(env.vsys.qactive && !env.vsys.qacceptn,
                       "Q-channel moved with the clock stopped");
    start_clock();

    // EXIT AND COMPLETION
    begin
      int unsigned edges = 0;
      while (!env.vsys.qacceptn && edges < EDGE_LIMIT) begin
        @(posedge env.vsys.clk_i);
        edges++;
        @(negedge env.vsys.clk_i);
      end
      kfec_tb_log::check(edges >= RELEASE_MIN && edges <= RELEASE_MAX,
                         $sformatf("qacceptn_o rose %0d edges after the clock restarted, expected %0d to %0d",
                                   edges, RELEASE_MIN, RELEASE_MAX));
    end
    for (int unsigned edges = 0; edges < EDGE_LIMIT && !access_done; edges++) env.cycles(1);
    kfec_tb_log::check(access_done, "access waiting through the clock stop did not complete");
    kfec_tb_log::check(access_resp == AXI_RESP_OKAY,
                       $sformatf("access after the wake-up answered %0d", access_resp));
    kfec_tb_log::check(access_cycle >= stopped_cycle + RELEASE_MIN,
                       $sformatf("access taken at edge %0d, %0d edges after the clock restarted",
                                 access_cycle, access_cycle - stopped_cycle));
    kfec_tb_log::info($sformatf("wake-up: access taken %0d edges after the clock restarted",
                                access_cycle - stopped_cycle));
    case (kind)
      MEET_READ:
      kfec_tb_log::check(access_data == ID_VALUE,
                         $sformatf("ID read through the wake-up returns %08h", access_data));
      MEET_WRITE: begin
        env.reg_expect(addr, value, '1, "register written through the wake-up");
        env.reg_write(addr, 0);
      end
      default: begin
        settle();
        kfec_tb_log::check(job.done, "job rung in through the wake-up did not complete");
      end
    endcase
  endtask

  task automatic test_q_wakeup();
    measure_run_latency();
    env.configure_queue(0, 3, 3);
    env.enable_queue(0);
    settle();
    for (int unsigned round = 0; round < 6; round++) wake(round % 3 + 1);
    repeat (3) env.submit(0, cc_block(rng.range(16, 512)));
    settle();
    env.check_quiet();
    report_answers("wake-up");
  endtask

  // RESET
  // Reset falls while the channel is STOPPED, DENIED or waiting for the answer. QREQn is
  // raised inside the reset, as the Q-channel requires, and the first cycle after the reset
  // carries a register read and write.
  task automatic q_reset_round(int unsigned where);
    bit [31:0] id_value;
    bit [1:0] id_resp;
    bit [1:0] write_resp;
    bit in_reset_ok = 1;
    string names[3] = '{"STOPPED", "DENIED", "REQUEST"};
    env.setup(4, 3, 3);
    if (where != 0) begin
      repeat (6) env.submit(rng.range(0, 3), rng.chance(50) ? cc_block(rng.range(16, 512))
                                                            : turbo_block(rng.range(0, 120)));
      env.cycles(rng.range(100, 1000));
    end else begin
      settle();
    end
    if (where == 2) begin
      negedge_wait();
      env.vsys.qreqn = 1'b0;
      env.cycles(rng.range(0, 2));
    end else begin
      q_drop(1, rng.chance(50));
      kfec_tb_log::check(last_accepted == (where == 0),
                         $sformatf("request before the reset %s", answer_name()));
      q_hold(rng.range(1, 50));
    end
    fork
      begin
        @(negedge env.vsys.rst_ni);
        repeat (2) @(posedge env.vsys.clk_i);
        #(1ns);
        if (!env.vsys.qacceptn || env.vsys.qdeny) in_reset_ok = 0;
        env.vsys.qreqn = 1'b1;
      end
    join_none
    env.regs.max_delay = 0;
    env.apply_reset(rng.range(4, 20));
    kfec_tb_log::check(in_reset_ok, $sformatf("reset from %s: qacceptn_o low or qdeny_o high in reset",
                                              names[where]));
    kfec_tb_log::check(env.vsys.qacceptn && !env.vsys.qdeny,
                       $sformatf("reset from %s: qacceptn_o %0d, qdeny_o %0d after the reset",
                                 names[where], env.vsys.qacceptn, env.vsys.qdeny));
    fork
      env.regs.read(REG_ID, id_value, id_resp);
      env.regs.write(REG_IRQ_ENABLE, 32'h3c, write_resp);
    join
    kfec_tb_log::check(id_resp == AXI_RESP_OKAY && id_value == ID_VALUE,
                       $sformatf("ID read in the first cycle after the reset: %08h, response %0d",
                                 id_value, id_resp));
    kfec_tb_log::check(write_resp == AXI_RESP_OKAY, "write in the first cycle after the reset refused");
    env.reg_expect(REG_IRQ_ENABLE, 32'h3c, '1, "IRQ_ENABLE written in the first cycle after the reset");
    env.reg_write(REG_IRQ_ENABLE, 0);
    env.axi.reset_counters();
    kfec_tb_log::info($sformatf("reset from %s done", names[where]));

    // The channel works from RUN after the reset.
    q_cycle(1, rng.range(1, 50), $sformatf("after the reset from %s", names[where]));
  endtask

  task automatic test_q_reset();
    measure_run_latency();
    for (int unsigned round = 0; round < (long_run ? 9 : 3); round++) q_reset_round(round % 3);
    env.setup(4, 3, 3);
    repeat (8) env.submit(rng.range(0, 3), rng.chance(50) ? cc_block(rng.range(16, 512))
                                                          : turbo_block(rng.range(0, 120)));
    settle();
    env.check_quiet();
    report_answers("reset");
  endtask

  // DISPATCH
  task automatic run(string name);
    case (name)
      "q_accept_idle": test_q_accept_idle();
      "q_deny": test_q_deny();
      "q_harq_burst": test_q_harq_burst();
      "q_doorbell_sweep": test_q_doorbell_sweep();
      "q_answer_bound": test_q_answer_bound();
      "q_split_write": test_q_split_write();
      "q_wakeup": test_q_wakeup();
      "q_reset": test_q_reset();
      default: super.run(name);
    endcase
  endtask
endclass
