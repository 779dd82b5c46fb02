// Output checks of a unit behind a gated clock, bound once per unit clock.
module kfec_clock_gate_checker #(
    parameter int unsigned WIDTH = 1
) (
    input logic             clk_i,     // free clock
    input logic             rst_ni,
    input logic             clk_en_i,  // the unit clock's enable
    input logic [WIDTH-1:0] outputs_i
);

  // CHECK ENABLE
  bit   checks_on;
  logic started_q;

  kfec_check_enable u_check_enable (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .checks_on_o(checks_on),
      .started_o  (started_q)
  );

  // A unit with no request at its inputs and no busy flag, past its hangover, in two cycles
  // in a row, must not change an output between them. The second cycle lets outputs that
  // follow a new request at once pass.
  a_idle_outputs_stable :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    !(!clk_en_i && !$past(
      clk_en_i
  ) && !$stable(
      outputs_i
  )))
  else $error("unit output changed with its clock gated, bits %h", outputs_i ^ $past(outputs_i));

endmodule

// BINDS
// The macro takes the width from the same list it connects, so each unit's outputs are
// named once. Verible would pack the macro arguments, so the lists below keep one signal per
// line with the formatter off.
// verilog_format: off
`define KFEC_CLOCK_GATE_CHECK(target, name, reset, enable, outputs) \
  bind target kfec_clock_gate_checker #( \
      .WIDTH($bits(outputs)) \
  ) name ( \
      .clk_i    (clk_i), \
      .rst_ni   (reset), \
      .clk_en_i (enable), \
      .outputs_i(outputs) \
  );

// TOP-LEVEL UNITS
`KFEC_CLOCK_GATE_CHECK(kfec_top, u_fetch_clock_checker, rst_n, fetch_clk_en, {
    fetch_sched_ready,
    client_dma_rd_req_valid[RD_CLIENT_DESC],
    client_dma_rd_req[RD_CLIENT_DESC],
    client_dma_rd_beat_ready[RD_CLIENT_DESC],
    fetch_sched_result_valid,
    fetch_sched_result,
    fetch_tx_job_valid,
    fetch_rx_job_valid,
    fetch_tx_job,
    fetch_busy
})

`KFEC_CLOCK_GATE_CHECK(kfec_top, u_tx_clock_checker, rst_n, tx_clk_en, {
    tx_fetch_job_ready,
    client_dma_rd_req_valid[RD_CLIENT_TB],
    client_dma_rd_req[RD_CLIENT_TB],
    client_dma_rd_beat_ready[RD_CLIENT_TB],
    client_dma_wr_req_valid[WR_CLIENT_CODED],
    client_dma_wr_req[WR_CLIENT_CODED],
    client_dma_wr_beat_valid[WR_CLIENT_CODED],
    client_dma_wr_beat[WR_CLIENT_CODED],
    tx_sched_result_valid,
    tx_sched_result,
    tx_busy
})

`KFEC_CLOCK_GATE_CHECK(kfec_top, u_dma_rd_clock_checker, rst_n, dma_rd_clk_en, {
    dma_client_rd_req_ready,
    dma_client_rd_beat_valid,
    dma_client_rd_beat,
    m_axi_arid_o,
    m_axi_araddr_o,
    m_axi_arlen_o,
    m_axi_arvalid_o,
    m_axi_rready_o,
    dma_sched_rd_error_valid,
    dma_sched_rd_error,
    dma_rd_tag_busy,
    dma_rd_client_busy,
    dma_rd_busy
})

`KFEC_CLOCK_GATE_CHECK(kfec_top, u_dma_wr_clock_checker, rst_n, dma_wr_clk_en, {
    dma_client_wr_req_ready,
    dma_client_wr_beat_ready,
    dma_client_wr_done_valid,
    dma_client_wr_done,
    m_axi_awid_o,
    m_axi_awaddr_o,
    m_axi_awlen_o,
    m_axi_awvalid_o,
    m_axi_wdata_o,
    m_axi_wstrb_o,
    m_axi_wlast_o,
    m_axi_wvalid_o,
    m_axi_bready_o,
    dma_sched_wr_error_valid,
    dma_sched_wr_error,
    dma_wr_tag_busy,
    dma_wr_client_busy,
    dma_wr_busy
})

// RECEIVE-PATH UNITS
`KFEC_CLOCK_GATE_CHECK(kfec_rx_path, u_ldr_clock_checker, rst_ni, ldr_clk_en, {
    rx_fetch_job_ready_o,
    rx_dma_llr_rd_req_valid_o,
    rx_dma_llr_rd_req_o,
    rx_dma_llr_rd_beat_ready_o,
    rx_dma_harq_rd_req_valid_o,
    rx_dma_harq_rd_req_o,
    rx_dma_harq_rd_beat_ready_o,
    rx_dma_harq_wr_req_valid_o,
    rx_dma_harq_wr_req_o,
    rx_dma_harq_wr_beat_valid_o,
    rx_dma_harq_wr_beat_o,
    ldr_llr_wr_en,
    ldr_llr_rd_en,
    ldr_dec_cb_valid,
    ldr_dec_cb,
    ldr_out_job_valid,
    ldr_out_job,
    ldr_out_drop,
    ldr_out_harq_busy,
    ldr_busy
})

`KFEC_CLOCK_GATE_CHECK(kfec_rx_path, u_turbo_clock_checker, rst_ni, turbo_clk_en, {
    turbo_ldr_cb_ready,
    dec_out_valid,
    dec_out_block,
    dec_out_hd_rd_valid,
    dec_out_hd_rd_data,
    turbo_llr_claim,
    turbo_llr_release,
    turbo_llr_rd_en,
    dec_busy
})

`KFEC_CLOCK_GATE_CHECK(kfec_rx_path, u_vit_clock_checker, rst_ni, vit_clk_en, {
    vit_ldr_cb_ready,
    vit_out_valid,
    vit_out_block,
    vit_out_hd_rd_valid,
    vit_out_hd_rd_data,
    vit_llr_claim,
    vit_llr_release,
    vit_llr_rd_en,
    vit_busy
})

`KFEC_CLOCK_GATE_CHECK(kfec_rx_path, u_ldpc_clock_checker, rst_ni, ldpc_clk_en, {
    ldpc_ldr_cb_ready,
    ldpc_out_valid,
    ldpc_out_block,
    ldpc_out_hd_rd_valid,
    ldpc_out_hd_rd_data,
    ldpc_llr_claim,
    ldpc_llr_release,
    ldpc_llr_rd_en,
    ldpc_fetch_alloc_ready_o,
    ldpc_fetch_alloc_index_o,
    ldpc_busy
})

// The ready outputs to the decoders are left out, because they follow the loader's job
// record while the output unit waits.
`KFEC_CLOCK_GATE_CHECK(kfec_rx_path, u_out_clock_checker, rst_ni, out_clk_en, {
    out_ldr_job_pop,
    out_dec_hd_rd_en,
    out_dec_hd_rd_addr,
    out_dec_hd_release,
    out_vit_hd_rd_en,
    out_vit_hd_rd_addr,
    out_vit_hd_release,
    out_ldpc_hd_rd_en,
    out_ldpc_hd_rd_addr,
    out_ldpc_hd_release,
    rx_dma_hard_wr_req_valid_o,
    rx_dma_hard_wr_req_o,
    rx_dma_hard_wr_beat_valid_o,
    rx_dma_hard_wr_beat_o,
    rx_sched_result_valid_o,
    rx_sched_result_o,
    out_busy
})

`undef KFEC_CLOCK_GATE_CHECK
// verilog_format: on
