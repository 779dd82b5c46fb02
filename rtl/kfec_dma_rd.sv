// AXI4 read engine that gathers byte-aligned client requests through a shared read buffer.
module kfec_dma_rd
  import kfec_pkg::*;
#(
    parameter int unsigned CLIENT_BUF_BEATS = 128  // read buffer share of each client
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic              [      NUM_TAGS-1:0] job_kill_i,
    // CLIENT REQUESTS
    input  logic              [NUM_RD_CLIENTS-1:0] client_dma_rd_req_valid_i,
    output logic              [NUM_RD_CLIENTS-1:0] dma_client_rd_req_ready_o,
    input  kfec_dma_req_t     [NUM_RD_CLIENTS-1:0] client_dma_rd_req_i,
    // CLIENT BEATS
    output logic              [NUM_RD_CLIENTS-1:0] dma_client_rd_beat_valid_o,
    input  logic              [NUM_RD_CLIENTS-1:0] client_dma_rd_beat_ready_i,
    output kfec_dma_rd_beat_t [NUM_RD_CLIENTS-1:0] dma_client_rd_beat_o,
    // AXI READ ADDRESS
    output logic              [      AXI_ID_W-1:0] m_axi_arid_o,
    output logic              [    AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic              [               7:0] m_axi_arlen_o,
    output logic              [               2:0] m_axi_arsize_o,
    output logic              [               1:0] m_axi_arburst_o,
    output logic                                   m_axi_arlock_o,
    output logic              [               3:0] m_axi_arcache_o,
    output logic              [               2:0] m_axi_arprot_o,
    output logic                                   m_axi_arvalid_o,
    input  logic                                   m_axi_arready_i,
    // AXI READ DATA
    input  logic              [      AXI_ID_W-1:0] m_axi_rid_i,
    input  logic              [    AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic              [               1:0] m_axi_rresp_i,
    input  logic                                   m_axi_rlast_i,
    input  logic                                   m_axi_rvalid_i,
    output logic                                   m_axi_rready_o,
    // STATUS
    output logic                                   dma_sched_rd_error_valid_o,
    output kfec_dma_error_t                        dma_sched_rd_error_o,
    output logic              [      NUM_TAGS-1:0] dma_rd_tag_busy_o,
    output logic              [NUM_RD_CLIENTS-1:0] dma_rd_client_busy_o,
    output logic                                   dma_rd_busy_o
);

  localparam int unsigned NUM_CLIENTS = NUM_RD_CLIENTS;
  localparam int unsigned CLIENT_W = $clog2(NUM_CLIENTS);
  localparam int unsigned REQ_DEPTH = 2;  // one request issuing while the one before drains
  localparam int unsigned REQ_IDX_W = $clog2(REQ_DEPTH);
  localparam int unsigned REQ_PTR_W = REQ_IDX_W + 1;
  localparam int unsigned OUT_DEPTH = 4;  // covers the three-cycle credit loop
  localparam int unsigned OUT_IDX_W = $clog2(OUT_DEPTH);
  localparam int unsigned OUT_PTR_W = OUT_IDX_W + 1;
  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - 3;
  localparam int unsigned BEATS_W = DMA_LEN_W - 2;
  localparam int unsigned BURST_W = $clog2(BURST_MAX) + 1;
  localparam int unsigned BUF_PTR_W = $clog2(CLIENT_BUF_BEATS);
  localparam int unsigned BUF_COUNT_W = BUF_PTR_W + 1;
  localparam int unsigned BUF_ADDR_W = CLIENT_W + BUF_PTR_W;
  localparam int unsigned BUF_DEPTH = NUM_CLIENTS * CLIENT_BUF_BEATS;
  localparam int unsigned INFO_W = TAG_W + REQ_IDX_W + BEAT_ADDR_W;

  typedef struct packed {
    logic [TAG_W-1:0]       tag;
    logic [2:0]             offset;      // byte address within the first beat
    logic [2:0]             last_bytes;  // bytes of the last output beat, 0 for eight
    logic [BEAT_ADDR_W-1:0] beat_addr;   // next burst
    logic [BEATS_W-1:0]     beats;       // AXI beats of the request
    logic [BEATS_W-1:0]     issued;      // AXI beats in issued bursts
    logic [BEATS_W-1:0]     last_step;   // realignment steps minus one
    logic                   stopped;     // bursts were left out for a failed or killed tag
    logic                   bus_err;
  } entry_t;

  typedef struct packed {
    logic [TAG_W-1:0]       tag;
    logic [REQ_IDX_W-1:0]   entry;
    logic [BEAT_ADDR_W-1:0] beat_addr;
  } burst_info_t;

  typedef struct packed {
    logic [CLIENT_W-1:0] client;
    logic [TAG_W-1:0]    tag;
    logic                emit;        // produces an output beat
    logic                last;
    logic [2:0]          offset;
    logic [2:0]          last_bytes;
    logic                err;
  } step_t;

  typedef logic [REQ_PTR_W-1:0] req_ptr_t;
  typedef logic [OUT_PTR_W-1:0] out_ptr_t;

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
  req_ptr_t [NUM_CLIENTS-1:0]                iss_ptr_q;  // entry issuing bursts
  req_ptr_t [NUM_CLIENTS-1:0]                aln_ptr_q;  // entry being realigned
  logic     [NUM_CLIENTS-1:0]                req_accept;
  entry_t   [NUM_CLIENTS-1:0]                req_entry;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      automatic kfec_dma_req_t request = client_dma_rd_req_i[c];
      automatic logic [DMA_LEN_W:0] out_end;
      automatic logic [BEATS_W-1:0] in_beats;
      out_end = {1'b0, request.len} + (DMA_LEN_W + 1)'(7);
      in_beats = BEATS_W'((out_end + (DMA_LEN_W + 1)'(request.addr[2:0])) >> 3);
      dma_client_rd_req_ready_o[c] = live && (acc_ptr_q[c] - aln_ptr_q[c] != req_ptr_t'(REQ_DEPTH));
      req_accept[c] = client_dma_rd_req_valid_i[c] && dma_client_rd_req_ready_o[c];
      req_entry[c].tag = request.tag;
      req_entry[c].offset = request.addr[2:0];
      req_entry[c].last_bytes = request.len[2:0];
      req_entry[c].beat_addr = request.addr[AXI_ADDR_W-1:3];
      req_entry[c].beats = in_beats;
      req_entry[c].issued = '0;
      req_entry[c].last_step = out_end[DMA_LEN_W:3] - BEATS_W'(request.addr[2:0] == 3'd0);
      req_entry[c].stopped = 1'b0;
      req_entry[c].bus_err = 1'b0;
    end
  end

  // BURST ISSUE
  logic        [NUM_CLIENTS-1:0][BUF_COUNT_W-1:0] reserved_q;  // buffer beats of issued bursts
  logic        [   NUM_TAGS-1:0]                  failed_q;
  logic        [NUM_CLIENTS-1:0][BEAT_ADDR_W-1:0] iss_beat_addr;
  logic        [NUM_CLIENTS-1:0][    BEATS_W-1:0] iss_beats;
  logic        [NUM_CLIENTS-1:0][    BEATS_W-1:0] iss_issued;
  logic        [NUM_CLIENTS-1:0]                  iss_valid;
  logic        [NUM_CLIENTS-1:0]                  iss_stop;
  logic        [NUM_CLIENTS-1:0]                  iss_request;
  logic        [NUM_CLIENTS-1:0][    BURST_W-1:0] iss_burst_beats;
  logic        [NUM_CLIENTS-1:0]                  iss_entry_done;
  logic        [NUM_CLIENTS-1:0]                  iss_grant;
  logic        [   CLIENT_W-1:0]                  iss_grant_index;
  logic                                           iss_grant_valid;
  logic                                           ar_free;
  logic                                           slot_free;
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
      automatic logic [REQ_IDX_W-1:0] index = iss_ptr_q[c][REQ_IDX_W-1:0];
      automatic logic [BUF_COUNT_W:0] reserved_after;
      iss_valid[c] = iss_ptr_q[c] != acc_ptr_q[c];
      iss_stop[c] = failed_q[entry_q[c][index].tag] || job_kill_i[entry_q[c][index].tag];
      reserved_after = (BUF_COUNT_W + 1)'(reserved_q[c]) + (BUF_COUNT_W + 1)'(iss_burst_beats[c]);
      iss_request[c] = live && iss_valid[c] && !iss_stop[c] && ar_free && slot_free
          && reserved_after <= (BUF_COUNT_W + 1)'(CLIENT_BUF_BEATS);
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
      .burst_valid_i     (iss_grant_valid),
      .burst_client_i    (iss_grant_index),
      .ax_free_o         (ar_free),
      .m_axi_axid_o      (m_axi_arid_o),
      .m_axi_axaddr_o    (m_axi_araddr_o),
      .m_axi_axlen_o     (m_axi_arlen_o),
      .m_axi_axsize_o    (m_axi_arsize_o),
      .m_axi_axburst_o   (m_axi_arburst_o),
      .m_axi_axlock_o    (m_axi_arlock_o),
      .m_axi_axcache_o   (m_axi_arcache_o),
      .m_axi_axprot_o    (m_axi_arprot_o),
      .m_axi_axvalid_o   (m_axi_arvalid_o),
      .m_axi_axready_i   (m_axi_arready_i)
  );

  // OUTSTANDING BURSTS
  logic                               r_handshake;
  logic                               r_err;
  logic        [        CLIENT_W-1:0] r_client;
  burst_info_t                        r_info;
  logic        [          INFO_W-1:0] r_info_bits;
  logic        [BURSTS_IN_FLIGHT-1:0] slot_used;

  assign m_axi_rready_o = live;
  assign r_handshake = m_axi_rvalid_i && live;
  assign r_err = m_axi_rresp_i == AXI_RESP_SLVERR || m_axi_rresp_i == AXI_RESP_DECERR;
  assign r_client = CLIENT_W'(m_axi_rid_i);
  assign r_info = burst_info_t'(r_info_bits);

  kfec_dma_track #(
      .NUM_CLIENTS(NUM_CLIENTS),
      .SLOTS      (BURSTS_IN_FLIGHT),
      .INFO_W     (INFO_W)
  ) u_track (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_ready_o (slot_free),
      .alloc_valid_i (iss_grant_valid),
      .alloc_client_i(iss_grant_index),
      .alloc_info_i  (iss_info),
      .resp_client_i (r_client),
      .resp_info_o   (r_info_bits),
      .release_i     (r_handshake && m_axi_rlast_i),
      .used_o        (slot_used)
  );

  // BURST ERRORS
  logic            [NUM_CLIENTS-1:0] burst_err_q;  // an earlier beat of the current burst failed
  logic                              burst_failed;
  logic                              error_valid_q;
  kfec_dma_error_t                   error_q;

  assign burst_failed = r_handshake && m_axi_rlast_i && (r_err || burst_err_q[r_client]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_err_q   <= '0;
      error_valid_q <= 1'b0;
    end else begin
      if (r_handshake) burst_err_q[r_client] <= !m_axi_rlast_i && (burst_err_q[r_client] || r_err);
      error_valid_q <= burst_failed;
    end
  end

  always_ff @(posedge clk_i) begin
    if (burst_failed) begin
      error_q.tag <= r_info.tag;
      error_q.client <= 2'(r_client);
      error_q.addr <= {r_info.beat_addr, 3'b000};
    end
  end

  assign dma_sched_rd_error_valid_o = error_valid_q;
  assign dma_sched_rd_error_o = error_q;

  // REALIGNMENT SCHEDULE
  // One step per cycle over all clients: a step reads one buffered beat, or stands for a
  // beat that is never fetched (zero) or for the flush of an unaligned tail.
  logic  [NUM_CLIENTS-1:0][BUF_COUNT_W-1:0] avail_q;  // buffered beats not yet read
  logic  [NUM_CLIENTS-1:0][  BUF_PTR_W-1:0] buf_wptr_q;
  logic  [NUM_CLIENTS-1:0][  BUF_PTR_W-1:0] buf_rptr_q;
  logic  [NUM_CLIENTS-1:0][    BEATS_W-1:0] step_q;
  logic  [NUM_CLIENTS-1:0]                  kill_seen_q;
  logic  [NUM_CLIENTS-1:0][  OUT_PTR_W-1:0] out_pending_q;  // output beats scheduled, not taken
  logic  [NUM_CLIENTS-1:0]                  aln_request;
  logic  [NUM_CLIENTS-1:0]                  aln_real;
  logic  [NUM_CLIENTS-1:0]                  aln_emit;
  logic  [NUM_CLIENTS-1:0]                  aln_last;
  step_t [NUM_CLIENTS-1:0]                  aln_step;
  logic  [NUM_CLIENTS-1:0]                  aln_grant;
  logic  [   CLIENT_W-1:0]                  aln_grant_index;
  logic                                     aln_grant_valid;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      automatic logic [REQ_IDX_W-1:0] index = aln_ptr_q[c][REQ_IDX_W-1:0];
      automatic logic valid = aln_ptr_q[c] != acc_ptr_q[c];
      automatic logic issue_done = aln_ptr_q[c] != iss_ptr_q[c];
      automatic logic virtual_beat = (step_q[c] >= entry_q[c][index].beats) || issue_done;
      aln_real[c] = step_q[c] < entry_q[c][index].issued;
      aln_emit[c] = (entry_q[c][index].offset == 3'd0) || (step_q[c] != '0);
      aln_last[c] = step_q[c] == entry_q[c][index].last_step;
      aln_request[c] = live && valid
          && (aln_real[c] ? (avail_q[c] != '0) : virtual_beat)
          && (!aln_emit[c] || out_pending_q[c] != out_ptr_t'(OUT_DEPTH));
      aln_step[c].client = CLIENT_W'(c);
      aln_step[c].tag = entry_q[c][index].tag;
      aln_step[c].emit = aln_emit[c];
      aln_step[c].last = aln_last[c];
      aln_step[c].offset = entry_q[c][index].offset;
      aln_step[c].last_bytes = entry_q[c][index].last_bytes;
      aln_step[c].err = entry_q[c][index].bus_err || entry_q[c][index].stopped
          || kill_seen_q[c] || job_kill_i[entry_q[c][index].tag];
    end
  end

  kfec_dma_rr_arb #(
      .NUM_REQ(NUM_CLIENTS)
  ) u_align_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (aln_request),
      .grant_o      (aln_grant),
      .grant_index_o(aln_grant_index),
      .grant_valid_o(aln_grant_valid)
  );

  // ENTRY AND POINTER STATE
  logic [NUM_CLIENTS-1:0] out_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_ptr_q <= '0;
      iss_ptr_q <= '0;
      aln_ptr_q <= '0;
      reserved_q <= '0;
      avail_q <= '0;
      buf_wptr_q <= '0;
      buf_rptr_q <= '0;
      step_q <= '0;
      kill_seen_q <= '0;
      out_pending_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
        automatic logic issue = iss_grant_valid && iss_grant[c];
        automatic logic skip = live && iss_valid[c] && iss_stop[c];
        automatic logic aln = aln_grant_valid && aln_grant[c];
        automatic logic buf_read = aln && aln_real[c];
        automatic logic buf_write = r_handshake && r_client == CLIENT_W'(c);
        automatic logic step_en = aln;
        automatic logic out_en = (aln && aln_emit[c]) != out_pop[c];

        if (req_accept[c]) acc_ptr_q[c] <= acc_ptr_q[c] + 1'b1;
        if ((issue && iss_entry_done[c]) || skip) iss_ptr_q[c] <= iss_ptr_q[c] + 1'b1;
        if (aln && aln_last[c]) aln_ptr_q[c] <= aln_ptr_q[c] + 1'b1;

        if (issue || buf_read) begin
          reserved_q[c] <= reserved_q[c] + (issue ? BUF_COUNT_W'(iss_burst_beats[c]) : '0)
              - BUF_COUNT_W'(buf_read);
        end
        if (buf_write != buf_read) begin
          avail_q[c] <= buf_write ? avail_q[c] + 1'b1 : avail_q[c] - 1'b1;
        end
        if (buf_write) buf_wptr_q[c] <= buf_wptr_q[c] + 1'b1;
        if (buf_read) buf_rptr_q[c] <= buf_rptr_q[c] + 1'b1;

        if (step_en) begin
          step_q[c] <= aln_last[c] ? '0 : step_q[c] + 1'b1;
          kill_seen_q[c] <= !aln_last[c] && (kill_seen_q[c] || job_kill_i[aln_step[c].tag]);
        end
        if (out_en) begin
          out_pending_q[c] <= out_pop[c] ? out_pending_q[c] - 1'b1 : out_pending_q[c] + 1'b1;
        end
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
          automatic logic skip = live && iss_valid[c] && iss_stop[c] && at_issue;
          automatic logic at_response = r_client == CLIENT_W'(c) && r_info.entry == REQ_IDX_W'(d);
          automatic logic fail = r_handshake && r_err && at_response;

          if (accept) begin
            entry_q[c][d].tag <= req_entry[c].tag;
            entry_q[c][d].offset <= req_entry[c].offset;
            entry_q[c][d].last_bytes <= req_entry[c].last_bytes;
            entry_q[c][d].beats <= req_entry[c].beats;
            entry_q[c][d].last_step <= req_entry[c].last_step;
          end
          if (accept || issue) begin
            entry_q[c][d].beat_addr <= accept ? req_entry[c].beat_addr
                : entry_q[c][d].beat_addr + BEAT_ADDR_W'(iss_burst_beats[c]);
            entry_q[c][d].issued <= accept ? '0
                : entry_q[c][d].issued + BEATS_W'(iss_burst_beats[c]);
          end
          if (accept || skip) entry_q[c][d].stopped <= skip;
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
        automatic logic set = r_handshake && r_err && r_info.tag == TAG_W'(t);
        if (set || !tag_busy[t]) failed_q[t] <= set;
      end
    end
  end

  // READ BUFFER
  logic [BUF_ADDR_W-1:0] buf_rd_addr;
  logic [BUF_ADDR_W-1:0] buf_wr_addr;
  logic [AXI_DATA_W-1:0] buf_rd_data;
  logic                  buf_rd_en;

  assign buf_rd_en   = aln_grant_valid && aln_real[aln_grant_index];
  assign buf_rd_addr = {aln_grant_index, buf_rptr_q[aln_grant_index]};
  assign buf_wr_addr = {r_client, buf_wptr_q[r_client]};

  kfec_ram_2p #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_buffer (
      .clk_i    (clk_i),
      .rd_en_i  (buf_rd_en),
      .rd_addr_i(buf_rd_addr),
      .rd_data_o(buf_rd_data),
      .wr_en_i  (r_handshake),
      .wr_addr_i(buf_wr_addr),
      .wr_data_i(m_axi_rdata_i),
      .wr_mask_i('1)
  );

  // READ PIPELINE
  logic                   step_valid_s1;
  logic                   real_s1;  // read from the buffer, else a zero beat
  step_t                  step_s1;
  logic                   step_valid_s2;
  step_t                  step_s2;
  logic  [AXI_DATA_W-1:0] data_s2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_s1 <= 1'b0;
      step_valid_s2 <= 1'b0;
    end else begin
      step_valid_s1 <= aln_grant_valid;
      step_valid_s2 <= step_valid_s1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aln_grant_valid) begin
      step_s1 <= aln_step[aln_grant_index];
      real_s1 <= aln_real[aln_grant_index];
    end
    if (step_valid_s1) begin
      step_s2 <= step_s1;
      data_s2 <= real_s1 ? buf_rd_data : '0;
    end
  end

  // REALIGNMENT
  logic              [NUM_CLIENTS-1:0][AXI_DATA_W-1:0] hold_q;  // previous beat of each client
  kfec_dma_rd_beat_t                                   aligned_s2;

  always_comb begin
    automatic logic [AXI_DATA_W-1:0] hold = hold_q[step_s2.client];
    automatic logic [5:0] shift = {step_s2.offset, 3'b000};
    automatic logic [AXI_DATA_W-1:0] keep = '1;
    if (step_s2.offset == 3'd0) begin
      aligned_s2.data = data_s2;
    end else begin
      aligned_s2.data = (data_s2 << (7'd64 - 7'(shift))) | (hold >> shift);
    end
    if (step_s2.last && step_s2.last_bytes != 3'd0) begin
      keep = ~({AXI_DATA_W{1'b1}} << {step_s2.last_bytes, 3'b000});
    end
    aligned_s2.data = aligned_s2.data & keep;
    aligned_s2.last = step_s2.last;
    aligned_s2.err  = step_s2.last && step_s2.err;
  end

  always_ff @(posedge clk_i) begin
    if (step_valid_s2) hold_q[step_s2.client] <= data_s2;
  end

  // OUTPUT FIFOS
  kfec_dma_rd_beat_t [NUM_CLIENTS-1:0][OUT_DEPTH-1:0]            out_beat_q;
  logic              [NUM_CLIENTS-1:0][OUT_DEPTH-1:0][TAG_W-1:0] out_tag_q;
  out_ptr_t          [NUM_CLIENTS-1:0]                           out_wptr_q;
  out_ptr_t          [NUM_CLIENTS-1:0]                           out_rptr_q;
  logic              [NUM_CLIENTS-1:0]                           out_push;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      out_push[c] = step_valid_s2 && step_s2.emit && step_s2.client == CLIENT_W'(c);
      dma_client_rd_beat_valid_o[c] = out_wptr_q[c] != out_rptr_q[c];
      dma_client_rd_beat_o[c] = out_beat_q[c][out_rptr_q[c][OUT_IDX_W-1:0]];
      out_pop[c] = dma_client_rd_beat_valid_o[c] && client_dma_rd_beat_ready_i[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_wptr_q <= '0;
      out_rptr_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
        if (out_push[c]) out_wptr_q[c] <= out_wptr_q[c] + 1'b1;
        if (out_pop[c]) out_rptr_q[c] <= out_rptr_q[c] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_tag_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
        if (out_push[c]) out_tag_q[c][out_wptr_q[c][OUT_IDX_W-1:0]] <= step_s2.tag;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      if (out_push[c]) out_beat_q[c][out_wptr_q[c][OUT_IDX_W-1:0]] <= aligned_s2;
    end
  end

  // BUSY
  always_comb begin
    tag_busy = '0;
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      for (int unsigned d = 0; d < REQ_DEPTH; d++) begin
        automatic logic [REQ_IDX_W-1:0] age = REQ_IDX_W'(d) - aln_ptr_q[c][REQ_IDX_W-1:0];
        if (age < REQ_IDX_W'(acc_ptr_q[c] - aln_ptr_q[c])
            || acc_ptr_q[c] - aln_ptr_q[c] == req_ptr_t'(REQ_DEPTH)) begin
          tag_busy[entry_q[c][d].tag] = 1'b1;
        end
      end
      for (int unsigned d = 0; d < OUT_DEPTH; d++) begin
        automatic logic [OUT_IDX_W-1:0] age = OUT_IDX_W'(d) - out_rptr_q[c][OUT_IDX_W-1:0];
        if (age < OUT_IDX_W'(out_wptr_q[c] - out_rptr_q[c])
            || out_wptr_q[c] - out_rptr_q[c] == out_ptr_t'(OUT_DEPTH)) begin
          tag_busy[out_tag_q[c][d]] = 1'b1;
        end
      end
      dma_rd_client_busy_o[c] = aln_ptr_q[c] != acc_ptr_q[c] || out_pending_q[c] != '0;
    end
    if (step_valid_s1) tag_busy[step_s1.tag] = 1'b1;
    if (step_valid_s2) tag_busy[step_s2.tag] = 1'b1;
  end

  assign dma_rd_tag_busy_o = tag_busy;
  assign dma_rd_busy_o = (|dma_rd_client_busy_o) || (|slot_used) || m_axi_arvalid_o;

endmodule
