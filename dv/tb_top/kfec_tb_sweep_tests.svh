// TRANSMIT JOB START PROBE
// The cover module fills these from the transmit path's job state and kill input.
class kfec_tb_tx_probe;
  static bit [TAG_W-1:0] tag;  // job of the last launch
  static bit launch_seen;
  static bit start_seen;
  static longint unsigned launch_cycle;
  static longint unsigned start_cycle;
  static bit kill_seen[NUM_TAGS];
  static longint unsigned kill_cycle[NUM_TAGS];  // first rise since the last clear
  static int unsigned kills_at_launch;
  static int unsigned kills_at_start;

  static function void clear();
    launch_seen = 0;
    start_seen = 0;
    foreach (kill_seen[t]) kill_seen[t] = 0;
  endfunction

  // Cycles from the launch to the rise of the launched job's kill.
  static function bit kill_offset(output int offset);
    offset = 0;
    if (!launch_seen || !kill_seen[tag]) return 0;
    offset = int'(longint'(kill_cycle[tag]) - longint'(launch_cycle));
    return 1;
  endfunction
endclass

// KILL SWEEP TESTS
class kfec_tb_sweep_tests extends kfec_tb_audit_tests;
  localparam int SWEEP_BEFORE = 4;  // cycles swept before the launch
  localparam int SWEEP_AFTER = 4;  // and after the start
  localparam int unsigned SWEEP_ROUNDS = 8;
  localparam int unsigned MIN_KILL_HITS = 8;

  int abort_lead;  // cycles from the abort write to the kill, as last measured
  int unsigned abort_hits[2][int];  // kills by kind (0 convolutional, 1 turbo) and offset
  int unsigned error_hits[2][int];
  int unsigned statuses[8];
  int unsigned trials;
  int unsigned undispatched;
  int unsigned unlaunched;
  int unsigned preempted;
  int unsigned misses;

  function new(kfec_tb_env env, longint unsigned seed);
    super.new(env, seed);
  endfunction

  // JOBS
  // A one-block encode descriptor, copied for every trial of a round.
  function kfec_ref_desc victim_shape(bit turbo);
    int unsigned l_tb;
    bit [23:0] poly;
    int unsigned k;
    int unsigned b;
    random_crc(l_tb, poly);
    if (turbo) begin
      k = k_at(rng.range(0, 90));
      b = k - rng.range(0, 7);
      if (l_tb >= b) begin
        l_tb = 0;
        poly = 0;
      end
      return kfec_ref_desc_builder::build(KFEC_REF_OP_TURBO_ENC, b - l_tb, l_tb, poly,
                                          rng.range(1, E_MAX), random_e(k, 4000), 0,
                                          rng.range(0, 3), rng.range(1, 32), 0, 1, 0, 0, 0);
    end
    k = rng.range(16, 512);
    if (l_tb >= k) begin
      l_tb = 0;
      poly = 0;
    end
    return kfec_ref_desc_builder::build(KFEC_REF_OP_CC_ENC, k - l_tb, l_tb, poly,
                                        rng.range(1, E_MAX), rng.range(1, 3 * k + 40), 0,
                                        rng.range(0, 3), rng.range(1, 32), 0, 1, 0, 0, 0);
  endfunction

  function kfec_tb_job follower_decode(bit turbo);
    kfec_tb_job job;
    if (turbo) begin
      int unsigned k = k_at(rng.range(0, 20));
      job = env.make_decode(1, k - 24 - rng.range(0, 7), 24, KFEC_REF_CRC24A, 0,
                            rng.range(k + 4, 3 * k + 12), 0, 0, rng.range(1, 32), et_flags(ET_CRC),
                            rng.range(1, 4));
    end else begin
      int unsigned k = rng.range(16, 200);
      int unsigned l_tb = (k > 24 && rng.chance(50)) ? 16 : 0;
      job = env.make_decode(0, k - l_tb, l_tb, KFEC_REF_CRC16, 0, rng.range(3 * k, 3 * k + 50), 0,
                            0, rng.range(1, 32), 0, 1, rng.range(8, 31));
    end
    job.expect_sent = 1;
    return job;
  endfunction

  // A turbo encode, a convolutional encode and a decode after the killed job, each checked
  // against the model as it completes.
  task automatic run_followers(bit turbo_decode);
    kfec_tb_job jobs[$];
    jobs.push_back(turbo_block(rng.range(0, 40), rng.range(40, 1500)));
    jobs.push_back(cc_block(rng.range(16, 512)));
    jobs.push_back(follower_decode(turbo_decode));
    foreach (jobs[i]) env.submit(0, jobs[i], i == jobs.size() - 1);
    env.wait_done();
    foreach (jobs[i])
      kfec_tb_log::check(jobs[i].done && jobs[i].status == KFEC_REF_STATUS_OK, $sformatf(
                         "%s after a kill %s", jobs[i].describe(),
                         jobs[i].done ? {"completed ", status_name(jobs[i].status)}
                                      : "did not complete"));
  endtask

  // Q_ERROR of queue 0 is set exactly for a BUS_ERROR entry. Every bit is cleared after.
  task automatic check_q_error(kfec_tb_job job);
    bit [31:0] value;
    env.reg_read(REG_IRQ_STATUS, value);
    kfec_tb_log::check(value[4] == (job.status == KFEC_REF_STATUS_BUS_ERROR), $sformatf(
                       "IRQ_STATUS %08h after %s completed %s", value, job.describe(),
                       status_name(job.status)));
    env.reg_write(REG_IRQ_STATUS, 32'hff);
  endtask

  function bit read_failed(kfec_tb_job job, int unsigned first_event,
                           output longint unsigned cycle);
    cycle = 0;
    for (int unsigned i = first_event; i < env.axi.error_events.size(); i++) begin
      kfec_axi_error_event hit = env.axi.error_events[i];
      if (!hit.is_write && hit.id == RD_CLIENT_TB && hit.addr + 8 > job.input_addr
          && hit.addr < job.input_addr + job.input_len) begin
        cycle = hit.cycle;
        return 1;
      end
    end
    return 0;
  endfunction

  function string code_name(int kind);
    if (kind == 1) return "turbo";
    return "convolutional";
  endfunction

  function string cycle_text(int offset);
    if (offset < 0) return $sformatf("%0d", offset);
    return $sformatf("+%0d", offset);
  endfunction

  function string histogram(int unsigned hits[int]);
    string text = "";
    foreach (hits[offset]) text = {text, $sformatf(" %s:%0d", cycle_text(offset), hits[offset])};
    return text;
  endfunction

  // TIMING OF ONE JOB
  // Runs a copy of the shape alone and returns its launch, counted from the doorbell, and
  // the cycles from the launch to the start.
  task automatic time_launch(kfec_ref_desc shape, output int launch_at, output int start_gap);
    kfec_tb_job twin = env.prepare(shape.copy());
    longint unsigned doorbell_cycle;
    env.submit(0, twin, 0);
    kfec_tb_tx_probe::clear();
    env.doorbell(0);
    doorbell_cycle = env.now();
    env.wait_done();
    kfec_tb_log::check(twin.done && twin.status == KFEC_REF_STATUS_OK, $sformatf(
                       "%s without a kill %s", twin.describe(),
                       twin.done ? {"completed ", status_name(twin.status)} : "did not complete"));
    if (!kfec_tb_tx_probe::launch_seen || !kfec_tb_tx_probe::start_seen)
      kfec_tb_log::fatal($sformatf("no launch or start cycle seen for %s", twin.describe()));
    launch_at = int'(longint'(kfec_tb_tx_probe::launch_cycle) - longint'(doorbell_cycle));
    start_gap = int'(longint'(kfec_tb_tx_probe::start_cycle)
                     - longint'(kfec_tb_tx_probe::launch_cycle));
  endtask

  // ABORT TRIAL
  // Aborts queue 0 delay cycles after the job's doorbell. With fail_read the job's first
  // TB read also gets an error response, and the job must complete BUS_ERROR exactly when a
  // TB read of it was issued. Reports the kill's offset from the launch, and the cycles from
  // the abort write to the kill when the abort raised it.
  task automatic abort_trial(kfec_ref_desc shape, int delay, bit fail_read, output bit reached,
                             output int offset, output bit lead_valid, output int lead);
    kfec_tb_job victim = env.prepare(shape.copy());
    kfec_axi_watch reads;
    kfec_axi_watch writes;
    int unsigned first_event = env.axi.error_events.size();
    longint unsigned error_cycle;
    longint unsigned abort_cycle;
    longint unsigned kill_cycle;
    bit failed;
    int unsigned expected;

    victim.may_abort = 1;
    victim.abort_group = env.abort_groups++;
    victim.may_bus_error = fail_read;
    reads = env.axi.watch(victim.input_addr, victim.input_addr + victim.input_len);
    writes = env.axi.watch(victim.output_addr, victim.output_addr + victim.output_len);
    if (fail_read)
      env.axi.inject(victim.input_addr, victim.input_addr + victim.input_len, 1, 0,
                     AXI_RESP_SLVERR, RD_CLIENT_TB, 1);

    env.submit(0, victim, 0);
    kfec_tb_tx_probe::clear();
    env.doorbell(0);
    if (delay > 0) env.cycles(delay);
    abort_cycle = env.now();
    env.reg_write(queue_reg(0, Q_CTRL), 32'h2);
    env.wait_state(0, QUEUE_IDLE);

    // The probe is read before the enable, which would launch a job left in the SQ.
    reached = kfec_tb_tx_probe::kill_offset(offset);
    failed = read_failed(victim, first_event, error_cycle);
    kill_cycle = kfec_tb_tx_probe::kill_cycle[kfec_tb_tx_probe::tag];
    lead_valid = reached && (!failed || kill_cycle <= error_cycle);
    lead = int'(longint'(kill_cycle) - longint'(abort_cycle));
    env.axi.clear_error_regions();
    settle_abort(0);
    trials++;

    if (!victim.done) begin
      // The abort came before the dispatch, so the job stays in the SQ and runs after the
      // enable, with the followers.
      undispatched++;
      kfec_tb_log::debug($sformatf("abort %0d cycles after the doorbell came before the dispatch",
                                   delay));
    end else begin
      expected = failed ? KFEC_REF_STATUS_BUS_ERROR : KFEC_REF_STATUS_ABORTED;
      statuses[victim.status & 7]++;
      // A job whose kill was not seen may have issued its entry before the abort, and then
      // completes with its own status, which the scoreboard holds against the model.
      if (reached) kfec_tb_log::check(victim.status == expected, $sformatf(
                         "%s killed at launch %s completed %s, expected %s (TB read error %0d)",
                         victim.describe(), cycle_text(offset),
                         status_name(victim.status), status_name(expected), failed));
      if (victim.status == KFEC_REF_STATUS_BUS_ERROR)
        check_error_regs(0, ERR_KIND_READ, victim.sq_index);
      check_q_error(victim);
      if (!reached) unlaunched++;
    end

    // A job killed by its launch never loads the stages, so it moves no data.
    if (reached && offset <= 0)
      kfec_tb_log::check(reads.reads == 0 && writes.writes == 0, $sformatf(
                         "%s killed at launch %s: %0d TB reads, %0d output writes",
                         victim.describe(), cycle_text(offset), reads.reads, writes.writes));
    env.axi.unwatch(reads);
    env.axi.unwatch(writes);
  endtask

  // BUS ERROR TRIAL
  // The job's first TB read gets an error response after latency cycles, with no abort.
  task automatic bus_error_trial(kfec_ref_desc shape, int unsigned latency, output bit reached,
                                 output int offset);
    kfec_tb_job victim = env.prepare(shape.copy());
    victim.expect_bus_error = 1;
    env.axi.cfg.read_latency_min = latency;
    env.axi.cfg.read_latency_max = latency;
    env.axi.inject(victim.input_addr, victim.input_addr + victim.input_len, 1, 0,
                   AXI_RESP_DECERR, RD_CLIENT_TB, 1);
    env.submit(0, victim, 0);
    kfec_tb_tx_probe::clear();
    env.doorbell(0);
    env.wait_done();
    reached = kfec_tb_tx_probe::kill_offset(offset);
    env.axi.clear_error_regions();
    env.axi.cfg = new();
    trials++;
    statuses[victim.status & 7]++;
    kfec_tb_log::check(victim.done && victim.status == KFEC_REF_STATUS_BUS_ERROR, $sformatf(
                       "%s with a TB read error %s, expected BUS_ERROR", victim.describe(),
                       victim.done ? {"completed ", status_name(victim.status)}
                                   : "did not complete"));
    check_error_regs(0, ERR_KIND_READ, victim.sq_index);
    check_q_error(victim);
  endtask

  // ONE ROUND
  // Times a copy of the shape alone, measures the abort's own latency with an abort well
  // after the start, and then steps the abort one cycle at a time from SWEEP_BEFORE cycles
  // before the one that meets the launch until the kill comes more than SWEEP_AFTER cycles
  // after the start. A kill raised before the job reaches the transmit path shows there
  // only from the hand-over, so every earlier abort gives the same offset before the launch. With fail_read a TB read error can kill the job first, and the
  // offsets after that one cannot be reached by the abort.
  task automatic sweep_round(int unsigned round, int kind, bit fail_read);
    kfec_ref_desc shape = victim_shape(kind == 1);
    bit hits[int];
    int launch_at;
    int start_gap;
    int last;
    int delay;
    int error_offset;
    int unsigned restarts = 0;
    bit early = 0;
    bit reached;
    int offset;
    bit lead_valid;
    int lead;

    time_launch(shape, launch_at, start_gap);
    last = start_gap + SWEEP_AFTER;
    error_offset = last + 1;

    // ABORT LATENCY
    abort_trial(shape, launch_at + last + 4, fail_read, reached, offset, lead_valid, lead);
    run_followers(round % 2 == 0);
    if (lead_valid && offset > 0) abort_lead = lead;
    kfec_tb_log::info($sformatf("round %0d %s: launch %0d cycles after the doorbell, start %0d after it, abort latency %0d",
                                round, code_name(kind), launch_at, start_gap, abort_lead));

    // SWEEP
    delay = launch_at - abort_lead - SWEEP_BEFORE;
    if (delay < 0) delay = 0;
    for (int step = 0; step < SWEEP_BEFORE + last + 8; step++) begin
      abort_trial(shape, delay, fail_read, reached, offset, lead_valid, lead);
      run_followers((round + step) % 2 == 1);
      kfec_tb_log::debug($sformatf("round %0d %s: abort %0d cycles after the doorbell, kill %s",
                                   round, code_name(kind), delay,
                                   reached ? cycle_text(offset) : "not seen"));
      if (reached) begin
        abort_hits[kind][offset]++;
        hits[offset] = 1;
        if (!lead_valid && offset < error_offset) error_offset = offset;
      end
      // The first abort must come before the launch, or the sweep starts again earlier.
      if (step == 0 && reached && offset >= 0 && delay > 0 && restarts < 3) begin
        restarts++;
        step = -1;
        delay = (delay > SWEEP_BEFORE) ? delay - SWEEP_BEFORE : 0;
        continue;
      end
      if (reached && offset > last) break;
      delay++;
    end

    // OFFSETS REACHED
    foreach (hits[o]) if (o < 0) early = 1;
    kfec_tb_log::check(early, $sformatf("round %0d %s: no abort killed the job before its launch",
                                        round, code_name(kind)));
    for (int o = 0; o <= last; o++) begin
      if (o > error_offset) begin
        preempted++;
      end else if (!hits.exists(o)) begin
        misses++;
        kfec_tb_log::error($sformatf("round %0d %s: no abort gave a kill at launch %s", round,
                                     code_name(kind), cycle_text(o)));
      end
    end
  endtask

  // KILL AROUND THE TRANSMIT LAUNCH
  // Odd rounds also fail the job's first TB read, so that the abort meets a bus error.
  task automatic test_tx_kill_sweep();
    env.setup(1, 3, 3);
    for (int unsigned round = 0; round < SWEEP_ROUNDS; round++) begin
      sweep_round(round, 1, round % 2 == 1);
      sweep_round(round, 0, round % 2 == 1);
    end

    // BUS ERROR ON THE FIRST TB READ
    for (int kind = 1; kind >= 0; kind--) begin
      kfec_ref_desc shape = victim_shape(kind == 1);
      for (int unsigned latency = 1; latency <= 4; latency++) begin
        bit reached;
        int offset;
        bus_error_trial(shape, latency, reached, offset);
        if (reached) error_hits[kind][offset]++;
        run_followers(latency % 2 == 0);
      end
    end

    // REPORT
    for (int kind = 1; kind >= 0; kind--) begin
      kfec_tb_log::info($sformatf("%s abort trials, kills by cycle from the launch:%s",
                                  code_name(kind), histogram(abort_hits[kind])));
      kfec_tb_log::info($sformatf("%s bus error trials, kills by cycle from the launch:%s",
                                  code_name(kind), histogram(error_hits[kind])));
    end
    kfec_tb_log::info($sformatf("%0d trials: %0d ABORTED, %0d BUS_ERROR, %0d aborts before the dispatch",
                                trials, statuses[KFEC_REF_STATUS_ABORTED],
                                statuses[KFEC_REF_STATUS_BUS_ERROR], undispatched));
    kfec_tb_log::info($sformatf("%0d jobs done with no launch seen, %0d offsets taken first by the read error, %0d missed",
                                unlaunched, preempted, misses));
    kfec_tb_log::info($sformatf("kill rises in the launch cycle %0d times, in the start cycle %0d times",
                                kfec_tb_tx_probe::kills_at_launch,
                                kfec_tb_tx_probe::kills_at_start));
    kfec_tb_log::check(kfec_tb_tx_probe::kills_at_launch >= MIN_KILL_HITS, $sformatf(
                       "kill rose in the transmit launch cycle %0d times, expected at least %0d",
                       kfec_tb_tx_probe::kills_at_launch, MIN_KILL_HITS));
    kfec_tb_log::check(kfec_tb_tx_probe::kills_at_start >= MIN_KILL_HITS, $sformatf(
                       "kill rose in the transmit start cycle %0d times, expected at least %0d",
                       kfec_tb_tx_probe::kills_at_start, MIN_KILL_HITS));
    env.check_quiet();
  endtask

  // DISPATCH
  task automatic run(string name);
    case (name)
      "tx_kill_sweep": test_tx_kill_sweep();
      default: super.run(name);
    endcase
  endtask
endclass
