// LDPC DECODE TESTS
class kfec_tb_ldpc_tests extends kfec_tb_ldpc_front_tests;
  localparam string CODE_DIR = "dv/tests/cases/ldpc";
  localparam int unsigned CODE_COUNT = 34;
  localparam int unsigned ET_SYNDROME = 2;

  kfec_ref_ldpc_code codes[string];  // tables read so far, by name

  function new(kfec_tb_env env, longint unsigned seed);
    super.new(env, seed);
    void'($value$plusargs("error_limit=%d", kfec_tb_log::error_limit));
  endfunction

  // TEST CODES
  // Every table of the test-code folder. The count is checked against the folder, so a table
  // added there fails the sweep until it is listed.
  function void code_names(ref string names[$]);
    names = '{
        "circ96_z48", "mb12_z96", "mb4_z57", "r12_z13", "r12_z24", "r12_z27", "r12_z42",
        "r12_z76", "r12_z8", "r12_z81", "r12_z96", "r12_z96_shuffled", "r23_z24", "r23_z27",
        "r23_z40", "r23_z76", "r23_z8", "r23_z81", "r23_z96", "r34_z24", "r34_z27", "r34_z57",
        "r34_z76", "r34_z8", "r34_z81", "r34_z96", "r56_z24", "r56_z27", "r56_z64", "r56_z76",
        "r56_z8", "r56_z81", "r56_z96", "row20_z96"
    };
  endfunction

  function void check_code_folder();
    string names[$];
    int status;
    code_names(names);
    status = $system($sformatf("test $(ls %s/*.txt | wc -l) -eq %0d", CODE_DIR, names.size()));
    kfec_tb_log::check(names.size() == CODE_COUNT && status == 0, $sformatf(
                       "%s does not hold exactly the %0d tables listed", CODE_DIR, names.size()));
  endfunction

  function kfec_ref_ldpc_code code(string name);
    string error;
    kfec_ref_ldpc_code matrix;
    if (codes.exists(name)) return codes[name];
    matrix = new();
    if (!matrix.read_file({CODE_DIR, "/", name, ".txt"}, error)) kfec_tb_log::fatal(error);
    if (matrix.check() != "")
      kfec_tb_log::fatal($sformatf("test code %s fails the table checks: %s", name, matrix.check()));
    matrix.name = name;
    codes[name] = matrix;
    return matrix;
  endfunction

  function string random_code_name();
    string names[$];
    code_names(names);
    return names[rng.range(0, names.size() - 1)];
  endfunction

  // DESCRIPTORS
  function kfec_ref_desc ldpc_desc(kfec_ref_ldpc_code matrix, int unsigned a, int unsigned l_tb,
                                   bit [23:0] poly, int unsigned e0, int unsigned e1,
                                   int unsigned e_switch, int unsigned rv, int unsigned cols,
                                   int unsigned flags, int unsigned max_iter);
    kfec_ref_desc d = kfec_ref_ldpc_job::build(matrix, a, l_tb, poly, e0, e1, e_switch, rv, cols,
                                               flags, max_iter);
    kfec_tb_log::check(d.validate() == CHECK_PASS, $sformatf(
                       "test descriptor fails its checks (%s): %s",
                       kfec_ref_check_text(d.validate()),
                       d.to_string()
                       ));
    return d;
  endfunction

  // One code block with a 24-bit TB CRC and F filler bits, so that every early-termination
  // mode is allowed.
  function kfec_ref_desc one_block(kfec_ref_ldpc_code matrix, int unsigned filler, int unsigned e,
                                   int unsigned rv, int unsigned flags, int unsigned max_iter);
    return ldpc_desc(matrix, matrix.k() - 24 - filler, 24, KFEC_REF_CRC24A, 0, e, 0, rv,
                     rng.range(1, 32), flags, max_iter);
  endfunction

  function int unsigned largest_filler(kfec_ref_ldpc_code matrix, int unsigned l_cb = 0);
    int unsigned room = matrix.k() - 24 - l_cb - 1;
    return (room > 63) ? 63 : room;
  endfunction

  function real code_rate(kfec_ref_ldpc_code matrix);
    return real'(matrix.kb()) / real'(matrix.nb);
  endfunction

  // A random early-termination mode with an iteration limit that keeps the model quick
  function int unsigned random_ldpc_flags(kfec_ref_desc d, bit combine = 0);
    int unsigned mode = rng.range(0, 2);
    if (mode == ET_CRC && !(d.c > 1 || d.tb_crc_len == 24)) mode = ET_SYNDROME;
    return et_flags(mode, combine);
  endfunction

  // JOBS
  // The LLRs come from encoding a random TB with the job's fields through the model's
  // segmentation, encoder, circular-buffer walk and channel interleaver.
  function kfec_tb_job ldpc_job(kfec_ref_desc d, int unsigned source = LLR_NOISELESS,
                                int magnitude = 31, real ebn0_db = 3.0,
                                longint unsigned harq_addr = 0, kfec_ref_mem image = null,
                                kfec_ref_channel channel = null, kfec_tb_rng payload_rng = null);
    kfec_ref_bytes_t payload;
    kfec_ref_bits_t coded;
    kfec_ref_bytes_t llr;
    kfec_tb_job job;
    if (payload_rng == null) payload_rng = rng;
    for (int unsigned i = 0; i < (d.tb_size + 7) / 8; i++) payload.push_back(payload_rng.byte8());
    if (!kfec_ref_ldpc_job::encoder_of(d.ldpc_code).ok)
      kfec_tb_log::fatal($sformatf("%s does not encode", d.ldpc_code.describe()));
    coded = kfec_ref_ldpc_job::coded_bits(d, kfec_ref_util::bytes_to_bits(payload, d.tb_size));
    case (source)
      LLR_CHANNEL: begin
        if (channel == null) channel = new(rng.word32(), ebn0_db, code_rate(d.ldpc_code));
        llr = channel.llr_bytes(coded);
      end
      LLR_RANDOM_MAGNITUDE: begin
        foreach (coded[n]) begin
          int unsigned size = rng.chance(10) ? rng.range(32, 127) : rng.range(1, 31);
          llr.push_back(coded[n] ? 8'(-int'(size)) : 8'(size));
        end
      end
      LLR_ZERO: foreach (coded[n]) llr.push_back(8'h00);
      LLR_RANDOM: foreach (coded[n]) llr.push_back(rng.byte8());
      default: llr = kfec_ref_channel::noiseless_bytes(coded, magnitude);
    endcase
    job = env.prepare(d, 1, llr, harq_addr, image);
    job.sent = kfec_ref_util::bits_to_bytes(kfec_ref_util::bytes_to_bits(payload, d.tb_size));
    return job;
  endfunction

  // Noiseless with every codeword position but the filler sent at least once, new data: the
  // data must come back.
  function bit covers_codeword(kfec_ref_desc d, int unsigned source);
    if (source != LLR_NOISELESS && source != LLR_RANDOM_MAGNITUDE) return 0;
    if (d.combine()) return 0;
    for (int unsigned r = 0; r < d.c; r++)
      if (d.e_of(r) < d.ldpc_code.n() - ((r == 0) ? d.filler : 0)) return 0;
    return 1;
  endfunction

  // The model must return the data too, which checks the encoder and the walk of the test
  // against the decoder of the model before the design sees the job.
  function kfec_tb_job clean_ldpc_job(kfec_ref_desc d, int unsigned source = LLR_NOISELESS);
    kfec_tb_job job = ldpc_job(d, source, 31);
    job.expect_sent = covers_codeword(d, source);
    if (job.expect_sent)
      kfec_tb_log::check(job.model.cqe.status == KFEC_REF_STATUS_OK && job.model.out_bytes == job.sent,
                         $sformatf("model does not return the sent data: %s", job_summary(job)));
    return job;
  endfunction

  // Combine jobs behind a new-data job on one HARQ buffer, each modelled on the HARQ bytes
  // that the jobs before it wrote back.
  function void ldpc_chain_jobs(kfec_ref_desc descs[$], int unsigned source, real ebn0_db,
                                ref kfec_tb_job jobs[$]);
    kfec_ref_mem image = new();
    longint unsigned harq_addr = 0;
    foreach (descs[i]) begin
      kfec_tb_job job;
      descs[i].flags = (descs[i].flags & ~32'h1) | 32'(i != 0);
      if (i > 0) descs[i].set_ldpc_table_addr(jobs[0].table_addr);
      job = ldpc_job(descs[i], source, 31, ebn0_db, harq_addr, image);
      if (i + 1 < descs.size()) job.harq_shared = 1;
      job.model.apply(image);
      harq_addr = job.harq_addr;
      jobs.push_back(job);
    end
  endfunction

  function string job_summary(kfec_tb_job job);
    return $sformatf("%s, table %s", job.model.message, job.desc.ldpc_code.describe());
  endfunction

  // STATISTICS
  // STAT_JOBS, STAT_CBS and STAT_HALF_ITERS of every queue against the completion entries of a
  // test that starts from reset and whose entries all have defined fields. An LDPC entry counts
  // iterations in half_iters, and the counter must add exactly that.
  task automatic check_ldpc_stats(kfec_tb_job jobs[$]);
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      int unsigned entries = 0;
      int unsigned blocks = 0;
      int unsigned iterations = 0;
      if (!env.queues[q].configured) continue;
      foreach (jobs[i]) begin
        if (jobs[i].queue != int'(q) || !jobs[i].done) continue;
        entries++;
        blocks += jobs[i].cqe_bytes[11];
        iterations += {jobs[i].cqe_bytes[9], jobs[i].cqe_bytes[8]};
      end
      env.reg_expect(queue_reg(q, Q_STAT_FIRST), entries, '1, $sformatf("STAT_JOBS of queue %0d", q));
      env.reg_expect(queue_reg(q, Q_STAT_FIRST + 12'h4), blocks, '1,
                     $sformatf("STAT_CBS of queue %0d", q));
      env.reg_expect(queue_reg(q, Q_STAT_FIRST + 12'h10), iterations, '1,
                     $sformatf("STAT_HALF_ITERS of queue %0d", q));
    end
  endtask

  // NOISELESS DECODE OF EVERY TEST CODE
  // Every committed table at rv 0 to 3, E from N - F to 1.25 N so that every position is
  // sent, random filler, all three early-termination modes. +part=0 and +part=1 take the
  // even and the odd tables.
  task automatic test_ldpc_noiseless();
    string names[$];
    int unsigned part = 2;
    int unsigned jobs = 0;
    void'($value$plusargs("part=%d", part));
    check_code_folder();
    code_names(names);
    env.setup(4, 4, 4);
    stress();
    env.start_service(rng.chance(50));
    foreach (names[i]) begin
      kfec_ref_ldpc_code matrix;
      if (part < 2 && i % 2 != part) continue;
      matrix = code(names[i]);
      for (int unsigned rv = 0; rv < 4; rv++) begin
        int unsigned filler = rng.chance(50) ? 0 : rng.range(1, largest_filler(matrix));
        int unsigned n = matrix.n();
        int unsigned e = rng.range(n - filler, n + n / 4);
        int unsigned mode = rng.range(0, 2);
        kfec_ref_desc d = one_block(matrix, filler, e, rv, et_flags(mode),
                                    (mode == ET_OFF) ? rng.range(1, 2) : rng.range(1, 8));
        kfec_tb_job job = clean_ldpc_job(d, clean_source());
        kfec_tb_log::check(job.expect_sent, $sformatf("noiseless job of %s misses positions", names[i]));
        env.submit(rng.range(0, 3), job, rng.chance(70));
        jobs++;
      end
    end
    for (int unsigned q = 0; q < 4; q++) env.doorbell(q);
    kfec_tb_log::info($sformatf("%0d noiseless LDPC jobs", jobs));
    finish();
  endtask

  // E BELOW AND ABOVE N
  // E from a few bits to well below N, where the walk leaves positions at zero, and from N
  // to several times N, where positions are added again with saturation. Random magnitudes
  // up to 127 and channel noise make the saturation matter.
  task automatic test_ldpc_e_sizes();
    env.setup(4, 3, 3);
    stress();
    env.start_service(rng.chance(50));
    for (int unsigned n_job = 0; n_job < (long_run ? 48 : 16); n_job++) begin
      kfec_ref_ldpc_code matrix = code(random_code_name());
      int unsigned n = matrix.n();
      bit below = n_job % 2 == 0;
      int unsigned e = below ? rng.range(1, n - 1) : rng.range(n, (n_job % 4 == 1) ? 4 * n : n + 64);
      int unsigned filler = rng.chance(50) ? 0 : rng.range(1, largest_filler(matrix));
      kfec_ref_desc d = one_block(matrix, filler, e, rng.range(0, 3), 0, 1);
      int unsigned source;
      kfec_tb_job job;
      d.flags = random_ldpc_flags(d);
      d.max_iter = (d.et_mode() == ET_OFF) ? rng.range(1, 3) : rng.range(1, 8);
      case (rng.range(0, 2))
        0: source = LLR_NOISELESS;
        1: source = LLR_RANDOM_MAGNITUDE;
        default: source = LLR_CHANNEL;
      endcase
      job = ldpc_job(d, source, 31, 1.0 + 0.5 * rng.range(0, 6));
      job.expect_sent = covers_codeword(d, source);
      env.submit(rng.range(0, 3), job);
    end
    finish();
  endtask

  // FILLER IN CODE BLOCK 0
  // F of 1 to 63 with one block and with several, the filler positions skipped by the walk and
  // loaded as +31, and E just covering the rest.
  task automatic test_ldpc_filler();
    env.setup(2, 3, 3);
    stress();
    env.start_service();
    for (int unsigned n_job = 0; n_job < (long_run ? 30 : 10); n_job++) begin
      kfec_ref_ldpc_code matrix = code(random_code_name());
      kfec_ref_desc d;
      kfec_tb_job job;
      int unsigned filler;
      if (n_job % 2 == 0) begin
        filler = (n_job % 4 == 0) ? largest_filler(matrix) : rng.range(1, largest_filler(matrix));
        d = one_block(matrix, filler, matrix.n() - filler + rng.range(0, 8), rng.range(0, 3), 0, 1);
      end else begin
        // Several blocks, the filler in the first only
        int unsigned c = rng.range(2, 4);
        int unsigned k = matrix.k();
        filler = rng.range(1, largest_filler(matrix, 24));
        d = ldpc_desc(matrix, c * (k - 24) - filler - 24, 24, KFEC_REF_CRC24A, matrix.n() - filler,
                      matrix.n() + rng.range(0, 40), 1, rng.range(0, 3), rng.range(1, 32), 0, 1);
      end
      kfec_tb_log::check(d.filler == filler, $sformatf("filler %0d, expected %0d", d.filler, filler));
      d.flags = random_ldpc_flags(d);
      d.max_iter = rng.range(1, 4);
      job = clean_ldpc_job(d, clean_source());
      kfec_tb_log::check(job.expect_sent, "filler job misses positions");
      env.submit(rng.range(0, 1), job);
    end
    finish();
  endtask

  // FILLER UNDER A COMBINE
  // Zero, the soft limits and their neighbours, and bytes that saturate to +31
  function byte unsigned filler_plant();
    case (rng.range(0, 7))
      0: return 8'h00;
      1: return 8'he0;
      2: return 8'h80;
      3: return 8'hff;
      4: return 8'h1e;
      5: return 8'h1f;
      6: return 8'h20;
      default: return 8'h7f;
    endcase
  endfunction

  function longint unsigned filler_harq_region(kfec_ref_desc d, bit near_zero);
    int unsigned n = d.ldpc_code.n();
    int unsigned len = d.c * kfec_ref_util::pad8(n);
    longint unsigned addr = env.alloc(len, 8);
    bit planted = 0;
    env.fill_random(addr - GUARD_BYTES, len + 2 * GUARD_BYTES);

    // Soft values near zero, so that the channel still decides
    if (near_zero)
      for (int unsigned r = 0; r < d.c; r++)
        for (int unsigned p = 0; p < n; p++)
          env.mem.write_byte(addr + r * kfec_ref_util::pad8(n) + p, 8'(int'(rng.range(0, 16)) - 8));

    // Filler bytes of block 0
    for (int unsigned p = 0; p < d.filler; p++) begin
      byte unsigned value = rng.chance(50) ? filler_plant() : rng.byte8();
      env.mem.write_byte(addr + p, value);
      planted |= kfec_ref_util::llr_from_byte(value) != 31;
    end
    if (!planted)
      env.mem.write_byte(addr + rng.range(0, d.filler - 1), 8'(int'(rng.range(0, 62)) - 32));
    return addr;
  endfunction

  // Combines with filler in code block 0 over HARQ regions of random bytes. Every other combine
  // follows a job that wrote +31 at the filler positions, so only these regions show whether the
  // gather forces them. A job whose filler bytes all saturate to +31 would show nothing, and the
  // test fails if one has none other.
  task automatic test_ldpc_filler_combine();
    int unsigned jobs[2] = '{0, 0};  // by C = 1 and C > 1
    int unsigned planted_jobs[2] = '{0, 0};
    int unsigned planted_bytes = 0;
    env.setup(2, 3, 3);
    stress();
    env.start_service();
    for (int unsigned n_job = 0; n_job < (long_run ? 36 : 12); n_job++) begin
      kfec_ref_ldpc_code matrix = code(random_code_name());
      int unsigned n = matrix.n();
      int unsigned k = matrix.k();
      bit several = n_job % 2 == 1;
      int unsigned c = several ? rng.range(2, 4) : 1;
      int unsigned filler;
      int unsigned planted = 0;
      int unsigned source = rng.chance(60) ? clean_source() : LLR_CHANNEL;
      kfec_ref_desc d;
      kfec_tb_job job;
      if (!several) begin
        filler = (n_job % 4 == 0) ? largest_filler(matrix) : rng.range(1, largest_filler(matrix));
        d = one_block(matrix, filler, rng.range(n / 4, n + n / 4), rng.range(0, 3), 0, 1);
      end else begin
        filler = (n_job % 4 == 1) ? largest_filler(matrix, 24)
                                  : rng.range(1, largest_filler(matrix, 24));
        d = ldpc_desc(matrix, c * (k - 24) - filler - 24, 24, KFEC_REF_CRC24A,
                      rng.range(n / 4, n + 40), rng.range(n / 4, n + 40), rng.range(0, c),
                      rng.range(0, 3), rng.range(1, 32), 0, 1);
      end
      kfec_tb_log::check(d.c == c && d.filler == filler, $sformatf(
                         "C = %0d and F = %0d, expected %0d and %0d", d.c, d.filler, c, filler));
      d.flags = random_ldpc_flags(d, 1);
      d.max_iter = rng.range(1, 4);
      job = ldpc_job(d, source, rng.range(4, 31), 1.0 + 0.5 * rng.range(0, 4),
                     filler_harq_region(d, rng.chance(50)));
      kfec_tb_log::check(d.combine() && job.harq_len == c * kfec_ref_util::pad8(n), $sformatf(
                         "not a combine over %0d HARQ regions: %s", c, d.to_string()));

      // Filler bytes that differ from +31 after saturation, and the model's forcing of them
      for (int unsigned p = 0; p < filler; p++) begin
        planted += kfec_ref_util::llr_from_byte(job.harq_background[GUARD_BYTES + p]) != 31;
        kfec_tb_log::check(job.model.harq_out_bytes[p] == 8'h1f, $sformatf(
                           "model writes %02h back at filler position %0d of %s",
                           job.model.harq_out_bytes[p], p, job_summary(job)));
      end
      jobs[several]++;
      planted_jobs[several] += planted != 0;
      planted_bytes += planted;
      kfec_tb_log::debug($sformatf("C=%0d F=%0d, %0d filler bytes not +31: %s", c, filler, planted,
                                   job_summary(job)));
      env.submit(rng.range(0, 1), job);
    end
    finish();
    kfec_tb_log::info($sformatf(
                      "filler bytes other than +31 in %0d of %0d one-block and %0d of %0d %s, %0d in all",
                      planted_jobs[0], jobs[0], planted_jobs[1], jobs[1], "multi-block combines",
                      planted_bytes));
    kfec_tb_log::check(planted_jobs[0] == jobs[0] && planted_jobs[1] == jobs[1] && jobs[0] != 0
                       && jobs[1] != 0, "a combine job without a filler byte other than +31");
  endtask

  // SEVERAL CODE BLOCKS WITH CRC24B
  // C of 2 to 16, each block with its CB CRC24B, e0 and e1 on both sides of N, CRC early
  // termination per block, and noisy blocks so that some CB CRCs fail.
  task automatic test_ldpc_multi_block();
    int unsigned fails = 0;
    kfec_tb_job jobs[$];
    env.setup(4, 3, 3);
    stress();
    env.start_service(rng.chance(50));
    for (int unsigned n_job = 0; n_job < (long_run ? 24 : 8); n_job++) begin
      kfec_ref_ldpc_code matrix = code(random_code_name());
      int unsigned k = matrix.k();
      int unsigned n = matrix.n();
      int unsigned c = (n_job == 0) ? 16 : rng.range(2, 6);
      int unsigned filler = rng.range(0, largest_filler(matrix, 24));
      int unsigned l_tb;
      bit [23:0] poly;
      kfec_ref_desc d;
      kfec_tb_job job;
      bit noisy = n_job % 2 == 1;
      random_tb_crc(c * (k - 24) - filler, l_tb, poly);
      d = ldpc_desc(matrix, c * (k - 24) - filler - l_tb, l_tb, poly, rng.range(n / 2, 2 * n),
                    rng.range(n, 2 * n), rng.range(0, c), noisy ? 0 : rng.range(0, 3),
                    rng.range(1, 32), 0, 1);
      kfec_tb_log::check(d.c == c, $sformatf("%0d code blocks, expected %0d", d.c, c));
      d.flags = et_flags(rng.chance(70) ? ET_CRC : rng.range(0, 2));
      d.max_iter = (d.et_mode() == ET_OFF) ? rng.range(1, 2) : rng.range(2, 8);
      job = ldpc_job(d, noisy ? LLR_CHANNEL : clean_source(), 31, 1.0 + 0.5 * rng.range(0, 3));
      job.expect_sent = covers_codeword(d, noisy ? LLR_CHANNEL : LLR_NOISELESS);
      fails += job.model.cqe.cb_crc_fail != 0;
      env.submit(rng.range(0, 3), job);
      jobs.push_back(job);
    end
    kfec_tb_log::info($sformatf("%0d of %0d multi-block jobs with failing CB CRCs", fails, jobs.size()));
    finish();
    check_ldpc_stats(jobs);
  endtask

  // THE TRANSPORT BLOCK OF TWO CODE BLOCKS
  // A = 2,000 with a 24-bit TB CRC on a rate-1/2 Z = 87 table (kb Z = 1,044) gives C = 2 and
  // F = 16 by the LDPC rule that C > 1 only when A + L_tb > kb Z. No committed table gives
  // exactly this, so the test draws one of the families' shape.
  task automatic test_ldpc_two_blocks();
    kfec_ref_ldpc_code matrix = kfec_ref_ldpc_code::random_dual_diagonal(87, 24, 12, 8);
    matrix.name = "rate 1/2 Z=87";
    kfec_tb_log::check(matrix.check() == "", $sformatf("Z = 87 table: %s", matrix.check()));
    env.setup(2, 3, 3);
    stress();
    env.start_service();
    for (int unsigned n_job = 0; n_job < 6; n_job++) begin
      int unsigned mode = n_job % 3;
      kfec_ref_desc d = ldpc_desc(matrix, 2000, 24, KFEC_REF_CRC24A, matrix.n() + rng.range(0, 200),
                                  matrix.n() + rng.range(0, 200), 1, (n_job < 3) ? 0 : rng.range(0, 3),
                                  rng.range(1, 32), et_flags(mode), (mode == ET_OFF) ? 2 : 8);
      kfec_tb_job job;
      kfec_tb_log::check(d.c == 2 && d.filler == 16, $sformatf(
                         "A = 2000 on Z = 87: C = %0d, F = %0d, expected 2 and 16", d.c, d.filler));
      job = (n_job < 4) ? clean_ldpc_job(d) : ldpc_job(d, LLR_CHANNEL, 31, 2.0);
      env.submit(rng.range(0, 1), job);
    end
    finish();
  endtask

  // HARQ CHAINS OF THREE
  // New data at rv 0, then combines at rv 2 and rv 1 on the same buffer, with write responses
  // held back behind later reads. Each combine is modelled on the bytes the job before it
  // wrote back.
  task automatic test_ldpc_harq_chain();
    int unsigned rvs[3] = '{0, 2, 1};
    env.setup(2, 3, 3);
    env.axi.cfg.set_stress(rng);
    env.axi.cfg.write_response_delay = 1;
    env.axi.cfg.write_response_delay_min = 100;
    env.axi.cfg.write_response_delay_max = 600;
    kfec_tb_log::info($sformatf("memory model: %s", env.axi.cfg.describe()));
    env.start_service();
    repeat (long_run ? 10 : 4) begin
      kfec_ref_ldpc_code matrix = code(random_code_name());
      kfec_ref_desc descs[$];
      kfec_tb_job jobs[$];
      int unsigned q = rng.range(0, 1);
      int unsigned filler = rng.chance(50) ? 0 : rng.range(1, largest_filler(matrix));
      for (int unsigned i = 0; i < 3; i++) begin
        kfec_ref_desc d = one_block(matrix, filler, rng.range(matrix.n() / 3, matrix.n()), rvs[i],
                                    et_flags(rng.chance(50) ? ET_CRC : ET_OFF), rng.range(1, 3));
        descs.push_back(d);
      end
      ldpc_chain_jobs(descs, LLR_CHANNEL, 0.5 + 0.5 * rng.range(0, 4), jobs);
      foreach (jobs[i]) env.submit(q, jobs[i], i == 2);
      env.wait_done();
    end
    env.stop_service();
    env.check_quiet();
    kfec_tb_log::check(env.axi.overtaking_reads == 0,
                       $sformatf("%0d reads overlapped a write still waiting for its response",
                                 env.axi.overtaking_reads));
  endtask

  // BUS ERRORS ON THE GATHERS
  // Two LDPC jobs in a row fail on their LLR (or HARQ) gather, then LDPC jobs with other tables
  // follow in every queue. If a failed job kept its table buffer, the fetch would wait for a
  // free buffer forever and the jobs behind would never complete.
  task automatic run_ldpc_bus_error(bit harq);
    kfec_tb_job jobs[$];
    bit [1:0] resp = rng.chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    bit [31:0] value;
    env.setup(2, 4, 4);
    stress();
    env.start_service();
    for (int unsigned n_job = 0; n_job < 2; n_job++) begin
      kfec_ref_ldpc_code matrix = code(random_code_name());
      kfec_ref_desc d = one_block(matrix, 0, rng.range(matrix.n() / 2, matrix.n()), rng.range(0, 3),
                                  et_flags(ET_CRC, harq), rng.range(1, 3));
      kfec_tb_job job = ldpc_job(d, LLR_CHANNEL, 31, 2.0);
      job.expect_bus_error = 1;
      if (harq)
        env.axi.inject(job.harq_addr + job.harq_len / 2, job.harq_addr + job.harq_len / 2 + 1, 1,
                       0, resp, RD_CLIENT_HARQ);
      else
        env.axi.inject(job.input_addr + job.input_len / 2, job.input_addr + job.input_len / 2 + 1,
                       1, 0, resp, RD_CLIENT_LLR);
      jobs.push_back(job);
      env.submit(0, job);
    end
    for (int unsigned n_job = 0; n_job < 4; n_job++) begin
      kfec_ref_ldpc_code matrix = code(random_code_name());
      kfec_ref_desc d = one_block(matrix, 0, matrix.n() + rng.range(0, 50), rng.range(0, 3),
                                  et_flags(ET_CRC), 8);
      kfec_tb_job job = clean_ldpc_job(d);
      env.submit(n_job % 2, job);
      jobs.push_back(job);
    end
    env.wait_done();
    env.stop_service();
    env.check_quiet();
    foreach (jobs[i]) begin
      int unsigned expected = (i < 2) ? KFEC_REF_STATUS_BUS_ERROR : KFEC_REF_STATUS_OK;
      kfec_tb_log::check(jobs[i].done && jobs[i].status == expected, $sformatf(
                         "%s %s, expected %s",
                         jobs[i].describe(),
                         jobs[i].done ? {"completed ", status_name(jobs[i].status)} : "did not complete",
                         status_name(expected)
                         ));
    end
    check_error_regs(0, ERR_KIND_READ, jobs[1].sq_index);
    env.reg_read(REG_IRQ_STATUS, value);
    kfec_tb_log::check(value[4], $sformatf("IRQ_STATUS %08h after bus errors on queue 0", value));
  endtask

  // BUS ERRORS ON TWO TABLES
  // Bus errors on the header or the entries of two tables in a row, then an LDPC decode with a
  // table of its own. A failed table that kept its buffer would leave none for the decode, and
  // its descriptor would wait in the fetch. Last, a descriptor read error right behind a table
  // that fails its check.
  task automatic test_ldpc_table_bus_error();
    kfec_tb_job first;
    kfec_tb_job second;
    kfec_tb_job behind;
    kfec_tb_queue sq;
    longint unsigned slot;
    ldpc_setup();
    sq = env.queues[0];
    for (int round = 0; round < 2; round++) begin
      kfec_ref_ldpc_code matrix = code(random_code_name());
      kfec_ref_desc d = one_block(matrix, rng.chance(50) ? 0 : rng.range(1, largest_filler(matrix)),
                                  matrix.n() + rng.range(0, 50), rng.range(0, 3), et_flags(ET_CRC),
                                  rng.range(1, 8));
      kfec_tb_job decode;
      first = error_job(round == 0);
      second = error_job(round != 0);
      decode = clean_ldpc_job(d);
      env.submit(0, first);
      env.submit(0, second);
      env.submit(0, decode);
      env.submit(0, neighbour());
      env.wait_done();
      kfec_tb_log::check(decode.done && decode.status == KFEC_REF_STATUS_OK, $sformatf(
                         "LDPC decode behind two table bus errors %s, expected OK (%s)",
                         decode.done ? {"completed ", status_name(decode.status)}
                                     : "did not complete",
                         job_summary(decode)));
      check_error_regs(0, ERR_KIND_FETCH, second.sq_index);
    end

    // The descriptor behind a failing table fails its first read.
    begin
      kfec_tb_ldpc_case bad = new_case("entry bad, followed by a failing descriptor read",
                                       STAGE_ENTRIES, random_code());
      bad.code.shift[rng.range(0, bad.code.entries() - 1)] = rng.range(bad.code.z, 127);
      env.submit(0, place(bad));
      behind = neighbour();
      slot = sq.sq_base + 64 * sq.sq_tail;
      env.axi.inject(slot, slot + 64, 1, 0, rng.chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR,
                     RD_CLIENT_DESC, 1);
      behind.expect_fetch_error = 1;
      env.submit(0, behind);
      env.submit(0, neighbour());
      env.wait_done();
      kfec_tb_log::check(behind.done && behind.status == KFEC_REF_STATUS_BUS_ERROR, $sformatf(
                         "job behind the failing table %s, expected BUS_ERROR",
                         behind.done ? status_name(behind.status) : "did not complete"));
      check_error_regs(0, ERR_KIND_FETCH, behind.sq_index);
    end
    env.stop_service();
    env.check_quiet();
    check_watched();
  endtask

  // ABORT IN MID-JOB
  // Queue 1 holds long LDPC jobs, and the abort lands while one of them is in flight past its
  // descriptor. Every job completes once, in order, ABORTED from the first aborted on, and
  // LDPC jobs after the abort still decode.
  task automatic test_ldpc_abort();
    kfec_tb_queue sq;
    int group;
    bit landed = 0;
    kfec_ref_ldpc_code matrix = code("r12_z96");
    env.setup(2, 4, 4);
    sq = env.queues[1];
    stress();
    env.start_service();
    repeat (8) begin
      kfec_ref_desc d = one_block(matrix, 0, matrix.n(), rng.range(0, 3), et_flags(ET_OFF),
                                  rng.range(4, 8));
      env.submit(1, ldpc_job(d, LLR_CHANNEL, 31, 2.0));
    end
    repeat (2) begin
      kfec_ref_ldpc_code other = code(random_code_name());
      env.submit(0, clean_ldpc_job(one_block(other, 0, other.n(), 0, et_flags(ET_CRC), 8)));
    end
    for (int unsigned waited = 0; waited < 400_000 && !landed; waited++) begin
      landed = sq.completions >= 1 && env.axi.read_bursts_by_id[RD_CLIENT_LLR] > 0
          && rng.chance(2);
      if (!landed) env.cycles(1);
    end
    kfec_tb_log::check(landed, "the abort found no LDPC job in flight");
    group = env.abort_groups++;
    foreach (sq.pending[i]) begin
      sq.pending[i].may_abort = 1;
      sq.pending[i].abort_group = group;
    end
    env.reg_write(queue_reg(1, Q_CTRL), 32'h2);
    env.wait_state(1, QUEUE_IDLE);
    env.refresh_sq_head(1);
    env.drain(1);
    foreach (sq.pending[i]) sq.pending[i].may_abort = 0;
    kfec_tb_log::info($sformatf("abort of LDPC jobs: %0d ABORTED, %0d OK, %0d left in the SQ",
                                sq.statuses[KFEC_REF_STATUS_ABORTED], sq.statuses[KFEC_REF_STATUS_OK],
                                sq.pending.size()));
    kfec_tb_log::check(sq.statuses[KFEC_REF_STATUS_ABORTED] >= 1, "no job completed ABORTED");
    env.enable_queue(1);
    env.doorbell(1);
    repeat (3) begin
      kfec_ref_ldpc_code other = code(random_code_name());
      env.submit(1, clean_ldpc_job(one_block(other, 0, other.n(), 0, et_flags(ET_CRC), 8)));
    end
    finish();
  endtask

  // Q-CHANNEL REQUEST IN MID-JOB
  // The request meets an LDPC job in its gathers, its iterations and its HARQ write-back, and is
  // denied each time. The jobs finish normally.
  task automatic test_ldpc_qchannel();
    int unsigned requests = 0;
    kfec_ref_ldpc_code matrix = code("r12_z96");
    env.setup(2, 4, 4);
    env.axi.cfg.set_stress(rng);
    env.axi.cfg.write_response_delay = 1;
    kfec_tb_log::info($sformatf("memory model: %s", env.axi.cfg.describe()));
    env.start_service();
    repeat (6) begin
      kfec_ref_desc d = one_block(matrix, 0, matrix.n(), 0, et_flags(ET_OFF), 8);
      env.submit(0, ldpc_job(d, LLR_CHANNEL, 31, 2.0));
    end
    for (int unsigned round = 0; round < 3; round++) begin
      bit landed = 0;
      int unsigned quiet = 0;
      for (int unsigned waited = 0; waited < 400_000 && !landed && env.outstanding() != 0;
           waited++) begin
        case (round)
          0: landed = env.axi.read_queue[RD_CLIENT_LLR].size() != 0;
          1: begin
            quiet = (env.axi.idle() && env.axi.read_bursts_by_id[RD_CLIENT_LLR] != 0) ? quiet + 1 : 0;
            landed = quiet >= 200;
          end
          default: landed = env.axi.write_open(WR_CLIENT_HARQ);
        endcase
        if (!landed) env.cycles(1);
      end
      if (!landed) break;
      q_request(rng.range(20, 1500));
      requests++;
    end
    kfec_tb_log::check(requests == 3, $sformatf("only %0d of 3 requests met an LDPC job", requests));
    finish();
  endtask

  // RESET IN MID-JOB
  // Reset lands during an LDPC job's LLR gather, its iterations with the bus quiet, and its
  // HARQ write-back. The first cycle after each reset carries a register read and write, and
  // LDPC jobs decode after the resets.
  task automatic test_ldpc_reset();
    for (int unsigned round = 0; round < 3; round++) begin
      bit [31:0] id_value;
      bit [1:0] id_resp;
      bit [1:0] write_resp;
      bit landed = 0;
      int unsigned quiet = 0;
      string where;
      env.setup(4, 3, 3);
      stress();
      env.start_service(rng.chance(50));
      repeat (3) begin
        kfec_ref_ldpc_code matrix = code((round == 1) ? "r12_z96" : random_code_name());
        kfec_ref_desc d = one_block(matrix, 0, matrix.n(), rng.range(0, 3), et_flags(ET_OFF), 8);
        env.submit(rng.range(0, 3), ldpc_job(d, LLR_CHANNEL, 31, 2.0));
      end
      for (int unsigned waited = 0; waited < 300_000 && !landed; waited++) begin
        case (round)
          0: landed = env.axi.read_queue[RD_CLIENT_LLR].size() != 0 && env.axi.read_bursts > 10;
          1: begin
            quiet = (env.axi.idle() && env.axi.read_bursts_by_id[RD_CLIENT_LLR] != 0) ? quiet + 1 : 0;
            landed = quiet >= 300;
          end
          default: landed = env.axi.write_open(WR_CLIENT_HARQ);
        endcase
        if (!landed) env.cycles(1);
      end
      where = (round == 0) ? "an LLR gather" : (round == 1) ? "the iterations" : "a HARQ write-back";
      kfec_tb_log::check(landed && env.outstanding() != 0, $sformatf(
                         "reset round %0d did not land during %s", round, where));
      kfec_tb_log::info($sformatf(
                        "reset %0d during %s with %0d jobs outstanding, %0d read and %0d write bursts open",
                        round,
                        where,
                        env.outstanding(),
                        env.axi.read_outstanding,
                        env.axi.write_outstanding
                        ));
      env.regs.max_delay = 0;
      env.apply_reset(rng.range(2, 20));
      fork
        env.regs.read(REG_ID, id_value, id_resp);
        env.regs.write(REG_IRQ_ENABLE, 32'h66, write_resp);
      join
      kfec_tb_log::check(id_resp == AXI_RESP_OKAY && id_value == ID_VALUE, $sformatf(
                         "ID read in the first cycle after reset: %08h, response %0d",
                         id_value,
                         id_resp
                         ));
      kfec_tb_log::check(write_resp == AXI_RESP_OKAY, "write in the first cycle after reset refused");
      env.reg_expect(REG_IRQ_ENABLE, 32'h66, '1, "IRQ_ENABLE written in the first cycle after reset");
      env.reg_write(REG_IRQ_ENABLE, 0);
      check_reset_values();
      env.axi.reset_counters();
    end
    // Both table buffers must be free again after the resets.
    env.setup(4, 3, 3);
    env.start_service();
    repeat (5) begin
      kfec_ref_ldpc_code matrix = code(random_code_name());
      env.submit(rng.range(0, 3), clean_ldpc_job(one_block(matrix, 0, matrix.n(), 0, et_flags(ET_CRC), 8)));
    end
    finish();
  endtask

  // MIXED DECODERS
  // Turbo, convolutional and LDPC decode jobs at random over the four queues, then runs of each
  // kind right behind the other: LDPC after turbo, turbo after LDPC, LDPC after convolutional
  // and convolutional after LDPC, in one queue.
  function kfec_tb_job mixed_job(int unsigned kind);
    case (kind)
      0: begin
        int unsigned k = k_at(rng.range(0, 100));
        kfec_ref_desc d = turbo_desc(k - 24, 24, KFEC_REF_CRC24A, 0, rng.range(k / 2, 3 * k), 0,
                                     rng.range(0, 3), rng.range(1, 32), 0, 1);
        d.flags = et_flags(random_et(d));
        d.max_iter = random_iter(d.et_mode(), k);
        return env.decode_job(d, rng.chance(50) ? LLR_CHANNEL : clean_source(), 31,
                              0.25 * rng.range(0, 12));
      end
      1: begin
        int unsigned k = rng.range(16, 512);
        int unsigned l_tb;
        bit [23:0] poly;
        random_tb_crc(k, l_tb, poly);
        return env.decode_job(cc_desc(k, l_tb, poly, rng.range(k, 3 * k + 30), rng.range(1, 32)),
                              rng.chance(50) ? LLR_CHANNEL : clean_source(), 31,
                              0.25 * rng.range(0, 16));
      end
      default: begin
        kfec_ref_ldpc_code matrix = code(random_code_name());
        kfec_ref_desc d = one_block(matrix, rng.chance(70) ? 0 : rng.range(1, largest_filler(matrix)),
                                    rng.range(matrix.n() / 2, 3 * matrix.n() / 2), rng.range(0, 3),
                                    0, 1);
        d.flags = random_ldpc_flags(d);
        d.max_iter = (d.et_mode() == ET_OFF) ? rng.range(1, 3) : rng.range(1, 8);
        return ldpc_job(d, rng.chance(50) ? LLR_CHANNEL : clean_source(), 31,
                        1.0 + 0.5 * rng.range(0, 6));
      end
    endcase
  endfunction

  task automatic test_ldpc_mixed();
    int unsigned pairs[4][2] = '{'{0, 2}, '{2, 0}, '{1, 2}, '{2, 1}};
    env.setup(4, 3, 3);
    stress();
    env.start_service(rng.chance(50));
    for (int unsigned n_job = 0; n_job < (long_run ? 80 : 30); n_job++) begin
      env.submit(rng.range(0, 3), mixed_job(rng.range(0, 2)), rng.chance(80));
      if (rng.chance(10)) env.submit(rng.range(0, 3), env.random_encode(rng.chance(50), 3000, 3000));
    end
    for (int unsigned q = 0; q < 4; q++) env.doorbell(q);
    env.wait_done();
    foreach (pairs[i]) begin
      kfec_tb_job jobs[$];
      for (int unsigned j = 0; j < 4; j++) jobs.push_back(mixed_job(pairs[i][j%2]));
      foreach (jobs[j]) env.submit(0, jobs[j], j == 3);
      env.wait_done();
    end
    finish();
  endtask

  // THREE TABLES BACK TO BACK
  // Three LDPC jobs with different tables in a row, so the third job's table waits for a buffer
  // behind two held ones, and every later descriptor waits with it. Some rounds share one
  // table between two jobs, and some spread the jobs over queues.
  task automatic test_ldpc_tables();
    env.setup(4, 3, 3);
    stress();
    env.start_service(rng.chance(50));
    for (int unsigned round = 0; round < (long_run ? 12 : 5); round++) begin
      kfec_tb_job jobs[$];
      string first = random_code_name();
      for (int unsigned i = 0; i < 3; i++) begin
        string name = random_code_name();
        kfec_ref_ldpc_code matrix;
        kfec_ref_desc d;
        kfec_tb_job job;
        while (i > 0 && name == jobs[i-1].desc.ldpc_code.name) name = random_code_name();
        if (round == 3 && i == 2) name = first;
        if (i == 0) name = first;
        matrix = code(name);
        d = one_block(matrix, rng.chance(50) ? 0 : rng.range(1, largest_filler(matrix)),
                      rng.range(matrix.n() - 63, matrix.n() + 100), rng.range(0, 3), et_flags(ET_CRC),
                      rng.range(1, 8));
        if (round == 3 && i == 2) d.set_ldpc_table_addr(jobs[0].table_addr);
        job = (i == 1 && rng.chance(50)) ? ldpc_job(d, LLR_CHANNEL, 31, 2.5) : clean_ldpc_job(d);
        jobs.push_back(job);
      end
      if (round % 2 == 0) begin
        foreach (jobs[i]) env.submit(0, jobs[i], i == 2);
      end else begin
        foreach (jobs[i]) env.submit(i, jobs[i]);
        env.submit(3, env.random_encode(0));
      end
      env.wait_done();
    end
    finish();
  endtask

  // DECISION COPIES UNDER A SLOW OUTPUT
  // Rate 5/6 with K = 1,920 in CRC mode: the CRC check of a copy takes longer than an
  // iteration, and W and B of the hard-bit output are held back, so the decoder must wait at an
  // iteration boundary before it writes a copy still being read. Noisy blocks pass their CRC
  // after a few iterations.
  task automatic test_ldpc_copies();
    kfec_ref_ldpc_code matrix = code("r56_z96");
    int unsigned stops = 0;
    env.setup(2, 4, 4);
    env.axi.cfg.set_stress(rng);
    env.axi.cfg.w_ready_pct = 10;
    env.axi.cfg.aw_ready_pct = 30;
    env.axi.cfg.write_response_delay = 1;
    env.axi.cfg.write_response_delay_min = 200;
    env.axi.cfg.write_response_delay_max = 800;
    kfec_tb_log::info($sformatf("memory model: %s", env.axi.cfg.describe()));
    env.start_service();
    // Blocks are drawn until enough of them stop in mid-range, which the model tells.
    for (int unsigned n_job = 0; n_job < 40 && stops < (long_run ? 20 : 6); n_job++) begin
      kfec_ref_desc d = one_block(matrix, 0, matrix.n(), 0, et_flags(ET_CRC), 8);
      kfec_tb_job job = ldpc_job(d, LLR_CHANNEL, 31, 3.5 + 0.25 * rng.range(0, 4));
      if (job.model.cqe.half_iters > 1 && job.model.cqe.half_iters < 8) stops++;
      env.submit(n_job % 2, job);
    end
    kfec_tb_log::info($sformatf("%0d blocks stop by CRC after two to seven iterations", stops));
    kfec_tb_log::check(stops >= 3, "too few blocks stop by CRC in mid-range");
    finish();
  endtask

  // DESCRIPTOR AND TABLE CHECKS
  // A table that fails one check of the interface specification, on a copy of a test code.
  // Every kind leaves the table invalid whatever else it changes.
  function void break_table(kfec_ref_ldpc_code matrix, int unsigned kind);
    kfec_ref_ints_t first;
    kfec_ref_ints_t weight;
    int unsigned j = rng.range(0, matrix.count() - 1);
    matrix.rows(first, weight);
    case (kind)
      0: matrix.z = rng.chance(50) ? rng.range(0, 7) : rng.range(97, 255);
      1: matrix.nb = rng.range(25, 31);
      2: matrix.mb = rng.chance(50) ? rng.range(0, 3) : rng.range(13, 15);
      3: matrix.nb = matrix.mb;
      4: matrix.clear();
      5: begin
        // Rows of 20 entries appended until the count passes 96
        while (matrix.count() <= 96) begin
          kfec_ref_ints_t columns;
          kfec_ref_ints_t shifts;
          for (int unsigned c = 0; c < 20; c++) begin
            columns.push_back(c % matrix.nb);
            shifts.push_back(0);
          end
          matrix.add_row(columns, shifts);
        end
      end
      6: matrix.column[j] = rng.range(matrix.nb, 31);
      7: matrix.shift[j] = rng.range(matrix.z, 127);
      8: begin
        // Two block rows joined into one
        int unsigned row = rng.range(0, first.size() - 2);
        matrix.last[first[row]+weight[row]-1] = 1'b0;
      end
      9: matrix.last[matrix.count() - 1] = 1'b0;
      10: matrix.column[first[0] + 1] = matrix.column[first[0]];
      11: begin
        // Column nb - 1 taken out of every block row that holds it
        int unsigned gone = matrix.nb - 1;
        foreach (first[i]) begin
          for (int e = first[i]; e < first[i] + weight[i]; e++) begin
            if (matrix.column[e] != gone) continue;
            for (int unsigned c = 0; c < gone; c++) begin
              bit taken = 1'b0;
              for (int f = first[i]; f < first[i] + weight[i]; f++) if (matrix.column[f] == c) taken = 1'b1;
              if (!taken) begin
                matrix.column[e] = c;
                break;
              end
            end
          end
        end
      end
      default: matrix.k0[rng.range(0, 3)] = rng.range(matrix.n(), 65535);
    endcase
  endfunction

  // An LDPC descriptor whose first failing check is the one given
  function kfec_ref_desc ldpc_invalid(kfec_ref_check_e check, int unsigned kind);
    kfec_ref_ldpc_code matrix = code(random_code_name());
    kfec_ref_desc d = one_block(matrix, 0, matrix.n(), rng.range(0, 3), et_flags(ET_CRC),
                                rng.range(1, 8));
    case (check)
      CHECK_LDPC_TABLE_ADDR:
      d.set_ldpc_table_addr(env.alloc(256, 8) + 64'(rng.range(1, 7)));
      CHECK_LDPC_TABLE: begin
        kfec_ref_ldpc_code broken = matrix.copy();
        break_table(broken, kind);
        broken.name = $sformatf("%s broken by kind %0d", matrix.name, kind);
        d.ldpc_code = broken;
      end
      CHECK_LDPC_C: d.c = rng.chance(50) ? 0 : rng.range(17, 255);
      CHECK_LDPC_C_MINUS: d.c_minus = rng.range(1, 255);
      CHECK_LDPC_FILLER: d.filler = rng.range(64, 255);
      CHECK_LDPC_RV: d.rv = rng.range(4, 255);
      CHECK_LDPC_SIZES: d.tb_size = d.tb_size + rng.range(1, 7);
      CHECK_LDPC_MULTI_BLOCK: begin
        // Two blocks of K = 96 whose sizes add up, for a TB that fits one
        d = ldpc_desc(code("r12_z8"), 80, 0, 0, 0, 200, 0, 0, rng.range(1, 32), 0, 2);
        d.c = 2;
        d.filler = rng.range(48, 63);
        d.tb_size = 2 * 96 - 48 - d.filler;
      end
      CHECK_LDPC_FIRST_BLOCK: begin
        // K = 80 with F = 56 in sixteen blocks: the sizes add up, but block 0 holds only
        // filler and CRC
        kfec_ref_ldpc_code tiny = kfec_ref_ldpc_code::random_dual_diagonal(8, 14, 4);
        tiny.name = "Z=8 kb=10";
        d = kfec_ref_ldpc_job::build(tiny, 16 * 56 - 56, 0, 0, 0, 200, 0, 0, rng.range(1, 32), 0, 2);
        d.c = 16;
        d.filler = 56;
      end
      CHECK_LDPC_MAX_ITER: d.max_iter = rng.chance(50) ? 0 : rng.range(9, 255);
      CHECK_LDPC_ET_MODE: d.flags = d.flags | 32'h6;
      default: begin
        d = ldpc_desc(matrix, matrix.k() - 16, 16, KFEC_REF_CRC16, 0, matrix.n(), 0, 0,
                      rng.range(1, 32), 0, 4);
        d.flags = et_flags(ET_CRC);
      end
    endcase
    return d;
  endfunction

  // Every LDPC check failing alone, table faults of every kind, a bus error on a table read,
  // and valid LDPC jobs between them that must still find a table buffer.
  task automatic test_ldpc_desc_errors();
    kfec_tb_job jobs[$];
    env.setup(2, 4, 4);
    stress();
    env.start_service(rng.chance(50));
    for (int check = CHECK_LDPC_TABLE_ADDR; check <= CHECK_LDPC_ET_CRC; check++) begin
      int unsigned kinds = (check == CHECK_LDPC_TABLE) ? 13 : 1;
      for (int unsigned kind = 0; kind < kinds; kind++) begin
        kfec_ref_desc d = ldpc_invalid(kfec_ref_check_e'(check), kind);
        kfec_tb_job job;
        kfec_ref_ldpc_code other = code(random_code_name());
        kfec_tb_log::check(d.validate() == check, $sformatf(
                           "invalid LDPC descriptor fails %s, not %s",
                           kfec_ref_check_text(d.validate()),
                           kfec_ref_check_text(kfec_ref_check_e'(check))
                           ));
        job = env.prepare(d);
        kfec_tb_log::check(job.model.cqe.status == KFEC_REF_STATUS_DESC_ERROR, $sformatf(
                           "model gives status %0d for %s", job.model.cqe.status, job.model.message));
        env.submit(rng.range(0, 1), job);
        jobs.push_back(job);
        if (rng.chance(50)) begin
          job = clean_ldpc_job(one_block(other, 0, other.n(), 0, et_flags(ET_CRC), 8));
          env.submit(rng.range(0, 1), job);
          jobs.push_back(job);
        end
      end
    end
    // A bus error on the header or on an entry beat
    repeat (2) begin
      kfec_ref_ldpc_code matrix = code(random_code_name());
      kfec_tb_job job = clean_ldpc_job(one_block(matrix, 0, matrix.n(), 0, et_flags(ET_CRC), 8));
      longint unsigned at = job.table_addr + 8 * rng.range(0, (job.table_len - 1) / 8);
      job.expect_fetch_error = 1;
      job.expect_sent = 0;
      env.axi.inject(at, at + 1, 1, 0, rng.chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR,
                     RD_CLIENT_DESC);
      env.submit(0, job);
      jobs.push_back(job);
    end
    repeat (3) begin
      kfec_ref_ldpc_code matrix = code(random_code_name());
      kfec_tb_job job = clean_ldpc_job(one_block(matrix, 0, matrix.n(), 0, et_flags(ET_CRC), 8));
      env.submit(rng.range(0, 1), job);
      jobs.push_back(job);
    end
    finish();
    foreach (jobs[i])
      kfec_tb_log::check(jobs[i].done, $sformatf("%s did not complete", jobs[i].describe()));
    check_ldpc_stats(jobs);
  endtask

  // CRC STOP AFTER THE FIRST ITERATION
  // Noiseless blocks of every committed test code in CRC mode, whose first decision copy passes
  // its CRC: every block must stop after one iteration and report it. One block and two blocks
  // per code, at most two to eight iterations. A line per job names the table and both counts.
  task automatic test_ldpc_crc_stop();
    string names[$];
    kfec_tb_job jobs[$];
    check_code_folder();
    code_names(names);
    env.setup(2, 4, 4);
    stress();
    env.start_service();
    foreach (names[i]) begin
      kfec_ref_ldpc_code matrix = code(names[i]);
      for (int unsigned c = 1; c <= 2; c++) begin
        kfec_ref_desc d;
        kfec_tb_job job;
        if (c == 1) begin
          d = one_block(matrix, rng.chance(50) ? 0 : rng.range(1, largest_filler(matrix)),
                        matrix.n(), 0, et_flags(ET_CRC), rng.range(2, 8));
        end else begin
          int unsigned filler = rng.range(0, largest_filler(matrix, 24));
          d = ldpc_desc(matrix, 2 * (matrix.k() - 24) - filler, 0, 0, matrix.n(), matrix.n(), 1,
                        0, rng.range(1, 32), et_flags(ET_CRC), rng.range(2, 8));
        end
        job = clean_ldpc_job(d);
        kfec_tb_log::check(job.model.cqe.half_iters == c, $sformatf(
                           "model: %0d iterations for %0d noiseless blocks of %s",
                           job.model.cqe.half_iters, c, names[i]));
        env.submit(rng.range(0, 1), job);
        jobs.push_back(job);
      end
    end
    finish();
    foreach (jobs[i])
      kfec_tb_log::info($sformatf("CRC stop: %s C=%0d max_iter=%0d: %0d iterations, model %0d%s",
                                  jobs[i].desc.ldpc_code.name, jobs[i].desc.c,
                                  jobs[i].desc.max_iter, jobs[i].half_iters,
                                  jobs[i].model.cqe.half_iters,
                                  (jobs[i].half_iters == jobs[i].model.cqe.half_iters) ? "" : " DIFFERS"));
  endtask

  // DISPATCH
  task automatic run(string name);
    case (name)
      "ldpc_noiseless": test_ldpc_noiseless();
      "ldpc_e_sizes": test_ldpc_e_sizes();
      "ldpc_filler": test_ldpc_filler();
      "ldpc_filler_combine": test_ldpc_filler_combine();
      "ldpc_multi_block": test_ldpc_multi_block();
      "ldpc_two_blocks": test_ldpc_two_blocks();
      "ldpc_harq_chain": test_ldpc_harq_chain();
      "ldpc_bus_err_llr": run_ldpc_bus_error(0);
      "ldpc_bus_err_harq": run_ldpc_bus_error(1);
      "ldpc_abort": test_ldpc_abort();
      "ldpc_qchannel": test_ldpc_qchannel();
      "ldpc_reset": test_ldpc_reset();
      "ldpc_mixed": test_ldpc_mixed();
      "ldpc_tables": test_ldpc_tables();
      "ldpc_copies": test_ldpc_copies();
      "ldpc_desc_errors": test_ldpc_desc_errors();
      "ldpc_crc_stop": test_ldpc_crc_stop();
      "ldpc_table_bus_error": test_ldpc_table_bus_error();
      default: super.run(name);
    endcase
  endtask
endclass
