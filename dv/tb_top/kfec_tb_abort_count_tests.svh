// BLOCK COUNTS OF DROPPED VITERBI, LDPC AND ENCODE JOBS, AND OF RANDOM ABORT TIMES
class kfec_tb_abort_count_tests extends kfec_tb_completion_tests;
  localparam int unsigned WRITE_HOLD = 4000;  // cycles a write response is held back
  localparam int unsigned JOB_WAIT = 400_000;  // watchdog of one wait for a port event
  localparam int unsigned DROP_MARGIN = 16;  // cycles from the abort's response to the drop
  localparam int unsigned RANDOM_TRIALS = 8;

  function new(kfec_tb_env env, longint unsigned seed);
    super.new(env, seed);
  endfunction

  // PORT RECORDS
  // Cycle in which the read beat of one ID that holds the byte at addr was accepted, if it was.
  function bit beat_cycle(int unsigned id, longint unsigned addr, output longint unsigned cycle);
    kfec_axi_burst burst = read_burst_holding(id, addr);
    int unsigned index;
    cycle = 0;
    if (burst == null) return 0;
    index = int'((addr - {burst.addr[63:3], 3'b000}) / 8);
    if (index >= burst.beat_cycles.size()) return 0;
    cycle = burst.beat_cycles[index];
    return 1;
  endfunction

  function bit beat_taken(int unsigned id, longint unsigned addr, longint unsigned by_cycle);
    longint unsigned cycle;
    return beat_cycle(id, addr, cycle) && cycle <= by_cycle;
  endfunction

  // Read data beats accepted by the given cycle, of the bursts of one ID that overlap [lo, hi).
  function int unsigned beats_taken(int unsigned id, longint unsigned lo, longint unsigned hi,
                                    longint unsigned by_cycle);
    int unsigned beats = 0;
    foreach (env.axi.read_trace[i]) begin
      kfec_axi_burst burst = env.axi.read_trace[i];
      if (burst.id != id || burst.addr >= hi || burst.end_addr() <= lo) continue;
      foreach (burst.beat_cycles[b]) if (burst.beat_cycles[b] <= by_cycle) beats++;
    end
    return beats;
  endfunction

  // End of the bytes from addr on that write bursts of one ID cover without a gap with every
  // data beat accepted, answered or not.
  function longint unsigned accepted_through(int unsigned id, longint unsigned addr);
    kfec_axi_burst bursts[$];
    foreach (env.axi.write_trace[i])
      if (env.axi.write_trace[i].id == id && env.axi.write_trace[i].resp == AXI_RESP_OKAY)
        bursts.push_back(env.axi.write_trace[i]);
    foreach (env.axi.b_queue[id][i])
      if (env.axi.b_queue[id][i].resp == AXI_RESP_OKAY) bursts.push_back(env.axi.b_queue[id][i]);
    return reach_from(bursts, addr);
  endfunction

  // Write bursts of one ID into [lo, hi) whose response has been taken, and the first of
  // their address and response cycles.
  function int unsigned answered(int unsigned id, longint unsigned lo, longint unsigned hi,
                                 output longint unsigned first_accept,
                                 output longint unsigned first_response);
    int unsigned count = 0;
    first_accept = 0;
    first_response = 0;
    foreach (env.axi.write_trace[i]) begin
      kfec_axi_burst burst = env.axi.write_trace[i];
      if (burst.id != id || burst.addr >= hi || burst.end_addr() <= lo) continue;
      if (count == 0 || burst.accept_cycle < first_accept) first_accept = burst.accept_cycle;
      if (count == 0 || burst.response_cycle < first_response)
        first_response = burst.response_cycle;
      count++;
    end
    return count;
  endfunction

  // The bytes that the answered write bursts of one ID put at [addr, addr + len), taken from
  // their data beats, because the memory of a completed job is released.
  function kfec_ref_bytes_t port_bytes(int unsigned id, longint unsigned addr, int unsigned len,
                                       output int unsigned missing);
    kfec_ref_bytes_t bytes;
    bit seen[$];
    repeat (len) begin
      bytes.push_back(8'h00);
      seen.push_back(1'b0);
    end
    foreach (env.axi.write_trace[i]) begin
      kfec_axi_burst burst = env.axi.write_trace[i];
      if (burst.id != id || burst.resp != AXI_RESP_OKAY) continue;
      foreach (burst.data[b]) begin
        for (int lane = 0; lane < 8; lane++) begin
          longint unsigned byte_addr = burst.beat_addr(b) + 64'(lane);
          if (!burst.strb[b][lane] || byte_addr < addr || byte_addr >= addr + len) continue;
          bytes[byte_addr - addr] = burst.data[b][8*lane+:8];
          seen[byte_addr - addr] = 1;
        end
      end
    end
    missing = 0;
    foreach (seen[i]) if (!seen[i]) missing++;
    return bytes;
  endfunction

  // The output written at the port is the model's, so the block that counts is the real one.
  function void expect_written(kfec_tb_job job, string what);
    int unsigned missing;
    kfec_ref_bytes_t got = port_bytes(job.output_id, job.output_addr, job.output_len, missing);
    int unsigned differ = 0;
    foreach (got[i]) if (got[i] != job.model.out_bytes[i]) differ++;
    kfec_tb_log::check(missing == 0 && differ == 0, $sformatf(
                       "%s of %s: %0d of %0d bytes not written and %0d differ from the model",
                       what, job.describe(), missing, job.output_len, differ));
  endfunction

  // CODE BLOCKS AT THE PORTS
  // Output bytes [lo, hi) that hold only payload bits of block r. A byte shared with a
  // neighbouring block is left out of both, so the count of written blocks stays a lower bound.
  function void block_output(kfec_ref_desc d, int unsigned r, output longint unsigned lo,
                             output longint unsigned hi);
    int unsigned l_cb = (d.c > 1) ? CB_CRC_LEN : 0;
    longint unsigned first = 0;
    longint unsigned last;
    for (int unsigned i = 0; i < r; i++) first += d.k_of(i) - l_cb - ((i == 0) ? d.filler : 0);
    last = first + d.k_of(r) - l_cb - ((r == 0) ? d.filler : 0);
    if (last > d.tb_size) last = d.tb_size;
    lo = (first + 7) / 8;
    hi = (last == d.tb_size) ? (last + 7) / 8 : last / 8;
  endfunction

  function longint unsigned last_llr_addr(kfec_tb_job job, int unsigned r);
    return job.input_addr + job.desc.input_offset(r) + job.desc.e_of(r) - 1;
  endfunction

  // Blocks whose whole hard-bit output has an OKAY response by the given cycle
  function int unsigned blocks_written(kfec_tb_job job, longint unsigned by_cycle);
    int unsigned count = 0;
    for (int unsigned r = 0; r < job.desc.c; r++) begin
      longint unsigned lo;
      longint unsigned hi;
      block_output(job.desc, r, lo, hi);
      if (hi > lo
          && written_by(WR_CLIENT_HARD, job.output_addr + lo, by_cycle) >= job.output_addr + hi)
        count++;
    end
    return count;
  endfunction

  // Blocks whose last LLR beat was accepted by the given cycle
  function int unsigned blocks_gathered(kfec_tb_job job, longint unsigned by_cycle);
    int unsigned count = 0;
    for (int unsigned r = 0; r < job.desc.c; r++)
      if (beat_taken(RD_CLIENT_LLR, last_llr_addr(job, r), by_cycle)) count++;
    return count;
  endfunction

  // Cycle of the last LLR beat of a job that has completed
  function longint unsigned last_beat_cycle(kfec_tb_job job);
    longint unsigned cycle;
    if (!beat_cycle(RD_CLIENT_LLR, last_llr_addr(job, job.desc.c - 1), cycle))
      kfec_tb_log::fatal($sformatf("the last LLR beat of %s was not taken", job.describe()));
    return cycle;
  endfunction

  // WAITS
  task automatic wait_first_read(kfec_tb_job job, int unsigned id, longint unsigned lo,
                                 longint unsigned hi, output longint unsigned cycle);
    longint unsigned start = env.now();
    while (env.now() - start < JOB_WAIT) begin
      foreach (env.axi.read_trace[i]) begin
        kfec_axi_burst burst = env.axi.read_trace[i];
        if (burst.id == id && burst.addr < hi && burst.end_addr() > lo) begin
          cycle = burst.accept_cycle;
          return;
        end
      end
      env.cycles(1);
    end
    kfec_tb_log::fatal($sformatf("no read of ID %0d for %s within %0d cycles", id, job.describe(),
                                 JOB_WAIT));
  endtask

  task automatic wait_beat(kfec_tb_job job, int unsigned id, longint unsigned addr,
                           output longint unsigned cycle);
    longint unsigned start = env.now();
    while (env.now() - start < JOB_WAIT) begin
      if (beat_cycle(id, addr, cycle)) return;
      env.cycles(1);
    end
    kfec_tb_log::fatal($sformatf("no read beat of ID %0d at %h for %s within %0d cycles", id, addr,
                                 job.describe(), JOB_WAIT));
  endtask

  // Waits until the whole output of the job has its data beats accepted.
  task automatic wait_output_accepted(kfec_tb_job job, output longint unsigned cycle);
    longint unsigned start = env.now();
    while (env.now() - start < JOB_WAIT) begin
      if (accepted_through(job.output_id, job.output_addr)
          >= job.output_addr + job.output_len) begin
        cycle = env.now();
        return;
      end
      env.cycles(1);
    end
    kfec_tb_log::fatal($sformatf("the output of %s was not written within %0d cycles",
                                 job.describe(), JOB_WAIT));
  endtask

  task automatic wait_written(kfec_tb_job job, longint unsigned end_addr,
                              output longint unsigned cycle);
    longint unsigned start = env.now();
    while (env.now() - start < JOB_WAIT) begin
      if (written_through(WR_CLIENT_HARD, job.output_addr) >= end_addr) begin
        cycle = env.now();
        return;
      end
      env.cycles(1);
    end
    kfec_tb_log::fatal($sformatf("the hard bits of %s up to %h were not written within %0d cycles",
                                 job.describe(), end_addr, JOB_WAIT));
  endtask

  function void hold_write_responses(bit hold);
    env.axi.cfg.write_response_delay = hold;
    env.axi.cfg.write_response_delay_min = WRITE_HOLD;
    env.axi.cfg.write_response_delay_max = WRITE_HOLD;
  endfunction

  // CHECKS
  task automatic read_counts(output bit [31:0] counts[KFEC_REF_NUM_STATS]);
    for (int unsigned i = 0; i < KFEC_REF_NUM_STATS; i++) env.reg_read(stat_reg(0, i), counts[i]);
  endtask

  // STAT_JOBS moves by one and STAT_CBS and STAT_HALF_ITERS by exactly the entry's fields.
  task automatic expect_moved(kfec_tb_job job, bit [31:0] counted[KFEC_REF_NUM_STATS], string what);
    bit [31:0] current[KFEC_REF_NUM_STATS];
    read_counts(current);
    kfec_tb_log::check(current[KFEC_REF_STAT_JOBS] - counted[KFEC_REF_STAT_JOBS] == 1, $sformatf(
                       "%s: STAT_JOBS moved from %0d to %0d for one entry", what,
                       counted[KFEC_REF_STAT_JOBS], current[KFEC_REF_STAT_JOBS]));
    kfec_tb_log::check(current[KFEC_REF_STAT_CBS] - counted[KFEC_REF_STAT_CBS] == entry_cb_count(job),
                       $sformatf("%s: STAT_CBS moved from %0d to %0d, entry cb_count %0d", what,
                                 counted[KFEC_REF_STAT_CBS], current[KFEC_REF_STAT_CBS],
                                 entry_cb_count(job)));
    kfec_tb_log::check(current[KFEC_REF_STAT_HALF_ITERS] - counted[KFEC_REF_STAT_HALF_ITERS]
                       == entry_half_iters(job), $sformatf(
                       "%s: STAT_HALF_ITERS moved from %0d to %0d, entry half_iters %0d", what,
                       counted[KFEC_REF_STAT_HALF_ITERS], current[KFEC_REF_STAT_HALF_ITERS],
                       entry_half_iters(job)));
  endtask

  // An ABORTED entry whose cb_count lies in [lower, upper] and whose half_iters is per_block
  // times cb_count, and the counters between the two bounds.
  task automatic check_bounded(kfec_tb_job job, int unsigned lower, int unsigned upper,
                               int unsigned per_block, string what);
    int unsigned cb_count = entry_cb_count(job);
    int unsigned half_iters = entry_half_iters(job);
    kfec_tb_log::info($sformatf("%s: entry %s, cb_count %0d, half_iters %0d, bounds %0d to %0d",
                                what, status_name(job.status), cb_count, half_iters, lower, upper));
    kfec_tb_log::check(job.done && job.status == KFEC_REF_STATUS_ABORTED, $sformatf(
                       "%s: %s completed %s, expected ABORTED", what, job.describe(),
                       job.done ? status_name(job.status) : "never"));
    kfec_tb_log::check(cb_count >= lower && cb_count <= upper, $sformatf(
                       "%s: entry has cb_count %0d, expected %0d to %0d", what, cb_count, lower,
                       upper));
    kfec_tb_log::check(half_iters == per_block * cb_count, $sformatf(
                       "%s: entry has half_iters %0d for cb_count %0d, expected %0d per block",
                       what, half_iters, cb_count, per_block));
    low[0].update(KFEC_REF_STATUS_ABORTED, lower, per_block * lower);
    high[0].update(KFEC_REF_STATUS_ABORTED, upper, per_block * upper);
    check_stats(0, {"after the ", what});
  endtask

  // A job that completes with its own result, held against the model by the environment
  task automatic expect_model(kfec_tb_job job, string what);
    check_entry(job, job.model.cqe.status, job.model.cqe.cb_count, job.model.cqe.half_iters, what);
    expect_stats(job.model.cqe.status, job.model.cqe.cb_count, job.model.cqe.half_iters,
                 {"after the ", what});
  endtask

  // ABORT DURING THE LLR GATHER
  // With E near E_MAX the gather takes thousands of beats, and an abort soon after the first
  // LLR burst meets a block whose LLRs are not all in. The job is set up on one queue.
  task automatic abort_in_gather(kfec_tb_job job, int unsigned e, string what);
    longint unsigned fetch_cycle;
    longint unsigned first_read;
    longint unsigned effect;
    int unsigned requested;
    int unsigned needed;
    mark_aborted(job);
    submit_and_fetch(job, fetch_cycle);
    wait_first_read(job, RD_CLIENT_LLR, job.input_addr, job.input_addr + e, first_read);
    abort_at(first_read + rng.range(0, 200), effect);
    settle_abort(0);

    requested = beats_requested(RD_CLIENT_LLR, job.input_addr, job.input_addr + e, effect);
    needed = beats_covering(job.input_addr, e);
    kfec_tb_log::info($sformatf("%s, E = %0d: descriptor read at cycle %0d, first LLR burst at %0d, abort effective by %0d, %0d of %0d LLR beats requested by then",
                                what, e, fetch_cycle, first_read, effect, requested, needed));
    kfec_tb_log::check(requested > 0 && requested < needed, $sformatf(
                       "window missed: %0d of %0d LLR beats requested when the abort took effect",
                       requested, needed));
    check_entry(job, KFEC_REF_STATUS_ABORTED, 0, 0, {"abort in the LLR gather of ", what});
    expect_stats(KFEC_REF_STATUS_ABORTED, 0, 0, {"after the abort in the LLR gather of ", what});
    env.check_quiet();
  endtask

  // ABORT WITH THE OUTPUT PLACED
  // Write responses are held back, so the job cannot complete before the abort. Once every
  // data beat of its output has been accepted, its one block was finished, and the abort
  // that follows must count it. A convolutional job has no half-iterations.
  task automatic abort_with_output_placed(kfec_tb_job job, int unsigned client, string what);
    longint unsigned placed;
    longint unsigned effect;
    longint unsigned first_accept;
    longint unsigned first_response;
    mark_aborted(job);
    hold_write_responses(1);
    env.submit(0, job);
    wait_output_accepted(job, placed);
    kfec_tb_log::check(answered(client, job.output_addr, job.output_addr + job.output_len,
                                first_accept, first_response) == 0,
                       {"an output write of ", what, " was answered while responses are held"});
    abort_at(placed, effect);
    hold_write_responses(0);
    settle_abort(0);

    void'(answered(client, job.output_addr, job.output_addr + job.output_len, first_accept,
                   first_response));
    kfec_tb_log::info($sformatf("%s: output accepted by cycle %0d, abort effective by %0d, first response at %0d",
                                what, placed, effect, first_response));
    kfec_tb_log::check(first_response > effect, $sformatf(
                       "window missed: the first output response of %s at cycle %0d came before the abort took effect at %0d",
                       what, first_response, effect));
    expect_written(job, what);
    check_entry(job, KFEC_REF_STATUS_ABORTED, 1, 0, {"abort with the output placed, ", what});
    expect_stats(KFEC_REF_STATUS_ABORTED, 1, 0, {"after the abort with the output placed, ", what});
    env.check_quiet();
  endtask

  // VITERBI DECODE, ABORT DURING THE LLR GATHER
  // A convolutional job has one code block by the descriptor checks, so C > 1 cannot be built.
  task automatic test_cc_dec_abort_cb_count_gather();
    int unsigned k = rng.range(400, 512);
    int unsigned e = rng.range(E_MAX - 2000, E_MAX);
    kfec_ref_desc d = cc_desc(k, 16, KFEC_REF_CRC16, e, rng.range(1, 32));
    single_queue();
    abort_in_gather(env.decode_job(d, LLR_NOISELESS), e,
                    $sformatf("the Viterbi decode of K = %0d", k));
  endtask

  // VITERBI DECODE, ABORT WITH THE HARD BITS WRITTEN
  // The hard bits at the port show that the decoder handed the block over.
  task automatic test_cc_dec_abort_cb_count_written();
    int unsigned k = rng.range(40, 512);
    kfec_ref_desc d = cc_desc(k, 16, KFEC_REF_CRC16, rng.range(k + 4, 3 * k + 40),
                              rng.range(1, 32));
    kfec_tb_job job;
    single_queue();
    job = env.decode_job(d, LLR_NOISELESS);
    kfec_tb_log::check(job.model.cqe.status == KFEC_REF_STATUS_OK,
                       $sformatf("the model does not decode %s", job.describe()));
    abort_with_output_placed(job, WR_CLIENT_HARD,
                             $sformatf("the hard bits of the Viterbi decode of K = %0d", k));
  endtask

  // LDPC DECODE, ABORT DURING THE LLR GATHER
  task automatic test_ldpc_abort_cb_count_gather();
    kfec_ref_ldpc_code matrix = code("r12_z96");
    int unsigned e = rng.range(E_MAX - 4000, E_MAX);
    kfec_ref_desc d = one_block(matrix, 0, e, rng.range(0, 3), et_flags(ET_OFF), rng.range(1, 8));
    single_queue();
    abort_in_gather(ldpc_job(d, LLR_NOISELESS), e, $sformatf("the LDPC decode of %s",
                                                            matrix.describe()));
  endtask

  // LDPC DECODE, ABORT WHILE THE ONLY BLOCK ITERATES
  // No cycle count of an LDPC iteration is specified, so two runs of the same block at one
  // and at eight fixed iterations measure it at the ports. Each run takes p + m T + o cycles
  // from its last LLR beat to its first hard-bit address, with p before the first iteration
  // and o after the hand-over, so the eight-iteration block is handed over no earlier than
  // S8 - S1 = 7 T after its last LLR beat. Memory timing is fixed, so the runs repeat.
  function kfec_ref_desc iterating_desc(kfec_ref_ldpc_code matrix, int unsigned e, int unsigned rv,
                                        int unsigned cols, int unsigned max_iter);
    kfec_ref_desc d = ldpc_desc(matrix, matrix.k() - 24, 24, KFEC_REF_CRC24A, 0, e, 0, rv, cols,
                                et_flags(ET_OFF), max_iter);
    return d;
  endfunction

  task automatic test_ldpc_abort_cb_count_iterating();
    kfec_ref_ldpc_code matrix = code("r12_z24");
    int unsigned e = rng.range(matrix.n(), matrix.n() + 200);
    int unsigned rv = rng.range(0, 3);
    int unsigned cols = rng.range(1, 32);
    int unsigned iterations[2] = '{1, 8};
    longint unsigned span[2];
    longint unsigned window;
    longint unsigned gathered;
    longint unsigned effect;
    kfec_tb_job job;
    single_queue();

    // SPANS AT ONE AND EIGHT ITERATIONS
    foreach (iterations[run]) begin
      longint unsigned first_accept;
      longint unsigned first_response;
      longint unsigned last_beat;
      job = ldpc_job(iterating_desc(matrix, e, rv, cols, iterations[run]), LLR_NOISELESS);
      env.submit(0, job);
      env.wait_done(JOB_WAIT);
      last_beat = last_beat_cycle(job);
      if (answered(WR_CLIENT_HARD, job.output_addr, job.output_addr + job.output_len, first_accept,
                   first_response) == 0)
        kfec_tb_log::fatal($sformatf("no hard-bit write of %s", job.describe()));
      span[run] = first_accept - last_beat;
      kfec_tb_log::info($sformatf("%s at %0d iterations: last LLR beat at cycle %0d, first hard-bit address at %0d, span %0d",
                                  matrix.describe(), iterations[run], last_beat, first_accept,
                                  span[run]));
      check_entry(job, KFEC_REF_STATUS_OK, 1, iterations[run],
                  $sformatf("the block at %0d fixed iterations", iterations[run]));
      expect_stats(KFEC_REF_STATUS_OK, 1, iterations[run],
                   $sformatf("after the block at %0d fixed iterations", iterations[run]));
    end
    window = (span[1] > span[0]) ? span[1] - span[0] : 0;
    if (window < 4 * DROP_MARGIN)
      kfec_tb_log::fatal($sformatf("seven iterations take %0d cycles at the ports, too few to place an abort",
                                   window));

    // ABORT
    job = ldpc_job(iterating_desc(matrix, e, rv, cols, 8), LLR_NOISELESS);
    mark_aborted(job);
    env.submit(0, job);
    wait_beat(job, RD_CLIENT_LLR, last_llr_addr(job, 0), gathered);
    abort_at(gathered + rng.range(1, int'(window / 2)), effect);
    settle_abort(0);
    kfec_tb_log::info($sformatf("last LLR beat at cycle %0d, abort effective by %0d, hand-over no earlier than %0d",
                                gathered, effect, gathered + window));
    kfec_tb_log::check(effect + DROP_MARGIN < gathered + window, $sformatf(
                       "window missed: the abort took effect at cycle %0d, the block may have been handed over from %0d",
                       effect, gathered + window));
    check_entry(job, KFEC_REF_STATUS_ABORTED, 0, 0, "abort while the LDPC block iterates");
    expect_stats(KFEC_REF_STATUS_ABORTED, 0, 0, "after the abort while the LDPC block iterates");
    env.check_quiet();
  endtask

  // LDPC DECODE, ABORT AFTER THE FIRST OF SEVERAL BLOCKS
  // The hard bits of block 0 in memory show that its decoder handed it over, and a block
  // whose last LLR beat had not arrived when the abort took effect cannot have been. Every
  // block counted carries exactly max_iter iterations, because early termination is off.
  // Read data comes with gaps, so that the gather sets the pace and the last blocks are
  // still to come when block 0 is written.
  task automatic test_ldpc_abort_cb_count_partial();
    kfec_ref_ldpc_code matrix = code("r12_z24");
    int unsigned k = matrix.k();
    int unsigned n = matrix.n();
    int unsigned c = rng.range(8, 16);
    int unsigned max_iter = rng.range(1, 4);
    kfec_ref_desc d = ldpc_desc(matrix, c * (k - CB_CRC_LEN) - 24, 24, KFEC_REF_CRC24A,
                                rng.range(n, 2 * n), rng.range(n, 2 * n), rng.range(0, c), 0,
                                rng.range(1, 32), et_flags(ET_OFF), max_iter);
    kfec_tb_job job;
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned written;
    longint unsigned effect;
    int unsigned lower;
    int unsigned upper;
    bit [31:0] counted[KFEC_REF_NUM_STATS];
    if (d.c != c || d.filler != 0)
      kfec_tb_log::fatal($sformatf("segmentation gives %s, expected C = %0d and no filler",
                                   d.to_string(), c));
    single_queue();
    env.axi.cfg.r_gap_pct = 85;
    job = ldpc_job(d, LLR_NOISELESS);
    mark_aborted(job);
    read_counts(counted);
    env.submit(0, job);
    block_output(d, 0, lo, hi);
    wait_written(job, job.output_addr + hi, written);
    abort_at(written, effect);
    settle_abort(0);

    lower = blocks_written(job, effect);
    upper = blocks_gathered(job, effect);
    kfec_tb_log::info($sformatf("%s: block 0 written by cycle %0d, abort effective by %0d, %0d blocks written and %0d gathered by then",
                                d.to_string(), written, effect, lower, upper));
    kfec_tb_log::check(lower >= 1 && upper < c, $sformatf(
                       "window missed: %0d blocks written and %0d of %0d gathered when the abort took effect",
                       lower, upper, c));
    check_bounded(job, lower, upper, max_iter, "abort after the first LDPC block");
    expect_moved(job, counted, "abort after the first LDPC block");
    env.check_quiet();
  endtask

  // CONVOLUTIONAL ENCODE, ABORT BEFORE THE BLOCK IS READ
  // A long read latency puts hundreds of cycles between the descriptor's last beat and the
  // first TB beat, and the abort lands in between.
  task automatic test_cc_enc_abort_cb_count_unread();
    int unsigned k = rng.range(40, 512);
    kfec_tb_job job;
    longint unsigned fetch_cycle;
    longint unsigned read_cycle;
    longint unsigned effect;
    int unsigned taken;
    int unsigned requested;
    single_queue();
    env.axi.cfg.read_latency_min = 300;
    env.axi.cfg.read_latency_max = 300;
    job = env.make_encode(0, k - 16, 16, KFEC_REF_CRC16, 0, rng.range(k, 3 * k), 0, 0,
                          rng.range(1, 32));
    mark_aborted(job);
    submit_and_fetch(job, fetch_cycle);
    wait_beat(job, RD_CLIENT_DESC, env.queues[0].sq_base + 64 * job.sq_index + 63, read_cycle);
    abort_at(read_cycle, effect);
    settle_abort(0);
    env.axi.cfg.read_latency_min = 2;
    env.axi.cfg.read_latency_max = 2;

    taken = beats_taken(RD_CLIENT_TB, job.input_addr, job.input_addr + job.input_len,
                        effect + DROP_MARGIN);
    requested = beats_requested(RD_CLIENT_TB, job.input_addr, job.input_addr + job.input_len,
                                effect);
    kfec_tb_log::info($sformatf("K = %0d: descriptor read by cycle %0d, abort effective by %0d, %0d TB beats requested and %0d taken by then",
                                k, read_cycle, effect, requested, taken));
    kfec_tb_log::check(taken == 0, $sformatf(
                       "window missed: %0d TB beats taken by %0d cycles after the abort took effect",
                       taken, DROP_MARGIN));
    check_entry(job, KFEC_REF_STATUS_ABORTED, 0, 0, "abort before the convolutional block is read");
    expect_stats(KFEC_REF_STATUS_ABORTED, 0, 0, "after the abort of the convolutional encode");
    env.check_quiet();
  endtask

  // CONVOLUTIONAL ENCODE, ABORT WITH THE CODED BITS WRITTEN
  // All E coded bits at the port show that rate matching placed them, so the block counts
  // whether or not its write has been answered.
  task automatic test_cc_enc_abort_cb_count_placed();
    int unsigned k = rng.range(40, 512);
    kfec_tb_job job;
    single_queue();
    job = env.make_encode(0, k - 16, 16, KFEC_REF_CRC16, 0, rng.range(k, E_MAX / 4), 0, 0,
                          rng.range(1, 32));
    abort_with_output_placed(job, WR_CLIENT_CODED,
                             $sformatf("the coded bits of the convolutional encode of K = %0d, E = %0d",
                                       k, job.desc.e1));
  endtask

  // TURBO DECODE, ABORT AT A RANDOM CYCLE
  // Each trial runs a job of C = 3 to 8 blocks at fixed iterations to completion, which
  // gives its length, then the same descriptor again with ABORT written at a cycle drawn
  // uniformly over that length. The entry's cb_count must lie between the blocks whose hard
  // bits were all answered OKAY and the blocks whose last LLR beat had been accepted when
  // the abort took effect. The upper bound holds while the drop comes sooner than the least
  // time a block takes after its last LLR beat, 2 max_iter K/4 cycles for two radix-4 engines.
  // At least one trial must end with some but not all blocks written, or the draws have missed
  // the case the test is for.
  function kfec_ref_desc random_desc(int unsigned c, int unsigned k, int unsigned max_iter);
    kfec_ref_desc d = turbo_desc(c * (k - CB_CRC_LEN) - 24, 24, KFEC_REF_CRC24A, 0, 0, 0, 0,
                                 rng.range(1, 32), et_flags(ET_OFF), max_iter);
    d.c = c;
    d.c_minus = 0;
    d.filler = 0;
    d.k_plus = k;
    kfec_ref_desc_builder::lookup(k, d.f1_plus, d.f2_plus);
    d.k_minus = 0;
    d.f1_minus = 0;
    d.f2_minus = 0;
    d.e0 = rng.range(k + 4, 3 * k + 12);
    d.e1 = rng.range(k + 4, 3 * k + 12);
    d.e_switch = rng.range(0, c);
    if (d.validate() != CHECK_PASS)
      kfec_tb_log::fatal($sformatf("descriptor %s fails its checks", d.to_string()));
    return d;
  endfunction

  task automatic test_abort_cb_count_random();
    int unsigned outcomes[string];
    single_queue();
    env.axi.cfg.set_stress(rng);
    kfec_tb_log::info($sformatf("memory: %s", env.axi.cfg.describe()));
    for (int unsigned trial = 0; trial < RANDOM_TRIALS; trial++) begin
      int unsigned c = rng.range(3, 8);
      int unsigned k_least = (6144 + c) / c + CB_CRC_LEN;  // C (K - 24) > 6,144
      int unsigned k;
      int unsigned max_iter = rng.range(1, 4);
      kfec_ref_desc d;
      kfec_tb_job sister;
      kfec_tb_job job;
      longint unsigned length;
      longint unsigned draw;
      longint unsigned effect;
      int unsigned lower;
      int unsigned upper;
      bit [31:0] counted[KFEC_REF_NUM_STATS];
      string what;
      string outcome;
      do k = k_at(rng.range(0, turbo_ks.size() - 1)); while (k < k_least || k > k_least + 600);
      d = random_desc(c, k, max_iter);
      what = $sformatf("trial %0d, C = %0d, K = %0d, max_iter %0d", trial, c, k, max_iter);

      // LENGTH
      sister = env.decode_job(d.copy(), LLR_NOISELESS);
      env.submit(0, sister);
      env.wait_done(JOB_WAIT);
      length = env.axi.cqe_response_cycles[$] - sister.submit_cycle;
      expect_model(sister, {what, ", whole job"});

      // ABORT
      job = env.decode_job(d.copy(), LLR_NOISELESS);
      job.may_abort = 1;
      job.abort_group = env.abort_groups++;
      read_counts(counted);
      env.submit(0, job);
      draw = rng.range64(0, length);
      abort_at(job.submit_cycle + draw, effect);
      settle_abort(0);

      lower = blocks_written(job, effect);
      upper = blocks_gathered(job, effect);
      kfec_tb_log::info($sformatf("%s: job length %0d cycles, ABORT drawn at %0d, effective by cycle %0d after submission, %0d blocks written and %0d gathered by then",
                                  what, length, draw, effect - job.submit_cycle, lower, upper));
      if (job.done && job.status != KFEC_REF_STATUS_ABORTED) begin
        outcome = "completed before the abort";
        kfec_tb_log::check(job.status == job.model.cqe.status, $sformatf(
                           "%s: %s completed %s, expected ABORTED or %s", what, job.describe(),
                           status_name(job.status), status_name(job.model.cqe.status)));
        expect_model(job, {what, ", completed before the abort"});
      end else begin
        if (upper == 0) outcome = "aborted before the LLRs of block 0 were in";
        else if (lower == 0) outcome = "aborted with no block written";
        else if (lower == c) outcome = "aborted with every block written";
        else outcome = "aborted with some blocks written";
        check_bounded(job, lower, upper, 2 * max_iter, {what, ", aborted"});
      end
      expect_moved(job, counted, what);
      if (!outcomes.exists(outcome)) outcomes[outcome] = 0;
      outcomes[outcome]++;
    end
    foreach (outcomes[name])
      kfec_tb_log::info($sformatf("%0d of %0d trials: %s", outcomes[name], RANDOM_TRIALS, name));
    kfec_tb_log::check(outcomes.exists("aborted with some blocks written"),
                       "no trial was aborted with some but not all of its blocks written");
    env.check_quiet();
  endtask

  // DISPATCH
  task automatic run(string name);
    case (name)
      "cc_dec_abort_cb_count_gather": test_cc_dec_abort_cb_count_gather();
      "cc_dec_abort_cb_count_written": test_cc_dec_abort_cb_count_written();
      "ldpc_abort_cb_count_gather": test_ldpc_abort_cb_count_gather();
      "ldpc_abort_cb_count_iterating": test_ldpc_abort_cb_count_iterating();
      "ldpc_abort_cb_count_partial": test_ldpc_abort_cb_count_partial();
      "cc_enc_abort_cb_count_unread": test_cc_enc_abort_cb_count_unread();
      "cc_enc_abort_cb_count_placed": test_cc_enc_abort_cb_count_placed();
      "abort_cb_count_random": test_abort_cb_count_random();
      default: super.run(name);
    endcase
  endtask
endclass
