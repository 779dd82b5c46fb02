// Two-port RAM with one read and one write port, built from flops or SRAM macros.
module kfec_ram_2p #(
    parameter  int unsigned DEPTH      = 64,
    parameter  int unsigned WIDTH      = 8,
    // Every gate's clock pin switches in every cycle, at about two thirds of a flop's clock
    // load, and a write clocks the whole group. With a write in every cycle the clock load of
    // 2 DEPTH / (3 GATE_WORDS) + GATE_WORDS WIDTH flops is least at GATE_WORDS near
    // sqrt(2 DEPTH / (3 WIDTH)), so the default is a power of two near that.
    parameter  int unsigned GATE_WORDS = 1 << ($clog2(2 * DEPTH / (3 * WIDTH) + 1) / 2),
    localparam int unsigned ADDR_W     = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i,
    input  logic [ WIDTH-1:0] wr_mask_i
);

  // MACRO SHAPES
  // Shapes that no array over FLOP_BITS_MAX would pick are left out.
  typedef enum int unsigned {
    SHAPE_256X16,
    SHAPE_256X32,
    SHAPE_512X8,
    SHAPE_512X16,
    SHAPE_512X32,
    SHAPE_1024X16,
    SHAPE_1024X32
  } shape_e;

  localparam int unsigned SHAPE_COUNT = 7;
  localparam int unsigned FLOP_BITS_MAX = 4096;

  function automatic int unsigned shape_depth(shape_e shape);
    case (shape)
      SHAPE_256X16, SHAPE_256X32: return 256;
      SHAPE_512X8, SHAPE_512X16, SHAPE_512X32: return 512;
      default: return 1024;
    endcase
  endfunction

  function automatic int unsigned shape_width(shape_e shape);
    case (shape)
      SHAPE_512X8: return 8;
      SHAPE_256X16, SHAPE_512X16, SHAPE_1024X16: return 16;
      default: return 32;
    endcase
  endfunction

  // Macro area in square microns with a 20 um ring around it, so that a shape
  // needing many small macros also pays for the spacing between them.
  function automatic int unsigned shape_footprint(shape_e shape);
    case (shape)
      SHAPE_256X16: return 81397;
      SHAPE_256X32: return 131459;
      SHAPE_512X8: return 78235;
      SHAPE_512X16: return 114977;
      SHAPE_512X32: return 188461;
      SHAPE_1024X16: return 188273;
      default: return 308602;
    endcase
  endfunction

  function automatic shape_e best_shape(int unsigned depth, int unsigned width);
    int unsigned cost;
    int unsigned best_cost = '1;
    shape_e best = SHAPE_256X16;
    for (int unsigned index = 0; index < SHAPE_COUNT; index++) begin
      shape_e shape = shape_e'(index);
      int unsigned tiles_deep = (depth + shape_depth(shape) - 1) / shape_depth(shape);
      int unsigned tiles_wide = (width + shape_width(shape) - 1) / shape_width(shape);
      cost = tiles_deep * tiles_wide * shape_footprint(shape);
      if (cost < best_cost) begin
        best_cost = cost;
        best = shape;
      end
    end
    return best;
  endfunction

  // MAPPING
  localparam bit USE_MACRO = DEPTH * WIDTH > FLOP_BITS_MAX;
  localparam shape_e SHAPE = best_shape(DEPTH, WIDTH);
  localparam int unsigned MACRO_DEPTH = shape_depth(SHAPE);
  localparam int unsigned MACRO_WIDTH = shape_width(SHAPE);
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned TILES_DEEP = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned TILES_WIDE = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned TILE_SEL_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W - MACRO_ADDR_W : 1;
  localparam int unsigned PADDED_W = TILES_WIDE * MACRO_WIDTH;
  localparam int unsigned MACRO_COUNT = USE_MACRO ? TILES_DEEP * TILES_WIDE : 1;
  localparam int unsigned MACRO_ROW = USE_MACRO ? TILES_WIDE : 0;  // macros per access
  localparam int unsigned GATE_LOG = $clog2(GATE_WORDS);
  localparam int unsigned GATE_COUNT = USE_MACRO ? 1 : (DEPTH + GATE_WORDS - 1) >> GATE_LOG;

  if ((GATE_WORDS & (GATE_WORDS - 1)) != 0 || GATE_WORDS == 0) begin : g_gate_words_check
    $error("GATE_WORDS must be a power of two, not %0d", GATE_WORDS);
  end

  logic [MACRO_COUNT-1:0] macro_rd_enable;
  logic [MACRO_COUNT-1:0] macro_wr_enable;
  logic [ GATE_COUNT-1:0] gate_enable;

  if (!USE_MACRO) begin : g_flop

    logic [GATE_COUNT-1:0] gate_clk;
    logic [     WIDTH-1:0] memory    [DEPTH];
    logic [    ADDR_W-1:0] wr_group;
    logic [    ADDR_W-1:0] wr_offset;
    logic [     WIDTH-1:0] rd_data_q;

    assign wr_offset = wr_addr_i & ADDR_W'(GATE_WORDS - 1);

    if (GATE_COUNT > 1) begin : g_group_select
      assign wr_group = wr_addr_i >> GATE_LOG;
    end else begin : g_one_group
      assign wr_group = '0;
    end

    // WORD GATES
    // A group of words is clocked only at the edge that writes one of them.
    for (genvar group = 0; group < GATE_COUNT; group++) begin : g_gate
      assign gate_enable[group] = wr_en_i && wr_group == ADDR_W'(group);

      kfec_clock_gate u_gate (
          .clk_i    (clk_i),
          .en_i     (gate_enable[group]),
          .test_en_i(1'b0),                // the block has no scan port yet
          .clk_o    (gate_clk[group])
      );
    end

    // FLOP ARRAY
    for (genvar word = 0; word < DEPTH; word++) begin : g_word
      logic [WIDTH-1:0] word_q;
      logic             word_select;

      assign word_select = wr_offset == ADDR_W'(word & (GATE_WORDS - 1));

`ifdef FORMAL
      // The formal tools take no derived clock, so the proofs see each word gate as the
      // write enable that it stands for.
      always_ff @(posedge clk_i) begin
        if (gate_enable[word>>GATE_LOG]) begin
          for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
            if (word_select && wr_mask_i[bit_index]) word_q[bit_index] <= wr_data_i[bit_index];
          end
        end
      end
`else
      always_ff @(posedge gate_clk[word>>GATE_LOG]) begin
        for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
          if (word_select && wr_mask_i[bit_index]) word_q[bit_index] <= wr_data_i[bit_index];
        end
      end
`endif

      assign memory[word] = word_q;
    end

    // READ PORT
    always_ff @(posedge clk_i) begin
      if (rd_en_i) rd_data_q <= memory[rd_addr_i];
    end

    assign rd_data_o = rd_data_q;
    assign macro_rd_enable = '0;
    assign macro_wr_enable = '0;

  end else begin : g_macro

    logic [  TILE_SEL_W-1:0]               rd_tile;
    logic [  TILE_SEL_W-1:0]               wr_tile;
    logic [MACRO_ADDR_W-1:0]               rd_row;
    logic [MACRO_ADDR_W-1:0]               wr_row;
    logic [    PADDED_W-1:0]               wr_data_padded;
    logic [    PADDED_W-1:0]               wr_mask_padded;
    logic [  TILES_DEEP-1:0]               tile_rd_enable;
    logic [  TILES_DEEP-1:0]               tile_wr_enable;
    logic [  TILES_DEEP-1:0]               tile_rd_select_q;
    logic [  TILES_DEEP-1:0][PADDED_W-1:0] tile_rd_data;
    logic [       WIDTH-1:0]               rd_data;

    assign gate_enable = '0;

    // ADDRESS DECODE
    if (TILES_DEEP > 1) begin : g_tile_decode
      assign rd_tile = rd_addr_i[ADDR_W-1:MACRO_ADDR_W];
      assign wr_tile = wr_addr_i[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_single_tile
      assign rd_tile = '0;
      assign wr_tile = '0;
    end

    assign rd_row = MACRO_ADDR_W'(rd_addr_i);
    assign wr_row = MACRO_ADDR_W'(wr_addr_i);
    assign wr_data_padded = PADDED_W'(wr_data_i);
    assign wr_mask_padded = PADDED_W'(wr_mask_i);

    // READ DATA SELECT
    always_ff @(posedge clk_i) begin
      if (rd_en_i) tile_rd_select_q <= tile_rd_enable;
    end

    always_comb begin
      rd_data = '0;
      for (int unsigned tile = 0; tile < TILES_DEEP; tile++) begin
        rd_data |= tile_rd_data[tile][WIDTH-1:0] & {WIDTH{tile_rd_select_q[tile]}};
      end
    end

    assign rd_data_o = rd_data;

    // MACRO TILES
    // A module name cannot be a parameter, so the instance shared by all shapes is a define.
    `define KFEC_RAM_2P_MACRO(macro_module) \
      macro_module u_macro ( \
          .A_CLK(clk_i), \
          .A_MEN(macro_wr_enable[INDEX]), \
          .A_WEN(1'b1), \
          .A_REN(1'b0), \
          .A_ADDR(wr_row), \
          .A_DIN(wr_data_padded[LSB+:MACRO_WIDTH]), \
          .A_DLY(1'b1), \
          .A_DOUT(), \
          .A_BM(wr_mask_padded[LSB+:MACRO_WIDTH]), \
          .A_BIST_CLK(1'b0), \
          .A_BIST_EN(1'b0), \
          .A_BIST_MEN(1'b0), \
          .A_BIST_WEN(1'b0), \
          .A_BIST_REN(1'b0), \
          .A_BIST_ADDR('0), \
          .A_BIST_DIN('0), \
          .A_BIST_BM('0), \
          .B_CLK(clk_i), \
          .B_MEN(macro_rd_enable[INDEX]), \
          .B_WEN(1'b0), \
          .B_REN(1'b1), \
          .B_ADDR(rd_row), \
          .B_DIN('0), \
          .B_DLY(1'b1), \
          .B_DOUT(tile_rd_data[d][LSB+:MACRO_WIDTH]), \
          .B_BM('0), \
          .B_BIST_CLK(1'b0), \
          .B_BIST_EN(1'b0), \
          .B_BIST_MEN(1'b0), \
          .B_BIST_WEN(1'b0), \
          .B_BIST_REN(1'b0), \
          .B_BIST_ADDR('0), \
          .B_BIST_DIN('0), \
          .B_BIST_BM('0) \
      );

    for (genvar d = 0; d < TILES_DEEP; d++) begin : g_deep
      assign tile_rd_enable[d] = rd_en_i && (rd_tile == TILE_SEL_W'(d));
      assign tile_wr_enable[d] = wr_en_i && (wr_tile == TILE_SEL_W'(d));

      for (genvar w = 0; w < TILES_WIDE; w++) begin : g_wide
        localparam int unsigned INDEX = d * TILES_WIDE + w;
        localparam int unsigned LSB = w * MACRO_WIDTH;

        assign macro_rd_enable[INDEX] = tile_rd_enable[d];
        assign macro_wr_enable[INDEX] = tile_wr_enable[d];

        case (SHAPE)
          SHAPE_256X16: begin : g_256x16
            `KFEC_RAM_2P_MACRO(RM_IHPSG13_2P_256x16_c2_bm_bist)
          end
          SHAPE_256X32: begin : g_256x32
            `KFEC_RAM_2P_MACRO(RM_IHPSG13_2P_256x32_c2_bm_bist)
          end
          SHAPE_512X8: begin : g_512x8
            `KFEC_RAM_2P_MACRO(RM_IHPSG13_2P_512x8_c2_bm_bist)
          end
          SHAPE_512X16: begin : g_512x16
            `KFEC_RAM_2P_MACRO(RM_IHPSG13_2P_512x16_c2_bm_bist)
          end
          SHAPE_512X32: begin : g_512x32
            `KFEC_RAM_2P_MACRO(RM_IHPSG13_2P_512x32_c2_bm_bist)
          end
          SHAPE_1024X16: begin : g_1024x16
            `KFEC_RAM_2P_MACRO(RM_IHPSG13_2P_1024x16_c2_bm_bist)
          end
          SHAPE_1024X32: begin : g_1024x32
            `KFEC_RAM_2P_MACRO(RM_IHPSG13_2P_1024x32_c2_bm_bist)
          end
        endcase
      end
    end

    `undef KFEC_RAM_2P_MACRO

  end

endmodule
