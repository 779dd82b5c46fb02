// Single-port RAM built from flops or SRAM macros.
module kfec_ram_1p #(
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
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wr_data_i,
    input  logic [ WIDTH-1:0] wr_mask_i,
    output logic [ WIDTH-1:0] rd_data_o
);

  // MACRO SHAPES
  // Shapes that no array over FLOP_BITS_MAX would pick are left out.
  typedef enum int unsigned {
    SHAPE_64X64,
    SHAPE_256X32,
    SHAPE_256X48,
    SHAPE_256X64,
    SHAPE_512X16,
    SHAPE_512X32,
    SHAPE_512X64,
    SHAPE_1024X16,
    SHAPE_1024X32,
    SHAPE_1024X64,
    SHAPE_2048X64,
    SHAPE_4096X8,
    SHAPE_4096X16
  } shape_e;

  localparam int unsigned SHAPE_COUNT = 13;
  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam int unsigned FOLD_LOG_MAX = 6;
  localparam int unsigned MACRO_WIDTH_MAX = 64;

  function automatic int unsigned shape_depth(shape_e shape);
    case (shape)
      SHAPE_64X64: return 64;
      SHAPE_256X32, SHAPE_256X48, SHAPE_256X64: return 256;
      SHAPE_512X16, SHAPE_512X32, SHAPE_512X64: return 512;
      SHAPE_1024X16, SHAPE_1024X32, SHAPE_1024X64: return 1024;
      SHAPE_2048X64: return 2048;
      default: return 4096;
    endcase
  endfunction

  function automatic int unsigned shape_width(shape_e shape);
    case (shape)
      SHAPE_4096X8: return 8;
      SHAPE_512X16, SHAPE_1024X16, SHAPE_4096X16: return 16;
      SHAPE_256X32, SHAPE_512X32, SHAPE_1024X32: return 32;
      SHAPE_256X48: return 48;
      default: return 64;
    endcase
  endfunction

  // Macro area in square microns with a 20 um ring around it, so that a shape
  // needing many small macros also pays for the spacing between them.
  function automatic int unsigned shape_footprint(shape_e shape);
    case (shape)
      SHAPE_64X64: return 86043;
      SHAPE_256X32: return 72505;
      SHAPE_256X48: return 101060;
      SHAPE_256X64: return 130911;
      SHAPE_512X16: return 64035;
      SHAPE_512X32: return 105639;
      SHAPE_512X64: return 190735;
      SHAPE_1024X16: return 104204;
      SHAPE_1024X32: return 171907;
      SHAPE_1024X64: return 310384;
      SHAPE_2048X64: return 549681;
      SHAPE_4096X8: return 182217;
      default: return 300606;
    endcase
  endfunction

  // A narrow array is folded when that is cheaper: 2**fold_log consecutive
  // words share one macro row, and a write masks the other words of the row.
  // Folding is safe here because a single port never reads and writes at once.
  function automatic int unsigned best_choice(int unsigned depth, int unsigned width);
    int unsigned cost;
    int unsigned best_cost = '1;
    int unsigned best = 0;
    for (int unsigned fold_log = 0; fold_log <= FOLD_LOG_MAX; fold_log++) begin
      int unsigned rows = (depth + (1 << fold_log) - 1) >> fold_log;
      int unsigned folded_width = width << fold_log;
      if (fold_log == 0 || folded_width <= MACRO_WIDTH_MAX) begin
        for (int unsigned index = 0; index < SHAPE_COUNT; index++) begin
          shape_e shape = shape_e'(index);
          int unsigned tiles_deep = (rows + shape_depth(shape) - 1) / shape_depth(shape);
          int unsigned tiles_wide = (folded_width + shape_width(shape) - 1) / shape_width(shape);
          cost = tiles_deep * tiles_wide * shape_footprint(shape);
          if (cost < best_cost) begin
            best_cost = cost;
            best = fold_log * SHAPE_COUNT + index;
          end
        end
      end
    end
    return best;
  endfunction

  // MAPPING
  localparam bit USE_MACRO = DEPTH * WIDTH > FLOP_BITS_MAX;
  localparam int unsigned CHOICE = best_choice(DEPTH, WIDTH);
  localparam shape_e SHAPE = shape_e'(CHOICE % SHAPE_COUNT);
  localparam int unsigned FOLD_LOG = CHOICE / SHAPE_COUNT;
  localparam int unsigned FOLD = 1 << FOLD_LOG;  // words per macro row
  localparam int unsigned ROWS = (DEPTH + FOLD - 1) / FOLD;
  localparam int unsigned FOLDED_W = WIDTH * FOLD;
  localparam int unsigned MACRO_DEPTH = shape_depth(SHAPE);
  localparam int unsigned MACRO_WIDTH = shape_width(SHAPE);
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned TILES_DEEP = (ROWS + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned TILES_WIDE = (FOLDED_W + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned TILE_SHIFT = FOLD_LOG + MACRO_ADDR_W;
  localparam int unsigned TILE_SEL_W = (ADDR_W > TILE_SHIFT) ? ADDR_W - TILE_SHIFT : 1;
  localparam int unsigned PADDED_W = TILES_WIDE * MACRO_WIDTH;
  localparam int unsigned MACRO_COUNT = USE_MACRO ? TILES_DEEP * TILES_WIDE : 1;
  localparam int unsigned MACRO_ROW = USE_MACRO ? TILES_WIDE : 0;  // macros per access
  localparam int unsigned GATE_LOG = $clog2(GATE_WORDS);
  localparam int unsigned GATE_COUNT = USE_MACRO ? 1 : (DEPTH + GATE_WORDS - 1) >> GATE_LOG;

  if ((GATE_WORDS & (GATE_WORDS - 1)) != 0 || GATE_WORDS == 0) begin : g_gate_words_check
    $error("GATE_WORDS must be a power of two, not %0d", GATE_WORDS);
  end

  logic rd_access;
  logic wr_access;
  logic [MACRO_COUNT-1:0] macro_enable;
  logic [GATE_COUNT-1:0] gate_enable;

  assign rd_access = en_i && !we_i;
  assign wr_access = en_i && we_i;

  if (!USE_MACRO) begin : g_flop

    logic [GATE_COUNT-1:0] gate_clk;
    logic [     WIDTH-1:0] memory    [DEPTH];
    logic [    ADDR_W-1:0] wr_group;
    logic [    ADDR_W-1:0] wr_offset;
    logic [     WIDTH-1:0] rd_data_q;

    assign wr_offset = addr_i & ADDR_W'(GATE_WORDS - 1);

    if (GATE_COUNT > 1) begin : g_group_select
      assign wr_group = addr_i >> GATE_LOG;
    end else begin : g_one_group
      assign wr_group = '0;
    end

    // WORD GATES
    // A group of words is clocked only at the edge that writes one of them.
    for (genvar group = 0; group < GATE_COUNT; group++) begin : g_gate
      assign gate_enable[group] = wr_access && wr_group == ADDR_W'(group);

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
      if (rd_access) rd_data_q <= memory[addr_i];
    end

    assign rd_data_o = rd_data_q;
    assign macro_enable = '0;

  end else begin : g_macro

    logic [  TILE_SEL_W-1:0]               tile;
    logic [MACRO_ADDR_W-1:0]               row;
    logic [        FOLD-1:0]               lane_enable;
    logic [    FOLDED_W-1:0]               wr_mask_folded;
    logic [    PADDED_W-1:0]               wr_data_padded;
    logic [    PADDED_W-1:0]               wr_mask_padded;
    logic [  TILES_DEEP-1:0]               tile_enable;
    logic [  TILES_DEEP-1:0]               tile_rd_select_q;
    logic [  TILES_DEEP-1:0][PADDED_W-1:0] tile_rd_data;
    logic [    FOLDED_W-1:0]               rd_row_data;

    assign gate_enable = '0;

    // ADDRESS DECODE
    if (TILES_DEEP > 1) begin : g_tile_decode
      assign tile = addr_i[ADDR_W-1:TILE_SHIFT];
    end else begin : g_single_tile
      assign tile = '0;
    end

    assign row = MACRO_ADDR_W'(addr_i >> FOLD_LOG);

    // WRITE LANES
    for (genvar lane = 0; lane < FOLD; lane++) begin : g_lane
      assign wr_mask_folded[lane*WIDTH+:WIDTH] = wr_mask_i & {WIDTH{lane_enable[lane]}};
    end

    assign wr_data_padded = PADDED_W'({FOLD{wr_data_i}});
    assign wr_mask_padded = PADDED_W'(wr_mask_folded);

    // READ DATA SELECT
    always_ff @(posedge clk_i) begin
      if (rd_access) tile_rd_select_q <= tile_enable;
    end

    always_comb begin
      rd_row_data = '0;
      for (int unsigned index = 0; index < TILES_DEEP; index++) begin
        rd_row_data |= tile_rd_data[index][FOLDED_W-1:0] & {FOLDED_W{tile_rd_select_q[index]}};
      end
    end

    if (FOLD > 1) begin : g_fold
      logic [FOLD-1:0] lane_rd_select_q;

      for (genvar lane = 0; lane < FOLD; lane++) begin : g_lane_decode
        assign lane_enable[lane] = addr_i[FOLD_LOG-1:0] == FOLD_LOG'(lane);
      end

      always_ff @(posedge clk_i) begin
        if (rd_access) lane_rd_select_q <= lane_enable;
      end

      always_comb begin
        rd_data_o = '0;
        for (int unsigned lane = 0; lane < FOLD; lane++) begin
          rd_data_o |= rd_row_data[lane*WIDTH+:WIDTH] & {WIDTH{lane_rd_select_q[lane]}};
        end
      end
    end else begin : g_unfolded
      assign lane_enable = 1'b1;
      assign rd_data_o   = rd_row_data;
    end

    // MACRO TILES
    // A module name cannot be a parameter, so the instance shared by all shapes is a define.
    `define KFEC_RAM_1P_MACRO(macro_module) \
      macro_module u_macro ( \
          .A_CLK(clk_i), \
          .A_MEN(macro_enable[INDEX]), \
          .A_WEN(we_i), \
          .A_REN(rd_access), \
          .A_ADDR(row), \
          .A_DIN(wr_data_padded[LSB+:MACRO_WIDTH]), \
          .A_DLY(1'b1), \
          .A_DOUT(tile_rd_data[d][LSB+:MACRO_WIDTH]), \
          .A_BM(wr_mask_padded[LSB+:MACRO_WIDTH]), \
          .A_BIST_CLK(1'b0), \
          .A_BIST_EN(1'b0), \
          .A_BIST_MEN(1'b0), \
          .A_BIST_WEN(1'b0), \
          .A_BIST_REN(1'b0), \
          .A_BIST_ADDR('0), \
          .A_BIST_DIN('0), \
          .A_BIST_BM('0) \
      );

    for (genvar d = 0; d < TILES_DEEP; d++) begin : g_deep
      assign tile_enable[d] = en_i && (tile == TILE_SEL_W'(d));

      for (genvar w = 0; w < TILES_WIDE; w++) begin : g_wide
        localparam int unsigned INDEX = d * TILES_WIDE + w;
        localparam int unsigned LSB = w * MACRO_WIDTH;

        assign macro_enable[INDEX] = tile_enable[d];

        case (SHAPE)
          SHAPE_64X64: begin : g_64x64
            `KFEC_RAM_1P_MACRO(RM_IHPSG13_1P_64x64_c2_bm_bist)
          end
          SHAPE_256X32: begin : g_256x32
            `KFEC_RAM_1P_MACRO(RM_IHPSG13_1P_256x32_c2_bm_bist)
          end
          SHAPE_256X48: begin : g_256x48
            `KFEC_RAM_1P_MACRO(RM_IHPSG13_1P_256x48_c2_bm_bist)
          end
          SHAPE_256X64: begin : g_256x64
            `KFEC_RAM_1P_MACRO(RM_IHPSG13_1P_256x64_c2_bm_bist)
          end
          SHAPE_512X16: begin : g_512x16
            `KFEC_RAM_1P_MACRO(RM_IHPSG13_1P_512x16_c2_bm_bist)
          end
          SHAPE_512X32: begin : g_512x32
            `KFEC_RAM_1P_MACRO(RM_IHPSG13_1P_512x32_c2_bm_bist)
          end
          SHAPE_512X64: begin : g_512x64
            `KFEC_RAM_1P_MACRO(RM_IHPSG13_1P_512x64_c2_bm_bist)
          end
          SHAPE_1024X16: begin : g_1024x16
            `KFEC_RAM_1P_MACRO(RM_IHPSG13_1P_1024x16_c2_bm_bist)
          end
          SHAPE_1024X32: begin : g_1024x32
            `KFEC_RAM_1P_MACRO(RM_IHPSG13_1P_1024x32_c2_bm_bist)
          end
          SHAPE_1024X64: begin : g_1024x64
            `KFEC_RAM_1P_MACRO(RM_IHPSG13_1P_1024x64_c2_bm_bist)
          end
          SHAPE_2048X64: begin : g_2048x64
            `KFEC_RAM_1P_MACRO(RM_IHPSG13_1P_2048x64_c2_bm_bist)
          end
          SHAPE_4096X8: begin : g_4096x8
            `KFEC_RAM_1P_MACRO(RM_IHPSG13_1P_4096x8_c3_bm_bist)
          end
          SHAPE_4096X16: begin : g_4096x16
            `KFEC_RAM_1P_MACRO(RM_IHPSG13_1P_4096x16_c3_bm_bist)
          end
        endcase
      end
    end

    `undef KFEC_RAM_1P_MACRO

  end

endmodule
