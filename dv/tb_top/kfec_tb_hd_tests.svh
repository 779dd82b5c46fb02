// HARD-DECISION READ PORT PROBE
// The cover module fills these from the turbo decoder's CRC check and output reads.
class kfec_tb_hd_probe;
  static int unsigned claims;  // code blocks taken by the turbo decoder
  static int unsigned crc_reads_held;  // CRC reads while the output unit holds a copy
  static int unsigned crc_waits;  // cycles in which an output read kept the CRC check waiting
endclass

// HARD-DECISION COPY TESTS
class kfec_tb_hd_tests extends kfec_tb_loader_tests;
  localparam int unsigned SECOND_JOB_DELAY_MIN = 3200;  // cycles after the first block's claim
  localparam int unsigned SECOND_JOB_DELAY_MAX = 3900;

  function new(kfec_tb_env env, longint unsigned seed);
    super.new(env, seed);
  endfunction

  // SHARED HARD-DECISION READ PORT
  // A K = 6144 job of one iteration without early termination, then a K = 40 job with CRC
  // early termination. Once the first job's code block is in the decoder, the memory takes
  // W beats slowly, so its hard-bit output backs up into the decode output's reads. The
  // second job runs half-iteration 1 meanwhile, and its CRC check reads the other copy of
  // the same RAMs, waiting whenever an output read takes the port. The second job is
  // submitted a random time after the first block reaches the decoder, so that its CRC check
  // falls where the output reads at the pace of the held-back writes. Submitted at once, its
  // check runs while the output still reads every other cycle, in the check's idle cycles.
  task automatic test_dec_hd_port_share();
    int unsigned rounds = long_run ? 12 : 6;
    int unsigned waits_before = kfec_tb_hd_probe::crc_waits;
    env.setup(1, 3, 3);
    env.start_service();
    for (int unsigned round = 0; round < rounds; round++) begin
      kfec_ref_desc held;
      kfec_ref_desc checked;
      kfec_tb_job checked_job;
      int unsigned claims = kfec_tb_hd_probe::claims;
      int unsigned reads_before = kfec_tb_hd_probe::crc_reads_held;
      longint unsigned start = env.now();
      int unsigned e = rng.range(44, 132);
      int unsigned cols = rng.range(1, 32);
      held = turbo_desc(6120, 24, KFEC_REF_CRC24A, 0, 3 * 6144 + 12, 0, 0, rng.range(1, 32),
                        et_flags(ET_OFF), 1);
      checked = turbo_desc(16, 24, KFEC_REF_CRC24A, 0, e, 0, 0, cols, et_flags(ET_CRC), 8);
      kfec_tb_log::check(held.c == 1 && held.k_plus == 6144 && held.filler == 0, $sformatf(
                         "K = 6144 descriptor: %s", held.to_string()));
      kfec_tb_log::check(checked.c == 1 && checked.k_plus == 40, $sformatf(
                         "K = 40 descriptor: %s", checked.to_string()));
      checked_job = clean_job(checked, LLR_NOISELESS);
      kfec_tb_log::check(checked_job.model.block_half_iters[0] == 1,
                         "the model of the K = 40 job does not stop at half-iteration 1");
      env.submit(0, env.decode_job(held, LLR_CHANNEL, 31, 1.5));

      // WRITE BACK-PRESSURE
      // Applied once the first block is in the decoder, so that its HARQ write-back is not
      // slowed as well.
      while (kfec_tb_hd_probe::claims == claims) begin
        if (env.now() - start > env.wait_limit)
          kfec_tb_log::fatal($sformatf(
                             "round %0d: the K = 6144 block never reached the decoder", round));
        env.cycles(1);
      end
      env.axi.cfg.w_ready_pct = 4;
      env.cycles(rng.range(SECOND_JOB_DELAY_MIN, SECOND_JOB_DELAY_MAX));
      env.submit(0, checked_job);
      env.wait_done();
      env.axi.cfg.w_ready_pct = 100;
      kfec_tb_log::check(
          kfec_tb_hd_probe::claims == claims + 2, $sformatf(
          "round %0d: %0d code blocks decoded", round, kfec_tb_hd_probe::claims - claims));
      kfec_tb_log::check(kfec_tb_hd_probe::crc_reads_held > reads_before, $sformatf(
                         "round %0d: no CRC read while the output unit held a copy", round));
      kfec_tb_log::info($sformatf(
                        "round %0d: %0d CRC reads while the output unit held a copy",
                        round,
                        kfec_tb_hd_probe::crc_reads_held - reads_before
                        ));
    end
    kfec_tb_log::check(kfec_tb_hd_probe::crc_waits > waits_before,
                       "no CRC read ever waited for an output read");
    kfec_tb_log::info($sformatf(
                      "shared read port: %0d rounds, the CRC check waited %0d cycles for output reads",
                      rounds,
                      kfec_tb_hd_probe::crc_waits - waits_before
                      ));
    finish();
  endtask

  // DISPATCH
  task automatic run(string name);
    case (name)
      "dec_hd_port_share": test_dec_hd_port_share();
      default: super.run(name);
    endcase
  endtask
endclass
