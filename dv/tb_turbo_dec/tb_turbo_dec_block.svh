// SETTINGS OF ONE RUN
class tb_settings;
  int unsigned seed = 1;
  int unsigned out_stall_percent = 0;  // cycles with out_dec_ready low while a block waits
  int unsigned read_gap_percent = 0;  // idle cycles between hard-decision reads
  int unsigned release_delay_max = 0;  // cycles a copy is held after it was read
  int unsigned record_gap_max = 0;  // idle cycles before a code-block record
  int unsigned write_gap_percent = 0;  // idle cycles between LLR writes
  int unsigned split_parity_percent = 0;  // parity written as two masked writes
  bit shuffle_writes = 1'b0;
  bit idle_garbage = 1'b0;  // random record while ldr_dec_cb_valid_i is low
  bit one_at_a_time = 1'b0;  // next record only after the previous copy was read
  longint unsigned progress_limit = 400000;  // cycles without a handed-out block
  string table_path = "dv/tests/fixtures/qpp_table.txt";
endclass

// ONE CODE BLOCK, STIMULUS AND EXPECTATION
class tb_block;
  static int unsigned count;
  int unsigned id;
  string label;

  int unsigned k;
  int unsigned f1;
  int unsigned f2;
  int unsigned filler;
  kfec_crc_sel_e crc_sel;
  bit [23:0] crc_poly;
  kfec_et_mode_e et_mode;
  int unsigned max_iter;
  kfec_ref_logmap_t logmap;  // the table goes to the decoder in max-log mode too
  bit [TAG_W-1:0] tag;
  bit half;
  int unsigned cb_index;
  bit first;
  bit last;

  bit data[];
  bit noiseless;
  real ebn0_db;
  int ls[];
  int lp1[];
  int lp2[];
  int tail[12];

  bit killed;
  bit undefined_output;  // interleaver pair without a permutation
  kfec_ref_turbo_dec model;
  bit [HD_WORD_W-1:0] seen_words[$];
  longint unsigned accept_cycle;
  longint unsigned out_cycle;
  longint unsigned kill_cycle;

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
    cb.k = K_W'(k);
    cb.f1 = K_W'(f1);
    cb.f2 = K_W'(f2);
    cb.filler = F_W'(filler);
    cb.crc_sel = crc_sel;
    cb.crc_poly = crc_poly;
    cb.et_mode = et_mode;
    cb.logmap.enable = logmap.enable;
    cb.logmap.correction.shift = LOGMAP_SHIFT_W'(logmap.shift);
    foreach (logmap.entry[i]) cb.logmap.correction.entry[i] = LOGMAP_ENTRY_W'(logmap.entry[i]);
    cb.max_iter = ITER_W'(max_iter);
    cb.cb_index = C_W'(cb_index);
    cb.first = first;
    cb.last = last;
    return cb;
  endfunction

  function string mode_text();
    string entries = "";
    foreach (logmap.entry[i]) entries = {entries, $sformatf("%0d", logmap.entry[i])};
    return $sformatf(
        "%s table=%s/%0d", logmap.enable ? "log-MAP" : "max-log", entries, logmap.shift
    );
  endfunction

  function string describe();
    return $sformatf(
        "block %0d (%s) K=%0d f1=%0d f2=%0d F=%0d crc_sel=%s et=%s max_iter=%0d %s %s",
        id,
        label,
        k,
        f1,
        f2,
        filler,
        crc_sel.name(),
        et_mode.name(),
        max_iter,
        mode_text(),
        noiseless ? "noiseless" : $sformatf(
            "Eb/N0=%.2f dB", ebn0_db
        )
    );
  endfunction

  function void run_model();
    model.set_block(k, f1, f2, filler, int'(crc_sel), crc_poly, int'(et_mode), int'(max_iter));
    model.set_logmap(logmap);
    foreach (ls[i]) begin
      model.ls[i]  = ls[i];
      model.lp1[i] = lp1[i];
      model.lp2[i] = lp2[i];
    end
    model.tail = tail;
    model.run();
  endfunction
endclass

// STIMULUS
class tb_stimulus;
  kfec_tb_rng rng;
  int unsigned next_cb_index;
  bit [TAG_W-1:0] next_tag;
  kfec_ref_logmap_t logmap;  // mode of the blocks made next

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

  // Received BPSK value y = (1 - 2 bit) + sigma n is quantised with 8 steps per unit
  // amplitude, round(8 y) with halves away from zero, then saturated to [-32, 31].
  function int quantise(bit value, real sigma);
    real y = (value ? -1.0 : 1.0) + sigma * gaussian();
    real scaled = 8.0 * y;
    int  q = (scaled >= 0.0) ? int'($floor(scaled + 0.5)) : -int'($floor(-scaled + 0.5));
    return kfec_ref_util::sat(q, -32, 31);
  endfunction

  function int channel(bit value, bit noiseless, real sigma);
    if (noiseless) return value ? -31 : 31;
    return quantise(value, sigma);
  endfunction

  function void table_entry(int unsigned index, output int unsigned k, output int unsigned f1,
                            output int unsigned f2);
    k  = kfec_ref_qpp::table_k[index];
    f1 = kfec_ref_qpp::table_f1[index];
    f2 = kfec_ref_qpp::table_f2[index];
  endfunction

  function int unsigned random_table_index();
    return rng.range(0, kfec_ref_qpp::table_k.size() - 1);
  endfunction

  // Block with random data, its CRC if selected, encoded and sent through the channel.
  function tb_block make(int unsigned k, int unsigned filler, kfec_crc_sel_e crc_sel,
                         kfec_et_mode_e et_mode, int unsigned max_iter, bit noiseless, real ebn0_db,
                         string label, bit [23:0] tb_poly = KFEC_REF_CRC24A,
                         int unsigned pair_f1 = 0, int unsigned pair_f2 = 0);
    tb_block blk = new();
    kfec_ref_bits_t c;
    kfec_ref_bits_t d0;
    kfec_ref_bits_t d1;
    kfec_ref_bits_t d2;
    real rate;
    real sigma;
    int unsigned f1;
    int unsigned f2;

    if (pair_f1 != 0) begin
      f1 = pair_f1;
      f2 = pair_f2;
    end else if (!kfec_ref_qpp::lookup(k, f1, f2)) begin
      kfec_tb_log::fatal($sformatf("K=%0d not in table", k));
    end
    blk.label = label;
    blk.k = k;
    blk.f1 = f1;
    blk.f2 = f2;
    blk.filler = filler;
    blk.crc_sel = crc_sel;
    blk.crc_poly = (crc_sel == CRC_SEL_TB) ? tb_poly : KFEC_REF_CRC24B;
    blk.et_mode = et_mode;
    blk.max_iter = max_iter;
    blk.logmap = logmap;
    blk.tag = next_tag;
    next_tag++;
    blk.cb_index = next_cb_index;
    blk.first = (next_cb_index == 0);
    blk.last = rng.chance(30);
    next_cb_index = blk.last ? 0 : (next_cb_index + 1) % C_MAX;
    if (filler > 0) blk.first = 1'b1;
    blk.noiseless = noiseless;
    blk.ebn0_db   = ebn0_db;

    // DATA AND CRC
    for (int unsigned i = 0; i < k; i++) c.push_back((i < filler) ? 1'b0 : rng.chance(50));
    if (crc_sel != CRC_SEL_NONE) begin
      kfec_ref_bits_t message;
      kfec_ref_bits_t parity;
      for (int unsigned i = filler; i < k - 24; i++) message.push_back(c[i]);
      parity = kfec_ref_crc::parity(message, 24, blk.crc_poly);
      for (int i = 0; i < 24; i++) c[k-24+i] = parity[i];
    end
    blk.data = new[k];
    foreach (blk.data[i]) blk.data[i] = c[i];

    // ENCODER AND CHANNEL
    kfec_ref_turbo_enc::encode(c, k, f1, f2, d0, d1, d2);
    rate = real'(k) / real'(3 * k + 12);
    sigma = $sqrt(1.0 / (2.0 * rate * (10.0 ** (ebn0_db / 10.0))));
    blk.ls = new[k];
    blk.lp1 = new[k];
    blk.lp2 = new[k];
    for (int unsigned i = 0; i < k; i++) begin
      blk.ls[i]  = channel(d0[i], noiseless, sigma);
      blk.lp1[i] = channel(d1[i], noiseless, sigma);
      blk.lp2[i] = channel(d2[i], noiseless, sigma);
      if (i < filler) begin
        blk.ls[i]  = 31;
        blk.lp1[i] = 0;
      end
    end
    for (int i = 0; i < 4; i++) begin
      blk.tail[i]   = channel(d0[k+i], noiseless, sigma);
      blk.tail[4+i] = channel(d1[k+i], noiseless, sigma);
      blk.tail[8+i] = channel(d2[k+i], noiseless, sigma);
    end
    blk.run_model();
    return blk;
  endfunction
endclass
