module kfec_cell_set (
    input  logic        clk,
    input  logic        d,
    input  logic        scd,
    input  logic        sce,
    input  logic        reset_b,
    input  logic        set_b,
    input  logic        gate,
    input  logic        gate_n,
    output logic [20:0] out
);
  // FLOPS
  sg13g2_dfrbpq_1 u_dfrbpq_1 (
      .Q      (out[0]),
      .CLK    (clk),
      .D      (d),
      .RESET_B(reset_b)
  );

  sg13g2_dfrbpq_2 u_dfrbpq_2 (
      .Q      (out[1]),
      .CLK    (clk),
      .D      (d),
      .RESET_B(reset_b)
  );

  sg13g2_dfrbp_1 u_dfrbp_1 (
      .Q      (out[2]),
      .Q_N    (out[3]),
      .CLK    (clk),
      .D      (d),
      .RESET_B(reset_b)
  );

  sg13g2_dfrbp_2 u_dfrbp_2 (
      .Q      (out[4]),
      .Q_N    (out[5]),
      .CLK    (clk),
      .D      (d),
      .RESET_B(reset_b)
  );

  sg13g2_sdfrbpq_1 u_sdfrbpq_1 (
      .Q      (out[6]),
      .CLK    (clk),
      .D      (d),
      .RESET_B(reset_b),
      .SCD    (scd),
      .SCE    (sce)
  );

  sg13g2_sdfrbpq_2 u_sdfrbpq_2 (
      .Q      (out[7]),
      .CLK    (clk),
      .D      (d),
      .RESET_B(reset_b),
      .SCD    (scd),
      .SCE    (sce)
  );

  sg13g2_sdfrbp_1 u_sdfrbp_1 (
      .Q      (out[8]),
      .Q_N    (out[9]),
      .CLK    (clk),
      .D      (d),
      .RESET_B(reset_b),
      .SCD    (scd),
      .SCE    (sce)
  );

  sg13g2_sdfrbp_2 u_sdfrbp_2 (
      .Q      (out[10]),
      .Q_N    (out[11]),
      .CLK    (clk),
      .D      (d),
      .RESET_B(reset_b),
      .SCD    (scd),
      .SCE    (sce)
  );

  // LATCHES
  sg13g2_dlhq_1 u_dlhq_1 (
      .Q   (out[12]),
      .D   (d),
      .GATE(gate)
  );

  sg13g2_dlhrq_1 u_dlhrq_1 (
      .Q      (out[13]),
      .D      (d),
      .GATE   (gate),
      .RESET_B(reset_b)
  );

  sg13g2_dlhr_1 u_dlhr_1 (
      .Q      (out[14]),
      .Q_N    (out[15]),
      .D      (d),
      .GATE   (gate),
      .RESET_B(reset_b)
  );

  sg13g2_dllrq_1 u_dllrq_1 (
      .Q      (out[16]),
      .D      (d),
      .GATE_N (gate_n),
      .RESET_B(reset_b)
  );

  sg13g2_dllr_1 u_dllr_1 (
      .Q      (out[17]),
      .Q_N    (out[18]),
      .D      (d),
      .GATE_N (gate_n),
      .RESET_B(reset_b)
  );

  // CLOCK GATES
  sg13g2_lgcp_1 u_lgcp_1 (
      .GCLK(out[19]),
      .CLK (clk),
      .GATE(gate)
  );

  sg13g2_slgcp_1 u_slgcp_1 (
      .GCLK(out[20]),
      .GATE(gate),
      .CLK (clk),
      .SCE (sce)
  );
endmodule
