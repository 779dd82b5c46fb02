module kfec_power_ldpc_trace
  import kfec_pkg::*;
  import kfec_power_ldpc_pkg::*;
#(
    parameter int unsigned LANES = LDPC_Z_MAX
) (
    input logic reference_clk_i,  // free-running clock
    input logic clk_i,  // the decoder's, gated in the top
    input logic rst_ni,
    input logic [NUM_TAGS-1:0] job_kill_i,
    input logic [NUM_TAGS-1:0] job_retire_i,
    input logic fetch_ldpc_alloc_valid_i,
    input logic ldpc_fetch_alloc_ready_o,
    input logic [TAG_W-1:0] fetch_ldpc_alloc_tag_i,
    input logic [LDPC_TABLE_W-1:0] ldpc_fetch_alloc_index_o,
    input logic fetch_ldpc_entry_wr_en_i,
    input logic [LDPC_TABLE_W-1:0] fetch_ldpc_entry_wr_table_i,
    input logic [LDPC_CIRC_W-1:0] fetch_ldpc_entry_wr_index_i,
    input kfec_ldpc_entry_t fetch_ldpc_entry_wr_i,
    input logic fetch_ldpc_free_i,
    input logic [LDPC_TABLE_W-1:0] fetch_ldpc_free_index_i,
    input logic ldr_dec_cb_valid_i,
    input logic dec_ldr_cb_ready_o,
    input kfec_cb_t ldr_dec_cb_i,
    input logic dec_out_valid_o,
    input logic out_dec_ready_i,
    input kfec_dec_out_t dec_out_block_o,
    input logic out_dec_hd_rd_en_i,
    input logic out_dec_hd_rd_copy_i,
    input logic [HD_ADDR_W-1:0] out_dec_hd_rd_addr_i,
    input logic dec_out_hd_rd_valid_o,
    input logic [HD_WORD_W-1:0] dec_out_hd_rd_data_o,
    input logic out_dec_hd_release_i,
    input logic dec_busy_o,
    input logic dec_llr_claim_o,
    input logic dec_llr_claim_half_o,
    input logic dec_llr_release_o,
    input logic dec_llr_release_half_o,
    input logic dec_llr_rd_en_o,
    input logic dec_llr_rd_half_o,
    input logic [1:0][LLR_OFFSET_W-1:0] dec_llr_rd_sys_offset_o,
    input logic [LLR_OFFSET_W-1:0] dec_llr_rd_par_offset_o,
    input logic [LLR_BANKS-1:0][LLR_W-1:0] llr_dec_rd_sys_data_i,
    input logic [LLR_BANKS-1:0][2*LLR_W-1:0] llr_dec_rd_par_data_i
);
  string file = "";
  int fd = 0;
  longint unsigned cycle = 0;
  longint unsigned clock_edges = 0;
  longint unsigned edges_seen = 0;
  kfec_power_ldpc_in_t inputs;
  kfec_power_ldpc_out_t outputs;

  initial begin
    if ($value$plusargs("ldpc_trace=%s", file)) begin
      fd = $fopen(file, "w");
      if (fd == 0) $fatal(1, "cannot write the LDPC port trace %s", file);
      $fwrite(fd, "# kfec_ldpc_dec port trace, lanes %0d, input bits %0d, output bits %0d\n",
              LANES, IN_W, OUT_W);
      $display("LDPC port trace of %m to %s, %0d lanes", file, LANES);
    end
  end

  // RECORDS
  // The fields are packed in the order of the package. Every value is settled at the
  // falling edge, and the clock of the decoder ran in the cycle if it rose with the
  // reference clock.
  always_comb begin
    inputs.rst_ni = rst_ni;
    inputs.job_kill_i = job_kill_i;
    inputs.job_retire_i = job_retire_i;
    inputs.fetch_ldpc_alloc_valid_i = fetch_ldpc_alloc_valid_i;
    inputs.fetch_ldpc_alloc_tag_i = fetch_ldpc_alloc_tag_i;
    inputs.fetch_ldpc_entry_wr_en_i = fetch_ldpc_entry_wr_en_i;
    inputs.fetch_ldpc_entry_wr_table_i = fetch_ldpc_entry_wr_table_i;
    inputs.fetch_ldpc_entry_wr_index_i = fetch_ldpc_entry_wr_index_i;
    inputs.fetch_ldpc_entry_wr_i = fetch_ldpc_entry_wr_i;
    inputs.fetch_ldpc_free_i = fetch_ldpc_free_i;
    inputs.fetch_ldpc_free_index_i = fetch_ldpc_free_index_i;
    inputs.ldr_dec_cb_valid_i = ldr_dec_cb_valid_i;
    inputs.ldr_dec_cb_i = ldr_dec_cb_i;
    inputs.out_dec_ready_i = out_dec_ready_i;
    inputs.out_dec_hd_rd_en_i = out_dec_hd_rd_en_i;
    inputs.out_dec_hd_rd_copy_i = out_dec_hd_rd_copy_i;
    inputs.out_dec_hd_rd_addr_i = out_dec_hd_rd_addr_i;
    inputs.out_dec_hd_release_i = out_dec_hd_release_i;
    inputs.llr_dec_rd_sys_data_i = llr_dec_rd_sys_data_i;
    inputs.llr_dec_rd_par_data_i = llr_dec_rd_par_data_i;
  end

  always_comb begin
    outputs.ldpc_fetch_alloc_ready_o = ldpc_fetch_alloc_ready_o;
    outputs.ldpc_fetch_alloc_index_o = ldpc_fetch_alloc_index_o;
    outputs.dec_ldr_cb_ready_o = dec_ldr_cb_ready_o;
    outputs.dec_out_valid_o = dec_out_valid_o;
    outputs.dec_out_block_o = dec_out_block_o;
    outputs.dec_out_hd_rd_valid_o = dec_out_hd_rd_valid_o;
    outputs.dec_out_hd_rd_data_o = dec_out_hd_rd_data_o;
    outputs.dec_busy_o = dec_busy_o;
    outputs.dec_llr_claim_o = dec_llr_claim_o;
    outputs.dec_llr_claim_half_o = dec_llr_claim_half_o;
    outputs.dec_llr_release_o = dec_llr_release_o;
    outputs.dec_llr_release_half_o = dec_llr_release_half_o;
    outputs.dec_llr_rd_en_o = dec_llr_rd_en_o;
    outputs.dec_llr_rd_half_o = dec_llr_rd_half_o;
    outputs.dec_llr_rd_sys_offset_o = dec_llr_rd_sys_offset_o;
    outputs.dec_llr_rd_par_offset_o = dec_llr_rd_par_offset_o;
  end

  always @(posedge clk_i) clock_edges <= clock_edges + 1;

  always @(negedge reference_clk_i) begin
    if (fd != 0) begin
      $fwrite(fd, "%0d %h %h\n", clock_edges != edges_seen, inputs, outputs);
      cycle <= cycle + 1;
    end
    edges_seen <= clock_edges;
  end

  final begin
    if (fd != 0) begin
      $fclose(fd);
      $display("LDPC port trace: %0d cycles written to %s", cycle, file);
    end
  end
endmodule
