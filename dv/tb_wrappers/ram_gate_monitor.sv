// Word clock pulses of a flop array, compared with the writes that should cause them.
module ram_gate_monitor #(
    parameter  int unsigned DEPTH      = 64,
    parameter  int unsigned GATE_WORDS = 1,
    localparam int unsigned GATE_COUNT = (DEPTH + GATE_WORDS - 1) / GATE_WORDS,
    localparam int unsigned ADDR_W     = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                         clk_i,
    input  logic        [GATE_COUNT-1:0] gate_clk_i,
    input  logic                         write_i,
    input  logic        [    ADDR_W-1:0] write_addr_i,
    output int unsigned                  pulses_o,
    output int unsigned                  errors_o
);

  // The rising edge that takes a write must pulse the word clock of the written group, and
  // no other. Pulses are gathered per group and compared at the falling edge with the write
  // seen at the rising edge.
  logic [GATE_COUNT-1:0] group_pulsed;
  logic [GATE_COUNT-1:0] group_written;

  initial begin
    pulses_o = 0;
    errors_o = 0;
    group_pulsed = '0;
    group_written = '0;
  end

  for (genvar group = 0; group < GATE_COUNT; group++) begin : g_group
    always @(posedge gate_clk_i[group]) begin
      group_pulsed[group] = 1'b1;
      pulses_o++;
    end
  end

  always @(posedge clk_i) begin
    group_written = '0;
    if (write_i) group_written[32'(write_addr_i)/GATE_WORDS] = 1'b1;
  end

  always @(negedge clk_i) begin
    if (group_pulsed != group_written) begin
      errors_o++;
      if (errors_o <= 10) begin
        $display("%m: word clocks pulsed %h for a write to %h at %0t", group_pulsed, group_written,
                 $time);
      end
    end
    group_pulsed = '0;
  end

endmodule
