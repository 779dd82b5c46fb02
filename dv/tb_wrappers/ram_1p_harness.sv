// Directed and random traffic on one kfec_ram_1p, checked against a golden array.
module ram_1p_harness #(
    parameter int unsigned DEPTH        = 64,
    parameter int unsigned WIDTH        = 8,
    parameter int unsigned INSTANCE     = 0,
    parameter bit          EXPECT_MACRO = 1'b0,
    parameter int unsigned EXPECT_DEPTH = 0,     // macro words
    parameter int unsigned EXPECT_WIDTH = 0,     // macro bits
    parameter int unsigned EXPECT_FOLD  = 1,     // words per macro row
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

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wr_data;
  logic [ WIDTH-1:0] wr_mask;
  logic [ WIDTH-1:0] rd_data;

  // The two branches share a name, so that one hierarchical path reaches the RAM.
  if (GATE_WORDS == 0) begin : g_dut
    kfec_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk_i    (clk_i),
        .en_i     (en),
        .we_i     (we),
        .addr_i   (addr),
        .wr_data_i(wr_data),
        .wr_mask_i(wr_mask),
        .rd_data_o(rd_data)
    );
  end else begin : g_dut
    kfec_ram_1p #(
        .DEPTH     (DEPTH),
        .WIDTH     (WIDTH),
        .GATE_WORDS(GATE_WORDS)
    ) u_dut (
        .clk_i    (clk_i),
        .en_i     (en),
        .we_i     (we),
        .addr_i   (addr),
        .wr_data_i(wr_data),
        .wr_mask_i(wr_mask),
        .rd_data_o(rd_data)
    );
  end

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
        .write_i     (en && we),
        .write_addr_i(addr),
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

  // PORT
  task automatic issue_write(logic [ADDR_W-1:0] write_addr, logic [WIDTH-1:0] data,
                             logic [WIDTH-1:0] mask);
    en      = 1'b1;
    we      = 1'b1;
    addr    = write_addr;
    wr_data = data;
    wr_mask = mask;
    model.write(write_addr, data, mask);
  endtask

  task automatic issue_read(logic [ADDR_W-1:0] read_addr);
    en   = 1'b1;
    we   = 1'b0;
    addr = read_addr;
    model.read(read_addr);
  endtask

  // An idle port carries a random address, data and write enable, which must have no effect.
  task automatic idle_port();
    en      = 1'b0;
    we      = 1'(model.next_random());
    addr    = model.random_addr();
    wr_data = model.random_word();
    wr_mask = model.random_word();
  endtask

  // Ends a cycle at the falling edge, checks the read data and idles the port.
  task automatic next_cycle();
    @(negedge clk_i);
    model.check(rd_data);
    idle_port();
  endtask

  // DIRECTED SEQUENCES
  // Every word is written in turn with a full mask, so that consecutive writes cross every
  // group boundary, and read back. Then the two words at each boundary get partial masks
  // back to back, and are read back.
  task automatic boundary_writes();
    for (int unsigned word = 0; word < DEPTH; word++) begin
      issue_write(ADDR_W'(word), model.random_word(), '1);
      next_cycle();
    end
    for (int unsigned word = 0; word < DEPTH; word++) begin
      issue_read(ADDR_W'(word));
      next_cycle();
    end
    for (int unsigned word = EXPECT_GATE; word < DEPTH; word += EXPECT_GATE) begin
      issue_write(ADDR_W'(word - 1), model.random_word(), model.random_word());
      next_cycle();
      issue_write(ADDR_W'(word), model.random_word(), model.random_word());
      next_cycle();
      issue_read(ADDR_W'(word - 1));
      next_cycle();
      issue_read(ADDR_W'(word));
      next_cycle();
    end
  endtask

  // Four writes in a row to one word, each with its own mask, then a read of the word and
  // of its neighbours.
  task automatic repeated_writes(int unsigned word);
    for (int unsigned count = 0; count < 4; count++) begin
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

  task automatic directed_sequences();
    int unsigned words[$] = '{0, DEPTH - 1, DEPTH / 2};
    if (EXPECT_GATE < DEPTH) words.push_back(EXPECT_GATE - 1);
    if (EXPECT_GATE < DEPTH) words.push_back(EXPECT_GATE);
    if (!EXPECT_MACRO) boundary_writes();
    foreach (words[index]) repeated_writes(words[index]);
  endtask

  // TRAFFIC
  initial begin
    done_o = 1'b0;
    errors_o = 0;
    model = new($sformatf("%m"), INSTANCE);

    // MAPPING
    model.expect_mapping(EXPECT_MACRO, EXPECT_DEPTH, EXPECT_WIDTH, EXPECT_FOLD, EXPECT_COUNT,
                         EXPECT_GATE);
    model.check_mapping(g_dut.u_dut.USE_MACRO, g_dut.u_dut.MACRO_DEPTH, g_dut.u_dut.MACRO_WIDTH,
                        g_dut.u_dut.FOLD, g_dut.u_dut.MACRO_COUNT, g_dut.u_dut.GATE_WORDS,
                        g_dut.u_dut.GATE_COUNT);

    idle_port();
    @(negedge clk_i);

    if (model.fill) begin
      for (int unsigned word = 0; word < DEPTH; word++) begin
        issue_write(ADDR_W'(word), model.random_word(), '1);
        @(negedge clk_i);
      end
    end

    if (model.directed) directed_sequences();

    // Reads take read_pct of the cycles, writes half of the rest.
    for (int unsigned cycle = 0; cycle < model.cycles; cycle++) begin
      int unsigned choice;
      model.check(rd_data);
      choice = model.next_random() % 100;
      if (choice < model.read_pct) issue_read(model.random_addr());
      else if (choice % 2 == 0)
        issue_write(model.random_addr(), model.random_word(), model.random_mask());
      else idle_port();
      @(negedge clk_i);
    end

    // The last read data must hold while the port stays idle.
    for (int unsigned cycle = 0; cycle < 20; cycle++) begin
      model.check(rd_data);
      idle_port();
      @(negedge clk_i);
    end

    model.report(!EXPECT_MACRO, gate_pulses, pulse_errors);
    errors_o = model.errors;
    done_o   = 1'b1;
  end

endmodule
