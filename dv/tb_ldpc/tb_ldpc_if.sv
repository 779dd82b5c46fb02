interface tb_ldpc_if
  import kfec_pkg::*;
(
    input logic clk_i
);
  logic rst_ni;
  longint unsigned cycle;
  int unsigned reset_violations = 0;  // cycles in reset with a ready or valid high

  // INTERNAL COUNTS, FOR COVERAGE ONLY
  int unsigned crc_hold_cycles = 0;  // iteration drained, boundary held by a running check
  int unsigned crc_holds = 0;  // boundaries so held
  int unsigned s2_stall_cycles = 0;  // stage 2 stalled while stage 1 holds an edge
  int unsigned s2_stalls = 0;  // such stalls

  // JOB EVENTS
  logic [NUM_TAGS-1:0] job_kill;
  logic [NUM_TAGS-1:0] job_retire;

  // TABLE BUFFERS
  logic fetch_ldpc_alloc_valid;
  logic ldpc_fetch_alloc_ready;
  logic [TAG_W-1:0] fetch_ldpc_alloc_tag;
  logic [LDPC_TABLE_W-1:0] ldpc_fetch_alloc_index;
  logic fetch_ldpc_entry_wr_en;
  logic [LDPC_TABLE_W-1:0] fetch_ldpc_entry_wr_table;
  logic [LDPC_CIRC_W-1:0] fetch_ldpc_entry_wr_index;
  kfec_ldpc_entry_t fetch_ldpc_entry_wr;
  logic fetch_ldpc_free;
  logic [LDPC_TABLE_W-1:0] fetch_ldpc_free_index;

  // LOADER SIDE OF THE LLR BUFFER
  kfec_llr_req_t ldr_llr_req;
  kfec_llr_rsp_t llr_ldr_rsp;

  // CODE-BLOCK RECORDS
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
endinterface
