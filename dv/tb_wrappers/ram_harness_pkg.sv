// Golden array, stimulus settings and random words shared by the RAM harnesses.
package ram_harness_pkg;

  // Mapping that a wrapper picked, or the one a harness expects
  typedef struct {
    bit          use_macro;
    int unsigned macro_depth;
    int unsigned macro_width;
    int unsigned fold;
    int unsigned macro_count;
    int unsigned gate_words;
    int unsigned gate_count;
  } ram_mapping_t;

  class ram_golden #(
      int unsigned DEPTH = 64,
      int unsigned WIDTH = 8
  );
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

    typedef logic [WIDTH-1:0] word_t;
    typedef logic [ADDR_W-1:0] addr_t;

    string        name;  // harness path for messages
    int unsigned  errors;
    ram_mapping_t expected;

    // STIMULUS SETTINGS
    int unsigned  seed;
    int unsigned  cycles;
    int unsigned  read_pct;
    string        mask_mode;
    bit           fill;
    bit           directed;

    // GOLDEN ARRAY
    word_t        golden                             [DEPTH];
    word_t        golden_known                       [DEPTH];
    word_t        expect_data;
    word_t        expect_known;
    int unsigned  reads_checked;
    int unsigned  bits_checked;
    int unsigned  writes_issued;
    int unsigned  rng_state;

    function new(string name, int unsigned harness_index);
      this.name = name;
      errors = 0;
      reads_checked = 0;
      bits_checked = 0;
      writes_issued = 0;
      expect_known = '0;
      expect_data = '0;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      if (!$value$plusargs("cycles=%d", cycles)) cycles = 10000;
      if (!$value$plusargs("read_pct=%d", read_pct)) read_pct = 50;
      if (!$value$plusargs("mask=%s", mask_mode)) mask_mode = "random";
      fill = $test$plusargs("fill");
      directed = $test$plusargs("directed");
      rng_state = seed * 32'h9E37_79B9 + harness_index * 32'h85EB_CA6B + 1;
      for (int unsigned addr = 0; addr < DEPTH; addr++) golden_known[addr] = '0;
    endfunction

    // RANDOM STIMULUS
    function int unsigned next_random();
      rng_state ^= rng_state << 13;
      rng_state ^= rng_state >> 17;
      rng_state ^= rng_state << 5;
      return rng_state;
    endfunction

    function word_t random_word();
      word_t word = '0;
      for (int unsigned chunk = 0; chunk < (WIDTH + 31) / 32; chunk++) begin
        word = WIDTH'({word, next_random()});
      end
      return word;
    endfunction

    function word_t random_mask();
      case (mask_mode)
        "full":  return '1;
        "bit":   return WIDTH'(1) << (next_random() % WIDTH);
        default: return random_word();
      endcase
    endfunction

    function addr_t random_addr();
      return ADDR_W'(next_random() % DEPTH);
    endfunction

    // ACCESSES
    function void write(addr_t addr, word_t data, word_t mask);
      golden[addr] = (golden[addr] & ~mask) | (data & mask);
      golden_known[addr] |= mask;
      writes_issued++;
    endfunction

    // The read data that the next check expects
    function void read(addr_t addr);
      expect_data  = golden[addr];
      expect_known = golden_known[addr];
      reads_checked++;
    endfunction

    // Bits never written are not compared.
    function void check(word_t rd_data);
      if (expect_known != '0) bits_checked += $countones(expect_known);
      if (((rd_data ^ expect_data) & expect_known) != '0) begin
        errors++;
        if (errors <= 10) begin
          $display("%s: read data %h, expected %h on bits %h at %0t", name, rd_data, expect_data,
                   expect_known, $time);
        end
      end
    endfunction

    // MAPPING
    function void expect_mapping(bit use_macro, int unsigned macro_depth, int unsigned macro_width,
                                 int unsigned fold, int unsigned macro_count,
                                 int unsigned gate_words);
      expected.use_macro   = use_macro;
      expected.macro_depth = macro_depth;
      expected.macro_width = macro_width;
      expected.fold        = fold;
      expected.macro_count = macro_count;
      expected.gate_words  = gate_words;
      expected.gate_count  = (DEPTH + gate_words - 1) / gate_words;
    endfunction

    // Macro shapes are compared for a macro only, clock gates for a flop array only.
    function void check_mapping(bit use_macro, int unsigned macro_depth, int unsigned macro_width,
                                int unsigned fold, int unsigned macro_count,
                                int unsigned gate_words, int unsigned gate_count);
      if (use_macro != expected.use_macro || (expected.use_macro && (macro_depth !=
          expected.macro_depth || macro_width != expected.macro_width ||
          fold != expected.fold || macro_count != expected.macro_count))) begin
        errors++;
        $display(
            "%s: %0dx%0d mapped to macro %0d, %0dx%0d, fold %0d, %0d macros; expected %0d, %0dx%0d, fold %0d, %0d",
            name, DEPTH, WIDTH, use_macro, macro_depth, macro_width, fold, macro_count,
            expected.use_macro, expected.macro_depth, expected.macro_width, expected.fold,
            expected.macro_count);
      end
      if (!expected.use_macro && (gate_words != expected.gate_words ||
          gate_count != expected.gate_count)) begin
        errors++;
        $display("%s: %0dx%0d has %0d clock gates of %0d words; expected %0d of %0d", name, DEPTH,
                 WIDTH, gate_count, gate_words, expected.gate_count, expected.gate_words);
      end
    endfunction

    // RESULT
    // Every write of a flop array must have pulsed exactly one word clock. The errors of the
    // pulse monitor join the count here.
    function void report(bit flops, int unsigned gate_pulses, int unsigned pulse_errors);
      errors += pulse_errors;
      if (flops && gate_pulses != writes_issued) begin
        errors++;
        $display("%s: %0d word clock pulses for %0d writes", name, gate_pulses, writes_issued);
      end
      $display(
          "%s: %0dx%0d, %0d reads, %0d bit checks, %0d writes, %0d word clock pulses, %0d errors",
          name, DEPTH, WIDTH, reads_checked, bits_checked, writes_issued, gate_pulses, errors);
      if (bits_checked == 0) begin
        errors++;
        $display("%s: no read data was checked", name);
      end
    endfunction
  endclass

endpackage
