// Clear, byte-queue and write-back checks of the HARQ unit, bound into kfec_rr_harq.
// The block record is passed whole, and only its size fields are checked.
// verilator lint_off UNUSEDSIGNAL
module kfec_rr_harq_checker
  import kfec_pkg::*;
  import kfec_rx_pkg::*;
#(
    parameter int unsigned GATHER_COUNT_W = 5,
    parameter int unsigned GATHER_BYTES   = 16,
    parameter int unsigned WB_COUNT_W     = 6,
    parameter int unsigned WB_BYTES       = 32
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic              [               3:0] state_q,
    input kfec_rx_block_t                         block_i,
    input logic                                   drop_i,
    input logic                                   init_start_i,
    input logic                                   wb_start_i,
    input logic                                   clear_rows,
    input logic                                   rows_done_q,
    input logic              [  LLR_OFFSET_W-1:0] pair_offset_q,
    input logic              [  LLR_OFFSET_W-1:0] clear_last,
    input logic              [           K_W-1:0] pair_k_q,
    input logic                                   pair_tail_q,
    input logic                                   tails_done,
    input logic              [GATHER_COUNT_W-1:0] gcount_q,
    input logic              [    WB_COUNT_W-1:0] wcount_q,
    input logic              [    WB_COUNT_W-1:0] winflight_q,
    input logic                                   rd_issue,
    input logic                                   scan_done_q,
    input logic                                   scan_pair,
    input logic              [      LDPC_N_W-1:0] scan_index_q,
    input kfec_ldpc_pos_t                         scan_pos_q,
    input logic              [  HARQ_BEATS_W-1:0] wbeats_left_q,
    input logic                                   wslot_valid_q,
    input kfec_llr_req_t                          harq_llr_req_o,
    input logic                                   gop,
    input logic              [              15:0] gather_bytes,
    input logic              [               1:0] rd_kind_s2_q,
    input logic              [    WB_COUNT_W-1:0] wpush_n,
    input logic              [    HARQ_LEN_W-1:0] region_bytes,
    input logic                                   rx_dma_harq_wr_beat_valid_o,
    input logic                                   dma_rx_harq_wr_beat_ready_i,
    input logic                                   dma_rx_harq_rd_beat_valid_i,
    input logic                                   rx_dma_harq_rd_beat_ready_o,
    input kfec_dma_rd_beat_t                      dma_rx_harq_rd_beat_i,
    input logic                                   gbeat_accept,
    input kfec_dma_rd_beat_t                      gbeat
);

  // State encodings of kfec_rr_harq, in declaration order.
  localparam logic [3:0] ST_IDLE = 4'd0;
  localparam logic [3:0] ST_CLEAR = 4'd1;
  localparam logic [3:0] ST_GATHER = 4'd4;
  localparam logic [3:0] ST_INIT_DONE = 4'd5;
  localparam logic [3:0] ST_WB = 4'd7;
  localparam logic [3:0] ST_WB_DONE = 4'd8;

  // CHECK ENABLE
  bit checks_on;

  kfec_check_enable u_check_enable (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .checks_on_o(checks_on),
      .started_o  ()
  );

  // STARTS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni)
    init_start_i || wb_start_i |-> (state_q == ST_IDLE) && !(init_start_i && wb_start_i))
  else $error("HARQ unit started while busy");

  // CLEAR
  // A clear that is not dropped writes offsets 0 to ceil(M/2) - 1 of every bank, also the
  // last offset of a convolutional half with M not a multiple of 2.
  a_clear_all_banks :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni)
    clear_rows |-> (harq_llr_req_o.sys_wr_en == '1) && (harq_llr_req_o.par_wr_en == '1))
  else $error("clear leaves a bank out at offset %0d", pair_offset_q);

  a_clear_complete :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni)
    (state_q == ST_CLEAR) && !drop_i ##1 (state_q == ST_INIT_DONE) |->
      rows_done_q && tails_done && (pair_offset_q == clear_last + LLR_OFFSET_W'(1)))
  else $error("clear ended at offset %0d of %0d", pair_offset_q, clear_last + 1);

  // BYTE QUEUES
  a_gather_queue :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni)
    gcount_q <= GATHER_COUNT_W'(GATHER_BYTES))
  else $error("HARQ gather queue holds %0d bytes", gcount_q);

  a_write_back_queue :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni)
    (wcount_q + winflight_q) <= WB_COUNT_W'(WB_BYTES))
  else $error("write-back queue holds %0d bytes with %0d on their way", wcount_q, winflight_q);

  // GATHER BEATS
  // Every beat taken at the DMA port enters the byte queue exactly once and in order, at most
  // one waits between the two, and none is left when the gather ends. The ready is asserted
  // only in the gather.
  kfec_dma_rd_beat_t gather_waiting_queue[$];
  logic gather_port_accept;
  logic gather_beat_ok;
  int unsigned gather_waiting;

  assign gather_port_accept = dma_rx_harq_rd_beat_valid_i && rx_dma_harq_rd_beat_ready_o;

  always_comb begin
    gather_waiting = gather_waiting_queue.size();
    if (gather_waiting != 0) gather_beat_ok = (gbeat == gather_waiting_queue[0]);
    else gather_beat_ok = gather_port_accept && (gbeat == dma_rx_harq_rd_beat_i);
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_waiting_queue.delete();
    end else begin
      if (gather_port_accept) gather_waiting_queue.push_back(dma_rx_harq_rd_beat_i);
      if (gbeat_accept && (gather_waiting_queue.size() != 0)) begin
        void'(gather_waiting_queue.pop_front());
      end
    end
  end

  a_gather_ready_state :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni)
    rx_dma_harq_rd_beat_ready_o |-> (state_q == ST_GATHER))
  else $error("HARQ read beat ready outside the gather");

  a_gather_beat_once :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni)
    gbeat_accept |-> gather_beat_ok)
  else $error("HARQ gather queue takes a beat out of order, %0d waiting", gather_waiting);

  a_gather_beat_waiting :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni) gather_waiting <= 1)
  else $error("%0d HARQ read beats wait for the gather queue", gather_waiting);

  a_gather_beats_taken :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni)
    (state_q == ST_INIT_DONE) |-> (gather_waiting == 0))
  else $error("HARQ gather ended with %0d read beats not taken", gather_waiting);

  // POSITIONS
  // Pairs run k = 0, 2, .. K - 2 in decoder order, so the walk of the parity banks follows k.
  a_pair_position :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni)
    ((state_q == ST_GATHER) || (state_q == ST_WB)) && !pair_tail_q |->
      !pair_k_q[0] && (pair_k_q < block_i.k))
  else $error("HARQ pair at k = %0d of K = %0d", pair_k_q, block_i.k);

  a_pair_reads :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni)
    (harq_llr_req_o.sys_rd_en != '0) && !block_i.ldpc |-> rd_issue && !pair_tail_q
      && (harq_llr_req_o.sys_rd_en == harq_llr_req_o.par_rd_en)
      && ((harq_llr_req_o.sys_rd_en == 4'b0011) || (harq_llr_req_o.sys_rd_en == 4'b1100)))
  else $error("write-back reads banks %b", harq_llr_req_o.sys_rd_en);

  // LDPC SCAN
  // The codeword goes in order, one or two positions per step in two different banks, and
  // ends exactly at N.
  logic [LDPC_LLR_BANKS-1:0] ldpc_rd_banks;
  logic [LDPC_LLR_BANKS-1:0] ldpc_wr_banks;

  assign ldpc_rd_banks = {harq_llr_req_o.par_rd_en, harq_llr_req_o.sys_rd_en};
  assign ldpc_wr_banks = {harq_llr_req_o.par_wr_en, harq_llr_req_o.sys_wr_en};

  a_ldpc_reads :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni)
    block_i.ldpc && (ldpc_rd_banks != '0) |-> rd_issue && !scan_done_q
      && ($countones(
      ldpc_rd_banks
  ) == (scan_pair ? 2 : 1)))
  else $error("LDPC write-back reads banks %b", ldpc_rd_banks);

  a_ldpc_gather_writes :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni)
    block_i.ldpc && (state_q == ST_GATHER) && (ldpc_wr_banks != '0) |->
      ($countones(
      ldpc_wr_banks
  ) == (scan_pair ? 2 : 1)))
  else $error("LDPC gather writes banks %b", ldpc_wr_banks);

  a_ldpc_scan_range :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni)
    block_i.ldpc && ((state_q == ST_GATHER) || (state_q == ST_WB)) && !scan_done_q |->
      (scan_index_q < block_i.code.n) && (scan_pos_q.row < block_i.code.z)
      && (K_W'(scan_pos_q.column) * K_W'(block_i.code.z) + K_W'(scan_pos_q.row)
          == K_W'(scan_index_q)))
  else $error("LDPC scan at position %0d of N = %0d", scan_index_q, block_i.code.n);

  a_ldpc_wb_all :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni)
    block_i.ldpc && (state_q == ST_WB_DONE) && !drop_i |-> scan_done_q
      && (scan_index_q == block_i.code.n))
  else $error("LDPC write-back ended at position %0d of N = %0d", scan_index_q, block_i.code.n);

  // WRITE-BACK
  a_write_back_drained :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni)
    (state_q == ST_WB_DONE) |-> (wbeats_left_q == '0) && !wslot_valid_q
      && (drop_i || ((wcount_q == '0) && (winflight_q == '0))))
  else $error("write-back done with %0d beats and %0d bytes left", wbeats_left_q, wcount_q);

  a_beat_held :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni)
    rx_dma_harq_wr_beat_valid_o && !dma_rx_harq_wr_beat_ready_i |=> rx_dma_harq_wr_beat_valid_o)
  else $error("write-back beat withdrawn");

  // WRITE-BACK STREAM
  // The bytes of a write-back that is not dropped are the whole region, each pushed in the
  // order its position was read.
  localparam logic [1:0] READ_LDPC = 2'd3;

  int unsigned wb_pushed_q;
  int unsigned wb_read_queue[$];
  logic wb_drop_seen_q;
  logic wb_order_ok;

  always_comb begin
    wb_order_ok = (wb_read_queue.size() != 0) && (wb_read_queue[0] == wb_pushed_q);
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_pushed_q <= 0;
      wb_drop_seen_q <= 1'b0;
      wb_read_queue.delete();
    end else if (wb_start_i) begin
      wb_pushed_q <= 0;
      wb_drop_seen_q <= 1'b0;
      wb_read_queue.delete();
    end else begin
      if (rd_kind_s2_q == READ_LDPC) void'(wb_read_queue.pop_front());
      if (block_i.ldpc && rd_issue) wb_read_queue.push_back(int'(scan_index_q));
      wb_pushed_q <= wb_pushed_q + int'(wpush_n);
      if ((state_q == ST_WB) && drop_i) wb_drop_seen_q <= 1'b1;
    end
  end

  a_ldpc_wb_order :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni)
    block_i.ldpc && (state_q == ST_WB) && !drop_i && (rd_kind_s2_q == READ_LDPC) |-> wb_order_ok)
  else $error("LDPC write-back pushes position %0d out of order", wb_pushed_q);

  a_wb_bytes :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni)
    (state_q == ST_WB_DONE) && !wb_drop_seen_q && !drop_i |-> (wb_pushed_q == int'(region_bytes)))
  else $error("write-back pushed %0d bytes of a region of %0d", wb_pushed_q, region_bytes);

  // LDPC ADDRESSES
  // Codeword position p = c Z + r lies in bank r mod 8 at offset c W + r / 8, banks 4 to 7
  // in the parity-1 field. The clear gives the filler positions of block 0 +31 and every
  // other position zero, and the gather loads the filler as +31 whatever the region holds.
  function automatic int unsigned ldpc_bank(int unsigned p);
    if (block_i.code.z == '0) return 0;
    return (p % int'(block_i.code.z)) % 8;
  endfunction

  function automatic int unsigned ldpc_offset_of(int unsigned p);
    if (block_i.code.z == '0) return 0;
    return (p / int'(block_i.code.z)) * int'(ldpc_width(
        block_i.code.z
    )) + (p % int'(block_i.code.z)) / 8;
  endfunction

  logic ldpc_clear_ok;
  logic ldpc_gather_ok;
  logic ldpc_read_ok;

  always_comb begin
    int unsigned width;
    int unsigned row;
    int unsigned position;
    int unsigned bank;
    int unsigned offset;
    logic [LLR_W-1:0] value;
    width = (block_i.code.z == '0) ? 1 : int'(ldpc_width(block_i.code.z));
    ldpc_clear_ok = 1'b1;
    ldpc_gather_ok = 1'b1;
    ldpc_read_ok = 1'b1;
    for (int unsigned j = 0; j < LDPC_LLR_BANKS; j++) begin
      row = 8 * (int'(pair_offset_q) % width) + j;
      position = (int'(pair_offset_q) / width) * int'(block_i.code.z) + row;
      value = (j < 4) ? harq_llr_req_o.sys_wr_data[j] : harq_llr_req_o.par_wr_data[j-4][LLR_W-1:0];
      if ((row < int'(block_i.code.z))
          && (value != ((position < int'(block_i.filler)) ? LLR_POS_MAX : '0))) begin
        ldpc_clear_ok = 1'b0;
      end
    end
    for (int unsigned p = 0; p < 2; p++) begin
      position = int'(scan_index_q) + p;
      bank = ldpc_bank(position);
      offset = ldpc_offset_of(position);
      value = '0;
      if ((p == 0) || scan_pair) begin
        if (bank < 4) begin
          value = harq_llr_req_o.sys_wr_data[bank];
          if (!harq_llr_req_o.sys_wr_en[bank]
              || (int'(harq_llr_req_o.sys_wr_offset[bank]) != offset)) begin
            ldpc_gather_ok = 1'b0;
          end
          if (!harq_llr_req_o.sys_rd_en[bank]
              || (int'(harq_llr_req_o.sys_rd_offset[bank]) != offset)) begin
            ldpc_read_ok = 1'b0;
          end
        end else begin
          value = harq_llr_req_o.par_wr_data[bank-4][LLR_W-1:0];
          if (!harq_llr_req_o.par_wr_en[bank-4]
              || (int'(harq_llr_req_o.par_wr_offset[bank-4]) != offset)) begin
            ldpc_gather_ok = 1'b0;
          end
          if (!harq_llr_req_o.par_rd_en[bank-4]
              || (int'(harq_llr_req_o.par_rd_offset[bank-4]) != offset)) begin
            ldpc_read_ok = 1'b0;
          end
        end
        if (position < int'(block_i.filler)) begin
          if (value != LLR_POS_MAX) ldpc_gather_ok = 1'b0;
        end else if (value != llr_from_byte(gather_bytes[8*p+:8])) begin
          ldpc_gather_ok = 1'b0;
        end
      end
    end
  end

  a_ldpc_clear_values :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni)
    block_i.ldpc && clear_rows |-> ldpc_clear_ok)
  else $error("LDPC clear at offset %0d writes a wrong value", pair_offset_q);

  a_ldpc_gather_words :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni)
    block_i.ldpc && (state_q == ST_GATHER) && gop |-> ldpc_gather_ok)
  else $error("LDPC gather of position %0d lands in a wrong word or value", scan_index_q);

  a_ldpc_wb_words :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni)
    block_i.ldpc && rd_issue |-> ldpc_read_ok)
  else $error("LDPC write-back of position %0d reads a wrong word", scan_index_q);

endmodule

bind kfec_rr_harq kfec_rr_harq_checker #(
    .GATHER_COUNT_W(GATHER_COUNT_W),
    .GATHER_BYTES  (GATHER_BYTES),
    .WB_COUNT_W    (WB_COUNT_W),
    .WB_BYTES      (WB_BYTES)
) u_rr_harq_checker (
    .clk_i                      (clk_i),
    .rst_ni                     (rst_ni),
    .state_q                    (state_q),
    .block_i                    (block_i),
    .drop_i                     (drop_i),
    .init_start_i               (init_start_i),
    .wb_start_i                 (wb_start_i),
    .clear_rows                 (clear_rows),
    .rows_done_q                (rows_done_q),
    .pair_offset_q              (pair_offset_q),
    .clear_last                 (clear_last),
    .pair_k_q                   (pair_k_q),
    .pair_tail_q                (pair_tail_q),
    .tails_done                 (tails_done),
    .gcount_q                   (gcount_q),
    .wcount_q                   (u_pack.wcount_q),
    .winflight_q                (u_pack.winflight_q),
    .rd_issue                   (rd_issue),
    .scan_done_q                (scan_done_q),
    .scan_pair                  (scan_pair),
    .scan_index_q               (scan_index_q),
    .scan_pos_q                 (scan_pos_q),
    .wbeats_left_q              (u_pack.wbeats_left_q),
    .wslot_valid_q              (u_pack.wslot_valid_q),
    .harq_llr_req_o             (harq_llr_req_o),
    .gop                        (gop),
    .gather_bytes               (gbuf_q[15:0]),
    .rd_kind_s2_q               (rd_kind_s2_q),
    .wpush_n                    (wpush_n),
    .region_bytes               (region_bytes),
    .rx_dma_harq_wr_beat_valid_o(rx_dma_harq_wr_beat_valid_o),
    .dma_rx_harq_wr_beat_ready_i(dma_rx_harq_wr_beat_ready_i),
    .dma_rx_harq_rd_beat_valid_i(dma_rx_harq_rd_beat_valid_i),
    .rx_dma_harq_rd_beat_ready_o(rx_dma_harq_rd_beat_ready_o),
    .dma_rx_harq_rd_beat_i      (dma_rx_harq_rd_beat_i),
    .gbeat_accept               (gbeat_accept),
    .gbeat                      (gbeat)
);
