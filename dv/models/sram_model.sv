// Behavioural model of an SG13G2 SRAM macro with bit masks, two-port or with port B idle.
module sram_model #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 8,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              A_CLK,
    input  logic              A_MEN,
    input  logic              A_WEN,
    input  logic              A_REN,
    input  logic [ADDR_W-1:0] A_ADDR,
    input  logic [ WIDTH-1:0] A_DIN,
    input  logic              A_DLY,
    output logic [ WIDTH-1:0] A_DOUT,
    input  logic [ WIDTH-1:0] A_BM,
    input  logic              A_BIST_CLK,
    input  logic              A_BIST_EN,
    input  logic              A_BIST_MEN,
    input  logic              A_BIST_WEN,
    input  logic              A_BIST_REN,
    input  logic [ADDR_W-1:0] A_BIST_ADDR,
    input  logic [ WIDTH-1:0] A_BIST_DIN,
    input  logic [ WIDTH-1:0] A_BIST_BM,
    input  logic              B_CLK,
    input  logic              B_MEN,
    input  logic              B_WEN,
    input  logic              B_REN,
    input  logic [ADDR_W-1:0] B_ADDR,
    input  logic [ WIDTH-1:0] B_DIN,
    input  logic              B_DLY,
    output logic [ WIDTH-1:0] B_DOUT,
    input  logic [ WIDTH-1:0] B_BM,
    input  logic              B_BIST_CLK,
    input  logic              B_BIST_EN,
    input  logic              B_BIST_MEN,
    input  logic              B_BIST_WEN,
    input  logic              B_BIST_REN,
    input  logic [ADDR_W-1:0] B_BIST_ADDR,
    input  logic [ WIDTH-1:0] B_BIST_DIN,
    input  logic [ WIDTH-1:0] B_BIST_BM
);

  logic [WIDTH-1:0] memory[DEPTH];
  logic a_valid;
  logic b_valid;
  logic a_write;
  logic b_write;
  logic same_address;
  logic [WIDTH-1:0] a_merged;
  logic [WIDTH-1:0] b_merged;

  // TIE-OFFS
  always @(posedge A_CLK) begin
    if (A_DLY !== 1'b1) $error("%m: A_DLY must be tied high");
    if (B_DLY !== 1'b1) $error("%m: B_DLY must be tied high");
    if ({A_BIST_EN, A_BIST_MEN, A_BIST_CLK, B_BIST_EN, B_BIST_MEN, B_BIST_CLK} !== 6'b0) begin
      $error("%m: BIST inputs must be inactive");
    end
  end

  // Both ports are evaluated on A_CLK so that a collision can be seen; the
  // wrapper drives both clocks from one net.
  always @(posedge B_CLK) begin
    if (A_CLK !== 1'b1) $error("%m: ports must share one clock");
  end

  // ACCESS
  // A write meeting an access of the other port on one address has no defined
  // outcome, so the read data or the stored word becomes unknown.
  always @(posedge A_CLK) begin
    a_valid = !$isunknown(A_MEN) && !(A_MEN && $isunknown({A_WEN, A_REN, A_ADDR}));
    b_valid = !$isunknown(B_MEN) && !(B_MEN && $isunknown({B_WEN, B_REN, B_ADDR}));
    a_write = a_valid && A_MEN && A_WEN;
    b_write = b_valid && B_MEN && B_WEN;
    same_address = A_ADDR == B_ADDR;
    if (a_valid && A_MEN) a_merged = (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    if (b_valid && B_MEN) b_merged = (memory[B_ADDR] & ~B_BM) | (B_DIN & B_BM);

    if (!a_valid) A_DOUT <= 'x;
    else if (A_MEN && A_REN)
      A_DOUT <= (b_write && same_address) ? 'x : A_WEN ? a_merged : memory[A_ADDR];
    if (!b_valid) B_DOUT <= 'x;
    else if (B_MEN && B_REN)
      B_DOUT <= (a_write && same_address) ? 'x : B_WEN ? b_merged : memory[B_ADDR];

    if (a_write) memory[A_ADDR] <= (b_write && same_address) ? 'x : a_merged;
    if (b_write) memory[B_ADDR] <= (a_write && same_address) ? 'x : b_merged;
  end

endmodule
