// SCOREBOARD
class tb_scoreboard;
  tb_block expected[$];
  tb_block done[$];
  int unsigned seed;
  int unsigned compared_blocks;
  int unsigned compared_bits;
  int unsigned killed_blocks;
  int unsigned undefined_blocks;
  int unsigned failed_blocks;
  int unsigned received;
  int max_span;
  int max_pair;
  longint unsigned last_progress;

  function void push(tb_block blk);
    expected.push_back(blk);
  endfunction

  function void failure_case(tb_block blk, string expected_text, string seen_text);
    failed_blocks++;
    $display(
        "FAILURE CASE: seed=%0d K=%0d f1=%0d f2=%0d F=%0d mode=%s max_iter=%0d crc_sel=%s %s %s; expected %s; seen %s",
        seed, blk.k, blk.f1, blk.f2, blk.filler, blk.et_mode.name(), blk.max_iter,
        blk.crc_sel.name(), blk.mode_text(), blk.noiseless ? "noiseless" : $sformatf
        ("Eb/N0=%.2f dB", blk.ebn0_db), expected_text, seen_text);
  endfunction

  // Distance of the output to every traced copy, and the step of each mismatch.
  function void localise(tb_block blk, bit [HD_WORD_W-1:0] words[$]);
    int unsigned m = blk.k / 2;
    int h = blk.model.half_iters;
    int step_of[];
    string steps = "";
    int listed = 0;
    for (int c = 0; c < blk.model.trace_decision.size(); c++) begin
      int differ = 0;
      if (blk.model.trace_decision[c].size() != blk.k) continue;
      for (int i = 0; i < int'(blk.k); i++) begin
        if (words[i/HD_WORD_W][i%HD_WORD_W] != blk.model.trace_decision[c][i]) differ++;
      end
      kfec_tb_log::info(
          $sformatf("  output vs model copy of half-iteration %0d: %0d bits differ", c + 1, differ
          ));
    end
    step_of = new[blk.k];
    for (int j = 0; j < int'(blk.k); j++) begin
      int position = (h % 2 == 1) ? j : int'(kfec_ref_qpp::pi(j, blk.k, blk.f1, blk.f2));
      step_of[position] = j;
    end
    for (int i = int'(blk.k); i < int'(words.size()) * HD_WORD_W; i++) begin
      if (words[i/HD_WORD_W][i%HD_WORD_W] != 1'b0) begin
        steps = {steps, $sformatf(" d[%0d](beyond K)", i)};
        listed++;
      end
    end
    for (int i = 0; i < int'(blk.k) && listed < 12; i++) begin
      if (words[i/HD_WORD_W][i%HD_WORD_W] != blk.model.decisions[i]) begin
        int j = step_of[i];
        steps = {
          steps,
          $sformatf(
              " d[%0d](j=%0d e=%0d t=%0d w=%0d Lapp=%0d)",
              i,
              j,
              j / m,
              j % m,
              (j % m) / 32,
              (blk.model.trace_lapp.size() >= h) ? blk.model.trace_lapp[h-1][i] : 0
          )
        };
        listed++;
      end
    end
    kfec_tb_log::info($sformatf("  first mismatches by step of half-iteration %0d:%s", h, steps));
  endfunction

  // Output record and the words of its copy, in address order.
  function void check(kfec_dec_out_t out, bit [HD_WORD_W-1:0] words[$], longint unsigned cycle);
    tb_block blk;
    int unsigned half_iters;
    int first_bad;

    last_progress = cycle;
    received++;
    if (expected.size() == 0) begin
      kfec_tb_log::error($sformatf("decoded block tag %0d with none outstanding", out.tag));
      return;
    end
    blk = expected.pop_front();
    blk.out_cycle = cycle;
    blk.seen_words = words;
    done.push_back(blk);

    // RECORD FIELDS
    kfec_tb_log::check(out.tag == blk.tag, $sformatf(
                       "%s: tag %0d, expected %0d", blk.describe(), out.tag, blk.tag));
    kfec_tb_log::check(out.k == K_W'(blk.k), $sformatf("%s: k %0d", blk.describe(), out.k));
    kfec_tb_log::check(out.filler == F_W'(blk.filler), $sformatf(
                       "%s: filler %0d", blk.describe(), out.filler));
    kfec_tb_log::check(out.crc_sel == blk.crc_sel, $sformatf(
                       "%s: crc_sel %s", blk.describe(), out.crc_sel.name()));
    kfec_tb_log::check(
        out.cb_index == C_W'(blk.cb_index) && out.first == blk.first && out.last == blk.last,
        $sformatf(
        "%s: cb_index %0d first %0d last %0d", blk.describe(), out.cb_index, out.first, out.last));
    half_iters = out.half_iters;

    // KILLED BLOCK
    if (blk.killed) begin
      killed_blocks++;
      kfec_tb_log::check(out.et_crc_pass == 1'b0, $sformatf(
                         "%s: killed block reports et_crc_pass", blk.describe()));
      kfec_tb_log::check(half_iters < 2 * blk.max_iter, $sformatf(
                         "%s: killed block reports %0d half-iterations", blk.describe(), half_iters
                         ));
      kfec_tb_log::info($sformatf(
                        "%s: killed, handed out with half_iters=%0d, %0d cycles after the kill",
                        blk.describe(),
                        half_iters,
                        cycle - blk.kill_cycle
                        ));
      return;
    end

    // UNDEFINED OUTPUT
    // The decisions of a pair without a permutation are undefined; the block must still
    // run its half-iterations and be handed out.
    if (blk.undefined_output) begin
      undefined_blocks++;
      if (blk.et_mode == ET_OFF) begin
        kfec_tb_log::check(half_iters == 2 * blk.max_iter, $sformatf(
                           "%s: %0d half-iterations", blk.describe(), half_iters));
      end
      kfec_tb_log::check(words.size() == (blk.k + HD_WORD_W - 1) / HD_WORD_W, $sformatf(
                         "%s: %0d words read", blk.describe(), words.size()));
      return;
    end

    // MODEL CHECKS
    if (blk.model.max_span > max_span) max_span = blk.model.max_span;
    if (blk.model.max_pair > max_pair) max_pair = blk.model.max_pair;
    if (blk.model.bound_errors != 0) begin
      foreach (blk.model.bound_messages[i]) kfec_tb_log::info(blk.model.bound_messages[i]);
      kfec_tb_log::error(
          $sformatf(
          "%s: %0d metric bound violations in the model", blk.describe(), blk.model.bound_errors));
    end
    if (blk.noiseless && blk.model.half_iters == 2 * int'(blk.max_iter) &&
        blk.et_mode == ET_CRC && blk.crc_sel != CRC_SEL_NONE) begin
      kfec_tb_log::error($sformatf(
                         "%s: model never passed the CRC of a noiseless block", blk.describe()));
    end
    if (blk.noiseless) begin
      first_bad = kfec_ref_turbo_dec::first_difference(blk.data, blk.model.decisions);
      kfec_tb_log::check(first_bad < 0, $sformatf(
                         "%s: model decision %0d differs from the data", blk.describe(), first_bad
                         ));
    end

    // COUNT AND CRC FLAG
    if (half_iters != blk.model.half_iters || out.et_crc_pass != blk.model.et_crc_pass) begin
      failure_case(blk, $sformatf(
                   "half_iters=%0d et_crc_pass=%0d", blk.model.half_iters, blk.model.et_crc_pass),
                   $sformatf("half_iters=%0d et_crc_pass=%0d", half_iters, out.et_crc_pass));
      kfec_tb_log::error($sformatf(
                         "%s: half_iters %0d et_crc_pass %0d, expected %0d %0d",
                         blk.describe(),
                         half_iters,
                         out.et_crc_pass,
                         blk.model.half_iters,
                         blk.model.et_crc_pass
                         ));
    end else begin
      kfec_tb_log::checks++;
    end

    // DECISIONS
    first_bad = -1;
    if (words.size() != (blk.k + HD_WORD_W - 1) / HD_WORD_W) begin
      kfec_tb_log::error($sformatf("%s: %0d words read", blk.describe(), words.size()));
    end
    foreach (words[w]) begin
      for (int i = 0; i < HD_WORD_W; i++) begin
        int position = w * HD_WORD_W + i;
        bit want = (position < int'(blk.k)) ? blk.model.decisions[position] : 1'b0;
        if (words[w][i] !== want && first_bad < 0) first_bad = position;
      end
    end
    compared_bits += blk.k;
    if (first_bad >= 0) begin
      int unsigned mismatches = 0;
      foreach (words[w]) begin
        for (int i = 0; i < HD_WORD_W; i++) begin
          int position = w * HD_WORD_W + i;
          bit want = (position < int'(blk.k)) ? blk.model.decisions[position] : 1'b0;
          if (words[w][i] !== want) mismatches++;
        end
      end
      failure_case(blk, $sformatf(
                   "d[%0d]=%0d (copy of half-iteration %0d)",
                   first_bad,
                   (first_bad < int'(blk.k)) ? blk.model.decisions[first_bad] : 0,
                   blk.model.half_iters
                   ), $sformatf(
                   "d[%0d]=%0d, %0d of %0d bits differ",
                   first_bad,
                   words[first_bad/HD_WORD_W][first_bad%HD_WORD_W],
                   mismatches,
                   blk.k
                   ));
      kfec_tb_log::error(
          $sformatf("%s: decision %0d differs (%0d bits)", blk.describe(), first_bad, mismatches));
      localise(blk, words);
    end else begin
      kfec_tb_log::checks++;
    end
    compared_blocks++;
    kfec_tb_log::debug($sformatf("%s: half_iters=%0d compared", blk.describe(), half_iters));
  endfunction
endclass

// DRIVER: LLR BUFFER LOADER AND CODE-BLOCK RECORDS
class tb_driver;
  virtual tb_turbo_dec_if vif;
  tb_settings settings;
  tb_scoreboard scoreboard;
  kfec_tb_rng rng;
  mailbox #(tb_block) blocks;
  int unsigned sent;
  int unsigned half_used[2];
  bit prefer_half;

  function new(virtual tb_turbo_dec_if vif, tb_settings settings, tb_scoreboard scoreboard,
               longint unsigned seed);
    this.vif = vif;
    this.settings = settings;
    this.scoreboard = scoreboard;
    rng = new(seed);
    blocks = new();
  endfunction

  task reset();
    vif.ldr_llr_wr_en <= 1'b0;
    vif.ldr_llr_wr_half <= 1'b0;
    vif.ldr_llr_wr_sel <= LLR_SEL_SYS;
    vif.ldr_llr_wr_bank <= '0;
    vif.ldr_llr_wr_offset <= '0;
    vif.ldr_llr_wr_data <= '0;
    vif.ldr_llr_wr_mask <= '0;
    vif.ldr_dec_cb_valid <= 1'b0;
    vif.ldr_dec_cb <= '0;
  endtask

  task write(bit half, kfec_llr_sel_e sel, bit [1:0] bank, int unsigned offset, int data,
             bit [1:0] mask);
    while (rng.chance(
        settings.write_gap_percent
    )) begin
      vif.ldr_llr_wr_en <= 1'b0;
      @(posedge vif.clk_i);
    end
    vif.ldr_llr_wr_en <= 1'b1;
    vif.ldr_llr_wr_half <= half;
    vif.ldr_llr_wr_sel <= sel;
    vif.ldr_llr_wr_bank <= bank;
    vif.ldr_llr_wr_offset <= LLR_OFFSET_W'(offset);
    vif.ldr_llr_wr_data <= (2 * LLR_W)'(data);
    vif.ldr_llr_wr_mask <= mask;
    @(posedge vif.clk_i);
    if (!vif.llr_ldr_free[half])
      kfec_tb_log::error($sformatf("LLR half %0d written while not free", half));
  endtask

  // Bank 2 h + b at offset i >> 1 holds local position i = x - h M of segment half h,
  // b = i mod 2.
  task load(tb_block blk);
    int unsigned m = blk.k / 2;
    int order[$];
    for (int i = 0; i < 2 * int'(blk.k) + TAIL_LLRS; i++) order.push_back(i);
    if (settings.shuffle_writes) begin
      for (int i = order.size() - 1; i > 0; i--) begin
        int j = rng.range(0, i);
        int swap = order[i];
        order[i] = order[j];
        order[j] = swap;
      end
    end
    foreach (order[n]) begin
      int item = order[n];
      if (item < int'(blk.k)) begin
        bit segment = (item >= int'(m));
        int local_index = item - (segment ? m : 0);
        write(blk.half, LLR_SEL_SYS, {segment, local_index[0]}, local_index >> 1,
              blk.ls[item] & 6'h3f, 2'b01);
      end else if (item < 2 * int'(blk.k)) begin
        int position = item - blk.k;
        bit segment = (position >= int'(m));
        int local_index = position - (segment ? m : 0);
        bit [1:0] bank = {segment, local_index[0]};
        int offset = local_index >> 1;
        int lp1 = blk.lp1[position] & 6'h3f;
        int lp2 = blk.lp2[position] & 6'h3f;
        if (rng.chance(settings.split_parity_percent)) begin
          // Each half carries a wrong value in the field its mask leaves alone.
          write(blk.half, LLR_SEL_PAR, bank, offset, ((lp2 ^ 6'h2a) << LLR_W) | lp1, 2'b01);
          write(blk.half, LLR_SEL_PAR, bank, offset, (lp2 << LLR_W) | (lp1 ^ 6'h15), 2'b10);
        end else begin
          write(blk.half, LLR_SEL_PAR, bank, offset, (lp2 << LLR_W) | lp1, 2'b11);
        end
      end else begin
        int index = item - 2 * blk.k;
        write(blk.half, LLR_SEL_TAIL, 2'b00, index, blk.tail[index] & 6'h3f, 2'b01);
      end
    end
    vif.ldr_llr_wr_en <= 1'b0;
  endtask

  task send(tb_block blk);
    vif.ldr_dec_cb <= blk.record();
    vif.ldr_dec_cb_valid <= 1'b1;
    do @(posedge vif.clk_i); while (!(vif.ldr_dec_cb_valid && vif.dec_ldr_cb_ready));
    blk.accept_cycle = vif.cycle;
    scoreboard.push(blk);
    vif.ldr_dec_cb_valid <= 1'b0;
    vif.ldr_dec_cb <= settings.idle_garbage ? kfec_cb_t'({rng.next(), rng.next()}) : '0;
    sent++;
    half_used[blk.half]++;
  endtask

  task run();
    tb_block blk;
    forever begin
      blocks.get(blk);
      repeat (rng.range(0, settings.record_gap_max)) @(posedge vif.clk_i);

      // FREE HALF, ALTERNATING WHEN BOTH ARE FREE
      @(posedge vif.clk_i);
      while (vif.llr_ldr_free == 2'b00) @(posedge vif.clk_i);
      if (vif.llr_ldr_free[prefer_half]) blk.half = prefer_half;
      else blk.half = !prefer_half;
      prefer_half = !blk.half;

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
  bit [HD_WORD_W-1:0] data[$];
  int unsigned delay;
endclass

// MONITOR: DECODED BLOCKS AND THEIR HARD-DECISION COPIES
class tb_monitor;
  virtual tb_turbo_dec_if vif;
  tb_settings settings;
  tb_scoreboard scoreboard;
  kfec_tb_rng rng;
  semaphore read_port;
  bit [HD_WORD_W-1:0] responses[$];
  longint unsigned request_cycles[$];
  tb_held held[$];
  int unsigned handed_out;
  int unsigned rereads;
  bit hold_ready_low;  // stop accepting blocks

  function new(virtual tb_turbo_dec_if vif, tb_settings settings, tb_scoreboard scoreboard,
               longint unsigned seed);
    this.vif = vif;
    this.settings = settings;
    this.scoreboard = scoreboard;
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

  task collect();
    forever begin
      @(posedge vif.clk_i);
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
  task read_copy(bit copy, int unsigned words, output bit [HD_WORD_W-1:0] data[$]);
    read_port.get(1);
    responses.delete();
    request_cycles.delete();
    for (int w = 0; w < int'(words); w++) begin
      while (rng.chance(
          settings.read_gap_percent
      )) begin
        vif.out_dec_hd_rd_en <= 1'b0;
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
      kfec_tb_log::error($sformatf(
                         "%0d hard-decision words returned of %0d", responses.size(), words));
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
        read_copy(held[0].out.copy, held[0].data.size(), again);
        rereads++;
        foreach (again[w]) begin
          if (again[w] != held[0].data[w]) begin
            kfec_tb_log::error($sformatf(
                               "copy %0d (tag %0d, K=%0d) changed while held: word %0d was %04h, now %04h",
                               held[0].out.copy,
                               held[0].out.tag,
                               held[0].out.k,
                               w,
                               held[0].data[w],
                               again[w]
                               ));
            break;
          end
        end
      end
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
    forever begin
      // BACKPRESSURE
      vif.out_dec_ready <= !hold_ready_low && !rng.chance(settings.out_stall_percent);
      @(posedge vif.clk_i);
      if (!(vif.dec_out_valid && vif.out_dec_ready)) continue;
      out   = vif.dec_out_block;
      cycle = vif.cycle;
      vif.out_dec_ready <= 1'b0;
      handed_out++;
      foreach (held[i]) begin
        kfec_tb_log::check(held[i].out.copy != out.copy, $sformatf(
                           "copy %0d handed out while still held", out.copy));
      end
      copy = new();
      copy.out = out;
      read_copy(out.copy, (int'(out.k) + HD_WORD_W - 1) / HD_WORD_W, copy.data);
      scoreboard.check(out, copy.data, cycle);
      copy.delay = rng.range(0, settings.release_delay_max);
      held.push_back(copy);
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
