// LOG-MAP AUDIT TESTS
class kfec_tb_audit_logmap_tests extends kfec_tb_logmap_tests;
  localparam bit [31:0] SPEC_TABLE_RESET = 32'h0100_0253;  // interface specification
  localparam real CHANNEL_SCALE = 4.0;  // integer LLR per true LLR
  localparam int unsigned RESERVED_FLAGS_LSB = 6;  // flags[7:6]

  function new(kfec_tb_env env, longint unsigned seed);
    super.new(env, seed);
  endfunction

  // TABLES
  // The reset table by the specification's rule: entry i is the correction at the centre of
  // its bin, and S is the smallest shift whose last entry rounds to zero.
  function bit [31:0] derived_reset_table();
    for (int unsigned shift = 0; shift < 4; shift++) begin
      int unsigned entries[8];
      real width = real'(1 << shift);
      foreach (entries[i]) begin
        real centre = width * real'(i) + (width - 1.0) / 2.0;
        entries[i] = int'(CHANNEL_SCALE * $ln(1.0 + $exp(-centre / CHANNEL_SCALE)));
      end
      if (entries[7] == 0) return table_value(shift, entries);
    end
    kfec_tb_log::error("no shift of the correction rule ends the table at zero");
    return 0;
  endfunction

  function bit [31:0] flat_table(int unsigned shift, int unsigned value);
    int unsigned entries[8];
    foreach (entries[i]) entries[i] = value;
    return table_value(shift, entries);
  endfunction

  // Any entries in any order, not a flat table
  function bit [31:0] any_table(int unsigned shift);
    int unsigned entries[8];
    bit flat;
    do begin
      foreach (entries[i]) entries[i] = rng.range(0, 7);
      flat = 1;
      foreach (entries[i]) if (entries[i] != entries[0]) flat = 0;
    end while (flat);
    return table_value(shift, entries);
  endfunction

  // The job's model, run again with one table register changed
  function kfec_ref_job model_with(kfec_tb_job job, int unsigned index, bit [31:0] value);
    kfec_ref_job other = new();
    bit [31:0] tables[NUM_LOGMAP_TABLES] = env.logmap_tables;
    tables[index] = value;
    foreach (tables[i]) other.set_logmap_table(i, tables[i]);
    other.run(job.desc_bytes, env.mem);
    return other;
  endfunction

  // Output, HARQ regions, code-block decisions and the completion entry apart from sw_tag
  function bit same_outcome(kfec_ref_job first, kfec_ref_job second);
    kfec_ref_bytes_t first_cqe = first.cqe.to_bytes(0, 0);
    kfec_ref_bytes_t second_cqe = second.cqe.to_bytes(0, 0);
    if (first.out_bytes != second.out_bytes || first.harq_out_bytes != second.harq_out_bytes)
      return 0;
    if (first.block_decisions.size() != second.block_decisions.size()) return 0;
    foreach (first.block_decisions[r])
    if (first.block_decisions[r] != second.block_decisions[r]) return 0;
    for (int i = 4; i < 16; i++) if (first_cqe[i] != second_cqe[i]) return 0;
    return 1;
  endfunction

  // Sets flag bits that the job's opcode ignores. The model has already run on the
  // descriptor without them, so the expected outcome stays that of the plain descriptor.
  function void set_ignored_flags(kfec_tb_job job, int unsigned bits);
    job.desc.flags = job.desc.flags | bits;
    job.desc_bytes[1] = job.desc_bytes[1] | 8'(bits);
  endfunction

  // IGNORED FLAG BITS
  // flags[7:6] on every opcode and flags[5:3] on every opcode but turbo decode are ignored,
  // and no value of them fails a descriptor. Turbo decode jobs of both modes carry a table
  // select, and each register holds its own table, so a misread mode or select shows.
  task automatic test_audit_logmap_flags();
    bit [31:0] tables[NUM_LOGMAP_TABLES];
    int unsigned telling = 0;
    int unsigned turbo_decodes = 0;
    env.setup(4, 4, 4);
    stress(1, 1);
    write_four_tables(tables);
    env.start_service(rng.chance(50));
    for (int unsigned n = 0; n < 28; n++) begin
      int unsigned  reserved = rng.range(1, 3) << RESERVED_FLAGS_LSB;
      int unsigned  mode_bits = rng.range(1, 7) << FLAG_LOGMAP;
      kfec_tb_job   job;
      kfec_ref_desc d;
      case (n % 4)
        0: begin
          job = turbo_block(rng.range(0, 120));
          set_ignored_flags(job, reserved | mode_bits);
        end
        1: begin
          job = cc_block(rng.range(16, 512));
          set_ignored_flags(job, reserved | mode_bits);
        end
        2: begin
          int unsigned k = rng.range(40, 512);
          d   = cc_desc(k, 16, KFEC_REF_CRC16, rng.range(k, 3 * k + 40), rng.range(1, 32));
          job = env.decode_job(d, LLR_CHANNEL, 31, rng.chance(50) ? 1.0 : 3.0);
          set_ignored_flags(job, reserved | mode_bits);
        end
        default: begin
          bit logmap = rng.chance(50);
          int unsigned select = rng.range(0, 3) << FLAG_TABLE_LSB;
          int unsigned et_mode = rng.chance(50) ? ET_OFF : ET_CRC;
          int unsigned flags = et_flags(et_mode) | select | (logmap ? LOGMAP_FLAG : 0);
          kfec_ref_job flipped;
          kfec_ref_bytes_t flipped_bytes;
          job = channel_job(k_at(rng.range(0, 70)), flags, rng.range(1, 4), 0.5);
          set_ignored_flags(job, reserved);
          flipped_bytes = job.desc_bytes;
          flipped_bytes[1] = flipped_bytes[1] ^ 8'(LOGMAP_FLAG);
          flipped = new();
          foreach (tables[i]) flipped.set_logmap_table(i, tables[i]);
          flipped.run(flipped_bytes, env.mem);
          if (!same_outcome(flipped, job.model)) telling++;
          turbo_decodes++;
        end
      endcase
      env.submit(rng.range(0, 3), job);
      kfec_tb_log::info($sformatf("flags %02h on %s", job.desc_bytes[1], job.describe()));
    end
    finish();
    kfec_tb_log::info($sformatf(
                      "%0d of %0d turbo decodes would decode differently in the other mode",
                      telling,
                      turbo_decodes
                      ));
    kfec_tb_log::check(telling != 0, "no turbo decode job tells the two modes apart");
  endtask

  // TABLES OF EQUAL ENTRIES
  // A table of equal entries adds the same correction to both arguments of every max*, so it
  // decodes exactly as the zero table, which is max-log with the Lsa limit and extrinsic of
  // log-MAP mode. The same LLRs go through the zero table, two flat tables of other values
  // and shifts, an arbitrary table and max-log mode, with every early-termination mode,
  // filler bits and K = 40.
  function kfec_tb_job flat_source();
    int unsigned k = rng.chance(20) ? 40 : k_at(rng.range(0, 70));
    int unsigned filler = rng.chance(40) ? rng.range(1, (k - 25 > 40) ? 40 : k - 25) : 0;
    int unsigned et_mode = rng.range(0, 2);
    int unsigned flags = et_flags(et_mode) | mode_flags(1, 0);
    int unsigned rv = rng.chance(70) ? 0 : rng.range(1, 3);
    int unsigned cols = rng.range(1, 32);
    int unsigned max_iter = (et_mode == ET_OFF) ? rng.range(1, 4) : rng.range(2, 8);
    int unsigned level = rng.range(0, 2);
    real ebn0_db = (level == 0) ? 0.3 : ((level == 1) ? 0.8 : 1.5);
    int unsigned e;
    kfec_ref_desc d;
    if (rv == 3 && rng.chance(50)) e = rng.range(k / 2, k - 1);
    else e = rng.range(k, 3 * k + 12);
    d = turbo_desc(k - 24 - filler, 24, KFEC_REF_CRC24A, 0, e, 0, rv, cols, flags, max_iter);
    return env.decode_job(d, LLR_CHANNEL, 31, ebn0_db);
  endfunction

  // A job on the descriptor and LLR bytes of base, with other flags
  function kfec_tb_job twin_job(kfec_tb_job base, int unsigned flags);
    kfec_ref_desc d = base.desc.copy();
    kfec_ref_bytes_t llr = env.mem.read_bytes(base.input_addr, base.input_len);
    kfec_tb_job job;
    d.flags = flags;
    job = env.prepare(d, 1, llr);
    job.sent = base.sent;
    return job;
  endfunction

  task automatic test_audit_logmap_flat();
    int unsigned sources = 0;
    int unsigned from_any = 0;
    int unsigned from_max_log = 0;
    env.setup(4, 4, 4);
    stress(1, 0);
    env.start_service();
    for (int unsigned round = 0; round < 3; round++) begin
      bit [31:0] tables[NUM_LOGMAP_TABLES];
      int unsigned first = rng.range(1, 7);
      int unsigned second;
      do second = rng.range(1, 7); while (second == first);
      tables[0] = flat_table(rng.range(0, 3), 0);
      tables[1] = flat_table(rng.range(0, 3), first);
      tables[2] = flat_table(rng.range(0, 3), second);
      tables[3] = any_table(rng.range(0, 3));
      foreach (tables[i]) begin
        env.write_logmap_table(i, tables[i]);
        env.reg_expect(REG_LOGMAP0 + 12'(4 * i), tables[i], '1, $sformatf("LOGMAP%0d read back", i
                       ));
      end
      kfec_tb_log::info(
          $sformatf(
          "round %0d: tables %08h %08h %08h %08h", round, tables[0], tables[1], tables[2], tables[3]
          ));
      for (int unsigned n = 0; n < 6; n++) begin
        kfec_tb_job jobs[5];
        int unsigned et_bits;
        jobs[0] = flat_source();
        et_bits = jobs[0].desc.flags & ~32'(LOGMAP_FLAG);
        for (int unsigned t = 1; t < NUM_LOGMAP_TABLES; t++)
        jobs[t] = twin_job(jobs[0], et_bits | mode_flags(1, t));
        jobs[4] = twin_job(jobs[0], et_bits);
        for (int unsigned t = 1; t < 3; t++)
        kfec_tb_log::check(same_outcome(jobs[0].model, jobs[t].model), $sformatf(
                           "the model decodes %s differently with the flat table %08h and the zero table",
                           jobs[0].describe(),
                           tables[t]
                           ));
        if (!same_outcome(jobs[0].model, jobs[3].model)) from_any++;
        if (!same_outcome(jobs[0].model, jobs[4].model)) from_max_log++;
        sources++;
        foreach (jobs[i]) env.submit(rng.range(0, 3), jobs[i]);
      end
      env.wait_done();
    end
    finish();
    kfec_tb_log::info($sformatf(
                      "of %0d LLR sets, %0d decode differently with the arbitrary table and %0d in max-log mode",
                      sources,
                      from_any,
                      from_max_log
                      ));
    kfec_tb_log::check(from_any != 0 && from_max_log != 0,
                       "no LLR set tells the zero table from the arbitrary table and max-log mode");
  endtask

  // TABLE WRITES AFTER SQ_HEAD
  // Once SQ_HEAD has moved past a descriptor, writes to its table register never reach its
  // job, in any of its code blocks. Two max-log blocks of K = 6144 ahead of the job keep the
  // decoder and the loader busy, so its LLRs are read long after SQ_HEAD moves. The register
  // is written at once and again after the job's first LLR read.
  function kfec_tb_job multi_block_job(int unsigned table_index);
    int unsigned  a = rng.range(6200, 6800);
    int unsigned  cols = rng.range(1, 32);
    int unsigned  flags = et_flags(ET_OFF) | mode_flags(1, table_index);
    int unsigned  max_iter = rng.range(2, 3);
    kfec_ref_desc d = turbo_desc(a, 24, KFEC_REF_CRC24A, 0, 0, 0, 0, cols, flags, max_iter);
    d.e1 = rng.range(d.k_plus + 4, 3 * d.k_plus + 12);
    return env.decode_job(d, LLR_CHANNEL, 31, 0.4);
  endfunction

  // A block after the first decodes differently with the other table.
  function bit later_blocks_differ(kfec_tb_job job, kfec_ref_job other);
    for (int unsigned r = 1; r < job.model.block_decisions.size(); r++)
    if (job.model.block_decisions[r] != other.block_decisions[r]) return 1;
    return 0;
  endfunction

  task automatic sq_head_round(bit multi_block, ref int unsigned before_llr_read,
                               ref int unsigned telling);
    int unsigned table_index = rng.range(0, 3);
    bit [31:0] old_table = env.logmap_tables[table_index];
    bit [31:0] new_tables[2];
    kfec_tb_job job;
    kfec_tb_queue sq = env.queues[0];
    longint unsigned start;
    string size;
    string order;
    foreach (new_tables[i])
      do
        new_tables[i] = rng.chance(50) ? random_table(rng.range(0, 3)) : any_table(rng.range(0, 3));
      while (new_tables[i] == old_table || (i == 1 && new_tables[1] == new_tables[0]));

    if (multi_block) begin
      kfec_ref_job other;
      bit found = 0;
      for (int unsigned tries = 0; tries < 6 && !found; tries++) begin
        job   = multi_block_job(table_index);
        other = model_with(job, table_index, new_tables[0]);
        found = later_blocks_differ(job, other);
      end
      if (found) telling++;
    end else begin
      kfec_ref_job other;
      job = telling_job(table_index, old_table, new_tables[0], other);
      if (!same_outcome(job.model, other)) telling++;
    end

    repeat (2) env.submit(0, channel_job(6144, et_flags(ET_OFF), rng.range(1, 2), 2.0), 0);
    env.submit(0, job);
    start = env.now();
    do begin
      env.refresh_sq_head(0);
      if (sq.sq_head_seen != sq.sq_tail) env.cycles(rng.range(1, 40));
    end while (sq.sq_head_seen != sq.sq_tail && env.now() - start < 2_000_000);
    kfec_tb_log::check(sq.sq_head_seen == sq.sq_tail, "SQ_HEAD never passed the log-MAP job");
    env.write_logmap_table(table_index, new_tables[0]);
    if (!llr_read_cycle.exists(job.input_addr)) before_llr_read++;
    size  = pick(multi_block, "two-block", "one-block");
    order = pick(llr_read_cycle.exists(job.input_addr), "after", "before");
    kfec_tb_log::info($sformatf(
                      "%s job: LOGMAP%0d written %0d cycles after the doorbell, %s its first LLR read",
                      size,
                      table_index,
                      env.now() - start,
                      order
                      ));
    while (!llr_read_cycle.exists(job.input_addr) && !job.done) env.cycles(1);
    env.cycles(rng.range(0, 3000));
    env.write_logmap_table(table_index, new_tables[1]);
    env.wait_done(1_000_000);
  endtask

  // TABLE ROTATION UNDER TRAFFIC
  // Software writes a table register only while no descriptor that SQ_HEAD has not passed
  // selects it, and then submits jobs that select it. Jobs past SQ_HEAD keep the table they
  // were read with.
  task automatic forget_read(ref kfec_tb_job selecting[NUM_LOGMAP_TABLES][$]);
    bit polled[NUM_QUEUES];
    foreach (selecting[t])
      for (int i = selecting[t].size() - 1; i >= 0; i--) begin
        kfec_tb_job   job = selecting[t][i];
        kfec_tb_queue sq = env.queues[job.queue];
        int unsigned  mask = sq.sq_size() - 1;
        if (!polled[job.queue]) begin
          env.refresh_sq_head(job.queue);
          polled[job.queue] = 1;
        end
        if (job.done || ((job.sq_index - sq.sq_head_seen) & mask) >=
          ((sq.sq_tail - sq.sq_head_seen) & mask))
          selecting[t].delete(i);
      end
  endtask

  task automatic rotation_job(ref kfec_tb_job selecting[NUM_LOGMAP_TABLES][$]);
    int unsigned q = rng.range(0, 3);
    int unsigned kind = rng.range(0, 5);
    int unsigned t = rng.range(0, 3);
    int unsigned et_mode = rng.range(0, 2);
    int unsigned flags = et_flags(et_mode) | mode_flags(1, t);
    int unsigned k = k_at(rng.range(10, 60));
    int unsigned max_iter = (et_mode == ET_OFF) ? rng.range(1, 3) : rng.range(2, 6);
    if (kind < 3) begin
      kfec_tb_job job = channel_job(k, flags, max_iter, 0.4);
      env.submit(q, job);
      selecting[t].push_back(job);
    end else if (kind == 3) begin
      env.submit(q, channel_job(k_at(rng.range(100, 187)), et_flags(ET_OFF), 1, 2.0));
    end else begin
      env.submit(q, cc_block(rng.range(16, 512)));
    end
  endtask

  task automatic rotation(ref int unsigned writes, ref int unsigned met);
    kfec_tb_job selecting[NUM_LOGMAP_TABLES][$];
    for (int unsigned step = 0; step < 40; step++) begin
      int unsigned free[$];
      forget_read(selecting);
      foreach (selecting[t]) if (selecting[t].size() == 0) free.push_back(t);
      if (free.size() != 0 && rng.chance(60)) begin
        int unsigned t = free[rng.range(0, free.size()-1)];
        bit [31:0] value;
        do
        value = rng.chance(50) ? random_table(rng.range(0, 3)) : any_table(rng.range(0, 3));
        while (value == env.logmap_tables[t]);
        foreach (env.live[i]) begin
          kfec_tb_job job = env.live[i];
          if (job.done || !job.desc.logmap() || job.desc.table_select() != t) continue;
          if (!same_outcome(job.model, model_with(job, t, value))) met++;
        end
        env.write_logmap_table(t, value);
        writes++;
      end
      repeat (rng.range(1, 3)) rotation_job(selecting);
      env.cycles(rng.range(0, 4000));
    end
  endtask

  task automatic test_audit_logmap_sq_head();
    int unsigned before_llr_read = 0;
    int unsigned telling = 0;
    int unsigned writes = 0;
    int unsigned met = 0;
    bit [31:0] tables[NUM_LOGMAP_TABLES];
    env.wait_limit = 1_000_000;
    env.setup(4, 3, 3);
    stress(1, 0);
    write_four_tables(tables);
    watching = 1;
    fork
      watch_ports();
    join_none
    env.start_service();
    for (int unsigned round = 0; round < 4; round++)
      sq_head_round(round % 2 == 1, before_llr_read, telling);
    kfec_tb_log::info($sformatf(
                      "SQ_HEAD rounds: %0d of 4 first writes before the job's first LLR read, %0d of 4 jobs tell the tables apart",
                      before_llr_read,
                      telling
                      ));
    kfec_tb_log::check(before_llr_read != 0 && telling == 4, $sformatf(
                       "the SQ_HEAD rounds gave %0d writes before an LLR read and %0d telling jobs",
                       before_llr_read,
                       telling
                       ));

    rotation(writes, met);
    finish();
    watching = 0;
    kfec_tb_log::info($sformatf(
                      "rotation: %0d table writes, %0d times over a job past SQ_HEAD that the new table would change",
                      writes,
                      met
                      ));
    kfec_tb_log::check(met != 0, "no table write of the rotation met a job that it would change");
  endtask

  // TABLE REGISTERS AT THE PORT
  // The reset value follows the specification's rule. bvalid of a table write is first high
  // two cycles after the later of its AW and W handshakes, whichever comes first, and the
  // write takes effect. A read accepted with a write returns the old table. The tables stay
  // through a Q-channel stop with the clock held, a table write waiting through the stop
  // completes after the exit, and one in the first cycle after an exit is taken. Jobs on
  // every register then decode with the tables written.
  task automatic split_write(bit [11:0] addr, bit [31:0] data, int aw_lead,
                             output longint unsigned aw_cycle, output longint unsigned w_cycle,
                             output longint unsigned b_cycle, output bit [1:0] resp);
    bit aw_done = 0;
    bit w_done = 0;
    int unsigned edges = 0;
    aw_cycle = 0;
    w_cycle = 0;
    b_cycle = 0;
    resp = AXI_RESP_DECERR;
    env.regs.write_lock.get(1);
    @(negedge env.vsys.clk_i);
    env.vaxil.awaddr  = addr;
    env.vaxil.awprot  = 3'b000;
    env.vaxil.wdata   = data;
    env.vaxil.wstrb   = 4'hf;
    env.vaxil.bready  = 1'b1;
    env.vaxil.awvalid = aw_lead >= 0;
    env.vaxil.wvalid  = aw_lead <= 0;
    forever begin
      @(posedge env.vsys.clk_i);
      edges++;
      if (!aw_done && env.vaxil.awvalid && env.vaxil.awready) begin
        aw_done  = 1;
        aw_cycle = env.now();
      end
      if (!w_done && env.vaxil.wvalid && env.vaxil.wready) begin
        w_done  = 1;
        w_cycle = env.now();
      end
      if (env.vaxil.bvalid && b_cycle == 0) b_cycle = env.now();
      if (env.vaxil.bvalid && env.vaxil.bready) begin
        resp = env.vaxil.bresp;
        break;
      end
      if (edges > 1000) begin
        kfec_tb_log::error($sformatf("register write %03h not answered", addr));
        break;
      end
      @(negedge env.vsys.clk_i);
      env.vaxil.awvalid = !aw_done && (aw_lead >= 0 || edges >= -aw_lead);
      env.vaxil.wvalid  = !w_done && (aw_lead <= 0 || edges >= aw_lead);
    end
    @(negedge env.vsys.clk_i);
    env.vaxil.awvalid = 1'b0;
    env.vaxil.wvalid  = 1'b0;
    env.vaxil.bready  = 1'b0;
    env.regs.write_lock.put(1);
  endtask

  task automatic check_tables(string when);
    foreach (env.logmap_tables[i])
      env.reg_expect(REG_LOGMAP0 + 12'(4 * i), env.logmap_tables[i], '1, $sformatf(
                     "LOGMAP%0d %s", i, when));
  endtask

  // A stop with a table write presented while the clock is held
  task automatic stop_with_table_write(int unsigned table_index, bit [31:0] value);
    longint unsigned stopped_cycle;
    q_drop(rng.range(1, 3), rng.chance(50));
    kfec_tb_log::check(last_accepted, "idle block denied the request");
    if (!last_accepted) begin
      q_raise();
      return;
    end
    q_hold(rng.range(1, 20));
    stop_clock();
    stopped_cycle = env.vsys.cycle;
    access_done   = 0;
    fork
      raw_write(REG_LOGMAP0 + 12'(4 * table_index), value);
    join_none
    #(env.period * rng.range(5, 40));
    kfec_tb_log::check(!access_done && env.vsys.cycle == stopped_cycle,
                       "table write moved with the clock stopped");
    env.vsys.qreqn = 1'b1;
    #(env.period * rng.range(1, 10));
    start_clock();
    for (int unsigned edges = 0; edges < EDGE_LIMIT && !access_done; edges++) env.cycles(1);
    kfec_tb_log::check(access_done && access_resp == AXI_RESP_OKAY, $sformatf(
                       "table write through the wake-up: %s, response %0d",
                       pick(
                           access_done, "done", "not done"
                       ),
                       access_resp
                       ));
    env.logmap_tables[table_index] = value & LOGMAP_REGISTER_MASK;
    env.cycles(4);
  endtask

  task automatic test_audit_logmap_port();
    bit [31:0] derived = derived_reset_table();
    bit [31:0] tables[NUM_LOGMAP_TABLES];
    int unsigned same_cycle_hits = 0;
    bit [31:0] reset_tables[NUM_LOGMAP_TABLES];
    foreach (reset_tables[i]) reset_tables[i] = SPEC_TABLE_RESET;

    // RESET VALUE BY THE RULE
    kfec_tb_log::check(derived == SPEC_TABLE_RESET, $sformatf(
                       "the correction rule gives %08h, the interface specification %08h",
                       derived,
                       SPEC_TABLE_RESET
                       ));
    for (int unsigned i = 0; i < NUM_LOGMAP_TABLES; i++)
      env.reg_expect(REG_LOGMAP0 + 12'(4 * i), derived, '1, $sformatf("LOGMAP%0d at reset", i));

    // AW AND W APART
    kfec_tb_log::info("table writes with AW from 5 cycles behind W to 5 cycles ahead of it");
    for (int lead = -5; lead <= 5; lead++) begin
      int unsigned index = rng.range(0, 3);
      bit [31:0] value = rng.word32();
      longint unsigned aw_cycle;
      longint unsigned w_cycle;
      longint unsigned b_cycle;
      longint unsigned later;
      bit [1:0] resp;
      split_write(REG_LOGMAP0 + 12'(4 * index), value, lead, aw_cycle, w_cycle, b_cycle, resp);
      later = (aw_cycle > w_cycle) ? aw_cycle : w_cycle;
      kfec_tb_log::check(
          resp == AXI_RESP_OKAY && aw_cycle != 0 && w_cycle != 0 && b_cycle == later + 2, $sformatf(
          "LOGMAP%0d write with AW %0d cycles ahead of W: AW at %0d, W at %0d, bvalid first at %0d, response %0d",
          index,
          lead,
          aw_cycle,
          w_cycle,
          b_cycle,
          resp
          ));
      env.logmap_tables[index] = value & LOGMAP_REGISTER_MASK;
      env.reg_expect(REG_LOGMAP0 + 12'(4 * index), env.logmap_tables[index], '1, $sformatf(
                     "LOGMAP%0d after a split write", index));
    end

    // READ AND WRITE IN ONE CYCLE
    repeat (8) begin
      int unsigned index = rng.range(0, 3);
      bit [11:0] addr = REG_LOGMAP0 + 12'(4 * index);
      bit [31:0] value = rng.word32();
      bit [31:0] read_value;
      bit [1:0] read_resp;
      bit [1:0] write_resp;
      bit same_cycle;
      env.regs.read_write_together(addr, addr, value, read_value, read_resp, write_resp,
                                   same_cycle);
      kfec_tb_log::check(read_resp == AXI_RESP_OKAY && write_resp == AXI_RESP_OKAY,
                         "table read and write together: responses");
      if (same_cycle) begin
        same_cycle_hits++;
        kfec_tb_log::check(read_value == env.logmap_tables[index], $sformatf(
                           "LOGMAP%0d read with a write returns %08h, expected the old %08h",
                           index,
                           read_value,
                           env.logmap_tables[index]
                           ));
      end
      env.logmap_tables[index] = value & LOGMAP_REGISTER_MASK;
    end
    kfec_tb_log::info(
        $sformatf("table read and write accepted in one cycle %0d of 8 times", same_cycle_hits));
    check_tables("after reads and writes together");

    // Q-CHANNEL STOPS
    write_four_tables(tables);
    for (int unsigned round = 0; round < 3; round++) begin
      int unsigned index = rng.range(0, 3);
      bit [31:0] value;
      do value = any_table(rng.range(0, 3)); while (value == SPEC_TABLE_RESET);
      stop_with_table_write(index, value);
      check_tables("after a stop with a table write waiting");
    end
    for (int unsigned round = 0; round < 2; round++) begin
      int unsigned index = rng.range(0, 3);
      bit [31:0] value;
      do value = random_table(rng.range(0, 3)); while (value == SPEC_TABLE_RESET);
      q_cycle(1, rng.range(1, 100), "idle block");
      raw_write(REG_LOGMAP0 + 12'(4 * index), value);
      kfec_tb_log::check(access_resp == AXI_RESP_OKAY, $sformatf(
                         "table write in the first cycle after the exit: response %0d", access_resp
                         ));
      env.logmap_tables[index] = value & LOGMAP_REGISTER_MASK;
      check_tables("after a write in the first cycle after an exit");
    end

    // JOBS ON THE TABLES
    env.setup(2, 3, 3);
    env.start_service();
    for (int unsigned t = 0; t < NUM_LOGMAP_TABLES; t++) begin
      kfec_tb_job job;
      for (int unsigned tries = 0; tries < 10; tries++) begin
        job = channel_job(k_at(rng.range(20, 60)), et_flags(ET_OFF) | mode_flags(1, t), 3, 0.3);
        if (outcome_differs(job, reset_tables)) break;
      end
      kfec_tb_log::check(outcome_differs(job, reset_tables), $sformatf(
                         "no job found whose outcome tells LOGMAP%0d (%08h) from the reset table",
                         t,
                         env.logmap_tables[t]
                         ));
      env.submit(rng.range(0, 1), job);
    end
    finish();
  endtask

  // DISPATCH
  task automatic run(string name);
    case (name)
      "audit_logmap_flags": test_audit_logmap_flags();
      "audit_logmap_flat": test_audit_logmap_flat();
      "audit_logmap_sq_head": test_audit_logmap_sq_head();
      "audit_logmap_port": test_audit_logmap_port();
      default: super.run(name);
    endcase
  endtask
endclass
