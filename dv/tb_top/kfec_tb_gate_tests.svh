// GATE-LEVEL TESTS
class kfec_tb_gate_tests extends kfec_tb_power_tests;
  localparam int unsigned GATE_K = 40;
  localparam string GATE_CODE_DIR = "dv/tests/cases/ldpc";
  localparam int unsigned GATE_LDPC_Z_MAX = 16;  // smallest lane count of a netlist build
  localparam real GATE_EBN0_DB = 4.0;
  localparam bit [11:0] GATE_STAT_JOBS = 12'h40;

  function new(kfec_tb_env env, longint unsigned seed);
    super.new(env, seed);
  endfunction

  // One job of each kind at K = 40, short enough for the synthesized netlist. Outputs,
  // completion entries and HARQ buffers are checked against the reference model as the
  // jobs complete, and each decode must also return the payload it was made from.
  task automatic test_gate_jobs();
    kfec_tb_job jobs[$];
    int unsigned turbo_e = 3 * GATE_K + 12;
    int unsigned cc_e = 3 * GATE_K;

    env.setup(1, 3, 3);
    env.start_service();

    // turbo, one code block of 16 payload and 24 CRC bits
    jobs.push_back(env.make_encode(1, GATE_K - 24, 24, KFEC_REF_CRC24A, 0, turbo_e, 0, 0, 7));
    jobs.push_back(env.make_decode(1, GATE_K - 24, 24, KFEC_REF_CRC24A, 0, turbo_e, 0, 0, 7, 2, 4));

    // convolutional, 24 payload and 16 CRC bits
    jobs.push_back(env.make_encode(0, GATE_K - 16, 16, KFEC_REF_CRC16, 0, cc_e, 0, 0, 5));
    jobs.push_back(env.make_decode(0, GATE_K - 16, 16, KFEC_REF_CRC16, 0, cc_e, 0, 0, 5, 0, 1));

    foreach (jobs[i]) begin
      if (jobs[i].decode()) jobs[i].expect_sent = 1;
      env.submit(0, jobs[i]);
    end
    env.wait_done();

    foreach (jobs[i])
      kfec_tb_log::check(jobs[i].done && jobs[i].status == KFEC_REF_STATUS_OK, $sformatf(
                         "%s did not complete OK", jobs[i].describe()));
    env.stop_service();
    env.check_quiet();
  endtask

  // LDPC JOBS FOR THE NETLIST
  // The netlist may carry a decoder of 16 lanes, which refuses any Z above 16, so only the
  // small committed test codes are used.
  function kfec_ref_ldpc_code gate_code(string name);
    kfec_ref_ldpc_code matrix = new();
    string error;
    if (!matrix.read_file({GATE_CODE_DIR, "/", name, ".txt"}, error)) kfec_tb_log::fatal(error);
    if (matrix.check() != "" || matrix.z > GATE_LDPC_Z_MAX)
      kfec_tb_log::fatal(
          $sformatf(
          "test code %s does not suit the netlist: Z = %0d %s", name, matrix.z, matrix.check()));
    matrix.name = name;
    return matrix;
  endfunction

  // The payload comes from its own generator, so a retransmission made from a generator of the
  // same seed carries the same TB. The model must return that TB before the design sees it.
  function kfec_tb_job gate_ldpc_job(kfec_ref_desc d, int unsigned source, real ebn0_db,
                                     longint unsigned payload_seed, longint unsigned harq_addr = 0,
                                     kfec_ref_mem image = null);
    kfec_tb_rng payload_rng = new(payload_seed);
    kfec_ref_bytes_t payload;
    kfec_ref_bits_t coded;
    kfec_ref_bytes_t llr;
    kfec_tb_job job;
    kfec_tb_log::check(d.validate() == CHECK_PASS, $sformatf(
                       "test descriptor fails its checks (%s): %s",
                       kfec_ref_check_text(
                           d.validate()
                       ),
                       d.to_string()
                       ));
    for (int unsigned i = 0; i < (d.tb_size + 7) / 8; i++) payload.push_back(payload_rng.byte8());
    coded = kfec_ref_ldpc_job::coded_bits(d, kfec_ref_util::bytes_to_bits(payload, d.tb_size));
    if (source == LLR_CHANNEL) begin
      kfec_ref_channel channel = new(
          rng.word32(), ebn0_db, real'(d.ldpc_code.kb()) / real'(d.ldpc_code.nb)
      );
      int unsigned wrong = 0;
      llr = channel.llr_bytes(coded);
      foreach (llr[i]) wrong += (llr[i] == 0) || (llr[i][7] != coded[i]);
      kfec_tb_log::info($sformatf(
                        "%0d of %0d channel LLRs with the wrong sign or zero", wrong, llr.size()));
      kfec_tb_log::check(wrong != 0, "a noisy job whose channel LLRs are all right");
    end else begin
      llr = kfec_ref_channel::noiseless_bytes(coded, 31);
    end
    job = env.prepare(d, 1, llr, harq_addr, image);
    job.sent = kfec_ref_util::bits_to_bytes(kfec_ref_util::bytes_to_bits(payload, d.tb_size));
    job.expect_sent = 1;
    kfec_tb_log::check(
        job.model.cqe.status == KFEC_REF_STATUS_OK && job.model.out_bytes == job.sent, $sformatf(
        "model does not return the sent TB: %s", job.model.message));
    return job;
  endfunction

  function void check_iterations(kfec_tb_job job, string what, int unsigned expected);
    kfec_tb_log::info($sformatf(
                      "%s: %0d iterations over %0d code blocks, model %0d",
                      what,
                      job.half_iters,
                      job.desc.c,
                      job.model.cqe.half_iters
                      ));
    kfec_tb_log::check(
        job.done && job.half_iters == expected && job.model.cqe.half_iters == expected, $sformatf(
        "%s reports %0d iterations, model %0d, expected %0d",
        what,
        job.half_iters,
        job.model.cqe.half_iters,
        expected
        ));
  endfunction

  // One turbo, one convolutional and three LDPC decodes from reset, short enough for the
  // netlist. Queue 1 takes a new-data LDPC job on Z = 13, and queue 0 an LDPC job of two
  // code blocks on Z = 8 in CRC mode, then the turbo and the convolutional job, so two code
  // tables are held at once and the decoders follow one another. Once those have completed,
  // queue 0 takes a combine over the HARQ buffer that the queue 1 job wrote, a
  // retransmission of its TB at another redundancy version, in zero-syndrome mode. Every
  // entry, output and HARQ buffer is held against the reference model, and each decode must
  // return the TB it was made from.
  task automatic test_gate_ldpc();
    kfec_ref_ldpc_code short_code = gate_code("r12_z8");
    kfec_ref_ldpc_code odd_code = gate_code("r12_z13");
    longint unsigned payload_seed = rng.next();
    kfec_ref_mem image = new();
    kfec_ref_desc d;
    kfec_tb_job crc_stop;
    kfec_tb_job new_data;
    kfec_tb_job combine;
    kfec_tb_job others[$];
    kfec_tb_job jobs[$];
    int unsigned n;
    int unsigned filler;
    longint unsigned start = env.now();
    int unsigned fixed_flags = et_flags(ET_OFF);
    int unsigned crc_flags = et_flags(ET_CRC);
    int unsigned syndrome_combine_flags = et_flags(ET_HARD, 1);

    env.setup(2, 3, 3);
    env.start_service();

    // new data on Z = 13, lightly noisy, fixed iterations
    n = odd_code.n();
    filler = 3;
    d = kfec_ref_ldpc_job::build(
        odd_code,
        odd_code.k() - 24 - filler,
        24,
        KFEC_REF_CRC24A,
        0,
        n - filler,
        0,
        0,
        5,
        fixed_flags,
        3
    );
    new_data = gate_ldpc_job(d, LLR_CHANNEL, GATE_EBN0_DB, payload_seed, 0, image);
    new_data.harq_shared = 1;
    new_data.model.apply(image);

    // two noiseless code blocks on Z = 8, CRC24B per block, filler in block 0
    n = short_code.n();
    filler = 5;
    d = kfec_ref_ldpc_job::build(
        short_code,
        2 * (short_code.k() - 24) - filler - 24,
        24,
        KFEC_REF_CRC24A,
        n - filler,
        n,
        1,
        1,
        7,
        crc_flags,
        8
    );
    kfec_tb_log::check(d.c == 2 && d.filler == filler, $sformatf(
                       "C = %0d and F = %0d, expected 2 and %0d", d.c, d.filler, filler));
    crc_stop = gate_ldpc_job(d, LLR_NOISELESS, 0.0, rng.next());

    others.push_back(env.make_decode(
                     1, GATE_K - 24, 24, KFEC_REF_CRC24A, 0, 3 * GATE_K + 12, 0, 0, 7, crc_flags, 4
                     ));
    others.push_back(env.make_decode(
                     0, GATE_K - 16, 16, KFEC_REF_CRC16, 0, 3 * GATE_K, 0, 0, 5, 0, 1));
    foreach (others[i]) others[i].expect_sent = 1;

    env.submit(1, new_data);
    env.submit(0, crc_stop);
    foreach (others[i]) env.submit(0, others[i]);
    jobs.push_back(new_data);
    jobs.push_back(crc_stop);
    foreach (others[i]) jobs.push_back(others[i]);
    env.wait_done();

    // HARQ buffer of the new-data job, before the combine reads it
    kfec_tb_log::check(new_data.done && new_data.status == KFEC_REF_STATUS_OK,
                       "new-data LDPC job did not complete OK");
    void'(env.compare_range(
        new_data,
        new_data.harq_addr,
        new_data.model.harq_out_bytes,
        "HARQ buffer before the combine"
    ));
    env.check_harq_guards(new_data);

    // retransmission at rv 2 over that buffer, from the other queue
    d = kfec_ref_ldpc_job::build(
        odd_code,
        new_data.desc.tb_size,
        24,
        KFEC_REF_CRC24A,
        0,
        odd_code.n() / 2,
        0,
        2,
        11,
        syndrome_combine_flags,
        8
    );
    d.set_ldpc_table_addr(new_data.table_addr);
    combine = gate_ldpc_job(d, LLR_CHANNEL, GATE_EBN0_DB, payload_seed, new_data.harq_addr, image);
    kfec_tb_log::check(combine.sent == new_data.sent, "the retransmission carries another TB");
    env.submit(0, combine);
    jobs.push_back(combine);
    env.wait_done();

    foreach (jobs[i])
      kfec_tb_log::check(jobs[i].done && jobs[i].status == KFEC_REF_STATUS_OK, $sformatf(
                         "%s did not complete OK", jobs[i].describe()));
    check_iterations(crc_stop, "CRC stop, noiseless", crc_stop.desc.c);
    check_iterations(new_data, "new data, early termination off", new_data.desc.max_iter);
    check_iterations(combine, "combine, zero syndrome", combine.model.cqe.half_iters);
    kfec_tb_log::check(combine.half_iters >= 1 && combine.half_iters <= combine.desc.max_iter,
                       $sformatf("combine reports %0d iterations", combine.half_iters));
    check_gate_stats(jobs);
    env.stop_service();
    env.check_quiet();
    kfec_tb_log::info($sformatf("gate_ldpc: %0d cycles from the end of reset", env.now() - start));
  endtask

  // STAT_JOBS, STAT_CBS and STAT_HALF_ITERS of both queues against the entries, which add the
  // iterations of LDPC jobs as the half-iterations of turbo jobs.
  task automatic check_gate_stats(kfec_tb_job jobs[$]);
    for (int unsigned q = 0; q < 2; q++) begin
      int unsigned entries = 0;
      int unsigned blocks = 0;
      int unsigned iterations = 0;
      foreach (jobs[i]) begin
        if (jobs[i].queue != int'(q)) continue;
        entries++;
        blocks += jobs[i].cqe_bytes[11];
        iterations += {jobs[i].cqe_bytes[9], jobs[i].cqe_bytes[8]};
      end
      env.reg_expect(queue_reg(q, GATE_STAT_JOBS), entries, '1, $sformatf(
                     "STAT_JOBS of queue %0d", q));
      env.reg_expect(queue_reg(q, GATE_STAT_JOBS + 12'h4), blocks, '1, $sformatf(
                     "STAT_CBS of queue %0d", q));
      env.reg_expect(queue_reg(q, GATE_STAT_JOBS + 12'h10), iterations, '1, $sformatf(
                     "STAT_HALF_ITERS of queue %0d", q));
    end
  endtask

  // DISPATCH
  task automatic run(string name);
    case (name)
      "gate_jobs": test_gate_jobs();
      "gate_ldpc": test_gate_ldpc();
      default: super.run(name);
    endcase
  endtask
endclass
