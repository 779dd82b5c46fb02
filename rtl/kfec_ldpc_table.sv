// Two code-table buffers of the LDPC decoder, each held by the in-flight tag of its job.
module kfec_ldpc_table
  import kfec_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic             [       NUM_TAGS-1:0] job_kill_i,
    input  logic             [       NUM_TAGS-1:0] job_retire_i,
    // buffer claim and fill by the descriptor fetch
    input  logic                                   fetch_ldpc_alloc_valid_i,
    output logic                                   ldpc_fetch_alloc_ready_o,
    input  logic             [          TAG_W-1:0] fetch_ldpc_alloc_tag_i,
    output logic             [   LDPC_TABLE_W-1:0] ldpc_fetch_alloc_index_o,
    input  logic                                   fetch_ldpc_entry_wr_en_i,
    input  logic             [   LDPC_TABLE_W-1:0] fetch_ldpc_entry_wr_table_i,
    input  logic             [    LDPC_CIRC_W-1:0] fetch_ldpc_entry_wr_index_i,
    input  kfec_ldpc_entry_t                       fetch_ldpc_entry_wr_i,
    input  logic                                   fetch_ldpc_free_i,
    input  logic             [   LDPC_TABLE_W-1:0] fetch_ldpc_free_index_i,
    // last code block of a job handed to the output unit
    input  logic                                   ctrl_table_done_i,
    input  logic             [          TAG_W-1:0] ctrl_table_done_tag_i,
    input  logic             [   LDPC_TABLE_W-1:0] ctrl_table_done_index_i,
    // entry reads, data a cycle later
    input  logic                                   sched_table_rd_en_i,
    input  logic             [   LDPC_TABLE_W-1:0] ctrl_table_rd_table_i,
    input  logic             [    LDPC_CIRC_W-1:0] sched_table_rd_index_i,
    output kfec_ldpc_entry_t                       table_sched_entry_o,
    output logic             [LDPC_NUM_TABLES-1:0] table_owned_o
);

  localparam int unsigned DEPTH = LDPC_NUM_TABLES * LDPC_CIRC_MAX;
  localparam int unsigned ENTRY_AW = $clog2(DEPTH);
  localparam int unsigned ENTRY_W = $bits(kfec_ldpc_entry_t);

  logic [LDPC_NUM_TABLES-1:0]            owned_q;
  logic [LDPC_NUM_TABLES-1:0][TAG_W-1:0] tag_q;
  logic                                  alloc;
  logic                                  accept_en_q;  // no claim in reset or the cycle it ends
  logic [   LDPC_TABLE_W-1:0]            alloc_index;

  // OWNERSHIP
  // A buffer is claimed by the alloc handshake and freed by a failed table check, by the
  // hand-off of its job's last code block, or by the kill or retirement of its tag,
  // whichever comes first.
  always_comb begin
    alloc_index = '0;
    for (int i = LDPC_NUM_TABLES - 1; i >= 0; i--) begin
      if (!owned_q[i]) begin
        alloc_index = LDPC_TABLE_W'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_en_q <= 1'b0;
    end else begin
      accept_en_q <= 1'b1;
    end
  end

  assign ldpc_fetch_alloc_ready_o = accept_en_q && !(&owned_q);
  assign ldpc_fetch_alloc_index_o = alloc_index;
  assign alloc = fetch_ldpc_alloc_valid_i && ldpc_fetch_alloc_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
      tag_q   <= '0;
    end else begin
      for (int unsigned i = 0; i < LDPC_NUM_TABLES; i++) begin
        logic             owned;
        logic [TAG_W-1:0] tag;
        owned = owned_q[i];
        tag   = tag_q[i];
        if (alloc && (alloc_index == LDPC_TABLE_W'(i))) begin
          owned = 1'b1;
          tag   = fetch_ldpc_alloc_tag_i;
        end
        if ((fetch_ldpc_free_i && (fetch_ldpc_free_index_i == LDPC_TABLE_W'(i)))
            || (ctrl_table_done_i && owned_q[i] && (ctrl_table_done_index_i == LDPC_TABLE_W'(i))
              && (ctrl_table_done_tag_i == tag_q[i]))
            || job_kill_i[tag] || job_retire_i[tag]) begin
          owned = 1'b0;
        end
        owned_q[i] <= owned;
        tag_q[i]   <= tag;
      end
    end
  end

  assign table_owned_o = owned_q;

  // ENTRIES
  function automatic logic [ENTRY_AW-1:0] entry_addr(logic [LDPC_TABLE_W-1:0] buffer,
                                                     logic [LDPC_CIRC_W-1:0] index);
    return ENTRY_AW'(buffer) * ENTRY_AW'(LDPC_CIRC_MAX) + ENTRY_AW'(index);
  endfunction

  kfec_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_entry_ram (
      .clk_i    (clk_i),
      .rd_en_i  (sched_table_rd_en_i),
      .rd_addr_i(entry_addr(ctrl_table_rd_table_i, sched_table_rd_index_i)),
      .rd_data_o(table_sched_entry_o),
      .wr_en_i  (fetch_ldpc_entry_wr_en_i),
      .wr_addr_i(entry_addr(fetch_ldpc_entry_wr_table_i, fetch_ldpc_entry_wr_index_i)),
      .wr_data_i(fetch_ldpc_entry_wr_i),
      .wr_mask_i({ENTRY_W{1'b1}})
  );

endmodule
