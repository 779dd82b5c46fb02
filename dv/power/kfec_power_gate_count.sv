module kfec_power_gate_count (
    input logic clk_i,
    input logic enable_latched_i
);
  longint unsigned enabled_cycles = 0;

  // The gate passes a rising and a falling edge in every cycle whose rising edge finds
  // the latched enable high. The window flag is set on the falling edge before.
  always @(posedge clk_i) begin
    if (tb_top.u_power_dump.window_open && enable_latched_i) enabled_cycles <= enabled_cycles + 1;
  end

  final begin
    $display("gate enabled cycles %m %0d", enabled_cycles);
  end
endmodule

bind kfec_clock_gate kfec_power_gate_count u_power_gate_count (
    .clk_i           (clk_i),
    .enable_latched_i(gate_enable_latched)
);
