interface tb_turbo_dec_if
  import kfec_pkg::*;
(
    input logic clk_i
);
  logic rst_ni;
  longint unsigned cycle;
  int unsigned reset_violations = 0;  // cycles in reset with a ready or valid high
  int unsigned ext_collisions = 0;  // cycles with an extrinsic read and write of one address
  int unsigned mid_half_clears = 0;  // half-iterations abandoned while pairs were issued
  int unsigned hd_crc_reads_held = 0;  // CRC reads while the output unit holds a copy
  int unsigned hd_crc_waits = 0;  // cycles in which an output read kept the CRC check waiting
  logic collision_waived;
  logic inject_conflict = 1'b0;  // move extrinsic writes onto reads, for undefined output

  // LOADER SIDE OF THE LLR BUFFER
  logic [1:0] llr_ldr_free;
  logic ldr_llr_wr_en;
  logic ldr_llr_wr_half;
  kfec_llr_sel_e ldr_llr_wr_sel;
  logic [1:0] ldr_llr_wr_bank;  // 2 h + b
  logic [LLR_OFFSET_W-1:0] ldr_llr_wr_offset;
  logic [2*LLR_W-1:0] ldr_llr_wr_data;
  logic [1:0] ldr_llr_wr_mask;

  // CODE-BLOCK RECORDS
  logic [NUM_TAGS-1:0] job_kill;
  logic ldr_dec_cb_valid;
  logic dec_ldr_cb_ready;
  kfec_cb_t ldr_dec_cb;

  // DECODED BLOCKS
  logic dec_out_valid;
  logic out_dec_ready;
  kfec_dec_out_t dec_out_block;
  logic out_dec_hd_rd_en;
  logic out_dec_hd_rd_copy;
  logic [HD_ADDR_W-1:0] out_dec_hd_rd_addr;
  logic dec_out_hd_rd_valid;
  logic [HD_WORD_W-1:0] dec_out_hd_rd_data;
  logic out_dec_hd_release;
  logic dec_busy;

  // LLR BUFFER TO DECODER, OBSERVED
  logic dec_llr_claim;
  logic dec_llr_claim_half;
  logic dec_llr_release;
  logic dec_llr_release_half;
  logic dec_llr_rd_en;

  // INTERLEAVER ADDRESS GENERATOR
  logic agen_start;
  logic [K_W-1:0] agen_k;
  logic [K_W-1:0] agen_f1;
  logic [K_W-1:0] agen_f2;
  logic agen_advance;
  logic agen_valid;
  logic [K_W-1:0] agen_index;
  logic agen_pair_advance;
  logic agen_pair_valid;
  logic [1:0][K_W-1:0] agen_pair_index;
endinterface
