// AXI4 manager rules and client stream rules of the DMA engines, bound into each.
module kfec_dma_checker
  import kfec_pkg::*;
#(
    parameter bit          WRITE       = 1'b0,
    parameter int unsigned NUM_CLIENTS = 4,
    parameter int unsigned BEAT_W      = 66,
    parameter int unsigned LAST_BIT    = 1,     // position of the last flag in a client beat
    parameter int unsigned BUF_BEATS   = 128,
    parameter int unsigned COUNT_W     = 9,
    parameter int unsigned OUT_DEPTH   = 4,
    parameter int unsigned NUM_OUT     = 4,     // output FIFOs with a credit count
    parameter int unsigned OUT_COUNT_W = 3
) (
    input logic clk_i,
    input logic rst_ni,
    // ADDRESS CHANNEL
    input logic [AXI_ID_W-1:0] ax_id_i,
    input logic [AXI_ADDR_W-1:0] ax_addr_i,
    input logic [7:0] ax_len_i,
    input logic [2:0] ax_size_i,
    input logic [1:0] ax_burst_i,
    input logic ax_lock_i,
    input logic [3:0] ax_cache_i,
    input logic [2:0] ax_prot_i,
    input logic ax_valid_i,
    input logic ax_ready_i,
    // WRITE DATA, TIED OFF ON THE READ SIDE
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [AXI_DATA_W-1:0] w_data_i,
    input logic [AXI_STRB_W-1:0] w_strb_i,
    input logic w_last_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic w_valid_i,
    input logic w_ready_i,
    // READ DATA OR WRITE RESPONSE
    input logic [AXI_ID_W-1:0] resp_id_i,
    input logic resp_last_i,
    input logic resp_valid_i,
    input logic resp_ready_i,
    input logic resp_err_i,  // SLVERR or DECERR
    // CLIENTS
    input logic [NUM_CLIENTS-1:0] req_valid_i,
    input logic [NUM_CLIENTS-1:0] req_ready_i,
    input kfec_dma_req_t [NUM_CLIENTS-1:0] req_i,
    input logic [NUM_CLIENTS-1:0] beat_valid_i,
    input logic [NUM_CLIENTS-1:0] beat_ready_i,
    input logic [NUM_CLIENTS-1:0][BEAT_W-1:0] beat_i,
    input logic [NUM_CLIENTS-1:0] done_valid_i,
    // COMPLETIONS AND ERROR RECORDS, THE READ SIDE HAS NO COMPLETIONS
    /* verilator lint_off UNUSEDSIGNAL */
    input kfec_dma_wr_done_t [NUM_CLIENTS-1:0] done_i,
    input logic error_valid_i,
    input kfec_dma_error_t error_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // ENGINE STATE
    input logic issue_i,  // a burst is issued
    input logic issue_stopped_i,  // ... for a failed or killed tag
    input logic [NUM_CLIENTS-1:0][COUNT_W-1:0] buf_used_i,  // buffer beats claimed
    input logic [NUM_CLIENTS-1:0][COUNT_W-1:0] buf_ready_i,  // ... of which ready
    input logic [NUM_OUT-1:0][OUT_COUNT_W-1:0] out_pending_i
);

  localparam int unsigned PAGE_BEATS = 512;  // 4 KB of 8-byte beats
  localparam int unsigned LEN_DEPTH = 16;
  localparam int unsigned LEN_IDX_W = $clog2(LEN_DEPTH);
  localparam int unsigned REQ_TRACK = 8;  // requests of one client seen by the checker
  localparam int unsigned REQ_IDX_W = $clog2(REQ_TRACK);
  localparam int unsigned BEATS_W = DMA_LEN_W - 2;

  logic ax_handshake;
  /* verilator lint_off UNUSEDSIGNAL */
  logic w_handshake;  // the read side has no write data
  /* verilator lint_on UNUSEDSIGNAL */
  logic resp_last_handshake;

  assign ax_handshake = ax_valid_i && ax_ready_i;
  assign w_handshake = w_valid_i && w_ready_i;
  assign resp_last_handshake = resp_valid_i && resp_ready_i && resp_last_i;

  // CHECK ENABLE
  bit checks_on;

  kfec_check_enable u_check_enable (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .checks_on_o(checks_on),
      .started_o  ()
  );

  // RESET WINDOW
  // Bit 1 is low in reset and in the first full cycle after the release edge.
  logic [1:0] window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= '0;
    end else begin
      window_q <= {window_q[0], 1'b1};
    end
  end

  a_quiet_in_reset :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    !window_q[1] |-> !ax_valid_i && !w_valid_i && !resp_ready_i)
  else $error("DMA drives an AXI valid or ready in reset or in the cycle after it");

  // ADDRESS CHANNEL
  a_ax_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ax_valid_i && !ax_ready_i |=> ax_valid_i && $stable(
      ax_id_i
  ) && $stable(
      ax_addr_i
  ) && $stable(
      ax_len_i
  ))
  else $error("address channel changed before ready");

  a_ax_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ax_valid_i |-> ax_size_i == 3'd3 && ax_burst_i == AXI_BURST_INCR && ax_len_i < 8'(BURST_MAX)
                   && !ax_lock_i && ax_cache_i == 4'b0011 && ax_prot_i == 3'b000)
  else $error("burst not INCR of size 3 and at most 16 beats, or wrong lock, cache, prot");

  a_ax_aligned_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ax_valid_i |-> ax_addr_i[2:0] == 3'd0
                   && 10'(ax_addr_i[11:3]) + 10'(ax_len_i) < 10'(PAGE_BEATS))
  else $error("burst at %h of %0d beats crosses 4 KB", ax_addr_i, ax_len_i + 1);

  // OUTSTANDING BURSTS
  logic [4:0] outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (ax_handshake != resp_last_handshake) begin
      outstanding_q <= ax_handshake ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  a_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    outstanding_q <= 5'(BURSTS_IN_FLIGHT))
  else $error("%0d bursts outstanding", outstanding_q);

  // Per ID, a response needs a burst that was accepted in an earlier cycle.
  logic [NUM_CLIENTS-1:0][4:0] id_outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_outstanding_q <= '0;
    end else begin
      for (int unsigned id = 0; id < NUM_CLIENTS; id++) begin
        automatic logic add = ax_handshake && ax_id_i == AXI_ID_W'(id);
        automatic logic remove = resp_last_handshake && resp_id_i == AXI_ID_W'(id);
        if (add != remove) begin
          id_outstanding_q[id] <= add ? id_outstanding_q[id] + 1'b1 : id_outstanding_q[id] - 1'b1;
        end
      end
    end
  end

  a_resp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    resp_valid_i |-> id_outstanding_q[resp_id_i] != '0)
  else $error("response of ID %0d without an outstanding burst", resp_id_i);

  // ERROR RECORDS
  // An error record names the ID and address of the burst whose response failed, one cycle
  // after its last beat. IDs answer in order, so each keeps its bursts in a ring.
  logic [NUM_CLIENTS-1:0][BURSTS_IN_FLIGHT-1:0][AXI_ADDR_W-1:0] id_addr_q;
  logic [NUM_CLIENTS-1:0][2:0] id_wptr_q;
  logic [NUM_CLIENTS-1:0][2:0] id_rptr_q;
  logic [NUM_CLIENTS-1:0] id_failed_q;  // an earlier beat of the oldest burst failed
  logic error_expected_q;
  logic [AXI_ID_W-1:0] error_id_q;
  logic [AXI_ADDR_W-1:0] error_addr_q;
  logic resp_handshake;

  assign resp_handshake = resp_valid_i && resp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_wptr_q <= '0;
      id_rptr_q <= '0;
      id_failed_q <= '0;
      error_expected_q <= 1'b0;
      error_id_q <= '0;
      error_addr_q <= '0;
    end else begin
      if (ax_handshake) id_wptr_q[ax_id_i] <= id_wptr_q[ax_id_i] + 1'b1;
      if (resp_last_handshake) id_rptr_q[resp_id_i] <= id_rptr_q[resp_id_i] + 1'b1;
      if (resp_handshake) begin
        id_failed_q[resp_id_i] <= !resp_last_i && (id_failed_q[resp_id_i] || resp_err_i);
      end
      error_expected_q <= resp_last_handshake && (resp_err_i || id_failed_q[resp_id_i]);
      error_id_q <= resp_id_i;
      error_addr_q <= id_addr_q[resp_id_i][id_rptr_q[resp_id_i]];
    end
  end

  always_ff @(posedge clk_i) begin
    if (ax_handshake) id_addr_q[ax_id_i][id_wptr_q[ax_id_i]] <= ax_addr_i;
  end

  a_error_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !(error_valid_i != error_expected_q))
  else $error("error record %0s a failed response", error_valid_i ? "without" : "missing after");

  a_error_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !(error_valid_i && (error_i.client != 2'(error_id_q) || error_i.addr != error_addr_q)))
  else
    $error("error record names ID %0d at %h, not the failed burst", error_i.client, error_i.addr);

  // Responses are taken at once, so a slow client never blocks the bus.
  a_resp_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    window_q[1] |-> resp_ready_i)
  else $error("response not accepted");

  // ISSUE STOPS FOR FAILED AND KILLED TAGS
  a_no_issue_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    issue_i |-> !issue_stopped_i)
  else $error("burst issued for a failed or killed tag");

  // BUFFER ACCOUNTING
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client_buffer
    a_buffer_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      buf_used_i[c] <= COUNT_W'(BUF_BEATS) && buf_ready_i[c] <= buf_used_i[c])
    else
      $error("client %0d buffer count out of range: %0d of %0d", c, buf_ready_i[c], buf_used_i[c]);
  end

  for (genvar o = 0; o < NUM_OUT; o++) begin : g_out
    a_out_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      out_pending_i[o] <= OUT_COUNT_W'(OUT_DEPTH))
    else $error("output FIFO %0d credit overrun", o);
  end

  // WRITE DATA
  if (WRITE) begin : g_write
    logic [LEN_DEPTH-1:0][7:0] len_q;  // AWLEN in address order
    logic [LEN_DEPTH-1:0][7:0] count_q;  // beats of finished W bursts in data order
    logic [  LEN_IDX_W:0]      len_wptr_q;
    logic [  LEN_IDX_W:0]      len_rptr_q;
    logic [  LEN_IDX_W:0]      count_wptr_q;
    logic [  LEN_IDX_W:0]      count_rptr_q;
    logic [          7:0]      beat_q;
    logic                      pair;
    logic                      mismatch_q;

    assign pair = len_wptr_q != len_rptr_q && count_wptr_q != count_rptr_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        len_wptr_q <= '0;
        len_rptr_q <= '0;
        count_wptr_q <= '0;
        count_rptr_q <= '0;
        beat_q <= '0;
        mismatch_q <= 1'b0;
      end else begin
        if (ax_handshake) len_wptr_q <= len_wptr_q + 1'b1;
        if (w_handshake) beat_q <= w_last_i ? '0 : beat_q + 1'b1;
        if (w_handshake && w_last_i) count_wptr_q <= count_wptr_q + 1'b1;
        if (pair) begin
          len_rptr_q   <= len_rptr_q + 1'b1;
          count_rptr_q <= count_rptr_q + 1'b1;
        end
        mismatch_q <= pair
            && len_q[len_rptr_q[LEN_IDX_W-1:0]] != count_q[count_rptr_q[LEN_IDX_W-1:0]];
      end
    end

    always_ff @(posedge clk_i) begin
      if (ax_handshake) len_q[len_wptr_q[LEN_IDX_W-1:0]] <= ax_len_i;
      if (w_handshake && w_last_i) count_q[count_wptr_q[LEN_IDX_W-1:0]] <= beat_q;
    end

    a_w_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      w_valid_i && !w_ready_i |=> w_valid_i && $stable(
        w_data_i
    ) && $stable(
        w_strb_i
    ) && $stable(
        w_last_i
    ))
    else $error("W changed before wready");

    a_w_strobe :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      w_valid_i |-> w_strb_i != '0)
    else $error("write beat without strobe");

    a_w_burst_length :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !mismatch_q)
    else $error("W burst length or WLAST does not match its AWLEN");

    a_w_too_long :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      w_handshake |-> beat_q < 8'(BURST_MAX))
    else $error("W burst longer than 16 beats");

    // Data never runs more than the outstanding limit ahead of its addresses.
    a_w_ahead :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      count_wptr_q - count_rptr_q <= (LEN_IDX_W + 1)'(BURSTS_IN_FLIGHT)
      && len_wptr_q - len_rptr_q <= (LEN_IDX_W + 1)'(BURSTS_IN_FLIGHT))
    else $error("address and data channels out of step");
  end

  // CLIENT STREAMS
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client
    logic [REQ_TRACK-1:0][BEATS_W-1:0] beats_q;  // beats of each accepted request
    /* verilator lint_off UNUSEDSIGNAL */
    logic [REQ_TRACK-1:0][  TAG_W-1:0] tags_q;  // read only on the write side
    /* verilator lint_on UNUSEDSIGNAL */
    logic [  REQ_IDX_W:0]              done_ptr_q;  // oldest request without its done
    logic [  REQ_IDX_W:0]              req_wptr_q;
    logic [  REQ_IDX_W:0]              req_rptr_q;
    logic [  REQ_IDX_W:0]              done_count_q;
    logic [  BEATS_W-1:0]              beat_count_q;
    logic                              req_handshake;
    logic                              beat_handshake;
    logic                              expect_last;

    assign req_handshake = req_valid_i[c] && req_ready_i[c];
    assign beat_handshake = beat_valid_i[c] && beat_ready_i[c];
    assign expect_last = beat_count_q == beats_q[req_rptr_q[REQ_IDX_W-1:0]] - 1'b1;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        req_wptr_q   <= '0;
        req_rptr_q   <= '0;
        done_ptr_q   <= '0;
        beat_count_q <= '0;
        done_count_q <= '0;
      end else begin
        if (req_handshake) req_wptr_q <= req_wptr_q + 1'b1;
        if (beat_handshake) begin
          beat_count_q <= beat_i[c][LAST_BIT] ? '0 : beat_count_q + 1'b1;
          if (beat_i[c][LAST_BIT]) req_rptr_q <= req_rptr_q + 1'b1;
        end
        if (done_valid_i[c]) done_ptr_q <= done_ptr_q + 1'b1;
        if (done_valid_i[c] != (req_handshake && WRITE)) begin
          done_count_q <= done_valid_i[c] ? done_count_q - 1'b1 : done_count_q + 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_handshake) begin
        beats_q[req_wptr_q[REQ_IDX_W-1:0]] <= BEATS_W'((21'(req_i[c].len) + 21'd7) >> 3);
        tags_q[req_wptr_q[REQ_IDX_W-1:0]]  <= req_i[c].tag;
      end
    end

    a_req_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      req_valid_i[c] && !req_ready_i[c] |=> req_valid_i[c] && $stable(
        req_i[c]
    ))
    else $error("client %0d request changed before ready", c);

    a_req_length :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      req_valid_i[c] |-> req_i[c].len != '0)
    else $error("client %0d request of zero bytes", c);

    a_req_ready_in_reset :
    assert property (@(posedge clk_i) disable iff (!checks_on) !window_q[1] |-> !req_ready_i[c])
    else $error("client %0d request accepted in reset", c);

    a_beat_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      beat_valid_i[c] && !beat_ready_i[c] |=> beat_valid_i[c] && $stable(
        beat_i[c]
    ))
    else $error("client %0d beat changed before ready", c);

    a_beat_has_request :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      beat_handshake |-> req_wptr_q != req_rptr_q)
    else $error("client %0d beat without a request", c);

    a_beat_last :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      beat_handshake |-> beat_i[c][LAST_BIT] == expect_last)
    else
      $error(
          "client %0d last flag on beat %0d of %0d",
          c,
          beat_count_q,
          beats_q[req_rptr_q[REQ_IDX_W-1:0]]
      );

    a_request_depth :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      req_wptr_q - req_rptr_q <= (REQ_IDX_W + 1)'(REQ_TRACK - 1))
    else $error("client %0d has too many requests for the checker", c);

    if (WRITE) begin : g_done
      a_done_once :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
        done_valid_i[c] |-> done_count_q != '0)
      else $error("client %0d completion without a request", c);

      a_done_tag :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
        !(done_valid_i[c] && done_i[c].tag != tags_q[done_ptr_q[REQ_IDX_W-1:0]]))
      else $error("client %0d completion of tag %0d, not its oldest request", c, done_i[c].tag);
    end
  end

endmodule

bind kfec_dma_rd kfec_dma_checker #(
    .WRITE      (1'b0),
    .NUM_CLIENTS(NUM_RD_CLIENTS),
    .BEAT_W     ($bits(kfec_pkg::kfec_dma_rd_beat_t)),
    .LAST_BIT   (1),
    .BUF_BEATS  (CLIENT_BUF_BEATS),
    .COUNT_W    (BUF_COUNT_W),
    .OUT_DEPTH  (OUT_DEPTH),
    .NUM_OUT    (NUM_RD_CLIENTS),
    .OUT_COUNT_W(OUT_PTR_W)
) u_dma_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ax_id_i        (m_axi_arid_o),
    .ax_addr_i      (m_axi_araddr_o),
    .ax_len_i       (m_axi_arlen_o),
    .ax_size_i      (m_axi_arsize_o),
    .ax_burst_i     (m_axi_arburst_o),
    .ax_lock_i      (m_axi_arlock_o),
    .ax_cache_i     (m_axi_arcache_o),
    .ax_prot_i      (m_axi_arprot_o),
    .ax_valid_i     (m_axi_arvalid_o),
    .ax_ready_i     (m_axi_arready_i),
    .w_data_i       ('0),
    .w_strb_i       ('0),
    .w_last_i       (1'b0),
    .w_valid_i      (1'b0),
    .w_ready_i      (1'b0),
    .resp_id_i      (m_axi_rid_i),
    .resp_last_i    (m_axi_rlast_i),
    .resp_valid_i   (m_axi_rvalid_i),
    .resp_ready_i   (m_axi_rready_o),
    .resp_err_i     (m_axi_rresp_i[1]),
    .req_valid_i    (client_dma_rd_req_valid_i),
    .req_ready_i    (dma_client_rd_req_ready_o),
    .req_i          (client_dma_rd_req_i),
    .beat_valid_i   (dma_client_rd_beat_valid_o),
    .beat_ready_i   (client_dma_rd_beat_ready_i),
    .beat_i         (dma_client_rd_beat_o),
    .done_valid_i   ('0),
    .done_i         ('0),
    .error_valid_i  (dma_sched_rd_error_valid_o),
    .error_i        (dma_sched_rd_error_o),
    .issue_i        (iss_grant_valid),
    .issue_stopped_i(failed_q[iss_info.tag] || job_kill_i[iss_info.tag]),
    .buf_used_i     (reserved_q),
    .buf_ready_i    (avail_q),
    .out_pending_i  (out_pending_q)
);

bind kfec_dma_wr kfec_dma_checker #(
    .WRITE      (1'b1),
    .NUM_CLIENTS(NUM_WR_CLIENTS),
    .BEAT_W     ($bits(kfec_pkg::kfec_dma_wr_beat_t)),
    .LAST_BIT   (0),
    .BUF_BEATS  (CLIENT_BUF_BEATS),
    .COUNT_W    (BUF_COUNT_W),
    .OUT_DEPTH  (WOUT_DEPTH),
    .NUM_OUT    (1),
    .OUT_COUNT_W(WOUT_PTR_W)
) u_dma_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ax_id_i        (m_axi_awid_o),
    .ax_addr_i      (m_axi_awaddr_o),
    .ax_len_i       (m_axi_awlen_o),
    .ax_size_i      (m_axi_awsize_o),
    .ax_burst_i     (m_axi_awburst_o),
    .ax_lock_i      (m_axi_awlock_o),
    .ax_cache_i     (m_axi_awcache_o),
    .ax_prot_i      (m_axi_awprot_o),
    .ax_valid_i     (m_axi_awvalid_o),
    .ax_ready_i     (m_axi_awready_i),
    .w_data_i       (m_axi_wdata_o),
    .w_strb_i       (m_axi_wstrb_o),
    .w_last_i       (m_axi_wlast_o),
    .w_valid_i      (m_axi_wvalid_o),
    .w_ready_i      (m_axi_wready_i),
    .resp_id_i      (m_axi_bid_i),
    .resp_last_i    (1'b1),
    .resp_valid_i   (m_axi_bvalid_i),
    .resp_ready_i   (m_axi_bready_o),
    .resp_err_i     (m_axi_bresp_i[1]),
    .req_valid_i    (client_dma_wr_req_valid_i),
    .req_ready_i    (dma_client_wr_req_ready_o),
    .req_i          (client_dma_wr_req_i),
    .beat_valid_i   (client_dma_wr_beat_valid_i),
    .beat_ready_i   (dma_client_wr_beat_ready_o),
    .beat_i         (client_dma_wr_beat_i),
    .done_valid_i   (dma_client_wr_done_valid_o),
    .done_i         (dma_client_wr_done_o),
    .error_valid_i  (dma_sched_wr_error_valid_o),
    .error_i        (dma_sched_wr_error_o),
    .issue_i        (iss_burst),
    .issue_stopped_i(failed_q[iss_info.tag] || job_kill_i[iss_info.tag]),
    .buf_used_i     (buf_count_q),
    .buf_ready_i    (unassigned_q),
    .out_pending_i  (wout_pending_q)
);
