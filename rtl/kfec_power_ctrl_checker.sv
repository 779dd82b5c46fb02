// Q-channel handshake checks of the power controller, bound into kfec_power_ctrl.
module kfec_power_ctrl_checker (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       qreqn_i,
    input logic       qreq_sync_i,
    input logic       qacceptn_i,
    input logic       qdeny_i,
    input logic [1:0] state_i,
    input logic       drained_i,
    input logic       port_close_i,
    input logic       port_idle_i,
    input logic       work_i,
    input logic       work_q_i,
    input logic       jobs_in_flight_i,
    input logic       dma_rd_busy_i,
    input logic       dma_wr_busy_i
);

  // Encoding of kfec_power_ctrl's state
  localparam logic [1:0] QCH_REQUEST = 2'd1;
  localparam logic [1:0] QCH_STOPPED = 2'd2;

  // CHECK ENABLE
  bit   checks_on;
  logic started_q;

  kfec_check_enable u_check_enable (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .checks_on_o(checks_on),
      .started_o  (started_q)
  );

  // OUTPUTS
  a_accept_deny_exclusive :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni) !(!qacceptn_i && qdeny_i))
  else $error("QACCEPTn and QDENY both active");

  a_accept_only_idle :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    !(!qacceptn_i && $past(
      qacceptn_i
  ) && ($past(
      qreq_sync_i
  ) || $past(
      work_i
  ) || $past(
      work_q_i
  ))))
  else $error("QACCEPTn fell without a request or while work was left");

  a_accept_no_job :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni)
    !(!qacceptn_i && (jobs_in_flight_i || dma_rd_busy_i || dma_wr_busy_i)))
  else $error("QACCEPTn low with a job in flight or an AXI transaction outstanding");

  a_deny_falls_on_withdraw :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    !(!qdeny_i && $past(
      qdeny_i
  ) && !$past(
      qreq_sync_i
  )))
  else $error("QDENY fell while the request was still low");

  a_accept_rises_on_withdraw :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    !(qacceptn_i && !$past(
      qacceptn_i
  ) && !$past(
      qreq_sync_i
  )))
  else $error("QACCEPTn rose while the request was still low");

  // REGISTER PORT
  a_port_closed_when_stopped :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni)
    !(!qacceptn_i && !port_close_i))
  else $error("register port open while QACCEPTn is low");

  a_port_open_when_denied :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni) !(qdeny_i && port_close_i))
  else $error("register port closed while QDENY is high");

  // A transfer taken at the edge after a STOPPED cycle would leave the port busy.
  a_no_transfer_when_stopped :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q) !($past(
      state_i == QCH_STOPPED
  ) && !port_idle_i))
  else $error("register-port transfer taken while stopped");

  // DECISION
  a_decide_bound :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni)
    state_i == QCH_REQUEST && port_idle_i |-> ##[1:2] (!qacceptn_i || qdeny_i))
  else $error("no Q-channel answer within two cycles of the port draining");

  a_decide_leaves_request :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q) !($past(
      state_i == QCH_REQUEST && drained_i
  ) && state_i == QCH_REQUEST))
  else $error("drained request not decided in the next cycle");

  // ANSWER BOUND
  // An answer comes within 8 cycles of the fall of qreqn_i, given that the closed port
  // finishes its transfers within 3 cycles, as it does when the manager takes every
  // response at once. A slower drain is left unchecked until the request ends.
  localparam int unsigned PORT_DRAIN = 3;
  localparam int unsigned ANSWER_MAX = 8;

  logic [3:0] wait_q;
  logic [3:0] close_age_q;
  logic       slow_drain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      close_age_q <= '0;
      slow_drain_q <= 1'b0;
    end else begin
      if (qreqn_i || !qacceptn_i || qdeny_i) wait_q <= '0;
      else if (wait_q != '1) wait_q <= wait_q + 1'b1;
      if (!port_close_i) close_age_q <= '0;
      else if (close_age_q != '1) close_age_q <= close_age_q + 1'b1;
      if (qreqn_i) begin
        slow_drain_q <= 1'b0;
      end else if (port_close_i && close_age_q >= 4'(PORT_DRAIN) && !port_idle_i) begin
        slow_drain_q <= 1'b1;
      end
    end
  end

  a_answer_bound :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni)
    !(!qreqn_i && qacceptn_i && !qdeny_i && wait_q >= 4'(ANSWER_MAX) && !slow_drain_q))
  else $error("no Q-channel answer within %0d cycles of the request", ANSWER_MAX);

endmodule

bind kfec_power_ctrl kfec_power_ctrl_checker u_power_ctrl_checker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .qreqn_i         (qreqn_i),
    .qreq_sync_i     (qreq_sync),
    .qacceptn_i      (qacceptn_o),
    .qdeny_i         (qdeny_o),
    .state_i         (state_q),
    .drained_i       (drained_q),
    .port_close_i    (power_port_close_o),
    .port_idle_i     (csr_port_idle_i),
    .work_i          (work),
    .work_q_i        (work_q),
    .jobs_in_flight_i(sched_jobs_in_flight_i),
    .dma_rd_busy_i   (dma_rd_busy_i),
    .dma_wr_busy_i   (dma_wr_busy_i)
);
