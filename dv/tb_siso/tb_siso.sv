// Unit testbench of one radix-4 SISO engine against a one-step-at-a-time model.
module tb_siso;
  import kfec_pkg::*;
  import kfec_turbo_pkg::*;
  import kfec_ref_pkg::*;
  import tb_siso_pkg::*;

  localparam realtime CLOCK_PERIOD = 10ns;
  localparam int DRAIN_LIMIT = 200;  // cycles from the last pair to an idle engine
  localparam int EXTREME_LLRS[6] = '{-32, 31, -128, 127, -31, 0};
  localparam string PLACE_NAMES[STAR_PLACES] = '{
      "forward",
      "backward",
      "output pairs",
      "output halves",
      "output root"
  };

  // Tables of eight different entries, so that a wrong index always changes a correction
  localparam int DISTINCT_TABLES[4][8] = '{
      '{7, 6, 5, 4, 3, 2, 1, 0},
      '{0, 1, 2, 3, 4, 5, 6, 7},
      '{3, 6, 1, 4, 7, 2, 5, 0},
      '{5, 2, 7, 4, 1, 6, 3, 0}
  };

  typedef enum int {
    INPUT_UNIFORM,
    INPUT_EXTREME,
    INPUT_CODEWORD,
    INPUT_SPREAD,
    INPUT_PRESET  // start vectors and inputs already in the model
  } input_mode_e;

  typedef enum int {
    TABLE_MAXLOG,    // max-log mode, with a table that must be ignored
    TABLE_RESET,
    TABLE_ZERO,
    TABLE_SEVEN,
    TABLE_RANDOM,
    TABLE_DISTINCT,
    TABLE_MIXED
  } table_kind_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  // DESIGN
  logic                                 start;
  logic                                 clear;
  logic                [       M_W-1:0] segment_m;
  logic                                 code;
  logic                                 nii_valid;
  kfec_logmap_t                         logmap;
  kfec_metric_vec_t                     alpha_init;
  kfec_metric_vec_t                     beta_last;
  logic                                 pair_valid;
  kfec_siso_pair_t                      pair;
  logic                                 out_valid;
  kfec_siso_out_pair_t                  out_pair;
  logic                                 nii_rd_en;
  logic                [NII_ADDR_W-1:0] nii_rd_addr;
  kfec_nii_vec_t                        nii_rd_data;
  logic                                 nii_wr_en;
  logic                [NII_ADDR_W-1:0] nii_wr_addr;
  kfec_nii_vec_t                        nii_wr_data;
  logic                                 alpha_end_valid;
  kfec_nii_vec_t                        alpha_end;
  logic                                 beta_start_valid;
  kfec_nii_vec_t                        beta_start;
  logic                                 busy;

  kfec_siso u_siso (
      .clk_i                      (clk),
      .rst_ni                     (rst_n),
      .ctrl_siso_start_i          (start),
      .ctrl_siso_clear_i          (clear),
      .ctrl_siso_m_i              (segment_m),
      .ctrl_siso_code_i           (code),
      .ctrl_siso_nii_valid_i      (nii_valid),
      .ctrl_siso_logmap_i         (logmap),
      .ctrl_siso_alpha_init_i     (alpha_init),
      .ctrl_siso_beta_last_i      (beta_last),
      .fetch_siso_pair_valid_i    (pair_valid),
      .fetch_siso_pair_i          (pair),
      .siso_mem_out_valid_o       (out_valid),
      .siso_mem_out_o             (out_pair),
      .siso_mem_nii_rd_en_o       (nii_rd_en),
      .siso_mem_nii_rd_addr_o     (nii_rd_addr),
      .mem_siso_nii_rd_data_i     (nii_rd_data),
      .siso_mem_nii_wr_en_o       (nii_wr_en),
      .siso_mem_nii_wr_addr_o     (nii_wr_addr),
      .siso_mem_nii_wr_data_o     (nii_wr_data),
      .siso_mem_alpha_end_valid_o (alpha_end_valid),
      .siso_mem_alpha_end_o       (alpha_end),
      .siso_mem_beta_start_valid_o(beta_start_valid),
      .siso_mem_beta_start_o      (beta_start),
      .siso_ctrl_busy_o           (busy)
  );

  // TEST STATE
  tb_siso_model model;
  kfec_ref_turbo_dec ref_dec;
  int unsigned errors = 0;
  int unsigned segments_done = 0;
  int unsigned steps_checked = 0;
  int unsigned nii_reads = 0;
  int unsigned largest_span = 0;
  int unsigned largest_pair[2] = '{0, 0};  // by mode, max-log first
  int unsigned largest_flat[2] = '{0, 0};
  int unsigned segments_by_mode[2] = '{0, 0};
  int unsigned shifts_seen[2][4];
  table_kind_e table_kind = TABLE_MAXLOG;
  int unsigned mode_count = 0;
  kfec_ref_logmap_t segment_mode;
  int longest_drain = 0;  // cycles from the last pair to an idle engine
  int trellis_next[STATES][2];
  int trellis_parity[STATES][2];

  // INDEX COVERAGE
  // The step model counts one max* per radix-2 compare and per node of the output tree, and
  // the engine's grouped two-step compare sees the same differences. Only finished log-MAP
  // segments count, and a table of equal entries is left out, because there the index
  // cannot change an output.
  index_count_t index_taken;
  int unsigned index_segments = 0;

  bit run_active = 1'b0;  // outputs belong to the model's segment
  bit run_aborted = 1'b0;  // cleared, so no output may follow
  bit abort_by_reset = 1'b0;  // abandon a segment by a reset in place of a clear
  bit step_seen[];
  bit step_half[];
  bit step_ref[];
  int nii_writes_seen;
  int nii_writes_expected;
  int alpha_end_seen;
  int beta_start_seen;

  // NII MEMORY
  // Read data is valid only in the cycle after a read, and is random in every other cycle.
  kfec_nii_vec_t nii_memory[2**NII_ADDR_W];

  always @(posedge clk) begin
    if (nii_rd_en) begin
      nii_rd_data <= nii_memory[nii_rd_addr];
      nii_reads++;
    end else begin
      nii_rd_data <= kfec_nii_vec_t'({$urandom(), $urandom()});
    end
    if (nii_wr_en) nii_memory[nii_wr_addr] <= nii_wr_data;
  end

  function automatic void error(string text);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, text);
  endfunction

  function automatic bit nii_matches(kfec_nii_vec_t seen, const ref vector_t expected);
    if (expected[0] != 0) return 1'b0;
    for (int s = 1; s < STATES; s++) begin
      if (int'($signed(seen[s])) != expected[s]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic string nii_text(const ref vector_t v);
    string text = "";
    foreach (v[s]) text = {text, $sformatf(" %0d", v[s])};
    return text;
  endfunction

  // One step of an output pair.
  function automatic void check_step(kfec_siso_out_t out, int t);
    int ext_seen = int'($signed(out.ext));
    bit changed_expected;
    if (t >= model.m) begin
      error($sformatf("output of step %0d beyond M = %0d", t, model.m));
      return;
    end
    if (step_seen[t]) begin
      error($sformatf("step %0d output twice", t));
      return;
    end
    step_seen[t] = 1'b1;
    steps_checked++;
    changed_expected = model.decision[t] ^ step_ref[t];
    if (out.half != step_half[t] || ext_seen != model.ext[t]
        || out.decision != model.decision[t] || out.changed != changed_expected) begin
      error($sformatf(
            "%s M %0d step %0d: half %0d ext %0d d %0d changed %0d, expected %0d %0d %0d %0d",
            mode_text(
                model.mode
            ),
            model.m,
            t,
            out.half,
            ext_seen,
            out.decision,
            out.changed,
            step_half[t],
            model.ext[t],
            model.decision[t],
            changed_expected
            ));
    end
  endfunction

  // MONITOR
  always @(posedge clk) begin
    if (rst_n) begin
      if (out_valid) begin
        if (!run_active || run_aborted) begin
          error("output pair outside a segment");
        end else begin
          for (int p = 0; p < PAIR; p++) begin
            check_step(out_pair[p], 2 * int'(out_pair[p].offset) + p);
          end
        end
      end

      if (nii_wr_en) begin
        if (!run_active || run_aborted) begin
          error("NII write outside a segment");
        end else if (!model.nii_write_valid[nii_wr_addr]) begin
          error($sformatf("unexpected NII write to %0d", nii_wr_addr));
        end else begin
          if (!nii_matches(nii_wr_data, model.nii_write[nii_wr_addr])) begin
            error($sformatf(
                  "NII write %0d differs, expected%s",
                  nii_wr_addr,
                  nii_text(
                      model.nii_write[nii_wr_addr]
                  )
                  ));
          end
          model.nii_write_valid[nii_wr_addr] = 1'b0;
          model.nii_ram[nii_wr_addr] = model.nii_write[nii_wr_addr];
          nii_writes_seen++;
        end
      end

      if (alpha_end_valid) begin
        if (!run_active || run_aborted) error("alpha end outside a segment");
        else if (!nii_matches(alpha_end, model.alpha_end)) begin
          error($sformatf("alpha at M differs, expected%s", nii_text(model.alpha_end)));
        end
        alpha_end_seen++;
      end

      if (beta_start_valid) begin
        if (!run_active || run_aborted) error("beta start outside a segment");
        else if (!nii_matches(beta_start, model.beta_start)) begin
          error($sformatf("beta at 0 differs, expected%s", nii_text(model.beta_start)));
        end
        beta_start_seen++;
      end
    end
  end

  // DECODING MODE
  // Max-log segments get a table that changes from segment to segment without drawing
  // from the random sequence, so the max-log tests see the stimulus they always had.
  function automatic void next_mode();
    table_kind_e kind = table_kind;
    if (kind == TABLE_MIXED) kind = table_kind_e'($urandom_range(TABLE_RANDOM));
    segment_mode.enable = (kind != TABLE_MAXLOG);
    segment_mode.shift  = mode_count % 4;
    for (int i = 0; i < 8; i++) begin
      case (kind)
        TABLE_MAXLOG:   segment_mode.entry[i] = (5 * mode_count + 3 * i + 1) % 8;
        TABLE_ZERO:     segment_mode.entry[i] = 0;
        TABLE_SEVEN:    segment_mode.entry[i] = 7;
        TABLE_RANDOM:   segment_mode.entry[i] = $urandom_range(7);
        TABLE_DISTINCT: segment_mode.entry[i] = DISTINCT_TABLES[(mode_count/4)%4][i];
        default:        segment_mode.entry[i] = 0;
      endcase
    end
    if (kind == TABLE_RESET) begin
      segment_mode = kfec_ref_turbo_dec::logmap_mode(1'b1, kfec_ref_turbo_dec::LOGMAP_TABLE_RESET);
    end
    mode_count++;
  endfunction

  function automatic kfec_logmap_t design_mode(kfec_ref_logmap_t mode);
    kfec_logmap_t value;
    value.enable = mode.enable;
    value.correction.shift = LOGMAP_SHIFT_W'(mode.shift);
    for (int i = 0; i < 8; i++) value.correction.entry[i] = LOGMAP_ENTRY_W'(mode.entry[i]);
    return value;
  endfunction

  function automatic string mode_text(kfec_ref_logmap_t mode);
    string text;
    if (!mode.enable) return "max-log";
    text = $sformatf("log-MAP S %0d T", mode.shift);
    foreach (mode.entry[i]) text = {text, $sformatf(" %0d", mode.entry[i])};
    return text;
  endfunction

  function automatic bit unequal_entries(kfec_ref_logmap_t mode);
    foreach (mode.entry[i]) if (mode.entry[i] != mode.entry[0]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void count_indices();
    if (!model.mode.enable || !unequal_entries(model.mode)) return;
    foreach (index_taken[place, index]) begin
      index_taken[place][index] += model.index_count[place][index];
    end
    index_segments++;
  endfunction

  // Every index in every place, wherever a table of unequal entries ran. The reset, random,
  // distinct and mixed kinds must run one.
  function automatic void report_indices();
    if (index_segments == 0) begin
      if (table_kind inside {TABLE_RESET, TABLE_RANDOM, TABLE_DISTINCT, TABLE_MIXED}) begin
        error("no log-MAP segment with unequal table entries finished");
      end else begin
        $display("table index: no finished log-MAP segment with unequal table entries");
      end
      return;
    end
    $display("table index 0..7 of log-MAP max*, %0d segments with unequal table entries:",
             index_segments);
    for (int place = 0; place < STAR_PLACES; place++) begin
      string text = $sformatf("  %-14s", PLACE_NAMES[place]);
      for (int index = 0; index < TABLE_ENTRIES; index++) begin
        text = {text, $sformatf(" %9d", index_taken[place][index])};
        if (index_taken[place][index] == 0) begin
          error($sformatf("table index %0d never taken in the %s", index, PLACE_NAMES[place]));
        end
      end
      $display("%s", text);
    end
  endfunction

  // INPUT VECTORS
  function automatic kfec_metric_vec_t metric_vec(const ref vector_t v);
    kfec_metric_vec_t x;
    foreach (v[s]) x[s] = METRIC_W'(v[s]);
    return x;
  endfunction

  // A start vector as the decoder forms it: KNOWN, EQUAL or an expanded NII vector.
  function automatic void start_vector(output vector_t v);
    int kind = $urandom_range(2);
    foreach (v[s]) begin
      if (s == 0) v[s] = 0;
      else if (kind == 0) v[s] = -128;
      else if (kind == 1) v[s] = 0;
      else v[s] = $urandom_range(2 * NII_CLAMP) - NII_CLAMP;
    end
  endfunction

  // Beta at the segment end: a tail vector of random tail LLRs, or a start vector.
  function automatic void end_vector(output vector_t v);
    if ($urandom_range(1)) begin
      foreach (ref_dec.tail[i]) ref_dec.tail[i] = $urandom_range(63) - 32;
      ref_dec.tail_vector(code + 1, v);
    end else begin
      start_vector(v);
    end
  endfunction

  function automatic int random_llr(input_mode_e mode, int bit_value, int scale, int limit);
    int value;
    case (mode)
      INPUT_EXTREME: begin
        value = EXTREME_LLRS[$urandom_range(5)];
        if (value < -limit) value = -limit;
        if (value >= limit) value = limit - 1;
        return value;
      end
      INPUT_CODEWORD:
      value = (bit_value ? -scale : scale) + int'($urandom_range(2 * scale)) - scale;
      default: value = int'($urandom_range(2 * limit - 1)) - limit;
    endcase
    return kfec_ref_util::sat(value, -limit, limit - 1);
  endfunction

  // Step inputs of one segment, along a random code path for INPUT_CODEWORD.
  function automatic void make_inputs(input_mode_e mode, bit first_half);
    int state = $urandom_range(STATES - 1);
    int scale = 4 + $urandom_range(24);
    for (int t = 0; t < model.m; t++) begin
      int u = $urandom_range(1);
      int parity_bit = trellis_parity[state][u];
      state = trellis_next[state][u];
      model.ls[t] = random_llr(mode, u, scale, 32);
      model.la[t] = first_half ? 0 : random_llr(mode, u, 4 * scale, 128);
      model.lp[t] = random_llr(mode, parity_bit, scale, 32);
    end
  endfunction

  task automatic drive_pairs(int pairs, int gap_pct);
    for (int k = 0; k < pairs; k++) begin
      while ($urandom_range(
          99
      ) < gap_pct) begin
        pair_valid <= 1'b0;
        pair <= kfec_siso_pair_t'({$urandom(), $urandom(), $urandom(), $urandom()});
        @(posedge clk);
      end
      pair_valid <= 1'b1;
      for (int p = 0; p < PAIR; p++) begin
        int t = 2 * k + p;
        pair[p].ls  <= LLR_W'(model.ls[t]);
        pair[p].la  <= EXT_W'(model.la[t]);
        pair[p].lp  <= LLR_W'(model.lp[t]);
        pair[p].pos <= '{ref_bit: step_ref[t], half: step_half[t], offset: LLR_OFFSET_W'(k)};
      end
      @(posedge clk);
    end
    pair_valid <= 1'b0;
    pair <= kfec_siso_pair_t'({$urandom(), $urandom(), $urandom(), $urandom()});
  endtask

  // ONE SEGMENT
  // clear_after >= 0 clears or resets the engine that many cycles after the start and
  // abandons the segment. Every output before that is still checked.
  task automatic run_segment(int m, bit code_value, bit nii_valid_value, input_mode_e mode,
                             int gap_pct, int clear_after);
    vector_t init;
    vector_t last;
    int pairs = m / 2;
    int drain;
    bit cleared = 1'b0;

    code = code_value;
    if (mode == INPUT_PRESET) begin
      init = model.alpha_init;
      last = model.beta_last;
    end else begin
      model.set_segment(m, int'(code_value), nii_valid_value);
      model.mode = segment_mode;
      start_vector(init);
      end_vector(last);
      model.alpha_init = init;
      model.beta_last  = last;
      if (mode == INPUT_SPREAD) model.spread_inputs($urandom_range(20));
      else make_inputs(mode, $urandom_range(3) == 0);
    end
    model.run();
    if (model.max_span > largest_span) largest_span = model.max_span;
    if (model.max_pair > largest_pair[model.mode.enable]) begin
      largest_pair[model.mode.enable] = model.max_pair;
    end
    if (model.max_flat > largest_flat[model.mode.enable]) begin
      largest_flat[model.mode.enable] = model.max_flat;
    end
    segments_by_mode[model.mode.enable]++;
    shifts_seen[model.mode.enable][model.mode.shift%4]++;

    step_seen = new[m];
    step_half = new[m];
    step_ref  = new[m];
    foreach (step_half[t]) begin
      step_half[t] = $urandom_range(1);
      step_ref[t]  = $urandom_range(1);
    end
    nii_writes_seen = 0;
    nii_writes_expected = 0;
    foreach (model.nii_write_valid[address]) nii_writes_expected += model.nii_write_valid[address];
    alpha_end_seen  = 0;
    beta_start_seen = 0;

    // START
    @(posedge clk);
    segment_m <= M_W'(m);
    nii_valid <= nii_valid_value;
    logmap <= design_mode(model.mode);
    beta_last <= metric_vec(last);
    start <= 1'b1;
    alpha_init <= metric_vec(init);
    run_active  = 1'b1;
    run_aborted = 1'b0;
    @(posedge clk);
    start <= 1'b0;
    alpha_init <= kfec_metric_vec_t'({$urandom(), $urandom(), $urandom()});

    // PAIRS
    if (clear_after < 0) begin
      drive_pairs(pairs, gap_pct);
    end else begin
      fork
        begin
          drive_pairs(pairs, gap_pct);
          wait (0);
        end
        begin
          repeat (clear_after) @(posedge clk);
          if (abort_by_reset) rst_n <= 1'b0;
          else clear <= 1'b1;
          cleared = 1'b1;
        end
      join_any
      disable fork;
    end

    // CLEAR OR RESET
    if (cleared) begin
      @(posedge clk);
      pair_valid <= 1'b0;
      clear <= 1'b0;
      #1;
      run_aborted = 1'b1;
      if (abort_by_reset) begin
        if (busy) error("busy in reset");
        repeat ($urandom_range(3)) @(posedge clk);
        rst_n <= 1'b1;
        @(posedge clk);
        #1;
      end
      if (busy) error("busy in the cycle after a clear or reset");
      repeat ($urandom_range(8)) @(posedge clk);
      run_active = 1'b0;
      return;
    end

    // DRAIN
    drain = 0;
    while (busy && drain < DRAIN_LIMIT) begin
      @(posedge clk);
      drain++;
    end
    if (busy) error($sformatf("still busy %0d cycles after the last pair", DRAIN_LIMIT));
    if (drain > longest_drain) longest_drain = drain;
    @(posedge clk);
    foreach (step_seen[t]) begin
      if (!step_seen[t]) begin
        error($sformatf("M %0d: no output for step %0d", m, t));
        break;
      end
    end
    if (nii_writes_seen != nii_writes_expected) begin
      error($sformatf("M %0d: %0d NII writes, expected %0d", m, nii_writes_seen, nii_writes_expected
            ));
    end
    if (alpha_end_seen != 1) error($sformatf("alpha at M given %0d times", alpha_end_seen));
    if (beta_start_seen != 1) error($sformatf("beta at 0 given %0d times", beta_start_seen));
    repeat ($urandom_range(3)) @(posedge clk);
    run_active = 1'b0;
    segments_done++;
    count_indices();
  endtask

  // A segment with every output of each window checked, then one reading its NII back.
  task automatic two_passes(int m, input_mode_e mode, int gap_pct);
    bit code_value = $urandom_range(1);
    next_mode();
    run_segment(m, code_value, 1'b0, mode, gap_pct, -1);
    run_segment(m, code_value, 1'b1, mode, gap_pct, -1);
  endtask

  // LARGEST SPREAD
  // Per mode, a beam search finds the alpha start vector and first steps that drive two
  // compared candidates furthest apart, the same backward from every tail vector of
  // full-scale tail LLRs, and the first steps that drive two-step alpha candidates through
  // different middle states furthest apart. Each result is run through the engine.
  localparam int SEARCH_STEPS = 24;
  localparam int DIRECTED_M = 64;

  function automatic void tail_llrs(int combination, output int x[3], output int z[3]);
    for (int i = 0; i < 3; i++) begin
      x[i] = combination[i] ? 31 : -32;
      z[i] = combination[i+3] ? 31 : -32;
    end
  endfunction

  // Code 1 takes its tail pairs from tail[0], tail[4]; tail[8], tail[1]; tail[5], tail[9].
  function automatic void code1_tail_vector(int combination, output vector_t v);
    int x[3];
    int z[3];
    tail_llrs(combination, x, z);
    foreach (ref_dec.tail[i]) ref_dec.tail[i] = 0;
    ref_dec.tail[0] = x[0];
    ref_dec.tail[4] = z[0];
    ref_dec.tail[8] = x[1];
    ref_dec.tail[1] = z[1];
    ref_dec.tail[5] = x[2];
    ref_dec.tail[9] = z[2];
    ref_dec.tail_vector(1, v);
  endfunction

  function automatic void set_step(int t, int lsa_value, int lp_value);
    model.ls[t] = (lsa_value > 0) ? 31 : (lsa_value < 0) ? -32 : 0;
    model.la[t] = (lsa_value > 0) ? 127 : (lsa_value < 0) ? -128 : 0;
    model.lp[t] = lp_value;
  endfunction

  task automatic largest_spread_case();
    // Max-log, then log-MAP with the reset table, all 7 at S 3, T[0] = 7 only at S 0,
    // T[7] = 7 only at S 0 and S 3, and T[4..7] = 7 at S 2
    localparam bit [31:0] TABLES[6] = '{
        kfec_ref_turbo_dec::LOGMAP_TABLE_RESET,
        32'h03ff_ffff,
        32'h0000_0007,
        32'h00e0_0000,
        32'h03e0_0000,
        32'h02ff_f000
    };
    kfec_ref_logmap_t modes[1+$size(TABLES)];
    vector_t alpha_starts[$];
    vector_t tail_starts[$];
    modes[0] = kfec_ref_turbo_dec::logmap_mode(1'b0, kfec_ref_turbo_dec::LOGMAP_TABLE_RESET);
    foreach (TABLES[i]) modes[i+1] = kfec_ref_turbo_dec::logmap_mode(1'b1, TABLES[i]);

    // KNOWN, EQUAL and every NII vector with elements at +-64
    for (int kind = 0; kind < 2 + 128; kind++) begin
      vector_t v;
      foreach (v[s]) begin
        if (s == 0) v[s] = 0;
        else if (kind == 0) v[s] = -128;
        else if (kind == 1) v[s] = 0;
        else v[s] = (((kind - 2) >> (s - 1)) & 1) ? NII_CLAMP : -NII_CLAMP;
      end
      alpha_starts.push_back(v);
    end
    for (int combination = 0; combination < 64; combination++) begin
      vector_t v;
      code1_tail_vector(combination, v);
      tail_starts.push_back(v);
    end

    foreach (modes[index]) begin
      tb_spread_search forward_search = new();
      tb_spread_search backward_search = new();
      tb_spread_search flat_search = new();
      int lsa_limit = modes[index].enable ? LSA_MAX_LOGMAP : LSA_MAX;
      int x[3];
      int z[3];
      forward_search.mode       = modes[index];
      backward_search.mode      = modes[index];
      flat_search.mode          = modes[index];
      forward_search.lsa_limit  = lsa_limit;
      backward_search.lsa_limit = lsa_limit;
      flat_search.lsa_limit     = lsa_limit;
      backward_search.backward  = 1'b1;
      flat_search.flat          = 1'b1;
      forward_search.run(alpha_starts, SEARCH_STEPS);
      backward_search.run(tail_starts, SEARCH_STEPS);
      flat_search.run(alpha_starts, SEARCH_STEPS);
      tail_llrs(backward_search.start, x, z);
      $display("%s: search found compares %0d forward, %0d backward from tail pairs", mode_text(
               modes[index]), forward_search.best, backward_search.best);
      $display("  (%0d, %0d), (%0d, %0d), (%0d, %0d), flat compare %0d", x[0], z[0], x[1], z[1],
               x[2], z[2], flat_search.best);

      // The forward result opens one segment and the flat result another, and both end
      // with the backward result.
      for (int segment = 0; segment < 2; segment++) begin
        tb_spread_search opening = segment ? flat_search : forward_search;
        model.set_segment(DIRECTED_M, 0, 1'b0);
        model.mode = modes[index];
        model.alpha_init = alpha_starts[opening.start];
        model.beta_last = tail_starts[backward_search.start];
        for (int t = 0; t < DIRECTED_M; t++) begin
          set_step(t, ($urandom_range(2) - 1) * lsa_limit, $urandom_range(1) ? 31 : -32);
        end
        for (int t = 0; t < SEARCH_STEPS; t++) begin
          set_step(t, opening.lsa[t], opening.lp[t]);
          set_step(DIRECTED_M - 1 - t, backward_search.lsa[t], backward_search.lp[t]);
        end
        run_segment(DIRECTED_M, 1'b0, 1'b0, INPUT_PRESET, segment ? 30 : 0, -1);
      end
    end
  endtask

  // FLAT COMPARE BOUND
  // Per mode, the bound on two alpha candidates through different middle states, at the
  // first two step pairs from each kind of start vector and from the third pair on from any
  // alpha vector. Then the max-log segment from KNOWN that favours, at full scale, the
  // branches of one path of the first steps, the path that spreads those candidates the
  // most, must reach the bound, and runs through the engine.
  localparam int FLAT_HISTORY = 4;
  localparam int FLAT_PATH_STEPS = 10;

  // Max-log segment from KNOWN, the first steps at full scale for the branches of the path
  // from state 0 whose inputs are the bits of word
  function automatic void favour_path(int word, const ref int rest_lsa[DIRECTED_M],
                                      const ref int rest_lp[DIRECTED_M]);
    int state = 0;
    model.set_segment(DIRECTED_M, 0, 1'b0);
    model.mode = kfec_ref_turbo_dec::logmap_mode(1'b0, kfec_ref_turbo_dec::LOGMAP_TABLE_RESET);
    foreach (model.alpha_init[s]) model.alpha_init[s] = (s == 0) ? 0 : -128;
    foreach (model.beta_last[s]) model.beta_last[s] = 0;
    for (int t = 0; t < DIRECTED_M; t++) begin
      if (t < FLAT_PATH_STEPS) begin
        int u = (word >> t) & 1;
        set_step(t, (u == 0) ? LSA_MAX : -LSA_MAX, (trellis_parity[state][u] == 0) ? 31 : -32);
        state = trellis_next[state][u];
      end else begin
        set_step(t, rest_lsa[t], rest_lp[t]);
      end
    end
  endfunction

  task automatic flat_bound_case();
    tb_flat_bound flat_bound = new();
    int bound_by_mode[2];
    int rest_lsa[DIRECTED_M];
    int rest_lp[DIRECTED_M];
    int best_word = 0;
    int best_flat = -1;

    // BOUNDS
    for (int enable = 0; enable < 2; enable++) begin
      int lsa_limit = enable ? LSA_MAX_LOGMAP : LSA_MAX;
      int late = flat_bound.bound(lsa_limit, enable, START_ANY, FLAT_HISTORY);
      int early[3][2];
      bound_by_mode[enable] = late;
      for (int start = START_KNOWN; start <= START_NII; start++) begin
        for (int pair_index = 0; pair_index < 2; pair_index++) begin
          early[start-START_KNOWN][pair_index] =
              flat_bound.bound(lsa_limit, enable, start_kind_e'(start), 2 * pair_index);
          if (early[start-START_KNOWN][pair_index] > bound_by_mode[enable]) begin
            bound_by_mode[enable] = early[start-START_KNOWN][pair_index];
          end
        end
      end
      $display("%s: flat compare bound %0d from the third step pair on",
               enable ? "log-MAP" : "max-log", late);
      $display("  first and second pair from KNOWN %0d %0d, EQUAL %0d %0d, NII %0d %0d",
               early[0][0], early[0][1], early[1][0], early[1][1], early[2][0], early[2][1]);
      if (bound_by_mode[enable] >= 512) error("the flat compare bound reaches 512");
    end

    // DIRECTED SEGMENT
    foreach (rest_lsa[t]) begin
      rest_lsa[t] = ($urandom_range(2) - 1) * LSA_MAX;
      rest_lp[t]  = $urandom_range(1) ? 31 : -32;
    end
    for (int word = 0; word < 1 << FLAT_PATH_STEPS; word++) begin
      favour_path(word, rest_lsa, rest_lp);
      model.run();
      if (model.max_flat > best_flat) begin
        best_flat = model.max_flat;
        best_word = word;
      end
    end
    favour_path(best_word, rest_lsa, rest_lp);
    run_segment(DIRECTED_M, 1'b0, 1'b0, INPUT_PRESET, 0, -1);
    $display("max-log: the directed segment reaches a flat compare of %0d", model.max_flat);
    if (model.max_flat != bound_by_mode[0]) begin
      error($sformatf("the directed segment does not reach the max-log bound %0d", bound_by_mode[0]
            ));
    end
  endtask

  function automatic int random_k();
    int index = $urandom_range(187);
    if (index < 60) return 40 + 8 * index;
    if (index < 92) return 512 + 16 * (index - 59);
    if (index < 124) return 1024 + 32 * (index - 91);
    return 2048 + 64 * (index - 123);
  endfunction

  function automatic input_mode_e random_mode();
    return input_mode_e'($urandom_range(3));
  endfunction

  // TESTS
  initial begin
    string test;
    string table_name;
    int seed;
    int count;
    int gap_pct;

    if (!$value$plusargs("test=%s", test)) test = "small_k";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("count=%d", count)) count = 20;
    if (!$value$plusargs("gap_pct=%d", gap_pct)) gap_pct = 10;
    if ($value$plusargs("logmap=%s", table_name)) begin
      case (table_name)
        "off": table_kind = TABLE_MAXLOG;
        "reset": table_kind = TABLE_RESET;
        "zero": table_kind = TABLE_ZERO;
        "seven": table_kind = TABLE_SEVEN;
        "random": table_kind = TABLE_RANDOM;
        "distinct": table_kind = TABLE_DISTINCT;
        "mixed": table_kind = TABLE_MIXED;
        default: error($sformatf("unknown table kind %s", table_name));
      endcase
    end

    model   = new();
    ref_dec = new();
    kfec_ref_turbo_dec::trellis(trellis_next, trellis_parity);
    foreach (nii_memory[address]) nii_memory[address] = '0;
    start      = 1'b0;
    clear      = 1'b0;
    segment_m  = '0;
    code       = 1'b0;
    nii_valid  = 1'b0;
    logmap     = '0;
    alpha_init = '0;
    beta_last  = '0;
    pair_valid = 1'b0;
    pair       = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (test)
      "small_k": begin
        for (int round = 0; round < count; round++) begin
          for (int k = 40; k <= 56; k += 8) begin
            two_passes(k / 2, random_mode(), (round % 2 == 0) ? 0 : gap_pct);
          end
        end
      end
      "k6144": begin
        for (int round = 0; round < count; round++) begin
          two_passes(3072, random_mode(), (round % 2 == 0) ? 0 : gap_pct);
        end
      end
      "random_k": begin
        for (int round = 0; round < count; round++) begin
          two_passes(random_k() / 2, random_mode(), gap_pct);
        end
      end
      "codes": begin
        // NII of both codes kept apart across interleaved segments
        for (int round = 0; round < count; round++) begin
          int m = random_k() / 2;
          next_mode();
          for (int pass = 0; pass < 4; pass++) begin
            run_segment(m, pass[0], pass >= 2, random_mode(), gap_pct, -1);
          end
        end
      end
      "extreme": begin
        // without stalls unless a gap is asked for
        int extreme_gap_pct = $test$plusargs("gap_pct") ? gap_pct : 0;
        for (int round = 0; round < count; round++) begin
          two_passes(random_k() / 2, INPUT_EXTREME, extreme_gap_pct);
        end
      end
      "spread": begin
        for (int round = 0; round < count; round++) begin
          two_passes(random_k() / 2, INPUT_SPREAD, gap_pct);
        end
      end
      "clear", "reset": begin
        abort_by_reset = (test == "reset");
        for (int round = 0; round < count; round++) begin
          int m = random_k() / 2;
          next_mode();
          run_segment(m, 1'b0, 1'b0, random_mode(), gap_pct, $urandom_range(m / 2 + 60));
          two_passes(m, random_mode(), gap_pct);
        end
      end
      "largest_spread": begin
        largest_spread_case();
      end
      "flat_bound": begin
        flat_bound_case();
      end
      default: error($sformatf("unknown test %s", test));
    endcase

    $display("%0d segments, %0d steps checked, %0d NII reads, largest metric span %0d",
             segments_done, steps_checked, nii_reads, largest_span);
    for (int enable = 0; enable < 2; enable++) begin
      $display(
          "%s: %0d segments (shift 0..3: %0d %0d %0d %0d), largest compare %0d, flat compare %0d",
          enable ? "log-MAP" : "max-log", segments_by_mode[enable], shifts_seen[enable][0],
          shifts_seen[enable][1], shifts_seen[enable][2], shifts_seen[enable][3],
          largest_pair[enable], largest_flat[enable]);
    end
    if (largest_pair[0] >= 512 || largest_pair[1] >= 512) begin
      error("compared candidates 512 or more apart");
    end
    if (table_kind != TABLE_MAXLOG && segments_by_mode[1] == 0) error("no log-MAP segment ran");
    report_indices();
    $display("longest drain from the last pair to an idle engine: %0d cycles", longest_drain);
    if (segments_done == 0 || steps_checked == 0) error("nothing was checked");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    int unsigned limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = 2000000;
    repeat (limit) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", limit);
    $fatal(1, "watchdog");
  end

endmodule
