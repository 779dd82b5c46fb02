  // LOG-MAP TABLES
  // Kind 0 has the reset entries, 1 all zero, 2 all seven, 3 random entries. A shift below
  // zero keeps the reset shift for kind 0 and draws one for the others.
  function kfec_ref_logmap_t logmap_table(int unsigned kind, int shift = -1);
    kfec_ref_logmap_t mode = kfec_ref_turbo_dec::logmap_mode(
        1'b1, kfec_ref_turbo_dec::LOGMAP_TABLE_RESET
    );
    foreach (mode.entry[i]) begin
      case (kind)
        0: ;
        1: mode.entry[i] = 0;
        2: mode.entry[i] = 7;
        default: mode.entry[i] = stimulus.rng.range(0, 7);
      endcase
    end
    if (shift >= 0) mode.shift = shift;
    else if (kind != 0) mode.shift = stimulus.rng.range(0, 3);
    return mode;
  endfunction

  // Max-log mode with a random table, which the decoder must ignore
  function kfec_ref_logmap_t max_log_mode();
    kfec_ref_logmap_t mode = logmap_table(3);
    mode.enable = 1'b0;
    return mode;
  endfunction

  function kfec_ref_logmap_t random_mode_of_block();
    if (stimulus.rng.chance(25)) return max_log_mode();
    return logmap_table(stimulus.rng.range(0, 3));
  endfunction

  function tb_block make_in(kfec_ref_logmap_t mode, int unsigned k, int unsigned filler,
                            kfec_crc_sel_e crc_sel, kfec_et_mode_e et_mode, int unsigned max_iter,
                            bit noiseless, real ebn0_db, string label);
    kfec_ref_logmap_t saved = stimulus.logmap;
    tb_block blk;
    stimulus.logmap = mode;
    blk = stimulus.make(k, filler, crc_sel, et_mode, max_iter, noiseless, ebn0_db, label);
    stimulus.logmap = saved;
    return blk;
  endfunction

  // The same data and LLRs as blk, decoded in another mode, as the next code block.
  function tb_block twin(tb_block blk, kfec_ref_logmap_t mode, string label);
    tb_block other = new();
    other.label = label;
    other.k = blk.k;
    other.f1 = blk.f1;
    other.f2 = blk.f2;
    other.filler = blk.filler;
    other.crc_sel = blk.crc_sel;
    other.crc_poly = blk.crc_poly;
    other.et_mode = blk.et_mode;
    other.max_iter = blk.max_iter;
    other.logmap = mode;
    other.tag = stimulus.next_tag;
    stimulus.next_tag++;
    other.cb_index = stimulus.next_cb_index;
    other.first = (stimulus.next_cb_index == 0) || (blk.filler > 0);
    other.last = 1'b1;
    stimulus.next_cb_index = 0;
    other.noiseless = blk.noiseless;
    other.ebn0_db = blk.ebn0_db;
    other.data = blk.data;
    other.ls = blk.ls;
    other.lp1 = blk.lp1;
    other.lp2 = blk.lp2;
    other.tail = blk.tail;
    other.run_model();
    return other;
  endfunction

  function bit same_decisions(tb_block first, tb_block second);
    return kfec_ref_turbo_dec::first_difference(first.model.decisions, second.model.decisions) <
        0 && first.model.half_iters == second.model.half_iters;
  endfunction

  // Noisy blocks from ebn0_db upwards until the model's half-iteration count is in range.
  function tb_block search_in(kfec_ref_logmap_t mode, int unsigned k, kfec_crc_sel_e crc_sel,
                              kfec_et_mode_e et_mode, int unsigned max_iter, real ebn0_db,
                              int want_low, int want_high, string label);
    tb_block blk;
    for (int attempt = 0; attempt < 60; attempt++) begin
      blk = make_in(mode, k, 0, crc_sel, et_mode, max_iter, 1'b0, ebn0_db + 0.1 * (attempt % 20),
                    label);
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

  // LOG-MAP TESTS
  // Every K noiseless in log-MAP mode, the table kinds and shifts taken in turn.
  task test_logmap_all_k();
    int unsigned count = 0;
    int unsigned combinations[4][4];
    foreach (kfec_ref_qpp::table_k[i]) begin
      int unsigned k = kfec_ref_qpp::table_k[i];
      int unsigned kind = i % 4;
      int unsigned shift = (i / 4) % 4;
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
      queue(make_in(
            logmap_table(
                kind, shift
            ),
            k,
            filler,
            crc_sel,
            mode,
            max_iter,
            1'b1,
            0.0,
            "log-MAP noiseless"
            ));
      combinations[kind][shift]++;
      count++;
    end
    drain(count);
    foreach (combinations[kind, shift]) begin
      kfec_tb_log::check(blocks_plusarg > 0 || combinations[kind][shift] > 0, $sformatf(
                         "table kind %0d shift %0d not used", kind, shift));
    end
    kfec_tb_log::info($sformatf(
                      "log-MAP noiseless: %0d K values, four table kinds with every shift, compared with the model and the data sent",
                      count
                      ));
  endtask

  // Noisy blocks of random K in random modes, compared decision by decision.
  task test_logmap_noisy();
    int unsigned count = (blocks_plusarg > 0) ? blocks_plusarg : 24;
    real points[] = '{0.3, 0.6, 1.0, 1.5};
    int unsigned in_log_map = 0;
    for (int n = 0; n < int'(count); n++) begin
      int unsigned k = (n % 3 == 0) ? kfec_ref_qpp::table_k[stimulus.random_table_index()] :
          kfec_ref_qpp::table_k[stimulus.rng.range(
          0, 90
      )];
      kfec_et_mode_e et_mode = random_mode(1'b1);
      kfec_crc_sel_e crc_sel = (et_mode == ET_CRC) ? (stimulus.rng.chance(
          50
      ) ? CRC_SEL_CB : CRC_SEL_TB) : CRC_SEL_NONE;
      int unsigned max_iter = (et_mode == ET_OFF) ? stimulus.rng.range(
          1, 4
      ) : stimulus.rng.range(
          1, 8
      );
      int unsigned filler = stimulus.rng.chance(
          25
      ) ? stimulus.rng.range(
          1, (k - 25 < 63) ? k - 25 : 63
      ) : 0;
      kfec_ref_logmap_t mode = random_mode_of_block();
      in_log_map += mode.enable;
      queue(make_in(mode, k, filler, crc_sel, et_mode, max_iter, 1'b0, points[n%4], "log-MAP noisy"
            ));
    end
    drain(count);
    kfec_tb_log::info($sformatf(
                      "log-MAP noisy: %0d blocks compared decision by decision, %0d in log-MAP mode",
                      count,
                      in_log_map
                      ));
  endtask

  // Early termination by CRC and by unchanged decisions, in both modes. Each noisy block is
  // followed by its twin in the other mode.
  task test_logmap_et();
    tb_block list[$];
    int unsigned seen[2][int];
    int unsigned differ = 0;
    int unsigned twins = 0;
    for (int side = 0; side < 3; side++) begin
      kfec_ref_logmap_t mode = (side == 0) ? max_log_mode() : (side == 1) ? logmap_table(
          0
      ) : logmap_table(
          3
      );
      string name = (side == 0) ? "max-log" : (side == 1) ? "log-MAP reset" : "log-MAP random";
      list.push_back(make_in(
                     mode, 1024, 0, CRC_SEL_CB, ET_CRC, 8, 1'b1, 0.0, {name, ", CRC stop at h=1"}));
      list.push_back(make_in(
                     mode,
                     1024,
                     0,
                     CRC_SEL_NONE,
                     ET_HARD,
                     8,
                     1'b1,
                     0.0,
                     {
                       name, ", unchanged decisions stop after iteration 2"
                     }
                     ));
      list.push_back(search_in(
                     mode, 1024, CRC_SEL_TB, ET_CRC, 8, 0.5, 2, 8, {name, ", TB CRC stop after h>1"}
                     ));
      list.push_back(search_in(
                     mode, 512, CRC_SEL_CB, ET_CRC, 8, 0.7, 3, 3, {name, ", CRC stop at odd h>1"}));
      list.push_back(search_in(
                     mode, 512, CRC_SEL_CB, ET_CRC, 8, 0.7, 2, 2, {name, ", CRC stop at h=2"}));
      list.push_back(search_in(
                     mode, 512, CRC_SEL_CB, ET_CRC, 2, -1.0, 4, 4, {name, ", CRC never passes"}));
      list.push_back(search_in(
                     mode,
                     512,
                     CRC_SEL_NONE,
                     ET_HARD,
                     8,
                     0.4,
                     6,
                     14,
                     {
                       name, ", unchanged decisions, late stop"
                     }
                     ));
      list.push_back(
          search_in(
          mode, 512, CRC_SEL_NONE, ET_HARD, 3, -0.5, 6, 6, {name, ", unchanged decisions, no stop"}
          ));
      list.push_back(
          make_in(mode, 40, 0, CRC_SEL_CB, ET_CRC, 1, 1'b1, 0.0, {name, ", CRC mode, max_iter 1"}));
    end

    foreach (list[i]) begin
      queue(list[i]);
      seen[list[i].logmap.enable][list[i].model.half_iters] = 1;
      kfec_tb_log::info($sformatf(
                        "  %s: half_iters=%0d et_crc_pass=%0d",
                        list[i].describe(),
                        list[i].model.half_iters,
                        list[i].model.et_crc_pass
                        ));
      if (!list[i].noiseless) begin
        tb_block other = twin(
            list[i],
            list[i].logmap.enable ? max_log_mode() : logmap_table(
                0
            ),
            {
              list[i].label, ", twin in the other mode"
            }
        );
        queue(other);
        twins++;
        if (other.model.half_iters != list[i].model.half_iters) differ++;
        seen[other.logmap.enable][other.model.half_iters] = 1;
      end
    end
    drain(list.size() + twins);

    foreach (list[i]) begin
      if (i % 9 == 0) begin
        kfec_tb_log::check(list[i].model.half_iters == 1 && list[i].model.et_crc_pass, {
                           list[i].label, ": the model did not stop at h=1"});
      end
      if (i % 9 == 1) begin
        kfec_tb_log::check(list[i].model.half_iters == 4, {
                           list[i].label, ": the model did not stop after iteration 2"});
      end
    end
    kfec_tb_log::check(seen[1].num() >= 5, $sformatf(
                       "only %0d distinct half-iteration counts in log-MAP mode", seen[1].num()));
    kfec_tb_log::info($sformatf(
                      "early termination: %0d blocks and %0d twins, %0d and %0d distinct counts in max-log and log-MAP mode, %0d twins stop elsewhere",
                      list.size(),
                      twins,
                      seen[0].num(),
                      seen[1].num(),
                      differ
                      ));
  endtask

  // Kill of a log-MAP block in mid-decode, the blocks behind it in other modes.
  task test_logmap_kill();
    tb_block victim;
    tb_block early;
    int unsigned count = 0;

    victim = make_in(logmap_table(3), 6144, 0, CRC_SEL_NONE, ET_OFF, 4, 1'b0, 1.0,
                     "log-MAP killed in mid-decode");
    victim.killed = 1'b1;
    queue(victim);
    queue(make_in(
          logmap_table(
              0
          ),
          2048,
          0,
          CRC_SEL_NONE,
          ET_OFF,
          2,
          1'b0,
          1.0,
          "log-MAP behind the killed block"
          ));
    queue(make_in(
          max_log_mode(),
          1024,
          0,
          CRC_SEL_CB,
          ET_CRC,
          4,
          1'b0,
          1.2,
          "max-log in the killed block's half"
          ));
    count += 3;
    while (driver.sent < 1) @(posedge vif.clk_i);
    repeat (stimulus.rng.range(4500, 7000)) @(posedge vif.clk_i);
    kfec_tb_log::check(victim.out_cycle == 0, "log-MAP victim handed out before its kill");
    victim.kill_cycle = vif.cycle;
    vif.job_kill <= NUM_TAGS'(1) << victim.tag;
    while (victim.out_cycle == 0) @(posedge vif.clk_i);
    @(posedge vif.clk_i);
    vif.job_kill <= '0;
    kfec_tb_log::check(
        victim.out_cycle - victim.kill_cycle <= 3400, $sformatf(
        "killed block handed out %0d cycles after the kill", victim.out_cycle - victim.kill_cycle));

    early = make_in(
        logmap_table(
            2, 0
        ),
        512,
        0,
        CRC_SEL_NONE,
        ET_OFF,
        8,
        1'b0,
        1.0,
        "log-MAP killed at acceptance"
    );
    early.killed = 1'b1;
    queue(early);
    queue(
        make_in(
        logmap_table(3), 512, 0, CRC_SEL_NONE, ET_HARD, 8, 1'b0, 1.5, "log-MAP after the early kill"
        ));
    count += 2;
    while (driver.sent < 4) @(posedge vif.clk_i);
    early.kill_cycle = vif.cycle;
    vif.job_kill <= NUM_TAGS'(1) << early.tag;
    while (early.out_cycle == 0) @(posedge vif.clk_i);
    @(posedge vif.clk_i);
    vif.job_kill <= '0;
    drain(count);
    kfec_tb_log::check(scoreboard.killed_blocks == 2, $sformatf(
                       "%0d blocks killed, expected 2", scoreboard.killed_blocks));
    kfec_tb_log::info($sformatf(
                      "log-MAP kill: %0d blocks, %0d killed and handed out, the others compared",
                      count,
                      scoreboard.killed_blocks
                      ));
  endtask

  // Consecutive blocks change mode and table, each noisy block followed at times by its twin
  // in another mode, so that a mode taken from the wrong block changes decisions.
  task test_logmap_mode_changes();
    int unsigned count = 0;
    int unsigned twins = 0;
    int unsigned differ = 0;
    real points[] = '{0.4, 0.7, 1.0};
    kfec_ref_logmap_t script[$];
    script.push_back(max_log_mode());
    script.push_back(logmap_table(0));
    script.push_back(logmap_table(3));
    script.push_back(max_log_mode());
    script.push_back(logmap_table(2, 3));
    script.push_back(logmap_table(1, 0));
    script.push_back(logmap_table(3));
    script.push_back(logmap_table(3));
    script.push_back(max_log_mode());
    script.push_back(max_log_mode());
    script.push_back(logmap_table(0, 2));
    script.push_back(logmap_table(2, 1));
    script.push_back(max_log_mode());
    script.push_back(logmap_table(0));
    for (int n = 0; n < 10; n++) script.push_back(random_mode_of_block());

    foreach (script[n]) begin
      int unsigned k = (n % 5 == 4) ? 40 : kfec_ref_qpp::table_k[stimulus.rng.range(20, 100)];
      kfec_et_mode_e et_mode = random_mode(1'b1);
      kfec_crc_sel_e crc_sel = (et_mode == ET_CRC) ? CRC_SEL_CB : CRC_SEL_NONE;
      tb_block blk = make_in(
          script[n],
          k,
          0,
          crc_sel,
          et_mode,
          stimulus.rng.range(
              2, 6
          ),
          1'b0,
          points[n%3],
          "mode change"
      );
      queue(blk);
      count++;
      if (n % 3 == 2) begin
        kfec_ref_logmap_t other_mode = blk.logmap.enable ? max_log_mode() : logmap_table(0);
        tb_block other = twin(blk, other_mode, "mode change, twin");
        queue(other);
        count++;
        twins++;
        if (!same_decisions(blk, other)) differ++;
      end
    end
    drain(count);
    kfec_tb_log::check(differ > 0, "no twin decodes differently in the other mode");
    kfec_tb_log::info($sformatf(
                      "mode changes: %0d blocks back to back, %0d twins of which %0d decode differently in the other mode",
                      count,
                      twins,
                      differ
                      ));
  endtask

  // Code 1 tail pairs (-32, -32), (31, -32), (-32, -32), and the same pattern on code 2,
  // on noisy blocks drawn until Lsa reaches its limit, in both modes.
  task test_logmap_tail_case();
    int unsigned ks[3] = '{40, 512, 6144};
    int unsigned count = 0;
    int unsigned limit_reached = 0;
    foreach (ks[i]) begin
      for (int side = 0; side < 4; side++) begin
        kfec_ref_logmap_t mode = (side == 0) ? max_log_mode() : (side == 1) ? logmap_table(
            0
        ) : (side == 2) ? logmap_table(
            2, 0
        ) : logmap_table(
            3
        );
        int limit = mode.enable ? 88 : 95;
        tb_block blk;
        for (int attempt = 0; attempt < 20; attempt++) begin
          blk = make_in(
              mode,
              ks[i],
              0,
              CRC_SEL_NONE,
              ET_OFF,
              (ks[i] > 2000) ? 3 : 8,
              1'b0,
              2.0 + 0.25 * attempt,
              "review tail case"
          );
          for (int code = 0; code < 2; code++) begin
            blk.tail[2*code]   = -32;
            blk.tail[4+2*code] = -32;
            blk.tail[8+2*code] = 31;
            blk.tail[1+2*code] = -32;
            blk.tail[5+2*code] = -32;
            blk.tail[9+2*code] = -32;
          end
          blk.run_model();
          if (blk.model.max_lsa == limit) break;
        end
        kfec_tb_log::check(
            blk.model.max_lsa == limit, $sformatf(
            "%s: largest |Lsa| %0d, limit %0d", blk.describe(), blk.model.max_lsa, limit));
        if (blk.model.max_lsa == limit) limit_reached++;
        queue(blk);
        count++;
      end
    end
    drain(count);
    kfec_tb_log::info($sformatf(
                      "review tail case: %0d blocks, %0d with Lsa at its limit, widest model pair %0d",
                      count,
                      limit_reached,
                      scoreboard.max_pair
                      ));
  endtask

  task run_logmap_test(string name, output bit known);
    known = 1'b1;
    case (name)
      "logmap_all_k": test_logmap_all_k();
      "logmap_noisy": test_logmap_noisy();
      "logmap_et": test_logmap_et();
      "logmap_kill": test_logmap_kill();
      "logmap_mode_changes": test_logmap_mode_changes();
      "logmap_tail_case": test_logmap_tail_case();
      default: known = 1'b0;
    endcase
  endtask
