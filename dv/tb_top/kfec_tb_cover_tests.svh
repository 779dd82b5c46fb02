// COVERAGE TESTS
class kfec_tb_cover_tests extends kfec_tb_dec_tests;

  function new(kfec_tb_env env, longint unsigned seed);
    super.new(env, seed);
  endfunction

  // E EXACTLY THE CIRCULAR BUFFER
  // Every bit of the buffer is sent once, with no filler, for encode and decode of both codes.
  task automatic test_cover_e_buffer();
    int unsigned ks[$] = '{40, 56, 64, 512, 1056};
    env.setup(2, 3, 3);
    stress();
    env.start_service();
    foreach (ks[i]) begin
      int unsigned k = ks[i];
      kfec_ref_desc d = turbo_desc(k - 24, 24, KFEC_REF_CRC24A, 0, 3 * k + 12, 0, rng.range(0, 3),
                                   rng.range(1, 32), et_flags(ET_CRC), 4);
      env.submit(rng.range(0, 1), env.make_encode(1, k - 24, 24, KFEC_REF_CRC24A, 0, 3 * k + 12,
                                                  0, rng.range(0, 3), rng.range(1, 32)));
      env.submit(rng.range(0, 1), clean_job(d, clean_source()));
    end
    foreach (ks[i]) begin
      int unsigned k = ks[i] / 4 + 16;
      env.submit(rng.range(0, 1), cc_block(k, 3 * k));
      env.submit(rng.range(0, 1), clean_job(cc_desc(k, 16, KFEC_REF_CRC16, 3 * k, rng.range(1, 32)),
                                            clean_source()));
    end
    env.wait_done();
    env.stop_service();
    env.check_quiet();
  endtask

  // Q-CHANNEL REQUEST WHILE A COALESCING TIMER RUNS
  // The register port is idle, so the answer must come within 8 cycles.
  task automatic deny_request(int unsigned hold);
    int unsigned edges = 0;
    @(negedge env.vsys.clk_i);
    kfec_tb_log::check(env.vsys.qactive, "qactive_o low while a coalescing timer runs");
    env.vsys.qreqn = 1'b0;
    while (!env.vsys.qdeny && edges < 8) begin
      @(negedge env.vsys.clk_i);
      edges++;
      kfec_tb_log::check(env.vsys.qacceptn, "qacceptn_o falls while a coalescing timer runs");
    end
    kfec_tb_log::check(env.vsys.qdeny, "no deny within 8 cycles of QREQn falling");
    repeat (hold) @(negedge env.vsys.clk_i);
    env.vsys.qreqn = 1'b1;
    edges = 0;
    while (env.vsys.qdeny && edges < 8) begin
      @(negedge env.vsys.clk_i);
      edges++;
    end
    kfec_tb_log::check(!env.vsys.qdeny && env.vsys.qacceptn, "qdeny_o still high after QREQn rose");
    kfec_tb_log::info($sformatf("request denied and released after %0d edges", edges));
  endtask

  // The queue is idle and empty, so the running timer is the only reason to deny.
  task automatic test_cover_qchannel_timer();
    localparam int unsigned TIMER = 3000;
    env.setup(1, 3, 3);
    env.reg_write(queue_reg(0, Q_COAL_COUNT), 32'd200);
    env.reg_write(queue_reg(0, Q_COAL_TIMER), TIMER);
    env.reg_write(REG_IRQ_ENABLE, 32'h0);
    env.start_service();
    env.submit(0, env.random_encode(1, 512));
    env.wait_done();
    env.stop_service();
    env.reg_expect(REG_IRQ_STATUS, 32'h0, 32'h1, "CQ_DONE before the coalescing timer fires");
    deny_request(rng.range(20, 200));
    env.cycles(TIMER);
    env.reg_expect(REG_IRQ_STATUS, 32'h1, 32'h1, "CQ_DONE after the coalescing timer");
    env.reg_write(REG_IRQ_STATUS, 32'h1);
    env.reg_expect(REG_IRQ_STATUS, 32'h0, 32'h1, "CQ_DONE after its clear");
    env.check_quiet();
  endtask

  // ABORT IN EVERY RECEIVE AND TRANSMIT STAGE
  // The abort lands either at a point of a sweep over the length of an unaborted run of
  // the same job, or on the first write burst of a client that only one stage drives.
  function kfec_tb_job abort_job(int unsigned kind);
    int unsigned k = rng.range(200, 512);
    case (kind)
      0: return env.make_decode(1, 1000, 24, KFEC_REF_CRC24A, 0, 3 * 1024 + 12, 0, 0,
                                rng.range(1, 32), et_flags(ET_OFF), 8);
      1: return env.decode_job(cc_desc(k, 16, KFEC_REF_CRC16, 3 * k, rng.range(1, 32)));
      2: return env.make_decode(1, 2024, 24, KFEC_REF_CRC24A, 0, 3 * 2048 + 12, 0, 0,
                                rng.range(1, 32), et_flags(ET_OFF), 1);
      default: return env.make_encode(1, 9000, 24, KFEC_REF_CRC24A, 0, rng.range(2000, 9000), 0,
                                      rng.range(0, 3), rng.range(1, 32));
    endcase
  endfunction

  task automatic abort_now(kfec_tb_queue sq);
    int group = env.abort_groups++;
    foreach (sq.pending[i]) begin
      sq.pending[i].may_abort = 1;
      sq.pending[i].abort_group = group;
    end
    env.reg_write(queue_reg(1, Q_CTRL), 32'h2);
    env.wait_state(1, QUEUE_IDLE);
    env.refresh_sq_head(1);
    env.drain(1);
    foreach (sq.pending[i]) sq.pending[i].may_abort = 0;
    env.enable_queue(1);
  endtask

  task automatic test_cover_abort_stages();
    localparam int unsigned TURBO_POINTS = 5;
    localparam int unsigned CC_POINTS = 10;
    kfec_tb_queue sq;
    int unsigned aborted;
    env.setup(2, 4, 4);
    sq = env.queues[1];
    stress(1, 0);
    env.start_service();

    for (int unsigned kind = 0; kind < 2; kind++) begin
      kfec_tb_job job = abort_job(kind);
      longint unsigned start = env.now();
      longint unsigned length;
      int unsigned points = (kind == 0) ? TURBO_POINTS : CC_POINTS;
      env.submit(1, job);
      while (!job.done) env.cycles(16);
      length = env.now() - start;
      for (int unsigned point = 1; point <= points; point++) begin
        job = abort_job(kind);
        start = env.now();
        env.submit(1, job);
        while (!job.done && env.now() - start < length * point / (points + 1)) env.cycles(1);
        abort_now(sq);
      end
    end

    for (int unsigned kind = 2; kind < 4; kind++) begin
      kfec_tb_job job = abort_job(kind);
      int unsigned client = (kind == 2) ? WR_CLIENT_HARD : WR_CLIENT_CODED;
      env.submit(1, job);
      while (!job.done && !env.axi.write_open(2'(client))) env.cycles(1);
      if (kind == 3) env.cycles(rng.range(50, 300));
      abort_now(sq);
    end

    env.submit(0, abort_job(0));
    env.submit(1, abort_job(3));
    finish();
    aborted = sq.statuses[KFEC_REF_STATUS_ABORTED];
    kfec_tb_log::info($sformatf("abort sweep: %0d ABORTED, %0d OK", aborted,
                                sq.statuses[KFEC_REF_STATUS_OK]));
    kfec_tb_log::check(aborted >= TURBO_POINTS, $sformatf("only %0d jobs completed ABORTED", aborted));
  endtask

  // CIRCULAR-BUFFER WALK
  // Column counts of 1, odd and even give every kind of pick pair. Short blocks
  // with E several times their buffer bring positions and parity words back
  // soon, and filler leaves few positions in a turbo block.
  task automatic test_cover_walk_pairs();
    int unsigned column_counts[$] = '{1, 2, 31, 32};
    int unsigned cc_ks[$] = '{16, 17, 18, 511};
    int unsigned short_ks[$] = '{40, 48, 104};
    env.setup(2, 3, 3);
    stress();
    env.start_service();
    for (int unsigned rv = 0; rv < 4; rv++) begin
      kfec_ref_desc d = turbo_desc(6144 - 24, 24, KFEC_REF_CRC24A, 0, 3 * 6144 + 12, 0, rv,
                                   column_counts[rv], et_flags(ET_CRC), 1);
      env.submit(rng.range(0, 1), env.decode_job(d, LLR_CHANNEL, 31, 1.0));
    end
    foreach (short_ks[i]) begin
      int unsigned k = short_ks[i];
      foreach (column_counts[j]) begin
        int unsigned f = (k == 40) ? rng.range(32, 39) : rng.range(0, 7);
        int unsigned e = (j % 2 == 0) ? rng.range(200, 3000) : rng.range(1, k - 1);
        kfec_ref_desc d = turbo_desc(k - f, 0, 0, 0, e, 0, rng.range(0, 3), column_counts[j],
                                     et_flags(ET_HARD), 1);
        env.submit(rng.range(0, 1), env.decode_job(d, LLR_RANDOM, 31));
      end
    end
    foreach (cc_ks[i]) begin
      int unsigned k = cc_ks[i];
      foreach (column_counts[j]) begin
        env.submit(rng.range(0, 1), env.decode_job(
                   cc_desc(k, 0, 0, rng.range(1, 3 * k - 1), column_counts[j]), LLR_RANDOM, 31));
        env.submit(rng.range(0, 1), env.decode_job(
                   cc_desc(k, 0, 0, rng.range(9 * k, E_MAX), column_counts[j]), LLR_RANDOM, 31));
      end
    end
    env.wait_done();
    env.stop_service();
    env.check_quiet();
  endtask

  // DISPATCH
  task automatic run(string name);
    case (name)
      "cover_walk_pairs": test_cover_walk_pairs();
      "cover_e_buffer": test_cover_e_buffer();
      "cover_qchannel_timer": test_cover_qchannel_timer();
      "cover_abort_stages": test_cover_abort_stages();
      default: super.run(name);
    endcase
  endtask
endclass
