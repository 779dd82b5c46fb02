module kfec_power_mode_count
  import kfec_pkg::*;
(
    input logic clk_i,
    input logic busy_i,
    input kfec_logmap_t logmap_i
);
  longint unsigned maxlog_cycles = 0;
  longint unsigned reset_table_cycles = 0;
  longint unsigned other_table_cycles = 0;

  // Busy cycles of the engine in the window, by the mode and table its datapath holds
  always @(posedge clk_i) begin
    if (tb_top.u_power_dump.window_open && busy_i) begin
      if (!logmap_i.enable) maxlog_cycles <= maxlog_cycles + 1;
      else if (logmap_i.correction == LOGMAP_TABLE_RESET)
        reset_table_cycles <= reset_table_cycles + 1;
      else other_table_cycles <= other_table_cycles + 1;
    end
  end

  final begin
    $display("engine busy cycles %m max-log %0d log-MAP reset table %0d log-MAP other table %0d",
             maxlog_cycles, reset_table_cycles, other_table_cycles);
  end
endmodule

bind kfec_siso kfec_power_mode_count u_power_mode_count (
    .clk_i   (clk_i),
    .busy_i  (siso_ctrl_busy_o),
    .logmap_i(logmap_q)
);
