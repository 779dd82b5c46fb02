// Descriptor validation and expansion written from the specification, and descriptor stimulus.
class tb_dma_desc;

  typedef struct {
    string                name;
    kfec_pkg::kfec_desc_t desc;
    bit                   ok;    // outcome the case is built for
  } case_t;

  // VALIDATION
  static function bit turbo_k_ok(int unsigned k, int unsigned f1, int unsigned f2);
    return k % 8 == 0 && k >= 40 && k <= 6144 && f1 % 2 == 1 && f2 % 2 == 0 && f1 < k && f2 < k;
  endfunction

  static function bit check(kfec_pkg::kfec_desc_t d);
    longint a = longint'(d.tb_size);
    int unsigned l_tb = d.tb_crc_len;
    int unsigned c = d.c;
    int unsigned c_minus = d.c_minus;
    int unsigned f = d.filler;
    int unsigned et = d.flags[2:1];
    bit turbo = d.opcode == 0 || d.opcode == 1;
    bit decode = d.opcode == 0 || d.opcode == 2;
    if (d.opcode > 3) return 0;
    if (a < 1 || l_tb > 24 || d.cols < 1 || d.cols > 32) return 0;
    if (d.e_switch > 0 && (d.e0 < 1 || d.e0 > 24576)) return 0;
    if (d.e_switch < c && (d.e1 < 1 || d.e1 > 24576)) return 0;
    if (turbo) begin
      int unsigned c_plus;
      int unsigned l_cb;
      int unsigned k_first;
      if (c < 1 || c > 16 || c_minus > c || f > 63 || d.rv > 3) return 0;
      c_plus = c - c_minus;
      if (c_plus > 0 && !turbo_k_ok(d.k_plus, d.f1_plus, d.f2_plus)) return 0;
      if (c_minus > 0 && !turbo_k_ok(d.k_minus, d.f1_minus, d.f2_minus)) return 0;
      l_cb = (c > 1) ? 24 : 0;
      if (a + l_tb + c * l_cb + f != longint'(c_plus) * d.k_plus
          + longint'(c_minus) * d.k_minus) begin
        return 0;
      end
      if (c > 1 && a + l_tb <= 6144) return 0;
      k_first = (c_minus > 0) ? d.k_minus : d.k_plus;
      if (k_first <= f + l_cb) return 0;
      if (decode) begin
        if (d.max_iter < 1 || d.max_iter > 8 || et > 2) return 0;
        if (et == 1 && !(c > 1 || l_tb == 24)) return 0;
      end
    end else begin
      if (c != 1 || c_minus != 0 || f != 0) return 0;
      if (longint'(d.k_plus) != a + l_tb || d.k_plus < 16 || d.k_plus > 512) return 0;
      if (decode && d.flags[0]) return 0;
    end
    return 1;
  endfunction

  // LDPC DECODE
  // A code table is a 16-byte header (Z, nb, mb, circulant count at bytes 0 to 3, k0 of
  // redundancy version i at bytes 8 + 2i) and one 16-bit entry per circulant: shift in bits
  // 6:0, block column in bits 12:8, last of its block row in bit 15.
  static function longint unsigned table_addr(kfec_pkg::kfec_desc_t d);
    return {d.f2_minus, d.f1_minus, d.f2_plus, d.f1_plus};
  endfunction

  static function int unsigned table_field(byte unsigned t[$], int unsigned first,
                                           int unsigned num_bytes);
    int unsigned value = 0;
    for (int unsigned i = 0; i < num_bytes; i++) value |= int'(t[first+i]) << (8 * i);
    return value;
  endfunction

  static function bit check_ldpc(kfec_pkg::kfec_desc_t d, byte unsigned t[$]);
    longint a = longint'(d.tb_size);
    int unsigned l_tb = d.tb_crc_len;
    int unsigned c = d.c;
    int unsigned f = d.filler;
    int unsigned et = d.flags[2:1];
    int unsigned z;
    int unsigned nb;
    int unsigned mb;
    int unsigned count;
    int unsigned k;
    int unsigned l_cb;
    int unsigned weight = 0;
    int unsigned rows = 0;
    bit in_row[32];
    bit in_table[32];
    bit closed = 0;
    if (d.opcode != 8'd4) return 0;
    if (a < 1 || l_tb > 24 || d.cols < 1 || d.cols > 32) return 0;
    if (d.e_switch > 0 && (d.e0 < 1 || d.e0 > 24576)) return 0;
    if (d.e_switch < c && (d.e1 < 1 || d.e1 > 24576)) return 0;
    if (table_addr(d) % 8 != 0) return 0;
    if (c < 1 || c > 16 || d.c_minus != 0 || f > 63 || d.rv > 3) return 0;
    if (d.max_iter < 1 || d.max_iter > 8 || et > 2) return 0;
    if (et == 1 && !(c > 1 || l_tb == 24)) return 0;
    if (t.size() < 16) return 0;
    z = t[0];
    nb = t[1];
    mb = t[2];
    count = t[3];
    if (z < 8 || z > 96 || nb > 24 || mb < 4 || mb > 12 || nb <= mb || nb - mb > 20) return 0;
    if (count < 1 || count > 96 || t.size() < 16 + 2 * count) return 0;
    for (int unsigned v = 0; v < 4; v++) if (table_field(t, 8 + 2 * v, 2) >= nb * z) return 0;
    k = (nb - mb) * z;
    l_cb = (c > 1) ? 24 : 0;
    if (a + l_tb + c * l_cb + f != longint'(c) * k) return 0;
    if (k <= f + l_cb) return 0;
    if (c > 1 && a + l_tb <= k) return 0;
    for (int unsigned j = 0; j < count; j++) begin
      int unsigned entry = table_field(t, 16 + 2 * j, 2);
      int unsigned column = (entry >> 8) & 31;
      if (column >= nb || (entry & 127) >= z || in_row[column]) return 0;
      in_row[column] = 1;
      in_table[column] = 1;
      weight++;
      closed = entry[15];
      if (closed) begin
        if (weight < 2 || weight > 20) return 0;
        rows++;
        weight = 0;
        in_row = '{default: 0};
      end
    end
    if (!closed || rows != mb) return 0;
    for (int unsigned column = 0; column < nb; column++) if (!in_table[column]) return 0;
    return 1;
  endfunction

  // The LDPC fields of a job: K+ = kb Z from the table, the buffer the fetch was granted
  static function void expand_ldpc(ref kfec_pkg::kfec_job_t job, input byte unsigned t[$],
                                   input bit table_index);
    int unsigned z = t[0];
    int unsigned nb = t[1];
    int unsigned mb = t[2];
    job.c_minus = '0;
    job.k_plus = 13'((nb - mb) * z);
    job.k_minus = '0;
    job.f1_plus = '0;
    job.f2_plus = '0;
    job.f1_minus = '0;
    job.f2_minus = '0;
    job.ldpc.table_index = table_index;
    job.ldpc.code.z = 7'(z);
    job.ldpc.code.nb = 5'(nb);
    job.ldpc.code.mb = 4'(mb);
    job.ldpc.code.circulants = 7'(t[3]);
    job.ldpc.k0 = 12'(table_field(t, 8 + 2 * int'(job.rv), 2));
  endfunction

  // A valid code of random shape: every block column in some block row, 2 to 20 distinct
  // columns a row, at most 96 circulants, reserved bits random.
  static function void random_code(output byte unsigned t[$], output int unsigned k);
    int unsigned mb = $urandom_range(12, 4);
    int unsigned nb = $urandom_range((mb + 20 > 24) ? 24 : mb + 20, mb + 1);
    int unsigned z = $urandom_range(96, 8);
    int unsigned count = 0;
    int unsigned row_columns[$];
    t.delete();
    t.push_back(8'(z));
    t.push_back(8'(nb));
    t.push_back(8'(mb));
    t.push_back(8'd0);
    repeat (4) t.push_back(8'($urandom()));
    repeat (4) begin
      int unsigned k0 = $urandom_range(nb * z - 1);
      t.push_back(8'(k0));
      t.push_back(8'(k0 >> 8));
    end
    for (int unsigned r = 0; r < mb; r++) begin
      int unsigned room = 96 - count - 2 * (mb - r - 1);
      int unsigned weight = $urandom_range((room > 8) ? ((nb < 8) ? nb : 8) : room, 2);
      row_columns.delete();
      // the row's own columns first, so that every column appears
      for (int unsigned column = r; column < nb; column += mb) row_columns.push_back(column);
      while (row_columns.size() < weight) begin
        int unsigned column = $urandom_range(nb - 1);
        bit seen = 0;
        foreach (row_columns[i]) if (row_columns[i] == column) seen = 1;
        if (!seen) row_columns.push_back(column);
      end
      row_columns.shuffle();
      foreach (row_columns[i]) begin
        bit [15:0] entry = 16'($urandom()) & 16'h60_80;
        entry[6:0] = 7'($urandom_range(z - 1));
        entry[12:8] = 5'(row_columns[i]);
        entry[15] = i == row_columns.size() - 1;
        t.push_back(entry[7:0]);
        t.push_back(entry[15:8]);
        count++;
      end
    end
    t[3] = 8'(count);
    k = (nb - mb) * z;
  endfunction

  // A valid LDPC descriptor for a code of K = kb Z, at a table address
  static function kfec_pkg::kfec_desc_t random_ldpc(int unsigned k, longint unsigned addr);
    kfec_pkg::kfec_desc_t d = random_turbo();
    int unsigned c = (k > 120 && $urandom_range(2) == 0) ? $urandom_range(4, 2) : 1;
    int unsigned l_cb = (c > 1) ? 24 : 0;
    int unsigned l_tb = (k > 30 + l_cb) ? 8 * $urandom_range(3) : 0;
    int unsigned f = $urandom_range(((k - l_cb - l_tb - 1) > 63) ? 63 : k - l_cb - l_tb - 1);
    d.opcode = 8'd4;
    d.c = 8'(c);
    d.c_minus = 8'd0;
    d.filler = 8'(f);
    d.tb_crc_len = 8'(l_tb);
    d.tb_size = 32'(c * k - c * l_cb - f - l_tb);
    d.e_switch = 8'($urandom_range(c));
    d.max_iter = 8'($urandom_range(8, 1));
    d.flags = 8'($urandom()) & 8'hf9;
    case ($urandom_range(2))
      0: d.flags[2:1] = 2'd0;
      1: d.flags[2:1] = (c > 1 || l_tb == 24) ? 2'd1 : 2'd0;
      default: d.flags[2:1] = 2'd2;
    endcase
    {d.f2_minus, d.f1_minus, d.f2_plus, d.f1_plus} = addr;
    return d;
  endfunction

  // One change to a valid LDPC descriptor or table that is often, not always, fatal.
  static function void mutate_ldpc(ref kfec_pkg::kfec_desc_t d, ref byte unsigned t[$]);
    int unsigned count = t[3];
    int unsigned j = $urandom_range(count - 1);
    case ($urandom_range(11))
      0: t[0] = 8'($urandom_range(100, 5));
      1: t[1] = 8'($urandom_range(26, 4));
      2: t[2] = 8'($urandom_range(14, 2));
      3: t[3] = ($urandom_range(1)) ? 8'd0 : 8'($urandom_range(100, 90));
      4: t[8+2*$urandom_range(3)+1] = 8'($urandom_range(10));
      5: t[16+2*j] = 8'($urandom());
      6: t[17+2*j] = 8'($urandom());
      7: t[17+2*j] = t[17+2*j] ^ 8'h80;
      8: d.c_minus = 8'($urandom_range(1));
      9: d.tb_size = d.tb_size + 32'($urandom_range(2)) - 32'd1;
      10: d.f1_plus = d.f1_plus + 16'($urandom_range(7));
      default: d.c = 8'($urandom_range(17));
    endcase
  endfunction

  static function kfec_pkg::kfec_job_t expand(kfec_pkg::kfec_desc_t d, bit [1:0] tag,
                                              bit [1:0] queue_id, logmap_tables_t logmap_tables);
    kfec_pkg::kfec_job_t job;
    job.tag = tag;
    job.queue_id = queue_id;
    job.opcode = kfec_pkg::kfec_opcode_e'(d.opcode[2:0]);
    job.combine = d.flags[0];
    job.et_mode = kfec_pkg::kfec_et_mode_e'(d.flags[2:1]);
    job.max_iter = d.max_iter[3:0];
    job.tb_size = d.tb_size[16:0];
    job.tb_crc_poly = d.tb_crc_poly;
    job.tb_crc_len = d.tb_crc_len[4:0];
    job.c = d.c[4:0];
    job.c_minus = d.c_minus[4:0];
    job.filler = d.filler[5:0];
    job.k_plus = d.k_plus[12:0];
    job.k_minus = d.k_minus[12:0];
    job.f1_plus = d.f1_plus[12:0];
    job.f2_plus = d.f2_plus[12:0];
    job.f1_minus = d.f1_minus[12:0];
    job.f2_minus = d.f2_minus[12:0];
    job.e0 = d.e0[14:0];
    job.e1 = d.e1[14:0];
    job.e_switch = (int'(d.e_switch) < int'(d.c)) ? d.e_switch[4:0] : d.c[4:0];
    job.rv = d.rv[1:0];
    job.cols = d.cols[5:0];
    job.input_addr = d.input_addr;
    job.output_addr = d.output_addr;
    job.harq_addr = d.harq_addr;
    job.ldpc = '0;
    // flags[3] and flags[5:4] count for a turbo decode job only
    job.logmap = '0;
    if (d.opcode == 8'd0) begin
      job.logmap.enable = d.flags[3];
      job.logmap.correction = logmap_tables[d.flags[5:4]];
    end
    return job;
  endfunction

  // RANDOM VALID DESCRIPTORS
  static function int unsigned random_k(int unsigned lo, int unsigned hi);
    return 8 * $urandom_range(hi / 8, (lo + 7) / 8);
  endfunction

  static function void random_qpp(int unsigned k, output bit [15:0] f1, output bit [15:0] f2);
    f1 = 16'(2 * $urandom_range((k - 2) / 2, 0) + 1);
    f2 = 16'(2 * $urandom_range((k - 1) / 2, 0));
  endfunction

  static function void random_common(ref kfec_pkg::kfec_desc_t d);
    d.sw_tag = $urandom();
    d.tb_crc_poly = 24'($urandom());
    d.e0 = 16'($urandom_range(24576, 1));
    d.e1 = 16'($urandom_range(24576, 1));
    d.rv = 8'($urandom_range(3));
    d.cols = 8'($urandom_range(32, 1));
    d.max_iter = 8'($urandom_range(8, 1));
    d.input_addr = {$urandom(), $urandom()};
    d.output_addr = {$urandom(), $urandom()};
    d.harq_addr = {$urandom(), $urandom()};
    d.reserved_3 = 8'($urandom());
    d.reserved_19 = 8'($urandom());
    d.reserved_39 = 8'($urandom());
  endfunction

  static function kfec_pkg::kfec_desc_t random_turbo();
    kfec_pkg::kfec_desc_t d;
    int unsigned l_tb_choice[4] = '{0, 8, 16, 24};
    forever begin
      int unsigned c;
      int unsigned c_minus;
      int unsigned k_plus;
      int unsigned k_minus;
      int unsigned l_tb;
      int unsigned f;
      int unsigned k_first;
      longint total;
      longint a;
      d = '0;
      random_common(d);
      d.opcode = 8'($urandom_range(1));
      l_tb = l_tb_choice[$urandom_range(3)];
      c = ($urandom_range(3) == 0) ? 1 : $urandom_range(16, 2);
      if (c == 1) begin
        k_plus  = random_k(40, ($urandom_range(3) == 0) ? 6144 : 512);
        c_minus = 0;
        k_minus = random_k(40, 6144);
      end else begin
        k_plus  = random_k(3104, 6144);
        c_minus = $urandom_range(c);
        k_minus = (c_minus == c) ? k_plus : random_k(40, k_plus);
        if (c_minus == c) k_plus = random_k(40, 6144);
      end
      k_first = (c_minus > 0) ? k_minus : k_plus;
      f = $urandom_range(63);
      if (k_first <= f + ((c > 1) ? 24 : 0)) continue;
      total = longint'(c - c_minus) * k_plus + longint'(c_minus) * k_minus;
      a = total - l_tb - ((c > 1) ? 24 * c : 0) - f;
      if (a < 1) continue;
      if (c > 1 && a + l_tb <= 6144) continue;
      d.tb_size = 32'(a);
      d.tb_crc_len = 8'(l_tb);
      d.c = 8'(c);
      d.c_minus = 8'(c_minus);
      d.filler = 8'(f);
      d.k_plus = 16'(k_plus);
      d.k_minus = 16'(k_minus);
      random_qpp(k_plus, d.f1_plus, d.f2_plus);
      random_qpp(k_minus, d.f1_minus, d.f2_minus);
      d.e_switch = 8'($urandom_range(c + 1));
      d.flags = {5'($urandom()), 2'($urandom_range((c > 1 || l_tb == 24) ? 2 : 0)), 1'($urandom())};
      if (d.flags[2:1] == 2'd0 && $urandom_range(1)) d.flags[2:1] = 2'd2;
      return d;
    end
  endfunction

  static function kfec_pkg::kfec_desc_t random_conv();
    kfec_pkg::kfec_desc_t d = '0;
    int unsigned k = $urandom_range(512, 16);
    int unsigned l_tb = $urandom_range((k - 1 < 24) ? k - 1 : 24);
    random_common(d);
    d.opcode = 8'(2 + $urandom_range(1));
    d.tb_size = 32'(k - l_tb);
    d.tb_crc_len = 8'(l_tb);
    d.c = 8'd1;
    d.k_plus = 16'(k);
    d.k_minus = 16'($urandom());
    d.f1_plus = 16'($urandom());
    d.f2_plus = 16'($urandom());
    d.e_switch = 8'($urandom_range(2));
    d.flags = {5'($urandom()), 2'($urandom()), (d.opcode == 8'd3) ? 1'($urandom()) : 1'b0};
    d.max_iter = 8'($urandom());
    d.rv = 8'($urandom());
    return d;
  endfunction

  // One field changed to a value that is often, not always, out of range.
  static function kfec_pkg::kfec_desc_t mutate(kfec_pkg::kfec_desc_t d);
    case ($urandom_range(
        19
    ))
      // opcode 4 needs a code table, which the LDPC cases place
      0: begin
        d.opcode = 8'($urandom_range(5));
        if (d.opcode == 8'd4) d.opcode = 8'd5;
      end
      1: d.tb_size = ($urandom_range(1)) ? 32'd0 : d.tb_size + 32'($urandom_range(2)) - 32'd1;
      2: d.tb_crc_len = 8'($urandom_range(26));
      3: d.cols = 8'($urandom_range(34));
      4: d.e0 = ($urandom_range(1)) ? 16'd0 : 16'(24575 + $urandom_range(2));
      5: d.e1 = ($urandom_range(1)) ? 16'd0 : 16'(24575 + $urandom_range(2));
      6: d.c = 8'($urandom_range(18));
      7: d.c_minus = d.c + 8'($urandom_range(1));
      8: d.filler = 8'($urandom_range(66));
      9: d.rv = 8'($urandom_range(5));
      10: d.k_plus = d.k_plus + 16'($urandom_range(8)) - 16'd4;
      11: d.k_minus = d.k_minus + 16'($urandom_range(8)) - 16'd4;
      12: d.f1_plus = 16'($urandom_range(int'(d.k_plus) + 1));
      13: d.f2_plus = 16'($urandom_range(int'(d.k_plus) + 1));
      14: d.f1_minus = 16'($urandom_range(int'(d.k_minus) + 1));
      15: d.f2_minus = 16'($urandom_range(int'(d.k_minus) + 1));
      16: d.max_iter = 8'($urandom_range(9));
      17: d.flags = 8'($urandom());
      18: d.e_switch = 8'($urandom_range(20));
      default: d.tb_size = d.tb_size ^ (32'd1 << $urandom_range(31));
    endcase
    return d;
  endfunction

  // DIRECTED CASES
  // Each check of the specification list fails once, next to a passing neighbour.
  static function kfec_pkg::kfec_desc_t base_turbo_single();
    kfec_pkg::kfec_desc_t d = '0;
    d.opcode = 8'd0;
    d.flags = 8'b0000_0010;  // CRC early termination
    d.max_iter = 8'd8;
    d.sw_tag = 32'h1234_5678;
    d.tb_size = 32'd1000;
    d.tb_crc_poly = 24'h864CFB;
    d.tb_crc_len = 8'd24;
    d.c = 8'd1;
    d.filler = 8'd0;
    d.k_plus = 16'd1024;
    d.f1_plus = 16'd31;
    d.f2_plus = 16'd64;
    d.k_minus = 16'd3;  // unused with C- = 0
    d.e0 = 16'd3000;
    d.e1 = 16'd3100;
    d.e_switch = 8'd0;
    d.rv = 8'd0;
    d.cols = 8'd8;
    d.input_addr = 64'h0000_0001_0000_0003;
    d.output_addr = 64'h0000_0002_0000_0000;
    d.harq_addr = 64'h0000_0003_0000_0000;
    return d;
  endfunction

  // C = 3, C- = 1: K- = 6080, two K+ = 6144; A + L_tb + 72 + F = 18368.
  static function kfec_pkg::kfec_desc_t base_turbo_multi();
    kfec_pkg::kfec_desc_t d = base_turbo_single();
    d.opcode = 8'd1;
    d.c = 8'd3;
    d.c_minus = 8'd1;
    d.k_plus = 16'd6144;
    d.f1_plus = 16'd263;
    d.f2_plus = 16'd480;
    d.k_minus = 16'd6080;
    d.f1_minus = 16'd59;
    d.f2_minus = 16'd610;
    d.filler = 8'd8;
    d.tb_crc_len = 8'd24;
    d.tb_size = 32'd18368 - 32'd72 - 32'd8 - 32'd24;
    d.e_switch = 8'd2;
    return d;
  endfunction

  static function kfec_pkg::kfec_desc_t base_conv();
    kfec_pkg::kfec_desc_t d = base_turbo_single();
    d.opcode      = 8'd2;
    d.flags       = 8'd0;
    d.tb_size     = 8'd27;
    d.tb_crc_len  = 8'd16;
    d.tb_crc_poly = 24'h001021;
    d.k_plus      = 16'd43;
    d.f1_plus     = 16'd0;
    d.f2_plus     = 16'd0;
    d.max_iter    = 8'd0;  // not used by a convolutional job
    d.rv          = 8'd9;  // not used by a convolutional job
    return d;
  endfunction

  static function void add(ref case_t cases[$], input string name, input kfec_pkg::kfec_desc_t d,
                           input bit ok);
    case_t entry;
    entry.name = name;
    entry.desc = d;
    entry.ok   = ok;
    cases.push_back(entry);
  endfunction

  static function void directed(ref case_t cases[$]);
    kfec_pkg::kfec_desc_t d;

    // baselines
    add(cases, "turbo decode, one block", base_turbo_single(), 1);
    add(cases, "turbo encode, three blocks", base_turbo_multi(), 1);
    add(cases, "convolutional decode, K = 43", base_conv(), 1);
    d = base_conv();
    d.opcode = 8'd3;
    d.flags = 8'd1;
    add(cases, "convolutional encode ignores combine", d, 1);

    // every opcode
    d = base_turbo_single();
    d.opcode = 8'd4;
    add(cases, "opcode 4", d, 0);
    d = base_conv();
    d.opcode = 8'd3;
    add(cases, "opcode 3", d, 1);
    d = base_conv();
    d.tb_size = 32'd0;
    d.tb_crc_len = 8'd24;
    d.k_plus = 16'd24;
    add(cases, "A = 0", d, 0);
    d = base_conv();
    d.tb_size = 32'd1;
    d.tb_crc_len = 8'd15;
    d.k_plus = 16'd16;
    add(cases, "A = 1", d, 1);
    d = base_conv();
    d.tb_crc_len = 8'd25;
    d.tb_size = 32'd18;
    add(cases, "L_tb = 25", d, 0);
    d = base_conv();
    d.tb_crc_len = 8'd24;
    d.tb_size = 32'd19;
    add(cases, "L_tb = 24", d, 1);
    d = base_turbo_single();
    d.cols = 8'd0;
    add(cases, "cols = 0", d, 0);
    d = base_turbo_single();
    d.cols = 8'd1;
    add(cases, "cols = 1", d, 1);
    d = base_turbo_single();
    d.cols = 8'd33;
    add(cases, "cols = 33", d, 0);
    d = base_turbo_single();
    d.cols = 8'd32;
    add(cases, "cols = 32", d, 1);
    d = base_turbo_multi();
    d.e0 = 16'd0;
    add(cases, "e0 = 0 in use", d, 0);
    d = base_turbo_single();
    d.e0 = 16'd0;
    add(cases, "e0 = 0 unused (e_switch = 0)", d, 1);
    d = base_turbo_multi();
    d.e0 = 16'd24577;
    add(cases, "e0 = E_MAX + 1", d, 0);
    d = base_turbo_multi();
    d.e0 = 16'd24576;
    add(cases, "e0 = E_MAX", d, 1);
    d = base_turbo_multi();
    d.e1 = 16'd0;
    add(cases, "e1 = 0 in use", d, 0);
    d = base_turbo_multi();
    d.e1 = 16'd0;
    d.e_switch = 8'd3;
    add(cases, "e1 = 0 unused (e_switch = C)", d, 1);
    d = base_turbo_multi();
    d.e1 = 16'd24577;
    d.e_switch = 8'd200;
    add(cases, "e1 unused (e_switch beyond C)", d, 1);
    d = base_turbo_multi();
    d.e1 = 16'd24577;
    add(cases, "e1 = E_MAX + 1", d, 0);

    // turbo limits
    d   = base_turbo_single();
    d.c = 8'd0;
    add(cases, "C = 0", d, 0);
    d = base_turbo_multi();
    d.c = 8'd17;
    d.c_minus = 8'd15;
    d.k_minus = 16'd40;
    d.f1_minus = 16'd3;
    d.f2_minus = 16'd10;
    d.tb_size = 32'(2 * 6144 + 15 * 40 - 17 * 24 - 8 - 24);
    add(cases, "C = 17", d, 0);
    d.c = 8'd16;
    d.c_minus = 8'd14;
    d.tb_size = 32'(2 * 6144 + 14 * 40 - 16 * 24 - 8 - 24);
    add(cases, "C = 16", d, 1);
    d = base_turbo_multi();
    d.c_minus = 8'd4;
    add(cases, "C- > C", d, 0);
    d = base_turbo_multi();
    d.c_minus = 8'd3;
    d.k_plus = 16'd7;
    d.tb_size = 32'(3 * 6080 - 72 - 8 - 24);
    add(cases, "C- = C with K+ unused", d, 1);
    d = base_turbo_single();
    d.filler = 8'd64;
    d.tb_size = 32'd936;
    add(cases, "F = 64", d, 0);
    d = base_turbo_single();
    d.filler = 8'd63;
    d.tb_size = 32'd937;
    add(cases, "F = 63", d, 1);
    d = base_turbo_single();
    d.rv = 8'd4;
    add(cases, "rv = 4", d, 0);
    d = base_turbo_single();
    d.rv = 8'd3;
    add(cases, "rv = 3", d, 1);

    // K and QPP
    d = base_turbo_single();
    d.k_plus = 16'd1028;
    d.tb_size = 32'd1004;
    add(cases, "K+ not a multiple of 8", d, 0);
    d = base_turbo_single();
    d.k_plus = 16'd32;
    d.tb_size = 32'd8;
    d.f1_plus = 16'd3;
    d.f2_plus = 16'd4;
    add(cases, "K+ = 32", d, 0);
    d = base_turbo_single();
    d.k_plus = 16'd40;
    d.tb_size = 32'd16;
    d.f1_plus = 16'd3;
    d.f2_plus = 16'd10;
    add(cases, "K+ = 40", d, 1);
    d = base_turbo_single();
    d.k_plus = 16'd6152;
    d.tb_size = 32'd6128;
    add(cases, "K+ = 6152", d, 0);
    d = base_turbo_single();
    d.k_plus = 16'd6144;
    d.tb_size = 32'd6120;
    d.f1_plus = 16'd263;
    d.f2_plus = 16'd480;
    add(cases, "K+ = 6144", d, 1);
    d = base_turbo_single();
    d.f1_plus = 16'd32;
    add(cases, "f1 even", d, 0);
    d = base_turbo_single();
    d.f2_plus = 16'd63;
    add(cases, "f2 odd", d, 0);
    d = base_turbo_single();
    d.f1_plus = 16'd1025;
    add(cases, "f1 = K + 1", d, 0);
    d = base_turbo_single();
    d.f1_plus = 16'd1023;
    add(cases, "f1 = K - 1", d, 1);
    d = base_turbo_single();
    d.f2_plus = 16'd1024;
    add(cases, "f2 = K", d, 0);
    d = base_turbo_single();
    d.f2_plus = 16'd1022;
    add(cases, "f2 = K - 2", d, 1);
    d = base_turbo_multi();
    d.f2_minus = 16'd611;
    add(cases, "f2- odd in use", d, 0);
    d = base_turbo_single();
    d.f2_minus = 16'd611;
    add(cases, "f2- odd unused", d, 1);
    d = base_turbo_multi();
    d.k_minus = 16'd6076;
    d.tb_size = d.tb_size - 32'd4;
    add(cases, "K- not a multiple of 8", d, 0);

    // sizes
    d = base_turbo_single();
    d.tb_size = 32'd1001;
    add(cases, "sizes do not add up", d, 0);
    d = base_turbo_multi();
    d.tb_size = d.tb_size - 32'd1;
    add(cases, "multi-block sizes do not add up", d, 0);

    // block 0 too small for its filler and CRC, and two blocks for a short TB
    d = base_turbo_single();
    d.c = 8'd2;
    d.k_plus = 16'd40;
    d.f1_plus = 16'd3;
    d.f2_plus = 16'd10;
    d.tb_size = 32'd8;
    d.tb_crc_len = 8'd0;
    d.filler = 8'd24;
    d.flags = 8'd0;
    d.e_switch = 8'd0;
    add(cases, "two 40-bit blocks, A = 8, F = 24", d, 0);
    d = base_turbo_single();
    d.c = 8'd2;
    d.k_plus = 16'd3104;
    d.f1_plus = 16'd3;
    d.f2_plus = 16'd10;
    d.tb_size = 32'd6160;
    d.tb_crc_len = 8'd0;
    d.filler = 8'd0;
    d.flags = 8'd0;
    add(cases, "two 3104-bit blocks, A = 6160", d, 1);
    d = base_turbo_single();
    d.c = 8'd2;
    d.k_plus = 16'd3096;
    d.f1_plus = 16'd3;
    d.f2_plus = 16'd10;
    d.tb_size = 32'd6120;
    d.tb_crc_len = 8'd24;
    d.filler = 8'd0;
    d.flags = 8'd0;
    add(cases, "C = 2 with A + L_tb = 6144", d, 0);
    d.k_plus = 16'd3104;
    d.tb_size = 32'd6120;
    d.filler = 8'd16;
    d.tb_crc_len = 8'd24;
    add(cases, "C = 2 with A + L_tb = 6144 and filler", d, 0);
    d.tb_size = 32'd6121;
    d.filler = 8'd15;
    d.tb_crc_len = 8'd24;
    add(cases, "C = 2 with A + L_tb = 6145", d, 1);
    d = base_turbo_multi();
    d.c_minus = 8'd1;
    d.k_minus = 16'd40;
    d.f1_minus = 16'd3;
    d.f2_minus = 16'd10;
    d.filler = 8'd16;
    d.tb_size = 32'(2 * 6144 + 40 - 72 - 16 - 24);
    add(cases, "first block K- = 40 equal to F + L_cb", d, 0);
    d.filler  = 8'd15;
    d.tb_size = d.tb_size + 32'd1;
    add(cases, "first block K- = 40 above F + L_cb", d, 1);
    d = base_turbo_single();
    d.k_plus = 16'd64;
    d.f1_plus = 16'd7;
    d.f2_plus = 16'd16;
    d.filler = 8'd63;
    d.tb_size = 32'd1;
    d.tb_crc_len = 8'd0;
    d.flags = 8'd0;
    add(cases, "K+ = 64 above F = 63", d, 1);
    d = base_turbo_single();
    d.k_plus = 16'd64;
    d.f1_plus = 16'd7;
    d.f2_plus = 16'd16;
    d.filler = 8'd64;
    d.tb_size = 32'd0;
    d.tb_crc_len = 8'd0;
    d.flags = 8'd0;
    add(cases, "K+ = 64, F = 64, A = 0", d, 0);

    // turbo decode only
    d = base_turbo_single();
    d.max_iter = 8'd0;
    add(cases, "max_iter = 0", d, 0);
    d = base_turbo_single();
    d.max_iter = 8'd1;
    add(cases, "max_iter = 1", d, 1);
    d = base_turbo_single();
    d.max_iter = 8'd9;
    add(cases, "max_iter = 9", d, 0);
    d = base_turbo_single();
    d.max_iter = 8'd9;
    d.opcode = 8'd1;
    add(cases, "max_iter = 9 on encode", d, 1);
    d = base_turbo_single();
    d.flags = 8'b0000_0110;
    add(cases, "early termination mode 3", d, 0);
    d = base_turbo_single();
    d.flags = 8'b0000_0100;
    add(cases, "early termination mode 2", d, 1);

    // CRC early termination needs a 24-bit CRC
    d = base_turbo_single();
    d.tb_crc_len = 8'd0;
    d.tb_size = 32'd1024;
    add(cases, "CRC stop with C = 1, L_tb = 0", d, 0);
    d = base_turbo_single();
    d.tb_crc_len = 8'd8;
    d.tb_size = 32'd1016;
    add(cases, "CRC stop with C = 1, L_tb = 8", d, 0);
    d = base_turbo_single();
    d.tb_crc_len = 8'd8;
    d.tb_size = 32'd1016;
    d.flags = 8'b0000_0100;
    add(cases, "L_tb = 8 with unchanged-decision stop", d, 1);
    d = base_turbo_single();
    add(cases, "CRC stop with C = 1, L_tb = 24", d, 1);
    d = base_turbo_multi();
    d.opcode = 8'd0;
    d.tb_crc_len = 8'd0;
    d.tb_size = d.tb_size + 32'd24;
    add(cases, "CRC stop with C = 3, L_tb = 0", d, 1);
    d = base_turbo_single();
    d.tb_crc_len = 8'd0;
    d.tb_size = 32'd1024;
    d.opcode = 8'd1;
    add(cases, "CRC stop flag ignored on encode", d, 1);

    // convolutional
    d   = base_conv();
    d.c = 8'd2;
    add(cases, "convolutional C = 2", d, 0);
    d = base_conv();
    d.c_minus = 8'd1;
    add(cases, "convolutional C- = 1", d, 0);
    d = base_conv();
    d.filler = 8'd1;
    add(cases, "convolutional F = 1", d, 0);
    d = base_conv();
    d.k_plus = 16'd44;
    add(cases, "convolutional K+ not A + L_tb", d, 0);
    d = base_conv();
    d.tb_size = 32'd1;
    d.tb_crc_len = 8'd14;
    d.k_plus = 16'd15;
    add(cases, "convolutional K = 15", d, 0);
    d = base_conv();
    d.tb_size = 32'd488;
    d.tb_crc_len = 8'd24;
    d.k_plus = 16'd512;
    add(cases, "convolutional K = 512", d, 1);
    d = base_conv();
    d.tb_size = 32'd489;
    d.tb_crc_len = 8'd24;
    d.k_plus = 16'd513;
    add(cases, "convolutional K = 513", d, 0);
    d = base_conv();
    d.flags = 8'd1;
    add(cases, "convolutional decode with combine", d, 0);
    d = base_turbo_single();
    d.flags = 8'b0000_0011;
    add(cases, "turbo decode with combine", d, 1);

    // a convolutional block need not be a multiple of 8
    d = base_conv();
    add(cases, "convolutional K = 43 (27 bits and CRC16)", d, 1);
    d = base_conv();
    d.opcode = 8'd0;
    d.f1_plus = 16'd3;
    d.f2_plus = 16'd10;
    d.max_iter = 8'd4;
    d.rv = 8'd0;
    add(cases, "turbo K = 43", d, 0);
  endfunction

endclass
