package kfec_power_pkg;
  import kfec_tb_pkg::*;

  class kfec_power_tests extends kfec_tb_ldpc_figures;
    function new(kfec_tb_env env, longint unsigned seed);
      super.new(env, seed);
    endfunction

    // IDLE
    // One queue configured and enabled as fig_throughput sets it up, nothing submitted and
    // no register polling. The dump module ends the run after its window.
    task automatic test_power_idle();
      longint unsigned start = 0;
      void'($value$plusargs("dump_start=%d", start));
      env.setup(1, 4, 4);
      $display("power_idle: queue 0 enabled and empty at cycle %0d", env.now());
      if (env.now() >= start)
        kfec_tb_log::fatal($sformatf("setup ended at cycle %0d, after the window start %0d",
                                     env.now(), start));
      forever env.cycles(1000);
    endtask

    // LDPC
    // The new-data phase of fig_ldpc_throughput: back-to-back code blocks of the budget code
    // at eight fixed iterations. The dump module ends the run after its window, so the blocks
    // must outlast it.
    task automatic test_power_ldpc();
      int unsigned blocks = plusarg_int("blocks", 30);
      longint unsigned worst;
      longint unsigned mean;
      env.setup(1, 5, 5);
      realistic_memory();
      env.poll_interval = 8;
      env.start_service();
      $display("power_ldpc: %0d code blocks submitted from cycle %0d", blocks, env.now());
      ldpc_throughput_phase(0, blocks, worst, mean);
      kfec_tb_log::fatal($sformatf("power_ldpc: the %0d code blocks ended at cycle %0d, before the window did",
                                   blocks, env.now()));
    endtask

    task automatic run(string name);
      if (name == "power_idle") test_power_idle();
      else if (name == "power_ldpc") test_power_ldpc();
      else super.run(name);
    endtask
  endclass
endpackage
