module kfec_tb_cover (
    input logic        clk,
          kfec_sys_if  sys,
          kfec_axi_if  axi,
          kfec_axil_if axil
);
  import kfec_pkg::*;
  import kfec_ref_pkg::*;
  import kfec_tb_pkg::kfec_tb_tx_probe;
  import kfec_tb_pkg::kfec_tb_hd_probe;

  localparam int unsigned NUM_K = 188;  // rows of the QPP table
  localparam int unsigned CQE_BYTES = 16;
  localparam int unsigned DESC_BYTES = 64;
  localparam int unsigned NUM_STATS = 5;
  localparam bit [11:0] STAT_FIRST = 12'h040;
  localparam bit [11:0] STAT_CLEAR = 12'h07c;
  localparam bit [11:0] QUEUE_BASE_ADDR = 12'h100;
  localparam bit [11:0] LOGMAP_ADDR = 12'h020;

  typedef struct {
    bit [1:0] id;
    longint unsigned addr;
  } burst_t;

  // COVER GROUPS
  covergroup turbo_k with function sample (bit decode, int unsigned index);
    encode: coverpoint index iff (!decode) {bins k[] = {[0 : NUM_K - 1]};}
    decode: coverpoint index iff (decode) {bins k[] = {[0 : NUM_K - 1]};}
  endgroup

  covergroup redundancy_version with function sample (bit decode, int unsigned rv);
    encode: coverpoint rv iff (!decode) {bins rv[] = {[0 : 3]};}
    decode: coverpoint rv iff (decode) {bins rv[] = {[0 : 3]};}
  endgroup

  // 0 E below K, 1 E equal to the circular buffer, 2 E above it
  covergroup e_size with function sample (bit decode, int unsigned relation);
    encode: coverpoint relation iff (!decode) {
      bins below_k = {0}; bins equal_buffer = {1}; bins above_buffer = {2};
    }
    decode: coverpoint relation iff (decode) {
      bins below_k = {0}; bins equal_buffer = {1}; bins above_buffer = {2};
    }
  endgroup

  covergroup filler_first_block with function sample (bit decode);
    encode: coverpoint decode {bins seen = {0};}
    decode: coverpoint decode {bins seen = {1};}
  endgroup

  // 0 one code block, 1 several of one size, 2 several of both sizes
  covergroup segmentation with function sample (bit decode, int unsigned shape);
    encode: coverpoint shape iff (!decode) {bins one_block = {0}; bins both_sizes = {2};}
    decode: coverpoint shape iff (decode) {bins one_block = {0}; bins both_sizes = {2};}
  endgroup

  covergroup early_termination with function sample (int unsigned mode, bit stopped);
    mode: coverpoint mode {bins off = {0}; bins crc = {1}; bins unchanged = {2};}
    stop: coverpoint mode iff (stopped) {bins crc = {1}; bins unchanged = {2};}
  endgroup

  covergroup short_blocks with function sample (bit turbo_k40, bit cc_k16, bit decode);
    turbo_k40_decode: coverpoint turbo_k40 iff (decode) {bins seen = {1};}
    cc_k16_decode: coverpoint cc_k16 iff (decode) {bins seen = {1};}
    cc_k16_encode: coverpoint cc_k16 iff (!decode) {bins seen = {1};}
  endgroup

  covergroup desc_check with function sample (int unsigned check);
    failing: coverpoint check {
      bins opcode = {CHECK_OPCODE};
      bins tb_size = {CHECK_TB_SIZE};
      bins tb_crc_len = {CHECK_TB_CRC_LEN};
      bins cols = {CHECK_COLS};
      bins e0 = {CHECK_E0};
      bins e1 = {CHECK_E1};
      bins c = {CHECK_C};
      bins c_minus = {CHECK_C_MINUS};
      bins filler = {CHECK_FILLER};
      bins rv = {CHECK_RV};
      bins k_plus = {CHECK_K_PLUS};
      bins qpp_plus = {CHECK_QPP_PLUS};
      bins k_minus = {CHECK_K_MINUS};
      bins qpp_minus = {CHECK_QPP_MINUS};
      bins sizes = {CHECK_SIZES};
      bins multi_block = {CHECK_MULTI_BLOCK};
      bins first_block = {CHECK_FIRST_BLOCK};
      bins max_iter = {CHECK_MAX_ITER};
      bins et_mode = {CHECK_ET_MODE};
      bins et_crc = {CHECK_ET_CRC};
      bins cc_c = {CHECK_CC_C};
      bins cc_c_minus = {CHECK_CC_C_MINUS};
      bins cc_filler = {CHECK_CC_FILLER};
      bins cc_k = {CHECK_CC_K};
      bins cc_k_range = {CHECK_CC_K_RANGE};
      bins cc_combine = {CHECK_CC_COMBINE};
    }
  endgroup

  covergroup bus_error with function sample (bit write, int unsigned id);
    read_client: coverpoint id iff (!write) {
      bins desc_fetch = {0}; bins llr_gather = {1}; bins harq_gather = {2}; bins tb_gather = {3};
    }
    write_client: coverpoint id iff (write) {
      bins harq_write_back = {0};
      bins hard_bits = {1};
      bins coded_bits = {2};
      bins completion = {3};
    }
  endgroup

  covergroup abort_stage with function sample (int unsigned stage);
    stage: coverpoint stage {
      bins desc_fetch = {0};
      bins loader = {1};
      bins turbo_dec = {2};
      bins viterbi = {3};
      bins rx_output = {4};
      bins tx_seg = {5};
      bins turbo_enc = {6};
      bins cc_enc = {7};
      bins rate_match = {8};
    }
  endgroup

  // 0 CQ full, 1 SQ wrap, 2 CQ wrap, 3 coalescing by count, 4 coalescing by timer
  covergroup queue_events with function sample (int unsigned event_kind);
    event_kind: coverpoint event_kind {
      bins cq_full = {0};
      bins sq_wrap = {1};
      bins cq_wrap = {2};
      bins coalesce_count = {3};
      bins coalesce_timer = {4};
    }
  endgroup

  covergroup reset_events with function sample (int unsigned event_kind);
    event_kind: coverpoint event_kind {bins mid_traffic = {0}; bins first_cycle_access = {1};}
  endgroup

  // 0 accept, 1 deny with a job in flight, 2 deny with a pending descriptor,
  // 3 deny with a coalescing timer running, 4 exit, 5 wake-up while stopped
  covergroup qchannel with function sample (int unsigned event_kind);
    event_kind: coverpoint event_kind {
      bins accept = {0};
      bins deny_in_flight = {1};
      bins deny_pending = {2};
      bins deny_timer = {3};
      bins exit_stop = {4};
      bins wake_up = {5};
    }
  endgroup

  covergroup statistics with function sample (int unsigned event_kind);
    event_kind: coverpoint event_kind {bins clear_in_traffic = {0}; bins saturation = {1};}
  endgroup

  // 0 kill rises in the transmit launch cycle, 1 in the transmit start cycle
  covergroup tx_kill with function sample (int unsigned kill_cycle);
    rises_in: coverpoint kill_cycle {bins launch_cycle = {0}; bins start_cycle = {1};}
  endgroup

  // Picks of one walk cycle: 0 two in one channel row, 1 two across a row end
  // with an odd column count, 2 two with one column, 3 a pair split by the
  // staging-bank collision at a row end with an even column count, 4 one
  // beside a NULL partner, 5 one as the last of E, 6 one in a part walked one
  // position per cycle
  covergroup walk_picks with function sample (int unsigned kind);
    kind: coverpoint kind {
      bins two_in_row = {0};
      bins two_across_row = {1};
      bins two_one_column = {2};
      bins split_row_end = {3};
      bins one_null_partner = {4};
      bins one_last = {5};
      bins one_single_part = {6};
    }
  endgroup

  // Table register and shift of a log-MAP job, taken at its descriptor read
  covergroup logmap_table with function sample (int unsigned index, int unsigned shift);
    register: coverpoint index {bins logmap[] = {[0 : NUM_LOGMAP_TABLES - 1]};}
    shift: coverpoint shift {bins shift[] = {[0 : 3]};}
  endgroup

  // 0 max-log to log-MAP, 1 log-MAP to max-log, from one code block to the next in the engines
  covergroup logmap_mode_change with function sample (int unsigned change);
    change: coverpoint change {bins to_logmap = {0}; bins to_max_log = {1};}
  endgroup

  // Code table of an LDPC job as the fetch read it, with its heaviest block row
  covergroup ldpc_code with function sample (
      int unsigned z, int unsigned mb, int unsigned circulants, int unsigned row_weight
  );
    z: coverpoint z {
      bins z_min = {8};
      bins z_9_to_31 = {[9 : 31]};
      bins z_32_to_63 = {[32 : 63]};
      bins z_64_to_95 = {[64 : 95]};
      bins z_max = {96};
    }
    mb: coverpoint mb {bins mb_min = {4}; bins mb_max = {12};}
    circulants: coverpoint circulants {bins limit = {96};}
    row_weight: coverpoint row_weight {bins limit = {20};}
  endgroup

  covergroup ldpc_job with function sample (
      int unsigned rv, bit combine, int unsigned max_iter, bit filler, bit several_blocks
  );
    rv: coverpoint rv {bins rv[] = {[0 : 3]};}
    harq: coverpoint combine {bins new_data = {0}; bins combine = {1};}
    max_iter: coverpoint max_iter {bins one = {1}; bins eight = {8};}
    filler: coverpoint filler {bins present = {1};}
    segmentation: coverpoint several_blocks {bins one_block = {0}; bins several_blocks = {1};}
  endgroup

  // 0 E below N, 1 E above N, per code block
  covergroup ldpc_e_size with function sample (int unsigned relation);
    relation: coverpoint relation {bins below_n = {0}; bins above_n = {1};}
  endgroup

  // A stop is fewer iterations than max_iter C.
  covergroup ldpc_early_termination with function sample (int unsigned mode, bit stopped);
    mode: coverpoint mode {bins off = {0}; bins crc = {1}; bins syndrome = {2};}
    stop: coverpoint mode iff (stopped) {bins crc = {1}; bins syndrome = {2};}
  endgroup

  covergroup ldpc_status with function sample (int unsigned status);
    status: coverpoint status {
      bins ok = {KFEC_REF_STATUS_OK};
      bins crc_fail = {KFEC_REF_STATUS_CRC_FAIL};
      bins desc_error = {KFEC_REF_STATUS_DESC_ERROR};
      bins bus_error = {KFEC_REF_STATUS_BUS_ERROR};
      bins aborted = {KFEC_REF_STATUS_ABORTED};
    }
  endgroup

  turbo_k                turbo_k_cover = new;
  redundancy_version     rv_cover = new;
  e_size                 e_size_cover = new;
  filler_first_block     filler_cover = new;
  segmentation           segmentation_cover = new;
  early_termination      early_termination_cover = new;
  short_blocks           short_blocks_cover = new;
  desc_check             desc_check_cover = new;
  bus_error              bus_error_cover = new;
  abort_stage            abort_stage_cover = new;
  queue_events           queue_cover = new;
  reset_events           reset_cover = new;
  qchannel               qchannel_cover = new;
  statistics             statistics_cover = new;
  tx_kill                tx_kill_cover = new;
  walk_picks             walk_picks_cover = new;
  logmap_table           logmap_table_cover = new;
  logmap_mode_change     logmap_mode_cover = new;

  ldpc_code              ldpc_code_cover = new;
  ldpc_job               ldpc_job_cover = new;
  ldpc_e_size            ldpc_e_size_cover = new;
  ldpc_early_termination ldpc_early_termination_cover = new;
  ldpc_status            ldpc_status_cover = new;

  // HELPERS
  function automatic int unsigned k_index(int unsigned k);
    if (k <= 512) return (k - 40) / 8;
    if (k <= 1024) return 60 + (k - 528) / 16;
    if (k <= 2048) return 92 + (k - 1056) / 32;
    return 124 + (k - 2112) / 64;
  endfunction

  // Filler positions are null in d0 and d1, so they leave the circular buffer.
  function automatic int unsigned e_relation(bit turbo, int unsigned k, int unsigned filler,
                                             int unsigned e);
    int unsigned buffer = turbo ? 3 * k + 12 - 2 * filler : 3 * k;
    if (e < k) return 0;
    if (e == buffer) return 1;
    if (e > buffer) return 2;
    return 3;
  endfunction

  // JOB OUTCOMES FROM DESCRIPTORS AND COMPLETION ENTRIES
  kfec_ref_desc desc_by_tag[int unsigned];
  bit [31:0] table_by_tag[int unsigned];  // table register of a log-MAP job at its descriptor read
  int unsigned table_index_by_tag[int unsigned];
  kfec_ref_ldpc_code code_by_tag[int unsigned];  // code table of an LDPC job as read

  function automatic void sample_ldpc(kfec_ref_desc desc, kfec_ref_ldpc_code code,
                                      int unsigned status, int unsigned iterations);
    kfec_ref_ints_t first;
    kfec_ref_ints_t weight;
    int unsigned heaviest = 0;
    int unsigned n = code.n();

    ldpc_status_cover.sample(status);
    if (status != KFEC_REF_STATUS_OK && status != KFEC_REF_STATUS_CRC_FAIL) return;

    code.rows(first, weight);
    foreach (weight[i]) if (weight[i] > heaviest) heaviest = weight[i];
    ldpc_code_cover.sample(code.z, code.mb, code.count(), heaviest);
    ldpc_job_cover.sample(desc.rv, desc.combine(), desc.max_iter, desc.filler > 0, desc.c > 1);
    for (int unsigned r = 0; r < desc.c; r++) begin
      if (desc.e_of(r) < n) ldpc_e_size_cover.sample(0);
      if (desc.e_of(r) > n) ldpc_e_size_cover.sample(1);
    end
    ldpc_early_termination_cover.sample(desc.et_mode(), iterations < desc.max_iter * desc.c);
  endfunction

  function automatic void sample_completion(kfec_ref_bytes_t entry);
    int unsigned sw_tag = 32'(kfec_ref_desc::field(entry, 0, 4));
    int unsigned status = entry[6];
    int unsigned half_iters = 32'(kfec_ref_desc::field(entry, 8, 2));
    kfec_ref_desc desc;
    bit decode;
    bit turbo;

    if (!desc_by_tag.exists(sw_tag)) return;
    desc = desc_by_tag[sw_tag];

    // An LDPC job's half_iters counts full iterations.
    if (desc.ldpc()) begin
      drop_table_reads(sw_tag);
      if (code_by_tag.exists(sw_tag)) begin
        sample_ldpc(desc, code_by_tag[sw_tag], status, half_iters);
        code_by_tag.delete(sw_tag);
      end else if (status != KFEC_REF_STATUS_OK && status != KFEC_REF_STATUS_CRC_FAIL) begin
        ldpc_status_cover.sample(status);
      end
      return;
    end
    if (table_by_tag.exists(sw_tag) && status != KFEC_REF_STATUS_DESC_ERROR) begin
      logmap_table_cover.sample(table_index_by_tag[sw_tag], table_by_tag[sw_tag][25:24]);
      table_by_tag.delete(sw_tag);
    end
    if (status == KFEC_REF_STATUS_DESC_ERROR) begin
      desc_check_cover.sample(int'(desc.validate()));
      return;
    end
    if (status != KFEC_REF_STATUS_OK && status != KFEC_REF_STATUS_CRC_FAIL) return;

    decode = desc.opcode == KFEC_REF_OP_TURBO_DEC || desc.opcode == KFEC_REF_OP_CC_DEC;
    turbo  = desc.turbo();
    for (int unsigned r = 0; r < desc.c; r++) begin
      int unsigned relation = e_relation(
          turbo, desc.k_of(r), (r == 0) ? desc.filler : 0, desc.e_of(r)
      );
      if (relation < 3) e_size_cover.sample(decode, relation);
    end
    short_blocks_cover.sample(turbo && desc.k_plus == 40 && desc.c == 1,
                              !turbo && desc.k_plus == 16, decode);
    if (!turbo) return;

    if (desc.c > desc.c_minus) turbo_k_cover.sample(decode, k_index(desc.k_plus));
    if (desc.c_minus > 0) turbo_k_cover.sample(decode, k_index(desc.k_minus));
    rv_cover.sample(decode, desc.rv);
    if (desc.filler > 0) filler_cover.sample(decode);
    if (desc.c == 1) segmentation_cover.sample(decode, 0);
    else if (desc.c_minus > 0 && desc.c_minus < desc.c) segmentation_cover.sample(decode, 2);
    else segmentation_cover.sample(decode, 1);
    if (decode)
      early_termination_cover.sample(desc.et_mode(), half_iters < 2 * desc.max_iter * desc.c);
  endfunction

  // LDPC CODE TABLES
  // Each burst of a table read continues where the last one ended, header first, and the
  // fetch reads one table at a time in descriptor order. A header read therefore ends every
  // table read queued before it, since a failed check cut those short.
  longint unsigned fetch_addrs[$];  // read ID 0 bursts awaiting their data

  // A table read still expected, and the bytes it has brought
  class table_read;
    int unsigned     tag;
    longint unsigned addr;
    kfec_ref_bytes_t bytes;
  endclass

  table_read table_reads[$];  // oldest first

  function automatic void drop_table_reads(int unsigned sw_tag);
    for (int i = table_reads.size() - 1; i >= 0; i--) begin
      if (table_reads[i].tag == sw_tag) table_reads.delete(i);
    end
  endfunction

  // A descriptor that fails a check of its own fields has no table read.
  function automatic void expect_table(kfec_ref_desc desc);
    table_read read;
    drop_table_reads(desc.sw_tag);
    if (desc.validate() != CHECK_LDPC_TABLE) return;
    read = new;
    read.tag = desc.sw_tag;
    read.addr = desc.ldpc_table_addr();
    table_reads.push_back(read);
  endfunction

  function automatic bit take_table_burst(longint unsigned addr, kfec_ref_bytes_t data, bit error);
    int found = -1;
    int unsigned needed;
    table_read read;
    foreach (table_reads[i]) begin
      if (table_reads[i].addr + table_reads[i].bytes.size() == addr) begin
        found = i;
        break;
      end
    end
    if (found < 0) return 0;

    if (table_reads[found].bytes.size() == 0) begin
      repeat (found) void'(table_reads.pop_front());
      found = 0;
    end
    read = table_reads[found];
    if (error) begin
      drop_table_reads(read.tag);
      return 1;
    end

    foreach (data[i]) read.bytes.push_back(data[i]);
    needed = kfec_ref_ldpc_code::HDR_BYTES + 2 * read.bytes[3];
    if (read.bytes.size() >= needed) begin
      code_by_tag[read.tag] = kfec_ref_ldpc_code::from_bytes(read.bytes);
      table_reads.delete(found);
    end
    return 1;
  endfunction

  // AXI4 MONITOR
  kfec_ref_bytes_t desc_bytes;
  bit              desc_error;
  burst_t          write_bursts       [$];
  kfec_ref_bytes_t write_data         [$];
  kfec_ref_bytes_t write_beats;
  kfec_ref_bytes_t entries_waiting    [$];
  int unsigned     entry_queues       [$];
  int unsigned     reads_outstanding;
  int unsigned     writes_outstanding;

  function automatic void pair_writes();
    while (write_bursts.size() > 0 && write_data.size() > 0) begin
      burst_t burst = write_bursts.pop_front();
      kfec_ref_bytes_t data = write_data.pop_front();
      if (burst.id == 2'd3 && data.size() == CQE_BYTES) begin
        sample_completion(data);
        entries_waiting.push_back(data);
        entry_queues.push_back(cq_queue(burst.addr));
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!sys.rst_ni) begin
      desc_bytes.delete();
      desc_error = 0;
      fetch_addrs.delete();
      table_reads.delete();
      write_bursts.delete();
      write_data.delete();
      write_beats.delete();
      entries_waiting.delete();
      entry_queues.delete();
      reads_outstanding  = 0;
      writes_outstanding = 0;
    end else begin
      if (axi.arvalid && axi.arready) begin
        reads_outstanding++;
        if (axi.arid == 2'd0) fetch_addrs.push_back(axi.araddr);
      end
      if (axi.awvalid && axi.awready) begin
        writes_outstanding++;
        write_bursts.push_back('{id: axi.awid, addr: axi.awaddr});
      end

      if (axi.rvalid && axi.rready) begin
        if (axi.rlast) reads_outstanding--;
        if (axi.rresp[1]) bus_error_cover.sample(1'b0, axi.rid);
        if (axi.rid == 2'd0) begin
          for (int i = 0; i < 8; i++) desc_bytes.push_back(axi.rdata[8*i+:8]);
          if (axi.rresp[1]) desc_error = 1;
          if (axi.rlast) begin
            longint unsigned addr;
            addr = (fetch_addrs.size() > 0) ? fetch_addrs.pop_front() : '1;
            if (!take_table_burst(
                    addr, desc_bytes, desc_error
                ) && desc_bytes.size() == DESC_BYTES) begin
              kfec_ref_desc desc;
              desc = new();
              desc.from_bytes(desc_bytes);
              desc_by_tag[desc.sw_tag] = desc;
              if (desc.ldpc()) expect_table(desc);
              if (desc.opcode == KFEC_REF_OP_TURBO_DEC && desc.flags[FLAG_LOGMAP]) begin
                table_index_by_tag[desc.sw_tag] = desc.flags[FLAG_TABLE_LSB+:LOGMAP_SEL_W];
                table_by_tag[desc.sw_tag] = logmap_registers[desc.flags[FLAG_TABLE_LSB+:LOGMAP_SEL_W]];
              end
            end
            desc_bytes.delete();
            desc_error = 0;
          end
        end
      end

      if (axi.wvalid && axi.wready) begin
        for (int i = 0; i < 8; i++) if (axi.wstrb[i]) write_beats.push_back(axi.wdata[8*i+:8]);
        if (axi.wlast) begin
          write_data.push_back(write_beats);
          write_beats.delete();
        end
      end
      pair_writes();

      if (axi.bvalid && axi.bready) begin
        writes_outstanding--;
        if (axi.bresp[1]) bus_error_cover.sample(1'b1, axi.bid);
        if (axi.bid == 2'd3 && entries_waiting.size() > 0) begin
          kfec_ref_bytes_t entry;
          int unsigned queue;
          entry = entries_waiting.pop_front();
          queue = entry_queues.pop_front();
          if (!axi.bresp[1] && queue < NUM_QUEUES) count_stats(queue, entry);
        end
      end
    end
  end

  // RESET
  always @(negedge sys.rst_ni) begin
    if (reads_outstanding != 0 || writes_outstanding != 0) reset_cover.sample(0);
  end

  logic rst_seen_q;

  always @(posedge clk) begin
    if (!rst_seen_q && sys.rst_ni && (axil.awvalid || axil.arvalid)) reset_cover.sample(1);
    rst_seen_q <= sys.rst_ni;
  end

  // AXI4-LITE MONITOR
  bit [11:0] lite_addrs[$];
  bit [31:0] lite_data[$];
  longint unsigned cq_base[NUM_QUEUES];
  int unsigned cq_log2[NUM_QUEUES];
  longint unsigned stat_value[NUM_QUEUES][NUM_STATS];
  bit [31:0] logmap_registers[NUM_LOGMAP_TABLES];

  function automatic int unsigned cq_queue(longint unsigned addr);
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      if (addr >= cq_base[q] && addr < cq_base[q] + (CQE_BYTES << cq_log2[q])) return q;
    end
    return NUM_QUEUES;
  endfunction

  function automatic void count_stats(int unsigned queue, kfec_ref_bytes_t entry);
    longint unsigned update[NUM_STATS];
    int unsigned status = entry[6];
    update[0] = 1;
    update[1] = entry[11];
    update[2] = status == KFEC_REF_STATUS_CRC_FAIL;
    update[3] = status == KFEC_REF_STATUS_DESC_ERROR || status == KFEC_REF_STATUS_BUS_ERROR;
    update[4] = kfec_ref_desc::field(entry, 8, 2);
    for (int i = 0; i < NUM_STATS; i++) begin
      stat_value[queue][i] += update[i];
      if (stat_value[queue][i] > 64'hffff_ffff) begin
        statistics_cover.sample(1);
        stat_value[queue][i] = 64'hffff_ffff;
      end
    end
  endfunction

  // The stage is read inside the design, because no port shows where a job is.
  function automatic void sample_abort_stage();
    if (tb_top.dut.fetch_busy) abort_stage_cover.sample(0);
    if (tb_top.dut.u_rx_path.ldr_busy) abort_stage_cover.sample(1);
    if (tb_top.dut.u_rx_path.dec_busy) abort_stage_cover.sample(2);
    if (tb_top.dut.u_rx_path.vit_busy) abort_stage_cover.sample(3);
    if (tb_top.dut.u_rx_path.out_busy) abort_stage_cover.sample(4);
    if (tb_top.dut.u_tx_path.tx_busy_o && !tb_top.dut.u_tx_path.seg_done)
      abort_stage_cover.sample(5);
    if (tb_top.dut.u_tx_path.turbo_busy) abort_stage_cover.sample(6);
    if (tb_top.dut.u_tx_path.cc_busy) abort_stage_cover.sample(7);
    if (tb_top.dut.u_tx_path.rm_busy) abort_stage_cover.sample(8);
  endfunction

  function automatic void register_write(bit [11:0] addr, bit [31:0] data);
    int unsigned queue;
    bit [11:0] offset;
    if (addr >= LOGMAP_ADDR && addr < LOGMAP_ADDR + 4 * NUM_LOGMAP_TABLES)
      logmap_registers[(addr-LOGMAP_ADDR)/4] = data;
    if (addr < QUEUE_BASE_ADDR) return;
    queue  = (addr - QUEUE_BASE_ADDR) / 12'h080;
    offset = (addr - QUEUE_BASE_ADDR) % 12'h080;
    if (queue >= NUM_QUEUES) return;
    case (offset)
      12'h008: cq_base[queue][31:0] = {data[31:4], 4'b0};
      12'h00c: cq_base[queue][63:32] = data;
      12'h010: cq_log2[queue] = data[11:8];
      12'h024: if (data[1]) sample_abort_stage();
      STAT_CLEAR: begin
        if (data[0]) begin
          foreach (stat_value[queue][i]) stat_value[queue][i] = 0;
          if (tb_top.dut.sched_jobs_in_flight) statistics_cover.sample(0);
        end
      end
      default: begin
        if (offset >= STAT_FIRST && offset < STAT_FIRST + 4 * NUM_STATS)
          stat_value[queue][(offset-STAT_FIRST)/4] = data;
      end
    endcase
  endfunction

  always @(posedge clk) begin
    if (!sys.rst_ni) begin
      lite_addrs.delete();
      lite_data.delete();
      foreach (stat_value[q, i]) stat_value[q][i] = 0;
      foreach (logmap_registers[i]) logmap_registers[i] = 32'(LOGMAP_TABLE_RESET);
      foreach (cq_base[q]) begin
        cq_base[q] = 0;
        cq_log2[q] = 1;
      end
    end else begin
      if (axil.awvalid && axil.awready) lite_addrs.push_back(axil.awaddr);
      if (axil.wvalid && axil.wready) lite_data.push_back(axil.wdata);
      if (axil.bvalid && axil.bready && lite_addrs.size() > 0 && lite_data.size() > 0) begin
        bit [11:0] addr;
        bit [31:0] data;
        addr = lite_addrs.pop_front();
        data = lite_data.pop_front();
        if (axil.bresp == 2'b00) register_write(addr, data);
      end
    end
  end

  // RINGS AND COALESCING
  logic [NUM_QUEUES-1:0][SQ_INDEX_W-1:0] sq_head_q;
  logic [NUM_QUEUES-1:0][SQ_INDEX_W-1:0] cq_tail_q;

  always @(posedge clk) begin
    if (sys.rst_ni) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        automatic int unsigned sq_mask = (1 << tb_top.dut.u_queue_sched.csr_sched_sq_log2_i[q]) - 1;
        automatic int unsigned cq_mask = (1 << tb_top.dut.u_queue_sched.csr_sched_cq_log2_i[q]) - 1;
        automatic int unsigned sq_head = tb_top.dut.u_queue_sched.sched_csr_sq_head_o[q];
        automatic int unsigned cq_head = tb_top.dut.u_queue_sched.sched_csr_cq_head_o[q];
        automatic int unsigned cq_tail = tb_top.dut.u_queue_sched.sched_csr_cq_tail_o[q];
        if (((cq_tail + 1) & cq_mask) == (cq_head & cq_mask)) queue_cover.sample(0);
        if (!tb_top.dut.u_queue_sched.csr_sched_ring_write_i[q]) begin
          if (sq_head == 0 && sq_head_q[q] == sq_mask) queue_cover.sample(1);
          if (cq_tail == 0 && cq_tail_q[q] == cq_mask) queue_cover.sample(2);
        end
      end
    end
    sq_head_q <= tb_top.dut.u_queue_sched.sched_csr_sq_head_o;
    cq_tail_q <= tb_top.dut.u_queue_sched.sched_csr_cq_tail_o;
  end

  always @(posedge clk) begin
    if (sys.rst_ni) begin
      if (tb_top.dut.u_irq.g_queue[0].count_fire || tb_top.dut.u_irq.g_queue[1].count_fire
          || tb_top.dut.u_irq.g_queue[2].count_fire || tb_top.dut.u_irq.g_queue[3].count_fire)
        queue_cover.sample(3);
      if (tb_top.dut.u_irq.g_queue[0].timer_fire || tb_top.dut.u_irq.g_queue[1].timer_fire
          || tb_top.dut.u_irq.g_queue[2].timer_fire || tb_top.dut.u_irq.g_queue[3].timer_fire)
        queue_cover.sample(4);
    end
  end

  // WALK PICKS
  // The walk's choice is read inside the design, because the buffer ports
  // show the picks but not why one was left for the next cycle.
  always @(posedge clk) begin
    if (sys.rst_ni && tb_top.dut.u_rx_path.u_loader.u_walk.advance) begin
      if (tb_top.dut.u_rx_path.u_loader.u_walk.take_both) begin
        if (!tb_top.dut.u_rx_path.u_loader.u_walk.chan_wrap_one) walk_picks_cover.sample(0);
        else if (!tb_top.dut.u_rx_path.u_loader.u_walk.cols_one_q) walk_picks_cover.sample(1);
        else walk_picks_cover.sample(2);
      end
      if (tb_top.dut.u_rx_path.u_loader.u_walk.take_one) begin
        if (!tb_top.dut.u_rx_path.u_loader.u_walk.pair_q) begin
          walk_picks_cover.sample(6);
        end else if (tb_top.dut.u_rx_path.u_loader.u_walk.cand0_valid
                     && tb_top.dut.u_rx_path.u_loader.u_walk.cand1_valid) begin
          if (tb_top.dut.u_rx_path.u_loader.u_walk.stage_collide) walk_picks_cover.sample(3);
          else if (tb_top.dut.u_rx_path.u_loader.u_walk.last_pick) walk_picks_cover.sample(5);
        end else if (tb_top.dut.u_rx_path.u_loader.u_walk.cand1_exists) begin
          walk_picks_cover.sample(4);
        end
      end
    end
  end

  // LOG-MAP MODE OF CONSECUTIVE CODE BLOCKS
  // A code block starts with the first half-iteration of code 1, the only start of engine 0
  // without stored NII vectors on code 1.
  logic mode_seen_q;
  logic mode_logmap_q;
  logic block_start;
  logic block_logmap;

  assign block_start = tb_top.dut.u_rx_path.u_turbo_dec.g_siso[0].u_siso.ctrl_siso_start_i
      && !tb_top.dut.u_rx_path.u_turbo_dec.g_siso[0].u_siso.ctrl_siso_code_i
      && !tb_top.dut.u_rx_path.u_turbo_dec.g_siso[0].u_siso.ctrl_siso_nii_valid_i;
  assign block_logmap = tb_top.dut.u_rx_path.u_turbo_dec.g_siso[0].u_siso.ctrl_siso_logmap_i.enable;

  always @(posedge clk) begin
    if (!sys.rst_ni) begin
      mode_seen_q   <= 1'b0;
      mode_logmap_q <= 1'b0;
    end else if (block_start) begin
      if (mode_seen_q && block_logmap != mode_logmap_q)
        logmap_mode_cover.sample(block_logmap ? 0 : 1);
      mode_seen_q   <= 1'b1;
      mode_logmap_q <= block_logmap;
    end
  end

  // Q-CHANNEL
  // The deny reasons are the busy flags that the controller reads, taken one
  // cycle before QDENY rises because the decision is registered.
  logic qacceptn_q;
  logic qdeny_q;
  logic in_flight_q;
  logic pending_q;
  logic timer_q;

  always @(posedge clk) begin
    if (sys.rst_ni && qacceptn_q !== 1'bx) begin
      if (qacceptn_q && !sys.qacceptn) qchannel_cover.sample(0);
      if (!qacceptn_q && sys.qacceptn) qchannel_cover.sample(4);
      if (!qdeny_q && sys.qdeny) begin
        if (in_flight_q || tb_top.dut.sched_jobs_in_flight) qchannel_cover.sample(1);
        if (pending_q || tb_top.dut.sched_work_pending) qchannel_cover.sample(2);
        if (timer_q || tb_top.dut.irq_timer_running) qchannel_cover.sample(3);
      end
    end
    qacceptn_q <= sys.rst_ni ? sys.qacceptn : 1'b1;
    qdeny_q <= sys.rst_ni ? sys.qdeny : 1'b0;
    in_flight_q <= tb_top.dut.sched_jobs_in_flight;
    pending_q <= tb_top.dut.sched_work_pending;
    timer_q <= tb_top.dut.irq_timer_running;
  end

  // QACTIVE is sampled on its own edges, because the clock is stopped while it matters.
  always @(sys.qactive or axil.awvalid or axil.wvalid or axil.arvalid) begin
    if (sys.rst_ni && !sys.qreqn && !sys.qacceptn && sys.qactive
        && (axil.awvalid || axil.wvalid || axil.arvalid))
      qchannel_cover.sample(5);
  end

  // HARD-DECISION READ PORT
  // The turbo decoder's CRC check and the decode output share the read port of the
  // hard-decision RAMs.
  always @(negedge clk) begin
    if (sys.rst_ni) begin
      if (tb_top.dut.u_rx_path.u_turbo_dec.dec_llr_claim_o) kfec_tb_hd_probe::claims++;
      if (tb_top.dut.u_rx_path.u_turbo_dec.crc_mem_hd_rd_en
          && (tb_top.dut.u_rx_path.u_turbo_dec.u_ctrl.held_q != '0))
        kfec_tb_hd_probe::crc_reads_held++;
      if (tb_top.dut.u_rx_path.u_turbo_dec.u_crc_chk.issue_active_q
          && !tb_top.dut.u_rx_path.u_turbo_dec.u_crc_chk.issue_rest_q
          && tb_top.dut.u_rx_path.u_turbo_dec.out_dec_hd_rd_en_i)
        kfec_tb_hd_probe::crc_waits++;
    end
  end

  // TRANSMIT JOB START
  // The job state and the kill input are read at the falling edge, where they hold the
  // values of the cycle. The job's tag is taken at its hand-over to the transmit path.
  logic [NUM_TAGS-1:0] tx_kill_q;
  logic [TAG_W-1:0] tx_tag_q;
  string tx_state_q;

  always @(negedge clk) begin
    logic [NUM_TAGS-1:0] kill;
    string state;
    if (!sys.rst_ni) begin
      tx_kill_q  = '0;
      tx_tag_q   = '0;
      tx_state_q = "";
    end else begin
      kill  = tb_top.dut.u_tx_path.job_kill_i;
      state = tb_top.dut.u_tx_path.job_state_q.name();
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (kill[t] && !tx_kill_q[t] && !kfec_tb_tx_probe::kill_seen[t]) begin
          kfec_tb_tx_probe::kill_seen[t]  = 1;
          kfec_tb_tx_probe::kill_cycle[t] = sys.cycle;
        end
      end
      if (tb_top.dut.u_tx_path.fetch_tx_job_valid_i && tb_top.dut.u_tx_path.tx_fetch_job_ready_o)
        tx_tag_q = tb_top.dut.u_tx_path.fetch_tx_job_i.tag;

      if (state != tx_state_q && state == "JOB_LAUNCH") begin
        kfec_tb_tx_probe::launch_seen = 1;
        kfec_tb_tx_probe::launch_cycle = sys.cycle;
        kfec_tb_tx_probe::tag = tx_tag_q;
      end
      if (state != tx_state_q && state == "JOB_START") begin
        kfec_tb_tx_probe::start_seen  = 1;
        kfec_tb_tx_probe::start_cycle = sys.cycle;
      end

      if (kill[tx_tag_q] && !tx_kill_q[tx_tag_q]) begin
        if (state == "JOB_LAUNCH") begin
          tx_kill_cover.sample(0);
          kfec_tb_tx_probe::kills_at_launch++;
        end
        if (state == "JOB_START") begin
          tx_kill_cover.sample(1);
          kfec_tb_tx_probe::kills_at_start++;
        end
      end
      tx_kill_q  = kill;
      tx_state_q = state;
    end
  end
endmodule
