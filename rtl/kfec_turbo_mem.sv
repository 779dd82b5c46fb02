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
    input logic [M_W-1:0] fetch_mem_ext_rd_offset_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [1:0][EXT_WORD_W-1:0] mem_fetch_ext_rd_data_o,  // [bank], registered
    // extrinsic and decision writes, per engine
    input logic [1:0] siso_mem_out_valid_i,
    input kfec_siso_out_t [1:0] siso_mem_out_i,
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

  localparam int unsigned BANK_DEPTH = MAX_K / 2;
  localparam int unsigned BANK_AW = $clog2(BANK_DEPTH);
  localparam int unsigned HD_COPY_WORDS = MAX_K / (2 * HD_WORD_W) + 1;  // per copy and bank
  localparam int unsigned HD_COPY_AW = $clog2(HD_COPY_WORDS);
  localparam int unsigned HD_BANK_DEPTH = 2 << HD_COPY_AW;  // both copies, copy in the MSB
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
    logic [1:0]           use_bank;
    logic [HD_WORD_W-1:0] bank0_mask;  // bits taken from bank 0, the rest from bank 1
    logic [HD_WORD_W-1:0] k_mask;      // positions below K
  } hd_read_t;

  // EXTRINSIC
  logic [1:0][EXT_WORD_W-1:0] ext_rd_data;
  logic [1:0][EXT_WORD_W-1:0] ext_rd_data_q;
  logic ext_rd_valid_q;
  logic [1:0] ext_wr_en;
  logic [1:0][M_W-1:0] ext_wr_offset;
  logic [1:0][EXT_WORD_W-1:0] ext_wr_data;
  logic [EXT_WORD_W-1:0] ext_wr_mask;
  logic [1:0] bank_engine;  // engine writing each bank

  // HARD DECISIONS
  logic [1:0] hd_wr_en;
  logic [1:0][HD_WORD_AW-1:0] hd_wr_word;
  logic [1:0][HD_WORD_W-1:0] hd_wr_data;
  logic [1:0][HD_WORD_W-1:0] hd_wr_mask;
  logic [NUM_PORTS-1:0] port_en;
  logic [NUM_PORTS-1:0] port_copy;
  logic [NUM_PORTS-1:0][HD_ADDR_W-1:0] port_addr;
  hd_read_t [NUM_PORTS-1:0] port_read;
  logic [NUM_PORTS-1:0][1:0][HD_WORD_AW-1:0] port_bank_addr;
  logic [NUM_PORTS-1:0] port_valid_s1;
  logic [NUM_PORTS-1:0] port_valid_s2;
  logic [NUM_PORTS-1:0] port_valid_s3;
  hd_read_t [NUM_PORTS-1:0] port_read_s1;
  hd_read_t [NUM_PORTS-1:0] port_read_s2;
  logic [NUM_PORTS-1:0][HD_WORD_W-1:0] port_data_s3;
  logic [1:0] hd_rd_en;  // [bank]
  logic [1:0][HD_COPY_AW:0] hd_rd_addr;
  logic [1:0][HD_WORD_W-1:0] hd_rd_data;
  logic [1:0] hd_rd_valid_q;
  logic [1:0][HD_WORD_W-1:0] hd_rd_data_q;
  logic [1:0][K_W-1:0] copy_k_q;  // block size each copy was written for

  // NII
  kfec_nii_vec_t [1:0] nii_alpha_q;  // [code]
  kfec_nii_vec_t [1:0] nii_beta_q;

  // EXTRINSIC WRITE CROSSBAR
  // The engines always write opposite banks at the same offset.
  assign bank_engine[0] = siso_mem_out_i[0].bank;
  assign bank_engine[1] = !siso_mem_out_i[0].bank;

  always_comb begin
    ext_wr_mask = EXT_WORD_W'({EXT_W{1'b1}});
    if (ctrl_mem_code_i) begin
      ext_wr_mask[EXT_BIT_D2] = 1'b1;
    end else begin
      ext_wr_mask[EXT_BIT_D1] = 1'b1;
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      // The changed flag is for the iteration control only.
      /* verilator lint_off UNUSEDSIGNAL */
      kfec_siso_out_t out;
      /* verilator lint_on UNUSEDSIGNAL */
      out              = siso_mem_out_i[bank_engine[b]];
      ext_wr_en[b]     = siso_mem_out_valid_i[bank_engine[b]];
      ext_wr_offset[b] = out.offset;
      ext_wr_data[b]   = {out.decision, out.decision, out.ext};
      hd_wr_en[b]      = siso_mem_out_valid_i[bank_engine[b]];
      hd_wr_word[b]    = out.hd_index[M_W-1:HD_BIT_W];
      hd_wr_data[b]    = {HD_WORD_W{out.decision}};
      hd_wr_mask[b]    = HD_WORD_W'(1) << out.hd_index[HD_BIT_W-1:0];
    end
  end

  // EXTRINSIC BANKS
  for (genvar b = 0; b < 2; b++) begin : g_ext_bank
    kfec_ram_2p #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(EXT_WORD_W)
    ) u_ext_ram (
        .clk_i    (clk_i),
        .rd_en_i  (fetch_mem_ext_rd_en_i),
        .rd_addr_i(fetch_mem_ext_rd_offset_i[BANK_AW-1:0]),
        .rd_data_o(ext_rd_data[b]),
        .wr_en_i  (ext_wr_en[b]),
        .wr_addr_i(ext_wr_offset[b][BANK_AW-1:0]),
        .wr_data_i(ext_wr_data[b]),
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
  // Bank 1 keeps every position at its natural bit within the word, shifted down by whole
  // words, so a natural word needs at most the split word of both banks. A copy keeps the
  // size of the block it was written for, because the output unit reads it while the next
  // block runs.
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
      logic [      K_W-1:0] size;
      logic [HD_ADDR_W-1:0] word;
      logic [HD_ADDR_W-1:0] split;
      logic [ HD_BIT_W-1:0] split_bit;
      logic [HD_ADDR_W-1:0] last_word;
      size      = copy_k_q[port_copy[p]];
      word      = port_addr[p];
      split     = HD_ADDR_W'(size >> (HD_BIT_W + 1));
      split_bit = size[HD_BIT_W:1];
      last_word = HD_ADDR_W'((size - K_W'(1)) >> HD_BIT_W);
      if (word < split) begin
        port_read[p].use_bank   = 2'b01;
        port_read[p].bank0_mask = '1;
      end else if (word == split) begin
        port_read[p].use_bank   = (split_bit == '0) ? 2'b10 : 2'b11;
        port_read[p].bank0_mask = ~({HD_WORD_W{1'b1}} << split_bit);
      end else begin
        port_read[p].use_bank   = 2'b10;
        port_read[p].bank0_mask = '0;
      end
      if (word == last_word && size[HD_BIT_W-1]) begin
        port_read[p].k_mask = HD_WORD_W'({(HD_WORD_W / 2) {1'b1}});
      end else begin
        port_read[p].k_mask = '1;
      end
      port_bank_addr[p][0] = HD_WORD_AW'(word);
      port_bank_addr[p][1] = HD_WORD_AW'(word - split);
    end
  end

  // Both readers share the read port of a bank. The CRC reader never issues in a cycle
  // with an output read, so the output unit always sees its fixed latency.
  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      if (port_en[PORT_OUT]) begin
        hd_rd_en[b]   = port_read[PORT_OUT].use_bank[b];
        hd_rd_addr[b] = {port_copy[PORT_OUT], port_bank_addr[PORT_OUT][b][HD_COPY_AW-1:0]};
      end else begin
        hd_rd_en[b]   = port_en[PORT_CRC] && port_read[PORT_CRC].use_bank[b];
        hd_rd_addr[b] = {port_copy[PORT_CRC], port_bank_addr[PORT_CRC][b][HD_COPY_AW-1:0]};
      end
    end
  end

  // HARD-DECISION COPIES
  for (genvar b = 0; b < 2; b++) begin : g_hd_bank
    kfec_ram_2p #(
        .DEPTH(HD_BANK_DEPTH),
        .WIDTH(HD_WORD_W)
    ) u_hd_ram (
        .clk_i    (clk_i),
        .rd_en_i  (hd_rd_en[b]),
        .rd_addr_i(hd_rd_addr[b]),
        .rd_data_o(hd_rd_data[b]),
        .wr_en_i  (hd_wr_en[b]),
        .wr_addr_i({ctrl_mem_copy_i, hd_wr_word[b][HD_COPY_AW-1:0]}),
        .wr_data_i(hd_wr_data[b]),
        .wr_mask_i(hd_wr_mask[b])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hd_rd_valid_q[b] <= 1'b0;
      end else begin
        hd_rd_valid_q[b] <= hd_rd_en[b];
      end
    end

    always_ff @(posedge clk_i) begin
      if (hd_rd_valid_q[b]) begin
        hd_rd_data_q[b] <= hd_rd_data[b];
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

    always_ff @(posedge clk_i) begin
      if (port_valid_s2[p]) begin
        port_data_s3[p] <= ((hd_rd_data_q[0] & port_read_s2[p].bank0_mask)
            | (hd_rd_data_q[1] & ~port_read_s2[p].bank0_mask)) & port_read_s2[p].k_mask;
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
