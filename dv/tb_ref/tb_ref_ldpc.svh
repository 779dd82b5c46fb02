  // LDPC TEST CODES
  // Paths of the committed test codes, listed by the shell since SystemVerilog has no glob.
  function automatic kfec_ref_strings_t ldpc_code_paths();
    kfec_ref_strings_t paths;
    string list_path = $sformatf("%s/ldpc_codes_%0d.txt", out_dir, seed);
    string line;
    int fd;
    void'($system($sformatf("ls dv/tests/cases/ldpc/*.txt > %s 2> /dev/null", list_path)));
    fd = $fopen(list_path, "r");
    if (fd == 0) return paths;
    while ($fgets(line, fd) > 0) begin
      kfec_ref_strings_t words = kfec_ref_ldpc_code::words(line);
      if (words.size() == 1) paths.push_back(words[0]);
    end
    $fclose(fd);
    return paths;
  endfunction

  function automatic kfec_ref_ldpc_code read_ldpc_code(string path);
    kfec_ref_ldpc_code code = new();
    string error;
    expect_true(code.read_file(path, error), {"LDPC code: ", error});
    return code;
  endfunction

  function automatic void ldpc_random_info(kfec_ref_ldpc_code code, output bit info[]);
    info = new[code.k()];
    foreach (info[i]) info[i] = 1'($urandom());
  endfunction

  // Encoder output is a codeword, and any single flipped bit fails a check.
  function automatic void check_ldpc_encoder(kfec_ref_ldpc_code code, int unsigned words);
    kfec_ref_ldpc_enc enc = new(code);
    expect_true(enc.ok, $sformatf("%s: parity part of rank %0d, not invertible", code.describe(),
                                  enc.rank));
    if (!enc.ok) return;
    for (int unsigned n = 0; n < words; n++) begin
      bit info[];
      bit word[];
      int unsigned flip;
      ldpc_random_info(code, info);
      if (n == 0) foreach (info[i]) info[i] = 1'b0;
      enc.encode(info, word);
      expect_true(code.failed_checks(word) == 0, $sformatf(
                  "%s: encoder output fails %0d checks", code.describe(), code.failed_checks(word)));
      for (int unsigned i = 0; i < code.k(); i++) begin
        if (word[i] != info[i]) begin
          expect_true(1'b0, $sformatf("%s: codeword not systematic at %0d", code.describe(), i));
          break;
        end
      end
      flip = $urandom_range(code.n() - 1, 0);
      word[flip] = !word[flip];
      expect_true(code.failed_checks(word) > 0, $sformatf(
                  "%s: bit %0d flipped and every check holds", code.describe(), flip));
    end
  endfunction

  // Image and text round trips, with garbage in the reserved bits
  function automatic void check_ldpc_formats(kfec_ref_ldpc_code code);
    kfec_ref_ldpc_code back;
    kfec_ref_bytes_t image = code.to_bytes(1'b1);
    string path = $sformatf("%s/ldpc_text_%0d.txt", out_dir, seed);
    string error;
    int fd;
    expect_true(image.size() == 16 + 2 * code.count(), $sformatf(
                "%s: image of %0d bytes", code.describe(), image.size()));
    expect_true(image[0] == code.z && image[1] == code.nb && image[2] == code.mb &&
                    image[3] == code.count(), $sformatf("%s: header bytes", code.describe()));
    expect_true(({image[17], image[16]} & 16'h9f7f) ==
                    {code.last[0], 2'b00, 5'(code.column[0]), 1'b0, 7'(code.shift[0])},
                $sformatf("%s: entry 0 bits", code.describe()));
    back = kfec_ref_ldpc_code::from_bytes(image);
    expect_true(back.same_as(code), $sformatf("%s: image round trip", code.describe()));
    fd = $fopen(path, "w");
    $fwrite(fd, "# round trip\n%s", code.to_text());
    $fclose(fd);
    back = new();
    expect_true(back.read_file(path, error) && back.same_as(code), $sformatf(
                "%s: text round trip %s", code.describe(), error));
  endfunction

  // A line that does not parse, first or last, or a missing field refuses the file.
  task automatic test_ldpc_bad_text();
    string bad[4] = '{"z 8\nnb 5\nmb 4\nk0 0 8 16 24\nrow 0:1 1:2\nrow 0:1 x:2\n",
                      "z 8\nnb 5\nmb 4\nk0 0 8 16 24\nrow 0:1 1:2\nrows 1:1\n",
                      "z 8\nnb five\nmb 4\nk0 0 8 16 24\nrow 0:1 1:2\n",
                      "z 8\nmb 4\nk0 0 8 16 24\nrow 0:1 1:2 # no nb\n"};
    foreach (bad[i]) begin
      kfec_ref_ldpc_code code = new();
      string path = $sformatf("%s/ldpc_bad_%0d_%0d.txt", out_dir, seed, i);
      string error;
      int fd = $fopen(path, "w");
      $fwrite(fd, "%s", bad[i]);
      $fclose(fd);
      expect_true(!code.read_file(path, error) && error != "", $sformatf(
                  "malformed LDPC code text %0d read without an error", i));
    end
  endtask

  task automatic test_ldpc_codes();
    kfec_ref_strings_t paths = ldpc_code_paths();
    int unsigned random_count = 200;
    int unsigned shapes[int];

    // COMMITTED CODES
    expect_true(paths.size() > 0, "no test codes in dv/tests/cases/ldpc");
    foreach (paths[i]) begin
      kfec_ref_ldpc_code code = read_ldpc_code(paths[i]);
      string error = code.check();
      expect_true(error == "", $sformatf("%s: %s", paths[i], error));
      if (error != "") continue;
      check_ldpc_formats(code);
      check_ldpc_encoder(code, 20);
      check_ldpc_encoder(code.shuffled(), 4);
      $display("LDPC test code %s: Z=%0d nb=%0d mb=%0d, %0d circulants, %0d of %0d layers overlap the one before",
               paths[i], code.z, code.nb, code.mb, code.count(), code.overlapping_layers(), code.mb);
    end

    // RANDOM TABLES AT EVERY LIMIT
    for (int unsigned n = 0; n < random_count; n++) begin
      kfec_ref_ldpc_code code;
      int unsigned z = (n % 4 == 0) ? 8 : (n % 4 == 1) ? 96 : 0;
      code = kfec_ref_ldpc_code::random_any(n % 2 == 0, z);
      expect_true(code.check() == "", $sformatf("%s: %s", code.describe(), code.check()));
      check_ldpc_formats(code);
      if (n % 2 == 0) check_ldpc_encoder(code, 3);
      shapes[code.count()] = 1;
    end
    for (int unsigned kb_half = 1; kb_half <= 10; kb_half++) begin
      kfec_ref_ldpc_code code = kfec_ref_ldpc_code::no_overlap($urandom_range(96, 8), kb_half);
      expect_true(code.check() == "", $sformatf("%s: %s", code.describe(), code.check()));
      expect_true(code.overlapping_layers() == 0, $sformatf(
                  "%s: %0d layers overlap", code.describe(), code.overlapping_layers()));
      check_ldpc_encoder(code, 3);
    end
    begin
      // Every limit at once: 20 info columns, Z = 96, 96 circulants in rows of 20 at most
      kfec_ref_ldpc_code code = kfec_ref_ldpc_code::random_valid(96, 24, 4);
      kfec_ref_ldpc_code full;
      expect_true(code.check() == "", $sformatf("%s: %s", code.describe(), code.check()));
      do full = kfec_ref_ldpc_code::random_dual_diagonal(96, 24, 4); while (full.count() < 60);
      expect_true(full.check() == "", $sformatf("%s: %s", full.describe(), full.check()));
      check_ldpc_encoder(full, 3);
      full = kfec_ref_ldpc_code::random_dual_diagonal(8, 13, 12);
      expect_true(full.check() == "", $sformatf("%s: %s", full.describe(), full.check()));
      check_ldpc_encoder(full, 3);
    end
    begin
      kfec_ref_ldpc_code full = kfec_ref_ldpc_code::at_limits(96, 12, 8);
      expect_true(full.count() == 96 && full.check() == "", $sformatf("%s: %s", full.describe(),
                                                                     full.check()));
      check_ldpc_formats(full);
      full = kfec_ref_ldpc_code::at_limits(8, 4, 20);
      expect_true(full.count() == 80 && full.check() == "", $sformatf("%s: %s", full.describe(),
                                                                     full.check()));
      check_ldpc_formats(full);
    end
    test_ldpc_check_rules();
    test_ldpc_bad_text();
    $display("LDPC codes: %0d committed, %0d random tables with %0d distinct circulant counts",
             paths.size(), random_count, shapes.size());
  endtask

  // Each rule of the table check refuses a table that breaks only it.
  task automatic test_ldpc_check_rules();
    kfec_ref_ldpc_code base;
    kfec_ref_ldpc_code bad;
    do base = kfec_ref_ldpc_code::random_dual_diagonal(24, 12, 6, 8); while (base.check() != "");
    bad = base.copy();
    bad.z = 7;
    foreach (bad.shift[j]) bad.shift[j] = bad.shift[j] % 7;
    expect_true(bad.check() != "", "Z = 7 accepted");
    bad = base.copy();
    bad.z = 97;
    expect_true(bad.check() != "", "Z = 97 accepted");
    bad = base.copy();
    bad.shift[3] = bad.z;
    expect_true(bad.check() != "", "shift = Z accepted");
    bad = base.copy();
    bad.column[2] = bad.nb;
    expect_true(bad.check() != "", "column = nb accepted");
    bad = base.copy();
    bad.last[bad.count()-1] = 1'b0;
    expect_true(bad.check() != "", "table not ending a block row accepted");
    bad = base.copy();
    bad.mb = base.mb - 1;
    expect_true(bad.check() != "", "block rows above mb accepted");
    bad = base.copy();
    bad.k0[2] = bad.n();
    expect_true(bad.check() != "", "k0 = N accepted");
    bad = base.copy();
    bad.column[1] = bad.column[0];
    expect_true(bad.check() != "", "a column twice in a row accepted");
    bad = kfec_ref_ldpc_code::random_valid(16, 10, 4);
    bad.nb = 11;
    foreach (bad.k0[i]) bad.k0[i] = 0;
    expect_true(bad.check() != "", "an unused block column accepted");
    bad = kfec_ref_ldpc_code::random_valid(16, 23, 4);
    expect_true(bad.check() == "", "kb = 19 refused");
    bad.nb = 25;
    expect_true(bad.check() != "", "nb = 25 accepted");
    begin
      kfec_ref_ints_t columns = '{0};
      kfec_ref_ints_t shifts = '{0};
      bad = base.copy();
      bad.add_row(columns, shifts);
      bad.mb++;
      expect_true(bad.check() != "", "a block row of one circulant accepted");
    end
  endtask

  // HAND-WORKED DECODE
  // Z = 8, nb = 5, mb = 4 (kb = 1), layers in table order (column:shift)
  //   L0: 0:3 1:0 2:7   L1: 0:1 3:5   L2: 1:2 4:6 0:0   L3: 2:4 3:0 4:1 0:7
  // The channel value is the same on every row of a block column, so every check row of a
  // layer sees the same numbers whatever the shifts, and one row stands for all eight.
  //
  // Case A, lambda = (31, -20, 6, -1, 30), one iteration:
  //   L0 v = (31, -20, 6), min1 6 at k=2, min2 20, S = 1, scaled(6) = 20 >> 2 = 5,
  //      scaled(20) = 62 >> 2 = 15: R = (-5, +5, -15), P0 = 26, P1 = -15, P2 = -9.
  //      Signs of v give parity 1, so the checks fail; P2 changes sign.
  //   L1 v = (26, -1), min1 1 at k=1, min2 26, S = 1, scaled(1) = 1, scaled(26) = 80 >> 2 = 20:
  //      R = (-1, +20), P0 = 25, P3 = 19.
  //   L2 v = (-15, 30, 25), min1 15 at k=0, min2 25, S = 1, scaled(15) = 47 >> 2 = 11,
  //      scaled(25) = 77 >> 2 = 19: R = (+19, -11, -11), P1 = 4, P4 = 19, P0 = 14.
  //   L3 v = (-9, 19, 19, 14), min1 9 at k=0, min2 14, S = 1, scaled(9) = 29 >> 2 = 7,
  //      scaled(14) = 44 >> 2 = 11: R = (+11, -7, -7, -7), P2 = 2, P3 = 12, P4 = 12, P0 = 7.
  //   APP after iteration 1: (7, 4, 2, 12, 12), decisions all 0.
  //
  // Case B, lambda = 31 everywhere, two iterations:
  //   Iteration 1
  //   L0 v = (31, 31, 31), scaled(31) = 95 >> 2 = 23: P0 = P1 = P2 = 54.
  //   L1 v = (54, 31), min1 31 at k=1, min2 54, scaled(54) = 164 >> 2 = 41, capped at 31:
  //      R = (+23, +31), P0 = 77, P3 = 62.
  //   L2 v = (54, 31, 77), min1 31 at k=1, min2 54: R = (+23, +31, +23), P1 = 77, P4 = 62,
  //      P0 = 100.
  //   L3 v = (54, 62, 62, 100), min1 54 at k=0, min2 62, both scale to 31: R = +31 on all,
  //      P2 = 85, P3 = 93, P4 = 93, P0 = 131 saturated to 127.
  //   APP (127, 77, 85, 93, 93); every check held and no sign changed, so the syndrome
  //   mode stops here.
  //   Iteration 2, Q = v - R_old
  //   L0 Q = (127 - 23, 77 - 23, 85 - 23) = (104, 54, 62), all scale to 31: P0 = 135 -> 127,
  //      P1 = 85, P2 = 93.
  //   L1 Q = (127 - 23, 93 - 31) = (104, 62): P0 = 127, P3 = 93.
  //   L2 Q = (85 - 23, 93 - 31, 127 - 23) = (62, 62, 104): P1 = 93, P4 = 93, P0 = 127.
  //   L3 Q = (93 - 31, 93 - 31, 93 - 31, 127 - 31) = (62, 62, 62, 96): P2 = P3 = P4 = 93,
  //      P0 = 127.
  //   APP after iteration 2: (127, 93, 93, 93, 93).
  function automatic kfec_ref_ldpc_code hand_code();
    kfec_ref_ldpc_code code = new();
    code.name = "hand-worked";
    code.z  = 8;
    code.nb = 5;
    code.mb = 4;
    code.add_row('{0, 1, 2}, '{3, 0, 7});
    code.add_row('{0, 3}, '{1, 5});
    code.add_row('{1, 4, 0}, '{2, 6, 0});
    code.add_row('{2, 3, 4, 0}, '{4, 0, 1, 7});
    code.default_k0();
    return code;
  endfunction

  function automatic void expect_app(kfec_ref_ldpc_dec dec, int t, int expected[5], string what);
    for (int c = 0; c < 5; c++) begin
      for (int r = 0; r < 8; r++) begin
        expect_true(dec.trace_app[t-1][c*8+r] == expected[c], $sformatf(
                    "%s: APP of column %0d row %0d after iteration %0d is %0d, by hand %0d",
                    what, c, r, t, dec.trace_app[t-1][c*8+r], expected[c]));
      end
    end
  endfunction

  task automatic test_ldpc_hand();
    kfec_ref_ldpc_code code = hand_code();
    kfec_ref_ldpc_dec dec = new();
    int case_a[5] = '{31, -20, 6, -1, 30};
    int after_a[5] = '{7, 4, 2, 12, 12};
    int after_b1[5] = '{127, 77, 85, 93, 93};
    int after_b2[5] = '{127, 93, 93, 93, 93};

    expect_true(code.check() == "", {"hand-worked code: ", code.check()});
    expect_true(kfec_ref_ldpc_dec::scaled(2) == 2 && kfec_ref_ldpc_dec::scaled(6) == 5 &&
                    kfec_ref_ldpc_dec::scaled(41) == 31 && kfec_ref_ldpc_dec::scaled(40) == 30 &&
                    kfec_ref_ldpc_dec::scaled(127) == 31 && kfec_ref_ldpc_dec::scaled(0) == 0,
                "scaled magnitudes");

    dec.set_block(code, 0, kfec_ref_ldpc_dec::CRC_SEL_NONE, 24'h0, kfec_ref_ldpc_dec::ET_OFF, 1);
    foreach (dec.lambda[p]) dec.lambda[p] = case_a[p/8];
    dec.run();
    expect_app(dec, 1, after_a, "case A");
    expect_true(dec.iterations == 1 && dec.decisions.size() == 8, "case A: one iteration, K = 8");
    foreach (dec.decisions[i]) expect_true(dec.decisions[i] == 1'b0, "case A: decision 1");
    expect_true(!dec.trace_checks_held[0] && !dec.trace_signs_kept[0], "case A: syndrome flags");

    dec.set_block(code, 0, kfec_ref_ldpc_dec::CRC_SEL_NONE, 24'h0, kfec_ref_ldpc_dec::ET_OFF, 2);
    foreach (dec.lambda[p]) dec.lambda[p] = 31;
    dec.run();
    expect_true(dec.iterations == 2, "case B: two iterations");
    expect_app(dec, 1, after_b1, "case B");
    expect_app(dec, 2, after_b2, "case B");
    expect_true(dec.trace_checks_held[0] && dec.trace_signs_kept[0], "case B: syndrome flags");

    dec.set_block(code, 0, kfec_ref_ldpc_dec::CRC_SEL_NONE, 24'h0, kfec_ref_ldpc_dec::ET_SYNDROME,
                  8);
    foreach (dec.lambda[p]) dec.lambda[p] = 31;
    dec.run();
    expect_true(dec.iterations == 1, $sformatf(
                "case B in syndrome mode: %0d iterations, by hand 1", dec.iterations));

    // Case A in syndrome mode cannot stop after iteration 1, where a check failed.
    dec.set_block(code, 0, kfec_ref_ldpc_dec::CRC_SEL_NONE, 24'h0, kfec_ref_ldpc_dec::ET_SYNDROME,
                  1);
    foreach (dec.lambda[p]) dec.lambda[p] = case_a[p/8];
    dec.run();
    expect_true(dec.iterations == 1 && !dec.trace_checks_held[0], "case A in syndrome mode");
  endtask

  // NOISELESS DECODE
  // Data with CRC24B after F filler bits, encoded, rate-matched at a random k0 with E >= N,
  // then recovered, so every position has one LLR or more of the right sign.
  task automatic ldpc_noiseless(kfec_ref_ldpc_code code, int unsigned filler, int et_mode,
                                int unsigned max_iter, string what);
    kfec_ref_ldpc_enc enc = new(code);
    kfec_ref_ldpc_dec dec = new();
    bit info[];
    bit word[];
    kfec_ref_bits_t message;
    kfec_ref_bits_t parity;
    kfec_ref_bits_t f;
    kfec_ref_bytes_t channel;
    kfec_ref_bytes_t no_harq;
    int unsigned k = code.k();
    int unsigned k0 = $urandom_range(code.n() - 1, 0);
    int unsigned e_len = code.n() - filler + $urandom_range(code.n() / 2, 0);
    int unsigned cols = $urandom_range(32, 1);
    if (!enc.ok) begin
      expect_true(1'b0, $sformatf("%s: not encodable", code.describe()));
      return;
    end
    info = new[k];
    foreach (info[i]) info[i] = (i < filler) ? 1'b0 : 1'($urandom());
    for (int unsigned i = filler; i < k - 24; i++) message.push_back(info[i]);
    parity = kfec_ref_crc::parity(message, 24, KFEC_REF_CRC24B);
    for (int i = 0; i < 24; i++) info[k-24+i] = parity[i];
    enc.encode(info, word);
    f = kfec_ref_ldpc_rate::encode(word, k0, filler, e_len, cols);
    foreach (f[e]) channel.push_back(8'(f[e] ? -$urandom_range(31, 1) : $urandom_range(31, 1)));
    dec.set_block(code, filler, kfec_ref_ldpc_dec::CRC_SEL_CB, 24'h0, et_mode, max_iter);
    kfec_ref_ldpc_rate::recover(code.n(), filler, channel, k0, cols, 1'b0, no_harq, dec.lambda);
    foreach (dec.lambda[p]) begin
      if (dec.lambda[p] == 0 || (dec.lambda[p] < 0) != word[p]) begin
        expect_true(1'b0, $sformatf("%s %s: channel value %0d at %0d for bit %0d", what,
                                    code.describe(), dec.lambda[p], p, word[p]));
        break;
      end
    end
    dec.run();
    expect_true(kfec_ref_ldpc_dec::first_difference(info, dec.decisions) < 0, $sformatf(
                "%s %s F=%0d: decision %0d differs from the data", what, code.describe(), filler,
                kfec_ref_ldpc_dec::first_difference(info, dec.decisions)));
    if (et_mode != kfec_ref_ldpc_dec::ET_OFF) begin
      expect_true(dec.iterations == 1, $sformatf(
                  "%s %s: noiseless block stops after %0d iterations", what, code.describe(),
                  dec.iterations));
    end
    expect_true(dec.et_crc_pass == (et_mode == kfec_ref_ldpc_dec::ET_CRC), $sformatf(
                "%s %s: et_crc_pass %0d", what, code.describe(), dec.et_crc_pass));
  endtask

  task automatic test_ldpc_decode();
    kfec_ref_strings_t paths = ldpc_code_paths();
    int unsigned count = 0;
    test_ldpc_hand();
    expect_true(paths.size() > 0, "no test codes in dv/tests/cases/ldpc");
    foreach (paths[i]) begin
      kfec_ref_ldpc_code code = read_ldpc_code(paths[i]);
      for (int mode = 0; mode < 3; mode++) begin
        ldpc_noiseless(code, (mode == 1) ? $urandom_range(63, 1) : 0, mode, 1 + 7 * (mode > 0),
                       paths[i]);
        count++;
      end
      ldpc_noiseless(code.shuffled(), 0, kfec_ref_ldpc_dec::ET_SYNDROME, 8, paths[i]);
      count++;
    end
    for (int n = 0; n < 60; n++) begin
      kfec_ref_ldpc_code code;
      int unsigned filler;
      do code = kfec_ref_ldpc_code::random_any(1'b1); while (code.k() < 30);
      filler = (n % 3 == 0) ? $urandom_range((code.k() - 25 < 63) ? code.k() - 25 : 63, 0) : 0;
      ldpc_noiseless(code, filler, n % 3, $urandom_range(8, 1), "random");
      count++;
    end
    $display("LDPC noiseless decode: %0d blocks, hand-worked cases A and B", count);
  endtask

  // RATE RECOVERY
  task automatic test_ldpc_rate();
    kfec_ref_ints_t positions;
    kfec_ref_bytes_t channel;
    kfec_ref_bytes_t harq;
    kfec_ref_bytes_t image;
    int lambda[];
    int expected[];

    // WALK: N = 40, k0 = 36, F = 3, E = 45
    // 36..39, then 3..39 (0..2 skipped), then 3..6: positions 36..39 and 3..6 get two LLRs.
    positions = kfec_ref_ldpc_rate::select(40, 36, 3, 45);
    expect_true(positions.size() == 45 && positions[0] == 36 && positions[3] == 39 &&
                    positions[4] == 3 && positions[40] == 39 && positions[41] == 3 &&
                    positions[44] == 6, "LDPC walk with wrap and filler");
    foreach (positions[e]) expect_true(positions[e] >= 3, "filler position selected");

    // One column, so the channel order is the walk order. LLR e = e - 20, bytes outside
    // [-32, 31] saturate first.
    for (int e = 0; e < 45; e++) channel.push_back(8'(e - 20));
    channel[10] = 8'h7f;  // +127 read as +31, at position 9
    channel[11] = 8'h80;  // -128 read as -32, at position 10
    kfec_ref_ldpc_rate::recover(40, 3, channel, 36, 1, 1'b0, harq, lambda);
    expected = new[40];
    foreach (expected[p]) expected[p] = 0;
    expected[0] = 31;
    expected[1] = 31;
    expected[2] = 31;
    for (int p = 3; p < 36; p++) expected[p] = (p + 1) - 20;  // e = p + 1 on the first lap
    for (int p = 36; p < 40; p++) expected[p] = (p - 36) - 20 + (p + 1) - 20;
    for (int p = 3; p < 7; p++) expected[p] += (p + 38) - 20;  // second visit at e = p + 38
    expected[9] = 31;
    expected[10] = -32;
    foreach (expected[p]) expected[p] = kfec_ref_util::sat(expected[p], -32, 31);
    // Position 3: e = 4 (-16) and e = 41 (21), sum 5; position 39: e = 3 (-17) and e = 40 (20).
    expect_true(expected[3] == 5 && expected[39] == 3, "hand values of the walk");
    foreach (expected[p]) begin
      expect_true(lambda[p] == expected[p], $sformatf(
                  "LDPC recovery position %0d: %0d, expected %0d", p, lambda[p], expected[p]));
    end

    // COMBINE: HARQ value, filler forced, saturation both ways
    harq.delete();
    for (int p = 0; p < 40; p++) harq.push_back(8'((p % 2 == 0) ? 30 : -30));
    harq[20] = 8'h81;  // -127 read as -32
    channel.delete();
    for (int e = 0; e < 10; e++) channel.push_back(8'((e % 2 == 0) ? 5 : -5));
    kfec_ref_ldpc_rate::recover(40, 3, channel, 16, 1, 1'b1, harq, lambda);
    // Positions 16..25 get +5 at even e (even p) and -5 at odd e (odd p).
    foreach (lambda[p]) begin
      int want = (p % 2 == 0) ? 30 : -30;
      if (p == 20) want = -32;
      if (p >= 16 && p < 26) want += (p % 2 == 0) ? 5 : -5;
      if (p < 3) want = 31;
      want = kfec_ref_util::sat(want, -32, 31);
      expect_true(lambda[p] == want, $sformatf(
                  "LDPC combine position %0d: %0d, expected %0d", p, lambda[p], want));
    end
    expect_true(lambda[16] == 31 && lambda[17] == -32 && lambda[20] == -27,
                "combine saturates at +31 and -32");

    // HARQ LAYOUT
    image = kfec_ref_ldpc_rate::harq_bytes(lambda);
    expect_true(image.size() == 40 && image[17] == 8'he0 && image[0] == 8'h1f, "HARQ bytes of N = 40");
    lambda = new[27];
    foreach (lambda[p]) lambda[p] = -1;
    image = kfec_ref_ldpc_rate::harq_bytes(lambda);
    expect_true(image.size() == 32 && image[26] == 8'hff && image[27] == 8'h00 && image[31] == 8'h00,
                "HARQ region of N = 27 padded to 32 bytes");
    expect_true(kfec_ref_ldpc_rate::harq_offset(2184, 3) == 3 * 2184 &&
                    kfec_ref_ldpc_rate::harq_offset(27 * 13, 2) == 2 * 352,
                "HARQ region offsets");

    // LLR BUFFER PLACES
    begin
      int unsigned bank;
      int unsigned offset;
      kfec_ref_ldpc_rate::buffer_place(2 * 27 + 19, 27, bank, offset);
      expect_true(bank == 3 && offset == 10, "Z = 27 position 73 in bank 3 at offset 10");
      kfec_ref_ldpc_rate::buffer_place(23 * 96 + 95, 96, bank, offset);
      expect_true(bank == 7 && offset == 287, "Z = 96 last position in bank 7 at offset 287");
      for (int unsigned z = 8; z <= 96; z++) begin
        bit used[int];
        bit distinct = 1'b1;
        for (int unsigned p = 0; p < 24 * z; p++) begin
          kfec_ref_ldpc_rate::buffer_place(p, z, bank, offset);
          if (used.exists(offset * 8 + bank) || offset >= 24 * ((z + 7) / 8)) distinct = 1'b0;
          used[offset*8+bank] = 1'b1;
        end
        expect_true(distinct, $sformatf("Z = %0d: two positions share a bank word", z));
      end
    end
    $display("LDPC rate recovery: walk, filler, saturation, combine, HARQ layout, bank places");
  endtask

  // CROSS-CHECK WITH THE NUMPY LDPC DECODER
  function automatic string ldpc_rows_text(kfec_ref_ldpc_code code);
    string text = "";
    foreach (code.column[j]) begin
      text = {text, $sformatf("%0d:%0d", code.column[j], code.shift[j])};
      if (j != code.count() - 1) text = {text, code.last[j] ? "/" : ","};
    end
    return text;
  endfunction

  // A block of the code: a noisy, noiseless or punctured codeword through rate recovery,
  // or random channel values.
  function automatic kfec_ref_ldpc_dec ldpc_random_block(kfec_ref_ldpc_code code,
                                                        kfec_ref_ldpc_enc enc,
                                                        kfec_ref_channel channel);
    kfec_ref_ldpc_dec dec = new();
    int unsigned k = code.k();
    int unsigned n = code.n();
    int unsigned filler = 0;
    int et_mode = $urandom_range(2, 0);
    int crc_sel = $urandom_range(2, 0);
    bit [23:0] poly = (crc_sel == 2) ? KFEC_REF_CRC24A : KFEC_REF_CRC24B;
    if ($urandom_range(3, 0) == 0 && k > 40) filler = $urandom_range((k - 25 < 63) ? k - 25 : 63, 1);
    if (k <= filler + 24) crc_sel = 0;
    dec.set_block(code, filler, crc_sel, poly, et_mode, $urandom_range(8, 1));
    if (enc != null && enc.ok && $urandom_range(9, 0) != 0) begin
      bit info[];
      bit word[];
      kfec_ref_bits_t message;
      kfec_ref_bits_t parity;
      kfec_ref_bits_t f;
      kfec_ref_bytes_t bytes;
      kfec_ref_bytes_t harq;
      int unsigned e_len = $urandom_range(n * 3 / 2, (n - filler) * 3 / 4);
      int unsigned k0 = code.k0[$urandom_range(3, 0)];
      int unsigned cols = $urandom_range(32, 1);
      info = new[k];
      foreach (info[i]) info[i] = (i < filler) ? 1'b0 : 1'($urandom());
      if (crc_sel != 0) begin
        for (int unsigned i = filler; i < k - 24; i++) message.push_back(info[i]);
        parity = kfec_ref_crc::parity(message, 24, (crc_sel == 1) ? KFEC_REF_CRC24B : poly);
        for (int i = 0; i < 24; i++) info[k-24+i] = parity[i];
      end
      enc.encode(info, word);
      f = kfec_ref_ldpc_rate::encode(word, k0, filler, e_len, cols);
      channel.rate = real'(k - filler) / real'(e_len);
      channel.set_ebn0(0.25 * real'($urandom_range(20, 0)));
      bytes = channel.llr_bytes(f);
      kfec_ref_ldpc_rate::recover(n, filler, bytes, k0, cols, 1'b0, harq, dec.lambda);
    end else begin
      foreach (dec.lambda[p]) dec.lambda[p] = int'($urandom_range(63, 0)) - 32;
      for (int unsigned p = 0; p < filler; p++) dec.lambda[p] = 31;
    end
    dec.run();
    return dec;
  endfunction

  task automatic test_ldpc_numpy();
    kfec_ref_strings_t paths = ldpc_code_paths();
    kfec_ref_ldpc_code codes[$];
    kfec_ref_ldpc_enc encoders[$];
    kfec_ref_ldpc_dec blocks[$];
    kfec_ref_channel channel = new(seed + 4000);
    string cases_path = $sformatf("%s/ldpc_cases_%0d.txt", out_dir, seed);
    string answers_path = $sformatf("%s/ldpc_answers_%0d.txt", out_dir, seed);
    int unsigned count = 300;
    int unsigned answered = 0;
    int unsigned codes_answered = 0;
    int unsigned stops[int];
    int unsigned crc_stops = 0;
    int unsigned sign_only = 0;  // blocks where the checks held and a sign still changed
    int fd;

    void'($value$plusargs("blocks=%d", count));
    expect_true(paths.size() > 0, "no test codes in dv/tests/cases/ldpc");
    foreach (paths[i]) begin
      kfec_ref_ldpc_enc enc;
      codes.push_back(read_ldpc_code(paths[i]));
      enc = new(codes[i]);
      encoders.push_back(enc);
    end
    codes.push_back(kfec_ref_ldpc_code::at_limits(96, 12, 8));
    encoders.push_back(null);
    codes.push_back(kfec_ref_ldpc_code::at_limits(8, 4, 20));
    encoders.push_back(null);
    for (int n = 0; n < 24; n++) begin
      kfec_ref_ldpc_code code = kfec_ref_ldpc_code::random_any(n % 3 != 2,
                                                               (n % 4 == 0) ? 8 : (n % 4 == 1) ? 96 : 0);
      kfec_ref_ldpc_enc enc = null;
      if (n % 3 != 2) enc = new(code);
      codes.push_back(code);
      encoders.push_back(enc);
    end
    for (int unsigned b = 0; b < count; b++) begin
      int unsigned pick = $urandom_range(codes.size() - 1, 0);
      kfec_ref_ldpc_dec dec = ldpc_random_block(codes[pick], encoders[pick], channel);
      blocks.push_back(dec);
      stops[dec.iterations]++;
      if (dec.et_crc_pass) crc_stops++;
      for (int t = 0; t < dec.iterations; t++) begin
        if (dec.trace_checks_held[t] && !dec.trace_signs_kept[t]) begin
          sign_only++;
          break;
        end
      end
    end

    // Blocks of the hand-worked code whose checks hold after an iteration in which a sign
    // changed, so that the syndrome mode must go on. Random channel blocks almost never do.
    begin
      int unsigned found = 0;
      kfec_ref_ldpc_code hand = hand_code();
      for (int attempt = 0; attempt < 20000 && found < 8; attempt++) begin
        kfec_ref_ldpc_dec dec = new();
        int column_value[5];
        dec.set_block(hand, 0, kfec_ref_ldpc_dec::CRC_SEL_NONE, 24'h0,
                      kfec_ref_ldpc_dec::ET_SYNDROME, 8);
        foreach (column_value[c]) column_value[c] = int'($urandom_range(63, 0)) - 32;
        foreach (dec.lambda[p]) begin
          dec.lambda[p] = column_value[p/8];
          if (attempt % 2 == 1 && $urandom_range(3, 0) == 0) dec.lambda[p] = int'($urandom_range(63, 0)) - 32;
        end
        dec.run();
        for (int t = 0; t < dec.iterations; t++) begin
          if (dec.trace_checks_held[t] && !dec.trace_signs_kept[t]) begin
            blocks.push_back(dec);
            stops[dec.iterations]++;
            sign_only++;
            found++;
            break;
          end
        end
      end
      expect_true(found == 8, $sformatf("%0d hand-code blocks whose checks held while a sign changed",
                                        found));
    end

    fd = open_cases(cases_path);
    if (fd == 0) return;
    foreach (paths[i]) $fdisplay(fd, "code %0d %s", i, paths[i]);
    foreach (blocks[b]) begin
      kfec_ref_ldpc_dec dec = blocks[b];
      $fdisplay(fd, "block %0d %0d %0d %0d %s %0d %0d %0d %06h %0d %s", b, dec.code.z, dec.code.nb,
                dec.code.mb, ldpc_rows_text(dec.code), dec.filler, dec.et_mode, dec.crc_sel,
                dec.crc_poly, dec.max_iter, ints_to_csv(dec.lambda));
    end
    $fclose(fd);
    fd = run_numpy($sformatf("python3 dv/tb_ref/check_ldpc.py %s %s", cases_path, answers_path),
                   answers_path, "NumPy LDPC decoder");
    if (fd == 0) return;

    begin
      string line;
      string word;
      string bits;
      string app;
      string hex;
      string verdict;
      int unsigned id;
      int unsigned iterations;
      int unsigned passed;
      while ($fgets(line, fd) > 0) begin
        if ($sscanf(line, "%s %d %s %s", word, id, hex, verdict) == 4 && word == "code") begin
          if (id >= paths.size()) continue;
          codes_answered++;
          expect_true(verdict == "ok", $sformatf("%s: the generator's checks refuse it", paths[id]));
          expect_true(hex == bytes_to_hex(codes[id].to_bytes()), $sformatf(
                      "%s: table image differs from the generator's", paths[id]));
          continue;
        end
        if ($sscanf(line, "%s %d %d %d %s %s", word, id, iterations, passed, bits, app) != 6 ||
            word != "block" || id >= blocks.size()) begin
          continue;
        end
        answered++;
        begin
          kfec_ref_ldpc_dec dec = blocks[id];
          string expected_bits = "";
          foreach (dec.decisions[i]) expected_bits = {expected_bits, dec.decisions[i] ? "1" : "0"};
          expect_true(iterations == dec.iterations && passed == dec.et_crc_pass, $sformatf(
                      "LDPC block %0d %s: %0d iterations et_crc_pass %0d, NumPy %0d %0d", id,
                      dec.code.describe(), dec.iterations, dec.et_crc_pass, iterations, passed));
          expect_true(bits == expected_bits, $sformatf(
                      "LDPC block %0d %s: decisions differ from NumPy", id, dec.code.describe()));
          expect_true(app == ints_to_csv(dec.app), $sformatf(
                      "LDPC block %0d %s: APP differs from NumPy", id, dec.code.describe()));
        end
      end
      $fclose(fd);
    end
    expect_true(answered == blocks.size(), $sformatf("NumPy answered %0d of %0d blocks", answered,
                                                     blocks.size()));
    expect_true(codes_answered == paths.size(), $sformatf("NumPy answered %0d of %0d codes",
                                                          codes_answered, paths.size()));
    begin
      string text = "";
      foreach (stops[t]) text = {text, $sformatf(" %0d:%0d", t, stops[t])};
      $display("LDPC NumPy cross-check: %0d blocks (iterations used%s, %0d CRC stops, %0d with an iteration whose checks held while a sign changed), %0d code images",
               answered, text, crc_stops, sign_only, codes_answered);
    end
  endtask
