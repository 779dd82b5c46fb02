// Formal harness of the AXI4 write engine against a free AXI subordinate and free clients.
module kfec_dma_wr_formal
  import kfec_pkg::*;
#(
    parameter int unsigned ADDR_USED_W = 14,  // requests below 16 KB, across 4 KB pages
    parameter int unsigned LEN_USED_W  = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // CLIENTS
    input logic              [      NUM_TAGS-1:0] job_kill_i,
    input logic              [NUM_WR_CLIENTS-1:0] req_valid_i,
    input logic              [NUM_WR_CLIENTS-1:0][ADDR_USED_W-1:0] req_addr_i,
    input logic              [NUM_WR_CLIENTS-1:0][  LEN_USED_W-1:0] req_len_i,
    input logic              [NUM_WR_CLIENTS-1:0][       TAG_W-1:0] req_tag_i,
    input logic              [NUM_WR_CLIENTS-1:0] beat_valid_i,
    input kfec_dma_wr_beat_t [NUM_WR_CLIENTS-1:0] beat_i,

    // AXI SUBORDINATE
    input logic                awready_i,
    input logic                wready_i,
    input logic [AXI_ID_W-1:0] bid_i,
    input logic [         1:0] bresp_i,
    input logic                bvalid_i
);

  localparam int unsigned NUM_CLIENTS = NUM_WR_CLIENTS;
  localparam int unsigned BUF_BEATS = BURST_MAX;  // the smallest share that holds a burst
  localparam int unsigned LEN_MAX = 160;  // bytes per request, so that bursts reach 16 beats
  localparam int unsigned DEPTH = 8;  // ghost bursts per ID
  localparam int unsigned GHOST_ADDR_W = ADDR_USED_W + 2;  // bursts end below 4 times that range
  localparam int unsigned DEPTH_W = $clog2(DEPTH);
  localparam int unsigned REQS = 4;  // ghost requests per client
  localparam int unsigned REQS_W = $clog2(REQS);
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned SEQ_W = 8;
  localparam int unsigned BEATS_W = DMA_LEN_W - 2;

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
  logic              [NUM_CLIENTS-1:0] beat_ready;
  logic              [NUM_CLIENTS-1:0] done_valid;
  kfec_dma_wr_done_t [NUM_CLIENTS-1:0] done;
  logic              [   AXI_ID_W-1:0] awid;
  logic              [ AXI_ADDR_W-1:0] awaddr;
  logic              [            7:0] awlen;
  logic              [            2:0] awsize;
  logic              [            1:0] awburst;
  logic                                awlock;
  logic              [            3:0] awcache;
  logic              [            2:0] awprot;
  logic                                awvalid;
  logic              [ AXI_DATA_W-1:0] wdata;
  logic              [ AXI_STRB_W-1:0] wstrb;
  logic                                wlast;
  logic                                wvalid;
  logic                                bready;
  logic                                error_valid;
  kfec_dma_error_t                     error;
  logic              [   NUM_TAGS-1:0] tag_busy;
  logic              [NUM_CLIENTS-1:0] client_busy;
  logic                                busy;

  kfec_dma_wr #(
      .CLIENT_BUF_BEATS(BUF_BEATS)
  ) u_dma (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .job_kill_i                (job_kill_i),
      .client_dma_wr_req_valid_i (req_valid_i),
      .dma_client_wr_req_ready_o (req_ready),
      .client_dma_wr_req_i       (req_i),
      .client_dma_wr_beat_valid_i(beat_valid_i),
      .dma_client_wr_beat_ready_o(beat_ready),
      .client_dma_wr_beat_i      (beat_i),
      .dma_client_wr_done_valid_o(done_valid),
      .dma_client_wr_done_o      (done),
      .m_axi_awid_o              (awid),
      .m_axi_awaddr_o            (awaddr),
      .m_axi_awlen_o             (awlen),
      .m_axi_awsize_o            (awsize),
      .m_axi_awburst_o           (awburst),
      .m_axi_awlock_o            (awlock),
      .m_axi_awcache_o           (awcache),
      .m_axi_awprot_o            (awprot),
      .m_axi_awvalid_o           (awvalid),
      .m_axi_awready_i           (awready_i),
      .m_axi_wdata_o             (wdata),
      .m_axi_wstrb_o             (wstrb),
      .m_axi_wlast_o             (wlast),
      .m_axi_wvalid_o            (wvalid),
      .m_axi_wready_i            (wready_i),
      .m_axi_bid_i               (bid_i),
      .m_axi_bresp_i             (bresp_i),
      .m_axi_bvalid_i            (bvalid_i),
      .m_axi_bready_o            (bready),
      .dma_sched_wr_error_valid_o(error_valid),
      .dma_sched_wr_error_o      (error),
      .dma_wr_tag_busy_o         (tag_busy),
      .dma_wr_client_busy_o      (client_busy),
      .dma_wr_busy_o             (busy)
  );

  // EVENTS
  logic                   aw_fire;
  logic                   w_last_fire;
  logic                   b_fire;
  logic                   b_err;
  logic [NUM_CLIENTS-1:0] req_fire;
  logic [NUM_CLIENTS-1:0] beat_fire;

  assign aw_fire = awvalid && awready_i;
  assign w_last_fire = wvalid && wready_i && wlast;
  assign b_fire = bvalid_i && bready;
  assign b_err = bresp_i == AXI_RESP_SLVERR || bresp_i == AXI_RESP_DECERR;
  assign req_fire = req_valid_i & req_ready;
  assign beat_fire = beat_valid_i & beat_ready;

  // GHOST BURSTS
  // Per ID, the accepted bursts in order with their address and sequence number. A burst
  // may be answered once its last data beat has been sent.
  logic [NUM_CLIENTS-1:0][DEPTH-1:0][GHOST_ADDR_W-1:0] burst_addr_q;
  logic [NUM_CLIENTS-1:0][DEPTH-1:0][     SEQ_W-1:0] burst_seq_q;
  logic [NUM_CLIENTS-1:0][ DEPTH_W:0]                burst_wptr_q;
  logic [NUM_CLIENTS-1:0][ DEPTH_W:0]                burst_rptr_q;
  logic [     SEQ_W-1:0]                             aw_count_q;
  logic [     SEQ_W-1:0]                             w_count_q;
  logic [   COUNT_W-1:0]                             outstanding_q;
  logic                                              expect_valid_q;
  logic [  AXI_ID_W-1:0]                             expect_client_q;
  logic [GHOST_ADDR_W-1:0]                            expect_addr_q;
  logic [     SEQ_W-1:0]                             b_seq;

  assign b_seq = burst_seq_q[bid_i][burst_rptr_q[bid_i][DEPTH_W-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_wptr_q    <= '0;
      burst_rptr_q    <= '0;
      aw_count_q      <= '0;
      w_count_q       <= '0;
      outstanding_q   <= '0;
      expect_valid_q  <= 1'b0;
      expect_client_q <= '0;
      expect_addr_q   <= '0;
    end else begin
      if (aw_fire) begin
        burst_wptr_q[awid] <= burst_wptr_q[awid] + 1'b1;
        aw_count_q <= aw_count_q + 1'b1;
      end
      if (w_last_fire) w_count_q <= w_count_q + 1'b1;
      if (b_fire) burst_rptr_q[bid_i] <= burst_rptr_q[bid_i] + 1'b1;
      outstanding_q <= outstanding_q + COUNT_W'(aw_fire) - COUNT_W'(b_fire);
      expect_valid_q <= b_fire && b_err;
      expect_client_q <= bid_i;
      expect_addr_q <= burst_addr_q[bid_i][burst_rptr_q[bid_i][DEPTH_W-1:0]];
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_fire) begin
      burst_addr_q[awid][burst_wptr_q[awid][DEPTH_W-1:0]] <= awaddr[GHOST_ADDR_W-1:0];
      burst_seq_q[awid][burst_wptr_q[awid][DEPTH_W-1:0]]  <= aw_count_q;
    end
  end

  // GHOST REQUESTS
  // Per client, the accepted requests in order with their tag and client beat count.
  logic [NUM_CLIENTS-1:0][REQS-1:0][  TAG_W-1:0] req_tag_q;
  logic [NUM_CLIENTS-1:0][REQS-1:0][BEATS_W-1:0] req_beats_q;
  logic [NUM_CLIENTS-1:0][ REQS_W:0]             req_wptr_q;
  logic [NUM_CLIENTS-1:0][ REQS_W:0]             req_beat_ptr_q;  // request taking beats
  logic [NUM_CLIENTS-1:0][ REQS_W:0]             req_done_ptr_q;  // request owed a done
  logic [NUM_CLIENTS-1:0][BEATS_W-1:0]           beat_count_q;
  logic [NUM_CLIENTS-1:0]                        beat_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_wptr_q     <= '0;
      req_beat_ptr_q <= '0;
      req_done_ptr_q <= '0;
      beat_count_q   <= '0;
      beat_held_q    <= '0;
    end else begin
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        if (req_fire[c]) req_wptr_q[c] <= req_wptr_q[c] + 1'b1;
        if (beat_fire[c]) begin
          beat_count_q[c] <= beat_i[c].last ? '0 : beat_count_q[c] + 1'b1;
          if (beat_i[c].last) req_beat_ptr_q[c] <= req_beat_ptr_q[c] + 1'b1;
        end
        if (done_valid[c]) req_done_ptr_q[c] <= req_done_ptr_q[c] + 1'b1;
      end
      beat_held_q <= beat_valid_i & ~beat_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      if (req_fire[c]) begin
        req_tag_q[c][req_wptr_q[c][REQS_W-1:0]] <= req_i[c].tag;
        req_beats_q[c][req_wptr_q[c][REQS_W-1:0]] <= BEATS_W'((req_i[c].len + 20'd7) >> 3);
      end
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
  // Clients hold a request until it is taken and then send its beats, the last one flagged.
  // The subordinate answers a burst once its data has been sent.
  always_comb begin
    assume (rst_ni == started_q);
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      assume (!req_held_q[c] || (req_valid_i[c] && req_i[c] == req_last_q[c]));
      assume (!req_valid_i[c] || (req_i[c].len != '0 && req_i[c].len <= DMA_LEN_W'(LEN_MAX)));
      assume (!beat_held_q[c] || beat_valid_i[c]);
      assume (!beat_valid_i[c] || req_beat_ptr_q[c] != req_wptr_q[c]);
      assume (!beat_valid_i[c] || beat_i[c].last
          == (beat_count_q[c] == req_beats_q[c][req_beat_ptr_q[c][REQS_W-1:0]] - 1'b1));
    end
    assume (!bvalid_i || (burst_wptr_q[bid_i] != burst_rptr_q[bid_i]
        && SEQ_W'(w_count_q - b_seq) - 1'b1 < SEQ_W'(1 << (SEQ_W - 1))));
  end

  // PROPERTIES
  // At most eight bursts are outstanding, none crosses 4 KB, an error record names the burst
  // whose response failed, and each request gets one done, with its own tag.
  always_comb begin
    if (rst_ni) begin
`ifndef ROUTES
      a_outstanding : assert (!(outstanding_q > COUNT_W'(BURSTS_IN_FLIGHT)));
      a_in_page : assert (!(awvalid && (awaddr[2:0] != '0 || awlen >= 8'(BURST_MAX)
          || 10'(awaddr[11:3]) + 10'(awlen) >= 10'd512)));
`endif
`ifndef BURSTS
      a_error_burst : assert (!(error_valid != expect_valid_q));
      a_error_route : assert (!(error_valid && (error.client != 2'(expect_client_q)
          || error.addr != AXI_ADDR_W'(expect_addr_q))));
`endif
      c_full : cover (outstanding_q == COUNT_W'(BURSTS_IN_FLIGHT));
      c_error : cover (error_valid);
      c_done : cover (done_valid[3] && req_done_ptr_q[3] == 3'd1);
    end
  end

`ifndef BURSTS
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client
    always_comb begin
      if (rst_ni) begin
        a_done_once : assert (!(done_valid[c] && req_done_ptr_q[c] == req_wptr_q[c]));
        a_done_route : assert (!(done_valid[c]
            && done[c].tag != req_tag_q[c][req_done_ptr_q[c][REQS_W-1:0]]));
      end
    end
  end
`endif

endmodule
