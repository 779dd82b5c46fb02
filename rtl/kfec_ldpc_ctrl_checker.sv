// State and iteration-count checks of the LDPC block control, bound into kfec_ldpc_ctrl.
module kfec_ldpc_ctrl_checker
  import kfec_pkg::*;
#(
    parameter int unsigned STATE_W = 3
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [    STATE_W-1:0] state_q,
    input logic                   state_legal,         // one of the named states
    input logic                   in_copy,
    input logic                   in_next,
    input logic                   in_run,
    input logic                   in_hand,
    input logic                   ldr_dec_cb_valid_i,
    input logic                   dec_ldr_cb_ready_o,
    input logic [     ITER_W-1:0] max_iter,
    input logic [HALF_ITER_W-1:0] iter_done_q,
    input logic                   chan_ctrl_done_i,
    input logic                   ctrl_sched_start_o,
    input logic                   ctrl_sched_flush_o,
    input logic                   sched_ctrl_busy_i,
    input logic                   hd_ctrl_busy_i,
    input logic                   ctrl_crc_start_o,
    input logic                   crc_ctrl_done_i
);

  // CHECK ENABLE
  bit checks_on;

  kfec_check_enable u_check_enable (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .checks_on_o(checks_on),
      .started_o  ()
  );

  logic block_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_open_q <= 1'b0;
    end else if (ldr_dec_cb_valid_i && dec_ldr_cb_ready_o) begin
      block_open_q <= 1'b1;
    end else if (in_hand) begin
      block_open_q <= 1'b0;
    end
  end

  // STATES
  a_state_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !$isunknown(state_q))
  else $error("block control state is unknown");

  a_state_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) state_legal)
  else $error("block control in state %0d", state_q);

  // Each unit works only in its own state, so a unit busy in any other state is work that
  // the control has lost track of.
  a_chan_done_in_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    chan_ctrl_done_i |-> in_copy)
  else $error("channel copy done in control state %0d", state_q);

  a_iteration_in_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    sched_ctrl_busy_i || hd_ctrl_busy_i |-> in_run)
  else $error("layers or decision writes run in control state %0d", state_q);

  a_start_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ctrl_sched_start_o |-> in_next)
  else $error("iteration started in control state %0d", state_q);

  a_flush_in_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ctrl_sched_flush_o |-> in_run)
  else $error("iteration flushed in control state %0d", state_q);

  a_crc_in_iterations :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ctrl_crc_start_o || crc_ctrl_done_i |-> in_run || in_next)
  else $error("CRC check started or done in control state %0d", state_q);

  // ITERATION COUNT
  a_iterations_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    block_open_q |-> (max_iter >= ITER_W'(1)) && (max_iter <= ITER_W'(ITER_MAX))
      && (iter_done_q <= HALF_ITER_W'(max_iter)))
  else $error("%0d iterations done of %0d", iter_done_q, max_iter);

  a_start_below_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ctrl_sched_start_o |-> iter_done_q < HALF_ITER_W'(max_iter))
  else $error("iteration %0d started with max_iter %0d", iter_done_q + 1, max_iter);

endmodule

bind kfec_ldpc_ctrl kfec_ldpc_ctrl_checker #(
    .STATE_W($bits(state_q))
) u_ldpc_ctrl_checker (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .state_q           (state_q),
    .state_legal       (state_q inside {CTRL_IDLE, CTRL_COPY, CTRL_NEXT, CTRL_RUN, CTRL_HAND}),
    .in_copy           (state_q == CTRL_COPY),
    .in_next           (state_q == CTRL_NEXT),
    .in_run            (state_q == CTRL_RUN),
    .in_hand           (state_q == CTRL_HAND),
    .ldr_dec_cb_valid_i(ldr_dec_cb_valid_i),
    .dec_ldr_cb_ready_o(dec_ldr_cb_ready_o),
    .max_iter          (cb_q.max_iter),
    .iter_done_q       (iter_done_q),
    .chan_ctrl_done_i  (chan_ctrl_done_i),
    .ctrl_sched_start_o(ctrl_sched_start_o),
    .ctrl_sched_flush_o(ctrl_sched_flush_o),
    .sched_ctrl_busy_i (sched_ctrl_busy_i),
    .hd_ctrl_busy_i    (hd_ctrl_busy_i),
    .ctrl_crc_start_o  (ctrl_crc_start_o),
    .crc_ctrl_done_i   (crc_ctrl_done_i)
);
