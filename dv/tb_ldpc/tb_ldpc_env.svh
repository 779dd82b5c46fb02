// ENVIRONMENT AND TESTS
class tb_env;
  localparam int unsigned THROUGHPUT_BUDGET = 2400;  // cycles per block, copy included
  localparam int unsigned KILL_LIMIT = 3000;  // cycles from a kill to the block's hand-out

  virtual tb_ldpc_if vif;
  tb_settings settings;
  tb_scoreboard scoreboard;
  tb_tables tables;
  tb_loader loader;
  tb_monitor monitor;
  tb_stimulus stimulus;
  string test_name;
  string out_dir;
  int unsigned blocks_plusarg;
  mailbox #(tb_job) jobs;
  int unsigned free_tags[$];
  int unsigned retired;
  int unsigned jobs_fetched;
  bit fetch_idle = 1'b1;
  bit auto_retire = 1'b1;  // retire each job after its last block, as the scheduler does
  tb_code test_codes[$];

  function new(virtual tb_ldpc_if vif);
    kfec_tb_rng seeds;
    this.vif = vif;
    settings = new();
    if (!$value$plusargs("seed=%d", settings.seed)) settings.seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "test_codes";
    if (!$value$plusargs("blocks=%d", blocks_plusarg)) blocks_plusarg = 0;
    if (!$value$plusargs("out_dir=%s", out_dir)) out_dir = "build/test/tb_ldpc";
    void'($value$plusargs("out_stall=%d", settings.out_stall_percent));
    void'($value$plusargs("read_gap=%d", settings.read_gap_percent));
    void'($value$plusargs("release_delay=%d", settings.release_delay_max));
    void'($value$plusargs("record_gap=%d", settings.record_gap_max));
    void'($value$plusargs("write_gap=%d", settings.write_gap_percent));
    seeds = new(settings.seed);
    scoreboard = new();
    scoreboard.seed = settings.seed;
    scoreboard.test_name = test_name;
    tables = new(vif, settings, seeds.fork_seed());
    loader = new(vif, settings, scoreboard, tables, seeds.fork_seed());
    monitor = new(vif, settings, scoreboard, tables, seeds.fork_seed());
    stimulus = new(seeds.fork_seed());
    jobs = new();
    kfec_tb_log::verbose = $test$plusargs("verbose");
  endfunction

  // RESET
  task drive_idle();
    loader.reset();
    monitor.reset();
    tables.reset();
    vif.job_kill <= '0;
    vif.job_retire <= '0;
  endtask

  task reset();
    drive_idle();
    free_tags.delete();
    for (int unsigned t = 0; t < NUM_TAGS; t++) free_tags.push_back(t);
    // A falling edge away from the clock, so the asynchronous reset acts from random state.
    vif.rst_ni = 1'b1;
    #1;
    vif.rst_ni = 1'b0;
    repeat (5) @(posedge vif.clk_i);
    vif.rst_ni <= 1'b1;
    repeat (2) @(posedge vif.clk_i);
  endtask

  // TAGS
  // A tag is taken by a job at its fetch and given back at its retire.
  task take_tag(output bit [TAG_W-1:0] tag);
    int unsigned pick;
    while (free_tags.size() == 0) @(posedge vif.clk_i);
    pick = stimulus.rng.range(0, free_tags.size() - 1);
    tag = TAG_W'(free_tags[pick]);
    free_tags.delete(pick);
  endtask

  task retire(bit [TAG_W-1:0] tag);
    vif.job_retire <= NUM_TAGS'(1) << tag;
    @(posedge vif.clk_i);
    vif.job_retire <= '0;
    tables.release_tag(tag, "retire");
    free_tags.push_back(tag);
    retired++;
  endtask

  task kill_on(bit [TAG_W-1:0] tag);
    vif.job_kill <= vif.job_kill | (NUM_TAGS'(1) << tag);
    @(posedge vif.clk_i);
    tables.release_tag(tag, "kill");
  endtask

  task kill_off(bit [TAG_W-1:0] tag);
    vif.job_kill <= vif.job_kill & ~(NUM_TAGS'(1) << tag);
    @(posedge vif.clk_i);
  endtask

  // FETCH AND RETIRE
  task fetch_run();
    tb_job job;
    forever begin
      bit [TAG_W-1:0] tag;
      int unsigned index;
      jobs.get(job);
      fetch_idle = 1'b0;
      take_tag(tag);
      tables.alloc(tag, index);
      job.bind_buffer(tag, index);
      tables.write(index, job.code.code);
      foreach (job.blocks[i]) void'(loader.blocks.try_put(job.blocks[i]));
      jobs_fetched++;
      fetch_idle = (jobs.num() == 0);
    end
  endtask

  task retire_run();
    tb_block blk;
    forever begin
      scoreboard.finished.get(blk);
      if (!auto_retire) continue;
      repeat (stimulus.rng.range(1, settings.retire_delay_max)) @(posedge vif.clk_i);
      retire(blk.tag);
    end
  endtask

  // Waits until every block queued so far has been checked, with a progress watchdog.
  task drain(int unsigned count);
    scoreboard.last_progress = vif.cycle;
    while (scoreboard.received < count || loader.sent < count) begin
      @(posedge vif.clk_i);
      if (vif.cycle - scoreboard.last_progress > settings.progress_limit) begin
        kfec_tb_log::fatal($sformatf(
                           "watchdog: no decoded block for %0d cycles, %0d of %0d handed out, %0d sent, %0d jobs fetched",
                           settings.progress_limit, monitor.handed_out, count, loader.sent,
                           jobs_fetched));
      end
    end
    while (monitor.held.size() > 0) @(posedge vif.clk_i);
    repeat (settings.retire_delay_max + 10) @(posedge vif.clk_i);
  endtask

  int unsigned queued_blocks;

  function void queue_job(tb_job job);
    foreach (job.blocks[i]) begin
      kfec_tb_log::debug($sformatf("queue %s: model %0d iterations", job.blocks[i].describe(),
                                   job.blocks[i].model.iterations));
    end
    queued_blocks += job.blocks.size();
    void'(jobs.try_put(job));
  endfunction

  // PORT EVENTS
  int unsigned accepts_behind_waiting;  // records accepted while a decoded block waited
  int unsigned records_held_back;  // cycles a record waited while a decoded block waited

  // Marks the start of iteration 1 of each block, the release of its LLR half after the
  // channel copy, with what the output held then.
  task watch_ports();
    forever begin
      @(posedge vif.clk_i);
      if (vif.rst_ni !== 1'b1) continue;
      if (vif.dec_out_valid && !vif.out_dec_ready && vif.ldr_dec_cb_valid) begin
        if (vif.dec_ldr_cb_ready) accepts_behind_waiting++;
        else records_held_back++;
      end
      if (vif.out_dec_hd_release) begin
        foreach (scoreboard.expected[i]) begin
          if (scoreboard.expected[i].start_cycle > 0 &&
              scoreboard.expected[i].copies_out_at_start != 0) begin
            scoreboard.expected[i].released_in_decode = 1'b1;
          end
        end
      end
      if (vif.dec_llr_release) begin
        foreach (scoreboard.expected[i]) begin
          tb_block blk = scoreboard.expected[i];
          if (blk.half == vif.dec_llr_release_half && blk.start_cycle == 0) begin
            blk.start_cycle = vif.cycle;
            blk.copies_out_at_start = monitor.copies_out;
            blk.valid_at_start = vif.dec_out_valid;
            break;
          end
        end
      end
    end
  endtask

  // One job of one block
  function tb_job single(tb_block blk);
    tb_job job = new(blk.code);
    job.add(blk);
    return job;
  endfunction

  function kfec_et_mode_e random_mode();
    int unsigned pick = stimulus.rng.range(0, 2);
    if (pick == 0) return ET_OFF;
    if (pick == 1) return ET_HARD;
    return ET_CRC;
  endfunction

  // Noisy block of a random mode and iteration limit, Eb/N0 around the waterfall
  function tb_block random_block(tb_code entry, int unsigned filler, string label,
                                 kfec_crc_sel_e crc_sel = CRC_SEL_TB);
    kfec_et_mode_e mode = random_mode();
    int unsigned max_iter = stimulus.rng.range(1, 8);
    real ebn0 = 0.5 + 0.25 * real'(stimulus.rng.range(0, 16));
    bit random_values = (entry.enc == null) || stimulus.rng.chance(10);
    if (entry.enc == null && mode == ET_CRC) crc_sel = CRC_SEL_CB;
    return stimulus.make(entry, filler, crc_sel, mode, max_iter, ebn0, label, stimulus.rng.chance(10),
                         random_values);
  endfunction

  // A job of one to three blocks, filler in the first, CB CRCs when more than one
  function tb_job random_job(tb_code entry, string label, int unsigned blocks = 0);
    tb_job job = new(entry);
    int unsigned k = entry.code.k();
    if (blocks == 0) blocks = stimulus.rng.range(1, 3);
    for (int unsigned b = 0; b < blocks; b++) begin
      int unsigned filler = 0;
      if (b == 0 && stimulus.rng.chance(40) && k > 30) begin
        filler = stimulus.rng.range(1, (k - 25 < 63) ? k - 25 : 63);
      end
      job.add(random_block(entry, filler, label, (blocks > 1) ? CRC_SEL_CB : CRC_SEL_TB));
    end
    return job;
  endfunction

  // Draws blocks from ebn0_db upwards until the model's iteration count is in range.
  function tb_block search(tb_code entry, kfec_crc_sel_e crc_sel, kfec_et_mode_e mode,
                           int unsigned max_iter, real ebn0_db, int want_low, int want_high,
                           string label, bit need_pass = 1'b0);
    tb_block blk;
    bit stopped;
    for (int attempt = 0; attempt < 200; attempt++) begin
      blk = stimulus.make(entry, 0, crc_sel, mode, max_iter, ebn0_db + 0.1 * (attempt % 40), label);
      stopped = blk.model.et_crc_pass ||
          (mode == ET_HARD && blk.model.trace_checks_held[blk.model.iterations-1] &&
           blk.model.trace_signs_kept[blk.model.iterations-1]);
      if (blk.model.iterations >= want_low && blk.model.iterations <= want_high &&
          (stopped || !need_pass)) begin
        return blk;
      end
    end
    kfec_tb_log::info($sformatf("%s: no block with %0d to %0d iterations found, using the last",
                                label, want_low, want_high));
    return blk;
  endfunction

  // COMMITTED TEST CODES
  function void load_test_codes();
    string list_path = $sformatf("%s/ldpc_codes_%0d.txt", out_dir, settings.seed);
    string line;
    int fd;
    void'($system({"mkdir -p ", out_dir}));
    void'($system($sformatf("ls dv/tests/cases/ldpc/*.txt > %s 2> /dev/null", list_path)));
    fd = $fopen(list_path, "r");
    if (fd == 0) kfec_tb_log::fatal({"cannot read ", list_path});
    while ($fgets(line, fd) > 0) begin
      kfec_ref_strings_t words = kfec_ref_ldpc_code::words(line);
      kfec_ref_ldpc_code code = new();
      string error;
      if (words.size() != 1) continue;
      if (!code.read_file(words[0], error)) kfec_tb_log::fatal(error);
      if (code.check() != "") kfec_tb_log::fatal({words[0], ": ", code.check()});
      test_codes.push_back(stimulus.add_code(code, 1'b1));
    end
    $fclose(fd);
    if (test_codes.size() == 0) kfec_tb_log::fatal("no test codes in dv/tests/cases/ldpc");
  endfunction

  // The committed code of a shape, else a dual-diagonal one drawn here
  function tb_code code_of_shape(int unsigned z, int unsigned nb, int unsigned mb);
    foreach (test_codes[i]) begin
      kfec_ref_ldpc_code code = test_codes[i].code;
      if (code.z == z && code.nb == nb && code.mb == mb && test_codes[i].enc != null) begin
        return test_codes[i];
      end
    end
    kfec_tb_log::info($sformatf("no committed code with Z=%0d nb=%0d mb=%0d, drawing one", z, nb, mb));
    stimulus.seed_model();
    return stimulus.add_code(kfec_ref_ldpc_code::random_dual_diagonal(z, nb, mb), 1'b1);
  endfunction

  // Block of given channel values
  function tb_block block_of(tb_code entry, int lambda[], kfec_et_mode_e et_mode,
                             int unsigned max_iter, string label);
    tb_block blk = new();
    blk.label = label;
    blk.code = entry;
    blk.crc_sel = CRC_SEL_NONE;
    blk.crc_poly = KFEC_REF_CRC24B;
    blk.et_mode = et_mode;
    blk.max_iter = max_iter;
    blk.lambda = lambda;
    blk.source = "directed LLRs";
    blk.run_model();
    return blk;
  endfunction

  // Blocks whose checks all hold after an iteration in which an APP write changed a sign, so
  // that the zero-syndrome stop must wait. Random channel blocks almost never give one, so
  // they are drawn on a small code with one value per block column and a few exceptions.
  function void sign_only_blocks(ref tb_block list[$], input int unsigned wanted);
    kfec_ref_ldpc_code compact = new();
    tb_code entry;
    int unsigned found = 0;
    compact.name = "Z = 8, five columns";
    compact.z  = 8;
    compact.nb = 5;
    compact.mb = 4;
    compact.add_row('{0, 1, 2}, '{3, 0, 7});
    compact.add_row('{0, 3}, '{1, 5});
    compact.add_row('{1, 4, 0}, '{2, 6, 0});
    compact.add_row('{2, 3, 4, 0}, '{4, 0, 1, 7});
    compact.default_k0();
    entry = stimulus.add_code(compact, 1'b0);
    for (int attempt = 0; attempt < 20000 && found < wanted; attempt++) begin
      int lambda[] = new[compact.n()];
      int column_value[5];
      tb_block blk;
      foreach (column_value[c]) column_value[c] = int'(stimulus.rng.range(0, 63)) - 32;
      foreach (lambda[p]) begin
        lambda[p] = column_value[p/8];
        if (attempt % 2 == 1 && stimulus.rng.chance(25)) lambda[p] = int'(stimulus.rng.range(0, 63)) - 32;
      end
      blk = block_of(entry, lambda, ET_HARD, 8, "checks held while a sign changed");
      for (int t = 0; t + 1 < blk.model.iterations + 1 && t < 8; t++) begin
        if (blk.model.trace_checks_held[t] && !blk.model.trace_signs_kept[t] &&
            t + 1 < int'(blk.max_iter)) begin
          list.push_back(blk);
          found++;
          break;
        end
      end
    end
    kfec_tb_log::check(found == wanted, $sformatf(
                       "%0d of %0d blocks whose checks held while a sign changed", found, wanted));
  endfunction

  // STAGE-2 STALL TABLES
  // Block rows alternate between heavy and light, on nb = 24 over a dual-diagonal parity part.
  // A light row is accumulated while the write-back of the heavy row before it still runs, so
  // the first edge of the next heavy row waits in stage 2 for the hand-over. That row begins
  // with two block columns that neither row before it has, so its second edge waits in stage
  // 1 meanwhile, and then reads the two columns that the light row writes. The parity columns
  // that a light row shares with the heavy row before it come first in that heavy row, so
  // their write-back does not hold the light row back.
  function tb_code stage_two_code(int unsigned z, int unsigned mb, int unsigned heavy_info);
    kfec_ref_ldpc_code code = new();
    int unsigned kb = 24 - mb;
    int unsigned heavy = mb / 2;
    int unsigned x = stimulus.rng.range(1, z - 1);
    int unsigned info[$];
    int unsigned own[][$];  // info columns of each heavy row alone
    code.name = "stage-2 stalls";
    code.z = z;
    code.nb = 24;
    code.mb = mb;

    // OWN COLUMNS OF EACH HEAVY ROW
    // Entry 0 is also read by the light row before it (the last light row takes it from row
    // 0), and entries 1 and 2 lead the heavy row.
    for (int unsigned c = 0; c < kb; c++) info.push_back(c);
    shuffle(info);
    own = new[heavy];
    foreach (info[i]) own[i%heavy].push_back(info[i]);

    for (int unsigned i = 0; i < mb; i++) begin
      kfec_ref_ints_t columns;
      kfec_ref_ints_t shifts;
      if (i % 2 == 0) begin
        int unsigned h = i / 2;
        int unsigned rest[$];
        int unsigned pool[$];
        int unsigned pool_taken = 0;
        if (i == 0) begin
          columns = '{kb + 1, kb};
          shifts = '{0, x};
          rest = own[0];
        end else begin
          columns = '{own[h][1], own[h][2], kb + i + 1, own[h][0], kb + i};
          shifts = '{stimulus.rng.range(0, z - 1), stimulus.rng.range(0, z - 1), 0,
                     stimulus.rng.range(0, z - 1), 0};
          for (int j = 3; j < own[h].size(); j++) rest.push_back(own[h][j]);
        end
        // Other columns, apart from the first three of the next heavy row, which must not be
        // pending when that row and the light row before it are read
        foreach (info[c]) begin
          bit taken = 1'b0;
          foreach (own[h][j]) if (own[h][j] == info[c]) taken = 1'b1;
          for (int j = 0; j < 3; j++) if (own[(h+1)%heavy][j] == info[c]) taken = 1'b1;
          if (!taken) pool.push_back(info[c]);
        end
        shuffle(pool);
        while (own[h].size() + pool_taken < heavy_info && pool.size() > 0) begin
          rest.push_back(pool.pop_front());
          pool_taken++;
        end
        shuffle(rest);
        foreach (rest[j]) begin
          columns.push_back(rest[j]);
          shifts.push_back(stimulus.rng.range(0, z - 1));
        end
      end else if (i == 1) begin
        columns = '{own[1][0], kb + 2, kb, kb + 1};
        shifts = '{stimulus.rng.range(0, z - 1), 0, 0, 0};
      end else if (i == mb - 1) begin
        columns = '{own[0][0], kb, kb + i};
        shifts = '{stimulus.rng.range(0, z - 1), x, 0};
      end else begin
        columns = '{own[(i+1)/2][0], kb + i + 1, kb + i};
        shifts = '{stimulus.rng.range(0, z - 1), 0, 0};
      end
      code.add_row(columns, shifts);
    end
    code.default_k0();
    if (code.check() != "") kfec_tb_log::fatal({code.describe(), ": ", code.check()});
    return stimulus.add_code(code, 1'b1);
  endfunction

  function void shuffle(ref int unsigned list[$]);
    for (int i = list.size() - 1; i > 0; i--) begin
      int unsigned j = stimulus.rng.range(0, i);
      int unsigned swap = list[i];
      list[i] = list[j];
      list[j] = swap;
    end
  endfunction

  // TESTS
  // Every committed code, its own order and shuffled, noisy and random LLRs
  task test_test_codes();
    foreach (test_codes[i]) begin
      tb_code shuffled;
      kfec_tb_log::info($sformatf("code %s", test_codes[i].code.describe()));
      queue_job(random_job(test_codes[i], "test code", 3));
      stimulus.seed_model();
      shuffled = stimulus.add_code(test_codes[i].code.shuffled(), 1'b1);
      queue_job(random_job(shuffled, "test code shuffled", 1));
      queue_job(single(stimulus.make(test_codes[i], 0, CRC_SEL_NONE, ET_OFF, 8, 0.0,
                                     "random LLRs", 1'b0, 1'b1)));
    end
    drain(queued_blocks);
    kfec_tb_log::info($sformatf("%0d committed codes, %0d blocks compared", test_codes.size(),
                                scoreboard.compared_blocks));
    kfec_tb_log::check(scoreboard.blocks_q_saturated > 0 && scoreboard.blocks_app_saturated > 0 &&
                           scoreboard.blocks_capped > 0,
                       "no compared block reached a Q, APP or magnitude limit");
  endtask

  // Random valid tables at random Z, nb, mb and row weights
  task test_random_tables();
    int unsigned count = (blocks_plusarg > 0) ? blocks_plusarg : 30;
    int unsigned shapes = 0;
    for (int unsigned n = 0; n < count; n++) begin
      tb_code entry = stimulus.random_code(n % 2 == 0);
      kfec_tb_log::debug($sformatf("random table %s", entry.code.describe()));
      queue_job(random_job(entry, (n % 2 == 0) ? "random dual-diagonal" : "random any", 0));
      shapes++;
    end
    drain(queued_blocks);
    kfec_tb_log::info($sformatf("%0d random tables, %0d blocks compared", shapes,
                                scoreboard.compared_blocks));
  endtask

  // Table orders: every layer reading a column the layer before writes, and none
  task test_orders();
    tb_code overlap[$];
    tb_code apart[$];
    for (int n = 0; n < 4; n++) begin
      tb_code entry;
      int unsigned z = (n == 0) ? 96 : (n == 1) ? 8 : stimulus.rng.range(8, 96);
      stimulus.seed_model();
      entry = stimulus.add_code(kfec_ref_ldpc_code::random_dual_diagonal(
          z, stimulus.rng.range(4, 12) + 12, 12 - 2 * (n % 4)), 1'b1);
      entry.code.name = "every layer overlaps";
      kfec_tb_log::check(entry.code.overlapping_layers() == entry.code.mb, $sformatf(
                         "%s: %0d of %0d layers overlap", entry.code.describe(),
                         entry.code.overlapping_layers(), entry.code.mb));
      overlap.push_back(entry);
      stimulus.seed_model();
      entry = stimulus.add_code(kfec_ref_ldpc_code::no_overlap(z, stimulus.rng.range(1, 10)), 1'b1);
      kfec_tb_log::check(entry.code.overlapping_layers() == 0, $sformatf(
                         "%s: %0d layers overlap", entry.code.describe(),
                         entry.code.overlapping_layers()));
      apart.push_back(entry);
    end
    foreach (overlap[i]) begin
      queue_job(random_job(overlap[i], "every layer overlaps", 2));
      queue_job(random_job(apart[i], "no layer overlaps", 2));
    end
    drain(queued_blocks);
    kfec_tb_log::info($sformatf("table orders: %0d blocks compared", scoreboard.compared_blocks));
  endtask

  // Early termination off, by CRC (TB and CB) and by zero syndrome, stops at each count
  task test_et_modes();
    tb_code entry = code_of_shape(48, 24, 12);
    tb_code high = code_of_shape(96, 24, 4);
    tb_code short_check = code_of_shape(27, 24, 4);
    tb_block list[$];
    list.push_back(stimulus.make(entry, 0, CRC_SEL_TB, ET_CRC, 8, 0.0, "CRC noiseless", 1'b1));
    list.push_back(stimulus.make(entry, 0, CRC_SEL_NONE, ET_HARD, 8, 0.0, "syndrome noiseless", 1'b1));
    list.push_back(stimulus.make(entry, 0, CRC_SEL_CB, ET_OFF, 3, 0.0, "off with CRC bits", 1'b1));
    list.push_back(stimulus.make(entry, 0, CRC_SEL_TB, ET_HARD, 8, 0.0, "syndrome with CRC bits", 1'b1));
    for (int t = 2; t <= 7; t++) begin
      list.push_back(search(entry, (t % 2 == 0) ? CRC_SEL_TB : CRC_SEL_CB, ET_CRC, 8, 0.6, t, t,
                            $sformatf("CRC stop at %0d", t)));
      list.push_back(search(entry, CRC_SEL_NONE, ET_HARD, 8, 0.6, t, t,
                            $sformatf("syndrome stop at %0d", t)));
    end
    list.push_back(search(entry, CRC_SEL_CB, ET_CRC, 4, -1.0, 4, 4, "CRC never passes"));
    list.push_back(search(entry, CRC_SEL_NONE, ET_HARD, 3, -1.0, 3, 3, "syndrome never holds"));
    list.push_back(search(high, CRC_SEL_TB, ET_CRC, 3, 2.0, 3, 3, "CRC pass at the last iteration",
                          1'b1));
    list.push_back(search(entry, CRC_SEL_CB, ET_CRC, 2, 1.0, 2, 2, "CRC pass at the last iteration",
                          1'b1));
    list.push_back(stimulus.make(entry, 0, CRC_SEL_NONE, ET_CRC, 2, 0.0, "CRC mode without a CRC", 1'b1));

    // A check longer than an iteration: K = 1,920 and 540 at rate 5/6 with four layers
    list.push_back(stimulus.make(high, 0, CRC_SEL_TB, ET_CRC, 8, 0.0, "CRC stop at 1, long check", 1'b1));
    list.push_back(stimulus.make(high, 0, CRC_SEL_CB, ET_CRC, 2, 0.0, "CRC stop at 1 of 2, long check", 1'b1));
    list.push_back(search(high, CRC_SEL_TB, ET_CRC, 8, 3.0, 2, 2, "CRC stop at 2, long check"));
    list.push_back(stimulus.make(short_check, 0, CRC_SEL_CB, ET_CRC, 8, 0.0, "CRC stop at 1, Z = 27", 1'b1));
    list.push_back(search(short_check, CRC_SEL_TB, ET_CRC, 8, 3.5, 1, 1, "CRC stop at 1, Z = 27, noisy"));
    sign_only_blocks(list, 6);

    // Each CRC stop at 1 again with fixed iteration counts, so that a count that differs
    // shows whether the decisions of the first iteration differ too.
    for (int i = list.size() - 1; i >= 0; i--) begin
      if (list[i].et_mode == ET_CRC && list[i].model.iterations == 1 &&
          list[i].model.et_crc_pass) begin
        list.push_back(list[i].variant(ET_OFF, 1, {list[i].label, ", one fixed iteration"}));
        list.push_back(list[i].variant(ET_OFF, 2, {list[i].label, ", two fixed iterations"}));
      end
    end
    foreach (list[i]) queue_job(single(list[i]));
    drain(queued_blocks);
    foreach (list[i]) begin
      kfec_tb_log::info($sformatf("  %s: %0d iterations, et_crc_pass %0d", list[i].describe(),
                                  list[i].model.iterations, list[i].model.et_crc_pass));
    end
  endtask

  // Every iteration limit, with and without a CRC stop
  task test_max_iter();
    tb_code entry = code_of_shape(96, 24, 12);
    for (int unsigned m = 1; m <= 8; m++) begin
      queue_job(single(stimulus.make(entry, 0, CRC_SEL_TB, ET_OFF, m, 1.0, "off")));
      queue_job(single(search(entry, CRC_SEL_TB, ET_CRC, m, 0.8, m, m, "CRC pass at the limit",
                              1'b1)));
      queue_job(single(search(entry, CRC_SEL_NONE, ET_HARD, m, 0.8, m, m,
                              "syndrome stop at the limit", 1'b1)));
      queue_job(single(stimulus.make(entry, 0, CRC_SEL_NONE, ET_HARD, m, 0.4, "syndrome")));
    end
    drain(queued_blocks);
  endtask

  // The smallest and the largest Z
  task test_z_limits();
    int unsigned zs[2] = '{8, 96};
    foreach (zs[i]) begin
      for (int n = 0; n < 4; n++) begin
        tb_code entry = stimulus.random_code(n % 2 == 0, zs[i]);
        queue_job(random_job(entry, $sformatf("Z=%0d", zs[i]), 2));
      end
    end

    // 96 circulants at Z = 96, and four rows of 20 at Z = 8
    for (int n = 0; n < 2; n++) begin
      tb_code entry;
      stimulus.seed_model();
      entry = stimulus.add_code((n == 0) ? kfec_ref_ldpc_code::at_limits(96, 12, 8) :
                                    kfec_ref_ldpc_code::at_limits(8, 4, 20), 1'b0);
      kfec_tb_log::check(entry.code.check() == "", {entry.code.describe(), ": ", entry.code.check()});
      queue_job(random_job(entry, "at the limits", 2));
    end
    drain(queued_blocks);
  endtask

  // K = 1,920 at rate 5/6 in CRC mode, copies held back by the output
  task test_hold_crc();
    tb_code entry = code_of_shape(96, 24, 4);
    int unsigned count = (blocks_plusarg > 0) ? blocks_plusarg : 24;
    settings.release_delay_max = 4000;
    settings.out_stall_percent = 60;
    settings.read_gap_percent = 30;
    settings.record_gap_max = 0;
    kfec_tb_log::check(entry.code.k() == 1920, $sformatf("K=%0d", entry.code.k()));
    for (int unsigned n = 0; n < count; n++) begin
      tb_job job = new(entry);
      int unsigned blocks = (n % 3 == 0) ? 2 : 1;
      for (int unsigned b = 0; b < blocks; b++) begin
        job.add(search(entry, (blocks > 1) ? CRC_SEL_CB : CRC_SEL_TB, ET_CRC, 8, 2.6, 2, 6,
                       "CRC stop, output held"));
      end
      queue_job(job);
    end
    drain(queued_blocks);
    kfec_tb_log::info($sformatf("held copies read again before release: %0d", monitor.rereads));
  endtask

  // Two tables used alternately, then three jobs with different tables back to back
  task test_tables_alternate();
    tb_code a = stimulus.random_code(1'b1);
    tb_code b = stimulus.random_code(1'b1);
    tb_code three[3];
    settings.record_gap_max = 0;
    for (int n = 0; n < 8; n++) queue_job(random_job((n % 2 == 0) ? a : b, "alternate", 1));
    foreach (three[i]) three[i] = stimulus.random_code(i != 1);
    foreach (three[i]) queue_job(random_job(three[i], "three back to back", 2));
    queue_job(random_job(a, "sixteen blocks", C_MAX));
    queue_job(random_job(b, "after sixteen blocks", 1));
    drain(queued_blocks);
    kfec_tb_log::check(tables.grants == 13, $sformatf("%0d table grants for 13 jobs", tables.grants));
  endtask

  // Table lifetime: a buffer freed by the fetch's free, by kill, by retire and by its last
  // block, each reused with another table that must decode right.
  task wait_ready(string what);
    int unsigned waited = 0;
    while (!vif.ldpc_fetch_alloc_ready) begin
      @(posedge vif.clk_i);
      if (++waited > 200) begin
        kfec_tb_log::error($sformatf("no free table buffer %0d cycles after %s", waited, what));
        return;
      end
    end
  endtask

  task hold_both(output bit [TAG_W-1:0] tag_a, output bit [TAG_W-1:0] tag_b,
                 output int unsigned index_a, output int unsigned index_b, input string what);
    tb_code filler_code = stimulus.random_code(1'b0);
    take_tag(tag_a);
    take_tag(tag_b);
    tables.alloc(tag_a, index_a);
    tables.write(index_a, filler_code.code);
    tables.alloc(tag_b, index_b);
    tables.write(index_b, filler_code.code);
    kfec_tb_log::check(index_a != index_b, $sformatf("%s: both grants gave buffer %0d", what,
                                                     index_a));
    repeat (4) @(posedge vif.clk_i);
    kfec_tb_log::check(!vif.ldpc_fetch_alloc_ready, $sformatf(
                       "%s: alloc ready with both buffers held", what));
  endtask

  task reuse_check(string what);
    tb_code entry = stimulus.random_code(1'b1);
    queue_job(random_job(entry, {"reused after ", what}, 2));
    drain(queued_blocks);
  endtask

  task test_table_lifetime();
    bit [TAG_W-1:0] tag_a;
    bit [TAG_W-1:0] tag_b;
    int unsigned index_a;
    int unsigned index_b;
    tb_job job;
    tb_code entry;

    // FREE BY THE FETCH
    hold_both(tag_a, tag_b, index_a, index_b, "fetch free");
    tables.free(index_a);
    wait_ready("a fetch free");
    retire(tag_a);
    reuse_check("a fetch free");
    tables.free(index_b);
    wait_ready("a second fetch free");
    retire(tag_b);

    // FREE BY KILL, NO BLOCK EVER SENT
    hold_both(tag_a, tag_b, index_a, index_b, "kill");
    kill_on(tag_b);
    wait_ready("a kill");
    kill_off(tag_b);
    retire(tag_b);
    reuse_check("a kill");

    // FREE BY RETIRE, NO BLOCK EVER SENT
    take_tag(tag_b);
    tables.alloc(tag_b, index_b);
    tables.write(index_b, stimulus.random_code(1'b0).code);
    repeat (4) @(posedge vif.clk_i);
    kfec_tb_log::check(!vif.ldpc_fetch_alloc_ready, "retire: alloc ready with both buffers held");
    retire(tag_a);
    wait_ready("a retire");
    reuse_check("a retire");
    retire(tag_b);
    wait_ready("a second retire");

    // FREE BY THE LAST BLOCK
    // One buffer held by a job without blocks, so that only the last block can free the other.
    take_tag(tag_a);
    tables.alloc(tag_a, index_a);
    tables.write(index_a, stimulus.random_code(1'b0).code);
    entry = stimulus.random_code(1'b1);
    job = random_job(entry, "frees its buffer", 2);
    auto_retire = 1'b0;
    queue_job(job);
    while (job.blocks[1].out_cycle == 0) @(posedge vif.clk_i);
    wait_ready("the last block");
    drain(queued_blocks);
    auto_retire = 1'b1;
    retire(job.tag);
    reuse_check("the last block");

    // FREE BY KILL WHILE THE BLOCK DECODES, BUFFER REWRITTEN UNDER IT
    entry = code_of_shape(96, 24, 12);
    job = single(stimulus.make(entry, 0, CRC_SEL_NONE, ET_OFF, 8, 1.0, "killed, its buffer reused"));
    job.blocks[0].killed = 1'b1;
    queue_job(job);
    while (loader.sent < queued_blocks) @(posedge vif.clk_i);
    repeat (stimulus.rng.range(30, 400)) @(posedge vif.clk_i);
    job.blocks[0].kill_cycle = vif.cycle;
    kill_on(job.tag);
    wait_ready("a kill in mid-block");
    queue_job(random_job(stimulus.random_code(1'b1), "fetched while a killed block ends", 2));
    while (job.blocks[0].out_cycle == 0) @(posedge vif.clk_i);
    kill_off(job.tag);
    drain(queued_blocks);
    retire(tag_a);
    wait_ready("the end of the lifetime test");
    foreach (tables.frees_seen[why]) kfec_tb_log::info($sformatf("frees by %s: %0d", why,
                                                                tables.frees_seen[why]));
  endtask

  // Kill in mid-block and at acceptance, blocks behind each
  task test_kill();
    tb_code entry = code_of_shape(96, 24, 12);
    tb_job victim;
    tb_job early;
    victim = single(stimulus.make(entry, 0, CRC_SEL_NONE, ET_OFF, 8, 1.0, "killed in mid-block"));
    victim.blocks[0].killed = 1'b1;
    queue_job(victim);
    queue_job(random_job(stimulus.random_code(1'b1), "behind the killed block", 2));
    while (loader.sent < 1) @(posedge vif.clk_i);
    repeat (stimulus.rng.range(200, 1200)) @(posedge vif.clk_i);
    victim.blocks[0].kill_cycle = vif.cycle;
    kill_on(victim.tag);
    while (victim.blocks[0].out_cycle == 0) @(posedge vif.clk_i);
    kill_off(victim.tag);
    kfec_tb_log::check(victim.blocks[0].out_cycle - victim.blocks[0].kill_cycle <= KILL_LIMIT,
                       $sformatf("killed block handed out %0d cycles after the kill",
                                 victim.blocks[0].out_cycle - victim.blocks[0].kill_cycle));
    drain(queued_blocks);

    early = single(stimulus.make(entry, 0, CRC_SEL_TB, ET_CRC, 8, 1.0, "killed at acceptance"));
    early.blocks[0].killed = 1'b1;
    queue_job(early);
    queue_job(random_job(entry, "after the early kill", 1));
    while (loader.sent < queued_blocks - 1) @(posedge vif.clk_i);
    early.blocks[0].kill_cycle = vif.cycle;
    kill_on(early.tag);
    while (early.blocks[0].out_cycle == 0) @(posedge vif.clk_i);
    kill_off(early.tag);
    drain(queued_blocks);
    kfec_tb_log::info($sformatf("kill: %0d killed and handed out, %0d compared",
                                scoreboard.killed_blocks, scoreboard.compared_blocks));
  endtask

  // Kills at random points of blocks in CRC mode with copies held, each followed by a block
  // of another job
  task test_kill_sweep();
    int unsigned count = (blocks_plusarg > 0) ? blocks_plusarg : 12;
    tb_code high = code_of_shape(96, 24, 4);
    tb_code half = code_of_shape(96, 24, 12);
    settings.release_delay_max = 1500;
    settings.out_stall_percent = 40;
    for (int unsigned n = 0; n < count; n++) begin
      tb_code entry = (n % 2 == 0) ? high : half;
      tb_job victim = single(search(entry, CRC_SEL_TB, ET_CRC, 8, (n % 2 == 0) ? 2.6 : 1.2, 3, 8,
                                    "killed"));
      tb_job after = random_job(stimulus.random_code(1'b1), "after a kill", 1);
      longint unsigned delay;
      victim.blocks[0].killed = 1'b1;
      queue_job(victim);
      queue_job(after);
      while (loader.sent < queued_blocks - 1) @(posedge vif.clk_i);
      delay = stimulus.rng.range(0, 900);
      if (n % 3 == 1) begin
        // A job of another path, with no table buffer, killed and retired meanwhile
        bit [TAG_W-1:0] other;
        take_tag(other);
        repeat (delay / 2) @(posedge vif.clk_i);
        kill_on(other);
        repeat (stimulus.rng.range(1, 40)) @(posedge vif.clk_i);
        kill_off(other);
        retire(other);
        delay = delay / 2;
      end
      repeat (delay) @(posedge vif.clk_i);
      victim.blocks[0].kill_cycle = vif.cycle;
      kill_on(victim.tag);
      while (victim.blocks[0].out_cycle == 0) @(posedge vif.clk_i);
      kill_off(victim.tag);
      kfec_tb_log::check(victim.blocks[0].out_cycle - victim.blocks[0].kill_cycle <= KILL_LIMIT,
                         $sformatf("killed block handed out %0d cycles after the kill",
                                   victim.blocks[0].out_cycle - victim.blocks[0].kill_cycle));
      kfec_tb_log::debug($sformatf("kill %0d cycles after acceptance", delay));
      drain(queued_blocks);
    end
  endtask

  // CRC stops after iteration 1 on codes of four layers, whose check outlasts an iteration,
  // with the output's reads at random times
  task test_crc_first();
    int unsigned count = (blocks_plusarg > 0) ? blocks_plusarg : 24;
    tb_code codes[4];
    codes[0] = code_of_shape(96, 24, 4);
    codes[1] = code_of_shape(27, 24, 4);
    codes[2] = code_of_shape(57, 24, 4);
    codes[3] = test_codes[0];
    foreach (test_codes[i]) begin
      if (test_codes[i].code.z == 96 && test_codes[i].code.mb == 4 &&
          test_codes[i] != codes[0]) codes[3] = test_codes[i];
    end
    for (int unsigned n = 0; n < count; n++) begin
      tb_code entry = codes[n%4];
      kfec_crc_sel_e crc_sel = stimulus.rng.chance(50) ? CRC_SEL_TB : CRC_SEL_CB;
      int unsigned max_iter = stimulus.rng.range(2, 8);
      tb_block blk;
      if (n % 3 == 0) blk = stimulus.make(entry, 0, crc_sel, ET_CRC, max_iter, 0.0, "CRC stop at 1", 1'b1);
      else blk = search(entry, crc_sel, ET_CRC, max_iter, 3.0, 1, 1, "CRC stop at 1, noisy");
      queue_job(single(blk));
    end
    drain(queued_blocks);
  endtask

  // A CRC-mode block with filler F, drawn from ebn0_db upwards until the model's CRC passes at
  // an iteration from want_low to want_high.
  function tb_block search_filler(tb_code entry, int unsigned filler, kfec_crc_sel_e crc_sel,
                                  int unsigned max_iter, real ebn0_db, int want_low,
                                  int want_high, string label);
    tb_block blk;
    for (int attempt = 0; attempt < 200; attempt++) begin
      blk = stimulus.make(entry, filler, crc_sel, ET_CRC, max_iter, ebn0_db + 0.1 * (attempt % 40),
                          label);
      if (blk.model.et_crc_pass && blk.model.iterations >= want_low &&
          blk.model.iterations <= want_high) begin
        return blk;
      end
    end
    kfec_tb_log::info($sformatf("%s: no CRC pass at %0d to %0d iterations found, using the last",
                                label, want_low, want_high));
    return blk;
  endfunction

  // CRC early termination with filler of every residue mod 8, as one block with the TB CRC and
  // as the first of two or three blocks with their CB CRC24Bs. The check starts at bit F of
  // the copy, so a filler that is not a multiple of 8 gives it a partial first byte.
  task test_crc_filler();
    tb_code codes[4];
    real ebn0_db[4] = '{1.0, 2.6, 2.6, 1.6};
    int unsigned stops_first[2][8];  // CRC passes after iteration 1, by CB CRC and F mod 8
    int unsigned stops_later[2][8];  // CRC passes after a later iteration
    int unsigned blocks_before = scoreboard.compared_blocks;
    codes[0] = code_of_shape(24, 24, 12);
    codes[1] = code_of_shape(27, 24, 4);
    codes[2] = code_of_shape(96, 24, 4);
    codes[3] = code_of_shape(57, 8, 4);
    for (int unsigned residue = 0; residue < 8; residue++) begin
      for (int unsigned cb = 0; cb < 2; cb++) begin
        kfec_crc_sel_e crc_sel = cb ? CRC_SEL_CB : CRC_SEL_TB;
        for (int unsigned n = 0; n < 4; n++) begin
          int unsigned pick = (residue + cb + n) % 4;
          tb_code entry = codes[pick];
          int unsigned k = entry.code.k();
          int unsigned room = (k - 25 < 63) ? k - 25 : 63;
          int unsigned filler = residue;
          int unsigned max_iter = stimulus.rng.range(3, 8);
          int unsigned blocks = cb ? stimulus.rng.range(2, 3) : 1;
          string label = $sformatf("F mod 8 = %0d, %s", residue, cb ? "CB CRC" : "TB CRC");
          tb_job job = new(entry);
          if (n > 0) filler += 8 * stimulus.rng.range(1, (room - residue) / 8);
          for (int unsigned b = 0; b < blocks; b++) begin
            int unsigned f = (b == 0) ? filler : 0;
            tb_block blk;
            case (n)
              0, 1: blk = stimulus.make(entry, f, crc_sel, ET_CRC, max_iter, 0.0, label, 1'b1);
              2: begin
                blk = search_filler(entry, f, crc_sel, max_iter, ebn0_db[pick], 2, max_iter, label);
              end
              default: begin
                real ebn0 = ebn0_db[pick] + 0.25 * real'(stimulus.rng.range(0, 4));
                blk = stimulus.make(entry, f, crc_sel, ET_CRC, max_iter, ebn0, label);
              end
            endcase
            kfec_tb_log::check(blk.crc_sel == crc_sel && blk.filler == f,
                               $sformatf("%s: built with crc_sel %s F=%0d", blk.describe(),
                                         crc_sel.name(), f));
            if (b == 0 && blk.model.et_crc_pass) begin
              if (blk.model.iterations == 1) stops_first[cb][residue]++;
              else stops_later[cb][residue]++;
            end
            job.add(blk);
          end
          queue_job(job);
        end
      end
    end
    drain(queued_blocks);

    kfec_tb_log::check(scoreboard.compared_blocks - blocks_before == queued_blocks, $sformatf(
                       "%0d of %0d blocks compared", scoreboard.compared_blocks - blocks_before,
                       queued_blocks));
    for (int unsigned cb = 0; cb < 2; cb++) begin
      for (int unsigned residue = 0; residue < 8; residue++) begin
        kfec_tb_log::check(stops_first[cb][residue] > 0 && stops_later[cb][residue] > 0, $sformatf(
                           "%s, F mod 8 = %0d: %0d CRC stops after iteration 1 and %0d later",
                           cb ? "CB CRC" : "TB CRC", residue, stops_first[cb][residue],
                           stops_later[cb][residue]));
        kfec_tb_log::info($sformatf("%s, F mod 8 = %0d: first blocks stopped at 1: %0d, later: %0d",
                                    cb ? "CB CRC" : "TB CRC", residue,
                                    stops_first[cb][residue], stops_later[cb][residue]));
      end
    end
  endtask

  // Reset with a decoded block waiting and in mid-block, then accesses from the first cycle
  task test_reset();
    tb_code entry = code_of_shape(96, 24, 12);
    for (int round = 0; round < 2; round++) begin
      tb_job lost = single(stimulus.make(entry, 0, CRC_SEL_NONE, ET_OFF, 8, 1.0, "lost in reset"));
      tb_block first;
      tb_code first_code = stimulus.random_code(1'b1);
      bit [TAG_W-1:0] tag;
      int unsigned index;
      queue_job(lost);
      while (loader.sent < queued_blocks) @(posedge vif.clk_i);
      if (round == 0) begin
        monitor.hold_ready_low = 1'b1;
        while (!vif.dec_out_valid) @(posedge vif.clk_i);
        repeat (stimulus.rng.range(1, 100)) @(posedge vif.clk_i);
      end else begin
        repeat (stimulus.rng.range(100, 1500)) @(posedge vif.clk_i);
        kfec_tb_log::check(vif.dec_busy, "decoder not busy in mid-block");
      end
      while (monitor.held.size() > 0 || !fetch_idle) @(posedge vif.clk_i);

      // RESET
      tables.checking = 1'b0;
      vif.rst_ni <= 1'b0;
      drive_idle();
      repeat (4) @(posedge vif.clk_i);
      scoreboard.expected.delete();
      monitor.clear();
      tables.clear();
      loader.sent = 0;
      scoreboard.received = 0;
      queued_blocks = 0;
      free_tags.delete();
      for (int unsigned t = 0; t < NUM_TAGS; t++) free_tags.push_back(t);

      // FIRST CYCLE AFTER RESET: AN ALLOC REQUEST AND LLR WRITES
      first = stimulus.make(first_code, 0, CRC_SEL_TB, ET_HARD, 8, 2.0, "from the first cycle after reset");
      first.half = round[0];
      vif.rst_ni <= 1'b1;
      tables.checking = 1'b1;
      fork
        begin
          take_tag(tag);
          tables.alloc(tag, index);
        end
        loader.load(first);
        begin
          @(posedge vif.clk_i);
          kfec_tb_log::check(!vif.dec_busy && !vif.dec_out_valid, $sformatf(
                             "first cycle after reset: busy %b, out valid %b", vif.dec_busy,
                             vif.dec_out_valid));
        end
      join
      kfec_tb_log::check(vif.llr_ldr_rsp.free == 2'b11, $sformatf(
                         "LLR halves after reset: free %b", vif.llr_ldr_rsp.free));
      begin
        tb_job job = new(first_code);
        job.add(first);
        job.bind_buffer(tag, index);
        tables.write(index, first_code.code);
        loader.send(first);
        queued_blocks = 1;
      end
      queue_job(random_job(stimulus.random_code(1'b1), "after reset", 2));
      drain(queued_blocks);
    end
    kfec_tb_log::check(vif.reset_violations == 0, $sformatf(
                       "%0d cycles in reset with a ready or a valid high", vif.reset_violations));
  endtask

  // Decoder time of N = 2,304, rate 1/2, Z = 96, eight fixed iterations, from the record
  // handshake to the output valid
  task test_throughput();
    tb_code entry = code_of_shape(96, 24, 12);
    tb_block list[$];
    longint unsigned longest = 0;
    longint unsigned total = 0;
    int unsigned count = (blocks_plusarg > 0) ? blocks_plusarg : 6;
    settings.one_at_a_time = 1'b1;
    settings.out_stall_percent = 0;
    settings.read_gap_percent = 0;
    settings.release_delay_max = 0;
    settings.record_gap_max = 0;
    for (int unsigned n = 0; n < count; n++) begin
      tb_block blk = stimulus.make(entry, 0, CRC_SEL_TB, ET_OFF, 8, 1.0 + 0.2 * n, "throughput",
                                   1'b0, n % 3 == 2);
      list.push_back(blk);
      queue_job(single(blk));
    end
    drain(queued_blocks);
    foreach (list[i]) begin
      longint unsigned cycles = list[i].valid_cycle - list[i].accept_cycle;
      total += cycles;
      if (cycles > longest) longest = cycles;
      kfec_tb_log::info($sformatf("block %0d: %0d cycles from record to output valid", i, cycles));
    end
    kfec_tb_log::info($sformatf(
                      "FIGURE ldpc_decoder_cycles %0d (longest of %0d blocks, mean %0d), budget %0d",
                      longest, list.size(), total / list.size(), THROUGHPUT_BUDGET));
    kfec_tb_log::check(longest <= THROUGHPUT_BUDGET, $sformatf(
                       "decoder takes %0d cycles per block, above the budget of %0d", longest,
                       THROUGHPUT_BUDGET));
  endtask

  // Back-to-back blocks of the rate-1/2 test code of Z = +z=<Z> (96 unless given) at eight
  // fixed iterations, with no stall or gap, as in the top's LDPC throughput figure. A
  // reduced decoder takes a Z up to its lanes.
  task test_back_to_back();
    int unsigned z = LDPC_Z_MAX;
    int unsigned count = (blocks_plusarg > 0) ? blocks_plusarg : 12;
    tb_code entry;
    tb_block list[$];
    longint unsigned worst = 0;
    void'($value$plusargs("z=%d", z));
    entry = code_of_shape(z, 24, 12);
    settings.out_stall_percent = 0;
    settings.read_gap_percent = 0;
    settings.release_delay_max = 0;
    settings.record_gap_max = 0;
    settings.write_gap_percent = 0;
    for (int unsigned n = 0; n < count; n++) begin
      tb_block blk = stimulus.make(entry, 0, CRC_SEL_TB, ET_OFF, 8, 1.0 + 0.2 * (n % 8), "back to back");
      list.push_back(blk);
      queue_job(single(blk));
    end
    drain(queued_blocks);
    for (int unsigned i = 1; i < list.size(); i++) begin
      longint unsigned interval = list[i].valid_cycle - list[i-1].valid_cycle;
      if (interval > worst) worst = interval;
    end
    kfec_tb_log::info($sformatf("%0d blocks at Z = %0d, worst interval between outputs %0d cycles",
                                list.size(), z, worst));
    kfec_tb_log::check(list.size() > 1 && worst <= THROUGHPUT_BUDGET, $sformatf(
                       "back-to-back blocks %0d cycles apart, above the budget of %0d", worst,
                       THROUGHPUT_BUDGET));
  endtask

  // Heavy backpressure, gaps and late releases
  task test_stall();
    int unsigned count = (blocks_plusarg > 0) ? blocks_plusarg : 16;
    settings.out_stall_percent = 80;
    settings.read_gap_percent = 50;
    settings.release_delay_max = 3000;
    settings.record_gap_max = 1000;
    settings.write_gap_percent = 40;
    settings.retire_delay_max = 400;
    for (int unsigned n = 0; n < count; n++) begin
      tb_code entry = (n % 2 == 0) ? test_codes[stimulus.rng.range(0, test_codes.size() - 1)] :
          stimulus.random_code(n % 4 == 1);
      queue_job(random_job(entry, "stalls", 0));
    end
    drain(queued_blocks);
  endtask

  // CRC-mode blocks on codes whose iteration is shorter than the check of one copy, so that
  // each iteration is drained before the check of the copy before it ends, and its boundary
  // must wait for the verdict. Back to back, with the output's reads at random times and
  // copies held.
  task test_crc_overlap();
    localparam int unsigned HOLDS_MIN = 100;
    localparam int unsigned SHOWN_MIN = 24;
    int unsigned count = (blocks_plusarg > 0) ? blocks_plusarg : 48;
    tb_code codes[4];
    real ebn0_db[4] = '{3.0, 3.0, 3.0, 2.6};
    longint unsigned iteration_cycles[4];  // longest iteration seen at the ports
    tb_block stops[$];
    int stop_code[$];
    int unsigned shown = 0;
    int unsigned passes_later = 0;
    int unsigned holds_before;

    // CODES
    // Few block rows of few circulants give a short iteration, and kb Z of up to 1,920 a
    // check of up to 240 cycles. Every block column is still used.
    for (int c = 0; c < 3; c++) begin
      int unsigned z = (c == 0) ? 96 : (c == 1) ? 64 : 40;
      int unsigned mb = (c == 1) ? 6 : 4;
      stimulus.seed_model();
      codes[c] = stimulus.add_code(kfec_ref_ldpc_code::random_dual_diagonal(z, 24, mb, 8), 1'b1);
      codes[c].code.name = "few circulants";
      kfec_tb_log::check(codes[c].code.check() == "" && codes[c].enc != null, $sformatf(
                         "%s: %s", codes[c].code.describe(), codes[c].code.check()));
    end
    codes[3] = code_of_shape(96, 24, 4);

    // ITERATION LENGTH
    // Each block decodes alone with nothing held and early termination off, so its time from
    // the release of its LLR half to its output valid is its iterations and the hand-out.
    foreach (codes[c]) begin
      int unsigned check_cycles = codes[c].code.k() / 8;
      iteration_cycles[c] = 0;
      for (int n = 0; n < 2; n++) begin
        int unsigned max_iter = 4 + 4 * n;
        tb_block blk = stimulus.make(codes[c], 0, CRC_SEL_TB, ET_OFF, max_iter, ebn0_db[c],
                                     "iteration length");
        longint unsigned cycles;
        queue_job(single(blk));
        drain(queued_blocks);
        kfec_tb_log::check(blk.start_cycle > 0 && blk.copies_out_at_start == 0 &&
                           !blk.valid_at_start, $sformatf("%s: not decoded alone",
                                                          blk.describe()));
        cycles = (blk.valid_cycle - blk.start_cycle + max_iter - 1) / max_iter;
        if (cycles > iteration_cycles[c]) iteration_cycles[c] = cycles;
      end
      kfec_tb_log::info($sformatf(
                        "%s: iteration %0d cycles at the ports, CRC check of K=%0d at least %0d",
                        codes[c].code.describe(), iteration_cycles[c], codes[c].code.k(),
                        check_cycles));
      kfec_tb_log::check(iteration_cycles[c] < check_cycles, $sformatf(
                         "%s: iteration of %0d cycles not shorter than a check of %0d",
                         codes[c].code.describe(), iteration_cycles[c], check_cycles));
    end

    // CRC-MODE BLOCKS, BACK TO BACK
    settings.release_delay_max = 600;
    settings.out_stall_percent = 40;
    settings.read_gap_percent = 30;
    settings.record_gap_max = 0;
    holds_before = vif.crc_holds;
    for (int unsigned n = 0; n < count; n++) begin
      int unsigned c = n % 4;
      int unsigned blocks = (n % 5 == 2) ? 2 : 1;
      tb_job job = new(codes[c]);
      for (int unsigned b = 0; b < blocks; b++) begin
        kfec_crc_sel_e crc_sel = (blocks > 1) ? CRC_SEL_CB : CRC_SEL_TB;
        int unsigned max_iter = stimulus.rng.range(3, 8);
        int unsigned filler = (b == 0 && n % 3 == 1) ? stimulus.rng.range(1, 63) : 0;
        tb_block blk;
        case (n % 6)
          0: blk = stimulus.make(codes[c], filler, crc_sel, ET_CRC, max_iter, 0.0, "CRC stop at 1",
                                 1'b1);
          5: blk = stimulus.make(codes[c], filler, crc_sel, ET_CRC, max_iter, ebn0_db[c] - 1.0,
                                 "CRC mode, noisy");
          default: begin
            blk = search(codes[c], crc_sel, ET_CRC, max_iter, ebn0_db[c], 2, max_iter - 1,
                         "CRC stop after 2 or more", 1'b1);
          end
        endcase
        job.add(blk);
        stops.push_back(blk);
        stop_code.push_back(c);
      end
      queue_job(job);
    end
    drain(queued_blocks);

    // CHECKS IN SERIES
    // The check of copy t starts when iteration t ends, and iteration t + 1 may end only
    // after it, so a block of T iterations in CRC mode is handed out no sooner than T whole
    // checks after iteration 1 began, at one byte per cycle.
    foreach (stops[i]) begin
      tb_block blk = stops[i];
      int unsigned t = blk.model.iterations;
      int unsigned k = blk.code.code.k();
      longint unsigned bytes = (k + 7) / 8 - blk.filler / 8;
      longint unsigned length = iteration_cycles[stop_code[i]];
      if (blk.et_mode != ET_CRC || blk.crc_sel == CRC_SEL_NONE) continue;
      if (blk.model.et_crc_pass && t >= 2) passes_later++;
      kfec_tb_log::check(blk.start_cycle > 0 && blk.valid_cycle >= blk.start_cycle + t * bytes,
                         $sformatf("%s: %0d iterations handed out %0d cycles after iteration 1 began, checks of %0d bytes each",
                                   blk.describe(), t, blk.valid_cycle - blk.start_cycle, bytes));
      // Without the wait it could have come after t iterations and one check.
      if (t >= 2 && t * bytes > t * length + bytes) shown++;
    end
    kfec_tb_log::info($sformatf(
                      "%0d CRC-mode blocks, %0d passes after iteration 2 or later, %0d whose hand-out shows the waits; %0d iteration boundaries held by a check (%0d cycles in all)",
                      stops.size(), passes_later, shown, vif.crc_holds - holds_before,
                      vif.crc_hold_cycles));
    kfec_tb_log::check(shown >= SHOWN_MIN && vif.crc_holds - holds_before >= HOLDS_MIN, $sformatf(
                       "%0d blocks whose hand-out shows the waits and %0d boundaries held by a check, at least %0d and %0d wanted",
                       shown, vif.crc_holds - holds_before, SHOWN_MIN, HOLDS_MIN));
  endtask

  // Backpressure from every side at once: long bursts of output ready low, late releases,
  // records back to back, short blocks, tables whose every layer reads a column the layer
  // before writes, tables that stall stage 2 of the layer pipeline while stage 1 holds an
  // edge, and CRC checks that outlast an iteration
  task test_stall_mixed();
    localparam int unsigned HELD_BACK_MIN = 5000;
    localparam int unsigned WAITS_MIN = 30;
    localparam int unsigned OVERLAP_WAITS_MIN = 12;
    localparam int unsigned LONG_CHECKS_MIN = 6;
    localparam int unsigned S2_STALLS_MIN = 150;
    int unsigned count = (blocks_plusarg > 0) ? blocks_plusarg : 40;
    tb_code overlap[$];
    tb_code stalling[$];
    tb_code long_check = code_of_shape(96, 24, 4);
    tb_block mixed[$];
    bit on_overlap[$];
    int unsigned waits = 0;
    int unsigned overlap_waits = 0;
    int unsigned long_checks = 0;
    int unsigned stall_blocks = 0;
    int unsigned s2_stalls_before = vif.s2_stalls;
    int unsigned s2_cycles_before = vif.s2_stall_cycles;
    settings.out_stall_percent = 30;
    settings.ready_burst_percent = 60;
    settings.ready_burst_max = 2500;
    settings.read_gap_percent = 40;
    settings.release_delay_max = 2000;
    settings.record_gap_max = 0;
    settings.write_gap_percent = 5;
    settings.retire_delay_max = 100;
    for (int n = 0; n < 4; n++) begin
      tb_code entry;
      int unsigned z = (n == 0) ? 8 : stimulus.rng.range(8, 32);
      stimulus.seed_model();
      entry = stimulus.add_code(kfec_ref_ldpc_code::random_dual_diagonal(
          z, stimulus.rng.range(4, 12) + 12, 12 - 2 * n), 1'b1);
      entry.code.name = "every layer overlaps";
      overlap.push_back(entry);
    end
    stalling.push_back(stage_two_code(8, 4, 17));
    stalling.push_back(stage_two_code(stimulus.rng.range(8, 32), 6, 14));
    stalling.push_back(stage_two_code(stimulus.rng.range(8, 32), 8, 12));
    stalling.push_back(stage_two_code(stimulus.rng.range(8, 32), 8, 10));
    foreach (stalling[i]) begin
      kfec_tb_log::info($sformatf("stage-2 table %s", stalling[i].code.describe()));
      overlap.push_back(stalling[i]);
    end
    foreach (overlap[i]) begin
      kfec_tb_log::check(overlap[i].code.overlapping_layers() == overlap[i].code.mb, $sformatf(
                         "%s: %0d of %0d layers overlap", overlap[i].code.describe(),
                         overlap[i].code.overlapping_layers(), overlap[i].code.mb));
    end
    for (int unsigned n = 0; n < count; n++) begin
      tb_job job;
      case (n % 5)
        0: begin
          tb_code entry = stalling[(n/5)%stalling.size()];
          job = new(entry);
          for (int b = 0; b < 2; b++) begin
            job.add(stimulus.make(entry, 0, CRC_SEL_CB, random_mode(), stimulus.rng.range(4, 8),
                                  0.5 + 0.25 * real'(stimulus.rng.range(0, 8)),
                                  "mixed stalls, stage 2", 1'b0, stimulus.rng.chance(20)));
          end
        end
        1: job = random_job(overlap[stimulus.rng.range(0, 3)], "mixed stalls", 0);
        2: job = random_job(test_codes[stimulus.rng.range(0, test_codes.size() - 1)], "mixed stalls", 0);
        3: job = random_job(stimulus.random_code(1'b1, stimulus.rng.range(8, 24)), "mixed stalls", 0);
        default: begin
          job = new(long_check);
          job.add(search(long_check, CRC_SEL_TB, ET_CRC, 8, 2.6, 2, 6, "mixed stalls, long check"));
        end
      endcase
      foreach (job.blocks[b]) begin
        mixed.push_back(job.blocks[b]);
        on_overlap.push_back(n % 5 < 2);
        if (n % 5 == 0) stall_blocks++;
      end
      queue_job(job);
    end
    drain(queued_blocks);

    // BACKPRESSURE SEEN AT THE PORTS
    // A block that began while the output held a copy, whose release came only during its
    // decode, had one copy for its first iterations, so its second waited for that release
    // unless its first outlasted it.
    foreach (mixed[i]) begin
      tb_block blk = mixed[i];
      if (blk.released_in_decode && blk.model.iterations >= 2) begin
        waits++;
        if (on_overlap[i]) overlap_waits++;
      end
      if (blk.code == long_check && blk.et_mode == ET_CRC && blk.model.iterations >= 2) long_checks++;
    end
    kfec_tb_log::info($sformatf(
                      "%0d cycles a record waited behind a decoded block, %0d accepted behind one; %0d blocks of two or more iterations began with a copy held and saw it released (%0d on overlapping tables); %0d CRC blocks whose check outlasts an iteration",
                      records_held_back, accepts_behind_waiting, waits, overlap_waits,
                      long_checks));
    kfec_tb_log::info($sformatf(
                      "%0d blocks on the stage-2 tables; stage 2 stalled with an edge in stage 1 %0d times, %0d cycles",
                      stall_blocks, vif.s2_stalls - s2_stalls_before,
                      vif.s2_stall_cycles - s2_cycles_before));
    kfec_tb_log::check(records_held_back >= HELD_BACK_MIN && waits >= WAITS_MIN &&
                           overlap_waits >= OVERLAP_WAITS_MIN && long_checks >= LONG_CHECKS_MIN,
                       $sformatf(
                       "backpressure: %0d, %0d, %0d and %0d, at least %0d, %0d, %0d and %0d wanted",
                       records_held_back, waits, overlap_waits, long_checks, HELD_BACK_MIN,
                       WAITS_MIN, OVERLAP_WAITS_MIN, LONG_CHECKS_MIN));
    kfec_tb_log::check(vif.s2_stalls - s2_stalls_before >= S2_STALLS_MIN, $sformatf(
                       "stage 2 stalled with an edge in stage 1 %0d times, at least %0d wanted",
                       vif.s2_stalls - s2_stalls_before, S2_STALLS_MIN));
  endtask

  task run();
    int unsigned checked_before;
    reset();
    load_test_codes();
    fork
      loader.run();
      monitor.run();
      tables.watch();
      watch_ports();
      fetch_run();
      retire_run();
    join_none
    kfec_tb_log::info($sformatf("test %s, seed %0d", test_name, settings.seed));
    case (test_name)
      "test_codes": test_test_codes();
      "random_tables": test_random_tables();
      "orders": test_orders();
      "et_modes": test_et_modes();
      "max_iter": test_max_iter();
      "z_limits": test_z_limits();
      "hold_crc": test_hold_crc();
      "tables_alternate": test_tables_alternate();
      "table_lifetime": test_table_lifetime();
      "kill": test_kill();
      "kill_sweep": test_kill_sweep();
      "crc_first": test_crc_first();
      "crc_filler": test_crc_filler();
      "reset": test_reset();
      "throughput": test_throughput();
      "back_to_back": test_back_to_back();
      "stall": test_stall();
      "crc_overlap": test_crc_overlap();
      "stall_mixed": test_stall_mixed();
      default: kfec_tb_log::fatal($sformatf("unknown test %s", test_name));
    endcase
    if (scoreboard.expected.size() != 0) begin
      kfec_tb_log::error($sformatf("%0d blocks sent but never handed out",
                                   scoreboard.expected.size()));
    end

    // IDLE AT THE END
    // Every copy is released and every job retired, so the decoder has no work left.
    begin
      int unsigned waited = 0;
      while (vif.dec_busy && waited < 100) begin
        @(posedge vif.clk_i);
        waited++;
      end
      kfec_tb_log::check(!vif.dec_busy, "dec_busy_o still high 100 cycles after the last job retired");
      kfec_tb_log::check(vif.ldpc_fetch_alloc_ready && tables.free_count() == LDPC_NUM_TABLES,
                         "table buffers not both free at the end");
      kfec_tb_log::check(vif.llr_ldr_rsp.free == 2'b11, "an LLR half still claimed at the end");
    end
    begin
      string counts = "";
      foreach (scoreboard.iterations_seen[t]) begin
        counts = {counts, $sformatf(" %0d:%0d", t, scoreboard.iterations_seen[t])};
      end
      kfec_tb_log::info($sformatf("iterations used (count:blocks)%s; %0d CRC stops, %0d syndrome stops",
                                  counts, scoreboard.crc_stops, scoreboard.syndrome_stops));
      kfec_tb_log::info($sformatf(
                        "compared blocks in which the model clamped a Q value: %0d, an APP write: %0d, capped a magnitude at 31: %0d",
                        scoreboard.blocks_q_saturated, scoreboard.blocks_app_saturated,
                        scoreboard.blocks_capped));
      kfec_tb_log::info($sformatf(
                        "iteration boundaries held by a CRC check: %0d (%0d cycles); stage-2 stalls with stage 1 full: %0d (%0d cycles)",
                        vif.crc_holds, vif.crc_hold_cycles, vif.s2_stalls, vif.s2_stall_cycles));
    end
    kfec_tb_log::info($sformatf(
                      "%0d blocks compared (%0d decisions), %0d killed, %0d table grants, %0d retires, %0d checks, %0d errors",
                      scoreboard.compared_blocks, scoreboard.compared_bits,
                      scoreboard.killed_blocks, tables.grants, retired, kfec_tb_log::checks,
                      kfec_tb_log::errors));
    if (scoreboard.beyond_k_ones > 0) begin
      kfec_tb_log::info($sformatf("%0d blocks had ones past K in their last word (not checked)",
                                  scoreboard.beyond_k_ones));
    end
    kfec_tb_log::info($sformatf("LLR halves used: %0d and %0d blocks", loader.half_used[0],
                                loader.half_used[1]));
    if (scoreboard.compared_blocks > 2) begin
      kfec_tb_log::check(loader.half_used[0] > 0 && loader.half_used[1] > 0,
                         "back-to-back blocks did not use both LLR halves");
    end
    if (kfec_tb_log::errors != 0) begin
      $display("TEST FAILED: %0d errors, %0d failure cases", kfec_tb_log::errors,
               scoreboard.failed_blocks);
      $fatal(1, "test failed");
    end
    if (kfec_tb_log::checks == 0 || scoreboard.compared_blocks == 0) begin
      $display("TEST FAILED: nothing was compared");
      $fatal(1, "test failed");
    end
    $display("TEST PASSED");
  endtask
endclass
