// DECODE TESTS
class kfec_tb_dec_tests extends kfec_tb_tests;
  int unsigned et_stops_crc;  // noisy blocks stopped by CRC after more than one half-iteration
  int unsigned et_stops_hard;  // blocks stopped by unchanged decisions before the last iteration

  function new(kfec_tb_env env, longint unsigned seed);
    super.new(env, seed);
  endfunction

  // DESCRIPTORS
  function int unsigned et_flags(int unsigned mode, bit combine = 0);
    return (mode << FLAG_ET_LSB) | 32'(combine);
  endfunction

  function kfec_ref_desc turbo_desc(int unsigned a, int unsigned l_tb, bit [23:0] poly,
                                    int unsigned e0, int unsigned e1, int unsigned e_switch,
                                    int unsigned rv, int unsigned cols, int unsigned flags,
                                    int unsigned max_iter);
    return kfec_ref_desc_builder::build(KFEC_REF_OP_TURBO_DEC, a, l_tb, poly, e0, e1, e_switch, rv,
                                        cols, flags, max_iter, 0, 0, 0);
  endfunction

  function kfec_ref_desc cc_desc(int unsigned k, int unsigned l_tb, bit [23:0] poly,
                                 int unsigned e, int unsigned cols);
    return kfec_ref_desc_builder::build(KFEC_REF_OP_CC_DEC, k - l_tb, l_tb, poly, 0, e, 0, 0, cols,
                                        0, 1, 0, 0, 0);
  endfunction

  function bit [23:0] random_poly(int unsigned len);
    if (len == 0) return 0;
    return 24'(rng.next()) & (24'hff_ffff >> (24 - len));
  endfunction

  // A TB CRC for a block of B bits: none, 16 or 24 bits, of which 24 allows CRC early
  // termination on one block.
  function void random_tb_crc(int unsigned b, output int unsigned l_tb, output bit [23:0] poly);
    case (rng.range(0, 6))
      0, 1: begin
        l_tb = 24;
        poly = KFEC_REF_CRC24A;
      end
      2: begin
        l_tb = 24;
        poly = KFEC_REF_CRC24B;
      end
      3: begin
        l_tb = 24;
        poly = random_poly(24);
      end
      4: begin
        l_tb = 16;
        poly = KFEC_REF_CRC16;
      end
      5: begin
        l_tb = rng.range(1, 23);
        poly = random_poly(l_tb);
      end
      default: begin
        l_tb = 0;
        poly = 0;
      end
    endcase
    if (l_tb >= b) begin
      l_tb = 0;
      poly = 0;
    end
  endfunction

  // An early-termination mode that the descriptor allows.
  function int unsigned random_et(kfec_ref_desc d);
    bit crc_allowed = d.c > 1 || d.tb_crc_len == 24;
    int unsigned pick = rng.range(0, 9);
    if (crc_allowed && pick < 6) return ET_CRC;
    if (pick < 8) return ET_HARD;
    return ET_OFF;
  endfunction

  // Few iterations where nothing stops the decoder early, to keep the model quick.
  function int unsigned random_iter(int unsigned et_mode, int unsigned k);
    if (et_mode == ET_OFF && !long_run) return rng.range(1, k > 2048 ? 1 : 3);
    return rng.range(1, 8);
  endfunction

  function int unsigned index_of(int unsigned k);
    for (int unsigned i = 0; i < k_count(); i++) if (k_at(i) == k) return i;
    kfec_tb_log::fatal($sformatf("K %0d is not in the QPP table", k));
    return 0;
  endfunction

  function int unsigned buffer_size(int unsigned k);
    return 3 * 32 * ((k + 4 + 31) / 32);
  endfunction

  // A noiseless source: the model's coded bits at +-31 or at random magnitudes.
  function int unsigned clean_source();
    return rng.chance(50) ? LLR_NOISELESS : LLR_RANDOM_MAGNITUDE;
  endfunction

  // Noiseless, rv 0 and E of at least K + 4 on every block: the data must come back.
  function bit returns_data(kfec_ref_desc d, int unsigned source, bit combine = 0);
    if (source != LLR_NOISELESS && source != LLR_RANDOM_MAGNITUDE) return 0;
    if (d.rv != 0 || combine) return 0;
    for (int unsigned r = 0; r < d.c; r++) if (d.e_of(r) < d.k_of(r) + 4) return 0;
    return 1;
  endfunction

  function kfec_tb_job clean_job(kfec_ref_desc d, int unsigned source = LLR_NOISELESS);
    kfec_tb_job job = env.decode_job(d, source, 31);
    job.expect_sent = returns_data(d, source);
    return job;
  endfunction

  // A new-data job followed by combine jobs on the same HARQ buffer. Each model sees the
  // HARQ regions that the jobs before it wrote back.
  function void harq_chain_jobs(kfec_ref_desc descs[$], int unsigned source, real ebn0_db,
                                ref kfec_tb_job jobs[$]);
    kfec_ref_mem image = new();
    longint unsigned harq_addr = 0;
    foreach (descs[i]) begin
      kfec_tb_job job;
      descs[i].flags = (descs[i].flags & ~32'h1) | 32'(i != 0);
      job = env.decode_job(descs[i], source, 31, ebn0_db, harq_addr, image);
      if (i + 1 < descs.size()) job.harq_shared = 1;
      job.model.apply(image);
      harq_addr = job.harq_addr;
      jobs.push_back(job);
    end
  endfunction

  // Counts the blocks of a job that stopped early for a reason other than a clean input.
  function void count_et_stops(kfec_tb_job job);
    for (int unsigned r = 0; r < job.model.block_half_iters.size(); r++) begin
      int half_iters = job.model.block_half_iters[r];
      if (job.desc.et_mode() == ET_CRC && half_iters > 1 && half_iters < 2 * job.desc.max_iter
          && job.model.block_et_crc_pass[r])
        et_stops_crc++;
      if (job.desc.et_mode() == ET_HARD && half_iters < 2 * job.desc.max_iter) et_stops_hard++;
    end
  endfunction

  task automatic finish();
    env.wait_done();
    env.stop_service();
    env.check_quiet();
  endtask

  // NOISELESS DECODE OF EVERY K
  // +part=0 and +part=1 take the even and the odd rows of the table, so the sweep can run as
  // two tests; without +part it takes every row.
  task automatic test_dec_k_sweep();
    int part = -1;
    void'($value$plusargs("part=%d", part));
    env.setup(4, 4, 4);
    stress();
    env.start_service();
    repeat (long_run ? 2 : 1) begin
      for (int unsigned i = 0; i < k_count(); i++) begin
        int unsigned k = k_at(i);
        int unsigned l_tb;
        bit [23:0] poly;
        int unsigned et_mode;
        int unsigned source;
        kfec_ref_desc d;
        if (part >= 0 && i % 2 != part) continue;
        source = clean_source();
        random_tb_crc(k, l_tb, poly);
        d = turbo_desc(k - l_tb, l_tb, poly, 0, rng.range(k + 4, 3 * k + 12), 0, 0,
                       rng.range(1, 32), 0, 1);
        et_mode = random_et(d);
        d.flags = et_flags(et_mode);
        d.max_iter = random_iter(et_mode, k);
        kfec_tb_log::check(d.c == 1 && d.k_plus == k && d.filler == 0,
                           $sformatf("K %0d sweep descriptor: %s", k, d.to_string()));
        env.submit(rng.range(0, 3), clean_job(d, source));
      end
    end
    finish();
  endtask

  // K = 40: BOTH ENGINES, SHORTER THAN ONE WINDOW
  task automatic test_dec_k40();
    int unsigned count = long_run ? 80 : 20;
    env.setup(2, 4, 4);
    stress();
    env.start_service(rng.chance(50));
    for (int unsigned n = 0; n < count; n++) begin
      int unsigned l_tb;
      bit [23:0] poly;
      int unsigned b = (n < 4) ? 40 : rng.range(1, 40);
      int unsigned source;
      int unsigned e = (n < 4) ? rng.range(44, 132) : random_e(40);
      int unsigned et_mode;
      real ebn0_db = 0.1 * rng.range(0, 40);
      kfec_ref_desc d;
      random_tb_crc(b, l_tb, poly);
      if (rng.chance(5)) e = E_MAX;
      d = turbo_desc(b - l_tb, l_tb, poly, 0, e, 0, (n < 4) ? 0 : rng.range(0, 3),
                     rng.range(1, 32), 0, 1);
      et_mode = random_et(d);
      d.flags = et_flags(et_mode);
      d.max_iter = rng.range(1, 8);
      kfec_tb_log::check(d.k_plus == 40 && d.c == 1, "K = 40 descriptor");
      if (n % 5 == 4) begin
        // Combine onto the HARQ buffer of a new-data job, back to back.
        kfec_ref_desc descs[$];
        kfec_tb_job jobs[$];
        kfec_ref_desc second = d.copy();
        second.rv = rng.range(0, 3);
        second.e1 = random_e(40);
        descs = '{d, second};
        harq_chain_jobs(descs, LLR_CHANNEL, ebn0_db, jobs);
        env.submit(0, jobs[0], 0);
        env.submit(0, jobs[1]);
        continue;
      end
      case (rng.range(0, 4))
        0, 1: source = clean_source();
        2, 3: source = LLR_CHANNEL;
        default: source = LLR_RANDOM;
      endcase
      if (source == LLR_CHANNEL) begin
        env.submit(rng.range(0, 1), env.decode_job(d, source, 31, ebn0_db));
      end else begin
        env.submit(rng.range(0, 1), clean_job(d, source));
      end
    end
    finish();
  endtask

  // REDUNDANCY VERSION 3 WITH E BELOW K
  task automatic test_dec_rv3_short();
    env.setup(2, 3, 3);
    stress();
    env.start_service();
    for (int unsigned n = 0; n < (long_run ? 60 : 10); n++) begin
      int unsigned index = rng.range(0, long_run ? k_count() - 1 : 120);
      int unsigned k = k_at(index);
      int unsigned l_tb;
      bit [23:0] poly;
      kfec_ref_desc d;
      random_tb_crc(k, l_tb, poly);
      d = turbo_desc(k - l_tb, l_tb, poly, 0, rng.range(1, k - 1), 0, 3, rng.range(1, 32), 0, 1);
      d.flags = et_flags(random_et(d));
      d.max_iter = rng.range(1, 4);
      env.submit(rng.range(0, 1), env.decode_job(d, rng.chance(50) ? LLR_NOISELESS : LLR_CHANNEL,
                                                 31, 3.0));
    end
    // rv 0 and then rv 3 combined, each below K: together they decode
    repeat (long_run ? 8 : 2) begin
      int unsigned k = k_at(rng.range(0, 80));
      kfec_ref_desc descs[$];
      kfec_tb_job jobs[$];
      kfec_ref_desc first = turbo_desc(k - 24, 24, KFEC_REF_CRC24A, 0, rng.range(k / 2, k - 1), 0,
                                       0, rng.range(1, 32), et_flags(ET_CRC), 8);
      kfec_ref_desc second = first.copy();
      second.rv = 3;
      second.e1 = rng.range(k / 2, k - 1);
      descs = '{first, second};
      harq_chain_jobs(descs, LLR_NOISELESS, 0.0, jobs);
      env.submit(1, jobs[0], 0);
      env.submit(1, jobs[1]);
    end
    // Two blocks, both below K, rv 3
    repeat (long_run ? 4 : 1) begin
      kfec_ref_desc d = turbo_desc(rng.range(6200, 9000), 24, KFEC_REF_CRC24A, 0, 0, 0, 3,
                                   rng.range(1, 32), 0, 1);
      d.e_switch = 1;
      d.e0 = rng.range(1, (d.c_minus == 0 ? d.k_plus : d.k_minus) - 1);
      d.e1 = rng.range(1, d.k_plus - 1);
      d.flags = et_flags(ET_CRC);
      d.max_iter = 2;
      env.submit(0, env.decode_job(d, LLR_NOISELESS));
    end
    finish();
  endtask

  // FILLER BITS IN THE FIRST CODE BLOCK
  task automatic test_dec_filler();
    int unsigned done_single = 0;
    int unsigned done_multi = 0;
    env.setup(2, 3, 3);
    stress();
    env.start_service();
    while (done_single < (long_run ? 40 : 8)) begin
      int unsigned index = rng.range(1, long_run ? k_count() - 1 : 100);
      int unsigned k = k_at(index);
      int unsigned gap = k - k_at(index - 1);
      int unsigned f = rng.range(1, gap - 1 > 63 ? 63 : gap - 1);
      int unsigned source = rng.chance(60) ? clean_source() : LLR_CHANNEL;
      int unsigned e = rng.chance(60) ? rng.range(k + 4, 3 * k + 12) : random_e(k);
      kfec_ref_desc d = turbo_desc(k - f - 24, 24, KFEC_REF_CRC24A, 0, e, 0,
                                   rng.chance(60) ? 0 : rng.range(1, 3), rng.range(1, 32), 0, 1);
      if (d.filler != f || d.c != 1) continue;
      d.flags = et_flags(random_et(d));
      d.max_iter = random_iter(d.et_mode(), k);
      if (source == LLR_CHANNEL) env.submit(rng.range(0, 1), env.decode_job(d, source, 31, 2.5));
      else env.submit(rng.range(0, 1), clean_job(d, source));
      done_single++;
    end
    // Several blocks, segmentation gives filler in block 0
    while (done_multi < (long_run ? 8 : 2)) begin
      int unsigned a = rng.range(6200, long_run ? 40000 : 13000);
      kfec_ref_desc d = turbo_desc(a, 24, KFEC_REF_CRC24A, 0, 0, 0, rng.chance(50) ? 0 : 2,
                                   rng.range(1, 32), 0, 1);
      if (d.filler == 0) continue;
      d.e_switch = rng.range(0, d.c);
      d.e0 = rng.range(d.k_plus + 4, 3 * d.k_plus + 12);
      d.e1 = rng.range(d.k_plus + 4, 3 * d.k_plus + 12);
      d.flags = et_flags(rng.chance(70) ? ET_CRC : ET_HARD);
      d.max_iter = rng.range(1, 4);
      env.submit(rng.range(0, 1), clean_job(d, clean_source()));
      done_multi++;
    end
    // The largest filler: one block of K = 6144 holding 6081 bits
    begin
      kfec_ref_desc d = turbo_desc(6057, 24, KFEC_REF_CRC24A, 0, 3 * 6144 + 12, 0, 0, 32,
                                   et_flags(ET_CRC), 4);
      kfec_tb_log::check(d.filler == 63 && d.k_plus == 6144 && d.c == 1,
                         $sformatf("largest filler descriptor: %s", d.to_string()));
      env.submit(0, clean_job(d, LLR_RANDOM_MAGNITUDE));
    end
    finish();
  endtask

  // TRANSPORT BLOCKS OF SEVERAL CODE BLOCKS
  task automatic test_dec_multi_block();
    int unsigned count = long_run ? 12 : 3;
    // A job completes only after every earlier one, and a TB of 16 blocks loads for about
    // half a million cycles.
    env.wait_limit = 2_000_000;
    env.setup(4, 4, 4);
    stress();
    env.start_service(rng.chance(50));
    for (int unsigned n = 0; n < count; n++) begin
      int unsigned l_tb;
      bit [23:0] poly;
      int unsigned a;
      int unsigned source;
      kfec_ref_desc d;
      random_tb_crc(100000, l_tb, poly);
      if (long_run && n == 0) a = 16 * 6120 - l_tb - rng.range(0, 500);
      else a = rng.range(6200, long_run ? 16 * 6120 - 24 : 20000);
      d = turbo_desc(a, l_tb, poly, 0, 0, 0, rng.chance(60) ? 0 : rng.range(1, 3),
                     rng.range(1, 32), 0, 1);
      d.e_switch = rng.range(0, d.c);
      d.e0 = rng.chance(70) ? rng.range(d.k_plus + 4, 3 * d.k_plus + 12) : random_e(d.k_plus);
      d.e1 = rng.chance(70) ? rng.range(d.k_plus + 4, 3 * d.k_plus + 12) : random_e(d.k_plus);
      d.flags = et_flags(random_et(d));
      d.max_iter = (d.et_mode() == ET_OFF) ? 1 : rng.range(1, long_run ? 8 : 3);
      source = rng.chance(70) ? clean_source() : LLR_CHANNEL;
      kfec_tb_log::info($sformatf("multi-block TB: C %0d (%0d of K- %0d), K+ %0d, F %0d, ET %0d, source %0d",
                                  d.c, d.c_minus, d.k_minus, d.k_plus, d.filler, d.et_mode(),
                                  source));
      if (source == LLR_CHANNEL) env.submit(rng.range(0, 3), env.decode_job(d, source, 31, 2.0));
      else env.submit(rng.range(0, 3), clean_job(d, source));
    end
    finish();
  endtask

  // E ABOVE THE CIRCULAR BUFFER
  task automatic test_dec_e_large();
    int unsigned ks[$] = '{40, 48, 512, 1024, 6144};
    if (long_run) repeat (6) ks.push_back(k_at(rng.range(0, k_count() - 1)));
    env.setup(2, 3, 3);
    stress();
    env.start_service();
    foreach (ks[i]) begin
      int unsigned k = ks[i];
      int unsigned buffer = buffer_size(k);
      int unsigned e_above = rng.range(buffer + 1, 2 * buffer + 50);
      int unsigned e_max = E_MAX;
      kfec_ref_desc descs[$];
      kfec_tb_job jobs[$];
      kfec_ref_desc d;
      if (e_above > E_MAX) e_above = E_MAX;
      d = turbo_desc(k - 24, 24, KFEC_REF_CRC24A, 0, e_above, 0, rng.range(0, 3),
                     rng.range(1, 32), et_flags(ET_CRC), (k > 2048) ? 2 : 4);
      env.submit(rng.range(0, 1), clean_job(d, LLR_RANDOM_MAGNITUDE));
      // Repeated bits saturate, also when combined.
      d = turbo_desc(k - 24, 24, KFEC_REF_CRC24A, 0, e_max, 0, rng.range(0, 3), rng.range(1, 32),
                     et_flags(ET_CRC), (k > 2048) ? 2 : 4);
      descs.push_back(d);
      d = d.copy();
      d.rv = rng.range(0, 3);
      d.e1 = rng.range(buffer + 1, E_MAX);
      descs.push_back(d);
      harq_chain_jobs(descs, LLR_RANDOM_MAGNITUDE, 0.0, jobs);
      jobs[0].expect_sent = returns_data(jobs[0].desc, LLR_RANDOM_MAGNITUDE);
      env.submit(rng.range(0, 1), jobs[0], 0);
      env.submit(jobs[0].queue, jobs[1]);
    end
    finish();
  endtask

  // HARQ CHAINS ON ONE BUFFER
  // New data and two combines, back to back, with write responses held back behind later
  // reads. A HARQ gather must wait for every earlier write-back response, so no read may
  // overlap a pending write.
  task automatic test_harq_triple();
    env.setup(2, 3, 3);
    env.axi.cfg.set_stress(rng);
    env.axi.cfg.write_response_delay = 1;
    env.axi.cfg.write_response_delay_min = 100;
    env.axi.cfg.write_response_delay_max = 600;
    kfec_tb_log::info($sformatf("memory model: %s", env.axi.cfg.describe()));
    env.start_service();
    repeat (long_run ? 10 : 3) begin
      int unsigned k = rng.chance(50) ? 40 : k_at(rng.range(0, 80));
      kfec_ref_desc descs[$];
      kfec_tb_job jobs[$];
      int unsigned q = rng.range(0, 1);
      for (int unsigned i = 0; i < 3; i++) begin
        kfec_ref_desc d = turbo_desc(k - 24, 24, KFEC_REF_CRC24A, 0, rng.range(k / 3, 2 * k), 0,
                                     (i == 0) ? 0 : rng.range(0, 3), rng.range(1, 32),
                                     et_flags(rng.chance(50) ? ET_CRC : ET_OFF), rng.range(1, 3));
        descs.push_back(d);
      end
      harq_chain_jobs(descs, LLR_CHANNEL, 0.5, jobs);
      foreach (jobs[i]) env.submit(q, jobs[i], i == 2);
      env.wait_done();
    end
    env.stop_service();
    env.check_quiet();
    kfec_tb_log::check(env.axi.overtaking_reads == 0,
                       $sformatf("%0d reads overlapped a write still waiting for its response",
                                 env.axi.overtaking_reads));
  endtask

  // EARLY TERMINATION
  // Every mode, on noisy blocks, until each mode has stopped early at least twice.
  task automatic test_dec_et_modes();
    int unsigned attempts = 0;
    env.setup(4, 4, 4);
    stress();
    env.start_service();
    // Off
    repeat (3) begin
      int unsigned k = k_at(rng.range(0, 60));
      kfec_ref_desc d = turbo_desc(k - 24, 24, KFEC_REF_CRC24A, 0, 3 * k + 12, 0, 0,
                                   rng.range(1, 32), et_flags(ET_OFF), rng.range(1, 8));
      env.submit(0, env.decode_job(d, LLR_CHANNEL, 31, 0.5 + 0.5 * rng.range(0, 5)));
    end
    while ((et_stops_crc < 4 || et_stops_hard < 2) && attempts < 60) begin
      kfec_ref_desc d;
      kfec_tb_job job;
      int unsigned k = k_at(rng.range(40, 100));
      int unsigned q = 1 + attempts % 3;
      real ebn0_db = 1.0 + 0.25 * rng.range(0, 6);
      case (attempts % 4)
        // CRC, 24-bit TB CRC of one block, CRC24A, CRC24B or another polynomial
        0:
        d = turbo_desc(k - 24, 24, KFEC_REF_CRC24A, 0, 3 * k + 12, 0, 0, rng.range(1, 32),
                       et_flags(ET_CRC), 8);
        1:
        d = turbo_desc(k - 24, 24, rng.chance(50) ? KFEC_REF_CRC24B : random_poly(24) | 24'h1, 0,
                       3 * k + 12, 0, 0, rng.range(1, 32), et_flags(ET_CRC), 8);
        // CRC, CRC24B of each code block
        2: begin
          d = turbo_desc(rng.range(6200, 7000), rng.chance(50) ? 24 : 0, KFEC_REF_CRC24A, 0, 0,
                         0, 0, rng.range(1, 32), et_flags(ET_CRC), 6);
          d.e0 = 3 * d.k_minus + 12;
          d.e1 = 3 * d.k_plus + 12;
          d.e_switch = d.c_minus;
          if (d.tb_crc_len == 0) d.tb_crc_poly = 0;
          ebn0_db = 1.25 + 0.25 * rng.range(0, 2);
        end
        // Unchanged decisions
        default:
        d = turbo_desc(k - 16, 16, KFEC_REF_CRC16, 0, 3 * k + 12, 0, 0, rng.range(1, 32),
                       et_flags(ET_HARD), rng.range(3, 8));
      endcase
      job = env.decode_job(d, LLR_CHANNEL, 31, ebn0_db);
      count_et_stops(job);
      env.submit(q, job);
      attempts++;
    end
    kfec_tb_log::info($sformatf("%0d noisy jobs: %0d CRC stops and %0d unchanged-decision stops before the last iteration",
                                attempts, et_stops_crc, et_stops_hard));
    kfec_tb_log::check(et_stops_crc >= 4 && et_stops_hard >= 2,
                       "too few early stops on noisy blocks");
    finish();
  endtask

  // ALL-ZERO LLRS
  // A block of zero LLRs decodes to zeros, which no CRC passes because every CRC register
  // starts at all ones.
  task automatic test_dec_zero_llr();
    kfec_tb_job jobs[$];
    kfec_ref_desc d;
    env.setup(2, 4, 4);
    stress();
    env.start_service();
    d = turbo_desc(488, 24, KFEC_REF_CRC24A, 0, 1548, 0, 0, rng.range(1, 32), et_flags(ET_CRC),
                   rng.range(1, 8));
    jobs.push_back(env.decode_job(d, LLR_ZERO));
    d = turbo_desc(16, 24, KFEC_REF_CRC24B, 0, rng.range(1, 200), 0, rng.range(0, 3),
                   rng.range(1, 32), et_flags(ET_CRC), 8);
    jobs.push_back(env.decode_job(d, LLR_ZERO));
    d = turbo_desc(rng.range(6200, 7000), 24, KFEC_REF_CRC24A, 0, 0, 0, 0, rng.range(1, 32),
                   et_flags(ET_CRC), rng.range(1, 2));
    d.e0 = rng.range(1000, 9000);
    d.e1 = rng.range(1000, 9000);
    jobs.push_back(env.decode_job(d, LLR_ZERO));
    d = turbo_desc(1000, 16, KFEC_REF_CRC16, 0, 3000, 0, 0, rng.range(1, 32), et_flags(ET_HARD), 8);
    jobs.push_back(env.decode_job(d, LLR_ZERO));
    d = turbo_desc(2000, 24, random_poly(24) | 24'h1, 0, 4000, 0, 1, rng.range(1, 32),
                   et_flags(ET_OFF), 1);
    jobs.push_back(env.decode_job(d, LLR_ZERO));
    d = turbo_desc(500, 24, KFEC_REF_CRC24A, 0, 600, 0, 0, rng.range(1, 32), et_flags(ET_CRC), 4);
    kfec_tb_log::check(d.filler != 0, "zero-LLR filler descriptor without filler");
    jobs.push_back(env.decode_job(d, LLR_ZERO));
    foreach (jobs[i]) env.submit(i % 2, jobs[i]);
    // Zeros combined onto zeros
    begin
      kfec_ref_desc descs[$];
      kfec_tb_job chain[$];
      d = turbo_desc(40 - 24, 24, KFEC_REF_CRC24A, 0, 132, 0, 0, 1, et_flags(ET_CRC), 8);
      descs = '{d, d.copy()};
      harq_chain_jobs(descs, LLR_ZERO, 0.0, chain);
      env.submit(0, chain[0], 0);
      env.submit(0, chain[1]);
      jobs.push_back(chain[1]);
    end
    // Convolutional
    begin
      int unsigned ks[3] = '{16, 40, 512};
      int unsigned lens[3] = '{8, 16, 24};
      foreach (ks[i]) begin
        kfec_tb_job job;
        d = cc_desc(ks[i], lens[i], (lens[i] == 16) ? KFEC_REF_CRC16 : random_poly(lens[i]) | 24'h1,
                    rng.range(ks[i], 3 * ks[i] + 20), rng.range(1, 32));
        job = env.decode_job(d, LLR_ZERO);
        env.submit(1, job);
        jobs.push_back(job);
      end
    end
    env.wait_done();
    foreach (jobs[i])
      kfec_tb_log::check(jobs[i].done && jobs[i].status == KFEC_REF_STATUS_CRC_FAIL,
                         $sformatf("zero-LLR %s completed %s, expected CRC_FAIL", jobs[i].describe(),
                                   status_name(jobs[i].status)));
    env.stop_service();
    env.check_quiet();
  endtask

  // Q-CHANNEL
  // Drops QREQn while work is in flight, checks the denial within the answer bound, and
  // raises it again.
  task automatic q_request(int unsigned hold, bit with_doorbell = 0, int unsigned q = 0);
    int unsigned rise = 0;
    int unsigned fall = 0;
    @(negedge env.vsys.clk_i);
    kfec_tb_log::check(env.vsys.qactive, "qactive_o low while a job is in flight");
    if (with_doorbell) begin
      fork
        env.doorbell(q);
      join_none
    end
    env.vsys.qreqn = 1'b0;
    for (int unsigned cycle = 1; cycle <= 8 && rise == 0; cycle++) begin
      @(negedge env.vsys.clk_i);
      kfec_tb_log::check(env.vsys.qacceptn, "qacceptn_o falls on a quiescence request");
      if (env.vsys.qdeny) rise = cycle;
    end
    kfec_tb_log::check(rise >= 1 && rise <= 8,
                       $sformatf("qdeny_o rose at the %0d-th edge after QREQn fell (expected within 8)",
                                 rise));
    repeat (hold) begin
      @(negedge env.vsys.clk_i);
      if (!env.vsys.qacceptn || !env.vsys.qdeny) begin
        kfec_tb_log::error($sformatf("qacceptn_o %0d, qdeny_o %0d while QREQn is low",
                                     env.vsys.qacceptn, env.vsys.qdeny));
        break;
      end
    end
    env.vsys.qreqn = 1'b1;
    for (int unsigned cycle = 1; cycle <= 8 && fall == 0; cycle++) begin
      @(negedge env.vsys.clk_i);
      kfec_tb_log::check(env.vsys.qacceptn, "qacceptn_o falls as QREQn rises");
      if (!env.vsys.qdeny) fall = cycle;
    end
    kfec_tb_log::check(fall >= 2 && fall <= 4,
                       $sformatf("qdeny_o fell at the %0d-th edge after QREQn rose", fall));
    kfec_tb_log::info($sformatf("Q-channel request held %0d cycles: deny after %0d edges, released after %0d",
                                hold, rise, fall));
  endtask

  task automatic test_qchannel_harq();
    int unsigned requests = 0;
    env.setup(2, 4, 4);
    env.axi.cfg.set_stress(rng);
    env.axi.cfg.write_response_delay = 1;
    kfec_tb_log::info($sformatf("memory model: %s", env.axi.cfg.describe()));
    env.start_service();
    repeat (6) begin
      int unsigned k = k_at(rng.range(60, 140));
      env.submit(0, env.make_decode(1, k - 24, 24, KFEC_REF_CRC24A, 0, rng.range(k, 2 * k), 0, 0,
                                    rng.range(1, 32), et_flags(ET_CRC), rng.range(1, 3), 31, 1.5));
    end
    repeat (2) env.submit(1, env.random_encode(0));
    for (int unsigned round = 0; round < 4; round++) begin
      bit landed = 0;
      for (int unsigned waited = 0; waited < 400_000 && !landed && env.outstanding() != 0;
           waited++) begin
        landed = env.axi.write_open(WR_CLIENT_HARQ);
        if (!landed) env.cycles(1);
      end
      if (!landed) break;
      if (round == 2) begin
        // The request meets a doorbell write.
        env.submit(1, env.make_decode(0, 100, 16, KFEC_REF_CRC16, 0, 330, 0, 0, 7, 0, 1), 0);
        q_request(rng.range(20, 200), 1, 1);
      end else begin
        q_request(rng.range(50, 3000));
      end
      requests++;
    end
    kfec_tb_log::check(requests >= 3, $sformatf("only %0d requests under a HARQ write-back", requests));
    finish();
  endtask

  // BUS ERRORS ON THE DECODE CLIENTS
  localparam int unsigned DEC_ERR_LLR = 0;
  localparam int unsigned DEC_ERR_HARQ_READ = 1;
  localparam int unsigned DEC_ERR_HARQ_WRITE = 2;
  localparam int unsigned DEC_ERR_HARD = 3;

  task automatic run_dec_bus_error(int unsigned where, bit conv);
    kfec_tb_job jobs[$];
    kfec_tb_job target;
    int unsigned target_index = rng.range(1, 3);
    bit [1:0] resp = rng.chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    bit [31:0] value;
    env.setup(2, 4, 4);
    stress();
    env.start_service();
    for (int unsigned n = 0; n < 6; n++) begin
      kfec_tb_job job;
      if (conv) begin
        int unsigned k = rng.range(16, 512);
        job = env.decode_job(cc_desc(k, (k > 40) ? 16 : 0, KFEC_REF_CRC16, rng.range(k, 3 * k + 20),
                                     rng.range(1, 32)), LLR_CHANNEL, 31, 3.0);
      end else begin
        int unsigned k = k_at(rng.range(0, 80));
        kfec_ref_desc d = turbo_desc(k - 24, 24, KFEC_REF_CRC24A, 0, rng.range(k, 3 * k + 12), 0,
                                     rng.range(0, 3), rng.range(1, 32), et_flags(ET_CRC),
                                     rng.range(1, 3));
        if (where == DEC_ERR_HARQ_READ && n == target_index) d.flags = d.flags | 32'h1;
        job = env.decode_job(d, LLR_CHANNEL, 31, 2.0);
      end
      jobs.push_back(job);
    end
    target = jobs[target_index];
    target.expect_bus_error = 1;
    case (where)
      DEC_ERR_LLR:
      env.axi.inject(target.input_addr + target.input_len / 2,
                     target.input_addr + target.input_len / 2 + 1, 1, 0, resp, RD_CLIENT_LLR);
      DEC_ERR_HARQ_READ:
      env.axi.inject(target.harq_addr + target.harq_len / 2,
                     target.harq_addr + target.harq_len / 2 + 1, 1, 0, resp, RD_CLIENT_HARQ);
      DEC_ERR_HARQ_WRITE:
      env.axi.inject(target.harq_addr + target.harq_len / 2,
                     target.harq_addr + target.harq_len / 2 + 1, 0, 1, resp, WR_CLIENT_HARQ);
      default:
      env.axi.inject(target.output_addr + target.output_len / 2,
                     target.output_addr + target.output_len / 2 + 1, 0, 1, resp, WR_CLIENT_HARD);
    endcase
    kfec_tb_log::info($sformatf("bus error %0d (response %0d) on %s", where, resp,
                                target.desc.to_string()));
    foreach (jobs[i]) env.submit(0, jobs[i]);
    // Traffic on the other queue carries on.
    repeat (2) env.submit(1, cc_block(rng.range(16, 512)));
    repeat (2) begin
      int unsigned k = rng.range(16, 512);
      env.submit(1, env.decode_job(cc_desc(k, 0, 0, 3 * k, rng.range(1, 32)), LLR_NOISELESS));
    end
    env.wait_done();
    env.stop_service();
    env.check_quiet();
    kfec_tb_log::check(target.done && target.status == KFEC_REF_STATUS_BUS_ERROR,
                       $sformatf("target %s %s, expected BUS_ERROR", target.describe(),
                                 target.done ? {"completed ", status_name(target.status)}
                                             : "did not complete"));
    check_error_regs(0, (where == DEC_ERR_LLR || where == DEC_ERR_HARQ_READ) ? ERR_KIND_READ
                                                                              : ERR_KIND_WRITE,
                     target.sq_index);
    env.reg_read(REG_IRQ_STATUS, value);
    kfec_tb_log::check(value[4] && !value[5],
                       $sformatf("IRQ_STATUS %08h after a bus error on queue 0", value));
    env.reg_read(queue_reg(1, Q_ERR_INFO), value);
    kfec_tb_log::check(!value[31], "ERR_INFO valid on a queue without errors");
  endtask

  // RESET IN MID-DECODE
  task automatic test_dec_reset();
    int unsigned rounds = long_run ? 6 : 3;
    for (int unsigned round = 0; round < rounds; round++) begin
      bit [31:0] id_value;
      bit [1:0] id_resp;
      bit [1:0] write_resp;
      bit landed = 0;
      int unsigned quiet = 0;
      string where;
      env.setup(4, 3, 3);
      stress();
      env.start_service(rng.chance(50));
      if (round % 3 == 2) begin
        // One long block, so the decoder iterates with the bus quiet.
        kfec_ref_desc d = turbo_desc(6144 - 24, 24, KFEC_REF_CRC24A, 0, 3 * 6144 + 12, 0, 0,
                                     rng.range(1, 32), et_flags(ET_OFF), 4);
        env.submit(rng.range(0, 3), env.decode_job(d, LLR_CHANNEL, 31, 1.0));
      end else begin
        repeat (rng.range(4, 8)) begin
          int unsigned k = k_at(rng.range(40, 140));
          kfec_ref_desc d = turbo_desc(k - 24, 24, KFEC_REF_CRC24A, 0, rng.range(k, 3 * k + 12), 0,
                                       rng.range(0, 3), rng.range(1, 32), et_flags(ET_OFF),
                                       rng.range(1, 2));
          env.submit(rng.range(0, 3), env.decode_job(d, LLR_CHANNEL, 31, 1.5));
          if (rng.chance(40)) begin
            int unsigned kc = rng.range(16, 512);
            env.submit(rng.range(0, 3),
                       env.decode_job(cc_desc(kc, 0, 0, 3 * kc, rng.range(1, 32)), LLR_NOISELESS));
          end
        end
      end
      for (int unsigned waited = 0; waited < 300_000 && !landed; waited++) begin
        case (round % 3)
          0: landed = env.axi.write_open(WR_CLIENT_HARQ);
          1: landed = env.axi.read_queue[RD_CLIENT_LLR].size() != 0 && env.axi.read_bursts > 20;
          default: begin
            quiet = (env.axi.idle() && env.axi.read_bursts_by_id[RD_CLIENT_LLR] != 0) ? quiet + 1 : 0;
            landed = quiet >= 300;
          end
        endcase
        if (!landed) env.cycles(1);
      end
      where = (round % 3 == 0) ? "a HARQ write-back" : (round % 3 == 1) ? "an LLR gather"
                                                                        : "the iterations";
      kfec_tb_log::check(landed && env.outstanding() != 0,
                         $sformatf("reset round %0d did not land during %s", round, where));
      kfec_tb_log::info($sformatf("reset %0d during %s with %0d jobs outstanding, %0d read and %0d write bursts open",
                                  round, where, env.outstanding(), env.axi.read_outstanding,
                                  env.axi.write_outstanding));
      env.regs.max_delay = 0;
      env.apply_reset(rng.range(2, 20));
      fork
        env.regs.read(REG_ID, id_value, id_resp);
        env.regs.write(REG_IRQ_ENABLE, 32'h33, write_resp);
      join
      kfec_tb_log::check(id_resp == AXI_RESP_OKAY && id_value == ID_VALUE,
                         $sformatf("ID read in the first cycle after reset: %08h, response %0d",
                                   id_value, id_resp));
      kfec_tb_log::check(write_resp == AXI_RESP_OKAY, "write in the first cycle after reset refused");
      env.reg_expect(REG_IRQ_ENABLE, 32'h33, '1, "IRQ_ENABLE written in the first cycle after reset");
      env.reg_write(REG_IRQ_ENABLE, 0);
      check_reset_values();
      env.axi.reset_counters();
    end
    // Decoding works after the resets.
    env.setup(4, 3, 3);
    env.start_service();
    repeat (6) begin
      int unsigned k = k_at(rng.range(0, 100));
      kfec_ref_desc d = turbo_desc(k - 24, 24, KFEC_REF_CRC24A, 0, rng.range(k + 4, 3 * k + 12), 0,
                                   0, rng.range(1, 32), et_flags(ET_CRC), 4);
      env.submit(rng.range(0, 3), clean_job(d));
    end
    begin
      int unsigned kc = rng.range(16, 512);
      env.submit(rng.range(0, 3), env.decode_job(cc_desc(kc, 0, 0, 3 * kc, rng.range(1, 32))));
    end
    finish();
  endtask

  // CONVOLUTIONAL DECODE
  task automatic test_cc_dec_sweep();
    int unsigned ks[$];
    for (int unsigned k = 16; k <= 512; k++)
      if (long_run || k <= 48 || k % 13 == 0 || k == 511 || k == 512) ks.push_back(k);
    env.setup(4, 4, 4);
    stress();
    env.start_service();
    foreach (ks[i]) begin
      int unsigned k = ks[i];
      int unsigned l_tb;
      bit [23:0] poly;
      int unsigned e = rng.chance(50) ? rng.range(3 * k, 3 * k + 60) : rng.range(1, 4 * k);
      int unsigned source;
      kfec_ref_desc d;
      kfec_tb_job job;
      random_tb_crc(k, l_tb, poly);
      d = cc_desc(k, l_tb, poly, e, rng.range(1, 32));
      case (rng.range(0, 3))
        0: source = LLR_NOISELESS;
        1: source = LLR_RANDOM_MAGNITUDE;
        2: source = LLR_CHANNEL;
        default: source = LLR_RANDOM;
      endcase
      job = env.decode_job(d, source, 31, 0.5 * rng.range(0, 8));
      // Every coded bit sent at least once, noiseless: the data comes back.
      job.expect_sent = e >= 3 * k && (source == LLR_NOISELESS || source == LLR_RANDOM_MAGNITUDE);
      env.submit(rng.range(0, 3), job);
    end
    finish();
  endtask

  // CRC failures are counted and reported as the model says.
  task automatic test_cc_dec_crc();
    int unsigned fails = 0;
    int unsigned passes = 0;
    kfec_tb_job jobs[$];
    env.setup(2, 4, 4);
    stress();
    env.start_service(rng.chance(50));
    for (int unsigned n = 0; n < (long_run ? 80 : 24); n++) begin
      int unsigned k = rng.range(24, 512);
      int unsigned l_tb = rng.range(8, 24);
      bit clean = n % 3 == 0;  // mostly passing
      kfec_ref_desc d = cc_desc(k, (l_tb >= k) ? k - 1 : l_tb, 0,
                                clean ? rng.range(2 * k, 3 * k + 20) : rng.range(k, 3 * k + 20),
                                rng.range(1, 32));
      kfec_tb_job job;
      d.tb_crc_poly = random_poly(d.tb_crc_len) | 24'h1;
      if (clean) job = env.decode_job(d, LLR_CHANNEL, 31, 4.0 + 0.5 * rng.range(0, 4));
      else
        job = env.decode_job(d, rng.chance(20) ? LLR_RANDOM : LLR_CHANNEL, 31,
                             -2.0 + 0.5 * rng.range(0, 8));
      env.submit(rng.range(0, 1), job);
      jobs.push_back(job);
    end
    env.wait_done();
    foreach (jobs[i]) begin
      if (jobs[i].status == KFEC_REF_STATUS_CRC_FAIL) fails++;
      if (jobs[i].status == KFEC_REF_STATUS_OK) passes++;
    end
    kfec_tb_log::info($sformatf("convolutional CRC: %0d failed, %0d passed", fails, passes));
    kfec_tb_log::check(fails >= 3 && passes >= 3, "too few convolutional CRC failures or passes");
    env.stop_service();
    env.check_quiet();
  endtask

  // Turbo and convolutional decode back to back in one queue and across queues.
  task automatic test_dec_mixed();
    env.setup(4, 3, 3);
    stress();
    env.start_service(rng.chance(50));
    for (int unsigned n = 0; n < (long_run ? 80 : 24); n++) begin
      kfec_tb_job job;
      int unsigned q = (n < 12) ? 0 : rng.range(0, 3);
      if (n % 2 == 0) begin
        int unsigned k = k_at(rng.range(0, 100));
        kfec_ref_desc d = turbo_desc(k - 24, 24, KFEC_REF_CRC24A, 0, rng.range(k / 2, 3 * k), 0,
                                     rng.range(0, 3), rng.range(1, 32), 0, 1);
        d.flags = et_flags(random_et(d));
        d.max_iter = random_iter(d.et_mode(), k);
        job = env.decode_job(d, rng.chance(50) ? LLR_CHANNEL : clean_source(), 31,
                             0.25 * rng.range(0, 12));
      end else begin
        int unsigned k = rng.range(16, 512);
        int unsigned l_tb;
        bit [23:0] poly;
        random_tb_crc(k, l_tb, poly);
        job = env.decode_job(cc_desc(k, l_tb, poly, rng.range(k, 3 * k + 30), rng.range(1, 32)),
                             rng.chance(50) ? LLR_CHANNEL : clean_source(), 31,
                             0.25 * rng.range(0, 16));
      end
      env.submit(q, job, rng.chance(80));
      if (rng.chance(20)) env.submit(rng.range(0, 3), env.random_encode(rng.chance(50), 3000, 3000));
    end
    for (int unsigned q = 0; q < 4; q++) env.doorbell(q);
    finish();
  endtask

  // Abort of a queue while convolutional decode jobs are in flight.
  task automatic test_cc_dec_abort();
    kfec_tb_queue sq;
    int group;
    env.setup(2, 4, 4);
    sq = env.queues[1];
    stress();
    env.start_service();
    repeat (12) begin
      int unsigned k = rng.range(200, 512);
      env.submit(1, env.decode_job(cc_desc(k, 16, KFEC_REF_CRC16, rng.range(3 * k, 3 * k + 40),
                                           rng.range(1, 32)), LLR_CHANNEL, 31, 2.0));
    end
    repeat (3) begin
      int unsigned k = rng.range(16, 512);
      env.submit(0, env.decode_job(cc_desc(k, 0, 0, 3 * k, rng.range(1, 32))));
    end
    while (sq.completions < 2) env.cycles(16);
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
    kfec_tb_log::info($sformatf("abort of convolutional decode: %0d ABORTED, %0d OK, %0d left in the SQ",
                                sq.statuses[KFEC_REF_STATUS_ABORTED], sq.statuses[KFEC_REF_STATUS_OK],
                                sq.pending.size()));
    kfec_tb_log::check(sq.statuses[KFEC_REF_STATUS_ABORTED] >= 1, "no job completed ABORTED");
    env.enable_queue(1);
    env.doorbell(1);
    finish();
  endtask

  // DISPATCH
  task automatic run(string name);
    case (name)
      "dec_k_sweep": test_dec_k_sweep();
      "dec_k40": test_dec_k40();
      "dec_rv3_short": test_dec_rv3_short();
      "dec_filler": test_dec_filler();
      "dec_multi_block": test_dec_multi_block();
      "dec_e_large": test_dec_e_large();
      "harq_triple": test_harq_triple();
      "dec_et_modes": test_dec_et_modes();
      "dec_zero_llr": test_dec_zero_llr();
      "qchannel_harq": test_qchannel_harq();
      "dec_bus_err_llr": run_dec_bus_error(DEC_ERR_LLR, 0);
      "dec_bus_err_harq_read": run_dec_bus_error(DEC_ERR_HARQ_READ, 0);
      "dec_bus_err_harq_write": run_dec_bus_error(DEC_ERR_HARQ_WRITE, 0);
      "dec_bus_err_hard": run_dec_bus_error(DEC_ERR_HARD, 0);
      "cc_dec_bus_err": run_dec_bus_error(rng.chance(50) ? DEC_ERR_LLR : DEC_ERR_HARD, 1);
      "dec_reset": test_dec_reset();
      "cc_dec_sweep": test_cc_dec_sweep();
      "cc_dec_crc": test_cc_dec_crc();
      "dec_mixed": test_dec_mixed();
      "cc_dec_abort": test_cc_dec_abort();
      default: super.run(name);
    endcase
  endtask
endclass
