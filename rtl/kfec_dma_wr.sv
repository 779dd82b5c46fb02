// AXI4 write engine that scatters client data to any byte address through a shared write buffer.
module kfec_dma_wr
  import kfec_pkg::*;
#(
    parameter int unsigned CLIENT_BUF_BEATS = 32  // write buffer share of each client
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic              [      NUM_TAGS-1:0] job_kill_i,
    // CLIENT REQUESTS
    input  logic              [NUM_WR_CLIENTS-1:0] client_dma_wr_req_valid_i,
    output logic              [NUM_WR_CLIENTS-1:0] dma_client_wr_req_ready_o,
    input  kfec_dma_req_t     [NUM_WR_CLIENTS-1:0] client_dma_wr_req_i,
    // CLIENT BEATS
    input  logic              [NUM_WR_CLIENTS-1:0] client_dma_wr_beat_valid_i,
    output logic              [NUM_WR_CLIENTS-1:0] dma_client_wr_beat_ready_o,
    input  kfec_dma_wr_beat_t [NUM_WR_CLIENTS-1:0] client_dma_wr_beat_i,
    // CLIENT COMPLETIONS
    output logic              [NUM_WR_CLIENTS-1:0] dma_client_wr_done_valid_o,
    output kfec_dma_wr_done_t [NUM_WR_CLIENTS-1:0] dma_client_wr_done_o,
    // AXI WRITE ADDRESS
    output logic              [      AXI_ID_W-1:0] m_axi_awid_o,
    output logic              [    AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic              [               7:0] m_axi_awlen_o,
    output logic              [               2:0] m_axi_awsize_o,
    output logic              [               1:0] m_axi_awburst_o,
    output logic                                   m_axi_awlock_o,
    output logic              [               3:0] m_axi_awcache_o,
    output logic              [               2:0] m_axi_awprot_o,
    output logic                                   m_axi_awvalid_o,
    input  logic                                   m_axi_awready_i,
    // AXI WRITE DATA
    output logic              [    AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic              [    AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                                   m_axi_wlast_o,
    output logic                                   m_axi_wvalid_o,
    input  logic                                   m_axi_wready_i,
    // AXI WRITE RESPONSE
    input  logic              [      AXI_ID_W-1:0] m_axi_bid_i,
    input  logic              [               1:0] m_axi_bresp_i,
    input  logic                                   m_axi_bvalid_i,
    output logic                                   m_axi_bready_o,
    // STATUS
    output logic                                   dma_sched_wr_error_valid_o,
    output kfec_dma_error_t                        dma_sched_wr_error_o,
    output logic              [      NUM_TAGS-1:0] dma_wr_tag_busy_o,
    output logic              [NUM_WR_CLIENTS-1:0] dma_wr_client_busy_o,
    output logic                                   dma_wr_busy_o
);

  localparam int unsigned NUM_CLIENTS = NUM_WR_CLIENTS;
  localparam int unsigned CLIENT_W = $clog2(NUM_CLIENTS);
  localparam int unsigned REQ_DEPTH = 2;  // one request packing while the one before completes
  localparam int unsigned REQ_IDX_W = $clog2(REQ_DEPTH);
  localparam int unsigned REQ_PTR_W = REQ_IDX_W + 1;
  localparam int unsigned WQ_DEPTH = BURSTS_IN_FLIGHT;  // bursts waiting for their data beats
  localparam int unsigned WQ_IDX_W = $clog2(WQ_DEPTH);
  localparam int unsigned WQ_PTR_W = WQ_IDX_W + 1;
  localparam int unsigned WOUT_DEPTH = 4;  // covers the three-cycle credit loop
  localparam int unsigned WOUT_IDX_W = $clog2(WOUT_DEPTH);
  localparam int unsigned WOUT_PTR_W = WOUT_IDX_W + 1;
  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - 3;
  localparam int unsigned BEATS_W = DMA_LEN_W - 2;
  localparam int unsigned BURST_W = $clog2(BURST_MAX) + 1;
  localparam int unsigned BUF_PTR_W = $clog2(CLIENT_BUF_BEATS);
  localparam int unsigned BUF_COUNT_W = BUF_PTR_W + 1;
  localparam int unsigned BUF_ADDR_W = CLIENT_W + BUF_PTR_W;
  localparam int unsigned BUF_DEPTH = NUM_CLIENTS * CLIENT_BUF_BEATS;
  localparam int unsigned BURSTS_OUT_W = $clog2(BURSTS_IN_FLIGHT) + 1;
  localparam int unsigned INFO_W = TAG_W + REQ_IDX_W + BEAT_ADDR_W;

  typedef struct packed {
    logic [TAG_W-1:0]        tag;
    logic [2:0]              offset;        // byte address within the first beat
    logic [2:0]              end_bytes;     // bytes used in the last AXI beat, 0 for eight
    logic [BEAT_ADDR_W-1:0]  beat_addr;     // next burst
    logic [BEATS_W-1:0]      beats;         // AXI beats of the request
    logic [BEATS_W-1:0]      client_beats;  // beats the client sends
    logic [BEATS_W-1:0]      issued;        // AXI beats issued or discarded
    logic [BURSTS_OUT_W-1:0] bursts_out;    // bursts waiting for their response
    logic                    stopped;       // bursts were discarded for a failed or killed tag
    logic                    bus_err;
  } entry_t;

  typedef struct packed {
    logic [TAG_W-1:0]       tag;
    logic [REQ_IDX_W-1:0]   entry;
    logic [BEAT_ADDR_W-1:0] beat_addr;
  } burst_info_t;

  typedef struct packed {
    logic [CLIENT_W-1:0]   client;
    logic [BURST_W-1:0]    beats;
    logic [AXI_STRB_W-1:0] strb_first;
    logic [AXI_STRB_W-1:0] strb_last;
    logic                  discard;     // drop the buffered beats, no AXI burst
  } wq_entry_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } w_beat_t;

  typedef logic [REQ_PTR_W-1:0] req_ptr_t;
  typedef logic [WQ_PTR_W-1:0] wq_ptr_t;
  typedef logic [WOUT_PTR_W-1:0] wout_ptr_t;

  // RESET RELEASE
  // AXI valid and ready stay low for one cycle after the synchronized reset rises.
  logic [1:0] live_q;
  logic       live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      live_q <= {live_q[0], 1'b1};
    end
  end

  assign live = live_q[1];

  // REQUEST ENTRIES
  entry_t   [NUM_CLIENTS-1:0][REQ_DEPTH-1:0] entry_q;
  req_ptr_t [NUM_CLIENTS-1:0]                acc_ptr_q;  // next free entry
  req_ptr_t [NUM_CLIENTS-1:0]                pack_ptr_q;  // entry taking client beats
  req_ptr_t [NUM_CLIENTS-1:0]                iss_ptr_q;  // entry issuing bursts
  req_ptr_t [NUM_CLIENTS-1:0]                done_ptr_q;  // entry waiting for its responses
  logic     [NUM_CLIENTS-1:0]                req_accept;
  entry_t   [NUM_CLIENTS-1:0]                req_entry;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      automatic kfec_dma_req_t request = client_dma_wr_req_i[c];
      automatic logic [DMA_LEN_W:0] end_byte;
      automatic logic [BEATS_W-1:0] client_beats;
      automatic logic [BEATS_W-1:0] beats;
      end_byte = {1'b0, request.len} + (DMA_LEN_W + 1)'(request.addr[2:0]);
      client_beats = BEATS_W'(({1'b0, request.len} + (DMA_LEN_W + 1)'(7)) >> 3);
      beats = BEATS_W'((end_byte + (DMA_LEN_W + 1)'(7)) >> 3);
      dma_client_wr_req_ready_o[c] = live
          && (acc_ptr_q[c] - done_ptr_q[c] != req_ptr_t'(REQ_DEPTH));
      req_accept[c] = client_dma_wr_req_valid_i[c] && dma_client_wr_req_ready_o[c];
      req_entry[c].tag = request.tag;
      req_entry[c].offset = request.addr[2:0];
      req_entry[c].end_bytes = end_byte[2:0];
      req_entry[c].beat_addr = request.addr[AXI_ADDR_W-1:3];
      req_entry[c].beats = beats;
      req_entry[c].client_beats = client_beats;
      req_entry[c].issued = '0;
      req_entry[c].bursts_out = '0;
      req_entry[c].stopped = 1'b0;
      req_entry[c].bus_err = 1'b0;
    end
  end

  // PACKING
  // Client beats are shifted to the byte lanes of their address as they enter the buffer,
  // so an unaligned request ends with one flush beat that takes no client beat.
  logic [NUM_CLIENTS-1:0][BUF_COUNT_W-1:0] buf_count_q;  // beats in the buffer
  logic [NUM_CLIENTS-1:0][BUF_COUNT_W-1:0] unassigned_q;  // buffered beats not yet in a burst
  logic [NUM_CLIENTS-1:0][  BUF_PTR_W-1:0] buf_wptr_q;
  logic [NUM_CLIENTS-1:0][  BUF_PTR_W-1:0] buf_rptr_q;
  logic [NUM_CLIENTS-1:0][    BEATS_W-1:0] pack_axi_q;  // AXI beats written
  logic [NUM_CLIENTS-1:0][    BEATS_W-1:0] pack_client_q;  // client beats taken
  logic [NUM_CLIENTS-1:0][ AXI_DATA_W-1:0] carry_q;  // last client beat
  logic [NUM_CLIENTS-1:0]                  pack_request;
  logic [NUM_CLIENTS-1:0]                  pack_take;  // the step takes a client beat
  logic [NUM_CLIENTS-1:0]                  pack_last;  // last AXI beat of the request
  logic [NUM_CLIENTS-1:0][ AXI_DATA_W-1:0] pack_data;
  logic [NUM_CLIENTS-1:0]                  pack_grant;
  logic [   CLIENT_W-1:0]                  pack_grant_index;
  logic                                    pack_grant_valid;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      automatic logic [REQ_IDX_W-1:0] index = pack_ptr_q[c][REQ_IDX_W-1:0];
      automatic logic valid = pack_ptr_q[c] != acc_ptr_q[c];
      automatic logic [AXI_DATA_W-1:0] beat = client_dma_wr_beat_i[c].data;
      automatic logic [5:0] shift = {entry_q[c][index].offset, 3'b000};
      pack_take[c] = pack_client_q[c] != entry_q[c][index].client_beats;
      pack_last[c] = pack_axi_q[c] == entry_q[c][index].beats - 1'b1;
      pack_request[c] = live && valid && buf_count_q[c] != BUF_COUNT_W'(CLIENT_BUF_BEATS)
          && (!pack_take[c] || client_dma_wr_beat_valid_i[c]);
      if (entry_q[c][index].offset == 3'd0) begin
        pack_data[c] = beat;
      end else if (!pack_take[c]) begin
        pack_data[c] = carry_q[c] >> (7'd64 - 7'(shift));
      end else if (pack_axi_q[c] == '0) begin
        pack_data[c] = beat << shift;
      end else begin
        pack_data[c] = (beat << shift) | (carry_q[c] >> (7'd64 - 7'(shift)));
      end
    end
  end

  kfec_dma_rr_arb #(
      .NUM_REQ(NUM_CLIENTS)
  ) u_pack_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (pack_request),
      .grant_o      (pack_grant),
      .grant_index_o(pack_grant_index),
      .grant_valid_o(pack_grant_valid)
  );

  assign dma_client_wr_beat_ready_o = pack_grant & pack_take & {NUM_CLIENTS{pack_grant_valid}};

  // BURST ISSUE
  logic        [   NUM_TAGS-1:0]                  failed_q;
  logic        [NUM_CLIENTS-1:0][BEAT_ADDR_W-1:0] iss_beat_addr;
  logic        [NUM_CLIENTS-1:0][    BEATS_W-1:0] iss_beats;
  logic        [NUM_CLIENTS-1:0][    BEATS_W-1:0] iss_issued;
  logic        [NUM_CLIENTS-1:0]                  iss_valid;
  logic        [NUM_CLIENTS-1:0]                  iss_stop;
  logic        [NUM_CLIENTS-1:0]                  iss_request;
  logic        [NUM_CLIENTS-1:0][    BURST_W-1:0] iss_burst_beats;
  logic        [NUM_CLIENTS-1:0]                  iss_entry_done;
  wq_entry_t   [NUM_CLIENTS-1:0]                  iss_wq_entry;
  logic        [NUM_CLIENTS-1:0]                  iss_grant;
  logic        [   CLIENT_W-1:0]                  iss_grant_index;
  logic                                           iss_grant_valid;
  logic                                           iss_burst;  // the grant issues an AXI burst
  logic                                           aw_free;
  logic                                           slot_free;
  logic                                           wq_full;
  burst_info_t                                    iss_info;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      iss_beat_addr[c] = entry_q[c][iss_ptr_q[c][REQ_IDX_W-1:0]].beat_addr;
      iss_beats[c] = entry_q[c][iss_ptr_q[c][REQ_IDX_W-1:0]].beats;
      iss_issued[c] = entry_q[c][iss_ptr_q[c][REQ_IDX_W-1:0]].issued;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      automatic logic [ REQ_IDX_W-1:0] index = iss_ptr_q[c][REQ_IDX_W-1:0];
      automatic logic [AXI_STRB_W-1:0] strb_end;
      strb_end = (entry_q[c][index].end_bytes == 3'd0) ? '1
          : ~({AXI_STRB_W{1'b1}} << entry_q[c][index].end_bytes);
      iss_valid[c] = iss_ptr_q[c] != acc_ptr_q[c];
      // Once one burst of a request is dropped, the rest of it is dropped too.
      iss_stop[c] = failed_q[entry_q[c][index].tag] || job_kill_i[entry_q[c][index].tag]
          || entry_q[c][index].stopped;
      iss_request[c] = live && iss_valid[c] && !wq_full
          && unassigned_q[c] >= BUF_COUNT_W'(iss_burst_beats[c])
          && (iss_stop[c] || (aw_free && slot_free));
      iss_wq_entry[c].client = CLIENT_W'(c);
      iss_wq_entry[c].beats = iss_burst_beats[c];
      iss_wq_entry[c].strb_first = (entry_q[c][index].issued == '0)
          ? ({AXI_STRB_W{1'b1}} << entry_q[c][index].offset) : '1;
      iss_wq_entry[c].strb_last = iss_entry_done[c] ? strb_end : '1;
      iss_wq_entry[c].discard = iss_stop[c];
    end
  end

  kfec_dma_rr_arb #(
      .NUM_REQ(NUM_CLIENTS)
  ) u_issue_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (iss_request),
      .grant_o      (iss_grant),
      .grant_index_o(iss_grant_index),
      .grant_valid_o(iss_grant_valid)
  );

  assign iss_burst = iss_grant_valid && !iss_stop[iss_grant_index];
  assign iss_info.tag = entry_q[iss_grant_index][iss_ptr_q[iss_grant_index][REQ_IDX_W-1:0]].tag;
  assign iss_info.entry = iss_ptr_q[iss_grant_index][REQ_IDX_W-1:0];
  assign iss_info.beat_addr = iss_beat_addr[iss_grant_index];

  kfec_dma_burst_issue #(
      .NUM_CLIENTS(NUM_CLIENTS)
  ) u_burst_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .entry_beat_addr_i (iss_beat_addr),
      .entry_beats_i     (iss_beats),
      .entry_issued_i    (iss_issued),
      .burst_beats_o     (iss_burst_beats),
      .burst_entry_done_o(iss_entry_done),
      .burst_valid_i     (iss_burst),
      .burst_client_i    (iss_grant_index),
      .ax_free_o         (aw_free),
      .m_axi_axid_o      (m_axi_awid_o),
      .m_axi_axaddr_o    (m_axi_awaddr_o),
      .m_axi_axlen_o     (m_axi_awlen_o),
      .m_axi_axsize_o    (m_axi_awsize_o),
      .m_axi_axburst_o   (m_axi_awburst_o),
      .m_axi_axlock_o    (m_axi_awlock_o),
      .m_axi_axcache_o   (m_axi_awcache_o),
      .m_axi_axprot_o    (m_axi_awprot_o),
      .m_axi_axvalid_o   (m_axi_awvalid_o),
      .m_axi_axready_i   (m_axi_awready_i)
  );

  // BURST QUEUE OF THE W CHANNEL
  // Bursts and discards in issue order, so write data follows the write addresses.
  wq_entry_t [  WQ_DEPTH-1:0] wq_q;
  wq_ptr_t                    wq_wptr_q;
  wq_ptr_t                    wq_rptr_q;
  wq_entry_t                  wq_head;
  logic                       wq_valid;
  logic                       wq_pop;
  logic      [   BURST_W-1:0] w_beat_q;  // beat of the head burst
  logic      [WOUT_PTR_W-1:0] wout_pending_q;  // beats read for the W channel, not yet sent
  logic                       w_read;
  logic                       w_discard;
  logic                       w_last;

  assign wq_full = wq_wptr_q - wq_rptr_q == wq_ptr_t'(WQ_DEPTH);
  assign wq_valid = wq_wptr_q != wq_rptr_q;
  assign wq_head = wq_q[wq_rptr_q[WQ_IDX_W-1:0]];
  assign w_last = w_beat_q == wq_head.beats - 1'b1;
  assign w_discard = wq_valid && wq_head.discard;
  assign w_read = wq_valid && !wq_head.discard && wout_pending_q != wout_ptr_t'(WOUT_DEPTH);
  assign wq_pop = w_discard || (w_read && w_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wq_wptr_q <= '0;
      wq_rptr_q <= '0;
      w_beat_q  <= '0;
    end else begin
      if (iss_grant_valid) wq_wptr_q <= wq_wptr_q + 1'b1;
      if (wq_pop) wq_rptr_q <= wq_rptr_q + 1'b1;
      if (w_read) w_beat_q <= w_last ? '0 : w_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wq_q <= '0;
    end else begin
      if (iss_grant_valid) wq_q[wq_wptr_q[WQ_IDX_W-1:0]] <= iss_wq_entry[iss_grant_index];
    end
  end

  // WRITE BUFFER
  logic [BUF_ADDR_W-1:0] buf_rd_addr;
  logic [BUF_ADDR_W-1:0] buf_wr_addr;
  logic [AXI_DATA_W-1:0] buf_rd_data;

  assign buf_rd_addr = {wq_head.client, buf_rptr_q[wq_head.client]};
  assign buf_wr_addr = {pack_grant_index, buf_wptr_q[pack_grant_index]};

  kfec_ram_2p #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_buffer (
      .clk_i    (clk_i),
      .rd_en_i  (w_read),
      .rd_addr_i(buf_rd_addr),
      .rd_data_o(buf_rd_data),
      .wr_en_i  (pack_grant_valid),
      .wr_addr_i(buf_wr_addr),
      .wr_data_i(pack_data[pack_grant_index]),
      .wr_mask_i('1)
  );

  // W OUTPUT
  logic                       w_read_s1;
  logic      [AXI_STRB_W-1:0] w_strb_s1;
  logic                       w_last_s1;
  w_beat_t   [WOUT_DEPTH-1:0] wout_q;
  wout_ptr_t                  wout_wptr_q;
  wout_ptr_t                  wout_rptr_q;
  w_beat_t                    wout_head;
  logic                       w_handshake;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_read_s1 <= 1'b0;
    end else begin
      w_read_s1 <= w_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_read) begin
      w_strb_s1 <= ((w_beat_q == '0) ? wq_head.strb_first : '1) & (w_last ? wq_head.strb_last : '1);
      w_last_s1 <= w_last;
    end
  end

  // The RAM output goes straight into the FIFO flops.
  always_ff @(posedge clk_i) begin
    if (w_read_s1) begin
      wout_q[wout_wptr_q[WOUT_IDX_W-1:0]].data <= buf_rd_data;
      wout_q[wout_wptr_q[WOUT_IDX_W-1:0]].strb <= w_strb_s1;
      wout_q[wout_wptr_q[WOUT_IDX_W-1:0]].last <= w_last_s1;
    end
  end

  assign wout_head = wout_q[wout_rptr_q[WOUT_IDX_W-1:0]];
  assign m_axi_wvalid_o = wout_wptr_q != wout_rptr_q;
  assign m_axi_wdata_o = wout_head.data;
  assign m_axi_wstrb_o = wout_head.strb;
  assign m_axi_wlast_o = wout_head.last;
  assign w_handshake = m_axi_wvalid_o && m_axi_wready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wout_wptr_q <= '0;
      wout_rptr_q <= '0;
      wout_pending_q <= '0;
    end else begin
      if (w_read_s1) wout_wptr_q <= wout_wptr_q + 1'b1;
      if (w_handshake) wout_rptr_q <= wout_rptr_q + 1'b1;
      if (w_read != w_handshake) begin
        wout_pending_q <= w_read ? wout_pending_q + 1'b1 : wout_pending_q - 1'b1;
      end
    end
  end

  // WRITE RESPONSES
  logic                                   b_handshake;
  logic                                   b_err;
  logic            [        CLIENT_W-1:0] b_client;
  burst_info_t                            b_info;
  logic            [          INFO_W-1:0] b_info_bits;
  logic            [BURSTS_IN_FLIGHT-1:0] slot_used;
  logic                                   error_valid_q;
  kfec_dma_error_t                        error_q;

  assign m_axi_bready_o = live;
  assign b_handshake = m_axi_bvalid_i && live;
  assign b_err = m_axi_bresp_i == AXI_RESP_SLVERR || m_axi_bresp_i == AXI_RESP_DECERR;
  assign b_client = CLIENT_W'(m_axi_bid_i);
  assign b_info = burst_info_t'(b_info_bits);

  kfec_dma_track #(
      .NUM_CLIENTS(NUM_CLIENTS),
      .SLOTS      (BURSTS_IN_FLIGHT),
      .INFO_W     (INFO_W)
  ) u_track (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_ready_o (slot_free),
      .alloc_valid_i (iss_burst),
      .alloc_client_i(iss_grant_index),
      .alloc_info_i  (iss_info),
      .resp_client_i (b_client),
      .resp_info_o   (b_info_bits),
      .release_i     (b_handshake),
      .used_o        (slot_used)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_q <= 1'b0;
    end else begin
      error_valid_q <= b_handshake && b_err;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_handshake && b_err) begin
      error_q.tag <= b_info.tag;
      error_q.client <= 2'(b_client);
      error_q.addr <= {b_info.beat_addr, 3'b000};
    end
  end

  assign dma_sched_wr_error_valid_o = error_valid_q;
  assign dma_sched_wr_error_o = error_q;

  // COMPLETIONS
  logic              [NUM_CLIENTS-1:0] done;
  logic              [NUM_CLIENTS-1:0] done_valid_q;
  kfec_dma_wr_done_t [NUM_CLIENTS-1:0] done_q;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      done[c] = done_ptr_q[c] != iss_ptr_q[c]
          && entry_q[c][done_ptr_q[c][REQ_IDX_W-1:0]].bursts_out == '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= '0;
    end else begin
      done_valid_q <= done;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      if (done[c]) begin
        automatic logic [REQ_IDX_W-1:0] index = done_ptr_q[c][REQ_IDX_W-1:0];
        done_q[c].tag <= entry_q[c][index].tag;
        done_q[c].err <= entry_q[c][index].bus_err || entry_q[c][index].stopped;
      end
    end
  end

  assign dma_client_wr_done_valid_o = done_valid_q;
  assign dma_client_wr_done_o = done_q;

  // ENTRY AND POINTER STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_ptr_q <= '0;
      pack_ptr_q <= '0;
      iss_ptr_q <= '0;
      done_ptr_q <= '0;
      buf_count_q <= '0;
      unassigned_q <= '0;
      buf_wptr_q <= '0;
      buf_rptr_q <= '0;
      pack_axi_q <= '0;
      pack_client_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
        automatic logic pack = pack_grant_valid && pack_grant[c];
        automatic logic issue = iss_grant_valid && iss_grant[c];
        automatic logic read = w_read && wq_head.client == CLIENT_W'(c);
        automatic logic discard = w_discard && wq_head.client == CLIENT_W'(c);
        automatic logic [BUF_COUNT_W-1:0] freed;
        freed = discard ? BUF_COUNT_W'(wq_head.beats) : BUF_COUNT_W'(read);

        if (req_accept[c]) acc_ptr_q[c] <= acc_ptr_q[c] + 1'b1;
        if (pack && pack_last[c]) pack_ptr_q[c] <= pack_ptr_q[c] + 1'b1;
        if (issue && iss_entry_done[c]) iss_ptr_q[c] <= iss_ptr_q[c] + 1'b1;
        if (done[c]) done_ptr_q[c] <= done_ptr_q[c] + 1'b1;

        if (pack) begin
          pack_axi_q[c] <= pack_last[c] ? '0 : pack_axi_q[c] + 1'b1;
          pack_client_q[c] <= pack_last[c] ? '0 : pack_client_q[c] + BEATS_W'(pack_take[c]);
          buf_wptr_q[c] <= buf_wptr_q[c] + 1'b1;
        end
        if (pack || read || discard) begin
          buf_count_q[c] <= buf_count_q[c] + BUF_COUNT_W'(pack) - freed;
          buf_rptr_q[c]  <= buf_rptr_q[c] + BUF_PTR_W'(freed);
        end
        if (pack || issue) begin
          unassigned_q[c] <= unassigned_q[c] + BUF_COUNT_W'(pack)
              - (issue ? BUF_COUNT_W'(iss_burst_beats[c]) : '0);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      if (pack_grant_valid && pack_grant[c] && pack_take[c]) begin
        carry_q[c] <= client_dma_wr_beat_i[c].data;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
        for (int unsigned d = 0; d < REQ_DEPTH; d++) begin
          automatic logic accept = req_accept[c] && acc_ptr_q[c][REQ_IDX_W-1:0] == REQ_IDX_W'(d);
          automatic logic at_issue = iss_ptr_q[c][REQ_IDX_W-1:0] == REQ_IDX_W'(d);
          automatic logic issue = iss_grant_valid && iss_grant[c] && at_issue;
          automatic logic burst = issue && !iss_stop[c];
          automatic logic at_response = b_client == CLIENT_W'(c) && b_info.entry == REQ_IDX_W'(d);
          automatic logic response = b_handshake && at_response;
          automatic logic fail = response && b_err;

          if (accept) begin
            entry_q[c][d].tag <= req_entry[c].tag;
            entry_q[c][d].offset <= req_entry[c].offset;
            entry_q[c][d].end_bytes <= req_entry[c].end_bytes;
            entry_q[c][d].beats <= req_entry[c].beats;
            entry_q[c][d].client_beats <= req_entry[c].client_beats;
          end
          if (accept || issue) begin
            entry_q[c][d].beat_addr <= accept ? req_entry[c].beat_addr
                : entry_q[c][d].beat_addr + BEAT_ADDR_W'(iss_burst_beats[c]);
            entry_q[c][d].issued <= accept ? '0
                : entry_q[c][d].issued + BEATS_W'(iss_burst_beats[c]);
          end
          if (accept || burst || response) begin
            entry_q[c][d].bursts_out <= accept ? '0
                : entry_q[c][d].bursts_out + BURSTS_OUT_W'(burst) - BURSTS_OUT_W'(response);
          end
          if (accept || (issue && iss_stop[c])) entry_q[c][d].stopped <= !accept;
          if (accept || fail) entry_q[c][d].bus_err <= fail;
        end
      end
    end
  end

  // FAILED TAGS
  // A failed tag stops issuing until the tag has no request left in the engine; from then
  // on the job kill of the scheduler covers it.
  logic [NUM_TAGS-1:0] tag_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NUM_TAGS; t++) begin
        automatic logic set = b_handshake && b_err && b_info.tag == TAG_W'(t);
        if (set || !tag_busy[t]) failed_q[t] <= set;
      end
    end
  end

  // BUSY
  always_comb begin
    tag_busy = '0;
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      for (int unsigned d = 0; d < REQ_DEPTH; d++) begin
        automatic logic [REQ_IDX_W-1:0] age = REQ_IDX_W'(d) - done_ptr_q[c][REQ_IDX_W-1:0];
        if (age < REQ_IDX_W'(acc_ptr_q[c] - done_ptr_q[c])
            || acc_ptr_q[c] - done_ptr_q[c] == req_ptr_t'(REQ_DEPTH)) begin
          tag_busy[entry_q[c][d].tag] = 1'b1;
        end
      end
      dma_wr_client_busy_o[c] = done_ptr_q[c] != acc_ptr_q[c];
    end
  end

  assign dma_wr_tag_busy_o = tag_busy;
  assign dma_wr_busy_o = (|dma_wr_client_busy_o) || (|slot_used) || m_axi_awvalid_o || wq_valid
      || m_axi_wvalid_o;

endmodule
