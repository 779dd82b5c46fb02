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

