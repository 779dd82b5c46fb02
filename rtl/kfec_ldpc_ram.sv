// Lane-wide two-port memory of the LDPC decoder, cut by lanes into RAMs the wrapper keeps in flops.
module kfec_ldpc_ram #(
    parameter  int unsigned DEPTH       = 24,
    parameter  int unsigned LANES       = 96,
    parameter  int unsigned LANE_W      = 8,
    parameter  int unsigned SLICE_LANES = 16,
    localparam int unsigned ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                          clk_i,
    input  logic                          rd_en_i,
    input  logic [ADDR_W-1:0]             rd_addr_i,
    output logic [ LANES-1:0][LANE_W-1:0] rd_data_o,
    input  logic                          wr_en_i,
    input  logic [ADDR_W-1:0]             wr_addr_i,
    input  logic [ LANES-1:0][LANE_W-1:0] wr_data_i
);

  localparam int unsigned SLICES = (LANES + SLICE_LANES - 1) / SLICE_LANES;

  // SLICES
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    localparam int unsigned FIRST = slice * SLICE_LANES;
    localparam int unsigned COUNT = (FIRST + SLICE_LANES <= LANES) ? SLICE_LANES : LANES - FIRST;
    localparam int unsigned WIDTH = COUNT * LANE_W;

    kfec_ram_2p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en_i),
        .rd_addr_i(rd_addr_i),
        .rd_data_o(rd_data_o[FIRST+:COUNT]),
        .wr_en_i  (wr_en_i),
        .wr_addr_i(wr_addr_i),
        .wr_data_i(wr_data_i[FIRST+:COUNT]),
        .wr_mask_i({WIDTH{1'b1}})
    );
  end

endmodule
