// Checks of an LDPC code table against the specification's limits and its descriptor.
module kfec_ldpc_table_check
  import kfec_pkg::*;
#(
    parameter int unsigned MAX_Z = LDPC_Z_MAX,  // lanes of the LDPC decoder
    localparam int unsigned BEAT_ENTRIES = AXI_DATA_W / (8 * LDPC_ENTRY_BYTES)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // HEADER
    input  logic                                    hdr_start_i,   // inputs hold from here on
    // The reserved word of the header is ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  kfec_ldpc_hdr_mem_t                      hdr_i,
    input  logic                 [            31:0] tb_size_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 [             7:0] tb_crc_len_i,
    input  logic                 [             7:0] c_i,
    input  logic                 [             7:0] filler_i,
    input  logic                 [        RV_W-1:0] rv_i,
    output logic                                    hdr_done_o,    // two cycles after start
    output logic                                    hdr_ok_o,
    output kfec_ldpc_code_t                         code_o,
    output logic                 [         K_W-1:0] k_o,           // kb Z
    output logic                 [    LDPC_N_W-1:0] k0_o,          // of the job's rv
    // ENTRIES, ONE BEAT PER CYCLE
    input  logic                                    beat_valid_i,
    // Bits 7 and 14:13 of an entry are reserved and ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  kfec_ldpc_entry_mem_t [BEAT_ENTRIES-1:0] beat_entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 [BEAT_ENTRIES-1:0] beat_used_i,   // lowest entries first
    output logic                                    entries_ok_o   // after the last beat
);

  localparam int unsigned SUM_W = 34;  // A + L_tb + C L_cb + F with a 32-bit A
  localparam int unsigned KZ_W = 11;  // kb Z up to 1,920
  localparam int unsigned PRODUCT_W = C_W + KZ_W;
  localparam int unsigned MASK_W = LDPC_NB_MAX;

  // HEADER STAGE 1
  logic                 limits_ok;
  logic                 multi_block;
  logic [      C_W-1:0] c_short;
  logic [LDPC_NB_W-1:0] kb;
  logic [    SUM_W-1:0] a_ltb;
  logic [    SUM_W-1:0] lhs;

  assign multi_block = c_i > 8'd1;
  assign c_short = C_W'(c_i);
  assign kb = LDPC_NB_W'(hdr_i.nb - hdr_i.mb);
  assign a_ltb = SUM_W'(tb_size_i) + SUM_W'(tb_crc_len_i);
  assign lhs = a_ltb + SUM_W'(filler_i) + (multi_block ? SUM_W'(c_i) * SUM_W'(CB_CRC_LEN) : '0);
  assign limits_ok = hdr_i.z >= 8'(LDPC_Z_MIN) && hdr_i.z <= 8'(MAX_Z)
      && hdr_i.nb <= 8'(LDPC_NB_MAX) && hdr_i.mb >= 8'(LDPC_MB_MIN)
      && hdr_i.mb <= 8'(LDPC_MB_MAX) && hdr_i.nb > hdr_i.mb
      && hdr_i.nb - hdr_i.mb <= 8'(LDPC_KB_MAX) && hdr_i.circulants != '0
      && hdr_i.circulants <= 8'(LDPC_CIRC_MAX);

  logic                valid_s1;
  logic                limits_ok_s1;
  logic                multi_block_s1;
  logic [LDPC_N_W-1:0] n_s1;
  logic [    KZ_W-1:0] kz_s1;
  logic [   SUM_W-1:0] a_ltb_s1;
  logic [   SUM_W-1:0] lhs_s1;
  logic [         8:0] f_lcb_s1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= hdr_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hdr_start_i) begin
      limits_ok_s1 <= limits_ok;
      multi_block_s1 <= multi_block;
      n_s1 <= LDPC_N_W'(hdr_i.nb[LDPC_NB_W-1:0]) * LDPC_N_W'(hdr_i.z[LDPC_Z_W-1:0]);
      kz_s1 <= KZ_W'(kb) * KZ_W'(hdr_i.z[LDPC_Z_W-1:0]);
      a_ltb_s1 <= a_ltb;
      lhs_s1 <= lhs;
      f_lcb_s1 <= 9'(filler_i) + (multi_block ? 9'(CB_CRC_LEN) : 9'd0);
    end
  end

  // HEADER STAGE 2
  logic                 valid_s2;
  logic                 ok_s2;
  logic                 k0_ok;
  logic [PRODUCT_W-1:0] c_kz;

  assign c_kz = PRODUCT_W'(c_short) * PRODUCT_W'(kz_s1);

  always_comb begin
    k0_ok = 1'b1;
    for (int unsigned v = 0; v < 4; v++) begin
      if (hdr_i.k0[v] >= 16'(n_s1)) k0_ok = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  // The turbo rule that only a TB longer than one code block is segmented holds here with
  // kb Z in place of the largest turbo block.
  always_ff @(posedge clk_i) begin
    if (valid_s1) begin
      ok_s2 <= limits_ok_s1 && k0_ok && lhs_s1 == SUM_W'(c_kz) && kz_s1 > KZ_W'(f_lcb_s1)
          && (!multi_block_s1 || a_ltb_s1 > SUM_W'(kz_s1));
    end
  end

  assign hdr_done_o = valid_s2;
  assign hdr_ok_o = ok_s2;
  assign code_o.z = hdr_i.z[LDPC_Z_W-1:0];
  assign code_o.nb = hdr_i.nb[LDPC_NB_W-1:0];
  assign code_o.mb = hdr_i.mb[LDPC_MB_W-1:0];
  assign code_o.circulants = hdr_i.circulants[LDPC_CIRC_W-1:0];
  assign k_o = K_W'(kz_s1);
  assign k0_o = hdr_i.k0[rv_i][LDPC_N_W-1:0];

  // ENTRY STATE
  logic [LDPC_CIRC_W-1:0] weight_q;  // entries of the open block row
  logic [     MASK_W-1:0] row_mask_q;  // columns of the open block row
  logic [     MASK_W-1:0] table_mask_q;  // columns of the whole table
  logic [LDPC_CIRC_W-1:0] rows_q;
  logic                   closed_q;  // the last entry so far ends a block row
  logic                   error_q;

  logic [LDPC_CIRC_W-1:0] weight_next;
  logic [     MASK_W-1:0] row_mask_next;
  logic [     MASK_W-1:0] table_mask_next;
  logic [LDPC_CIRC_W-1:0] rows_next;
  logic                   closed_next;
  logic                   error_next;

  // Four entries a cycle, chained through the open block row's weight and column mask.
  always_comb begin
    weight_next = weight_q;
    row_mask_next = row_mask_q;
    table_mask_next = table_mask_q;
    rows_next = rows_q;
    closed_next = closed_q;
    error_next = error_q;
    for (int unsigned j = 0; j < BEAT_ENTRIES; j++) begin
      automatic logic [LDPC_NB_W-1:0] column = beat_entry_i[j].column;
      automatic logic [MASK_W-1:0] column_bit = '0;
      if (beat_used_i[j]) begin
        if (column < LDPC_NB_W'(MASK_W)) column_bit[column] = 1'b1;
        if (8'(column) >= hdr_i.nb || 8'(beat_entry_i[j].shift) >= hdr_i.z) error_next = 1'b1;
        if ((row_mask_next & column_bit) != '0) error_next = 1'b1;
        row_mask_next = row_mask_next | column_bit;
        table_mask_next = table_mask_next | column_bit;
        weight_next = weight_next + 1'b1;
        closed_next = beat_entry_i[j].last;
        if (beat_entry_i[j].last) begin
          if (weight_next < LDPC_CIRC_W'(LDPC_WEIGHT_MIN)
              || weight_next > LDPC_CIRC_W'(LDPC_WEIGHT_MAX)) begin
            error_next = 1'b1;
          end
          rows_next = rows_next + 1'b1;
          weight_next = '0;
          row_mask_next = '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_q <= '0;
      row_mask_q <= '0;
      table_mask_q <= '0;
      rows_q <= '0;
      closed_q <= 1'b0;
      error_q <= 1'b0;
    end else if (hdr_start_i) begin
      weight_q <= '0;
      row_mask_q <= '0;
      table_mask_q <= '0;
      rows_q <= '0;
      closed_q <= 1'b0;
      error_q <= 1'b0;
    end else if (beat_valid_i) begin
      weight_q <= weight_next;
      row_mask_q <= row_mask_next;
      table_mask_q <= table_mask_next;
      rows_q <= rows_next;
      closed_q <= closed_next;
      error_q <= error_next;
    end
  end

  // TABLE VERDICT
  logic [MASK_W-1:0] columns_used;

  always_comb begin
    for (int unsigned c = 0; c < MASK_W; c++) columns_used[c] = 8'(c) < hdr_i.nb;
  end

  assign entries_ok_o = !error_q && closed_q && 8'(rows_q) == hdr_i.mb
      && (table_mask_q & columns_used) == columns_used;

endmodule
