// LLR SOURCES OF A DECODE JOB
localparam int unsigned LLR_NOISELESS = 0;  // +-magnitude by coded bit
localparam int unsigned LLR_RANDOM_MAGNITUDE = 1;  // right sign, magnitude 1 to 127
localparam int unsigned LLR_CHANNEL = 2;  // BPSK over AWGN and the test demodulator
localparam int unsigned LLR_ZERO = 3;
localparam int unsigned LLR_RANDOM = 4;

// JOB
class kfec_tb_job;
  static int unsigned next_uid;
  int unsigned uid;
  int queue = -1;
  int unsigned sq_index;
  kfec_ref_desc desc;
  kfec_ref_job model;
  kfec_ref_job other_model;  // a second outcome that the interface allows, when set
  bit took_other;  // the job matched other_model
  kfec_ref_bytes_t desc_bytes;
  bit valid_desc;
  longint unsigned input_addr;
  int unsigned input_len;
  longint unsigned output_addr;
  int unsigned output_len;
  int unsigned output_id;
  longint unsigned harq_addr;
  int unsigned harq_len;
  longint unsigned table_addr;  // code table of an LDPC job
  int unsigned table_len;
  kfec_ref_bytes_t harq_background;  // [harq_addr - GUARD_BYTES, + harq_len + GUARD_BYTES)
  longint unsigned guard_lo;
  kfec_ref_bytes_t background;  // [guard_lo, guard_lo + size) before submission
  kfec_axi_watch input_watch;

  // OUTCOME RULES
  bit may_abort;
  bit expect_abort;  // aborted before any of its data could move
  int abort_group = -1;
  bit expect_bus_error;
  bit may_bus_error;
  bit expect_fetch_error;
  bit may_drop;
  bit harq_shared;  // a later job reuses the HARQ buffer, so it is checked at the last user
  kfec_ref_bytes_t sent;  // payload the LLRs were made from (decode)
  bit expect_sent;  // must complete OK with exactly the sent payload
  bit light;  // keep only the outcome once checked

  // OBSERVATION
  bit submitted;
  bit done;
  bit dropped;
  longint unsigned submit_cycle;
  longint unsigned done_cycle;
  int unsigned status;
  kfec_ref_bytes_t cqe_bytes;
  bit sent_match;  // output equals the sent payload
  int unsigned half_iters;  // from the completion entry

  function new();
    uid = next_uid++;
  endfunction

  function bit decode();
    return desc.opcode == KFEC_REF_OP_TURBO_DEC || desc.opcode == KFEC_REF_OP_CC_DEC
        || desc.opcode == KFEC_REF_OP_LDPC_DEC;
  endfunction

  function string describe();
    return
        $sformatf("job %0d (queue %0d, SQ index %0d): %s", uid, queue, sq_index, desc.to_string());
  endfunction
endclass

// SOFTWARE SIDE OF ONE QUEUE
class kfec_tb_queue;
  int unsigned id;
  bit configured;
  longint unsigned sq_base;
  longint unsigned cq_base;
  int unsigned sq_log2;
  int unsigned cq_log2;
  int unsigned sq_tail;  // next free SQ slot
  int unsigned sq_rung;  // last tail written to the doorbell
  int unsigned sq_head_seen;  // last SQ_HEAD read
  int unsigned cq_seen;  // next CQ slot to examine
  int unsigned cq_head;  // released up to here
  int unsigned cq_head_written;  // last CQ_HEAD written
  bit phase;  // phase expected at cq_seen
  bit consume = 1;
  kfec_tb_job pending[$];
  int unsigned completions;
  int unsigned statuses[8];
  bit group_aborted[int];

  function new(int unsigned id);
    this.id = id;
  endfunction

  function int unsigned sq_size();
    return 1 << sq_log2;
  endfunction

  function int unsigned cq_size();
    return 1 << cq_log2;
  endfunction

  function int unsigned sq_used();
    return (sq_tail - sq_head_seen) & (sq_size() - 1);
  endfunction

  function void reset_indices();
    sq_tail = 0;
    sq_rung = 0;
    sq_head_seen = 0;
    cq_seen = 0;
    cq_head = 0;
    cq_head_written = 0;
    phase = 1;
  endfunction
endclass

// ENVIRONMENT
class kfec_tb_env extends kfec_tb_write_policy;
  virtual kfec_sys_if vsys;
  virtual kfec_axi_if vaxi;
  virtual kfec_axil_if vaxil;
  kfec_tb_rng rng;
  kfec_ref_mem mem;
  kfec_axi_mem axi;
  kfec_axil_drv regs;
  kfec_tb_queue queues[NUM_QUEUES];

  longint unsigned alloc_cursor;
  kfec_tb_job live[$];
  bit irq_mode;
  bit service_enable;
  bit service_running;
  int unsigned poll_interval = 16;
  int unsigned epoch;
  int unsigned jobs_submitted;
  int unsigned jobs_completed;
  int unsigned abort_groups;
  int unsigned q_error_irqs[NUM_QUEUES];
  bit [31:0] irq_enable_value;  // last IRQ_ENABLE the service loop wrote
  longint unsigned irq_rise_cycles[$];
  longint unsigned wait_limit = 400_000;  // cycles without progress that count as a hang
  realtime period;  // clock period, measured at start
  bit irq_previous;
  longint unsigned owned_lo;  // buffer of a live job that the last checked write fell in
  longint unsigned owned_hi;
  bit [1:0] owned_id;
  bit [31:0] logmap_tables[NUM_LOGMAP_TABLES];  // table registers as the next descriptor reads see them

  function new(virtual kfec_sys_if vsys, virtual kfec_axi_if vaxi, virtual kfec_axil_if vaxil,
               longint unsigned seed);
    this.vsys = vsys;
    this.vaxi = vaxi;
    this.vaxil = vaxil;
    rng = new(seed);
    mem = new();
    axi = new(vaxi, vsys, mem, rng.fork_seed());
    axi.policy = this;
    regs = new(vaxil, rng.fork_seed());
    foreach (queues[q]) queues[q] = new(q);
    reset_logmap_tables();
    alloc_cursor = {16'h0, 16'(rng.range(1, 16'hfffe)), 32'h0} + 64'(rng.range(0, 32'h0fff_ffff));
    if (!kfec_ref_desc_builder::load_table()) kfec_tb_log::fatal("QPP table not loaded");
  endfunction

  // CLOCK
  task automatic cycles(int unsigned count);
    repeat (count) @(posedge vsys.clk_i);
  endtask

  function longint unsigned now();
    return vsys.cycle;
  endfunction

  // Waits about count cycles with one wake-up, for loops that only poll memory.
  task automatic idle(int unsigned count);
    if (period == 0 || count < 4) cycles(count);
    else #(period * count);
  endtask

  // MEMORY
  // Every buffer gets its own range, at any byte alignment and now and then just below a
  // 4 KB boundary, with guard bytes on both sides.
  function longint unsigned alloc(int unsigned size, int unsigned align = 1);
    longint unsigned addr = alloc_cursor + GUARD_BYTES + rng.range(0, 200);
    if (rng.chance(25)) addr = ((addr + 64 + 4095) & ~64'hfff) - rng.range(1, 64);
    if (align > 1) addr = (addr + align - 1) & ~(64'(align) - 1);
    alloc_cursor = addr + size + GUARD_BYTES;
    return addr;
  endfunction

  function void fill_random(longint unsigned addr, int unsigned len);
    for (int unsigned i = 0; i < len; i++) mem.write_byte(addr + i, rng.byte8());
  endfunction

  function void release_range(longint unsigned addr, int unsigned len);
    for (int unsigned i = 0; i < len; i++) mem.data.delete(addr + i);
  endfunction

  // WRITE OWNERSHIP
  virtual function string check_write(longint unsigned addr, bit [1:0] id);
    if (addr >= owned_lo && addr < owned_hi && id == owned_id) return "";
    foreach (queues[q]) begin
      kfec_tb_queue sq = queues[q];
      if (sq.configured && addr >= sq.cq_base && addr < sq.cq_base + 16 * sq.cq_size()) begin
        int unsigned slot = int'((addr - sq.cq_base) >> 4);
        int unsigned size = sq.cq_size();
        if (id != WR_CLIENT_CQE) return $sformatf("completion ring of queue %0d", q);
        if (((slot - sq.cq_head_written) & (size - 1)) < ((sq.cq_seen - sq.cq_head_written) & (size - 1)))
          return $sformatf("slot %0d of queue %0d holds a completion not yet released", slot, q);
        return "";
      end
    end
    foreach (live[i]) begin
      kfec_tb_job job = live[i];
      if (!job.valid_desc || job.expect_fetch_error) continue;
      if (addr >= job.output_addr && addr < job.output_addr + job.output_len) begin
        if (id != job.output_id)
          return $sformatf("output of job %0d written by ID %0d", job.uid, id);
        owned_lo = job.output_addr;
        owned_hi = job.output_addr + job.output_len;
        owned_id = id;
        return "";
      end
      if (job.harq_len != 0 && addr >= job.harq_addr && addr < job.harq_addr + job.harq_len) begin
        if (id != WR_CLIENT_HARQ) return $sformatf("HARQ buffer of job %0d", job.uid);
        owned_lo = job.harq_addr;
        owned_hi = job.harq_addr + job.harq_len;
        owned_id = id;
        return "";
      end
    end
    return "owned by no job and no completion ring";
  endfunction

  // Descriptor reads stay in a submission ring or the code table of a live LDPC job, and
  // TB gathers in a job's input, give or take the bytes that align a burst. A table read
  // never takes a beat past the table's last entry.
  virtual function string check_read(longint unsigned start, longint unsigned stop, bit [1:0] id);
    if (id == RD_CLIENT_DESC) begin
      foreach (queues[q]) begin
        kfec_tb_queue sq = queues[q];
        if (sq.configured && start >= sq.sq_base && stop <= sq.sq_base + 64 * sq.sq_size())
          return "";
      end
      foreach (live[i]) begin
        kfec_tb_job job = live[i];
        if (job.table_len != 0 && start >= job.table_addr
            && stop <= job.table_addr + kfec_ref_util::pad8(job.table_len))
          return "";
      end
      return "descriptor read outside every submission ring and code table";
    end
    if (id == RD_CLIENT_LLR || id == RD_CLIENT_HARQ) begin
      foreach (live[i]) begin
        kfec_tb_job job = live[i];
        longint unsigned lo = (id == RD_CLIENT_LLR) ? job.input_addr : job.harq_addr;
        longint unsigned len = (id == RD_CLIENT_LLR) ? job.input_len : job.harq_len;
        if (job.decode() && len != 0 && start + 8 > lo && start < lo + len && stop <= lo + len + 8)
          return "";
      end
      return (id == RD_CLIENT_LLR) ? "LLR read outside the input of every live decode job"
                                   : "HARQ read outside the HARQ buffer of every live decode job";
    end
    if (id == RD_CLIENT_TB) begin
      foreach (live[i]) begin
        kfec_tb_job job = live[i];
        if (!job.decode() && start + 8 > job.input_addr && start < job.input_addr + job.input_len
            && stop <= job.input_addr + job.input_len + 8)
          return "";
      end
      return "TB read outside the input of every live job";
    end
    return "";
  endfunction

  // REGISTERS
  task automatic reg_write(bit [11:0] addr, bit [31:0] data, bit [1:0] expect_resp = AXI_RESP_OKAY,
                           bit [3:0] strb = 4'hf);
    bit [1:0] resp;
    regs.write(addr, data, resp, strb);
    kfec_tb_log::debug($sformatf("register write %03h = %08h: response %0d", addr, data, resp));
    if (regs.reset_hit) return;
    kfec_tb_log::check(resp == expect_resp, $sformatf(
                       "register write %03h = %08h (strobe %b): response %0d, expected %0d",
                       addr,
                       data,
                       strb,
                       resp,
                       expect_resp
                       ));
  endtask

  task automatic reg_read(input bit [11:0] addr, output bit [31:0] data,
                          input bit [1:0] expect_resp = AXI_RESP_OKAY);
    bit [1:0] resp;
    regs.read(addr, data, resp);
    kfec_tb_log::debug($sformatf("register read %03h = %08h: response %0d", addr, data, resp));
    if (regs.reset_hit) return;
    kfec_tb_log::check(resp == expect_resp, $sformatf(
                       "register read %03h: response %0d, expected %0d", addr, resp, expect_resp));
  endtask

  task automatic reg_expect(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask = '1,
                            string what = "");
    bit [31:0] value;
    reg_read(addr, value);
    kfec_tb_log::check((value & mask) == (expected & mask), $sformatf(
                       "register %03h%s reads %08h, expected %08h under mask %08h",
                       addr,
                       what == "" ? "" : {" (", what, ")"},
                       value,
                       expected,
                       mask
                       ));
  endtask

  // LOG-MAP TABLES
  // Jobs prepared after a write are modelled with the new table, so a test writes a table
  // only while no queued job selects it, or models such a job itself.
  task automatic write_logmap_table(int unsigned index, bit [31:0] value);
    reg_write(REG_LOGMAP0 + 12'(4 * index), value);
    logmap_tables[index] = value & 32'(LOGMAP_REGISTER_MASK);
  endtask

  function void reset_logmap_tables();
    foreach (logmap_tables[i]) logmap_tables[i] = 32'(LOGMAP_TABLE_RESET);
  endfunction

  task automatic queue_status(input int unsigned q, output int unsigned state,
                              output int unsigned in_flight, output int unsigned dropped,
                              output bit phase);
    bit [31:0] value;
    reg_read(queue_reg(q, Q_STATUS), value);
    state = value[1:0];
    in_flight = value[6:4];
    dropped = value[15:8];
    phase = value[16];
  endtask

  task automatic wait_state(int unsigned q, int unsigned state, longint unsigned limit = 0);
    int unsigned seen;
    int unsigned in_flight;
    int unsigned dropped;
    bit phase;
    longint unsigned start = now();
    if (limit == 0) limit = wait_limit;
    forever begin
      queue_status(q, seen, in_flight, dropped, phase);
      if (seen == state) return;
      if (now() - start > limit) begin
        kfec_tb_log::error($sformatf("queue %0d stays in state %0d, expected %0d", q, seen, state));
        return;
      end
      cycles(32);
    end
  endtask

  // QUEUES
  task automatic configure_queue(int unsigned q, int unsigned sq_log2, int unsigned cq_log2,
                                 int unsigned coal_count = 1, int unsigned coal_timer = 0);
    kfec_tb_queue sq = queues[q];
    longint unsigned sq_base = alloc(64 << sq_log2, 64);
    longint unsigned cq_base = alloc(16 << cq_log2, 16);
    bit [31:0] value;
    fill_random(sq_base, 64 << sq_log2);
    for (int unsigned slot = 0; slot < (1 << cq_log2); slot++) begin
      fill_random(cq_base + 16 * slot, 16);
      mem.write_byte(cq_base + 16 * slot + 7, mem.read_byte(cq_base + 16 * slot + 7) & 8'hfe);
    end
    sq.configured = 0;
    reg_write(queue_reg(q, Q_SQ_BASE_LO), sq_base[31:0] | 32'(rng.range(0, 63)));
    reg_write(queue_reg(q, Q_SQ_BASE_HI), sq_base[63:32]);
    reg_write(queue_reg(q, Q_CQ_BASE_LO), cq_base[31:0] | 32'(rng.range(0, 15)));
    reg_write(queue_reg(q, Q_CQ_BASE_HI), cq_base[63:32]);
    reg_write(queue_reg(q, Q_RING_SIZE), {20'h0, 4'(cq_log2), 4'h0, 4'(sq_log2)});
    reg_write(queue_reg(q, Q_COAL_COUNT), coal_count);
    reg_write(queue_reg(q, Q_COAL_TIMER), coal_timer);
    reg_expect(queue_reg(q, Q_SQ_BASE_LO), sq_base[31:0], '1, "SQ_BASE_LO");
    reg_expect(queue_reg(q, Q_SQ_BASE_HI), sq_base[63:32], '1, "SQ_BASE_HI");
    reg_expect(queue_reg(q, Q_CQ_BASE_LO), cq_base[31:0], '1, "CQ_BASE_LO");
    reg_expect(queue_reg(q, Q_CQ_BASE_HI), cq_base[63:32], '1, "CQ_BASE_HI");
    reg_expect(queue_reg(q, Q_RING_SIZE), {20'h0, 4'(cq_log2), 4'h0, 4'(sq_log2)}, 32'h0f0f,
               "RING_SIZE");
    reg_expect(queue_reg(q, Q_SQ_HEAD), 0, 32'hff, "SQ_HEAD after ring set-up");
    reg_expect(queue_reg(q, Q_SQ_TAIL), 0, 32'hff, "SQ_TAIL after ring set-up");
    reg_expect(queue_reg(q, Q_CQ_TAIL), 0, 32'hff, "CQ_TAIL after ring set-up");
    reg_expect(queue_reg(q, Q_CQ_HEAD), 0, 32'hff, "CQ_HEAD after ring set-up");
    reg_expect(queue_reg(q, Q_STATUS), 32'h0001_0000, 32'h0001_ff03, "STATUS after ring set-up");
    sq.sq_base = sq_base;
    sq.cq_base = cq_base;
    sq.sq_log2 = sq_log2;
    sq.cq_log2 = cq_log2;
    sq.reset_indices();
    sq.pending.delete();
    sq.group_aborted.delete();
    sq.consume = 1;
    sq.configured = 1;
  endtask

  task automatic enable_queue(int unsigned q);
    reg_write(queue_reg(q, Q_CTRL), 32'h1);
  endtask

  task automatic setup(int unsigned num_queues = NUM_QUEUES, int unsigned sq_log2 = 4,
                       int unsigned cq_log2 = 4);
    for (int unsigned q = 0; q < num_queues; q++) begin
      configure_queue(q, sq_log2, cq_log2);
      enable_queue(q);
    end
  endtask

  // JOBS
  function int unsigned coded_bytes(kfec_ref_desc d);
    longint unsigned bits = 0;
    for (int unsigned r = 0; r < d.c && r < 64; r++) bits += d.e_of(r);
    return int'((bits + 7) / 8);
  endfunction

  // Places the job's buffers, fills its input, and runs the reference model. A decode job
  // takes its LLR bytes from llr when given (random bytes otherwise), may reuse a HARQ
  // buffer, and may be modelled on a memory image that already holds the results of earlier
  // jobs.
  function kfec_tb_job prepare(kfec_ref_desc d, bit random_tag = 1, kfec_ref_bytes_t llr = {},
                               longint unsigned harq_addr = 0, kfec_ref_mem image = null);
    kfec_tb_job  job = new();
    int unsigned window;
    job.desc = d;
    if (random_tag) d.sw_tag = rng.word32();
    job.valid_desc = d.validate() == CHECK_PASS;

    if (job.decode()) begin
      job.input_len = 8 * coded_bytes(d);
      if (llr.size() > job.input_len) job.input_len = llr.size();
      job.output_id = WR_CLIENT_HARD;
    end else begin
      job.input_len = int'((64'(d.tb_size) + 7) / 8);
      job.output_id = WR_CLIENT_CODED;
    end
    // An invalid descriptor moves no data, so its garbage sizes get a small input.
    if (!job.valid_desc)
      job.input_len = (job.input_len == 0) ? 1 : ((job.input_len > 4096) ? 4096 : job.input_len);
    job.input_addr = alloc(job.input_len);
    fill_random(job.input_addr, job.input_len);
    if (llr.size() != 0) mem.write_bytes(job.input_addr, llr);

    if (job.valid_desc)
      job.output_len = job.decode() ? int'((64'(d.tb_size) + 7) / 8) : coded_bytes(d);
    else job.output_len = 256;
    job.output_addr = alloc(job.output_len);
    job.guard_lo = job.output_addr - GUARD_BYTES;
    window = job.output_len + 2 * GUARD_BYTES;
    fill_random(job.guard_lo, window);
    job.background = mem.read_bytes(job.guard_lo, window);

    d.input_addr   = job.input_addr;
    d.output_addr  = job.output_addr;
    if (d.opcode == KFEC_REF_OP_TURBO_DEC) begin
      job.harq_len = 0;
      for (int unsigned r = 0; r < d.c && r < 16; r++)
      job.harq_len += kfec_ref_util::pad8(3 * ((r < d.c_minus) ? d.k_minus : d.k_plus) + 12);
      if (!job.valid_desc) job.harq_len = 0;
      if (harq_addr != 0) begin
        job.harq_addr = harq_addr;
      end else begin
        job.harq_addr = alloc(job.harq_len == 0 ? 64 : job.harq_len, 8);
        fill_random(job.harq_addr - GUARD_BYTES, job.harq_len + 2 * GUARD_BYTES);
      end
      job.harq_background =
          mem.read_bytes(job.harq_addr - GUARD_BYTES, job.harq_len + 2 * GUARD_BYTES);
      d.harq_addr = job.harq_addr;
    end
    if (d.opcode == KFEC_REF_OP_LDPC_DEC) place_ldpc(job, d, harq_addr);

    job.desc_bytes = d.to_bytes();
    job.model = new();
    foreach (logmap_tables[i]) job.model.set_logmap_table(i, logmap_tables[i]);
    if (image != null) begin
      image.write_bytes(job.input_addr, mem.read_bytes(job.input_addr, job.input_len));
      if (job.table_len != 0)
        image.write_bytes(job.table_addr, mem.read_bytes(job.table_addr, job.table_len));
      job.model.run(job.desc_bytes, image);
    end else begin
      job.model.run(job.desc_bytes, mem);
    end
    if (job.model.bound_errors != 0)
      kfec_tb_log::error($sformatf(
                         "reference decoder reports %0d metric bound violations for %s",
                         job.model.bound_errors,
                         job.describe()
                         ));
    if (job.valid_desc && !job.model.modelled)
      kfec_tb_log::fatal($sformatf("no reference for %s: %s", job.describe(), job.model.message));
    if (job.valid_desc && job.model.out_bytes.size() != job.output_len)
      kfec_tb_log::fatal($sformatf(
                         "reference gives %0d output bytes, expected %0d for %s",
                         job.model.out_bytes.size(),
                         job.output_len,
                         job.describe()
                         ));
    return job;
  endfunction

  // The code table of an LDPC job goes into memory unless its address is already set, and
  // its HARQ buffer holds pad8(N) bytes per block. An invalid descriptor keeps the table it
  // names, for the fetch may read it, but gets no HARQ buffer.
  function void place_ldpc(kfec_tb_job job, kfec_ref_desc d, longint unsigned harq_addr);
    if (d.ldpc_code != null && d.ldpc_table_addr() == 0) begin
      kfec_ref_bytes_t image = d.ldpc_code.to_bytes(rng.chance(30));
      longint unsigned addr = alloc(image.size(), 8);
      mem.write_bytes(addr, image);
      d.set_ldpc_table_addr(addr);
    end
    job.table_addr = d.ldpc_table_addr();
    job.table_len = 0;
    if (d.ldpc_table_addr() % 8 == 0 && mem.written(job.table_addr + 3))
      job.table_len = kfec_ref_ldpc_code::HDR_BYTES + 2 * mem.read_byte(job.table_addr + 3);
    job.harq_len = 0;
    if (job.valid_desc) job.harq_len = d.c * kfec_ref_util::pad8(d.ldpc_code.n());
    if (harq_addr != 0) begin
      job.harq_addr = harq_addr;
    end else begin
      job.harq_addr = alloc(job.harq_len == 0 ? 64 : job.harq_len, 8);
      fill_random(job.harq_addr - GUARD_BYTES, job.harq_len + 2 * GUARD_BYTES);
    end
    job.harq_background = mem.read_bytes(job.harq_addr - GUARD_BYTES,
                                         job.harq_len + 2 * GUARD_BYTES);
    d.harq_addr = job.harq_addr;
  endfunction

  function kfec_tb_job make_encode(bit turbo, int unsigned a, int unsigned l_tb, bit [23:0] poly,
                                   int unsigned e0, int unsigned e1, int unsigned e_switch,
                                   int unsigned rv, int unsigned cols);
    kfec_ref_desc d = kfec_ref_desc_builder::build(
        turbo ? KFEC_REF_OP_TURBO_ENC : KFEC_REF_OP_CC_ENC,
        a,
        l_tb,
        poly,
        e0,
        e1,
        e_switch,
        rv,
        cols,
        0,
        1,
        0,
        0,
        0
    );
    return prepare(d);
  endfunction

  // A valid encode job with random fields; max_bits bounds A + L_tb.
  function kfec_tb_job random_encode(bit turbo, int unsigned max_bits = 6144,
                                     int unsigned max_e = 0);
    kfec_ref_desc d = kfec_ref_desc_builder::random_valid(
        turbo ? KFEC_REF_OP_TURBO_ENC : KFEC_REF_OP_CC_ENC, max_bits
    );
    if (max_e != 0) begin
      if (d.e_switch > 0 && d.e0 > max_e) d.e0 = rng.range(1, max_e);
      if (d.e_switch < d.c && d.e1 > max_e) d.e1 = rng.range(1, max_e);
    end
    return prepare(d);
  endfunction

  // A decode job whose LLRs come from encoding a random TB with the same descriptor fields,
  // noiseless at the given magnitude or through the channel model at ebn0_db.
  function kfec_tb_job make_decode(bit turbo, int unsigned a, int unsigned l_tb, bit [23:0] poly,
                                   int unsigned e0, int unsigned e1, int unsigned e_switch,
                                   int unsigned rv, int unsigned cols, int unsigned flags,
                                   int unsigned max_iter, int magnitude = 31, real ebn0_db = 100.0,
                                   longint unsigned harq_addr = 0, kfec_ref_mem image = null);
    kfec_ref_desc d = kfec_ref_desc_builder::build(
        turbo ? KFEC_REF_OP_TURBO_DEC : KFEC_REF_OP_CC_DEC,
        a,
        l_tb,
        poly,
        e0,
        e1,
        e_switch,
        rv,
        cols,
        flags,
        max_iter,
        0,
        0,
        0
    );
    return decode_job(
        d, (ebn0_db >= 100.0) ? LLR_NOISELESS : LLR_CHANNEL, magnitude, ebn0_db, harq_addr, image
    );
  endfunction

  // A decode job for the descriptor d, whose LLRs come from encoding a random TB with the
  // same fields. The payload is kept, so the output can be held against what was sent.
  function kfec_tb_job decode_job(kfec_ref_desc d, int unsigned source = LLR_NOISELESS,
                                  int magnitude = 31, real ebn0_db = 2.0,
                                  longint unsigned harq_addr = 0, kfec_ref_mem image = null,
                                  kfec_ref_channel channel = null, kfec_tb_rng payload_rng = null);
    bit turbo = d.opcode == KFEC_REF_OP_TURBO_DEC;
    kfec_ref_desc encode_desc = d.copy();
    kfec_ref_mem scratch = new();
    kfec_ref_job encoder = new();
    kfec_ref_bytes_t payload;
    kfec_ref_bytes_t llr;
    kfec_tb_job job;
    encode_desc.opcode = turbo ? KFEC_REF_OP_TURBO_ENC : KFEC_REF_OP_CC_ENC;
    encode_desc.flags = 0;
    encode_desc.max_iter = 1;
    encode_desc.input_addr = 64'h1000;
    if (payload_rng == null) payload_rng = rng;
    for (int unsigned i = 0; i < (d.tb_size + 7) / 8; i++) payload.push_back(payload_rng.byte8());
    scratch.write_bytes(64'h1000, payload);
    encoder.run_desc(encode_desc, scratch);
    if (encoder.check != CHECK_PASS)
      kfec_tb_log::fatal(
          $sformatf(
          "decode job cannot be encoded (%s): %s", kfec_ref_check_text(encoder.check), d.to_string()
          ));
    case (source)
      LLR_CHANNEL: begin
        if (channel == null) channel = new(rng.word32(), ebn0_db);
        llr = channel.llr_bytes(encoder.coded);
      end
      LLR_RANDOM_MAGNITUDE: begin
        foreach (encoder.coded[n]) begin
          int unsigned size = rng.chance(10) ? rng.range(32, 127) : rng.range(1, 31);
          llr.push_back(encoder.coded[n] ? 8'(-int'(size)) : 8'(size));
        end
      end
      LLR_ZERO: foreach (encoder.coded[n]) llr.push_back(8'h00);
      LLR_RANDOM: foreach (encoder.coded[n]) llr.push_back(rng.byte8());
      default: llr = kfec_ref_channel::noiseless_bytes(encoder.coded, magnitude);
    endcase
    job = prepare(d, 1, llr, harq_addr, image);
    job.sent = kfec_ref_util::bits_to_bytes(kfec_ref_util::bytes_to_bits(payload, d.tb_size));
    return job;
  endfunction

  // SUBMISSION
  task automatic doorbell(int unsigned q);
    kfec_tb_queue sq = queues[q];
    bit [31:0] value = sq.sq_tail;
    if (rng.chance(30)) value = value | (32'(rng.range(0, 255)) & ~32'(sq.sq_size() - 1) & 32'hff);
    sq.sq_rung = sq.sq_tail;
    reg_write(queue_reg(q, Q_SQ_TAIL), value);
  endtask

  task automatic refresh_sq_head(int unsigned q);
    bit [31:0] value;
    reg_read(queue_reg(q, Q_SQ_HEAD), value);
    queues[q].sq_head_seen = value & (queues[q].sq_size() - 1);
  endtask

  task automatic submit(int unsigned q, kfec_tb_job job, bit ring = 1);
    kfec_tb_queue sq = queues[q];
    longint unsigned start = now();
    int unsigned completed = jobs_completed;
    if (!sq.configured) kfec_tb_log::fatal($sformatf("submit to unconfigured queue %0d", q));
    // A low-priority queue may wait as long as other queues keep completing jobs.
    while (sq.sq_used() >= sq.sq_size() - 1) begin
      if (sq.sq_rung != sq.sq_tail) doorbell(q);
      refresh_sq_head(q);
      if (sq.sq_used() < sq.sq_size() - 1) break;
      if (jobs_completed != completed) begin
        completed = jobs_completed;
        start = now();
      end
      if (now() - start > wait_limit) begin
        kfec_tb_log::error($sformatf("SQ of queue %0d stays full", q));
        return;
      end
      cycles(16);
    end
    job.queue = q;
    job.sq_index = sq.sq_tail;
    job.submitted = 1;
    job.submit_cycle = now();
    mem.write_bytes(sq.sq_base + 64 * sq.sq_tail, job.desc_bytes);
    if (job.valid_desc == 0 || job.expect_fetch_error)
      job.input_watch = axi.watch(job.input_addr, job.input_addr + job.input_len);
    live.push_back(job);
    sq.pending.push_back(job);
    sq.sq_tail = (sq.sq_tail + 1) & (sq.sq_size() - 1);
    jobs_submitted++;
    kfec_tb_log::debug($sformatf("submit %s", job.describe()));
    if (ring) doorbell(q);
  endtask

  // COMPLETION
  function void retire(kfec_tb_job job);
    owned_hi = 0;
    foreach (live[i]) begin
      if (live[i] == job) begin
        live.delete(i);
        break;
      end
    end
    if (job.input_watch != null) axi.unwatch(job.input_watch);
    release_range(job.input_addr, job.input_len);
    release_range(job.guard_lo, job.background.size());
    if (job.harq_len != 0 && !job.harq_shared)
      release_range(job.harq_addr - GUARD_BYTES, job.harq_background.size());
    if (job.light) begin
      job.model = null;
      job.background.delete();
      job.harq_background.delete();
      job.desc_bytes.delete();
    end
  endfunction

  function bit compare_range(kfec_tb_job job, longint unsigned addr, kfec_ref_bytes_t expected,
                             string what);
    int unsigned mismatches = 0;
    string first = "";
    foreach (expected[i]) begin
      byte unsigned got = mem.read_byte(addr + i);
      if (got != expected[i]) begin
        if (mismatches == 0)
          first = $sformatf("byte %0d at %h: %02h, expected %02h", i, addr + i, got, expected[i]);
        mismatches++;
      end
    end
    kfec_tb_log::check(
        mismatches == 0, $sformatf(
        "%s of %s: %0d bytes differ, first %s", what, job.describe(), mismatches, first));
    return mismatches == 0;
  endfunction

  function void check_guards(kfec_tb_job job);
    kfec_ref_bytes_t head_guard = job.background[0:GUARD_BYTES-1];
    kfec_ref_bytes_t tail_guard = job.background[GUARD_BYTES+job.output_len:$];
    void'(compare_range(job, job.guard_lo, head_guard, "bytes before the output buffer"));
    void'(compare_range(
        job, job.output_addr + job.output_len, tail_guard, "bytes after the output buffer"
    ));
  endfunction

  function void check_harq_guards(kfec_tb_job job);
    kfec_ref_bytes_t head_guard = job.harq_background[0:GUARD_BYTES-1];
    kfec_ref_bytes_t tail_guard = job.harq_background[GUARD_BYTES+job.harq_len:$];
    void'(compare_range(
        job, job.harq_addr - GUARD_BYTES, head_guard, "bytes before the HARQ buffer"
    ));
    void'(compare_range(
        job, job.harq_addr + job.harq_len, tail_guard, "bytes after the HARQ buffer"
    ));
  endfunction

  function void check_completion(kfec_tb_queue sq, kfec_tb_job job, kfec_ref_bytes_t got,
                                 bit phase);
    int unsigned status = got[6];
    int unsigned sq_index = {got[5], got[4]};
    kfec_ref_bytes_t expected;
    string diff = "";
    job.status = status;
    job.cqe_bytes = got;
    job.done = 1;
    job.done_cycle = now();
    sq.statuses[status&7]++;

    kfec_tb_log::check(sq_index == job.sq_index, $sformatf(
                       "completion in queue %0d carries SQ index %0d, expected %0d for %s",
                       sq.id,
                       sq_index,
                       job.sq_index,
                       job.describe()
                       ));
    if (job.other_model != null) pick_model(job, got, phase);

    // EXPECTED ENTRY
    if (job.expect_fetch_error) begin
      kfec_ref_cqe fetch_error = new();
      fetch_error.status = KFEC_REF_STATUS_BUS_ERROR;
      fetch_error.sw_tag = 0;
      expected = fetch_error.to_bytes(job.sq_index, phase);
    end else if (!job.valid_desc) begin
      expected = job.model.cqe.to_bytes(job.sq_index, phase);
    end else if ((status == KFEC_REF_STATUS_BUS_ERROR && (job.expect_bus_error || job.may_bus_error))
                 || (status == KFEC_REF_STATUS_ABORTED && job.may_abort)) begin
      // Only the tag, index, status and phase are defined.
      expected = got;
      expected[0] = job.desc.sw_tag[7:0];
      expected[1] = job.desc.sw_tag[15:8];
      expected[2] = job.desc.sw_tag[23:16];
      expected[3] = job.desc.sw_tag[31:24];
      expected[4] = job.sq_index[7:0];
      expected[5] = 8'h0;
      expected[7][0] = phase;
      for (int i = 12; i < 16; i++) expected[i] = 8'h0;
    end else begin
      expected = job.model.cqe.to_bytes(job.sq_index, phase);
      if (job.expect_bus_error) expected[6] = KFEC_REF_STATUS_BUS_ERROR;
    end
    if (job.expect_abort)
      kfec_tb_log::check(status == KFEC_REF_STATUS_ABORTED, $sformatf(
                         "%s completed %s, expected ABORTED", job.describe(), status_name(status)));
    foreach (expected[i])
    if (expected[i] != got[i])
      diff = {diff, $sformatf(" byte %0d: %02h, expected %02h;", i, got[i], expected[i])};
    kfec_tb_log::check(
        diff == "", $sformatf(
        "completion entry of %s (status %s):%s", job.describe(), status_name(status), diff));

    // ABORT ORDER
    if (job.may_abort && job.abort_group >= 0) begin
      if (status == KFEC_REF_STATUS_ABORTED) sq.group_aborted[job.abort_group] = 1;
      else if (sq.group_aborted.exists(job.abort_group) && status != KFEC_REF_STATUS_BUS_ERROR)
        kfec_tb_log::error($sformatf(
                           "%s completed %s after an earlier job of the abort completed ABORTED",
                           job.describe(),
                           status_name(
                               status
                           )
                           ));
    end

    // DATA
    if (job.expect_fetch_error || !job.valid_desc) begin
      void'(compare_range(
          job, job.guard_lo, job.background, "output area of a job that moves no data"
      ));
      if (job.input_watch != null)
        kfec_tb_log::check(job.input_watch.reads == 0, $sformatf(
                           "input of %s read %0d times though it moves no data",
                           job.describe(),
                           job.input_watch.reads
                           ));
    end else if (status == KFEC_REF_STATUS_OK || status == KFEC_REF_STATUS_CRC_FAIL) begin
      void'(compare_range(job, job.output_addr, job.model.out_bytes, "output"));
      if (job.sent.size() != 0) begin
        job.sent_match = 1;
        foreach (job.sent[i])
        if (mem.read_byte(job.output_addr + i) != job.sent[i]) job.sent_match = 0;
      end
      check_guards(job);
      if (job.harq_len != 0 && !job.harq_shared)
        void'(compare_range(job, job.harq_addr, job.model.harq_out_bytes, "HARQ buffer"));
    end else begin
      check_guards(job);
    end
    if (job.harq_len != 0 && !job.harq_shared) check_harq_guards(job);
    if (job.expect_sent)
      kfec_tb_log::check(status == KFEC_REF_STATUS_OK && job.sent_match, $sformatf(
                         "%s completed %s and %s the sent payload",
                         job.describe(),
                         status_name(
                             status
                         ),
                         job.sent_match ? "returned" : "did not return"
                         ));
    job.half_iters = {got[9], got[8]};
    kfec_tb_log::debug($sformatf("done %s: %s", job.describe(), status_name(status)));
  endfunction

  // A job with two allowed outcomes is held against the one whose entry and output it matches.
  function void pick_model(kfec_tb_job job, kfec_ref_bytes_t got, bit phase);
    kfec_ref_job other = job.other_model;
    job.other_model = null;
    if (got != other.cqe.to_bytes(job.sq_index, phase)) return;
    if (mem.read_bytes(job.output_addr, other.out_bytes.size()) != other.out_bytes) return;
    job.model = other;
    job.took_other = 1;
  endfunction

  function void take_completion(kfec_tb_queue sq, kfec_ref_bytes_t got, bit phase);
    kfec_tb_job job;
    if (sq.pending.size() == 0) begin
      string text = "";
      foreach (got[i]) text = {text, $sformatf("%02h", got[15-i])};
      kfec_tb_log::error(
          $sformatf(
          "completion in queue %0d slot %0d with no job outstanding: %s", sq.id, sq.cq_seen, text));
      return;
    end
    job = sq.pending.pop_front();
    check_completion(sq, job, got, phase);
    retire(job);
    sq.completions++;
    jobs_completed++;
  endfunction

  task automatic drain(int unsigned q);
    kfec_tb_queue sq = queues[q];
    int unsigned  seen = 0;
    if (!sq.configured) return;
    forever begin
      longint unsigned addr = sq.cq_base + 16 * sq.cq_seen;
      kfec_ref_bytes_t got;
      if (mem.read_byte(addr + 7) [0] != sq.phase) break;
      got = mem.read_bytes(addr, 16);
      take_completion(sq, got, sq.phase);
      sq.cq_seen = (sq.cq_seen + 1) & (sq.cq_size() - 1);
      if (sq.cq_seen == 0) sq.phase = !sq.phase;
      seen++;
    end
    if (seen != 0 && sq.consume) release_cq(q);
  endtask

  task automatic release_cq(int unsigned q, int count = -1);
    kfec_tb_queue sq = queues[q];
    bit [31:0] value;
    if (count < 0) sq.cq_head = sq.cq_seen;
    else sq.cq_head = (sq.cq_head + count) & (sq.cq_size() - 1);
    value = sq.cq_head;
    if (rng.chance(30)) value = value | (32'(rng.range(0, 255)) & ~32'(sq.cq_size() - 1) & 32'hff);
    sq.cq_head_written = sq.cq_head;
    reg_write(queue_reg(q, Q_CQ_HEAD), value);
  endtask

  task automatic drain_all();
    foreach (queues[q]) drain(q);
  endtask

  // SERVICE LOOP
  task automatic service();
    int unsigned my_epoch = epoch;
    service_running = 1;
    while (service_enable && my_epoch == epoch) begin
      if (irq_mode) begin
        longint unsigned start = now();
        while (!vsys.irq && now() - start < 64 * poll_interval && service_enable) cycles(1);
        if (vsys.irq) begin
          bit [31:0] value;
          reg_read(REG_IRQ_STATUS, value);
          if (my_epoch != epoch) break;
          kfec_tb_log::check(
              (value & irq_enable_value) != 0, $sformatf(
              "irq_o high with IRQ_STATUS %08h and IRQ_ENABLE %08h", value, irq_enable_value));
          for (int q = 0; q < NUM_QUEUES; q++) if (value[4+q]) q_error_irqs[q]++;
          if (value != 0) reg_write(REG_IRQ_STATUS, value);
        end
      end else begin
        idle(poll_interval);
      end
      if (my_epoch != epoch) break;
      drain_all();
      if (rng.chance(10)) check_credit(rng.range(0, NUM_QUEUES - 1));
    end
    service_running = 0;
  endtask

  // Completions waiting in a CQ plus jobs in flight never exceed the ring's capacity. CQ_TAIL
  // is read before STATUS, so a completion between the reads cannot raise the sum.
  task automatic check_credit(int unsigned q);
    kfec_tb_queue sq = queues[q];
    bit [31:0] tail;
    int unsigned state;
    int unsigned in_flight;
    int unsigned dropped;
    bit phase;
    int unsigned waiting;
    if (!sq.configured) return;
    reg_read(queue_reg(q, Q_CQ_TAIL), tail);
    queue_status(q, state, in_flight, dropped, phase);
    if (!sq.configured) return;
    waiting = (tail - sq.cq_head_written) & (sq.cq_size() - 1);
    kfec_tb_log::check(waiting + in_flight <= sq.cq_size() - 1, $sformatf(
                       "queue %0d: %0d completions waiting and %0d jobs in flight in a CQ of %0d",
                       q,
                       waiting,
                       in_flight,
                       sq.cq_size()
                       ));
    kfec_tb_log::check(in_flight <= NUM_TAGS, $sformatf("queue %0d: IN_FLIGHT %0d", q, in_flight));
  endtask

  task automatic start_service(bit use_irq = 0);
    irq_mode = use_irq;
    if (use_irq) begin
      irq_enable_value = 32'hff;
      reg_write(REG_IRQ_ENABLE, irq_enable_value);
    end
    service_enable = 1;
    fork
      service();
    join_none
    cycles(1);
  endtask

  task automatic stop_service();
    service_enable = 0;
    while (service_running) cycles(1);
  endtask

  function int unsigned outstanding();
    int unsigned count = 0;
    foreach (queues[q]) count += queues[q].pending.size();
    return count;
  endfunction

  // Waits until every submitted job has completed; a hang is a stretch without any
  // completion.
  task automatic wait_done(longint unsigned limit = 0);
    longint unsigned start = now();
    int unsigned completed = jobs_completed;
    if (limit == 0) limit = wait_limit;
    while (outstanding() != 0) begin
      if (!service_enable) drain_all();
      if (jobs_completed != completed) begin
        completed = jobs_completed;
        start = now();
      end
      if (now() - start > limit) begin
        kfec_tb_log::error($sformatf(
                           "%0d jobs not completed, none for %0d cycles", outstanding(), limit));
        foreach (queues[q])
        foreach (queues[q].pending[i])
        kfec_tb_log::info($sformatf("  waiting: %s", queues[q].pending[i].describe()));
        kfec_tb_log::info(axi.summary());
        kfec_tb_log::info(axi.open_bursts());
        return;
      end
      idle(16);
    end
  endtask

  // End-of-test state of every queue: all work taken and nothing in flight.
  task automatic check_quiet();
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      kfec_tb_queue sq = queues[q];
      int unsigned state;
      int unsigned in_flight;
      int unsigned dropped;
      bit phase;
      if (!sq.configured) continue;
      queue_status(q, state, in_flight, dropped, phase);
      kfec_tb_log::check(in_flight == 0, $sformatf(
                         "queue %0d: %0d jobs in flight at the end", q, in_flight));
      reg_expect(queue_reg(q, Q_SQ_HEAD), sq.sq_tail, 32'hff, $sformatf("SQ_HEAD of queue %0d", q));
      reg_expect(queue_reg(q, Q_CQ_TAIL), sq.cq_seen, 32'hff, $sformatf("CQ_TAIL of queue %0d", q));
      kfec_tb_log::check(phase == sq.phase, $sformatf(
                         "queue %0d: PHASE %0d, expected %0d", q, phase, sq.phase));
    end
    kfec_tb_log::check(axi.idle(), "AXI transactions outstanding at the end");
  endtask

  // RESET
  // Asserts reset at a random point of a cycle and releases it just after a rising edge.
  task automatic apply_reset(int unsigned length);
    epoch++;
    #(rng.range(1, 14) * 1ns);
    vsys.rst_ni = 1'b0;
    regs.drive_idle();
    cycles(length < 2 ? 2 : length);
    #(1ns);
    vsys.rst_ni = 1'b1;
    foreach (live[i]) live[i].dropped = 1;
    live.delete();
    reset_logmap_tables();
    owned_hi = 0;
    foreach (queues[q]) begin
      queues[q].configured = 0;
      queues[q].pending.delete();
      queues[q].reset_indices();
    end
    axi.clear_error_regions();
    axi.watches.delete();
    service_enable = 0;
  endtask

  // Called at every falling edge by the testbench module, half a cycle after irq_o can
  // change, so a rise is on record before any test thread can see it at the next rising
  // edge. The cycle recorded is the number of the edge that raised it.
  function void irq_sample();
    if (vsys.irq && !irq_previous) irq_rise_cycles.push_back(vsys.cycle);
    irq_previous = vsys.irq;
  endfunction

  task automatic measure_period();
    realtime first_edge;
    @(posedge vsys.clk_i);
    first_edge = $realtime;
    @(posedge vsys.clk_i);
    period = $realtime - first_edge;
  endtask

  task automatic start();
    axi.start();
    fork
      measure_period();
    join_none
  endtask
endclass
