// Behavioural models of the SG13G2 SRAM macros that the RAM wrappers use.

// PORTS
`define SRAM_PORTS_A(words, bits) \
      input logic                          A_CLK, \
      input logic                          A_MEN, \
      input logic                          A_WEN, \
      input logic                          A_REN, \
      input logic  [$clog2(words)-1:0]     A_ADDR, \
      input logic  [bits-1:0]              A_DIN, \
      input logic                          A_DLY, \
      output logic [bits-1:0]              A_DOUT, \
      input logic  [bits-1:0]              A_BM, \
      input logic                          A_BIST_CLK, \
      input logic                          A_BIST_EN, \
      input logic                          A_BIST_MEN, \
      input logic                          A_BIST_WEN, \
      input logic                          A_BIST_REN, \
      input logic  [$clog2(words)-1:0]     A_BIST_ADDR, \
      input logic  [bits-1:0]              A_BIST_DIN, \
      input logic  [bits-1:0]              A_BIST_BM

`define SRAM_PORTS_B(words, bits) \
      input logic                          B_CLK, \
      input logic                          B_MEN, \
      input logic                          B_WEN, \
      input logic                          B_REN, \
      input logic  [$clog2(words)-1:0]     B_ADDR, \
      input logic  [bits-1:0]              B_DIN, \
      input logic                          B_DLY, \
      output logic [bits-1:0]              B_DOUT, \
      input logic  [bits-1:0]              B_BM, \
      input logic                          B_BIST_CLK, \
      input logic                          B_BIST_EN, \
      input logic                          B_BIST_MEN, \
      input logic                          B_BIST_WEN, \
      input logic                          B_BIST_REN, \
      input logic  [$clog2(words)-1:0]     B_BIST_ADDR, \
      input logic  [bits-1:0]              B_BIST_DIN, \
      input logic  [bits-1:0]              B_BIST_BM

// A single-port macro is the two-port model with port B held idle.
`define SRAM_1P_MACRO(name, words, bits) \
  module name ( \
      `SRAM_PORTS_A(words, bits) \
  ); \
    sram_model #( \
        .DEPTH(words), \
        .WIDTH(bits) \
    ) u_core ( \
        .*, \
        .B_CLK      (A_CLK), \
        .B_MEN      (1'b0), \
        .B_WEN      (1'b0), \
        .B_REN      (1'b0), \
        .B_ADDR     ('0), \
        .B_DIN      ('0), \
        .B_DLY      (1'b1), \
        .B_DOUT     (), \
        .B_BM       ('0), \
        .B_BIST_CLK (1'b0), \
        .B_BIST_EN  (1'b0), \
        .B_BIST_MEN (1'b0), \
        .B_BIST_WEN (1'b0), \
        .B_BIST_REN (1'b0), \
        .B_BIST_ADDR('0), \
        .B_BIST_DIN ('0), \
        .B_BIST_BM  ('0) \
    ); \
  endmodule

`define SRAM_2P_MACRO(name, words, bits) \
  module name ( \
      `SRAM_PORTS_A(words, bits), \
      `SRAM_PORTS_B(words, bits) \
  ); \
    sram_model #( \
        .DEPTH(words), \
        .WIDTH(bits) \
    ) u_core ( \
        .* \
    ); \
  endmodule

// SINGLE-PORT MACROS
`SRAM_1P_MACRO(RM_IHPSG13_1P_64x64_c2_bm_bist, 64, 64)
`SRAM_1P_MACRO(RM_IHPSG13_1P_256x32_c2_bm_bist, 256, 32)
`SRAM_1P_MACRO(RM_IHPSG13_1P_256x48_c2_bm_bist, 256, 48)
`SRAM_1P_MACRO(RM_IHPSG13_1P_256x64_c2_bm_bist, 256, 64)
`SRAM_1P_MACRO(RM_IHPSG13_1P_512x16_c2_bm_bist, 512, 16)
`SRAM_1P_MACRO(RM_IHPSG13_1P_512x32_c2_bm_bist, 512, 32)
`SRAM_1P_MACRO(RM_IHPSG13_1P_512x64_c2_bm_bist, 512, 64)
`SRAM_1P_MACRO(RM_IHPSG13_1P_1024x16_c2_bm_bist, 1024, 16)
`SRAM_1P_MACRO(RM_IHPSG13_1P_1024x32_c2_bm_bist, 1024, 32)
`SRAM_1P_MACRO(RM_IHPSG13_1P_1024x64_c2_bm_bist, 1024, 64)
`SRAM_1P_MACRO(RM_IHPSG13_1P_2048x64_c2_bm_bist, 2048, 64)
`SRAM_1P_MACRO(RM_IHPSG13_1P_4096x8_c3_bm_bist, 4096, 8)
`SRAM_1P_MACRO(RM_IHPSG13_1P_4096x16_c3_bm_bist, 4096, 16)

// TWO-PORT MACROS
`SRAM_2P_MACRO(RM_IHPSG13_2P_256x16_c2_bm_bist, 256, 16)
`SRAM_2P_MACRO(RM_IHPSG13_2P_256x32_c2_bm_bist, 256, 32)
`SRAM_2P_MACRO(RM_IHPSG13_2P_512x8_c2_bm_bist, 512, 8)
`SRAM_2P_MACRO(RM_IHPSG13_2P_512x16_c2_bm_bist, 512, 16)
`SRAM_2P_MACRO(RM_IHPSG13_2P_512x32_c2_bm_bist, 512, 32)
`SRAM_2P_MACRO(RM_IHPSG13_2P_1024x16_c2_bm_bist, 1024, 16)
`SRAM_2P_MACRO(RM_IHPSG13_2P_1024x32_c2_bm_bist, 1024, 32)

`undef SRAM_PORTS_A
`undef SRAM_PORTS_B
`undef SRAM_1P_MACRO
`undef SRAM_2P_MACRO
