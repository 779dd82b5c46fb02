// SETTINGS OF ONE RUN
class tb_settings;
  int unsigned seed = 1;
  int unsigned out_stall_percent = 20;  // cycles with out_dec_ready low while a block waits
  int unsigned read_gap_percent = 10;  // idle cycles between hard-decision reads
  int unsigned release_delay_max = 300;  // cycles a copy is held after it was read
  int unsigned record_gap_max = 20;  // idle cycles before a code-block record
  int unsigned write_gap_percent = 10;  // idle cycles between LLR and entry writes
  int unsigned retire_delay_max = 40;  // cycles from the last block's output to its retire
  bit one_at_a_time = 1'b0;  // next record only after the previous copy was read
  longint unsigned progress_limit = 200000;  // cycles without a handed-out block
  int unsigned free_latency = 16;  // cycles allowed from a freeing event to alloc ready
  int unsigned ready_burst_percent = 0;  // chance after a hand-out of a long ready-low burst
  int unsigned ready_burst_max = 0;  // longest such burst in cycles
endclass

// CODE WITH ITS ENCODER
class tb_code;
  kfec_ref_ldpc_code code;
  kfec_ref_ldpc_enc enc;  // null for a table that is not meant to encode

  function new(kfec_ref_ldpc_code code, bit encodable);
    this.code = code;
    if (encodable) begin
      enc = new(code);
      if (!enc.ok) enc = null;
    end
  endfunction

  function kfec_ldpc_code_t record();
    kfec_ldpc_code_t header;
    header.z = LDPC_Z_W'(code.z);
    header.nb = LDPC_NB_W'(code.nb);
    header.mb = LDPC_MB_W'(code.mb);
    header.circulants = LDPC_CIRC_W'(code.count());
    return header;
  endfunction
endclass

// ONE CODE BLOCK, STIMULUS AND EXPECTATION
class tb_block;
  static int unsigned count;
  int unsigned id;
  string label;

  tb_code code;
  int unsigned filler;
  kfec_crc_sel_e crc_sel;
  bit [23:0] crc_poly;
  kfec_et_mode_e et_mode;
  int unsigned max_iter;
  bit [TAG_W-1:0] tag;
  int unsigned table_index;
  bit half;
  int unsigned cb_index;
  bit first;
  bit last;

  string source;  // how lambda was made
  bit codeword;  // lambda comes from a codeword of data
  bit data[];
  int lambda[];

  bit killed;
  kfec_ref_ldpc_dec model;
  longint unsigned accept_cycle;
  longint unsigned valid_cycle;  // first cycle dec_out_valid_o showed this block
  longint unsigned out_cycle;
  longint unsigned kill_cycle;
  longint unsigned start_cycle;  // release of its LLR half, the start of iteration 1
  bit [1:0] copies_out_at_start;  // copies the output held when iteration 1 started
  bit valid_at_start;  // a decoded block waited for the output when iteration 1 started
  bit released_in_decode;  // a copy held at its start was released before its hand-out
  bit out_copy;

  function new();
    id = count++;
    model = new();
  endfunction

  function kfec_cb_t record();
    kfec_cb_t cb;
    cb = '0;
    cb.tag = tag;
    cb.half = half;
    cb.conv = 1'b0;
    cb.ldpc = 1'b1;
    cb.k = K_W'(code.code.k());
    cb.filler = F_W'(filler);
    cb.crc_sel = crc_sel;
    cb.crc_poly = crc_poly;
    cb.et_mode = et_mode;
    cb.max_iter = ITER_W'(max_iter);
    cb.cb_index = C_W'(cb_index);
    cb.first = first;
    cb.last = last;
    cb.ldpc_code = code.record();
    cb.ldpc_table = LDPC_TABLE_W'(table_index);
    return cb;
  endfunction

  function string describe();
    return $sformatf(
        "block %0d (%s) tag %0d table %0d %s K=%0d F=%0d crc_sel=%s et=%s max_iter=%0d cb %0d%s%s, %s",
        id, label, tag, table_index, code.code.describe(), code.code.k(), filler, crc_sel.name(),
        et_mode.name(), max_iter, cb_index, first ? " first" : "", last ? " last" : "", source);
  endfunction

  // The same channel values in another mode, for a block whose count disagreed
  function tb_block variant(kfec_et_mode_e et_mode, int unsigned max_iter, string label);
    tb_block other = new();
    other.label = label;
    other.code = code;
    other.filler = filler;
    other.crc_sel = crc_sel;
    other.crc_poly = crc_poly;
    other.et_mode = et_mode;
    other.max_iter = max_iter;
    other.source = source;
    other.codeword = codeword;
    other.data = data;
    other.lambda = lambda;
    other.run_model();
    return other;
  endfunction

  function void run_model();
    model.set_block(code.code, filler, int'(crc_sel), crc_poly, int'(et_mode), int'(max_iter));
    foreach (lambda[p]) model.lambda[p] = lambda[p];
    model.run();
  endfunction
endclass

// ONE JOB: A TAG, A TABLE BUFFER AND ITS CODE BLOCKS
class tb_job;
  static int unsigned count;
  int unsigned id;
  tb_code code;
  bit [TAG_W-1:0] tag;
  int table_index = -1;
  tb_block blocks[$];
  int unsigned checked;  // blocks handed out and checked

  function new(tb_code code);
    id = count++;
    this.code = code;
  endfunction

  // Block appended to the job: its index, first and last flags
  function void add(tb_block blk);
    blk.cb_index = blocks.size();
    blk.first = (blocks.size() == 0);
    blk.last = 1'b1;
    if (blocks.size() > 0) blocks[$].last = 1'b0;
    blocks.push_back(blk);
  endfunction

  // Tag and table index given by the fetch
  function void bind_buffer(bit [TAG_W-1:0] tag, int unsigned index);
    this.tag = tag;
    table_index = index;
    foreach (blocks[i]) begin
      blocks[i].tag = tag;
      blocks[i].table_index = index;
    end
  endfunction
endclass

// STIMULUS
class tb_stimulus;
  kfec_tb_rng rng;
  tb_code codes[$];

  function new(longint unsigned seed);
    rng = new(seed);
  endfunction

  function real uniform();
    return (real'(rng.next() >> 11) + 0.5) / 9007199254740992.0;
  endfunction

  // Box-Muller.
  function real gaussian();
    real u1 = uniform();
    real u2 = uniform();
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  // Received BPSK value y = (1 - 2 bit) + sigma n, quantised to round(4 * 2y / sigma^2) and
  // saturated to a signed byte, which rate recovery reads as [-32, 31].
  function byte unsigned llr_byte(bit value, real sigma);
    real y = (value ? -1.0 : 1.0) + sigma * gaussian();
    real scaled = $floor(4.0 * 2.0 * y / (sigma * sigma) + 0.5);
    if (scaled > 127.0) scaled = 127.0;
    if (scaled < -128.0) scaled = -128.0;
    return 8'(int'(scaled));
  endfunction

  // Tables drawn by the reference model's random builders use the process generator, so
  // it is seeded from this stimulus stream before each draw.
  function void seed_model();
    process::self().srandom(rng.word32());
  endfunction

  function tb_code add_code(kfec_ref_ldpc_code code, bit encodable);
    tb_code entry = new(code, encodable);
    codes.push_back(entry);
    return entry;
  endfunction

  function tb_code random_code(bit encodable, int unsigned z = 0);
    seed_model();
    return add_code(kfec_ref_ldpc_code::random_any(encodable, z), encodable);
  endfunction

  // A block of the job. Codewords go through BPSK, AWGN and the rate recovery of the
  // specification at a random E, k0 and column count; other blocks get random values.
  function tb_block make(tb_code entry, int unsigned filler, kfec_crc_sel_e crc_sel,
                         kfec_et_mode_e et_mode, int unsigned max_iter, real ebn0_db,
                         string label, bit noiseless = 1'b0, bit random_values = 1'b0);
    tb_block blk = new();
    kfec_ref_ldpc_code code = entry.code;
    int unsigned k = code.k();
    int unsigned n = code.n();

    // A code block holds its CRC after the filler, K > F + 24, so a shorter block has none.
    if (k <= filler + 24 && crc_sel != CRC_SEL_NONE) begin
      crc_sel = CRC_SEL_NONE;
      if (et_mode == ET_CRC) et_mode = ET_OFF;
    end
    if (filler >= k) filler = 0;
    blk.label = label;
    blk.code = entry;
    blk.filler = filler;
    blk.crc_sel = crc_sel;
    blk.crc_poly = (crc_sel == CRC_SEL_TB) ? KFEC_REF_CRC24A : KFEC_REF_CRC24B;
    blk.et_mode = et_mode;
    blk.max_iter = max_iter;

    if (entry.enc != null && !random_values) begin
      kfec_ref_bits_t message;
      kfec_ref_bits_t parity;
      kfec_ref_bits_t f;
      kfec_ref_bytes_t channel;
      kfec_ref_bytes_t harq;
      bit word[];
      real rate;
      real sigma;
      int unsigned e_len;
      int unsigned k0 = code.k0[rng.range(0, 3)];
      int unsigned cols = rng.range(1, 32);
      bit combine = rng.chance(20);

      // DATA, CRC AND CODEWORD
      blk.data = new[k];
      foreach (blk.data[i]) blk.data[i] = (i < filler) ? 1'b0 : rng.chance(50);
      if (crc_sel != CRC_SEL_NONE) begin
        for (int unsigned i = filler; i < k - 24; i++) message.push_back(blk.data[i]);
        parity = kfec_ref_crc::parity(message, 24, blk.crc_poly);
        for (int i = 0; i < 24; i++) blk.data[k-24+i] = parity[i];
      end
      entry.enc.encode(blk.data, word);

      // CHANNEL AND RATE RECOVERY
      e_len = noiseless ? n - filler + rng.range(0, n / 4) : rng.range((n - filler) * 3 / 4, n * 5 / 4);
      f = kfec_ref_ldpc_rate::encode(word, k0, filler, e_len, cols);
      rate = real'(k - filler) / real'(e_len);
      sigma = $sqrt(1.0 / (2.0 * rate * (10.0 ** (ebn0_db / 10.0))));
      foreach (f[e]) begin
        if (noiseless) channel.push_back(8'(f[e] ? -int'(rng.range(1, 31)) : int'(rng.range(1, 31))));
        else channel.push_back(llr_byte(f[e], sigma));
      end
      if (combine) begin
        for (int unsigned p = 0; p < n; p++) begin
          int value = noiseless ? (word[p] ? -int'(rng.range(0, 12)) : int'(rng.range(0, 12)))
              : int'(rng.range(0, 24)) - 12;
          harq.push_back(8'(value));
        end
      end
      kfec_ref_ldpc_rate::recover(n, filler, channel, k0, cols, combine, harq, blk.lambda);
      blk.codeword = 1'b1;
      blk.source = noiseless ? $sformatf("noiseless E=%0d k0=%0d%s", e_len, k0,
                                         combine ? " combine" : "") :
          $sformatf("Eb/N0=%.2f dB E=%0d k0=%0d cols=%0d%s", ebn0_db, e_len, k0, cols,
                    combine ? " combine" : "");
    end else begin
      // RANDOM VALUES, SOME AT THE LIMITS AND SOME ZERO
      blk.lambda = new[n];
      foreach (blk.lambda[p]) begin
        int pick = rng.range(0, 9);
        if (pick == 0) blk.lambda[p] = 31;
        else if (pick == 1) blk.lambda[p] = -32;
        else if (pick == 2) blk.lambda[p] = 0;
        else blk.lambda[p] = int'(rng.range(0, 63)) - 32;
      end
      for (int unsigned p = 0; p < filler; p++) blk.lambda[p] = 31;
      blk.codeword = 1'b0;
      blk.source = "random LLRs";
    end
    blk.run_model();
    return blk;
  endfunction
endclass
