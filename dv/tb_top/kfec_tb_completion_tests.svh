// DROPPED JOBS AND COALESCING AT A FULL CQ
class kfec_tb_completion_tests extends kfec_tb_ldpc_figures;
  localparam int unsigned FETCH_WAIT = 10_000;  // cycles from a doorbell to its descriptor read
  localparam int unsigned GATHER_WAIT = 200_000;
  localparam int unsigned COALESCE_WATCHDOG = 20_000;  // cycles without a new completion entry
  localparam int unsigned IRQ_DELAY_MAX = 64;  // cycles from an entry's write response to irq_o

  function new(kfec_tb_env env, longint unsigned seed);
    super.new(env, seed);
  endfunction

  // PORT RECORDS
  function int unsigned entry_cb_count(kfec_tb_job job);
    return (job.cqe_bytes.size() == 16) ? job.cqe_bytes[11] : 0;
  endfunction

  function int unsigned entry_half_iters(kfec_tb_job job);
    return (job.cqe_bytes.size() == 16) ? {job.cqe_bytes[9], job.cqe_bytes[8]} : 0;
  endfunction

  // Beats that hold the bytes [addr, addr + len).
  function int unsigned beats_covering(longint unsigned addr, longint unsigned len);
    return int'(((addr % 8) + len + 7) / 8);
  endfunction

  // Beats of the read bursts of one ID into [lo, hi) whose address was accepted by the given
  // cycle.
  function int unsigned beats_requested(int unsigned id, longint unsigned lo, longint unsigned hi,
                                        longint unsigned by_cycle);
    int unsigned beats = 0;
    foreach (env.axi.read_trace[i]) begin
      kfec_axi_burst burst = env.axi.read_trace[i];
      if (burst.id == id && burst.addr < hi && burst.end_addr() > lo && burst.accept_cycle <= by_cycle)
        beats += burst.beats;
    end
    return beats;
  endfunction

  function kfec_axi_burst read_burst_holding(int unsigned id, longint unsigned addr);
    foreach (env.axi.read_trace[i]) begin
      kfec_axi_burst burst = env.axi.read_trace[i];
      if (burst.id == id && addr >= {burst.addr[63:3], 3'b000} && addr < burst.end_addr())
        return burst;
    end
    return null;
  endfunction

  // End of the bytes from addr on that the given bursts cover without a gap.
  function longint unsigned reach_from(kfec_axi_burst bursts[$], longint unsigned addr);
    longint unsigned reach = addr;
    bit grown = 1;
    while (grown) begin
      grown = 0;
      foreach (bursts[i]) begin
        if (bursts[i].addr <= reach && bursts[i].end_addr() > reach) begin
          reach = bursts[i].end_addr();
          grown = 1;
        end
      end
    end
    return reach;
  endfunction

  // The same over the write bursts of one ID whose OKAY response was taken by the given cycle.
  // The trace holds a write burst from its response on.
  function longint unsigned written_by(int unsigned id, longint unsigned addr,
                                       longint unsigned by_cycle);
    kfec_axi_burst bursts[$];
    foreach (env.axi.write_trace[i]) begin
      kfec_axi_burst burst = env.axi.write_trace[i];
      if (burst.id == id && burst.resp == AXI_RESP_OKAY && burst.response_cycle <= by_cycle)
        bursts.push_back(burst);
    end
    return reach_from(bursts, addr);
  endfunction

  function longint unsigned written_through(int unsigned id, longint unsigned addr);
    return written_by(id, addr, '1);
  endfunction

  // SET-UP
  // One queue of 8-entry rings on fast memory, with the burst trace kept.
  task automatic single_queue();
    env.configure_queue(0, 3, 3);
    env.enable_queue(0);
    env.axi.keep_trace = 1;
    env.axi.read_trace.delete();
    env.axi.write_trace.delete();
    clear_model(0);
  endtask

  function void expect_shape(kfec_ref_desc d, int unsigned c, int unsigned k_plus);
    if (d.c != c || d.c_minus != 0 || d.k_plus != k_plus || d.filler != 0)
      kfec_tb_log::fatal($sformatf("segmentation gives %s, expected C = %0d of K = %0d", d.to_string(),
                                   c, k_plus));
  endfunction

  function void mark_aborted(kfec_tb_job job);
    job.may_abort = 1;
    job.expect_abort = 1;
    job.abort_group = env.abort_groups++;
  endfunction

  // Submits the job and returns the cycle in which its descriptor read was accepted.
  task automatic submit_and_fetch(kfec_tb_job job, output longint unsigned fetch_cycle);
    longint unsigned start;
    longint unsigned slot;
    env.submit(0, job);
    slot = env.queues[0].sq_base + 64 * job.sq_index;
    start = env.now();
    fetch_cycle = 0;
    while (env.now() - start < FETCH_WAIT) begin
      foreach (env.axi.read_trace[i]) begin
        if (env.axi.read_trace[i].id == RD_CLIENT_DESC && env.axi.read_trace[i].addr == slot) begin
          fetch_cycle = env.axi.read_trace[i].accept_cycle;
          return;
        end
      end
      env.cycles(1);
    end
    kfec_tb_log::fatal($sformatf("no descriptor read of %s within %0d cycles", job.describe(),
                                 FETCH_WAIT));
  endtask

  // Writes ABORT no earlier than the given cycle and returns the cycle of its write response,
  // the latest at which it can take effect.
  task automatic abort_at(longint unsigned cycle, output longint unsigned effect);
    while (env.now() < cycle) env.cycles(1);
    env.reg_write(queue_reg(0, Q_CTRL), 32'h2);
    effect = env.now();
  endtask

  // CHECKS
  function void check_entry(kfec_tb_job job, int unsigned status, int unsigned cb_count,
                            int unsigned half_iters, string what);
    if (!job.done) begin
      kfec_tb_log::error($sformatf("%s: %s never completed", what, job.describe()));
      return;
    end
    kfec_tb_log::info($sformatf("%s: entry %s, cb_count %0d, half_iters %0d", what,
                                status_name(job.status), entry_cb_count(job), entry_half_iters(job)));
    kfec_tb_log::check(job.status == status, $sformatf("%s: %s completed %s, expected %s", what,
                                                       job.describe(), status_name(job.status),
                                                       status_name(status)));
    kfec_tb_log::check(entry_cb_count(job) == cb_count && entry_half_iters(job) == half_iters,
                       $sformatf("%s: entry has cb_count %0d and half_iters %0d, expected %0d and %0d",
                                 what, entry_cb_count(job), entry_half_iters(job), cb_count,
                                 half_iters));
  endfunction

  task automatic expect_stats(int unsigned status, int unsigned cb_count, int unsigned half_iters,
                              string what);
    low[0].update(status, cb_count, half_iters);
    high[0].update(status, cb_count, half_iters);
    check_stats(0, what);
  endtask

  // ABORT DURING THE LLR GATHER
  // A K = 6,144 block is aborted 60 cycles after its descriptor read, while fewer LLR beats
  // have been requested than the block needs, so no code block can have been decoded.
  task automatic test_abort_cb_count_gather();
    kfec_ref_desc d = turbo_desc(6120, 24, KFEC_REF_CRC24A, 0, 18444, 0, 0, rng.range(1, 32),
                                 et_flags(ET_OFF), 8);
    kfec_tb_job job;
    longint unsigned fetch_cycle;
    longint unsigned effect;
    int unsigned requested;
    int unsigned needed;
    expect_shape(d, 1, 6144);
    single_queue();
    job = env.decode_job(d, LLR_NOISELESS);
    mark_aborted(job);
    submit_and_fetch(job, fetch_cycle);
    abort_at(fetch_cycle + 60, effect);
    settle_abort(0);

    requested = beats_requested(RD_CLIENT_LLR, job.input_addr, job.input_addr + 18444, effect);
    needed = beats_covering(job.input_addr, 18444);
    kfec_tb_log::info($sformatf("descriptor read at cycle %0d, abort effective by %0d, %0d of %0d LLR beats requested by then",
                                fetch_cycle, effect, requested, needed));
    kfec_tb_log::check(requested > 0 && requested < needed,
                       $sformatf("window missed: %0d of %0d LLR beats requested when the abort took effect",
                                 requested, needed));
    check_entry(job, KFEC_REF_STATUS_ABORTED, 0, 0, "abort in the LLR gather");
    expect_stats(KFEC_REF_STATUS_ABORTED, 0, 0, "after the abort in the LLR gather");
    env.check_quiet();
  endtask

  // BUS ERROR ON THE FIRST LLR BURST
  task automatic test_bus_err_cb_count();
    kfec_ref_desc d = turbo_desc(1000, 24, KFEC_REF_CRC24A, 0, 3084, 0, 0, rng.range(1, 32),
                                 et_flags(ET_OFF), 2);
    kfec_tb_job job;
    kfec_axi_burst first = null;
    expect_shape(d, 1, 1024);
    single_queue();
    job = env.decode_job(d, LLR_NOISELESS);
    job.expect_bus_error = 1;
    env.axi.inject(job.input_addr, job.input_addr + 1, 1, 0, AXI_RESP_SLVERR, RD_CLIENT_LLR, 1);
    env.submit(0, job);
    env.wait_done();

    foreach (env.axi.read_trace[i]) begin
      kfec_axi_burst burst = env.axi.read_trace[i];
      if (first == null && burst.id == RD_CLIENT_LLR) first = burst;
    end
    kfec_tb_log::check(first != null && job.input_addr >= {first.addr[63:3], 3'b000}
                       && job.input_addr < first.end_addr() && first.beat_resp[0] == AXI_RESP_SLVERR
                       && env.axi.error_events.size() == 1,
                       "window missed: the first LLR burst of the job did not get the error");
    if (first != null)
      kfec_tb_log::info($sformatf("first LLR burst at %h (%0d beats) answered %0d; %0d LLR beats requested in all",
                                  first.addr, first.beats, first.resp,
                                  beats_requested(RD_CLIENT_LLR, job.input_addr,
                                                  job.input_addr + 3084, env.now())));
    check_entry(job, KFEC_REF_STATUS_BUS_ERROR, 0, 0, "bus error on the first LLR burst");
    check_error_regs(0, ERR_KIND_READ, job.sq_index);
    expect_stats(KFEC_REF_STATUS_BUS_ERROR, 0, 0, "after the bus error on the first LLR burst");
    env.check_quiet();
  endtask

  // ABORT WHILE A BLOCK ITERATES
  // Two engines of at most two trellis steps per cycle need at least K/4 cycles per
  // half-iteration, and the block cannot be decoded before its last LLR burst has been
  // requested. An abort before that burst's address cycle plus 2 max_iter K/4 therefore meets
  // a block that is not finished.
  task automatic test_abort_cb_count_iterating();
    int unsigned ks[2] = '{6144, 1024};
    int unsigned iterations[2] = '{8, 4};
    single_queue();
    foreach (ks[trial]) begin
      int unsigned k = ks[trial];
      int unsigned e = 3 * k + 12;
      int unsigned needed = 0;
      longint unsigned decode_min = 2 * iterations[trial] * (k / 4);
      longint unsigned start;
      longint unsigned gather_end = 0;
      longint unsigned effect;
      kfec_axi_burst last;
      kfec_ref_desc d = turbo_desc(k - 24, 24, KFEC_REF_CRC24A, 0, e, 0, 0, rng.range(1, 32),
                                   et_flags(ET_OFF), iterations[trial]);
      kfec_tb_job job;
      string what = $sformatf("abort while K = %0d iterates", k);
      expect_shape(d, 1, k);
      job = env.decode_job(d, LLR_NOISELESS);
      mark_aborted(job);
      env.axi.read_trace.delete();
      env.submit(0, job);

      // END OF THE GATHER
      needed = beats_covering(job.input_addr, e);
      start = env.now();
      while (env.now() - start < GATHER_WAIT) begin
        if (beats_requested(RD_CLIENT_LLR, job.input_addr, job.input_addr + e, env.now()) >= needed
            && env.axi.read_queue[RD_CLIENT_LLR].size() == 0) begin
          gather_end = env.now();
          break;
        end
        env.cycles(1);
      end
      if (gather_end == 0) kfec_tb_log::fatal($sformatf("%s: the LLR gather did not end", what));
      last = read_burst_holding(RD_CLIENT_LLR, job.input_addr + e - 1);
      if (last == null) kfec_tb_log::fatal($sformatf("%s: no LLR burst holds the last byte", what));

      abort_at(gather_end + rng.range(100, int'(decode_min / 2)), effect);
      settle_abort(0);
      kfec_tb_log::info($sformatf("%s: last LLR burst accepted at cycle %0d, gather ended by %0d, abort effective by %0d, decode cannot end before %0d",
                                  what, last.accept_cycle, gather_end, effect,
                                  last.accept_cycle + decode_min));
      kfec_tb_log::check(effect < last.accept_cycle + decode_min, $sformatf(
                         "%s: window missed, the abort took effect at cycle %0d, the block may have ended at %0d",
                         what, effect, last.accept_cycle + decode_min));
      check_entry(job, KFEC_REF_STATUS_ABORTED, 0, 0, what);
      expect_stats(KFEC_REF_STATUS_ABORTED, 0, 0, {"after the ", what});
    end
    env.check_quiet();
  endtask

  // ABORT OF AN ENCODE BEFORE ITS FIRST BLOCK IS READ
  // Block 0 of K+ = 6,144 takes the first 6,120 bits of the TB, so an abort before the beats
  // that hold them have been requested leaves no block encoded.
  task automatic test_tx_abort_cb_count();
    kfec_tb_job job;
    longint unsigned fetch_cycle;
    longint unsigned effect;
    int unsigned requested;
    int unsigned needed;
    single_queue();
    job = env.make_encode(1, 97896, 24, KFEC_REF_CRC24A, 64, 64, rng.range(0, 16), 0,
                          rng.range(1, 32));
    expect_shape(job.desc, 16, 6144);
    mark_aborted(job);
    submit_and_fetch(job, fetch_cycle);
    abort_at(fetch_cycle + 40, effect);
    settle_abort(0);

    requested = beats_requested(RD_CLIENT_TB, job.input_addr, job.input_addr + job.input_len, effect);
    needed = beats_covering(job.input_addr, (6144 - CB_CRC_LEN) / 8);
    kfec_tb_log::info($sformatf("descriptor read at cycle %0d, abort effective by %0d, %0d TB beats requested by then, block 0 needs %0d",
                                fetch_cycle, effect, requested, needed));
    kfec_tb_log::check(requested > 0 && requested < needed,
                       $sformatf("window missed: %0d TB beats requested when the abort took effect, block 0 needs %0d",
                                 requested, needed));
    check_entry(job, KFEC_REF_STATUS_ABORTED, 0, 0, "abort before block 0 of an encode is read");
    expect_stats(KFEC_REF_STATUS_ABORTED, 0, 0, "after the abort of the encode");
    env.check_quiet();
  endtask

  // ABORT AFTER THE FIRST OF EIGHT BLOCKS
  // Block 0's hard bits in memory show that the decoder finished it. The decoder takes one
  // block at a time, each needing at least 2 max_iter K/4 cycles, none before block 0's last
  // LLR burst has been requested, so the last block cannot end before that burst's address
  // cycle plus the sum over the eight blocks. An abort between the two counts one to seven
  // blocks, each with all its half-iterations. Eight blocks of K = 1,024 leave room for an
  // output that lags the decoder by a block or two.
  task automatic test_abort_cb_count_partial();
    localparam int unsigned BLOCKS = 8;
    localparam int unsigned K = 1024;
    int unsigned max_iter = rng.range(2, 3);
    kfec_ref_desc d = turbo_desc(BLOCKS * (K - CB_CRC_LEN) - 24, 24, KFEC_REF_CRC24A, 0, 0, 0, 0,
                                 rng.range(1, 32), et_flags(ET_OFF), max_iter);
    kfec_tb_job job;
    longint unsigned start;
    longint unsigned effect;
    longint unsigned block0_end;
    longint unsigned written;
    longint unsigned last_end;
    kfec_axi_burst last0;
    int unsigned cb_count;
    int unsigned half_iters;
    bit [31:0] value;
    d.c = BLOCKS;
    d.c_minus = 0;
    d.filler = 0;
    d.k_plus = K;
    kfec_ref_desc_builder::lookup(K, d.f1_plus, d.f2_plus);
    d.k_minus = 0;
    d.f1_minus = 0;
    d.f2_minus = 0;
    d.e0 = rng.range(K + 4, 3 * K + 12);
    d.e1 = rng.range(K + 4, 3 * K + 12);
    d.e_switch = rng.range(0, BLOCKS);
    if (d.validate() != CHECK_PASS)
      kfec_tb_log::fatal($sformatf("descriptor %s fails its checks", d.to_string()));
    single_queue();
    job = env.decode_job(d, LLR_NOISELESS);
    mark_aborted(job);
    env.submit(0, job);

    // BLOCK 0 WRITTEN
    block0_end = job.output_addr + (d.k_of(0) - CB_CRC_LEN - d.filler) / 8;
    start = env.now();
    written = 0;
    while (env.now() - start < GATHER_WAIT) begin
      if (written_through(WR_CLIENT_HARD, job.output_addr) >= block0_end) begin
        written = env.now();
        break;
      end
      env.cycles(1);
    end
    if (written == 0)
      kfec_tb_log::fatal($sformatf("the hard bits of block 0 were not written within %0d cycles",
                                   GATHER_WAIT));
    abort_at(written, effect);
    settle_abort(0);

    last0 = read_burst_holding(RD_CLIENT_LLR, job.input_addr + d.e_of(0) - 1);
    if (last0 == null) kfec_tb_log::fatal("no LLR burst holds the last byte of block 0");
    last_end = last0.accept_cycle;
    for (int unsigned r = 0; r < d.c; r++) last_end += 2 * max_iter * (d.k_of(r) / 4);
    kfec_tb_log::info($sformatf("%s: block 0 written by cycle %0d, abort effective by %0d, last block cannot end before %0d",
                                d.to_string(), written, effect, last_end));
    kfec_tb_log::check(effect < last_end, $sformatf(
                       "window missed: the abort took effect at cycle %0d, the last block may have ended at %0d",
                       effect, last_end));

    cb_count = entry_cb_count(job);
    half_iters = entry_half_iters(job);
    kfec_tb_log::info($sformatf("partial abort: entry %s, cb_count %0d, half_iters %0d, max_iter %0d",
                                status_name(job.status), cb_count, half_iters, max_iter));
    kfec_tb_log::check(job.done && job.status == KFEC_REF_STATUS_ABORTED,
                       $sformatf("%s completed %s, expected ABORTED", job.describe(),
                                 status_name(job.status)));
    kfec_tb_log::check(cb_count >= 1 && cb_count <= d.c - 1, $sformatf(
                       "entry has cb_count %0d, expected 1 to %0d", cb_count, d.c - 1));
    kfec_tb_log::check(half_iters == cb_count * 2 * max_iter, $sformatf(
                       "entry has half_iters %0d for cb_count %0d at max_iter %0d, expected %0d",
                       half_iters, cb_count, max_iter, cb_count * 2 * max_iter));
    low[0].update(KFEC_REF_STATUS_ABORTED, 1, 2 * max_iter);
    high[0].update(KFEC_REF_STATUS_ABORTED, d.c - 1, (d.c - 1) * 2 * max_iter);
    check_stats(0, "after the abort after block 0");
    env.reg_read(stat_reg(0, KFEC_REF_STAT_CBS), value);
    kfec_tb_log::check(value == cb_count, $sformatf("STAT_CBS %0d, entry cb_count %0d", value, cb_count));
    env.reg_read(stat_reg(0, KFEC_REF_STAT_HALF_ITERS), value);
    kfec_tb_log::check(value == half_iters, $sformatf("STAT_HALF_ITERS %0d, entry half_iters %0d",
                                                      value, half_iters));
    env.check_quiet();
  endtask

  // COALESCING AT A FULL CQ
  // Software takes entries only when irq_o rises: it reads IRQ_STATUS, clears it, checks the
  // entries and writes CQ_HEAD. With COAL_COUNT at least the room of the CQ and no timer, only
  // an entry that leaves the CQ full can signal, so the k-th rise must follow the entry
  // k room, and entries past the last full CQ leave IRQ_STATUS clear.
  function int unsigned entries_written(kfec_tb_queue sq);
    int unsigned count = 0;
    foreach (env.axi.cqe_response_addrs[i])
      if (env.axi.cqe_response_addrs[i] >= sq.cq_base
          && env.axi.cqe_response_addrs[i] < sq.cq_base + 16 * sq.cq_size())
        count++;
    return count;
  endfunction

  function string cycle_list(longint unsigned cycles[$]);
    string text = "";
    foreach (cycles[i]) text = {text, $sformatf(" %0d", cycles[i])};
    return (cycles.size() == 0) ? " none" : text;
  endfunction

  task automatic take_interrupt(int unsigned q);
    bit [31:0] value;
    env.reg_read(REG_IRQ_STATUS, value);
    kfec_tb_log::check(value == (32'h1 << q), $sformatf(
                       "IRQ_STATUS %08h at an interrupt, expected CQ_DONE of queue %0d alone", value, q));
    if (value != 0) env.reg_write(REG_IRQ_STATUS, value);
    env.drain(q);
  endtask

  task automatic report_hang(int unsigned q, int unsigned count, int unsigned written,
                             int unsigned coal_count);
    bit [31:0] irq_status;
    bit [31:0] cq_tail;
    bit [31:0] cq_head;
    bit [31:0] sq_head;
    bit [31:0] status;
    env.reg_read(REG_IRQ_STATUS, irq_status);
    env.reg_read(queue_reg(q, Q_CQ_TAIL), cq_tail);
    env.reg_read(queue_reg(q, Q_CQ_HEAD), cq_head);
    env.reg_read(queue_reg(q, Q_SQ_HEAD), sq_head);
    env.reg_read(queue_reg(q, Q_STATUS), status);
    kfec_tb_log::error($sformatf(
                       "coalescing hang on queue %0d: %0d of %0d jobs completed, none for %0d cycles, CQ of %0d entries, COAL_COUNT %0d, COAL_TIMER 0; IRQ_STATUS %08h, CQ_TAIL %0d, CQ_HEAD %0d, SQ_HEAD %0d, IN_FLIGHT %0d, irq_o rose %0d times",
                       q, written, count, COALESCE_WATCHDOG, env.queues[q].cq_size(), coal_count,
                       irq_status, cq_tail[7:0], cq_head[7:0], sq_head[7:0], status[6:4],
                       env.irq_rise_cycles.size()));
  endtask

  task automatic run_coalesce_cq_full(int unsigned q, int unsigned cq_log2, int unsigned coal_count,
                                      int unsigned count, bit mixed);
    int unsigned room = (1 << cq_log2) - 1;
    int unsigned expected_rises = count / room;
    int unsigned handled = 0;
    int unsigned written = 0;
    longint unsigned progress;
    int unsigned taken_before;
    bit hung = 0;
    kfec_tb_queue sq;
    bit [31:0] value;
    env.configure_queue(q, 4, cq_log2, coal_count, 0);
    env.enable_queue(q);
    sq = env.queues[q];
    taken_before = sq.completions;
    env.reg_write(REG_IRQ_STATUS, 32'hff);
    env.reg_write(REG_IRQ_ENABLE, 32'h1 << q);
    if (mixed) stress();
    kfec_tb_log::info($sformatf("queue %0d: CQ of %0d entries, COAL_COUNT %0d, COAL_TIMER 0, %0d jobs",
                                q, sq.cq_size(), coal_count, count));
    env.axi.cqe_response_cycles.delete();
    env.axi.cqe_response_addrs.delete();
    env.irq_rise_cycles.delete();
    for (int unsigned n = 0; n < count; n++) begin
      kfec_tb_job job;
      if (!mixed || rng.chance(50))
        job = env.make_encode(1, 16, 24, KFEC_REF_CRC24A, 0, rng.range(40, 400), 0, rng.range(0, 3),
                              rng.range(1, 32));
      else if (rng.chance(50)) job = turbo_block(rng.range(0, 20), rng.range(40, 600));
      else job = cc_block(rng.range(16, 128), rng.range(16, 400));
      env.submit(q, job, 0);
    end
    env.doorbell(q);

    // INTERRUPT-DRIVEN SOFTWARE
    progress = env.now();
    while (written < count) begin
      int unsigned now_written = entries_written(sq);
      if (now_written != written) begin
        written = now_written;
        progress = env.now();
      end
      if (env.irq_rise_cycles.size() > handled) begin
        handled++;
        take_interrupt(q);
      end else if (env.now() - progress > COALESCE_WATCHDOG) begin
        report_hang(q, count, written, coal_count);
        hung = 1;
        break;
      end else begin
        env.cycles(1);
      end
    end
    env.cycles(2 * IRQ_DELAY_MAX);
    while (env.irq_rise_cycles.size() > handled) begin
      handled++;
      take_interrupt(q);
    end

    // SIGNALS
    kfec_tb_log::info($sformatf("%0d entries written at cycles%s, irq_o rose at%s", written,
                                cycle_list(env.axi.cqe_response_cycles),
                                cycle_list(env.irq_rise_cycles)));
    kfec_tb_log::check(env.irq_rise_cycles.size() == expected_rises, $sformatf(
                       "irq_o rose %0d times for %0d entries into a CQ of room %0d, expected %0d",
                       env.irq_rise_cycles.size(), written, room, expected_rises));
    for (int unsigned k = 0; k < env.irq_rise_cycles.size() && k < expected_rises; k++) begin
      int unsigned fill = (k + 1) * room - 1;
      longint unsigned rise = env.irq_rise_cycles[k];
      if (fill >= env.axi.cqe_response_cycles.size()) begin
        kfec_tb_log::error($sformatf("irq_o rise %0d at cycle %0d before entry %0d was written", k,
                                     rise, fill + 1));
        continue;
      end
      kfec_tb_log::check(rise > env.axi.cqe_response_cycles[fill]
                         && rise <= env.axi.cqe_response_cycles[fill] + IRQ_DELAY_MAX,
                         $sformatf("irq_o rise %0d at cycle %0d, expected within %0d cycles after entry %0d, which leaves the CQ full (written at %0d)",
                                   k, rise, IRQ_DELAY_MAX, fill + 1,
                                   env.axi.cqe_response_cycles[fill]));
    end
    env.reg_read(REG_IRQ_STATUS, value);
    kfec_tb_log::check(value == 0, $sformatf(
                       "IRQ_STATUS %08h after %0d entries, of which the last %0d came after the last full CQ",
                       value, written, written % room));

    // REMAINING ENTRIES, TAKEN BY POLLING
    progress = env.now();
    while (sq.pending.size() != 0 && env.now() - progress < COALESCE_WATCHDOG) begin
      int unsigned taken = sq.completions;
      env.drain(q);
      if (sq.completions != taken) progress = env.now();
      env.cycles(16);
    end
    kfec_tb_log::check(sq.pending.size() == 0, $sformatf(
                       "%0d jobs of queue %0d not completed even with the CQ read by polling",
                       sq.pending.size(), q));
    if (hung)
      kfec_tb_log::info($sformatf("with the CQ read by polling, %0d of %0d jobs completed",
                                  sq.completions - taken_before, count));
    env.check_quiet();

    // The queue goes back to IDLE, so that a later round may set up its rings again.
    env.reg_write(queue_reg(q, Q_CTRL), 32'h0);
    env.wait_state(q, QUEUE_IDLE);
    env.reg_write(REG_IRQ_ENABLE, 32'h0);
    env.reg_write(REG_IRQ_STATUS, 32'hff);
  endtask

  task automatic test_coalesce_cq_full_4();
    run_coalesce_cq_full(rng.range(0, NUM_QUEUES - 1), 2, 4, 5, 0);
  endtask

  task automatic test_coalesce_cq_full_2();
    run_coalesce_cq_full(rng.range(0, NUM_QUEUES - 1), 1, 2, 5, 0);
  endtask

  // One round for each CQ of room 1, 3 and 7, in random order, each with its own count, jobs
  // and memory timing. Each round takes a queue of its own, because a ring set-up leaves the
  // coalescing count of a queue as it was.
  task automatic test_coalesce_cq_full_random();
    int unsigned sizes[$] = '{1, 2, 3};
    int unsigned queues[$] = '{0, 1, 2, 3};
    shuffle(sizes);
    shuffle(queues);
    foreach (sizes[round]) begin
      int unsigned room = (1 << sizes[round]) - 1;
      int unsigned coal_count = rng.range(room + 1, rng.chance(50) ? 2 * room + 1 : 255);
      int unsigned most = (3 * room + 2 > 15) ? 15 : 3 * room + 2;
      run_coalesce_cq_full(queues[round], sizes[round], coal_count, rng.range(room + 1, most), 1);
    end
  endtask

  function void shuffle(ref int unsigned values[$]);
    for (int i = values.size() - 1; i > 0; i--) begin
      int j = int'(rng.range(0, i));
      int unsigned held = values[i];
      values[i] = values[j];
      values[j] = held;
    end
  endfunction

  // DISPATCH
  task automatic run(string name);
    case (name)
      "abort_cb_count_gather": test_abort_cb_count_gather();
      "bus_err_cb_count": test_bus_err_cb_count();
      "abort_cb_count_iterating": test_abort_cb_count_iterating();
      "tx_abort_cb_count": test_tx_abort_cb_count();
      "abort_cb_count_partial": test_abort_cb_count_partial();
      "coalesce_cq_full_4": test_coalesce_cq_full_4();
      "coalesce_cq_full_2": test_coalesce_cq_full_2();
      "coalesce_cq_full_random": test_coalesce_cq_full_random();
      default: super.run(name);
    endcase
  endtask
endclass
