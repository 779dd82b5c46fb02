typedef string kfec_ref_strings_t[$];

// LDPC CODE TABLE
// Entries are kept in processing order, block row by block row, as in the table image.
class kfec_ref_ldpc_code;

  localparam int unsigned Z_MIN = 8;
  localparam int unsigned Z_MAX = 96;
  localparam int unsigned NB_MAX = 24;
  localparam int unsigned MB_MIN = 4;
  localparam int unsigned MB_MAX = 12;
  localparam int unsigned KB_MAX = 20;
  localparam int unsigned CIRC_MAX = 96;
  localparam int unsigned WEIGHT_MIN = 2;
  localparam int unsigned WEIGHT_MAX = 20;
  localparam int unsigned HDR_BYTES = 16;

  string name = "";
  int unsigned z;
  int unsigned nb;
  int unsigned mb;
  int unsigned k0[4];
  int unsigned column[$];
  int unsigned shift[$];
  bit last[$];

  function int unsigned kb();
    return nb - mb;
  endfunction

  function int unsigned k();
    return kb() * z;
  endfunction

  function int unsigned n();
    return nb * z;
  endfunction

  function int unsigned count();
    return column.size();
  endfunction

  function void clear();
    column.delete();
    shift.delete();
    last.delete();
  endfunction

  function kfec_ref_ldpc_code copy();
    kfec_ref_ldpc_code other = new();
    other.name = name;
    other.z = z;
    other.nb = nb;
    other.mb = mb;
    other.k0 = k0;
    other.column = column;
    other.shift = shift;
    other.last = last;
    return other;
  endfunction

  // Block row appended after the others, entries in the order given
  function void add_row(kfec_ref_ints_t columns, kfec_ref_ints_t shifts);
    foreach (columns[j]) begin
      column.push_back(columns[j]);
      shift.push_back(shifts[j]);
      last.push_back(j == columns.size() - 1);
    end
  endfunction

  // First entry and weight of every block row, in table order
  function void rows(output kfec_ref_ints_t first, output kfec_ref_ints_t weight);
    int start = 0;
    first.delete();
    weight.delete();
    foreach (column[j]) begin
      if (last[j]) begin
        first.push_back(start);
        weight.push_back(j - start + 1);
        start = j + 1;
      end
    end
  endfunction

  // Default k0 of redundancy version i: i N / 4 rounded down to a multiple of Z
  function void default_k0();
    for (int unsigned i = 0; i < 4; i++) k0[i] = (i * nb / 4) * z;
  endfunction

  // TABLE CHECK
  // The table checks of the descriptor fetch; the empty string for a valid table.
  function string check();
    kfec_ref_ints_t first;
    kfec_ref_ints_t weight;
    bit used[int];
    int unsigned ends = 0;
    if (z < Z_MIN || z > Z_MAX) return $sformatf("Z=%0d out of range", z);
    if (nb > NB_MAX) return $sformatf("nb=%0d above %0d", nb, NB_MAX);
    if (mb < MB_MIN || mb > MB_MAX) return $sformatf("mb=%0d out of range", mb);
    if (nb <= mb || nb - mb > KB_MAX) return $sformatf("kb=%0d out of range", int'(nb) - int'(mb));
    if (count() < 1 || count() > CIRC_MAX) return $sformatf("%0d circulants", count());
    foreach (column[j]) begin
      if (column[j] >= nb) return $sformatf("entry %0d: column %0d >= nb", j, column[j]);
      if (shift[j] >= z) return $sformatf("entry %0d: shift %0d >= Z", j, shift[j]);
      if (last[j]) ends++;
      used[column[j]] = 1'b1;
    end
    if (ends != mb) return $sformatf("%0d block rows, mb=%0d", ends, mb);
    if (!last[count()-1]) return "last entry does not end a block row";
    rows(first, weight);
    foreach (first[i]) begin
      bit seen[int];
      if (weight[i] < WEIGHT_MIN || weight[i] > WEIGHT_MAX) begin
        return $sformatf("block row %0d has %0d circulants", i, weight[i]);
      end
      for (int j = first[i]; j < first[i] + weight[i]; j++) begin
        if (seen.exists(column[j])) return $sformatf("block row %0d has column %0d twice", i, column[j]);
        seen[column[j]] = 1'b1;
      end
    end
    for (int unsigned c = 0; c < nb; c++) begin
      if (!used.exists(c)) return $sformatf("block column %0d unused", c);
    end
    foreach (k0[i]) if (k0[i] >= n()) return $sformatf("k0[%0d]=%0d >= N", i, k0[i]);
    return "";
  endfunction

  // PARITY CHECKS
  // Number of the mb Z checks that the word fails
  function int unsigned failed_checks(const ref bit word[]);
    kfec_ref_ints_t first;
    kfec_ref_ints_t weight;
    int unsigned failed = 0;
    rows(first, weight);
    foreach (first[i]) begin
      for (int unsigned r = 0; r < z; r++) begin
        bit sum = 1'b0;
        for (int j = first[i]; j < first[i] + weight[i]; j++) begin
          sum ^= word[column[j]*z+(r+shift[j])%z];
        end
        if (sum) failed++;
      end
    end
    return failed;
  endfunction

  // Block columns shared by block rows a and b
  function int unsigned shared_columns(int unsigned a, int unsigned b);
    kfec_ref_ints_t first;
    kfec_ref_ints_t weight;
    int unsigned shared = 0;
    rows(first, weight);
    for (int i = first[a]; i < first[a] + weight[a]; i++) begin
      for (int j = first[b]; j < first[b] + weight[b]; j++) begin
        if (column[i] == column[j]) shared++;
      end
    end
    return shared;
  endfunction

  // Layers that read a block column the layer before them writes, the last layer counting
  // as the one before the first
  function int unsigned overlapping_layers();
    int unsigned overlapping = 0;
    for (int unsigned i = 0; i < mb; i++) begin
      if (shared_columns(i, (i + mb - 1) % mb) > 0) overlapping++;
    end
    return overlapping;
  endfunction

  // REORDERING
  // Same code, block rows in the order given and entries of each row rotated by turn
  function kfec_ref_ldpc_code reordered(kfec_ref_ints_t order, int unsigned turn = 0);
    kfec_ref_ldpc_code other = copy();
    kfec_ref_ints_t first;
    kfec_ref_ints_t weight;
    rows(first, weight);
    other.clear();
    foreach (order[i]) begin
      kfec_ref_ints_t columns;
      kfec_ref_ints_t shifts;
      int row = order[i];
      for (int j = 0; j < weight[row]; j++) begin
        int at = first[row] + (j + int'(turn)) % weight[row];
        columns.push_back(column[at]);
        shifts.push_back(shift[at]);
      end
      other.add_row(columns, shifts);
    end
    return other;
  endfunction

  // Block rows and their entries in random order
  function kfec_ref_ldpc_code shuffled();
    kfec_ref_ints_t order;
    kfec_ref_ldpc_code other;
    for (int unsigned i = 0; i < mb; i++) order.push_back(i);
    order.shuffle();
    other = reordered(order, $urandom_range(WEIGHT_MAX - 1, 0));
    other.name = {name, " shuffled"};
    return other;
  endfunction

  // MEMORY IMAGE
  // Reserved bits are written as given, so that a test can show they are ignored.
  function kfec_ref_bytes_t to_bytes(bit garbage = 1'b0);
    kfec_ref_bytes_t bytes;
    bytes.push_back(8'(z));
    bytes.push_back(8'(nb));
    bytes.push_back(8'(mb));
    bytes.push_back(8'(count()));
    for (int i = 0; i < 4; i++) bytes.push_back(garbage ? 8'($urandom()) : 8'h00);
    for (int i = 0; i < 4; i++) begin
      bytes.push_back(k0[i][7:0]);
      bytes.push_back(k0[i][15:8]);
    end
    foreach (column[j]) begin
      bit [15:0] entry = '0;
      if (garbage) entry = 16'($urandom()) & 16'h6080;
      entry[6:0] = shift[j][6:0];
      entry[12:8] = column[j][4:0];
      entry[15] = last[j];
      bytes.push_back(entry[7:0]);
      bytes.push_back(entry[15:8]);
    end
    return bytes;
  endfunction

  // Header and exactly count entries; reserved bits ignored
  static function kfec_ref_ldpc_code from_bytes(kfec_ref_bytes_t bytes);
    kfec_ref_ldpc_code code = new();
    int unsigned circulants;
    code.z  = bytes[0];
    code.nb = bytes[1];
    code.mb = bytes[2];
    circulants = bytes[3];
    for (int i = 0; i < 4; i++) code.k0[i] = {bytes[9+2*i], bytes[8+2*i]};
    for (int unsigned j = 0; j < circulants && HDR_BYTES + 2 * j + 1 < bytes.size(); j++) begin
      bit [15:0] entry = {bytes[HDR_BYTES+2*j+1], bytes[HDR_BYTES+2*j]};
      code.column.push_back(entry[12:8]);
      code.shift.push_back(entry[6:0]);
      code.last.push_back(entry[15]);
    end
    return code;
  endfunction

  function bit same_as(kfec_ref_ldpc_code other);
    return z == other.z && nb == other.nb && mb == other.mb && k0 == other.k0 &&
        column == other.column && shift == other.shift && last == other.last;
  endfunction

  // TEXT FORMAT
  // Words of a line up to a #
  static function kfec_ref_strings_t words(string line);
    kfec_ref_strings_t list;
    string word = "";
    for (int i = 0; i < line.len(); i++) begin
      byte c = line[i];
      if (c == "#") break;
      if (c == " " || c == "\t" || c == "\n" || c == "\r") begin
        if (word.len() > 0) list.push_back(word);
        word = "";
      end else begin
        word = {word, string'(c)};
      end
    end
    if (word.len() > 0) list.push_back(word);
    return list;
  endfunction

  static function bit is_number(string text);
    if (text.len() == 0) return 1'b0;
    for (int i = 0; i < text.len(); i++) if (text[i] < "0" || text[i] > "9") return 1'b0;
    return 1'b1;
  endfunction

  // One line of the test-code text format, already split into words
  protected function bit parse_line(kfec_ref_strings_t list, ref bit have[string]);
    if (list[0] == "z" || list[0] == "nb" || list[0] == "mb") begin
      if (list.size() != 2 || !is_number(list[1])) return 1'b0;
      if (list[0] == "z") z = list[1].atoi();
      else if (list[0] == "nb") nb = list[1].atoi();
      else mb = list[1].atoi();
      have[list[0]] = 1'b1;
      return 1'b1;
    end
    if (list[0] == "k0") begin
      if (list.size() != 5) return 1'b0;
      for (int i = 0; i < 4; i++) begin
        if (!is_number(list[i+1])) return 1'b0;
        k0[i] = list[i+1].atoi();
      end
      have["k0"] = 1'b1;
      return 1'b1;
    end
    if (list[0] == "row") begin
      kfec_ref_ints_t columns;
      kfec_ref_ints_t shifts;
      if (list.size() < 2) return 1'b0;
      for (int i = 1; i < list.size(); i++) begin
        int colon = -1;
        for (int c = 0; c < list[i].len(); c++) if (list[i][c] == ":") colon = c;
        if (colon < 1 || colon == list[i].len() - 1) return 1'b0;
        if (!is_number(list[i].substr(0, colon - 1))) return 1'b0;
        if (!is_number(list[i].substr(colon + 1, list[i].len() - 1))) return 1'b0;
        columns.push_back(list[i].substr(0, colon - 1).atoi());
        shifts.push_back(list[i].substr(colon + 1, list[i].len() - 1).atoi());
      end
      add_row(columns, shifts);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Reads a table in the test-code text format. Every line must parse, and the error says
  // which did not.
  function bit read_file(string path, output string error);
    int fd;
    string line;
    int unsigned line_number = 0;
    bit have[string];
    error = "";
    clear();
    name = path;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      error = {"cannot open ", path};
      return 1'b0;
    end
    while ($fgets(line, fd) > 0) begin
      kfec_ref_strings_t list = words(line);
      line_number++;
      if (list.size() == 0) continue;
      if (!parse_line(list, have)) begin
        error = $sformatf("%s line %0d does not parse: %s", path, line_number, line);
        break;
      end
    end
    if (error == "" &&
        !(have.exists("z") && have.exists("nb") && have.exists("mb") && have.exists("k0"))) begin
      error = $sformatf("%s lacks z, nb, mb or k0", path);
    end
    $fclose(fd);
    return error == "";
  endfunction

  function string to_text();
    string text = $sformatf("z %0d\nnb %0d\nmb %0d\nk0 %0d %0d %0d %0d\n", z, nb, mb, k0[0], k0[1],
                            k0[2], k0[3]);
    string line = "row";
    foreach (column[j]) begin
      line = {line, $sformatf(" %0d:%0d", column[j], shift[j])};
      if (last[j]) begin
        text = {text, line, "\n"};
        line = "row";
      end
    end
    return text;
  endfunction

  function string describe();
    return $sformatf("%s Z=%0d nb=%0d mb=%0d circulants=%0d", name, z, nb, mb, count());
  endfunction

  // RANDOM TABLES
  // Any valid table: weights drawn first, every column placed once, then the rest at random.
  static function kfec_ref_ldpc_code random_valid(int unsigned z, int unsigned nb, int unsigned mb,
                                                  int unsigned weight_max = WEIGHT_MAX);
    kfec_ref_ldpc_code code = new();
    int unsigned cap = (weight_max < nb) ? weight_max : nb;
    int unsigned total;
    int unsigned weight[];
    kfec_ref_ints_t order;
    int unsigned columns_of[][$];
    code.name = "random";
    code.z = z;
    code.nb = nb;
    code.mb = mb;
    weight = new[mb];
    if (cap < (nb + mb - 1) / mb) cap = (nb + mb - 1) / mb;
    if (cap < WEIGHT_MIN) cap = WEIGHT_MIN;

    // WEIGHTS, AT LEAST NB IN ALL AND AT MOST CIRC_MAX
    do begin
      total = 0;
      foreach (weight[i]) begin
        weight[i] = $urandom_range(cap, WEIGHT_MIN);
        total += weight[i];
      end
    end while (total < nb || total > CIRC_MAX);

    // EVERY COLUMN ONCE, THEN RANDOM DISTINCT COLUMNS
    columns_of = new[mb];
    for (int unsigned c = 0; c < nb; c++) order.push_back(c);
    order.shuffle();
    foreach (order[i]) begin
      int unsigned row;
      do row = $urandom_range(mb - 1, 0); while (columns_of[row].size() >= weight[row]);
      columns_of[row].push_back(order[i]);
    end
    for (int unsigned i = 0; i < mb; i++) begin
      while (columns_of[i].size() < weight[i]) begin
        int unsigned c = $urandom_range(nb - 1, 0);
        bit taken = 1'b0;
        foreach (columns_of[i][j]) if (columns_of[i][j] == c) taken = 1'b1;
        if (!taken) columns_of[i].push_back(c);
      end
      columns_of[i].shuffle();
      begin
        kfec_ref_ints_t columns;
        kfec_ref_ints_t shifts;
        foreach (columns_of[i][j]) begin
          columns.push_back(columns_of[i][j]);
          shifts.push_back($urandom_range(z - 1, 0));
        end
        code.add_row(columns, shifts);
      end
    end
    for (int i = 0; i < 4; i++) code.k0[i] = $urandom_range(code.n() - 1, 0);
    return code;
  endfunction

  // A code of the families' shape: a dual-diagonal parity part (first parity column of
  // weight three with shifts x, 0, x, then identities on the diagonal and below it), and
  // info columns at random. The parity part is invertible for every x, so the code encodes.
  static function kfec_ref_ldpc_code random_dual_diagonal(int unsigned z, int unsigned nb,
                                                          int unsigned mb,
                                                          int unsigned weight_max = WEIGHT_MAX);
    kfec_ref_ldpc_code code = new();
    int unsigned kb = nb - mb;
    int unsigned middle = $urandom_range(mb - 2, 1);
    int unsigned x = $urandom_range(z - 1, 1);
    int unsigned info_cap;
    int unsigned info_total;
    int unsigned info_weight[];
    kfec_ref_ints_t order;
    int unsigned columns_of[][$];
    code.name = "dual-diagonal";
    code.z = z;
    code.nb = nb;
    code.mb = mb;
    info_weight = new[mb];
    columns_of = new[mb];
    if (weight_max < (kb + mb - 1) / mb + 3) weight_max = (kb + mb - 1) / mb + 3;

    // INFO WEIGHTS, AT LEAST ONE PER ROW AND KB IN ALL
    do begin
      info_total = 0;
      foreach (info_weight[i]) begin
        int unsigned parity_weight = (i == middle) ? 3 : 2;
        info_cap = weight_max - parity_weight;
        if (info_cap > kb) info_cap = kb;
        info_weight[i] = $urandom_range(info_cap, 1);
        info_total += info_weight[i];
      end
    end while (info_total < kb || info_total + 2 * mb + 1 > CIRC_MAX);

    for (int unsigned c = 0; c < kb; c++) order.push_back(c);
    order.shuffle();
    foreach (order[i]) begin
      int unsigned row;
      do row = $urandom_range(mb - 1, 0); while (columns_of[row].size() >= info_weight[row]);
      columns_of[row].push_back(order[i]);
    end
    for (int unsigned i = 0; i < mb; i++) begin
      kfec_ref_ints_t columns;
      kfec_ref_ints_t shifts;
      while (columns_of[i].size() < info_weight[i]) begin
        int unsigned c = $urandom_range(kb - 1, 0);
        bit taken = 1'b0;
        foreach (columns_of[i][j]) if (columns_of[i][j] == c) taken = 1'b1;
        if (!taken) columns_of[i].push_back(c);
      end
      foreach (columns_of[i][j]) begin
        columns.push_back(columns_of[i][j]);
        shifts.push_back($urandom_range(z - 1, 0));
      end

      // PARITY PART
      if (i == 0 || i == mb - 1) begin
        columns.push_back(kb);
        shifts.push_back(x);
      end else if (i == middle) begin
        columns.push_back(kb);
        shifts.push_back(0);
      end
      if (i > 0) begin
        columns.push_back(kb + i);
        shifts.push_back(0);
      end
      if (i < mb - 1) begin
        columns.push_back(kb + i + 1);
        shifts.push_back(0);
      end
      code.add_row(columns, shifts);
    end
    code.default_k0();
    return code;
  endfunction

  // Random limits: Z, mb and kb drawn, then a dual-diagonal or any valid table
  static function kfec_ref_ldpc_code random_any(bit encodable, int unsigned z = 0);
    int unsigned mb = $urandom_range(MB_MAX, MB_MIN);
    int unsigned kb_cap = NB_MAX - mb;
    int unsigned kb;
    if (kb_cap > KB_MAX) kb_cap = KB_MAX;
    kb = $urandom_range(kb_cap, 1);
    if (z == 0) z = $urandom_range(Z_MAX, Z_MIN);
    if (encodable) return random_dual_diagonal(z, kb + mb, mb, $urandom_range(WEIGHT_MAX, 5));
    return random_valid(z, kb + mb, mb, $urandom_range(WEIGHT_MAX, WEIGHT_MIN));
  endfunction

  // nb = 24 and mb rows of one weight, the columns taken in turn, random shifts: 96
  // circulants at mb = 12 and weight 8, rows of 20 at mb = 4
  static function kfec_ref_ldpc_code at_limits(int unsigned z, int unsigned mb,
                                               int unsigned weight);
    kfec_ref_ldpc_code code = new();
    int unsigned next = 0;
    code.name = $sformatf("limits mb=%0d weight=%0d", mb, weight);
    code.z  = z;
    code.nb = NB_MAX;
    code.mb = mb;
    for (int unsigned i = 0; i < mb; i++) begin
      kfec_ref_ints_t columns;
      kfec_ref_ints_t shifts;
      for (int unsigned j = 0; j < weight; j++) begin
        columns.push_back((next + j) % NB_MAX);
        shifts.push_back($urandom_range(z - 1, 0));
      end
      next = (next + weight) % NB_MAX;
      code.add_row(columns, shifts);
    end
    for (int i = 0; i < 4; i++) code.k0[i] = $urandom_range(code.n() - 1, 0);
    return code;
  endfunction

  // Consecutive layers share no block column, the last and the first included: the even
  // rows use one half of the columns and the odd rows the other, each row with a parity
  // column of its own, so the code still encodes.
  static function kfec_ref_ldpc_code no_overlap(int unsigned z, int unsigned kb_half = 4);
    kfec_ref_ldpc_code code = new();
    int unsigned mb = 4;
    code.name = "no overlap";
    code.z = z;
    code.mb = mb;
    code.nb = 2 * kb_half + mb;
    for (int unsigned i = 0; i < mb; i++) begin
      kfec_ref_ints_t columns;
      kfec_ref_ints_t shifts;
      int unsigned half = i % 2;
      for (int unsigned c = 0; c < kb_half; c++) begin
        if (i < 2 || $urandom_range(1, 0) == 1 || c == 0) begin
          columns.push_back(half * kb_half + c);
          shifts.push_back($urandom_range(z - 1, 0));
        end
      end
      columns.push_back(2 * kb_half + i);
      shifts.push_back($urandom_range(z - 1, 0));
      code.add_row(columns, shifts);
    end
    code.default_k0();
    return code;
  endfunction

endclass
