  // KILL WHILE WAITING FOR A COPY
  // The second block stops on its CRC after one half-iteration, so it hands out the
  // copy that the first block left free. With both copies held by the output, the
  // next block waits at its first half-iteration boundary, and is killed there.
  task test_kill_waiting();
    localparam int unsigned HOLD = 60000;
    tb_block first;
    tb_block second;
    tb_block victim;
    settings.release_delay_max = HOLD;
    first = stimulus.make(40, 0, CRC_SEL_NONE, ET_OFF, 1, 1'b1, 0.0, "holds copy 1");
    second = stimulus.make(64, 0, CRC_SEL_CB, ET_CRC, 4, 1'b1, 0.0, "holds copy 0");
    victim = stimulus.make(512, 0, CRC_SEL_NONE, ET_OFF, 2, 1'b0, 1.0, "killed while waiting");
    victim.killed = 1'b1;
    queue(first);
    queue(second);
    queue(victim);

    for (int unsigned count = 1; count <= 2; count++) begin
      for (int unsigned wait_cycles = 0; wait_cycles < 20000 && monitor.held.size() < count;
           wait_cycles++)
        @(posedge vif.clk_i);
      foreach (monitor.held[i]) monitor.held[i].delay = HOLD;
    end
    kfec_tb_log::check(monitor.held.size() == 2, $sformatf(
                       "%0d copies held after two blocks, expected 2", monitor.held.size()));
    while (driver.sent < 3) @(posedge vif.clk_i);
    repeat (500) @(posedge vif.clk_i);
    kfec_tb_log::check(victim.out_cycle == 0, "block handed out while both copies were held");

    victim.kill_cycle = vif.cycle;
    vif.job_kill <= NUM_TAGS'(1) << victim.tag;
    repeat (200) @(posedge vif.clk_i);
    foreach (monitor.held[i]) monitor.held[i].delay = 0;
    while (victim.out_cycle == 0) @(posedge vif.clk_i);
    @(posedge vif.clk_i);
    vif.job_kill <= '0;
    settings.release_delay_max = 0;

    queue(stimulus.make(40, 0, CRC_SEL_NONE, ET_OFF, 2, 1'b1, 0.0, "after the waiting kill"));
    drain(4);
    kfec_tb_log::info($sformatf("kill while waiting: %0d killed and handed out, the others compared",
                                scoreboard.killed_blocks));
  endtask

  // DECODING MODE COVER POINTS
  // Table kind 0 reset, 1 all zero, 2 all seven, 3 any other. Change between consecutive
  // blocks: 0 none, 1 max-log to log-MAP, 2 log-MAP to max-log, 3 another table, 4 the same
  // log-MAP table again.
  covergroup logmap_blocks with function sample (
      bit logmap,
      int unsigned kind,
      int unsigned shift,
      int unsigned change,
      bit killed,
      bit stopped
  );
    mode: coverpoint logmap {bins max_log = {0}; bins log_map = {1};}
    table_kind: coverpoint kind iff (logmap) {
      bins reset = {0}; bins zero = {1}; bins sevens = {2}; bins other = {3};
    }
    shift: coverpoint shift iff (logmap) {bins shift[] = {[0 : 3]};}
    change: coverpoint change {
      bins to_log_map = {1}; bins to_max_log = {2}; bins new_table = {3}; bins same_table = {4};
    }
    killed_log_map: coverpoint killed iff (logmap) {bins killed = {1};}
    early_stop: coverpoint logmap iff (stopped) {bins max_log = {0}; bins log_map = {1};}
  endgroup

  function bit same_table(kfec_ref_logmap_t first, kfec_ref_logmap_t second);
    foreach (first.entry[i]) if (first.entry[i] != second.entry[i]) return 1'b0;
    return first.shift == second.shift;
  endfunction

  function int unsigned table_kind(kfec_ref_logmap_t mode);
    kfec_ref_logmap_t reset = kfec_ref_turbo_dec::logmap_mode(
        1'b1, kfec_ref_turbo_dec::LOGMAP_TABLE_RESET
    );
    bit zero = 1'b1;
    bit sevens = 1'b1;
    foreach (mode.entry[i]) begin
      zero &= (mode.entry[i] == 0);
      sevens &= (mode.entry[i] == 7);
    end
    if (same_table(mode, reset)) return 0;
    if (zero) return 1;
    if (sevens) return 2;
    return 3;
  endfunction

  // Every block handed out, in order, with the one before it.
  function void sample_logmap_cover();
    tb_block previous = null;
    foreach (scoreboard.done[i]) begin
      tb_block blk = scoreboard.done[i];
      int unsigned change = 0;
      bit stopped = !blk.killed && blk.et_mode != ET_OFF &&
          blk.model.half_iters < 2 * int'(blk.max_iter);
      if (previous != null) begin
        if (!previous.logmap.enable && blk.logmap.enable) change = 1;
        else if (previous.logmap.enable && !blk.logmap.enable) change = 2;
        else if (previous.logmap.enable && !same_table(blk.logmap, previous.logmap)) change = 3;
        else if (previous.logmap.enable) change = 4;
      end
      logmap_blocks.sample(blk.logmap.enable, table_kind(blk.logmap), blk.logmap.shift, change,
                           blk.killed, stopped);
      previous = blk;
    end
  endfunction
