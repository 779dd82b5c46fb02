// Formal harness of the LDPC layer scheduler over a free code table at a small size.
module kfec_ldpc_layer_formal
  import kfec_pkg::*;
  import kfec_ldpc_pkg::*;
#(
    parameter int unsigned NB         = 4,
    parameter int unsigned CIRCULANTS = 6,
    parameter int unsigned WEIGHT     = 4,  // circulants per block row, at most FIFO_DEPTH
    parameter int unsigned FIFO_DEPTH = 4,
    parameter int unsigned Z          = 8
) (
    input logic clk_i,
    input logic start_i,
    input logic flush_i
);

  localparam int unsigned FIFO_AW = $clog2(FIFO_DEPTH);
  localparam int unsigned NB_AW = $clog2(NB);
  localparam int unsigned OPEN_W = 2;

  // RESET
  // Reset is held in the first cycle and released for good after it.
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // FREE CODE TABLE
  // The entries hold their initial values, so the solver picks the table. Block rows end
  // at entries with the last flag, the last entry ends one, no block row takes a block
  // column twice and none has more than WEIGHT circulants, as the descriptor check ensures.
  logic             [LDPC_CIRC_W-1:0] count_q;
  kfec_ldpc_entry_t [ CIRCULANTS-1:0] table_q;

  always_ff @(posedge clk_i) begin
    count_q <= count_q;
    table_q <= table_q;
  end

  always_comb begin
    assume (count_q >= LDPC_CIRC_W'(1) && count_q <= LDPC_CIRC_W'(CIRCULANTS));
    for (int unsigned e = 0; e < CIRCULANTS; e++) begin
      if (LDPC_CIRC_W'(e) < count_q) begin
        assume (table_q[e].column < LDPC_NB_W'(NB));
        assume (table_q[e].shift < LDPC_Z_W'(Z));
        if (LDPC_CIRC_W'(e) == count_q - LDPC_CIRC_W'(1)) assume (table_q[e].last);
        for (int unsigned f = e + 1; f < CIRCULANTS; f++) begin
          logic same_row;
          same_row = 1'b1;
          for (int unsigned g = e; g < f; g++) begin
            if (table_q[g].last) same_row = 1'b0;
          end
          if (LDPC_CIRC_W'(f) < count_q && same_row) begin
            assume (table_q[e].column != table_q[f].column);
            assume (f - e < WEIGHT);
          end
        end
      end
    end
  end

  // UNIT
  logic                               busy;
  logic                               start;
  logic                               table_rd_en;
  logic             [LDPC_CIRC_W-1:0] table_rd_index;
  kfec_ldpc_entry_t                   entry_q;
  logic                               issue;
  kfec_ldpc_edge_t                    issue_edge;
  logic                               wb_valid;
  kfec_ldpc_edge_t                    wb_edge;
  logic             [         NB-1:0] pending;

  assign start = start_i && !busy && !flush_i;

  kfec_ldpc_sched #(
      .MAX_NB    (NB),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_sched (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .ctrl_sched_start_i     (start),
      .ctrl_sched_flush_i     (flush_i),
      .ctrl_sched_rot_clear_i (1'b0),
      .ctrl_sched_z_i         (LDPC_Z_W'(Z)),
      .ctrl_sched_count_i     (count_q),
      .sched_ctrl_busy_o      (busy),
      .sched_table_rd_en_o    (table_rd_en),
      .sched_table_rd_index_o (table_rd_index),
      .table_sched_entry_i    (entry_q),
      .sched_mem_rd_en_o      (issue),
      .sched_mem_rd_edge_o    (issue_edge),
      .sched_cnu_advance_o    (),
      .sched_cnu_s1_valid_o   (),
      .sched_cnu_s1_edge_o    (),
      .sched_cnu_s1_amount_o  (),
      .sched_cnu_s2_valid_o   (),
      .sched_cnu_s2_edge_o    (),
      .sched_cnu_fifo_wr_ptr_o(),
      .sched_cnu_xfer_o       (),
      .sched_cnu_xfer_layer_o (),
      .sched_cnu_fifo_rd_en_o (),
      .sched_cnu_fifo_rd_ptr_o(),
      .sched_cnu_wb_valid_o   (wb_valid),
      .sched_cnu_wb_edge_o    (wb_edge),
      .sched_pending_o        (pending)
  );

  // Table RAM, data a cycle after the read
  always_ff @(posedge clk_i) begin
    if (table_rd_en) entry_q <= table_q[table_rd_index];
  end

  // SHADOW OF THE SEQUENTIAL ORDER
  // In table order, the read of a block column must see every write of every earlier edge
  // on that column, so no read may meet a read of the same column not yet written back.
  // Reads must follow the table order and writes the read order, edge by edge.
  logic [         NB-1:0][OPEN_W-1:0] open_q;
  logic [LDPC_CIRC_W-1:0]             reads_q;
  logic [LDPC_CIRC_W-1:0]             writes_q;
  logic                               flushed_q;
  logic [            7:0]             iterations_q;
  logic                               busy_q;
  logic [            3:0]             idle_q;  // busy cycles without a read or a write

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= '0;
    end else if (!busy || issue || wb_valid || flush_i) begin
      idle_q <= '0;
    end else if (idle_q != '1) begin
      idle_q <= idle_q + 4'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= busy;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= '0;
      reads_q      <= '0;
      writes_q     <= '0;
      flushed_q    <= 1'b0;
      iterations_q <= '0;
    end else if (flush_i) begin
      open_q    <= '0;
      flushed_q <= 1'b1;
    end else if (start) begin
      reads_q   <= '0;
      writes_q  <= '0;
      flushed_q <= 1'b0;
    end else begin
      for (int unsigned c = 0; c < NB; c++) begin
        open_q[c] <= open_q[c] + OPEN_W'(issue && (NB_AW'(issue_edge.column) == NB_AW'(c)))
            - OPEN_W'(wb_valid && (NB_AW'(wb_edge.column) == NB_AW'(c)));
      end
      reads_q  <= reads_q + LDPC_CIRC_W'(issue);
      writes_q <= writes_q + LDPC_CIRC_W'(wb_valid);
      if (busy_q && !busy && !flushed_q) iterations_q <= iterations_q + 8'd1;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && !flush_i) begin
      a_no_stale_read : assert (!(issue && open_q[NB_AW'(issue_edge.column)] != '0));
      a_write_has_read : assert (!(wb_valid && open_q[NB_AW'(wb_edge.column)] != OPEN_W'(1)));
      a_pending_shadow : assert (!(issue && pending[NB_AW'(issue_edge.column)]));
      a_read_order : assert (!(issue && (issue_edge.circ != reads_q)));
      a_read_entry :
      assert (!(issue && ((issue_edge.column != table_q[reads_q].column)
          || (issue_edge.last != table_q[reads_q].last))));
      a_write_order : assert (!(wb_valid && (wb_edge.circ != writes_q)));
      a_reads_bounded : assert (!(issue && (reads_q >= count_q)));
      a_writes_bounded : assert (!(writes_q > reads_q));
      a_progress : assert (!(idle_q > 4'd8));
      a_done_complete : assert (!(busy_q && !busy && !flushed_q && (writes_q != count_q)));
      c_iteration : cover (iterations_q == 8'd1);
      c_two_iterations : cover (iterations_q == 8'd2);
      c_hazard_stall : cover (u_sched.entry_valid_q && pending[NB_AW'(entry_q.column)] && busy);
      c_fifo_full : cover (u_sched.fifo_full && u_sched.s2_valid_q);
      c_layer_wait :
      cover (u_sched.s2_valid_q && u_sched.s2_edge_q.first && u_sched.acc_done_q && !u_sched.xfer);
    end
  end

endmodule
