// LOADER AND LLR BUFFER TESTS
class kfec_tb_loader_tests extends kfec_tb_sweep_tests;
  localparam int unsigned LOADER_TARGET = 24_000;  // cycles per K = 6144 load
  localparam int unsigned SHORT_K = 18;
  localparam int unsigned SHORT_LAST_STEP = 8;  // last step of each half of a K = 18 block
  localparam int unsigned REPEAT_K = 16;
  localparam int unsigned MIN_SENSITIVE_PCT = 25;  // dropped additions that must show

  kfec_ref_viterbi viterbi;

  function new(kfec_tb_env env, longint unsigned seed);
    super.new(env, seed);
    viterbi = new();
  endfunction

  // MODEL HELPERS
  // Coded bits of a decode descriptor for the given payload, in channel order.
  function kfec_ref_bits_t coded_of(kfec_ref_desc d, kfec_ref_bytes_t payload);
    kfec_ref_desc encode_desc = d.copy();
    kfec_ref_mem scratch = new();
    kfec_ref_job encoder = new();
    encode_desc.opcode = d.turbo() ? KFEC_REF_OP_TURBO_ENC : KFEC_REF_OP_CC_ENC;
    encode_desc.flags = 0;
    encode_desc.max_iter = 1;
    encode_desc.input_addr = 64'h1000;
    scratch.write_bytes(64'h1000, payload);
    encoder.run_desc(encode_desc, scratch);
    if (encoder.check != CHECK_PASS)
      kfec_tb_log::fatal($sformatf("cannot encode %s: %s", d.to_string(),
                                   kfec_ref_check_text(encoder.check)));
    return encoder.coded;
  endfunction

  function kfec_ref_bytes_t random_payload(int unsigned bits);
    kfec_ref_bytes_t payload;
    for (int unsigned i = 0; i < (bits + 7) / 8; i++) payload.push_back(rng.byte8());
    return payload;
  endfunction

  // Stream, d index and channel position of every selected bit of a convolutional block.
  function void cc_sources(int unsigned k, int unsigned e, int unsigned cols,
                           output kfec_ref_ints_t stream, output kfec_ref_ints_t index,
                           output kfec_ref_ints_t channel);
    kfec_ref_rate_match rm = new(0, k, 0);
    rm.sources(e, 0, cols, stream, index, channel);
  endfunction

  // Soft buffer of a convolutional block with the addition of selected bit skip left out
  // (none when skip is negative).
  function kfec_ref_soft_cb cc_soft(int unsigned k, kfec_ref_bytes_t llr, int unsigned cols,
                                    int skip = -1);
    kfec_ref_soft_cb buffer = new(0, k);
    kfec_ref_ints_t stream;
    kfec_ref_ints_t index;
    kfec_ref_ints_t channel;
    cc_sources(k, llr.size(), cols, stream, index, channel);
    foreach (stream[e])
      if (e != skip)
        buffer.add(stream[e], index[e], kfec_ref_util::llr_from_byte(llr[channel[e]]));
    return buffer;
  endfunction

  function kfec_ref_bits_t viterbi_of(kfec_ref_soft_cb buffer);
    kfec_ref_bits_t bits;
    viterbi.set_block(buffer.k);
    viterbi.ls = buffer.ls;
    viterbi.lp1 = buffer.lp1;
    viterbi.lp2 = buffer.lp2;
    viterbi.run();
    foreach (viterbi.decisions[i]) bits.push_back(viterbi.decisions[i]);
    return bits;
  endfunction

  function bit overlaps(kfec_axi_burst burst, longint unsigned lo, longint unsigned hi);
    return burst.addr < hi && lo < burst.end_addr();
  endfunction

  function bit same_bits(kfec_ref_bits_t a, kfec_ref_bits_t b);
    if (a.size() != b.size()) return 0;
    foreach (a[i]) if (a[i] != b[i]) return 0;
    return 1;
  endfunction

  // CONVOLUTIONAL BLOCK SIZES
  // K = 16, 17, 18 and 511 with E below K, below 3K, 3K - 1, five times 3K and E_MAX. Every job is
  // held bit for bit against the model, and a noiseless one that sends every coded bit must
  // return its data.
  task automatic test_loader_cc_sizes();
    int unsigned ks[4] = '{16, 17, 18, 511};
    env.setup(2, 4, 4);
    stress();
    env.start_service();
    foreach (ks[i]) begin
      int unsigned k = ks[i];
      int unsigned es[5];
      es = '{rng.range(1, k - 1), rng.range(k, 3 * k - 1), 3 * k - 1, 5 * 3 * k, E_MAX};
      foreach (es[j]) begin
        int unsigned e = es[j];
        int unsigned l_tb;
        bit [23:0] poly;
        int unsigned source;
        kfec_tb_job job;
        random_tb_crc(k, l_tb, poly);
        if (e < 3 * k) source = (j % 2 == 0) ? LLR_CHANNEL : LLR_RANDOM;
        else if (j == 3) source = LLR_RANDOM_MAGNITUDE;
        else source = rng.chance(50) ? LLR_NOISELESS : LLR_RANDOM;
        job = env.decode_job(cc_desc(k, l_tb, poly, e, rng.range(1, 32)), source, 31,
                             1.0 + 0.5 * rng.range(0, 6));
        job.expect_sent = e >= 3 * k && (source == LLR_NOISELESS || source == LLR_RANDOM_MAGNITUDE);
        kfec_tb_log::info($sformatf("convolutional K %0d, E %0d, source %0d: %s", k, e, source,
                                    job.desc.to_string()));
        env.submit(rng.range(0, 1), job);
      end
    end
    // K = 16 several times past the buffer with random bytes, so the sums saturate often
    repeat (2) begin
      int unsigned e = rng.range(6 * 48, 20 * 48);
      env.submit(0, env.decode_job(cc_desc(16, 0, 0, e, rng.range(1, 32)), LLR_RANDOM));
    end
    finish();
  endtask

  // PARITY OF A SHORT BLOCK CLEARED
  // A K = 18 block with E = 18 selects only d0, so every parity LLR that the Viterbi decoder
  // reads must be zero. The block runs behind jobs that leave strong parity LLRs of the wrong
  // sign at every step of the buffer. The weak systematic LLRs are drawn until the model shows
  // that stale parity at step 8 alone, at step 17 alone and at both changes the decoded bits.
  // Steps 8 and 17 end the two halves of the block.
  function kfec_tb_job stale_parity_target(int unsigned cols, output int stale_lp1[],
                                           output int stale_lp2[]);
    kfec_ref_desc d = cc_desc(SHORT_K, 0, 0, SHORT_K, cols);
    for (int unsigned attempt = 0; attempt < 200; attempt++) begin
      kfec_ref_bytes_t payload = random_payload(SHORT_K);
      kfec_ref_bits_t block = kfec_ref_util::bytes_to_bits(payload, SHORT_K);
      kfec_ref_bits_t coded = coded_of(d, payload);
      kfec_ref_bits_t d0;
      kfec_ref_bits_t d1;
      kfec_ref_bits_t d2;
      kfec_ref_bytes_t llr;
      kfec_ref_soft_cb clean;
      kfec_ref_bits_t clean_bits;
      bit sensitive = 1;
      int unsigned parity_set = 0;
      foreach (coded[n]) begin
        int magnitude = int'(rng.range(1, 3));
        llr.push_back(8'(coded[n] ? -magnitude : magnitude));
      end
      clean = cc_soft(SHORT_K, llr, cols);
      foreach (clean.ls[k]) begin
        if (clean.ls[k] == 0) kfec_tb_log::fatal($sformatf("K 18, E 18 leaves Ls[%0d] unset", k));
        if (clean.lp1[k] != 0 || clean.lp2[k] != 0) parity_set++;
      end
      kfec_tb_log::check(parity_set == 0, $sformatf("K 18, E 18 sets %0d parity LLRs", parity_set));
      clean_bits = viterbi_of(clean);
      kfec_ref_cc_enc::encode(block, d0, d1, d2);
      stale_lp1 = new[SHORT_K];
      stale_lp2 = new[SHORT_K];
      foreach (stale_lp1[k]) begin
        stale_lp1[k] = d1[k] ? 31 : -32;
        stale_lp2[k] = d2[k] ? 31 : -32;
      end
      // Stale at step 8, at step 17, at both
      for (int unsigned variant = 0; variant < 3 && sensitive; variant++) begin
        kfec_ref_soft_cb stale = cc_soft(SHORT_K, llr, cols);
        for (int unsigned half = 0; half < 2; half++) begin
          int unsigned k = SHORT_LAST_STEP + half * (SHORT_LAST_STEP + 1);
          if (variant != 2 && variant != half) continue;
          stale.lp1[k] = stale_lp1[k];
          stale.lp2[k] = stale_lp2[k];
        end
        if (same_bits(viterbi_of(stale), clean_bits)) sensitive = 0;
      end
      if (!sensitive) continue;
      kfec_tb_log::info($sformatf("K = 18 block after %0d draws: stale parity at step 8, 17 or both changes the decode",
                                  attempt + 1));
      return env.prepare(d, 1, llr);
    end
    kfec_tb_log::error("no K = 18 block found whose decode shows stale parity at steps 8 and 17");
    return null;
  endfunction

  // E = 3K with every parity LLR set to the given values and random systematic LLRs.
  function kfec_tb_job stale_parity_job(int stale_lp1[], int stale_lp2[]);
    int unsigned cols = rng.range(1, 32);
    int unsigned e = 3 * SHORT_K;
    kfec_ref_ints_t stream;
    kfec_ref_ints_t index;
    kfec_ref_ints_t channel;
    kfec_ref_bytes_t llr;
    kfec_ref_soft_cb check;
    int unsigned wrong = 0;
    cc_sources(SHORT_K, e, cols, stream, index, channel);
    for (int unsigned n = 0; n < e; n++) llr.push_back(8'h00);
    foreach (stream[i]) begin
      case (stream[i])
        0: llr[channel[i]] = 8'(rng.chance(50) ? -int'(rng.range(1, 32)) : int'(rng.range(1, 31)));
        1: llr[channel[i]] = 8'(stale_lp1[index[i]]);
        default: llr[channel[i]] = 8'(stale_lp2[index[i]]);
      endcase
    end
    check = cc_soft(SHORT_K, llr, cols);
    foreach (check.lp1[k])
      if (check.lp1[k] != stale_lp1[k] || check.lp2[k] != stale_lp2[k]) wrong++;
    kfec_tb_log::check(wrong == 0,
                       $sformatf("stale-parity job leaves %0d parity pairs other than planned", wrong));
    return env.prepare(cc_desc(SHORT_K, 0, 0, e, cols), 1, llr);
  endfunction

  task automatic test_loader_stale_parity();
    int unsigned rounds = 6;
    int unsigned passed = 0;
    kfec_tb_job targets[$];
    env.setup(2, 4, 4);
    env.start_service();
    for (int unsigned round = 0; round < rounds; round++) begin
      int stale_lp1[];
      int stale_lp2[];
      int unsigned q = round % 2;
      kfec_tb_job target = stale_parity_target((round < 3) ? 32 : rng.range(1, 32), stale_lp1,
                                               stale_lp2);
      kfec_tb_job first;
      kfec_tb_job second;
      if (target == null) break;
      first = stale_parity_job(stale_lp1, stale_lp2);
      second = stale_parity_job(stale_lp1, stale_lp2);
      if (round == 3) stress(1, 0);
      // Both buffer halves hold stale parity whichever half the target is loaded into.
      case (round % 3)
        0: begin
          env.submit(q, first, 0);
          env.submit(q, second, 0);
          env.submit(q, target);
        end
        1: begin
          env.submit(q, first);
          env.wait_done();
          env.submit(q, second);
          env.wait_done();
          env.submit(q, target);
        end
        default: begin
          env.submit(q, first, 0);
          env.submit(q, second);
          while (!first.done) env.cycles(4);
          env.submit(q, target);
        end
      endcase
      env.wait_done();
      targets.push_back(target);
    end
    finish();
    foreach (targets[i]) begin
      if (targets[i].done && targets[i].status == KFEC_REF_STATUS_OK) passed++;
      else kfec_tb_log::error($sformatf("%s completed %s", targets[i].describe(),
                                        status_name(targets[i].status)));
    end
    kfec_tb_log::check(targets.size() == rounds, $sformatf("%0d of %0d K = 18 blocks built",
                                                           targets.size(), rounds));
    kfec_tb_log::info($sformatf("%0d K = 18, E = 18 blocks decoded behind stale parity",
                                passed));
  endtask

  // SOFT COMBINING AT K = 16
  // With E several times the 48 positions of a K = 16 block, a position comes back every 48
  // selected bits. Small LLRs of both signs keep the sums away from saturation, and the draw
  // is kept only when the model shows that leaving out any one of at least a quarter of the
  // additions changes the decoded bits, as a lost read-modify-write would.
  function kfec_tb_job repeat_job(int unsigned e, int unsigned cols);
    kfec_ref_desc d = cc_desc(REPEAT_K, 0, 0, e, cols);
    int unsigned passes = (e + 47) / 48;
    int magnitude = (passes > 31) ? 1 : 31 / int'(passes);
    for (int unsigned attempt = 0; attempt < 20; attempt++) begin
      kfec_ref_bytes_t llr;
      kfec_ref_bits_t clean_bits;
      int unsigned changed = 0;
      for (int unsigned n = 0; n < e; n++) begin
        int value = int'(rng.range(1, magnitude));
        llr.push_back(8'(rng.chance(50) ? -value : value));
      end
      clean_bits = viterbi_of(cc_soft(REPEAT_K, llr, cols));
      for (int skip = 0; skip < int'(e); skip++)
        if (!same_bits(viterbi_of(cc_soft(REPEAT_K, llr, cols, skip)), clean_bits)) changed++;
      kfec_tb_log::info($sformatf("K = 16 block E %0d, %0d columns, LLRs up to %0d: %0d of %0d single additions change the decode",
                                  e, cols, magnitude, changed, e));
      if (100 * changed < MIN_SENSITIVE_PCT * e) continue;
      return env.prepare(d, 1, llr);
    end
    kfec_tb_log::error($sformatf("no K = 16, E = %0d block whose decode shows a lost addition", e));
    return null;
  endfunction

  task automatic test_loader_cc_repeat();
    int unsigned es[6];
    int unsigned cols[6] = '{1, 7, 32, 2, 31, 16};
    es = '{5 * 48, 5 * 48, 5 * 48, 7 * 48 + 13, 10 * 48, rng.range(3 * 48, 9 * 48)};
    env.setup(2, 4, 4);
    stress();
    env.start_service();
    foreach (es[i]) begin
      kfec_tb_job job = repeat_job(es[i], cols[i]);
      if (job == null) continue;
      env.submit(i % 2, job, i % 3 != 0);
    end
    for (int unsigned q = 0; q < 2; q++) env.doorbell(q);
    finish();
  endtask

  // CHANNEL-INTERLEAVER COLUMNS
  // One column, odd and even counts, on turbo and convolutional decode, each with E below the
  // circular buffer and above it, and E not a multiple of the column count so that the last
  // row is short.
  function int unsigned ragged_e(int unsigned e, int unsigned cols);
    if (cols > 1 && e % cols == 0) e++;
    return (e > E_MAX) ? E_MAX : e;
  endfunction

  task automatic test_loader_cols();
    int unsigned col_counts[6] = '{1, 3, 31, 2, 32, 18};
    env.setup(2, 4, 4);
    stress();
    env.start_service();
    foreach (col_counts[i]) begin
      int unsigned cols = col_counts[i];
      for (int unsigned above = 0; above < 2; above++) begin
        int unsigned k = k_at(rng.range(0, 80));
        int unsigned kc = rng.range(24, 512);
        int unsigned e = above ? rng.range(buffer_size(k) + 1, 2 * buffer_size(k))
                               : rng.range(k + 4, 3 * k + 11);
        int unsigned ec = above ? rng.range(3 * kc + 1, 7 * kc) : rng.range(kc, 3 * kc - 1);
        int unsigned source = rng.chance(70) ? clean_source() : LLR_CHANNEL;
        kfec_ref_desc d = turbo_desc(k - 24, 24, KFEC_REF_CRC24A, 0, ragged_e(e, cols), 0,
                                     above ? rng.range(0, 3) : 0, cols, et_flags(ET_CRC),
                                     rng.range(1, 4));
        kfec_tb_job job;
        if (source == LLR_CHANNEL) job = env.decode_job(d, source, 31, 1.5);
        else job = clean_job(d, source);
        env.submit(rng.range(0, 1), job);
        source = rng.chance(70) ? clean_source() : LLR_CHANNEL;
        job = env.decode_job(cc_desc(kc, 16, KFEC_REF_CRC16, ragged_e(ec, cols), cols), source, 31,
                             2.0);
        job.expect_sent = ec >= 3 * kc && source != LLR_CHANNEL;
        env.submit(rng.range(0, 1), job);
      end
    end
    // The largest turbo block at rate 1/3 over one column and over an odd count
    for (int unsigned i = 0; i < 2; i++) begin
      kfec_ref_desc d = turbo_desc(6144 - 24, 24, KFEC_REF_CRC24A, 0, 3 * 6144 + 12, 0, 0,
                                   (i == 0) ? 1 : 31, et_flags(ET_CRC), 2);
      env.submit(i, clean_job(d, LLR_RANDOM_MAGNITUDE));
    end
    finish();
  endtask

  // HARQ CHAINS
  // New data and then combine jobs on one HARQ buffer, one job at a time, with the buffer
  // held against the model after every job, not only after the last. Chains cover every
  // redundancy version, rv 3 with E below K, E past the circular buffer, and transport blocks
  // of several code blocks with filler in block 0.
  task automatic run_harq_chain(kfec_ref_desc descs[$], int unsigned source, real ebn0_db,
                                int unsigned q, longint unsigned harq_addr = 0);
    kfec_tb_job jobs[$];
    kfec_ref_mem image = new();
    foreach (descs[i]) begin
      kfec_tb_job job;
      descs[i].flags = (descs[i].flags & ~32'h1) | 32'(i != 0);
      job = env.decode_job(descs[i], source, 31, ebn0_db, harq_addr, image);
      if (i + 1 < descs.size()) job.harq_shared = 1;
      job.model.apply(image);
      harq_addr = job.harq_addr;
      jobs.push_back(job);
    end
    foreach (jobs[i]) begin
      kfec_tb_job job = jobs[i];
      string kind = "new data";
      if (job.desc.combine()) kind = "combine";
      env.submit(q, job);
      env.wait_done();
      kfec_tb_log::info($sformatf("HARQ chain job %0d, %s: %s", i, kind, job.desc.to_string()));
      if (!job.done
          || !(job.status == KFEC_REF_STATUS_OK || job.status == KFEC_REF_STATUS_CRC_FAIL)) begin
        kfec_tb_log::error($sformatf("HARQ chain %s completed %s", job.describe(),
                                     status_name(job.status)));
        return;
      end
      // The scoreboard checks the last job of the chain and then releases its buffer.
      if (!job.harq_shared) continue;
      void'(env.compare_range(job, job.harq_addr, job.model.harq_out_bytes,
                              $sformatf("HARQ buffer after chain job %0d", i)));
      env.check_harq_guards(job);
      check_harq_region(job);
    end
  endtask

  task automatic test_loader_harq_chain();
    int unsigned rvs[5] = '{0, 1, 2, 3, 0};
    int unsigned multi_rvs[4] = '{0, 2, 3, 1};
    env.setup(2, 3, 3);
    stress();
    env.start_service();

    // Every rv in turn on one block, E from below K to past the buffer
    repeat (2) begin
      int unsigned k = k_at(rng.range(0, 100));
      kfec_ref_desc descs[$];
      foreach (rvs[i]) begin
        int unsigned e;
        case (i)
          3: e = rng.range(k / 3, k - 1);
          4: e = rng.range(buffer_size(k) + 1, 2 * buffer_size(k));
          default: e = rng.range(k / 2, 3 * k + 12);
        endcase
        descs.push_back(turbo_desc(k - 24, 24, KFEC_REF_CRC24A, 0, e, 0, rvs[i], rng.range(1, 32),
                                   et_flags(ET_CRC), rng.range(1, 3)));
      end
      run_harq_chain(descs, LLR_CHANNEL, 0.25 * rng.range(0, 4), rng.range(0, 1));
    end

    // rv 3 below K, three times, then rv 0 below K
    begin
      int unsigned k = k_at(rng.range(0, 60));
      kfec_ref_desc descs[$];
      for (int unsigned i = 0; i < 4; i++)
        descs.push_back(turbo_desc(k - 24, 24, KFEC_REF_CRC24A, 0, rng.range(1, k - 1), 0,
                                   (i < 3) ? 3 : 0, rng.range(1, 32), et_flags(ET_CRC), 2));
      run_harq_chain(descs, LLR_NOISELESS, 0.0, 0);
    end

    // Several code blocks with filler in block 0
    repeat (2) begin
      kfec_ref_desc first;
      kfec_ref_desc descs[$];
      do begin
        first = turbo_desc(rng.range(6200, 13000), 24, KFEC_REF_CRC24A, 0, 0, 0, 0,
                           rng.range(1, 32), et_flags(ET_OFF), 1);
      end while (first.filler == 0 || first.c < 2);
      foreach (multi_rvs[i]) begin
        kfec_ref_desc d = first.copy();
        d.rv = multi_rvs[i];
        d.e_switch = rng.range(0, d.c);
        d.e0 = random_e(d.k_minus == 0 ? d.k_plus : d.k_minus);
        d.e1 = random_e(d.k_plus);
        descs.push_back(d);
      end
      run_harq_chain(descs, rng.chance(50) ? LLR_CHANNEL : LLR_RANDOM, 0.5, rng.range(0, 1));
    end

    // K = 40 with filler, random bytes that saturate, every rv
    begin
      kfec_ref_desc descs[$];
      int unsigned a = rng.range(1, 30);
      foreach (rvs[i]) begin
        kfec_ref_desc d = turbo_desc(a, 0, 0, 0, random_e(40), 0, rvs[i], rng.range(1, 32),
                                     et_flags(ET_HARD), 2);
        descs.push_back(d);
      end
      kfec_tb_log::check(descs[0].k_plus == 40 && descs[0].filler != 0,
                         $sformatf("K = 40 filler chain: %s", descs[0].to_string()));
      run_harq_chain(descs, LLR_RANDOM, 0.0, 1);
    end
    finish();
  endtask

  // ABORT UNDER A HARQ WRITE-BACK
  // The queue is aborted while a write-back burst of its only job is outstanding. That job
  // cannot have issued its completion entry, because the entry waits for every response of
  // the job, so it must complete ABORTED, and the block must be idle once the queue is. The
  // HARQ buffer is then undefined, so new data and a combine on that same buffer follow, each
  // checked in full. Round 1 aborts a combine job, the others a new-data job.
  function bit harq_write_open(kfec_tb_job job);
    foreach (env.axi.aw_wait[i])
      if (overlaps(env.axi.aw_wait[i], job.harq_addr, job.harq_addr + job.harq_len)) return 1;
    foreach (env.axi.b_queue[WR_CLIENT_HARQ][i])
      if (overlaps(env.axi.b_queue[WR_CLIENT_HARQ][i], job.harq_addr, job.harq_addr + job.harq_len))
        return 1;
    return 0;
  endfunction

  task automatic test_loader_abort_harq();
    env.setup(2, 4, 4);
    env.axi.cfg.write_response_delay = 1;
    env.axi.cfg.write_response_delay_min = 20;
    env.axi.cfg.write_response_delay_max = 200;
    env.start_service();
    for (int unsigned round = 0; round < 3; round++) begin
      int unsigned k = (round == 2) ? 6144 : k_at(rng.range(120, k_count() - 1));
      kfec_ref_desc d = turbo_desc(k - 24, 24, KFEC_REF_CRC24A, 0, rng.range(k, 3 * k + 12), 0,
                                   0, rng.range(1, 32), et_flags(ET_OFF), 1);
      kfec_ref_desc follow[$];
      kfec_tb_job target;
      bit landed = 0;
      int group;
      if (round == 1) begin
        // New data first, then the combine that is aborted
        kfec_ref_mem image = new();
        kfec_tb_job first = env.decode_job(d, LLR_CHANNEL, 31, 1.0, 0, image);
        kfec_ref_desc combine = d.copy();
        first.harq_shared = 1;
        first.model.apply(image);
        combine.flags = combine.flags | 32'h1;
        combine.rv = 2;
        env.submit(0, first);
        env.wait_done();
        target = env.decode_job(combine, LLR_CHANNEL, 31, 1.0, first.harq_addr, image);
      end else begin
        target = env.decode_job(d, LLR_CHANNEL, 31, 1.0);
      end
      target.harq_shared = 1;
      env.submit(0, target);
      for (int unsigned waited = 0; waited < 400_000 && !landed && !target.done; waited++) begin
        landed = harq_write_open(target);
        if (!landed) env.cycles(1);
      end
      kfec_tb_log::check(landed, $sformatf("no HARQ write-back burst of %s seen to abort under",
                                           target.describe()));
      group = env.abort_groups++;
      target.may_abort = 1;
      target.expect_abort = 1;
      target.abort_group = group;
      env.reg_write(queue_reg(0, Q_CTRL), 32'h2);
      env.wait_state(0, QUEUE_IDLE);
      kfec_tb_log::check(env.axi.idle(), "AXI transfers outstanding with the aborted queue IDLE");
      env.drain(0);
      kfec_tb_log::check(target.done && target.status == KFEC_REF_STATUS_ABORTED,
                         $sformatf("%s, aborted under its HARQ write-back, completed %s",
                                   target.describe(), status_name(target.status)));
      kfec_tb_log::info($sformatf("round %0d: job of K %0d, combine %0d, aborted under its HARQ write-back: %s",
                                  round, k, target.desc.combine(), status_name(target.status)));
      env.enable_queue(0);

      // New data and a combine on the buffer the aborted job left undefined
      follow.push_back(d.copy());
      follow.push_back(d.copy());
      follow[1].rv = rng.range(1, 3);
      follow[1].e1 = rng.range(k / 2, 3 * k);
      run_harq_chain(follow, LLR_CHANNEL, 1.0, 0, target.harq_addr);
    end
    finish();
  endtask

  // RESET IN MID-JOB, THEN A SHORT BLOCK
  // Jobs leave strong parity of the wrong sign in both halves of the LLR buffer, and the reset
  // lands on a third such job: on its LLR gather, a little after it, or on its hard-bit write.
  // A register access in the first cycle after the reset must be taken, and a K = 18, E = 18
  // block must then decode bit for bit, because the reset clears no RAM and the loader must
  // still clear the parity that the block does not send.
  task automatic test_loader_reset();
    env.setup(2, 3, 3);
    env.start_service();
    for (int unsigned round = 0; round < 3; round++) begin
      int stale_lp1[];
      int stale_lp2[];
      kfec_tb_job target;
      kfec_tb_job victim;
      bit landed = 0;
      bit [31:0] id_value;
      bit [1:0] id_resp;
      bit [1:0] write_resp;
      int unsigned delay = rng.range(5, 150);
      longint unsigned first_read = 0;
      if (round == 2) stress(1, 0);
      target = stale_parity_target(32, stale_lp1, stale_lp2);
      if (target == null) break;
      env.submit(0, stale_parity_job(stale_lp1, stale_lp2), 0);
      env.submit(0, stale_parity_job(stale_lp1, stale_lp2));
      env.wait_done();
      victim = stale_parity_job(stale_lp1, stale_lp2);
      env.axi.keep_trace = 1;
      env.axi.read_trace.delete();
      env.submit(rng.range(0, 1), victim);
      for (int unsigned waited = 0; waited < 100_000 && !landed && !victim.done; waited++) begin
        if (first_read == 0)
          foreach (env.axi.read_trace[i])
            if (overlaps(env.axi.read_trace[i], victim.input_addr,
                         victim.input_addr + victim.input_len))
              first_read = env.now();
        case (round)
          0: landed = env.axi.read_queue[RD_CLIENT_LLR].size() != 0;
          1: landed = first_read != 0 && env.now() >= first_read + delay;
          default: landed = env.axi.write_open(WR_CLIENT_HARD);
        endcase
        if (!landed) env.cycles(1);
      end
      env.axi.keep_trace = 0;
      kfec_tb_log::check(landed && !victim.done,
                         $sformatf("reset round %0d did not land in mid-job", round));
      kfec_tb_log::info($sformatf("reset %0d in mid-job, %0d read and %0d write bursts open",
                                  round, env.axi.read_outstanding, env.axi.write_outstanding));
      env.regs.max_delay = 0;
      env.apply_reset(rng.range(2, 20));
      fork
        env.regs.read(REG_ID, id_value, id_resp);
        env.regs.write(REG_IRQ_ENABLE, 32'h3c, write_resp);
      join
      kfec_tb_log::check(id_resp == AXI_RESP_OKAY && id_value == ID_VALUE,
                         $sformatf("ID read in the first cycle after reset: %08h, response %0d",
                                   id_value, id_resp));
      kfec_tb_log::check(write_resp == AXI_RESP_OKAY, "write in the first cycle after reset refused");
      env.reg_expect(REG_IRQ_ENABLE, 32'h3c, '1, "IRQ_ENABLE written in the first cycle after reset");
      env.reg_write(REG_IRQ_ENABLE, 0);
      check_reset_values();
      env.axi.reset_counters();

      // The short block first, then one of each code
      env.setup(2, 3, 3);
      env.start_service();
      env.submit(0, target);
      env.wait_done();
      kfec_tb_log::check(target.done && target.status == KFEC_REF_STATUS_OK,
                         $sformatf("%s after the reset completed %s", target.describe(),
                                   status_name(target.status)));
      begin
        int unsigned k = k_at(rng.range(0, 100));
        int unsigned kc = rng.range(16, 512);
        env.submit(1, clean_job(turbo_desc(k - 24, 24, KFEC_REF_CRC24A, 0,
                                           rng.range(k + 4, 3 * k + 12), 0, 0, rng.range(1, 32),
                                           et_flags(ET_CRC), 4)));
        env.submit(1, env.decode_job(cc_desc(kc, 0, 0, rng.range(kc, 4 * kc), rng.range(1, 32)),
                                     LLR_RANDOM));
      end
      env.wait_done();
    end
    finish();
  endtask

  // LOADER TIME
  // K = 6144 at rate 1/3, a new-data job and then a combine job on its HARQ buffer, each alone
  // in the block. The time runs from the first read of the job's LLR input to the response of
  // its last HARQ write-back burst, both taken at the AXI port and told apart by address.
  function void loader_span(kfec_tb_job job, output longint unsigned span,
                            output longint unsigned first_llr, output longint unsigned first_harq,
                            output longint unsigned last_write);
    bit seen_llr = 0;
    bit seen_write = 0;
    first_harq = 0;
    foreach (env.axi.read_trace[i]) begin
      kfec_axi_burst burst = env.axi.read_trace[i];
      if (overlaps(burst, job.input_addr, job.input_addr + job.input_len)
          && (!seen_llr || burst.accept_cycle < first_llr)) begin
        first_llr = burst.accept_cycle;
        seen_llr = 1;
      end
      if (overlaps(burst, job.harq_addr, job.harq_addr + job.harq_len)
          && (first_harq == 0 || burst.accept_cycle < first_harq))
        first_harq = burst.accept_cycle;
    end
    foreach (env.axi.write_trace[i]) begin
      kfec_axi_burst burst = env.axi.write_trace[i];
      if (overlaps(burst, job.harq_addr, job.harq_addr + job.harq_len)
          && (!seen_write || burst.response_cycle > last_write)) begin
        last_write = burst.response_cycle;
        seen_write = 1;
      end
    end
    kfec_tb_log::check(seen_llr && seen_write,
                       $sformatf("loader time of %s: LLR read seen %0d, HARQ write-back seen %0d",
                                 job.describe(), seen_llr, seen_write));
    span = (seen_llr && seen_write && last_write > first_llr) ? last_write - first_llr : 0;
  endfunction

  task automatic test_loader_time();
    kfec_ref_desc descs[$];
    kfec_tb_job jobs[$];
    longint unsigned spans[2];
    string names[2] = '{"new data", "combine"};
    kfec_ref_desc d = turbo_desc(6144 - 24, 24, KFEC_REF_CRC24A, 0, 3 * 6144 + 12, 0, 0,
                                 rng.range(1, 32), et_flags(ET_OFF), 8);
    kfec_ref_desc second = d.copy();
    second.rv = 2;
    descs = '{d, second};
    env.setup(1, 2, 2);
    kfec_tb_log::info($sformatf("memory model: %s", env.axi.cfg.describe()));
    env.start_service();
    harq_chain_jobs(descs, LLR_CHANNEL, 1.0, jobs);
    env.axi.keep_trace = 1;
    foreach (jobs[i]) begin
      longint unsigned first_llr;
      longint unsigned first_harq;
      longint unsigned last_write;
      env.axi.read_trace.delete();
      env.axi.write_trace.delete();
      env.submit(0, jobs[i]);
      env.wait_done();
      kfec_tb_log::check(jobs[i].done && (jobs[i].status == KFEC_REF_STATUS_OK
                                          || jobs[i].status == KFEC_REF_STATUS_CRC_FAIL),
                         $sformatf("%s completed %s", jobs[i].describe(),
                                   status_name(jobs[i].status)));
      if (jobs[i].harq_shared)
        void'(env.compare_range(jobs[i], jobs[i].harq_addr, jobs[i].model.harq_out_bytes,
                                "HARQ buffer"));
      loader_span(jobs[i], spans[i], first_llr, first_harq, last_write);
      kfec_tb_log::info($sformatf("%s: first LLR read at cycle %0d, first HARQ read at %0d, last HARQ write-back response at %0d, completion at %0d",
                                  names[i], first_llr, first_harq, last_write, jobs[i].done_cycle));
    end
    env.axi.keep_trace = 0;
    finish();
    $display("FIGURE loader_cycles new_data %0d combine %0d target %0d", spans[0], spans[1],
             LOADER_TARGET);
    foreach (spans[i])
      kfec_tb_log::check(spans[i] != 0 && spans[i] <= LOADER_TARGET,
                         $sformatf("loader time of the %s job %0d cycles, target %0d", names[i],
                                   spans[i], LOADER_TARGET));
  endtask

  // LOADER HIDDEN BEHIND DECODING
  // Back-to-back K = 6144 blocks at rate 1/3 and eight fixed iterations through one queue. The
  // LLR buffer has two halves, so each block after the first loads while the one before it
  // decodes: its last HARQ write-back response comes before the first hard-bit write of that
  // block.
  task automatic test_loader_overlap();
    int unsigned blocks = 4;
    kfec_tb_job jobs[$];
    env.setup(1, 3, 3);
    realistic_memory();
    env.start_service();
    for (int unsigned n = 0; n < blocks; n++)
      jobs.push_back(env.decode_job(turbo_desc(6144 - 24, 24, KFEC_REF_CRC24A, 0, 3 * 6144 + 12,
                                               0, 0, rng.range(1, 32), et_flags(ET_OFF), 8)));
    env.axi.keep_trace = 1;
    env.axi.read_trace.delete();
    env.axi.write_trace.delete();
    foreach (jobs[i]) env.submit(0, jobs[i], i + 1 == jobs.size());
    env.wait_done(2_000_000);
    env.axi.keep_trace = 0;
    foreach (jobs[i])
      kfec_tb_log::check(jobs[i].done && jobs[i].status == KFEC_REF_STATUS_OK,
                         $sformatf("%s completed %s", jobs[i].describe(),
                                   status_name(jobs[i].status)));
    for (int unsigned n = 0; n + 1 < blocks; n++) begin
      longint unsigned span;
      longint unsigned first_llr;
      longint unsigned first_harq;
      longint unsigned last_write;
      longint unsigned first_output = 0;
      bit seen_output = 0;
      loader_span(jobs[n+1], span, first_llr, first_harq, last_write);
      foreach (env.axi.write_trace[i]) begin
        kfec_axi_burst burst = env.axi.write_trace[i];
        if (overlaps(burst, jobs[n].output_addr, jobs[n].output_addr + jobs[n].output_len)
            && (!seen_output || burst.accept_cycle < first_output)) begin
          first_output = burst.accept_cycle;
          seen_output = 1;
        end
      end
      kfec_tb_log::info($sformatf("block %0d: first LLR read at cycle %0d, last HARQ write-back response at %0d; block %0d: first hard-bit write at %0d",
                                  n + 1, first_llr, last_write, n, first_output));
      kfec_tb_log::check(seen_output && span != 0 && last_write < first_output,
                         $sformatf("block %0d not loaded while block %0d decodes: last HARQ write-back response at cycle %0d, hard-bit write at %0d",
                                   n + 1, n, last_write, first_output));
    end
    finish();
  endtask

  // DISPATCH
  task automatic run(string name);
    case (name)
      "loader_cc_sizes": test_loader_cc_sizes();
      "loader_stale_parity": test_loader_stale_parity();
      "loader_cc_repeat": test_loader_cc_repeat();
      "loader_cols": test_loader_cols();
      "loader_harq_chain": test_loader_harq_chain();
      "loader_abort_harq": test_loader_abort_harq();
      "loader_reset": test_loader_reset();
      "loader_time": test_loader_time();
      "loader_overlap": test_loader_overlap();
      default: super.run(name);
    endcase
  endtask
endclass
