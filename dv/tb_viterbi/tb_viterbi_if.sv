interface tb_viterbi_if
  import kfec_pkg::*;
(
    input logic clk_i
);
  logic rst_ni;
  longint unsigned cycle;

  // CODE-BLOCK RECORDS
  logic [NUM_TAGS-1:0] job_kill;
  logic ldr_vit_cb_valid;
  logic vit_ldr_cb_ready;
  kfec_cb_t ldr_vit_cb;

  // LLR BUFFER
  logic vit_llr_claim;
  logic vit_llr_claim_half;
  logic vit_llr_release;
  logic vit_llr_release_half;
  logic vit_llr_rd_en;
  logic vit_llr_rd_half;
  logic [1:0][LLR_OFFSET_W-1:0] vit_llr_rd_sys_offset;
  logic [LLR_OFFSET_W-1:0] vit_llr_rd_par_offset;
  logic [LLR_BANKS-1:0][LLR_W-1:0] llr_vit_rd_sys_data;
  logic [LLR_BANKS-1:0][2*LLR_W-1:0] llr_vit_rd_par_data;

  // DECODED BLOCKS
  logic vit_out_valid;
  logic out_vit_ready;
  kfec_dec_out_t vit_out_block;
  logic out_vit_hd_rd_en;
  logic [HD_ADDR_W-1:0] out_vit_hd_rd_addr;
  logic vit_out_hd_rd_valid;
  logic [HD_WORD_W-1:0] vit_out_hd_rd_data;
  logic out_vit_hd_release;
  logic vit_busy;
endinterface
