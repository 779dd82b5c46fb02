// Buffer, ownership and length checks of the segmentation unit, bound into kfec_tx_seg.
// The block record is passed whole, and only its length is checked.
// verilator lint_off UNUSEDSIGNAL
module kfec_tx_seg_checker
  import kfec_pkg::*;
  import kfec_tx_pkg::*;
#(
    parameter int unsigned BQ_W = 24
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                job_start_i,
    input logic                job_drop_i,
    input logic         [31:0] bq_level,
    input logic                source_push,
    input logic         [31:0] source_push_count,
    input logic         [31:0] bq_pop_count,
    input logic         [31:0] pack_level,
    input logic                seg_in_wr_en_o,
    input logic                block_mem_busy_q,
    input logic                chunk_valid,
    input logic         [31:0] chunk_count,
    input logic                block_flush,
    input kfec_tx_blk_t        block_q
);

  // CHECK ENABLE
  bit checks_on;

  kfec_check_enable u_check_enable (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .checks_on_o(checks_on),
      .started_o  ()
  );

  // BIT QUEUES
  a_bq_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) bq_level <= BQ_W)
  else $error("bit queue level %0d out of range", bq_level);

  a_bq_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    source_push |-> (bq_level + source_push_count - bq_pop_count <= BQ_W)
      && (source_push_count >= 1) && (source_push_count <= 8))
  else $error("bit queue overflow");

  a_bq_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) bq_pop_count <= bq_level)
  else $error("bit queue underflow");

  a_pack_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) pack_level < TX_WORD_W)
  else $error("input word packer level %0d out of range", pack_level);

  // INPUT MEMORY OWNERSHIP
  a_write_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    seg_in_wr_en_o |-> block_mem_busy_q)
  else $error("input memory written while the encoder owns it");

  // BLOCK LENGTH
  int unsigned block_bits;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_bits <= 0;
    end else if (job_start_i || block_flush) begin
      if (block_flush && !job_drop_i && (block_bits != int'(block_q.k))) begin
        $error("block of K = %0d built with %0d bits", block_q.k, block_bits);
      end
      block_bits <= 0;
    end else if (chunk_valid) begin
      block_bits <= block_bits + chunk_count;
    end
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

bind kfec_tx_seg kfec_tx_seg_checker #(
    .BQ_W(BQ_W)
) u_tx_seg_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .job_start_i      (job_start_i),
    .job_drop_i       (job_drop_i),
    .bq_level         (32'(bq_level_q)),
    .source_push      (source_push),
    .source_push_count(32'(source_push_count)),
    .bq_pop_count     (32'(bq_pop_count)),
    .pack_level       (32'(pack_level_q)),
    .seg_in_wr_en_o   (seg_in_wr_en_o),
    .block_mem_busy_q (block_mem_busy_q),
    .chunk_valid      (chunk_valid),
    .chunk_count      (32'(chunk_count)),
    .block_flush      (pack_flush),
    .block_q          (block_q)
);
