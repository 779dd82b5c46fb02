// Handshake and access-rule checks of the register port, bound into kfec_csr.
module kfec_csr_checker
  import kfec_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   awvalid_i,
    input logic                   awready_i,
    input logic [AXIL_ADDR_W-1:0] awaddr_i,
    input logic                   wvalid_i,
    input logic                   wready_i,
    input logic [AXIL_DATA_W-1:0] wdata_i,
    input logic [AXIL_STRB_W-1:0] wstrb_i,
    input logic                   bvalid_i,
    input logic                   bready_i,
    input logic [            1:0] bresp_i,
    input logic                   arvalid_i,
    input logic                   arready_i,
    input logic [AXIL_ADDR_W-1:0] araddr_i,
    input logic                   rvalid_i,
    input logic                   rready_i,
    input logic [AXIL_DATA_W-1:0] rdata_i,
    input logic [            1:0] rresp_i,
    input logic                   port_close_i,
    input logic                   port_idle_i,
    input logic                   port_enable_i,
    input logic                   aw_full_i,
    input logic                   w_full_i,
    input logic                   ar_full_i,
    input logic                   write_exec_i,
    input logic                   write_error_i,
    input logic                   read_exec_i,
    input logic [ NUM_QUEUES-1:0] sched_commands_i,
    input logic [      IRQ_W-1:0] irq_clear_i,
    input logic                   bank_write_i,
    input logic                   stats_write_i,

    input kfec_logmap_table_t [NUM_LOGMAP_TABLES-1:0] logmap_i,
    input logic                                       logmap_write_i
);

  // CHECK WINDOW
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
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

  // RESET WINDOW
  a_no_ready_after_reset :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    !port_enable_i |-> !awready_i && !wready_i && !arready_i)
  else $error("register port ready in reset or in the first cycle after it");

  a_no_response_after_reset :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    !port_enable_i |-> !bvalid_i && !rvalid_i)
  else $error("register port response in reset or in the first cycle after it");

  // MANAGER SIDE
  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    awvalid_i && !awready_i |=> awvalid_i && $stable(
      awaddr_i
  ))
  else $error("AW dropped or changed before awready");

  a_w_held :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    wvalid_i && !wready_i |=> wvalid_i && $stable(
      wdata_i
  ) && $stable(
      wstrb_i
  ))
  else $error("W dropped or changed before wready");

  a_ar_held :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    arvalid_i && !arready_i |=> arvalid_i && $stable(
      araddr_i
  ))
  else $error("AR dropped or changed before arready");

  // SUBORDINATE SIDE
  a_b_held :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    bvalid_i && !bready_i |=> bvalid_i && $stable(
      bresp_i
  ))
  else $error("B dropped or changed before bready");

  a_r_held :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    rvalid_i && !rready_i |=> rvalid_i && $stable(
      rdata_i
  ) && $stable(
      rresp_i
  ))
  else $error("R dropped or changed before rready");

  a_bresp_legal :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    bvalid_i |-> bresp_i inside {AXI_RESP_OKAY, AXI_RESP_SLVERR})
  else $error("write response other than OKAY or SLVERR");

  a_rresp_legal :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    rvalid_i |-> rresp_i inside {AXI_RESP_OKAY, AXI_RESP_SLVERR})
  else $error("read response other than OKAY or SLVERR");

  // ONE OUTSTANDING TRANSFER PER CHANNEL
  a_aw_single :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    awready_i |-> !aw_full_i && !bvalid_i)
  else $error("AW accepted while a write is outstanding");

  a_w_single :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    wready_i |-> !w_full_i && !bvalid_i)
  else $error("W accepted while a write is outstanding");

  a_ar_single :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    arready_i |-> !ar_full_i && !rvalid_i)
  else $error("AR accepted while a read is outstanding");

  a_write_response :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    write_exec_i |=> bvalid_i)
  else $error("write executed without a response");

  a_read_response :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    read_exec_i |=> rvalid_i)
  else $error("read executed without a response");

  // CLOSED PORT
  a_closed_aw :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    port_close_i && awvalid_i && awready_i |-> w_full_i)
  else $error("new write accepted while the port is closed");

  a_closed_w :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    port_close_i && wvalid_i && wready_i |-> aw_full_i)
  else $error("new write accepted while the port is closed");

  a_closed_ar :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    port_close_i |-> !arready_i)
  else $error("read accepted while the port is closed");

  a_idle :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    port_idle_i == !(aw_full_i || w_full_i || ar_full_i || bvalid_i || rvalid_i))
  else $error("port idle flag does not match the outstanding transfers");

  // REFUSED WRITES
  a_refused_write_no_effect :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    write_exec_i && write_error_i
      |-> sched_commands_i == '0 && irq_clear_i == '0 && !bank_write_i && !stats_write_i)
  else
    $error("a refused write reached the queues, the interrupt status, the bank or the statistics");

  a_command_needs_write :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    !write_exec_i |-> sched_commands_i == '0 && irq_clear_i == '0 && !bank_write_i && !stats_write_i)
  else $error("queue command, status clear, bank or statistics write without a register write");

  // LOG-MAP TABLES
  // Checked in the first cycle after reset only, because the bank clock may first run at the
  // second edge in reset when a simulation starts from random state.
  a_logmap_reset :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    rst_ni && !started_q |-> logmap_i == {NUM_LOGMAP_TABLES{LOGMAP_TABLE_RESET}})
  else $error("log-MAP table registers do not hold their reset value after reset");

  a_logmap_held :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    !logmap_write_i |=> $stable(
      logmap_i
  ))
  else $error("log-MAP table register changed without a write");

endmodule

bind kfec_csr kfec_csr_checker u_csr_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .awvalid_i(s_axil_awvalid_i),
    .awready_i(s_axil_awready_o),
    .awaddr_i(s_axil_awaddr_i),
    .wvalid_i(s_axil_wvalid_i),
    .wready_i(s_axil_wready_o),
    .wdata_i(s_axil_wdata_i),
    .wstrb_i(s_axil_wstrb_i),
    .bvalid_i(s_axil_bvalid_o),
    .bready_i(s_axil_bready_i),
    .bresp_i(s_axil_bresp_o),
    .arvalid_i(s_axil_arvalid_i),
    .arready_i(s_axil_arready_o),
    .araddr_i(s_axil_araddr_i),
    .rvalid_i(s_axil_rvalid_o),
    .rready_i(s_axil_rready_i),
    .rdata_i(s_axil_rdata_o),
    .rresp_i(s_axil_rresp_o),
    .port_close_i(csr_port_close_i),
    .port_idle_i(csr_port_idle_o),
    .port_enable_i(port_enable_q),
    .aw_full_i(aw_full_q),
    .w_full_i(w_full_q),
    .ar_full_i(ar_full_q),
    .write_exec_i(write_exec),
    .write_error_i(write_error),
    .read_exec_i(read_exec),
    .sched_commands_i(csr_sched_ring_write_o | csr_sched_sq_tail_write_o
        | csr_sched_cq_head_write_o | csr_sched_ctrl_write_o),
    .irq_clear_i(csr_irq_clear_o),
    .bank_write_i(bank_write),
    .stats_write_i(|{csr_stats_write, csr_stats_clear}),
    .logmap_i(logmap_q),
    .logmap_write_i(|logmap_en)
);
