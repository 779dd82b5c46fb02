// DECODING FIGURES
// The scoreboard holds every figure block against the reference model as well, so a figure
// cannot pass on a wrong decoder.
class kfec_tb_figures extends kfec_tb_cover_tests;
  localparam int unsigned THROUGHPUT_TARGET = 52_000;  // cycles per block
  localparam int unsigned THROUGHPUT_BUDGET = 28_000;  // cycles per block, radix-4 decoder
  localparam real FER_TARGET = 0.01;
  localparam real ITERATIONS_TARGET = 2.5;
  localparam int unsigned FIGURE_K = 512;
  localparam int unsigned FIGURE_A = 488;
  localparam int unsigned FIGURE_E = 3 * FIGURE_K + 12;
  // Floating-point 1% points of K = 512, rate 1/3, eight iterations, from
  // dv/perf/float_turbo.py threshold, with and without --log-map
  localparam real LOGMAP_FLOAT_THRESHOLD_DB = 0.918;
  localparam real MAXLOG_FLOAT_POINT_DB = 0.998;
  localparam int unsigned LOGMAP_FLAG = 1 << FLAG_LOGMAP;  // table select 0, the reset table

  function new(kfec_tb_env env, longint unsigned seed);
    super.new(env, seed);
  endfunction

  function int unsigned plusarg_int(string name, int unsigned default_value);
    int unsigned value = default_value;
    void'($value$plusargs({name, "=%d"}, value));
    return value;
  endfunction

  // Wilson score interval at 95%
  function void wilson(int unsigned errors, int unsigned total, output real lo, output real hi);
    real z = 1.959964;
    real p = real'(errors) / real'(total);
    real n = real'(total);
    real denominator = 1.0 + z * z / n;
    real centre = (p + z * z / (2.0 * n)) / denominator;
    real half = z * $sqrt(p * (1.0 - p) / n + z * z / (4.0 * n * n)) / denominator;
    lo = centre - half;
    hi = centre + half;
    if (lo < 0.0) lo = 0.0;
  endfunction

  // Memory of a loaded system: 50 to 100 cycles of latency, a little backpressure.
  function void realistic_memory();
    env.axi.cfg.ar_ready_pct = 95;
    env.axi.cfg.aw_ready_pct = 95;
    env.axi.cfg.w_ready_pct = 95;
    env.axi.cfg.r_gap_pct = 5;
    env.axi.cfg.b_gap_pct = 5;
    env.axi.cfg.read_latency_min = 50;
    env.axi.cfg.read_latency_max = 100;
    env.axi.cfg.write_latency_min = 50;
    env.axi.cfg.write_latency_max = 100;
    env.axi.cfg.spike_pct = 0;
    env.axi.cfg.reorder = 1;
    env.axi.cfg.interleave = 0;
    env.axi.cfg.write_response_delay = 0;
    kfec_tb_log::info($sformatf("memory model: %s", env.axi.cfg.describe()));
  endfunction

  // The queue with the most room, so that the SQs stay full.
  function int unsigned emptiest_queue(int unsigned num_queues);
    int unsigned best = 0;
    for (int unsigned q = 1; q < num_queues; q++)
    if (env.queues[q].pending.size() < env.queues[best].pending.size()) best = q;
    return best;
  endfunction

  // THROUGHPUT
  // Back-to-back K = 6144 blocks at rate 1/3 and eight fixed iterations through one queue,
  // timed from one completion-entry response to the next once the pipeline is full. With
  // +logmap=1 every block is decoded in log-MAP mode with the reset table of LOGMAP0.
  task automatic test_fig_throughput();
    int unsigned blocks = plusarg_int("blocks", 6);
    bit logmap = plusarg_int("logmap", 0) != 0;
    int unsigned mode_flags = logmap ? LOGMAP_FLAG : 0;
    string figure = logmap ? "throughput_logmap_cycles_per_block" : "throughput_cycles_per_block";
    longint unsigned intervals[$];
    longint unsigned worst = 0;
    longint unsigned sum = 0;
    kfec_tb_job jobs[$];
    if (blocks < 4) blocks = 4;
    kfec_tb_log::info(
        $sformatf("throughput of %0d blocks in %s mode", blocks, logmap ? "log-MAP" : "max-log"));
    env.setup(1, 4, 4);
    realistic_memory();
    env.poll_interval = 8;
    env.start_service();
    for (int unsigned n = 0; n < blocks; n++) begin
      kfec_ref_desc d = turbo_desc(
          6144 - 24,
          24,
          KFEC_REF_CRC24A,
          0,
          3 * 6144 + 12,
          0,
          0,
          rng.range(
              1, 32
          ),
          et_flags(
              ET_OFF
          ) | mode_flags,
          8
      );
      jobs.push_back(env.decode_job(d, LLR_CHANNEL, 31, 0.7));
    end
    // Submitted together, so that no model run sits between two completions.
    foreach (jobs[i]) env.submit(0, jobs[i], i + 1 == jobs.size());
    env.wait_done(2_000_000);
    env.stop_service();
    env.check_quiet();
    foreach (jobs[i])
      kfec_tb_log::check(jobs[i].done && jobs[i].half_iters == 16, $sformatf(
                         "throughput block %0d: %0d half-iterations", i, jobs[i].half_iters));
    kfec_tb_log::check(
        env.axi.cqe_response_cycles.size() == blocks, $sformatf(
        "%0d completion writes for %0d blocks", env.axi.cqe_response_cycles.size(), blocks));
    // The first completion includes the pipeline fill, the second the first overlap.
    for (int unsigned i = 2; i < env.axi.cqe_response_cycles.size(); i++) begin
      longint unsigned interval = env.axi.cqe_response_cycles[i] - env.axi.cqe_response_cycles[i-1];
      intervals.push_back(interval);
      sum += interval;
      if (interval > worst) worst = interval;
      kfec_tb_log::info($sformatf(
                        "completion %0d at cycle %0d, %0d cycles after the previous",
                        i,
                        env.axi.cqe_response_cycles[i],
                        interval
                        ));
    end
    kfec_tb_log::check(intervals.size() >= 2, "too few steady-state intervals");
    if (intervals.size() == 0) return;
    $display("FIGURE %s %0d target %0d budget %0d mean %0d intervals %0d first %0d", figure, worst,
             THROUGHPUT_TARGET, THROUGHPUT_BUDGET, sum / intervals.size(), intervals.size(),
             env.axi.cqe_response_cycles[0] - jobs[0].submit_cycle);
    kfec_tb_log::check(worst <= THROUGHPUT_TARGET, $sformatf(
                       "throughput %0d cycles per block, target %0d", worst, THROUGHPUT_TARGET));
    kfec_tb_log::check(worst <= THROUGHPUT_BUDGET, $sformatf(
                       "throughput %0d cycles per block, budget %0d", worst, THROUGHPUT_BUDGET));
  endtask

  // FIXED-POINT LOSS AND EARLY TERMINATION
  // K = 512 blocks of one code block (A = 488 and a 24-bit TB CRC, E = 1548, rv 0) through
  // the channel model at the given Eb/N0, many jobs in flight over four queues. Blocks first
  // to last - 1 are submitted. The blocks ahead of first are drawn and dropped, so that every
  // block has the columns, payload and noise it has in a run of all blocks. With twin set,
  // every block is also decoded a second time, from the same LLR bytes with twin_flags.
  task automatic run_channel_blocks(real ebn0_db, int unsigned flags, int unsigned first,
                                    int unsigned last, ref kfec_tb_job jobs[$],
                                    ref bit [31:0] digests[$], input bit twin,
                                    input int unsigned twin_flags, ref kfec_tb_job twins[$]);
    kfec_ref_channel channel = new(plusarg_int("channel_seed", 12), ebn0_db);
    kfec_tb_rng payload_rng = new(plusarg_int("channel_seed", 12));
    int unsigned errors = 0;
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
      kfec_ref_desc d = turbo_desc(
          FIGURE_A, 24, KFEC_REF_CRC24A, FIGURE_E, FIGURE_E, 0, 0, rng.range(1, 32), flags, 8
      );
      kfec_tb_job job;
      if (n < first) begin
        drop_block(d, channel, payload_rng);
        // The simulator frees the objects of a draw only once time moves, so the dropped blocks
        // wait a cycle now and then to bound the memory.
        if (n % 64 == 63) env.cycles(1);
        continue;
      end
      job = env.decode_job(d, LLR_CHANNEL, 31, ebn0_db, 0, null, channel, payload_rng);
      digests.push_back(block_digest(job));
      job.light = 1;
      jobs.push_back(job);
      if (twin) begin
        kfec_ref_desc twin_desc = d.copy();
        kfec_tb_job   twin_job;
        twin_desc.flags = twin_flags;
        twin_job = env.prepare(twin_desc, 1, env.mem.read_bytes(job.input_addr, FIGURE_E));
        twin_job.sent = job.sent;
        twin_job.light = 1;
        twins.push_back(twin_job);
        submit_figure_job(job);
        submit_figure_job(twin_job);
      end else begin
        submit_figure_job(job);
      end
      if (n % 500 == 499) begin
        errors = 0;
        foreach (jobs[i])
        if (jobs[i].done && !(jobs[i].status == KFEC_REF_STATUS_OK && jobs[i].sent_match)) errors++;
        kfec_tb_log::info(
            $sformatf("%0d blocks submitted, %0d frame errors among those done", n + 1, errors));
      end
    end
    env.wait_done();
    env.stop_service();
    env.check_quiet();
  endtask

  // Wait for room without polling the registers, so the waiting costs little.
  task automatic submit_figure_job(kfec_tb_job job);
    int unsigned q = emptiest_queue(4);
    while (env.queues[q].pending.size() >= env.queues[q].sq_size() - 1) begin
      env.idle(32);
      q = emptiest_queue(4);
    end
    env.submit(q, job);
  endtask

  // SHARDS
  // +shards=<n> +shard=<i> runs blocks [i * blocks / n, (i + 1) * blocks / n) of a figure.
  // A shard checks its blocks, and dv/merge_shards.py gives the figure and its verdict.
  function void shard_blocks(int unsigned blocks, output int unsigned shard,
                             output int unsigned shards, output int unsigned first,
                             output int unsigned last);
    shards = plusarg_int("shards", 1);
    shard  = plusarg_int("shard", 0);
    if (shards == 0 || shard >= shards)
      kfec_tb_log::fatal($sformatf("shard %0d of %0d does not exist", shard, shards));
    first = int'(longint'(blocks) * shard / shards);
    last  = int'(longint'(blocks) * (shard + 1) / shards);
  endfunction

  // The draws of decode_job for a block, with no job made: the payload bytes, and one noise
  // sample for each coded bit whatever its value.
  function void drop_block(kfec_ref_desc d, kfec_ref_channel channel, kfec_tb_rng payload_rng);
    repeat ((d.tb_size + 7) / 8) void'(payload_rng.byte8());
    for (int unsigned r = 0; r < d.c; r++) repeat (d.e_of(r)) void'(channel.gaussian());
  endfunction

  // FNV-1a over the columns, the payload and the LLRs, so that runs can compare their blocks
  function bit [31:0] block_digest(kfec_tb_job job);
    kfec_ref_bytes_t bytes = {
      8'(job.desc.cols), job.sent, env.mem.read_bytes(job.input_addr, FIGURE_E)
    };
    bit [31:0] digest = 32'h811c_9dc5;
    foreach (bytes[i]) digest = (digest ^ 32'(bytes[i])) * 32'h0100_0193;
    return digest;
  endfunction

  // Eb/N0 as the figure lines print it, two decimals unless the point needs three
  function string ebn0_text(real ebn0_db);
    real hundredths = ebn0_db * 100.0;
    if (hundredths - $floor(
            hundredths + 0.5
        ) > 1.0e-6 || $floor(
            hundredths + 0.5
        ) - hundredths > 1.0e-6)
      return $sformatf("%.3f", ebn0_db);
    return $sformatf("%.2f", ebn0_db);
  endfunction

  function bit frame_error(kfec_tb_job job);
    return !(job.status == KFEC_REF_STATUS_OK && job.sent_match);
  endfunction

  // One line per block and one for the shard, which dv/merge_shards.py reads. The twins of a
  // two-mode figure add their log-MAP outcome to each line.
  function void report_shard(string figure, int unsigned shard, int unsigned shards,
                             int unsigned first, int unsigned blocks, real target, real ebn0_db,
                             kfec_tb_job jobs[$], bit [31:0] digests[$], kfec_tb_job twins[$] = {});
    int unsigned errors = 0;
    int unsigned wrong_ok = 0;
    longint unsigned half_iters = 0;
    int unsigned twin_errors = 0;
    longint unsigned twin_half_iters = 0;
    foreach (jobs[i]) begin
      bit error = frame_error(jobs[i]);
      string twin_text = "";
      if (twins.size() != 0) begin
        twin_text = $sformatf(
            " logmap_frame_error %0d logmap_half_iterations %0d",
            frame_error(
                twins[i]
            ),
            twins[i].half_iters
        );
        twin_errors += frame_error(twins[i]);
        twin_half_iters += twins[i].half_iters;
        wrong_ok += twins[i].status == KFEC_REF_STATUS_OK && !twins[i].sent_match;
      end
      $display("FIGURE_BLOCK %0d input %08h frame_error %0d half_iterations %0d%s", first + i,
               digests[i], error, jobs[i].half_iters, twin_text);
      errors += error;
      wrong_ok += jobs[i].status == KFEC_REF_STATUS_OK && !jobs[i].sent_match;
      half_iters += jobs[i].half_iters;
    end
    $display(
        "FIGURE_SHARD %s shard %0d of %0d first %0d count %0d blocks %0d frame_errors %0d half_iterations %0d passed_crc_but_wrong %0d target %.4f ebn0_db %s%s",
        figure, shard, shards, first, jobs.size(), blocks, errors, half_iters, wrong_ok, target,
        ebn0_text(ebn0_db), twins.size() == 0 ? "" : $sformatf
        (" logmap_frame_errors %0d logmap_half_iterations %0d", twin_errors, twin_half_iters));
  endfunction

  // Every block of a figure completes, and none passes its CRC with a wrong payload.
  function void check_figure_jobs(kfec_tb_job jobs[$], int unsigned first, int unsigned half_iters,
                                  string mode, output int unsigned errors,
                                  output int unsigned wrong_ok);
    errors   = 0;
    wrong_ok = 0;
    foreach (jobs[i]) begin
      kfec_tb_log::check(jobs[i].done, $sformatf(
                         "%s figure block %0d not completed", mode, first + i));
      errors += frame_error(jobs[i]);
      if (jobs[i].status == KFEC_REF_STATUS_OK && !jobs[i].sent_match) begin
        wrong_ok++;
        kfec_tb_log::error($sformatf(
                           "%s block %0d passed its CRC with a payload that differs from the one sent",
                           mode,
                           first + i
                           ));
      end
      if (half_iters != 0)
        kfec_tb_log::check(jobs[i].half_iters == half_iters, $sformatf(
                           "%s block %0d used %0d half-iterations with early termination off",
                           mode,
                           first + i,
                           jobs[i].half_iters
                           ));
    end
  endfunction

  // The log-MAP figures use the reset table, which LOGMAP0 must hold.
  task automatic expect_reset_table();
    env.reg_expect(REG_LOGMAP0, 32'(LOGMAP_TABLE_RESET), '1, "LOGMAP0 before the figure");
  endtask

  // FRAME ERROR RATE
  task automatic run_fer_figure(string figure, string line_name, real ebn0_db, int unsigned flags,
                                string mode);
    int unsigned blocks = plusarg_int("blocks", 2000);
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
    run_channel_blocks(ebn0_db, flags, first, last, jobs, digests, 0, 0, none);
    check_figure_jobs(jobs, first, 16, mode, errors, wrong_ok);
    report_shard(figure, shard, shards, first, blocks, FER_TARGET, ebn0_db, jobs, digests);
    kfec_tb_log::check(blocks >= 2000 || $test$plusargs("short_figure"), $sformatf(
                       "only %0d blocks for the frame error rate", blocks));
    if (shards > 1) return;
    fer = real'(errors) / real'(blocks);
    wilson(errors, blocks, lo, hi);
    $display(
        "FIGURE %s %.2f target %.2f errors %0d blocks %0d wilson95 %.2f %.2f ebn0_db %s passed_crc_but_wrong %0d",
        line_name, 100.0 * fer, 100.0 * FER_TARGET, errors, blocks, 100.0 * lo, 100.0 * hi,
        ebn0_text(ebn0_db), wrong_ok);
    kfec_tb_log::check(
        fer <= FER_TARGET, $sformatf(
        "frame error rate %.3f%% above the %.2f%% target", 100.0 * fer, 100.0 * FER_TARGET));
  endtask

  // EARLY TERMINATION
  task automatic run_et_figure(string figure, string line_name, real ebn0_db, int unsigned flags,
                               string mode);
    int unsigned blocks = plusarg_int("blocks", 2000);
    kfec_tb_job jobs[$];
    kfec_tb_job none[$];
    int unsigned errors;
    int unsigned wrong_ok;
    longint unsigned half_iters = 0;
    bit [31:0] digests[$];
    int unsigned shard;
    int unsigned shards;
    int unsigned first;
    int unsigned last;
    real iterations;
    shard_blocks(blocks, shard, shards, first, last);
    run_channel_blocks(ebn0_db, flags, first, last, jobs, digests, 0, 0, none);
    check_figure_jobs(jobs, first, 0, mode, errors, wrong_ok);
    foreach (jobs[i]) half_iters += jobs[i].half_iters;
    report_shard(figure, shard, shards, first, blocks, ITERATIONS_TARGET, ebn0_db, jobs, digests);
    kfec_tb_log::check(blocks >= 2000 || $test$plusargs("short_figure"), $sformatf(
                       "only %0d blocks for the early-termination figure", blocks));
    if (shards > 1) return;
    iterations = real'(half_iters) / 2.0 / real'(blocks);
    $display(
        "FIGURE %s %.3f target %.1f blocks %0d half_iterations %0d passed_crc_but_wrong %0d frame_errors %0d ebn0_db %s",
        line_name, iterations, ITERATIONS_TARGET, blocks, half_iters, wrong_ok, errors, ebn0_text(
        ebn0_db));
    kfec_tb_log::check(iterations <= ITERATIONS_TARGET, $sformatf(
                       "mean %.3f full iterations, target %.1f", iterations, ITERATIONS_TARGET));
  endtask

  task automatic test_fig_fer();
    run_fer_figure("fig_fer", "fixed_point_fer_percent",
                   kfec_ref_channel::FLOAT_THRESHOLD_DB + 0.25, et_flags(ET_OFF), "max-log");
  endtask

  task automatic test_fig_et();
    run_et_figure("fig_et", "et_mean_iterations", kfec_ref_channel::FLOAT_THRESHOLD_DB + 1.0,
                  et_flags(ET_CRC), "max-log");
  endtask

  task automatic test_fig_fer_logmap();
    expect_reset_table();
    run_fer_figure("fig_fer_logmap", "logmap_fixed_point_fer_percent",
                   LOGMAP_FLOAT_THRESHOLD_DB + 0.25, et_flags(ET_OFF) | LOGMAP_FLAG, "log-MAP");
  endtask

  task automatic test_fig_et_logmap();
    expect_reset_table();
    run_et_figure("fig_et_logmap", "logmap_et_mean_iterations", LOGMAP_FLOAT_THRESHOLD_DB + 1.0,
                  et_flags(ET_CRC) | LOGMAP_FLAG, "log-MAP");
  endtask

  // GAIN OF LOG-MAP
  // Each block is decoded in max-log mode and again, from the same LLR bytes, in log-MAP mode
  // with the reset table, at the floating-point max-log-MAP 1% point. The figure has no
  // target, and the blocks are held against the model in their own mode like any other.
  task automatic test_fig_gain();
    int unsigned blocks = plusarg_int("blocks", 2000);
    kfec_tb_job jobs[$];
    kfec_tb_job twins[$];
    bit [31:0] digests[$];
    int unsigned shard;
    int unsigned shards;
    int unsigned first;
    int unsigned last;
    int unsigned errors;
    int unsigned twin_errors;
    int unsigned wrong_ok;
    int unsigned twin_wrong_ok;
    int unsigned only_maxlog = 0;
    int unsigned only_logmap = 0;
    expect_reset_table();
    shard_blocks(blocks, shard, shards, first, last);
    run_channel_blocks(MAXLOG_FLOAT_POINT_DB, et_flags(ET_OFF), first, last, jobs, digests, 1,
                       et_flags(ET_OFF) | LOGMAP_FLAG, twins);
    check_figure_jobs(jobs, first, 16, "max-log", errors, wrong_ok);
    check_figure_jobs(twins, first, 16, "log-MAP", twin_errors, twin_wrong_ok);
    kfec_tb_log::check(twins.size() == jobs.size(), $sformatf(
                       "%0d log-MAP blocks for %0d max-log blocks", twins.size(), jobs.size()));
    report_shard("fig_gain", shard, shards, first, blocks, 0.0, MAXLOG_FLOAT_POINT_DB, jobs,
                 digests, twins);
    kfec_tb_log::check(blocks >= 2000 || $test$plusargs("short_figure"), $sformatf(
                       "only %0d blocks for the log-MAP gain", blocks));
    if (shards > 1) return;
    foreach (jobs[i]) begin
      only_maxlog += frame_error(jobs[i]) && !frame_error(twins[i]);
      only_logmap += !frame_error(jobs[i]) && frame_error(twins[i]);
    end
    $display(
        "FIGURE logmap_gain maxlog_fer_percent %.2f logmap_fer_percent %.2f maxlog_errors %0d logmap_errors %0d only_maxlog_wrong %0d only_logmap_wrong %0d blocks %0d ebn0_db %s passed_crc_but_wrong %0d",
        100.0 * real'(errors) / real'(blocks), 100.0 * real'(twin_errors) / real'(blocks), errors,
        twin_errors, only_maxlog, only_logmap, blocks, ebn0_text(MAXLOG_FLOAT_POINT_DB),
        wrong_ok + twin_wrong_ok);
  endtask

  // DISPATCH
  task automatic run(string name);
    case (name)
      "fig_throughput": test_fig_throughput();
      "fig_fer": test_fig_fer();
      "fig_et": test_fig_et();
      "fig_fer_logmap": test_fig_fer_logmap();
      "fig_et_logmap": test_fig_et_logmap();
      "fig_gain": test_fig_gain();
      default: super.run(name);
    endcase
  endtask
endclass
