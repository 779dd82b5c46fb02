// LDPC DECODING FIGURES
// Every block of a figure is held against the reference model like any other job.
class kfec_tb_ldpc_figures extends kfec_tb_ldpc_tests;
  localparam string FIGURE_CODE = "r12_z96";  // N = 2,304, rate 1/2, Z = 96
  localparam int unsigned LDPC_THROUGHPUT_BUDGET = 4_000;  // cycles per code block
  localparam real LDPC_FER_TARGET = 0.01;
  localparam real LDPC_ITERATIONS_TARGET = 3.0;
  localparam real LDPC_FLOAT_TOLERANCE = 0.1;  // iterations, against the float model's mean
  // Floating-point layered normalized min-sum on the figure code, eight iterations, from
  // dv/perf/float_ldpc.py (threshold, and point at 3.135 dB with the CRC stop)
  localparam real LDPC_FLOAT_POINT_DB = 2.135;
  localparam real LDPC_FLOAT_ET_MEAN = 2.889;
  localparam real LDPC_CHANNEL_RATE = 0.5;

  function new(kfec_tb_env env, longint unsigned seed);
    super.new(env, seed);
  endfunction

  // One code block per TB: A = K - 24 with CRC24A, E = N, rv 0, eight iterations at most
  function kfec_ref_desc figure_desc(int unsigned flags);
    kfec_ref_ldpc_code matrix = code(FIGURE_CODE);
    return ldpc_desc(matrix, matrix.k() - 24, 24, KFEC_REF_CRC24A, 0, matrix.n(), 0, 0,
                     rng.range(1, 32), flags, 8);
  endfunction

  // THROUGHPUT
  // Back-to-back blocks of the figure code at eight fixed iterations through one queue, first
  // new data, then combine on buffers of random HARQ bytes, each timed from one completion-entry
  // response to the next once the pipeline is full.
  task automatic ldpc_throughput_phase(bit combine, int unsigned blocks,
                                       output longint unsigned worst,
                                       output longint unsigned mean);
    kfec_tb_job jobs[$];
    int unsigned start = env.axi.cqe_response_cycles.size();
    longint unsigned sum = 0;
    int unsigned intervals = 0;
    for (int unsigned n = 0; n < blocks; n++)
      jobs.push_back(ldpc_job(figure_desc(et_flags(ET_OFF, combine)), LLR_CHANNEL, 31,
                              LDPC_FLOAT_POINT_DB + 0.25));
    foreach (jobs[i]) env.submit(0, jobs[i], i + 1 == jobs.size());
    env.wait_done(200_000);
    foreach (jobs[i])
      kfec_tb_log::check(jobs[i].done && jobs[i].half_iters == 8, $sformatf(
                         "throughput block %0d: %0d iterations", i, jobs[i].half_iters));
    kfec_tb_log::check(env.axi.cqe_response_cycles.size() == start + blocks, $sformatf(
                       "%0d completion writes for %0d blocks",
                       env.axi.cqe_response_cycles.size() - start,
                       blocks
                       ));
    worst = 0;
    // The first completion includes the pipeline fill, the second the first overlap.
    for (int unsigned i = start + 2; i < env.axi.cqe_response_cycles.size(); i++) begin
      longint unsigned interval = env.axi.cqe_response_cycles[i] - env.axi.cqe_response_cycles[i-1];
      sum += interval;
      intervals++;
      if (interval > worst) worst = interval;
    end
    kfec_tb_log::check(intervals >= 2, "too few steady-state intervals");
    mean = (intervals == 0) ? 0 : sum / intervals;
    kfec_tb_log::info($sformatf("%s: worst interval %0d cycles, mean %0d, over %0d intervals",
                                combine ? "combine" : "new data", worst, mean, intervals));
  endtask

  task automatic test_fig_ldpc_throughput();
    int unsigned blocks = plusarg_int("blocks", 10);
    longint unsigned worst_new;
    longint unsigned mean_new;
    longint unsigned worst_combine;
    longint unsigned mean_combine;
    longint unsigned worst;
    if (blocks < 4) blocks = 4;
    env.setup(1, 5, 5);
    realistic_memory();
    env.poll_interval = 8;
    env.start_service();
    ldpc_throughput_phase(0, blocks, worst_new, mean_new);
    ldpc_throughput_phase(1, blocks, worst_combine, mean_combine);
    env.stop_service();
    env.check_quiet();
    worst = (worst_new > worst_combine) ? worst_new : worst_combine;
    $display(
        "FIGURE ldpc_throughput_cycles_per_block %0d budget %0d new_data %0d new_data_mean %0d combine %0d combine_mean %0d blocks %0d",
        worst, LDPC_THROUGHPUT_BUDGET, worst_new, mean_new, worst_combine, mean_combine, blocks);
    kfec_tb_log::check(worst <= LDPC_THROUGHPUT_BUDGET, $sformatf(
                       "LDPC throughput %0d cycles per code block, budget %0d",
                       worst,
                       LDPC_THROUGHPUT_BUDGET
                       ));
  endtask

  // CHANNEL BLOCKS
  // Blocks first to last - 1 of a figure through the channel model at rate 1/2, many jobs in
  // flight over four queues. The blocks ahead of first are drawn and dropped, so that every
  // block has the columns, payload and noise it has in a run of all blocks. With twin_flags
  // set, each block is decoded again from the same LLR bytes with those flags.
  task automatic run_ldpc_blocks(real ebn0_db, int unsigned flags, int unsigned first,
                                 int unsigned last, ref kfec_tb_job jobs[$],
                                 ref bit [31:0] digests[$], input int twin_flags,
                                 ref kfec_tb_job twins[$]);
    kfec_ref_channel channel = new(plusarg_int("channel_seed", 12), ebn0_db, LDPC_CHANNEL_RATE);
    kfec_tb_rng payload_rng = new(plusarg_int("channel_seed", 12));
    kfec_ref_ldpc_code matrix = code(FIGURE_CODE);
    int unsigned model_errors = 0;
    longint unsigned model_iterations = 0;
    env.setup(4, 3, 4);
    env.axi.cfg.read_latency_min = 10;
    env.axi.cfg.read_latency_max = 40;
    env.axi.cfg.write_latency_min = 10;
    env.axi.cfg.write_latency_max = 40;
    env.axi.cfg.ar_ready_pct = 95;
    env.axi.cfg.w_ready_pct = 95;
    env.axi.cfg.reorder = 1;
    kfec_tb_log::info($sformatf("memory model: %s", env.axi.cfg.describe()));
    env.poll_interval = 32;
    env.start_service();
    for (int unsigned n = 0; n < last; n++) begin
      kfec_ref_desc d = figure_desc(flags);
      kfec_tb_job job;
      if (n < first) begin
        drop_block(d, channel, payload_rng);
        if (n % 64 == 63) env.cycles(1);
        continue;
      end
      job = ldpc_job(d, LLR_CHANNEL, 31, ebn0_db, 0, null, channel, payload_rng);
      model_errors += !(job.model.cqe.status == KFEC_REF_STATUS_OK && job.model.out_bytes == job.sent);
      model_iterations += job.model.cqe.half_iters;
      digests.push_back(ldpc_digest(job));
      job.light = 1;
      jobs.push_back(job);
      if (twin_flags >= 0) begin
        kfec_ref_desc twin_desc = d.copy();
        kfec_tb_job twin_job;
        twin_desc.flags = twin_flags;
        twin_desc.set_ldpc_table_addr(job.table_addr);
        twin_job = env.prepare(twin_desc, 1, env.mem.read_bytes(job.input_addr, matrix.n()));
        twin_job.sent = job.sent;
        twin_job.light = 1;
        twins.push_back(twin_job);
        submit_figure_job(job);
        submit_figure_job(twin_job);
      end else begin
        submit_figure_job(job);
      end
      if (n % 250 == 249) begin
        int unsigned errors = 0;
        foreach (jobs[i]) if (jobs[i].done && frame_error(jobs[i])) errors++;
        kfec_tb_log::info(
            $sformatf("%0d blocks drawn, %0d frame errors among those done", n + 1, errors));
      end
    end
    kfec_tb_log::info($sformatf("model: %0d frame errors and %0d iterations in %0d blocks",
                                model_errors, model_iterations, jobs.size()));
    env.wait_done();
    env.stop_service();
    env.check_quiet();
  endtask

  // FNV-1a over the columns, the payload and the LLRs, so that runs can compare their blocks
  function bit [31:0] ldpc_digest(kfec_tb_job job);
    kfec_ref_bytes_t bytes = {
      8'(job.desc.cols), job.sent, env.mem.read_bytes(job.input_addr, code(FIGURE_CODE).n())
    };
    bit [31:0] digest = 32'h811c_9dc5;
    foreach (bytes[i]) digest = (digest ^ 32'(bytes[i])) * 32'h0100_0193;
    return digest;
  endfunction

  // FRAME ERROR RATE
  // 0.25 dB above the floating-point 1 % point, eight fixed iterations
  task automatic test_fig_ldpc_fer();
    int unsigned blocks = plusarg_int("blocks", 2000);
    real ebn0_db = LDPC_FLOAT_POINT_DB + 0.25;
    kfec_tb_job jobs[$];
    kfec_tb_job none[$];
    bit [31:0] digests[$];
    int unsigned shard;
    int unsigned shards;
    int unsigned first;
    int unsigned last;
    int unsigned errors;
    int unsigned wrong_ok;
    real fer;
    real lo;
    real hi;
    shard_blocks(blocks, shard, shards, first, last);
    run_ldpc_blocks(ebn0_db, et_flags(ET_OFF), first, last, jobs, digests, -1, none);
    check_figure_jobs(jobs, first, 8, "LDPC", errors, wrong_ok);
    report_shard("fig_ldpc_fer", shard, shards, first, blocks, LDPC_FER_TARGET, ebn0_db, jobs,
                 digests);
    kfec_tb_log::check(blocks >= 2000 || $test$plusargs("short_figure"), $sformatf(
                       "only %0d blocks for the frame error rate", blocks));
    if (shards > 1) return;
    fer = real'(errors) / real'(blocks);
    wilson(errors, blocks, lo, hi);
    $display(
        "FIGURE ldpc_fixed_point_fer_percent %.2f target %.2f errors %0d blocks %0d wilson95 %.2f %.2f ebn0_db %s passed_crc_but_wrong %0d",
        100.0 * fer, 100.0 * LDPC_FER_TARGET, errors, blocks, 100.0 * lo, 100.0 * hi, ebn0_text(
        ebn0_db), wrong_ok);
    kfec_tb_log::check(fer <= LDPC_FER_TARGET, $sformatf(
                       "LDPC frame error rate %.3f%% above the %.2f%% target",
                       100.0 * fer,
                       100.0 * LDPC_FER_TARGET
                       ));
  endtask

  // EARLY TERMINATION
  // 1 dB above the floating-point 1 % point, CRC mode, with every block decoded again from the
  // same LLR bytes in zero-syndrome mode. The CRC-mode mean must meet the target and lie within
  // the tolerance of the floating-point model's mean, and the syndrome mode is reported.
  task automatic test_fig_ldpc_et();
    int unsigned blocks = plusarg_int("blocks", 2000);
    real ebn0_db = LDPC_FLOAT_POINT_DB + 1.0;
    kfec_tb_job jobs[$];
    kfec_tb_job twins[$];
    bit [31:0] digests[$];
    int unsigned shard;
    int unsigned shards;
    int unsigned first;
    int unsigned last;
    int unsigned errors;
    int unsigned wrong_ok;
    int unsigned twin_errors;
    int unsigned twin_wrong_ok;
    longint unsigned iterations = 0;
    longint unsigned twin_iterations = 0;
    real mean;
    shard_blocks(blocks, shard, shards, first, last);
    run_ldpc_blocks(ebn0_db, et_flags(ET_CRC), first, last, jobs, digests, et_flags(ET_SYNDROME),
                    twins);
    check_figure_jobs(jobs, first, 0, "LDPC CRC mode", errors, wrong_ok);
    check_figure_jobs(twins, first, 0, "LDPC syndrome mode", twin_errors, twin_wrong_ok);
    kfec_tb_log::check(twins.size() == jobs.size(), $sformatf(
                       "%0d syndrome-mode blocks for %0d CRC-mode blocks", twins.size(), jobs.size()));
    foreach (jobs[i]) begin
      $display("FIGURE_BLOCK %0d input %08h frame_error %0d half_iterations %0d syndrome_frame_error %0d syndrome_iterations %0d",
               first + i, digests[i], frame_error(jobs[i]), jobs[i].half_iters,
               frame_error(twins[i]), twins[i].half_iters);
      iterations += jobs[i].half_iters;
      twin_iterations += twins[i].half_iters;
    end
    $display(
        "FIGURE_SHARD fig_ldpc_et shard %0d of %0d first %0d count %0d blocks %0d frame_errors %0d half_iterations %0d passed_crc_but_wrong %0d target %.4f ebn0_db %s syndrome_frame_errors %0d syndrome_iterations %0d float_mean %.3f float_tolerance %.3f",
        shard, shards, first, jobs.size(), blocks, errors, iterations, wrong_ok + twin_wrong_ok,
        LDPC_ITERATIONS_TARGET, ebn0_text(ebn0_db), twin_errors, twin_iterations,
        LDPC_FLOAT_ET_MEAN, LDPC_FLOAT_TOLERANCE);
    kfec_tb_log::check(blocks >= 2000 || $test$plusargs("short_figure"), $sformatf(
                       "only %0d blocks for the early-termination figure", blocks));
    if (shards > 1) return;
    mean = real'(iterations) / real'(blocks);
    $display(
        "FIGURE ldpc_et_mean_iterations %.3f target %.1f float_mean %.3f blocks %0d iterations %0d passed_crc_but_wrong %0d frame_errors %0d syndrome_mean_iterations %.3f syndrome_frame_errors %0d ebn0_db %s",
        mean, LDPC_ITERATIONS_TARGET, LDPC_FLOAT_ET_MEAN, blocks, iterations, wrong_ok + twin_wrong_ok,
        errors, real'(twin_iterations) / real'(blocks), twin_errors, ebn0_text(ebn0_db));
    kfec_tb_log::check(mean <= LDPC_ITERATIONS_TARGET, $sformatf(
                       "mean %.3f iterations, target %.1f", mean, LDPC_ITERATIONS_TARGET));
    kfec_tb_log::check(mean - LDPC_FLOAT_ET_MEAN <= LDPC_FLOAT_TOLERANCE
                       && LDPC_FLOAT_ET_MEAN - mean <= LDPC_FLOAT_TOLERANCE, $sformatf(
                       "mean %.3f iterations, more than %.1f from the floating-point mean %.3f",
                       mean,
                       LDPC_FLOAT_TOLERANCE,
                       LDPC_FLOAT_ET_MEAN
                       ));
  endtask

  // DISPATCH
  task automatic run(string name);
    case (name)
      "fig_ldpc_throughput": test_fig_ldpc_throughput();
      "fig_ldpc_fer": test_fig_ldpc_fer();
      "fig_ldpc_et": test_fig_ldpc_et();
      default: super.run(name);
    endcase
  endtask
endclass
