// Two-stage validation of a fetched descriptor.
module kfec_desc_check
  import kfec_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       start_i,  // desc_i holds from here until done_o
    // Addresses, the software tag and the CRC polynomial need no check.
    /* verilator lint_off UNUSEDSIGNAL */
    input  kfec_desc_t desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       done_o,   // two cycles after start_i
    output logic       ok_o
);

  localparam int unsigned SUM_W = 34;  // A + L_tb + C L_cb + F with a 32-bit A
  localparam int unsigned PRODUCT_W = 21;  // C (5 bits) times a 16-bit K
  localparam int unsigned TB_SPLIT = 6144;  // largest single-block turbo TB with its CRC

  // FIELD CHECKS
  function automatic logic turbo_k_ok(logic [15:0] k, logic [15:0] f1, logic [15:0] f2);
    return k[2:0] == 3'd0 && k >= 16'(K_MIN) && k <= 16'(K_MAX) && f1[0] && !f2[0] && f1 < k
        && f2 < k;
  endfunction

  function automatic logic e_ok(logic [15:0] e);
    return e != '0 && e <= 16'(E_MAX);
  endfunction

  // STAGE 1
  logic                 valid_s1;
  logic                 common_ok_s1;
  logic                 turbo_s1;
  logic                 turbo_ok_s1;
  logic                 ldpc_s1;
  logic                 ldpc_ok_s1;
  logic                 conv_ok_s1;
  logic [    SUM_W-1:0] lhs_s1;
  logic [PRODUCT_W-1:0] plus_product_s1;
  logic [PRODUCT_W-1:0] minus_product_s1;

  logic                 opcode_ok;
  logic                 turbo;
  logic                 ldpc;
  logic                 decode;
  logic                 multi_block;
  logic                 k_plus_used;
  logic                 k_minus_used;
  logic [         15:0] k_first;
  logic [          7:0] l_cb;
  logic [    SUM_W-1:0] a_ltb;
  logic [    SUM_W-1:0] lhs;
  logic [          4:0] c_plus;
  logic                 common_ok;
  logic                 turbo_ok;
  logic                 ldpc_ok;
  logic                 conv_ok;
  logic [          1:0] et_mode;
  logic                 et_ok;

  always_comb begin
    opcode_ok = desc_i.opcode <= 8'(OP_LDPC_DEC);
    ldpc = desc_i.opcode == 8'(OP_LDPC_DEC);
    turbo = !desc_i.opcode[1] && !ldpc;
    decode = !desc_i.opcode[0];
    multi_block = desc_i.c > 8'd1;
    et_mode = desc_i.flags[FLAG_ET_LSB+:2];
    k_plus_used = desc_i.c_minus < desc_i.c;
    k_minus_used = desc_i.c_minus != '0;
    k_first = k_minus_used ? desc_i.k_minus : desc_i.k_plus;
    l_cb = multi_block ? 8'(CB_CRC_LEN) : 8'd0;
    a_ltb = SUM_W'(desc_i.tb_size) + SUM_W'(desc_i.tb_crc_len);
    lhs = a_ltb + SUM_W'(desc_i.filler)
        + (multi_block ? SUM_W'(desc_i.c) * SUM_W'(CB_CRC_LEN) : '0);
    c_plus = 5'(desc_i.c - desc_i.c_minus);

    // every opcode
    common_ok = opcode_ok && desc_i.tb_size != '0 && desc_i.tb_crc_len <= 8'(CRC_W)
        && desc_i.cols != '0 && desc_i.cols <= 8'(COLS_MAX)
        && (desc_i.e_switch == '0 || e_ok(desc_i.e0)) &&
        (desc_i.e_switch >= desc_i.c || e_ok(desc_i.e1));

    // turbo, all but the size sum
    turbo_ok = desc_i.c != '0 && desc_i.c <= 8'(C_MAX) && desc_i.c_minus <= desc_i.c
        && desc_i.filler <= 8'(F_MAX) && desc_i.rv <= 8'd3
        && (!k_plus_used || turbo_k_ok(desc_i.k_plus, desc_i.f1_plus, desc_i.f2_plus)) &&
        (!k_minus_used || turbo_k_ok(desc_i.k_minus, desc_i.f1_minus, desc_i.f2_minus)) &&
        (!multi_block || a_ltb > SUM_W'(TB_SPLIT)) && k_first > 16'(desc_i.filler) + 16'(l_cb);
    et_ok = desc_i.max_iter != '0 && desc_i.max_iter <= 8'(ITER_MAX) && et_mode != 2'd3
        && (et_mode != ET_CRC || multi_block || desc_i.tb_crc_len == 8'(CRC_W));
    if (decode) turbo_ok = turbo_ok && et_ok;

    // LDPC, the fields that need no code table
    ldpc_ok = desc_i.c != '0 && desc_i.c <= 8'(C_MAX) && desc_i.c_minus == '0
        && desc_i.filler <= 8'(F_MAX) && desc_i.rv <= 8'd3 && et_ok
        && desc_i.f1_plus[2:0] == 3'd0;

    // convolutional
    conv_ok = desc_i.c == 8'd1 && desc_i.c_minus == '0 && desc_i.filler == '0
        && SUM_W'(desc_i.k_plus) == a_ltb && desc_i.k_plus >= 16'(CC_K_MIN)
        && desc_i.k_plus <= 16'(CC_K_MAX) && !(decode && desc_i.flags[FLAG_COMBINE]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      common_ok_s1 <= common_ok;
      turbo_s1 <= turbo;
      turbo_ok_s1 <= turbo_ok;
      ldpc_s1 <= ldpc;
      ldpc_ok_s1 <= ldpc_ok;
      conv_ok_s1 <= conv_ok;
      lhs_s1 <= lhs;
      plus_product_s1 <= PRODUCT_W'(c_plus) * PRODUCT_W'(desc_i.k_plus);
      minus_product_s1 <= PRODUCT_W'(desc_i.c_minus[4:0]) * PRODUCT_W'(desc_i.k_minus);
    end
  end

  // STAGE 2
  logic valid_s2;
  logic ok_s2;
  logic sum_ok;

  assign sum_ok = lhs_s1 == SUM_W'(plus_product_s1) + SUM_W'(minus_product_s1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s1) begin
      ok_s2 <= common_ok_s1 && (turbo_s1 ? turbo_ok_s1 && sum_ok : ldpc_s1 ? ldpc_ok_s1 : conv_ok_s1);
    end
  end

  assign done_o = valid_s2;
  assign ok_o   = ok_s2;

endmodule
