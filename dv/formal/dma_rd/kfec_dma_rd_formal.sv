// Formal harness of the AXI4 read engine against a free AXI subordinate and free clients.
module kfec_dma_rd_formal
  import kfec_pkg::*;
#(
    parameter int unsigned ADDR_USED_W = 14,  // requests below 16 KB, across 4 KB pages
    parameter int unsigned LEN_USED_W  = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // CLIENTS
    input logic              [      NUM_TAGS-1:0] job_kill_i,
    input logic              [NUM_RD_CLIENTS-1:0] req_valid_i,
    input logic              [NUM_RD_CLIENTS-1:0][ADDR_USED_W-1:0] req_addr_i,
    input logic              [NUM_RD_CLIENTS-1:0][  LEN_USED_W-1:0] req_len_i,
    input logic              [NUM_RD_CLIENTS-1:0][       TAG_W-1:0] req_tag_i,
    input logic              [NUM_RD_CLIENTS-1:0] beat_ready_i,

    // AXI SUBORDINATE
    input logic                  arready_i,
    input logic [  AXI_ID_W-1:0] rid_i,
    input logic [AXI_DATA_W-1:0] rdata_i,
    input logic [           1:0] rresp_i,
    input logic                  rlast_i,
    input logic                  rvalid_i
);

  localparam int unsigned NUM_CLIENTS = NUM_RD_CLIENTS;
  localparam int unsigned BUF_BEATS = BURST_MAX;  // the smallest share that holds a burst
  localparam int unsigned LEN_MAX = 160;  // bytes per request, so that bursts reach 16 beats
  localparam int unsigned DEPTH = 8;  // ghost bursts per ID
  localparam int unsigned GHOST_ADDR_W = ADDR_USED_W + 2;  // bursts end below 4 times that range
  localparam int unsigned DEPTH_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = 5;

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // REQUESTS
  // The unused high bits of address and length are tied off rather than assumed zero, so
  // that the solver never carries them.
  kfec_dma_req_t [NUM_CLIENTS-1:0] req_i;

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_request
    assign req_i[c].tag  = req_tag_i[c];
    assign req_i[c].addr = AXI_ADDR_W'(req_addr_i[c]);
    assign req_i[c].len  = DMA_LEN_W'(req_len_i[c]);
  end

  // UNIT
  logic              [NUM_CLIENTS-1:0] req_ready;
  logic              [NUM_CLIENTS-1:0] beat_valid;
  kfec_dma_rd_beat_t [NUM_CLIENTS-1:0] beat;
  logic              [   AXI_ID_W-1:0] arid;
  logic              [ AXI_ADDR_W-1:0] araddr;
  logic              [            7:0] arlen;
  logic              [            2:0] arsize;
  logic              [            1:0] arburst;
  logic                                arlock;
  logic              [            3:0] arcache;
  logic              [            2:0] arprot;
  logic                                arvalid;
  logic                                rready;
  logic                                error_valid;
  kfec_dma_error_t                     error;
  logic              [   NUM_TAGS-1:0] tag_busy;
  logic              [NUM_CLIENTS-1:0] client_busy;
  logic                                busy;

  kfec_dma_rd #(
      .CLIENT_BUF_BEATS(BUF_BEATS)
  ) u_dma (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .job_kill_i                (job_kill_i),
      .client_dma_rd_req_valid_i (req_valid_i),
      .dma_client_rd_req_ready_o (req_ready),
      .client_dma_rd_req_i       (req_i),
      .dma_client_rd_beat_valid_o(beat_valid),
      .client_dma_rd_beat_ready_i(beat_ready_i),
      .dma_client_rd_beat_o      (beat),
      .m_axi_arid_o              (arid),
      .m_axi_araddr_o            (araddr),
      .m_axi_arlen_o             (arlen),
      .m_axi_arsize_o            (arsize),
      .m_axi_arburst_o           (arburst),
      .m_axi_arlock_o            (arlock),
      .m_axi_arcache_o           (arcache),
      .m_axi_arprot_o            (arprot),
      .m_axi_arvalid_o           (arvalid),
      .m_axi_arready_i           (arready_i),
      .m_axi_rid_i               (rid_i),
      .m_axi_rdata_i             (rdata_i),
      .m_axi_rresp_i             (rresp_i),
      .m_axi_rlast_i             (rlast_i),
      .m_axi_rvalid_i            (rvalid_i),
      .m_axi_rready_o            (rready),
      .dma_sched_rd_error_valid_o(error_valid),
      .dma_sched_rd_error_o      (error),
      .dma_rd_tag_busy_o         (tag_busy),
      .dma_rd_client_busy_o      (client_busy),
      .dma_rd_busy_o             (busy)
  );

  // EVENTS
  logic                   ar_fire;
  logic                   r_fire;
  logic                   r_last_fire;
  logic                   r_err;
  logic [NUM_CLIENTS-1:0] req_fire;
  logic [NUM_CLIENTS-1:0] beat_last_fire;

  assign ar_fire = arvalid && arready_i;
  assign r_fire = rvalid_i && rready;
  assign r_last_fire = r_fire && rlast_i;
  assign r_err = rresp_i == AXI_RESP_SLVERR || rresp_i == AXI_RESP_DECERR;
  assign req_fire = req_valid_i & req_ready;

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_last
    assign beat_last_fire[c] = beat_valid[c] && beat_ready_i[c] && beat[c].last;
  end

  // GHOST BURSTS
  // Per ID, the accepted bursts in order with their length and address, the beats of the
  // oldest one received so far, and whether any of them failed.
  logic [ NUM_CLIENTS-1:0][DEPTH-1:0][         7:0] burst_len_q;
  logic [ NUM_CLIENTS-1:0][DEPTH-1:0][GHOST_ADDR_W-1:0] burst_addr_q;
  logic [ NUM_CLIENTS-1:0][ DEPTH_W:0]                burst_wptr_q;
  logic [ NUM_CLIENTS-1:0][ DEPTH_W:0]                burst_rptr_q;
  logic [ NUM_CLIENTS-1:0][         7:0]              beat_count_q;
  logic [ NUM_CLIENTS-1:0]                            burst_failed_q;
  logic [     COUNT_W-1:0]                            outstanding_q;
  logic                                               expect_valid_q;
  logic [    AXI_ID_W-1:0]                            expect_client_q;
  logic [GHOST_ADDR_W-1:0]                            expect_addr_q;
  logic [NUM_CLIENTS-1:0][COUNT_W-1:0]                pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_wptr_q    <= '0;
      burst_rptr_q    <= '0;
      beat_count_q    <= '0;
      burst_failed_q  <= '0;
      outstanding_q   <= '0;
      expect_valid_q  <= 1'b0;
      expect_client_q <= '0;
      expect_addr_q   <= '0;
      pending_q       <= '0;
    end else begin
      if (ar_fire) begin
        burst_wptr_q[arid] <= burst_wptr_q[arid] + 1'b1;
      end
      if (r_fire) begin
        beat_count_q[rid_i] <= rlast_i ? '0 : beat_count_q[rid_i] + 1'b1;
        burst_failed_q[rid_i] <= !rlast_i && (burst_failed_q[rid_i] || r_err);
      end
      if (r_last_fire) burst_rptr_q[rid_i] <= burst_rptr_q[rid_i] + 1'b1;
      outstanding_q <= outstanding_q + COUNT_W'(ar_fire) - COUNT_W'(r_last_fire);
      expect_valid_q <= r_last_fire && (r_err || burst_failed_q[rid_i]);
      expect_client_q <= rid_i;
      expect_addr_q <= burst_addr_q[rid_i][burst_rptr_q[rid_i][DEPTH_W-1:0]];
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        pending_q[c] <= pending_q[c] + COUNT_W'(req_fire[c]) - COUNT_W'(beat_last_fire[c]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_fire) begin
      burst_len_q[arid][burst_wptr_q[arid][DEPTH_W-1:0]]  <= arlen;
      burst_addr_q[arid][burst_wptr_q[arid][DEPTH_W-1:0]] <= araddr[GHOST_ADDR_W-1:0];
    end
  end

  // HELD REQUESTS
  logic          [NUM_CLIENTS-1:0] req_held_q;
  kfec_dma_req_t [NUM_CLIENTS-1:0] req_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_held_q <= '0;
    end else begin
      req_held_q <= req_valid_i & ~req_ready;
    end
  end

  always_ff @(posedge clk_i) req_last_q <= req_i;

  // ENVIRONMENT
  // Clients hold a request until it is taken. The subordinate answers only bursts that it
  // has accepted, with rlast on the last beat, and may interleave IDs.
  always_comb begin
    assume (rst_ni == started_q);
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      assume (!req_held_q[c] || (req_valid_i[c] && req_i[c] == req_last_q[c]));
      assume (!req_valid_i[c] || (req_i[c].len != '0 && req_i[c].len <= DMA_LEN_W'(LEN_MAX)));
    end
    assume (!rvalid_i || burst_wptr_q[rid_i] != burst_rptr_q[rid_i]);
    assume (!rvalid_i || rlast_i == (beat_count_q[rid_i]
        == burst_len_q[rid_i][burst_rptr_q[rid_i][DEPTH_W-1:0]]));
  end

  // PROPERTIES
  // At most eight bursts are outstanding, none crosses 4 KB, an error record names the burst
  // whose response failed, and a client gets one last beat per request.
  always_comb begin
    if (rst_ni) begin
`ifndef ROUTES
      a_outstanding : assert (!(outstanding_q > COUNT_W'(BURSTS_IN_FLIGHT)));
      a_in_page : assert (!(arvalid && (araddr[2:0] != '0 || arlen >= 8'(BURST_MAX)
          || 10'(araddr[11:3]) + 10'(arlen) >= 10'd512)));
`endif
`ifndef BURSTS
      a_error_burst : assert (!(error_valid != expect_valid_q));
      a_error_route : assert (!(error_valid && (error.client != 2'(expect_client_q)
          || error.addr != AXI_ADDR_W'(expect_addr_q))));
`endif
      c_full : cover (outstanding_q == COUNT_W'(BURSTS_IN_FLIGHT));
      c_long_burst : cover (ar_fire && arlen == 8'(BURST_MAX - 1));
      c_error : cover (error_valid);
      c_last : cover (beat_last_fire[3]);
    end
  end

`ifndef BURSTS
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client
    always_comb begin
      if (rst_ni) begin
        a_last_once : assert (!(beat_last_fire[c] && pending_q[c] == '0));
      end
    end
  end
`endif

endmodule
