// Layer scheduler of the LDPC decoder: circulant issue, block-column hazards, layer hand-over and write-back order.
module kfec_ldpc_sched
  import kfec_pkg::*;
  import kfec_ldpc_pkg::*;
#(
    parameter  int unsigned MAX_NB     = LDPC_NB_MAX,
    parameter  int unsigned FIFO_DEPTH = LDPC_FIFO_DEPTH,
    localparam int unsigned FIFO_AW    = $clog2(FIFO_DEPTH),
    localparam int unsigned FIFO_CW    = $clog2(FIFO_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    // iteration control
    input logic ctrl_sched_start_i,  // pulse: run one iteration
    input logic ctrl_sched_flush_i,  // pulse: abandon it
    input logic ctrl_sched_rot_clear_i,  // pulse: words in natural order
    input logic [LDPC_Z_W-1:0] ctrl_sched_z_i,  // held for the block
    input logic [LDPC_CIRC_W-1:0] ctrl_sched_count_i,
    output logic sched_ctrl_busy_o,
    // code table
    output logic sched_table_rd_en_o,
    output logic [LDPC_CIRC_W-1:0] sched_table_rd_index_o,
    input kfec_ldpc_entry_t table_sched_entry_i,  // a cycle after the read
    // issue, the memory reads of one circulant
    output logic sched_mem_rd_en_o,
    output kfec_ldpc_edge_t sched_mem_rd_edge_o,
    // read pipeline
    output logic sched_cnu_advance_o,  // stages 1 and 2 move
    output logic sched_cnu_s1_valid_o,
    output kfec_ldpc_edge_t sched_cnu_s1_edge_o,
    output logic [LDPC_Z_W-1:0] sched_cnu_s1_amount_o,  // cyclic shift of the read word
    output logic sched_cnu_s2_valid_o,
    output kfec_ldpc_edge_t sched_cnu_s2_edge_o,
    output logic [FIFO_AW-1:0] sched_cnu_fifo_wr_ptr_o,
    // layer hand-over to the write-back
    output logic sched_cnu_xfer_o,
    output logic [LDPC_MB_W-1:0] sched_cnu_xfer_layer_o,
    // write-back
    output logic sched_cnu_fifo_rd_en_o,
    output logic [FIFO_AW-1:0] sched_cnu_fifo_rd_ptr_o,
    output logic sched_cnu_wb_valid_o,  // the APP word is written
    output kfec_ldpc_edge_t sched_cnu_wb_edge_o,
    // hazard state, for the checkers
    output logic [MAX_NB-1:0] sched_pending_o
);

  localparam int unsigned NB_AW = $clog2(MAX_NB);

  // TABLE WALK
  logic run_q;
  logic [LDPC_CIRC_W-1:0] read_index_q;
  logic [LDPC_CIRC_W-1:0] entry_index_q;
  logic entry_valid_q;
  logic table_rd_en;
  kfec_ldpc_entry_t entry;

  // ISSUE
  logic [LDPC_POS_W-1:0] pos_q;
  logic [LDPC_MB_W-1:0] layer_q;
  logic [MAX_NB-1:0] pending_q;
  logic [MAX_NB-1:0][LDPC_Z_W-1:0] rot_q;
  logic [LDPC_Z_W-1:0] rot;
  logic [LDPC_Z_W:0] amount_diff;
  logic [LDPC_Z_W-1:0] amount;
  logic entry_pending;
  logic issue;
  kfec_ldpc_edge_t issue_edge;

  // READ PIPELINE
  logic advance;
  logic s1_valid_q;
  kfec_ldpc_edge_t s1_edge_q;
  logic [LDPC_Z_W-1:0] s1_amount_q;
  logic s2_valid_q;
  kfec_ldpc_edge_t s2_edge_q;
  logic s2_move;
  logic s2_blocked;

  // LAYER HAND-OVER
  logic acc_done_q;  // a whole layer is accumulated
  logic [LDPC_POS_W-1:0] acc_count_q;
  logic [LDPC_MB_W-1:0] acc_layer_q;
  logic xfer;

  // LAYER FIFO
  kfec_ldpc_edge_t [FIFO_DEPTH-1:0] fifo_edge_q;
  logic [FIFO_AW-1:0] fifo_wr_ptr_q;
  logic [FIFO_AW-1:0] fifo_rd_ptr_q;
  logic [FIFO_CW-1:0] fifo_count_q;
  logic fifo_full;

  // WRITE-BACK
  logic [LDPC_POS_W-1:0] wb_left_q;  // edges of the write-back layer still to pop
  logic pop;
  logic wb_valid_q;
  kfec_ldpc_edge_t wb_edge_q;

  // TABLE WALK
  // The table RAM output register doubles as the entry register, so a read is issued only
  // when the entry held there is taken or was never loaded.
  assign table_rd_en = run_q && (!entry_valid_q || issue);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q         <= 1'b0;
      read_index_q  <= '0;
      entry_index_q <= '0;
      entry_valid_q <= 1'b0;
    end else if (ctrl_sched_flush_i) begin
      run_q         <= 1'b0;
      entry_valid_q <= 1'b0;
    end else if (ctrl_sched_start_i) begin
      run_q         <= 1'b1;
      read_index_q  <= '0;
      entry_valid_q <= 1'b0;
    end else begin
      if (table_rd_en) begin
        run_q         <= (read_index_q != ctrl_sched_count_i - LDPC_CIRC_W'(1));
        read_index_q  <= read_index_q + LDPC_CIRC_W'(1);
        entry_index_q <= read_index_q;
        entry_valid_q <= 1'b1;
      end else if (issue) begin
        entry_valid_q <= 1'b0;
      end
    end
  end

  assign sched_table_rd_en_o = table_rd_en;
  assign sched_table_rd_index_o = read_index_q;
  assign entry = table_sched_entry_i;

  // ISSUE
  // A block column with a write still to come from an earlier layer is not read until
  // that write is done, whatever the table order.
  assign entry_pending = pending_q[NB_AW'(entry.column)];
  assign issue = entry_valid_q && !entry_pending && advance && !ctrl_sched_flush_i;
  assign rot = rot_q[NB_AW'(entry.column)];
  assign amount_diff = {1'b0, entry.shift} - {1'b0, rot};
  assign amount = amount_diff[LDPC_Z_W] ? LDPC_Z_W'(amount_diff) + ctrl_sched_z_i
      : LDPC_Z_W'(amount_diff);

  always_comb begin
    issue_edge        = '0;
    issue_edge.column = entry.column;
    issue_edge.shift  = entry.shift;
    issue_edge.circ   = entry_index_q;
    issue_edge.pos    = pos_q;
    issue_edge.layer  = layer_q;
    issue_edge.first  = (pos_q == '0);
    issue_edge.last   = entry.last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q   <= '0;
      layer_q <= '0;
    end else if (ctrl_sched_start_i) begin
      pos_q   <= '0;
      layer_q <= '0;
    end else if (issue) begin
      pos_q   <= entry.last ? '0 : pos_q + LDPC_POS_W'(1);
      layer_q <= layer_q + LDPC_MB_W'(entry.last);
    end
  end

  // Pending writes and stored rotations per block column
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (ctrl_sched_flush_i) begin
      pending_q <= '0;
    end else begin
      for (int unsigned c = 0; c < MAX_NB; c++) begin
        if (issue && (NB_AW'(entry.column) == NB_AW'(c))) begin
          pending_q[c] <= 1'b1;
        end else if (wb_valid_q && (NB_AW'(wb_edge_q.column) == NB_AW'(c))) begin
          pending_q[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rot_q <= '0;
    end else if (ctrl_sched_rot_clear_i) begin
      rot_q <= '0;
    end else if (wb_valid_q) begin
      rot_q[NB_AW'(wb_edge_q.column)] <= wb_edge_q.shift;
    end
  end

  assign sched_mem_rd_en_o   = issue;
  assign sched_mem_rd_edge_o = issue_edge;
  assign sched_pending_o     = pending_q;

  // READ PIPELINE
  // Stage 1 shifts the APP word and forms the old message, stage 2 forms Q and updates
  // the running minima. The first edge of a layer waits in stage 2 until the layer before
  // has handed its minima to the write-back.
  assign fifo_full           = (fifo_count_q == FIFO_CW'(FIFO_DEPTH));
  assign s2_blocked          = (s2_edge_q.first && acc_done_q && !xfer) || fifo_full;
  assign advance             = !(s2_valid_q && s2_blocked);
  assign s2_move             = s2_valid_q && advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else if (ctrl_sched_flush_i) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else if (advance) begin
      s1_valid_q <= issue;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      s1_edge_q   <= issue_edge;
      s1_amount_q <= amount;
    end
    if (advance && s1_valid_q) begin
      s2_edge_q <= s1_edge_q;
    end
  end

  assign sched_cnu_advance_o = advance;
  assign sched_cnu_s1_valid_o = s1_valid_q;
  assign sched_cnu_s1_edge_o = s1_edge_q;
  assign sched_cnu_s1_amount_o = s1_amount_q;
  assign sched_cnu_s2_valid_o = s2_move;
  assign sched_cnu_s2_edge_o = s2_edge_q;

  // LAYER HAND-OVER
  // The write-back holds one layer's minima, so a finished layer hands over once every
  // edge of the layer before has been popped.
  assign xfer = acc_done_q && (wb_left_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_done_q  <= 1'b0;
      acc_count_q <= '0;
      acc_layer_q <= '0;
    end else if (ctrl_sched_flush_i) begin
      acc_done_q <= 1'b0;
    end else begin
      if (s2_move) begin
        acc_count_q <= s2_edge_q.first ? LDPC_POS_W'(1) : acc_count_q + LDPC_POS_W'(1);
        acc_layer_q <= s2_edge_q.layer;
      end
      if (s2_move && s2_edge_q.last) begin
        acc_done_q <= 1'b1;
      end else if (xfer) begin
        acc_done_q <= 1'b0;
      end
    end
  end

  assign sched_cnu_xfer_o       = xfer;
  assign sched_cnu_xfer_layer_o = acc_layer_q;

  // LAYER FIFO
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_wr_ptr_q <= '0;
      fifo_rd_ptr_q <= '0;
      fifo_count_q  <= '0;
    end else if (ctrl_sched_flush_i) begin
      fifo_wr_ptr_q <= '0;
      fifo_rd_ptr_q <= '0;
      fifo_count_q  <= '0;
    end else begin
      if (s2_move) begin
        fifo_wr_ptr_q <= (fifo_wr_ptr_q == FIFO_AW'(FIFO_DEPTH - 1)) ? '0
            : fifo_wr_ptr_q + FIFO_AW'(1);
      end
      if (pop) begin
        fifo_rd_ptr_q <= (fifo_rd_ptr_q == FIFO_AW'(FIFO_DEPTH - 1)) ? '0
            : fifo_rd_ptr_q + FIFO_AW'(1);
      end
      fifo_count_q <= fifo_count_q + FIFO_CW'(s2_move) - FIFO_CW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_move) begin
      fifo_edge_q[fifo_wr_ptr_q] <= s2_edge_q;
    end
  end

  assign sched_cnu_fifo_wr_ptr_o = fifo_wr_ptr_q;

  // WRITE-BACK
  // Edges are popped in read order, one per cycle, from the cycle of the hand-over on.
  assign pop = (wb_left_q != '0) || xfer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_left_q  <= '0;
      wb_valid_q <= 1'b0;
    end else if (ctrl_sched_flush_i) begin
      wb_left_q  <= '0;
      wb_valid_q <= 1'b0;
    end else begin
      if (xfer) begin
        wb_left_q <= acc_count_q - LDPC_POS_W'(1);
      end else if (pop) begin
        wb_left_q <= wb_left_q - LDPC_POS_W'(1);
      end
      wb_valid_q <= pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      wb_edge_q <= fifo_edge_q[fifo_rd_ptr_q];
    end
  end

  assign sched_cnu_fifo_rd_en_o = pop;
  assign sched_cnu_fifo_rd_ptr_o = fifo_rd_ptr_q;
  assign sched_cnu_wb_valid_o = wb_valid_q;
  assign sched_cnu_wb_edge_o = wb_edge_q;

  assign sched_ctrl_busy_o = run_q || entry_valid_q || s1_valid_q || s2_valid_q || acc_done_q
      || (wb_left_q != '0) || wb_valid_q;

endmodule
