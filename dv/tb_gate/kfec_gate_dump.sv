module kfec_gate_dump (
    input logic clk_i
);
  string file = "";
  longint unsigned start = 1000;
  longint unsigned length = 1000;
  longint unsigned cycle = 0;

  initial begin
    void'($value$plusargs("dump=%s", file));
    void'($value$plusargs("dump_start=%d", start));
    void'($value$plusargs("dump_cycles=%d", length));
  end

  // ACTIVITY WINDOW
  // The simulation ends with the window, so the activity file covers exactly it.
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (file != "" && cycle == start) begin
      $dumpfile(file);
      $dumpvars(0, dut);
    end
    if (file != "" && cycle == start + length) begin
      $display("activity of %0d cycles from cycle %0d written to %s", length, start, file);
      $dumpflush;
      $finish;
    end
  end
endmodule

bind tb_top kfec_gate_dump u_dump (.clk_i(clk));
