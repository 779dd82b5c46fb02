package kfec_power_ldpc_pkg;
  import kfec_pkg::*;

  // PORTS OF kfec_ldpc_dec
  // One record of the port trace per clock cycle, in the order of these fields
  typedef struct packed {
    logic                              rst_ni;
    logic [NUM_TAGS-1:0]               job_kill_i;
    logic [NUM_TAGS-1:0]               job_retire_i;
    logic                              fetch_ldpc_alloc_valid_i;
    logic [TAG_W-1:0]                  fetch_ldpc_alloc_tag_i;
    logic                              fetch_ldpc_entry_wr_en_i;
    logic [LDPC_TABLE_W-1:0]           fetch_ldpc_entry_wr_table_i;
    logic [LDPC_CIRC_W-1:0]            fetch_ldpc_entry_wr_index_i;
    kfec_ldpc_entry_t                  fetch_ldpc_entry_wr_i;
    logic                              fetch_ldpc_free_i;
    logic [LDPC_TABLE_W-1:0]           fetch_ldpc_free_index_i;
    logic                              ldr_dec_cb_valid_i;
    kfec_cb_t                          ldr_dec_cb_i;
    logic                              out_dec_ready_i;
    logic                              out_dec_hd_rd_en_i;
    logic                              out_dec_hd_rd_copy_i;
    logic [HD_ADDR_W-1:0]              out_dec_hd_rd_addr_i;
    logic                              out_dec_hd_release_i;
    logic [LLR_BANKS-1:0][LLR_W-1:0]   llr_dec_rd_sys_data_i;
    logic [LLR_BANKS-1:0][2*LLR_W-1:0] llr_dec_rd_par_data_i;
  } kfec_power_ldpc_in_t;

  typedef struct packed {
    logic                         ldpc_fetch_alloc_ready_o;
    logic [LDPC_TABLE_W-1:0]      ldpc_fetch_alloc_index_o;
    logic                         dec_ldr_cb_ready_o;
    logic                         dec_out_valid_o;
    kfec_dec_out_t                dec_out_block_o;
    logic                         dec_out_hd_rd_valid_o;
    logic [HD_WORD_W-1:0]         dec_out_hd_rd_data_o;
    logic                         dec_busy_o;
    logic                         dec_llr_claim_o;
    logic                         dec_llr_claim_half_o;
    logic                         dec_llr_release_o;
    logic                         dec_llr_release_half_o;
    logic                         dec_llr_rd_en_o;
    logic                         dec_llr_rd_half_o;
    logic [1:0][LLR_OFFSET_W-1:0] dec_llr_rd_sys_offset_o;
    logic [LLR_OFFSET_W-1:0]      dec_llr_rd_par_offset_o;
  } kfec_power_ldpc_out_t;

  localparam int unsigned IN_W = $bits(kfec_power_ldpc_in_t);
  localparam int unsigned OUT_W = $bits(kfec_power_ldpc_out_t);

  // COMPARED BITS
  // Control outputs count in every cycle, and each data output only with its valid, since
  // its other values come from registers that are not reset and that synthesis may change.
  function automatic kfec_power_ldpc_out_t compared(kfec_power_ldpc_out_t value);
    kfec_power_ldpc_out_t mask = '1;
    if (!value.dec_out_valid_o) mask.dec_out_block_o = '0;
    if (!value.dec_out_hd_rd_valid_o) mask.dec_out_hd_rd_data_o = '0;
    if (!value.dec_llr_claim_o) mask.dec_llr_claim_half_o = '0;
    if (!value.dec_llr_release_o) mask.dec_llr_release_half_o = '0;
    if (!value.dec_llr_rd_en_o) begin
      mask.dec_llr_rd_half_o = '0;
      mask.dec_llr_rd_sys_offset_o = '0;
      mask.dec_llr_rd_par_offset_o = '0;
    end
    return mask;
  endfunction

endpackage
