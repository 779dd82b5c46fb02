// Extrinsic banks, hard-decision copies and NII storage of the turbo decoder.
module kfec_turbo_mem
  import kfec_pkg::*;
  import kfec_turbo_pkg::*;
#(
    parameter int unsigned MAX_K = K_MAX
) (
    input logic clk_i,
    input logic rst_ni,
    // block and half-iteration
    input logic [K_W-1:0] ctrl_mem_k_i,
    input logic ctrl_mem_code_i,
    input logic ctrl_mem_copy_i,  // copy written by the engines
    input logic ctrl_mem_copy_load_i,  // the copy takes the block size
    // extrinsic reads
    input logic fetch_mem_ext_rd_en_i,
    // A reduced MAX_K leaves the upper offset bits unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [PAIR-1:0][LLR_OFFSET_W-1:0] fetch_mem_ext_rd_offset_i,  // [parity]
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [LLR_BANKS-1:0][EXT_WORD_W-1:0] mem_fetch_ext_rd_data_o,  // [bank], registered
    // extrinsic and decision writes, per engine
    input logic [1:0] siso_mem_out_valid_i,
    input kfec_siso_out_pair_t [1:0] siso_mem_out_i,
    // window NII, per engine
    input logic [1:0] siso_mem_nii_rd_en_i,
    input logic [1:0][NII_ADDR_W-1:0] siso_mem_nii_rd_addr_i,
    output kfec_nii_vec_t [1:0] mem_siso_nii_rd_data_o,
    input logic [1:0] siso_mem_nii_wr_en_i,
    input logic [1:0][NII_ADDR_W-1:0] siso_mem_nii_wr_addr_i,
    input kfec_nii_vec_t [1:0] siso_mem_nii_wr_data_i,
    // segment-boundary NII: alpha at t = M of engine 0, beta at t = 0 of engine 1
    input logic siso_mem_alpha_end_valid_i,
    input kfec_nii_vec_t siso_mem_alpha_end_i,
    input logic siso_mem_beta_start_valid_i,
    input kfec_nii_vec_t siso_mem_beta_start_i,
    output kfec_nii_vec_t mem_ctrl_nii_alpha_o,  // of ctrl_mem_code_i
    output kfec_nii_vec_t mem_ctrl_nii_beta_o,
    // hard-decision reads in natural order, latency 3
    input logic ctrl_mem_hd_rd_en_i,
    input logic ctrl_mem_hd_rd_copy_i,
    input logic [HD_ADDR_W-1:0] ctrl_mem_hd_rd_addr_i,
    output logic [HD_WORD_W-1:0] mem_ctrl_hd_rd_data_o,
    input logic out_dec_hd_rd_en_i,
    input logic out_dec_hd_rd_copy_i,
    input logic [HD_ADDR_W-1:0] out_dec_hd_rd_addr_i,
    output logic dec_out_hd_rd_valid_o,
    output logic [HD_WORD_W-1:0] dec_out_hd_rd_data_o,
    output logic mem_hd_rd_busy_o
);

  localparam int unsigned BANK_DEPTH = MAX_K / 4;
  localparam int unsigned BANK_AW = $clog2(BANK_DEPTH);
  localparam int unsigned HD_HALF_W = HD_WORD_W / PAIR;  // offsets of one half in a RAM word
  localparam int unsigned HD_RAM_W = 2 * HD_HALF_W;  // {half 1, half 0}
  localparam int unsigned HD_OFFSET_BIT_W = $clog2(HD_HALF_W);
  localparam int unsigned HD_SHIFT_W = HD_OFFSET_BIT_W;
  localparam int unsigned HD_COPY_WORDS = (BANK_DEPTH + HD_HALF_W - 1) / HD_HALF_W;
  localparam int unsigned HD_WORD_AW = $clog2(HD_COPY_WORDS);  // word inside a copy
  localparam int unsigned HD_RAM_AW = HD_WORD_AW + 1;  // {copy, word}
  localparam int unsigned HD_DEPTH = 2 ** HD_RAM_AW;
  localparam int unsigned HD_LOWER_W = HD_HALF_W - 2;  // (K / 4) mod 8 is at most 6
  localparam int unsigned HD_LOWER_WORDS = 3;  // words split to split + 2 of each copy
  localparam logic [1:0] HD_LOWER_HELD = 2'(HD_LOWER_WORDS);  // lower bits from the last read
  localparam int unsigned NW_MAX = (MAX_K / 2 + WINDOW - 1) / WINDOW;
  localparam int unsigned NII_DEPTH = 2 * NW_MAX;
  localparam int unsigned NII_AW = $clog2(NII_DEPTH);
  localparam int unsigned NII_W = $bits(kfec_nii_vec_t);
  localparam int unsigned NUM_PORTS = 2;  // hard-decision readers
  localparam int unsigned PORT_CRC = 0;
  localparam int unsigned PORT_OUT = 1;

  typedef logic [HD_LOWER_W-1:0] hd_lower_t;

  // Natural-order read of one hard-decision word.
  typedef struct packed {
    logic                  copy;
    logic                  upper;      // the word lies at or above the split
    logic [1:0]            lower_src;  // source of the bits below the shift
    logic [HD_SHIFT_W-1:0] shift;      // (K / 4) mod 8
    logic                  k_half;     // only the low byte lies below K
  } hd_read_t;

  // EXTRINSIC
  logic [LLR_BANKS-1:0][EXT_WORD_W-1:0] ext_rd_data;
  logic [LLR_BANKS-1:0][EXT_WORD_W-1:0] ext_rd_data_q;
  logic ext_rd_valid_q;
  logic [LLR_BANKS-1:0] ext_wr_en;
  logic [LLR_BANKS-1:0][LLR_OFFSET_W-1:0] ext_wr_offset;
  logic [LLR_BANKS-1:0][EXT_WORD_W-1:0] ext_wr_data;
  logic [EXT_WORD_W-1:0] ext_wr_mask;
  logic [LLR_BANKS-1:0] bank_engine;  // engine writing each bank

  // HARD DECISIONS
  logic [HD_ADDR_W-1:0] hd_split;  // first natural word that holds half 1
  logic [HD_SHIFT_W-1:0] hd_shift;
  logic [PAIR-1:0] hd_wr_en;  // [parity]
  logic [PAIR-1:0][HD_RAM_AW-1:0] hd_wr_addr;
  logic [PAIR-1:0][HD_RAM_W-1:0] hd_wr_data;
  logic [PAIR-1:0][HD_RAM_W-1:0] hd_wr_mask;
  logic [1:0][HD_LOWER_WORDS-1:0][PAIR-1:0][HD_LOWER_W-1:0] hd_lower_wr;  // [copy][word][parity]
  hd_lower_t [HD_LOWER_WORDS-1:0][PAIR-1:0] hd_lower_wr_data;
  hd_lower_t [1:0][HD_LOWER_WORDS-1:0][PAIR-1:0] hd_lower_q;
  logic [NUM_PORTS-1:0] port_en;
  logic [NUM_PORTS-1:0] port_copy;
  logic [NUM_PORTS-1:0][HD_ADDR_W-1:0] port_addr;
  hd_read_t [NUM_PORTS-1:0] port_read;
  logic [NUM_PORTS-1:0][HD_WORD_AW-1:0] port_word;
  logic [NUM_PORTS-1:0] port_valid_s1;
  logic [NUM_PORTS-1:0] port_valid_s2;
  logic [NUM_PORTS-1:0] port_valid_s3;
  hd_read_t [NUM_PORTS-1:0] port_read_s1;
  hd_read_t [NUM_PORTS-1:0] port_read_s2;
  hd_lower_t [NUM_PORTS-1:0][PAIR-1:0] port_held_q;  // lower bits for the next word
  logic [NUM_PORTS-1:0][HD_WORD_W-1:0] port_data_s3;
  logic hd_rd_en;
  logic hd_rd_port;
  logic [HD_RAM_AW-1:0] hd_rd_addr;
  logic [PAIR-1:0][HD_RAM_W-1:0] hd_rd_data;
  logic hd_rd_valid_q;
  logic [PAIR-1:0][HD_RAM_W-1:0] hd_rd_data_q;
  logic [1:0][K_W-1:0] copy_k_q;  // block size each copy was written for

  // NII
  kfec_nii_vec_t [1:0] nii_alpha_q;  // [code]
  kfec_nii_vec_t [1:0] nii_beta_q;

  // WRITE CROSSBAR
  // Per parity the engines write opposite segment halves at one offset, so bank (h, b)
  // takes parity b of engine h ^ half of engine 0.
  always_comb begin
    for (int unsigned bank = 0; bank < LLR_BANKS; bank++) begin
      bank_engine[bank] = bank[1] ^ siso_mem_out_i[0][bank[0]].half;
    end
  end

  always_comb begin
    ext_wr_mask = EXT_WORD_W'({EXT_W{1'b1}});
    if (ctrl_mem_code_i) begin
      ext_wr_mask[EXT_BIT_D2] = 1'b1;
    end else begin
      ext_wr_mask[EXT_BIT_D1] = 1'b1;
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < LLR_BANKS; bank++) begin
      // The changed flag is for the iteration control only.
      /* verilator lint_off UNUSEDSIGNAL */
      kfec_siso_out_t out;
      /* verilator lint_on UNUSEDSIGNAL */
      out                 = siso_mem_out_i[bank_engine[bank]][bank[0]];
      ext_wr_en[bank]     = siso_mem_out_valid_i[bank_engine[bank]];
      ext_wr_offset[bank] = out.offset;
      ext_wr_data[bank]   = {out.decision, out.decision, out.ext};
    end
  end

  // HARD-DECISION WRITES
  // Word a of a copy holds offsets 8a to 8a + 7 of both segment halves, half 0 in the low
  // byte, so the two decisions of one parity in a cycle are one masked write.
  assign hd_split = HD_ADDR_W'(ctrl_mem_k_i >> (HD_BIT_W + 1));
  assign hd_shift = ctrl_mem_k_i[HD_BIT_W:2];

  always_comb begin
    hd_lower_wr      = '0;
    hd_lower_wr_data = '0;
    for (int unsigned b = 0; b < PAIR; b++) begin
      logic [LLR_OFFSET_W-1:0] offset;
      logic [             1:0] engine;  // [half]
      logic [         M_W-1:0] shifted;  // offset of half 1 plus the shift
      offset        = siso_mem_out_i[0][b].offset;
      engine[0]     = siso_mem_out_i[0][b].half;
      engine[1]     = !siso_mem_out_i[0][b].half;
      hd_wr_en[b]   = |siso_mem_out_valid_i;
      hd_wr_addr[b] = {ctrl_mem_copy_i, HD_WORD_AW'(offset >> HD_OFFSET_BIT_W)};
      for (int unsigned h = 0; h < 2; h++) begin
        hd_wr_data[b][h*HD_HALF_W+:HD_HALF_W] = {HD_HALF_W{siso_mem_out_i[engine[h]][b].decision}};
        hd_wr_mask[b][h*HD_HALF_W+:HD_HALF_W] =
            HD_HALF_W'(siso_mem_out_valid_i[engine[h]]) << offset[HD_OFFSET_BIT_W-1:0];
      end

      // LOWER BITS OF THE WORDS FROM THE SPLIT ON
      if (siso_mem_out_valid_i[engine[0]] && (HD_ADDR_W'(offset >> HD_OFFSET_BIT_W) == hd_split)
          && (offset[HD_OFFSET_BIT_W-1:0] < hd_shift)) begin
        hd_lower_wr[ctrl_mem_copy_i][0][b][offset[HD_OFFSET_BIT_W-1:0]] = 1'b1;
        hd_lower_wr_data[0][b] = {HD_LOWER_W{siso_mem_out_i[engine[0]][b].decision}};
      end
      shifted = M_W'(offset) + M_W'(hd_shift);
      for (int unsigned word = 1; word < HD_LOWER_WORDS; word++) begin
        if (siso_mem_out_valid_i[engine[1]] && ((shifted >> HD_OFFSET_BIT_W) == M_W'(word))
            && (shifted[HD_OFFSET_BIT_W-1:0] < hd_shift)) begin
          hd_lower_wr[ctrl_mem_copy_i][word][b][shifted[HD_OFFSET_BIT_W-1:0]] = 1'b1;
          hd_lower_wr_data[word][b] = {HD_LOWER_W{siso_mem_out_i[engine[1]][b].decision}};
        end
      end
    end
  end

  // EXTRINSIC BANKS
  for (genvar bank = 0; bank < LLR_BANKS; bank++) begin : g_ext_bank
    kfec_ram_2p #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(EXT_WORD_W)
    ) u_ext_ram (
        .clk_i    (clk_i),
        .rd_en_i  (fetch_mem_ext_rd_en_i),
        .rd_addr_i(fetch_mem_ext_rd_offset_i[bank%PAIR][BANK_AW-1:0]),
        .rd_data_o(ext_rd_data[bank]),
        .wr_en_i  (ext_wr_en[bank]),
        .wr_addr_i(ext_wr_offset[bank][BANK_AW-1:0]),
        .wr_data_i(ext_wr_data[bank]),
        .wr_mask_i(ext_wr_mask)
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ext_rd_valid_q <= 1'b0;
    end else begin
      ext_rd_valid_q <= fetch_mem_ext_rd_en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ext_rd_valid_q) begin
      ext_rd_data_q <= ext_rd_data;
    end
  end

  assign mem_fetch_ext_rd_data_o = ext_rd_data_q;

  // HARD-DECISION READ MAPPING
  // Natural word w holds pair indices 8w to 8w + 7 of both parities. Below the split word
  // (K / 32) it is the half-0 byte of RAM word w. From the split on, with u = w - split and
  // s = (K / 4) mod 8, bit j >= s is bit j - s of the half-1 byte of RAM word u and bit
  // j < s is bit j - s + 8 of word u - 1, which the same reader fetched with its previous
  // word. The split word takes those bits from half 0 instead, and a reader may start up
  // to two words past the split (F is at most 63), so the low s bits of words split to
  // split + 2 of each copy are also kept in flops. A copy keeps the size of the block it
  // was written for, because the output unit reads it while the next block runs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_k_q <= '0;
    end else if (ctrl_mem_copy_load_i) begin
      copy_k_q[ctrl_mem_copy_i] <= ctrl_mem_k_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned copy = 0; copy < 2; copy++) begin
      for (int unsigned word = 0; word < HD_LOWER_WORDS; word++) begin
        for (int unsigned b = 0; b < PAIR; b++) begin
          for (int unsigned j = 0; j < HD_LOWER_W; j++) begin
            if (hd_lower_wr[copy][word][b][j]) begin
              hd_lower_q[copy][word][b][j] <= hd_lower_wr_data[word][b][j];
            end
          end
        end
      end
    end
  end

  assign port_en[PORT_CRC]   = ctrl_mem_hd_rd_en_i;
  assign port_copy[PORT_CRC] = ctrl_mem_hd_rd_copy_i;
  assign port_addr[PORT_CRC] = ctrl_mem_hd_rd_addr_i;
  assign port_en[PORT_OUT]   = out_dec_hd_rd_en_i;
  assign port_copy[PORT_OUT] = out_dec_hd_rd_copy_i;
  assign port_addr[PORT_OUT] = out_dec_hd_rd_addr_i;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      logic [      K_W-1:0] size;
      logic [HD_ADDR_W-1:0] split;
      logic [HD_ADDR_W-1:0] above;  // words past the split
      logic [HD_ADDR_W-1:0] last_word;
      size                   = copy_k_q[port_copy[p]];
      split                  = HD_ADDR_W'(size >> (HD_BIT_W + 1));
      above                  = port_addr[p] - split;
      last_word              = HD_ADDR_W'((size - K_W'(1)) >> HD_BIT_W);
      port_read[p].copy      = port_copy[p];
      port_read[p].upper     = (port_addr[p] >= split);
      port_read[p].lower_src = (above < HD_ADDR_W'(HD_LOWER_WORDS)) ? 2'(above) : HD_LOWER_HELD;
      port_read[p].shift     = size[HD_BIT_W:2];
      port_read[p].k_half    = (port_addr[p] == last_word) && size[HD_BIT_W-1];
      port_word[p]           = HD_WORD_AW'(port_read[p].upper ? above : port_addr[p]);
    end
  end

  // Both readers share the read port of each RAM. The CRC reader never issues in a cycle
  // with an output read, so the output unit always sees its fixed latency.
  assign hd_rd_en   = port_en[PORT_OUT] || port_en[PORT_CRC];
  assign hd_rd_port = port_en[PORT_OUT] ? 1'(PORT_OUT) : 1'(PORT_CRC);
  assign hd_rd_addr = {port_copy[hd_rd_port], port_word[hd_rd_port]};

  // HARD-DECISION COPIES
  for (genvar b = 0; b < PAIR; b++) begin : g_hd_ram
    kfec_ram_2p #(
        .DEPTH(HD_DEPTH),
        .WIDTH(HD_RAM_W)
    ) u_hd_ram (
        .clk_i    (clk_i),
        .rd_en_i  (hd_rd_en),
        .rd_addr_i(hd_rd_addr),
        .rd_data_o(hd_rd_data[b]),
        .wr_en_i  (hd_wr_en[b]),
        .wr_addr_i(hd_wr_addr[b]),
        .wr_data_i(hd_wr_data[b]),
        .wr_mask_i(hd_wr_mask[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hd_rd_valid_q <= 1'b0;
    end else begin
      hd_rd_valid_q <= hd_rd_en;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hd_rd_valid_q) begin
      hd_rd_data_q <= hd_rd_data;
    end
  end

  // HARD-DECISION READ PIPELINE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_s1 <= '0;
      port_valid_s2 <= '0;
      port_valid_s3 <= '0;
    end else begin
      port_valid_s1 <= port_en;
      port_valid_s2 <= port_valid_s1;
      port_valid_s3 <= port_valid_s2;
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    always_ff @(posedge clk_i) begin
      if (port_en[p]) begin
        port_read_s1[p] <= port_read[p];
      end
    end

    always_ff @(posedge clk_i) begin
      if (port_valid_s1[p]) begin
        port_read_s2[p] <= port_read_s1[p];
      end
    end

    logic      [HD_WORD_W-1:0] merged;
    logic      [HD_WORD_W-1:0] k_mask;
    hd_lower_t [     PAIR-1:0] held;

    always_comb begin
      for (int unsigned b = 0; b < PAIR; b++) begin
        logic      [HD_HALF_W-1:0] half0;
        logic      [HD_HALF_W-1:0] half1;
        logic      [HD_HALF_W-1:0] below;  // bits under the shift
        logic      [HD_HALF_W-1:0] field;
        hd_lower_t [          3:0] source;
        half0     = hd_rd_data_q[b][HD_HALF_W-1:0];
        half1     = hd_rd_data_q[b][HD_RAM_W-1:HD_HALF_W];
        source[0] = hd_lower_q[port_read_s2[p].copy][0][b];
        source[1] = hd_lower_q[port_read_s2[p].copy][1][b];
        source[2] = hd_lower_q[port_read_s2[p].copy][2][b];
        source[3] = port_held_q[p][b];
        below     = ~({HD_HALF_W{1'b1}} << port_read_s2[p].shift);
        if (port_read_s2[p].upper) begin
          field = (half1 << port_read_s2[p].shift)
              | (HD_HALF_W'(source[port_read_s2[p].lower_src]) & below);
        end else begin
          field = half0;
        end
        held[b] = hd_lower_t'(half1 >> (HD_OFFSET_BIT_W + 1)'(HD_HALF_W - port_read_s2[p].shift));
        for (int unsigned j = 0; j < HD_HALF_W; j++) begin
          merged[PAIR*j+b] = field[j];
        end
      end
    end

    assign k_mask = port_read_s2[p].k_half ? HD_WORD_W'({HD_HALF_W{1'b1}}) : '1;

    always_ff @(posedge clk_i) begin
      if (port_valid_s2[p]) begin
        port_data_s3[p] <= merged & k_mask;
        port_held_q[p]  <= held;
      end
    end
  end

  assign mem_ctrl_hd_rd_data_o = port_data_s3[PORT_CRC];
  assign dec_out_hd_rd_valid_o = port_valid_s3[PORT_OUT];
  assign dec_out_hd_rd_data_o  = port_data_s3[PORT_OUT];
  assign mem_hd_rd_busy_o      = (|port_valid_s1) || (|port_valid_s2) || (|port_valid_s3);

  // WINDOW NII
  for (genvar e = 0; e < 2; e++) begin : g_nii
    kfec_ram_2p #(
        .DEPTH(NII_DEPTH),
        .WIDTH(NII_W)
    ) u_nii_ram (
        .clk_i    (clk_i),
        .rd_en_i  (siso_mem_nii_rd_en_i[e]),
        .rd_addr_i(siso_mem_nii_rd_addr_i[e][NII_AW-1:0]),
        .rd_data_o(mem_siso_nii_rd_data_o[e]),
        .wr_en_i  (siso_mem_nii_wr_en_i[e]),
        .wr_addr_i(siso_mem_nii_wr_addr_i[e][NII_AW-1:0]),
        .wr_data_i(siso_mem_nii_wr_data_i[e]),
        .wr_mask_i({NII_W{1'b1}})
    );
  end

  // SEGMENT-BOUNDARY NII
  always_ff @(posedge clk_i) begin
    if (siso_mem_alpha_end_valid_i) begin
      nii_alpha_q[ctrl_mem_code_i] <= siso_mem_alpha_end_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (siso_mem_beta_start_valid_i) begin
      nii_beta_q[ctrl_mem_code_i] <= siso_mem_beta_start_i;
    end
  end

  assign mem_ctrl_nii_alpha_o = nii_alpha_q[ctrl_mem_code_i];
  assign mem_ctrl_nii_beta_o  = nii_beta_q[ctrl_mem_code_i];

endmodule
