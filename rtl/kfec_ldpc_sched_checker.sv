// Hazard, order and FIFO checks of the LDPC layer scheduler, bound into kfec_ldpc_sched.
module kfec_ldpc_sched_checker
  import kfec_pkg::*;
  import kfec_ldpc_pkg::*;
#(
    parameter  int unsigned MAX_NB     = LDPC_NB_MAX,
    parameter  int unsigned FIFO_DEPTH = LDPC_FIFO_DEPTH,
    localparam int unsigned FIFO_AW    = $clog2(FIFO_DEPTH),
    localparam int unsigned FIFO_CW    = $clog2(FIFO_DEPTH + 1)
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               ctrl_sched_start_i,
    input logic                               ctrl_sched_flush_i,
    input logic             [LDPC_CIRC_W-1:0] ctrl_sched_count_i,
    input logic                               sched_ctrl_busy_o,
    input logic                               table_rd_en,
    input logic             [LDPC_CIRC_W-1:0] read_index_q,
    input logic                               entry_valid_q,
    input logic             [LDPC_CIRC_W-1:0] entry_index_q,
    input kfec_ldpc_entry_t                   entry,
    input logic                               issue,
    input logic             [  LDPC_NB_W-1:0] issue_column,
    input logic             [ LDPC_POS_W-1:0] issue_pos,
    input logic             [LDPC_CIRC_W-1:0] issue_circ,
    input logic                               advance,
    input logic                               s1_valid_q,
    input kfec_ldpc_edge_t                    s1_edge_q,
    input logic             [   LDPC_Z_W-1:0] s1_amount_q,
    input logic                               s2_valid_q,
    input kfec_ldpc_edge_t                    s2_edge_q,
    input logic                               wb_valid_q,
    input logic             [  LDPC_NB_W-1:0] wb_column,
    input logic             [LDPC_CIRC_W-1:0] wb_circ,
    input logic             [ LDPC_POS_W-1:0] wb_left_q,
    input logic             [     MAX_NB-1:0] pending_q,
    input logic                               s2_move,
    input logic                               pop,
    input logic                               xfer,
    input logic                               acc_done_q,
    input logic             [    FIFO_AW-1:0] fifo_wr_ptr_q,
    input logic             [    FIFO_AW-1:0] fifo_rd_ptr_q,
    input logic             [    FIFO_CW-1:0] fifo_count_q
);

  localparam int unsigned NB_AW = $clog2(MAX_NB);

  // CHECK ENABLE
  bit checks_on;

  kfec_check_enable u_check_enable (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .checks_on_o(checks_on),
      .started_o  ()
  );

  // SHADOW OF THE BLOCK COLUMNS
  // Each block column counts its reads and its writes since the iteration started, apart
  // from the scheduler's own pending flags. A read is allowed only when every earlier read
  // of the column has been written back, which is what the sequential order needs.
  logic [MAX_NB-1:0] open_q;  // read, not yet written
  logic [LDPC_CIRC_W:0] reads_q;
  logic [LDPC_CIRC_W:0] writes_q;
  logic flushed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q    <= '0;
      reads_q   <= '0;
      writes_q  <= '0;
      flushed_q <= 1'b0;
    end else if (ctrl_sched_flush_i) begin
      open_q    <= '0;
      flushed_q <= 1'b1;
    end else if (ctrl_sched_start_i) begin
      reads_q   <= '0;
      writes_q  <= '0;
      flushed_q <= 1'b0;
    end else begin
      for (int unsigned c = 0; c < MAX_NB; c++) begin
        if (issue && (NB_AW'(issue_column) == NB_AW'(c))) begin
          open_q[c] <= 1'b1;
        end else if (wb_valid_q && (NB_AW'(wb_column) == NB_AW'(c))) begin
          open_q[c] <= 1'b0;
        end
      end
      reads_q  <= reads_q + (LDPC_CIRC_W + 1)'(issue);
      writes_q <= writes_q + (LDPC_CIRC_W + 1)'(wb_valid_q);
    end
  end

  a_read_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    issue |-> !open_q[NB_AW'(issue_column)])
  else $error("block column %0d read before an earlier layer wrote it", issue_column);

  a_issue_not_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    issue |-> !pending_q[NB_AW'(issue_column)])
  else $error("block column %0d issued with a pending write", issue_column);

  a_write_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    wb_valid_q |-> open_q[NB_AW'(wb_column)] && pending_q[NB_AW'(wb_column)])
  else $error("block column %0d written without an open read", wb_column);

  a_pending_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !sched_ctrl_busy_o |-> pending_q == '0)
  else $error("pending writes %h with the scheduler idle", pending_q);

  a_pending_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) pending_q == open_q)
  else $error("pending writes %h differ from the shadow %h", pending_q, open_q);

  a_reads_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    sched_ctrl_busy_o |-> reads_q <= (LDPC_CIRC_W + 1)'(ctrl_sched_count_i))
  else $error("more reads than circulants in one iteration");

  a_every_edge_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) $fell(
      sched_ctrl_busy_o
  ) && !flushed_q |-> (reads_q == (LDPC_CIRC_W + 1)'(ctrl_sched_count_i)) && (writes_q == reads_q))
  else
    $error(
        "iteration ended with %0d reads and %0d writes of %0d circulants",
        reads_q,
        writes_q,
        ctrl_sched_count_i
    );

  // The layer FIFO holds a whole block row, so the table check's row limit is needed here.
  a_row_weight :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    issue |-> issue_pos < LDPC_POS_W'(LDPC_WEIGHT_MAX))
  else $error("block row with more than %0d circulants", LDPC_WEIGHT_MAX);

  // TABLE ORDER
  // Circulants issue in table order and are written back in the same order, so the k-th
  // issue and the k-th write-back of an iteration are both circulant k.
  a_table_read_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    table_rd_en |-> read_index_q < ctrl_sched_count_i)
  else $error("table entry %0d read of %0d", read_index_q, ctrl_sched_count_i);

  a_issue_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    issue |-> (LDPC_CIRC_W + 1)'(issue_circ) == reads_q)
  else $error("circulant %0d issued as read %0d", issue_circ, reads_q);

  a_write_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    wb_valid_q |-> (LDPC_CIRC_W + 1)'(wb_circ) == writes_q)
  else $error("circulant %0d written back as write %0d", wb_circ, writes_q);

  // STAGE HOLD
  // A stalled stage keeps its edge, and the table RAM keeps the entry waiting to issue.
  a_entry_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    entry_valid_q && !issue && !ctrl_sched_flush_i |=> entry_valid_q && $stable(
      entry
  ) && $stable(
      entry_index_q
  ))
  else $error("table entry changed or dropped before it issued");

  a_s1_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    s1_valid_q && !advance && !ctrl_sched_flush_i |=> s1_valid_q && $stable(
      s1_edge_q
  ) && $stable(
      s1_amount_q
  ))
  else $error("stage 1 edge changed or dropped in a stall");

  a_s2_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    s2_valid_q && !advance && !ctrl_sched_flush_i |=> s2_valid_q && $stable(
      s2_edge_q
  ))
  else $error("stage 2 edge changed or dropped in a stall");

  // ITERATION
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ctrl_sched_start_i |-> !sched_ctrl_busy_o)
  else $error("iteration started while the last one runs");

  // LAYER FIFO AND HAND-OVER
  a_fifo_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    s2_move |-> fifo_count_q < FIFO_CW'(FIFO_DEPTH))
  else $error("layer FIFO written while full");

  a_fifo_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) pop |-> fifo_count_q != '0)
  else $error("layer FIFO read while empty");

  a_fifo_pointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (fifo_wr_ptr_q < FIFO_AW'(FIFO_DEPTH)) && (fifo_rd_ptr_q < FIFO_AW'(FIFO_DEPTH))
      && (fifo_count_q <= FIFO_CW'(FIFO_DEPTH)))
  else
    $error(
        "layer FIFO pointers %0d and %0d, count %0d", fifo_wr_ptr_q, fifo_rd_ptr_q, fifo_count_q
    );

  logic [FIFO_CW:0] fifo_end;  // read pointer plus count, before the wrap

  assign fifo_end = (FIFO_CW + 1)'(fifo_rd_ptr_q) + (FIFO_CW + 1)'(fifo_count_q);

  a_fifo_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (fifo_end == (FIFO_CW + 1)'(fifo_wr_ptr_q))
      || (fifo_end == (FIFO_CW + 1)'(fifo_wr_ptr_q) + (FIFO_CW + 1)'(FIFO_DEPTH)))
  else $error("layer FIFO count %0d does not match its pointers", fifo_count_q);

  // The write-back pops one edge per cycle from the hand-over to the layer's last edge.
  a_write_back_steady :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (wb_left_q != '0) |-> pop && (wb_left_q < LDPC_POS_W'(LDPC_WEIGHT_MAX)))
  else $error("write-back with %0d edges left", wb_left_q);

  a_xfer_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) xfer |-> acc_done_q)
  else $error("layer handed over before its last edge");

endmodule

bind kfec_ldpc_sched kfec_ldpc_sched_checker #(
    .MAX_NB    (MAX_NB),
    .FIFO_DEPTH(FIFO_DEPTH)
) u_ldpc_sched_checker (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .ctrl_sched_start_i(ctrl_sched_start_i),
    .ctrl_sched_flush_i(ctrl_sched_flush_i),
    .ctrl_sched_count_i(ctrl_sched_count_i),
    .sched_ctrl_busy_o (sched_ctrl_busy_o),
    .table_rd_en       (table_rd_en),
    .read_index_q      (read_index_q),
    .entry_valid_q     (entry_valid_q),
    .entry_index_q     (entry_index_q),
    .entry             (entry),
    .issue             (issue),
    .issue_column      (issue_edge.column),
    .issue_pos         (issue_edge.pos),
    .issue_circ        (issue_edge.circ),
    .advance           (advance),
    .s1_valid_q        (s1_valid_q),
    .s1_edge_q         (s1_edge_q),
    .s1_amount_q       (s1_amount_q),
    .s2_valid_q        (s2_valid_q),
    .s2_edge_q         (s2_edge_q),
    .wb_valid_q        (wb_valid_q),
    .wb_column         (wb_edge_q.column),
    .wb_circ           (wb_edge_q.circ),
    .wb_left_q         (wb_left_q),
    .pending_q         (pending_q),
    .s2_move           (s2_move),
    .pop               (pop),
    .xfer              (xfer),
    .acc_done_q        (acc_done_q),
    .fifo_wr_ptr_q     (fifo_wr_ptr_q),
    .fifo_rd_ptr_q     (fifo_rd_ptr_q),
    .fifo_count_q      (fifo_count_q)
);
