// SCOREBOARD
class tb_vit_scoreboard;
  int unsigned seed;
  string test_name;
  tb_vit_block expected[$];
  tb_vit_block done[$];
  int unsigned compared_blocks;
  int unsigned compared_bits;
  int unsigned killed_blocks;
  int unsigned failed_blocks;
  int unsigned handed_out;
  int unsigned lost_to_reset;
  int unsigned data_blocks;  // blocks whose sent data is known
  int unsigned data_bit_errors;  // model decisions against that data, for information
  int max_pair;
  int max_span;
  longint unsigned last_progress;

  function void push(tb_vit_block blk);
    expected.push_back(blk);
  endfunction

  function void flush();
    foreach (expected[i]) kfec_tb_log::debug($sformatf("%s lost to reset", expected[i].describe()));
    lost_to_reset += expected.size();
    expected.delete();
  endfunction

  function void failure_case(tb_vit_block blk, string expected_text, string seen_text);
    failed_blocks++;
    $display("FAILURE CASE: seed=%0d test=%s %s; expected %s; seen %s", seed, test_name,
             blk.describe(), expected_text, seen_text);
  endfunction

  // Record of a block handed out, in acceptance order.
  function tb_vit_block hand_out(kfec_dec_out_t out, longint unsigned cycle);
    tb_vit_block blk;
    last_progress = cycle;
    handed_out++;
    if (expected.size() == 0) begin
      kfec_tb_log::error($sformatf(
                         "decoded block tag %0d K=%0d with none outstanding", out.tag, out.k));
      return null;
    end
    blk = expected.pop_front();
    blk.out_cycle = cycle;
    blk.handed_out = 1'b1;
    done.push_back(blk);
    kfec_tb_log::check(out.tag == TAG_W'(blk.tag) && out.k == K_W'(blk.k), $sformatf(
                       "%s: handed out as tag %0d K=%0d", blk.describe(), out.tag, out.k));
    kfec_tb_log::check(
        out.cb_index == C_W'(blk.cb_index) && out.first == blk.first && out.last == blk.last,
        $sformatf(
        "%s: cb_index %0d first %0d last %0d, expected %0d %0d %0d",
        blk.describe(),
        out.cb_index,
        out.first,
        out.last,
        blk.cb_index,
        blk.first,
        blk.last
        ));
    kfec_tb_log::check(
        out.copy == 1'b0 && out.filler == '0 && out.crc_sel == CRC_SEL_NONE &&
                       out.et_crc_pass == 1'b0 && out.half_iters == '0,
        $sformatf(
        "%s: copy %0d filler %0d crc_sel %s et_crc_pass %0d half_iters %0d, all expected 0",
        blk.describe(),
        out.copy,
        out.filler,
        out.crc_sel.name(),
        out.et_crc_pass,
        out.half_iters
        ));
    kfec_tb_log::check(blk.llr_released, $sformatf(
                       "%s: handed out before its LLR half was released", blk.describe()));
    return blk;
  endfunction

  // Every decoded bit, and zeros above K in the last word.
  function void compare(tb_vit_block blk, bit [HD_WORD_W-1:0] words[]);
    int first_bad = -1;
    int unsigned mismatches = 0;
    int unsigned total = words.size() * HD_WORD_W;

    if (blk.model.bound_errors != 0) begin
      foreach (blk.model.bound_messages[i]) kfec_tb_log::info(blk.model.bound_messages[i]);
      kfec_tb_log::error(
          $sformatf(
          "%s: %0d metric bound violations in the model", blk.describe(), blk.model.bound_errors));
    end
    if (blk.model.max_pair > max_pair) max_pair = blk.model.max_pair;
    if (blk.model.max_span > max_span) max_span = blk.model.max_span;
    if (blk.killed) begin
      killed_blocks++;
      return;
    end

    if (blk.data_known) begin
      int unsigned errors = 0;
      for (int i = 0; i < int'(blk.k); i++) if (blk.model.decisions[i] != blk.data[i]) errors++;
      data_blocks++;
      data_bit_errors += errors;
      if (blk.noiseless) begin
        kfec_tb_log::check(
            errors == 0, $sformatf(
            "%s: model decodes %0d bits of a noiseless block wrong", blk.describe(), errors));
      end
    end

    for (int i = 0; i < int'(total); i++) begin
      bit want = (i < int'(blk.k)) ? blk.model.decisions[i] : 1'b0;
      if (words[i/HD_WORD_W][i%HD_WORD_W] !== want) begin
        if (first_bad < 0) first_bad = i;
        mismatches++;
      end
    end
    compared_bits += blk.k;
    compared_blocks++;
    if (first_bad >= 0) begin
      string above = "";
      if (first_bad >= int'(blk.k)) above = " (above K)";
      failure_case(blk, $sformatf(
                   "c[%0d]=%0d (model best end state %0d)",
                   first_bad,
                   (first_bad < int'(blk.k)) ? blk.model.decisions[first_bad] : 0,
                   blk.model.best_state
                   ), $sformatf(
                   "c[%0d]=%0d, first differing bit %0d, %0d of %0d bits differ%s",
                   first_bad,
                   words[first_bad/HD_WORD_W][first_bad%HD_WORD_W],
                   first_bad,
                   mismatches,
                   total,
                   above
                   ));
      kfec_tb_log::error(
          $sformatf("%s: decision %0d differs (%0d bits)", blk.describe(), first_bad, mismatches));
    end else begin
      kfec_tb_log::checks++;
      kfec_tb_log::debug($sformatf("%s: %0d bits match", blk.describe(), blk.k));
    end
  endfunction
endclass

// LLR BUFFER MODEL
// Two halves of four banks each. Data is valid two cycles after a read and held until the next.
// A half is scrambled when it is released, so a read after the release returns garbage.
class tb_vit_llr_buf;
  typedef enum int {
    HALF_FREE,
    HALF_LOADED,
    HALF_CLAIMED
  } half_state_e;

  localparam int unsigned SLOTS = 1 << LLR_OFFSET_W;
  localparam int unsigned SCRAMBLED_SLOTS = CC_K_MAX / LLR_BANKS;

  virtual tb_viterbi_if vif;
  kfec_tb_rng rng;
  logic [LLR_W-1:0] sys[2][LLR_BANKS][SLOTS];
  logic [2*LLR_W-1:0] par[2][LLR_BANKS][SLOTS];
  half_state_e state[2];
  tb_vit_block owner[2];
  longint unsigned free_since[2];

  bit stage_valid;
  logic [LLR_BANKS-1:0][LLR_W-1:0] stage_sys;
  logic [LLR_BANKS-1:0][2*LLR_W-1:0] stage_par;

  int unsigned claims[2];
  int unsigned releases[2];
  longint unsigned reads;

  function new(virtual tb_viterbi_if vif, longint unsigned seed);
    this.vif = vif;
    rng = new(seed);
    for (int h = 0; h < 2; h++) begin
      for (int b = 0; b < int'(LLR_BANKS); b++) begin
        for (int i = 0; i < int'(SLOTS); i++) begin
          sys[h][b][i] = LLR_W'(rng.next());
          par[h][b][i] = (2 * LLR_W)'(rng.next());
        end
      end
    end
    reset();
  endfunction

  function void scramble(bit half);
    for (int b = 0; b < int'(LLR_BANKS); b++) begin
      for (int i = 0; i < int'(SCRAMBLED_SLOTS); i++) begin
        bit [63:0] word = rng.next();
        sys[half][b][i] = word[LLR_W-1:0];
        par[half][b][i] = word[32+:2*LLR_W];
      end
    end
  endfunction

  function void reset();
    for (int h = 0; h < 2; h++) begin
      state[h] = HALF_FREE;
      owner[h] = null;
      free_since[h] = 0;
    end
    stage_valid = 1'b0;
  endfunction

  function bit is_free(bit half, longint unsigned cycle, int unsigned delay);
    return state[half] == HALF_FREE && cycle >= free_since[half] + delay;
  endfunction

  // Position k lies in segment half h = (k >= M), M = ceil(K/2), at index i = k - h M, which is
  // bank 2 h + i mod 2 at offset i / 2.
  function void load(bit half, tb_vit_block blk);
    int unsigned m = (blk.k + 1) / 2;
    scramble(half);
    for (int k = 0; k < int'(blk.k); k++) begin
      int segment = (k >= int'(m)) ? 1 : 0;
      int index = k - segment * int'(m);
      int bank = 2 * segment + index % 2;
      int offset = index / 2;
      sys[half][bank][offset] = LLR_W'(blk.ls[k]);
      par[half][bank][offset] = {LLR_W'(blk.lp2[k]), LLR_W'(blk.lp1[k])};
    end
    state[half] = HALF_LOADED;
    owner[half] = blk;
    blk.half = half;
  endfunction

  function void step(longint unsigned cycle);
    bit accept = vif.ldr_vit_cb_valid && vif.vit_ldr_cb_ready;

    // OUTPUT REGISTER
    if (stage_valid) begin
      vif.llr_vit_rd_sys_data <= stage_sys;
      vif.llr_vit_rd_par_data <= stage_par;
    end

    // CLAIM
    if (accept) begin
      bit half = vif.ldr_vit_cb.half;
      if (!(vif.vit_llr_claim && vif.vit_llr_claim_half == half)) begin
        kfec_tb_log::error($sformatf(
                           "record of half %0d accepted without its claim (claim %0b half %0b)",
                           half,
                           vif.vit_llr_claim,
                           vif.vit_llr_claim_half
                           ));
      end
      if (state[half] != HALF_LOADED) begin
        kfec_tb_log::error($sformatf("half %0d claimed in state %s", half, state[half].name()));
      end else begin
        kfec_tb_log::checks++;
      end
      state[half] = HALF_CLAIMED;
      claims[half]++;
    end else if (vif.vit_llr_claim) begin
      kfec_tb_log::error($sformatf(
                         "half %0d claimed outside a record handshake", vif.vit_llr_claim_half));
    end

    // READ
    stage_valid = vif.vit_llr_rd_en;
    if (vif.vit_llr_rd_en) begin
      bit half = vif.vit_llr_rd_half;
      int unsigned sys_offset[2];
      int unsigned par_offset = vif.vit_llr_rd_par_offset;
      sys_offset[0] = vif.vit_llr_rd_sys_offset[0];
      sys_offset[1] = vif.vit_llr_rd_sys_offset[1];
      reads++;
      if (state[half] != HALF_CLAIMED) begin
        kfec_tb_log::error(
            $sformatf(
            "read of half %0d (offset %0d) in state %s", half, par_offset, state[half].name()));
      end
      for (int b = 0; b < int'(LLR_BANKS); b++) begin
        stage_sys[b] = sys[half][b][sys_offset[b%2]];
        stage_par[b] = par[half][b][par_offset];
      end
    end

    // RELEASE
    if (vif.vit_llr_release) begin
      bit half = vif.vit_llr_release_half;
      if (state[half] != HALF_CLAIMED) begin
        kfec_tb_log::error($sformatf("half %0d released in state %s", half, state[half].name()));
      end else begin
        kfec_tb_log::checks++;
        if (owner[half] != null) begin
          owner[half].llr_released = 1'b1;
        end
        state[half] = HALF_FREE;
        owner[half] = null;
        free_since[half] = cycle;
        releases[half]++;
        scramble(half);
      end
    end
  endfunction
endclass

// LOADER: FILLS A FREE HALF AND PRESENTS THE CODE-BLOCK RECORD
class tb_vit_loader;
  virtual tb_viterbi_if vif;
  tb_vit_settings settings;
  tb_vit_scoreboard scoreboard;
  tb_vit_llr_buf llr;
  kfec_tb_rng rng;
  tb_vit_block pending[$];
  tb_vit_block current;
  tb_vit_block first_after_reset;  // presented in the first cycle after the next reset
  bit presenting;
  bit hold;  // send nothing new
  bit prefer_half;
  int unsigned gap_left;
  int unsigned sent;
  int unsigned half_used[2];
  int unsigned dropped;
  int unsigned first_cycle_records;
  int unsigned first_cycle_accepts;
  longint unsigned first_cycle;  // first cycle after the last reset

  function new(virtual tb_viterbi_if vif, tb_vit_settings settings, tb_vit_scoreboard scoreboard,
               tb_vit_llr_buf llr, longint unsigned seed);
    this.vif = vif;
    this.settings = settings;
    this.scoreboard = scoreboard;
    this.llr = llr;
    rng = new(seed);
  endfunction

  function void idle_record();
    vif.ldr_vit_cb_valid <= 1'b0;
    vif.ldr_vit_cb <= settings.idle_garbage ? kfec_cb_t'({rng.next(), rng.next()}) : '0;
  endfunction

  function void reset();
    if (presenting) begin
      dropped++;
      kfec_tb_log::debug($sformatf("%s dropped by reset before acceptance", current.describe()));
    end
    presenting = 1'b0;
    current = null;
    gap_left = 0;
    idle_record();
  endfunction

  function void present(tb_vit_block blk, bit half);
    llr.load(half, blk);
    current = blk;
    presenting = 1'b1;
    vif.ldr_vit_cb_valid <= 1'b1;
    vif.ldr_vit_cb <= blk.record();
  endfunction

  // Called at the clock edge that ends reset.
  function void reset_release(longint unsigned cycle);
    first_cycle = cycle + 1;
    if (first_after_reset != null) begin
      present(first_after_reset, rng.chance(50));
      first_after_reset = null;
      first_cycle_records++;
    end
  endfunction

  function void step(longint unsigned cycle);
    if (presenting) begin
      if (!(vif.ldr_vit_cb_valid && vif.vit_ldr_cb_ready)) return;
      current.accept_cycle = cycle;
      current.accepted = 1'b1;
      scoreboard.last_progress = cycle;
      if (cycle == first_cycle) first_cycle_accepts++;
      scoreboard.push(current);
      sent++;
      half_used[current.half]++;
      presenting = 1'b0;
      current = null;
      gap_left = rng.range(0, settings.record_gap_max);
      idle_record();
    end

    if (gap_left > 0) begin
      gap_left--;
      return;
    end
    if (hold || pending.size() == 0) return;
    begin
      int unsigned delay = rng.range(0, settings.reload_delay_max);
      bit half;
      if (llr.is_free(prefer_half, cycle, delay)) half = prefer_half;
      else if (llr.is_free(!prefer_half, cycle, delay)) half = !prefer_half;
      else return;
      prefer_half = !half;
      present(pending.pop_front(), half);
    end
  endfunction
endclass

// OUTPUT UNIT: ACCEPTS DECODED BLOCKS, READS THEIR BITS, RELEASES THEM
class tb_vit_output;
  typedef enum int {
    OUT_WAIT,
    OUT_READ,
    OUT_HOLD,
    OUT_REREAD,
    OUT_RELEASE
  } out_state_e;

  virtual tb_viterbi_if vif;
  tb_vit_settings settings;
  tb_vit_scoreboard scoreboard;
  kfec_tb_rng rng;
  out_state_e state;
  tb_vit_block current;
  bit [HD_WORD_W-1:0] words[];
  bit [HD_WORD_W-1:0] again[];
  int unsigned to_issue[$];
  int unsigned received;
  longint unsigned request_cycle[$];
  int unsigned request_addr[$];
  int unsigned hold_left;
  bit stop_ready;  // accept no decoded block
  longint unsigned release_cycle;  // last cycle with out_vit_hd_release_i high
  int unsigned rereads;
  longint unsigned requests;

  function new(virtual tb_viterbi_if vif, tb_vit_settings settings, tb_vit_scoreboard scoreboard,
               longint unsigned seed);
    this.vif = vif;
    this.settings = settings;
    this.scoreboard = scoreboard;
    rng = new(seed);
    reset();
  endfunction

  function void reset();
    state   = OUT_WAIT;
    current = null;
    to_issue.delete();
    request_cycle.delete();
    request_addr.delete();
    received = 0;
    vif.out_vit_ready <= 1'b0;
    vif.out_vit_hd_rd_en <= 1'b0;
    vif.out_vit_hd_rd_addr <= '0;
    vif.out_vit_hd_release <= 1'b0;
  endfunction

  function bit idle();
    return state == OUT_WAIT;
  endfunction

  function void start_pass(int unsigned count);
    to_issue.delete();
    for (int w = 0; w < int'(count); w++) to_issue.push_back(w);
    if (settings.read_shuffle) begin
      for (int i = int'(count) - 1; i > 0; i--) begin
        int j = rng.range(0, i);
        int unsigned swap = to_issue[i];
        to_issue[i] = to_issue[j];
        to_issue[j] = swap;
      end
    end
    received = 0;
  endfunction

  function void responses(longint unsigned cycle);
    bit due = request_cycle.size() > 0 && request_cycle[0] + 3 == cycle;
    if (vif.vit_out_hd_rd_valid !== 1'b1) begin
      if (due) begin
        kfec_tb_log::error(
            $sformatf(
            "no hard-decision data 3 cycles after the request of word %0d", request_addr[0]));
        void'(request_cycle.pop_front());
        void'(request_addr.pop_front());
      end
      return;
    end
    if (!due) begin
      kfec_tb_log::error("hard-decision data without a request 3 cycles earlier");
      return;
    end
    begin
      int unsigned addr = request_addr.pop_front();
      void'(request_cycle.pop_front());
      if (state == OUT_REREAD) again[addr] = vif.vit_out_hd_rd_data;
      else words[addr] = vif.vit_out_hd_rd_data;
      received++;
    end
  endfunction

  function void issue();
    if (to_issue.size() > 0 && !rng.chance(settings.read_gap_percent)) begin
      vif.out_vit_hd_rd_en   <= 1'b1;
      vif.out_vit_hd_rd_addr <= HD_ADDR_W'(to_issue.pop_front());
    end else begin
      vif.out_vit_hd_rd_en   <= 1'b0;
      vif.out_vit_hd_rd_addr <= HD_ADDR_W'(rng.next());
    end
  endfunction

  function void step(longint unsigned cycle);
    responses(cycle);
    if (vif.out_vit_hd_rd_en) begin
      request_cycle.push_back(cycle);
      request_addr.push_back(vif.out_vit_hd_rd_addr);
      requests++;
    end
    if (vif.vit_out_valid && scoreboard.expected.size() > 0 &&
        scoreboard.expected[0].valid_cycle == 0) begin
      scoreboard.expected[0].valid_cycle = cycle;
    end

    case (state)
      OUT_WAIT: begin
        if (vif.vit_out_valid && vif.out_vit_ready) begin
          current = scoreboard.hand_out(vif.vit_out_block, cycle);
          vif.out_vit_ready <= 1'b0;
          if (current == null) return;
          words = new[(current.k + HD_WORD_W - 1) / HD_WORD_W];
          start_pass(words.size());
          state = OUT_READ;
          issue();
        end else begin
          vif.out_vit_ready <= !stop_ready && !rng.chance(settings.out_stall_percent);
        end
      end
      OUT_READ, OUT_REREAD: begin
        if (received == words.size()) begin
          vif.out_vit_hd_rd_en <= 1'b0;
          if (state == OUT_READ) begin
            scoreboard.compare(current, words);
            hold_left = rng.range(0, settings.release_delay_max);
            state = OUT_HOLD;
          end else begin
            rereads++;
            foreach (again[w]) begin
              if (again[w] != words[w] && !current.killed) begin
                kfec_tb_log::error($sformatf(
                                   "%s: word %0d changed while held, was %04h, now %04h",
                                   current.describe(),
                                   w,
                                   words[w],
                                   again[w]
                                   ));
                break;
              end
            end
            state = OUT_RELEASE;
          end
        end else begin
          issue();
        end
      end
      OUT_HOLD: begin
        if (hold_left > 0) begin
          hold_left--;
        end else if (settings.reread) begin
          again = new[words.size()];
          start_pass(words.size());
          state = OUT_REREAD;
          issue();
        end else begin
          state = OUT_RELEASE;
        end
      end
      OUT_RELEASE: begin
        if (vif.out_vit_hd_release) begin
          release_cycle = cycle;
          vif.out_vit_hd_release <= 1'b0;
          current = null;
          state   = OUT_WAIT;
          vif.out_vit_ready <= !stop_ready && !rng.chance(settings.out_stall_percent);
        end else begin
          vif.out_vit_hd_release <= 1'b1;
        end
      end
      default: ;
    endcase
  endfunction
endclass
