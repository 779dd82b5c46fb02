// SCOREBOARD
class tb_scoreboard;
  tb_block expected[$];
  int unsigned seed;
  string test_name;
  int unsigned compared_blocks;
  int unsigned compared_bits;
  int unsigned killed_blocks;
  int unsigned failed_blocks;
  int unsigned received;
  int unsigned beyond_k_ones;  // words with a one past K, which the contract leaves open
  int unsigned iterations_seen[int];
  int unsigned crc_stops;
  int unsigned syndrome_stops;
  int unsigned blocks_q_saturated;  // compared blocks in which the model clamped a Q value
  int unsigned blocks_app_saturated;
  int unsigned blocks_capped;
  longint unsigned last_progress;
  mailbox #(tb_block) finished;  // last blocks of jobs, for the retire agent

  function new();
    finished = new();
  endfunction

  function void push(tb_block blk);
    expected.push_back(blk);
  endfunction

  // One line per failure, in the form the failure list takes.
  function void failure_case(tb_block blk, string expected_text, string seen_text,
                             longint unsigned cycle);
    failed_blocks++;
    $display("FAILURE CASE: test=%s seed=%0d %s; expected %s; seen %s; cycle %0d", test_name, seed,
             blk.describe(), expected_text, seen_text, cycle);
  endfunction

  // Distance of the output to every iteration's copy
  function void localise(tb_block blk, bit [HD_WORD_W-1:0] words[$], int unsigned first_word);
    kfec_ref_ldpc_dec full = new();
    string verdicts = "";

    // Every copy up to max_iter, from a run without early termination
    full.set_block(blk.code.code, blk.filler, int'(blk.crc_sel), blk.crc_poly, 0,
                   int'(blk.max_iter));
    full.lambda = blk.lambda;
    full.run();
    foreach (full.trace_crc_pass[t]) begin
      verdicts = {verdicts, $sformatf(" %0d:%s%s", t + 1, full.trace_crc_pass[t] ? "pass" : "fail",
                                      (full.trace_checks_held[t] && full.trace_signs_kept[t]) ?
                                      "/syndrome" : "")};
    end
    kfec_tb_log::info({"  model CRC and syndrome per iteration:", verdicts});
    for (int t = 0; t < full.trace_decision.size(); t++) begin
      int differ = 0;
      for (int i = first_word * HD_WORD_W; i < int'(blk.code.code.k()) && i / HD_WORD_W < words.size();
           i++) begin
        if (words[i/HD_WORD_W][i%HD_WORD_W] != full.trace_decision[t][i]) differ++;
      end
      kfec_tb_log::info($sformatf("  output vs model copy of iteration %0d: %0d bits differ",
                                  t + 1, differ));
    end
  endfunction

  function void check(kfec_dec_out_t out, bit [HD_WORD_W-1:0] words[$], int unsigned first_word,
                      longint unsigned cycle);
    tb_block blk;
    int unsigned k;
    int first_bad;
    last_progress = cycle;
    received++;
    if (expected.size() == 0) begin
      kfec_tb_log::error($sformatf("decoded block tag %0d with none outstanding", out.tag));
      return;
    end
    blk = expected.pop_front();
    blk.out_cycle = cycle;
    blk.out_copy = out.copy;
    k = blk.code.code.k();

    // RECORD FIELDS
    kfec_tb_log::check(out.tag == blk.tag, $sformatf("%s: tag %0d", blk.describe(), out.tag));
    kfec_tb_log::check(out.k == K_W'(k), $sformatf("%s: k %0d", blk.describe(), out.k));
    kfec_tb_log::check(out.filler == F_W'(blk.filler), $sformatf(
                       "%s: filler %0d", blk.describe(), out.filler));
    kfec_tb_log::check(out.crc_sel == blk.crc_sel, $sformatf(
                       "%s: crc_sel %s", blk.describe(), out.crc_sel.name()));
    kfec_tb_log::check(
        out.cb_index == C_W'(blk.cb_index) && out.first == blk.first && out.last == blk.last,
        $sformatf(
        "%s: cb_index %0d first %0d last %0d", blk.describe(), out.cb_index, out.first, out.last));
    kfec_tb_log::check(words.size() == (k + HD_WORD_W - 1) / HD_WORD_W, $sformatf(
                       "%s: %0d words read", blk.describe(), words.size()));
    if (blk.last) void'(finished.try_put(blk));

    // KILLED BLOCK
    if (blk.killed) begin
      killed_blocks++;
      kfec_tb_log::check(out.half_iters <= blk.max_iter && out.et_crc_pass == 1'b0, $sformatf(
                         "%s: killed block reports %0d iterations, et_crc_pass %0d",
                         blk.describe(), out.half_iters, out.et_crc_pass));
      kfec_tb_log::info($sformatf("%s: killed, handed out with %0d iterations, %0d cycles after the kill",
                                  blk.describe(), out.half_iters, cycle - blk.kill_cycle));
      return;
    end

    // MODEL AGAINST THE DATA
    if (blk.codeword && blk.model.et_crc_pass) begin
      first_bad = kfec_ref_ldpc_dec::first_difference(blk.data, blk.model.decisions);
      kfec_tb_log::check(first_bad < 0, $sformatf(
                         "%s: model passes its CRC with decision %0d wrong", blk.describe(),
                         first_bad));
    end

    // ITERATIONS AND CRC FLAG
    iterations_seen[blk.model.iterations]++;
    if (blk.model.q_saturated > 0) blocks_q_saturated++;
    if (blk.model.app_saturated > 0) blocks_app_saturated++;
    if (blk.model.magnitude_capped > 0) blocks_capped++;
    if (blk.model.et_crc_pass) crc_stops++;
    if (blk.et_mode == ET_HARD && blk.model.iterations < blk.max_iter) syndrome_stops++;
    if (out.half_iters != HALF_ITER_W'(blk.model.iterations) ||
        out.et_crc_pass != blk.model.et_crc_pass) begin
      failure_case(blk, $sformatf("iterations=%0d et_crc_pass=%0d", blk.model.iterations,
                                  blk.model.et_crc_pass), $sformatf(
                   "iterations=%0d et_crc_pass=%0d", out.half_iters, out.et_crc_pass), cycle);
      kfec_tb_log::error($sformatf("%s: %0d iterations, et_crc_pass %0d, expected %0d %0d",
                                   blk.describe(), out.half_iters, out.et_crc_pass,
                                   blk.model.iterations, blk.model.et_crc_pass));
      localise(blk, words, first_word);
    end else begin
      kfec_tb_log::checks++;
    end

    // DECISIONS
    first_bad = -1;
    for (int i = first_word * HD_WORD_W; i < int'(k) && i < int'(words.size()) * HD_WORD_W; i++) begin
      if (words[i/HD_WORD_W][i%HD_WORD_W] !== blk.model.decisions[i]) begin
        first_bad = i;
        break;
      end
    end
    for (int i = int'(k); i < int'(words.size()) * HD_WORD_W; i++) begin
      if (words[i/HD_WORD_W][i%HD_WORD_W] !== 1'b0) begin
        beyond_k_ones++;
        break;
      end
    end
    compared_bits += k - first_word * HD_WORD_W;
    if (first_bad >= 0) begin
      int unsigned mismatches = 0;
      for (int i = first_word * HD_WORD_W; i < int'(k); i++) begin
        if (words[i/HD_WORD_W][i%HD_WORD_W] !== blk.model.decisions[i]) mismatches++;
      end
      failure_case(blk, $sformatf("d[%0d]=%0d (copy of iteration %0d)", first_bad,
                                  blk.model.decisions[first_bad], blk.model.iterations),
                   $sformatf("d[%0d]=%0d, %0d of %0d bits differ", first_bad,
                             words[first_bad/HD_WORD_W][first_bad%HD_WORD_W], mismatches, k),
                   cycle);
      kfec_tb_log::error($sformatf("%s: decision %0d differs (%0d bits)", blk.describe(),
                                   first_bad, mismatches));
      localise(blk, words, first_word);
    end else begin
      kfec_tb_log::checks++;
    end
    compared_blocks++;
    kfec_tb_log::debug($sformatf("%s: %0d iterations compared", blk.describe(),
                                 out.half_iters));
  endfunction
endclass

// TABLE BUFFERS, AS THE DESCRIPTOR FETCH DRIVES THEM
// Keeps which buffer the testbench holds for which tag, and checks the grant and the ready.
class tb_tables;
  virtual tb_ldpc_if vif;
  tb_settings settings;
  kfec_tb_rng rng;
  int held_tag[LDPC_NUM_TABLES];  // -1 when free
  bit last_sent[NUM_TAGS];  // the job of the tag has handed its last block to the decoder
  longint unsigned free_since;  // cycle the testbench last saw a buffer become free
  string free_reason;
  int unsigned grants;
  int unsigned frees_seen[string];
  bit checking = 1'b1;

  function new(virtual tb_ldpc_if vif, tb_settings settings, longint unsigned seed);
    this.vif = vif;
    this.settings = settings;
    rng = new(seed);
    clear();
  endfunction

  function void clear();
    foreach (held_tag[i]) held_tag[i] = -1;
    foreach (last_sent[i]) last_sent[i] = 1'b0;
    free_since = vif.cycle;
  endfunction

  // A buffer the decoder may already have freed
  function bit may_be_free();
    foreach (held_tag[i]) if (held_tag[i] < 0 || last_sent[held_tag[i]]) return 1'b1;
    return 1'b0;
  endfunction

  task reset();
    vif.fetch_ldpc_alloc_valid <= 1'b0;
    vif.fetch_ldpc_alloc_tag <= '0;
    vif.fetch_ldpc_entry_wr_en <= 1'b0;
    vif.fetch_ldpc_entry_wr_table <= '0;
    vif.fetch_ldpc_entry_wr_index <= '0;
    vif.fetch_ldpc_entry_wr <= '0;
    vif.fetch_ldpc_free <= 1'b0;
    vif.fetch_ldpc_free_index <= '0;
  endtask

  function int unsigned free_count();
    int unsigned count = 0;
    foreach (held_tag[i]) if (held_tag[i] < 0) count++;
    return count;
  endfunction

  // A freeing event seen by the testbench: the buffer of the tag is free from now on.
  function void release_tag(bit [TAG_W-1:0] tag, string why);
    foreach (held_tag[i]) begin
      if (held_tag[i] == int'(tag)) begin
        held_tag[i] = -1;
        free_since = vif.cycle;
        free_reason = why;
        frees_seen[why]++;
        kfec_tb_log::debug($sformatf("table buffer %0d of tag %0d free by %s", i, tag, why));
      end
    end
  endfunction

  function void release_index(int unsigned index, string why);
    if (held_tag[index] >= 0) begin
      held_tag[index] = -1;
      free_since = vif.cycle;
      free_reason = why;
      frees_seen[why]++;
    end
  endfunction

  // Alloc handshake for a tag. The grant must be a buffer the testbench does not hold, or
  // one whose job has handed its last block to the decoder, which may free it as soon as
  // that block has decoded, before the output sees it.
  task alloc(bit [TAG_W-1:0] tag, output int unsigned index);
    vif.fetch_ldpc_alloc_valid <= 1'b1;
    vif.fetch_ldpc_alloc_tag <= tag;
    do @(posedge vif.clk_i); while (!(vif.fetch_ldpc_alloc_valid && vif.ldpc_fetch_alloc_ready));
    index = vif.ldpc_fetch_alloc_index;
    vif.fetch_ldpc_alloc_valid <= 1'b0;
    vif.fetch_ldpc_alloc_tag <= TAG_W'(rng.next());
    grants++;
    if (held_tag[index] >= 0) begin
      if (last_sent[held_tag[index]]) begin
        kfec_tb_log::info($sformatf(
                          "table buffer %0d of tag %0d granted again after its last block decoded, before it was handed out",
                          index, held_tag[index]));
      end else begin
        kfec_tb_log::error($sformatf(
                           "table buffer %0d granted to tag %0d while tag %0d holds it and has not sent its last block",
                           index, tag, held_tag[index]));
      end
    end
    held_tag[index] = int'(tag);
    last_sent[tag] = 1'b0;
  endtask

  // Entries in table order, one per cycle with random gaps
  task write(int unsigned index, kfec_ref_ldpc_code code);
    foreach (code.column[j]) begin
      kfec_ldpc_entry_t entry;
      while (rng.chance(settings.write_gap_percent)) begin
        vif.fetch_ldpc_entry_wr_en <= 1'b0;
        vif.fetch_ldpc_entry_wr <= kfec_ldpc_entry_t'(rng.next());
        @(posedge vif.clk_i);
      end
      entry.last = code.last[j];
      entry.column = LDPC_NB_W'(code.column[j]);
      entry.shift = LDPC_Z_W'(code.shift[j]);
      vif.fetch_ldpc_entry_wr_en <= 1'b1;
      vif.fetch_ldpc_entry_wr_table <= LDPC_TABLE_W'(index);
      vif.fetch_ldpc_entry_wr_index <= LDPC_CIRC_W'(j);
      vif.fetch_ldpc_entry_wr <= entry;
      @(posedge vif.clk_i);
    end
    vif.fetch_ldpc_entry_wr_en <= 1'b0;
    vif.fetch_ldpc_entry_wr_table <= LDPC_TABLE_W'(rng.next());
  endtask

  // Free of a table that failed its check
  task free(int unsigned index);
    vif.fetch_ldpc_free <= 1'b1;
    vif.fetch_ldpc_free_index <= LDPC_TABLE_W'(index);
    @(posedge vif.clk_i);
    vif.fetch_ldpc_free <= 1'b0;
    vif.fetch_ldpc_free_index <= LDPC_TABLE_W'(rng.next());
    release_index(index, "fetch free");
  endtask

  // Ready low while no buffer can be free, and high within the allowance once the
  // testbench has seen one freed.
  task watch();
    int unsigned early = 0;
    bit reported_leak = 1'b0;
    forever begin
      @(posedge vif.clk_i);
      if (vif.rst_ni !== 1'b1 || !checking) begin
        early = 0;
        continue;
      end
      if (vif.ldpc_fetch_alloc_ready && !may_be_free()) early++;
      else early = 0;
      if (early == 2) begin
        kfec_tb_log::error($sformatf(
                           "ldpc_fetch_alloc_ready_o high while tags %0d and %0d hold both buffers with blocks still to come",
                           held_tag[0], held_tag[1]));
      end
      if (free_count() == 0) begin
        reported_leak = 1'b0;
      end else if (!vif.ldpc_fetch_alloc_ready && !reported_leak &&
                   vif.cycle > free_since + settings.free_latency) begin
        kfec_tb_log::error($sformatf(
                           "ldpc_fetch_alloc_ready_o low %0d cycles after a buffer was freed by %s (held by tags %0d, %0d)",
                           vif.cycle - free_since, free_reason, held_tag[0], held_tag[1]));
        reported_leak = 1'b1;
      end
    end
  endtask
endclass

// LOADER: LLR BUFFER WRITES AND CODE-BLOCK RECORDS
class tb_loader;
  virtual tb_ldpc_if vif;
  tb_settings settings;
  tb_scoreboard scoreboard;
  kfec_tb_rng rng;
  tb_tables tables;
  mailbox #(tb_block) blocks;
  int unsigned sent;
  int unsigned half_used[2];
  bit prefer_half;

  function new(virtual tb_ldpc_if vif, tb_settings settings, tb_scoreboard scoreboard,
               tb_tables tables, longint unsigned seed);
    this.vif = vif;
    this.settings = settings;
    this.scoreboard = scoreboard;
    this.tables = tables;
    rng = new(seed);
    blocks = new();
  endfunction

  task reset();
    vif.ldr_llr_req <= '0;
    vif.ldr_dec_cb_valid <= 1'b0;
    vif.ldr_dec_cb <= '0;
  endtask

  // Every word of the codeword: bank r mod 8 at offset c ceil(Z/8) + (r >> 3). Lanes past Z
  // in a column's last word get random values, and the parity-2 field random values first,
  // since the decoder must read neither. Words go in random order, sometimes split.
  task load(tb_block blk);
    kfec_ref_ldpc_code code = blk.code.code;
    int unsigned z = code.z;
    int unsigned w = (z + 7) / 8;
    int unsigned words = code.nb * w;
    int order[$];
    kfec_llr_req_t req;
    for (int i = 0; i < int'(words); i++) order.push_back(i);
    for (int i = order.size() - 1; i > 0; i--) begin
      int j = rng.range(0, i);
      int swap = order[i];
      order[i] = order[j];
      order[j] = swap;
    end
    foreach (order[n]) begin
      int unsigned c = order[n] / w;
      int unsigned row_word = order[n] % w;
      bit [LLR_BANKS-1:0] sys_en = '0;
      bit [LLR_BANKS-1:0] par_en = '0;
      while (rng.chance(settings.write_gap_percent)) begin
        req = kfec_llr_req_t'({rng.next(), rng.next(), rng.next(), rng.next(), rng.next(),
                               rng.next(), rng.next()});
        req.sys_wr_en = '0;
        req.par_wr_en = '0;
        req.sys_rd_en = '0;
        req.par_rd_en = '0;
        req.tail_wr_en = '0;
        vif.ldr_llr_req <= req;
        @(posedge vif.clk_i);
      end
      req = '0;
      req.half = blk.half;
      for (int unsigned bank = 0; bank < 8; bank++) begin
        int unsigned r = row_word * 8 + bank;
        int value = (r < z) ? blk.lambda[c*z+r] : int'(rng.range(0, 63)) - 32;
        int unsigned offset = c * w + row_word;
        if (bank < 4) begin
          req.sys_wr_offset[bank] = LLR_OFFSET_W'(offset);
          req.sys_wr_data[bank] = LLR_W'(value);
          sys_en[bank] = 1'b1;
        end else begin
          req.par_wr_offset[bank-4] = LLR_OFFSET_W'(offset);
          req.par_wr_data[bank-4] = {LLR_W'(rng.next()), LLR_W'(value)};
          req.par_wr_mask[bank-4] = rng.chance(70) ? 2'b01 : 2'b11;
          par_en[bank-4] = 1'b1;
        end
      end
      if (rng.chance(20)) begin
        // Two cycles, systematic banks first
        req.sys_wr_en = sys_en[3:0];
        vif.ldr_llr_req <= req;
        @(posedge vif.clk_i);
        req.sys_wr_en = '0;
        req.par_wr_en = par_en[3:0];
        vif.ldr_llr_req <= req;
        @(posedge vif.clk_i);
      end else begin
        req.sys_wr_en = sys_en[3:0];
        req.par_wr_en = par_en[3:0];
        vif.ldr_llr_req <= req;
        @(posedge vif.clk_i);
      end
      if (!vif.llr_ldr_rsp.free[blk.half]) begin
        kfec_tb_log::error($sformatf("LLR half %0d written while not free", blk.half));
      end
    end
    req = '0;
    req.half = blk.half;
    vif.ldr_llr_req <= req;
  endtask

  task send(tb_block blk);
    vif.ldr_dec_cb <= blk.record();
    vif.ldr_dec_cb_valid <= 1'b1;
    do @(posedge vif.clk_i); while (!(vif.ldr_dec_cb_valid && vif.dec_ldr_cb_ready));
    blk.accept_cycle = vif.cycle;
    scoreboard.push(blk);
    if (blk.last) tables.last_sent[blk.tag] = 1'b1;
    vif.ldr_dec_cb_valid <= 1'b0;
    vif.ldr_dec_cb <= kfec_cb_t'({rng.next(), rng.next()});
    sent++;
    half_used[blk.half]++;
  endtask

  task pick_half(tb_block blk);
    @(posedge vif.clk_i);
    while (vif.llr_ldr_rsp.free == 2'b00) @(posedge vif.clk_i);
    if (vif.llr_ldr_rsp.free[prefer_half]) blk.half = prefer_half;
    else blk.half = !prefer_half;
    prefer_half = !blk.half;
  endtask

  task run();
    tb_block blk;
    forever begin
      blocks.get(blk);
      repeat (rng.range(0, settings.record_gap_max)) @(posedge vif.clk_i);
      pick_half(blk);
      load(blk);
      if (settings.one_at_a_time) begin
        while (scoreboard.received < sent) @(posedge vif.clk_i);
      end
      send(blk);
    end
  endtask
endclass

// COPY HELD BY THE MONITOR
class tb_held;
  kfec_dec_out_t out;
  int unsigned first;
  bit [HD_WORD_W-1:0] data[$];
  int unsigned delay;
endclass

// MONITOR: THE OUTPUT UNIT'S SIDE
class tb_monitor;
  virtual tb_ldpc_if vif;
  tb_settings settings;
  tb_scoreboard scoreboard;
  tb_tables tables;
  kfec_tb_rng rng;
  semaphore read_port;
  bit [HD_WORD_W-1:0] responses[$];
  longint unsigned request_cycles[$];
  tb_held held[$];
  int unsigned handed_out;
  int unsigned rereads;
  bit hold_ready_low;  // stop accepting blocks
  bit [1:0] copies_out;  // copies handed out and not yet released
  longint unsigned valid_rise;  // cycle dec_out_valid_o rose for the block waiting

  function new(virtual tb_ldpc_if vif, tb_settings settings, tb_scoreboard scoreboard,
               tb_tables tables, longint unsigned seed);
    this.vif = vif;
    this.settings = settings;
    this.scoreboard = scoreboard;
    this.tables = tables;
    rng = new(seed);
    read_port = new(1);
  endfunction

  task reset();
    vif.out_dec_ready <= 1'b0;
    vif.out_dec_hd_rd_en <= 1'b0;
    vif.out_dec_hd_rd_copy <= 1'b0;
    vif.out_dec_hd_rd_addr <= '0;
    vif.out_dec_hd_release <= 1'b0;
  endtask

  function void clear();
    held.delete();
    responses.delete();
    request_cycles.delete();
    hold_ready_low = 1'b0;
    copies_out = '0;
  endfunction

  task collect();
    bit valid_before = 1'b0;
    forever begin
      @(posedge vif.clk_i);
      if (vif.rst_ni !== 1'b1) begin
        valid_before = 1'b0;
        continue;
      end
      if (vif.dec_out_valid && !valid_before) valid_rise = vif.cycle;
      valid_before = vif.dec_out_valid && !vif.out_dec_ready;
      if (vif.dec_out_hd_rd_valid) begin
        if (request_cycles.size() == 0) begin
          kfec_tb_log::error("hard-decision read data without a request");
        end else begin
          longint unsigned requested = request_cycles.pop_front();
          kfec_tb_log::check(vif.cycle == requested + 3, $sformatf(
                             "hard-decision read latency %0d, expected 3", vif.cycle - requested));
          responses.push_back(vif.dec_out_hd_rd_data);
        end
      end
    end
  endtask

  // Every word of a copy in address order, with random gaps between requests.
  // Words before the first are not read and come back as zero.
  task read_copy(bit copy, int unsigned first, int unsigned words,
                 output bit [HD_WORD_W-1:0] data[$]);
    read_port.get(1);
    responses.delete();
    request_cycles.delete();
    for (int w = 0; w < int'(first); w++) responses.push_back('0);
    for (int w = first; w < int'(words); w++) begin
      while (rng.chance(settings.read_gap_percent)) begin
        vif.out_dec_hd_rd_en <= 1'b0;
        vif.out_dec_hd_rd_addr <= HD_ADDR_W'(rng.next());
        @(posedge vif.clk_i);
      end
      vif.out_dec_hd_rd_en   <= 1'b1;
      vif.out_dec_hd_rd_copy <= copy;
      vif.out_dec_hd_rd_addr <= HD_ADDR_W'(w);
      @(posedge vif.clk_i);
      request_cycles.push_back(vif.cycle);
    end
    vif.out_dec_hd_rd_en <= 1'b0;
    repeat (6) @(posedge vif.clk_i);
    if (responses.size() != words) begin
      kfec_tb_log::error($sformatf("%0d hard-decision words returned of %0d", responses.size(),
                                   words));
    end
    data = responses;
    responses.delete();
    request_cycles.delete();
    read_port.put(1);
  endtask

  // A copy held for a while is read again just before its release; it must not have changed.
  task release_copies();
    forever begin
      @(posedge vif.clk_i);
      if (held.size() == 0) continue;
      if (held[0].delay > 0) begin
        held[0].delay--;
        continue;
      end
      if (settings.release_delay_max > 0) begin
        bit [HD_WORD_W-1:0] again[$];
        read_copy(held[0].out.copy, held[0].first, held[0].data.size(), again);
        rereads++;
        foreach (again[w]) begin
          if (again[w] != held[0].data[w]) begin
            kfec_tb_log::error($sformatf(
                               "copy %0d (tag %0d) changed while held: word %0d was %04h, now %04h",
                               held[0].out.copy, held[0].out.tag, w, held[0].data[w], again[w]));
            break;
          end
        end
      end
      if (held.size() == 0) continue;
      copies_out[held[0].out.copy] = 1'b0;
      void'(held.pop_front());
      vif.out_dec_hd_release <= 1'b1;
      @(posedge vif.clk_i);
      vif.out_dec_hd_release <= 1'b0;
    end
  endtask

  task accept();
    kfec_dec_out_t out;
    longint unsigned cycle;
    tb_held copy;
    int unsigned burst = 0;
    forever begin
      // BACKPRESSURE
      if (burst > 0) begin
        burst--;
        vif.out_dec_ready <= 1'b0;
        @(posedge vif.clk_i);
        continue;
      end
      vif.out_dec_ready <= !hold_ready_low && !rng.chance(settings.out_stall_percent);
      @(posedge vif.clk_i);
      if (!(vif.dec_out_valid && vif.out_dec_ready)) continue;
      out   = vif.dec_out_block;
      cycle = vif.cycle;
      copies_out[out.copy] = 1'b1;

      // A job's table buffer is free once its last block has been handed to the output.
      if (out.last) tables.release_tag(out.tag, "last block handed out");
      if (scoreboard.expected.size() > 0) scoreboard.expected[0].valid_cycle = valid_rise;
      vif.out_dec_ready <= 1'b0;
      handed_out++;
      foreach (held[i]) begin
        kfec_tb_log::check(held[i].out.copy != out.copy, $sformatf(
                           "copy %0d handed out while still held", out.copy));
      end
      copy = new();
      copy.out = out;

      // The output unit starts at the word of the first bit after the filler, or at zero.
      copy.first = rng.chance(50) ? out.filler / HD_WORD_W : 0;
      read_copy(out.copy, copy.first, (int'(out.k) + HD_WORD_W - 1) / HD_WORD_W, copy.data);
      scoreboard.check(out, copy.data, copy.first, cycle);
      copy.delay = rng.range(0, settings.release_delay_max);
      held.push_back(copy);
      if (settings.ready_burst_percent > 0 && rng.chance(settings.ready_burst_percent)) begin
        burst = rng.range(1, settings.ready_burst_max);
      end
    end
  endtask

  task run();
    fork
      collect();
      release_copies();
      accept();
    join_none
  endtask
endclass
