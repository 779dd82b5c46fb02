// GATE-LEVEL TESTS
class kfec_tb_gate_tests extends kfec_tb_power_tests;
  localparam int unsigned GATE_K = 40;

  function new(kfec_tb_env env, longint unsigned seed);
    super.new(env, seed);
  endfunction

  // One job of each kind at K = 40, short enough for the synthesized netlist. Outputs,
  // completion entries and HARQ buffers are checked against the reference model as the
  // jobs complete, and each decode must also return the payload it was made from.
  task automatic test_gate_jobs();
    kfec_tb_job jobs[$];
    int unsigned turbo_e = 3 * GATE_K + 12;
    int unsigned cc_e = 3 * GATE_K;

    env.setup(1, 3, 3);
    env.start_service();

    // turbo, one code block of 16 payload and 24 CRC bits
    jobs.push_back(env.make_encode(1, GATE_K - 24, 24, KFEC_REF_CRC24A, 0, turbo_e, 0, 0, 7));
    jobs.push_back(env.make_decode(1, GATE_K - 24, 24, KFEC_REF_CRC24A, 0, turbo_e, 0, 0, 7, 2, 4));

    // convolutional, 24 payload and 16 CRC bits
    jobs.push_back(env.make_encode(0, GATE_K - 16, 16, KFEC_REF_CRC16, 0, cc_e, 0, 0, 5));
    jobs.push_back(env.make_decode(0, GATE_K - 16, 16, KFEC_REF_CRC16, 0, cc_e, 0, 0, 5, 0, 1));

    foreach (jobs[i]) begin
      if (jobs[i].decode()) jobs[i].expect_sent = 1;
      env.submit(0, jobs[i]);
    end
    env.wait_done();

    foreach (jobs[i])
      kfec_tb_log::check(jobs[i].done && jobs[i].status == KFEC_REF_STATUS_OK, $sformatf(
                         "%s did not complete OK", jobs[i].describe()));
    env.stop_service();
    env.check_quiet();
  endtask

  // DISPATCH
  task automatic run(string name);
    case (name)
      "gate_jobs": test_gate_jobs();
      default: super.run(name);
    endcase
  endtask
endclass
