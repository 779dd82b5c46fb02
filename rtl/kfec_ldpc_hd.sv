// Two hard-decision copies of the LDPC decoder in natural bit order, written a block column at a time.
module kfec_ldpc_hd
  import kfec_pkg::*;
  import kfec_ldpc_pkg::*;
#(
    parameter int unsigned MAX_Z = LDPC_Z_MAX
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // block
    input  logic            [ LDPC_Z_W-1:0] ctrl_hd_z_i,
    input  logic            [LDPC_NB_W-1:0] ctrl_hd_kb_i,
    input  logic            [    MAX_Z-1:0] ctrl_hd_lane_mask_i,
    input  logic                            ctrl_hd_copy_i,         // copy of the running iteration
    input  logic                            ctrl_hd_flush_i,
    // decisions of each APP word written back
    input  logic                            sched_hd_wb_valid_i,
    // Only the block column and its rotation are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  kfec_ldpc_edge_t                 sched_hd_wb_edge_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [    MAX_Z-1:0] cnu_hd_signs_i,
    output logic                            hd_ctrl_busy_o,         // writes in flight
    // reads in natural order, latency 3; the output unit goes first
    input  logic                            crc_hd_rd_en_i,
    input  logic                            crc_hd_rd_copy_i,
    input  logic            [HD_ADDR_W-1:0] crc_hd_rd_addr_i,
    input  logic                            out_dec_hd_rd_en_i,
    input  logic                            out_dec_hd_rd_copy_i,
    input  logic            [HD_ADDR_W-1:0] out_dec_hd_rd_addr_i,
    output logic                            dec_out_hd_rd_valid_o,
    output logic            [HD_WORD_W-1:0] dec_out_hd_rd_data_o,
    output logic            [HD_WORD_W-1:0] hd_crc_rd_data_o,       // held until its next read
    output logic                            hd_rd_busy_o
);

  localparam int unsigned BANKS = 8;
  localparam int unsigned BANK_BIT_W = $clog2(BANKS);
  localparam int unsigned COPY_WORDS = (LDPC_K_MAX + HD_WORD_W - 1) / HD_WORD_W;
  localparam int unsigned ROWS = (COPY_WORDS + BANKS - 1) / BANKS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned RAM_AW = ROW_W + 1;  // {copy, row}
  localparam int unsigned DEPTH = 2 ** RAM_AW;
  localparam int unsigned BIT_W = $clog2(HD_WORD_W);
  localparam int unsigned WINDOW_WORDS = (MAX_Z + HD_WORD_W - 1 + HD_WORD_W - 1) / HD_WORD_W;
  localparam int unsigned WINDOW_W = WINDOW_WORDS * HD_WORD_W;
  localparam int unsigned BASE_W = $clog2(LDPC_K_MAX);
  localparam int unsigned WORD_W = BASE_W - BIT_W;

  if (WINDOW_WORDS > BANKS) begin : g_window_check
    $error("a block column spans %0d words but there are %0d banks", WINDOW_WORDS, BANKS);
  end

  // STAGE 1, NATURAL ORDER
  logic                                 d1_valid_q;
  logic                                 d1_copy_q;
  logic                                 d1_last_q;  // last information column
  logic [ LDPC_NB_W-1:0]                d1_column_q;
  logic [  LDPC_Z_W-1:0]                d1_shift_q;
  logic [     MAX_Z-1:0]                d1_signs_q;
  logic [  LDPC_Z_W-1:0]                d1_amount;
  logic [     MAX_Z-1:0]                natural;

  // STAGE 2, BANK WRITES
  logic                                 d2_valid_q;
  logic                                 d2_copy_q;
  logic                                 d2_last_q;
  logic [     MAX_Z-1:0]                d2_bits_q;
  logic [    BASE_W-1:0]                d2_base_q;
  logic [     BIT_W-1:0]                d2_offset;
  logic [    WORD_W-1:0]                d2_word;
  logic [  WINDOW_W-1:0]                window_data;
  logic [  WINDOW_W-1:0]                window_mask;
  logic [  WINDOW_W-1:0]                window_tail;  // rest of the last word of the block
  logic [     BANKS-1:0]                bank_wr_en;
  logic [     BANKS-1:0][   RAM_AW-1:0] bank_wr_addr;
  logic [     BANKS-1:0][HD_WORD_W-1:0] bank_wr_data;
  logic [     BANKS-1:0][HD_WORD_W-1:0] bank_wr_mask;

  // READS
  logic                                 rd_en;
  logic                                 rd_copy;
  logic [ HD_ADDR_W-1:0]                rd_addr;
  logic [     BANKS-1:0]                bank_rd_en;
  logic [     BANKS-1:0][HD_WORD_W-1:0] bank_rd_data;
  logic                                 rd_valid_s1_q;
  logic                                 rd_valid_s2_q;
  logic                                 rd_valid_s3_q;
  logic [           2:0]                out_valid_q;
  logic [BANK_BIT_W-1:0]                rd_bank_s1_q;
  logic [ HD_WORD_W-1:0]                rd_data_s2_q;
  logic [ HD_WORD_W-1:0]                out_data_s3_q;
  logic [ HD_WORD_W-1:0]                crc_data_s3_q;

  // STAGE 1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d1_valid_q <= 1'b0;
      d2_valid_q <= 1'b0;
    end else if (ctrl_hd_flush_i) begin
      d1_valid_q <= 1'b0;
      d2_valid_q <= 1'b0;
    end else begin
      d1_valid_q <= sched_hd_wb_valid_i && (sched_hd_wb_edge_i.column < ctrl_hd_kb_i);
      d2_valid_q <= d1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sched_hd_wb_valid_i) begin
      d1_copy_q   <= ctrl_hd_copy_i;
      d1_last_q   <= (sched_hd_wb_edge_i.column == ctrl_hd_kb_i - LDPC_NB_W'(1));
      d1_column_q <= sched_hd_wb_edge_i.column;
      d1_shift_q  <= sched_hd_wb_edge_i.shift;
      d1_signs_q  <= cnu_hd_signs_i;
    end
  end

  // Lane r of a written word is bit (r + shift) mod Z of the column.
  assign d1_amount = (d1_shift_q == '0) ? '0 : ctrl_hd_z_i - d1_shift_q;

  kfec_ldpc_shift #(
      .LANES   (MAX_Z),
      .WIDTH   (1),
      .AMOUNT_W(LDPC_Z_W)
  ) u_shift (
      .data_i  (d1_signs_q),
      .z_i     (ctrl_hd_z_i),
      .amount_i(d1_amount),
      .data_o  (natural)
  );

  always_ff @(posedge clk_i) begin
    if (d1_valid_q) begin
      d2_copy_q <= d1_copy_q;
      d2_last_q <= d1_last_q;
      d2_bits_q <= natural & ctrl_hd_lane_mask_i;
      d2_base_q <= BASE_W'(d1_column_q * ctrl_hd_z_i);
    end
  end

  // STAGE 2
  // A column of Z bits starts at bit c Z and covers up to WINDOW_WORDS words, each in
  // its own bank. The last information column also clears the rest of its last word.
  assign d2_offset = d2_base_q[BIT_W-1:0];
  assign d2_word   = d2_base_q[BASE_W-1:BIT_W];

  always_comb begin
    logic [WINDOW_W-1:0] ones;
    ones        = WINDOW_W'(ctrl_hd_lane_mask_i);
    window_data = WINDOW_W'(d2_bits_q) << d2_offset;
    window_mask = ones << d2_offset;
    window_tail = '0;
    for (int unsigned j = 0; j < WINDOW_WORDS; j++) begin
      if (window_mask[j*HD_WORD_W+:HD_WORD_W] != '0) begin
        window_tail[j*HD_WORD_W+:HD_WORD_W] = '1;
      end
    end
    if (d2_last_q) begin
      window_mask = window_tail & ~((WINDOW_W'(1) << d2_offset) - WINDOW_W'(1));
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      logic [BANK_BIT_W-1:0] j;
      logic [    WORD_W-1:0] word;
      j               = BANK_BIT_W'(b) - d2_word[BANK_BIT_W-1:0];
      word            = d2_word + WORD_W'(j);
      bank_wr_addr[b] = {d2_copy_q, ROW_W'(word >> BANK_BIT_W)};
      bank_wr_data[b] = '0;
      bank_wr_mask[b] = '0;
      for (int unsigned w = 0; w < WINDOW_WORDS; w++) begin
        if (j == BANK_BIT_W'(w)) begin
          bank_wr_data[b] = window_data[w*HD_WORD_W+:HD_WORD_W];
          bank_wr_mask[b] = window_mask[w*HD_WORD_W+:HD_WORD_W];
        end
      end
      bank_wr_en[b] = d2_valid_q && (bank_wr_mask[b] != '0);
    end
  end

  assign hd_ctrl_busy_o = d1_valid_q || d2_valid_q;

  // READS
  // The output unit and the CRC check share one read port. The check never issues in a
  // cycle with an output read, so the output always sees its fixed latency.
  assign rd_en = out_dec_hd_rd_en_i || crc_hd_rd_en_i;
  assign rd_copy = out_dec_hd_rd_en_i ? out_dec_hd_rd_copy_i : crc_hd_rd_copy_i;
  assign rd_addr = out_dec_hd_rd_en_i ? out_dec_hd_rd_addr_i : crc_hd_rd_addr_i;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign bank_rd_en[b] = rd_en && (rd_addr[BANK_BIT_W-1:0] == BANK_BIT_W'(b));

    kfec_ram_2p #(
        .DEPTH(DEPTH),
        .WIDTH(HD_WORD_W)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (bank_rd_en[b]),
        .rd_addr_i({rd_copy, ROW_W'(rd_addr >> BANK_BIT_W)}),
        .rd_data_o(bank_rd_data[b]),
        .wr_en_i  (bank_wr_en[b]),
        .wr_addr_i(bank_wr_addr[b]),
        .wr_data_i(bank_wr_data[b]),
        .wr_mask_i(bank_wr_mask[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_s1_q <= 1'b0;
      rd_valid_s2_q <= 1'b0;
      rd_valid_s3_q <= 1'b0;
      out_valid_q   <= '0;
    end else begin
      rd_valid_s1_q <= rd_en;
      rd_valid_s2_q <= rd_valid_s1_q;
      rd_valid_s3_q <= rd_valid_s2_q;
      out_valid_q   <= {out_valid_q[1:0], out_dec_hd_rd_en_i};
    end
  end

  // Each reader has its own data register, which the CRC check reads for two cycles.
  always_ff @(posedge clk_i) begin
    if (rd_en) begin
      rd_bank_s1_q <= rd_addr[BANK_BIT_W-1:0];
    end
    if (rd_valid_s1_q) begin
      rd_data_s2_q <= bank_rd_data[rd_bank_s1_q];
    end
    if (out_valid_q[1]) begin
      out_data_s3_q <= rd_data_s2_q;
    end
    if (rd_valid_s2_q && !out_valid_q[1]) begin
      crc_data_s3_q <= rd_data_s2_q;
    end
  end

  assign dec_out_hd_rd_valid_o = out_valid_q[2];
  assign dec_out_hd_rd_data_o  = out_data_s3_q;
  assign hd_crc_rd_data_o      = crc_data_s3_q;
  assign hd_rd_busy_o          = rd_valid_s1_q || rd_valid_s2_q || rd_valid_s3_q;

endmodule
