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
    input logic [ GATE_COUNT-1:0] gate_clk_i
);

  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);

  // CHECK ENABLE
  // Flops behind an internal reset net keep their random initial values until the first
  // clock edge, so no property is checked at that edge.
  bit checks_on;

  initial begin
    checks_on = 1'b0;
    @(posedge clk_i);
    @(negedge clk_i);
    checks_on = 1'b1;
  end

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
  // A flop array has a gated clock per group of words, which must pulse at exactly the
  // edges that write one of its words. Each gated clock toggles a flag of its own, and the
  // flag is compared at the falling edges of the RAM clock, when no clock moves. The check
  // starts a cycle after the others, once the flag has been seen at one falling edge.
  if (WORD_GATES) begin : g_word_gates
    bit gate_checks_on = 1'b0;

    initial begin
      @(posedge clk_i);
      @(negedge clk_i);
      @(negedge clk_i);
      gate_checks_on = 1'b1;
    end

    for (genvar group = 0; group < GATE_COUNT; group++) begin : g_group
      localparam int unsigned FIRST = group * GATE_WORDS;
      localparam int unsigned LAST = (FIRST + GATE_WORDS < DEPTH) ? FIRST + GATE_WORDS - 1
          : DEPTH - 1;

      logic group_written;
      logic written_q;  // the last rising edge wrote the group
      bit   pulse_flag;  // toggled by each pulse of the group's clock
      bit   pulse_seen;  // the flag at the last falling edge

      always_comb begin
        group_written = 1'b0;
        for (int unsigned word = FIRST; word <= LAST; word++) begin
          if (wr_en_i && wr_addr_i == ADDR_W'(word)) group_written = 1'b1;
        end
      end

      always_ff @(posedge clk_i) begin
        written_q <= group_written;
      end

      always_ff @(posedge gate_clk_i[group]) begin
        pulse_flag <= !pulse_flag;
      end

      always_ff @(negedge clk_i) begin
        pulse_seen <= pulse_flag;
      end

      a_gate_open :
      assert property (@(negedge clk_i) disable iff (!gate_checks_on)
        (pulse_flag != pulse_seen) == written_q)
      else $error("clock gate of words %0d to %0d does not follow their writes", FIRST, LAST);
    end
  end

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
    .gate_clk_i       (gate_clk)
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
    .gate_clk_i       (gate_clk)
);
