// Shadow of the coded-memory flag as mutant tx-03 computes it, for the proof of tx-03.
module kfec_tx_coded_shadow (
    input logic clk_i,
    input logic rst_ni,
    input logic job_start_i,
    input logic job_drop_i,
    input logic enc_accept_i,
    input logic rm_coded_release_i,
    input logic seg_enc_blk_valid_i,
    input logic coded_busy_i
);

  logic started_q = 1'b0;
  logic shadow_busy_q;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_busy_q <= 1'b0;
    end else if (job_start_i || job_drop_i || enc_accept_i || rm_coded_release_i) begin
      shadow_busy_q <= enc_accept_i;
    end
  end

  // The two flags may differ, but never while a block waits for an encoder outside a drop.
  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (started_q && rst_ni) begin
      assert (!(seg_enc_blk_valid_i && !job_drop_i && (shadow_busy_q != coded_busy_i)));
    end
  end

endmodule

bind kfec_tx_path kfec_tx_coded_shadow u_coded_shadow (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .job_start_i        (job_start),
    .job_drop_i         (job_drop),
    .enc_accept_i       (enc_accept),
    .rm_coded_release_i (rm_coded_release),
    .seg_enc_blk_valid_i(seg_enc_blk_valid),
    .coded_busy_i       (coded_busy_q)
);
