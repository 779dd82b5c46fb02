// Directed and random traffic on one kfec_ram_2p, checked against a golden array.
module ram_2p_harness #(
    parameter int unsigned DEPTH        = 64,
    parameter int unsigned WIDTH        = 8,
    parameter int unsigned INSTANCE     = 0,
    parameter bit          EXPECT_MACRO = 1'b0,
    parameter int unsigned EXPECT_DEPTH = 0,     // macro words
    parameter int unsigned EXPECT_WIDTH = 0,     // macro bits
    parameter int unsigned EXPECT_COUNT = 1,     // macros
    parameter int unsigned GATE_WORDS   = 0,     // words per clock gate, 0 for the default
    parameter int unsigned EXPECT_GATE  = 1      // words per clock gate that the flops use
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic [ WIDTH-1:0] wr_mask;

  // The two branches share a name, so that one hierarchical path reaches the RAM.
  if (GATE_WORDS == 0) begin : g_dut
    kfec_ram_2p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(rd_data),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_data),
        .wr_mask_i(wr_mask)
    );
  end else begin : g_dut
    kfec_ram_2p #(
        .DEPTH     (DEPTH),
        .WIDTH     (WIDTH),
        .GATE_WORDS(GATE_WORDS)
    ) u_dut (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(rd_data),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_data),
        .wr_mask_i(wr_mask)
    );
  end

  // GATED CLOCK PULSES
  // The rising edge that takes a write of a flop array must pulse the word clock of the
  // written group, and no other. Pulses are gathered per group and compared at the falling
  // edge with the write seen at the rising edge.
  localparam int unsigned GATE_COUNT = (DEPTH + EXPECT_GATE - 1) / EXPECT_GATE;

  int unsigned                  gate_pulses;
  int unsigned                  writes_issued;
  logic        [GATE_COUNT-1:0] group_pulsed;
  logic        [GATE_COUNT-1:0] group_written;

  if (!EXPECT_MACRO) begin : g_pulses
    for (genvar group = 0; group < GATE_COUNT; group++) begin : g_group
      always @(posedge g_dut.u_dut.g_flop.gate_clk[group]) begin
        group_pulsed[group] = 1'b1;
        gate_pulses++;
      end
    end

    always @(posedge clk_i) begin
      group_written = '0;
      if (wr_en) group_written[32'(wr_addr)/EXPECT_GATE] = 1'b1;
    end

    always @(negedge clk_i) begin
      if (group_pulsed != group_written) begin
        errors_o++;
        if (errors_o <= 10) begin
          $display("%m: word clocks pulsed %h for a write to %h at %0t", group_pulsed,
                   group_written, $time);
        end
      end
      group_pulsed = '0;
    end
  end

  // STIMULUS SETTINGS
  int unsigned             seed;
  int unsigned             cycles;
  int unsigned             read_pct;
  int unsigned             write_pct;
  string                   mask_mode;
  bit                      fill;
  bit                      directed;
  bit                      collide;

  // GOLDEN ARRAY
  logic        [WIDTH-1:0] golden        [DEPTH];
  logic        [WIDTH-1:0] golden_known  [DEPTH];
  logic        [WIDTH-1:0] expect_data;
  logic        [WIDTH-1:0] expect_known;
  int unsigned             reads_checked;
  int unsigned             bits_checked;
  int unsigned             rng_state;

  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int unsigned chunk = 0; chunk < (WIDTH + 31) / 32; chunk++) begin
      word = WIDTH'({word, next_random()});
    end
    return word;
  endfunction

  function automatic logic [WIDTH-1:0] random_mask();
    case (mask_mode)
      "full":  return '1;
      "bit":   return WIDTH'(1) << (next_random() % WIDTH);
      default: return random_word();
    endcase
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    return ADDR_W'(next_random() % DEPTH);
  endfunction

  task automatic check_output();
    if (expect_known != '0) bits_checked += $countones(expect_known);
    if (((rd_data ^ expect_data) & expect_known) != '0) begin
      errors_o++;
      if (errors_o <= 10) begin
        $display("%m: read data %h, expected %h on bits %h at %0t", rd_data, expect_data,
                 expect_known, $time);
      end
    end
  endtask

  task automatic issue_write(logic [ADDR_W-1:0] addr, logic [WIDTH-1:0] data,
                             logic [WIDTH-1:0] mask);
    wr_en = 1'b1;
    wr_addr = addr;
    wr_data = data;
    wr_mask = mask;
    golden[addr] = (golden[addr] & ~mask) | (data & mask);
    golden_known[addr] |= mask;
    writes_issued++;
  endtask

  // A read issued before a write in the same cycle expects the word before that write.
  task automatic issue_read(logic [ADDR_W-1:0] addr);
    rd_en = 1'b1;
    rd_addr = addr;
    expect_data = golden[addr];
    expect_known = golden_known[addr];
    reads_checked++;
  endtask

  // Idle ports carry random addresses and data, which must have no effect.
  task automatic idle_ports();
    rd_en   = 1'b0;
    rd_addr = random_addr();
    wr_en   = 1'b0;
    wr_addr = random_addr();
    wr_data = random_word();
    wr_mask = random_word();
  endtask

  // Ends a cycle at the falling edge, checks the read data and idles the ports.
  task automatic next_cycle();
    @(negedge clk_i);
    check_output();
    idle_ports();
  endtask

  // DIRECTED SEQUENCES
  // Every word is written in turn with a full mask while the word before it is read, so
  // that consecutive writes cross every group boundary. Then the two words at each boundary
  // get partial masks back to back, and are read back.
  task automatic boundary_writes();
    for (int unsigned word = 0; word < DEPTH; word++) begin
      if (word > 0) issue_read(ADDR_W'(word - 1));
      issue_write(ADDR_W'(word), random_word(), '1);
      next_cycle();
    end
    for (int unsigned word = EXPECT_GATE; word < DEPTH; word += EXPECT_GATE) begin
      issue_write(ADDR_W'(word - 1), random_word(), random_word());
      next_cycle();
      issue_write(ADDR_W'(word), random_word(), random_word());
      issue_read(ADDR_W'(word - 1));
      next_cycle();
      issue_read(ADDR_W'(word));
      next_cycle();
    end
  endtask

  // Four writes in a row to one word, each with its own mask, then a read of the word and
  // of its neighbours. With collide set, the word is also read in each of those cycles.
  task automatic repeated_writes(int unsigned word);
    for (int unsigned count = 0; count < 4; count++) begin
      if (collide) issue_read(ADDR_W'(word));
      issue_write(ADDR_W'(word), random_word(), random_mask());
      next_cycle();
    end
    issue_read(ADDR_W'(word));
    next_cycle();
    if (word > 0) begin
      issue_read(ADDR_W'(word - 1));
      next_cycle();
    end
    if (word + 1 < DEPTH) begin
      issue_read(ADDR_W'(word + 1));
      next_cycle();
    end
  endtask

  // A read of a word in the cycle that writes another word of the same group, whose clock
  // then runs, or the word itself when collide is set.
  task automatic group_neighbour_reads();
    for (int unsigned count = 0; count < 4 * DEPTH; count++) begin
      int unsigned write_word = next_random() % DEPTH;
      int unsigned read_word = write_word - write_word % EXPECT_GATE + next_random() % EXPECT_GATE;
      if (read_word < DEPTH && (read_word != write_word || collide)) begin
        issue_read(ADDR_W'(read_word));
      end
      issue_write(ADDR_W'(write_word), random_word(), random_mask());
      next_cycle();
    end
  endtask

  task automatic directed_sequences();
    int unsigned words[$] = '{0, DEPTH - 1, DEPTH / 2};
    if (EXPECT_GATE < DEPTH) words.push_back(EXPECT_GATE - 1);
    if (EXPECT_GATE < DEPTH) words.push_back(EXPECT_GATE);
    if (!EXPECT_MACRO) boundary_writes();
    foreach (words[index]) repeated_writes(words[index]);
    if (!EXPECT_MACRO && DEPTH > 1) group_neighbour_reads();
  endtask

  // TRAFFIC
  initial begin
    done_o = 1'b0;
    errors_o = 0;
    reads_checked = 0;
    bits_checked = 0;
    expect_known = '0;
    expect_data = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 10000;
    if (!$value$plusargs("read_pct=%d", read_pct)) read_pct = 50;
    if (!$value$plusargs("write_pct=%d", write_pct)) write_pct = 50;
    if (!$value$plusargs("mask=%s", mask_mode)) mask_mode = "random";
    fill = $test$plusargs("fill");
    directed = $test$plusargs("directed");

    // The read data of a flop array in a cycle that writes the same word is the word before
    // the write. A macro leaves it undefined.
    collide = $test$plusargs("collide") && !EXPECT_MACRO;
    if (collide) g_dut.u_dut.u_ram_checker.collision_waived = 1'b1;
    gate_pulses = 0;
    writes_issued = 0;
    group_pulsed = '0;
    group_written = '0;
    rng_state = seed * 32'h9E37_79B9 + INSTANCE * 32'h85EB_CA6B + 1;
    for (int unsigned addr = 0; addr < DEPTH; addr++) golden_known[addr] = '0;

    // MAPPING
    if (g_dut.u_dut.USE_MACRO != EXPECT_MACRO || (EXPECT_MACRO && (g_dut.u_dut.MACRO_DEPTH !=
        EXPECT_DEPTH || g_dut.u_dut.MACRO_WIDTH != EXPECT_WIDTH ||
        g_dut.u_dut.MACRO_COUNT != EXPECT_COUNT))) begin
      errors_o++;
      $display("%m: %0dx%0d mapped to macro %0d, %0dx%0d, %0d macros; expected %0d, %0dx%0d, %0d",
               DEPTH, WIDTH, g_dut.u_dut.USE_MACRO, g_dut.u_dut.MACRO_DEPTH,
               g_dut.u_dut.MACRO_WIDTH, g_dut.u_dut.MACRO_COUNT, EXPECT_MACRO, EXPECT_DEPTH,
               EXPECT_WIDTH, EXPECT_COUNT);
    end
    if (!EXPECT_MACRO && (g_dut.u_dut.GATE_WORDS != EXPECT_GATE ||
        g_dut.u_dut.GATE_COUNT != GATE_COUNT)) begin
      errors_o++;
      $display("%m: %0dx%0d has %0d clock gates of %0d words; expected %0d of %0d", DEPTH, WIDTH,
               g_dut.u_dut.GATE_COUNT, g_dut.u_dut.GATE_WORDS, GATE_COUNT, EXPECT_GATE);
    end

    idle_ports();
    @(negedge clk_i);

    if (fill) begin
      for (int unsigned addr = 0; addr < DEPTH; addr++) begin
        idle_ports();
        issue_write(ADDR_W'(addr), random_word(), '1);
        @(negedge clk_i);
      end
    end

    if (directed) directed_sequences();

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      logic [ADDR_W-1:0] read_addr;
      logic [ADDR_W-1:0] write_addr;
      check_output();
      idle_ports();
      read_addr  = random_addr();
      write_addr = random_addr();
      if (next_random() % 100 < read_pct) issue_read(read_addr);
      if (next_random() % 100 < write_pct) begin
        if (rd_en && write_addr == read_addr && !collide) begin
          write_addr = ADDR_W'((32'(write_addr) + 1) % DEPTH);
        end
        issue_write(write_addr, random_word(), random_mask());
      end
      @(negedge clk_i);
    end

    // The last read data must hold while both ports stay idle.
    for (int unsigned cycle = 0; cycle < 20; cycle++) begin
      check_output();
      idle_ports();
      @(negedge clk_i);
    end

    if (!EXPECT_MACRO && gate_pulses != writes_issued) begin
      errors_o++;
      $display("%m: %0d word clock pulses for %0d writes", gate_pulses, writes_issued);
    end

    $display(
        "%m: %0dx%0d, %0d reads, %0d bit checks, %0d writes, %0d word clock pulses, %0d errors",
        DEPTH, WIDTH, reads_checked, bits_checked, writes_issued, gate_pulses, errors_o);
    if (bits_checked == 0) begin
      errors_o++;
      $display("%m: no read data was checked");
    end
    done_o = 1'b1;
  end

endmodule
