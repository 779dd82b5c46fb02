// LOG-MAP TESTS
class kfec_tb_logmap_tests extends kfec_tb_hd_tests;
  localparam int unsigned LOGMAP_FLAG = 1 << FLAG_LOGMAP;
  // Port timing of a table write against a descriptor read, from the interface
  // specification's section on the log-MAP correction tables
  localparam int unsigned COPY_LATENCY = 4;  // first descriptor beat to the copy cycle
  localparam int unsigned BVALID_DELAY = 2;  // later of AW and W to the first bvalid

  function new(kfec_tb_env env, longint unsigned seed);
    super.new(env, seed);
  endfunction

  // HELPERS
  function int unsigned mode_flags(bit logmap, int unsigned table_index);
    return logmap ? (LOGMAP_FLAG | (table_index << FLAG_TABLE_LSB)) : 0;
  endfunction

  function bit [31:0] table_value(int unsigned shift, int unsigned entries[8]);
    bit [31:0] value = 32'(shift) << 24;
    foreach (entries[i]) value |= 32'(entries[i] & 7) << (3 * i);
    return value;
  endfunction

  // A random table of the given shift, its entries falling from T[0] as a correction does
  function bit [31:0] random_table(int unsigned shift);
    int unsigned entries[8];
    entries[0] = rng.range(1, 7);
    for (int unsigned i = 1; i < 8; i++) entries[i] = rng.range(0, entries[i-1]);
    return table_value(shift, entries);
  endfunction

  // Four different tables, one of each shift, in a random order of registers
  task automatic write_four_tables(ref bit [31:0] tables[NUM_LOGMAP_TABLES]);
    int unsigned shifts[4] = '{0, 1, 2, 3};
    shifts.shuffle();
    foreach (tables[i]) begin
      bit [31:0] value;
      do
      value = random_table(shifts[i]);
      while (value == 32'(LOGMAP_TABLE_RESET) ||
             (i > 0 && value inside {tables[0], tables[1], tables[2]}));
      tables[i] = value;
      env.write_logmap_table(i, value);
      env.reg_expect(REG_LOGMAP0 + 12'(4 * i), value, '1, $sformatf("LOGMAP%0d read back", i));
    end
  endtask

  // Expected outcome of a job under other tables, for a test that must tell tables apart
  function bit outcome_differs(kfec_tb_job job, bit [31:0] tables[NUM_LOGMAP_TABLES]);
    kfec_ref_job other = new();
    foreach (tables[i]) other.set_logmap_table(i, tables[i]);
    other.run(job.desc_bytes, env.mem);
    if (other.out_bytes != job.model.out_bytes) return 1;
    return other.cqe.to_bytes(0, 0) != job.model.cqe.to_bytes(0, 0);
  endfunction

  // A turbo decode job of one code block of size K through the channel at ebn0_db
  function kfec_tb_job channel_job(int unsigned k, int unsigned flags, int unsigned max_iter,
                                   real ebn0_db);
    int unsigned  e = rng.range(k + 4, 3 * k + 12);
    int unsigned  rv = rng.chance(80) ? 0 : rng.range(1, 3);
    int unsigned  cols = rng.range(1, 32);
    kfec_ref_desc d = turbo_desc(k - 24, 24, KFEC_REF_CRC24A, 0, e, 0, rv, cols, flags, max_iter);
    return env.decode_job(d, LLR_CHANNEL, 31, ebn0_db);
  endfunction

  // Waits until the only job in the design has been loaded and iterates with the bus quiet.
  task automatic wait_iterating(string what);
    int unsigned quiet = 0;
    bit landed = 0;
    for (int unsigned waited = 0; waited < 400_000 && !landed; waited++) begin
      quiet  = (env.axi.idle() && env.axi.read_bursts_by_id[RD_CLIENT_LLR] != 0) ? quiet + 1 : 0;
      landed = quiet >= 300;
      if (!landed) env.cycles(1);
    end
    kfec_tb_log::check(landed && env.outstanding() != 0, $sformatf(
                       "%s did not land while a log-MAP block iterates", what));
  endtask

  // LOG-MAP AND MAX-LOG BACK TO BACK
  // Transport blocks of two code blocks in one queue, the mode changing from job to
  // job and the table from one log-MAP job to the next, so the loader fills the next block of
  // the other mode while one decodes.
  task automatic test_logmap_back_to_back();
    int unsigned count = long_run ? 12 : 6;
    bit [31:0] tables[NUM_LOGMAP_TABLES];
    kfec_tb_job jobs[$];
    int unsigned overlapped = 0;
    bit first_logmap = rng.chance(50);
    env.wait_limit = 2_000_000;
    env.setup(1, 4, 4);
    write_four_tables(tables);
    realistic_memory();
    env.start_service();
    for (int unsigned n = 0; n < count; n++) begin
      int unsigned a = rng.range(6200, 12000);
      int unsigned et_mode = rng.chance(50) ? ET_OFF : ET_CRC;
      bit logmap = (n % 2 == 0) == first_logmap;
      int unsigned flags = et_flags(et_mode) | mode_flags(logmap, rng.range(0, 3));
      kfec_ref_desc d = turbo_desc(a, 24, KFEC_REF_CRC24A, 0, 0, 0, 0, rng.range(1, 32), flags, 1);
      d.e_switch = rng.range(0, d.c);
      d.e0 = rng.range(d.k_plus + 4, 3 * d.k_plus + 12);
      d.e1 = rng.range(d.k_plus + 4, 3 * d.k_plus + 12);
      d.max_iter = (et_mode == ET_OFF) ? rng.range(3, 5) : 8;
      kfec_tb_log::info($sformatf(
                        "job %0d: %s, C %0d, K+ %0d, ET %0d, %0d iterations",
                        n,
                        logmap ? "log-MAP" : "max-log",
                        d.c,
                        d.k_plus,
                        et_mode,
                        d.max_iter
                        ));
      jobs.push_back(
          env.decode_job(
          d, rng.chance(75) ? LLR_CHANNEL : LLR_RANDOM_MAGNITUDE, 31, rng.chance(50) ? 0.6 : 1.0));
    end
    env.axi.keep_trace = 1;
    env.axi.read_trace.delete();
    env.axi.write_trace.delete();
    foreach (jobs[i]) env.submit(0, jobs[i], i + 1 == jobs.size());
    env.wait_done(2_000_000);
    env.axi.keep_trace = 0;
    foreach (jobs[i])
      kfec_tb_log::check(jobs[i].done, $sformatf("%s not completed", jobs[i].describe()));

    // The next job's LLRs are read before this job's last hard-bit write.
    for (int unsigned n = 0; n + 1 < jobs.size(); n++) begin
      longint unsigned span;
      longint unsigned first_llr;
      longint unsigned first_harq;
      longint unsigned last_write;
      longint unsigned last_output = 0;
      loader_span(jobs[n+1], span, first_llr, first_harq, last_write);
      foreach (env.axi.write_trace[i]) begin
        kfec_axi_burst burst = env.axi.write_trace[i];
        if (overlaps(
                burst, jobs[n].output_addr, jobs[n].output_addr + jobs[n].output_len
            ) && burst.accept_cycle > last_output)
          last_output = burst.accept_cycle;
      end
      if (span != 0 && first_llr < last_output) overlapped++;
    end
    kfec_tb_log::info(
        $sformatf(
        "%0d of %0d jobs loaded while the job before them decoded", overlapped, jobs.size() - 1));
    kfec_tb_log::check(
        overlapped >= (jobs.size() - 1) / 2, $sformatf(
        "only %0d of %0d jobs loaded while the job before them decoded", overlapped, jobs.size() - 1
        ));
    finish();
  endtask

  // EACH TABLE REGISTER
  // Four different tables, one per register and one of each shift, each selected by log-MAP
  // jobs at a low Eb/N0, where the table changes the outcome. Max-log jobs with a table
  // select, and encode and convolutional decode jobs with the log-MAP flag, ignore the bits.
  task automatic test_logmap_tables();
    bit [31:0] tables[NUM_LOGMAP_TABLES];
    bit [31:0] reset_tables[NUM_LOGMAP_TABLES];
    int unsigned telling[NUM_LOGMAP_TABLES];
    foreach (reset_tables[i]) reset_tables[i] = 32'(LOGMAP_TABLE_RESET);
    env.setup(4, 4, 4);
    stress(1, 0);
    write_four_tables(tables);
    env.start_service(rng.chance(50));
    for (int unsigned round = 0; round < 3; round++) begin
      for (int unsigned t = 0; t < NUM_LOGMAP_TABLES; t++) begin
        int unsigned k = k_at(rng.range(0, 80));
        kfec_tb_job job = channel_job(
            k, et_flags(rng.chance(50) ? ET_OFF : ET_CRC) | mode_flags(1, t), rng.range(2, 6), 0.5
        );
        if (outcome_differs(job, reset_tables)) telling[t]++;
        env.submit(rng.range(0, 3), job);
      end
      begin
        int unsigned  k = k_at(rng.range(0, 80));
        int unsigned  select = rng.range(1, 3) << FLAG_TABLE_LSB;
        int unsigned  ignored = LOGMAP_FLAG | (rng.range(0, 3) << FLAG_TABLE_LSB);
        int unsigned  e = rng.range(k, 3 * k + 12);
        kfec_ref_desc d;
        env.submit(rng.range(0, 3), channel_job(k, et_flags(ET_OFF) | select, rng.range(1, 4), 0.5
                   ));
        d = cc_desc(200, 16, KFEC_REF_CRC16, 600, rng.range(1, 32));
        d.flags = ignored;
        env.submit(rng.range(0, 3), env.decode_job(d, LLR_CHANNEL, 31, 1.0));
        d = kfec_ref_desc_builder::build(
            KFEC_REF_OP_TURBO_ENC,
            k - 24,
            24,
            KFEC_REF_CRC24A,
            0,
            e,
            0,
            rng.range(
                0, 3
            ),
            rng.range(
                1, 32
            ),
            ignored,
            1,
            0,
            0,
            0
        );
        env.submit(rng.range(0, 3), env.prepare(d));
      end
    end
    finish();
    foreach (telling[t])
      kfec_tb_log::check(
          telling[t] != 0, $sformatf(
          "no job of LOGMAP%0d (%08h) has an outcome that the reset table changes", t, tables[t]));
  endtask

  // REGISTER RESET VALUES
  // LOGMAP0 to LOGMAP3 reset to the specified table, hold bits 25:0 of a write and read zero
  // above, and return to the reset table after a reset.
  task automatic check_logmap_reset_values(string when);
    for (int unsigned i = 0; i < NUM_LOGMAP_TABLES; i++)
      env.reg_expect(REG_LOGMAP0 + 12'(4 * i), 32'(LOGMAP_TABLE_RESET), '1, $sformatf(
                     "LOGMAP%0d %s", i, when));
  endtask

  task automatic test_logmap_reg_reset();
    bit [31:0] value;
    check_logmap_reset_values("after reset");
    for (int unsigned i = 0; i < NUM_LOGMAP_TABLES; i++) begin
      env.write_logmap_table(i, 32'hffff_ffff);
      env.reg_expect(REG_LOGMAP0 + 12'(4 * i), LOGMAP_REGISTER_MASK, '1, $sformatf(
                     "LOGMAP%0d after writing all ones", i));
      repeat (4) begin
        value = rng.word32();
        env.write_logmap_table(i, value);
        env.reg_expect(REG_LOGMAP0 + 12'(4 * i), value & LOGMAP_REGISTER_MASK, '1, $sformatf(
                       "LOGMAP%0d after writing %08h", i, value));
      end
      env.write_logmap_table(i, 32'hfc00_0000);
      env.reg_expect(REG_LOGMAP0 + 12'(4 * i), 0, '1, $sformatf(
                     "LOGMAP%0d after writing only bits 31:26", i));
      // A partial strobe is refused and changes nothing.
      env.write_logmap_table(i, 32'h0100_0249);
      env.reg_write(REG_LOGMAP0 + 12'(4 * i), 32'h0212_3456, AXI_RESP_SLVERR, 4'(rng.range(1, 14)));
      env.reg_expect(REG_LOGMAP0 + 12'(4 * i), 32'h0100_0249, '1, $sformatf(
                     "LOGMAP%0d after a write with a partial strobe", i));
    end
    // The other registers keep their own values.
    for (int unsigned i = 0; i < NUM_LOGMAP_TABLES; i++)
      env.write_logmap_table(i, 32'h0100_0000 * i + i);
    for (int unsigned i = 0; i < NUM_LOGMAP_TABLES; i++)
      env.reg_expect(REG_LOGMAP0 + 12'(4 * i), 32'h0100_0000 * i + i, '1, $sformatf(
                     "LOGMAP%0d beside the other tables", i));
    env.apply_reset(rng.range(2, 20));
    check_logmap_reset_values("after a reset that followed writes");
    check_reset_values();

    // A log-MAP job after the reset uses the reset table.
    env.setup(1, 2, 2);
    env.start_service();
    env.submit(0, channel_job(
               k_at(rng.range(0, 60)), et_flags(ET_OFF) | mode_flags(1, rng.range(0, 3)), 3, 0.5));
    finish();
  endtask

  // TAIL VECTOR AT ITS LIMIT
  // The code 1 tail pairs (-32, -32), (31, -32), (-32, -32) start the backward recursion of
  // engine 1's last window with its widest spread, while strong LLRs drive Lsa to its limit.
  // The last three steps of code 1 carry Ls = +31 and Lp = -32, the worst compare of the
  // specification's bound, on data bits of 0 when the rest is noiseless. The soft buffer is
  // placed in a HARQ region and combined with zero LLRs, so every value reaches the decoder as
  // written. Each buffer is decoded in both modes. A noisy buffer gives the modes different
  // outputs now and then, which a noiseless one seldom does.
  task automatic test_logmap_tail();
    int unsigned ks[3] = '{40, 512, 1024};
    int unsigned differing = 0;
    env.setup(2, 4, 4);
    env.start_service();
    foreach (ks[i]) begin
      for (int unsigned variant = 0; variant < 3; variant++) begin
        kfec_ref_desc d;
        kfec_ref_bytes_t soft_buffer;
        kfec_ref_bytes_t sent;
        kfec_tb_job pair[2];
        tail_buffer(ks[i], variant != 0, variant == 2, d, soft_buffer, sent);
        foreach (pair[logmap])
        pair[logmap] = tail_job(d, soft_buffer, sent, logmap, rng.range(0, 3));
        if (pair[0].model.out_bytes != pair[1].model.out_bytes) differing++;
        foreach (pair[logmap]) env.submit(rng.range(0, 1), pair[logmap]);
        kfec_tb_log::info($sformatf(
                          "tail test: K %0d, %s, %s",
                          ks[i],
                          variant != 0 ? "both codes" : "code 1",
                          variant == 2 ? "noisy" : "noiseless"
                          ));
      end
    end
    finish();
    kfec_tb_log::info(
        $sformatf("%0d of %0d buffers decode differently in the two modes", differing, 3 * $size(ks)
        ));
  endtask

  // Code 1 takes its tail from T[0], T[4], T[8], T[1], T[5], T[9], code 2 from T[2], T[6],
  // T[10], T[3], T[7], T[11]. both_codes puts the pattern on code 2 as well.
  function void tail_buffer(int unsigned k, bit both_codes, bit noisy, output kfec_ref_desc d,
                            output kfec_ref_bytes_t soft_buffer, output kfec_ref_bytes_t sent);
    kfec_ref_desc template;
    kfec_tb_job clean;
    int unsigned code1[6] = '{0, 4, 8, 1, 5, 9};
    int unsigned code2[6] = '{2, 6, 10, 3, 7, 11};
    int values[6] = '{-32, -32, 31, -32, -32, -32};
    d = turbo_desc(k - 24, 24, KFEC_REF_CRC24A, 0, 3 * k + 12, 0, 0, rng.range(1, 32),
                   et_flags(ET_OFF), 8);
    template = d.copy();
    // A noiseless payload whose code block ends in three zeros, so that Ls = +31 agrees with
    // it. One iteration is enough for the template.
    template.max_iter = 1;
    if (noisy) begin
      clean = env.decode_job(template, LLR_CHANNEL, 31, 1.0);
    end else begin
      for (int unsigned tries = 0; tries < 200; tries++) begin
        clean = env.decode_job(template, LLR_NOISELESS, 31);
        if (clean.model.decoded[k-1] == 0 && clean.model.decoded[k-2] == 0
            && clean.model.decoded[k-3] == 0)
          break;
      end
      kfec_tb_log::check(
          clean.model.decoded[k-1] == 0 && clean.model.decoded[k-2] == 0
                         && clean.model.decoded[k-3] == 0,
          "no payload found whose code block ends in three zeros");
    end
    soft_buffer = clean.model.harq_out_bytes;
    sent = clean.sent;
    for (int unsigned step = k - 3; step < k; step++) begin
      soft_buffer[3*step]   = 8'd31;
      soft_buffer[3*step+1] = 8'(-32);
    end
    foreach (code1[i]) soft_buffer[3*k+code1[i]] = 8'(values[i]);
    if (both_codes) foreach (code2[i]) soft_buffer[3*k+code2[i]] = 8'(values[i]);
  endfunction

  // A combine job with zero LLRs on a HARQ region that holds the buffer
  function kfec_tb_job tail_job(kfec_ref_desc d, kfec_ref_bytes_t soft_buffer,
                                kfec_ref_bytes_t sent, bit logmap, int unsigned table_index);
    kfec_ref_desc combine = d.copy();
    kfec_ref_bytes_t zeros;
    longint unsigned harq_addr = env.alloc(soft_buffer.size(), 8);
    kfec_tb_job job;
    repeat (d.e1) zeros.push_back(8'h00);
    env.fill_random(harq_addr - GUARD_BYTES, soft_buffer.size() + 2 * GUARD_BYTES);
    env.mem.write_bytes(harq_addr, soft_buffer);
    combine.flags = et_flags(ET_OFF, 1) | mode_flags(logmap, table_index);
    job = env.prepare(combine, 1, zeros, harq_addr);
    job.sent = sent;
    return job;
  endfunction

  // ABORT IN MID-DECODE
  // A queue is aborted while a log-MAP block of K = 6144 iterates, with more log-MAP jobs
  // behind it. Jobs of both modes and every table follow.
  task automatic test_logmap_abort();
    kfec_tb_queue sq;
    int group;
    bit [31:0] tables[NUM_LOGMAP_TABLES];
    kfec_tb_job running;
    env.setup(2, 4, 4);
    sq = env.queues[1];
    write_four_tables(tables);
    env.start_service();
    running = channel_job(6144, et_flags(ET_OFF) | mode_flags(1, rng.range(0, 3)), 8, 0.8);
    env.submit(1, running);
    wait_iterating("the abort");
    repeat (3)
      env.submit(1, channel_job(
                 k_at(rng.range(40, 120)), et_flags(ET_OFF) | mode_flags(1, rng.range(0, 3)), 2, 0.8
                 ), 0);
    group = env.abort_groups++;
    foreach (sq.pending[i]) begin
      sq.pending[i].may_abort   = 1;
      sq.pending[i].abort_group = group;
    end
    env.reg_write(queue_reg(1, Q_CTRL), 32'h2);
    env.wait_state(1, QUEUE_IDLE);
    env.refresh_sq_head(1);
    env.drain(1);
    kfec_tb_log::check(running.done && running.status == KFEC_REF_STATUS_ABORTED, $sformatf(
                       "the log-MAP block in mid-decode completed %s, not ABORTED",
                       running.done ? status_name(
                           running.status
                       ) : "not at all"
                       ));
    // Jobs never dispatched stay in the SQ and run normally once the queue is enabled.
    foreach (sq.pending[i]) sq.pending[i].may_abort = 0;
    env.enable_queue(1);
    env.doorbell(1);
    run_after_upset();
  endtask

  // Jobs of both modes and every table after an abort or reset. Max-log jobs on clean LLRs
  // must return their data. A log-MAP job is held against the model only, because an
  // arbitrary table need not decode a clean block.
  task automatic run_after_upset();
    for (int unsigned n = 0; n < 8; n++) begin
      int unsigned k = k_at(rng.range(0, 120));
      int unsigned e = rng.range(k + 4, 3 * k + 12);
      int unsigned et_mode = rng.chance(50) ? ET_OFF : ET_CRC;
      bit logmap = n % 2 == 0;
      int unsigned flags = et_flags(et_mode) | mode_flags(logmap, n / 2);
      int unsigned cols = rng.range(1, 32);
      int unsigned iterations = rng.range(1, 4);
      kfec_ref_desc d = turbo_desc(
          k - 24, 24, KFEC_REF_CRC24A, 0, e, 0, 0, cols, flags, iterations
      );
      kfec_tb_job job = clean_job(d, clean_source());
      if (logmap) job.expect_sent = 0;
      env.submit(rng.range(0, 1), job);
      env.submit(rng.range(0, 1), channel_job(
                 k, et_flags(ET_OFF) | mode_flags(!logmap, n / 2), 3, 1.0));
    end
    finish();
  endtask

  // RESET IN MID-DECODE
  // A reset while a log-MAP block iterates returns the tables to their reset value. Log-MAP
  // jobs on the reset tables, then jobs of both modes and every table, follow.
  task automatic test_logmap_reset();
    bit [31:0] tables[NUM_LOGMAP_TABLES];
    bit [31:0] id_value;
    bit [1:0] id_resp;
    env.setup(2, 3, 3);
    write_four_tables(tables);
    env.start_service();
    env.submit(0, channel_job(6144, et_flags(ET_OFF) | mode_flags(1, rng.range(0, 3)), 8, 0.8));
    env.submit(1, channel_job(k_at(rng.range(40, 120)), et_flags(ET_OFF) | mode_flags(1, 0), 2, 0.8
               ));
    wait_iterating("the reset");
    env.regs.max_delay = 0;
    env.apply_reset(rng.range(2, 20));
    env.regs.read(REG_LOGMAP0 + 12'(4 * rng.range(0, 3)), id_value, id_resp);
    kfec_tb_log::check(
        id_resp == AXI_RESP_OKAY && id_value == 32'(LOGMAP_TABLE_RESET), $sformatf(
        "table register read in the first cycle after reset: %08h, response %0d", id_value, id_resp
        ));
    check_logmap_reset_values("after a reset in mid-decode");
    check_reset_values();
    env.axi.reset_counters();
    env.setup(2, 3, 3);
    env.start_service();
    // The reset tables first, then four new ones.
    foreach (tables[i]) tables[i] = 32'(LOGMAP_TABLE_RESET);
    for (int unsigned n = 0; n < 4; n++)
      env.submit(rng.range(0, 1), channel_job(
                 k_at(rng.range(0, 120)), et_flags(ET_OFF) | mode_flags(1, n), 3, 1.0));
    env.wait_done();
    write_four_tables(tables);
    run_after_upset();
  endtask

  // TABLE WRITE AGAINST A DESCRIPTOR READ
  // Port events are numbered by the rising edge that samples them. A write to a table register
  // is known by its bvalid rise, and a descriptor by the beat that carries its first eight
  // bytes.
  bit watching;
  longint unsigned table_write_cycles[int unsigned][$];  // bvalid rises per table register
  longint unsigned desc_beat_cycle[longint unsigned];  // by descriptor address
  longint unsigned llr_read_cycle[longint unsigned];  // first LLR read by input address

  task automatic watch_ports();
    longint unsigned aw_cycle = 0;
    longint unsigned w_cycle = 0;
    bit [11:0] aw_addr = 0;
    bit aw_seen = 0;
    bit w_seen = 0;
    bit bvalid_previous = 0;
    longint unsigned desc_bursts[$];
    int unsigned desc_beat = 0;
    while (watching) begin
      longint unsigned cycle;
      @(posedge env.vsys.clk_i);
      cycle = env.now();
      if (!env.vsys.rst_ni) begin
        aw_seen = 0;
        w_seen = 0;
        bvalid_previous = 0;
        desc_bursts.delete();
        desc_beat = 0;
        continue;
      end

      // AXI4-Lite writes, one at a time from the driver
      if (env.vaxil.awvalid && env.vaxil.awready) begin
        aw_cycle = cycle;
        aw_addr  = env.vaxil.awaddr;
        aw_seen  = 1;
      end
      if (env.vaxil.wvalid && env.vaxil.wready) begin
        w_cycle = cycle;
        w_seen  = 1;
      end
      if (env.vaxil.bvalid && !bvalid_previous && aw_seen && w_seen
          && aw_addr >= REG_LOGMAP0 && aw_addr < REG_LOGMAP0 + 4 * NUM_LOGMAP_TABLES) begin
        longint unsigned later = (aw_cycle > w_cycle) ? aw_cycle : w_cycle;
        kfec_tb_log::check(cycle == later + BVALID_DELAY, $sformatf(
                           "write to %03h: bvalid first high at edge %0d, AW at %0d, W at %0d",
                           aw_addr,
                           cycle,
                           aw_cycle,
                           w_cycle
                           ));
        table_write_cycles[(aw_addr-REG_LOGMAP0)/4].push_back(cycle);
      end
      if (env.vaxil.bvalid && !bvalid_previous) begin
        aw_seen = 0;
        w_seen  = 0;
      end
      bvalid_previous = env.vaxil.bvalid;

      // Descriptor beats and LLR reads
      if (env.vaxi.arvalid && env.vaxi.arready) begin
        if (env.vaxi.arid == RD_CLIENT_DESC) desc_bursts.push_back(env.vaxi.araddr);
        if (env.vaxi.arid == RD_CLIENT_LLR)
          foreach (env.live[i])
          if (env.vaxi.araddr >= env.live[i].input_addr - 8
                && env.vaxi.araddr < env.live[i].input_addr + env.live[i].input_len
                && !llr_read_cycle.exists(
                  env.live[i].input_addr
              ))
            llr_read_cycle[env.live[i].input_addr] = cycle;
      end
      if (env.vaxi.rvalid && env.vaxi.rready && env.vaxi.rid == RD_CLIENT_DESC
          && desc_bursts.size() != 0) begin
        longint unsigned beat_addr = {desc_bursts[0][63:3], 3'b000} + 8 * desc_beat;
        if (beat_addr[5:0] == 0 && !desc_beat_cycle.exists(beat_addr))
          desc_beat_cycle[beat_addr] = cycle;
        desc_beat++;
        if (env.vaxi.rlast) begin
          void'(desc_bursts.pop_front());
          desc_beat = 0;
        end
      end
    end
  endtask

  function bit reads_seen(kfec_tb_job job);
    return desc_beat_cycle.exists(desc_addr(job)) && llr_read_cycle.exists(job.input_addr);
  endfunction

  function longint unsigned desc_addr(kfec_tb_job job);
    return env.queues[job.queue].sq_base + 64 * job.sq_index;
  endfunction

  // A log-MAP job at a low Eb/N0 whose outcome differs between the two tables, and the
  // model of the second table
  function kfec_tb_job telling_job(int unsigned table_index, bit [31:0] first, bit [31:0] second,
                                   output kfec_ref_job second_model);
    bit [31:0] tables[NUM_LOGMAP_TABLES] = env.logmap_tables;
    kfec_tb_job job;
    tables[table_index] = second;
    for (int unsigned tries = 0; tries < 20; tries++) begin
      job = channel_job(k_at(rng.range(20, 60)), et_flags(ET_OFF) | mode_flags(1, table_index), 3,
                        0.3);
      if (outcome_differs(job, tables)) break;
    end
    second_model = new();
    foreach (tables[i]) second_model.set_logmap_table(i, tables[i]);
    second_model.run(job.desc_bytes, env.mem);
    kfec_tb_log::check(second_model.out_bytes != job.model.out_bytes || second_model.cqe.to_bytes(
                       0, 0) != job.model.cqe.to_bytes(0, 0),
                       "no job found whose outcome tells the two tables apart");
    return job;
  endfunction

  // One job alone in the block, its table register written at a swept delay after its
  // doorbell. The copy cycle is exact here, so the rule decides the table.
  task automatic table_write_quiet_point(int unsigned table_index, int unsigned delay,
                                  bit [31:0] old_table, bit [31:0] new_table, output bit took_new,
                                  output int copy_to_bvalid);
    kfec_ref_job new_model;
    kfec_tb_job job;
    longint unsigned copy_cycle;
    longint unsigned bvalid_cycle;
    env.write_logmap_table(table_index, old_table);
    job = telling_job(table_index, old_table, new_table, new_model);
    env.submit(0, job, 0);
    desc_beat_cycle.delete(desc_addr(job));
    env.cycles(8);
    table_write_cycles.delete();
    env.doorbell(0);
    env.cycles(delay);
    env.reg_write(REG_LOGMAP0 + 12'(4 * table_index), new_table);
    for (
        int unsigned waited = 0;
        waited < 10_000 && !desc_beat_cycle.exists(desc_addr(job));
        waited++
    )
      env.cycles(1);
    if (!desc_beat_cycle.exists(
            desc_addr(job)
        ) || !table_write_cycles.exists(
            table_index
        ) || table_write_cycles[table_index].size() != 1) begin
      kfec_tb_log::error($sformatf("%s: descriptor read or table write not seen", job.describe()));
      took_new = 0;
      copy_to_bvalid = 0;
      env.wait_done();
      return;
    end
    copy_cycle = desc_beat_cycle[desc_addr(job)] + COPY_LATENCY;
    bvalid_cycle = table_write_cycles[table_index][0];
    took_new = bvalid_cycle <= copy_cycle;
    copy_to_bvalid = int'(bvalid_cycle) - int'(copy_cycle);
    if (took_new) job.model = new_model;
    env.wait_done();
    env.logmap_tables[table_index] = new_table;
  endtask

  // Jobs in one queue behind traffic on the others, each with its own table register written
  // once around its descriptor read. A write seen by the copy-cycle bound must reach the job
  // and one after the job's first LLR read must not. Between the two either table is allowed.
  task automatic table_write_busy_round(ref int unsigned required_new, ref int unsigned required_old,
                                 ref int unsigned either);
    kfec_tb_job jobs[NUM_LOGMAP_TABLES];
    kfec_ref_job new_models[NUM_LOGMAP_TABLES];
    bit [31:0] new_tables[NUM_LOGMAP_TABLES];
    longint unsigned doorbell_cycle;
    string outcome[NUM_LOGMAP_TABLES];
    bit either_job[NUM_LOGMAP_TABLES];
    foreach (jobs[t]) begin
      bit [31:0] old_table = env.logmap_tables[t];
      do new_tables[t] = random_table(rng.range(0, 3)); while (new_tables[t] == old_table);
      jobs[t] = telling_job(t, old_table, new_tables[t], new_models[t]);
    end
    repeat (6)
      env.submit(rng.range(1, 3), channel_job(k_at(rng.range(60, 150)), et_flags(ET_OFF), 1, 2.0));
    table_write_cycles.delete();
    foreach (jobs[t]) begin
      env.submit(0, jobs[t], t == NUM_LOGMAP_TABLES - 1);
      desc_beat_cycle.delete(desc_addr(jobs[t]));
    end
    doorbell_cycle = env.now();

    // Table writes spread over the fetch of the four descriptors
    fork
      begin
        int unsigned order[NUM_LOGMAP_TABLES] = '{0, 1, 2, 3};
        order.shuffle();
        foreach (order[i]) begin
          case (rng.range(
              0, 2
          ))
            0: env.cycles(rng.range(0, 60));
            1: env.cycles(rng.range(200, 2000));
            default: env.cycles(rng.range(3000, 8000));
          endcase
          env.reg_write(REG_LOGMAP0 + 12'(4 * order[i]), new_tables[order[i]]);
        end
      end
      begin
        foreach (jobs[t]) begin
          longint unsigned lower;
          longint unsigned upper;
          longint unsigned bvalid_cycle;
          bit written;
          // A write not seen by the job's first LLR read comes after its copy cycle.
          while (!reads_seen(jobs[t]) && !jobs[t].done) env.cycles(1);
          if (jobs[t].done) begin
            kfec_tb_log::error($sformatf(
                               "%s completed before its reads were seen", jobs[t].describe()));
            continue;
          end
          lower = desc_beat_cycle[desc_addr(jobs[t])] + COPY_LATENCY;
          upper = llr_read_cycle[jobs[t].input_addr];
          written = table_write_cycles.exists(t) && table_write_cycles[t].size() != 0;
          bvalid_cycle = written ? table_write_cycles[t][0] : env.now() + 1;
          if (bvalid_cycle <= lower) begin
            jobs[t].model = new_models[t];
            required_new++;
            outcome[t] = "new";
          end else if (bvalid_cycle >= upper) begin
            required_old++;
            outcome[t] = "old";
          end else begin
            jobs[t].other_model = new_models[t];
            either++;
            either_job[t] = 1;
            outcome[t] = "either";
          end
          outcome[t] = $sformatf(
              "LOGMAP%0d written %s %0d, copy bound %0d, LLR read %0d: %s",
              t,
              written ? "at" : "after",
              bvalid_cycle - !written,
              lower,
              upper,
              outcome[t]
          );
        end
      end
    join
    env.wait_done();
    foreach (jobs[t]) env.logmap_tables[t] = new_tables[t];
    foreach (jobs[t])
      if (either_job[t])
        outcome[t] = {
          outcome[t], jobs[t].took_other ? ", took the new table" : ", took the old table"
        };
    kfec_tb_log::info($sformatf(
                      "busy round from the doorbell at edge %0d: %s; %s; %s; %s",
                      doorbell_cycle,
                      outcome[0],
                      outcome[1],
                      outcome[2],
                      outcome[3]
                      ));
  endtask

  task automatic test_logmap_table_write_sweep();
    int unsigned table_index = rng.range(0, 3);
    bit [31:0] old_table = 32'(LOGMAP_TABLE_RESET);
    bit [31:0] new_table = table_value(0, '{7, 6, 5, 4, 3, 2, 1, 0});
    int unsigned took_new = 0;
    int unsigned took_old = 0;
    int unsigned required_new = 0;
    int unsigned required_old = 0;
    int unsigned either = 0;
    int unsigned first_delay;
    string table_text = "";
    bit taken;
    int copy_to_bvalid;

    // QUIET SWEEP
    // Fixed memory latency and no stalls, so that the sweep steps one cycle at a time.
    env.setup(4, 3, 3);
    env.axi.cfg.read_latency_min = 24;
    env.axi.cfg.read_latency_max = 24;
    env.axi.cfg.reorder = 0;
    env.regs.max_delay = 0;
    env.regs.bready_gap_pct = 0;
    watching = 1;
    fork
      watch_ports();
    join_none

    // The first point finds how far the copy cycle lies from a write issued at once.
    table_write_quiet_point(table_index, 0, old_table, new_table, taken, copy_to_bvalid);
    first_delay = (copy_to_bvalid < 0) ? -copy_to_bvalid : 0;
    for (int offset = -6; offset <= 6; offset++) begin
      int delay = int'(first_delay) + offset;
      if (delay < 0) continue;
      table_write_quiet_point(table_index, delay, old_table, new_table, taken, copy_to_bvalid);
      if (taken) took_new++;
      else took_old++;
      table_text = {
        table_text,
        $sformatf(
            "\n  write %0d cycles after the doorbell: bvalid %0d edges after the copy cycle, %s table",
            delay,
            copy_to_bvalid,
            taken ? "new" : "old"
        )
      };
    end
    kfec_tb_log::info({"table write against a quiet descriptor read:", table_text});
    kfec_tb_log::check(took_new != 0 && took_old != 0, $sformatf(
                       "the sweep gave %0d jobs with the new table and %0d with the old, expected both",
                       took_new,
                       took_old
                       ));

    // BUSY ROUNDS
    stress(1, 0);
    env.start_service();
    repeat (long_run ? 8 : 4) table_write_busy_round(required_new, required_old, either);
    kfec_tb_log::info($sformatf(
                      "busy rounds: %0d writes before the copy bound, %0d after the first LLR read, %0d between",
                      required_new,
                      required_old,
                      either
                      ));
    kfec_tb_log::check(required_new != 0 && required_old != 0, $sformatf(
                       "busy rounds gave %0d writes before the copy bound and %0d after the first LLR read, expected both",
                       required_new,
                       required_old
                       ));
    env.stop_service();
    watching = 0;
    env.check_quiet();
  endtask

  // DISPATCH
  task automatic run(string name);
    case (name)
      "logmap_back_to_back": test_logmap_back_to_back();
      "logmap_tables": test_logmap_tables();
      "logmap_reg_reset": test_logmap_reg_reset();
      "logmap_tail": test_logmap_tail();
      "logmap_abort": test_logmap_abort();
      "logmap_reset": test_logmap_reset();
      "logmap_table_write_sweep": test_logmap_table_write_sweep();
      default: super.run(name);
    endcase
  endtask
endclass
