// Shift and range checks of the LDPC check-node lanes, bound into kfec_ldpc_cnu.
module kfec_ldpc_cnu_checker
  import kfec_pkg::*;
  import kfec_ldpc_pkg::*;
#(
    parameter int unsigned MAX_Z = LDPC_Z_MAX
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic [   LDPC_Z_W-1:0]                 ctrl_cnu_z_i,
    input logic [      MAX_Z-1:0]                 ctrl_cnu_lane_mask_i,
    input logic                                   chan_cnu_wr_en_i,
    input logic                                   sched_table_rd_en_i,
    input logic [LDPC_CIRC_W-1:0]                 sched_table_rd_index_i,
    input logic [LDPC_CIRC_W-1:0]                 wb_circ,
    input logic                                   s1_load,
    input logic [   LDPC_Z_W-1:0]                 sched_cnu_s1_amount_i,
    input logic [      MAX_Z-1:0][LDPC_APP_W-1:0] app_rd_data,
    input logic [      MAX_Z-1:0][LDPC_APP_W-1:0] shifted,
    input logic                                   sched_cnu_s2_valid_i,
    input logic [      MAX_Z-1:0][LDPC_APP_W-1:0] q_value,
    input logic                                   sched_cnu_wb_valid_i,
    input logic [      MAX_Z-1:0][LDPC_APP_W-1:0] new_app
);

  localparam logic [LDPC_APP_W-1:0] APP_MOST_NEGATIVE = {1'b1, {(LDPC_APP_W - 1) {1'b0}}};

  // CHECK ENABLE
  bit checks_on;

  kfec_check_enable u_check_enable (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .checks_on_o(checks_on),
      .started_o  ()
  );

  // MEMORY PORTS
  // The APP memory has one write port for the channel copy and the write-back, and the
  // edge-sign macros have no read-write conflict handling.
  a_app_one_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !(chan_cnu_wr_en_i && sched_cnu_wb_valid_i))
  else $error("channel copy and write-back write the APP memory in one cycle");

  a_sign_no_conflict :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    sched_table_rd_en_i && sched_cnu_wb_valid_i |-> sched_table_rd_index_i != wb_circ)
  else $error("edge signs of circulant %0d read and written in one cycle", wb_circ);

  a_amount_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    s1_load |-> sched_cnu_s1_amount_i < ctrl_cnu_z_i)
  else $error("cyclic shift by %0d for Z %0d", sched_cnu_s1_amount_i, ctrl_cnu_z_i);

  // CYCLIC SHIFT
  // Lane r below Z of the shifted word is lane (r + amount) mod Z of the word read, the
  // property that the formal proof shows for every size and amount.
  for (genvar r = 0; r < MAX_Z; r++) begin : g_lane
    logic [LDPC_Z_W:0] source;

    assign source = (LDPC_Z_W + 1)'(r) + (LDPC_Z_W + 1)'(sched_cnu_s1_amount_i)
        - (((LDPC_Z_W + 1)'(r) + (LDPC_Z_W + 1)'(sched_cnu_s1_amount_i)
          >= (LDPC_Z_W + 1)'(ctrl_cnu_z_i)) ? (LDPC_Z_W + 1)'(ctrl_cnu_z_i) : '0);

    a_cyclic_shift :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      s1_load && ctrl_cnu_lane_mask_i[r] |-> shifted[r] == app_rd_data[source])
    else $error("lane %0d of the shifted word is not lane %0d of the word read", r, source);

    a_q_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      sched_cnu_s2_valid_i |-> q_value[r] != APP_MOST_NEGATIVE)
    else $error("Q value of lane %0d outside [-127, 127]", r);

    a_app_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      sched_cnu_wb_valid_i |-> new_app[r] != APP_MOST_NEGATIVE)
    else $error("APP value of lane %0d outside [-127, 127]", r);
  end

endmodule

bind kfec_ldpc_cnu kfec_ldpc_cnu_checker #(
    .MAX_Z(MAX_Z)
) u_ldpc_cnu_checker (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .ctrl_cnu_z_i          (ctrl_cnu_z_i),
    .ctrl_cnu_lane_mask_i  (ctrl_cnu_lane_mask_i),
    .chan_cnu_wr_en_i      (chan_cnu_wr_en_i),
    .sched_table_rd_en_i   (sched_table_rd_en_i),
    .sched_table_rd_index_i(sched_table_rd_index_i),
    .wb_circ               (sched_cnu_wb_edge_i.circ),
    .s1_load               (s1_load),
    .sched_cnu_s1_amount_i (sched_cnu_s1_amount_i),
    .app_rd_data           (app_rd_data),
    .shifted               (shifted),
    .sched_cnu_s2_valid_i  (sched_cnu_s2_valid_i),
    .q_value               (q_value),
    .sched_cnu_wb_valid_i  (sched_cnu_wb_valid_i),
    .new_app               (new_app)
);
