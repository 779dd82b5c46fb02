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
  localparam int unsigned HD_BYTE_W = HD_WORD_W / PAIR;  // bits of one parity in a word
  localparam int unsigned HD_BYTE_BIT_W = HD_BIT_W - 1;
  localparam int unsigned HD_COPY_WORDS = MAX_K / (2 * HD_WORD_W) + 1;  // per copy and bank
  localparam int unsigned HD_BANK_DEPTH = 2 * HD_COPY_WORDS;  // copy 1 above copy 0
  localparam int unsigned HD_BANK_AW = $clog2(HD_BANK_DEPTH);
  localparam int unsigned HD_WORD_AW = M_W - HD_BIT_W;  // word index inside a bank
  localparam int unsigned NW_MAX = (MAX_K / 2 + WINDOW - 1) / WINDOW;
  localparam int unsigned NII_DEPTH = 2 * NW_MAX;
  localparam int unsigned NII_AW = $clog2(NII_DEPTH);
  localparam int unsigned NII_W = $bits(kfec_nii_vec_t);
  localparam int unsigned NUM_PORTS = 2;  // hard-decision readers
  localparam int unsigned PORT_CRC = 0;
  localparam int unsigned PORT_OUT = 1;

  // Natural-order read of one hard-decision word.
  typedef struct packed {
    logic [1:0]           use_half;
    logic [HD_BYTE_W-1:0] half0_mask;  // pair bits taken from segment half 0
    logic [HD_WORD_W-1:0] k_mask;      // positions below K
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
  logic [HD_BYTE_BIT_W-1:0] hd_split_bit;  // (M / 2) mod 8
  logic [LLR_BANKS-1:0] hd_wr_en;
  logic [LLR_BANKS-1:0][HD_WORD_AW-1:0] hd_wr_word;
  logic [LLR_BANKS-1:0][HD_BYTE_W-1:0] hd_wr_data;
  logic [LLR_BANKS-1:0][HD_BYTE_W-1:0] hd_wr_mask;
  logic [NUM_PORTS-1:0] port_en;
  logic [NUM_PORTS-1:0] port_copy;
  logic [NUM_PORTS-1:0][HD_ADDR_W-1:0] port_addr;
  hd_read_t [NUM_PORTS-1:0] port_read;
  logic [NUM_PORTS-1:0][1:0][HD_WORD_AW-1:0] port_half_addr;
  logic [NUM_PORTS-1:0] port_valid_s1;
  logic [NUM_PORTS-1:0] port_valid_s2;
  logic [NUM_PORTS-1:0] port_valid_s3;
  hd_read_t [NUM_PORTS-1:0] port_read_s1;
  hd_read_t [NUM_PORTS-1:0] port_read_s2;
  logic [NUM_PORTS-1:0][HD_WORD_W-1:0] port_data_s3;
  logic [LLR_BANKS-1:0] hd_rd_en;  // [bank]
  logic [LLR_BANKS-1:0][HD_BANK_AW-1:0] hd_rd_addr;
  logic [LLR_BANKS-1:0][HD_BYTE_W-1:0] hd_rd_data;
  logic [LLR_BANKS-1:0] hd_rd_valid_q;
  logic [LLR_BANKS-1:0][HD_BYTE_W-1:0] hd_rd_data_q;
  logic [1:0][K_W-1:0] copy_k_q;  // block size each copy was written for

  // NII
  kfec_nii_vec_t [1:0] nii_alpha_q;  // [code]
  kfec_nii_vec_t [1:0] nii_beta_q;

  // Address of a word of one copy in a hard-decision bank.
  function automatic logic [HD_BANK_AW-1:0] hd_bank_address(input logic copy,
                                                            input logic [HD_WORD_AW-1:0] word);
    return copy ? HD_BANK_AW'(word) + HD_BANK_AW'(HD_COPY_WORDS) : HD_BANK_AW'(word);
  endfunction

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

  // A position of half 1 is kept at its natural place in the pair word, so its offset
  // is moved by (M / 2) mod 8 within the bank.
  assign hd_split_bit = HD_BYTE_BIT_W'(ctrl_mem_k_i >> 2);

  always_comb begin
    for (int unsigned bank = 0; bank < LLR_BANKS; bank++) begin
      // The changed flag is for the iteration control only.
      /* verilator lint_off UNUSEDSIGNAL */
      kfec_siso_out_t out;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [M_W-1:0] pair_index;
      out                 = siso_mem_out_i[bank_engine[bank]][bank[0]];
      ext_wr_en[bank]     = siso_mem_out_valid_i[bank_engine[bank]];
      ext_wr_offset[bank] = out.offset;
      ext_wr_data[bank]   = {out.decision, out.decision, out.ext};
      pair_index          = M_W'(out.offset) + (bank[1] ? M_W'(hd_split_bit) : '0);
      hd_wr_en[bank]      = siso_mem_out_valid_i[bank_engine[bank]];
      hd_wr_word[bank]    = HD_WORD_AW'(pair_index >> HD_BYTE_BIT_W);
      hd_wr_data[bank]    = {HD_BYTE_W{out.decision}};
      hd_wr_mask[bank]    = HD_BYTE_W'(1) << pair_index[HD_BYTE_BIT_W-1:0];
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
  // Bank (h, b) holds bit b of pair index q = x >> 1 of every position x of half h, eight
  // pair indices to a word, so natural word w is pair word w of both parities. Half 1
  // keeps each pair index at its natural bit, shifted down by whole words, so a natural
  // word needs at most the split word of both halves. A copy keeps the size of the block
  // it was written for, because the output unit reads it while the next block runs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_k_q <= '0;
    end else if (ctrl_mem_copy_load_i) begin
      copy_k_q[ctrl_mem_copy_i] <= ctrl_mem_k_i;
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
      logic [          K_W-1:0] size;
      logic [    HD_ADDR_W-1:0] word;
      logic [    HD_ADDR_W-1:0] split;
      logic [HD_BYTE_BIT_W-1:0] split_bit;
      logic [    HD_ADDR_W-1:0] last_word;
      size      = copy_k_q[port_copy[p]];
      word      = port_addr[p];
      split     = HD_ADDR_W'(size >> (HD_BIT_W + 1));
      split_bit = size[HD_BIT_W:2];
      last_word = HD_ADDR_W'((size - K_W'(1)) >> HD_BIT_W);
      if (word < split) begin
        port_read[p].use_half   = 2'b01;
        port_read[p].half0_mask = '1;
      end else if (word == split) begin
        port_read[p].use_half   = (split_bit == '0) ? 2'b10 : 2'b11;
        port_read[p].half0_mask = ~({HD_BYTE_W{1'b1}} << split_bit);
      end else begin
        port_read[p].use_half   = 2'b10;
        port_read[p].half0_mask = '0;
      end
      if (word == last_word && size[HD_BIT_W-1]) begin
        port_read[p].k_mask = HD_WORD_W'({(HD_WORD_W / 2) {1'b1}});
      end else begin
        port_read[p].k_mask = '1;
      end
      port_half_addr[p][0] = HD_WORD_AW'(word);
      port_half_addr[p][1] = HD_WORD_AW'(word - split);
    end
  end

  // Both readers share the read port of a bank. The CRC reader never issues in a cycle
  // with an output read, so the output unit always sees its fixed latency.
  always_comb begin
    for (int unsigned bank = 0; bank < LLR_BANKS; bank++) begin
      if (port_en[PORT_OUT]) begin
        hd_rd_en[bank]   = port_read[PORT_OUT].use_half[bank[1]];
        hd_rd_addr[bank] = hd_bank_address(port_copy[PORT_OUT], port_half_addr[PORT_OUT][bank[1]]);
      end else begin
        hd_rd_en[bank]   = port_en[PORT_CRC] && port_read[PORT_CRC].use_half[bank[1]];
        hd_rd_addr[bank] = hd_bank_address(port_copy[PORT_CRC], port_half_addr[PORT_CRC][bank[1]]);
      end
    end
  end

  // HARD-DECISION COPIES
  for (genvar bank = 0; bank < LLR_BANKS; bank++) begin : g_hd_bank
    kfec_ram_2p #(
        .DEPTH(HD_BANK_DEPTH),
        .WIDTH(HD_BYTE_W)
    ) u_hd_ram (
        .clk_i    (clk_i),
        .rd_en_i  (hd_rd_en[bank]),
        .rd_addr_i(hd_rd_addr[bank]),
        .rd_data_o(hd_rd_data[bank]),
        .wr_en_i  (hd_wr_en[bank]),
        .wr_addr_i(hd_bank_address(ctrl_mem_copy_i, hd_wr_word[bank])),
        .wr_data_i(hd_wr_data[bank]),
        .wr_mask_i(hd_wr_mask[bank])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hd_rd_valid_q[bank] <= 1'b0;
      end else begin
        hd_rd_valid_q[bank] <= hd_rd_en[bank];
      end
    end

    always_ff @(posedge clk_i) begin
      if (hd_rd_valid_q[bank]) begin
        hd_rd_data_q[bank] <= hd_rd_data[bank];
      end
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

    logic [HD_WORD_W-1:0] merged;

    always_comb begin
      for (int unsigned j = 0; j < HD_BYTE_W; j++) begin
        for (int unsigned b = 0; b < PAIR; b++) begin
          merged[PAIR*j+b] = port_read_s2[p].half0_mask[j] ? hd_rd_data_q[b][j]
              : hd_rd_data_q[PAIR+b][j];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (port_valid_s2[p]) begin
        port_data_s3[p] <= merged & port_read_s2[p].k_mask;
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
