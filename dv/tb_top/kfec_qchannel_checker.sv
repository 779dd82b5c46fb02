// Protocol checker of the Q-channel and of the ports it closes.
module kfec_qchannel_checker (
    input logic clk_i,
    input logic rst_ni,
    input logic qreqn_i,
    input logic qacceptn_i,
    input logic qdeny_i,
    input logic qactive_i,
    input logic s_axil_awvalid_i,
    input logic s_axil_awready_i,
    input logic s_axil_wvalid_i,
    input logic s_axil_wready_i,
    input logic s_axil_arvalid_i,
    input logic s_axil_arready_i,
    input logic m_axi_awvalid_i,
    input logic m_axi_wvalid_i,
    input logic m_axi_arvalid_i
);
  // CHANNEL STATES, {qreqn, qacceptn, qdeny}
  typedef enum logic [2:0] {
    STATE_RUN      = 3'b110,
    STATE_REQUEST  = 3'b010,
    STATE_STOPPED  = 3'b000,
    STATE_EXIT     = 3'b100,
    STATE_DENIED   = 3'b011,
    STATE_CONTINUE = 3'b111
  } channel_state_e;

  localparam int unsigned CLOSE_EDGES = 3;  // edges of a low QREQn after which the port is shut

  logic [2:0] state;
  logic register_handshake;
  logic write_address_handshake;
  logic write_data_handshake;
  logic new_register_transfer;
  logic manager_valid;
  logic register_valid;

  assign state = {qreqn_i, qacceptn_i, qdeny_i};
  assign register_handshake = (s_axil_awvalid_i && s_axil_awready_i)
      || (s_axil_wvalid_i && s_axil_wready_i) || (s_axil_arvalid_i && s_axil_arready_i);
  assign write_address_handshake = s_axil_awvalid_i && s_axil_awready_i;
  assign write_data_handshake = s_axil_wvalid_i && s_axil_wready_i;
  assign manager_valid = m_axi_awvalid_i || m_axi_wvalid_i || m_axi_arvalid_i;
  assign register_valid = s_axil_awvalid_i || s_axil_wvalid_i || s_axil_arvalid_i;

  function automatic bit legal_step(logic [2:0] previous, logic [2:0] current);
    case (previous)
      STATE_RUN: return current inside {STATE_RUN, STATE_REQUEST};
      STATE_REQUEST: return current inside {STATE_REQUEST, STATE_STOPPED, STATE_DENIED};
      STATE_STOPPED: return current inside {STATE_STOPPED, STATE_EXIT};
      STATE_EXIT: return current inside {STATE_EXIT, STATE_RUN};
      STATE_DENIED: return current inside {STATE_DENIED, STATE_CONTINUE};
      STATE_CONTINUE: return current inside {STATE_CONTINUE, STATE_RUN};
      default: return 1'b0;
    endcase
  endfunction

  // RESET WINDOW
  // As in the port checkers, a flop whose reset starts low from random initial state sees
  // no reset edge, so checks in reset wait for the first clock edge in reset.
  logic reset_edge_seen_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) reset_edge_seen_q <= 1'b1;
  end

  logic past_valid_q;
  logic [2:0] state_q;
  int unsigned low_edges_q;  // consecutive edges that sampled QREQn low
  int write_balance_q;  // write addresses accepted less write data accepted

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
      state_q <= STATE_RUN;
      low_edges_q <= 0;
      write_balance_q <= 0;
    end else begin
      past_valid_q <= 1'b1;
      state_q <= state;
      low_edges_q <= qreqn_i ? 0 : low_edges_q + 1;
      write_balance_q <= write_balance_q + int'(write_address_handshake)
          - int'(write_data_handshake);
    end
  end

  // RESET STATE
  assert property (@(posedge clk_i) reset_edge_seen_q && !rst_ni |-> qacceptn_i && !qdeny_i)
  else $error("Q-channel in reset: qacceptn_o %0d, qdeny_o %0d", qacceptn_i, qdeny_i);

  assert property (@(posedge clk_i) reset_edge_seen_q && !past_valid_q && rst_ni |-> qreqn_i)
  else $error("QREQn low when reset was released");

  // HANDSHAKE
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q |-> legal_step(state_q, state))
  else $error("Q-channel moved from {qreqn, qacceptn, qdeny} = %b to %b", state_q, state);

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(!qacceptn_i && qdeny_i))
  else $error("qacceptn_o and qdeny_o active together");

  // PORTS WHILE STOPPED
  assert property (@(posedge clk_i) disable iff (!rst_ni) !qacceptn_i |-> !register_handshake)
  else $error("register port handshake while the Q-channel is stopped");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !qacceptn_i |-> !manager_valid)
  else $error("AXI manager valid while the Q-channel is stopped: aw %0d w %0d ar %0d",
              m_axi_awvalid_i, m_axi_wvalid_i, m_axi_arvalid_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !qacceptn_i && register_valid |-> qactive_i)
  else $error("qactive_o low with a register access waiting while stopped");

  // A request is seen two edges after QREQn is first sampled low, and a transfer may still
  // be accepted in that cycle, so the port must take no new address or write data from the
  // next edge on. Only the missing half of a write whose other half it holds may follow.
  assign new_register_transfer = (s_axil_arvalid_i && s_axil_arready_i)
      || (write_address_handshake && write_balance_q >= 0)
      || (write_data_handshake && write_balance_q <= 0);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state == STATE_REQUEST && low_edges_q >= CLOSE_EDGES |-> !new_register_transfer)
  else $error("register port accepted a transfer %0d edges into a Q-channel request",
              low_edges_q + 1);
endmodule
