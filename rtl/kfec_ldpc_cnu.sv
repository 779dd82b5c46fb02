// Check-node lanes of the LDPC decoder with the APP, message, edge-sign and layer FIFO memories.
module kfec_ldpc_cnu
  import kfec_pkg::*;
  import kfec_ldpc_pkg::*;
#(
    parameter  int unsigned MAX_Z      = LDPC_Z_MAX,
    parameter  int unsigned FIFO_DEPTH = LDPC_FIFO_DEPTH,
    localparam int unsigned FIFO_AW    = $clog2(FIFO_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,
    // block
    input logic [LDPC_Z_W-1:0] ctrl_cnu_z_i,
    input logic [MAX_Z-1:0] ctrl_cnu_lane_mask_i,  // lanes below Z
    input logic ctrl_cnu_first_iter_i,  // old messages are zero
    // channel copy
    input logic chan_cnu_wr_en_i,
    input logic [LDPC_NB_W-1:0] chan_cnu_wr_column_i,
    input logic [MAX_Z-1:0][LDPC_APP_W-1:0] chan_cnu_wr_data_i,
    // table walk, which also reads the edge signs
    input logic sched_table_rd_en_i,
    input logic [LDPC_CIRC_W-1:0] sched_table_rd_index_i,
    // Each stage takes only some fields of the edge record.
    /* verilator lint_off UNUSEDSIGNAL */
    // issue
    input logic sched_mem_rd_en_i,
    input kfec_ldpc_edge_t sched_mem_rd_edge_i,
    // read pipeline
    input logic sched_cnu_advance_i,
    input logic sched_cnu_s1_valid_i,
    input kfec_ldpc_edge_t sched_cnu_s1_edge_i,
    input logic [LDPC_Z_W-1:0] sched_cnu_s1_amount_i,
    input logic sched_cnu_s2_valid_i,  // stage 2 moves
    input kfec_ldpc_edge_t sched_cnu_s2_edge_i,
    input logic [FIFO_AW-1:0] sched_cnu_fifo_wr_ptr_i,
    // layer hand-over
    input logic sched_cnu_xfer_i,
    input logic [LDPC_MB_W-1:0] sched_cnu_xfer_layer_i,
    // write-back
    input logic sched_cnu_fifo_rd_en_i,
    input logic [FIFO_AW-1:0] sched_cnu_fifo_rd_ptr_i,
    input logic sched_cnu_wb_valid_i,
    input kfec_ldpc_edge_t sched_cnu_wb_edge_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // early termination and decisions
    output logic cnu_ctrl_parity_fail_o,  // with the hand-over
    output logic cnu_ctrl_sign_change_o,  // with a write-back
    output logic [MAX_Z-1:0] cnu_hd_signs_o  // with a write-back
);

  typedef logic [LDPC_APP_W-1:0] app_t;
  typedef logic [LDPC_MSG_W-1:0] message_t;

  // MEMORIES
  logic                             app_wr_en;
  logic             [LDPC_NB_W-1:0] app_wr_column;
  app_t             [    MAX_Z-1:0] app_wr_data;
  app_t             [    MAX_Z-1:0] app_rd_data;
  kfec_ldpc_msg_t   [    MAX_Z-1:0] msg_rd_data;
  kfec_ldpc_msg_t   [    MAX_Z-1:0] msg_wr_data;
  logic             [    MAX_Z-1:0] sign_rd_data;
  logic                             sign_rd_valid_q;
  logic             [    MAX_Z-1:0] sign_q;  // old signs of the circulant waiting to issue
  logic             [    MAX_Z-1:0] s1_sign_q;
  logic             [    MAX_Z-1:0] sign_wr_data;
  kfec_ldpc_q_t     [    MAX_Z-1:0] fifo_wr_data;
  kfec_ldpc_q_t     [    MAX_Z-1:0] fifo_rd_data;

  // STAGE 1
  app_t             [    MAX_Z-1:0] shifted;
  message_t         [    MAX_Z-1:0] old_msg;
  logic                             s1_load;
  app_t             [    MAX_Z-1:0] app_q;
  message_t         [    MAX_Z-1:0] old_msg_q;

  // STAGE 2
  app_t             [    MAX_Z-1:0] q_value;
  kfec_ldpc_acc_t   [    MAX_Z-1:0] acc_q;
  kfec_ldpc_acc_t   [    MAX_Z-1:0] acc_d;

  // WRITE-BACK
  kfec_ldpc_final_t [    MAX_Z-1:0] final_q;
  kfec_ldpc_final_t [    MAX_Z-1:0] final_d;
  app_t             [    MAX_Z-1:0] new_app;
  logic             [    MAX_Z-1:0] new_sign;
  logic             [    MAX_Z-1:0] read_sign;  // APP signs the layer read
  logic             [    MAX_Z-1:0] parity;

  // Saturation to [-127, 127]
  localparam logic signed [LDPC_DIFF_W-1:0] APP_HIGH = LDPC_DIFF_W'(2 ** (LDPC_APP_W - 1) - 1);
  localparam logic signed [LDPC_DIFF_W-1:0] APP_LOW = -APP_HIGH;

  function automatic app_t saturate(logic signed [LDPC_DIFF_W-1:0] value);
    if (value > APP_HIGH) begin
      return app_t'(APP_HIGH);
    end else if (value < APP_LOW) begin
      return app_t'(APP_LOW);
    end
    return app_t'(value);
  endfunction

  // Scaling by 0.75, rounding half up, saturated to the message magnitude
  function automatic logic [LDPC_MAG_W-1:0] scale(logic [LDPC_ABS_W-1:0] magnitude);
    logic [LDPC_ABS_W+1:0] product;
    logic [LDPC_ABS_W-1:0] scaled;
    product = {2'b00, magnitude} + {1'b0, magnitude, 1'b0} + (LDPC_ABS_W + 2)'(2);
    scaled  = LDPC_ABS_W'(product >> 2);
    return (scaled > LDPC_ABS_W'(2 ** LDPC_MAG_W - 1)) ? '1 : LDPC_MAG_W'(scaled);
  endfunction

  // MEMORIES
  assign app_wr_en     = chan_cnu_wr_en_i || sched_cnu_wb_valid_i;
  assign app_wr_column = chan_cnu_wr_en_i ? chan_cnu_wr_column_i : sched_cnu_wb_edge_i.column;
  assign app_wr_data   = chan_cnu_wr_en_i ? chan_cnu_wr_data_i : new_app;

  kfec_ldpc_ram #(
      .DEPTH (LDPC_NB_MAX),
      .LANES (MAX_Z),
      .LANE_W(LDPC_APP_W)
  ) u_app_ram (
      .clk_i    (clk_i),
      .rd_en_i  (sched_mem_rd_en_i),
      .rd_addr_i(sched_mem_rd_edge_i.column),
      .rd_data_o(app_rd_data),
      .wr_en_i  (app_wr_en),
      .wr_addr_i(app_wr_column),
      .wr_data_i(app_wr_data)
  );

  kfec_ldpc_ram #(
      .DEPTH (LDPC_MB_MAX),
      .LANES (MAX_Z),
      .LANE_W(LDPC_MSG_WORD_W)
  ) u_msg_ram (
      .clk_i    (clk_i),
      .rd_en_i  (sched_mem_rd_en_i),
      .rd_addr_i(sched_mem_rd_edge_i.layer),
      .rd_data_o(msg_rd_data),
      .wr_en_i  (sched_cnu_xfer_i),
      .wr_addr_i(sched_cnu_xfer_layer_i),
      .wr_data_i(msg_wr_data)
  );

  // The edge signs are deep enough for SRAM macros, whose output comes late in the cycle.
  // The signs of a circulant are read with its table entry and registered, so they wait
  // with the entry through any stall and reach stage 1 from a flop.
  kfec_ram_2p #(
      .DEPTH(LDPC_CIRC_MAX),
      .WIDTH(MAX_Z)
  ) u_sign_ram (
      .clk_i    (clk_i),
      .rd_en_i  (sched_table_rd_en_i),
      .rd_addr_i(sched_table_rd_index_i),
      .rd_data_o(sign_rd_data),
      .wr_en_i  (sched_cnu_wb_valid_i),
      .wr_addr_i(sched_cnu_wb_edge_i.circ),
      .wr_data_i(sign_wr_data),
      .wr_mask_i({MAX_Z{1'b1}})
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sign_rd_valid_q <= 1'b0;
    end else begin
      sign_rd_valid_q <= sched_table_rd_en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sign_rd_valid_q) begin
      sign_q <= sign_rd_data;
    end
  end

  // The issue can come in the cycle after the read, with the signs still at the RAM
  // output, and stage 1 can stall, so the signs move into stage 1 with the issue.
  always_ff @(posedge clk_i) begin
    if (sched_mem_rd_en_i) begin
      s1_sign_q <= sign_rd_valid_q ? sign_rd_data : sign_q;
    end
  end

  kfec_ldpc_ram #(
      .DEPTH (FIFO_DEPTH),
      .LANES (MAX_Z),
      .LANE_W(LDPC_Q_W)
  ) u_fifo_ram (
      .clk_i    (clk_i),
      .rd_en_i  (sched_cnu_fifo_rd_en_i),
      .rd_addr_i(sched_cnu_fifo_rd_ptr_i),
      .rd_data_o(fifo_rd_data),
      .wr_en_i  (sched_cnu_s2_valid_i),
      .wr_addr_i(sched_cnu_fifo_wr_ptr_i),
      .wr_data_i(fifo_wr_data)
  );

  // STAGE 1, SHIFT AND OLD MESSAGE
  kfec_ldpc_shift #(
      .LANES   (MAX_Z),
      .WIDTH   (LDPC_APP_W),
      .AMOUNT_W(LDPC_Z_W)
  ) u_shift (
      .data_i  (app_rd_data),
      .z_i     (ctrl_cnu_z_i),
      .amount_i(sched_cnu_s1_amount_i),
      .data_o  (shifted)
  );

  always_comb begin
    for (int unsigned r = 0; r < MAX_Z; r++) begin
      logic [LDPC_MAG_W-1:0] magnitude;
      magnitude = (sched_cnu_s1_edge_i.pos == msg_rd_data[r].index) ? msg_rd_data[r].min2
          : msg_rd_data[r].min1;
      if (ctrl_cnu_first_iter_i) begin
        old_msg[r] = '0;
      end else if (s1_sign_q[r]) begin
        old_msg[r] = -message_t'(magnitude);
      end else begin
        old_msg[r] = message_t'(magnitude);
      end
    end
  end

  assign s1_load = sched_cnu_advance_i && sched_cnu_s1_valid_i;

  always_ff @(posedge clk_i) begin
    if (s1_load) begin
      app_q     <= shifted;
      old_msg_q <= old_msg;
    end
  end

  // STAGE 2, Q AND RUNNING MINIMA
  always_comb begin
    for (int unsigned r = 0; r < MAX_Z; r++) begin
      logic [LDPC_DIFF_W-1:0] difference;
      logic [ LDPC_ABS_W-1:0] magnitude;
      logic                   negative;
      difference = {app_q[r][LDPC_APP_W-1], app_q[r]} - LDPC_DIFF_W'($signed(old_msg_q[r]));
      q_value[r] = saturate(difference);
      negative = q_value[r][LDPC_APP_W-1];
      magnitude = negative ? LDPC_ABS_W'(-q_value[r]) : LDPC_ABS_W'(q_value[r]);
      fifo_wr_data[r].app_sign = app_q[r][LDPC_APP_W-1];
      fifo_wr_data[r].q = q_value[r];
      if (sched_cnu_s2_edge_i.first) begin
        acc_d[r].sign   = negative;
        acc_d[r].parity = app_q[r][LDPC_APP_W-1];
        acc_d[r].index  = sched_cnu_s2_edge_i.pos;
        acc_d[r].min1   = magnitude;
        acc_d[r].min2   = LDPC_ABS_MAX;
      end else begin
        acc_d[r]        = acc_q[r];
        acc_d[r].sign   = acc_q[r].sign ^ negative;
        acc_d[r].parity = acc_q[r].parity ^ app_q[r][LDPC_APP_W-1];
        if (magnitude < acc_q[r].min1) begin
          acc_d[r].index = sched_cnu_s2_edge_i.pos;
          acc_d[r].min1  = magnitude;
          acc_d[r].min2  = acc_q[r].min1;
        end else if (magnitude < acc_q[r].min2) begin
          acc_d[r].min2 = magnitude;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sched_cnu_s2_valid_i) begin
      acc_q <= acc_d;
    end
  end

  // LAYER HAND-OVER
  always_comb begin
    for (int unsigned r = 0; r < MAX_Z; r++) begin
      final_d[r].sign      = acc_q[r].sign;
      final_d[r].msg.index = acc_q[r].index;
      final_d[r].msg.min1  = scale(acc_q[r].min1);
      final_d[r].msg.min2  = scale(acc_q[r].min2);
      msg_wr_data[r]       = final_d[r].msg;
      parity[r]            = acc_q[r].parity;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sched_cnu_xfer_i) begin
      final_q <= final_d;
    end
  end

  assign cnu_ctrl_parity_fail_o = sched_cnu_xfer_i && ((parity & ctrl_cnu_lane_mask_i) != '0);

  // WRITE-BACK
  always_comb begin
    for (int unsigned r = 0; r < MAX_Z; r++) begin
      logic     [LDPC_MAG_W-1:0] magnitude;
      logic                      negative;
      message_t                  message;
      magnitude = (sched_cnu_wb_edge_i.pos == final_q[r].msg.index) ? final_q[r].msg.min2
          : final_q[r].msg.min1;
      negative = final_q[r].sign ^ fifo_rd_data[r].q[LDPC_APP_W-1];
      message = negative ? -message_t'(magnitude) : message_t'(magnitude);
      new_app[r] = saturate({fifo_rd_data[r].q[LDPC_APP_W-1], fifo_rd_data[r].q} +
                            LDPC_DIFF_W'($signed(message)));
      sign_wr_data[r] = negative;
      new_sign[r] = new_app[r][LDPC_APP_W-1];
      read_sign[r] = fifo_rd_data[r].app_sign;
    end
  end

  assign cnu_ctrl_sign_change_o = sched_cnu_wb_valid_i
      && (((new_sign ^ read_sign) & ctrl_cnu_lane_mask_i) != '0);
  assign cnu_hd_signs_o = new_sign;

endmodule
