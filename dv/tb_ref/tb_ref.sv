// Self-test of the reference model.
module tb_ref;
  import kfec_ref_pkg::*;

  int unsigned checks;
  int unsigned errors;
  int unsigned seed;
  string out_dir;

  function automatic void expect_true(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 30) $display("ERROR: %s", what);
    end
  endfunction

  function automatic kfec_ref_bits_t bits_of(int unsigned value, int unsigned count);
    kfec_ref_bits_t bits;
    for (int unsigned i = 0; i < count; i++) bits.push_back(value[i]);
    return bits;
  endfunction

  function automatic kfec_ref_bits_t constant_bits(bit value, int unsigned count);
    kfec_ref_bits_t bits;
    for (int unsigned i = 0; i < count; i++) bits.push_back(value);
    return bits;
  endfunction

  // CRC KNOWN ANSWERS
  function automatic void expect_remainder(int unsigned value, int unsigned count, int unsigned len,
                                           bit [23:0] poly, bit [23:0] expected, string what);
    expect_true(kfec_ref_crc::remainder(bits_of(value, count), len, poly) == expected, what);
  endfunction

  // One or two message bits worked through the register by hand, from all ones:
  // bit 0 gives fb = 1, so r = (ffffff << 1) ^ g = fffffe ^ g; bit 1 gives fb = 0, so r = fffffe.
  // A second 0 after fffffe ^ g shifts once more when its top bit is 0.
  task automatic test_crc_known();
    bit [23:0] poly;
    int unsigned len;
    kfec_ref_bits_t message;

    expect_remainder(0, 1, 24, KFEC_REF_CRC24A, 24'h79b305, "CRC24A of 0");
    expect_remainder(1, 1, 24, KFEC_REF_CRC24A, 24'hfffffe, "CRC24A of 1");
    expect_remainder(0, 2, 24, KFEC_REF_CRC24A, 24'hf3660a, "CRC24A of 00");
    expect_remainder(1, 2, 24, KFEC_REF_CRC24A, 24'h79b307, "CRC24A of 10");
    expect_remainder(0, 1, 24, KFEC_REF_CRC24B, 24'h7fff9d, "CRC24B of 0");
    expect_remainder(0, 2, 24, KFEC_REF_CRC24B, 24'hffff3a, "CRC24B of 00");
    expect_remainder(1, 2, 24, KFEC_REF_CRC24B, 24'h7fff9f, "CRC24B of 10");
    expect_remainder(0, 1, 16, KFEC_REF_CRC16, 24'h00efdf, "CRC16 of 0");
    expect_remainder(0, 0, 24, KFEC_REF_CRC24A, 24'hffffff, "CRC24A of nothing");
    expect_remainder(0, 5, 0, KFEC_REF_CRC24A, 24'h0, "no CRC");
    expect_true(kfec_ref_crc::check(bits_of(5, 3), 0, 24'h0), "no CRC always passes");

    // L ones cancel the start value, for any polynomial
    for (int i = 0; i < 50; i++) begin
      len  = 1 + $urandom() % 24;
      poly = 24'($urandom());
      expect_true(kfec_ref_crc::remainder(constant_bits(1, len), len, poly) == 24'h0, $sformatf(
                  "L=%0d ones give zero, poly %06h", len, poly));
    end

    // An all-zero block never passes
    for (int n = 0; n < 200; n += 7) begin
      message = constant_bits(0, n + 24);
      expect_true(!kfec_ref_crc::check(message, 24, KFEC_REF_CRC24A), "zeros fail CRC24A");
      expect_true(!kfec_ref_crc::check(message, 24, KFEC_REF_CRC24B), "zeros fail CRC24B");
    end
  endtask

  // Remainder of (m(x) + ones on the first L positions) x^L by long division over GF(2)
  function automatic bit [23:0] crc_by_division(kfec_ref_bits_t message, int unsigned len,
                                                bit [23:0] poly);
    bit work[$];
    bit [23:0] result;
    work = message;
    for (int unsigned i = 0; i < len; i++) work.push_back(1'b0);
    for (int unsigned i = 0; i < len; i++) work[i] = ~work[i];
    for (int unsigned i = 0; i < message.size(); i++) begin
      if (work[i]) begin
        work[i] = 1'b0;
        for (int unsigned j = 1; j <= len; j++) work[i+j] ^= poly[len-j];
      end
    end
    for (int unsigned j = 0; j < len; j++) result[len-1-j] = work[message.size()+j];
    return result;
  endfunction

  task automatic test_crc_random();
    kfec_ref_bits_t message;
    kfec_ref_bits_t sent;
    kfec_ref_bits_t parity;
    bit [23:0] poly;
    bit [23:0] polys[3] = '{KFEC_REF_CRC24A, KFEC_REF_CRC24B, KFEC_REF_CRC16};
    int unsigned lens[3] = '{24, 24, 16};
    int unsigned len;
    int unsigned position;

    for (int i = 0; i < 300; i++) begin
      len = 1 + $urandom() % 24;
      poly = 24'($urandom()) & (24'hffffff >> (24 - len));
      message = kfec_ref_util::random_bits($urandom() % 100);
      expect_true(kfec_ref_crc::remainder(message, len, poly) == crc_by_division(message, len, poly
                  ), $sformatf(
                  "register and division agree, L=%0d poly=%06h n=%0d", len, poly, message.size()));
    end

    // Appended parity passes and any single flipped bit fails
    for (int i = 0; i < 60; i++) begin
      message = kfec_ref_util::random_bits(1 + $urandom() % 300);
      sent = message;
      kfec_ref_crc::append(sent, lens[i%3], polys[i%3]);
      expect_true(sent.size() == message.size() + lens[i%3], "append adds L bits");
      expect_true(kfec_ref_crc::check(sent, lens[i%3], polys[i%3]), "appended parity passes");
      parity  = kfec_ref_crc::parity(message, lens[i%3], polys[i%3]);
      message = {message, parity};
      expect_true(message == sent, "parity equals appended bits");
      position = $urandom() % sent.size();
      sent[position] = ~sent[position];
      expect_true(!kfec_ref_crc::check(sent, lens[i%3], polys[i%3]), "flipped bit fails");
    end
  endtask

  // UTILITIES
  task automatic test_util();
    kfec_ref_bits_t bits;
    kfec_ref_bytes_t bytes;
    kfec_ref_mem mem = new();
    longint unsigned addr;
    bit [63:0] word;

    expect_true(kfec_ref_util::sat(40, -32, 31) == 31, "sat high");
    expect_true(kfec_ref_util::sat(-40, -32, 31) == -32, "sat low");
    expect_true(kfec_ref_util::sat(5, -32, 31) == 5, "sat inside");
    expect_true(kfec_ref_util::llr_from_byte(8'h80) == -32, "LLR byte 80");
    expect_true(kfec_ref_util::llr_from_byte(8'h7f) == 31, "LLR byte 7f");
    expect_true(kfec_ref_util::llr_from_byte(8'he0) == -32, "LLR byte e0");
    expect_true(kfec_ref_util::llr_from_byte(8'hdf) == -32, "LLR byte df");
    expect_true(kfec_ref_util::llr_from_byte(8'h1f) == 31, "LLR byte 1f");
    expect_true(kfec_ref_util::llr_from_byte(8'hff) == -1, "LLR byte ff");

    bytes = kfec_ref_util::bits_to_bytes(bits_of(32'h1_0005, 17));
    expect_true(bytes.size() == 3 && bytes[0] == 8'h05 && bytes[1] == 8'h00 && bytes[2] == 8'h01,
                "bits to bytes LSB-first, last byte padded with zeros");
    for (int i = 0; i < 50; i++) begin
      bits = kfec_ref_util::random_bits($urandom() % 70);
      expect_true(kfec_ref_util::bytes_to_bits(kfec_ref_util::bits_to_bytes(bits), bits.size()
                  ) == bits, "bits round trip");
    end

    for (int i = 0; i < 50; i++) begin
      addr = {$urandom(), $urandom()};
      word = {$urandom(), $urandom()};
      mem.write_word(addr, word);
      expect_true(mem.read_word(addr) == word, "word round trip at any address");
      expect_true(mem.read_byte(addr + 3) == word[31:24], "byte 3 of a word");
    end
    mem.clear();
    mem.write_word(64'h100, 64'h8877665544332211, 8'b1010_0101);
    expect_true(mem.read_word(64'h100) == 64'h8800660000330011, "strobed write");
    expect_true(!mem.written(64'h101) && mem.written(64'h100), "only strobed bytes written");
    mem.fill = 8'hcd;
    expect_true(mem.read_byte(64'h999) == 8'hcd, "unwritten byte reads the fill value");
    mem.write_bits(64'h203, bits_of(32'h3ff, 10));
    expect_true(mem.read_byte(64'h203) == 8'hff && mem.read_byte(64'h204) == 8'h03,
                "bits written as whole bytes");
  endtask

  // SEGMENTATION
  task automatic check_segmentation(int unsigned a, int unsigned l_tb, bit [23:0] poly);
    kfec_ref_desc d;
    kfec_ref_seg seg;
    kfec_ref_bits_t payload;
    kfec_ref_bits_t b;
    kfec_ref_bits_t blocks[$];
    kfec_ref_bits_t block;
    int unsigned total;
    int unsigned f1;
    int unsigned f2;
    int unsigned b_prime;
    int unsigned r;
    int unsigned k;
    string where;

    d = kfec_ref_desc_builder::build(KFEC_REF_OP_TURBO_ENC, a, l_tb, poly, 100, 100, 0, 0, 8, 0, 1,
                                     0, 0, 0);
    seg = d.seg();
    where = seg.to_string();
    b_prime = a + l_tb + seg.c * seg.l_cb();
    expect_true(d.validate() == CHECK_PASS, {"built descriptor is valid: ", where});
    expect_true(seg.c == ((a + l_tb <= 6144) ? 1 : (a + l_tb + 6119) / 6120), {"C: ", where});
    expect_true(seg.f <= 63, {"F at most 63: ", where});
    expect_true(seg.k_of(0) > seg.f + seg.l_cb(), {"first block larger than F + L_cb: ", where});
    expect_true(kfec_ref_qpp::lookup(seg.k_plus, f1, f2) && f1 == d.f1_plus && f2 == d.f2_plus, {
                "K+ and its f1, f2 from the table: ", where});
    if (seg.c_minus > 0)
      expect_true(kfec_ref_qpp::lookup(seg.k_minus, f1, f2) && seg.k_minus < seg.k_plus, {
                  "K- from the table, below K+: ", where});
    foreach (kfec_ref_qpp::table_k[i]) begin
      if (kfec_ref_qpp::table_k[i] < seg.k_plus)
        expect_true(seg.c * kfec_ref_qpp::table_k[i] < b_prime, {"K+ is the smallest: ", where});
    end
    total = 0;
    for (r = 0; r < seg.c; r++) total += seg.data_bits(r);
    expect_true(total == a + l_tb, {"blocks carry exactly B bits: ", where});

    // Attach, cut, and reassemble
    payload = kfec_ref_util::random_bits(a);
    b = seg.attach_tb_crc(payload);
    expect_true(b.size() == a + l_tb, {"B = A + L_tb: ", where});
    seg.reset_output();
    for (r = 0; r < seg.c; r++) begin
      block = seg.block_bits(b, r);
      blocks.push_back(block);
      k = seg.k_of(r);
      expect_true(block.size() == k, $sformatf("block %0d has K bits: %s", r, where));
      for (int unsigned i = 0; i < seg.filler_of(r); i++)
      expect_true(block[i] == 1'b0, {"filler bits are zero: ", where});
      seg.add_block(r, block);
    end
    expect_true(seg.b_out == b && seg.payload() == payload, {"decode output returns b: ", where});
    expect_true(seg.cb_crc_fail == 0 && !seg.crc_fail(), {"no CRC failure: ", where});
    expect_true(seg.tb_crc_pass() == (l_tb > 0), {"TB CRC passes when present: ", where});

    // Filler bits are not part of any CRC
    if (seg.f > 0) begin
      seg.reset_output();
      blocks[0][0] = 1'b1;
      for (r = 0; r < seg.c; r++) seg.add_block(r, blocks[r]);
      expect_true(!seg.crc_fail() && seg.b_out == b, {"filler bit ignored: ", where});
      blocks[0][0] = 1'b0;
    end

    // One wrong data bit fails its block CRC and the TB CRC
    r = $urandom() % seg.c;
    k = seg.filler_of(r) + $urandom() % seg.data_bits(r);
    blocks[r][k] = ~blocks[r][k];
    seg.reset_output();
    for (int unsigned i = 0; i < seg.c; i++) seg.add_block(i, blocks[i]);
    expect_true(seg.cb_crc_fail == ((seg.c > 1) ? 1 : 0), {"one CB CRC failure: ", where});
    if (l_tb == 24 || l_tb == 16)
      expect_true(seg.tb_crc_checked() && !seg.tb_crc_pass(), {"TB CRC fails: ", where});
    expect_true(seg.crc_fail() == (seg.c > 1 || l_tb > 0), {"CRC failure reported: ", where});
  endtask

  task automatic test_segmentation();
    int unsigned sizes[$] = '{
        1,
        16,
        39,
        40,
        41,
        100,
        511,
        512,
        513,
        1000,
        2048,
        2049,
        6120,
        6143,
        6144,
        6145,
        6168,
        12240,
        12241,
        12288,
        12289,
        30000,
        61200,
        61201
    };
    foreach (sizes[i]) begin
      check_segmentation(sizes[i], 0, 24'h0);
      if (sizes[i] > 24) check_segmentation(sizes[i] - 24, 24, KFEC_REF_CRC24A);
      if (sizes[i] > 16) check_segmentation(sizes[i] - 16, 16, KFEC_REF_CRC16);
    end
    check_segmentation(16 * 6120 - 24, 24, KFEC_REF_CRC24A);
    for (int i = 0; i < 40; i++) check_segmentation(1 + $urandom() % 20000, 24, KFEC_REF_CRC24B);
  endtask

  // CONVOLUTIONAL ENCODER
  task automatic test_cc();
    kfec_ref_bits_t c;
    kfec_ref_bits_t d[3];
    bit [5:0] start;
    bit [5:0] finish;
    bit expected;
    bit [6:0] g;
    int unsigned k;

    // Impulses at c[0] and at c[K-1]; the second wraps into d[0..5].
    c = constant_bits(0, 16);
    c[0] = 1'b1;
    kfec_ref_cc_enc::encode(c, d[0], d[1], d[2]);
    for (int i = 0; i < 3; i++) begin
      g = kfec_ref_cc_enc::generator(i);
      for (int j = 0; j < 16; j++)
      expect_true(d[i][j] == ((j <= 6) ? g[6-j] : 1'b0), $sformatf(
                  "impulse response d%0d[%0d]", i, j));
    end
    c = constant_bits(0, 16);
    c[15] = 1'b1;
    kfec_ref_cc_enc::encode(c, d[0], d[1], d[2]);
    for (int i = 0; i < 3; i++) begin
      g = kfec_ref_cc_enc::generator(i);
      for (int j = 0; j < 16; j++) begin
        expected = (j == 15) ? g[6] : (j <= 5) ? g[5-j] : 1'b0;
        expect_true(d[i][j] == expected, $sformatf("wrapped impulse d%0d[%0d]", i, j));
      end
    end
    expect_true(kfec_ref_cc_enc::generator(0) == 7'b1011011 && kfec_ref_cc_enc::generator(1
                ) == 7'b1111001 && kfec_ref_cc_enc::generator(2) == 7'b1110101,
                "generators 133 171 165");
    kfec_ref_cc_enc::encode(constant_bits(1, 40), d[0], d[1], d[2]);
    expect_true(d[0] == constant_bits(1, 40) && d[1] == constant_bits(1, 40
                ) && d[2] == constant_bits(1, 40),
                "all ones give ones, every generator has five taps");

    // Every K: tail-biting and the direct formula
    for (k = 16; k <= 512; k++) begin
      c = kfec_ref_util::random_bits(k);
      start = kfec_ref_cc_enc::start_state(c);
      finish = kfec_ref_cc_enc::encode_from(c, start, d[0], d[1], d[2]);
      expect_true(finish == start, $sformatf("K=%0d end state equals start state", k));
      expect_true(start == {c[k-1], c[k-2], c[k-3], c[k-4], c[k-5], c[k-6]}, $sformatf(
                  "K=%0d start state is the last six bits", k));
      for (int i = 0; i < 3; i++) begin
        g = kfec_ref_cc_enc::generator(i);
        for (int unsigned t = 0; t < k; t++) begin
          expected = 1'b0;
          for (int unsigned j = 0; j <= 6; j++) expected ^= g[6-j] & c[(t+k-j)%k];
          if (d[i][t] != expected) begin
            expect_true(0, $sformatf("K=%0d d%0d[%0d] against the formula", k, i, t));
            break;
          end
        end
      end
    end
  endtask

  // RATE MATCHING
  task automatic test_sub_block_k40();
    // Turbo K = 40: D = 44, R = 2, 20 dummy bits; v[i] = y[P[i/2] + 32 (i%2)], written out.
    // verilog_format: off
    int expected_v0[64] = '{
      -1, 12, -1, 28, -1, 20,  4, 36, -1, 16,  0, 32, -1, 24,  8, 40,
      -1, 14, -1, 30, -1, 22,  6, 38, -1, 18,  2, 34, -1, 26, 10, 42,
      -1, 13, -1, 29, -1, 21,  5, 37, -1, 17,  1, 33, -1, 25,  9, 41,
      -1, 15, -1, 31, -1, 23,  7, 39, -1, 19,  3, 35, -1, 27, 11, 43
    };
    int expected_v2[64] = '{
      -1, 13, -1, 29, -1, 21,  5, 37, -1, 17,  1, 33, -1, 25,  9, 41,
      -1, 15, -1, 31, -1, 23,  7, 39, -1, 19,  3, 35, -1, 27, 11, 43,
      -1, 14, -1, 30, -1, 22,  6, 38, -1, 18,  2, 34, -1, 26, 10, 42,
      -1, 16,  0, 32, -1, 24,  8, 40, -1, 20,  4, 36, -1, 28, 12, -1
    };
    // Convolutional K = 40: R = 2, 24 dummy bits
    int expected_cc[64] = '{
      -1,  9, -1, 25, -1, 17,  1, 33, -1, 13, -1, 29, -1, 21,  5, 37,
      -1, 11, -1, 27, -1, 19,  3, 35, -1, 15, -1, 31, -1, 23,  7, 39,
      -1,  8, -1, 24, -1, 16,  0, 32, -1, 12, -1, 28, -1, 20,  4, 36,
      -1, 10, -1, 26, -1, 18,  2, 34, -1, 14, -1, 30, -1, 22,  6, 38
    };
    // verilog_format: on
    kfec_ref_rate_match rm = new(1, 44, 0);
    kfec_ref_rate_match rm_filler = new(1, 44, 8);
    kfec_ref_rate_match rm_cc = new(0, 40, 0);
    int expected;

    expect_true(rm.rows == 2 && rm.k_pi == 64 && rm.n_dummy == 20 && rm.k_w == 192, "K=40 sizes");
    for (int i = 0; i < 64; i++) begin
      expect_true(rm.sub_block_index(0, i) == expected_v0[i], $sformatf("K=40 v0[%0d]", i));
      expect_true(rm.sub_block_index(1, i) == expected_v0[i], $sformatf("K=40 v1[%0d]", i));
      expect_true(rm.sub_block_index(2, i) == expected_v2[i], $sformatf("K=40 v2[%0d]", i));
      expect_true(rm_cc.sub_block_index(0, i) == expected_cc[i], $sformatf("CC K=40 v[%0d]", i));
      expected = (expected_v0[i] >= 0 && expected_v0[i] < 8) ? -1 : expected_v0[i];
      expect_true(rm_filler.sub_block_index(0, i) == expected, $sformatf("K=40 F=8 v0[%0d]", i));
      expect_true(rm_filler.sub_block_index(2, i) == expected_v2[i], $sformatf("K=40 F=8 v2[%0d]", i
                  ));
      expect_true(rm.w_index[i] == expected_v0[i], "w starts with v0");
      expect_true(rm.w_index[64+2*i] == expected_v0[i] && rm.w_index[65+2*i] == expected_v2[i],
                  "w interlaces v1 and v2");
    end
    expect_true(rm.k0(0) == 0 && rm.k0(1) == 48 && rm.k0(3) == 144 && rm_cc.k0(2) == 0,
                "k0 = 24 R rv");
    expect_true(rm.num_valid == 132 && rm_filler.num_valid == 116, "non-NULL count 3 D - 2 F");
  endtask

  task automatic test_channel_interleaver();
    bit seen[];
    int unsigned e_len;
    int unsigned cols;
    int unsigned n;
    bit ok;

    // E = 10, cols = 4: R0 = 2, Rm = 2, columns of 3, 3, 2, 2
    int expected[10] = '{0, 3, 6, 8, 1, 4, 7, 9, 2, 5};
    for (int e = 0; e < 10; e++)
      expect_true(kfec_ref_rate_match::channel_pos(e, 10, 4) == expected[e], $sformatf(
                  "n(%0d) for E=10 cols=4", e));
    for (int e = 0; e < 7; e++)
      expect_true(kfec_ref_rate_match::channel_pos(e, 7, 32) == e, "E below cols is the identity");

    for (int i = 0; i < 200; i++) begin
      e_len = 1 + $urandom() % 3000;
      cols = 1 + $urandom() % 32;
      seen = new[e_len];
      ok = 1;
      for (int unsigned e = 0; e < e_len; e++) begin
        n = kfec_ref_rate_match::channel_pos(e, e_len, cols);
        if (n >= e_len || seen[n]) ok = 0;
        else seen[n] = 1;
      end
      expect_true(ok, $sformatf("channel interleaver is a permutation, E=%0d cols=%0d", e_len, cols
                  ));
    end
  endtask

  // Sends d through the rate matcher and back; E covers every position from any rv.
  task automatic round_trip(bit turbo, int unsigned k, int unsigned filler, kfec_ref_bits_t d[3],
                            int unsigned e_len, int unsigned rv, int unsigned cols, bit full);
    kfec_ref_rate_match rm = new(turbo, turbo ? k + 4 : k, filler);
    kfec_ref_bits_t f;
    kfec_ref_bytes_t channel;
    kfec_ref_bytes_t no_harq;
    kfec_ref_soft_cb buffer;
    kfec_ref_ints_t stream;
    kfec_ref_ints_t index;
    kfec_ref_ints_t position;
    int hits[3][];
    int value;
    int expected;
    bit ok = 1;
    string where = $sformatf(
        "%s K=%0d F=%0d E=%0d rv=%0d cols=%0d", turbo ? "turbo" : "cc", k, filler, e_len, rv, cols
    );

    f = rm.encode(d[0], d[1], d[2], e_len, rv, cols);
    rm.sources(e_len, rv, cols, stream, index, position);
    expect_true(f.size() == e_len, {"E coded bits: ", where});
    foreach (hits[s]) hits[s] = new[rm.d_len];
    foreach (stream[e]) begin
      if (stream[e] < 0 || f[position[e]] != d[stream[e]][index[e]]) ok = 0;
      else hits[stream[e]][index[e]]++;
    end
    expect_true(ok, {"each f bit is its source d bit: ", where});

    // Noiseless LLRs of magnitude 20, one byte per channel position
    foreach (f[n]) channel.push_back(f[n] ? 8'(-20) : 8'(20));
    buffer = kfec_ref_rate_recovery::recover(turbo, k, filler, channel, rv, cols, 0, no_harq);
    for (int unsigned s = 0; s < 3; s++) begin
      for (int unsigned i = 0; i < rm.d_len; i++) begin
        value = buffer.get(s, i);
        if (turbo && s < 2 && i < filler) begin
          expected = (s == 0) ? 31 : 0;
          if (hits[s][i] != 0 || value != expected) ok = 0;
        end else begin
          expected = hits[s][i] * (d[s][i] ? -20 : 20);
          expected = kfec_ref_util::sat(expected, -32, 31);
          if (value != expected) ok = 0;
          if (full && hits[s][i] == 0) ok = 0;
        end
      end
    end
    expect_true(ok, {"recovered buffer matches d: ", where});
  endtask

  task automatic test_round_trip_turbo();
    kfec_ref_bits_t c;
    kfec_ref_bits_t d[3];
    int unsigned k;
    int unsigned f1;
    int unsigned f2;
    int unsigned filler;
    int unsigned rv;
    kfec_ref_rate_match rm;

    foreach (kfec_ref_qpp::table_k[t]) begin
      k = kfec_ref_qpp::table_k[t];
      void'(kfec_ref_qpp::lookup(k, f1, f2));
      filler = (t % 3 == 0) ? $urandom() % ((k < 64) ? k : 64) : 0;
      c = kfec_ref_util::random_bits(k);
      for (int unsigned i = 0; i < filler; i++) c[i] = 1'b0;
      kfec_ref_turbo_enc::encode(c, k, f1, f2, d[0], d[1], d[2]);
      expect_true(d[0].size() == k + 4 && d[1].size() == k + 4 && d[2].size() == k + 4,
                  "D = K + 4");
      rm = new(1, k + 4, filler);
      expect_true(rm.num_valid == 3 * (k + 4) - 2 * filler, $sformatf("K=%0d non-NULL count", k));
      rv = $urandom() % 4;

      // Every position exactly once, from any rv
      round_trip(1, k, filler, d, rm.num_valid, rv, 1 + $urandom() % 32, 1);

      // Rate 1/3 and more: some positions twice
      round_trip(1, k, filler, d, rm.num_valid + 1 + $urandom() % (k + 20), rv, 1 + $urandom() % 32,
                 1);

      // Requirement case: rv 0 with E = K + 4; and rv 3 with E below K
      round_trip(1, k, filler, d, k + 4, 0, 1 + $urandom() % 32, 0);
      round_trip(1, k, filler, d, 1 + $urandom() % (k - 1), 3, 1 + $urandom() % 32, 0);
    end
  endtask

  // rv 0 with E = K + 4 gives every systematic bit once; rv 0 starts at column 0 of v0.
  task automatic test_rv0_systematic();
    kfec_ref_rate_match rm;
    kfec_ref_ints_t stream;
    kfec_ref_ints_t index;
    kfec_ref_ints_t position;
    int unsigned k;
    bit seen[];
    bit ok;

    foreach (kfec_ref_qpp::table_k[t]) begin
      k  = kfec_ref_qpp::table_k[t];
      rm = new(1, k + 4, 0);
      rm.sources(k + 4, 0, 1, stream, index, position);
      seen = new[k + 4];
      ok   = 1;
      foreach (stream[e]) begin
        if (stream[e] != 0 || seen[index[e]]) ok = 0;
        else seen[index[e]] = 1;
      end
      expect_true(ok, $sformatf("K=%0d rv 0, E = K + 4 selects exactly d0", k));
    end
  endtask

  task automatic test_round_trip_cc();
    kfec_ref_bits_t c;
    kfec_ref_bits_t d [3];

    for (int unsigned k = 16; k <= 512; k++) begin
      c = kfec_ref_util::random_bits(k);
      kfec_ref_cc_enc::encode(c, d[0], d[1], d[2]);
      round_trip(0, k, 0, d, 3 * k, $urandom() % 4, 1 + $urandom() % 32, 1);
      if (k % 8 == 0)
        round_trip(0, k, 0, d, 3 * k + 1 + $urandom() % (2 * k), 0, 1 + $urandom() % 32, 1);
      if (k % 8 == 4)
        round_trip(0, k, 0, d, 1 + $urandom() % (3 * k - 1), 0, 1 + $urandom() % 32, 0);
    end
  endtask

  task automatic test_harq();
    kfec_ref_soft_cb buffer;
    kfec_ref_soft_cb reloaded;
    kfec_ref_soft_cb combined;
    kfec_ref_bytes_t bytes;
    kfec_ref_bytes_t channel;
    int unsigned k;
    int unsigned size;
    bit [39:0] layout;
    bit ok;

    for (int i = 0; i < 20; i++) begin
      k = kfec_ref_qpp::table_k[$urandom()%kfec_ref_qpp::table_k.size()];
      buffer = new(1, k);
      for (int unsigned s = 0; s < 3; s++) begin
        for (int unsigned j = 0; j < k + 4; j++) buffer.set(s, j, int'($urandom() % 64) - 32);
      end
      bytes = buffer.harq_bytes();
      size  = kfec_ref_soft_cb::harq_bytes_of(k);
      expect_true(bytes.size() == size && size % 8 == 0 && size >= 3 * k + 12 && size < 3 * k + 20,
                  "HARQ region size");
      layout = {bytes[3], bytes[4], bytes[5], bytes[3*k], bytes[3*k+11]};
      expect_true(
          layout == {8'(buffer.ls[1]), 8'(buffer.lp1[1]), 8'(buffer.lp2[1]),
                             8'(buffer.tail[0]), 8'(buffer.tail[11])},
          "HARQ region layout");
      ok = 1;
      for (int unsigned j = 3 * k + 12; j < bytes.size(); j++) if (bytes[j] != 0) ok = 0;
      expect_true(ok, "HARQ padding is zero");
      reloaded = new(1, k);
      reloaded.load_harq(bytes);
      expect_true(reloaded.harq_bytes() == bytes, "HARQ region round trip");

      // Combining the same transmission twice doubles each LLR, saturated
      channel.delete();
      for (int unsigned n = 0; n < k; n++) channel.push_back(8'($urandom() % 256));
      buffer = kfec_ref_rate_recovery::recover(1, k, 0, channel, 1, 5, 0, bytes);
      combined = kfec_ref_rate_recovery::recover(1, k, 0, channel, 1, 5, 1, buffer.harq_bytes());
      ok = 1;
      for (int unsigned s = 0; s < 3; s++)
      for (int unsigned j = 0; j < k + 4; j++)
      if (combined.get(s, j) != kfec_ref_util::sat(2 * buffer.get(s, j), -32, 31)) ok = 0;
      expect_true(ok, $sformatf("K=%0d combine adds with saturation", k));
    end

    // HARQ bytes are read as signed and saturated
    bytes.delete();
    for (int j = 0; j < kfec_ref_soft_cb::harq_bytes_of(40); j++) bytes.push_back(8'h90);
    buffer = new(1, 40);
    buffer.load_harq(bytes);
    expect_true(buffer.ls[0] == -32 && buffer.tail[11] == -32, "HARQ byte 90 reads as -32");
  endtask

  // VALIDATION
  function automatic kfec_ref_desc directed(
      int unsigned opcode, int unsigned a, int unsigned l_tb, int unsigned c, int unsigned c_minus,
      int unsigned k_plus, int unsigned k_minus, int unsigned f, int unsigned flags);
    kfec_ref_desc d = new();
    d.opcode = opcode;
    d.flags = flags;
    d.max_iter = 4;
    d.tb_size = a;
    d.tb_crc_len = l_tb;
    d.tb_crc_poly = (l_tb == 24) ? KFEC_REF_CRC24A : (l_tb == 16) ? KFEC_REF_CRC16 : 24'h9b;
    d.c = c;
    d.c_minus = c_minus;
    d.k_plus = k_plus;
    d.k_minus = k_minus;
    d.filler = f;
    kfec_ref_desc_builder::lookup(k_plus, d.f1_plus, d.f2_plus);
    kfec_ref_desc_builder::lookup(k_minus, d.f1_minus, d.f2_minus);
    d.e0 = 500;
    d.e1 = 500;
    d.e_switch = 0;
    d.cols = 16;
    return d;
  endfunction

  task automatic expect_check(kfec_ref_desc d, kfec_ref_check_e expected, string what);
    kfec_ref_check_e seen = d.validate();
    expect_true(seen == expected, $sformatf(
                "%s: expected %s, got %s (%s)", what, expected.name(), seen.name(), d.to_string()));
  endtask

  task automatic test_validation_directed();
    kfec_ref_desc d;

    d = directed(KFEC_REF_OP_TURBO_ENC, 8, 0, 2, 0, 40, 0, 24, 0);
    expect_check(d, CHECK_MULTI_BLOCK, "C=2 K+=40 A=8 L_tb=0 F=24");
    d.opcode = KFEC_REF_OP_TURBO_DEC;
    expect_check(d, CHECK_MULTI_BLOCK, "C=2 K+=40 A=8 L_tb=0 F=24, decode");

    d = directed(KFEC_REF_OP_TURBO_DEC, 100, 0, 1, 0, 104, 0, 4, 32'h2);
    expect_check(d, CHECK_ET_CRC, "CRC early termination with L_tb = 0");
    d = directed(KFEC_REF_OP_TURBO_DEC, 92, 8, 1, 0, 104, 0, 4, 32'h2);
    expect_check(d, CHECK_ET_CRC, "CRC early termination with L_tb = 8");
    d = directed(KFEC_REF_OP_TURBO_DEC, 76, 24, 1, 0, 104, 0, 4, 32'h2);
    expect_check(d, CHECK_PASS, "CRC early termination with L_tb = 24");
    d.opcode = KFEC_REF_OP_TURBO_ENC;
    d.tb_crc_len = 8;
    d.tb_size = 92;
    expect_check(d, CHECK_PASS, "early-termination mode ignored on encode");

    d = directed(KFEC_REF_OP_CC_DEC, 27, 16, 1, 0, 43, 0, 0, 0);
    expect_check(d, CHECK_PASS, "convolutional K = 43 = 27 + 16, decode");
    d.opcode = KFEC_REF_OP_CC_ENC;
    expect_check(d, CHECK_PASS, "convolutional K = 43 = 27 + 16, encode");
    d.rv = 200;
    d.flags = 32'h7;
    expect_check(d, CHECK_PASS, "rv and flags ignored on convolutional encode");
    d.opcode = KFEC_REF_OP_CC_DEC;
    expect_check(d, CHECK_CC_COMBINE, "combine on convolutional decode");
    d = directed(KFEC_REF_OP_CC_ENC, 15, 0, 1, 0, 15, 0, 0, 0);
    expect_check(d, CHECK_CC_K_RANGE, "convolutional K = 15");
    d = directed(KFEC_REF_OP_CC_ENC, 16, 0, 1, 0, 16, 0, 0, 0);
    expect_check(d, CHECK_PASS, "convolutional K = 16");
    d = directed(KFEC_REF_OP_CC_ENC, 489, 24, 1, 0, 513, 0, 0, 0);
    expect_check(d, CHECK_CC_K_RANGE, "convolutional K = 513");

    d = directed(KFEC_REF_OP_TURBO_ENC, 6120, 24, 1, 0, 6144, 0, 0, 0);
    expect_check(d, CHECK_PASS, "one block of 6144");
    d = directed(KFEC_REF_OP_TURBO_ENC, 6120, 32, 1, 0, 6152, 0, 0, 0);
    d.f1_plus = 1;
    d.f2_plus = 2;
    expect_check(d, CHECK_TB_CRC_LEN, "L_tb = 32");
    d.tb_crc_len = 24;
    d.tb_size = 6128;
    expect_check(d, CHECK_K_PLUS, "one block of 6152");
    d = directed(KFEC_REF_OP_TURBO_ENC, 6120, 24, 2, 0, 3096, 0, 0, 0);
    d.f1_plus = 1;
    d.f2_plus = 2;
    expect_check(d, CHECK_MULTI_BLOCK, "two blocks for A + L_tb = 6144");
    d.tb_size  = 6121;
    d.filler   = 7;
    d.k_plus   = 3104;
    d.c_minus  = 1;
    d.k_minus  = 3096;
    d.f1_minus = 1;
    d.f2_minus = 2;
    expect_check(d, CHECK_PASS, "two blocks for A + L_tb = 6145, K not in the table");
    d = directed(KFEC_REF_OP_TURBO_ENC, 1, 0, 1, 0, 64, 0, 63, 0);
    expect_check(d, CHECK_PASS, "F = 63");
    d = directed(KFEC_REF_OP_TURBO_ENC, 8, 0, 1, 0, 72, 0, 64, 0);
    expect_check(d, CHECK_FILLER, "F = 64");
    d = directed(KFEC_REF_OP_TURBO_ENC, 16 * 6120 - 24 - 40, 24, 16, 0, 6144, 0, 40, 0);
    expect_check(d, CHECK_PASS, "sixteen blocks of 6144");
    d = directed(KFEC_REF_OP_TURBO_ENC, 100, 0, 3, 0, 2088, 0, 32, 0);
    d.tb_size = 6160;
    d.f1_plus = 1;
    d.f2_plus = 2;
    expect_check(d, CHECK_PASS, "three blocks");
    d.c = 17;
    expect_check(d, CHECK_C, "C = 17");
    d.c = 0;
    expect_check(d, CHECK_C, "C = 0");
    d = directed(KFEC_REF_OP_TURBO_DEC, 76, 24, 1, 0, 104, 0, 4, 32'h2);
    d.max_iter = 8;
    expect_check(d, CHECK_PASS, "max_iter = 8");
    d.max_iter = 9;
    expect_check(d, CHECK_MAX_ITER, "max_iter = 9");
    d.max_iter = 0;
    expect_check(d, CHECK_MAX_ITER, "max_iter = 0");
    d.max_iter = 1;
    d.flags = 32'h4;
    expect_check(d, CHECK_PASS, "unchanged-decision early termination");
    d.flags = 32'h6;
    expect_check(d, CHECK_ET_MODE, "early-termination mode 3");
    d.flags = 32'h3;
    expect_check(d, CHECK_PASS, "combine with CRC early termination");
    d = directed(KFEC_REF_OP_TURBO_ENC, 6121, 24, 2, 1, 3136, 3072, 15, 0);
    expect_check(d, CHECK_PASS, "A + L_tb = 6145 in two blocks");
    d = directed(KFEC_REF_OP_TURBO_ENC, 1, 0, 1, 0, 40, 0, 39, 0);
    expect_check(d, CHECK_PASS, "one payload bit after 39 filler bits");
    d = directed(KFEC_REF_OP_TURBO_ENC, 1, 0, 1, 1, 0, 40, 39, 0);
    expect_check(d, CHECK_PASS, "a single block given as K-");
    d.filler  = 40;
    d.tb_size = 0;
    expect_check(d, CHECK_TB_SIZE, "no payload");

    d = directed(KFEC_REF_OP_TURBO_ENC, 100, 0, 1, 0, 104, 0, 4, 0);
    d.e0 = 0;
    d.e1 = 24576;
    expect_check(d, CHECK_PASS, "e0 unused when e_switch = 0");
    d.e_switch = 1;
    expect_check(d, CHECK_E0, "e0 = 0 used");
    d.e0 = 24577;
    expect_check(d, CHECK_E0, "e0 above E_MAX");
    d.e0 = 1;
    d.e1 = 0;
    expect_check(d, CHECK_PASS, "e1 unused when e_switch = C");
    d.e_switch = 0;
    expect_check(d, CHECK_E1, "e1 = 0 used");
    d.e1   = 24576;
    d.cols = 32;
    expect_check(d, CHECK_PASS, "cols = 32");
    d.cols = 33;
    expect_check(d, CHECK_COLS, "cols = 33");
    d.cols = 1;
    d.rv   = 3;
    expect_check(d, CHECK_PASS, "rv = 3");
    d.rv = 4;
    expect_check(d, CHECK_RV, "rv = 4");
    d.rv = 0;
    d.f1_plus = 1;
    d.f2_plus = 102;
    expect_check(d, CHECK_PASS, "any odd f1 and even f2 below K");
    d.f2_plus = 104;
    expect_check(d, CHECK_QPP_PLUS, "f2 = K");
  endtask

  task automatic test_validation_random();
    kfec_ref_desc d;
    kfec_ref_desc copy;
    kfec_ref_job job = new();
    kfec_ref_mem mem = new();
    kfec_ref_bytes_t entry;
    kfec_ref_check_e check;
    string diff;
    bit zero;

    for (int kind = 1; kind < KFEC_REF_NUM_CHECKS; kind++) begin
      check = kfec_ref_check_e'(kind);
      for (int i = 0; i < 25; i++) begin
        d = kfec_ref_desc_builder::random_invalid(check);
        expect_check(d, check, $sformatf("random invalid %s", check.name()));
        job.run(d.to_bytes(), mem);
        expect_true(
            job.cqe.status == KFEC_REF_STATUS_DESC_ERROR && job.modelled
                    && job.out_bytes.size() == 0,
            "DESC_ERROR moves no data");
        expect_true(job.message == {"DESC_ERROR: ", kfec_ref_check_text(check)},
                    "message names the check");
        entry = job.cqe.to_bytes(i, 1);
        zero  = 1;
        for (int j = 7; j < 16; j++) if (entry[j] != ((j == 7) ? 8'h01 : 8'h00)) zero = 0;
        expect_true(
            zero && entry[6] == 8'd2 && entry[4] == 8'(i) && job.cqe.sw_tag == d.sw_tag
                    && {entry[3], entry[2], entry[1], entry[0]} == d.sw_tag,
            "DESC_ERROR entry has tag, index, status and phase only");
        expect_true(job.cqe.compare(entry, diff), "entry compares with itself");
      end
    end

    for (int op = 0; op < 4; op++) begin
      for (int i = 0; i < 100; i++) begin
        d = kfec_ref_desc_builder::random_valid(op, (i % 10 == 0) ? 20000 : 6144);
        expect_check(d, CHECK_PASS, $sformatf("random valid opcode %0d", op));
        copy = new();
        copy.from_vector(d.to_vector());
        expect_true(copy.to_bytes() == d.to_bytes(), "descriptor bytes round trip");
        if ((op == KFEC_REF_OP_TURBO_DEC || op == KFEC_REF_OP_CC_DEC) && i % 4 == 0) begin
          // All-zero LLRs and HARQ bytes give no passing CRC whose generator has g[0] = 1,
          // because such a register never returns to zero on zero input.
          job.run(d.to_bytes(), mem);
          expect_true(
              job.modelled && job.check == CHECK_PASS && job.cqe.cb_count == d.c
                      && job.out_bytes.size() == (d.tb_size + 7) / 8
                      && job.harq_out_bytes.size() == ((op == KFEC_REF_OP_TURBO_DEC) ?
                      harq_total(
              d) : 0) && job.block_decisions.size() == d.c, {"decode job sizes: ", d.to_string()});
          if (d.c > 1 || (d.tb_crc_len >= 8 && d.tb_crc_poly[0]))
            expect_true(job.cqe.status == KFEC_REF_STATUS_CRC_FAIL, {
                        "zero LLRs fail the CRC: ", job.cqe.to_string(), " ", d.to_string()});
          if (d.tb_crc_len == 0 && d.c == 1)
            expect_true(job.cqe.status == KFEC_REF_STATUS_OK && !job.cqe.tb_crc_checked, {
                        "no CRC, no failure: ", d.to_string()});
        end
      end
    end
  endtask

  // WHOLE ENCODE JOBS
  task automatic run_encode_job(kfec_ref_desc d, kfec_ref_job job, kfec_ref_mem mem);
    kfec_ref_bits_t payload = kfec_ref_util::random_bits(d.tb_size);
    kfec_ref_bytes_t bytes = kfec_ref_util::bits_to_bytes(payload);
    int unsigned total;

    // Unused high bits of the last payload byte are noise that the model must ignore.
    if (d.tb_size % 8 != 0) bytes[bytes.size()-1] |= 8'(8'hff << (d.tb_size % 8)) & 8'($urandom());
    mem.write_bytes(d.input_addr, bytes);
    job.run(d.to_bytes(), mem);
    total = 0;
    for (int unsigned r = 0; r < d.c; r++) total += d.e_of(r);
    expect_true(
        job.modelled && job.cqe.status == KFEC_REF_STATUS_OK && job.cqe.cb_count == d.c
                && job.cqe.half_iters == 0 && job.cqe.cb_crc_fail == 0 && !job.cqe.tb_crc_checked,
        {"encode completion: ", d.to_string()});
    expect_true(
        job.coded.size() == total && job.out_bytes.size() == (total + 7) / 8
                && job.out_addr == d.output_addr,
        {"coded output size: ", d.to_string()});
  endtask

  task automatic test_jobs();
    kfec_ref_desc d;
    kfec_ref_job  job = new();
    kfec_ref_mem  mem = new();
    for (int i = 0; i < 30; i++) begin
      d = kfec_ref_desc_builder::random_valid((i % 2 == 1) ? KFEC_REF_OP_TURBO_ENC :
                                              KFEC_REF_OP_CC_ENC, (i % 10 == 0) ? 30000 : 6144);
      run_encode_job(d, job, mem);
    end
  endtask

  // CROSS-CHECK WITH THE NUMPY MODEL
  function automatic string bytes_to_hex(kfec_ref_bytes_t bytes);
    string text = "";
    if (bytes.size() == 0) return "-";
    foreach (bytes[i]) text = {text, $sformatf("%02h", bytes[i])};
    return text;
  endfunction

  function automatic kfec_ref_bytes_t hex_to_bytes(string text);
    kfec_ref_bytes_t bytes;
    if (text == "-") return bytes;
    for (int i = 0; i + 1 < text.len(); i += 2) bytes.push_back(8'(text.substr(i, i + 1).atohex()));
    return bytes;
  endfunction

  function automatic int open_cases(string path);
    int fd = $fopen(path, "w");
    expect_true(fd != 0, {"cannot write ", path});
    return fd;
  endfunction

  // Runs a NumPy script and opens its answers. The answer file is emptied first, so that
  // stale answers cannot survive a failed run.
  function automatic int run_numpy(string command, string answers_path, string what);
    int fd = $fopen(answers_path, "w");
    int rc;
    $fclose(fd);
    rc = $system(command);
    expect_true(rc == 0, $sformatf("%s exit code %0d", what, rc));
    fd = $fopen(answers_path, "r");
    expect_true(fd != 0, {"cannot read ", answers_path});
    return fd;
  endfunction

  task automatic test_python();
    kfec_ref_desc descs[$];
    kfec_ref_bytes_t payloads[$];
    kfec_ref_desc d;
    kfec_ref_job job = new();
    kfec_ref_mem mem = new();
    string cases_path = $sformatf("%s/py_cases_%0d.txt", out_dir, seed);
    string expected_path = $sformatf("%s/py_expected_%0d.txt", out_dir, seed);
    string script = "dv/ref/check_model.py";
    string line;
    string word;
    string verdict;
    string hex;
    int unsigned id;
    int unsigned count;
    int unsigned answered;
    string command;
    int fd;
    int opcode;

    void'($value$plusargs("check_model=%s", script));
    for (int i = 0; i < 60; i++) begin
      if (i < 24) opcode = KFEC_REF_OP_TURBO_ENC;
      else if (i < 44) opcode = KFEC_REF_OP_CC_ENC;
      else opcode = -1;
      if (opcode >= 0) d = kfec_ref_desc_builder::random_valid(opcode, (i % 8 == 0) ? 14000 : 6144);
      else
        d = kfec_ref_desc_builder::random_invalid(
            kfec_ref_check_e'(1 + $urandom() % (KFEC_REF_NUM_CHECKS - 1))
        );
      descs.push_back(d);
      payloads.push_back(kfec_ref_util::bits_to_bytes(
                         kfec_ref_util::random_bits((d.tb_size <= 200000) ? d.tb_size : 0)));
    end

    fd = open_cases(cases_path);
    if (fd == 0) return;
    foreach (descs[i])
      $fdisplay(
          fd, "case %0d %s %s", i, bytes_to_hex(descs[i].to_bytes()), bytes_to_hex(payloads[i])
      );
    $fclose(fd);
    command = $sformatf("python3 %s %s %s", script, cases_path, expected_path);
    fd = run_numpy(command, expected_path, "NumPy model");
    if (fd == 0) return;

    answered = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      hex   = "-";
      count = 0;
      if ($sscanf(line, "%s %d %s", word, id, verdict) != 3 || word != "case") continue;
      if (verdict == "OK" && $sscanf(line, "%s %d %s %d %s", word, id, verdict, count, hex) != 5)
        continue;
      if (id >= descs.size()) continue;
      answered++;
      d = descs[id];
      mem.clear();
      mem.write_bytes(d.input_addr, payloads[id]);
      job.run(d.to_bytes(), mem);
      if (verdict == "DESC_ERROR") begin
        expect_true(
            job.cqe.status == KFEC_REF_STATUS_DESC_ERROR, $sformatf(
            "case %0d: NumPy rejects, model says %s (%s)", id, job.check.name(), d.to_string()));
      end else begin
        expect_true(verdict == "OK" && job.check == CHECK_PASS, $sformatf(
                    "case %0d: NumPy says %s, model says %s", id, verdict, job.check.name()));
        expect_true(count == job.out_bytes.size() && hex_to_bytes(hex) == job.out_bytes, $sformatf(
                    "case %0d: coded bytes differ from NumPy (%0d against %0d bytes) %s",
                    id,
                    job.out_bytes.size(),
                    count,
                    d.to_string()
                    ));
      end
    end
    $fclose(fd);
    expect_true(answered == descs.size(), $sformatf(
                "NumPy answered %0d of %0d cases", answered, descs.size()));
  endtask

  // DECODE JOBS
  // Coded bits of a payload under the encode opcode of a decode descriptor
  function automatic kfec_ref_bits_t encode_payload(kfec_ref_desc d, kfec_ref_mem mem,
                                                    kfec_ref_bits_t payload);
    kfec_ref_desc encode = d.copy();
    kfec_ref_job  job = new();
    encode.opcode = d.turbo() ? KFEC_REF_OP_TURBO_ENC : KFEC_REF_OP_CC_ENC;
    encode.input_addr = 64'h7_0000_0000;
    mem.write_bytes(encode.input_addr, kfec_ref_util::bits_to_bytes(payload));
    job.run_desc(encode, mem);
    return job.coded;
  endfunction

  // Encodes a fresh payload and writes the noiseless LLR bytes at the decode input;
  // magnitude 0 draws each magnitude from 1 to 31.
  function automatic kfec_ref_bits_t send_noiseless(kfec_ref_desc d, kfec_ref_mem mem,
                                                    int magnitude, kfec_ref_bits_t payload = {});
    kfec_ref_bits_t  coded;
    kfec_ref_bytes_t bytes;
    if (payload.size() == 0) payload = kfec_ref_util::random_bits(d.tb_size);
    coded = encode_payload(d, mem, payload);
    if (magnitude > 0) begin
      bytes = kfec_ref_channel::noiseless_bytes(coded, magnitude);
    end else begin
      foreach (coded[n]) begin
        int value = 1 + int'($urandom() % 31);
        bytes.push_back(8'(coded[n] ? -value : value));
      end
    end
    mem.write_bytes(d.input_addr, bytes);
    return payload;
  endfunction

  function automatic int unsigned harq_total(kfec_ref_desc d);
    int unsigned total = 0;
    for (int unsigned r = 0; r < d.c; r++) total += kfec_ref_soft_cb::harq_bytes_of(d.k_of(r));
    return total;
  endfunction

  // Completion and output of a job that must return its payload
  task automatic expect_decoded(kfec_ref_job job, kfec_ref_bits_t payload, string where);
    kfec_ref_desc d = job.desc;
    int unsigned  sum = 0;
    foreach (job.block_half_iters[r]) sum += job.block_half_iters[r];
    expect_true(job.modelled && job.check == CHECK_PASS, {"decode modelled: ", where});
    expect_true(job.out_addr == d.output_addr && job.out_bytes == kfec_ref_util::bits_to_bytes(
                payload), {"payload returned: ", where});
    expect_true(
        job.cqe.status == KFEC_REF_STATUS_OK && job.cqe.cb_crc_fail == 0 && job.cqe.cb_count == d.c,
        {"completion OK: ", where, " ", job.cqe.to_string()});
    expect_true(
        job.cqe.tb_crc_checked == (d.tb_crc_len > 0) && job.cqe.tb_crc_pass == (d.tb_crc_len > 0), {
        "TB CRC checked and passed: ", where});
    expect_true(job.cqe.half_iters == sum && job.block_half_iters.size() == d.c, {
                "half-iterations summed over the blocks: ", where});
    expect_true(job.bound_errors == 0, {"metric bounds hold: ", where});
    if (d.turbo()) begin
      expect_true(job.harq_out_addr == d.harq_addr && job.harq_out_bytes.size() == harq_total(d), {
                  "HARQ regions written: ", where});
      foreach (job.block_half_iters[r]) begin
        expect_true(job.block_half_iters[r] >= 1 && job.block_half_iters[r] <= 2 * d.max_iter, {
                    "half-iterations in range: ", where});
        if (d.et_mode() == 0)
          expect_true(job.block_half_iters[r] == 2 * d.max_iter, {"no early termination: ", where});
        if (d.et_mode() == 2 && d.max_iter >= 2)
          expect_true(job.block_half_iters[r] == 4, {"unchanged decisions stop at h = 4: ", where});
      end
    end else begin
      expect_true(job.harq_out_bytes.size() == 0 && job.cqe.half_iters == 0, {
                  "no HARQ and no half-iterations: ", where});
    end
  endtask

  // Noiseless, rv 0, E >= K + 4, one block of every K of the table
  task automatic test_decode_all_k();
    kfec_ref_desc d;
    kfec_ref_job job = new();
    kfec_ref_mem mem = new();
    kfec_ref_bits_t payload;
    int unsigned k;
    int unsigned l_tb;
    bit [23:0] poly;
    int unsigned flags;
    int unsigned max_iter;
    int unsigned e_len;
    longint unsigned input_addr;
    longint unsigned output_addr;
    longint unsigned harq_addr;
    kfec_ref_bits_t b;
    bit ok;

    foreach (kfec_ref_qpp::table_k[t]) begin
      k = kfec_ref_qpp::table_k[t];
      case (t % 3)
        0: begin
          l_tb = 24;
          poly = KFEC_REF_CRC24A;
          flags = 32'h2;
          max_iter = 1 + t % 8;
        end
        1: begin
          l_tb = 16;
          poly = KFEC_REF_CRC16;
          flags = 32'h4;
          max_iter = 2;
        end
        default: begin
          l_tb = 0;
          poly = 24'h0;
          flags = 32'h0;
          max_iter = 1;
        end
      endcase
      e_len = k + 4;
      if (t % 4 != 0) e_len += $urandom() % (2 * k + 9);
      input_addr = kfec_ref_desc_builder::random_addr(1);
      output_addr = kfec_ref_desc_builder::random_addr(2);
      harq_addr = kfec_ref_desc_builder::random_addr(3) & ~64'h7;
      d = kfec_ref_desc_builder::build(
          KFEC_REF_OP_TURBO_DEC,
          k - l_tb,
          l_tb,
          poly,
          e_len,
          e_len,
          0,
          0,
          1 + $urandom() % 32,
          flags,
          max_iter,
          input_addr,
          output_addr,
          harq_addr,
          t
      );
      expect_true(d.c == 1 && d.filler == 0 && d.k_plus == k && d.validate() == CHECK_PASS,
                  $sformatf("K=%0d is one block without filler", k));
      mem.clear();
      payload = send_noiseless(d, mem, (t % 2 == 0) ? 31 : 0);
      job.run_desc(d, mem);
      expect_decoded(job, payload, $sformatf("K=%0d E=%0d %s", k, e_len, d.to_string()));
      if (flags == 32'h2)
        expect_true(job.block_et_crc_pass[0] && job.cqe.half_iters <= 2, $sformatf(
                    "K=%0d noiseless stops by CRC at once", k));

      // Systematic HARQ bytes carry the sign of every bit of the block
      b  = d.seg().attach_tb_crc(payload);
      ok = 1;
      for (int unsigned i = 0; i < k; i++) begin
        if ((job.harq_out_bytes[3*i][7] != b[i]) || job.harq_out_bytes[3*i] == 8'h00) ok = 0;
      end
      expect_true(ok, $sformatf("K=%0d HARQ systematic bytes carry the sent bits", k));
    end
  endtask

  // Several blocks, filler in the first one, CB CRC failure of an erased block
  task automatic test_decode_multi_block();
    kfec_ref_desc d;
    kfec_ref_job job = new();
    kfec_ref_mem mem = new();
    kfec_ref_bits_t payload;
    kfec_ref_bits_t sent;
    kfec_ref_bytes_t zeros;
    int unsigned a;
    int unsigned erased;
    int unsigned offset;
    int unsigned fillers = 0;
    string where;
    bit ok;

    for (int i = 0; i < 14; i++) begin
      // Two to four blocks, or one block whose size is not in the table
      do begin
        a = (i < 10) ? kfec_ref_desc_builder::range(6122, 12000) :
            kfec_ref_desc_builder::range(17, 3000);
        d = kfec_ref_desc_builder::build(
            KFEC_REF_OP_TURBO_DEC,
            a,
            24,
            KFEC_REF_CRC24A,
            0,
            0,
            0,
            0,
            1 + $urandom() % 32,
            0,
            1,
            64'h1_0000_0000 + i,
            64'h2_0000_0000 + 3 * i,
            64'h3_0000_0000
        );
      end while (d.filler == 0 && i % 2 == 0);
      if (d.filler > 0) fillers++;
      d.e0 = d.k_plus + 4 + $urandom() % 300;
      d.e1 = d.k_plus + 4 + $urandom() % 300;
      d.e_switch = $urandom() % (d.c + 1);
      d.flags = (i % 3 == 0) ? 32'h0 : (i % 3 == 1) ? 32'h2 : 32'h4;
      d.max_iter = (i % 3 == 0) ? 1 : 2;
      if (d.c == 1 && d.flags == 32'h2) d.flags = 32'h0;
      where = d.to_string();
      expect_true(d.validate() == CHECK_PASS, {"valid: ", where});
      mem.clear();
      payload = send_noiseless(d, mem, (i % 2 == 0) ? 31 : 0);
      job.run_desc(d, mem);
      expect_decoded(job, payload, where);

      // Filler positions of block 0 are a known zero in the HARQ region
      ok = 1;
      for (int unsigned k = 0; k < d.filler; k++) begin
        if (job.harq_out_bytes[3*k] != 8'd31 || job.harq_out_bytes[3*k+1] != 8'd0) ok = 0;
      end
      expect_true(ok, {"filler written back as +31 and 0: ", where});
      if (d.c == 1) continue;

      // Erase one block after the first
      sent   = job.decoded;
      erased = 1 + $urandom() % (d.c - 1);
      zeros.delete();
      for (int unsigned n = 0; n < d.e_of(erased); n++) zeros.push_back(8'h00);
      mem.write_bytes(d.input_addr + d.input_offset(erased), zeros);
      job.run_desc(d, mem);
      expect_true(
          job.cqe.status == KFEC_REF_STATUS_CRC_FAIL && job.cqe.cb_crc_fail == 1
                  && job.cqe.tb_crc_checked && !job.cqe.tb_crc_pass && job.cqe.cb_count == d.c,
          {"erased block fails its CB CRC and the TB CRC: ", job.cqe.to_string(), " ", where});
      if (d.et_mode() == 1)
        expect_true(
            job.block_half_iters[erased] == 2 * d.max_iter && !job.block_et_crc_pass[erased], {
            "a failing block runs every half-iteration: ", where});
      ok = 1;
      offset = 0;
      for (int unsigned r = 0; r < d.c; r++) begin
        int unsigned bits = d.seg().data_bits(r);
        if (r != erased)
          for (int unsigned j = offset; j < offset + bits; j++)
          if (job.decoded[j] != sent[j]) ok = 0;
        offset += bits;
      end
      expect_true(ok, {"other blocks still decode: ", where});
      expect_true(job.out_bytes.size() == (d.tb_size + 7) / 8, {"payload still written: ", where});
    end
    expect_true(fillers >= 7, $sformatf("%0d of 14 TBs had filler", fillers));
  endtask

  // New data, then combine on the same HARQ buffer
  function automatic void count_hits(kfec_ref_desc d, ref int hits[3][]);
    kfec_ref_rate_match rm;
    kfec_ref_ints_t stream;
    kfec_ref_ints_t index;
    kfec_ref_ints_t channel;
    int unsigned k = d.k_plus;
    rm = new(1, k + 4, d.filler);
    rm.sources(d.e_of(0), d.rv, d.cols, stream, index, channel);
    foreach (stream[e]) hits[stream[e]][index[e]]++;
  endfunction

  function automatic bit harq_matches(kfec_ref_bytes_t harq, kfec_ref_bits_t d[3], int hits[3][],
                                      int unsigned k, int unsigned filler, int magnitude);
    for (int unsigned s = 0; s < 3; s++) begin
      for (int unsigned i = 0; i < k + 4; i++) begin
        int expected;
        int offset = (i < k) ? 3 * i + s : 3 * k + 4 * s + i - k;
        if (s < 2 && i < filler) expected = (s == 0) ? 31 : 0;
        else
          expected = kfec_ref_util::sat(hits[s][i] * (d[s][i] ? -magnitude : magnitude), -32, 31);
        if (int'(byte'(harq[offset])) != expected) return 0;
      end
    end
    return 1;
  endfunction

  task automatic test_decode_combine();
    kfec_ref_desc first;
    kfec_ref_desc second;
    kfec_ref_job job = new();
    kfec_ref_mem mem = new();
    kfec_ref_bits_t payload;
    kfec_ref_bits_t c;
    kfec_ref_bits_t d[3];
    kfec_ref_bytes_t garbage;
    kfec_ref_bytes_t old_harq;
    int hits[3][];
    int unsigned k;
    int unsigned a;
    int unsigned covered;
    int unsigned decoded = 0;
    string where;
    bit full;

    for (int i = 0; i < 16; i++) begin
      a = (i == 0) ? 7000 : kfec_ref_desc_builder::range(17, 2000);
      first = kfec_ref_desc_builder::build(
          KFEC_REF_OP_TURBO_DEC,
          a,
          24,
          KFEC_REF_CRC24A,
          0,
          0,
          0,
          0,
          1 + $urandom() % 32,
          (i % 2 == 0) ? 32'h2 : 32'h0,
          2,
          64'h1_0000_0000,
          64'h2_0000_0000,
          64'h3_0000_0000 + 8 * i
      );
      k = first.k_plus;
      first.e0 = kfec_ref_desc_builder::range(k / 2, k + 4);
      first.e1 = first.e0;
      second = first.copy();
      second.flags = first.flags | 32'h1;
      second.rv = 1 + $urandom() % 3;
      second.cols = 1 + $urandom() % 32;
      second.e0 = (i % 2 == 1) ? kfec_ref_desc_builder::range(3 * k + 12, 4 * k) :
          kfec_ref_desc_builder::range(k / 2, 3 * k + 12);
      second.e1 = second.e0;
      second.input_addr = 64'h4_0000_0000;
      second.output_addr = 64'h5_0000_0000;
      where = {first.to_string(), " then rv ", $sformatf("%0d E=%0d", second.rv, second.e0)};
      expect_true(first.validate() == CHECK_PASS && second.validate() == CHECK_PASS, {
                  "valid: ", where});

      // A new-data job ignores what the HARQ buffer held
      mem.clear();
      garbage.delete();
      for (int unsigned n = 0; n < harq_total(first); n++) garbage.push_back(8'($urandom()));
      mem.write_bytes(first.harq_addr, garbage);
      payload = send_noiseless(first, mem, 12);
      void'(send_noiseless(second, mem, 12, payload));
      job.run_desc(first, mem);
      job.apply(mem);
      expect_true(job.harq_out_bytes.size() == harq_total(first), {"HARQ size: ", where});
      // Several blocks: each region combines with its own block's LLRs
      if (first.c > 1) begin
        old_harq = job.harq_out_bytes;
        job.run_desc(second, mem);
        expect_true(job.cqe.cb_count == first.c && job.harq_out_bytes.size() == old_harq.size(), {
                    "combine of several blocks: ", where});
        for (int unsigned r = 0; r < first.c; r++) begin
          int unsigned size = kfec_ref_soft_cb::harq_bytes_of(first.k_of(r));
          longint unsigned offset = first.harq_offset(r);
          kfec_ref_bytes_t region = old_harq[offset:offset+size-1];
          kfec_ref_bytes_t channel = mem.read_bytes(
              second.input_addr + second.input_offset(r), second.e_of(r)
          );
          kfec_ref_soft_cb expected = kfec_ref_rate_recovery::recover(
              1,
              first.k_of(
                  r
              ),
              (r == 0) ? first.filler : 0,
              channel,
              second.rv,
              second.cols,
              1,
              region
          );
          expect_true(job.harq_out_bytes[offset:offset+size-1] == expected.harq_bytes(), $sformatf(
                      "block %0d region combined at offset %0d: %s", r, offset, where));
        end
        continue;
      end

      // Expected soft values from the hit counts, each LLR being +-12
      c = first.seg().block_bits(first.seg().attach_tb_crc(payload), 0);
      kfec_ref_turbo_enc::encode(c, k, first.f1_plus, first.f2_plus, d[0], d[1], d[2]);
      foreach (hits[s]) begin
        hits[s] = new[k + 4];
        foreach (hits[s][j]) hits[s][j] = 0;
      end
      count_hits(first, hits);
      expect_true(harq_matches(job.harq_out_bytes, d, hits, k, first.filler, 12), {
                  "new-data HARQ region: ", where});

      job.run_desc(second, mem);
      count_hits(second, hits);
      expect_true(harq_matches(job.harq_out_bytes, d, hits, k, first.filler, 12), {
                  "combined HARQ region: ", where});
      expect_true(job.bound_errors == 0, {"metric bounds hold: ", where});
      covered = 0;
      for (int unsigned j = first.filler; j < k; j++) if (hits[0][j] > 0) covered++;
      full = (covered == k - first.filler);
      if (full) begin
        expect_decoded(job, payload, {"combined: ", where});
        decoded++;
      end
    end
    expect_true(decoded >= 8, $sformatf(
                "%0d of 15 combined blocks had every systematic bit", decoded));
  endtask

  // CONVOLUTIONAL DECODE JOBS
  task automatic test_viterbi_all_k();
    kfec_ref_desc d;
    kfec_ref_job job = new();
    kfec_ref_mem mem = new();
    kfec_ref_bits_t payload;
    int unsigned l_tb;
    bit [23:0] poly;
    int unsigned e_len;
    string where;

    for (int unsigned k = 16; k <= 512; k++) begin
      l_tb = 0;
      poly = 24'h0;
      if (k >= 40 && k % 3 == 0) begin
        l_tb = 24;
        poly = KFEC_REF_CRC24A;
      end else if (k >= 20 && k % 3 == 1) begin
        l_tb = 16;
        poly = KFEC_REF_CRC16;
      end
      e_len = 3 * k + ((k % 4 == 0) ? 0 : $urandom() % (k + 1));
      d = kfec_ref_desc_builder::build(
          KFEC_REF_OP_CC_DEC,
          k - l_tb,
          l_tb,
          poly,
          e_len,
          e_len,
          0,
          $urandom() % 4,
          1 + $urandom() % 32,
          0,
          1,
          kfec_ref_desc_builder::random_addr(
              1
          ),
          kfec_ref_desc_builder::random_addr(
              2
          ),
          0,
          k
      );
      where = $sformatf("K=%0d E=%0d %s", k, e_len, d.to_string());
      mem.clear();
      payload = send_noiseless(d, mem, (k % 2 == 0) ? 31 : 0);
      job.run_desc(d, mem);
      expect_decoded(job, payload, where);
      expect_true(job.viterbi.max_pair <= 672, {"ACS candidates within 672: ", where});
    end
  endtask

  // K = 16, shorter than the traceback depth
  task automatic test_viterbi_k16();
    kfec_ref_desc d;
    kfec_ref_job job = new();
    kfec_ref_mem mem = new();
    kfec_ref_bits_t payload;
    kfec_ref_bits_t patterns[$];
    int unsigned e_len;

    patterns.push_back(constant_bits(0, 16));
    patterns.push_back(constant_bits(1, 16));
    patterns.push_back(bits_of(32'h5555, 16));
    patterns.push_back(bits_of(32'h00ff, 16));
    for (int i = 0; i < 16; i++) patterns.push_back(bits_of(32'h1 << i, 16));
    for (int i = 0; i < 16; i++) patterns.push_back(bits_of(~(32'h1 << i), 16));
    for (int i = 0; i < 20; i++) patterns.push_back(kfec_ref_util::random_bits(16));

    foreach (patterns[i]) begin
      e_len = (i % 3 == 0) ? 48 : 48 + $urandom() % 100;
      d = kfec_ref_desc_builder::build(
          KFEC_REF_OP_CC_DEC,
          16,
          0,
          24'h0,
          e_len,
          e_len,
          0,
          0,
          1 + $urandom() % 32,
          0,
          1,
          64'h100 + i,
          64'h2000,
          0,
          i
      );
      mem.clear();
      payload = send_noiseless(d, mem, (i % 2 == 0) ? 31 : 0, patterns[i]);
      job.run_desc(d, mem);
      expect_decoded(job, payload, $sformatf(
                     "K=16 pattern %s E=%0d", kfec_ref_util::bits_to_string(payload), e_len));
      expect_true(job.viterbi.pass3_steps == 16, "K=16 pass 3 runs 16 steps");
    end

    // A known answer: all-zero LLRs tie everywhere, so every decision keeps predecessor 0
    // and the traceback from state 0 gives zeros.
    d = kfec_ref_desc_builder::build(KFEC_REF_OP_CC_DEC, 16, 0, 24'h0, 48, 48, 0, 0, 3, 0, 1,
                                     64'h100, 64'h2000, 0, 0);
    mem.clear();
    mem.write_bytes(64'h2000, '{8'hff, 8'hff});
    job.run_desc(d, mem);
    expect_true(
        job.viterbi.best_state == 0 && job.out_bytes.size() == 2 && job.out_bytes[0] == 0
                && job.out_bytes[1] == 0 && job.cqe.status == KFEC_REF_STATUS_OK,
        "all-zero LLRs decode to zeros");
  endtask

  // Noisy blocks against an independent NumPy Viterbi decoder
  function automatic string ints_to_csv(int values[]);
    string text = "";
    foreach (values[i]) text = {text, (i == 0) ? "" : ",", $sformatf("%0d", values[i])};
    return text;
  endfunction

  task automatic test_viterbi_python();
    kfec_ref_viterbi viterbi = new();
    kfec_ref_channel channel = new(31, 0.0);
    int unsigned ks[$] = '{16, 17, 41, 42, 43, 64, 100, 129, 257, 511, 512};
    int unsigned k;
    int ls[$][];
    int lp1[$][];
    int lp2[$][];
    string cases_path = $sformatf("%s/viterbi_cases_%0d.txt", out_dir, seed);
    string answers_path = $sformatf("%s/viterbi_answers_%0d.txt", out_dir, seed);
    string line;
    string word;
    string metrics;
    string bits;
    string expected_metrics;
    string expected_bits;
    int unsigned id;
    int unsigned best;
    int unsigned answered = 0;
    int unsigned flips = 0;
    string command;
    int fd;

    for (int i = 0; i < 6; i++) ks.push_back(16 + $urandom() % 497);

    // Noisy LLRs at several Eb/N0, random LLRs, and sparse LLRs full of ties
    foreach (ks[b]) begin
      kfec_ref_bits_t c = kfec_ref_util::random_bits(ks[b]);
      kfec_ref_bits_t d[3];
      kfec_ref_bytes_t llr[3];
      k = ks[b];
      kfec_ref_cc_enc::encode(c, d[0], d[1], d[2]);
      channel.set_ebn0(-1.0 + 0.5 * (b % 8));
      for (int n = 0; n < 3; n++) llr[n] = channel.llr_bytes(d[n]);
      viterbi.set_block(k);
      for (int unsigned t = 0; t < k; t++) begin
        case (b % 3)
          0: begin
            viterbi.ls[t]  = kfec_ref_util::llr_from_byte(llr[0][t]);
            viterbi.lp1[t] = kfec_ref_util::llr_from_byte(llr[1][t]);
            viterbi.lp2[t] = kfec_ref_util::llr_from_byte(llr[2][t]);
          end
          1: begin
            viterbi.ls[t]  = int'($urandom() % 64) - 32;
            viterbi.lp1[t] = int'($urandom() % 64) - 32;
            viterbi.lp2[t] = int'($urandom() % 64) - 32;
          end
          default: begin
            viterbi.ls[t]  = ($urandom() % 4 == 0) ? int'($urandom() % 5) - 2 : 0;
            viterbi.lp1[t] = ($urandom() % 4 == 0) ? int'($urandom() % 5) - 2 : 0;
            viterbi.lp2[t] = ($urandom() % 4 == 0) ? int'($urandom() % 5) - 2 : 0;
          end
        endcase
      end
      ls.push_back(viterbi.ls);
      lp1.push_back(viterbi.lp1);
      lp2.push_back(viterbi.lp2);
    end

    fd = open_cases(cases_path);
    if (fd == 0) return;
    foreach (ls[b])
      $fdisplay(
          fd,
          "block %0d %0d %s %s %s",
          b,
          ls[b].size(),
          ints_to_csv(
              ls[b]
          ),
          ints_to_csv(
              lp1[b]
          ),
          ints_to_csv(
              lp2[b]
          )
      );
    $fclose(fd);
    command = $sformatf("python3 dv/tb_ref/check_viterbi.py %s %s", cases_path, answers_path);
    fd = run_numpy(command, answers_path, "NumPy Viterbi");
    if (fd == 0) return;

    while ($fgets(
        line, fd
    ) > 0) begin
      if ($sscanf(line, "%s %d %d %s %s", word, id, best, metrics, bits) != 5 || word != "block")
        continue;
      if (id >= ls.size()) continue;
      answered++;
      viterbi.set_block(ls[id].size());
      viterbi.ls  = ls[id];
      viterbi.lp1 = lp1[id];
      viterbi.lp2 = lp2[id];
      viterbi.run();
      expected_metrics = ints_to_csv(viterbi.end_metric);
      expected_bits = "";
      foreach (viterbi.decisions[t])
      expected_bits = {expected_bits, viterbi.decisions[t] ? "1" : "0"};
      expect_true(
          best == viterbi.best_state, $sformatf(
          "block %0d K=%0d: best state %0d, NumPy %0d", id, ls[id].size(), viterbi.best_state, best
          ));
      expect_true(metrics == expected_metrics, $sformatf(
                  "block %0d: end metrics differ from NumPy", id));
      expect_true(bits == expected_bits, $sformatf(
                  "block %0d K=%0d: decisions differ from NumPy", id, ls[id].size()));
      expect_true(viterbi.bound_errors == 0 && viterbi.max_pair <= 672, $sformatf(
                  "block %0d: candidates %0d apart at most", id, viterbi.max_pair));
      for (int t = 0; t < viterbi.decisions.size(); t++) begin
        if (viterbi.decisions[t] != (ls[id][t] < 0)) flips++;
      end
    end
    $fclose(fd);
    expect_true(answered == ls.size(), $sformatf(
                "NumPy answered %0d of %0d blocks", answered, ls.size()));
    $display("Viterbi NumPy cross-check: %0d blocks, %0d decisions differ from the systematic sign",
             answered, flips);
  endtask

  // LOG-MAP
  function automatic kfec_ref_logmap_t logmap_table(bit [2:0] entries[8], int unsigned shift);
    kfec_ref_logmap_t mode;
    mode.enable = 1'b1;
    foreach (entries[i]) mode.entry[i] = entries[i];
    mode.shift = shift;
    return mode;
  endfunction

  function automatic bit [31:0] logmap_register(kfec_ref_logmap_t mode);
    bit [31:0] value = '0;
    foreach (mode.entry[i]) value[3*i+:3] = 3'(mode.entry[i]);
    value[25:24] = 2'(mode.shift);
    return value;
  endfunction

  // Table kind 0 reset, 1 all zero, 2 all seven, 3 random, with the shift given or random.
  function automatic kfec_ref_logmap_t table_of_kind(int unsigned kind, int shift = -1);
    kfec_ref_logmap_t mode;
    bit [2:0] entries[8];
    mode = kfec_ref_turbo_dec::logmap_mode(1'b1, kfec_ref_turbo_dec::LOGMAP_TABLE_RESET);
    if (kind == 0 && shift < 0) return mode;
    foreach (entries[i]) begin
      case (kind)
        0: entries[i] = 3'(mode.entry[i]);
        1: entries[i] = 3'd0;
        2: entries[i] = 3'd7;
        default: entries[i] = 3'($urandom());
      endcase
    end
    return logmap_table(entries, (shift < 0) ? $urandom() % 4 : shift);
  endfunction

  // The three LLRs of step i, data steps first and then the tail steps
  function automatic void set_step(kfec_ref_turbo_dec dec, int unsigned k, int unsigned i,
                                   int value[3]);
    if (i < k) begin
      dec.ls[i]  = value[0];
      dec.lp1[i] = value[1];
      dec.lp2[i] = value[2];
    end else begin
      for (int n = 0; n < 3; n++) dec.tail[4*n+int'(i-k)] = value[n];
    end
  endfunction

  // Encoded block through the channel, or noiseless at magnitude 31 when ebn0_db is below -50.
  function automatic kfec_ref_bits_t load_block(kfec_ref_turbo_dec dec, int unsigned k,
                                                kfec_ref_channel channel, real ebn0_db);
    kfec_ref_bits_t c = kfec_ref_util::random_bits(k);
    kfec_ref_bits_t d[3];
    int unsigned f1;
    int unsigned f2;
    void'(kfec_ref_qpp::lookup(k, f1, f2));
    kfec_ref_turbo_enc::encode(c, k, f1, f2, d[0], d[1], d[2]);
    if (ebn0_db > -50.0) channel.set_ebn0(ebn0_db);
    for (int unsigned i = 0; i < k + 4; i++) begin
      int value[3];
      for (int n = 0; n < 3; n++) begin
        if (ebn0_db > -50.0) value[n] = channel.quantise(channel.receive(d[n][i]));
        else value[n] = d[n][i] ? -31 : 31;
      end
      set_step(dec, k, i, value);
    end
    return c;
  endfunction

  // The reset table follows from the channel scale of 4: the smallest shift whose last
  // entry rounds to zero, each entry the correction at the centre of its bin.
  task automatic test_logmap_table();
    kfec_ref_logmap_t reset = kfec_ref_turbo_dec::logmap_mode(
        1'b1, kfec_ref_turbo_dec::LOGMAP_TABLE_RESET
    );
    int derived_shift = -1;
    int derived[8];
    for (int shift = 0; shift < 4 && derived_shift < 0; shift++) begin
      int width = 1 << shift;
      for (int i = 0; i < 8; i++) begin
        real centre = (real'(width * i) + real'(width - 1) / 2.0) / kfec_ref_channel::LLR_SCALE;
        derived[i] = int'($floor(kfec_ref_channel::LLR_SCALE * $ln(1.0 + $exp(-centre)) + 0.5));
      end
      if (derived[7] == 0) derived_shift = shift;
    end
    expect_true(derived_shift == int'(reset.shift), $sformatf(
                "reset shift %0d, derived %0d", reset.shift, derived_shift));
    foreach (derived[i]) begin
      expect_true(derived[i] == int'(reset.entry[i]), $sformatf(
                  "reset entry %0d is %0d, derived %0d", i, reset.entry[i], derived[i]));
    end
    expect_true(kfec_ref_turbo_dec::LOGMAP_TABLE_RESET == 32'h0100_0253,
                "reset register value 0x01000253");

    // Lookup by hand for the reset table: index |d| >> 1, capped at 7
    begin
      int diffs[10] = '{0, 1, -2, 3, 4, -7, 8, 15, -16, 1000};
      int want [10] = '{3, 3, 2, 2, 1, 1, 0, 0, 0, 0};
      foreach (diffs[i]) begin
        expect_true(kfec_ref_turbo_dec::correction(diffs[i], reset) == want[i], $sformatf(
                    "reset table correction of %0d", diffs[i]));
      end
    end
    expect_true(kfec_ref_turbo_dec::max_star(5, 5, reset) == 8, "max-star(5, 5) = 8");
    expect_true(kfec_ref_turbo_dec::max_star(-10, 3, reset) == 3, "max-star(-10, 3) = 3");
    expect_true(kfec_ref_turbo_dec::max_star(-4, -5, reset) == -1, "max-star(-4, -5) = -1");
    begin
      kfec_ref_logmap_t sevens = table_of_kind(2, 3);
      kfec_ref_logmap_t off = sevens;
      off.enable = 1'b0;
      expect_true(kfec_ref_turbo_dec::correction(-511, sevens) == 7, "all-seven table at -511");
      expect_true(kfec_ref_turbo_dec::max_star(100, -400, off) == 100, "max-log max-star");
    end

    // Max-log is max, max-star is symmetric and commutes with a common offset, which makes
    // two radix-2 steps equal one radix-4 step.
    for (int n = 0; n < 20000; n++) begin
      kfec_ref_logmap_t mode = table_of_kind(n % 4);
      kfec_ref_logmap_t off = mode;
      int x = int'($urandom() % 1023) - 511;
      int y = int'($urandom() % 1023) - 511;
      int offset = int'($urandom() % 2001) - 1000;
      int index;
      off.enable = 1'b0;
      index = ((x > y) ? x - y : y - x) >> mode.shift;
      if (index > 7) index = 7;
      expect_true(kfec_ref_turbo_dec::max_star(x, y, off
                  ) == ((x > y) ? x : y) && kfec_ref_turbo_dec::correction(x - y, off) == 0,
                  "max-log correction zero");
      expect_true(kfec_ref_turbo_dec::max_star(x, y, mode
                  ) == ((x > y) ? x : y) + int'(mode.entry[index]), "max-star lookup");
      expect_true(kfec_ref_turbo_dec::max_star(x, y, mode) == kfec_ref_turbo_dec::max_star(
                  y, x, mode), "max-star symmetric");
      expect_true(kfec_ref_turbo_dec::max_star(x + offset, y + offset, mode
                  ) == kfec_ref_turbo_dec::max_star(x, y, mode) + offset, "max-star offset");
    end

    // Register layout both ways, bits 31:26 dropped by the job's registers
    for (int n = 0; n < 200; n++) begin
      bit [31:0] value = $urandom();
      kfec_ref_job job = new();
      kfec_ref_logmap_t mode = kfec_ref_turbo_dec::logmap_mode(1'b1, value);
      expect_true(logmap_register(mode) == (value & 32'h03ff_ffff), $sformatf(
                  "register %08h read back as %08h", value, logmap_register(mode)));
      job.set_logmap_table(n % 4, value);
      expect_true(job.logmap_tables[n%4] == (value & 32'h03ff_ffff), "bits 31:26 read zero");
    end

    // Output tree ((0,1),(2,3)),((4,5),(6,7)), worked by hand with the reset table
    begin
      kfec_ref_turbo_dec dec = new();
      int zeros[8] = '{0, 0, 0, 0, 0, 0, 0, 0};
      int mixed[8] = '{10, 0, -3, 4, 7, 7, -20, 1};
      dec.set_logmap(reset);
      expect_true(dec.output_tree(zeros) == 9, $sformatf(
                  "output tree of zeros %0d, expected 9", dec.output_tree(zeros)));
      expect_true(dec.output_tree(mixed) == 14, $sformatf(
                  "output tree %0d, expected 14", dec.output_tree(mixed)));
      dec.set_logmap(table_of_kind(1, 0));
      expect_true(dec.output_tree(mixed) == 10, "output tree with the zero table");
    end
  endtask

  // Every K noiseless in log-MAP mode, the four table kinds in turn, then noisy blocks in both
  // modes on the same LLRs.
  task automatic test_logmap_decode();
    kfec_ref_turbo_dec dec = new();
    kfec_ref_channel channel = new(seed + 1000);
    int unsigned kinds[4] = '{0, 0, 0, 0};
    int max_pair = 0;
    int unsigned errors_max_log = 0;
    int unsigned errors_log_map = 0;
    int unsigned frames_max_log = 0;
    int unsigned frames_log_map = 0;
    int unsigned differ = 0;
    int unsigned blocks = 40;

    dec.keep_trace = 1'b0;
    foreach (kfec_ref_qpp::table_k[t]) begin
      int unsigned k = kfec_ref_qpp::table_k[t];
      kfec_ref_bits_t c;
      int unsigned f1;
      int unsigned f2;
      void'(kfec_ref_qpp::lookup(k, f1, f2));
      dec.set_block(k, f1, f2, 0, kfec_ref_turbo_dec::CRC_SEL_NONE, 24'h0,
                    kfec_ref_turbo_dec::ET_OFF, 1 + t % 2);
      dec.set_logmap(table_of_kind(t % 4));
      kinds[t%4]++;
      c = load_block(dec, k, channel, -100.0);
      dec.run();
      expect_true(kfec_ref_turbo_dec::first_difference(c, dec.decisions) < 0, $sformatf(
                  "log-MAP noiseless K=%0d table kind %0d decodes its data", k, t % 4));
      expect_true(dec.bound_errors == 0, $sformatf("K=%0d metric bounds hold", k));
      if (dec.max_pair > max_pair) max_pair = dec.max_pair;
    end

    void'($value$plusargs("blocks=%d", blocks));
    for (int unsigned n = 0; n < blocks; n++) begin
      kfec_ref_turbo_dec other = new();
      kfec_ref_bits_t c;
      int unsigned f1;
      int unsigned f2;
      int unsigned wrong[2] = '{0, 0};
      void'(kfec_ref_qpp::lookup(512, f1, f2));
      dec.set_block(512, f1, f2, 0, kfec_ref_turbo_dec::CRC_SEL_NONE, 24'h0,
                    kfec_ref_turbo_dec::ET_OFF, 8);
      other.set_block(512, f1, f2, 0, kfec_ref_turbo_dec::CRC_SEL_NONE, 24'h0,
                      kfec_ref_turbo_dec::ET_OFF, 8);
      other.keep_trace = 1'b0;
      dec.set_logmap(table_of_kind(0));
      c = load_block(dec, 512, channel, 0.6);
      other.ls = dec.ls;
      other.lp1 = dec.lp1;
      other.lp2 = dec.lp2;
      other.tail = dec.tail;
      dec.run();
      other.run();
      for (int i = 0; i < 512; i++) begin
        if (dec.decisions[i] != c[i]) wrong[0]++;
        if (other.decisions[i] != c[i]) wrong[1]++;
        if (dec.decisions[i] != other.decisions[i]) differ++;
      end
      errors_log_map += wrong[0];
      errors_max_log += wrong[1];
      frames_log_map += (wrong[0] != 0);
      frames_max_log += (wrong[1] != 0);
      expect_true(dec.bound_errors == 0 && other.bound_errors == 0, "noisy metric bounds hold");
      if (dec.max_pair > max_pair) max_pair = dec.max_pair;
    end
    expect_true(differ > 0, "log-MAP and max-log decisions never differ on noisy blocks");
    expect_true(frames_log_map <= frames_max_log, $sformatf(
                "log-MAP %0d frame errors, max-log %0d", frames_log_map, frames_max_log));
    $display("log-MAP noiseless: every K, tables reset %0d, zero %0d, all-seven %0d, random %0d",
             kinds[0], kinds[1], kinds[2], kinds[3]);
    $display(
        "K=512 at 0.6 dB, %0d blocks: log-MAP %0d frame and %0d bit errors, max-log %0d and %0d, %0d decisions differ",
        blocks, frames_log_map, errors_log_map, frames_max_log, errors_max_log, differ);
    $display("widest compared pair in log-MAP mode: %0d", max_pair);
  endtask

  // Design-review tail case: code 1 tail pairs (-32, -32), (31, -32), (-32, -32) on noiseless
  // blocks whose Lsa reaches its limit, in both modes and with several tables.
  task automatic test_logmap_tail();
    kfec_ref_channel channel = new(seed + 2000);
    int unsigned ks[4] = '{40, 64, 512, 6144};
    int max_pair[2] = '{0, 0};
    int max_span[2] = '{0, 0};
    foreach (ks[i]) begin
      for (int mode = 0; mode < 4; mode++) begin
        kfec_ref_turbo_dec dec = new();
        int unsigned f1;
        int unsigned f2;
        int side = (mode == 0) ? 0 : 1;
        void'(kfec_ref_qpp::lookup(ks[i], f1, f2));
        dec.keep_trace = 1'b0;
        dec.set_block(ks[i], f1, f2, 0, kfec_ref_turbo_dec::CRC_SEL_NONE, 24'h0,
                      kfec_ref_turbo_dec::ET_OFF, 8);
        if (mode > 0) dec.set_logmap(table_of_kind(mode == 1 ? 0 : mode == 2 ? 2 : 3));
        void'(load_block(dec, ks[i], channel, -100.0));
        dec.tail[0] = -32;
        dec.tail[4] = -32;
        dec.tail[8] = 31;
        dec.tail[1] = -32;
        dec.tail[5] = -32;
        dec.tail[9] = -32;
        dec.run();
        expect_true(dec.bound_errors == 0, $sformatf(
                    "review tail K=%0d mode %0d: %0d bound errors", ks[i], mode, dec.bound_errors));
        if (dec.max_pair > max_pair[side]) max_pair[side] = dec.max_pair;
        if (dec.max_span > max_span[side]) max_span[side] = dec.max_span;
      end
    end
    $display("review tail case: widest pair %0d max-log, %0d log-MAP; widest vector %0d and %0d",
             max_pair[0], max_pair[1], max_span[0], max_span[1]);
  endtask

  // A decode job reads flags[3] and the register flags[5:4] selects. Other opcodes ignore both.
  task automatic test_logmap_jobs();
    kfec_ref_mem mem = new();
    bit [31:0] values[4];
    for (int n = 0; n < 24; n++) begin
      kfec_ref_job job = new();
      kfec_ref_job plain = new();
      kfec_ref_desc d;
      int unsigned select = n % 4;
      int unsigned opcode = (n < 16) ? KFEC_REF_OP_TURBO_DEC : n % 4;
      bit logmap = (n % 8) < 6;
      int unsigned flags = (logmap ? 32'h8 : 32'h0) | (select << 4);
      kfec_ref_logmap_t want;
      kfec_ref_bits_t payload;
      int unsigned a = (opcode >= KFEC_REF_OP_CC_DEC) ? 40 + $urandom() % 400 : 100 + n * 37;
      if (n == 0) begin
        foreach (values[i]) values[i] = kfec_ref_turbo_dec::LOGMAP_TABLE_RESET;
      end else begin
        foreach (values[i]) values[i] = $urandom();
      end
      foreach (values[i]) begin
        if (n > 0) job.set_logmap_table(i, values[i]);
        plain.set_logmap_table(i, values[i]);
      end
      d = kfec_ref_desc_builder::build(
          opcode,
          a,
          0,
          24'h0,
          3 * a + 60,
          3 * a + 60,
          0,
          0,
          5,
          flags,
          3,
          64'h1000,
          64'h9_0000,
          64'h20_0000,
          n
      );
      expect_true(d.validate() == CHECK_PASS, {"log-MAP job valid: ", d.to_string()});
      mem.clear();
      if (opcode == KFEC_REF_OP_TURBO_DEC || opcode == KFEC_REF_OP_CC_DEC) begin
        kfec_ref_channel channel = new(seed + n);
        kfec_ref_bits_t  coded;
        payload = kfec_ref_util::random_bits(d.tb_size);
        coded   = encode_payload(d, mem, payload);
        channel.set_ebn0(0.5);
        mem.write_bytes(d.input_addr, channel.llr_bytes(coded));
      end else begin
        mem.write_bytes(d.input_addr, kfec_ref_util::bits_to_bytes(kfec_ref_util::random_bits(a)));
      end
      job.run_desc(d, mem);
      want = kfec_ref_turbo_dec::logmap_mode(logmap && opcode == KFEC_REF_OP_TURBO_DEC,
                                             values[select] & 32'h03ff_ffff);
      expect_true(job.block_logmap == want, $sformatf(
                  "job %0d op %0d flags %02h: mode of register %0d", n, opcode, flags, select));
      if (opcode == KFEC_REF_OP_TURBO_DEC) begin
        kfec_ref_turbo_dec dec = new();
        expect_true(job.turbo_dec.logmap == want, "turbo decoder ran in the job's mode");
        dec.keep_trace = 1'b0;
        dec.set_block(d.k_plus, d.f1_plus, d.f2_plus, d.filler, kfec_ref_turbo_dec::CRC_SEL_NONE,
                      24'h0, 0, 3);
        dec.set_logmap(want);
        dec.ls   = job.block_soft[0].ls;
        dec.lp1  = job.block_soft[0].lp1;
        dec.lp2  = job.block_soft[0].lp2;
        dec.tail = job.block_soft[0].tail;
        dec.run();
        expect_true(kfec_ref_turbo_dec::first_difference(job.block_decisions[0], dec.decisions) < 0,
                    $sformatf("job %0d decodes as its block in its mode", n));
      end else begin
        kfec_ref_desc cleared = d.copy();
        cleared.flags = d.flags & ~32'h38;
        plain.run_desc(cleared, mem);
        expect_true(job.out_bytes == plain.out_bytes && job.cqe.to_bytes(0, 0
                    ) == plain.cqe.to_bytes(0, 0), $sformatf("op %0d ignores flags[5:3]", opcode));
      end
    end
  endtask

  // Noisy blocks in both modes against the NumPy decoder of dv/tb_ref/check_turbo.py:
  // half-iterations, decisions and Lapp of the output copy.
  task automatic test_logmap_python();
    kfec_ref_channel channel = new(seed + 3000);
    int unsigned ks[8] = '{40, 48, 64, 104, 256, 512, 1024, 2048};
    kfec_ref_turbo_dec blocks[$];
    string cases_path = $sformatf("%s/turbo_cases_%0d.txt", out_dir, seed);
    string answers_path = $sformatf("%s/turbo_answers_%0d.txt", out_dir, seed);
    string line;
    string word;
    string bits;
    string lapp;
    int unsigned id;
    int unsigned half_iters;
    int unsigned answered = 0;
    int unsigned count = 16;
    string command;
    int fd;

    void'($value$plusargs("blocks=%d", count));
    for (int unsigned n = 0; n < count; n++) begin
      kfec_ref_turbo_dec dec = new();
      int unsigned k = ks[n%8];
      int unsigned f1;
      int unsigned f2;
      int unsigned filler = (n % 5 == 3) ? 1 + $urandom() % 15 : 0;
      int et_mode = n % 3;
      int unsigned max_iter = 1 + $urandom() % 6;
      kfec_ref_bits_t c;
      kfec_ref_bits_t message;
      kfec_ref_bits_t parity;
      kfec_ref_bits_t d[3];
      kfec_ref_logmap_t mode;
      void'(kfec_ref_qpp::lookup(k, f1, f2));
      if (n % 4 == 0) begin
        mode = table_of_kind(3);
        mode.enable = 1'b0;
      end else begin
        mode = table_of_kind(n % 4 == 1 ? 0 : $urandom() % 4);
      end

      // Data with CRC24B in its last 24 bits
      for (int unsigned i = 0; i < k; i++) c.push_back((i < filler) ? 1'b0 : 1'($urandom()));
      for (int unsigned i = filler; i < k - 24; i++) message.push_back(c[i]);
      parity = kfec_ref_crc::parity(message, 24, KFEC_REF_CRC24B);
      for (int i = 0; i < 24; i++) c[k-24+i] = parity[i];
      kfec_ref_turbo_enc::encode(c, k, f1, f2, d[0], d[1], d[2]);
      channel.set_ebn0(0.2 * (n % 10));
      dec.set_block(
          k, f1, f2, filler,
          (et_mode == 1) ? kfec_ref_turbo_dec::CRC_SEL_CB : kfec_ref_turbo_dec::CRC_SEL_NONE, 24'h0,
          et_mode, max_iter);
      dec.set_logmap(mode);
      for (int unsigned i = 0; i < k + 4; i++) begin
        int value[3];
        for (int b = 0; b < 3; b++) value[b] = channel.quantise(channel.receive(d[b][i]));
        if (i < filler) begin
          value[0] = 31;
          value[1] = 0;
        end
        set_step(dec, k, i, value);
      end
      dec.run();
      blocks.push_back(dec);
    end

    fd = open_cases(cases_path);
    if (fd == 0) return;
    foreach (blocks[b]) begin
      kfec_ref_turbo_dec dec = blocks[b];
      int entries[8];
      foreach (entries[i]) entries[i] = int'(dec.logmap.entry[i]);
      $fdisplay(fd, "block %0d %0d %0d %0d %0d %0d %0d %0d %0d %s %0d %s %s %s %s", b, dec.k,
                dec.f1, dec.f2, dec.filler, dec.et_mode,
                dec.crc_sel == kfec_ref_turbo_dec::CRC_SEL_CB, dec.max_iter, dec.logmap.enable,
                ints_to_csv(entries), dec.logmap.shift, ints_to_csv(dec.ls), ints_to_csv(dec.lp1),
                ints_to_csv(dec.lp2), ints_to_csv(dec.tail));
    end
    $fclose(fd);
    command = $sformatf("python3 dv/tb_ref/check_turbo.py %s %s", cases_path, answers_path);
    fd = run_numpy(command, answers_path, "NumPy turbo decoder");
    if (fd == 0) return;

    while ($fgets(
        line, fd
    ) > 0) begin
      kfec_ref_turbo_dec dec;
      string expected_bits = "";
      if ($sscanf(line, "%s %d %d %s %s", word, id, half_iters, bits, lapp) != 5 || word != "block")
        continue;
      if (id >= blocks.size()) continue;
      answered++;
      dec = blocks[id];
      foreach (dec.decisions[t]) expected_bits = {expected_bits, dec.decisions[t] ? "1" : "0"};
      expect_true(
          half_iters == dec.half_iters, $sformatf(
          "block %0d K=%0d: %0d half-iterations, NumPy %0d", id, dec.k, dec.half_iters, half_iters
          ));
      expect_true(
          bits == expected_bits, $sformatf(
          "block %0d K=%0d log-MAP %0d: decisions differ from NumPy", id, dec.k, dec.logmap.enable
          ));
      expect_true(
          lapp == ints_to_csv(dec.trace_lapp[dec.half_iters-1]), $sformatf(
          "block %0d K=%0d log-MAP %0d: Lapp differs from NumPy", id, dec.k, dec.logmap.enable));
    end
    $fclose(fd);
    expect_true(answered == blocks.size(), $sformatf(
                "NumPy answered %0d of %0d blocks", answered, blocks.size()));
    $display("turbo NumPy cross-check: %0d blocks in both modes", answered);
  endtask

  // Exact metric bound from the tail vector, both modes
  task automatic test_metric_bound();
    int rc = $system("python3 dv/perf/metric_bound.py");
    expect_true(rc == 0, $sformatf("dv/perf/metric_bound.py exit code %0d", rc));
  endtask

  // CHANNEL
  function automatic real normal_tail(real x);
    // Two-sided tail 2 Q(x) for x = 1, 2, 3
    if (x == 1.0) return 0.31731050786291415;
    if (x == 2.0) return 0.04550026389635842;
    return 0.0026997960632601866;
  endfunction

  // Upper 0.1% point of chi-square, Wilson-Hilferty
  function automatic real chi_square_limit(int df);
    real h = 2.0 / (9.0 * df);
    real root = 1.0 - h + 3.0902 * $sqrt(h);
    return df * root * root * root;
  endfunction

  // Chi-square of counts against probabilities; bins below 5 expected are pooled.
  function automatic bit histogram_fits(int unsigned counts[], real probabilities[],
                                        int unsigned samples, output real chi, output int df);
    real pooled_expected = 0.0;
    int unsigned pooled_count = 0;
    chi = 0.0;
    df  = -1;
    foreach (counts[i]) begin
      real expected = probabilities[i] * samples;
      if (expected < 5.0) begin
        pooled_expected += expected;
        pooled_count += counts[i];
      end else begin
        chi += (counts[i] - expected) * (counts[i] - expected) / expected;
        df++;
      end
    end
    if (pooled_expected >= 5.0) begin
      chi += (pooled_count - pooled_expected) * (pooled_count - pooled_expected) / pooled_expected;
      df++;
    end else if (pooled_count > 20) begin
      return 0;
    end
    return df > 0 && chi < chi_square_limit(df);
  endfunction

  task automatic test_channel();
    kfec_ref_channel channel = new(seed + 77, 1.0);
    kfec_ref_channel same = new(5);
    kfec_ref_channel again = new(5);
    kfec_ref_channel other = new(6);
    int unsigned samples = 1000000;
    real sum = 0.0;
    real square = 0.0;
    real fourth = 0.0;
    real x;
    int unsigned tails[3] = '{0, 0, 0};
    real mean;
    real variance;
    real kurtosis;
    real ebn0;
    real chi;
    int df;
    int unsigned counts[2][];
    real probabilities[2][];
    int unsigned python_counts[2][];
    real values[$];
    int quantised[$];
    string request_path = $sformatf("%s/channel_values_%0d.txt", out_dir, seed);
    string answer_path = $sformatf("%s/channel_histogram_%0d.txt", out_dir, seed);
    string line;
    real number;
    real p0;
    real p1;
    int value;
    int unsigned n0;
    int unsigned n1;
    int unsigned bins_read = 0;
    int unsigned answered = 0;
    int unsigned matched = 0;
    string command;
    int fd;
    bit ok;

    // Gaussian moments
    for (int unsigned i = 0; i < samples; i++) begin
      x = channel.gaussian();
      sum += x;
      square += x * x;
      fourth += x * x * x * x;
      for (int j = 0; j < 3; j++) if (x > j + 1.0 || x < -(j + 1.0)) tails[j]++;
    end
    mean = sum / samples;
    variance = square / samples - mean * mean;
    kurtosis = fourth / samples;
    $display("Gaussian: mean %.5f, variance %.5f, fourth moment %.4f over %0d samples", mean,
             variance, kurtosis, samples);
    expect_true(mean < 0.005 && mean > -0.005, $sformatf("noise mean %f within 5 sigma of 0", mean
                ));
    expect_true(variance < 1.0071 && variance > 0.9929, $sformatf(
                "noise variance %f within 5 sigma of 1", variance));
    expect_true(kurtosis < 3.05 && kurtosis > 2.95, $sformatf("fourth moment %f near 3", kurtosis));
    for (int j = 0; j < 3; j++) begin
      real p = normal_tail(j + 1.0);
      real observed = real'(tails[j]) / samples;
      expect_true(observed - p < 5.0 * $sqrt(p * (1.0 - p) / samples) && p - observed < 5.0 * $sqrt(
                  p * (1.0 - p) / samples), $sformatf(
                  "tail beyond %0d sigma: %f against %f", j + 1, observed, p));
    end

    // Seeded streams, apart from the caller's
    ok = 1;
    for (int i = 0; i < 1000; i++) begin
      int unsigned first = same.next_word();
      void'($urandom());
      if (again.next_word() != first) ok = 0;
    end
    expect_true(ok, "one seed gives one stream, whatever else draws from $urandom");
    ok = 0;
    for (int i = 0; i < 10; i++) if (other.next_word() != same.next_word()) ok = 1;
    expect_true(ok, "another seed gives another stream");

    // sigma and the received noise
    ebn0 = kfec_ref_channel::FLOAT_THRESHOLD_DB + 0.25;
    channel.set_ebn0(ebn0);
    expect_true(channel.sigma > 0.0 && $sqrt(1.0 / (2.0 / 3.0 * $pow(10.0, ebn0 / 10.0))
                ) - channel.sigma < 1e-12, "sigma = sqrt(1 / (2 R Eb/N0))");
    sum = 0.0;
    square = 0.0;
    for (int i = 0; i < 200000; i++) begin
      x = channel.receive(i % 2 == 1) - ((i % 2 == 1) ? -1.0 : 1.0);
      sum += x;
      square += x * x;
    end
    variance = square / 200000.0 - (sum / 200000.0) * (sum / 200000.0);
    expect_true($sqrt(variance) / channel.sigma < 1.01 && $sqrt(variance) / channel.sigma > 0.99,
                $sformatf(
                "received noise deviation %f against sigma %f", $sqrt(variance), channel.sigma));

    // LLR histogram for each sent bit, and values at the rounding edges
    for (int b = 0; b < 2; b++) begin
      counts[b] = new[64];
      foreach (counts[b][v]) counts[b][v] = 0;
      for (int i = 0; i < 200000; i++) begin
        real y = channel.receive(b == 1);
        int  bin = channel.quantise(y) + 32;
        counts[b][bin]++;
        if (i < 500) values.push_back(y);
      end
    end
    for (int v = -34; v <= 33; v++) begin
      values.push_back((v + 0.5) / channel.gain);
      values.push_back((v - 0.5) / channel.gain);
    end
    values.push_back(1.0e6);
    values.push_back(-1.0e6);
    foreach (values[i]) quantised.push_back(channel.quantise(values[i]));
    fd = open_cases(request_path);
    if (fd == 0) return;
    $fdisplay(fd, "%.17g", channel.gain);
    foreach (values[i]) $fdisplay(fd, "%.17g", values[i]);
    $fclose(fd);
    command = $sformatf(
        {
          "python3 dv/perf/float_turbo.py --seed %0d histogram --ebn0 %.17g --scale %.17g",
          " --samples 200000 --values %s --out %s"
        },
        seed,
        ebn0,
        channel.scale,
        request_path,
        answer_path
    );
    fd = run_numpy(command, answer_path, "NumPy histogram");
    if (fd == 0) return;
    for (int b = 0; b < 2; b++) begin
      probabilities[b] = new[64];
      python_counts[b] = new[64];
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      if ($sscanf(line, "sigma %f", number) == 1) begin
        expect_true(number - channel.sigma < 1e-12 && channel.sigma - number < 1e-12, $sformatf(
                    "sigma %.15f, NumPy %.15f", channel.sigma, number));
      end else if ($sscanf(line, "gain %f", number) == 1) begin
        expect_true(
            (number - channel.gain) / channel.gain < 1e-12 && (channel.gain - number)
                    / channel.gain < 1e-12,
            $sformatf("gain %.15f, NumPy %.15f", channel.gain, number));
      end else if ($sscanf(line, "bin %d %f %f %d %d", value, p0, p1, n0, n1) == 5) begin
        if (value >= -32 && value <= 31) begin
          probabilities[0][value+32] = p0;
          probabilities[1][value+32] = p1;
          python_counts[0][value+32] = n0;
          python_counts[1][value+32] = n1;
          bins_read++;
        end
      end else if ($sscanf(line, "quantised %d", value) == 1) begin
        if (answered < quantised.size() && quantised[answered] == value) matched++;
        answered++;
      end
    end
    $fclose(fd);
    expect_true(bins_read == 64, $sformatf("NumPy gave %0d of 64 bins", bins_read));
    expect_true(answered == quantised.size() && matched == answered, $sformatf(
                "quantiser agrees with NumPy on %0d of %0d values", matched, quantised.size()));
    for (int b = 0; b < 2; b++) begin
      ok = histogram_fits(counts[b], probabilities[b], 200000, chi, df);
      $display("bit %0d: chi-square %.1f with %0d degrees of freedom, limit %.1f", b, chi, df,
               chi_square_limit(df));
      expect_true(ok, $sformatf("LLR histogram of bit %0d fits the quantiser's distribution", b));
      ok = histogram_fits(python_counts[b], probabilities[b], 200000, chi, df);
      expect_true(ok, $sformatf(
                  "NumPy histogram of bit %0d fits the same distribution (%.1f)", b, chi));
    end
  endtask

  // FRAME ERRORS OF THE BIT-TRUE MODEL
  // K = 512, E = 3K + 12, rv 0, 24-bit TB CRC: eight fixed iterations at 0.25 dB above the
  // floating-point threshold, and CRC early termination at 1 dB above it.
  task automatic test_channel_fer();
    kfec_ref_channel channel;
    kfec_ref_desc d;
    kfec_ref_desc encode;
    kfec_ref_job job = new();
    kfec_ref_job encoder = new();
    kfec_ref_mem mem = new();
    kfec_ref_bits_t payload;
    int unsigned blocks = 200;
    int unsigned wrong;
    int unsigned half_iters;
    int unsigned false_passes;
    bit correct;
    real ebn0;
    real offset = 0.25;
    real scale = kfec_ref_channel::LLR_SCALE;

    // The scale and the first point can be moved to compare demodulators on the same noise.
    void'($value$plusargs("blocks=%d", blocks));
    void'($value$plusargs("offset_db=%f", offset));
    void'($value$plusargs("llr_scale=%f", scale));
    channel = new(seed, kfec_ref_channel::FLOAT_THRESHOLD_DB, kfec_ref_channel::CODE_RATE, scale);
    for (int mode = 0; mode < 2; mode++) begin
      ebn0 = kfec_ref_channel::FLOAT_THRESHOLD_DB + ((mode == 0) ? offset : 1.0);
      channel.set_ebn0(ebn0);
      d = kfec_ref_desc_builder::build(
          KFEC_REF_OP_TURBO_DEC,
          488,
          24,
          KFEC_REF_CRC24A,
          1548,
          1548,
          0,
          0,
          32,
          (mode == 0) ? 32'h0 : 32'h2,
          8,
          64'h1000_0000,
          64'h2000_0000,
          64'h3000_0000
      );
      encode = d.copy();
      encode.opcode = KFEC_REF_OP_TURBO_ENC;
      encode.input_addr = 64'h4000_0000;
      wrong = 0;
      half_iters = 0;
      false_passes = 0;
      for (int unsigned i = 0; i < blocks; i++) begin
        payload = kfec_ref_util::random_bits(488);
        mem.clear();
        mem.write_bytes(encode.input_addr, kfec_ref_util::bits_to_bytes(payload));
        encoder.run_desc(encode, mem);
        mem.write_bytes(d.input_addr, channel.llr_bytes(encoder.coded));
        job.run_desc(d, mem);
        correct = job.out_bytes == kfec_ref_util::bits_to_bytes(payload);
        if (job.cqe.status != KFEC_REF_STATUS_OK || !correct) wrong++;
        if (job.cqe.status == KFEC_REF_STATUS_OK && !correct) false_passes++;
        half_iters += job.cqe.half_iters;
        expect_true(job.bound_errors == 0, "metric bounds hold under noise");
      end
      if (mode == 0) begin
        $display(
            "bit-true model at %.3f dB, LLR scale %.2f, 8 iterations: %0d of %0d frames in error",
            ebn0, scale, wrong, blocks);
        if (offset == 0.25)
          expect_true(wrong * 100 <= blocks, $sformatf(
                      "frame error rate %0d/%0d at 0.25 dB above the threshold is at most 1%%",
                      wrong,
                      blocks
                      ));
      end else begin
        $display("bit-true model at %.3f dB, CRC early termination: %s", ebn0,
                 $sformatf("%.3f full iterations per block, %0d of %0d frames in error",
                           real'(half_iters) / 2.0 / blocks, wrong, blocks));
        expect_true(half_iters <= 5 * blocks, $sformatf(
                    "mean full iterations %.3f at 1 dB above the threshold is at most 2.5",
                    real'(half_iters) / 2.0 / blocks
                    ));
      end
      expect_true(false_passes == 0, $sformatf(
                  "%0d blocks passed their CRC with wrong data", false_passes));
    end
  endtask

  `include "tb_ref_ldpc.svh"

  // MAIN
  initial begin
    string part;
    seed = 1;
    part = "all";
    out_dir = "build/test/tb_ref";
    checks = 0;
    errors = 0;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("part=%s", part));
    void'($value$plusargs("out_dir=%s", out_dir));
    process::self().srandom(seed);
    void'($system({"mkdir -p ", out_dir}));

    if (!kfec_ref_desc_builder::load_table()) begin
      $display("TEST FAILED: no QPP table");
      $fatal(1);
    end
    expect_true(kfec_ref_qpp::table_k.size() == 188, "188 entries in the QPP table");

    if (part == "all" || part == "known") begin
      test_crc_known();
      test_crc_random();
      test_util();
      test_sub_block_k40();
      test_channel_interleaver();
      test_cc();
    end
    if (part == "all" || part == "seg") test_segmentation();
    if (part == "all" || part == "rate_match") begin
      test_rv0_systematic();
      test_round_trip_turbo();
      test_round_trip_cc();
      test_harq();
    end
    if (part == "all" || part == "validation") begin
      test_validation_directed();
      test_validation_random();
      test_jobs();
    end
    if (part == "all" || part == "python") test_python();
    if (part == "all" || part == "decode") begin
      test_decode_all_k();
      test_decode_multi_block();
    end
    if (part == "all" || part == "combine") test_decode_combine();
    if (part == "all" || part == "viterbi") begin
      test_viterbi_k16();
      test_viterbi_all_k();
    end
    if (part == "all" || part == "viterbi_python") test_viterbi_python();
    if (part == "all" || part == "channel") test_channel();
    if (part == "fer") test_channel_fer();
    if (part == "all" || part == "logmap") begin
      test_logmap_table();
      test_logmap_tail();
      test_logmap_jobs();
      test_logmap_decode();
    end
    if (part == "all" || part == "metric_bound") test_metric_bound();
    if (part == "all" || part == "logmap_python") test_logmap_python();
    if (part == "all" || part == "ldpc_codes") test_ldpc_codes();
    if (part == "all" || part == "ldpc_decode") test_ldpc_decode();
    if (part == "all" || part == "ldpc_rate") test_ldpc_rate();
    if (part == "all" || part == "ldpc_numpy") test_ldpc_numpy();

    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED: %0d checks, part %s, seed %0d", checks, part, seed);
      $finish;
    end else begin
      $display("TEST FAILED: %0d of %0d checks failed, part %s, seed %0d", errors, checks, part,
               seed);
      $fatal(1);
    end
  end

endmodule
