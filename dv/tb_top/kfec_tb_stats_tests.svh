// STATISTICS TESTS
class kfec_tb_stats_tests extends kfec_tb_gate_tests;
  localparam bit [11:0] Q_STAT_FIRST = 12'h40;
  localparam bit [11:0] Q_STAT_CLEAR = 12'h7c;
  localparam bit [11:0] Q_RESERVED_FIRST = 12'h54;
  localparam bit [11:0] Q_RESERVED_LAST = 12'h78;

  // Expected counters per queue. An entry whose cb_count and half_iters the specification
  // leaves open (ABORTED, or BUS_ERROR after the descriptor was read) adds its least to
  // low and its most to high; every other entry adds the same to both.
  kfec_ref_stats low[NUM_QUEUES];
  kfec_ref_stats high[NUM_QUEUES];
  kfec_tb_job accounted[$];  // jobs in submission order, taken into the model once done
  int unsigned status_seen[8];

  function new(kfec_tb_env env, longint unsigned seed);
    super.new(env, seed);
    foreach (low[q]) begin
      low[q] = new();
      high[q] = new();
    end
  endfunction

  function bit [11:0] stat_reg(int unsigned q, int unsigned index);
    return queue_reg(q, Q_STAT_FIRST + 12'(4 * index));
  endfunction

  // PREDICTION
  function int unsigned predicted_status(kfec_tb_job job);
    if (job.expect_fetch_error || job.expect_bus_error) return KFEC_REF_STATUS_BUS_ERROR;
    if (job.expect_abort) return KFEC_REF_STATUS_ABORTED;
    return job.model.cqe.status;
  endfunction

  // Bounds of the cb_count and half_iters fields of the job's entry.
  function void predicted_fields(kfec_tb_job job, output int unsigned cb_low,
                                 output int unsigned cb_high, output int unsigned half_low,
                                 output int unsigned half_high);
    int unsigned status = predicted_status(job);
    cb_low = 0;
    cb_high = 0;
    half_low = 0;
    half_high = 0;
    if (job.expect_fetch_error || !job.valid_desc) return;
    if (status == KFEC_REF_STATUS_ABORTED || status == KFEC_REF_STATUS_BUS_ERROR) begin
      cb_high = job.desc.c;
      if (job.desc.opcode == KFEC_REF_OP_TURBO_DEC) half_high = 2 * job.desc.max_iter * job.desc.c;
      if (job.desc.opcode == KFEC_REF_OP_LDPC_DEC) half_high = job.desc.max_iter * job.desc.c;
      return;
    end
    cb_low = job.model.cqe.cb_count;
    cb_high = cb_low;
    half_low = job.model.cqe.half_iters;
    half_high = half_low;
  endfunction

  function void step_of(kfec_tb_job job, bit upper, output longint unsigned step[KFEC_REF_NUM_STATS]);
    int unsigned cb_low;
    int unsigned cb_high;
    int unsigned half_low;
    int unsigned half_high;
    predicted_fields(job, cb_low, cb_high, half_low, half_high);
    kfec_ref_stats::steps(predicted_status(job), upper ? cb_high : cb_low,
                          upper ? half_high : half_low, step);
  endfunction

  function void account(kfec_tb_job job);
    longint unsigned step[KFEC_REF_NUM_STATS];
    int q = job.queue;
    step_of(job, 0, step);
    foreach (step[i]) low[q].counter[i] = kfec_ref_stats::add(low[q].counter[i], step[i]);
    step_of(job, 1, step);
    foreach (step[i]) high[q].counter[i] = kfec_ref_stats::add(high[q].counter[i], step[i]);
    status_seen[predicted_status(job) & 7]++;
  endfunction

  task automatic submit_counted(int unsigned q, kfec_tb_job job, bit ring = 1);
    env.submit(q, job, ring);
    accounted.push_back(job);
  endtask

  // Takes every done job into the model; a job still open is an error.
  function void account_done();
    foreach (accounted[i]) begin
      kfec_tb_job job = accounted[i];
      if (!job.done) begin
        kfec_tb_log::error($sformatf("%s never completed", job.describe()));
        continue;
      end
      kfec_tb_log::check(job.status == predicted_status(job),
                         $sformatf("%s completed %s, predicted %s", job.describe(),
                                   status_name(job.status), status_name(predicted_status(job))));
      account(job);
    end
    accounted.delete();
  endfunction

  // CHECK
  // Each counter must lie between the low and high model, and equal them where they agree.
  task automatic check_stats(int unsigned q, string what);
    int unsigned exact = 0;
    string text = "";
    for (int unsigned i = 0; i < KFEC_REF_NUM_STATS; i++) begin
      bit [31:0] value;
      bit [31:0] lo = low[q].counter[i];
      bit [31:0] hi = high[q].counter[i];
      env.reg_read(stat_reg(q, i), value);
      if (lo == hi) begin
        exact++;
        kfec_tb_log::check(value == lo, $sformatf("%s: queue %0d %s reads %0d, expected %0d", what, q,
                                                  kfec_ref_stats::name_of(i), value, lo));
      end else begin
        kfec_tb_log::check(value >= lo && value <= hi,
                           $sformatf("%s: queue %0d %s reads %0d, expected %0d to %0d", what, q,
                                     kfec_ref_stats::name_of(i), value, lo, hi));
      end
      text = {text, $sformatf(" %0d", value)};
    end
    kfec_tb_log::info($sformatf("%s: queue %0d counters%s (%0d of 5 exact, model %s)", what, q, text,
                                exact, low[q].to_string()));
  endtask

  task automatic clear_model(int unsigned q);
    low[q].clear();
    high[q].clear();
  endtask

  // JOB MIX
  // Turbo decode of several code blocks from clean LLRs, with CRC early termination.
  function kfec_tb_job multi_block_decode();
    int unsigned a = rng.range(6200, long_run ? 14000 : 8000);
    kfec_ref_desc d = turbo_desc(a, 24, KFEC_REF_CRC24A, 0, 0, 0, 0, rng.range(1, 32),
                                 et_flags(ET_CRC), rng.range(1, 3));
    d.e_switch = rng.range(0, d.c);
    d.e0 = rng.range(d.k_plus + 4, 3 * d.k_plus + 12);
    d.e1 = rng.range(d.k_plus + 4, 3 * d.k_plus + 12);
    return clean_job(d);
  endfunction

  // Turbo decode that fails its CRC: zero LLRs, so every half-iteration runs.
  function kfec_tb_job failing_decode();
    int unsigned k = k_at(rng.range(0, 40));
    kfec_ref_desc d;
    if (rng.chance(30)) begin
      d = turbo_desc(rng.range(6200, 6800), 24, KFEC_REF_CRC24A, 0, 0, 0, 0, rng.range(1, 32),
                     et_flags(ET_CRC), 1);
      d.e0 = rng.range(100, 2000);
      d.e1 = d.e0;
    end else begin
      d = turbo_desc(k - 24, 24, KFEC_REF_CRC24A, 0, rng.range(k, 3 * k), 0, 0, rng.range(1, 32),
                     et_flags(rng.chance(50) ? ET_CRC : ET_OFF), rng.range(1, 3));
    end
    return env.decode_job(d, LLR_ZERO);
  endfunction

  // Channel-noise decode: the model decides between OK and CRC_FAIL.
  function kfec_tb_job noisy_decode();
    int unsigned k = k_at(rng.range(20, 70));
    return env.make_decode(1, k - 24, 24, KFEC_REF_CRC24A, 0, rng.range(k, 2 * k), 0, rng.range(0, 3),
                           rng.range(1, 32), et_flags(rng.chance(50) ? ET_CRC : ET_HARD),
                           rng.range(1, 4), 31, 0.3 + 0.1 * rng.range(0, 15));
  endfunction

  function kfec_tb_job cc_decode(bit zero);
    int unsigned k = rng.range(24, 300);
    kfec_ref_desc d = cc_desc(k, 16, KFEC_REF_CRC16, rng.range(k, 3 * k), rng.range(1, 32));
    return env.decode_job(d, zero ? LLR_ZERO : LLR_NOISELESS);
  endfunction

  function bit among(bit [31:0] value, bit [31:0] candidates[$]);
    foreach (candidates[i]) if (candidates[i] == value) return 1;
    return 0;
  endfunction

  // The randomiser now and then gives a valid descriptor, which is drawn again.
  function kfec_tb_job invalid_job();
    kfec_ref_desc d;
    do begin
      kfec_ref_check_e check = kfec_ref_check_e'(rng.range(CHECK_OPCODE, CHECK_CC_COMBINE));
      d = kfec_ref_desc_builder::random_invalid(check);
    end while (d.validate() == CHECK_PASS);
    return env.prepare(d);
  endfunction

  function kfec_tb_job mixed_job();
    case (rng.range(0, 11))
      0, 1: return env.random_encode(1, 14000, 3000);
      2: return env.random_encode(0);
      3: return multi_block_decode();
      4: return failing_decode();
      5, 6: return noisy_decode();
      7: return cc_decode(rng.chance(50));
      8: return invalid_job();
      default: return turbo_block(rng.range(0, 100), rng.range(40, 3000));
    endcase
  endfunction

  // A job whose coded or hard-bit output gets a bus error.
  function kfec_tb_job write_error_job();
    kfec_tb_job job = rng.chance(50) ? turbo_block(rng.range(0, 80), rng.range(200, 2000))
                                     : cc_decode(0);
    bit [1:0] resp = rng.chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    env.axi.inject(job.output_addr + job.output_len / 2, job.output_addr + job.output_len / 2 + 1,
                   0, 1, resp, job.output_id);
    job.expect_bus_error = 1;
    return job;
  endfunction

  // A job whose descriptor read gets a bus error; it must be the next one submitted to q.
  function kfec_tb_job fetch_error_job(int unsigned q);
    kfec_tb_queue sq = env.queues[q];
    kfec_tb_job job = cc_decode(0);
    longint unsigned slot = sq.sq_base + 64 * sq.sq_tail;
    env.axi.inject(slot, slot + 64, 1, 0, AXI_RESP_SLVERR, RD_CLIENT_DESC, 1);
    job.expect_fetch_error = 1;
    return job;
  endfunction

  // Two jobs of the queue are dispatched while memory stands still and aborted, so both
  // complete ABORTED.
  task automatic aborted_pair(int unsigned q);
    kfec_tb_queue sq = env.queues[q];
    int unsigned state;
    int unsigned in_flight;
    int unsigned dropped;
    bit phase;
    int group = env.abort_groups++;
    env.wait_done();
    env.axi.frozen = 1;
    repeat (2) begin
      kfec_tb_job job = rng.chance(50) ? noisy_decode() : turbo_block(rng.range(0, 80));
      job.may_abort = 1;
      job.expect_abort = 1;
      job.abort_group = group;
      submit_counted(q, job);
    end
    env.cycles(200);
    env.queue_status(q, state, in_flight, dropped, phase);
    kfec_tb_log::check(in_flight == 2, $sformatf("queue %0d has %0d jobs in flight before the abort",
                                                 q, in_flight));
    env.reg_write(queue_reg(q, Q_CTRL), 32'h2);
    env.axi.frozen = 0;
    env.wait_state(q, QUEUE_IDLE);
    env.enable_queue(q);
    env.wait_done();
  endtask

  // COUNTS AFTER MIXED TRAFFIC
  task automatic test_stats_counts();
    env.setup(4, 4, 4);

    // Counters reset to zero. They are cleared after the check, so that the counts below
    // are checked even when the reset value is wrong.
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      string text = "";
      for (int unsigned i = 0; i < KFEC_REF_NUM_STATS; i++) begin
        bit [31:0] value;
        env.reg_read(stat_reg(q, i), value);
        if (value != 0) text = {text, $sformatf(" %s %08h", kfec_ref_stats::name_of(i), value)};
      end
      kfec_tb_log::check(text == "", $sformatf("queue %0d counters not zero after reset:%s", q, text));
      env.reg_write(queue_reg(q, Q_STAT_CLEAR), 32'h1);
    end
    stress(1, 0);
    env.start_service(rng.chance(50));

    // RANDOM TRAFFIC
    repeat (long_run ? 120 : 40) submit_counted(rng.range(0, 3), mixed_job(), rng.chance(85));
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      submit_counted(q, multi_block_decode());
      submit_counted(q, failing_decode());
      submit_counted(q, invalid_job());
      submit_counted(q, write_error_job());
      env.doorbell(q);
    end
    env.wait_done();

    // DESCRIPTOR-FETCH ERRORS AND ABORTS
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      submit_counted(q, fetch_error_job(q));
      env.wait_done();
      aborted_pair(q);
    end
    env.stop_service();
    env.check_quiet();
    account_done();
    for (int unsigned s = 0; s < 5; s++)
      kfec_tb_log::check(status_seen[s] != 0, $sformatf("no job predicted %s", status_name(s)));
    kfec_tb_log::info($sformatf("predicted statuses: %0d OK, %0d CRC_FAIL, %0d DESC_ERROR, %0d BUS_ERROR, %0d ABORTED",
                                status_seen[0], status_seen[1], status_seen[2], status_seen[3],
                                status_seen[4]));
    for (int unsigned q = 0; q < NUM_QUEUES; q++) check_stats(q, "after mixed traffic");

    // CLEAR
    for (int unsigned q = 0; q < NUM_QUEUES; q += 2) begin
      env.reg_write(queue_reg(q, Q_STAT_CLEAR), 32'h1);
      clear_model(q);
    end
    env.reg_write(queue_reg(1, Q_STAT_CLEAR), 32'h0);
    for (int unsigned q = 0; q < NUM_QUEUES; q++) check_stats(q, "after clearing queues 0 and 2");

    // COUNTING ON FROM THE CLEAR
    env.start_service();
    repeat (12) submit_counted(rng.range(0, 3), mixed_job());
    env.wait_done();
    env.stop_service();
    account_done();
    for (int unsigned q = 0; q < NUM_QUEUES; q++) check_stats(q, "after more traffic");
    env.check_quiet();
  endtask

  // SATURATION
  task automatic test_stats_saturate();
    bit [31:0] preset[KFEC_REF_NUM_STATS];
    env.setup(2, 4, 4);
    env.start_service();
    preset[KFEC_REF_STAT_JOBS] = 32'hffff_fffe;
    preset[KFEC_REF_STAT_CBS] = 32'hffff_fff8;
    preset[KFEC_REF_STAT_CRC_FAIL] = 32'hffff_ffff;
    preset[KFEC_REF_STAT_ERRORS] = 32'hffff_fffd;
    preset[KFEC_REF_STAT_HALF_ITERS] = 32'hffff_fffc + 32'(rng.range(0, 3));
    for (int unsigned i = 0; i < KFEC_REF_NUM_STATS; i++) begin
      bit [31:0] below = 32'hffff_ffff - 32'(rng.range(100, 1000));
      env.reg_write(stat_reg(0, i), preset[i]);
      env.reg_expect(stat_reg(0, i), preset[i], '1, "counter preset near saturation");
      low[0].load(i, preset[i]);
      high[0].load(i, preset[i]);
      env.reg_write(stat_reg(1, i), below);
      env.reg_expect(stat_reg(1, i), below, '1, "counter preset below saturation");
      low[1].load(i, below);
      high[1].load(i, below);
    end

    // Both queues get jobs that step every counter past all ones on queue 0.
    for (int unsigned q = 0; q < 2; q++) begin
      repeat (2) submit_counted(q, multi_block_decode());
      repeat (2) submit_counted(q, failing_decode());
      repeat (4) submit_counted(q, invalid_job());
      repeat (2) submit_counted(q, env.random_encode(1, 14000, 2000));
    end
    env.wait_done();
    env.stop_service();
    account_done();
    check_stats(0, "past saturation");
    check_stats(1, "just below saturation");
    for (int unsigned i = 0; i < KFEC_REF_NUM_STATS; i++)
      kfec_tb_log::check(low[0].counter[i] == 32'hffff_ffff,
                         $sformatf("model of queue 0 %s did not saturate", kfec_ref_stats::name_of(i)));

    // A saturated counter stays there, and a write takes it down again.
    env.start_service();
    submit_counted(0, failing_decode());
    env.wait_done();
    env.stop_service();
    account_done();
    check_stats(0, "one more job while saturated");
    env.reg_write(stat_reg(0, KFEC_REF_STAT_JOBS), 32'd5);
    low[0].load(KFEC_REF_STAT_JOBS, 5);
    high[0].load(KFEC_REF_STAT_JOBS, 5);
    check_stats(0, "after a write below saturation");
    env.check_quiet();
  endtask

  // WRITE AND CLEAR DURING TRAFFIC
  // A write or clear takes effect at the edge that raises its response, one edge before the
  // handshake here, and a completion counts from the edge at which CQ_TAIL advances, which
  // is no earlier than its entry's B handshake. Each write is bracketed by two reads of
  // CQ_TAIL. A job shown by the first read advanced before the write, so the write hides it.
  // A job not shown by the second read, or whose entry handshake came at or after the
  // write's effect edge, counts. The jobs in between are ambiguous, and the counter must
  // equal one of the values given by cutting them at any point in order. With no ambiguous
  // job the value is exact. Each trial starts from written values with no traffic and is
  // checked once its burst of jobs is done.
  typedef struct {
    int unsigned mask;  // counters written
    bit [31:0] value;
    int unsigned first_cut;  // jobs from here may count
    int unsigned last_cut;  // jobs from here must count
  } stat_op_t;

  int unsigned exact_ops;
  int unsigned ambiguous_ops;

  // Index of the job whose entry is the n-th CQ_TAIL position, given that count responses
  // have been seen and CQ_TAIL read tail.
  function int unsigned absolute_tail(int unsigned tail, int unsigned count, int unsigned size);
    return count - ((count - tail) & (size - 1));
  endfunction

  task automatic test_stats_clear_traffic();
    kfec_tb_queue sq;
    kfec_tb_job jobs[$];
    int unsigned trials = long_run ? 60 : 24;
    env.configure_queue(0, 5, 4);
    env.enable_queue(0);
    sq = env.queues[0];
    env.axi.reset_counters();
    env.axi.cfg.write_latency_min = 4;
    env.axi.cfg.write_latency_max = 30;
    measure_run_latency();
    env.start_service();
    for (int unsigned trial = 0; trial < trials; trial++) begin
      stat_op_t op;
      bit [31:0] base[KFEC_REF_NUM_STATS];
      int unsigned first_job = jobs.size();
      int unsigned count;
      int unsigned tail_before;
      int unsigned tail_after;
      int unsigned burst = rng.range(2, 6);
      longint unsigned write_response;

      // KNOWN START, NO TRAFFIC
      for (int unsigned i = 0; i < KFEC_REF_NUM_STATS; i++) begin
        base[i] = rng.chance(20) ? 32'hffff_fff0 + 32'(rng.range(0, 15)) : 32'(rng.range(0, 5000));
        env.reg_write(stat_reg(0, i), base[i]);
      end

      // A BURST OF SHORT JOBS ON QUEUE 0 ONLY, SO THE N-TH ENTRY RESPONSE IS THE N-TH JOB'S
      for (int unsigned n = 0; n < burst; n++) begin
        kfec_tb_job job;
        case (rng.range(0, 9))
          0: job = invalid_job();
          1, 2: job = cc_decode(1);
          3: job = env.decode_job(turbo_desc(16, 24, KFEC_REF_CRC24A, 0, rng.range(40, 140), 0, 0,
                                             rng.range(1, 32), et_flags(ET_CRC), rng.range(1, 4)),
                                  rng.chance(50) ? LLR_NOISELESS : LLR_ZERO);
          default: job = cc_block(rng.range(16, 64), rng.range(8, 120));
        endcase
        jobs.push_back(job);
        env.submit(0, job, n + 1 == burst);
      end

      // Every other write is timed against the response of a pending entry, which the
      // memory model gives at its due cycle.
      if (trial % 2 == 1) begin
        int unsigned lead = rng.range(0, 7);
        for (int unsigned waited = 0; waited < 20_000
             && env.axi.b_queue[WR_CLIENT_CQE].size() == 0; waited++)
          env.cycles(1);
        if (env.axi.b_queue[WR_CLIENT_CQE].size() != 0) begin
          longint unsigned due = env.axi.b_queue[WR_CLIENT_CQE][0].ready_cycle;
          while (env.now() + lead < due) env.cycles(1);
        end
      end else begin
        env.cycles(rng.range(0, 400));
      end

      // BRACKETED WRITE OR CLEAR
      negedge_wait();
      raw_read(queue_reg(0, Q_CQ_TAIL));
      count = env.axi.cqe_response_cycles.size();
      tail_before = absolute_tail(access_data[7:0], count, sq.cq_size());
      negedge_wait();
      if (rng.chance(35)) begin
        op.mask = 5'b11111;
        op.value = 0;
        raw_write(queue_reg(0, Q_STAT_CLEAR), 32'h1);
      end else begin
        int unsigned index = rng.range(0, KFEC_REF_NUM_STATS - 1);
        op.mask = 1 << index;
        op.value = rng.chance(20) ? 32'hffff_fff0 + 32'(rng.range(0, 15)) : 32'(rng.range(0, 1000));
        raw_write(stat_reg(0, index), op.value);
      end
      kfec_tb_log::check(access_resp == AXI_RESP_OKAY, "statistics write during traffic refused");
      write_response = access_response_cycle;
      negedge_wait();
      raw_read(queue_reg(0, Q_CQ_TAIL));
      count = env.axi.cqe_response_cycles.size();
      tail_after = absolute_tail(access_data[7:0], count, sq.cq_size());
      op.first_cut = tail_before;
      op.last_cut = tail_after;
      for (int unsigned n = tail_before; n < tail_after; n++) begin
        if (env.axi.cqe_response_cycles[n] + 1 >= write_response) begin
          op.last_cut = n;
          break;
        end
      end
      if (op.first_cut < first_job) op.first_cut = first_job;
      if (op.last_cut < op.first_cut) op.last_cut = op.first_cut;
      env.wait_done();

      // EXPECTED VALUES
      for (int unsigned i = 0; i < KFEC_REF_NUM_STATS; i++) begin
        bit [31:0] candidates[$];
        bit [31:0] value;
        int unsigned first_cut = first_job;
        int unsigned last_cut = first_job;
        bit [31:0] start_value = base[i];
        if (op.mask[i]) begin
          first_cut = op.first_cut;
          last_cut = op.last_cut;
          start_value = op.value;
        end
        for (int unsigned cut = first_cut; cut <= last_cut; cut++) begin
          bit [31:0] sum = start_value;
          for (int unsigned n = cut; n < jobs.size(); n++) begin
            longint unsigned step[KFEC_REF_NUM_STATS];
            step_of(jobs[n], 0, step);
            sum = kfec_ref_stats::add(sum, step[i]);
          end
          candidates.push_back(sum);
        end
        env.reg_read(stat_reg(0, i), value);
        kfec_tb_log::check(among(value, candidates),
                           $sformatf("trial %0d: %s reads %0d, expected one of %p", trial,
                                     kfec_ref_stats::name_of(i), value, candidates));
        if (op.mask[i] && candidates.size() > 1)
          kfec_tb_log::info($sformatf("trial %0d: %s reads %0d, one of %p (%0d jobs ambiguous)", trial,
                                      kfec_ref_stats::name_of(i), value, candidates,
                                      op.last_cut - op.first_cut));
      end
      if (op.first_cut == op.last_cut) exact_ops++;
      else ambiguous_ops++;
    end
    env.stop_service();
    kfec_tb_log::check(env.axi.cqe_response_cycles.size() == jobs.size(),
                       $sformatf("%0d entry responses for %0d jobs", env.axi.cqe_response_cycles.size(),
                                 jobs.size()));
    foreach (jobs[n]) begin
      kfec_tb_log::check(jobs[n].done && jobs[n].status == predicted_status(jobs[n]),
                         $sformatf("%s completed %s", jobs[n].describe(), status_name(jobs[n].status)));
    end
    kfec_tb_log::info($sformatf("%0d writes and clears during traffic: %0d with an exact outcome, %0d with ambiguous jobs",
                                trials, exact_ops, ambiguous_ops));
    kfec_tb_log::check(exact_ops != 0 && ambiguous_ops != 0,
                       "writes and clears did not give both exact and ambiguous outcomes");
    env.check_quiet();
  endtask

  // RESERVED OFFSETS AND ACCESS TYPES
  task automatic test_stats_regs();
    bit [31:0] value;
    bit [31:0] written[NUM_QUEUES][KFEC_REF_NUM_STATS];
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      for (bit [11:0] offset = Q_RESERVED_FIRST; offset <= Q_RESERVED_LAST; offset += 4) begin
        env.reg_read(queue_reg(q, offset), value, AXI_RESP_SLVERR);
        kfec_tb_log::check(value == 0, $sformatf("reserved %03h reads %08h", queue_reg(q, offset), value));
        env.reg_write(queue_reg(q, offset), rng.word32(), AXI_RESP_SLVERR);
        env.reg_read(queue_reg(q, offset), value, AXI_RESP_SLVERR);
        kfec_tb_log::check(value == 0, $sformatf("reserved %03h reads %08h after a write",
                                                 queue_reg(q, offset), value));
      end
      env.reg_expect(queue_reg(q, Q_STAT_CLEAR), 0, '1, "STAT_CLEAR reads zero");

      // Every counter loads what is written, in any state.
      for (int unsigned i = 0; i < KFEC_REF_NUM_STATS; i++) begin
        written[q][i] = rng.word32();
        env.reg_write(stat_reg(q, i), written[q][i]);
        env.reg_expect(stat_reg(q, i), written[q][i], '1, "counter read back");
        env.reg_write(stat_reg(q, i), ~written[q][i], AXI_RESP_SLVERR, 4'b0111);
        env.reg_expect(stat_reg(q, i), written[q][i], '1, "counter after a partial strobe");
      end
      env.reg_write(queue_reg(q, Q_STAT_CLEAR), 32'h0);
      for (int unsigned i = 0; i < KFEC_REF_NUM_STATS; i++)
        env.reg_expect(stat_reg(q, i), written[q][i], '1, "counter after writing 0 to STAT_CLEAR");
    end
    env.reg_write(queue_reg(1, Q_STAT_CLEAR), 32'hffff_fffe);
    for (int unsigned i = 0; i < KFEC_REF_NUM_STATS; i++)
      env.reg_expect(stat_reg(1, i), written[1][i], '1, "counter after writing only bits 31:1 of STAT_CLEAR");
    env.configure_queue(3, rng.range(1, 8), rng.range(1, 8));
    for (int unsigned i = 0; i < KFEC_REF_NUM_STATS; i++)
      env.reg_expect(stat_reg(3, i), written[3][i], '1, "counter after new ring registers");
    env.reg_write(queue_reg(2, Q_STAT_CLEAR), 32'h1);
    for (int unsigned q = 0; q < NUM_QUEUES; q++)
      for (int unsigned i = 0; i < KFEC_REF_NUM_STATS; i++)
        env.reg_expect(stat_reg(q, i), (q == 2) ? 0 : written[q][i], '1, "counter after clearing queue 2");
    env.setup(1, 3, 3);
    env.reg_write(stat_reg(0, KFEC_REF_STAT_HALF_ITERS), 32'h1234_5678);
    env.reg_expect(stat_reg(0, KFEC_REF_STAT_HALF_ITERS), 32'h1234_5678, '1,
                   "counter written while the queue is ENABLED");

    // ACCESS IN THE FIRST CYCLE AFTER RESET
    for (int unsigned round = 0; round < 3; round++) begin
      bit [31:0] first_value;
      bit [1:0] first_resp;
      bit [1:0] write_resp;
      int unsigned q = rng.range(0, 3);
      int unsigned index = rng.range(0, KFEC_REF_NUM_STATS - 1);
      int unsigned other = (index + 1) % KFEC_REF_NUM_STATS;
      for (int unsigned i = 0; i < KFEC_REF_NUM_STATS; i++) env.reg_write(stat_reg(q, i), rng.word32() | 1);
      env.regs.max_delay = 0;
      env.apply_reset(rng.range(2, 20));
      fork
        env.regs.read(stat_reg(q, index), first_value, first_resp);
        env.regs.write(stat_reg(q, other), 32'h0000_abcd, write_resp);
      join
      kfec_tb_log::check(first_resp == AXI_RESP_OKAY && first_value == 0,
                         $sformatf("queue %0d %s read in the first cycle after reset: %08h, response %0d",
                                   q, kfec_ref_stats::name_of(index), first_value, first_resp));
      kfec_tb_log::check(write_resp == AXI_RESP_OKAY,
                         "statistics write in the first cycle after reset refused");
      for (int unsigned i = 0; i < KFEC_REF_NUM_STATS; i++)
        env.reg_expect(stat_reg(q, i), (i == other) ? 32'h0000_abcd : 0, '1,
                       "counter after reset and a write in its first cycle");
      env.reg_write(stat_reg(q, other), 0);
    end
    env.setup(1, 3, 3);
    env.start_service();
    submit_counted(0, cc_block(rng.range(16, 512)));
    env.wait_done();
    env.stop_service();
    account_done();
    check_stats(0, "one job after the resets");
    env.check_quiet();
  endtask

  // RESET IN MID-TRAFFIC
  task automatic test_stats_reset();
    for (int unsigned round = 0; round < (long_run ? 6 : 3); round++) begin
      bit [31:0] first_value;
      bit [1:0] first_resp;
      int unsigned q = rng.range(0, 3);
      int unsigned completed = env.jobs_completed;
      env.setup(4, 3, 3);
      stress(1, 0);
      env.start_service();
      repeat (rng.range(10, 20)) submit_counted(rng.range(0, 3), rng.chance(50) ? cc_block(rng.range(16, 512))
                                                                               : turbo_block(rng.range(0, 120)));
      while (env.jobs_completed < completed + 4) env.cycles(16);
      env.cycles(rng.range(0, 500));
      env.regs.max_delay = 0;
      env.apply_reset(rng.range(2, 20));
      env.regs.read(stat_reg(q, KFEC_REF_STAT_JOBS), first_value, first_resp);
      kfec_tb_log::check(first_resp == AXI_RESP_OKAY && first_value == 0,
                         $sformatf("STAT_JOBS of queue %0d in the first cycle after a reset in traffic: %08h, response %0d",
                                   q, first_value, first_resp));
      for (int unsigned p = 0; p < NUM_QUEUES; p++)
        for (int unsigned i = 0; i < KFEC_REF_NUM_STATS; i++)
          env.reg_expect(stat_reg(p, i), 0, '1, "counter after a reset in traffic");
      accounted.delete();
      foreach (low[p]) clear_model(p);
      env.axi.reset_counters();
    end

    // Counting starts again from zero.
    env.setup(4, 3, 3);
    env.start_service();
    repeat (12) submit_counted(rng.range(0, 3), mixed_job());
    env.wait_done();
    env.stop_service();
    account_done();
    for (int unsigned q = 0; q < NUM_QUEUES; q++) check_stats(q, "traffic after the resets");
    env.check_quiet();
  endtask

  // FAILED COMPLETION WRITE
  // The third entry of queue 1 cannot be written, so the queue stops in ERROR and drops its
  // later jobs. Neither the failed entry nor a dropped job is counted.
  task automatic test_stats_cqe_error();
    kfec_tb_queue sq;
    longint unsigned slot;
    int unsigned state;
    int unsigned in_flight;
    int unsigned dropped;
    bit phase;
    env.setup(2, 4, 4);
    sq = env.queues[1];
    env.start_service();
    slot = sq.cq_base + 16 * 2;
    env.axi.inject(slot, slot + 16, 0, 1, AXI_RESP_SLVERR, WR_CLIENT_CQE, 1);
    for (int unsigned n = 0; n < 6; n++) begin
      kfec_tb_job job = (n < 3) ? cc_decode(n == 1)
                                : turbo_block(rng.range(150, k_count() - 1), rng.range(8000, 16000));
      if (n >= 2) job.may_drop = 1;
      env.submit(1, job, n == 5);
      if (n < 2) accounted.push_back(job);
    end
    repeat (4) submit_counted(0, mixed_job());
    env.wait_state(1, QUEUE_ERROR);
    env.reg_write(queue_reg(1, Q_CTRL), 32'h0);
    env.wait_state(1, QUEUE_IDLE);
    env.queue_status(1, state, in_flight, dropped, phase);
    kfec_tb_log::info($sformatf("queue 1 in IDLE after the failed entry, %0d jobs dropped", dropped));
    env.drain(1);
    foreach (sq.pending[i]) env.retire(sq.pending[i]);
    sq.pending.delete();
    env.wait_done();
    env.stop_service();
    account_done();
    check_stats(0, "queue without errors");
    check_stats(1, "after a failed completion write");
    env.axi.clear_error_regions();
  endtask

  // DISPATCH
  task automatic run(string name);
    case (name)
      "stats_counts": test_stats_counts();
      "stats_saturate": test_stats_saturate();
      "stats_clear_traffic": test_stats_clear_traffic();
      "stats_regs": test_stats_regs();
      "stats_reset": test_stats_reset();
      "stats_cqe_error": test_stats_cqe_error();
      default: super.run(name);
    endcase
  endtask
endclass
