module kfec_power_dump (
    input logic clk_i
);
  string file = "";
  longint unsigned start = 0;
  longint unsigned length = 0;
  longint unsigned cycle = 0;
  logic window_open = 1'b0;  // the next rising edge falls in the window

  initial begin
    void'($value$plusargs("dump=%s", file));
    void'($value$plusargs("dump_start=%d", start));
    void'($value$plusargs("dump_cycles=%d", length));
    if (file == "" || length == 0) $fatal(1, "power dump needs +dump=<file> and +dump_cycles=<n>");
  end

  // BLOCK INTERVAL
  // Completion-entry responses timed as in fig_throughput, whose first two intervals hold
  // the pipeline fill. Only the intervals that end inside the window are taken.
  function automatic void report_intervals();
    longint unsigned responses[$] = tb_top.tb_env.axi.cqe_response_cycles;
    longint unsigned sum = 0;
    longint unsigned worst = 0;
    int unsigned count = 0;
    foreach (responses[i]) begin
      $display("completion %0d at cycle %0d", i, responses[i]);
      if (i >= 2 && responses[i] > start && responses[i] <= start + length) begin
        longint unsigned interval = responses[i] - responses[i-1];
        sum += interval;
        count++;
        if (interval > worst) worst = interval;
      end
    end
    if (count == 0) $display("block interval: no steady-state completion in the window");
    else
      $display(
          "block interval: %0d intervals in the window, mean %.1f worst %0d cycles",
          count,
          real'(sum) / real'(count),
          worst
      );
  endfunction

  // ACTIVITY WINDOW
  // The run ends with the window, so the file covers exactly it.
  always @(negedge clk_i) begin
    window_open <= cycle >= start && cycle < start + length;
  end

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle == start) begin
      $dumpfile(file);
      $dumpvars(0, dut);
      $display("window start: %0d jobs submitted, %0d completed", tb_top.tb_env.jobs_submitted,
               tb_top.tb_env.jobs_completed);
    end
    if (cycle == start + length) begin
      $display("activity of %0d cycles from cycle %0d written to %s", length, start, file);
      $display("window end: %0d jobs submitted, %0d completed", tb_top.tb_env.jobs_submitted,
               tb_top.tb_env.jobs_completed);
      report_intervals();
      $dumpflush;
      if (kfec_tb_pkg::kfec_tb_log::errors != 0)
        $fatal(1, "%0d errors before the end of the window", kfec_tb_pkg::kfec_tb_log::errors);
      $finish;
    end
  end
endmodule

bind tb_top kfec_power_dump u_power_dump (.clk_i(clk));
