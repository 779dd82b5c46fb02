module kfec_power_dump (
    input logic clk_i
);
  string file = "";
  longint unsigned start = 0;
  longint unsigned length = 0;
  longint unsigned cycle = 0;

  initial begin
    void'($value$plusargs("dump=%s", file));
    void'($value$plusargs("dump_start=%d", start));
    void'($value$plusargs("dump_cycles=%d", length));
    if (file == "" || length == 0) $fatal(1, "power dump needs +dump=<file> and +dump_cycles=<n>");
  end

  // ACTIVITY WINDOW
  // The run ends with the window, so the file covers exactly it.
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
      $dumpflush;
      if (kfec_tb_pkg::kfec_tb_log::errors != 0)
        $fatal(1, "%0d errors before the end of the window", kfec_tb_pkg::kfec_tb_log::errors);
      $finish;
    end
  end
endmodule

bind tb_top kfec_power_dump u_power_dump (.clk_i(clk));
