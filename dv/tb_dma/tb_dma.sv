// Unit testbench of the AXI4 read and write engines and the descriptor fetch.
module tb_dma;
  import kfec_pkg::*;
  import tb_dma_pkg::*;

  localparam realtime CLOCK_PERIOD = 10ns;
  localparam longint unsigned DESC_BASE = 64'h0000_0000_1000_0000;
  localparam longint unsigned TABLE_BASE = DESC_BASE + 64 * 2048;  // LDPC code tables
  localparam longint unsigned READ_BASE = 64'h0000_0000_2000_0000;
  localparam longint unsigned WRITE_BASE = 64'h0000_0000_4000_0000;
  localparam int unsigned READ_SPAN = 1 << 20;
  localparam int unsigned HISTORY = 16;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  // KNOBS
  int unsigned seed = 1;
  int unsigned max_cycles = 400000;
  int unsigned rd_requests = 0;
  int unsigned wr_requests = 0;
  int unsigned desc_count = 0;
  int unsigned max_len = 4096;
  int unsigned small_pct = 40;
  int unsigned kill_per_mille = 0;
  int unsigned reset_count = 0;
  int unsigned rd_ready_pct         [NUM_RD_CLIENTS] = '{100, 70, 70, 70};
  int unsigned wr_valid_pct         [NUM_WR_CLIENTS] = '{70, 70, 70, 70};
  int unsigned job_ready_pct = 50;
  bit          errors_on = 1'b0;
  bit          directed_on = 1'b0;
  bit          throughput_on = 1'b0;
  int unsigned ldpc_count = 0;

  int unsigned failures = 0;

  function automatic void fail(string message);
    $display("TEST FAILED: %s (cycle %0d)", message, cycle);
    failures++;
  endfunction

  // DUT SIGNALS
  logic               [      NUM_TAGS-1:0] job_kill = '0;

  logic               [NUM_RD_CLIENTS-1:0] rd_req_valid;
  logic               [NUM_RD_CLIENTS-1:0] rd_req_ready;
  kfec_dma_req_t      [NUM_RD_CLIENTS-1:0] rd_req;
  logic               [NUM_RD_CLIENTS-1:0] rd_beat_valid;
  logic               [NUM_RD_CLIENTS-1:0] rd_beat_ready;
  kfec_dma_rd_beat_t  [NUM_RD_CLIENTS-1:0] rd_beat;
  logic               [NUM_RD_CLIENTS-1:1] tb_rd_req_valid = '0;
  kfec_dma_req_t      [NUM_RD_CLIENTS-1:1] tb_rd_req = '0;
  logic               [NUM_RD_CLIENTS-1:1] tb_rd_beat_ready = '0;

  logic               [NUM_WR_CLIENTS-1:0] wr_req_valid = '0;
  logic               [NUM_WR_CLIENTS-1:0] wr_req_ready;
  kfec_dma_req_t      [NUM_WR_CLIENTS-1:0] wr_req = '0;
  logic               [NUM_WR_CLIENTS-1:0] wr_beat_valid = '0;
  logic               [NUM_WR_CLIENTS-1:0] wr_beat_ready;
  kfec_dma_wr_beat_t  [NUM_WR_CLIENTS-1:0] wr_beat = '0;
  logic               [NUM_WR_CLIENTS-1:0] wr_done_valid;
  kfec_dma_wr_done_t  [NUM_WR_CLIENTS-1:0] wr_done;

  logic               [      AXI_ID_W-1:0] arid;
  logic               [    AXI_ADDR_W-1:0] araddr;
  logic               [               7:0] arlen;
  logic               [               2:0] arsize;
  logic               [               1:0] arburst;
  logic                                    arlock;
  logic               [               3:0] arcache;
  logic               [               2:0] arprot;
  logic                                    arvalid;
  logic                                    arready = 1'b0;
  logic               [      AXI_ID_W-1:0] rid = '0;
  logic               [    AXI_DATA_W-1:0] rdata = '0;
  logic               [               1:0] rresp = '0;
  logic                                    rlast = 1'b0;
  logic                                    rvalid = 1'b0;
  logic                                    rready;
  logic               [      AXI_ID_W-1:0] awid;
  logic               [    AXI_ADDR_W-1:0] awaddr;
  logic               [               7:0] awlen;
  logic               [               2:0] awsize;
  logic               [               1:0] awburst;
  logic                                    awlock;
  logic               [               3:0] awcache;
  logic               [               2:0] awprot;
  logic                                    awvalid;
  logic                                    awready = 1'b0;
  logic               [    AXI_DATA_W-1:0] wdata;
  logic               [    AXI_STRB_W-1:0] wstrb;
  logic                                    wlast;
  logic                                    wvalid;
  logic                                    wready = 1'b0;
  logic               [      AXI_ID_W-1:0] bid = '0;
  logic               [               1:0] bresp = '0;
  logic                                    bvalid = 1'b0;
  logic                                    bready;

  logic                                    rd_error_valid;
  kfec_dma_error_t                         rd_error;
  logic                                    wr_error_valid;
  kfec_dma_error_t                         wr_error;
  logic               [      NUM_TAGS-1:0] rd_tag_busy;
  logic               [      NUM_TAGS-1:0] wr_tag_busy;
  logic               [NUM_RD_CLIENTS-1:0] rd_client_busy;
  logic               [NUM_WR_CLIENTS-1:0] wr_client_busy;
  logic                                    rd_busy;
  logic                                    wr_busy;

  logic                                    disp_valid = 1'b0;
  logic                                    disp_ready;
  kfec_dispatch_t                          disp = '0;
  logic                                    fetch_req_valid;
  kfec_dma_req_t                           fetch_req;
  logic                                    fetch_beat_ready;
  logic                                    result_valid;
  kfec_fetch_result_t                      result;
  logic                                    tx_valid;
  logic                                    tx_ready = 1'b0;
  kfec_job_t                               tx_job;
  logic                                    rx_valid;
  logic                                    rx_ready = 1'b0;
  kfec_job_t                               rx_job;
  logic                                    fetch_busy;

  // LDPC TABLE BUFFERS
  logic                                    ldpc_alloc_valid;
  logic                                    ldpc_alloc_ready = 1'b0;
  logic               [       TAG_W-1:0] ldpc_alloc_tag;
  logic               [LDPC_TABLE_W-1:0] ldpc_alloc_index = '0;
  logic                                    ldpc_entry_wr_en;
  logic               [LDPC_TABLE_W-1:0] ldpc_entry_wr_table;
  logic               [ LDPC_CIRC_W-1:0] ldpc_entry_wr_index;
  kfec_ldpc_entry_t                        ldpc_entry_wr;
  logic                                    ldpc_free;
  logic               [LDPC_TABLE_W-1:0] ldpc_free_index;

  // The descriptor fetch is read client 0.
  assign rd_req_valid = {tb_rd_req_valid, fetch_req_valid};
  assign rd_req = {tb_rd_req, fetch_req};
  assign rd_beat_ready = {tb_rd_beat_ready, fetch_beat_ready};

  // LOG-MAP TABLE REGISTERS
  // They are rewritten at random from a generator of their own, so that the rest of the
  // stimulus stays as it was.
  logmap_tables_t logmap_tables = {NUM_LOGMAP_TABLES{LOGMAP_TABLE_RESET}};
  bit [31:0] logmap_rng = 32'h2545_f491;

  // DESIGN UNDER TEST
  kfec_dma_rd u_dma_rd (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .job_kill_i                (job_kill),
      .client_dma_rd_req_valid_i (rd_req_valid),
      .dma_client_rd_req_ready_o (rd_req_ready),
      .client_dma_rd_req_i       (rd_req),
      .dma_client_rd_beat_valid_o(rd_beat_valid),
      .client_dma_rd_beat_ready_i(rd_beat_ready),
      .dma_client_rd_beat_o      (rd_beat),
      .m_axi_arid_o              (arid),
      .m_axi_araddr_o            (araddr),
      .m_axi_arlen_o             (arlen),
      .m_axi_arsize_o            (arsize),
      .m_axi_arburst_o           (arburst),
      .m_axi_arlock_o            (arlock),
      .m_axi_arcache_o           (arcache),
      .m_axi_arprot_o            (arprot),
      .m_axi_arvalid_o           (arvalid),
      .m_axi_arready_i           (arready),
      .m_axi_rid_i               (rid),
      .m_axi_rdata_i             (rdata),
      .m_axi_rresp_i             (rresp),
      .m_axi_rlast_i             (rlast),
      .m_axi_rvalid_i            (rvalid),
      .m_axi_rready_o            (rready),
      .dma_sched_rd_error_valid_o(rd_error_valid),
      .dma_sched_rd_error_o      (rd_error),
      .dma_rd_tag_busy_o         (rd_tag_busy),
      .dma_rd_client_busy_o      (rd_client_busy),
      .dma_rd_busy_o             (rd_busy)
  );

  kfec_dma_wr u_dma_wr (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .job_kill_i                (job_kill),
      .client_dma_wr_req_valid_i (wr_req_valid),
      .dma_client_wr_req_ready_o (wr_req_ready),
      .client_dma_wr_req_i       (wr_req),
      .client_dma_wr_beat_valid_i(wr_beat_valid),
      .dma_client_wr_beat_ready_o(wr_beat_ready),
      .client_dma_wr_beat_i      (wr_beat),
      .dma_client_wr_done_valid_o(wr_done_valid),
      .dma_client_wr_done_o      (wr_done),
      .m_axi_awid_o              (awid),
      .m_axi_awaddr_o            (awaddr),
      .m_axi_awlen_o             (awlen),
      .m_axi_awsize_o            (awsize),
      .m_axi_awburst_o           (awburst),
      .m_axi_awlock_o            (awlock),
      .m_axi_awcache_o           (awcache),
      .m_axi_awprot_o            (awprot),
      .m_axi_awvalid_o           (awvalid),
      .m_axi_awready_i           (awready),
      .m_axi_wdata_o             (wdata),
      .m_axi_wstrb_o             (wstrb),
      .m_axi_wlast_o             (wlast),
      .m_axi_wvalid_o            (wvalid),
      .m_axi_wready_i            (wready),
      .m_axi_bid_i               (bid),
      .m_axi_bresp_i             (bresp),
      .m_axi_bvalid_i            (bvalid),
      .m_axi_bready_o            (bready),
      .dma_sched_wr_error_valid_o(wr_error_valid),
      .dma_sched_wr_error_o      (wr_error),
      .dma_wr_tag_busy_o         (wr_tag_busy),
      .dma_wr_client_busy_o      (wr_client_busy),
      .dma_wr_busy_o             (wr_busy)
  );

  kfec_desc_fetch u_desc_fetch (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .job_kill_i                (job_kill),
      .sched_fetch_valid_i       (disp_valid),
      .fetch_sched_ready_o       (disp_ready),
      .sched_fetch_dispatch_i    (disp),
      .fetch_dma_rd_req_valid_o  (fetch_req_valid),
      .dma_fetch_rd_req_ready_i  (rd_req_ready[RD_CLIENT_DESC]),
      .fetch_dma_rd_req_o        (fetch_req),
      .dma_fetch_rd_beat_valid_i (rd_beat_valid[RD_CLIENT_DESC]),
      .fetch_dma_rd_beat_ready_o (fetch_beat_ready),
      .dma_fetch_rd_beat_i       (rd_beat[RD_CLIENT_DESC]),
      .csr_fetch_logmap_i        (logmap_tables),
      .fetch_sched_result_valid_o(result_valid),
      .fetch_sched_result_o      (result),
      .fetch_tx_job_valid_o      (tx_valid),
      .tx_fetch_job_ready_i      (tx_ready),
      .fetch_tx_job_o            (tx_job),
      .fetch_rx_job_valid_o      (rx_valid),
      .rx_fetch_job_ready_i      (rx_ready),
      .fetch_rx_job_o            (rx_job),
      .fetch_busy_o              (fetch_busy),
      .fetch_ldpc_alloc_valid_o   (ldpc_alloc_valid),
      .ldpc_fetch_alloc_ready_i   (ldpc_alloc_ready),
      .fetch_ldpc_alloc_tag_o     (ldpc_alloc_tag),
      .ldpc_fetch_alloc_index_i   (ldpc_alloc_index),
      .fetch_ldpc_entry_wr_en_o   (ldpc_entry_wr_en),
      .fetch_ldpc_entry_wr_table_o(ldpc_entry_wr_table),
      .fetch_ldpc_entry_wr_index_o(ldpc_entry_wr_index),
      .fetch_ldpc_entry_wr_o      (ldpc_entry_wr),
      .fetch_ldpc_free_o          (ldpc_free),
      .fetch_ldpc_free_index_o    (ldpc_free_index)
  );

  // TESTBENCH STATE
  tb_dma_mem mem = new();
  tb_dma_req rd_todo[NUM_RD_CLIENTS][$];
  tb_dma_req rd_open[NUM_RD_CLIENTS][$];
  tb_dma_req rd_done[$];
  tb_dma_req wr_todo[NUM_WR_CLIENTS][$];
  tb_dma_req wr_open[NUM_WR_CLIENTS][$];
  tb_dma_req wr_done_list[$];
  tb_dma_req history[NUM_RD_CLIENTS + NUM_WR_CLIENTS][$];
  kfec_dma_wr_beat_t wr_stream[NUM_WR_CLIENTS][$];
  tb_dma_req wr_stream_owner[NUM_WR_CLIENTS][$];  // request of each queued beat
  tb_dma_disp disp_todo[$];
  tb_dma_disp disp_open[$];
  tb_dma_disp job_owed[$];
  bit [NUM_TAGS-1:0] disp_tag_used = '0;
  longint unsigned write_next = WRITE_BASE;
  int unsigned desc_slot = 0;
  int unsigned table_slot = 0;
  int unsigned client_tag_base = 0;  // dispatches own the tags below it
  longint unsigned write_ranges_lo[$];
  longint unsigned write_ranges_hi[$];
  int unsigned kill_left[NUM_TAGS] = '{default: 0};
  int unsigned results_seen = 0;
  int unsigned jobs_seen = 0;
  int unsigned errors_reported = 0;
  int unsigned stopped_requests = 0;
  int unsigned err_requests = 0;
  int unsigned desc_status_count[8] = '{default: 0};
  bit stall_client[NUM_RD_CLIENTS] = '{default: 1'b0};
  bit draining[NUM_TAGS] = '{default: 1'b0};
  // Reads of the fetch in request order. A descriptor read takes the table registers at its
  // first beat, and a descriptor read again drops the copy of the read before it.
  typedef struct {
    longint unsigned addr;
    int unsigned beats;
    bit desc;
  } fetch_read_t;
  fetch_read_t fetch_reads[$];
  int unsigned fetch_beat = 0;  // beat of the oldest read
  logmap_tables_t logmap_copies[$];  // of each descriptor read, in read order
  longint unsigned logmap_copy_addrs[$];
  int unsigned rereads = 0;

  // LDPC table buffers as the decoder holds them: claimed by the fetch, written, then freed
  // by the fetch or handed over with the job and released some cycles later.
  bit ldpc_busy[LDPC_NUM_TABLES] = '{default: 1'b0};
  longint unsigned ldpc_release[LDPC_NUM_TABLES] = '{default: 0};
  kfec_ldpc_entry_t ldpc_written[LDPC_NUM_TABLES][$];
  int ldpc_claimed = -1;
  bit [1:0] ldpc_claim_tag;
  int unsigned ldpc_frees = 0;
  int unsigned ldpc_jobs = 0;
  bit [31:0] ldpc_rng = 32'h1f12_3bb5;

  // STIMULUS
  function automatic int unsigned random_len();
    if ($urandom_range(99) < small_pct) return $urandom_range(64, 1);
    if ($urandom_range(2) == 0) return $urandom_range(max_len, 1);
    return $urandom_range((max_len < 1024) ? max_len : 1024, 1);
  endfunction

  // Requests of one client must not start inside the beats of the one before, so that the
  // bursts the memory saw can be told apart per request.
  function automatic tb_dma_req new_read(int unsigned client, int unsigned len = 0,
                                         longint unsigned addr = 0);
    tb_dma_req request = new();
    tb_dma_req last = (rd_todo[client].size() > 0) ? rd_todo[client][$] : null;
    request.client = client;
    request.tag = 2'($urandom_range(NUM_TAGS - 1, client_tag_base));
    request.len = (len != 0) ? len : random_len();
    if (addr != 0) begin
      request.addr = addr;
    end else begin
      for (int attempt = 0; attempt < 16; attempt++) begin
        longint unsigned first;
        longint unsigned last_end;
        request.addr = READ_BASE + $urandom_range(READ_SPAN - 1);
        if (last == null) break;
        first = request.addr >> 3;
        last_end = (last.addr + last.len + 8 * BURST_MAX) >> 3;
        if (first < (last.addr >> 3) || first > last_end) break;
        // a long request before leaves little room, so go past its end
        request.addr = ((last_end + 1) << 3) + $urandom_range(7);
      end
    end
    rd_todo[client].push_back(request);
    return request;
  endfunction

  function automatic tb_dma_req new_write(int unsigned client, int unsigned len = 0,
                                          int unsigned align = 8);
    tb_dma_req request = new();
    request.client = client;
    request.tag = 2'($urandom_range(NUM_TAGS - 1, client_tag_base));
    request.len = (len != 0) ? len : random_len();
    write_next += 16 + $urandom_range(200);
    request.addr = (align == 8) ? write_next : write_next - (write_next % 8) + align;
    write_next   = request.addr + request.len + 16;
    for (int i = 0; i < request.len; i++) request.bytes.push_back(8'($urandom()));
    write_ranges_lo.push_back(request.addr);
    write_ranges_hi.push_back(request.addr + request.len);
    wr_todo[client].push_back(request);
    return request;
  endfunction

  function automatic void new_dispatch(kfec_desc_t desc, string name, bit directed, bit expect_ok);
    tb_dma_disp entry = new();
    entry.desc = desc;
    entry.name = name;
    entry.directed = directed;
    entry.expect_ok = expect_ok;
    entry.queue_id = 2'($urandom());
    entry.sq_index = 8'($urandom());
    disp_todo.push_back(entry);
  endfunction

  // CHECKS
  // How the memory served a request, by beat. The request's err must be set exactly when one
  // of its bursts stopped or failed, or when its job was killed.
  function automatic void check_served(bit write, tb_dma_req request, bit err,
                                       output int beat_state[$]);
    string kind = write ? "write" : "read";
    bit stopped;
    bit any_err;
    mem.served(write, request.client, request.addr, request.len, beat_state, stopped, any_err);
    if (stopped) stopped_requests++;
    if (err) err_requests++;
    if ((stopped || any_err) && !err) begin
      fail($sformatf(
           "%s client %0d at %h len %0d: err missing (stopped %0d, bus error %0d)",
           kind,
           request.client,
           request.addr,
           request.len,
           stopped,
           any_err
           ));
    end
    if (!stopped && !any_err && !request.kill_seen && err) begin
      fail($sformatf(
           "%s client %0d at %h len %0d: err without a cause",
           kind,
           request.client,
           request.addr,
           request.len
           ));
    end
  endfunction

  function automatic void check_read(tb_dma_req request);
    int beat_state[$];
    int unsigned offset = int'(request.addr % 8);
    check_served(1'b0, request, request.err, beat_state);
    for (int i = 0; i < request.bytes.size(); i++) begin
      byte unsigned expected;
      int state = (i < request.len) ? beat_state[(offset+i)/8] : 0;
      if (state == 2) continue;
      expected = (i >= request.len || state == 0) ? 8'h00 : mem.peek(request.addr + i);
      if (request.bytes[i] !== expected) begin
        fail($sformatf(
             "read client %0d at %h len %0d: byte %0d is %h, expected %h",
             request.client,
             request.addr,
             request.len,
             i,
             request.bytes[i],
             expected
             ));
        break;
      end
    end
  endfunction

  function automatic void check_write(tb_dma_req request, kfec_dma_wr_done_t done);
    int beat_state[$];
    int unsigned offset = int'(request.addr % 8);
    if (done.tag != request.tag) begin
      fail(
          $sformatf(
          "write client %0d completion tag %0d, expected %0d", request.client, done.tag, request.tag
          ));
    end
    check_served(1'b1, request, done.err, beat_state);
    for (int i = 0; i < request.len; i++) begin
      longint unsigned addr = request.addr + i;
      int state = beat_state[(offset+i)/8];
      if (state == 1 && mem.peek(addr) !== request.bytes[i]) begin
        fail($sformatf(
             "write client %0d at %h len %0d: byte %0d is %h, expected %h",
             request.client,
             request.addr,
             request.len,
             i,
             mem.peek(
                 addr
             ),
             request.bytes[i]
             ));
        break;
      end
      if (state != 1 && mem.data.exists(addr)) begin
        fail($sformatf(
             "write client %0d at %h: byte %0d written by a failed or dropped burst",
             request.client,
             request.addr,
             i
             ));
        break;
      end
    end
  endfunction

  function automatic bit find_error(bit write, kfec_dma_error_t error);
    int unsigned index = (write ? NUM_RD_CLIENTS : 0) + error.client;
    if (!mem.take_error(write, error.client, error.addr)) return 1'b0;
    // the request that owns the burst gives the expected tag
    for (int h = history[index].size() - 1; h >= 0; h--) begin
      tb_dma_req owner = history[index][h];
      if (error.addr >= (owner.addr & ~64'h7) && error.addr < owner.addr + owner.len) begin
        if (owner.tag != error.tag) begin
          fail($sformatf("error report tag %0d, expected %0d", error.tag, owner.tag));
        end
        break;
      end
    end
    return 1'b1;
  endfunction

  // An error report must name a failed burst of its client.
  function automatic void check_error_report(bit write, kfec_dma_error_t error);
    errors_reported++;
    if (!find_error(write, error)) begin
      fail($sformatf(
           "%s error report for client %0d at %h without a failed burst",
           write ? "write" : "read",
           error.client,
           error.addr
           ));
    end
  endfunction

  function automatic void remember(int unsigned index, tb_dma_req request);
    history[index].push_back(request);
    if (history[index].size() > HISTORY) void'(history[index].pop_front());
  endfunction

  function automatic void check_result(tb_dma_disp entry, kfec_fetch_result_t got);
    kfec_status_e expected;
    bit ref_ok = (entry.desc.opcode == 8'd4) ? tb_dma_desc::check_ldpc(entry.desc, table_image(entry.desc))
        : tb_dma_desc::check(entry.desc);
    if (entry.directed && ref_ok != entry.expect_ok) begin
      fail($sformatf("reference check disagrees with directed case '%s'", entry.name));
    end
    if (entry.kill_seen) expected = STATUS_ABORTED;
    else if (entry.bus_error) expected = STATUS_BUS_ERROR;
    else if (!ref_ok) expected = STATUS_DESC_ERROR;
    else expected = STATUS_OK;
    desc_status_count[got.status]++;
    if (got.tag != entry.tag || got.status != expected) begin
      fail($sformatf(
           "fetch result '%s': tag %0d status %s, expected tag %0d status %s",
           entry.name,
           got.tag,
           got.status.name(),
           entry.tag,
           expected.name()
           ));
    end
    if (expected == STATUS_BUS_ERROR && got.sw_tag != '0) begin
      fail("software tag not zero on a fetch bus error");
    end
    // a kill may cut the descriptor read short, and then there is no software tag
    if (expected != STATUS_BUS_ERROR && got.sw_tag != entry.desc.sw_tag
        && !(expected == STATUS_ABORTED && got.sw_tag == '0)) begin
      fail($sformatf(
           "fetch result '%s': software tag %h, expected %h",
           entry.name,
           got.sw_tag,
           entry.desc.sw_tag
           ));
    end
  endfunction

  function automatic void check_job(tb_dma_disp entry, kfec_job_t got, bit tx);
    kfec_job_t expected = tb_dma_desc::expand(
        entry.desc, entry.tag, entry.queue_id, entry.logmap_tables
    );
    bit expect_tx = entry.desc.opcode[0];
    if (entry.desc.opcode == 8'd4) begin
      byte unsigned t[$] = table_image(entry.desc);
      tb_dma_desc::expand_ldpc(expected, t, (ldpc_claimed < 0) ? 1'b0 : 1'(ldpc_claimed));
      check_ldpc_job(entry, t);
    end
    if (tx != expect_tx) fail($sformatf("job '%s' sent to the wrong path", entry.name));
    if (got !== expected) begin
      fail($sformatf("job '%s' expanded as %h, expected %h", entry.name, got, expected));
    end
  endfunction

  // The code table as memory holds it, header and the entries its count gives
  function automatic tb_dma_pkg::byte_queue_t table_image(kfec_desc_t desc);
    tb_dma_pkg::byte_queue_t t;
    longint unsigned addr = tb_dma_desc::table_addr(desc);
    for (int i = 0; i < 16; i++) t.push_back(mem.peek(addr + i));
    if (t[3] >= 1 && t[3] <= 96) for (int i = 0; i < 2 * t[3]; i++) t.push_back(mem.peek(addr + 16 + i));
    return t;
  endfunction

  // An LDPC job leaves with the buffer claimed for it, holding exactly its entries.
  function automatic void check_ldpc_job(tb_dma_disp entry, byte unsigned t[$]);
    ldpc_jobs++;
    if (ldpc_claimed < 0) begin
      fail($sformatf("LDPC job '%s' without a claimed table buffer", entry.name));
      return;
    end
    if (ldpc_claim_tag != entry.tag) fail($sformatf("table buffer claimed for tag %0d, job tag %0d",
                                                    ldpc_claim_tag, entry.tag));
    if (ldpc_written[ldpc_claimed].size() != t[3]) begin
      fail($sformatf("LDPC job '%s': %0d entries written, the table has %0d", entry.name,
                     ldpc_written[ldpc_claimed].size(), t[3]));
    end else begin
      foreach (ldpc_written[ldpc_claimed][j]) begin
        bit [15:0] raw = {t[17+2*j], t[16+2*j]};
        kfec_ldpc_entry_t expected = '{last: raw[15], column: raw[12:8], shift: raw[6:0]};
        if (ldpc_written[ldpc_claimed][j] != expected) begin
          fail($sformatf("LDPC job '%s': entry %0d written as %h, expected %h", entry.name, j,
                         ldpc_written[ldpc_claimed][j], expected));
          break;
        end
      end
    end
    ldpc_rng ^= ldpc_rng << 13;
    ldpc_rng ^= ldpc_rng >> 17;
    ldpc_rng ^= ldpc_rng << 5;
    ldpc_release[ldpc_claimed] = cycle + 1 + ldpc_rng[8:0];
    ldpc_claimed = -1;
  endfunction

  // BUSY OUTPUTS
  // Read busy flags follow the open requests exactly (the descriptor fetch's tags aside);
  // a write stays open in the testbench until its completion pulse, one cycle after the
  // engine lets go of it.
  function automatic void check_busy();
    bit [NUM_TAGS-1:0] rd_open_tags = '0;
    bit [NUM_TAGS-1:0] wr_open_tags = '0;
    bit [NUM_TAGS-1:0] compared = '1;
    for (int c = 1; c < NUM_RD_CLIENTS; c++) begin
      foreach (rd_open[c][i]) rd_open_tags[rd_open[c][i].tag] = 1'b1;
      if (rd_client_busy[c] != (rd_open[c].size() > 0)) begin
        fail($sformatf(
             "read client %0d busy %0d with %0d open requests",
             c,
             rd_client_busy[c],
             rd_open[c].size()
             ));
      end
    end
    for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
      foreach (wr_open[c][i]) wr_open_tags[wr_open[c][i].tag] = 1'b1;
      if (wr_client_busy[c] && wr_open[c].size() == 0) begin
        fail($sformatf("write client %0d busy with no open request", c));
      end
    end
    // with descriptors in flight only the client tags are known here
    if (desc_count != 0 || directed_on) begin
      compared = (client_tag_base == 0) ? '0 : '1 << client_tag_base;
    end
    if (((rd_tag_busy ^ rd_open_tags) & compared) != '0) begin
      fail($sformatf("read tag busy %b, open %b", rd_tag_busy, rd_open_tags));
    end
    if ((wr_tag_busy & ~wr_open_tags) != '0) begin
      fail($sformatf("write tag busy %b, open %b", wr_tag_busy, wr_open_tags));
    end
  endfunction

  // CYCLE PROCESS
  task automatic reset_state();
    mem.reset();
    mem.clear_records();
    for (int c = 0; c < NUM_RD_CLIENTS; c++) rd_open[c].delete();
    for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
      wr_open[c].delete();
      wr_stream[c].delete();
      wr_stream_owner[c].delete();
    end
    foreach (disp_open[i]) disp_tag_used[disp_open[i].tag] = 1'b0;
    foreach (job_owed[i]) disp_tag_used[job_owed[i].tag] = 1'b0;
    disp_open.delete();
    job_owed.delete();
    fetch_reads.delete();
    fetch_beat = 0;
    logmap_copies.delete();
    logmap_copy_addrs.delete();
    ldpc_busy = '{default: 1'b0};
    ldpc_release = '{default: 0};
    ldpc_claimed = -1;
    ldpc_alloc_ready <= 1'b0;
    draining = '{default: 1'b0};
    arready <= 1'b0;
    awready <= 1'b0;
    wready  <= 1'b0;
    rvalid  <= 1'b0;
    bvalid  <= 1'b0;
    // requests presented in reset are presented again after it
    for (int c = 1; c < NUM_RD_CLIENTS; c++) tb_rd_beat_ready[c] <= 1'b0;
    wr_beat_valid <= '0;
    tx_ready <= 1'b0;
    rx_ready <= 1'b0;
  endtask

  always @(posedge clk) step();

  task automatic step();
    cycle++;
    if (!rst_n) begin
      reset_state();
    end else begin
      check_busy();

      // MEMORY
      mem.tick(arvalid, arid, araddr, arlen, rready, awvalid, awid, awaddr, awlen, wvalid, wdata,
               wstrb, wlast, bready);
      arready <= mem.arready;
      awready <= mem.awready;
      wready <= mem.wready;
      rvalid <= mem.rvalid;
      rid <= mem.rid;
      rdata <= mem.rdata;
      rresp <= mem.rresp;
      rlast <= mem.rlast;
      bvalid <= mem.bvalid;
      bid <= mem.bid;
      bresp <= mem.bresp;

      // READ CLIENTS
      for (int c = 1; c < NUM_RD_CLIENTS; c++) begin
        if (tb_rd_req_valid[c] && rd_req_ready[c]) begin
          tb_dma_req request = rd_todo[c].pop_front();
          request.accept_cycle = cycle;
          rd_open[c].push_back(request);
          remember(c, request);
        end
        if (rd_beat_valid[c] && tb_rd_beat_ready[c]) begin
          tb_dma_req request;
          if (rd_open[c].size() == 0) begin
            fail($sformatf("read client %0d beat without a request", c));
          end else begin
            request = rd_open[c][0];
            if (!request.first_beat_seen) begin
              request.first_beat_seen  = 1'b1;
              request.first_beat_cycle = cycle;
            end
            for (int i = 0; i < 8; i++) request.bytes.push_back(rd_beat[c].data[8*i+:8]);
            if (!rd_beat[c].last && rd_beat[c].err) fail("err on a beat that is not the last");
            if (rd_beat[c].last) begin
              request.err = rd_beat[c].err;
              request.last_beat_cycle = cycle;
              if (request.bytes.size() != 8 * ((request.len + 7) / 8)) begin
                fail($sformatf(
                     "read client %0d: %0d bytes for a request of %0d",
                     c,
                     request.bytes.size(),
                     request.len
                     ));
              end
              check_read(request);
              rd_done.push_back(rd_open[c].pop_front());
            end
          end
        end
        if (!tb_rd_req_valid[c] || rd_req_ready[c]) begin
          if (rd_todo[c].size() > 0 && !draining[rd_todo[c][0].tag]) begin
            tb_rd_req_valid[c] <= 1'b1;
            tb_rd_req[c] <= '{
                tag: rd_todo[c][0].tag,
                addr: rd_todo[c][0].addr,
                len: DMA_LEN_W'(rd_todo[c][0].len)
            };
          end else begin
            tb_rd_req_valid[c] <= 1'b0;
          end
        end
        tb_rd_beat_ready[c] <= !stall_client[c] && $urandom_range(99) < rd_ready_pct[c];
      end

      // WRITE CLIENTS
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        if (wr_req_valid[c] && wr_req_ready[c]) begin
          tb_dma_req   request = wr_todo[c].pop_front();
          int unsigned beats = (request.len + 7) / 8;
          request.accept_cycle = cycle;
          wr_open[c].push_back(request);
          remember(NUM_RD_CLIENTS + c, request);
          for (int b = 0; b < beats; b++) begin
            kfec_dma_wr_beat_t beat;
            beat.data = '0;
            for (int i = 0; i < 8 && 8 * b + i < request.len; i++) begin
              beat.data[8*i+:8] = request.bytes[8*b+i];
            end
            // bytes past the request are garbage, the strobes must hide them
            for (int i = request.len - 8 * b; i < 8; i++) beat.data[8*i+:8] = 8'($urandom());
            beat.last = b == beats - 1;
            wr_stream[c].push_back(beat);
            wr_stream_owner[c].push_back(request);
          end
        end
        if (wr_beat_valid[c] && wr_beat_ready[c]) begin
          tb_dma_req request = wr_stream_owner[c].pop_front();
          void'(wr_stream[c].pop_front());
          if (!request.first_beat_seen) begin
            request.first_beat_seen  = 1'b1;
            request.first_beat_cycle = cycle;
          end
          request.last_beat_cycle = cycle;
        end
        if (wr_done_valid[c]) begin
          if (wr_open[c].size() == 0) begin
            fail($sformatf("write client %0d completion without a request", c));
          end else begin
            tb_dma_req request = wr_open[c].pop_front();
            request.err = wr_done[c].err;
            check_write(request, wr_done[c]);
            wr_done_list.push_back(request);
          end
        end
        if (!wr_req_valid[c] || wr_req_ready[c]) begin
          if (wr_todo[c].size() > 0 && !draining[wr_todo[c][0].tag]) begin
            tb_dma_req next = wr_todo[c][0];
            wr_req_valid[c] <= 1'b1;
            wr_req[c] <= '{tag: next.tag, addr: next.addr, len: DMA_LEN_W'(next.len)};
          end else begin
            wr_req_valid[c] <= 1'b0;
          end
        end
        if (!wr_beat_valid[c] || wr_beat_ready[c]) begin
          if (wr_stream[c].size() > 0 && $urandom_range(99) < wr_valid_pct[c]) begin
            wr_beat_valid[c] <= 1'b1;
            wr_beat[c] <= wr_stream[c][0];
          end else begin
            wr_beat_valid[c] <= 1'b0;
          end
        end
      end

      // DESCRIPTOR FETCH
      // Results first, then this edge's kill sample, then this edge's dispatch, so that a
      // dispatch is exposed to the kills from the edge after it to the edge of its result.
      if (result_valid) begin
        results_seen++;
        if (disp_open.size() == 0 || logmap_copies.size() == 0) begin
          fail("fetch result without a dispatch and its descriptor read");
        end else begin
          tb_dma_disp entry = disp_open.pop_front();
          int found = -1;
          foreach (logmap_copy_addrs[i]) begin
            if (found < 0 && logmap_copy_addrs[i] == entry.desc_addr) found = i;
          end
          if (found < 0) begin
            fail($sformatf("fetch result '%s' without a read of its descriptor", entry.name));
          end else begin
            entry.logmap_tables = logmap_copies[found];
            logmap_copies.delete(found);
            logmap_copy_addrs.delete(found);
          end
          check_result(entry, result);
          if (result.status == STATUS_OK) job_owed.push_back(entry);
          else disp_tag_used[entry.tag] = 1'b0;
        end
      end
      if ((tx_valid && tx_ready) || (rx_valid && rx_ready)) begin
        jobs_seen++;
        if (job_owed.size() == 0) begin
          fail("job without an OK fetch result");
        end else begin
          tb_dma_disp entry = job_owed.pop_front();
          check_job(entry, tx_valid ? tx_job : rx_job, tx_valid);
          disp_tag_used[entry.tag] = 1'b0;
        end
      end
      foreach (disp_open[i]) begin
        if (job_kill[disp_open[i].tag]) disp_open[i].kill_seen = 1'b1;
      end

      // A job takes the table registers as they are in the cycle in which its descriptor's
      // first beat is taken.
      if (rd_beat_valid[RD_CLIENT_DESC] && fetch_beat_ready) begin
        if (fetch_reads.size() == 0) begin
          fail("descriptor client beat without a read");
        end else begin
          if (fetch_reads[0].desc && fetch_beat == 0) begin
            logmap_copies.push_back(logmap_tables);
            logmap_copy_addrs.push_back(fetch_reads[0].addr);
          end
          fetch_beat++;
          if (fetch_beat == fetch_reads[0].beats) begin
            if (!rd_beat[RD_CLIENT_DESC].last) fail("descriptor client read ends without last");
            void'(fetch_reads.pop_front());
            fetch_beat = 0;
          end
        end
      end
      if (fetch_req_valid && rd_req_ready[RD_CLIENT_DESC]) begin
        bit desc_read = fetch_req.addr < TABLE_BASE;
        if (desc_read) begin
          foreach (logmap_copy_addrs[i]) begin
            if (logmap_copy_addrs[i] == fetch_req.addr) begin
              logmap_copy_addrs.delete(i);
              logmap_copies.delete(i);
              rereads++;
              break;
            end
          end
        end else begin
          tb_dma_req owner = new();
          owner.addr = fetch_req.addr;
          owner.len  = fetch_req.len;
          owner.tag  = fetch_req.tag;
          remember(RD_CLIENT_DESC, owner);
        end
        fetch_reads.push_back('{addr: fetch_req.addr, beats: (fetch_req.len + 7) / 8,
                                desc: desc_read});
      end

      // LDPC TABLE BUFFERS
      if (ldpc_alloc_valid && ldpc_alloc_ready) begin
        if (ldpc_claimed >= 0) fail("second table buffer claimed before the first was settled");
        ldpc_claimed = ldpc_alloc_index;
        ldpc_claim_tag = ldpc_alloc_tag;
        ldpc_busy[ldpc_alloc_index] = 1'b1;
        ldpc_release[ldpc_alloc_index] = 0;
        ldpc_written[ldpc_alloc_index].delete();
      end
      if (ldpc_entry_wr_en) begin
        if (ldpc_claimed < 0 || ldpc_entry_wr_table != 1'(ldpc_claimed)) begin
          fail($sformatf("entry written to table buffer %0d, which the fetch holds no claim on",
                         ldpc_entry_wr_table));
        end else if (ldpc_entry_wr_index != 7'(ldpc_written[ldpc_claimed].size())) begin
          fail($sformatf("entry %0d written after %0d entries", ldpc_entry_wr_index,
                         ldpc_written[ldpc_claimed].size()));
        end else begin
          ldpc_written[ldpc_claimed].push_back(ldpc_entry_wr);
        end
      end
      if (ldpc_free) begin
        if (ldpc_claimed < 0 || ldpc_free_index != 1'(ldpc_claimed)) begin
          fail($sformatf("table buffer %0d freed without its claim", ldpc_free_index));
        end else begin
          ldpc_busy[ldpc_claimed] = 1'b0;
          ldpc_claimed = -1;
          ldpc_frees++;
        end
      end
      for (int b = 0; b < LDPC_NUM_TABLES; b++) begin
        if (ldpc_busy[b] && ldpc_release[b] != 0 && cycle >= ldpc_release[b]) begin
          ldpc_busy[b] = 1'b0;
          ldpc_release[b] = 0;
        end
      end
      ldpc_rng ^= ldpc_rng << 13;
      ldpc_rng ^= ldpc_rng >> 17;
      ldpc_rng ^= ldpc_rng << 5;
      ldpc_alloc_ready <= 1'b0;
      for (int b = 0; b < LDPC_NUM_TABLES; b++) begin
        if (!ldpc_busy[b] && ldpc_rng[1:0] != 2'd0) begin
          ldpc_alloc_ready <= 1'b1;
          ldpc_alloc_index <= 1'(b);
        end
      end
      logmap_rng ^= logmap_rng << 13;
      logmap_rng ^= logmap_rng >> 17;
      logmap_rng ^= logmap_rng << 5;
      if (logmap_rng[2:0] == '0) begin
        logmap_tables[logmap_rng[4:3]] <= kfec_logmap_table_t'(logmap_rng[31:6]);
      end
      if (disp_valid && disp_ready) begin
        tb_dma_disp entry = disp_todo.pop_front();
        tb_dma_req  owner = new();
        disp_open.push_back(entry);
        owner.addr = entry.desc_addr;
        owner.len  = DESC_BYTES;
        owner.tag  = entry.tag;
        remember(RD_CLIENT_DESC, owner);
      end
      tx_ready <= $urandom_range(99) < job_ready_pct;
      rx_ready <= $urandom_range(99) < job_ready_pct;
      if (!disp_valid || disp_ready) begin
        int tag = -1;
        disp_valid <= 1'b0;
        for (int t = 0; t < NUM_TAGS; t++) begin
          if (tag < 0 && !disp_tag_used[t] && !job_kill[t] && kill_left[t] == 0
              && (client_tag_base == 0 || t < client_tag_base)) begin
            tag = t;
          end
        end
        if (disp_todo.size() > 0 && tag >= 0 && $urandom_range(3) != 0) begin
          tb_dma_disp next = disp_todo[0];
          next.tag = 2'(tag);
          disp_tag_used[tag] = 1'b1;
          disp_valid <= 1'b1;
          disp <= '{
              tag: next.tag,
              queue_id: next.queue_id,
              sq_index: next.sq_index,
              desc_addr: next.desc_addr
          };
        end
      end

      // ERROR REPORTS
      // Like the scheduler, the clients hold back a failed tag's new requests until the
      // engines have drained it.
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (draining[t] && !rd_tag_busy[t] && !wr_tag_busy[t]) draining[t] = 1'b0;
      end
      if (rd_error_valid) draining[rd_error.tag] = 1'b1;
      if (wr_error_valid) draining[wr_error.tag] = 1'b1;
      if (rd_error_valid) check_error_report(1'b0, rd_error);
      if (wr_error_valid) check_error_report(1'b1, wr_error);

      // KILLS
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        foreach (rd_open[c][i]) if (job_kill[rd_open[c][i].tag]) rd_open[c][i].kill_seen = 1'b1;
      end
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        foreach (wr_open[c][i]) if (job_kill[wr_open[c][i].tag]) wr_open[c][i].kill_seen = 1'b1;
      end
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (kill_left[t] > 0) begin
          kill_left[t]--;
        end else if (kill_per_mille != 0 && $urandom_range(999) < kill_per_mille) begin
          kill_left[t] = $urandom_range(60, 1);
        end
        job_kill[t] <= kill_left[t] > 0;
      end
    end
  endtask

  // SEQUENCES
  function automatic bit quiet();
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      if (rd_todo[c].size() > 0 || rd_open[c].size() > 0) return 1'b0;
    end
    for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
      if (wr_todo[c].size() > 0 || wr_open[c].size() > 0 || wr_stream[c].size() > 0) return 1'b0;
    end
    if (disp_todo.size() > 0 || disp_open.size() > 0 || job_owed.size() > 0) return 1'b0;
    return mem.idle() && !rd_busy && !wr_busy && !fetch_busy && !disp_valid;
  endfunction

  task automatic wait_quiet(string phase);
    longint unsigned start = cycle;
    while (!quiet()) begin
      @(posedge clk);
      if (cycle - start > max_cycles) begin
        fail($sformatf("%s did not finish within %0d cycles", phase, max_cycles));
        finish();
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic pulse_reset(int unsigned cycles);
    // asynchronous assertion in mid-cycle, release just after a clock edge
    @(negedge clk);
    #1 rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  function automatic void add_descriptors(int unsigned count);
    tb_dma_desc::case_t cases[$];
    int unsigned ldpc_left = ldpc_count;
    if (directed_on) begin
      tb_dma_desc::directed(cases);
      foreach (cases[i]) new_dispatch(cases[i].desc, cases[i].name, 1'b1, cases[i].ok);
    end
    for (int i = 0; i < count; i++) begin
      kfec_desc_t desc = ($urandom_range(
          2
      ) == 0) ? tb_dma_desc::random_conv() : tb_dma_desc::random_turbo();
      if ($urandom_range(2) == 0) desc = tb_dma_desc::mutate(desc);
      new_dispatch(desc, $sformatf("random %0d", i), 1'b0, 1'b0);
      // LDPC descriptors among the others, so that one is often read right behind another
      while (ldpc_left > 0 && $urandom_range(count - i) <= ldpc_left) begin
        add_ldpc($sformatf("LDPC %0d", ldpc_count - ldpc_left));
        ldpc_left--;
      end
    end
    while (ldpc_left > 0) begin
      add_ldpc($sformatf("LDPC %0d", ldpc_count - ldpc_left));
      ldpc_left--;
    end
    // place every descriptor in memory, a few of them inside an error range
    foreach (disp_todo[i]) begin
      tb_dma_disp entry = disp_todo[i];
      if (entry.desc_addr != 0) continue;
      entry.desc_addr = DESC_BASE + 64 * (desc_slot++);
      if (errors_on && $urandom_range(15) == 0) begin
        entry.bus_error = 1'b1;
        mem.add_error_range(entry.desc_addr + 8 * $urandom_range(7), entry.desc_addr + 64,
                            $urandom_range(1) ? 2'b10 : 2'b11);
      end
      for (int b = 0; b < DESC_BYTES; b++) mem.data[entry.desc_addr+b] = entry.desc[8*b+:8];
    end
  endfunction

  // A valid LDPC descriptor and its table, one time in two with a change that may break it.
  // A table that passes may sit in an error range, on its header or its entries.
  function automatic void add_ldpc(string name);
    byte unsigned t[$];
    int unsigned k;
    longint unsigned addr = TABLE_BASE + 256 * (table_slot++);
    kfec_desc_t desc;
    tb_dma_desc::random_code(t, k);
    desc = tb_dma_desc::random_ldpc(k, addr);
    if ($urandom_range(1) == 0) tb_dma_desc::mutate_ldpc(desc, t);
    foreach (t[b]) mem.data[addr+b] = t[b];
    new_dispatch(desc, name, 1'b0, 1'b0);
    if (errors_on && $urandom_range(7) == 0 && tb_dma_desc::check_ldpc(desc, t)) begin
      // the memory fails a beat whose first byte is in the range
      longint unsigned lo = addr + (($urandom_range(1) == 0) ? 8 * $urandom_range(1)
          : 16 + 8 * $urandom_range((2 * t[3] - 1) / 8));
      disp_todo[$].bus_error = 1'b1;
      mem.add_error_range(lo, lo + 8, $urandom_range(1) ? 2'b10 : 2'b11);
    end
  endfunction

  // Error ranges inside a few of the queued requests, so that failures hit real traffic.
  task automatic add_error_ranges();
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      foreach (rd_todo[c][i]) begin
        if ($urandom_range(24) == 0) add_error_inside(rd_todo[c][i]);
      end
    end
    for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
      foreach (wr_todo[c][i]) begin
        if ($urandom_range(24) == 0) add_error_inside(wr_todo[c][i]);
      end
    end
  endtask

  function automatic void add_error_inside(tb_dma_req request);
    longint unsigned lo = request.addr + $urandom_range(request.len - 1);
    mem.add_error_range(lo, lo + $urandom_range(64, 1), $urandom_range(1) ? 2'b10 : 2'b11);
  endfunction

  task automatic random_traffic();
    // the longest request, from the last byte of a beat
    if ($test$plusargs("max_request")) begin
      void'(new_read(RD_CLIENT_TB, (1 << DMA_LEN_W) - 1, READ_BASE + 7));
      void'(new_write(WR_CLIENT_CODED, (1 << DMA_LEN_W) - 1, 7));
    end
    for (int i = 0; i < rd_requests; i++) void'(new_read($urandom_range(NUM_RD_CLIENTS - 1, 1)));
    for (int i = 0; i < wr_requests; i++) void'(new_write($urandom_range(NUM_WR_CLIENTS - 1)));
    add_descriptors(desc_count);
    if (errors_on) add_error_ranges();
  endtask

  // THROUGHPUT
  // Every AXI channel and every client accepts and offers on every cycle.
  function automatic void no_backpressure();
    mem.ar_ready_pct = 100;
    mem.aw_ready_pct = 100;
    mem.w_ready_pct = 100;
    mem.r_valid_pct = 100;
    mem.b_valid_pct = 100;
    rd_ready_pct = '{100, 100, 100, 100};
    wr_valid_pct = '{100, 100, 100, 100};
  endfunction

  function automatic real rate(tb_dma_req request);
    longint unsigned cycles = request.last_beat_cycle - request.first_beat_cycle + 1;
    return real'((request.len + 7) / 8) / real'(cycles);
  endfunction

  task automatic throughput();
    tb_dma_req requests[$];
    real measured;

    mem.latency_min = 100;
    mem.latency_max = 100;
    no_backpressure();

    // one read client alone, aligned and unaligned
    requests.push_back(new_read(RD_CLIENT_LLR, 65536, READ_BASE));
    wait_quiet("aligned read");
    requests.push_back(new_read(RD_CLIENT_LLR, 65533, READ_BASE + 3));
    wait_quiet("unaligned read");
    foreach (requests[i]) begin
      measured = rate(requests[i]);
      $display("THROUGHPUT read client alone, %0d bytes at %h, latency 100: %0.3f beats per cycle",
               requests[i].len, requests[i].addr, measured);
      $display("THROUGHPUT ... %0d cycles from the request to its last beat",
               requests[i].last_beat_cycle - requests[i].accept_cycle);
      if (measured < 0.95) fail("single-client read below one beat per cycle");
    end

    // one write client alone
    requests.delete();
    requests.push_back(new_write(WR_CLIENT_HARD, 65536));
    requests.push_back(new_write(WR_CLIENT_HARD, 65533, 5));
    wait_quiet("write");
    foreach (requests[i]) begin
      measured = rate(requests[i]);
      $display("THROUGHPUT write client alone, %0d bytes at %h, latency 100: %0.3f beats per cycle",
               requests[i].len, requests[i].addr, measured);
      if (measured < 0.95) fail("single-client write below one beat per cycle");
    end

    // three read clients at once share the R channel, with whole bursts and then with
    // beats of different IDs interleaved; interleaving stretches every burst, so the eight
    // outstanding bursts then cover less latency
    for (int interleave = 0; interleave < 2; interleave++) begin
      longint unsigned first;
      longint unsigned last;
      mem.interleave = interleave != 0;
      requests.delete();
      for (int c = 1; c < NUM_RD_CLIENTS; c++) begin
        requests.push_back(new_read(c, 16384, READ_BASE + 65536 * c));
      end
      wait_quiet("shared read");
      first = requests[0].first_beat_cycle;
      last  = requests[0].last_beat_cycle;
      foreach (requests[i]) begin
        if (requests[i].first_beat_cycle < first) first = requests[i].first_beat_cycle;
        if (requests[i].last_beat_cycle > last) last = requests[i].last_beat_cycle;
      end
      measured = real'(3 * 16384 / 8) / real'(last - first + 1);
      $display("THROUGHPUT three read clients, 16384 bytes each, %s: %0.3f beats per cycle",
               interleave ? "interleaved R" : "whole bursts", measured);
      if (measured < (interleave ? 0.8 : 0.95)) fail("shared read throughput too low");
    end

    // a stalled client does not hold back another one
    requests.delete();
    stall_client[RD_CLIENT_HARQ] = 1'b1;
    void'(new_read(RD_CLIENT_HARQ, 32768, READ_BASE + 3 * 65536));
    repeat (400) @(posedge clk);
    requests.push_back(new_read(RD_CLIENT_LLR, 32768, READ_BASE + 5 * 65536));
    while (rd_todo[RD_CLIENT_LLR].size() > 0 || rd_open[RD_CLIENT_LLR].size() > 0) begin
      @(posedge clk);
    end
    measured = rate(requests[0]);
    $display("THROUGHPUT read client beside a stalled one: %0.3f beats per cycle", measured);
    if (measured < 0.9) fail("a stalled read client slows another one down");
    stall_client[RD_CLIENT_HARQ] = 1'b0;
    wait_quiet("stalled client release");
  endtask

  // MAIN
  task automatic finish();
    int unsigned stray = 0;
    foreach (mem.read_errors[i]) begin
      fail($sformatf(
           "failed read burst of ID %0d at %h never reported",
           mem.read_errors[i].id,
           mem.read_errors[i].addr
           ));
    end
    foreach (mem.write_errors[i]) begin
      fail($sformatf(
           "failed write burst of ID %0d at %h never reported",
           mem.write_errors[i].id,
           mem.write_errors[i].addr
           ));
    end
    // no byte outside the write requests was ever written
    foreach (mem.data[addr]) begin
      bit covered = addr >= DESC_BASE && addr < DESC_BASE + 64 * 4096;
      foreach (write_ranges_lo[i]) begin
        if (addr >= write_ranges_lo[i] && addr < write_ranges_hi[i]) covered = 1'b1;
      end
      if (!covered) stray++;
    end
    if (stray != 0) fail($sformatf("%0d bytes written outside every request", stray));
    if (mem.protocol_errors != 0) fail("memory model saw protocol errors");
    if (ldpc_claimed >= 0) fail("a table buffer is still claimed at the end");
    $display(
        "SUMMARY reads %0d, writes %0d, read bursts %0d, write bursts %0d, errors reported %0d",
        rd_done.size(), wr_done_list.size(), mem.read_bursts, mem.write_bursts, errors_reported);
    $display("SUMMARY requests stopped %0d, with err %0d, fetch results %0d, jobs %0d",
             stopped_requests, err_requests, results_seen, jobs_seen);
    $display("SUMMARY fetch status OK %0d, DESC_ERROR %0d, BUS_ERROR %0d, ABORTED %0d",
             desc_status_count[STATUS_OK], desc_status_count[STATUS_DESC_ERROR],
             desc_status_count[STATUS_BUS_ERROR], desc_status_count[STATUS_ABORTED]);
    $display("SUMMARY LDPC jobs %0d, table buffers freed by the fetch %0d, descriptors read again %0d",
             ldpc_jobs, ldpc_frees, rereads);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d failures", failures);
    $finish;
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", max_cycles));
    void'($value$plusargs("reads=%d", rd_requests));
    void'($value$plusargs("writes=%d", wr_requests));
    void'($value$plusargs("descs=%d", desc_count));
    void'($value$plusargs("max_len=%d", max_len));
    void'($value$plusargs("small_pct=%d", small_pct));
    void'($value$plusargs("kill=%d", kill_per_mille));
    void'($value$plusargs("resets=%d", reset_count));
    void'($value$plusargs("ldpc=%d", ldpc_count));
    errors_on = $test$plusargs("errors");
    directed_on = $test$plusargs("directed");
    throughput_on = $test$plusargs("throughput");
    // A job owns its tag in every client, so a failed fetch never shares one with data traffic.
    if ((desc_count != 0 || ldpc_count != 0 || directed_on) && (rd_requests != 0 || wr_requests != 0)) begin
      client_tag_base = NUM_TAGS / 2;
    end
    if ($test$plusargs("interleave_off")) mem.interleave = 1'b0;
    if ($test$plusargs("fast")) begin
      no_backpressure();
      job_ready_pct = 100;
    end
    void'($urandom(seed));

    // a falling edge resets the random initial state before the first clock edge
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;

    if (throughput_on) begin
      throughput();
    end else begin
      random_traffic();
      for (int r = 0; r < reset_count; r++) begin
        // a reset in mid-traffic, then fresh traffic that must run cleanly
        repeat ($urandom_range(3000, 300)) @(posedge clk);
        pulse_reset($urandom_range(4, 1));
        random_traffic();
      end
      wait_quiet("traffic");
    end
    finish();
  end

endmodule
