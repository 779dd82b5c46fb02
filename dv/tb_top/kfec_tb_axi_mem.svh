// AXI BURST
class kfec_axi_burst;
  bit              is_write;
  bit [1:0]        id;
  bit [63:0]       addr;
  int unsigned     beats;
  int unsigned     beat;
  longint unsigned seq;
  longint unsigned accept_cycle;
  longint unsigned ready_cycle;
  longint unsigned response_cycle;  // write response handshake
  longint unsigned beat_cycles[$];  // read data handshakes
  bit [1:0]        resp;
  bit [1:0]        beat_resp[$];
  bit [63:0]       data[$];
  bit [7:0]        strb[$];

  function bit [63:0] beat_addr(int unsigned index);
    return {addr[63:3], 3'b000} + 64'(8 * index);
  endfunction

  function bit [63:0] end_addr();
    return {addr[63:3], 3'b000} + 64'(8 * beats);
  endfunction
endclass

// ERROR INJECTION RANGE
class kfec_axi_error_region;
  longint unsigned lo;
  longint unsigned hi;  // exclusive
  bit              on_read;
  bit              on_write;
  bit [1:0]        resp;
  int              id = -1;  // any ID when negative
  int unsigned     max_hits;  // 0 for no limit
  int unsigned     hits;

  function new(longint unsigned lo, longint unsigned hi, bit on_read, bit on_write,
               bit [1:0] resp = kfec_pkg::AXI_RESP_SLVERR, int id = -1,
               int unsigned max_hits = 0);
    this.lo = lo;
    this.hi = hi;
    this.on_read = on_read;
    this.on_write = on_write;
    this.resp = resp;
    this.id = id;
    this.max_hits = max_hits;
  endfunction

  function bit applies(bit is_write, bit [1:0] burst_id, longint unsigned start,
                       longint unsigned stop);
    if (max_hits != 0 && hits >= max_hits) return 0;
    if (is_write ? !on_write : !on_read) return 0;
    if (id >= 0 && int'(burst_id) != id) return 0;
    return start < hi && lo < stop;
  endfunction
endclass

class kfec_axi_error_event;
  longint unsigned cycle;
  bit [1:0]        id;
  bit [63:0]       addr;
  bit              is_write;
  bit [1:0]        resp;
endclass

// READ AND WRITE WATCH
class kfec_axi_watch;
  longint unsigned lo;
  longint unsigned hi;
  int unsigned     reads;
  int unsigned     writes;

  function new(longint unsigned lo, longint unsigned hi);
    this.lo = lo;
    this.hi = hi;
  endfunction
endclass

// Decides whether the block may write a byte or read a burst; returns an empty string
// when it may.
virtual class kfec_tb_write_policy;
  pure virtual function string check_write(longint unsigned addr, bit [1:0] id);
  pure virtual function string check_read(longint unsigned start, longint unsigned stop,
                                          bit [1:0] id);
endclass

class kfec_axi_mem_cfg;
  int unsigned ar_ready_pct = 100;
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned r_gap_pct = 0;
  int unsigned b_gap_pct = 0;
  int unsigned read_latency_min = 2;
  int unsigned read_latency_max = 2;
  int unsigned write_latency_min = 2;
  int unsigned write_latency_max = 2;
  int unsigned spike_pct = 0;
  int unsigned spike_max = 0;
  bit          reorder = 0;
  bit          interleave = 0;
  bit          write_response_delay = 0;
  int unsigned write_response_delay_min = 40;
  int unsigned write_response_delay_max = 300;

  function void set_stress(kfec_tb_rng rng);
    ar_ready_pct = rng.range(30, 100);
    aw_ready_pct = rng.range(30, 100);
    w_ready_pct = rng.range(30, 100);
    r_gap_pct = rng.range(0, 50);
    b_gap_pct = rng.range(0, 50);
    read_latency_min = rng.range(1, 10);
    read_latency_max = read_latency_min + rng.range(0, 60);
    write_latency_min = rng.range(1, 10);
    write_latency_max = write_latency_min + rng.range(0, 60);
    spike_pct = rng.range(0, 5);
    spike_max = rng.range(50, 300);
    reorder = 1;
    interleave = rng.chance(30);
    write_response_delay = rng.chance(30);
  endfunction

  function string describe();
    return $sformatf(
        "ready %0d/%0d/%0d%% gaps r %0d%% b %0d%% rd lat %0d..%0d wr lat %0d..%0d spike %0d%% to %0d reorder %0d interleave %0d b-delay %0d",
        ar_ready_pct, aw_ready_pct, w_ready_pct, r_gap_pct, b_gap_pct, read_latency_min,
        read_latency_max, write_latency_min, write_latency_max, spike_pct, spike_max, reorder,
        interleave, write_response_delay);
  endfunction
endclass

// AXI4 SUBORDINATE MEMORY MODEL
// Reads see only committed data. A write burst is committed when its response is first
// driven, so a read accepted before that sees the old bytes, as an interconnect may allow.
class kfec_axi_mem;
  // Outputs are computed at the rising edge and applied at the falling edge.
  typedef struct {
    bit arready;
    bit awready;
    bit wready;
    bit rvalid;
    bit [1:0] rid;
    bit [63:0] rdata;
    bit [1:0] rresp;
    bit rlast;
    bit bvalid;
    bit [1:0] bid;
    bit [1:0] bresp;
  } drive_t;

  virtual kfec_axi_if vif;
  drive_t drive;
  virtual kfec_sys_if vsys;
  kfec_ref_pkg::kfec_ref_mem mem;
  kfec_tb_rng rng;
  kfec_axi_mem_cfg cfg;
  kfec_tb_write_policy policy;

  kfec_axi_error_region error_regions[$];
  kfec_axi_error_event error_events[$];
  kfec_axi_watch watches[$];

  kfec_axi_burst read_queue[4][$];
  kfec_axi_burst aw_wait[$];
  bit [63:0] w_data_buffer[$];
  bit [7:0] w_strb_buffer[$];
  bit w_last_buffer[$];
  kfec_axi_burst b_queue[4][$];
  kfec_axi_burst r_current;
  kfec_axi_burst b_current;
  bit frozen;
  longint unsigned seq;

  // COUNTERS
  longint unsigned read_beats;
  longint unsigned write_beats;
  longint unsigned read_bursts;
  longint unsigned write_bursts;
  int unsigned read_bursts_by_id[4];
  int unsigned write_bursts_by_id[4];
  int unsigned read_outstanding;
  int unsigned write_outstanding;
  int unsigned max_read_outstanding;
  int unsigned max_write_outstanding;
  int unsigned interleaved_beats;
  int unsigned reordered_responses;
  int unsigned overtaking_reads;
  longint unsigned desc_fetch_addrs[$];  // ID 0 read addresses in acceptance order
  longint unsigned cqe_response_cycles[$];  // ID 3 write-response handshakes
  longint unsigned cqe_response_addrs[$];
  int unsigned protocol_errors;

  // BURST TRACE
  // With keep_trace set, every accepted read burst and every write burst whose response
  // was taken is kept, for timing measured at the port.
  bit keep_trace;
  kfec_axi_burst read_trace[$];
  kfec_axi_burst write_trace[$];

  function new(virtual kfec_axi_if vif, virtual kfec_sys_if vsys, kfec_ref_pkg::kfec_ref_mem mem,
               longint unsigned seed);
    this.vif = vif;
    this.vsys = vsys;
    this.mem = mem;
    rng = new(seed);
    cfg = new();
  endfunction

  function void protocol_error(string message);
    protocol_errors++;
    kfec_tb_log::error($sformatf("AXI memory: %s", message));
  endfunction

  // STATE
  function void clear();
    foreach (read_queue[i]) read_queue[i].delete();
    foreach (b_queue[i]) b_queue[i].delete();
    aw_wait.delete();
    w_data_buffer.delete();
    w_strb_buffer.delete();
    w_last_buffer.delete();
    r_current = null;
    b_current = null;
    read_outstanding = 0;
    write_outstanding = 0;
  endfunction

  function void reset_counters();
    read_beats = 0;
    write_beats = 0;
    read_bursts = 0;
    write_bursts = 0;
    foreach (read_bursts_by_id[i]) read_bursts_by_id[i] = 0;
    foreach (write_bursts_by_id[i]) write_bursts_by_id[i] = 0;
    max_read_outstanding = 0;
    max_write_outstanding = 0;
    interleaved_beats = 0;
    reordered_responses = 0;
    overtaking_reads = 0;
    desc_fetch_addrs.delete();
    cqe_response_cycles.delete();
    cqe_response_addrs.delete();
    read_trace.delete();
    write_trace.delete();
  endfunction

  function bit idle();
    foreach (read_queue[i]) if (read_queue[i].size() != 0) return 0;
    foreach (b_queue[i]) if (b_queue[i].size() != 0) return 0;
    return aw_wait.size() == 0 && w_data_buffer.size() == 0;
  endfunction

  function bit write_open(bit [1:0] id);
    foreach (aw_wait[i]) if (aw_wait[i].id == id) return 1;
    return b_queue[id].size() != 0;
  endfunction

  function void add_error_region(kfec_axi_error_region region);
    error_regions.push_back(region);
  endfunction

  function void inject(longint unsigned lo, longint unsigned hi, bit on_read, bit on_write,
                       bit [1:0] resp = kfec_pkg::AXI_RESP_SLVERR, int id = -1,
                       int unsigned max_hits = 0);
    kfec_axi_error_region region = new(lo, hi, on_read, on_write, resp, id, max_hits);
    error_regions.push_back(region);
  endfunction

  function void clear_error_regions();
    error_regions.delete();
  endfunction

  function kfec_axi_watch watch(longint unsigned lo, longint unsigned hi);
    kfec_axi_watch w = new(lo, hi);
    watches.push_back(w);
    return w;
  endfunction

  function void unwatch(kfec_axi_watch w);
    foreach (watches[i]) begin
      if (watches[i] == w) begin
        watches.delete(i);
        return;
      end
    end
  endfunction

  function int unsigned latency(bit is_write);
    int unsigned value;
    if (is_write) value = rng.range(cfg.write_latency_min, cfg.write_latency_max);
    else value = rng.range(cfg.read_latency_min, cfg.read_latency_max);
    if (cfg.spike_pct != 0 && rng.chance(cfg.spike_pct)) value += rng.range(0, cfg.spike_max);
    return value;
  endfunction

  function void note_watch(bit is_write, longint unsigned start, longint unsigned stop);
    foreach (watches[i]) begin
      if (start < watches[i].hi && watches[i].lo < stop) begin
        if (is_write) watches[i].writes++;
        else watches[i].reads++;
      end
    end
  endfunction

  function void log_error(kfec_axi_burst burst, bit [1:0] resp);
    kfec_axi_error_event event_entry = new();
    event_entry.cycle = vsys.cycle;
    event_entry.id = burst.id;
    event_entry.addr = burst.addr;
    event_entry.is_write = burst.is_write;
    event_entry.resp = resp;
    error_events.push_back(event_entry);
    kfec_tb_log::debug($sformatf("AXI memory: %s error %0d injected on ID %0d at %h",
                                 burst.is_write ? "write" : "read", resp, burst.id, burst.addr));
  endfunction

  // ADDRESS ACCEPTANCE
  function void accept_read();
    kfec_axi_burst burst = new();
    bit error_logged;
    burst.is_write = 0;
    burst.id = vif.arid;
    burst.addr = vif.araddr;
    burst.beats = int'(vif.arlen) + 1;
    burst.seq = seq++;
    burst.accept_cycle = vsys.cycle;
    burst.ready_cycle = vsys.cycle + latency(0);
    burst.resp = kfec_pkg::AXI_RESP_OKAY;
    for (int unsigned i = 0; i < burst.beats; i++) begin
      bit [1:0] resp = kfec_pkg::AXI_RESP_OKAY;
      foreach (error_regions[j]) begin
        if (error_regions[j].applies(0, burst.id, burst.beat_addr(i), burst.beat_addr(i) + 8)) begin
          resp = error_regions[j].resp;
          if (!error_logged) error_regions[j].hits++;
          break;
        end
      end
      if (resp != kfec_pkg::AXI_RESP_OKAY && !error_logged) begin
        error_logged = 1;
        burst.resp = resp;
        log_error(burst, resp);
      end
      burst.beat_resp.push_back(resp);
    end
    if (vif.arsize != 3'd3) protocol_error($sformatf("read size %0d", vif.arsize));
    if (policy != null) begin
      string verdict = policy.check_read(burst.addr, burst.end_addr(), burst.id);
      if (verdict != "")
        protocol_error($sformatf("read of %h, %0d beats, by ID %0d: %s", burst.addr, burst.beats,
                                 burst.id, verdict));
    end
    note_watch(0, burst.addr, burst.end_addr());
    foreach (b_queue[i]) begin
      foreach (b_queue[i][j]) begin
        if (burst.addr < b_queue[i][j].end_addr() && b_queue[i][j].addr < burst.end_addr())
          overtaking_reads++;
      end
    end
    if (burst.id == 0) desc_fetch_addrs.push_back(burst.addr);
    kfec_tb_log::debug($sformatf("AXI memory: read ID %0d at %h, %0d beats, ready at %0d", burst.id,
                                 burst.addr, burst.beats, burst.ready_cycle));
    read_queue[burst.id].push_back(burst);
    if (keep_trace) read_trace.push_back(burst);
    read_bursts++;
    read_bursts_by_id[burst.id]++;
    read_outstanding++;
    if (read_outstanding > max_read_outstanding) max_read_outstanding = read_outstanding;
    if (read_outstanding > kfec_pkg::BURSTS_IN_FLIGHT)
      protocol_error($sformatf("%0d read bursts outstanding", read_outstanding));
  endfunction

  function void accept_write();
    kfec_axi_burst burst = new();
    burst.is_write = 1;
    burst.id = vif.awid;
    burst.addr = vif.awaddr;
    burst.beats = int'(vif.awlen) + 1;
    burst.seq = seq++;
    burst.accept_cycle = vsys.cycle;
    burst.resp = kfec_pkg::AXI_RESP_OKAY;
    foreach (error_regions[j]) begin
      if (error_regions[j].applies(1, burst.id, burst.addr, burst.end_addr())) begin
        burst.resp = error_regions[j].resp;
        error_regions[j].hits++;
        log_error(burst, burst.resp);
        break;
      end
    end
    if (vif.awsize != 3'd3) protocol_error($sformatf("write size %0d", vif.awsize));
    note_watch(1, burst.addr, burst.end_addr());
    aw_wait.push_back(burst);
    write_bursts++;
    write_bursts_by_id[burst.id]++;
    write_outstanding++;
    if (write_outstanding > max_write_outstanding) max_write_outstanding = write_outstanding;
    if (write_outstanding > kfec_pkg::BURSTS_IN_FLIGHT)
      protocol_error($sformatf("%0d write bursts outstanding", write_outstanding));
  endfunction

  // WRITE DATA
  function void take_write_beat(kfec_axi_burst burst, bit [63:0] data, bit [7:0] strb, bit last);
    bit [63:0] base = burst.beat_addr(burst.beat);
    for (int lane = 0; lane < 8; lane++) begin
      if (strb[lane]) begin
        longint unsigned byte_addr = base + 64'(lane);
        if (burst.beat == 0 && lane < int'(burst.addr[2:0]))
          protocol_error($sformatf("strobe below the start address %h on lane %0d",
                                   burst.addr, lane));
        if (policy != null) begin
          string verdict = policy.check_write(byte_addr, burst.id);
          if (verdict != "")
            protocol_error($sformatf("write of byte %h by ID %0d (burst %h): %s", byte_addr,
                                     burst.id, burst.addr, verdict));
        end
      end
    end
    if (last != (burst.beat == burst.beats - 1))
      protocol_error($sformatf("WLAST %0d on beat %0d of %0d (burst %h ID %0d)", last, burst.beat,
                               burst.beats, burst.addr, burst.id));
    burst.data.push_back(data);
    burst.strb.push_back(strb);
    burst.beat++;
    write_beats++;
  endfunction

  function void match_write_data();
    while (aw_wait.size() != 0 && w_data_buffer.size() != 0) begin
      kfec_axi_burst burst = aw_wait[0];
      take_write_beat(burst, w_data_buffer.pop_front(), w_strb_buffer.pop_front(),
                      w_last_buffer.pop_front());
      if (burst.beat == burst.beats) begin
        void'(aw_wait.pop_front());
        burst.beat = 0;
        burst.ready_cycle = vsys.cycle + latency(1);
        if (cfg.write_response_delay)
          burst.ready_cycle += rng.range(cfg.write_response_delay_min,
                                         cfg.write_response_delay_max);
        b_queue[burst.id].push_back(burst);
      end
    end
  endfunction

  function void commit(kfec_axi_burst burst);
    if (burst.resp != kfec_pkg::AXI_RESP_OKAY) return;
    foreach (burst.data[i]) mem.write_word(burst.beat_addr(i), burst.data[i], burst.strb[i]);
  endfunction

  // RESPONSE SELECTION
  function kfec_axi_burst pick(ref kfec_axi_burst queues[4][$], input bit allow_reorder);
    kfec_axi_burst ready_heads[$];
    kfec_axi_burst oldest;
    foreach (queues[i]) begin
      if (queues[i].size() != 0) begin
        if (oldest == null || queues[i][0].seq < oldest.seq) oldest = queues[i][0];
        if (queues[i][0].ready_cycle <= vsys.cycle) ready_heads.push_back(queues[i][0]);
      end
    end
    if (ready_heads.size() == 0) return null;
    if (!allow_reorder) return (oldest.ready_cycle <= vsys.cycle) ? oldest : null;
    return ready_heads[rng.range(0, ready_heads.size() - 1)];
  endfunction

  function void drive_read_beat(kfec_axi_burst burst);
    bit [1:0] resp = burst.beat_resp[burst.beat];
    drive.rvalid = 1'b1;
    drive.rid = burst.id;
    drive.rdata = (resp == kfec_pkg::AXI_RESP_OKAY) ? mem.read_word(burst.beat_addr(burst.beat))
                                                    : rng.next();
    drive.rresp = resp;
    drive.rlast = (burst.beat == burst.beats - 1);
  endfunction

  function void drive_idle();
    drive.arready = 1'b0;
    drive.awready = 1'b0;
    drive.wready = 1'b0;
    drive.rvalid = 1'b0;
    drive.rid = '0;
    drive.rdata = '0;
    drive.rresp = '0;
    drive.rlast = 1'b0;
    drive.bvalid = 1'b0;
    drive.bid = '0;
    drive.bresp = '0;
  endfunction

  // ONE CLOCK EDGE
  function void step();
    bit ar_handshake = vif.arvalid && vif.arready;
    bit aw_handshake = vif.awvalid && vif.awready;
    bit w_handshake = vif.wvalid && vif.wready;
    bit r_handshake = vif.rvalid && vif.rready;
    bit b_handshake = vif.bvalid && vif.bready;
    bit r_busy = vif.rvalid && !vif.rready;
    bit b_busy = vif.bvalid && !vif.bready;

    if (ar_handshake) accept_read();
    if (aw_handshake) accept_write();
    if (w_handshake) begin
      w_data_buffer.push_back(vif.wdata);
      w_strb_buffer.push_back(vif.wstrb);
      w_last_buffer.push_back(vif.wlast);
    end
    match_write_data();

    // READ DATA
    if (r_handshake) begin
      kfec_axi_burst burst = read_queue[vif.rid][0];
      if (keep_trace) burst.beat_cycles.push_back(vsys.cycle);
      burst.beat++;
      read_beats++;
      if (burst.beat == burst.beats) begin
        void'(read_queue[vif.rid].pop_front());
        read_outstanding--;
        if (r_current == burst) r_current = null;
      end
    end
    if (!r_busy) begin
      kfec_axi_burst next_burst;
      if (r_current != null && !cfg.interleave) next_burst = r_current;
      else if (!frozen) next_burst = pick(read_queue, cfg.reorder);
      if (next_burst != null && cfg.r_gap_pct != 0 && rng.chance(cfg.r_gap_pct)) next_burst = null;
      if (next_burst != null) begin
        if (r_current != null && next_burst != r_current) interleaved_beats++;
        if (next_burst.beat == 0 && read_queue[next_burst.id][0] != next_burst)
          protocol_error("read response out of order within an ID");
        r_current = next_burst;
        drive_read_beat(next_burst);
      end else begin
        drive.rvalid = 1'b0;
        drive.rlast = 1'b0;
      end
    end

    // WRITE RESPONSE
    if (b_handshake) begin
      kfec_axi_burst burst = b_queue[vif.bid].pop_front();
      write_outstanding--;
      burst.response_cycle = vsys.cycle;
      if (keep_trace) write_trace.push_back(burst);
      if (burst.id == kfec_pkg::WR_CLIENT_CQE) begin
        cqe_response_cycles.push_back(vsys.cycle);
        cqe_response_addrs.push_back(burst.addr);
      end
      b_current = null;
    end
    if (!b_busy) begin
      kfec_axi_burst next_burst;
      if (!frozen) next_burst = pick(b_queue, cfg.reorder);
      if (next_burst != null && cfg.b_gap_pct != 0 && rng.chance(cfg.b_gap_pct)) next_burst = null;
      if (next_burst != null) begin
        foreach (b_queue[i])
          if (b_queue[i].size() != 0 && b_queue[i][0].seq < next_burst.seq) reordered_responses++;
        commit(next_burst);
        b_current = next_burst;
        drive.bvalid = 1'b1;
        drive.bid = next_burst.id;
        drive.bresp = next_burst.resp;
      end else begin
        drive.bvalid = 1'b0;
      end
    end

    // READY
    drive.arready = !frozen && rng.chance(cfg.ar_ready_pct);
    drive.awready = !frozen && rng.chance(cfg.aw_ready_pct);
    drive.wready = !frozen && rng.chance(cfg.w_ready_pct);
  endfunction

  function void apply();
    vif.arready = drive.arready;
    vif.awready = drive.awready;
    vif.wready = drive.wready;
    vif.rvalid = drive.rvalid;
    vif.rid = drive.rid;
    vif.rdata = drive.rdata;
    vif.rresp = drive.rresp;
    vif.rlast = drive.rlast;
    vif.bvalid = drive.bvalid;
    vif.bid = drive.bid;
    vif.bresp = drive.bresp;
  endfunction

  // CLOCK
  // The testbench module calls rising() and falling() from its own clocked processes, which
  // cost far less per cycle than a class thread waiting on both edges.
  function void rising();
    if (!vif.rst_ni) begin
      clear();
      drive_idle();
    end else begin
      step();
    end
  endfunction

  function void falling();
    apply();
  endfunction

  function void start();
    drive_idle();
    apply();
  endfunction

  // Open bursts and handshake signals, for the report of a hang.
  function string open_bursts();
    string text = $sformatf("AXI port: arvalid %0d arready %0d rvalid %0d rready %0d awvalid %0d awready %0d wvalid %0d wready %0d bvalid %0d bready %0d",
                            vif.arvalid, vif.arready, vif.rvalid, vif.rready, vif.awvalid,
                            vif.awready, vif.wvalid, vif.wready, vif.bvalid, vif.bready);
    foreach (read_queue[i])
      foreach (read_queue[i][j])
        text = {text, $sformatf("\n  read ID %0d at %h: beat %0d of %0d, accepted at cycle %0d",
                                i, read_queue[i][j].addr, read_queue[i][j].beat,
                                read_queue[i][j].beats, read_queue[i][j].accept_cycle)};
    foreach (aw_wait[i])
      text = {text, $sformatf("\n  write ID %0d at %h: %0d of %0d beats, accepted at cycle %0d",
                              aw_wait[i].id, aw_wait[i].addr, aw_wait[i].beat, aw_wait[i].beats,
                              aw_wait[i].accept_cycle)};
    foreach (b_queue[i])
      foreach (b_queue[i][j])
        text = {text, $sformatf("\n  write ID %0d at %h: response due at cycle %0d", i,
                                b_queue[i][j].addr, b_queue[i][j].ready_cycle)};
    return text;
  endfunction

  function string summary();
    return $sformatf(
        "AXI: %0d read bursts (%0d beats), %0d write bursts (%0d beats), max outstanding %0d read %0d write, %0d interleaved beats, %0d reordered responses, %0d reads overlapping pending writes, %0d errors injected",
        read_bursts, read_beats, write_bursts, write_beats, max_read_outstanding,
        max_write_outstanding, interleaved_beats, reordered_responses, overtaking_reads,
        error_events.size());
  endfunction
endclass
