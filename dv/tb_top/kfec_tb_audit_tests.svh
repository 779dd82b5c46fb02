// AUDIT TESTS
class kfec_tb_audit_tests extends kfec_tb_stats_tests;
  localparam int unsigned FETCH_DEPTH = 3;  // dispatched jobs the descriptor fetch holds

  function new(kfec_tb_env env, longint unsigned seed);
    super.new(env, seed);
  endfunction

  // HELPERS
  task automatic read_in_flight(output int unsigned counts[NUM_QUEUES], output int unsigned total);
    int unsigned state;
    int unsigned dropped;
    bit phase;
    total = 0;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      env.queue_status(q, state, counts[q], dropped, phase);
      total += counts[q];
    end
  endtask

  // Marks the queue's pending jobs as free to complete ABORTED, except the one given.
  function int mark_abortable(int unsigned q, kfec_tb_job keep = null);
    kfec_tb_queue sq = env.queues[q];
    int group = env.abort_groups++;
    foreach (sq.pending[i]) begin
      if (sq.pending[i] == keep) continue;
      sq.pending[i].may_abort = 1;
      sq.pending[i].abort_group = group;
    end
    return group;
  endfunction

  // After an abort: waits for IDLE, takes the entries, and clears the abort marks of jobs
  // still in the SQ, which must run normally after the next enable.
  task automatic settle_abort(int unsigned q);
    kfec_tb_queue sq = env.queues[q];
    env.wait_state(q, QUEUE_IDLE);
    env.refresh_sq_head(q);
    env.drain(q);
    for (int i = sq.pending.size() - 1; i >= 0; i--) begin
      kfec_tb_job job = sq.pending[i];
      int unsigned position = (job.sq_index - sq.sq_head_seen) & (sq.sq_size() - 1);
      if (position >= sq.sq_used()) begin
        kfec_tb_log::error($sformatf("%s dispatched but not completed when the queue reached IDLE after the abort",
                                     job.describe()));
        env.retire(job);
        sq.pending.delete(i);
      end else begin
        job.may_abort = 0;
      end
    end
    env.enable_queue(q);
  endtask

  // A turbo decode descriptor with C = 16: C- blocks of K- and the rest of K+, F filler
  // bits, a 24-bit TB CRC, and E from K + 4 so that noiseless LLRs return the data.
  function kfec_ref_desc sixteen_blocks(int unsigned opcode, int unsigned k_plus,
                                        int unsigned k_minus, int unsigned c_minus,
                                        int unsigned filler);
    int unsigned b = (16 - c_minus) * k_plus + c_minus * k_minus - 16 * CB_CRC_LEN - filler;
    kfec_ref_desc d = kfec_ref_desc_builder::build(opcode, b - 24, 24, KFEC_REF_CRC24A, 0, 0, 0, 0,
                                                   rng.range(1, 32), et_flags(ET_CRC),
                                                   rng.range(2, 8), 0, 0, 0);
    d.c = 16;
    d.c_minus = c_minus;
    d.filler = filler;
    d.k_plus = k_plus;
    kfec_ref_desc_builder::lookup(k_plus, d.f1_plus, d.f2_plus);
    d.k_minus = k_minus;
    if (c_minus > 0) kfec_ref_desc_builder::lookup(k_minus, d.f1_minus, d.f2_minus);
    d.e_switch = rng.range(0, 16);
    d.e0 = rng.range(k_plus + 4, 3 * k_plus + 12);
    d.e1 = rng.range(k_plus + 4, 3 * k_plus + 12);
    return d;
  endfunction

  // Reserved bytes and the fields that the opcode and this descriptor do not use get
  // random values. The CRC early-termination and combine flags stay as they were.
  function void scramble_unused(kfec_ref_desc d);
    d.reserved_3 = rng.range(0, 255);
    d.reserved_19 = rng.range(0, 255);
    d.reserved_39 = rng.range(0, 255);
    if (d.e_switch == 0) d.e0 = rng.range(0, 65535);
    if (d.e_switch >= d.c) d.e1 = rng.range(0, 65535);
    if (d.opcode == KFEC_REF_OP_TURBO_DEC || d.opcode == KFEC_REF_OP_TURBO_ENC) begin
      if (d.c_minus == 0) begin
        d.k_minus = rng.range(0, 65535);
        d.f1_minus = rng.range(0, 65535);
        d.f2_minus = rng.range(0, 65535);
      end
    end else begin
      d.rv = rng.range(0, 255);
      d.max_iter = rng.range(0, 255);
      d.k_minus = rng.range(0, 65535);
      d.f1_plus = rng.range(0, 65535);
      d.f2_plus = rng.range(0, 65535);
      d.f1_minus = rng.range(0, 65535);
      d.f2_minus = rng.range(0, 65535);
      // Early termination is a turbo field, so a convolutional decode ignores even mode 3.
      d.flags = d.flags | (32'(rng.range(0, 3)) << FLAG_ET_LSB);
    end
    if (d.opcode != KFEC_REF_OP_TURBO_DEC) d.harq_addr = {rng.word32(), rng.word32()};
  endfunction

  // IN-FLIGHT LIMITS
  // With the memory stopped no descriptor is read, so the fetch keeps the jobs it holds and
  // IN_FLIGHT of a lone busy queue stops at three. In traffic the memory is stopped now and
  // then until dispatch settles, and the four queues together never show more than four.
  task automatic test_audit_in_flight();
    int unsigned counts[NUM_QUEUES];
    int unsigned total;
    int unsigned most = 0;
    int unsigned samples = 0;
    env.setup(4, 4, 4);
    env.axi.frozen = 1;
    env.start_service();
    repeat (6) env.submit(0, turbo_block(rng.range(0, 40), rng.range(100, 400)));
    env.cycles(300);
    read_in_flight(counts, total);
    kfec_tb_log::check(counts[0] == FETCH_DEPTH,
                       $sformatf("queue 0 IN_FLIGHT %0d with six descriptors and the memory stopped, expected %0d",
                                 counts[0], FETCH_DEPTH));
    env.reg_expect(queue_reg(0, Q_SQ_HEAD), 0, 32'hff, "SQ_HEAD before any descriptor is read");
    env.axi.frozen = 0;

    stress(1, 0);
    repeat (28) begin
      int unsigned q = rng.range(0, 3);
      case (rng.range(0, 3))
        0: env.submit(q, cc_block(rng.range(16, 512)));
        1: env.submit(q, turbo_block(rng.range(0, 100), rng.range(40, 2000)));
        default:
        env.submit(q, env.make_decode(1, rng.range(40, 1000), 0, 0, 0, rng.range(1200, 3000), 0, 0,
                                      rng.range(1, 32), et_flags(ET_HARD), rng.range(1, 3)));
      endcase
    end
    while (env.outstanding() != 0 && samples < 40) begin
      env.cycles(rng.range(50, 1500));
      env.axi.frozen = 1;
      env.cycles(200);
      read_in_flight(counts, total);
      env.axi.frozen = 0;
      samples++;
      if (total > most) most = total;
      kfec_tb_log::check(total <= NUM_TAGS,
                         $sformatf("IN_FLIGHT %0d/%0d/%0d/%0d, %0d jobs in flight in the block",
                                   counts[0], counts[1], counts[2], counts[3], total));
    end
    kfec_tb_log::info($sformatf("%0d samples with the memory stopped, at most %0d jobs in flight",
                                samples, most));
    kfec_tb_log::check(most >= 1, "no job in flight in any sample");
    env.wait_done();
    env.stop_service();
    env.check_quiet();
  endtask

  // BUS ERROR AND ABORT OF ONE JOB
  // The abort lands either while the job's failing write still waits for its response, or
  // just after a failing read or write response. Either way the job completes BUS_ERROR.
  task automatic wait_error_response(bit is_write, bit [1:0] id, output bit seen);
    seen = 0;
    for (int unsigned waited = 0; waited < 400_000 && !seen; waited++) begin
      @(posedge env.vsys.clk_i);
      if (is_write)
        seen = env.vaxi.bvalid && env.vaxi.bready && env.vaxi.bid == id
            && env.vaxi.bresp != AXI_RESP_OKAY;
      else
        seen = env.vaxi.rvalid && env.vaxi.rready && env.vaxi.rid == id
            && env.vaxi.rresp != AXI_RESP_OKAY;
    end
  endtask

  task automatic test_audit_abort_bus_error();
    int unsigned landed_open = 0;
    env.setup(2, 4, 4);
    env.start_service();
    for (int unsigned trial = 0; trial < 6; trial++) begin
      int unsigned kind = trial % 3;
      kfec_tb_job target;
      bit seen = 0;
      bit [31:0] value;
      int unsigned errors_before = env.axi.error_events.size();
      int unsigned tail_before = env.queues[0].cq_seen;
      env.axi.clear_error_regions();
      env.axi.cfg = new();
      env.axi.cfg.reorder = 0;
      if (kind == 0) begin
        env.axi.cfg.write_response_delay = 1;
        env.axi.cfg.write_response_delay_min = 300;
        env.axi.cfg.write_response_delay_max = 600;
      end else begin
        env.axi.cfg.read_latency_min = 60;
        env.axi.cfg.read_latency_max = 160;
        env.axi.cfg.write_latency_min = 60;
        env.axi.cfg.write_latency_max = 160;
      end

      // TARGET AND JOBS BEHIND IT
      if (kind == 1) begin
        target = env.make_decode(1, 1000, 24, KFEC_REF_CRC24A, 0, 3000, 0, 0, rng.range(1, 32),
                                 et_flags(ET_OFF), 1);
        env.axi.inject(target.input_addr + target.input_len / 2,
                       target.input_addr + target.input_len / 2 + 1, 1, 0,
                       rng.chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR, RD_CLIENT_LLR, 1);
      end else begin
        target = env.make_encode(1, rng.range(500, 2000), 24, KFEC_REF_CRC24A, 0,
                                 rng.range(12000, 20000), 0, 0, rng.range(1, 32));
        env.axi.inject(target.output_addr + target.output_len / 3,
                       target.output_addr + target.output_len / 3 + 1, 0, 1,
                       rng.chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR, WR_CLIENT_CODED, 1);
      end
      target.expect_bus_error = 1;
      env.submit(0, target, 0);
      repeat (2) env.submit(0, turbo_block(rng.range(0, 60), rng.range(100, 1000)), 0);
      env.submit(1, cc_block(rng.range(16, 512)));
      env.doorbell(0);

      // ABORT AGAINST THE ERROR
      if (kind == 0) begin
        for (int unsigned waited = 0; waited < 400_000; waited++) begin
          if (env.axi.error_events.size() > errors_before) break;
          env.cycles(1);
        end
        seen = env.axi.error_events.size() > errors_before;
      end else begin
        wait_error_response(kind == 2, (kind == 1) ? 2'(RD_CLIENT_LLR) : 2'(WR_CLIENT_CODED), seen);
      end
      kfec_tb_log::check(seen, $sformatf("trial %0d: the injected error never came", trial));
      void'(mark_abortable(0, target));
      env.reg_write(queue_reg(0, Q_CTRL), 32'h2);
      // The target is the oldest job, so an unchanged CQ_TAIL read after the abort's response
      // shows that the abort met it before its entry was written.
      env.reg_read(queue_reg(0, Q_CQ_TAIL), value);
      if (value[7:0] == 8'(tail_before)) landed_open++;
      settle_abort(0);
      kfec_tb_log::info($sformatf("trial %0d: queue 0 so far %0d BUS_ERROR, %0d ABORTED, %0d OK", trial,
                                  env.queues[0].statuses[KFEC_REF_STATUS_BUS_ERROR],
                                  env.queues[0].statuses[KFEC_REF_STATUS_ABORTED],
                                  env.queues[0].statuses[KFEC_REF_STATUS_OK]));
      env.wait_done();
      kfec_tb_log::check(target.done && target.status == KFEC_REF_STATUS_BUS_ERROR,
                         $sformatf("trial %0d (%s): %s %s, expected BUS_ERROR", trial,
                                   pick(kind == 0, "abort before the error response",
                                        pick(kind == 1, "abort after a read error",
                                             "abort after a write error")),
                                   target.describe(),
                                   target.done ? {"completed ", status_name(target.status)}
                                               : "did not complete"));
      check_error_regs(0, (kind == 1) ? ERR_KIND_READ : ERR_KIND_WRITE, target.sq_index);
      env.reg_read(REG_IRQ_STATUS, value);
      kfec_tb_log::check(value[4], $sformatf("IRQ_STATUS %08h: no Q_ERROR after the bus error", value));
      env.reg_write(REG_IRQ_STATUS, 32'hff);
    end
    kfec_tb_log::info($sformatf("%0d of 6 aborts landed before the failing job's entry",
                                landed_open));
    kfec_tb_log::check(landed_open >= 4, "too few aborts landed before the failing job's entry");
    env.stop_service();
    env.check_quiet();
  endtask

  // HARQ BYTES OUTSIDE THE SOFT RANGE
  // Combine jobs start from HARQ regions that software filled with random bytes, so most
  // bytes lie outside [-32, 31] and must saturate when read. The regions written back are
  // held against the model and must hold only values in range, with zero padding.
  function void check_harq_region(kfec_tb_job job);
    longint unsigned base = job.harq_addr;
    int unsigned out_of_range = 0;
    int unsigned pad_nonzero = 0;
    for (int unsigned r = 0; r < job.desc.c; r++) begin
      int unsigned k = job.desc.k_of(r);
      int unsigned used = 3 * k + TAIL_LLRS;
      int unsigned padded = kfec_ref_util::pad8(used);
      for (int unsigned i = 0; i < padded; i++) begin
        byte value = byte'(env.mem.read_byte(base + i));
        if (i < used && (value < -32 || value > 31)) out_of_range++;
        if (i >= used && value != 0) pad_nonzero++;
      end
      base += padded;
    end
    kfec_tb_log::check(out_of_range == 0 && pad_nonzero == 0,
                       $sformatf("HARQ region of %s: %0d values outside [-32, 31], %0d padding bytes not zero",
                                 job.describe(), out_of_range, pad_nonzero));
  endfunction

  task automatic test_audit_harq_saturate();
    kfec_tb_job jobs[$];
    int unsigned wild = 0;
    env.setup(2, 3, 3);
    stress(1, 0);
    env.start_service();
    for (int unsigned n = 0; n < 10; n++) begin
      int unsigned a = (n < 4) ? rng.range(1, 16) : ((n < 8) ? rng.range(17, 1500)
                                                             : rng.range(6200, 9000));
      int unsigned l_tb = (a + 24 <= 40 || rng.chance(70)) ? 24 : 0;
      kfec_ref_desc probe = turbo_desc(a, l_tb, KFEC_REF_CRC24A, 0, 0, 0, 0, 1, 0, 1);
      int unsigned k = probe.k_plus;
      int unsigned source = rng.chance(50) ? LLR_CHANNEL : LLR_RANDOM;
      kfec_ref_desc d = turbo_desc(a, l_tb, KFEC_REF_CRC24A, rng.range(1, 3 * k + 12),
                                   rng.range(1, 3 * k + 12), rng.range(0, probe.c),
                                   rng.range(0, 3), rng.range(1, 32), 0, rng.range(1, 3));
      kfec_tb_job job;
      d.flags = et_flags((l_tb == 24 || d.c > 1) && rng.chance(50) ? ET_CRC : ET_HARD, 1);
      job = env.decode_job(d, source, 31, 0.1 * rng.range(0, 30));
      foreach (job.harq_background[i])
        if (i >= GUARD_BYTES && i < GUARD_BYTES + job.harq_len
            && (byte'(job.harq_background[i]) < -32 || byte'(job.harq_background[i]) > 31))
          wild++;
      job.harq_shared = 1;
      jobs.push_back(job);
      env.submit(rng.range(0, 1), job);
    end
    kfec_tb_log::info($sformatf("%0d HARQ bytes outside [-32, 31] before the combine", wild));
    kfec_tb_log::check(wild > 1000, "too few HARQ bytes outside the soft range");
    env.wait_done();
    env.stop_service();
    env.check_quiet();
    foreach (jobs[i]) begin
      kfec_tb_job job = jobs[i];
      if (!(job.status == KFEC_REF_STATUS_OK || job.status == KFEC_REF_STATUS_CRC_FAIL)) begin
        kfec_tb_log::error($sformatf("%s completed %s", job.describe(), status_name(job.status)));
        continue;
      end
      void'(env.compare_range(job, job.harq_addr, job.model.harq_out_bytes, "HARQ buffer"));
      env.check_harq_guards(job);
      check_harq_region(job);
    end
  endtask

  // SMALLEST E OF THE NOISELESS INVARIANT
  // Every K of the table at rv 0 with E = K + 4 exactly, which selects only the systematic
  // stream and its four tail bits. The data must come back. +part=0 and +part=1 take the
  // even and the odd rows.
  task automatic test_audit_min_e();
    int part = -1;
    void'($value$plusargs("part=%d", part));
    env.setup(4, 4, 4);
    stress();
    env.start_service();
    for (int unsigned i = 0; i < k_count(); i++) begin
      int unsigned k = k_at(i);
      int unsigned l_tb;
      bit [23:0] poly;
      kfec_ref_desc d;
      kfec_tb_job job;
      if (part >= 0 && i % 2 != part) continue;
      random_tb_crc(k, l_tb, poly);
      d = turbo_desc(k - l_tb, l_tb, poly, 0, k + 4, 0, 0, rng.range(1, 32), 0, 1);
      d.flags = et_flags(rng.chance(50) ? ET_OFF : ET_HARD);
      d.max_iter = (d.et_mode() == ET_OFF) ? 1 : 2;
      kfec_tb_log::check(d.c == 1 && d.k_plus == k && d.filler == 0 && d.e1 == k + 4,
                         $sformatf("K %0d descriptor: %s", k, d.to_string()));
      job = clean_job(d, clean_source());
      kfec_tb_log::check(job.expect_sent, $sformatf("K %0d job does not expect the data back", k));
      job.light = 1;
      env.submit(rng.range(0, 3), job);
    end
    finish();
  endtask

  // SIXTEEN CODE BLOCKS
  // The largest C, encoded and decoded: blocks of 408 and 416 bits with filler, and blocks of
  // 6,144 bits. Noiseless decodes must return the data with cb_count 16.
  task automatic test_audit_c16();
    kfec_tb_job jobs[$];
    env.wait_limit = 3_000_000;
    env.setup(2, 3, 3);
    stress(1, 0);
    env.start_service();
    for (int unsigned n = 0; n < 4; n++) begin
      kfec_ref_desc d;
      kfec_tb_job job;
      case (n)
        0: d = sixteen_blocks(KFEC_REF_OP_TURBO_DEC, 416, 0, 0, 0);
        1: d = sixteen_blocks(KFEC_REF_OP_TURBO_DEC, 416, 408, rng.range(1, 15), rng.range(1, 63));
        2: d = sixteen_blocks(KFEC_REF_OP_TURBO_DEC, 6144, 6080, rng.range(1, 8), rng.range(0, 63));
        default: d = sixteen_blocks(KFEC_REF_OP_TURBO_DEC, 6144, 0, 0, 0);
      endcase
      kfec_tb_log::check(d.validate() == CHECK_PASS,
                         $sformatf("sixteen-block descriptor invalid (%s): %s",
                                   kfec_ref_check_text(d.validate()), d.to_string()));
      job = clean_job(d, clean_source());
      kfec_tb_log::check(job.expect_sent, "sixteen-block decode does not expect the data back");
      kfec_tb_log::check(job.model.cqe.cb_count == 16,
                         $sformatf("model cb_count %0d", job.model.cqe.cb_count));
      jobs.push_back(job);
      env.submit(n % 2, job);
      d = d.copy();
      d.opcode = KFEC_REF_OP_TURBO_ENC;
      if (n < 2) d.e1 = rng.range(1, E_MAX);
      env.submit(n % 2, env.prepare(d));
    end
    finish();
    foreach (jobs[i])
      kfec_tb_log::check(jobs[i].done && jobs[i].cqe_bytes.size() == 16
                         && jobs[i].cqe_bytes[11] == 16,
                         $sformatf("sixteen-block job %0d: cb_count %0d", i,
                                   jobs[i].cqe_bytes.size() == 16 ? jobs[i].cqe_bytes[11] : 0));
  endtask

  // IGNORED DESCRIPTOR FIELDS
  // Decode jobs whose reserved bytes and unused fields carry random values, turbo and
  // convolutional. Clean rv 0 inputs with E of at least K + 4 must return the data, and
  // every job must match the model run on the same bytes.
  task automatic test_audit_ignored_fields();
    env.setup(2, 4, 4);
    stress(1, 0);
    env.start_service();
    for (int unsigned n = 0; n < 16; n++) begin
      kfec_ref_desc d;
      kfec_tb_job job;
      if (n % 2 == 0) begin
        int unsigned a = (n % 4 == 0) ? rng.range(16, 2000) : rng.range(6200, 9000);
        kfec_ref_desc probe = turbo_desc(a, 24, KFEC_REF_CRC24A, 0, 0, 0, 0, 1, 0, 1);
        int unsigned k = probe.k_plus;
        d = turbo_desc(a, 24, KFEC_REF_CRC24A, rng.range(k + 4, 3 * k + 12),
                       rng.range(k + 4, 3 * k + 12), rng.chance(50) ? 0 : rng.range(1, 255), 0,
                       rng.range(1, 32), et_flags(rng.chance(50) ? ET_CRC : ET_HARD),
                       rng.range(1, 4));
        if (d.e_switch > d.c && rng.chance(50)) d.e_switch = d.c;
      end else begin
        int unsigned k = rng.range(16, 512);
        int unsigned l_tb = (k > 24 && rng.chance(50)) ? 24 : ((k > 16) ? 16 : 0);
        d = cc_desc(k, l_tb, (l_tb == 24) ? KFEC_REF_CRC24A : ((l_tb == 16) ? KFEC_REF_CRC16 : 0),
                    rng.range(3 * k, 3 * k + 100), rng.range(1, 32));
        d.e_switch = 0;
      end
      scramble_unused(d);
      kfec_tb_log::check(d.validate() == CHECK_PASS,
                         $sformatf("scrambled descriptor invalid (%s): %s",
                                   kfec_ref_check_text(d.validate()), d.to_string()));
      job = env.decode_job(d, clean_source(), 31);
      job.expect_sent = d.opcode == KFEC_REF_OP_CC_DEC || returns_data(d, LLR_NOISELESS);
      env.submit(rng.range(0, 1), job);
    end
    finish();
  endtask

  // TIGHT RINGS
  // Rings of two entries hold one descriptor and one completion, so every doorbell and every
  // CQ_HEAD write meets the dispatch and credit logic of the next job. Gaps between them are
  // swept from zero cycles up.
  task automatic test_audit_tight_rings();
    int unsigned submitted[2];
    env.configure_queue(0, 1, 1);
    env.configure_queue(1, 2, 1);
    env.enable_queue(0);
    env.enable_queue(1);
    env.poll_interval = 1;
    env.start_service();
    for (int unsigned n = 0; n < 60; n++) begin
      int unsigned q = n % 2;
      env.poll_interval = 1 + n % 8;
      env.submit(q, cc_block(rng.range(16, 48), rng.range(1, 160)));
      submitted[q]++;
      env.cycles(n % 24);
    end
    env.wait_done();
    env.stop_service();
    env.check_quiet();
    for (int unsigned q = 0; q < 2; q++)
      kfec_tb_log::check(env.queues[q].completions == submitted[q],
                         $sformatf("queue %0d: %0d completions for %0d jobs", q,
                                   env.queues[q].completions, submitted[q]));
  endtask

  // FIELD LIMITS
  // A = 1 with and without a TB CRC, a single coded bit with 1 and 32 columns, E = E_MAX on
  // both codes, and convolutional blocks of 16 and 512 bits.
  task automatic test_audit_limits();
    env.setup(2, 4, 4);
    stress(1, 0);
    env.start_service();
    for (int unsigned l_tb = 0; l_tb <= 24; l_tb += 24) begin
      kfec_ref_desc d = turbo_desc(1, l_tb, KFEC_REF_CRC24A, 0, rng.range(44, 132), 0, 0,
                                   rng.range(1, 32), et_flags((l_tb == 24) ? ET_CRC : ET_HARD), 4);
      kfec_tb_job job;
      kfec_tb_log::check(d.k_plus == 40 && d.filler == 40 - 1 - l_tb,
                         $sformatf("A = 1 descriptor: %s", d.to_string()));
      job = clean_job(d, clean_source());
      kfec_tb_log::check(job.expect_sent, "A = 1 decode does not expect the data back");
      env.submit(0, job);
      env.submit(1, env.make_encode(1, 1, l_tb, KFEC_REF_CRC24A, 0, rng.range(1, 200), 0,
                                    rng.range(0, 3), rng.range(1, 32)));
    end
    foreach (turbo_ks[i]) begin
      if (i != 0 && i != k_count() - 1) continue;
      for (int unsigned cols = 1; cols <= COLS_MAX; cols += COLS_MAX - 1) begin
        int unsigned k = k_at(i);
        env.submit(0, env.make_encode(1, k - 24, 24, KFEC_REF_CRC24A, 0, 1, 0, rng.range(0, 3),
                                      cols));
        env.submit(1, env.make_decode(1, k - 24, 24, KFEC_REF_CRC24A, 0, 1, 0, rng.range(0, 3),
                                      cols, et_flags(ET_OFF), 1));
      end
      env.submit(0, env.make_encode(1, k_at(i) - 24, 24, KFEC_REF_CRC24A, 0, E_MAX, 0,
                                    rng.range(0, 3), rng.range(1, 32)));
    end
    for (int unsigned k = CC_K_MIN; k <= CC_K_MAX; k += CC_K_MAX - CC_K_MIN) begin
      int unsigned l_tb = (k == CC_K_MIN) ? 0 : 24;
      bit [23:0] poly = (l_tb == 24) ? KFEC_REF_CRC24A : 24'h0;
      env.submit(0, env.make_encode(0, k - l_tb, l_tb, poly, 0, E_MAX, 0, 0, rng.range(1, 32)));
      env.submit(1, env.make_encode(0, k - l_tb, l_tb, poly, 0, 1, 0, 0, 32));
      env.submit(0, env.make_decode(0, k - l_tb, l_tb, poly, 0, E_MAX, 0, 0, rng.range(1, 32), 0,
                                    1));
      env.submit(1, env.make_decode(0, k - l_tb, l_tb, poly, 0, 1, 0, 0, 1, 0, 1));
    end
    finish();
  endtask

  // REQUEST WITHDRAWN BEFORE THE ANSWER
  // The protocol does not allow it, and the interface specification says such a request is
  // denied: QDENY rises, falls again once the request has gone, and QACCEPTn never falls.
  // The idle answer time is measured first. A withdrawal is held to the rule only when the
  // synchronized rise can reach the controller before that answer, four edges ahead, and
  // always on a busy block. The testbench's protocol checkers rightly flag the withdrawal,
  // so assertions are off from the withdrawal until the channel is back in RUN.
  task automatic test_audit_q_withdraw();
    int unsigned idle_edges;
    int unsigned withdrawn = 0;
    int unsigned held = 0;
    int unsigned answered_first = 0;
    env.setup(2, 3, 3);
    q_drop(1, 0);
    kfec_tb_log::check(last_accepted, "request on an idle block not accepted");
    idle_edges = last_edges;
    q_hold(2);
    q_raise();
    kfec_tb_log::info($sformatf("idle request accepted after %0d edges", idle_edges));

    for (int unsigned trial = 0; trial < 24; trial++) begin
      bit busy = trial >= 12;
      int unsigned delay = 1 + trial % (busy ? 7 : ((idle_edges > 2) ? idle_edges - 1 : 1));
      bit binding = busy || delay + 4 <= idle_edges;
      bit answered = 0;
      bit denied = 0;
      bit accepted = 0;
      bit unknown = 0;
      if (busy) begin
        env.axi.frozen = 1;
        env.submit(0, cc_block(rng.range(16, 64)));
        env.cycles(20);
      end
      negedge_wait(2);
      env.vsys.qreqn = 1'b0;
      for (int unsigned edge_count = 0; edge_count < delay; edge_count++) begin
        @(negedge env.vsys.clk_i);
        if (!env.vsys.qacceptn || env.vsys.qdeny) begin
          answered = 1;
          break;
        end
      end
      if (answered) begin
        answered_first++;
        last_accepted = !env.vsys.qacceptn;
        kfec_tb_log::check(!(busy && last_accepted),
                           $sformatf("trial %0d: busy block accepted", trial));
        q_hold(2);
        q_raise();
      end else begin
        withdrawn++;
        if (binding) held++;
        $assertoff;
        env.vsys.qreqn = 1'b1;
        for (int unsigned edge_count = 0; edge_count < 24; edge_count++) begin
          @(negedge env.vsys.clk_i);
          if ($isunknown({env.vsys.qacceptn, env.vsys.qdeny})) unknown = 1;
          if (!env.vsys.qacceptn) accepted = 1;
          if (env.vsys.qdeny) denied = 1;
        end
        kfec_tb_log::check(env.vsys.qacceptn && !env.vsys.qdeny,
                           $sformatf("trial %0d: channel not back in RUN after the withdrawal", trial));
        $asserton;
        kfec_tb_log::check(!unknown, $sformatf("trial %0d: Q-channel output unknown", trial));
        kfec_tb_log::info($sformatf("trial %0d: %s block, withdrawn after %0d edges: %s", trial,
                                    pick(busy, "busy", "idle"), delay,
                                    pick(accepted, "accepted", pick(denied, "denied", "no answer"))));
        if (binding) begin
          kfec_tb_log::check(!accepted,
                             $sformatf("trial %0d: request withdrawn after %0d edges was accepted",
                                       trial, delay));
          kfec_tb_log::check(denied,
                             $sformatf("trial %0d: request withdrawn after %0d edges was not denied",
                                       trial, delay));
        end
      end
      if (busy) env.axi.frozen = 0;
      env.reg_expect(REG_ID, ID_VALUE, '1, "ID after the request");
      env.wait_done();
    end
    kfec_tb_log::info($sformatf("%0d requests withdrawn before the answer (%0d held to the rule), %0d answered first",
                                withdrawn, held, answered_first));
    kfec_tb_log::check(held >= 8, "too few requests withdrawn early enough to be held to the rule");
    env.start_service();
    env.submit(1, cc_block(rng.range(16, 512)));
    env.wait_done();
    env.stop_service();
    env.check_quiet();
  endtask

  // QPP PAIRS THAT ARE NO PERMUTATION
  // f1 odd and f2 even below K pass the descriptor check even when the pair gives no
  // permutation. The output is then undefined, but the job must complete, write nothing
  // outside its own buffers, and leave the block working. Those entries are taken here
  // rather than by the scoreboard, which would compare the undefined output. With
  // +assertions_off every assertion is off for the whole run, so that the outcome at the
  // ports, and the bit-exact jobs that follow, are seen even where a bound checker assumes
  // a permutation.
  function void bad_pair(int unsigned k, output int unsigned f1, output int unsigned f2);
    for (int unsigned tries = 0; tries < 10_000; tries++) begin
      f1 = 2 * rng.range(0, k / 2 - 1) + 1;
      f2 = 2 * rng.range(0, k / 2 - 1);
      if (!kfec_ref_qpp::is_permutation(kfec_ref_qpp::addresses(k, f1, f2))) return;
    end
    kfec_tb_log::fatal($sformatf("no QPP pair without a permutation found for K %0d", k));
  endfunction

  task automatic take_undefined(int unsigned q, kfec_tb_job job);
    kfec_tb_queue sq = env.queues[q];
    longint unsigned addr = sq.cq_base + 16 * sq.cq_seen;
    longint unsigned start = env.now();
    kfec_ref_bytes_t got;
    int unsigned status;
    while (env.mem.read_byte(addr + 7)[0] != sq.phase && env.now() - start < env.wait_limit)
      env.idle(16);
    kfec_tb_log::check(env.mem.read_byte(addr + 7)[0] == sq.phase,
                       $sformatf("no completion for %s", job.describe()));
    if (env.mem.read_byte(addr + 7)[0] != sq.phase) return;
    kfec_tb_log::check(sq.pending.size() != 0 && sq.pending[0] == job,
                       "job with a bad QPP pair is not the oldest of its queue");
    got = env.mem.read_bytes(addr, 16);
    status = got[6];
    kfec_tb_log::check({got[3], got[2], got[1], got[0]} == job.desc.sw_tag
                       && {got[5], got[4]} == 16'(job.sq_index) && got[11] == job.desc.c
                       && {got[15], got[14], got[13], got[12]} == 0
                       && (status == KFEC_REF_STATUS_OK || status == KFEC_REF_STATUS_CRC_FAIL)
                       && (job.decode()
                           || (status == KFEC_REF_STATUS_OK && got[8] == 0 && got[9] == 0)),
                       $sformatf("entry of %s with a bad QPP pair: status %s, cb_count %0d, tag %08h",
                                 job.describe(), status_name(status), got[11],
                                 {got[3], got[2], got[1], got[0]}));
    env.check_guards(job);
    if (job.harq_len != 0) env.check_harq_guards(job);
    job.done = 1;
    job.status = status;
    void'(sq.pending.pop_front());
    env.retire(job);
    sq.completions++;
    env.jobs_completed++;
    sq.cq_seen = (sq.cq_seen + 1) & (sq.cq_size() - 1);
    if (sq.cq_seen == 0) sq.phase = !sq.phase;
    env.release_cq(q);
  endtask

  task automatic test_audit_bad_qpp();
    int unsigned ks[4] = '{40, 520, 1000, 6144};  // each with an odd prime factor
    if ($test$plusargs("assertions_off")) $assertoff;
    env.setup(2, 3, 3);
    stress(1, 0);
    foreach (ks[i]) begin
      for (int unsigned opcode = KFEC_REF_OP_TURBO_DEC; opcode <= KFEC_REF_OP_TURBO_ENC;
           opcode++) begin
        int unsigned k = ks[i];
        kfec_ref_desc d = kfec_ref_desc_builder::build(opcode, k - 24, 24, KFEC_REF_CRC24A, 0,
                                                       rng.range(k + 4, 3 * k + 12), 0,
                                                       rng.range(0, 3), rng.range(1, 32),
                                                       et_flags(rng.chance(50) ? ET_OFF : ET_HARD),
                                                       rng.range(1, 2), 0, 0, 0);
        kfec_tb_job job;
        d.c = 1;
        d.c_minus = 0;
        d.filler = 0;
        d.k_plus = k;
        bad_pair(k, d.f1_plus, d.f2_plus);
        kfec_tb_log::check(d.validate() == CHECK_PASS,
                           $sformatf("bad-pair descriptor refused by the model: %s", d.to_string()));
        job = env.prepare(d);
        job.light = 1;
        env.submit(0, job);
        take_undefined(0, job);

        // The block still decodes and encodes bit-exactly.
        env.submit(1, turbo_block(rng.range(0, k_count() - 1), rng.range(40, 3000)));
        env.submit(1, env.make_decode(1, 1000, 24, KFEC_REF_CRC24A, 0, 3100, 0, 0, rng.range(1, 32),
                                      et_flags(ET_CRC), 4));
        env.wait_done();
      end
    end
    env.check_quiet();
  endtask

  // BLOCK SIZES OUTSIDE THE QPP TABLE
  // The descriptor check takes any multiple of 8 from 40 to 6,144 with software's f1 and f2.
  // The table holds every such size up to 512, so the sizes here lie above it, each with a
  // pair that is a permutation: f1 odd and prime to K, f2 a multiple of every prime factor
  // of K. Noiseless rv 0 decodes must return the data.
  function int unsigned gcd(int unsigned a, int unsigned b);
    int unsigned remainder;
    while (b != 0) begin
      remainder = a % b;
      a = b;
      b = remainder;
    end
    return a;
  endfunction

  function void good_pair(int unsigned k, output int unsigned f1, output int unsigned f2);
    int unsigned radical = 1;
    int unsigned rest = k;
    for (int unsigned p = 2; p <= rest; p++) begin
      if (rest % p == 0) radical *= p;
      while (rest % p == 0) rest /= p;
    end
    f2 = radical * rng.range(1, (k - 1) / radical);
    do f1 = 2 * rng.range(0, k / 2 - 1) + 1; while (gcd(f1, k) != 1);
  endfunction

  task automatic test_audit_free_k();
    env.setup(2, 3, 3);
    stress(1, 0);
    env.start_service();
    for (int unsigned n = 0; n < 12; n++) begin
      int unsigned k;
      int unsigned l_tb = 24;
      kfec_ref_desc d;
      kfec_tb_job job;
      kfec_ref_ints_t address;
      bit in_table;
      do begin
        k = 8 * ((n < 4) ? rng.range(65, 128)
                         : ((n < 8) ? rng.range(129, 256) : rng.range(257, 768)));
        in_table = 0;
        foreach (turbo_ks[i]) if (turbo_ks[i] == k) in_table = 1;
      end while (in_table);
      d = turbo_desc(k - l_tb, l_tb, KFEC_REF_CRC24A, 0, rng.range(k + 4, 3 * k + 12), 0, 0,
                     rng.range(1, 32), et_flags(ET_CRC), rng.range(1, 4));
      d.c = 1;
      d.c_minus = 0;
      d.filler = 0;
      d.k_plus = k;
      good_pair(k, d.f1_plus, d.f2_plus);
      address = kfec_ref_qpp::addresses(k, d.f1_plus, d.f2_plus);
      kfec_tb_log::check(kfec_ref_qpp::is_permutation(address)
                         && kfec_ref_qpp::is_bank_free(address),
                         $sformatf("K %0d f1 %0d f2 %0d is no contention-free permutation", k,
                                   d.f1_plus, d.f2_plus));
      kfec_tb_log::check(d.validate() == CHECK_PASS,
                         $sformatf("descriptor for K %0d invalid: %s", k, d.to_string()));
      job = clean_job(d, clean_source());
      kfec_tb_log::check(job.expect_sent, $sformatf("K %0d decode does not expect the data back", k));
      env.submit(rng.range(0, 1), job);
      d = d.copy();
      d.opcode = KFEC_REF_OP_TURBO_ENC;
      d.rv = rng.range(0, 3);
      d.e1 = rng.range(1, 3 * k + 100);
      env.submit(rng.range(0, 1), env.prepare(d));
    end
    finish();
  endtask

  // CONTROL WRITES IN EACH STATE
  // ENABLE and ABORT written together in ENABLED abort, and jobs whose descriptors were not
  // yet read complete ABORTED with their own tags. In ERROR, CTRL.ENABLE reads 1 and an
  // ABORT takes the queue through DRAINING to IDLE.
  task automatic test_audit_ctrl_writes();
    kfec_tb_queue sq;
    int unsigned counts[NUM_QUEUES];
    int unsigned total;
    int unsigned state;
    int unsigned in_flight;
    int unsigned dropped;
    bit phase;
    bit [31:0] value;
    longint unsigned slot;
    env.setup(2, 4, 4);
    env.start_service();

    // ENABLE AND ABORT TOGETHER
    sq = env.queues[0];
    env.axi.frozen = 1;
    repeat (5) env.submit(0, turbo_block(rng.range(0, 60), rng.range(100, 1000)));
    env.cycles(300);
    read_in_flight(counts, total);
    kfec_tb_log::check(counts[0] == FETCH_DEPTH, $sformatf("queue 0 IN_FLIGHT %0d, expected %0d",
                                                           counts[0], FETCH_DEPTH));
    void'(mark_abortable(0));
    for (int unsigned i = 0; i < FETCH_DEPTH && i < sq.pending.size(); i++)
      sq.pending[i].expect_abort = 1;
    env.reg_write(queue_reg(0, Q_CTRL), 32'h3);
    env.queue_status(0, state, in_flight, dropped, phase);
    kfec_tb_log::check(state == QUEUE_DRAINING,
                       $sformatf("queue 0 in state %0d after ENABLE and ABORT written together, expected DRAINING",
                                 state));
    env.reg_expect(queue_reg(0, Q_CTRL), 32'h0, 32'h3, "CTRL in DRAINING");
    env.axi.frozen = 0;
    settle_abort(0);
    kfec_tb_log::check(sq.statuses[KFEC_REF_STATUS_ABORTED] == FETCH_DEPTH,
                       $sformatf("%0d entries ABORTED, expected %0d",
                                 sq.statuses[KFEC_REF_STATUS_ABORTED], FETCH_DEPTH));
    env.wait_done();

    // ABORT IN ERROR
    sq = env.queues[1];
    slot = sq.cq_base + 16 * sq.cq_seen;
    env.axi.inject(slot, slot + 16, 0, 1, AXI_RESP_SLVERR, WR_CLIENT_CQE, 1);
    repeat (3) begin
      kfec_tb_job job = turbo_block(rng.range(100, k_count() - 1), rng.range(4000, 12000));
      job.may_drop = 1;
      env.submit(1, job, 0);
    end
    env.doorbell(1);
    env.wait_state(1, QUEUE_ERROR);
    env.reg_expect(queue_reg(1, Q_CTRL), 32'h1, 32'h3, "CTRL.ENABLE in ERROR");
    env.reg_expect(REG_IRQ_STATUS, 32'h20, 32'h20, "Q_ERROR of queue 1 in ERROR");
    env.reg_write(queue_reg(1, Q_CTRL), 32'h2);
    env.queue_status(1, state, in_flight, dropped, phase);
    kfec_tb_log::check(state == QUEUE_DRAINING || state == QUEUE_IDLE,
                       $sformatf("queue 1 in state %0d after ABORT in ERROR", state));
    env.wait_state(1, QUEUE_IDLE);
    env.reg_expect(queue_reg(1, Q_CTRL), 32'h0, 32'h3, "CTRL after the abort in ERROR");
    env.reg_expect(queue_reg(1, Q_CQ_TAIL), sq.cq_seen, 32'hff, "CQ_TAIL after the failed entry");
    env.queue_status(1, state, in_flight, dropped, phase);
    kfec_tb_log::check(in_flight == 0, $sformatf("queue 1: %0d jobs in flight in IDLE", in_flight));
    foreach (sq.pending[i]) env.retire(sq.pending[i]);
    sq.pending.delete();
    env.axi.clear_error_regions();
    env.configure_queue(1, 3, 3);
    env.enable_queue(1);
    repeat (3) env.submit(1, cc_block(rng.range(16, 200)));
    env.wait_done();
    env.stop_service();
    env.check_quiet();
  endtask

  // DISPATCH
  task automatic run(string name);
    case (name)
      "audit_in_flight": test_audit_in_flight();
      "audit_abort_bus_error": test_audit_abort_bus_error();
      "audit_harq_saturate": test_audit_harq_saturate();
      "audit_min_e": test_audit_min_e();
      "audit_c16": test_audit_c16();
      "audit_ignored_fields": test_audit_ignored_fields();
      "audit_tight_rings": test_audit_tight_rings();
      "audit_limits": test_audit_limits();
      "audit_q_withdraw": test_audit_q_withdraw();
      "audit_bad_qpp": test_audit_bad_qpp();
      "audit_ctrl_writes": test_audit_ctrl_writes();
      "audit_free_k": test_audit_free_k();
      default: super.run(name);
    endcase
  endtask
endclass
