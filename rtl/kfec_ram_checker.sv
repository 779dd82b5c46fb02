// Usage checks of the RAM wrappers, bound into kfec_ram_1p and kfec_ram_2p.
module kfec_ram_checker #(
    parameter  int unsigned DEPTH       = 64,
    parameter  int unsigned WIDTH       = 8,
    parameter  int unsigned MACRO_COUNT = 1,
    parameter  int unsigned MACRO_ROW   = 0,
    parameter  bit          WORD_GATES  = 1'b0,
    parameter  int unsigned GATE_WORDS  = 1,
    parameter  int unsigned GATE_COUNT  = 1,
    localparam int unsigned ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                   clk_i,
    input logic                   rd_en_i,
    input logic [     ADDR_W-1:0] rd_addr_i,
    input logic                   wr_en_i,
    input logic [     ADDR_W-1:0] wr_addr_i,
    input logic [      WIDTH-1:0] wr_mask_i,
    input logic [MACRO_COUNT-1:0] macro_rd_enable_i,
    input logic [MACRO_COUNT-1:0] macro_wr_enable_i,
    input logic [ GATE_COUNT-1:0] gate_enable_i
);

  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);

  // CHECK ENABLE
  bit checks_on;

  // A RAM has no reset, so the reset window is not used.
  kfec_check_enable u_check_enable (
      .clk_i      (clk_i),
      .rst_ni     (1'b1),
      .checks_on_o(checks_on),
      .started_o  ()
  );

  // KNOWN CONTROLS
  a_rd_en_known :
  assert property (@(posedge clk_i) disable iff (!checks_on) !$isunknown(rd_en_i))
  else $error("RAM read enable is unknown");

  a_wr_en_known :
  assert property (@(posedge clk_i) disable iff (!checks_on) !$isunknown(wr_en_i))
  else $error("RAM write enable is unknown");

  a_rd_addr_known :
  assert property (@(posedge clk_i) disable iff (!checks_on) rd_en_i |-> !$isunknown(rd_addr_i))
  else $error("RAM read address is unknown");

  a_wr_addr_known :
  assert property (@(posedge clk_i) disable iff (!checks_on) wr_en_i |-> !$isunknown(
      {wr_addr_i, wr_mask_i}
  ))
  else $error("RAM write address or mask is unknown");

  // ADDRESS RANGE
  if (DEPTH < (1 << ADDR_W)) begin : g_range
    a_rd_addr_range :
    assert property (@(posedge clk_i) disable iff (!checks_on) rd_en_i |-> rd_addr_i <= LAST_ADDR)
    else $error("RAM read address %0d beyond depth %0d", rd_addr_i, DEPTH);

    a_wr_addr_range :
    assert property (@(posedge clk_i) disable iff (!checks_on) wr_en_i |-> wr_addr_i <= LAST_ADDR)
    else $error("RAM write address %0d beyond depth %0d", wr_addr_i, DEPTH);
  end

  // PORT CONFLICT
  // The macro ports have no conflict handling, so the read data would be undefined. A
  // memory whose conflicts the specification leaves undefined (the turbo extrinsic banks
  // under an interleaver pair that does not permute) has this flag set by the checker of
  // its owner through a hierarchical assignment. Every other RAM keeps the initial value,
  // which is given explicitly so that random initialization cannot clear the check.
  bit collision_waived = 1'b0;

  a_rd_wr_same_address :
  assert property (@(posedge clk_i) disable iff (!checks_on || collision_waived)
    !(rd_en_i && wr_en_i && rd_addr_i == wr_addr_i))
  else $error("RAM read and write of address %0d in one cycle", rd_addr_i);

  // MACRO ENABLES
  a_macro_rd_enable :
  assert property (@(posedge clk_i) disable iff (!checks_on) $countones(
      macro_rd_enable_i
  ) == (rd_en_i ? MACRO_ROW : 0))
  else $error("SRAM macro read enables do not match the access");

  a_macro_wr_enable :
  assert property (@(posedge clk_i) disable iff (!checks_on) $countones(
      macro_wr_enable_i
  ) == (wr_en_i ? MACRO_ROW : 0))
  else $error("SRAM macro write enables do not match the access");

  // WORD GATES
  // A flop array has a clock gate per group of GATE_WORDS words, a power of two, and the
  // gate must be enabled in exactly the cycles that write one of its words. That the gate
  // then passes exactly the next rising edge is checked in the clock gate's own testbench.
  // A macro array has no gate.
  logic [GATE_COUNT-1:0] group_written;

  always_comb begin
    group_written = '0;
    if (WORD_GATES && wr_en_i) group_written[32'(wr_addr_i)>>$clog2(GATE_WORDS)] = 1'b1;
  end

  a_gate_enable :
  assert property (@(posedge clk_i) disable iff (!checks_on) gate_enable_i == group_written)
  else $error("word clock gates enabled %h for writes to %h", gate_enable_i, group_written);

endmodule

bind kfec_ram_2p kfec_ram_checker #(
    .DEPTH      (DEPTH),
    .WIDTH      (WIDTH),
    .MACRO_COUNT(MACRO_COUNT),
    .MACRO_ROW  (MACRO_ROW),
    .WORD_GATES (!USE_MACRO),
    .GATE_WORDS (GATE_WORDS),
    .GATE_COUNT (GATE_COUNT)
) u_ram_checker (
    .clk_i            (clk_i),
    .rd_en_i          (rd_en_i),
    .rd_addr_i        (rd_addr_i),
    .wr_en_i          (wr_en_i),
    .wr_addr_i        (wr_addr_i),
    .wr_mask_i        (wr_mask_i),
    .macro_rd_enable_i(macro_rd_enable),
    .macro_wr_enable_i(macro_wr_enable),
    .gate_enable_i    (gate_enable)
);

bind kfec_ram_1p kfec_ram_checker #(
    .DEPTH      (DEPTH),
    .WIDTH      (WIDTH),
    .MACRO_COUNT(MACRO_COUNT),
    .MACRO_ROW  (MACRO_ROW),
    .WORD_GATES (!USE_MACRO),
    .GATE_WORDS (GATE_WORDS),
    .GATE_COUNT (GATE_COUNT)
) u_ram_checker (
    .clk_i            (clk_i),
    .rd_en_i          (rd_access),
    .rd_addr_i        (addr_i),
    .wr_en_i          (wr_access),
    .wr_addr_i        (addr_i),
    .wr_mask_i        (wr_mask_i),
    .macro_rd_enable_i(macro_enable & {MACRO_COUNT{!we_i}}),
    .macro_wr_enable_i(macro_enable & {MACRO_COUNT{we_i}}),
    .gate_enable_i    (gate_enable)
);
