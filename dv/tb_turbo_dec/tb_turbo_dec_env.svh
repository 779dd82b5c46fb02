// ENVIRONMENT AND TESTS
class tb_env;
  virtual tb_turbo_dec_if vif;
  tb_settings settings;
  tb_scoreboard scoreboard;
  tb_driver driver;
  tb_monitor monitor;
  tb_stimulus stimulus;
  string test_name;
  int unsigned blocks_plusarg;
  bit sweep;
  bit counting_reads;
  longint unsigned read_last;
  longint unsigned read_starts[$];

  function new(virtual tb_turbo_dec_if vif);
    kfec_tb_rng seeds;
    this.vif = vif;
    settings = new();
    if (!$value$plusargs("seed=%d", settings.seed)) settings.seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "noiseless_all_k";
    if (!$value$plusargs("blocks=%d", blocks_plusarg)) blocks_plusarg = 0;
    sweep = $test$plusargs("sweep");
    void'($value$plusargs("table=%s", settings.table_path));
    void'($value$plusargs("out_stall=%d", settings.out_stall_percent));
    void'($value$plusargs("read_gap=%d", settings.read_gap_percent));
    void'($value$plusargs("release_delay=%d", settings.release_delay_max));
    void'($value$plusargs("record_gap=%d", settings.record_gap_max));
    void'($value$plusargs("write_gap=%d", settings.write_gap_percent));
    void'($value$plusargs("split_parity=%d", settings.split_parity_percent));
    if ($test$plusargs("shuffle")) settings.shuffle_writes = 1'b1;
    if ($test$plusargs("idle_garbage")) settings.idle_garbage = 1'b1;
    if ($test$plusargs("one_at_a_time")) settings.one_at_a_time = 1'b1;
    seeds = new(settings.seed);
    scoreboard = new();
    scoreboard.seed = settings.seed;
    driver = new(vif, settings, scoreboard, seeds.fork_seed());
    monitor = new(vif, settings, scoreboard, seeds.fork_seed());
    stimulus = new(seeds.fork_seed());
    kfec_tb_log::verbose = $test$plusargs("verbose");
    logmap_blocks = new();
  endfunction

  task reset();
    driver.reset();
    monitor.reset();
    vif.job_kill <= '0;
    vif.agen_start <= 1'b0;
    vif.agen_advance <= 1'b0;
    vif.agen_pair_advance <= 1'b0;
    vif.agen_k <= '0;
    vif.agen_f1 <= '0;
    vif.agen_f2 <= '0;
    // A falling edge away from the clock, so the asynchronous reset acts from random state.
    vif.rst_ni = 1'b1;
    #1;
    vif.rst_ni = 1'b0;
    repeat (5) @(posedge vif.clk_i);
    vif.rst_ni <= 1'b1;
    repeat (2) @(posedge vif.clk_i);
  endtask

  // Waits until count blocks in all have been sent and checked, with a progress watchdog.
  task drain(int unsigned count);
    scoreboard.last_progress = vif.cycle;
    while (scoreboard.received < count || driver.sent < count) begin
      @(posedge vif.clk_i);
      if (vif.cycle - scoreboard.last_progress > settings.progress_limit) begin
        kfec_tb_log::fatal($sformatf(
                           "watchdog: no decoded block for %0d cycles, %0d of %0d handed out, %0d sent",
                           settings.progress_limit,
                           monitor.handed_out,
                           count,
                           driver.sent
                           ));
      end
    end
    while (monitor.held.size() > 0) @(posedge vif.clk_i);
    repeat (10) @(posedge vif.clk_i);
  endtask

  function void queue(tb_block blk);
    kfec_tb_log::debug($sformatf(
                       "queue %s: model half_iters=%0d", blk.describe(), blk.model.half_iters));
    void'(driver.blocks.try_put(blk));
  endfunction

  function kfec_et_mode_e random_mode(bit crc_ok);
    int unsigned pick = stimulus.rng.range(0, crc_ok ? 2 : 1);
    if (pick == 0) return ET_OFF;
    if (pick == 1) return ET_HARD;
    return ET_CRC;
  endfunction

  // TESTS
  task test_qpp_invariant();
    int unsigned model_checked = 0;
    int unsigned rtl_checked = 0;
    foreach (kfec_ref_qpp::table_k[i]) begin
      int unsigned k;
      int unsigned f1;
      int unsigned f2;
      kfec_ref_ints_t address;
      stimulus.table_entry(i, k, f1, f2);
      address = kfec_ref_qpp::addresses(k, f1, f2);
      kfec_tb_log::check(kfec_ref_qpp::is_permutation(address), $sformatf(
                         "model: K=%0d f1=%0d f2=%0d not a permutation", k, f1, f2));
      kfec_tb_log::check(kfec_ref_qpp::is_bank_free(address), $sformatf(
                         "model: K=%0d f1=%0d f2=%0d bank conflict", k, f1, f2));
      model_checked++;
    end
    kfec_tb_log::info(
        $sformatf("model: %0d table entries are permutations without bank conflict", model_checked
        ));

    foreach (kfec_ref_qpp::table_k[i]) begin
      int unsigned k;
      int unsigned f1;
      int unsigned f2;
      int seen[$];
      stimulus.table_entry(i, k, f1, f2);
      vif.agen_k <= K_W'(k);
      vif.agen_f1 <= K_W'(f1);
      vif.agen_f2 <= K_W'(f2);
      vif.agen_start <= 1'b1;
      @(posedge vif.clk_i);
      vif.agen_start   <= 1'b0;
      vif.agen_advance <= 1'b0;
      @(posedge vif.clk_i);
      if (i == 0) begin
        kfec_tb_log::check(!vif.agen_valid, $sformatf("agen K=%0d: valid one cycle after start", k
                           ));
      end
      @(posedge vif.clk_i);
      kfec_tb_log::check(vif.agen_valid, $sformatf("agen K=%0d: not valid two cycles after start", k
                         ));
      vif.agen_advance <= stimulus.rng.chance(80);
      while (seen.size() < int'(k)) begin
        @(posedge vif.clk_i);
        if (!vif.agen_valid) begin
          kfec_tb_log::error($sformatf("agen K=%0d: valid dropped at t=%0d", k, seen.size()));
          break;
        end
        if (vif.agen_index != K_W'(kfec_ref_qpp::pi(seen.size(), k, f1, f2))) begin
          kfec_tb_log::error($sformatf(
                             "agen K=%0d f1=%0d f2=%0d: index %0d at t=%0d, expected %0d",
                             k,
                             f1,
                             f2,
                             vif.agen_index,
                             seen.size(),
                             kfec_ref_qpp::pi(
                                 seen.size(), k, f1, f2
                             )
                             ));
          break;
        end
        if (vif.agen_advance) seen.push_back(int'(vif.agen_index));
        vif.agen_advance <= (seen.size() < int'(k)) && stimulus.rng.chance(80);
      end
      vif.agen_advance <= 1'b0;
      @(posedge vif.clk_i);
      kfec_tb_log::check(kfec_ref_qpp::is_permutation(seen), $sformatf(
                         "agen K=%0d: addresses are not a permutation", k));
      kfec_tb_log::check(kfec_ref_qpp::is_bank_free(seen), $sformatf(
                         "agen K=%0d: pi(j) and pi(j+M) collide in a bank", k));
      rtl_checked++;
    end
    kfec_tb_log::info($sformatf(
                      "kfec_qpp_agen: %0d K values, every address against the closed form, permutation and opposite banks at the same offset",
                      rtl_checked
                      ));
    check_pair_generator();
  endtask

  // The pair generator of the decoder against the closed form, for every table entry and
  // for random pairs with f1 odd and f2 even, permutations or not.
  task check_pair_generator();
    int unsigned checked = 0;
    int unsigned entries = kfec_ref_qpp::table_k.size();
    for (int unsigned i = 0; i < entries + 40; i++) begin
      int unsigned k;
      int unsigned f1;
      int unsigned f2;
      int unsigned t = 0;
      int seen[$];
      if (i < entries) begin
        stimulus.table_entry(i, k, f1, f2);
      end else begin
        k  = kfec_ref_qpp::table_k[stimulus.random_table_index()];
        f1 = 2 * stimulus.rng.range(0, k / 2 - 1) + 1;
        f2 = 2 * stimulus.rng.range(0, k / 2 - 1);
      end
      vif.agen_k <= K_W'(k);
      vif.agen_f1 <= K_W'(f1);
      vif.agen_f2 <= K_W'(f2);
      vif.agen_start <= 1'b1;
      vif.agen_pair_advance <= 1'b0;
      @(posedge vif.clk_i);
      vif.agen_start <= 1'b0;
      repeat (4) begin
        @(posedge vif.clk_i);
        kfec_tb_log::check(!vif.agen_pair_valid, $sformatf(
                           "pair agen K=%0d: valid before its setup ended", k));
      end
      @(posedge vif.clk_i);
      kfec_tb_log::check(vif.agen_pair_valid, $sformatf(
                         "pair agen K=%0d: not valid five cycles after start", k));
      vif.agen_pair_advance <= stimulus.rng.chance(80);
      while (t < k) begin
        @(posedge vif.clk_i);
        if (!vif.agen_pair_valid) begin
          kfec_tb_log::error($sformatf("pair agen K=%0d: valid dropped at t=%0d", k, t));
          break;
        end
        if (vif.agen_pair_index[0] != K_W'(kfec_ref_qpp::pi(
                t, k, f1, f2
            )) || vif.agen_pair_index[1] != K_W'(kfec_ref_qpp::pi(
                t + 1, k, f1, f2
            ))) begin
          kfec_tb_log::error($sformatf(
                             "pair agen K=%0d f1=%0d f2=%0d: %0d %0d at t=%0d, expected %0d %0d",
                             k,
                             f1,
                             f2,
                             vif.agen_pair_index[0],
                             vif.agen_pair_index[1],
                             t,
                             kfec_ref_qpp::pi(
                                 t, k, f1, f2
                             ),
                             kfec_ref_qpp::pi(
                                 t + 1, k, f1, f2
                             )
                             ));
          break;
        end
        if (vif.agen_pair_advance) begin
          seen.push_back(int'(vif.agen_pair_index[0]));
          seen.push_back(int'(vif.agen_pair_index[1]));
          t += 2;
        end
        vif.agen_pair_advance <= (t < k) && stimulus.rng.chance(80);
      end
      vif.agen_pair_advance <= 1'b0;
      @(posedge vif.clk_i);
      if (i < entries) begin
        kfec_tb_log::check(kfec_ref_qpp::is_permutation(seen), $sformatf(
                           "pair agen K=%0d: addresses are not a permutation", k));
        kfec_tb_log::check(kfec_ref_qpp::is_bank_free(seen), $sformatf(
                           "pair agen K=%0d: pi(j) and pi(j+M) collide in a bank", k));
      end
      checked++;
    end
    kfec_tb_log::info($sformatf(
                      "pair generator: %0d pairs (every table entry and 40 random), both lanes against the closed form",
                      checked
                      ));
  endtask

  task test_noiseless_all_k();
    int unsigned count = 0;
    foreach (kfec_ref_qpp::table_k[i]) begin
      int unsigned k = kfec_ref_qpp::table_k[i];
      int unsigned pick = stimulus.rng.range(0, 3);
      int unsigned filler = stimulus.rng.chance(
          50
      ) ? stimulus.rng.range(
          1, (k - 25 < 63) ? k - 25 : 63
      ) : 0;
      kfec_crc_sel_e crc_sel = CRC_SEL_NONE;
      kfec_et_mode_e mode = ET_OFF;
      int unsigned max_iter = 1;
      if (blocks_plusarg > 0 && count == blocks_plusarg) break;
      if (pick == 1) begin
        mode = ET_HARD;
        max_iter = 8;
      end else if (pick == 2) begin
        mode = ET_CRC;
        crc_sel = CRC_SEL_CB;
        max_iter = 8;
      end else if (pick == 3) begin
        mode = ET_CRC;
        crc_sel = CRC_SEL_TB;
        max_iter = 8;
      end
      queue(stimulus.make(k, filler, crc_sel, mode, max_iter, 1'b1, 0.0, "noiseless"));
      count++;
    end
    drain(count);
    kfec_tb_log::info(
        $sformatf(
        "noiseless: %0d K values decoded and compared with the model and the data sent", count));
  endtask

  task test_k40();
    int unsigned count = 0;
    real points[] = '{0.0, 1.0, 2.0, 3.0};
    queue(stimulus.make(40, 0, CRC_SEL_NONE, ET_OFF, 8, 1'b1, 0.0, "K=40 noiseless"));
    queue(stimulus.make(40, 15, CRC_SEL_CB, ET_CRC, 8, 1'b1, 0.0, "K=40 filler CRC"));
    queue(stimulus.make(40, 0, CRC_SEL_NONE, ET_HARD, 8, 1'b1, 0.0, "K=40 hard"));
    count = 3;
    for (int n = 0; n < 12; n++) begin
      queue(stimulus.make(
            40,
            (n % 3 == 0) ? 8 : 0,
            CRC_SEL_NONE,
            ET_OFF,
            stimulus.rng.range(
                1, 8
            ),
            1'b0,
            points[n%4],
            "K=40 noisy"
            ));
      count++;
    end
    drain(count);
    kfec_tb_log::info($sformatf("K=40: %0d blocks of one window of 20 per engine compared", count));
  endtask

  task test_k6144();
    queue(stimulus.make(6144, 0, CRC_SEL_NONE, ET_OFF, 2, 1'b1, 0.0, "K=6144 noiseless"));
    queue(stimulus.make(6144, 40, CRC_SEL_NONE, ET_OFF, 3, 1'b0, 0.6, "K=6144 noisy"));
    queue(stimulus.make(6144, 0, CRC_SEL_CB, ET_CRC, 4, 1'b0, 0.9, "K=6144 CRC"));
    drain(3);
    kfec_tb_log::info("K=6144: 3 blocks compared");
  endtask

  // Draws noisy blocks from ebn0_db upwards until the model's half-iteration count is in
  // the range wanted.
  function tb_block search(int unsigned k, kfec_crc_sel_e crc_sel, kfec_et_mode_e mode,
                           int unsigned max_iter, real ebn0_db, int want_low, int want_high,
                           string label);
    tb_block blk;
    for (int attempt = 0; attempt < 60; attempt++) begin
      blk =
          stimulus.make(k, 0, crc_sel, mode, max_iter, 1'b0, ebn0_db + 0.1 * (attempt % 20), label);
      if (blk.model.half_iters >= want_low && blk.model.half_iters <= want_high) return blk;
    end
    kfec_tb_log::info($sformatf(
                      "%s: no block with %0d to %0d half-iterations found, using the last",
                      label,
                      want_low,
                      want_high
                      ));
    return blk;
  endfunction

  task test_et_modes();
    tb_block list[$];
    int unsigned seen[int];
    list.push_back(stimulus.make(1024, 0, CRC_SEL_CB, ET_CRC, 8, 1'b1, 0.0, "CRC stop at h=1"));
    list.push_back(
        stimulus.make(
        1024, 0, CRC_SEL_NONE, ET_HARD, 8, 1'b1, 0.0, "unchanged decisions, stop after iteration 2"
        ));
    list.push_back(stimulus.make(1024, 0, CRC_SEL_CB, ET_OFF, 3, 1'b1, 0.0, "off with CRC bits"));
    list.push_back(search(1024, CRC_SEL_TB, ET_CRC, 8, 0.7, 2, 8, "TB CRC stop after h>1"));
    list.push_back(search(512, CRC_SEL_CB, ET_CRC, 8, 0.9, 3, 3, "CRC stop at odd h>1"));
    list.push_back(search(512, CRC_SEL_CB, ET_CRC, 8, 0.9, 2, 2, "CRC stop at h=2"));
    list.push_back(search(512, CRC_SEL_CB, ET_CRC, 2, -1.0, 4, 4, "CRC never passes"));
    list.push_back(search(
                   512, CRC_SEL_NONE, ET_HARD, 8, 0.6, 6, 14, "unchanged decisions, late stop"));
    list.push_back(search(512, CRC_SEL_NONE, ET_HARD, 3, -0.5, 6, 6, "unchanged decisions, no stop"
                   ));
    list.push_back(stimulus.make(
                   512, 0, CRC_SEL_TB, ET_HARD, 8, 1'b1, 0.0, "hard mode with TB CRC bits"));
    list.push_back(stimulus.make(40, 0, CRC_SEL_NONE, ET_HARD, 2, 1'b1, 0.0, "hard mode, max_iter 2"
                   ));
    list.push_back(stimulus.make(40, 0, CRC_SEL_CB, ET_CRC, 1, 1'b1, 0.0, "CRC mode, max_iter 1"));

    // Forward, then the modes switched again in reverse order.
    foreach (list[i]) begin
      queue(list[i]);
      seen[list[i].model.half_iters] = 1;
    end
    for (int i = list.size() - 1; i >= 0; i--) begin
      tb_block again = stimulus.make(
          list[i].k,
          list[i].filler,
          list[i].crc_sel,
          list[i].et_mode,
          list[i].max_iter,
          list[i].noiseless,
          list[i].ebn0_db,
          {
            list[i].label, ", again"
          }
      );
      queue(again);
      seen[again.model.half_iters] = 1;
    end
    drain(2 * list.size());
    foreach (list[i]) begin
      kfec_tb_log::info($sformatf(
                        "  %s: half_iters=%0d et_crc_pass=%0d",
                        list[i].describe(),
                        list[i].model.half_iters,
                        list[i].model.et_crc_pass
                        ));
    end
    kfec_tb_log::check(list[1].model.half_iters == 4,
                       "unchanged-decision block did not stop after iteration 2 in the model");
    kfec_tb_log::check(list[0].model.half_iters == 1 && list[0].model.et_crc_pass,
                       "noiseless CRC block did not stop at h=1 in the model");
    kfec_tb_log::info($sformatf(
                      "early termination: %0d blocks, %0d distinct half-iteration counts",
                      2 * list.size(),
                      seen.num()
                      ));
  endtask

  task test_noisy_random();
    int unsigned count = (blocks_plusarg > 0) ? blocks_plusarg : (sweep ? 400 : 16);
    real points[] = '{0.3, 0.8, 1.2, 2.0};
    for (int n = 0; n < int'(count); n++) begin
      int unsigned k = kfec_ref_qpp::table_k[stimulus.random_table_index()];
      kfec_et_mode_e mode = random_mode(1'b1);
      kfec_crc_sel_e crc_sel = (mode == ET_CRC) ? (stimulus.rng.chance(
          50
      ) ? CRC_SEL_CB : CRC_SEL_TB) : CRC_SEL_NONE;
      int unsigned max_iter = (mode == ET_OFF) ? stimulus.rng.range(
          1, 4
      ) : stimulus.rng.range(
          1, 8
      );
      int unsigned filler = stimulus.rng.chance(
          25
      ) ? stimulus.rng.range(
          1, (k - 25 < 63) ? k - 25 : 63
      ) : 0;
      queue(stimulus.make(k, filler, crc_sel, mode, max_iter, 1'b0, points[n%4], "noisy"));
    end
    drain(count);
    kfec_tb_log::info($sformatf("noisy: %0d blocks compared decision by decision", count));
  endtask

  // Copy 2 is the output of max_iter 1, so it shows every write address of the
  // interleaved half directly.
  task test_window5();
    tb_block list[2];
    int unsigned m = 3072;
    list[0] = stimulus.make(6144, 0, CRC_SEL_NONE, ET_OFF, 1, 1'b0, -1.0,
                            "window 5 of the interleaved half");
    list[1] =
        stimulus.make(6144, 0, CRC_SEL_NONE, ET_OFF, 2, 1'b0, -0.5, "window 5, second iteration");
    queue(list[0]);
    queue(list[1]);
    drain(2);
    foreach (list[b]) begin
      tb_block blk = list[b];
      int h = 2 * blk.max_iter;
      int windows = (m + 31) / 32;
      if (blk.seen_words.size() * HD_WORD_W < blk.k) begin
        kfec_tb_log::error($sformatf("%s: copy not read", blk.describe()));
        continue;
      end
      for (int e = 0; e < 2; e++) begin
        for (int w = 0; w < windows; w++) begin
          int differ = 0;
          int ones = 0;
          for (int t = 32 * w; t < 32 * w + 32 && t < int'(m); t++) begin
            int j = e * int'(m) + t;
            int position = int'(kfec_ref_qpp::pi(j, blk.k, blk.f1, blk.f2));
            bit want = blk.model.trace_decision[h-1][position];
            bit seen = blk.seen_words[position/HD_WORD_W][position%HD_WORD_W];
            if (seen != want) differ++;
            ones += want;
          end
          if (w >= 4 && w <= 6 || differ != 0) begin
            kfec_tb_log::info($sformatf(
                              "h=%0d engine %0d window %0d: %0d of 32 decisions at pi(j) differ from the trace (%0d ones)",
                              h,
                              e,
                              w,
                              differ,
                              ones
                              ));
          end
          kfec_tb_log::check(
              differ == 0, $sformatf(
              "h=%0d engine %0d window %0d: %0d decisions written at pi(j) differ", h, e, w, differ
              ));
        end
      end
    end
    kfec_tb_log::info(
        "window 5: decisions of the last interleaved half checked window by window at pi(j) against the model trace");
  endtask

  // One block described by plusargs, for reproducing a failure case.
  task test_single();
    int unsigned k = 40;
    int unsigned filler = 0;
    int unsigned max_iter = 1;
    int unsigned repeat_count = 1;
    string mode_text = "off";
    string crc_text = "none";
    string ebn0_text;
    real ebn0 = 0.0;
    bit noiseless = 1'b1;
    kfec_et_mode_e mode;
    kfec_crc_sel_e crc_sel;
    void'($value$plusargs("k=%d", k));
    void'($value$plusargs("filler=%d", filler));
    void'($value$plusargs("max_iter=%d", max_iter));
    void'($value$plusargs("repeat=%d", repeat_count));
    void'($value$plusargs("et=%s", mode_text));
    void'($value$plusargs("crc=%s", crc_text));
    if ($value$plusargs("ebn0=%s", ebn0_text)) begin
      ebn0 = ebn0_text.atoreal();
      noiseless = 1'b0;
    end
    mode = (mode_text == "crc") ? ET_CRC : (mode_text == "hard") ? ET_HARD : ET_OFF;
    crc_sel = (crc_text == "cb") ? CRC_SEL_CB : (crc_text == "tb") ? CRC_SEL_TB : CRC_SEL_NONE;
    for (int n = 0; n < int'(repeat_count); n++) begin
      queue(stimulus.make(k, filler, crc_sel, mode, max_iter, noiseless, ebn0, "single"));
    end
    if ($value$plusargs("k2=%d", k)) begin
      queue(stimulus.make(k, 0, crc_sel, mode, max_iter, noiseless, ebn0, "second"));
      repeat_count++;
    end
    drain(repeat_count);
  endtask

  // Reset while a block decodes, then an LLR write in the first cycle after reset.
  task test_reset();
    tb_block lost;
    tb_block first;
    int unsigned count = 0;
    for (int round = 0; round < 2; round++) begin
      lost = stimulus.make(2048, 0, CRC_SEL_NONE, ET_OFF, 4, 1'b0, 1.0, "lost in reset");
      driver.sent = 0;
      scoreboard.received = 0;
      queue(lost);
      while (driver.sent < 1) @(posedge vif.clk_i);
      if (round == 0) begin
        monitor.hold_ready_low = 1'b1;
        while (!vif.dec_out_valid) @(posedge vif.clk_i);
        repeat (stimulus.rng.range(1, 200)) @(posedge vif.clk_i);
      end else begin
        repeat (stimulus.rng.range(1500, 6000)) @(posedge vif.clk_i);
        kfec_tb_log::check(vif.dec_busy, "decoder not busy in mid-decode");
      end

      // RESET
      vif.rst_ni <= 1'b0;
      repeat (4) @(posedge vif.clk_i);
      scoreboard.expected.delete();
      monitor.held.delete();
      driver.sent = 0;
      scoreboard.received = 0;
      monitor.hold_ready_low = 1'b0;
      first = stimulus.make(512, 0, CRC_SEL_NONE, ET_HARD, 8, 1'b1, 0.0,
                            "loaded from the first cycle after reset");
      first.half = round[0];
      vif.rst_ni <= 1'b1;
      driver.load(first);
      kfec_tb_log::check(vif.llr_ldr_free == 2'b11, $sformatf(
                         "LLR halves after reset: free %b", vif.llr_ldr_free));
      kfec_tb_log::check(!vif.dec_busy, "decoder busy after reset");
      driver.send(first);
      queue(stimulus.make(1024, 0, CRC_SEL_NONE, ET_OFF, 2, 1'b0, 1.5, "after reset"));
      queue(stimulus.make(1024, 0, CRC_SEL_CB, ET_CRC, 3, 1'b0, 2.0, "after reset"));
      drain(3);
      count += 3;
    end
    kfec_tb_log::check(
        vif.reset_violations == 0, $sformatf(
        "%0d cycles in reset with dec_ldr_cb_ready_o or a valid high", vif.reset_violations));
    kfec_tb_log::info($sformatf(
                      "reset with a decoded block waiting and in mid-decode, LLR writes from the first cycle after reset, %0d blocks compared after reset",
                      count
                      ));
  endtask

  task test_stall();
    int unsigned count = (blocks_plusarg > 0) ? blocks_plusarg : 14;
    int unsigned fixed_k = 0;
    settings.out_stall_percent = 70;
    settings.read_gap_percent = 40;
    settings.release_delay_max = 6000;
    settings.record_gap_max = 3000;
    settings.write_gap_percent = 20;
    settings.split_parity_percent = 30;
    settings.shuffle_writes = 1'b1;
    settings.idle_garbage = 1'b1;
    void'($value$plusargs("k=%d", fixed_k));
    for (int n = 0; n < int'(count); n++) begin
      int unsigned   k = (n % 4 == 0) ? 40 : kfec_ref_qpp::table_k[stimulus.rng.range(0, 80)];
      kfec_et_mode_e mode = random_mode(1'b1);
      kfec_crc_sel_e crc_sel = (mode == ET_CRC) ? CRC_SEL_CB : CRC_SEL_NONE;
      if (fixed_k != 0) k = fixed_k;
      queue(stimulus.make(
            k, 0, crc_sel, mode, stimulus.rng.range(1, 4), stimulus.rng.chance(30), 1.0, "stalls"));
    end
    drain(count);
    kfec_tb_log::info($sformatf(
                      "stalls: %0d blocks with output backpressure, late release, record gaps, shuffled and split LLR writes",
                      count
                      ));
  endtask

  task test_kill();
    tb_block victim;
    tb_block early;
    longint unsigned accept;
    int unsigned count = 0;

    // Kill in mid-decode, a block waiting behind it.
    victim = stimulus.make(6144, 0, CRC_SEL_NONE, ET_OFF, 4, 1'b0, 1.0, "killed in mid-decode");
    victim.killed = 1'b1;
    queue(victim);
    queue(stimulus.make(2048, 0, CRC_SEL_NONE, ET_OFF, 2, 1'b0, 1.0, "behind the killed block"));
    queue(stimulus.make(1024, 0, CRC_SEL_CB, ET_CRC, 4, 1'b1, 0.0, "in the killed block's half"));
    count += 3;
    while (driver.sent < 1) @(posedge vif.clk_i);
    accept = vif.cycle;
    // Half-iterations 3 to 5 of the eight of the victim.
    repeat (stimulus.rng.range(4500, 7000)) @(posedge vif.clk_i);
    victim.kill_cycle = vif.cycle;
    vif.job_kill <= NUM_TAGS'(1) << victim.tag;
    while (victim.out_cycle == 0) @(posedge vif.clk_i);
    @(posedge vif.clk_i);
    vif.job_kill <= '0;
    kfec_tb_log::check(
        victim.out_cycle - victim.kill_cycle <= 3400, $sformatf(
        "killed block handed out %0d cycles after the kill", victim.out_cycle - victim.kill_cycle));

    // Kill at the first cycle after acceptance.
    early = stimulus.make(512, 0, CRC_SEL_NONE, ET_OFF, 8, 1'b0, 1.0, "killed at acceptance");
    early.killed = 1'b1;
    queue(early);
    queue(stimulus.make(512, 0, CRC_SEL_NONE, ET_HARD, 8, 1'b1, 0.0, "after the early kill"));
    count += 2;
    while (driver.sent < 4) @(posedge vif.clk_i);
    early.kill_cycle = vif.cycle;
    vif.job_kill <= NUM_TAGS'(1) << early.tag;
    while (early.out_cycle == 0) @(posedge vif.clk_i);
    @(posedge vif.clk_i);
    vif.job_kill <= '0;
    drain(count);
    kfec_tb_log::info($sformatf(
                      "kill: %0d blocks, %0d killed and handed out, the others compared",
                      count,
                      scoreboard.killed_blocks
                      ));
  endtask

  // SEGMENTS SHORTER THAN ONE WINDOW
  // K = 40, 48 and 56 give 10, 12 and 14 pairs per engine, one window of an odd or even
  // pair count, which the windows of 16 pairs never see otherwise.
  task test_short_k();
    int unsigned ks[3] = '{40, 48, 56};
    real points[] = '{0.0, 1.0, 2.0, 3.0};
    int unsigned count = 0;
    foreach (ks[i]) begin
      int unsigned k = ks[i];
      queue(stimulus.make(k, 0, CRC_SEL_NONE, ET_OFF, 8, 1'b1, 0.0, "short noiseless"));
      queue(stimulus.make(k, 9, CRC_SEL_CB, ET_CRC, 8, 1'b1, 0.0, "short filler CRC"));
      queue(stimulus.make(k, 0, CRC_SEL_NONE, ET_HARD, 8, 1'b1, 0.0, "short hard"));
      count += 3;
      for (int n = 0; n < 8; n++) begin
        kfec_et_mode_e mode = random_mode(1'b1);
        queue(stimulus.make(
              k,
              (n % 3 == 0) ? 7 : 0,
              (mode == ET_CRC) ? CRC_SEL_CB : CRC_SEL_NONE,
              mode,
              stimulus.rng.range(
                  1, 8
              ),
              1'b0,
              points[n%4],
              "short noisy"
              ));
        count++;
      end
    end
    drain(count);
    kfec_tb_log::info($sformatf(
                      "K=40, 48, 56: %0d blocks of one short window per engine compared", count));
  endtask

  // PAIRS OUTSIDE THE TABLE
  // Random f1 odd and f2 even below K that give a permutation, decoded bit-exactly.
  task test_random_pairs();
    int unsigned count = (blocks_plusarg > 0) ? blocks_plusarg : 24;
    int unsigned outside = 0;
    for (int n = 0; n < int'(count); n++) begin
      int unsigned k = (n % 3 == 0) ? kfec_ref_qpp::table_k[stimulus.rng.range(
          0, 7
      )] : kfec_ref_qpp::table_k[stimulus.rng.range(
          0, 60
      )];
      int unsigned f1;
      int unsigned f2;
      int unsigned table_f1;
      int unsigned table_f2;
      kfec_et_mode_e mode = random_mode(1'b1);
      for (int tries = 0; tries < 100_000; tries++) begin
        f1 = 2 * stimulus.rng.range(0, k / 2 - 1) + 1;
        f2 = 2 * stimulus.rng.range(0, k / 2 - 1);
        if (kfec_ref_qpp::is_permutation(kfec_ref_qpp::addresses(k, f1, f2))) break;
      end
      kfec_tb_log::check(kfec_ref_qpp::is_permutation(kfec_ref_qpp::addresses(k, f1, f2)),
                         $sformatf("no permuting pair found for K=%0d", k));
      void'(kfec_ref_qpp::lookup(k, table_f1, table_f2));
      if (f1 != table_f1 || f2 != table_f2) outside++;
      queue(stimulus.make(
            k,
            stimulus.rng.chance(
                30
            ) ? stimulus.rng.range(
                1, 15
            ) : 0,
            (mode == ET_CRC) ? CRC_SEL_CB : CRC_SEL_NONE,
            mode,
            stimulus.rng.range(
                1, 6
            ),
            stimulus.rng.chance(
                30
            ),
            0.8,
            "random pair",
            KFEC_REF_CRC24A,
            f1,
            f2
            ));
    end
    drain(count);
    kfec_tb_log::check(outside > count / 2, $sformatf(
                       "only %0d of %0d pairs differ from the table", outside, count));
    kfec_tb_log::info(
        $sformatf(
        "random pairs: %0d blocks compared, %0d with a pair outside the table", count, outside));
  endtask

  // PAIRS WITHOUT A PERMUTATION
  // Accepted by the descriptor check with undefined output: the block must complete, the
  // extrinsic banks may read and write one address in one cycle without a RAM checker
  // failure, and the blocks after it decode bit-exactly with the conflict check on again.
  // A conflict needs two steps x and y of one position with y - x twice a pair's read-to-
  // write latency, and pi(x) - pi(y) = (x - y)(f1 + f2 (x + y)) with an odd second factor,
  // so whether any arises depends on the engine's latencies. The testbench therefore moves
  // writes of one bank onto the address read in the same cycle while such a block runs,
  // and the conflicts must pass the RAM checker. The waiver is also checked on the RAM
  // checker's own flag.
  function void bad_pair(int unsigned k, output int unsigned f1, output int unsigned f2);
    for (int tries = 0; tries < 10_000; tries++) begin
      f1 = 2 * stimulus.rng.range(0, k / 2 - 1) + 1;
      f2 = 2 * stimulus.rng.range(0, k / 2 - 1);
      if (!kfec_ref_qpp::is_permutation(kfec_ref_qpp::addresses(k, f1, f2))) return;
    end
    kfec_tb_log::fatal($sformatf("no pair without a permutation found for K=%0d", k));
  endfunction

  function void good_pair(int unsigned k, output int unsigned f1, output int unsigned f2);
    if (kfec_ref_qpp::lookup(k, f1, f2)) return;
    for (int tries = 0; tries < 100_000; tries++) begin
      f1 = 2 * stimulus.rng.range(0, k / 2 - 1) + 1;
      f2 = 2 * stimulus.rng.range(0, k / 2 - 1);
      if (kfec_ref_qpp::is_permutation(kfec_ref_qpp::addresses(k, f1, f2))) return;
    end
    kfec_tb_log::fatal($sformatf("no permuting pair found for K=%0d", k));
  endfunction

  task test_bad_qpp();
    // Each K has an odd prime factor; 520 and 1000 are outside the table.
    int unsigned ks[8] = '{40, 520, 1000, 6144, 120, 168, 264, 440};
    int unsigned count = 0;
    int unsigned conflict_blocks = 0;
    foreach (ks[n]) begin
      int unsigned k = ks[n];
      int unsigned f1;
      int unsigned f2;
      int unsigned collisions_before = vif.ext_collisions;
      tb_block bad;
      tb_block good;
      bad_pair(k, f1, f2);
      bad = stimulus.make(
          k,
          0,
          CRC_SEL_NONE,
          ET_OFF,
          (k > 2000) ? 2 : 4,
          1'b0,
          1.0,
          "pair without a permutation",
          KFEC_REF_CRC24A,
          f1,
          f2
      );
      bad.undefined_output = 1'b1;
      queue(bad);
      while (driver.sent < count + 1) @(posedge vif.clk_i);
      vif.inject_conflict = (k > 100);
      drain(count + 1);
      vif.inject_conflict = 1'b0;
      if (vif.ext_collisions != collisions_before) conflict_blocks++;
      kfec_tb_log::check(k <= 100 || vif.ext_collisions != collisions_before, $sformatf(
                         "K=%0d: no extrinsic conflict injected", k));
      kfec_tb_log::info($sformatf(
                        "K=%0d f1=%0d f2=%0d: %0d cycles with an extrinsic conflict",
                        k,
                        f1,
                        f2,
                        vif.ext_collisions - collisions_before
                        ));
      kfec_tb_log::check(vif.collision_waived === 1'b1, $sformatf(
                         "K=%0d: conflict check not waived for a pair without a permutation", k));
      good_pair(k, f1, f2);
      good = stimulus.make(k, 0, CRC_SEL_CB, ET_CRC, 3, 1'b0, 1.5, "after the bad pair",
                           KFEC_REF_CRC24A, f1, f2);
      queue(good);
      drain(count + 2);
      kfec_tb_log::check(vif.collision_waived === 1'b0, $sformatf(
                         "K=%0d: conflict check still waived for a permuting pair", k));
      count += 2;
    end
    kfec_tb_log::info($sformatf(
                      "bad pairs: %0d blocks handed out with undefined output, %0d of them with %0d cycles of extrinsic conflict in all, the blocks after them bit-exact",
                      scoreboard.undefined_blocks,
                      conflict_blocks,
                      vif.ext_collisions
                      ));
  endtask

  // EARLY TERMINATION IN MID-HALF-ITERATION
  // A noiseless block passes the CRC of copy 1 while half-iteration 2 runs, which is then
  // abandoned; at K = 40 the check may end after it, and the stop comes at the boundary.
  task test_et_mid_half();
    int unsigned ks[6] = '{40, 56, 512, 1024, 4096, 6144};
    int unsigned clears_before = vif.mid_half_clears;
    int unsigned count = 0;
    foreach (ks[i]) begin
      queue(stimulus.make(ks[i], 0, CRC_SEL_CB, ET_CRC, 8, 1'b1, 0.0, "CRC stop at h=1"));
      queue(stimulus.make(ks[i], 0, CRC_SEL_TB, ET_CRC, 8, 1'b0, 2.5, "CRC stop, noisy"));
      count += 2;
    end
    drain(count);
    kfec_tb_log::check(vif.mid_half_clears - clears_before >= 4, $sformatf(
                       "only %0d half-iterations abandoned while issuing pairs",
                       vif.mid_half_clears - clears_before
                       ));
    kfec_tb_log::info($sformatf(
                      "early termination: %0d blocks, %0d half-iterations abandoned in mid-issue",
                      count,
                      vif.mid_half_clears - clears_before
                      ));
  endtask

  // SHARED HARD-DECISION READ PORT
  // Each round hands out a K = 6144 block of one iteration only once the K = 40 block
  // behind it is offered, and reads its copy with gaps, as an output unit under write
  // back-pressure would. The K = 40 block then runs half-iteration 1, and its CRC check
  // reads the other copy of the same RAMs while the output reads, waiting whenever an
  // output read takes the port. The held copy is read again before its release.
  task test_hd_port_share();
    int unsigned rounds = (blocks_plusarg > 0) ? blocks_plusarg : 3;
    int unsigned waits_before = vif.hd_crc_waits;
    settings.read_gap_percent  = 25;
    settings.release_delay_max = 300;
    for (int unsigned round = 0; round < rounds; round++) begin
      tb_block held;
      tb_block checked;
      int unsigned reads_before;
      held =
          stimulus.make(6144, 0, CRC_SEL_NONE, ET_OFF, 1, 1'b0, 1.0, "output under back-pressure");
      checked =
          stimulus.make(40, 0, CRC_SEL_CB, ET_CRC, 8, 1'b1, 0.0, "CRC check beside the output");
      kfec_tb_log::check(checked.model.half_iters == 1 && checked.model.et_crc_pass, $sformatf(
                         "%s: model does not stop at half-iteration 1", checked.describe()));
      monitor.hold_ready_low = 1'b1;
      queue(held);
      queue(checked);
      while (!(vif.dec_out_valid && vif.ldr_dec_cb_valid && vif.ldr_dec_cb.tag == checked.tag)) begin
        @(posedge vif.clk_i);
      end
      reads_before = vif.hd_crc_reads_held;
      monitor.hold_ready_low = 1'b0;
      drain(2 * (round + 1));
      kfec_tb_log::check(vif.hd_crc_reads_held > reads_before, $sformatf(
                         "round %0d: no CRC read while the output unit held a copy", round));
      kfec_tb_log::info($sformatf(
                        "round %0d: %0d CRC reads of block %0d while the copy of block %0d was held",
                        round,
                        vif.hd_crc_reads_held - reads_before,
                        checked.id,
                        held.id
                        ));
    end
    kfec_tb_log::check(vif.hd_crc_waits > waits_before,
                       "no CRC read ever waited for an output read");
    kfec_tb_log::info($sformatf(
                      "shared read port: %0d rounds, the CRC check waited %0d cycles for output reads",
                      rounds,
                      vif.hd_crc_waits - waits_before
                      ));
  endtask

  `include "tb_turbo_dec_cover.svh"
  `include "tb_turbo_dec_logmap.svh"

  task count_reads();
    read_last = 0;
    read_starts.delete();
    while (counting_reads) begin
      @(posedge vif.clk_i);
      if (vif.dec_llr_rd_en) begin
        if (read_starts.size() == 0 || vif.cycle - read_last > 8) read_starts.push_back(vif.cycle);
        read_last = vif.cycle;
      end
    end
  endtask

  task test_throughput();
    localparam int unsigned HALF_ITER_LIMIT = 1620;
    int unsigned count = (blocks_plusarg > 0) ? blocks_plusarg : 3;
    longint unsigned longest = 0;
    tb_block list[$];

    if ($test$plusargs("logmap")) stimulus.logmap = logmap_table(0);
    for (int n = 0; n < int'(count); n++) begin
      tb_block blk = stimulus.make(6144, 0, CRC_SEL_NONE, ET_OFF, 8, 1'b0, 1.0, "throughput");
      blk.model.keep_trace = 1'b0;
      list.push_back(blk);
      queue(blk);
    end

    // Read bursts of the LLR buffer mark the half-iterations.
    counting_reads = 1'b1;
    fork
      count_reads();
    join_none
    drain(count);
    counting_reads = 1'b0;

    foreach (list[n]) begin
      longint unsigned cycles = list[n].out_cycle - list[n].accept_cycle;
      real per_half = real'(cycles) / 16.0;
      kfec_tb_log::info($sformatf(
                        "block %0d (%s): %0d cycles from record acceptance to output valid, %.1f per half-iteration",
                        n,
                        list[n].logmap.enable ? "log-MAP" : "max-log",
                        cycles,
                        per_half
                        ));
      kfec_tb_log::check(
          cycles <= 16 * HALF_ITER_LIMIT, $sformatf(
          "block %0d: %0d cycles for 16 half-iterations, above 16 x %0d", n, cycles, HALF_ITER_LIMIT
          ));
      if (n > 0) begin
        kfec_tb_log::info($sformatf(
                          "block %0d: %0d cycles between record acceptances",
                          n,
                          list[n].accept_cycle - list[n-1].accept_cycle
                          ));
      end
    end
    if (read_starts.size() == 16 * count) begin
      for (int i = 0; i < read_starts.size(); i++) begin
        longint unsigned period;
        if (i % 16 == 15) period = list[i/16].out_cycle - read_starts[i];
        else period = read_starts[i+1] - read_starts[i];
        kfec_tb_log::check(
            period <= HALF_ITER_LIMIT, $sformatf(
            "block %0d half-iteration %0d: %0d cycles with its drain", i / 16, i % 16 + 1, period));
        if (period > longest) longest = period;
        if (i < 16) kfec_tb_log::debug($sformatf("half-iteration %0d: %0d cycles", i + 1, period));
      end
      kfec_tb_log::info($sformatf(
                        "every one of %0d half-iterations, delimited by its LLR reads, within %0d cycles, the longest %0d",
                        read_starts.size(),
                        HALF_ITER_LIMIT,
                        longest
                        ));
    end else begin
      kfec_tb_log::info($sformatf(
                        "%0d LLR read bursts seen for %0d half-iterations, so only the mean per block is checked",
                        read_starts.size(),
                        16 * count
                        ));
    end
  endtask

  task run();
    if (!kfec_ref_qpp::load_table(settings.table_path)) begin
      kfec_tb_log::fatal($sformatf("cannot read the interleaver table %s", settings.table_path));
    end
    kfec_tb_log::check(kfec_ref_qpp::table_k.size() == 188, $sformatf(
                       "interleaver table has %0d rows", kfec_ref_qpp::table_k.size()));
    reset();
    fork
      driver.run();
      monitor.run();
    join_none
    kfec_tb_log::info($sformatf("test %s, seed %0d", test_name, settings.seed));
    case (test_name)
      "qpp_invariant": test_qpp_invariant();
      "noiseless_all_k": test_noiseless_all_k();
      "k40": test_k40();
      "k6144": test_k6144();
      "et_modes": test_et_modes();
      "noisy_random": test_noisy_random();
      "window5": test_window5();
      "stall": test_stall();
      "kill": test_kill();
      "kill_waiting": test_kill_waiting();
      "single": test_single();
      "reset": test_reset();
      "throughput": test_throughput();
      "short_k": test_short_k();
      "random_pairs": test_random_pairs();
      "bad_qpp": test_bad_qpp();
      "et_mid_half": test_et_mid_half();
      "hd_port_share": test_hd_port_share();
      default: begin
        bit known;
        run_logmap_test(test_name, known);
        if (!known) kfec_tb_log::fatal($sformatf("unknown test %s", test_name));
      end
    endcase
    sample_logmap_cover();
    if (scoreboard.expected.size() != 0) begin
      kfec_tb_log::error($sformatf(
                         "%0d blocks sent but never handed out", scoreboard.expected.size()));
    end
    kfec_tb_log::info($sformatf(
                      "%0d blocks compared (%0d decisions), %0d killed, %0d checks, %0d errors",
                      scoreboard.compared_blocks,
                      scoreboard.compared_bits,
                      scoreboard.killed_blocks,
                      kfec_tb_log::checks,
                      kfec_tb_log::errors
                      ));
    kfec_tb_log::info(
        $sformatf("LLR halves used: %0d and %0d blocks", driver.half_used[0], driver.half_used[1]));
    if (scoreboard.compared_blocks > 1) begin
      kfec_tb_log::check(driver.half_used[0] > 0 && driver.half_used[1] > 0,
                         "back-to-back blocks did not use both LLR halves");
    end
    if (scoreboard.compared_blocks > 0) begin
      kfec_tb_log::info($sformatf(
                        "model bounds: widest metric vector %0d (limit 384), widest ACS pair %0d (limit 511)",
                        scoreboard.max_span,
                        scoreboard.max_pair
                        ));
    end
    if (kfec_tb_log::errors != 0) begin
      $display("TEST FAILED: %0d errors", kfec_tb_log::errors);
      $fatal(1, "test failed");
    end
    if (kfec_tb_log::checks == 0 ||
        (test_name != "qpp_invariant" && scoreboard.compared_blocks == 0)) begin
      $display("TEST FAILED: nothing was compared");
      $fatal(1, "test failed");
    end
    $display("TEST PASSED");
  endtask
endclass
