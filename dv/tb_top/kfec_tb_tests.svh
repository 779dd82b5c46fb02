// TESTS
class kfec_tb_tests;
  kfec_tb_env env;
  kfec_tb_rng rng;
  bit long_run;

  int unsigned turbo_ks[$];  // block sizes of the QPP table, ascending

  function new(kfec_tb_env env, longint unsigned seed);
    this.env = env;
    rng = new(seed);
    long_run = $test$plusargs("long");
    load_sizes();
  endfunction

  // HELPERS
  function void load_sizes();
    string path = "dv/tests/fixtures/qpp_table.txt";
    string line;
    int fd;
    int unsigned k;
    int unsigned f1;
    int unsigned f2;
    void'($value$plusargs("qpp_table=%s", path));
    fd = $fopen(path, "r");
    if (fd == 0) kfec_tb_log::fatal($sformatf("cannot open the QPP table %s", path));
    while ($fgets(line, fd) > 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%d %d %d", k, f1, f2) == 3) turbo_ks.push_back(k);
    end
    $fclose(fd);
    if (turbo_ks.size() != 188) kfec_tb_log::fatal($sformatf("QPP table holds %0d sizes, expected 188",
                                                             turbo_ks.size()));
  endfunction

  function int unsigned k_count();
    return turbo_ks.size();
  endfunction

  function int unsigned k_at(int unsigned index);
    return turbo_ks[index];
  endfunction

  function void random_crc(output int unsigned l_tb, output bit [23:0] poly);
    case (rng.range(0, 4))
      0: begin
        l_tb = 0;
        poly = 0;
      end
      1: begin
        l_tb = 24;
        poly = KFEC_REF_CRC24A;
      end
      2: begin
        l_tb = 16;
        poly = KFEC_REF_CRC16;
      end
      3: begin
        l_tb = 24;
        poly = KFEC_REF_CRC24B;
      end
      default: begin
        l_tb = rng.range(1, 24);
        poly = 24'(rng.next()) & (24'hff_ffff >> (24 - l_tb));
      end
    endcase
  endfunction

  // An E for a block of K, from below K to past the circular buffer.
  function int unsigned random_e(int unsigned k, int unsigned limit = 0);
    int unsigned e;
    case (rng.range(0, 5))
      0: e = rng.range(1, k / 2 + 1);
      1: e = rng.range(k / 2, k + 4);
      2: e = rng.range(k + 4, 3 * k + 12);
      3: e = rng.range(3 * k, 4 * k + 100);
      default: e = rng.range(1, 3 * k + 12);
    endcase
    if (limit != 0 && e > limit) e = rng.range(1, limit);
    return (e > E_MAX) ? E_MAX : e;
  endfunction

  // One turbo block of size K with B = A + L_tb just above the next smaller table size.
  function kfec_tb_job turbo_block(int unsigned index, int unsigned e = 0, int rv = -1,
                                   int unsigned cols = 0);
    int unsigned k = k_at(index);
    int unsigned k_below = (index == 0) ? 0 : k_at(index - 1);
    int unsigned b = k - rng.range(0, (k - k_below - 1 > 63) ? 63 : k - k_below - 1);
    int unsigned l_tb;
    bit [23:0] poly;
    random_crc(l_tb, poly);
    if (l_tb >= b) begin
      l_tb = 0;
      poly = 0;
    end
    if (e == 0) e = random_e(k);
    return env.make_encode(1, b - l_tb, l_tb, poly, rng.range(1, E_MAX), e, 0,
                           (rv < 0) ? rng.range(0, 3) : rv, (cols == 0) ? rng.range(1, 32) : cols);
  endfunction

  function kfec_tb_job cc_block(int unsigned k, int unsigned e = 0);
    int unsigned l_tb;
    bit [23:0] poly;
    random_crc(l_tb, poly);
    if (l_tb >= k) begin
      l_tb = rng.range(0, k - 1);
      poly = 24'(rng.next()) & (24'hff_ffff >> (24 - l_tb));
      if (l_tb == 0) poly = 0;
    end
    if (e == 0) e = rng.range(1, 3 * k + 40);
    return env.make_encode(0, k - l_tb, l_tb, poly, rng.range(1, E_MAX), e, 0, rng.range(0, 255),
                           rng.range(1, 32));
  endfunction

  task automatic stress(bit memory = 1, bit registers = 1);
    if (memory) env.axi.cfg.set_stress(rng);
    if (registers) env.regs.set_stress();
    kfec_tb_log::info($sformatf("memory model: %s", env.axi.cfg.describe()));
  endtask

  function kfec_axi_error_event find_error(longint unsigned addr);
    foreach (env.axi.error_events[i]) if (env.axi.error_events[i].addr == addr) return env.axi.error_events[i];
    return null;
  endfunction

  // Checks ERR_ADDR and ERR_INFO of a queue against the errors the memory model injected.
  task automatic check_error_regs(int unsigned q, int unsigned kind, int unsigned sq_index);
    bit [31:0] lo;
    bit [31:0] hi;
    bit [31:0] info;
    kfec_axi_error_event hit;
    env.reg_read(queue_reg(q, Q_ERR_ADDR_LO), lo);
    env.reg_read(queue_reg(q, Q_ERR_ADDR_HI), hi);
    env.reg_read(queue_reg(q, Q_ERR_INFO), info);
    hit = find_error({hi, lo});
    kfec_tb_log::check(hit != null, $sformatf("queue %0d ERR_ADDR %h is no burst that got an error",
                                              q, {hi, lo}));
    kfec_tb_log::check(info[31] && info[10:8] == 3'(kind) && info[7:0] == 8'(sq_index),
                       $sformatf("queue %0d ERR_INFO %08h, expected valid, kind %0d, SQ index %0d",
                                 q, info, kind, sq_index));
    if (hit != null) begin
      case (kind)
        ERR_KIND_FETCH:
        kfec_tb_log::check(!hit.is_write && hit.id == RD_CLIENT_DESC, "ERR_ADDR is no descriptor read");
        ERR_KIND_READ:
        kfec_tb_log::check(!hit.is_write && hit.id != RD_CLIENT_DESC, "ERR_ADDR is no data read");
        ERR_KIND_WRITE:
        kfec_tb_log::check(hit.is_write && hit.id != WR_CLIENT_CQE, "ERR_ADDR is no data write");
        default:
        kfec_tb_log::check(hit.is_write && hit.id == WR_CLIENT_CQE, "ERR_ADDR is no completion write");
      endcase
    end
  endtask

  task automatic expect_irq_status(bit [7:0] expected, bit [7:0] mask, string what);
    env.reg_expect(REG_IRQ_STATUS, 32'(expected), 32'(mask), what);
  endtask

  // SMOKE
  task automatic test_smoke();
    kfec_tb_job job;
    env.setup(1, 2, 2);
    env.start_service();
    job = env.make_encode(1, 1000, 24, KFEC_REF_CRC24A, 0, 3 * 1024 + 12, 0, 0, 1);
    env.submit(0, job);
    env.wait_done();
    kfec_tb_log::check(job.done && job.status == KFEC_REF_STATUS_OK, "smoke job did not complete OK");
    env.stop_service();
    env.check_quiet();
  endtask

  // REGISTER MAP
  // Reset values that the interface specification fixes: the constants, no pending
  // interrupt, every queue IDLE with indices zero and PHASE 1, no error recorded, and the
  // statistics range reading zero. Ring bases, ring sizes, IRQ_ENABLE and the coalescing
  // registers have no specified reset value.
  task automatic check_reset_values();
    bit [31:0] value;
    env.reg_expect(REG_ID, ID_VALUE, '1, "ID");
    env.reg_expect(REG_VERSION, VERSION_VALUE, '1, "VERSION");
    env.reg_expect(REG_IRQ_STATUS, 0, '1, "IRQ_STATUS");
    kfec_tb_log::check(!env.vsys.irq, "irq_o high after reset");
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      env.reg_expect(queue_reg(q, Q_SQ_TAIL), 0, '1, $sformatf("queue %0d SQ_TAIL after reset", q));
      env.reg_expect(queue_reg(q, Q_SQ_HEAD), 0, '1, $sformatf("queue %0d SQ_HEAD after reset", q));
      env.reg_expect(queue_reg(q, Q_CQ_TAIL), 0, '1, $sformatf("queue %0d CQ_TAIL after reset", q));
      env.reg_expect(queue_reg(q, Q_CQ_HEAD), 0, '1, $sformatf("queue %0d CQ_HEAD after reset", q));
      env.reg_expect(queue_reg(q, Q_CTRL), 0, '1, $sformatf("queue %0d CTRL after reset", q));
      env.reg_expect(queue_reg(q, Q_STATUS), 32'h0001_0000, '1,
                     $sformatf("queue %0d STATUS after reset", q));
      env.reg_expect(queue_reg(q, Q_ERR_INFO), 0, 32'h8000_0000,
                     $sformatf("queue %0d ERR_INFO valid after reset", q));
      env.reg_read(queue_reg(q, Q_RING_SIZE), value);
      kfec_tb_log::check(value[3:0] >= 1 && value[3:0] <= 8 && value[11:8] >= 1 && value[11:8] <= 8,
                         $sformatf("queue %0d RING_SIZE %08h after reset is out of range", q, value));
      for (bit [11:0] offset = 12'h40; offset < 12'h80; offset += 4)
        check_stats_word(q, offset, "after reset");
    end
  endtask

  // A statistics word reads zero, with SLVERR at the reserved offsets 0x54 to 0x78.
  task automatic check_stats_word(int unsigned q, bit [11:0] offset, string what);
    bit [31:0] value;
    bit reserved = offset >= 12'h54 && offset <= 12'h78;
    env.reg_read(queue_reg(q, offset), value, reserved ? AXI_RESP_SLVERR : AXI_RESP_OKAY);
    kfec_tb_log::check(value == 0, $sformatf("queue %0d statistics offset %02h %s reads %08h", q,
                                             offset, what, value));
  endtask

  task automatic test_reg_map();
    bit [31:0] value;
    bit [31:0] old_value;
    bit [31:0] read_value;
    bit [1:0] read_resp;
    bit [1:0] write_resp;
    bit same_cycle;
    int unsigned same_cycle_hits = 0;
    bit [11:0] read_only[$];
    bit [11:0] unmapped[$];
    int unsigned bad_sizes[4] = '{0, 9, 12, 15};
    bit [11:0] ring_regs[5] = '{Q_SQ_BASE_LO, Q_SQ_BASE_HI, Q_CQ_BASE_LO, Q_CQ_BASE_HI, Q_RING_SIZE};
    bit [3:0] strobes[5] = '{4'b0000, 4'b0001, 4'b0111, 4'b1110, 4'b1000};
    bit [11:0] logmap_regs[4] = '{12'h020, 12'h024, 12'h028, 12'h02c};
    bit [31:0] logmap_reset = 32'h0100_0253;
    bit [31:0] logmap_mask = 32'h03ff_ffff;

    // RESET VALUES
    check_reset_values();
    foreach (logmap_regs[i])
      env.reg_expect(logmap_regs[i], logmap_reset, '1, $sformatf("LOGMAP%0d after reset", i));

    // READ-WRITE FIELDS
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      struct {
        bit [11:0] offset;
        bit [31:0] mask;
      } fields[$];
      fields.push_back('{Q_SQ_BASE_LO, 32'hffff_ffc0});
      fields.push_back('{Q_SQ_BASE_HI, 32'hffff_ffff});
      fields.push_back('{Q_CQ_BASE_LO, 32'hffff_fff0});
      fields.push_back('{Q_CQ_BASE_HI, 32'hffff_ffff});
      fields.push_back('{Q_COAL_COUNT, 32'h0000_00ff});
      fields.push_back('{Q_COAL_TIMER, 32'h00ff_ffff});
      foreach (fields[i]) begin
        repeat (2) begin
          value = rng.word32();
          env.reg_write(queue_reg(q, fields[i].offset), value);
          env.reg_expect(queue_reg(q, fields[i].offset), value & fields[i].mask, '1,
                         $sformatf("queue %0d offset %02h read back", q, fields[i].offset));
        end
      end
      for (int unsigned sq_log2 = 1; sq_log2 <= 8; sq_log2++) begin
        int unsigned cq_log2 = rng.range(1, 8);
        env.reg_write(queue_reg(q, Q_RING_SIZE), {20'h0, 4'(cq_log2), 4'h0, 4'(sq_log2)});
        env.reg_expect(queue_reg(q, Q_RING_SIZE), {20'h0, 4'(cq_log2), 4'h0, 4'(sq_log2)}, 32'h0f0f,
                       "RING_SIZE read back");
      end

      // Out-of-range ring sizes are refused.
      env.reg_read(queue_reg(q, Q_RING_SIZE), old_value);
      foreach (bad_sizes[i]) begin
        int unsigned bad = bad_sizes[i];
        env.reg_write(queue_reg(q, Q_RING_SIZE), {20'h0, 4'h4, 4'h0, 4'(bad)}, AXI_RESP_SLVERR);
        env.reg_write(queue_reg(q, Q_RING_SIZE), {20'h0, 4'(bad), 4'h0, 4'h4}, AXI_RESP_SLVERR);
      end
      env.reg_expect(queue_reg(q, Q_RING_SIZE), old_value, '1, "RING_SIZE after refused writes");

      // Index registers keep only the ring's index bits, and a ring write clears them.
      env.reg_write(queue_reg(q, Q_RING_SIZE), 32'h0000_0403);
      env.reg_write(queue_reg(q, Q_SQ_TAIL), 32'h0000_00f5);
      env.reg_write(queue_reg(q, Q_CQ_HEAD), 32'h0000_00e3);
      env.reg_expect(queue_reg(q, Q_SQ_TAIL), 32'h5, 32'hff, "SQ_TAIL keeps only its index bits");
      env.reg_expect(queue_reg(q, Q_CQ_HEAD), 32'h3, 32'hff, "CQ_HEAD keeps only its index bits");
      env.reg_write(queue_reg(q, Q_SQ_BASE_HI), rng.word32());
      env.reg_expect(queue_reg(q, Q_SQ_TAIL), 0, '1, "SQ_TAIL cleared by a ring write");
      env.reg_expect(queue_reg(q, Q_CQ_HEAD), 0, '1, "CQ_HEAD cleared by a ring write");
      env.reg_expect(queue_reg(q, Q_STATUS), 32'h0001_0000, '1, "STATUS after a ring write");

      // CTRL: ABORT reads zero; ENABLE is refused outside IDLE and ENABLED only.
      env.reg_write(queue_reg(q, Q_CTRL), 32'h1);
      env.reg_expect(queue_reg(q, Q_CTRL), 32'h1, 32'h3, "CTRL with ENABLE");
      env.reg_expect(queue_reg(q, Q_STATUS), 32'h1, 32'h3, "STATE ENABLED");
      env.reg_write(queue_reg(q, Q_CTRL), 32'h1);
      env.reg_expect(queue_reg(q, Q_STATUS), 32'h1, 32'h3, "STATE ENABLED after a second enable");

      // Ring registers are refused outside IDLE.
      foreach (ring_regs[i]) begin
        bit [11:0] offset = ring_regs[i];
        env.reg_read(queue_reg(q, offset), old_value);
        env.reg_write(queue_reg(q, offset), ~old_value, AXI_RESP_SLVERR);
        env.reg_expect(queue_reg(q, offset), old_value, '1, "ring register written while ENABLED");
      end
      env.reg_write(queue_reg(q, Q_CTRL), 32'h0);
      env.wait_state(q, QUEUE_IDLE, 1000);
      env.reg_write(queue_reg(q, Q_CTRL), 32'h1);
      env.reg_write(queue_reg(q, Q_CTRL), 32'h2);
      env.wait_state(q, QUEUE_IDLE, 1000);
      env.reg_expect(queue_reg(q, Q_CTRL), 32'h0, 32'h3, "CTRL after abort of an empty queue");
      env.reg_write(queue_reg(q, Q_SQ_BASE_LO), 32'h0);
      env.reg_write(queue_reg(q, Q_COAL_COUNT), 32'h0);
      env.reg_write(queue_reg(q, Q_COAL_TIMER), 32'h0);
    end

    // IRQ_ENABLE and IRQ_STATUS
    repeat (3) begin
      value = rng.word32();
      env.reg_write(REG_IRQ_ENABLE, value);
      env.reg_expect(REG_IRQ_ENABLE, value & 32'hff, '1, "IRQ_ENABLE read back");
    end
    env.reg_write(REG_IRQ_STATUS, 32'hffff_ffff);
    env.reg_expect(REG_IRQ_STATUS, 0, '1, "IRQ_STATUS after writing ones");

    // LOG-MAP TABLES
    repeat (3) begin
      bit [31:0] values[4];
      foreach (logmap_regs[i]) begin
        values[i] = rng.word32();
        env.reg_write(logmap_regs[i], values[i]);
      end
      foreach (logmap_regs[i])
        env.reg_expect(logmap_regs[i], values[i] & logmap_mask, '1,
                       $sformatf("LOGMAP%0d read back", i));
    end

    // READ-ONLY REGISTERS
    read_only = '{REG_ID, REG_VERSION};
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      read_only.push_back(queue_reg(q, Q_SQ_HEAD));
      read_only.push_back(queue_reg(q, Q_CQ_TAIL));
      read_only.push_back(queue_reg(q, Q_STATUS));
      read_only.push_back(queue_reg(q, Q_ERR_ADDR_LO));
      read_only.push_back(queue_reg(q, Q_ERR_ADDR_HI));
      read_only.push_back(queue_reg(q, Q_ERR_INFO));
    end
    foreach (read_only[i]) begin
      env.reg_read(read_only[i], old_value);
      env.reg_write(read_only[i], ~old_value, AXI_RESP_SLVERR);
      env.reg_expect(read_only[i], old_value, '1, "read-only register after a write");
    end

    // STATISTICS RANGE READS ZERO
    for (int unsigned q = 0; q < NUM_QUEUES; q++)
      for (bit [11:0] offset = 12'h40; offset < 12'h80; offset += 4)
        check_stats_word(q, offset, "before any job");

    // UNMAPPED ADDRESSES
    unmapped = '{12'h008, 12'h00c, 12'h018, 12'h01c, 12'h030, 12'h0fc, 12'h300, 12'h304, 12'h7fc,
                 12'hffc};
    repeat (8) unmapped.push_back(12'h300 + 12'(4 * rng.range(0, 12'h33f)));
    foreach (unmapped[i]) begin
      env.reg_read(unmapped[i], value, AXI_RESP_SLVERR);
      kfec_tb_log::check(value == 0, $sformatf("unmapped %03h reads %08h", unmapped[i], value));
      env.reg_write(unmapped[i], rng.word32(), AXI_RESP_SLVERR);
    end

    // PARTIAL STROBES
    foreach (strobes[i]) begin
      bit [3:0] strb = strobes[i];
      env.reg_read(queue_reg(1, Q_COAL_TIMER), old_value);
      env.reg_write(queue_reg(1, Q_COAL_TIMER), ~old_value, AXI_RESP_SLVERR, strb);
      env.reg_expect(queue_reg(1, Q_COAL_TIMER), old_value, '1, "COAL_TIMER after a partial strobe");
      env.reg_read(REG_IRQ_ENABLE, old_value);
      env.reg_write(REG_IRQ_ENABLE, ~old_value, AXI_RESP_SLVERR, strb);
      env.reg_expect(REG_IRQ_ENABLE, old_value, '1, "IRQ_ENABLE after a partial strobe");
      env.reg_read(logmap_regs[i % 4], old_value);
      env.reg_write(logmap_regs[i % 4], ~old_value, AXI_RESP_SLVERR, strb);
      env.reg_expect(logmap_regs[i % 4], old_value, '1, "LOGMAP after a partial strobe");
    end

    // READ AND WRITE IN ONE CYCLE
    repeat (8) begin
      bit [11:0] addr = rng.chance(50) ? REG_IRQ_ENABLE : queue_reg(rng.range(0, 3), Q_COAL_TIMER);
      bit [31:0] mask = (addr == REG_IRQ_ENABLE) ? 32'hff : 32'hff_ffff;
      value = rng.word32();
      env.reg_read(addr, old_value);
      env.regs.read_write_together(addr, addr, value, read_value, read_resp, write_resp, same_cycle);
      kfec_tb_log::check(read_resp == AXI_RESP_OKAY && write_resp == AXI_RESP_OKAY,
                         "simultaneous read and write responses");
      if (same_cycle) begin
        same_cycle_hits++;
        kfec_tb_log::check(read_value == old_value,
                           $sformatf("read accepted with a write to %03h returns %08h, expected the old %08h",
                                     addr, read_value, old_value));
      end
      env.reg_expect(addr, value & mask, '1, "value after the simultaneous write");
    end
    kfec_tb_log::info($sformatf("read and write accepted in one cycle %0d of 8 times",
                                same_cycle_hits));
    env.reg_write(REG_IRQ_ENABLE, 0);
    for (int q = 0; q < NUM_QUEUES; q++) env.reg_write(queue_reg(q, Q_COAL_TIMER), 0);
    foreach (logmap_regs[i]) env.reg_write(logmap_regs[i], logmap_reset);

    // The block still works after all of this.
    env.setup(2, 3, 3);
    env.start_service();
    env.submit(1, cc_block(rng.range(16, 512)));
    env.submit(0, turbo_block(rng.range(0, k_count() - 1)));
    env.wait_done();
    env.stop_service();
    env.check_quiet();
  endtask

  // TURBO ENCODE
  task automatic test_turbo_k_sweep();
    env.setup(4, 4, 4);
    stress(1, 0);
    env.start_service();
    repeat (long_run ? 3 : 1) begin
      for (int unsigned i = 0; i < k_count(); i++) begin
        int unsigned k = k_at(i);
        int unsigned e = random_e(k, long_run ? 0 : 3 * k + 12);
        env.submit(rng.range(0, 3), turbo_block(i, e));
      end
    end
    env.wait_done();
    env.stop_service();
    env.check_quiet();
  endtask

  task automatic test_turbo_random();
    int unsigned count = long_run ? 400 : 30;
    int unsigned max_bits = long_run ? 16 * 6144 : 14000;
    env.setup(4, rng.range(2, 5), rng.range(2, 5));
    stress();
    env.start_service(rng.chance(50));
    repeat (count) env.submit(rng.range(0, 3), env.random_encode(1, max_bits));
    env.wait_done();
    env.stop_service();
    env.check_quiet();
  endtask

  task automatic test_turbo_rv3_short();
    env.setup(2, 3, 3);
    stress(1, 0);
    env.start_service();
    for (int unsigned n = 0; n < (long_run ? 100 : 16); n++) begin
      int unsigned index = rng.range(0, k_count() - 1);
      int unsigned k = k_at(index);
      env.submit(rng.range(0, 1), turbo_block(index, rng.range(1, k - 1), 3));
    end
    // Two blocks, both short, rv 3
    repeat (2) begin
      kfec_ref_desc d = kfec_ref_desc_builder::build(KFEC_REF_OP_TURBO_ENC, rng.range(6200, 9000),
                                                     24, KFEC_REF_CRC24A, 0, 0, 0, 3, 7, 0, 1, 0, 0, 0);
      d.e_switch = 1;
      d.e0 = rng.range(1, d.k_minus == 0 ? d.k_plus - 1 : d.k_minus - 1);
      d.e1 = rng.range(1, d.k_plus - 1);
      env.submit(0, env.prepare(d));
    end
    env.wait_done();
    env.stop_service();
    env.check_quiet();
  endtask

  task automatic test_turbo_filler();
    int unsigned done_single = 0;
    int unsigned done_multi = 0;
    env.setup(2, 3, 3);
    stress(1, 0);
    env.start_service();
    // One block with F up to 63
    while (done_single < (long_run ? 60 : 10)) begin
      int unsigned index = rng.range(1, k_count() - 1);
      int unsigned k = k_at(index);
      int unsigned gap = k - k_at(index - 1);
      int unsigned f = rng.range(1, gap - 1 > 63 ? 63 : gap - 1);
      kfec_ref_desc d = kfec_ref_desc_builder::build(KFEC_REF_OP_TURBO_ENC, k - f - 24, 24,
                                                     KFEC_REF_CRC24A, 0, random_e(k), 0,
                                                     rng.range(0, 3), rng.range(1, 32), 0, 1, 0, 0, 0);
      if (d.filler == 0 || d.c != 1) continue;
      env.submit(rng.range(0, 1), env.prepare(d));
      done_single++;
    end
    // Several blocks, segmentation gives filler in block 0
    while (done_multi < (long_run ? 12 : 3)) begin
      int unsigned a = rng.range(6200, long_run ? 40000 : 13000);
      kfec_ref_desc d = kfec_ref_desc_builder::build(KFEC_REF_OP_TURBO_ENC, a, 24, KFEC_REF_CRC24A,
                                                     0, 0, 0, rng.range(0, 3), rng.range(1, 32), 0,
                                                     1, 0, 0, 0);
      if (d.filler == 0) continue;
      d.e_switch = rng.range(0, d.c);
      d.e0 = random_e(d.k_plus, 3 * d.k_plus + 12);
      d.e1 = random_e(d.k_plus, 3 * d.k_plus + 12);
      env.submit(rng.range(0, 1), env.prepare(d));
      done_multi++;
    end
    // The largest filler: one block of K = 6144 holding 6081 bits
    begin
      kfec_ref_desc d = kfec_ref_desc_builder::build(KFEC_REF_OP_TURBO_ENC, 6081 - 16, 16,
                                                     KFEC_REF_CRC16, 0, 6200, 0, 0, 32, 0, 1, 0, 0, 0);
      d.filler = 63;
      d.k_plus = 6144;
      kfec_ref_desc_builder::lookup(6144, d.f1_plus, d.f2_plus);
      env.submit(0, env.prepare(d));
    end
    env.wait_done();
    env.stop_service();
    env.check_quiet();
  endtask

  task automatic test_turbo_e_large();
    int unsigned ks[$] = '{40, 48, 512, 1024, 6144};
    env.setup(2, 3, 3);
    stress(1, 0);
    env.start_service();
    foreach (ks[i]) begin
      int unsigned index = 0;
      int unsigned d_len = ks[i] + 4;
      int unsigned buffer = 3 * 32 * ((d_len + 31) / 32);
      while (k_at(index) != ks[i]) index++;
      env.submit(rng.range(0, 1), turbo_block(index, rng.range(buffer + 1, 2 * buffer + 50)));
      env.submit(rng.range(0, 1), turbo_block(index, E_MAX));
    end
    env.wait_done();
    env.stop_service();
    env.check_quiet();
  endtask

  // CONVOLUTIONAL ENCODE
  task automatic test_cc_sweep();
    int unsigned ks[$];
    for (int unsigned k = 16; k <= 512; k++)
      if (long_run || k <= 48 || k % 13 == 0 || k == 511 || k == 512) ks.push_back(k);
    env.setup(4, 4, 4);
    stress(1, 0);
    env.start_service();
    foreach (ks[i]) env.submit(rng.range(0, 3), cc_block(ks[i]));
    env.wait_done();
    env.stop_service();
    env.check_quiet();
  endtask

  task automatic test_cc_random();
    env.setup(4, rng.range(1, 4), rng.range(1, 4));
    stress();
    env.start_service(rng.chance(50));
    repeat (long_run ? 500 : 60) env.submit(rng.range(0, 3), env.random_encode(0));
    env.wait_done();
    env.stop_service();
    env.check_quiet();
  endtask

  // RINGS
  task automatic test_ring_wrap();
    int unsigned shapes[$][2] = '{'{1, 1}, '{1, 3}, '{3, 1}, '{2, 2}, '{3, 3}};
    stress();
    foreach (shapes[s]) begin
      int unsigned sq_log2 = shapes[s][0];
      int unsigned cq_log2 = shapes[s][1];
      int unsigned count = 3 * (1 << (sq_log2 > cq_log2 ? sq_log2 : cq_log2)) + rng.range(1, 5);
      kfec_tb_log::info($sformatf("ring shape SQ 2^%0d CQ 2^%0d, %0d jobs", sq_log2, cq_log2, count));
      for (int unsigned q = 0; q < 2; q++) begin
        env.configure_queue(q, sq_log2, cq_log2);
        env.enable_queue(q);
      end
      env.start_service(rng.chance(50));
      for (int unsigned n = 0; n < count; n++) begin
        kfec_tb_job job = rng.chance(50) ? cc_block(rng.range(16, 100), rng.range(1, 300))
                                         : turbo_block(rng.range(0, 20), rng.range(1, 300));
        // Doorbells are sometimes batched.
        env.submit(rng.range(0, 1), job, rng.chance(70));
        if (rng.chance(30)) env.doorbell(0);
        if (rng.chance(30)) env.doorbell(1);
      end
      env.doorbell(0);
      env.doorbell(1);
      env.wait_done();
      env.stop_service();
      env.check_quiet();
      for (int unsigned q = 0; q < 2; q++) begin
        env.reg_write(queue_reg(q, Q_CTRL), 0);
        env.wait_state(q, QUEUE_IDLE);
      end
    end
  endtask

  task automatic test_cq_full();
    kfec_tb_queue sq;
    int unsigned state;
    int unsigned in_flight;
    int unsigned dropped;
    bit phase;
    bit [31:0] value;
    env.configure_queue(0, 4, 2);
    env.enable_queue(0);
    sq = env.queues[0];
    sq.consume = 0;
    stress(1, 0);
    env.start_service();
    repeat (10) env.submit(0, cc_block(rng.range(16, 64), rng.range(8, 200)));
    env.cycles(20000);

    // A CQ of four entries holds three.
    kfec_tb_log::check(sq.completions == 3, $sformatf("%0d completions with a full CQ of 4, expected 3",
                                                      sq.completions));
    env.reg_expect(queue_reg(0, Q_CQ_TAIL), 3, 32'hff, "CQ_TAIL with the CQ full");
    env.reg_expect(queue_reg(0, Q_SQ_HEAD), 3, 32'hff, "SQ_HEAD with the CQ full");
    env.queue_status(0, state, in_flight, dropped, phase);
    kfec_tb_log::check(in_flight == 0, $sformatf("%0d jobs in flight with no CQ credit", in_flight));

    // Releasing two entries lets exactly two more through.
    env.release_cq(0, 2);
    env.cycles(20000);
    kfec_tb_log::check(sq.completions == 5, $sformatf("%0d completions after releasing two, expected 5",
                                                      sq.completions));
    env.reg_expect(queue_reg(0, Q_SQ_HEAD), 5, 32'hff, "SQ_HEAD after releasing two entries");

    sq.consume = 1;
    env.release_cq(0);
    env.wait_done();
    env.stop_service();
    env.check_quiet();
  endtask

  // PRIORITY
  task automatic test_priority();
    int unsigned order[$];
    int unsigned in_flight;
    int unsigned state;
    int unsigned dropped;
    bit phase;
    env.setup(4, 4, 4);
    env.axi.frozen = 1;
    env.start_service();
    repeat (4) env.submit(0, turbo_block(rng.range(0, 40), rng.range(1, 400)));
    env.cycles(200);
    env.queue_status(0, state, in_flight, dropped, phase);
    kfec_tb_log::check(in_flight >= 1, "no job of queue 0 dispatched");
    kfec_tb_log::info($sformatf("queue 0 has %0d jobs in flight with the memory stopped", in_flight));
    for (int q = 3; q >= 0; q--)
      repeat (3) env.submit(q, cc_block(rng.range(16, 128), rng.range(1, 300)));
    env.cycles(200);
    for (int unsigned q = 1; q < 4; q++) begin
      env.reg_expect(queue_reg(q, Q_SQ_HEAD), 0, 32'hff, "SQ_HEAD with every tag taken");
      env.queue_status(q, state, in_flight, dropped, phase);
      kfec_tb_log::check(in_flight == 0, $sformatf("queue %0d has %0d jobs in flight with no free tag",
                                                   q, in_flight));
    end
    env.axi.frozen = 0;
    env.wait_done();
    env.stop_service();
    env.check_quiet();

    // Descriptor fetch order: queue 0 first, then 1, 2 and 3.
    foreach (env.axi.desc_fetch_addrs[i]) begin
      for (int unsigned q = 0; q < 4; q++) begin
        kfec_tb_queue sq = env.queues[q];
        if (env.axi.desc_fetch_addrs[i] >= sq.sq_base && env.axi.desc_fetch_addrs[i] < sq.sq_base + 64 * sq.sq_size())
          order.push_back(q);
      end
    end
    kfec_tb_log::check(order.size() == 16, $sformatf("%0d descriptor fetches, expected 16", order.size()));
    for (int i = 1; i < order.size(); i++)
      kfec_tb_log::check(order[i] >= order[i-1],
                         $sformatf("descriptor fetch %0d from queue %0d after one from queue %0d",
                                   i, order[i], order[i-1]));
  endtask

  // DESCRIPTOR ERRORS
  task automatic test_desc_errors();
    bit [31:0] value;
    int unsigned repeats = long_run ? 8 : 2;
    int unsigned short_crcs[4] = '{0, 8, 16, 23};
    int unsigned odd_ks[4] = '{43, 17, 511, 99};
    env.setup(2, 4, 4);
    stress(1, 0);
    env.start_service();
    for (int check = CHECK_OPCODE; check <= CHECK_CC_COMBINE; check++) begin
      repeat (repeats) begin
        kfec_ref_desc d = kfec_ref_desc_builder::random_invalid(kfec_ref_check_e'(check));
        kfec_ref_check_e verdict = d.validate();
        kfec_ref_check_e wanted = kfec_ref_check_e'(check);
        kfec_tb_job job;
        if (verdict != wanted)
          kfec_tb_log::info($sformatf("randomiser gave %s for %s", verdict.name(), wanted.name()));
        if (verdict == CHECK_PASS) continue;
        job = env.prepare(d);
        env.submit(rng.range(0, 1), job);
        // A valid job between the bad ones must not be disturbed.
        if (rng.chance(30)) env.submit(rng.range(0, 1), rng.chance(50) ? cc_block(rng.range(16, 512))
                                                                       : turbo_block(rng.range(0, 60)));
      end
    end

    // Totals add up but block 0 cannot hold its filler and CRC.
    begin
      kfec_ref_desc d = kfec_ref_desc_builder::build(KFEC_REF_OP_TURBO_ENC, 8, 0, 0, 0, 200, 0, 0, 1,
                                                     0, 1, 0, 0, 0);
      d.c = 2;
      d.c_minus = 0;
      d.k_plus = 40;
      kfec_ref_desc_builder::lookup(40, d.f1_plus, d.f2_plus);
      d.filler = 24;
      env.submit(0, env.prepare(d));
      d = kfec_ref_desc_builder::build(KFEC_REF_OP_TURBO_ENC, 12240 - 24, 24, KFEC_REF_CRC24A, 0,
                                       300, 0, 0, 1, 0, 1, 0, 0, 0);
      d.c = 3;
      d.c_minus = 1;
      d.k_minus = 40;
      kfec_ref_desc_builder::lookup(40, d.f1_minus, d.f2_minus);
      d.k_plus = 6144;
      kfec_ref_desc_builder::lookup(6144, d.f1_plus, d.f2_plus);
      d.filler = 16;
      kfec_tb_log::check(d.validate() == CHECK_FIRST_BLOCK, "short first block is no first-block failure");
      env.submit(1, env.prepare(d));
    end

    // CRC early termination with no or a short CRC on one block.
    foreach (short_crcs[i]) begin
      int unsigned l_tb = short_crcs[i];
      kfec_ref_desc d = kfec_ref_desc_builder::build(KFEC_REF_OP_TURBO_DEC, 500, l_tb,
                                                     24'h00009b & (24'hff_ffff >> (24 - l_tb)), 0,
                                                     1600, 0, 0, 1, 32'h2, 4, 0, 0, 0);
      if (l_tb == 0) d.tb_crc_poly = 0;
      kfec_tb_log::check(d.validate() == CHECK_ET_CRC, "short CRC is no CRC early-termination failure");
      env.submit(0, env.prepare(d));
    end

    // A convolutional block of any length is valid.
    foreach (odd_ks[i]) begin
      int unsigned k = odd_ks[i];
      env.submit(1, env.make_encode(0, k - 16, 16, KFEC_REF_CRC16, 0, rng.range(k, 3 * k), 0, 0,
                                    rng.range(1, 32)));
    end
    env.wait_done();
    env.stop_service();
    env.check_quiet();

    // Errors signal at once on both queues.
    env.reg_read(REG_IRQ_STATUS, value);
    kfec_tb_log::check(value[4] && value[5] && value[0] && value[1],
                       $sformatf("IRQ_STATUS %08h after descriptor errors on queues 0 and 1", value));
  endtask

  // BUS ERRORS
  task automatic run_bus_error(int unsigned kind, bit [1:0] resp);
    kfec_tb_job jobs[$];
    kfec_tb_job target;
    int unsigned target_index = rng.range(1, 3);
    bit [31:0] value;
    env.setup(2, 4, 4);
    stress(1, 0);
    env.start_service();
    for (int unsigned n = 0; n < 6; n++) begin
      kfec_tb_job job = turbo_block(rng.range(0, 80), rng.range(200, 2000));
      jobs.push_back(job);
    end
    target = jobs[target_index];
    case (kind)
      ERR_KIND_FETCH: begin
        kfec_tb_queue sq = env.queues[0];
        longint unsigned slot = sq.sq_base + 64 * ((sq.sq_tail + target_index) & (sq.sq_size() - 1));
        env.axi.inject(slot, slot + 64, 1, 0, resp,
                                                            RD_CLIENT_DESC, 1);
        target.expect_fetch_error = 1;
      end
      ERR_KIND_READ: begin
        env.axi.inject(
            target.input_addr + target.input_len / 2, target.input_addr + target.input_len / 2 + 1,
            1, 0, resp, RD_CLIENT_TB);
        target.expect_bus_error = 1;
      end
      default: begin
        env.axi.inject(
            target.output_addr + target.output_len / 2,
            target.output_addr + target.output_len / 2 + 1, 0, 1, resp, WR_CLIENT_CODED);
        target.expect_bus_error = 1;
      end
    endcase
    foreach (jobs[i]) env.submit(0, jobs[i]);
    // Traffic on the other queue carries on.
    repeat (4) env.submit(1, cc_block(rng.range(16, 512)));
    env.wait_done();
    env.stop_service();
    env.check_quiet();
    kfec_tb_log::check(target.done && target.status == KFEC_REF_STATUS_BUS_ERROR,
                       $sformatf("target %s %s, expected BUS_ERROR", target.describe(),
                                 target.done ? {"completed ", status_name(target.status)}
                                             : "did not complete"));
    check_error_regs(0, kind, target.sq_index);
    env.reg_read(REG_IRQ_STATUS, value);
    kfec_tb_log::check(value[4] && !value[5], $sformatf("IRQ_STATUS %08h after a bus error on queue 0",
                                                        value));
    env.reg_read(queue_reg(1, Q_ERR_INFO), value);
    kfec_tb_log::check(!value[31], "ERR_INFO valid on a queue without errors");
  endtask

  task automatic test_bus_err_fetch();
    run_bus_error(ERR_KIND_FETCH, rng.chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR);
  endtask

  task automatic test_bus_err_read();
    run_bus_error(ERR_KIND_READ, rng.chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR);
  endtask

  task automatic test_bus_err_write();
    run_bus_error(ERR_KIND_WRITE, rng.chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR);
  endtask

  task automatic test_bus_err_cqe();
    kfec_tb_queue sq;
    kfec_tb_job first;
    int unsigned state;
    int unsigned in_flight;
    int unsigned dropped;
    int unsigned completed;
    int unsigned dispatched;
    bit phase;
    bit [31:0] value;
    longint unsigned slot;
    env.setup(2, 4, 4);
    sq = env.queues[1];
    stress(1, 0);
    env.start_service();

    // The completion of queue 1's third job cannot be written.
    slot = sq.cq_base + 16 * 2;
    env.axi.inject(slot, slot + 16, 0, 1, AXI_RESP_SLVERR,
                                                        WR_CLIENT_CQE, 1);
    // Later jobs are long, so that some are in flight when the completion fails.
    for (int unsigned n = 0; n < 8; n++) begin
      kfec_tb_job job = (n < 3) ? cc_block(rng.range(16, 200), rng.range(50, 600))
                                : turbo_block(rng.range(150, k_count() - 1), rng.range(8000, 16000));
      if (n >= 2) job.may_drop = 1;
      env.submit(1, job, n == 7);
    end
    env.wait_state(1, QUEUE_ERROR);
    repeat (6) env.submit(0, turbo_block(rng.range(0, 60), rng.range(100, 1000)));
    env.cycles(2000);
    env.drain(1);
    completed = sq.completions;
    kfec_tb_log::check(completed == 2, $sformatf("queue 1 wrote %0d completions old_value the failing one",
                                                 completed));
    check_error_regs(1, ERR_KIND_CQE, 2);
    env.reg_read(REG_IRQ_STATUS, value);
    kfec_tb_log::check(value[5], $sformatf("IRQ_STATUS %08h: no Q_ERROR for queue 1", value));

    // ENABLE is refused in ERROR; disabling drains the queue.
    env.reg_write(queue_reg(1, Q_CTRL), 32'h1, AXI_RESP_SLVERR);
    env.reg_write(queue_reg(1, Q_CTRL), 32'h0);
    env.wait_state(1, QUEUE_IDLE);
    env.refresh_sq_head(1);
    dispatched = sq.sq_head_seen;
    env.queue_status(1, state, in_flight, dropped, phase);
    kfec_tb_log::check(dispatched >= 3, $sformatf("queue 1 SQ_HEAD %0d after the failed completion",
                                                  dispatched));
    kfec_tb_log::check(dropped >= 1, "no in-flight job was dropped after the failed completion");
    kfec_tb_log::check(dropped == dispatched - completed - 1,
                       $sformatf("queue 1 DROPPED %0d, expected %0d (SQ_HEAD %0d, %0d written)",
                                 dropped, dispatched - completed - 1, dispatched, completed));
    kfec_tb_log::check(in_flight == 0, "jobs in flight in IDLE");
    foreach (sq.pending[i]) env.retire(sq.pending[i]);
    sq.pending.delete();

    // The other queue finished normally.
    env.wait_done();

    // A new ring brings queue 1 back.
    env.axi.clear_error_regions();
    env.configure_queue(1, 3, 3);
    env.enable_queue(1);
    env.reg_expect(queue_reg(1, Q_STATUS), 32'h0001_0001, 32'h0001_ff03, "queue 1 after a new ring");
    repeat (5) env.submit(1, cc_block(rng.range(16, 200)));
    env.wait_done();
    env.stop_service();
    env.check_quiet();
  endtask

  // ABORT
  task automatic test_abort();
    kfec_tb_queue sq;
    int group;
    int unsigned state;
    int unsigned in_flight;
    int unsigned dropped;
    bit phase;
    int unsigned heavy = long_run ? 24 : 10;
    env.setup(3, 4, 4);
    sq = env.queues[1];
    stress(1, 0);
    env.start_service(rng.chance(50));
    for (int unsigned n = 0; n < heavy; n++) begin
      env.submit(1, turbo_block(rng.range(100, k_count() - 1), rng.range(1000, 6000)));
      if (n % 3 == 0) env.submit(0, cc_block(rng.range(16, 512)));
      if (n % 3 == 1) env.submit(2, turbo_block(rng.range(0, 100)));
    end
    while (sq.completions < 2) env.cycles(64);
    group = env.abort_groups++;
    foreach (sq.pending[i]) begin
      sq.pending[i].may_abort = 1;
      sq.pending[i].abort_group = group;
    end
    env.queue_status(1, state, in_flight, dropped, phase);
    env.reg_write(queue_reg(1, Q_CTRL), 32'h2);
    env.wait_state(1, QUEUE_IDLE);
    env.refresh_sq_head(1);
    env.drain(1);
    // Jobs not dispatched stay in the SQ and must run normally later. A dispatched job
    // without a completion is reported once and dropped, so that later entries still match.
    for (int i = sq.pending.size() - 1; i >= 0; i--) begin
      kfec_tb_job job = sq.pending[i];
      int unsigned position = (job.sq_index - sq.sq_head_seen) & (sq.sq_size() - 1);
      if (position >= sq.sq_used()) begin
        kfec_tb_log::error($sformatf("%s dispatched but not completed when the queue reached IDLE after the abort",
                                     job.describe()));
        env.retire(job);
        sq.pending.delete(i);
      end else begin
        job.may_abort = 0;
      end
    end
    kfec_tb_log::info($sformatf("abort with %0d in flight: %0d ABORTED, %0d OK, %0d left in the SQ",
                                in_flight, sq.statuses[KFEC_REF_STATUS_ABORTED],
                                sq.statuses[KFEC_REF_STATUS_OK], sq.pending.size()));
    // Only the job writing its completion, and one finishing before the abort lands, may
    // escape it.
    if (in_flight >= 3)
      kfec_tb_log::check(sq.statuses[KFEC_REF_STATUS_ABORTED] >= in_flight - 2,
                         $sformatf("%0d jobs in flight at the abort but %0d ABORTED", in_flight,
                                   sq.statuses[KFEC_REF_STATUS_ABORTED]));
    env.enable_queue(1);

    // A graceful disable lets in-flight jobs finish normally.
    repeat (4) env.submit(1, turbo_block(rng.range(0, 100)));
    env.cycles(rng.range(100, 2000));
    env.reg_write(queue_reg(1, Q_CTRL), 32'h0);
    env.wait_state(1, QUEUE_IDLE);
    env.enable_queue(1);
    env.doorbell(1);
    env.wait_done();
    env.stop_service();
    env.check_quiet();
  endtask

  // ABORT DURING A CONVOLUTIONAL ENCODE
  // Each trial first times a convolutional job alone, then aborts its queue at a random
  // cycle of that span while a twin runs, so that the abort lands anywhere from the gather
  // through the encode and its hand-over to the rate matching. The jobs that follow on both
  // queues must still be bit-exact.
  task automatic test_tx_abort_cc();
    kfec_tb_queue sq;
    int unsigned trials = long_run ? 600 : 200;
    int unsigned aborted = 0;
    env.setup(2, 3, 3);
    sq = env.queues[0];
    env.start_service();
    for (int unsigned trial = 0; trial < trials; trial++) begin
      int unsigned k = rng.range(16, 512);
      int unsigned e = rng.range(1, 3 * k);
      kfec_tb_job probe = cc_block(k, e);
      kfec_tb_job victim = cc_block(k, e);
      longint unsigned start;
      longint unsigned span;
      int group;

      // SPAN OF ONE JOB
      env.submit(0, probe);
      start = env.now();
      env.wait_done();
      span = probe.done_cycle - start;

      // ABORT AT A RANDOM CYCLE OF IT
      group = env.abort_groups++;
      victim.may_abort = 1;
      victim.abort_group = group;
      env.submit(0, victim);
      env.cycles(rng.range(0, int'(span)));
      env.reg_write(queue_reg(0, Q_CTRL), 32'h2);
      env.wait_state(0, QUEUE_IDLE);
      env.refresh_sq_head(0);
      env.drain(0);
      if (sq.pending.size() != 0) begin
        if (sq.sq_used() == 0) begin
          kfec_tb_log::error($sformatf("%s dispatched but not completed when the queue reached IDLE after the abort",
                                       victim.describe()));
          env.retire(victim);
          sq.pending.delete();
        end else begin
          victim.may_abort = 0;
        end
      end else if (victim.status == KFEC_REF_STATUS_ABORTED) begin
        aborted++;
      end
      env.enable_queue(0);

      // LATER JOBS
      repeat (rng.range(1, 3)) begin
        kfec_tb_job next = rng.chance(50) ? cc_block(rng.range(16, 512))
                                          : turbo_block(rng.range(0, 60), rng.range(40, 2000));
        env.submit(rng.range(0, 1), next);
      end
      env.wait_done();
    end
    kfec_tb_log::info($sformatf("%0d of %0d trials aborted the convolutional job", aborted, trials));
    kfec_tb_log::check(aborted >= trials / 4, $sformatf("only %0d of %0d trials aborted the job",
                                                        aborted, trials));
    env.stop_service();
    env.check_quiet();
  endtask

  // Ring registers are refused while aborted jobs still owe completions.
  task automatic test_ring_rewrite_draining();
    kfec_tb_queue sq;
    int unsigned state;
    int unsigned in_flight;
    int unsigned dropped;
    bit phase;
    int group;
    bit [31:0] old_value[5];
    bit [11:0] offsets[5] = '{Q_SQ_BASE_LO, Q_SQ_BASE_HI, Q_CQ_BASE_LO, Q_CQ_BASE_HI, Q_RING_SIZE};
    env.setup(2, 5, 5);
    sq = env.queues[1];
    env.start_service();
    repeat (20) env.submit(1, cc_block(rng.range(16, 64), rng.range(8, 100)));
    env.wait_done();

    env.axi.frozen = 1;
    repeat (3) env.submit(1, turbo_block(rng.range(0, 100), rng.range(100, 1000)));
    repeat (2) env.submit(0, cc_block(rng.range(16, 64)));
    env.cycles(100);
    env.queue_status(1, state, in_flight, dropped, phase);
    kfec_tb_log::check(in_flight == 3, $sformatf("queue 1 has %0d jobs in flight, expected 3", in_flight));
    group = env.abort_groups++;
    foreach (sq.pending[i]) begin
      sq.pending[i].may_abort = 1;
      sq.pending[i].expect_abort = 1;
      sq.pending[i].abort_group = group;
    end
    env.reg_write(queue_reg(1, Q_CTRL), 32'h2);
    env.queue_status(1, state, in_flight, dropped, phase);
    kfec_tb_log::check(state == QUEUE_DRAINING, $sformatf("queue 1 in state %0d after abort, expected DRAINING",
                                                          state));
    foreach (offsets[i]) env.reg_read(queue_reg(1, offsets[i]), old_value[i]);
    env.reg_write(queue_reg(1, Q_CQ_BASE_LO), 32'h0000_1000, AXI_RESP_SLVERR);
    env.reg_write(queue_reg(1, Q_CQ_BASE_HI), 32'h0000_0001, AXI_RESP_SLVERR);
    env.reg_write(queue_reg(1, Q_RING_SIZE), 32'h0000_0405, AXI_RESP_SLVERR);
    env.reg_write(queue_reg(1, Q_SQ_BASE_LO), 32'h0000_2000, AXI_RESP_SLVERR);
    env.reg_write(queue_reg(1, Q_SQ_BASE_HI), 32'h0000_0002, AXI_RESP_SLVERR);
    env.reg_write(queue_reg(1, Q_CTRL), 32'h1, AXI_RESP_SLVERR);
    env.reg_write(queue_reg(1, Q_CTRL), 32'h2);
    foreach (offsets[i]) env.reg_expect(queue_reg(1, offsets[i]), old_value[i], '1,
                                        "ring register after a refused write in DRAINING");
    env.queue_status(1, state, in_flight, dropped, phase);
    kfec_tb_log::check(state == QUEUE_DRAINING, "queue 1 left DRAINING with the memory frozen");

    // The aborted jobs complete into the old ring.
    env.axi.frozen = 0;
    env.wait_state(1, QUEUE_IDLE);
    env.wait_done();
    kfec_tb_log::check(sq.completions == 23, $sformatf("queue 1 wrote %0d completions, expected 23",
                                                       sq.completions));
    env.reg_expect(queue_reg(1, Q_CQ_TAIL), 23, 32'hff, "CQ_TAIL of the old ring");

    // Now the ring can move.
    env.configure_queue(1, 4, 4);
    env.enable_queue(1);
    repeat (3) env.submit(1, cc_block(rng.range(16, 64)));
    env.wait_done();
    env.stop_service();
    env.check_quiet();
  endtask

  // INTERRUPT COALESCING
  task automatic wait_completions(kfec_tb_queue sq, int unsigned count);
    longint unsigned start = env.now();
    while (sq.completions < count) begin
      env.drain(sq.id);
      if (env.now() - start > env.wait_limit) begin
        kfec_tb_log::error($sformatf("queue %0d: %0d completions, waiting for %0d", sq.id,
                                     sq.completions, count));
        return;
      end
      env.cycles(4);
    end
  endtask

  task automatic test_coalesce();
    kfec_tb_queue sq;
    bit [31:0] value;
    int unsigned timer;
    longint unsigned response_cycle;
    longint unsigned rise;
    env.configure_queue(0, 4, 4, 3, 0);
    env.configure_queue(1, 4, 4, 0, 0);
    env.enable_queue(0);
    env.enable_queue(1);
    env.reg_write(REG_IRQ_ENABLE, 32'hff);
    sq = env.queues[0];

    // BY COUNT
    for (int unsigned n = 1; n <= 7; n++) begin
      env.submit(0, cc_block(rng.range(16, 64), rng.range(8, 100)));
      wait_completions(sq, n);
      env.cycles(40);
      env.reg_read(REG_IRQ_STATUS, value);
      kfec_tb_log::check(value[0] == (n % 3 == 0),
                         $sformatf("after %0d completions with COAL_COUNT 3, CQ_DONE is %0d", n, value[0]));
      kfec_tb_log::check(env.vsys.irq == value[0], "irq_o does not follow IRQ_STATUS and IRQ_ENABLE");
      if (value[0]) begin
        env.reg_write(REG_IRQ_STATUS, 32'h1);
        env.cycles(2);
        kfec_tb_log::check(!env.vsys.irq, "irq_o still high after the W1C clear");
      end
    end
    // COAL_COUNT 0 acts as 1.
    for (int unsigned n = 1; n <= 2; n++) begin
      env.submit(1, cc_block(rng.range(16, 64), rng.range(8, 100)));
      wait_completions(env.queues[1], n);
      env.cycles(40);
      env.reg_read(REG_IRQ_STATUS, value);
      kfec_tb_log::check(value[1], "COAL_COUNT 0 did not signal each completion");
      env.reg_write(REG_IRQ_STATUS, 32'h2);
    end
    // A masked bit sets IRQ_STATUS but not irq_o.
    env.reg_write(REG_IRQ_ENABLE, 32'hfd);
    env.submit(1, cc_block(rng.range(16, 64), rng.range(8, 100)));
    wait_completions(env.queues[1], 3);
    env.cycles(40);
    env.reg_read(REG_IRQ_STATUS, value);
    kfec_tb_log::check(value[1] && !env.vsys.irq, "masked CQ_DONE raised irq_o or was not set");
    env.reg_write(REG_IRQ_ENABLE, 32'hff);
    env.cycles(2);
    kfec_tb_log::check(env.vsys.irq, "irq_o low after enabling a set CQ_DONE");
    env.reg_write(REG_IRQ_STATUS, 32'h2);

    // BY TIMER
    // Queue 0 still holds one counted completion, so the timer runs on queue 2 with a count
    // it never reaches.
    timer = rng.range(200, 600);
    env.configure_queue(2, 4, 4, 200, timer);
    env.enable_queue(2);
    env.axi.cqe_response_cycles.delete();
    env.irq_rise_cycles.delete();
    env.submit(2, cc_block(rng.range(16, 64), rng.range(8, 100)));
    wait_completions(env.queues[2], 1);
    response_cycle = env.axi.cqe_response_cycles[0];
    while (!env.vsys.irq && env.now() < response_cycle + timer + 100) env.cycles(1);
    kfec_tb_log::check(env.irq_rise_cycles.size() == 1, "no interrupt from the coalescing timer");
    if (env.irq_rise_cycles.size() == 1) begin
      rise = env.irq_rise_cycles[0];
      kfec_tb_log::check(rise + 4 >= response_cycle + timer && rise <= response_cycle + timer + 16,
                         $sformatf("timer interrupt %0d cycles after the completion, COAL_TIMER %0d",
                                   rise - response_cycle, timer));
    end
    env.reg_expect(REG_IRQ_STATUS, 32'h4, 32'h4, "CQ_DONE of queue 2 after the timer");
    env.reg_write(REG_IRQ_STATUS, 32'h4);

    // Two completions inside the window: the timer runs from the first.
    env.axi.cqe_response_cycles.delete();
    env.irq_rise_cycles.delete();
    env.submit(2, cc_block(16, 8), 0);
    env.submit(2, cc_block(16, 8));
    wait_completions(env.queues[2], 3);
    response_cycle = env.axi.cqe_response_cycles[0];
    while (!env.vsys.irq && env.now() < response_cycle + timer + 100) env.cycles(1);
    if (env.irq_rise_cycles.size() >= 1) begin
      rise = env.irq_rise_cycles[0];
      kfec_tb_log::check(rise + 4 >= response_cycle + timer && rise <= response_cycle + timer + 16,
                         $sformatf("timer interrupt %0d cycles after the first completion, COAL_TIMER %0d",
                                   rise - response_cycle, timer));
    end else begin
      kfec_tb_log::error("no timer interrupt for two completions");
    end
    env.reg_write(REG_IRQ_STATUS, 32'h4);

    // The count wins over a long timer, and stops it.
    env.reg_write(queue_reg(2, Q_COAL_COUNT), 2);
    env.reg_write(queue_reg(2, Q_COAL_TIMER), 3000);
    env.submit(2, cc_block(16, 8));
    wait_completions(env.queues[2], 4);
    env.submit(2, cc_block(16, 8));
    wait_completions(env.queues[2], 5);
    env.cycles(40);
    env.reg_expect(REG_IRQ_STATUS, 32'h4, 32'h4, "CQ_DONE after the count of 2");
    env.reg_write(REG_IRQ_STATUS, 32'h4);
    env.irq_rise_cycles.delete();
    env.cycles(3500);
    kfec_tb_log::check(env.irq_rise_cycles.size() == 0, "stopped timer raised an interrupt");

    // An error completion signals at once, whatever the count and timer.
    env.reg_write(queue_reg(2, Q_COAL_COUNT), 200);
    env.reg_write(queue_reg(2, Q_COAL_TIMER), 0);
    begin
      kfec_tb_job job = env.prepare(kfec_ref_desc_builder::random_invalid(CHECK_COLS));
      env.submit(2, job);
      wait_completions(env.queues[2], 6);
      env.cycles(40);
      env.reg_expect(REG_IRQ_STATUS, 32'h44, 32'h44, "CQ_DONE and Q_ERROR after a DESC_ERROR");
      kfec_tb_log::check(env.vsys.irq, "irq_o low after a DESC_ERROR");
      env.reg_write(REG_IRQ_STATUS, 32'h44);
    end
    env.release_cq(0);
    env.release_cq(1);
    env.release_cq(2);
    env.check_quiet();
  endtask

  // RESET
  // Reset lands while jobs run; the first cycle after it carries a register read and write.
  task automatic test_reset_traffic();
    int unsigned rounds = long_run ? 6 : 3;
    for (int unsigned round = 0; round < rounds; round++) begin
      bit [31:0] id_value;
      bit [1:0] id_resp;
      bit [1:0] write_resp;
      env.setup(4, rng.range(2, 4), rng.range(2, 4));
      stress();
      env.start_service(rng.chance(50));
      repeat (rng.range(6, 20))
        env.submit(rng.range(0, 3), rng.chance(50) ? cc_block(rng.range(16, 512))
                                                    : turbo_block(rng.range(0, 120)));
      env.cycles(rng.range(200, 3000));
      // Land the reset on open bursts: reads, writes, or both, by round.
      for (int unsigned waited = 0; waited < 50_000; waited++) begin
        bit reads_open = env.axi.read_outstanding != 0;
        bit writes_open = env.axi.write_outstanding != 0;
        if (round % 3 == 0 && reads_open && writes_open) break;
        if (round % 3 == 1 && writes_open) break;
        if (round % 3 == 2 && reads_open) break;
        env.cycles(1);
      end
      kfec_tb_log::check(env.axi.read_outstanding + env.axi.write_outstanding != 0,
                         "no burst open when the reset was applied");
      kfec_tb_log::info($sformatf("reset %0d with %0d jobs outstanding, %0d read and %0d write bursts open",
                                  round, env.outstanding(), env.axi.read_outstanding,
                                  env.axi.write_outstanding));
      env.regs.max_delay = 0;
      env.apply_reset(rng.range(2, 20));
      fork
        env.regs.read(REG_ID, id_value, id_resp);
        env.regs.write(REG_IRQ_ENABLE, 32'h5a, write_resp);
      join
      kfec_tb_log::check(id_resp == AXI_RESP_OKAY && id_value == ID_VALUE,
                         $sformatf("ID read in the first cycle after reset: %08h, response %0d",
                                   id_value, id_resp));
      kfec_tb_log::check(write_resp == AXI_RESP_OKAY, "write in the first cycle after reset refused");
      env.reg_expect(REG_IRQ_ENABLE, 32'h5a, '1, "IRQ_ENABLE written in the first cycle after reset");
      env.reg_write(REG_IRQ_ENABLE, 0);
      check_reset_values();
      env.axi.reset_counters();
    end
    env.setup(4, 3, 3);
    env.start_service();
    repeat (10) env.submit(rng.range(0, 3), rng.chance(50) ? cc_block(rng.range(16, 512))
                                                           : turbo_block(rng.range(0, 120)));
    env.wait_done();
    env.stop_service();
    env.check_quiet();
  endtask

  // RANDOM TRAFFIC
  task automatic test_random();
    int unsigned count = long_run ? 600 : 60;
    int unsigned num_queues = rng.range(1, 4);
    for (int unsigned q = 0; q < num_queues; q++) begin
      env.configure_queue(q, rng.range(1, 8), rng.range(1, 8), rng.range(0, 8),
                          rng.chance(50) ? 0 : rng.range(1, 2000));
      env.enable_queue(q);
    end
    stress();
    env.poll_interval = rng.range(1, 64);
    env.start_service(rng.chance(50));
    repeat (count) begin
      kfec_tb_job job;
      case (rng.range(0, 9))
        0, 1, 2: job = env.random_encode(1, 6144, 4000);
        3: job = env.random_encode(1, long_run ? 16 * 6144 : 20000, 8000);
        4, 5, 6: job = env.random_encode(0);
        7: job = cc_block(rng.range(16, 512));
        8: job = turbo_block(rng.range(0, k_count() - 1), rng.range(1, 2000));
        default: begin
          kfec_ref_check_e check = kfec_ref_check_e'(rng.range(CHECK_OPCODE, CHECK_CC_COMBINE));
          job = env.prepare(kfec_ref_desc_builder::random_invalid(check));
        end
      endcase
      env.submit(rng.range(0, num_queues - 1), job, rng.chance(80));
      if (rng.chance(20)) env.cycles(rng.range(1, 3000));
    end
    for (int unsigned q = 0; q < num_queues; q++) env.doorbell(q);
    env.wait_done();
    env.stop_service();
    env.check_quiet();
  endtask

  task automatic test_axi_stress();
    env.axi.cfg.set_stress(rng);
    env.axi.cfg.interleave = 1;
    env.axi.cfg.reorder = 1;
    env.axi.cfg.write_response_delay = 1;
    env.axi.cfg.r_gap_pct = 40;
    env.axi.cfg.b_gap_pct = 40;
    env.regs.set_stress();
    kfec_tb_log::info($sformatf("memory model: %s", env.axi.cfg.describe()));
    env.setup(4, 3, 3);
    env.start_service(1);
    repeat (long_run ? 200 : 24) begin
      kfec_tb_job job = rng.chance(50) ? env.random_encode(1, 14000, 3000) : env.random_encode(0);
      env.submit(rng.range(0, 3), job);
    end
    env.wait_done();
    env.stop_service();
    env.check_quiet();
    kfec_tb_log::check(env.axi.max_read_outstanding >= 2, "never more than one read burst outstanding");
  endtask

  // DECODE
  // Noiseless decode returns the data for every K at rv 0 with E of at least K + 4.
  task automatic test_turbo_dec();
    env.setup(2, 3, 3);
    stress(1, 0);
    env.start_service();
    for (int unsigned n = 0; n < (long_run ? 60 : 8); n++) begin
      int unsigned index = (n == 0) ? 0 : rng.range(0, long_run ? k_count() - 1 : 80);
      int unsigned k = k_at(index);
      int unsigned l_tb = (k > 64 && rng.chance(70)) ? 24 : 0;
      int unsigned a = k - l_tb - rng.range(0, 7);
      int unsigned e = rng.range(k + 4, 3 * k + 12);
      int unsigned flags = (l_tb == 24) ? 2 * rng.range(0, 2) : 2 * rng.range(0, 1) * 2;
      env.submit(rng.range(0, 1), env.make_decode(1, a, l_tb, KFEC_REF_CRC24A, 0, e, 0, 0,
                                                  rng.range(1, 32), flags, rng.range(1, 8)));
    end
    env.wait_done();
    env.stop_service();
    env.check_quiet();
  endtask

  task automatic test_cc_dec();
    env.setup(2, 3, 3);
    stress(1, 0);
    env.start_service();
    for (int unsigned n = 0; n < (long_run ? 100 : 12); n++) begin
      int unsigned k = (n == 0) ? 16 : rng.range(16, 512);
      int unsigned l_tb = (k > 24 && rng.chance(50)) ? 16 : 0;
      env.submit(rng.range(0, 1), env.make_decode(0, k - l_tb, l_tb, KFEC_REF_CRC16, 0,
                                                  rng.range(3 * k, 3 * k + 50), 0, 0,
                                                  rng.range(1, 32), 0, 1, rng.range(8, 31)));
    end
    env.wait_done();
    env.stop_service();
    env.check_quiet();
  endtask

  // Decode through the channel model, new data and combine mixed with encode jobs.
  task automatic test_dec_random();
    env.setup(4, 3, 3);
    stress();
    env.start_service(rng.chance(50));
    repeat (long_run ? 100 : 12) begin
      kfec_tb_job job;
      int unsigned l_tb = rng.chance(60) ? 24 : rng.range(0, 23);
      int unsigned a = rng.range(16, long_run ? 12000 : 2000);
      bit turbo = rng.chance(70) || a + l_tb > 512;
      real snr = 0.5 + 0.1 * rng.range(0, 40);
      int unsigned flags;
      if (!turbo && a + l_tb < 16) a = 16;
      if (turbo) begin
        kfec_ref_desc probe = kfec_ref_desc_builder::build(KFEC_REF_OP_TURBO_DEC, a, l_tb,
                                                           KFEC_REF_CRC24A, 0, 0, 0, 0, 1, 0, 1, 0, 0, 0);
        flags = 2 * rng.range(0, 2);
        if (flags == 2 && !(probe.c > 1 || l_tb == 24)) flags = 0;
        job = env.make_decode(1, a, l_tb, KFEC_REF_CRC24A, rng.range(probe.k_plus, 3 * probe.k_plus),
                              rng.range(probe.k_plus / 2, 3 * probe.k_plus), rng.range(0, probe.c),
                              rng.range(0, 3), rng.range(1, 32), flags, rng.range(1, 8), 31, snr);
      end else begin
        job = env.make_decode(0, a, l_tb, KFEC_REF_CRC24A, 0, rng.range(a + l_tb, 3 * (a + l_tb)), 0,
                              0, rng.range(1, 32), 0, 1, 31, snr);
      end
      env.submit(rng.range(0, 3), job);
      if (rng.chance(30)) env.submit(rng.range(0, 3), env.random_encode(rng.chance(50)));
    end
    env.wait_done();
    env.stop_service();
    env.check_quiet();
  endtask

  // A combine job right behind the new-data job on the same HARQ buffer must read the
  // written-back data, even with write responses held back behind later reads.
  task automatic test_harq_chain();
    env.setup(1, 3, 3);
    env.axi.cfg.set_stress(rng);
    env.axi.cfg.write_response_delay = 1;
    env.axi.cfg.write_response_delay_min = 100;
    env.axi.cfg.write_response_delay_max = 400;
    env.start_service();
    repeat (long_run ? 12 : 3) begin
      int unsigned k = rng.chance(50) ? 40 : k_at(rng.range(0, 60));
      int unsigned a = k - 24;
      kfec_ref_mem image = new();
      kfec_tb_job first;
      kfec_tb_job second;
      image.copy_from(env.mem);
      first = env.make_decode(1, a, 24, KFEC_REF_CRC24A, 0, rng.range(k / 2, 2 * k), 0, 0,
                              rng.range(1, 32), 0, rng.range(1, 4), 31, 1.0, 0, image);
      first.harq_shared = 1;
      first.model.apply(image);
      second = env.make_decode(1, a, 24, KFEC_REF_CRC24A, 0, rng.range(k / 2, 2 * k), 0, 2,
                               rng.range(1, 32), 32'h1, rng.range(1, 4), 31, 1.0, first.harq_addr,
                               image);
      env.submit(0, first, 0);
      env.submit(0, second);
      env.wait_done();
    end
    env.stop_service();
    env.check_quiet();
  endtask

  // An abort lands while a HARQ write-back burst is outstanding.
  task automatic test_abort_harq();
    kfec_tb_queue sq;
    int group;
    bit landed = 0;
    env.setup(2, 4, 4);
    sq = env.queues[0];
    env.axi.cfg.set_stress(rng);
    env.axi.cfg.write_response_delay = 1;
    env.start_service();
    repeat (6) begin
      int unsigned k = k_at(rng.range(100, k_count() - 1));
      env.submit(0, env.make_decode(1, k - 24, 24, KFEC_REF_CRC24A, 0, rng.range(k, 2 * k), 0, 0,
                                    rng.range(1, 32), 0, rng.range(1, 3), 31, 1.5));
    end
    repeat (2) env.submit(1, env.random_encode(0));
    for (int unsigned waited = 0; waited < 400_000 && !landed; waited++) begin
      landed = env.axi.write_open(WR_CLIENT_HARQ);
      if (!landed) env.cycles(1);
    end
    kfec_tb_log::check(landed, "no HARQ write-back burst seen to abort under");
    group = env.abort_groups++;
    foreach (sq.pending[i]) begin
      sq.pending[i].may_abort = 1;
      sq.pending[i].abort_group = group;
    end
    env.reg_write(queue_reg(0, Q_CTRL), 32'h2);
    env.wait_state(0, QUEUE_IDLE);
    env.refresh_sq_head(0);
    env.drain(0);
    foreach (sq.pending[i]) sq.pending[i].may_abort = 0;
    kfec_tb_log::info($sformatf("abort under HARQ write-back: %0d ABORTED, %0d OK, %0d left in the SQ",
                                sq.statuses[KFEC_REF_STATUS_ABORTED], sq.statuses[KFEC_REF_STATUS_OK],
                                sq.pending.size()));
    kfec_tb_log::check(sq.statuses[KFEC_REF_STATUS_ABORTED] >= 1, "no job completed ABORTED");
    env.enable_queue(0);
    env.wait_done();
    env.stop_service();
    env.check_quiet();
  endtask

  // DISPATCH
  task automatic run(string name);
    case (name)
      "smoke": test_smoke();
      "reg_map": test_reg_map();
      "turbo_k_sweep": test_turbo_k_sweep();
      "turbo_random": test_turbo_random();
      "turbo_rv3_short": test_turbo_rv3_short();
      "turbo_filler": test_turbo_filler();
      "turbo_e_large": test_turbo_e_large();
      "cc_sweep": test_cc_sweep();
      "cc_random": test_cc_random();
      "ring_wrap": test_ring_wrap();
      "cq_full": test_cq_full();
      "priority": test_priority();
      "desc_errors": test_desc_errors();
      "bus_err_fetch": test_bus_err_fetch();
      "bus_err_read": test_bus_err_read();
      "bus_err_write": test_bus_err_write();
      "bus_err_cqe": test_bus_err_cqe();
      "abort": test_abort();
      "tx_abort_cc": test_tx_abort_cc();
      "ring_rewrite_draining": test_ring_rewrite_draining();
      "coalesce": test_coalesce();
      "reset_traffic": test_reset_traffic();
      "random": test_random();
      "axi_stress": test_axi_stress();
      "turbo_dec": test_turbo_dec();
      "cc_dec": test_cc_dec();
      "dec_random": test_dec_random();
      "harq_chain": test_harq_chain();
      "abort_harq": test_abort_harq();
      default: kfec_tb_log::fatal($sformatf("unknown test %s", name));
    endcase
  endtask
endclass
