// Per-queue interrupt coalescing, the W1C interrupt status and the level interrupt.
module kfec_irq
  import kfec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // EVENTS
    input logic [NUM_QUEUES-1:0] sched_irq_entry_i,
    input logic [NUM_QUEUES-1:0] sched_irq_entry_error_i,
    input logic [NUM_QUEUES-1:0] sched_irq_entry_full_i,
    input logic [NUM_QUEUES-1:0] sched_irq_queue_error_i,

    // REGISTER BANK
    input  logic [     IRQ_W-1:0]                   csr_irq_enable_i,
    input  logic [     IRQ_W-1:0]                   csr_irq_clear_i,
    input  logic [NUM_QUEUES-1:0][COAL_COUNT_W-1:0] csr_irq_coal_count_i,
    input  logic [NUM_QUEUES-1:0][COAL_TIMER_W-1:0] csr_irq_coal_timer_i,
    output logic [     IRQ_W-1:0]                   irq_csr_status_o,

    // OUTPUTS
    output logic irq_timer_running_o,
    output logic irq_o
);

  logic [NUM_QUEUES-1:0] done_set;
  logic [NUM_QUEUES-1:0][COAL_COUNT_W-1:0] count_q;  // entries since CQ_DONE was last set
  logic [NUM_QUEUES-1:0] timer_running_q;

  // COALESCING
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic [COAL_COUNT_W-1:0] count_next;
    logic [COAL_COUNT_W-1:0] threshold;
    logic [COAL_TIMER_W-1:0] timer_q;
    logic                    count_fire;
    logic                    timer_fire;
    logic                    timer_start;

    // A threshold of zero acts as one.
    assign threshold = (csr_irq_coal_count_i[q] == '0) ? COAL_COUNT_W'(1) : csr_irq_coal_count_i[q];
    assign count_next = (count_q[q] == '1) ? count_q[q] : count_q[q] + 1'b1;
    assign count_fire = sched_irq_entry_i[q] && count_next >= threshold;
    assign timer_fire = timer_running_q[q] && timer_q == COAL_TIMER_W'(1);
    assign timer_start = sched_irq_entry_i[q] && count_q[q] == '0 && csr_irq_coal_timer_i[q] != '0;
    assign done_set[q] = count_fire || timer_fire || sched_irq_entry_error_i[q]
        || sched_irq_entry_full_i[q];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[q] <= '0;
      end else if (done_set[q] || sched_irq_entry_i[q]) begin
        count_q[q] <= done_set[q] ? '0 : count_next;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        timer_running_q[q] <= 1'b0;
        timer_q <= '0;
      end else if (done_set[q]) begin
        timer_running_q[q] <= 1'b0;
      end else if (timer_start) begin
        timer_running_q[q] <= 1'b1;
        timer_q <= csr_irq_coal_timer_i[q];
      end else if (timer_running_q[q]) begin
        timer_q <= timer_q - 1'b1;
      end
    end
  end

  // STATUS
  // A hardware set wins over a software clear of the same bit in the same cycle.
  logic [IRQ_W-1:0] status_q;
  logic [IRQ_W-1:0] status_set;
  logic [IRQ_W-1:0] status_next;
  logic irq_q;

  assign status_set  = {sched_irq_queue_error_i | sched_irq_entry_error_i, done_set};
  assign status_next = (status_q & ~csr_irq_clear_i) | status_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else if (|status_set || |csr_irq_clear_i) begin
      status_q <= status_next;
    end
  end

  // The level output is registered so that it cannot glitch, and it follows the status bits
  // in the same cycle and a new enable one cycle later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(status_next & csr_irq_enable_i);
    end
  end

  assign irq_csr_status_o = status_q;
  assign irq_timer_running_o = |timer_running_q;
  assign irq_o = irq_q;

endmodule
