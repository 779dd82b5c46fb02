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

  import ram_harness_pkg::*;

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

  // TWO-PORT SETTINGS
  int unsigned write_pct;
  bit          collide;

  // GATED CLOCK PULSES
  int unsigned gate_pulses;
  int unsigned pulse_errors;

  if (!EXPECT_MACRO) begin : g_pulses
    ram_gate_monitor #(
        .DEPTH     (DEPTH),
        .GATE_WORDS(EXPECT_GATE)
    ) u_monitor (
        .clk_i       (clk_i),
        .gate_clk_i  (g_dut.u_dut.g_flop.gate_clk),
        .write_i     (wr_en),
        .write_addr_i(wr_addr),
        .pulses_o    (gate_pulses),
        .errors_o    (pulse_errors)
    );
  end else begin : g_no_pulses
    assign gate_pulses  = 0;
    assign pulse_errors = 0;
  end

  // GOLDEN ARRAY
  ram_golden #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) model;

  // PORTS
  task automatic issue_write(logic [ADDR_W-1:0] addr, logic [WIDTH-1:0] data,
                             logic [WIDTH-1:0] mask);
    wr_en   = 1'b1;
    wr_addr = addr;
    wr_data = data;
    wr_mask = mask;
    model.write(addr, data, mask);
  endtask

  // A read issued before a write in the same cycle expects the word before that write.
  task automatic issue_read(logic [ADDR_W-1:0] addr);
    rd_en   = 1'b1;
    rd_addr = addr;
    model.read(addr);
  endtask

  // Idle ports carry random addresses and data, which must have no effect.
  task automatic idle_ports();
    rd_en   = 1'b0;
    rd_addr = model.random_addr();
    wr_en   = 1'b0;
    wr_addr = model.random_addr();
    wr_data = model.random_word();
    wr_mask = model.random_word();
  endtask

  // Ends a cycle at the falling edge, checks the read data and idles the ports.
  task automatic next_cycle();
    @(negedge clk_i);
    model.check(rd_data);
    idle_ports();
  endtask

  // DIRECTED SEQUENCES
  // Every word is written in turn with a full mask while the word before it is read, so
  // that consecutive writes cross every group boundary. Then the two words at each boundary
  // get partial masks back to back, and are read back.
  task automatic boundary_writes();
    for (int unsigned word = 0; word < DEPTH; word++) begin
      if (word > 0) issue_read(ADDR_W'(word - 1));
      issue_write(ADDR_W'(word), model.random_word(), '1);
      next_cycle();
    end
    for (int unsigned word = EXPECT_GATE; word < DEPTH; word += EXPECT_GATE) begin
      issue_write(ADDR_W'(word - 1), model.random_word(), model.random_word());
      next_cycle();
      issue_write(ADDR_W'(word), model.random_word(), model.random_word());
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
      issue_write(ADDR_W'(word), model.random_word(), model.random_mask());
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
      int unsigned write_word = model.next_random() % DEPTH;
      int unsigned group_start = write_word - write_word % EXPECT_GATE;
      int unsigned read_word = group_start + model.next_random() % EXPECT_GATE;
      if (read_word < DEPTH && (read_word != write_word || collide)) begin
        issue_read(ADDR_W'(read_word));
      end
      issue_write(ADDR_W'(write_word), model.random_word(), model.random_mask());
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
    model = new($sformatf("%m"), INSTANCE);
    if (!$value$plusargs("write_pct=%d", write_pct)) write_pct = 50;

    // The read data of a flop array in a cycle that writes the same word is the word before
    // the write. A macro leaves it undefined.
    collide = $test$plusargs("collide") && !EXPECT_MACRO;
    if (collide) g_dut.u_dut.u_ram_checker.collision_waived = 1'b1;

    // MAPPING
    model.expect_mapping(EXPECT_MACRO, EXPECT_DEPTH, EXPECT_WIDTH, 1, EXPECT_COUNT, EXPECT_GATE);
    model.check_mapping(g_dut.u_dut.USE_MACRO, g_dut.u_dut.MACRO_DEPTH, g_dut.u_dut.MACRO_WIDTH, 1,
                        g_dut.u_dut.MACRO_COUNT, g_dut.u_dut.GATE_WORDS, g_dut.u_dut.GATE_COUNT);

    idle_ports();
    @(negedge clk_i);

    if (model.fill) begin
      for (int unsigned addr = 0; addr < DEPTH; addr++) begin
        idle_ports();
        issue_write(ADDR_W'(addr), model.random_word(), '1);
        @(negedge clk_i);
      end
    end

    if (model.directed) directed_sequences();

    for (int unsigned cycle = 0; cycle < model.cycles; cycle++) begin
      logic [ADDR_W-1:0] read_addr;
      logic [ADDR_W-1:0] write_addr;
      model.check(rd_data);
      idle_ports();
      read_addr  = model.random_addr();
      write_addr = model.random_addr();
      if (model.next_random() % 100 < model.read_pct) issue_read(read_addr);
      if (model.next_random() % 100 < write_pct) begin
        if (rd_en && write_addr == read_addr && !collide) begin
          write_addr = ADDR_W'((32'(write_addr) + 1) % DEPTH);
        end
        issue_write(write_addr, model.random_word(), model.random_mask());
      end
      @(negedge clk_i);
    end

    // The last read data must hold while both ports stay idle.
    for (int unsigned cycle = 0; cycle < 20; cycle++) begin
      model.check(rd_data);
      idle_ports();
      @(negedge clk_i);
    end

    model.report(!EXPECT_MACRO, gate_pulses, pulse_errors);
    errors_o = model.errors;
    done_o   = 1'b1;
  end

endmodule
