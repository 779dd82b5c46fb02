// Gated clock of one unit, woken by its requests and busy flag.
module kfec_unit_clock #(
    parameter int unsigned HOLD = 2  // cycles the clock runs on after the last wake
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic wake_i,   // a request at the unit's inputs, or the unit's busy flag
    output logic clk_o,
    output logic clk_en_o
);

  // HANGOVER
  // The hangover covers flags that fall a cycle after busy (done and error pulses). Its
  // reset value runs the clock in reset and at the first HOLD edges after it, when the units'
  // reset-release flops rise. With no hangover the clock still runs in reset and at the first
  // edge after it, so that a simulation from a random initial state, in which the reset net
  // may never fall, still resets the unit.
  localparam int unsigned RUN = HOLD > 0 ? HOLD : 1;  // edges after reset with the clock on

  logic [RUN-1:0] hold_q;
  logic           hold_wake;

  assign hold_wake = HOLD > 0 ? wake_i : 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '1;
    end else begin
      hold_q <= RUN'({hold_q, hold_wake});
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
