// The window flag is tb_top's unless the build names another.
`ifndef KFEC_POWER_WINDOW
`define KFEC_POWER_WINDOW tb_top.u_power_dump.window_open
`endif

module kfec_power_gate_count (
    input logic clk_i,
    input logic enable_latched_i
);
  longint unsigned enabled_cycles = 0;

  // The gate passes a rising and a falling edge in every cycle whose rising edge finds
  // the latched enable high. The window flag is set on the falling edge before. The
  // power build binds this module to every copy of the clock-gate cell model.
  always @(posedge clk_i) begin
    if (`KFEC_POWER_WINDOW && enable_latched_i) enabled_cycles <= enabled_cycles + 1;
  end

  final begin
    $display("gate enabled cycles %m %0d", enabled_cycles);
  end
endmodule
