// Read-modify-write and address checks of the circular-buffer walk, bound into kfec_rr_walk.
// verilator lint_off UNUSEDSIGNAL
module kfec_rr_walk_checker
  import kfec_pkg::*;
  import kfec_rx_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             a_valid_q,
    input kfec_llr_sel_e                    a_sel,
    input logic          [             1:0] a_bank,
    input logic          [LLR_OFFSET_W-1:0] a_offset,
    input logic                             d_valid_q,
    input kfec_llr_sel_e                    d_sel,
    input logic          [             1:0] d_bank,
    input logic          [LLR_OFFSET_W-1:0] d_offset,
    input logic                             x_valid_q,
    input kfec_llr_sel_e                    x_sel,
    input logic          [             1:0] x_bank,
    input logic          [LLR_OFFSET_W-1:0] x_offset,
    input logic          [         K_W-1:0] half_k_q,
    input logic                             gen_q,
    input logic          [         E_W-1:0] e_count_q,
    input logic          [         E_W-1:0] e_q,
    input logic          [      COLS_W-1:0] chan_col_q,
    input logic          [         E_W-1:0] chan_base_q,
    input logic          [         E_W-1:0] chan_row_q
);

  logic check_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= 1'b0;
    end else begin
      check_q <= 1'b1;
    end
  end

  // FIRST EDGE
  // Flops behind an internal reset net keep their random initial values until the first
  // clock edge, so no property is checked at that edge.
  bit checks_on = 1'b0;

  initial begin
    @(posedge clk_i);
    @(negedge clk_i);
    checks_on = 1'b1;
  end

  // READ-MODIFY-WRITE ORDER
  // A word is read only after every older access to it has been written, so
  // no read returns a stale value and no RAM sees a read and a write of one
  // address in a cycle.
  a_no_stale_read :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    a_valid_q |-> !(d_valid_q && (d_sel == a_sel) && (d_bank == a_bank) && (d_offset == a_offset))
      && !(x_valid_q && (x_sel == a_sel) && (x_bank == a_bank) && (x_offset == a_offset)))
  else $error("walk reads LLR word %0d while an older access to it is open", a_offset);

  a_offset_range :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    a_valid_q |-> (a_sel == LLR_SEL_TAIL) ? (a_offset < LLR_OFFSET_W'(TAIL_LLRS))
      : (K_W'(a_offset) < ((half_k_q + K_W'(1)) >> 1)))
  else $error("walk offset %0d out of the block", a_offset);

  // OUTPUT COUNT
  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    gen_q |-> e_count_q < e_q)
  else $error("walk emitted more than E positions");

  a_channel_bound :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    gen_q |-> (chan_base_q + chan_row_q) < e_q)
  else $error("channel position %0d beyond E", chan_base_q + chan_row_q);

endmodule

bind kfec_rr_walk kfec_rr_walk_checker u_rr_walk_checker (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .a_valid_q  (a_valid_q),
    .a_sel      (a_q.sel),
    .a_bank     (a_q.bank),
    .a_offset   (a_q.offset),
    .d_valid_q  (d_valid_q),
    .d_sel      (d_q.sel),
    .d_bank     (d_q.bank),
    .d_offset   (d_q.offset),
    .x_valid_q  (x_valid_q),
    .x_sel      (x_q.sel),
    .x_bank     (x_q.bank),
    .x_offset   (x_q.offset),
    .half_k_q   (half_k_q),
    .gen_q      (gen_q),
    .e_count_q  (e_count_q),
    .e_q        (e_q),
    .chan_col_q (chan_col_q),
    .chan_base_q(chan_base_q),
    .chan_row_q (chan_row_q)
);
