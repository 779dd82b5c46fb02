// Double-buffered LLR input buffer between the loader and the decoder, four banks per memory.
module kfec_llr_buf
  import kfec_pkg::*;
  import kfec_turbo_pkg::PAIR;
#(
    parameter int unsigned MAX_K = K_MAX
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // loader side
    input  kfec_llr_req_t                                      ldr_llr_req_i,
    output kfec_llr_rsp_t                                      llr_ldr_rsp_o,
    // decoder side
    input  logic                                               dec_llr_claim_i,
    input  logic                                               dec_llr_claim_half_i,
    input  logic                                               dec_llr_release_i,
    input  logic                                               dec_llr_release_half_i,
    input  logic                                               dec_llr_rd_en_i,
    input  logic                                               dec_llr_rd_half_i,
    input  logic          [        PAIR-1:0][LLR_OFFSET_W-1:0] dec_llr_rd_sys_offset_i,
    input  logic          [LLR_OFFSET_W-1:0]                   dec_llr_rd_par_offset_i,
    output logic          [   LLR_BANKS-1:0][       LLR_W-1:0] llr_dec_rd_sys_data_o,
    output logic          [   LLR_BANKS-1:0][     2*LLR_W-1:0] llr_dec_rd_par_data_o,
    output logic          [   TAIL_LLRS-1:0][       LLR_W-1:0] llr_dec_tail_o
);

  // Banks hold a quarter of the larger of the turbo and the convolutional maximum K, so a
  // reduced turbo build still takes every convolutional block, and at least the nb W offsets
  // of the largest LDPC codeword.
  localparam int unsigned HELD_K = (MAX_K > CC_K_MAX) ? MAX_K : CC_K_MAX;
  localparam int unsigned LDPC_WIDTH = (LDPC_Z_MAX + LDPC_LLR_BANKS - 1) / LDPC_LLR_BANKS;
  localparam int unsigned LDPC_DEPTH = LDPC_NB_MAX * LDPC_WIDTH;
  localparam int unsigned TURBO_DEPTH = (HELD_K + LLR_BANKS - 1) / LLR_BANKS;
  localparam int unsigned BANK_DEPTH = (TURBO_DEPTH > LDPC_DEPTH) ? TURBO_DEPTH : LDPC_DEPTH;
  localparam int unsigned BANK_AW = $clog2(BANK_DEPTH);

  // OWNERSHIP
  logic [1:0] dec_owned_q;

  // RAM PORTS, [half][bank]
  logic [1:0][LLR_BANKS-1:0] sys_rd_en;
  logic [1:0][LLR_BANKS-1:0][BANK_AW-1:0] sys_rd_addr;
  logic [1:0][LLR_BANKS-1:0][LLR_W-1:0] sys_rd_data;
  logic [1:0][LLR_BANKS-1:0] sys_wr_en;
  logic [1:0][LLR_BANKS-1:0] par_rd_en;
  logic [1:0][LLR_BANKS-1:0][BANK_AW-1:0] par_rd_addr;
  logic [1:0][LLR_BANKS-1:0][2*LLR_W-1:0] par_rd_data;
  logic [1:0][LLR_BANKS-1:0] par_wr_en;
  logic [LLR_BANKS-1:0][2*LLR_W-1:0] par_wr_mask;

  // TAIL
  logic [1:0][TAIL_LLRS-1:0][LLR_W-1:0] tail_q;

  // LOADER READ
  logic ldr_rd_half_q;
  logic [LLR_BANKS-1:0] ldr_sys_rd_valid_q;
  logic [LLR_BANKS-1:0] ldr_par_rd_valid_q;
  logic [LLR_BANKS-1:0][LLR_W-1:0] ldr_sys_data_q;
  logic [LLR_BANKS-1:0][2*LLR_W-1:0] ldr_par_data_q;

  // DECODER READ
  logic dec_rd_valid_q;
  logic dec_rd_half_q;
  logic [LLR_BANKS-1:0][LLR_W-1:0] dec_sys_data_q;
  logic [LLR_BANKS-1:0][2*LLR_W-1:0] dec_par_data_q;

  // OWNERSHIP
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_owned_q <= '0;
    end else begin
      for (int unsigned h = 0; h < 2; h++) begin
        if (dec_llr_claim_i && (dec_llr_claim_half_i == h[0])) begin
          dec_owned_q[h] <= 1'b1;
        end else if (dec_llr_release_i && (dec_llr_release_half_i == h[0])) begin
          dec_owned_q[h] <= 1'b0;
        end
      end
    end
  end

  assign llr_ldr_rsp_o.free = ~dec_owned_q;

  // PORT STEERING
  // Each half is read by its owner only, so the owner flag selects the read port.
  always_comb begin
    for (int unsigned j = 0; j < LLR_BANKS; j++) begin
      par_wr_mask[j] = {
        {LLR_W{ldr_llr_req_i.par_wr_mask[j][1]}}, {LLR_W{ldr_llr_req_i.par_wr_mask[j][0]}}
      };
    end
  end

  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      logic ldr_here;
      logic dec_here;
      ldr_here = (ldr_llr_req_i.half == h[0]);
      dec_here = dec_llr_rd_en_i && (dec_llr_rd_half_i == h[0]);
      for (int unsigned j = 0; j < LLR_BANKS; j++) begin
        if (dec_owned_q[h]) begin
          sys_rd_en[h][j]   = dec_here;
          par_rd_en[h][j]   = dec_here;
          sys_rd_addr[h][j] = dec_llr_rd_sys_offset_i[j%PAIR][BANK_AW-1:0];
          par_rd_addr[h][j] = dec_llr_rd_par_offset_i[BANK_AW-1:0];
        end else begin
          sys_rd_en[h][j]   = ldr_here && ldr_llr_req_i.sys_rd_en[j];
          par_rd_en[h][j]   = ldr_here && ldr_llr_req_i.par_rd_en[j];
          sys_rd_addr[h][j] = ldr_llr_req_i.sys_rd_offset[j][BANK_AW-1:0];
          par_rd_addr[h][j] = ldr_llr_req_i.par_rd_offset[j][BANK_AW-1:0];
        end
        sys_wr_en[h][j] = ldr_here && ldr_llr_req_i.sys_wr_en[j];
        par_wr_en[h][j] = ldr_here && ldr_llr_req_i.par_wr_en[j];
      end
    end
  end

  // MEMORIES
  for (genvar h = 0; h < 2; h++) begin : g_half
    for (genvar j = 0; j < LLR_BANKS; j++) begin : g_bank
      kfec_ram_2p #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(LLR_W)
      ) u_sys_ram (
          .clk_i    (clk_i),
          .rd_en_i  (sys_rd_en[h][j]),
          .rd_addr_i(sys_rd_addr[h][j]),
          .rd_data_o(sys_rd_data[h][j]),
          .wr_en_i  (sys_wr_en[h][j]),
          .wr_addr_i(ldr_llr_req_i.sys_wr_offset[j][BANK_AW-1:0]),
          .wr_data_i(ldr_llr_req_i.sys_wr_data[j]),
          .wr_mask_i({LLR_W{1'b1}})
      );

      kfec_ram_2p #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(2 * LLR_W)
      ) u_par_ram (
          .clk_i    (clk_i),
          .rd_en_i  (par_rd_en[h][j]),
          .rd_addr_i(par_rd_addr[h][j]),
          .rd_data_o(par_rd_data[h][j]),
          .wr_en_i  (par_wr_en[h][j]),
          .wr_addr_i(ldr_llr_req_i.par_wr_offset[j][BANK_AW-1:0]),
          .wr_data_i(ldr_llr_req_i.par_wr_data[j]),
          .wr_mask_i(par_wr_mask[j])
      );
    end
  end

  // TAIL LLRS
  always_ff @(posedge clk_i) begin
    for (int unsigned h = 0; h < 2; h++) begin
      for (int unsigned i = 0; i < TAIL_LLRS; i++) begin
        for (int unsigned p = 0; p < LLR_TAIL_PORTS; p++) begin
          if (ldr_llr_req_i.tail_wr_en[p] && (ldr_llr_req_i.half == h[0])
              && (ldr_llr_req_i.tail_wr_index[p] == TAIL_INDEX_W'(i))) begin
            tail_q[h][i] <= ldr_llr_req_i.tail_wr_data[p];
          end
        end
      end
    end
  end

  assign llr_ldr_rsp_o.tail = tail_q[ldr_llr_req_i.half];
  assign llr_dec_tail_o = tail_q[dec_llr_rd_half_i];

  // LOADER READ DATA
  // A 2:1 half select sits between the RAM outputs and the register, as on the decoder side.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ldr_sys_rd_valid_q <= '0;
      ldr_par_rd_valid_q <= '0;
    end else begin
      ldr_sys_rd_valid_q <= ldr_llr_req_i.sys_rd_en;
      ldr_par_rd_valid_q <= ldr_llr_req_i.par_rd_en;
    end
  end

  always_ff @(posedge clk_i) begin
    if ((|ldr_llr_req_i.sys_rd_en) || (|ldr_llr_req_i.par_rd_en)) begin
      ldr_rd_half_q <= ldr_llr_req_i.half;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned j = 0; j < LLR_BANKS; j++) begin
      if (ldr_sys_rd_valid_q[j]) ldr_sys_data_q[j] <= sys_rd_data[ldr_rd_half_q][j];
      if (ldr_par_rd_valid_q[j]) ldr_par_data_q[j] <= par_rd_data[ldr_rd_half_q][j];
    end
  end

  assign llr_ldr_rsp_o.sys_rd_data = ldr_sys_data_q;
  assign llr_ldr_rsp_o.par_rd_data = ldr_par_data_q;

  // DECODER READ DATA
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_rd_valid_q <= 1'b0;
    end else begin
      dec_rd_valid_q <= dec_llr_rd_en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dec_llr_rd_en_i) begin
      dec_rd_half_q <= dec_llr_rd_half_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dec_rd_valid_q) begin
      dec_sys_data_q <= sys_rd_data[dec_rd_half_q];
      dec_par_data_q <= par_rd_data[dec_rd_half_q];
    end
  end

  assign llr_dec_rd_sys_data_o = dec_sys_data_q;
  assign llr_dec_rd_par_data_o = dec_par_data_q;

endmodule
