// Accumulator and beat-count checks of the coded-bit packer, bound into kfec_rate_match_pack.
module kfec_rate_match_pack_checker
  import kfec_pkg::*;
  import kfec_tx_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic [             31:0] level,
    input logic [             31:0] level_popped,
    input logic                     s2_valid_q,
    input logic [             31:0] s2_count,
    input logic [TOTAL_BEATS_W-1:0] beat_count_q,
    input logic [TOTAL_BEATS_W-1:0] total_beats_q,
    input logic                     pack_start_i,
    input logic                     block_active_q,
    input logic                     s1_valid_q,
    input logic                     beat_load,
    input logic                     beat_valid_q
);

  // CHECK ENABLE
  bit checks_on;

  kfec_check_enable u_check_enable (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .checks_on_o(checks_on),
      .started_o  ()
  );

  a_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) level <= 2 * AXI_DATA_W)
  else $error("packer level %0d out of range", level);

  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    s2_valid_q |-> (level_popped + s2_count <= 2 * AXI_DATA_W) && (s2_count >= 1)
      && (s2_count <= OUT_WORD_W))
  else $error("packer accumulator overflow");

  a_beat_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    beat_count_q <= total_beats_q)
  else $error("more beats than the write request holds");

  a_block_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    pack_start_i |-> !block_active_q && !s1_valid_q && !s2_valid_q)
  else $error("packer given a block while busy with the last one");

  a_beat_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) beat_load |-> !beat_valid_q)
  else $error("beat register overwritten");

endmodule

bind kfec_rate_match_pack kfec_rate_match_pack_checker u_rate_match_pack_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .level         (32'(level_q)),
    .level_popped  (32'(level_popped)),
    .s2_valid_q    (s2_valid_q),
    .s2_count      (32'(s2_count_q)),
    .beat_count_q  (beat_count_q),
    .total_beats_q (total_beats_q),
    .pack_start_i  (pack_start_i),
    .block_active_q(block_active_q),
    .s1_valid_q    (s1_valid_q),
    .beat_load     (beat_load),
    .beat_valid_q  (beat_valid_q)
);
