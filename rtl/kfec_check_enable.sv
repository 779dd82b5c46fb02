// Check enables shared by the bound checkers.
module kfec_check_enable (
    input  logic clk_i,
    input  logic rst_ni,
    output bit   checks_on_o,  // from the first falling clock edge on
    output logic started_o     // from the first rising edge after reset
);

  logic started_q;

  // FIRST EDGE
  // Flops behind an internal reset net keep their random initial values until the first
  // clock edge, so no property is checked at that edge.
  initial begin
    checks_on_o = 1'b0;
    @(posedge clk_i);
    @(negedge clk_i);
    checks_on_o = 1'b1;
  end

  // RESET WINDOW
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  assign started_o = started_q;

endmodule
