// Cyclic shift of a block-column word by any amount below any size Z up to the lane count.
module kfec_ldpc_shift #(
    parameter int unsigned LANES = 96,
    parameter int unsigned WIDTH = 8,
    parameter int unsigned AMOUNT_W = $clog2(LANES + 1)
) (
    input  logic [   LANES-1:0][WIDTH-1:0] data_i,
    input  logic [AMOUNT_W-1:0]            z_i,       // lanes in use
    input  logic [AMOUNT_W-1:0]            amount_i,  // below z_i
    output logic [   LANES-1:0][WIDTH-1:0] data_o     // lane r < z_i takes (r + amount_i) mod z_i
);

  logic [AMOUNT_W-1:0] wrap;  // z_i - amount_i, 1 to z_i
  logic [AMOUNT_W:0][LANES-1:0][WIDTH-1:0] down;
  logic [AMOUNT_W:0][LANES-1:0][WIDTH-1:0] up;

  assign wrap    = z_i - amount_i;
  assign down[0] = data_i;
  assign up[0]   = data_i;

  // LOGARITHMIC STAGES
  // Lane r of the down shift takes lane r + amount, and of the up shift lane r - wrap.
  for (genvar b = 0; b < AMOUNT_W; b++) begin : g_stage
    localparam int unsigned STEP = 1 << b;
    for (genvar r = 0; r < LANES; r++) begin : g_lane
      if (r + STEP < LANES) begin : g_down_in
        assign down[b+1][r] = amount_i[b] ? down[b][r+STEP] : down[b][r];
      end else begin : g_down_out
        assign down[b+1][r] = amount_i[b] ? '0 : down[b][r];
      end
      if (r >= STEP) begin : g_up_in
        assign up[b+1][r] = wrap[b] ? up[b][r-STEP] : up[b][r];
      end else begin : g_up_out
        assign up[b+1][r] = wrap[b] ? '0 : up[b][r];
      end
    end
  end

  // LANE SELECT
  for (genvar r = 0; r < LANES; r++) begin : g_select
    assign data_o[r] = (AMOUNT_W'(r) < wrap) ? down[AMOUNT_W][r] : up[AMOUNT_W][r];
  end

endmodule
