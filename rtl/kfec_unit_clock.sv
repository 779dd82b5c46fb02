// Gated clock of one unit, woken by its requests and busy flag.
module kfec_unit_clock (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic wake_i,   // a request at the unit's inputs, or the unit's busy flag
    output logic clk_o,
    output logic clk_en_o
);

  localparam int unsigned HOLD = 2;  // cycles the clock runs on after the last wake

  // HANGOVER
  // The hangover covers flags that fall a cycle after busy (done and error pulses).
  // Its reset value runs the clock for the first two cycles after reset, when the
  // units' reset-release flops rise.
  logic [HOLD-1:0] hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '1;
    end else begin
      hold_q <= {hold_q[HOLD-2:0], wake_i};
    end
  end

  assign clk_en_o = wake_i || (|hold_q);

  // GATE
  kfec_clock_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (clk_en_o),
      .test_en_i(1'b0),      // the block has no scan port yet
      .clk_o    (clk_o)
  );

endmodule
