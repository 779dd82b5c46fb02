// Packing and port checks of the two-bank staging RAM, bound into kfec_rr_stage.
// verilator lint_off UNUSEDSIGNAL
module kfec_rr_stage_checker
  import kfec_pkg::*;
  import kfec_rx_pkg::*;
#(
    parameter int unsigned STAGE_BANK_DEPTH = 1536,
    parameter int unsigned STAGE_INDEX_W = 14,
    parameter int unsigned WORD_W = 11,
    parameter int unsigned FILL_W = 4,
    parameter int unsigned PACK_SLOTS = 12,
    parameter int unsigned BEAT_MAX = 5
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      gather_stage_wr_valid_i,
    input logic [ STAGE_LLRS-1:0]                    gather_stage_wr_bank_i,
    input logic [ STAGE_LLRS-1:0]                    gather_stage_wr_keep_i,
    input logic                                      in_valid_q,
    input logic                                      flush_q,
    input logic [STAGE_BANKS-1:0][       FILL_W-1:0] fill_q,
    input logic [STAGE_BANKS-1:0][       FILL_W-1:0] fill_all,
    input logic [STAGE_BANKS-1:0]                    ram_we,
    input logic [STAGE_BANKS-1:0][       WORD_W-1:0] word_q,
    input logic [STAGE_BANKS-1:0]                    walk_stage_rd_en_i,
    input logic [STAGE_BANKS-1:0][STAGE_INDEX_W-1:0] walk_stage_rd_index_i
);

  // CHECK ENABLE
  bit   checks_on;
  logic check_q;

  kfec_check_enable u_check_enable (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .checks_on_o(checks_on),
      .started_o  (check_q)
  );

  logic [STAGE_BANKS-1:0] beat_fits;
  logic [STAGE_BANKS-1:0] pack_fits;
  logic [STAGE_BANKS-1:0] write_in_bank;
  logic [STAGE_BANKS-1:0] read_in_bank;

  always_comb begin
    for (int unsigned b = 0; b < STAGE_BANKS; b++) begin
      int unsigned count;
      count = 0;
      for (int unsigned i = 0; i < STAGE_LLRS; i++) begin
        if (gather_stage_wr_keep_i[i] && (gather_stage_wr_bank_i[i] == b[0])) count++;
      end
      beat_fits[b] = (count <= BEAT_MAX);
      pack_fits[b] = (fill_q[b] < FILL_W'(STAGE_LLRS)) && (fill_all[b] <= FILL_W'(PACK_SLOTS));
      write_in_bank[b] = !ram_we[b] || (word_q[b] < WORD_W'(STAGE_BANK_DEPTH));
      read_in_bank[b] = !walk_stage_rd_en_i[b]
          || (walk_stage_rd_index_i[b] < STAGE_INDEX_W'(STAGE_BANK_DEPTH * STAGE_LLRS));
    end
  end

  // PACKING
  // A beat of eight channel positions holds at most five of one bank, so the
  // packing register of twelve never overflows.
  a_beat_share :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    gather_stage_wr_valid_i |-> &beat_fits)
  else $error("a beat holds more than %0d LLRs of one staging bank", BEAT_MAX);

  a_pack_bound :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q) &pack_fits)
  else $error("staging packing register overflows");

  a_no_beat_in_flush :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    !(in_valid_q && flush_q))
  else $error("beat of the next block while the last words are written");

  // PORTS
  a_single_access :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    !(|(ram_we & walk_stage_rd_en_i)))
  else $error("staging bank written and read in one cycle");

  a_write_range :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q) &write_in_bank)
  else $error("staging write beyond the bank");

  a_read_range :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q) &read_in_bank)
  else $error("staging read beyond the bank");

endmodule

bind kfec_rr_stage kfec_rr_stage_checker #(
    .STAGE_BANK_DEPTH(STAGE_BANK_DEPTH),
    .STAGE_INDEX_W   (STAGE_INDEX_W),
    .WORD_W          (WORD_W),
    .FILL_W          (FILL_W),
    .PACK_SLOTS      (PACK_SLOTS),
    .BEAT_MAX        (BEAT_MAX)
) u_rr_stage_checker (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .gather_stage_wr_valid_i(gather_stage_wr_valid_i),
    .gather_stage_wr_bank_i (gather_stage_wr_bank_i),
    .gather_stage_wr_keep_i (gather_stage_wr_keep_i),
    .in_valid_q             (in_valid_q),
    .flush_q                (flush_q),
    .fill_q                 (fill_q),
    .fill_all               (fill_all),
    .ram_we                 (ram_we),
    .word_q                 (word_q),
    .walk_stage_rd_en_i     (walk_stage_rd_en_i),
    .walk_stage_rd_index_i  (walk_stage_rd_index_i)
);
