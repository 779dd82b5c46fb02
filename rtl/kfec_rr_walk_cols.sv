// Column lengths of the channel-interleaver matrix per staging bank, for the walk's picks.
module kfec_rr_walk_cols
  import kfec_pkg::*;
  import kfec_rx_pkg::*;
#(
    parameter int unsigned STAGE_INDEX_W = 14
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic [        E_W-1:0]                    e_i,
    input  logic [     COLS_W-1:0]                    cols_i,
    input  logic                                      setup_i,
    input  logic                                      divide_i,
    output logic                                      divided_o,
    // column c of the next pick and the LLRs of each bank left of it
    input  logic [     COLS_W-1:0]                    column_i,
    input  logic [STAGE_BANKS-1:0][STAGE_INDEX_W-1:0] base_i,
    output logic [STAGE_BANKS-1:0][STAGE_INDEX_W-1:0] base_first_o,  // LLRs of column 0
    output logic [STAGE_BANKS-1:0][STAGE_INDEX_W-1:0] base_one_o,    // left of column c + 1
    output logic [STAGE_BANKS-1:0][STAGE_INDEX_W-1:0] base_two_o     // left of column c + 2
);

  localparam int unsigned DIV_STEPS = E_W;
  localparam int unsigned DIV_COUNT_W = $clog2(DIV_STEPS + 1);

  // DIVIDER, E BY THE COLUMN COUNT
  logic [E_W-1:0] div_quot_q;  // R0 when done
  logic [COLS_W-1:0] div_rem_q;  // Rm when done
  logic [DIV_COUNT_W-1:0] div_count_q;
  logic [COLS_W:0] div_trial;
  logic div_fits;

  // COLUMN LENGTHS
  logic [STAGE_INDEX_W-1:0] count_long_high;  // column of R0 + 1 LLRs
  logic [STAGE_INDEX_W-1:0] count_long_low;
  logic [STAGE_INDEX_W-1:0] count_short_high;  // column of R0 LLRs
  logic [STAGE_INDEX_W-1:0] count_short_low;
  logic [STAGE_BANKS-1:0][STAGE_INDEX_W-1:0] count_this;  // LLRs of column c
  logic [STAGE_BANKS-1:0][STAGE_INDEX_W-1:0] count_after;  // LLRs of column c + 1
  logic [COLS_W-1:0] column_after;

  // DIVIDER
  // Restoring division, one quotient bit per cycle from the top; the
  // dividend shifts out of the quotient register as the quotient shifts in.
  assign div_trial = {div_rem_q, div_quot_q[E_W-1]};
  assign div_fits  = div_trial >= {1'b0, cols_i};
  assign divided_o = (div_count_q == DIV_COUNT_W'(DIV_STEPS));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_quot_q  <= '0;
      div_rem_q   <= '0;
      div_count_q <= '0;
    end else if (setup_i) begin
      div_quot_q  <= e_i;
      div_rem_q   <= '0;
      div_count_q <= '0;
    end else if (divide_i && !divided_o) begin
      div_quot_q  <= {div_quot_q[E_W-2:0], div_fits};
      div_rem_q   <= COLS_W'(div_fits ? div_trial - {1'b0, cols_i} : div_trial);
      div_count_q <= div_count_q + DIV_COUNT_W'(1);
    end
  end

  // COLUMN LENGTHS
  // Column c holds R0 + 1 LLRs when c < Rm and R0 otherwise; its rows
  // alternate between the banks, starting in bank c mod 2.
  assign count_long_high  = STAGE_INDEX_W'((div_quot_q + E_W'(2)) >> 1);
  assign count_long_low   = STAGE_INDEX_W'((div_quot_q + E_W'(1)) >> 1);
  assign count_short_high = STAGE_INDEX_W'((div_quot_q + E_W'(1)) >> 1);
  assign count_short_low  = STAGE_INDEX_W'(div_quot_q >> 1);

  assign column_after     = column_i + COLS_W'(1);

  always_comb begin
    for (int unsigned b = 0; b < STAGE_BANKS; b++) begin
      if (column_i < div_rem_q) begin
        count_this[b] = (column_i[0] == b[0]) ? count_long_high : count_long_low;
      end else begin
        count_this[b] = (column_i[0] == b[0]) ? count_short_high : count_short_low;
      end
      if (column_after < div_rem_q) begin
        count_after[b] = (column_after[0] == b[0]) ? count_long_high : count_long_low;
      end else begin
        count_after[b] = (column_after[0] == b[0]) ? count_short_high : count_short_low;
      end
      if (div_rem_q != '0) begin
        base_first_o[b] = (b == 0) ? count_long_high : count_long_low;
      end else begin
        base_first_o[b] = (b == 0) ? count_short_high : count_short_low;
      end
      base_one_o[b] = base_i[b] + count_this[b];
      base_two_o[b] = base_i[b] + count_this[b] + count_after[b];
    end
  end

endmodule
