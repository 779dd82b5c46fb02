// Q-channel controller that closes the register port, decides quiescence and reports activity.
module kfec_power_ctrl #(
    parameter int unsigned NUM_UNITS = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Q-CHANNEL
    input  logic qreqn_i,
    output logic qacceptn_o,
    output logic qdeny_o,
    output logic qactive_o,

    // REGISTER PORT
    input  logic csr_access_pending_i,  // port valids, no clock in between
    input  logic csr_port_idle_i,
    output logic power_port_close_o,

    // WORK
    input logic                 sched_jobs_in_flight_i,
    input logic                 sched_work_pending_i,
    input logic                 irq_timer_running_i,
    input logic                 dma_rd_busy_i,
    input logic                 dma_wr_busy_i,
    input logic [NUM_UNITS-1:0] unit_busy_i
);

  // EXIT and CONTINUE are the cycles in which STOPPED or DENIED sees the
  // synchronized request high. The outputs answer at the next edge, so neither
  // needs a state of its own.
  typedef enum logic [1:0] {
    QCH_RUN,
    QCH_REQUEST,
    QCH_STOPPED,
    QCH_DENIED
  } qch_state_e;

  // REQUEST SYNCHRONIZER
  logic qreq_sync;

  kfec_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_qreq_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (qreqn_i),
      .q_o   (qreq_sync)
  );

  // WORK FLAGS
  // The decision looks at this cycle's flags and the last cycle's, so work
  // handed from one flag to the next with a cycle between still counts.
  logic work;
  logic work_q;

  assign work = sched_jobs_in_flight_i || sched_work_pending_i || irq_timer_running_i
      || dma_rd_busy_i || dma_wr_busy_i || (|unit_busy_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      work_q <= 1'b0;
    end else begin
      work_q <= work;
    end
  end

  // HANDSHAKE
  qch_state_e state_q;
  qch_state_e state_d;
  logic       drained_q;  // the closed port held no transfer and no response
  logic       qacceptn_q;
  logic       qdeny_q;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      QCH_RUN: begin
        if (!qreq_sync) state_d = QCH_REQUEST;
      end
      // A request withdrawn before the answer, which the protocol forbids, is denied.
      QCH_REQUEST: begin
        if (drained_q) state_d = (work || work_q || qreq_sync) ? QCH_DENIED : QCH_STOPPED;
      end
      QCH_STOPPED: begin
        if (qreq_sync) state_d = QCH_RUN;
      end
      QCH_DENIED: begin
        if (qreq_sync) state_d = QCH_RUN;
      end
      default: state_d = QCH_RUN;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= QCH_RUN;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_q <= 1'b0;
    end else if (state_q == QCH_REQUEST) begin
      drained_q <= csr_port_idle_i;
    end else begin
      drained_q <= 1'b0;
    end
  end

  // The outputs cross to the controller's clock, so each comes straight from a flop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qacceptn_q <= 1'b1;
      qdeny_q    <= 1'b0;
    end else begin
      qacceptn_q <= state_d != QCH_STOPPED;
      qdeny_q    <= state_d == QCH_DENIED;
    end
  end

  assign qacceptn_o = qacceptn_q;
  assign qdeny_o = qdeny_q;
  assign qactive_o = csr_access_pending_i || work_q;
  assign power_port_close_o = (state_q == QCH_REQUEST) || (state_q == QCH_STOPPED);

endmodule
