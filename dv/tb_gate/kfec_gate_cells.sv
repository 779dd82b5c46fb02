// Each sequential UDP of the cell library becomes, in a Verilator build, logic that is
// sensitive to every input and to its own notifier, so every flop of the netlist adds a
// trigger of its own to the scheduler. The gate build takes these modules in place of the
// library's flops, latches and clock gates, and every other cell from the library
// unchanged. tb_cells holds each of them against the library cell in Icarus.

// FLOPS WITH RESET
module sg13g2_dfrbpq_1 (
    output logic Q,
    input  logic CLK,
    input  logic D,
    input  logic RESET_B
);
  always_ff @(posedge CLK or negedge RESET_B) begin
    if (!RESET_B) Q <= 1'b0;
    else Q <= D;
  end
endmodule

module sg13g2_dfrbpq_2 (
    output logic Q,
    input  logic CLK,
    input  logic D,
    input  logic RESET_B
);
  sg13g2_dfrbpq_1 u_flop (.*);
endmodule

module sg13g2_dfrbp_1 (
    output logic Q,
    output logic Q_N,
    input  logic CLK,
    input  logic D,
    input  logic RESET_B
);
  sg13g2_dfrbpq_1 u_flop (.*);
  assign Q_N = ~Q;
endmodule

module sg13g2_dfrbp_2 (
    output logic Q,
    output logic Q_N,
    input  logic CLK,
    input  logic D,
    input  logic RESET_B
);
  sg13g2_dfrbp_1 u_flop (.*);
endmodule

// SCAN FLOPS
module sg13g2_sdfrbpq_1 (
    output logic Q,
    input  logic CLK,
    input  logic D,
    input  logic RESET_B,
    input  logic SCD,
    input  logic SCE
);
  sg13g2_dfrbpq_1 u_flop (
      .Q      (Q),
      .CLK    (CLK),
      .D      (SCE ? SCD : D),
      .RESET_B(RESET_B)
  );
endmodule

module sg13g2_sdfrbpq_2 (
    output logic Q,
    input  logic CLK,
    input  logic D,
    input  logic RESET_B,
    input  logic SCD,
    input  logic SCE
);
  sg13g2_sdfrbpq_1 u_flop (.*);
endmodule

module sg13g2_sdfrbp_1 (
    output logic Q,
    output logic Q_N,
    input  logic CLK,
    input  logic D,
    input  logic RESET_B,
    input  logic SCD,
    input  logic SCE
);
  sg13g2_sdfrbpq_1 u_flop (.*);
  assign Q_N = ~Q;
endmodule

module sg13g2_sdfrbp_2 (
    output logic Q,
    output logic Q_N,
    input  logic CLK,
    input  logic D,
    input  logic RESET_B,
    input  logic SCD,
    input  logic SCE
);
  sg13g2_sdfrbp_1 u_flop (.*);
endmodule

// LATCHES
module sg13g2_dlhq_1 (
    output logic Q,
    input  logic D,
    input  logic GATE
);
  always_latch begin
    if (GATE) Q = D;
  end
endmodule

module sg13g2_dlhrq_1 (
    output logic Q,
    input  logic D,
    input  logic GATE,
    input  logic RESET_B
);
  always_latch begin
    if (!RESET_B) Q = 1'b0;
    else if (GATE) Q = D;
  end
endmodule

module sg13g2_dlhr_1 (
    output logic Q,
    output logic Q_N,
    input  logic D,
    input  logic GATE,
    input  logic RESET_B
);
  sg13g2_dlhrq_1 u_latch (.*);
  assign Q_N = ~Q;
endmodule

module sg13g2_dllrq_1 (
    output logic Q,
    input  logic D,
    input  logic GATE_N,
    input  logic RESET_B
);
  sg13g2_dlhrq_1 u_latch (
      .Q      (Q),
      .D      (D),
      .GATE   (~GATE_N),
      .RESET_B(RESET_B)
  );
endmodule

module sg13g2_dllr_1 (
    output logic Q,
    output logic Q_N,
    input  logic D,
    input  logic GATE_N,
    input  logic RESET_B
);
  sg13g2_dllrq_1 u_latch (.*);
  assign Q_N = ~Q;
endmodule

// CLOCK GATES
module sg13g2_lgcp_1 (
    output logic GCLK,
    input  logic CLK,
    input  logic GATE
);
  logic enable;

  always_latch begin
    if (!CLK) enable = GATE;
  end

  assign GCLK = CLK & enable;
endmodule

module sg13g2_slgcp_1 (
    output logic GCLK,
    input  logic GATE,
    input  logic CLK,
    input  logic SCE
);
  sg13g2_lgcp_1 u_gate (
      .GCLK(GCLK),
      .CLK (CLK),
      .GATE(GATE | SCE)
  );
endmodule
