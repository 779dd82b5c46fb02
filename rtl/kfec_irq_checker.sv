// Status, coalescing and level-output checks of the interrupt unit, bound into kfec_irq.
module kfec_irq_checker
  import kfec_pkg::*;
(
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic [     IRQ_W-1:0]                   status_i,
    input logic [     IRQ_W-1:0]                   status_set_i,
    input logic [     IRQ_W-1:0]                   clear_i,
    input logic [     IRQ_W-1:0]                   enable_i,
    input logic [NUM_QUEUES-1:0]                   entry_i,
    input logic [NUM_QUEUES-1:0]                   entry_error_i,
    input logic [NUM_QUEUES-1:0]                   entry_full_i,
    input logic [NUM_QUEUES-1:0]                   queue_error_i,
    input logic [NUM_QUEUES-1:0]                   timer_running_i,
    input logic [NUM_QUEUES-1:0][COAL_COUNT_W-1:0] count_i,
    input logic                                    irq_i
);

  // CHECK ENABLE
  bit   checks_on;
  logic started_q;

  kfec_check_enable u_check_enable (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .checks_on_o(checks_on),
      .started_o  (started_q)
  );

  // W1C STATUS
  for (genvar b = 0; b < IRQ_W; b++) begin : g_bit
    a_set_wins :
    assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
      status_set_i[b] |=> status_i[b])
    else $error("interrupt status bit %0d not set by its event", b);

    a_no_spurious_set :
    assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
      !status_i[b] && !status_set_i[b] |=> !status_i[b])
    else $error("interrupt status bit %0d set without an event", b);

    a_clear :
    assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
      clear_i[b] && !status_set_i[b] |=> !status_i[b])
    else $error("interrupt status bit %0d not cleared", b);

    a_hold :
    assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
      status_i[b] && !clear_i[b] |=> status_i[b])
    else $error("interrupt status bit %0d dropped without a clear", b);
  end

  // EVENT SOURCES
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    a_error_entry_is_entry :
    assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
      entry_error_i[q] |-> entry_i[q])
    else $error("error completion of queue %0d without a completion", q);

    a_error_entry_signals :
    assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
      entry_error_i[q] |-> status_set_i[q] && status_set_i[NUM_QUEUES+q])
    else $error("error completion of queue %0d did not interrupt at once", q);

    a_full_entry_is_entry :
    assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
      entry_full_i[q] |-> entry_i[q])
    else $error("CQ of queue %0d filled without a completion", q);

    a_full_entry_signals :
    assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
      entry_full_i[q] |-> status_set_i[q])
    else $error("completion that filled the CQ of queue %0d did not set CQ_DONE", q);

    a_full_entry_restarts :
    assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
      entry_full_i[q] |=> count_i[q] == '0 && !timer_running_i[q])
    else $error("CQ_DONE set by a full CQ left queue %0d counting", q);

    a_queue_error_signals :
    assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
      queue_error_i[q] |-> status_set_i[NUM_QUEUES+q])
    else $error("queue %0d error did not set Q_ERROR", q);

    a_timer_counts :
    assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
      timer_running_i[q] |-> count_i[q] != '0)
    else $error("coalescing timer of queue %0d runs with no counted entry", q);
  end

  // LEVEL OUTPUT
  a_irq_level :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    started_q |-> irq_i == |(status_i & $past(
      enable_i
  )))
  else $error("interrupt output does not match the enabled status");

endmodule

bind kfec_irq kfec_irq_checker u_irq_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .status_i       (status_q),
    .status_set_i   (status_set),
    .clear_i        (csr_irq_clear_i),
    .enable_i       (csr_irq_enable_i),
    .entry_i        (sched_irq_entry_i),
    .entry_error_i  (sched_irq_entry_error_i),
    .entry_full_i   (sched_irq_entry_full_i),
    .queue_error_i  (sched_irq_queue_error_i),
    .timer_running_i(timer_running_q),
    .count_i        (count_q),
    .irq_i          (irq_o)
);
