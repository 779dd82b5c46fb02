package kfec_power_pkg;
  import kfec_tb_pkg::*;

  class kfec_power_tests extends kfec_tb_stats_tests;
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

    task automatic run(string name);
      if (name == "power_idle") test_power_idle();
      else super.run(name);
    endtask
  endclass
endpackage
