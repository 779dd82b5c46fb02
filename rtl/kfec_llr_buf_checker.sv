// Ownership and port checks of the LLR input buffer, bound into kfec_llr_buf.
module kfec_llr_buf_checker
  import kfec_pkg::*;
  import kfec_turbo_pkg::PAIR;
#(
    parameter int unsigned BANK_DEPTH = K_MAX / LLR_BANKS
) (
    input logic                                               clk_i,
    input logic                                               rst_ni,
    input logic          [             1:0]                   dec_owned_q,
    // The write data of the request is not checked.
    // verilator lint_off UNUSEDSIGNAL
    input kfec_llr_req_t                                      ldr_llr_req_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                               dec_llr_claim_i,
    input logic                                               dec_llr_claim_half_i,
    input logic                                               dec_llr_release_i,
    input logic                                               dec_llr_release_half_i,
    input logic                                               dec_llr_rd_en_i,
    input logic                                               dec_llr_rd_half_i,
    input logic          [        PAIR-1:0][LLR_OFFSET_W-1:0] dec_llr_rd_sys_offset_i,
    input logic          [LLR_OFFSET_W-1:0]                   dec_llr_rd_par_offset_i,
    input logic          [             1:0][   LLR_BANKS-1:0] sys_rd_en,
    input logic          [             1:0][   LLR_BANKS-1:0] par_rd_en
);

  logic ldr_writes;
  logic ldr_reads;

  assign ldr_writes = (|ldr_llr_req_i.sys_wr_en) || (|ldr_llr_req_i.par_wr_en)
      || (|ldr_llr_req_i.tail_wr_en);
  assign ldr_reads = (|ldr_llr_req_i.sys_rd_en) || (|ldr_llr_req_i.par_rd_en);

  // CHECK ENABLE
  bit checks_on;

  kfec_check_enable u_check_enable (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .checks_on_o(checks_on),
      .started_o  ()
  );

  // KNOWN CONTROLS
  a_controls_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !$isunknown(
      {
        ldr_llr_req_i.sys_wr_en,
        ldr_llr_req_i.sys_rd_en,
        ldr_llr_req_i.par_wr_en,
        ldr_llr_req_i.par_rd_en,
        ldr_llr_req_i.tail_wr_en,
        dec_llr_claim_i,
        dec_llr_release_i,
        dec_llr_rd_en_i
      }
  ))
  else $error("LLR buffer control is unknown");

  a_loader_half_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ldr_writes || ldr_reads |-> !$isunknown(
      ldr_llr_req_i.half
  ))
  else $error("loader half is unknown");

  a_decoder_read_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    dec_llr_rd_en_i |-> !$isunknown(
      {dec_llr_rd_half_i, dec_llr_rd_sys_offset_i, dec_llr_rd_par_offset_i}
  ))
  else $error("decoder read address is unknown");

  // HALF OWNERSHIP
  a_loader_write_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ldr_writes |-> !dec_owned_q[ldr_llr_req_i.half])
  else $error("loader writes LLR half %0d owned by the decoder", ldr_llr_req_i.half);

  a_loader_read_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ldr_reads |-> !dec_owned_q[ldr_llr_req_i.half])
  else $error("loader reads LLR half %0d owned by the decoder", ldr_llr_req_i.half);

  a_decoder_read_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    dec_llr_rd_en_i |-> dec_owned_q[dec_llr_rd_half_i])
  else $error("decoder reads LLR half %0d it does not own", dec_llr_rd_half_i);

  a_claim_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    dec_llr_claim_i |-> !dec_owned_q[dec_llr_claim_half_i])
  else $error("decoder claims LLR half %0d twice", dec_llr_claim_half_i);

  a_release_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    dec_llr_release_i |-> dec_owned_q[dec_llr_release_half_i]
      && !(dec_llr_claim_i && dec_llr_claim_half_i == dec_llr_release_half_i))
  else $error("decoder releases LLR half %0d it does not own", dec_llr_release_half_i);

  a_no_claim_under_loader :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    dec_llr_claim_i && (ldr_writes || ldr_reads) |-> dec_llr_claim_half_i != ldr_llr_req_i.half)
  else $error("decoder claims LLR half %0d while the loader accesses it", dec_llr_claim_half_i);

  // TAIL WRITES
  a_tail_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (!ldr_llr_req_i.tail_wr_en[0] || ldr_llr_req_i.tail_wr_index[0] < TAIL_INDEX_W'(TAIL_LLRS))
      && (!ldr_llr_req_i.tail_wr_en[1]
        || ldr_llr_req_i.tail_wr_index[1] < TAIL_INDEX_W'(TAIL_LLRS)))
  else $error("tail write index past the tail");

  a_tail_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    &ldr_llr_req_i.tail_wr_en |-> ldr_llr_req_i.tail_wr_index[0] != ldr_llr_req_i.tail_wr_index[1])
  else $error("two tail writes to index %0d in one cycle", ldr_llr_req_i.tail_wr_index[0]);

  for (genvar j = 0; j < LLR_BANKS; j++) begin : g_bank
    // LOADER OFFSETS
    // The RAM checker sees the same hazard per macro; this one names the loader's bank.
    a_sys_read_write_apart :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      ldr_llr_req_i.sys_rd_en[j] && ldr_llr_req_i.sys_wr_en[j] |->
        ldr_llr_req_i.sys_rd_offset[j] != ldr_llr_req_i.sys_wr_offset[j])
    else
      $error(
          "loader reads and writes systematic bank %0d offset %0d in one cycle",
          j,
          ldr_llr_req_i.sys_wr_offset[j]
      );

    a_par_read_write_apart :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      ldr_llr_req_i.par_rd_en[j] && ldr_llr_req_i.par_wr_en[j] |->
        ldr_llr_req_i.par_rd_offset[j] != ldr_llr_req_i.par_wr_offset[j])
    else
      $error(
          "loader reads and writes parity bank %0d offset %0d in one cycle",
          j,
          ldr_llr_req_i.par_wr_offset[j]
      );

    a_offset_in_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      (!ldr_llr_req_i.sys_wr_en[j] || 32'(ldr_llr_req_i.sys_wr_offset[j]) < BANK_DEPTH)
        && (!ldr_llr_req_i.sys_rd_en[j] || 32'(ldr_llr_req_i.sys_rd_offset[j]) < BANK_DEPTH)
        && (!ldr_llr_req_i.par_wr_en[j] || 32'(ldr_llr_req_i.par_wr_offset[j]) < BANK_DEPTH)
        && (!ldr_llr_req_i.par_rd_en[j] || 32'(ldr_llr_req_i.par_rd_offset[j]) < BANK_DEPTH))
    else $error("loader offset past the depth of bank %0d", j);

    a_par_mask :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      ldr_llr_req_i.par_wr_en[j] |-> ldr_llr_req_i.par_wr_mask[j] != '0)
    else $error("parity write of bank %0d with an empty mask", j);

    // RAM READ ENABLES
    // A RAM reads only for the owner of its half, so idle macros stay in their low-power state.
    for (genvar h = 0; h < 2; h++) begin : g_half
      logic dec_asks;
      logic ldr_sys_asks;
      logic ldr_par_asks;

      assign dec_asks = dec_llr_rd_en_i && (dec_llr_rd_half_i == h[0]);
      assign ldr_sys_asks = ldr_llr_req_i.sys_rd_en[j] && (ldr_llr_req_i.half == h[0]);
      assign ldr_par_asks = ldr_llr_req_i.par_rd_en[j] && (ldr_llr_req_i.half == h[0]);

      a_sys_read_owner :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
        sys_rd_en[h][j] |-> (dec_owned_q[h] ? dec_asks : ldr_sys_asks))
      else $error("systematic RAM %0d.%0d reads without a request of its owner", h, j);

      a_par_read_owner :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
        par_rd_en[h][j] |-> (dec_owned_q[h] ? dec_asks : ldr_par_asks))
      else $error("parity RAM %0d.%0d reads without a request of its owner", h, j);

      a_owner_read_served :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
        dec_owned_q[h] && dec_asks |-> sys_rd_en[h][j] && par_rd_en[h][j])
      else $error("decoder read of LLR half %0d misses RAM bank %0d", h, j);

      a_loader_read_served :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
        !dec_owned_q[h] |-> sys_rd_en[h][j] == ldr_sys_asks && par_rd_en[h][j] == ldr_par_asks)
      else $error("loader read of LLR half %0d misses RAM bank %0d", h, j);
    end
  end

endmodule

bind kfec_llr_buf kfec_llr_buf_checker #(
    .BANK_DEPTH(BANK_DEPTH)
) u_llr_buf_checker (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .dec_owned_q            (dec_owned_q),
    .ldr_llr_req_i          (ldr_llr_req_i),
    .dec_llr_claim_i        (dec_llr_claim_i),
    .dec_llr_claim_half_i   (dec_llr_claim_half_i),
    .dec_llr_release_i      (dec_llr_release_i),
    .dec_llr_release_half_i (dec_llr_release_half_i),
    .dec_llr_rd_en_i        (dec_llr_rd_en_i),
    .dec_llr_rd_half_i      (dec_llr_rd_half_i),
    .dec_llr_rd_sys_offset_i(dec_llr_rd_sys_offset_i),
    .dec_llr_rd_par_offset_i(dec_llr_rd_par_offset_i),
    .sys_rd_en              (sys_rd_en),
    .par_rd_en              (par_rd_en)
);
