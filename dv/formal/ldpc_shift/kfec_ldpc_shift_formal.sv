// Formal harness of the variable-Z cyclic shifter against its definition.
module kfec_ldpc_shift_formal #(
    parameter int unsigned LANES = 96,
    parameter int unsigned WIDTH = 1,
    localparam int unsigned AMOUNT_W = $clog2(LANES + 1)
) (
    input logic                           clk_i,
    input logic [   LANES-1:0][WIDTH-1:0] data_i,
    input logic [AMOUNT_W-1:0]            z_i,
    input logic [AMOUNT_W-1:0]            amount_i,
    input logic [AMOUNT_W-1:0]            lane_i
);

  logic [   LANES-1:0][WIDTH-1:0] shifted;
  logic [  AMOUNT_W:0]            source_wide;
  logic [AMOUNT_W-1:0]            source;

  kfec_ldpc_shift #(
      .LANES   (LANES),
      .WIDTH   (WIDTH),
      .AMOUNT_W(AMOUNT_W)
  ) u_shift (
      .data_i  (data_i),
      .z_i     (z_i),
      .amount_i(amount_i),
      .data_o  (shifted)
  );

  // DEFINITION
  // Lane r below Z takes lane (r + amount) mod Z. Z, the amount and the lane are free, so
  // the proof covers every size up to the lane count, every shift and every lane.
  assign source_wide = {1'b0, lane_i} + {1'b0, amount_i};
  assign source = (source_wide >= {1'b0, z_i}) ? AMOUNT_W'(source_wide - {1'b0, z_i})
      : AMOUNT_W'(source_wide);

  always_comb begin
    assume (z_i >= AMOUNT_W'(1) && z_i <= AMOUNT_W'(LANES));
    assume (amount_i < z_i);
    assume (lane_i < z_i);
  end

  always @(posedge clk_i) begin
    a_cyclic_shift : assert (shifted[lane_i] == data_i[source]);
    c_wrap_below_lanes : cover (z_i < AMOUNT_W'(LANES) && source_wide > {1'b0, z_i});
    c_wrap_all_lanes : cover (z_i == AMOUNT_W'(LANES) && source_wide > {1'b0, z_i});
    c_no_wrap_below_lanes : cover (z_i < AMOUNT_W'(LANES) && amount_i != '0
        && source_wide < {1'b0, z_i});
  end

endmodule
