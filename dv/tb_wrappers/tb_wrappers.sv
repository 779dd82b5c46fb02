// Testbench of the RAM wrappers, the clock gate and the synchronizers.
module tb_wrappers;

  // RAM CONFIGURATIONS
  // Each row is depth, width, then the expected mapping: macro (1) or flops (0),
  // macro depth, macro width, words per macro row and macro count, then the words per
  // clock gate asked for (0 for the default) and those a flop array must use. Together
  // the rows select every macro shape that the wrappers can pick, and flop arrays with
  // one word per gate, words grouped by default, groups asked for, a last group cut short
  // by the depth and a group wider than the array.
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned macro;
    int unsigned macro_depth;
    int unsigned macro_width;
    int unsigned fold;
    int unsigned macro_count;
    int unsigned gate_words;
    int unsigned expect_gate;
  } ram_config_t;

  localparam int unsigned RAM_2P_COUNT = 17;
  localparam int unsigned RAM_1P_COUNT = 20;
  localparam int unsigned HARNESS_COUNT = RAM_2P_COUNT + RAM_1P_COUNT + 1;

  localparam ram_config_t RAM_2P_CONFIGS[RAM_2P_COUNT] = '{
      '{64, 8, 0, 0, 0, 1, 1, 0, 2},
      '{100, 13, 0, 0, 0, 1, 1, 0, 2},
      '{32, 124, 0, 0, 0, 1, 1, 0, 1},
      '{32, 124, 0, 0, 0, 1, 1, 4, 4},
      '{37, 3, 0, 0, 0, 1, 1, 0, 4},
      '{40, 5, 0, 0, 0, 1, 1, 0, 2},
      '{16, 64, 0, 0, 0, 1, 1, 2, 2},
      '{386, 8, 0, 0, 0, 1, 1, 0, 8},
      '{5, 1, 0, 0, 0, 1, 1, 8, 8},
      '{3072, 6, 1, 512, 8, 1, 6, 0, 1},
      '{96, 80, 1, 256, 32, 1, 3, 0, 1},
      '{1200, 40, 1, 512, 16, 1, 9, 0, 1},
      '{125, 33, 1, 256, 16, 1, 3, 0, 1},
      '{257, 17, 1, 512, 32, 1, 1, 0, 1},
      '{513, 9, 1, 1024, 16, 1, 1, 0, 1},
      '{2000, 20, 1, 1024, 32, 1, 2, 0, 1},
      '{4097, 1, 1, 512, 8, 1, 9, 0, 1}
  };

  localparam ram_config_t RAM_1P_CONFIGS[RAM_1P_COUNT] = '{
      '{200, 16, 0, 0, 0, 1, 1, 0, 4},
      '{32, 124, 0, 0, 0, 1, 1, 0, 1},
      '{32, 124, 0, 0, 0, 1, 1, 8, 8},
      '{33, 1, 0, 0, 0, 1, 1, 0, 4},
      '{24, 7, 0, 0, 0, 1, 1, 0, 2},
      '{12, 20, 0, 0, 0, 1, 1, 4, 4},
      '{6144, 1, 1, 512, 16, 16, 1, 0, 1},
      '{24576, 6, 1, 4096, 16, 2, 3, 0, 1},
      '{64, 110, 1, 64, 64, 1, 2, 0, 1},
      '{2500, 20, 1, 256, 48, 2, 5, 0, 1},
      '{3000, 40, 1, 4096, 16, 1, 3, 0, 1},
      '{241, 17, 1, 256, 32, 1, 1, 0, 1},
      '{84, 49, 1, 256, 64, 1, 1, 0, 1},
      '{257, 25, 1, 512, 32, 1, 1, 0, 1},
      '{257, 33, 1, 512, 64, 1, 1, 0, 1},
      '{4097, 2, 1, 1024, 16, 8, 1, 0, 1},
      '{4097, 3, 1, 1024, 32, 8, 1, 0, 1},
      '{769, 33, 1, 1024, 64, 1, 1, 0, 1},
      '{12289, 7, 1, 2048, 64, 8, 1, 0, 1},
      '{6145, 9, 1, 4096, 8, 2, 3, 0, 1}
  };

  localparam realtime CLOCK_PERIOD = 10ns;

  logic clk = 1'b0;
  logic [HARNESS_COUNT-1:0] done;
  int unsigned errors[HARNESS_COUNT];
  int unsigned watchdog_cycles;

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  // HARNESSES
  for (genvar index = 0; index < RAM_2P_COUNT; index++) begin : g_2p
    ram_2p_harness #(
        .DEPTH       (RAM_2P_CONFIGS[index].depth),
        .WIDTH       (RAM_2P_CONFIGS[index].width),
        .INSTANCE    (index),
        .EXPECT_MACRO(RAM_2P_CONFIGS[index].macro != 0),
        .EXPECT_DEPTH(RAM_2P_CONFIGS[index].macro_depth),
        .EXPECT_WIDTH(RAM_2P_CONFIGS[index].macro_width),
        .EXPECT_COUNT(RAM_2P_CONFIGS[index].macro_count),
        .GATE_WORDS  (RAM_2P_CONFIGS[index].gate_words),
        .EXPECT_GATE (RAM_2P_CONFIGS[index].expect_gate)
    ) u_harness (
        .clk_i   (clk),
        .done_o  (done[index]),
        .errors_o(errors[index])
    );
  end

  for (genvar index = 0; index < RAM_1P_COUNT; index++) begin : g_1p
    ram_1p_harness #(
        .DEPTH       (RAM_1P_CONFIGS[index].depth),
        .WIDTH       (RAM_1P_CONFIGS[index].width),
        .INSTANCE    (RAM_2P_COUNT + index),
        .EXPECT_MACRO(RAM_1P_CONFIGS[index].macro != 0),
        .EXPECT_DEPTH(RAM_1P_CONFIGS[index].macro_depth),
        .EXPECT_WIDTH(RAM_1P_CONFIGS[index].macro_width),
        .EXPECT_FOLD (RAM_1P_CONFIGS[index].fold),
        .EXPECT_COUNT(RAM_1P_CONFIGS[index].macro_count),
        .GATE_WORDS  (RAM_1P_CONFIGS[index].gate_words),
        .EXPECT_GATE (RAM_1P_CONFIGS[index].expect_gate)
    ) u_harness (
        .clk_i   (clk),
        .done_o  (done[RAM_2P_COUNT+index]),
        .errors_o(errors[RAM_2P_COUNT+index])
    );
  end

  cells_harness #(
      .INSTANCE(HARNESS_COUNT - 1)
  ) u_cells (
      .clk_i   (clk),
      .done_o  (done[HARNESS_COUNT-1]),
      .errors_o(errors[HARNESS_COUNT-1])
  );

  // RESULT
  initial begin
    int unsigned total_errors;
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 200000;
    fork
      wait (&done);
      begin
        repeat (watchdog_cycles) @(posedge clk);
        $display("TEST FAILED: watchdog after %0d cycles, done %b", watchdog_cycles, done);
        $fatal(1, "watchdog");
      end
    join_any
    disable fork;
    total_errors = 0;
    foreach (errors[index]) total_errors += errors[index];
    if (total_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", total_errors);
    $finish;
  end

endmodule
