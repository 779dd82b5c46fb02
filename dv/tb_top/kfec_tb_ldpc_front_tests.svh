// CODE TABLE IMAGE
// A code table as software lays it out: header bytes 0 to 3 (Z, nb, mb, circulant count),
// reserved bytes 4 to 7, k0 of each redundancy version at bytes 8 + 2i, then one 16-bit entry
// per circulant (shift in bits 6:0, block column in bits 12:8, last of its block row in
// bit 15). Bit 7 and bits 14:13 of an entry are reserved.
class kfec_tb_ldpc_table;
  int unsigned z;
  int unsigned nb;
  int unsigned mb;
  int count = -1;  // header count, the number of entries when negative
  int unsigned k0[4];
  int unsigned column[$];
  int unsigned shift[$];
  bit last[$];

  function int unsigned entries();
    return column.size();
  endfunction

  function int unsigned header_count();
    return (count < 0) ? entries() : count;
  endfunction

  function kfec_ref_bytes_t to_bytes(kfec_tb_rng rng);
    kfec_ref_bytes_t bytes;
    bytes.push_back(8'(z));
    bytes.push_back(8'(nb));
    bytes.push_back(8'(mb));
    bytes.push_back(8'(header_count()));
    repeat (4) bytes.push_back(rng.byte8());
    foreach (k0[v]) begin
      bytes.push_back(k0[v][7:0]);
      bytes.push_back(k0[v][15:8]);
    end
    foreach (column[i]) begin
      bit [15:0] entry = '0;
      entry[6:0] = 7'(shift[i]);
      entry[7] = rng.chance(50);
      entry[12:8] = 5'(column[i]);
      entry[14:13] = 2'(rng.range(0, 3));
      entry[15] = last[i];
      bytes.push_back(entry[7:0]);
      bytes.push_back(entry[15:8]);
    end
    return bytes;
  endfunction

  // Appends a block row of the given columns in the given order.
  function void add_row(int unsigned columns[$], kfec_tb_rng rng);
    foreach (columns[i]) begin
      column.push_back(columns[i]);
      shift.push_back(rng.range(0, z - 1));
      last.push_back(i == columns.size() - 1);
    end
  endfunction
endclass

// Lets the descriptor client read the code tables of the test, up to the end that the
// specification allows, and defers everything else to the environment.
class kfec_tb_ldpc_read_policy extends kfec_tb_write_policy;
  kfec_tb_env env;
  longint unsigned table_lo[$];
  longint unsigned table_hi[$];  // exclusive

  function new(kfec_tb_env env);
    this.env = env;
  endfunction

  virtual function string check_write(longint unsigned addr, bit [1:0] id);
    return env.check_write(addr, id);
  endfunction

  virtual function string check_read(longint unsigned start, longint unsigned stop, bit [1:0] id);
    if (id == RD_CLIENT_DESC) begin
      foreach (table_lo[i]) if (start >= table_lo[i] && stop <= table_hi[i]) return "";
    end
    return env.check_read(start, stop, id);
  endfunction
endclass

// One LDPC decode descriptor with its code table, as the test lays them out
class kfec_tb_ldpc_case;
  string name;
  kfec_ref_desc desc;
  kfec_tb_ldpc_table code;
  int unsigned misalign;  // table address offset from 8-byte alignment
  int stage;  // 0 descriptor, 1 header, 2 entries: the first read that can tell the failure
endclass

// LDPC FRONT-END TESTS
class kfec_tb_ldpc_front_tests extends kfec_tb_audit_logmap_tests;
  localparam int STAGE_DESC = 0;
  localparam int STAGE_HEADER = 1;
  localparam int STAGE_ENTRIES = 2;

  kfec_tb_ldpc_read_policy policy;
  kfec_tb_job watched[$];
  kfec_axi_watch harq_watches[$];
  kfec_ref_bytes_t harq_images[$];
  kfec_axi_watch header_watches[$];
  kfec_axi_watch entry_watches[$];
  int stages[$];
  string names[$];

  function new(kfec_tb_env env, longint unsigned seed);
    super.new(env, seed);
  endfunction

  // CODES
  // A valid code for Z, nb and mb, even outside the limits: every block column appears, the
  // block rows hold 2 to 19 distinct columns, and the count is the target when one is given,
  // else at most 95. That leaves room for one more entry in any row. A skipped column
  // appears in no block row.
  function kfec_tb_ldpc_table make_code(int unsigned z, int unsigned nb, int unsigned mb,
                                        int unsigned target = 0, int skip = -1);
    kfec_tb_ldpc_table code = new();
    int unsigned rows[16][$];  // up to mb = 13
    int unsigned total = 0;
    int unsigned usable[$];
    int unsigned row_max = (target > 95) ? 20 : 19;
    code.z = z;
    code.nb = nb;
    code.mb = mb;
    for (int unsigned c = 0; c < nb; c++) if (int'(c) != skip) usable.push_back(c);
    // every usable column once, then at least two per row
    foreach (usable[i]) rows[i%mb].push_back(usable[i]);
    for (int unsigned r = 0; r < mb; r++) begin
      while (rows[r].size() < 2) rows[r].push_back(pick_column(rows[r], usable));
      total += rows[r].size();
    end
    if (target == 0) target = total + rng.range(0, (95 - total > 24) ? 24 : 95 - total);
    if (target > mb * ((row_max < usable.size()) ? row_max : usable.size()))
      target = mb * ((row_max < usable.size()) ? row_max : usable.size());
    while (total < target) begin
      int unsigned r = rng.range(0, mb - 1);
      if (rows[r].size() >= row_max || rows[r].size() >= usable.size()) continue;
      rows[r].push_back(pick_column(rows[r], usable));
      total++;
    end
    for (int unsigned r = 0; r < mb; r++) begin
      int unsigned row[$] = rows[r];
      row.shuffle();
      code.add_row(row, rng);
    end
    foreach (code.k0[v]) code.k0[v] = rng.range(0, nb * z - 1);
    return code;
  endfunction

  function int unsigned pick_column(int unsigned row[$], int unsigned usable[$]);
    forever begin
      int unsigned c = usable[rng.range(0, usable.size() - 1)];
      bit seen = 0;
      foreach (row[i]) if (row[i] == c) seen = 1;
      if (!seen) return c;
    end
  endfunction

  // Adds an entry at the end of a block row.
  function void append_to_row(kfec_tb_ldpc_table code, int unsigned row, int unsigned column);
    int unsigned end_index = row_start(code, row) + row_weight(code, row) - 1;
    code.last[end_index] = 0;
    code.column.insert(end_index + 1, column);
    code.shift.insert(end_index + 1, rng.range(0, code.z - 1));
    code.last.insert(end_index + 1, 1);
  endfunction

  // Columns that no block row holds any more go to the end of rows other than the one given.
  function void cover_columns(kfec_tb_ldpc_table code, int unsigned keep_row);
    for (int unsigned c = 0; c < code.nb; c++) begin
      bit seen = 0;
      foreach (code.column[i]) if (code.column[i] == c) seen = 1;
      if (!seen) append_to_row(code, (keep_row + 1 + c % (code.mb - 1)) % code.mb, c);
    end
  endfunction

  // DESCRIPTORS
  // A descriptor whose sizes add up for K = kb Z: one code block when the TB fits, else the
  // fewest blocks that hold it.
  function kfec_ref_desc make_desc(int unsigned k);
    kfec_ref_desc d = new();
    int unsigned l_tb_choice[3] = '{0, 16, 24};
    int unsigned c = 1;
    int unsigned l_cb;
    int unsigned f_max;
    int unsigned f;
    int unsigned l_tb = l_tb_choice[rng.range(0, 2)];
    int unsigned payload;
    d.opcode = 4;
    d.sw_tag = rng.word32();
    // two or more blocks need A + L_tb > K, which K > 111 gives with any F
    if (k > 120 && rng.chance(40)) c = rng.range(2, 4);
    l_cb = (c > 1) ? 24 : 0;
    if (k < l_tb + l_cb + 2) l_tb = 0;
    f_max = k - l_cb - l_tb - 1;
    f = rng.range(0, (f_max > 63) ? 63 : f_max);
    payload = c * k - c * l_cb - f;
    d.tb_size = payload - l_tb;
    d.tb_crc_len = l_tb;
    d.tb_crc_poly = (l_tb == 24) ? KFEC_REF_CRC24A : (l_tb == 16) ? KFEC_REF_CRC16 : 0;
    d.c = c;
    d.filler = f;
    d.flags = rng.chance(50);
    case (rng.range(0, 2))
      0: d.flags |= 0;
      1: if (c > 1 || l_tb == 24) d.flags |= 2;
      default: d.flags |= 4;
    endcase
    d.flags |= rng.range(0, 31) << 3;
    d.max_iter = rng.range(1, 8);
    d.e0 = rng.range(1, 3000);
    d.e1 = rng.range(1, 3000);
    d.e_switch = rng.range(0, c);
    d.rv = rng.range(0, 3);
    d.cols = rng.range(1, 32);
    d.k_plus = rng.range(0, 65535);
    d.k_minus = rng.range(0, 65535);
    d.reserved_3 = rng.byte8();
    d.reserved_19 = rng.byte8();
    d.reserved_39 = rng.byte8();
    return d;
  endfunction

  function kfec_tb_ldpc_case new_case(string name, int stage, kfec_tb_ldpc_table code,
                                      kfec_ref_desc d = null);
    kfec_tb_ldpc_case one = new();
    one.name = name;
    one.stage = stage;
    one.code = code;
    one.desc = (d == null) ? make_desc((code.nb - code.mb) * code.z) : d;
    return one;
  endfunction

  function kfec_tb_ldpc_table random_code();
    int unsigned mb = rng.range(4, 12);
    int unsigned nb = rng.range(mb + 1, (mb + 20 > 24) ? 24 : mb + 20);
    return make_code(rng.range(8, 96), nb, mb);
  endfunction

  // Segmentation for a given K, C, F and L_tb, with A taking what is left.
  function kfec_ref_desc sized_desc(int unsigned k, int unsigned c, int unsigned f,
                                    int unsigned l_tb);
    kfec_ref_desc d = make_desc(k);
    d.c = c;
    d.filler = f;
    d.tb_crc_len = l_tb;
    d.tb_crc_poly = (l_tb == 24) ? KFEC_REF_CRC24A : (l_tb == 16) ? KFEC_REF_CRC16 : 0;
    d.tb_size = c * k - ((c > 1) ? 24 * c : 0) - f - l_tb;
    d.e_switch = rng.range(0, (c > 16) ? 16 : c);
    if ((d.flags & 6) == 2) d.flags &= ~32'h6;
    return d;
  endfunction

  // EVERY CHECK OF THE SPECIFICATION, EACH FAILING ALONE WHERE IT CAN
  // kb above 20 cannot fail alone, because nb <= 24 and mb >= 4 already bound it.
  function void failing_cases(ref kfec_tb_ldpc_case cases[$]);
    kfec_tb_ldpc_table code;
    kfec_ref_desc d;
    int unsigned r;
    int unsigned i;

    // table limits
    cases.push_back(new_case("Z = 7", STAGE_HEADER, make_code(7, 10, 5)));
    cases.push_back(new_case("Z = 97", STAGE_HEADER, make_code(97, 10, 5)));
    cases.push_back(new_case("nb = 25", STAGE_HEADER, make_code(rng.range(8, 96), 25, 6)));
    cases.push_back(new_case("mb = 3", STAGE_HEADER, make_code(rng.range(8, 96), 12, 3)));
    cases.push_back(new_case("mb = 13", STAGE_HEADER, make_code(rng.range(8, 96), 20, 13)));
    code = make_code(rng.range(8, 96), 8, 8);
    cases.push_back(new_case("kb = 0", STAGE_HEADER, code, make_desc(rng.range(40, 200))));
    code = random_code();
    code.count = 0;
    cases.push_back(new_case("circulant count 0", STAGE_HEADER, code));
    code = make_code(rng.range(8, 96), 24, 12, 97);
    cases.push_back(new_case("97 circulants", STAGE_HEADER, code));
    code = make_code(rng.range(8, 96), 24, 12, 96);
    code.count = 97;
    cases.push_back(new_case("circulant count 97 over 96 entries", STAGE_HEADER, code));
    for (int unsigned v = 0; v < 4; v++) begin
      code = random_code();
      code.k0[v] = code.nb * code.z + rng.range(0, 200);
      cases.push_back(new_case($sformatf("k0 of rv %0d at N or above", v), STAGE_HEADER, code));
    end

    // entries
    code = random_code();
    append_to_row(code, rng.range(0, code.mb - 1), rng.range(code.nb, 31));
    cases.push_back(new_case("block column at nb", STAGE_ENTRIES, code));
    code = random_code();
    code.shift[rng.range(0, code.entries() - 1)] = rng.range(code.z, 127);
    cases.push_back(new_case("shift at Z", STAGE_ENTRIES, code));
    code = make_code(rng.range(8, 96), 20, 7);
    code.mb = 6;
    cases.push_back(new_case("one block row more than mb", STAGE_ENTRIES, code,
                             make_desc(14 * code.z)));
    code = make_code(rng.range(8, 96), 20, 5);
    code.mb = 6;
    cases.push_back(new_case("one block row fewer than mb", STAGE_ENTRIES, code,
                             make_desc(14 * code.z)));
    // The last block row ends one entry early, so mb rows close and one entry dangles.
    do code = random_code(); while (code.last.size() < 2 || code.last[code.last.size()-2]
                                      || row_weight(code, code.mb - 1) < 3);
    code.last[code.last.size()-1] = 0;
    code.last[code.last.size()-2] = 1;
    cases.push_back(new_case("last entry ends no block row", STAGE_ENTRIES, code));
    code = random_code();
    i = rng.range(0, code.mb - 1);
    r = row_start(code, i);
    repeat (row_weight(code, i) - 1) begin
      code.column.delete(r + 1);
      code.shift.delete(r + 1);
      code.last.delete(r + 1);
    end
    code.last[r] = 1;
    cover_columns(code, i);
    cases.push_back(new_case("block row of one circulant", STAGE_ENTRIES, code));
    code = make_code(rng.range(8, 96), 24, 4, 60);
    widen_row(code, rng.range(0, 3), 21);
    cases.push_back(new_case("block row of 21 circulants", STAGE_ENTRIES, code));
    code = random_code();
    i = rng.range(0, code.mb - 1);
    append_to_row(code, i, code.column[row_start(code, i)+rng.range(0, row_weight(code, i) - 1)]);
    cases.push_back(new_case("block column twice in a block row", STAGE_ENTRIES, code));
    begin
      int unsigned mb = rng.range(4, 8);
      int unsigned nb = rng.range(mb + 3, mb + 12);
      code = make_code(rng.range(8, 96), nb, mb, 0, rng.range(0, nb - 1));
      cases.push_back(new_case("block column in no block row", STAGE_ENTRIES, code));
    end

    // segmentation against K = kb Z
    code = random_code();
    d = make_desc((code.nb - code.mb) * code.z);
    d.tb_size = d.tb_size + 1;
    cases.push_back(new_case("sizes do not add up", STAGE_HEADER, code, d));
    code = make_code(rng.range(16, 96), 20, 8);
    cases.push_back(new_case("F = 64", STAGE_DESC, code,
                             sized_desc(12 * code.z, 1, 64, 16)));
    // K = 80 holds neither 56 filler bits nor a CB CRC: C = 3 carries 112 bits over K.
    code = make_code(8, 14, 4);
    cases.push_back(new_case("K+ = F + L_cb", STAGE_HEADER, code, sized_desc(80, 3, 56, 24)));
    // K = 64, C = 2, F = 20: A + L_tb = 60 fits one block.
    code = make_code(8, 12, 4);
    cases.push_back(new_case("two blocks where one holds the TB", STAGE_HEADER, code,
                             sized_desc(64, 2, 20, rng.chance(50) ? 24 : 0)));
    code = make_code(rng.range(40, 96), 24, 4);
    cases.push_back(new_case("C = 17", STAGE_DESC, code, sized_desc(20 * code.z, 17, 0, 24)));
    code = random_code();
    d = make_desc((code.nb - code.mb) * code.z);
    d.c_minus = 1;
    cases.push_back(new_case("C- = 1", STAGE_DESC, code, d));
    code = random_code();
    d = make_desc((code.nb - code.mb) * code.z);
    d.c = 0;
    cases.push_back(new_case("C = 0", STAGE_DESC, code, d));
    // K = 64 taken by a 24-bit TB CRC and 40 filler bits
    code = make_code(8, 12, 4);
    d = sized_desc(64, 1, 40, 24);
    cases.push_back(new_case("A = 0", STAGE_DESC, code, d));

    // decoding fields, E and columns as for turbo
    code = random_code();
    d = make_desc((code.nb - code.mb) * code.z);
    d.flags = (d.flags & ~32'h6) | 32'h6;
    cases.push_back(new_case("early termination mode 3", STAGE_DESC, code, d));
    code = make_code(rng.range(8, 96), 16, 6);
    d = sized_desc(10 * code.z, 1, rng.range(0, 63), 16);
    d.flags = (d.flags & ~32'h6) | 32'h2;
    cases.push_back(new_case("CRC early termination on a 16-bit TB CRC", STAGE_DESC, code, d));
    code = random_code();
    d = make_desc((code.nb - code.mb) * code.z);
    d.max_iter = 0;
    cases.push_back(new_case("max_iter = 0", STAGE_DESC, code, d));
    code = random_code();
    d = make_desc((code.nb - code.mb) * code.z);
    d.max_iter = 9;
    cases.push_back(new_case("max_iter = 9", STAGE_DESC, code, d));
    code = random_code();
    d = make_desc((code.nb - code.mb) * code.z);
    d.rv = 4;
    cases.push_back(new_case("rv = 4", STAGE_DESC, code, d));
    code = random_code();
    d = make_desc((code.nb - code.mb) * code.z);
    d.e_switch = d.c;
    d.e0 = rng.chance(50) ? 0 : E_MAX + 1;
    cases.push_back(new_case("e0 outside 1 to E_MAX", STAGE_DESC, code, d));
    code = random_code();
    d = make_desc((code.nb - code.mb) * code.z);
    d.e_switch = 0;
    d.e1 = rng.chance(50) ? 0 : E_MAX + 1;
    cases.push_back(new_case("e1 outside 1 to E_MAX", STAGE_DESC, code, d));
    code = random_code();
    d = make_desc((code.nb - code.mb) * code.z);
    d.cols = rng.chance(50) ? 0 : 33;
    cases.push_back(new_case("cols outside 1 to 32", STAGE_DESC, code, d));
    code = make_code(rng.range(16, 96), 16, 6);
    d = sized_desc(10 * code.z, 1, 0, 0);
    d.tb_size = d.tb_size - 25;
    d.tb_crc_len = 25;
    d.tb_crc_poly = 24'hff_ffff;
    cases.push_back(new_case("L_tb = 25", STAGE_DESC, code, d));

    // table address
    for (int unsigned offset = 1; offset < 8; offset += rng.range(1, 3)) begin
      kfec_tb_ldpc_case one = new_case($sformatf("table address 8n + %0d", offset), STAGE_DESC,
                                       random_code());
      one.misalign = offset;
      cases.push_back(one);
    end
  endfunction

  function int unsigned row_start(kfec_tb_ldpc_table code, int unsigned row);
    int unsigned seen = 0;
    if (row == 0) return 0;
    foreach (code.last[i]) begin
      if (code.last[i]) seen++;
      if (seen == row) return i + 1;
    end
    return 0;
  endfunction

  function int unsigned row_weight(kfec_tb_ldpc_table code, int unsigned row);
    int unsigned start = row_start(code, row);
    int unsigned weight = 0;
    for (int unsigned i = start; i < code.entries(); i++) begin
      weight++;
      if (code.last[i]) break;
    end
    return weight;
  endfunction

  // Grows a block row to the given weight with columns it lacks.
  function void widen_row(kfec_tb_ldpc_table code, int unsigned row, int unsigned weight);
    int unsigned start = row_start(code, row);
    int unsigned have = row_weight(code, row);
    bit used[32];
    for (int unsigned i = start; i < start + have; i++) used[code.column[i]] = 1;
    code.last[start+have-1] = 0;
    for (int unsigned c = 0; c < code.nb && have < weight; c++) begin
      if (used[c]) continue;
      code.column.insert(start + have, c);
      code.shift.insert(start + have, rng.range(0, code.z - 1));
      code.last.insert(start + have, 0);
      have++;
    end
    code.last[start+have-1] = 1;
  endfunction

  // JOB PLACEMENT
  // The job moves no data. Its input, output and a HARQ region are placed with guards and
  // watched, and its completion carries DESC_ERROR (or BUS_ERROR) with its sw_tag.
  function kfec_tb_job place(kfec_tb_ldpc_case one, bit bus_error = 0);
    kfec_tb_job job = new();
    kfec_ref_desc d = one.desc;
    kfec_ref_bytes_t image = one.code.to_bytes(rng);
    int unsigned allowed;
    longint unsigned table_addr;
    int unsigned header_count = one.code.header_count();
    int unsigned harq_len = 8 * rng.range(4, 64);

    job.desc = d;
    job.valid_desc = 0;
    job.input_len = rng.range(64, 2048);
    job.input_addr = env.alloc(job.input_len);
    env.fill_random(job.input_addr, job.input_len);
    job.output_len = 256;
    job.output_addr = env.alloc(job.output_len);
    job.guard_lo = job.output_addr - GUARD_BYTES;
    env.fill_random(job.guard_lo, job.output_len + 2 * GUARD_BYTES);
    job.background = env.mem.read_bytes(job.guard_lo, job.output_len + 2 * GUARD_BYTES);
    job.harq_addr = env.alloc(harq_len, 8);
    env.fill_random(job.harq_addr, harq_len);
    harq_images.push_back(env.mem.read_bytes(job.harq_addr, harq_len));
    harq_watches.push_back(env.axi.watch(job.harq_addr, job.harq_addr + harq_len));

    table_addr = env.alloc(image.size() + 8, 8) + one.misalign;
    env.mem.write_bytes(table_addr, image);
    allowed = (header_count >= 1 && header_count <= 96) ? 16 + 2 * header_count : 16;
    if (one.misalign == 0) begin
      policy.table_lo.push_back(table_addr);
      policy.table_hi.push_back(table_addr + ((allowed + 7) & ~7));
    end
    header_watches.push_back(env.axi.watch(table_addr, table_addr + 16));
    entry_watches.push_back(env.axi.watch(table_addr + 16, table_addr + 16 + 2 * one.code.entries()));
    stages.push_back(one.stage);
    names.push_back(one.name);

    d.input_addr = job.input_addr;
    d.output_addr = job.output_addr;
    d.harq_addr = job.harq_addr;
    d.f1_plus = table_addr[15:0];
    d.f2_plus = table_addr[31:16];
    d.f1_minus = table_addr[47:32];
    d.f2_minus = table_addr[63:48];
    job.desc_bytes = d.to_bytes();
    job.model = new();
    job.model.cqe.sw_tag = d.sw_tag;
    job.model.cqe.status = KFEC_REF_STATUS_DESC_ERROR;
    job.expect_fetch_error = bus_error;
    watched.push_back(job);
    return job;
  endfunction

  // Once every job has completed: the status, no HARQ access, and the table reads that the
  // failing check needs.
  function void check_watched();
    foreach (watched[i]) begin
      kfec_tb_job job = watched[i];
      int unsigned expected = job.expect_fetch_error ? KFEC_REF_STATUS_BUS_ERROR
                                                     : KFEC_REF_STATUS_DESC_ERROR;
      kfec_tb_log::check(job.done && job.status == expected, $sformatf(
                         "LDPC case '%s' %s, expected %s",
                         names[i],
                         job.done ? {"completed ", status_name(job.status)} : "did not complete",
                         status_name(
                             expected
                         )
                         ));
      kfec_tb_log::check(harq_watches[i].reads == 0 && harq_watches[i].writes == 0, $sformatf(
                         "LDPC case '%s': HARQ region read %0d and written %0d times",
                         names[i],
                         harq_watches[i].reads,
                         harq_watches[i].writes
                         ));
      kfec_tb_log::check(env.mem.read_bytes(job.harq_addr, harq_images[i].size()) == harq_images[i],
                         $sformatf("LDPC case '%s': HARQ region changed", names[i]));
      if (stages[i] >= STAGE_HEADER)
        kfec_tb_log::check(header_watches[i].reads != 0, $sformatf(
                           "LDPC case '%s' failed without its table header being read", names[i]));
      if (stages[i] >= STAGE_ENTRIES)
        kfec_tb_log::check(entry_watches[i].reads != 0, $sformatf(
                           "LDPC case '%s' failed without its table entries being read", names[i]));
      env.axi.unwatch(harq_watches[i]);
      env.axi.unwatch(header_watches[i]);
      env.axi.unwatch(entry_watches[i]);
    end
    watched.delete();
    harq_watches.delete();
    harq_images.delete();
    header_watches.delete();
    entry_watches.delete();
    stages.delete();
    names.delete();
  endfunction

  task automatic ldpc_setup();
    env.setup(2, 4, 4);
    policy = new(env);
    env.axi.policy = policy;
    stress(1, 0);
    env.start_service();
  endtask

  // A valid encode or convolutional job, so that the descriptor behind an LDPC one is read
  // while its table is.
  function kfec_tb_job neighbour();
    case (rng.range(0, 2))
      0: return cc_block(rng.range(16, 512));
      1: return turbo_block(rng.range(0, 60));
      default: return env.make_decode(0, rng.range(8, 200), 16, KFEC_REF_CRC16, rng.range(100, 1500),
                                      rng.range(100, 1500), 0, 0, rng.range(1, 32), 0, 1);
    endcase
  endfunction

  // TESTS
  task automatic test_ldpc_table_errors();
    kfec_tb_ldpc_case cases[$];
    bit [31:0] value;
    ldpc_setup();
    failing_cases(cases);
    foreach (cases[i]) begin
      int unsigned q = rng.range(0, 1);
      kfec_tb_log::debug($sformatf("LDPC case %0d: %s", i, cases[i].name));
      env.submit(q, place(cases[i]));
      if (rng.chance(50)) env.submit(q, neighbour());
    end
    env.wait_done();
    env.stop_service();
    env.check_quiet();
    check_watched();
    env.reg_read(REG_IRQ_STATUS, value);
    kfec_tb_log::check(value[4] || value[5], $sformatf(
                       "IRQ_STATUS %08h: no Q_ERROR after descriptor errors", value));
    kfec_tb_log::info($sformatf("%0d failing LDPC descriptors", cases.size()));
  endtask

  // A valid descriptor and table whose header or entry read fails once.
  function kfec_tb_job error_job(bit on_header);
    kfec_tb_ldpc_case one = new_case(on_header ? "bus error on the table header"
                                               : "bus error on the table entries",
                                     on_header ? STAGE_HEADER : STAGE_ENTRIES, random_code());
    kfec_tb_job job = place(one, 1);
    longint unsigned table_addr = {job.desc.f2_minus[15:0], job.desc.f1_minus[15:0],
                                   job.desc.f2_plus[15:0], job.desc.f1_plus[15:0]};
    longint unsigned lo = on_header ? table_addr + 8 * rng.range(0, 1)
        : table_addr + 16 + 8 * rng.range(0, (2 * one.code.entries() - 1) / 8);
    env.axi.inject(lo, lo + 1, 1, 0, rng.chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR,
                   RD_CLIENT_DESC, 1);
    return job;
  endfunction

  task automatic run(string name);
    case (name)
      "ldpc_table_errors": test_ldpc_table_errors();
      default: super.run(name);
    endcase
  endtask
endclass
