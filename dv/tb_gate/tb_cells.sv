`timescale 1ns / 10ps

module tb_cells;

  localparam int unsigned NUM_OUTPUTS = 21;
  localparam int unsigned CYCLES = 4_000;
  localparam int unsigned MIN_CHECKS = 1_000;

  logic clk = 1'b0;
  logic d = 1'b0;
  logic scd = 1'b0;
  logic sce = 1'b0;
  logic reset_b = 1'b1;
  logic set_b = 1'b1;
  logic gate = 1'b0;
  logic gate_n = 1'b1;
  logic [NUM_OUTPUTS-1:0] library_out;
  logic [NUM_OUTPUTS-1:0] model_out;

  // CELLS
  kfec_cell_set u_library (
      .clk    (clk),
      .d      (d),
      .scd    (scd),
      .sce    (sce),
      .reset_b(reset_b),
      .set_b  (set_b),
      .gate   (gate),
      .gate_n (gate_n),
      .out    (library_out)
  );

  kfec_model_cell_set u_model (
      .clk    (clk),
      .d      (d),
      .scd    (scd),
      .sce    (sce),
      .reset_b(reset_b),
      .set_b  (set_b),
      .gate   (gate),
      .gate_n (gate_n),
      .out    (model_out)
  );

  // COMPARISON
  int unsigned errors = 0;
  int unsigned checks[NUM_OUTPUTS];
  int unsigned ones[NUM_OUTPUTS];

  task automatic compare(int unsigned cycle, int unsigned step);
    for (int unsigned bit_index = 0; bit_index < NUM_OUTPUTS; bit_index++) begin
      if ($isunknown(library_out[bit_index])) continue;
      checks[bit_index]++;
      if (library_out[bit_index]) ones[bit_index]++;
      if (model_out[bit_index] !== library_out[bit_index]) begin
        errors++;
        if (errors <= 10)
          $display(
              "cycle %0d step %0d: output %0d is %b in the model and %b in the library",
              cycle,
              step,
              bit_index,
              model_out[bit_index],
              library_out[bit_index]
          );
      end
    end
  endtask

  // STIMULUS
  // Each cycle has ten 1 ns steps. The clock moves at steps 0 and 5, and every other input
  // at its own steps, so no two inputs of one cell change at once, where the result would
  // depend on event order. Both sides are compared half a step after each step, from the
  // second cycle on, because Icarus does not run a latch process at time zero and the
  // model's clock-gate latch stays unknown until the first clock fall.
  initial begin
    for (int unsigned bit_index = 0; bit_index < NUM_OUTPUTS; bit_index++) begin
      checks[bit_index] = 0;
      ones[bit_index]   = 0;
    end
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      for (int unsigned step = 0; step < 10; step++) begin
        case (step)
          0: clk = 1'b1;
          5: clk = 1'b0;
          1, 6: d = $urandom_range(0, 1);
          3, 8: begin
            scd = $urandom_range(0, 1);
            sce = ($urandom_range(0, 3) == 0);
          end
          2: reset_b = reset_b ? ($urandom_range(0, 19) != 0) : ($urandom_range(0, 2) == 0);
          7: set_b = set_b ? ($urandom_range(0, 19) != 0) : ($urandom_range(0, 2) == 0);
          4, 9: begin
            gate   = $urandom_range(0, 1);
            gate_n = $urandom_range(0, 1);
          end
          default: ;
        endcase
        #0.5;
        if (cycle > 0) compare(cycle, step);
        #0.5;
      end
    end

    // Every output must have been compared often, at both values.
    for (int unsigned bit_index = 0; bit_index < NUM_OUTPUTS; bit_index++) begin
      if (checks[bit_index] < MIN_CHECKS || ones[bit_index] == 0
          || ones[bit_index] == checks[bit_index]) begin
        errors++;
        $display("output %0d: %0d checks, %0d at one", bit_index, checks[bit_index],
                 ones[bit_index]);
      end
    end
    $display("tb_cells: %0d outputs, %0d errors", NUM_OUTPUTS, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
