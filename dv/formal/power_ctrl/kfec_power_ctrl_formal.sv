// Formal harness of the Q-channel controller with a free, protocol-keeping requester.
module kfec_power_ctrl_formal (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       qreqn_i,
    input logic       access_pending_i,
    input logic       port_idle_i,
    input logic       jobs_in_flight_i,
    input logic       work_pending_i,
    input logic       timer_running_i,
    input logic       dma_rd_busy_i,
    input logic       dma_wr_busy_i,
    input logic [1:0] unit_busy_i
);

  localparam int unsigned NUM_UNITS = 2;
  localparam int unsigned PORT_DRAIN = 3;  // cycles the closed port takes to finish its transfers
  localparam int unsigned ANSWER_MAX = 8;  // the interface bound from the fall of qreqn_i
  localparam int unsigned COUNT_W = 4;

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // UNIT
  logic qacceptn;
  logic qdeny;
  logic qactive;
  logic port_close;

  kfec_power_ctrl #(
      .NUM_UNITS(NUM_UNITS)
  ) u_power (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .qreqn_i               (qreqn_i),
      .qacceptn_o            (qacceptn),
      .qdeny_o               (qdeny),
      .qactive_o             (qactive),
      .csr_access_pending_i  (access_pending_i),
      .csr_port_idle_i       (port_idle_i),
      .power_port_close_o    (port_close),
      .sched_jobs_in_flight_i(jobs_in_flight_i),
      .sched_work_pending_i  (work_pending_i),
      .irq_timer_running_i   (timer_running_i),
      .dma_rd_busy_i         (dma_rd_busy_i),
      .dma_wr_busy_i         (dma_wr_busy_i),
      .unit_busy_i           (unit_busy_i)
  );

  // GHOST STATE
  // The age of the request since qreqn_i fell, unanswered, and the age of the closed port.
  logic               work;
  logic               qreqn_q;
  logic [COUNT_W-1:0] wait_q;
  logic [COUNT_W-1:0] close_age_q;
  logic [        1:0] work_q;  // work in each of the last two cycles
  logic [        1:0] drained_q;  // closed and idle in each of the last two cycles
  logic               stopped_q;

  assign work = jobs_in_flight_i || work_pending_i || timer_running_i || dma_rd_busy_i
      || dma_wr_busy_i || (|unit_busy_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qreqn_q     <= 1'b1;
      wait_q      <= '0;
      close_age_q <= '0;
      work_q      <= '0;
      drained_q   <= '0;
      stopped_q   <= 1'b0;
    end else begin
      qreqn_q <= qreqn_i;
      if (qreqn_i || !qacceptn || qdeny) wait_q <= '0;
      else if (wait_q != '1) wait_q <= wait_q + 1'b1;
      if (!port_close) close_age_q <= '0;
      else if (close_age_q != '1) close_age_q <= close_age_q + 1'b1;
      work_q <= {work_q[0], work};
      drained_q <= {drained_q[0], port_close && port_idle_i};
      stopped_q <= !qacceptn;
    end
  end

  // ENVIRONMENT
  // The requester keeps the Q-channel protocol and holds qreqn_i high out of reset. The
  // closed port drains within PORT_DRAIN cycles and stays idle. Work starts only from a
  // register transfer, which takes effect at the latest in the cycle after the port is idle,
  // or from work in the last two cycles.
  always_comb begin
    assume (rst_ni == started_q);
    assume (rst_ni || qreqn_i);
    assume (!(qreqn_q && !qreqn_i) || (qacceptn && !qdeny));
    assume (!(!qreqn_q && qreqn_i) || (!qacceptn || qdeny));
    assume (!(port_close && close_age_q >= COUNT_W'(PORT_DRAIN) && !port_idle_i));
    assume (!(port_close && drained_q[0] && !port_idle_i));
    assume (!(drained_q[1] && port_close && work_q == '0 && work));
  end

  // PROPERTIES
  // An answer comes within ANSWER_MAX cycles of the fall of qreqn_i. QACCEPTn is never low
  // with a job in flight or an AXI transaction outstanding, and the register port stays
  // closed while it is low.
  always_comb begin
    if (rst_ni) begin
      a_answer_bound : assert (!(!qreqn_i && qacceptn && !qdeny
          && wait_q >= COUNT_W'(ANSWER_MAX)));
      a_accept_no_job : assert (!(!qacceptn && (jobs_in_flight_i || dma_rd_busy_i
          || dma_wr_busy_i)));
      a_port_closed_when_stopped : assert (!(!qacceptn && !port_close));
      c_accept : cover (!qacceptn && wait_q == COUNT_W'(ANSWER_MAX - 1));
      c_deny : cover (qdeny && qreqn_i);
      c_exit : cover (qacceptn && stopped_q);
    end
  end

endmodule
