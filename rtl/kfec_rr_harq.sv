// Start of a code block in the LLR buffer (clear or HARQ gather) and its HARQ write-back.
module kfec_rr_harq
  import kfec_pkg::*;
  import kfec_rx_pkg::*;
  import kfec_turbo_pkg::PAIR;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_start_i,  // clear or HARQ gather
    input logic wb_start_i,  // write-back
    // The unit uses the HARQ and size fields of the record only.
    // verilator lint_off UNUSEDSIGNAL
    input kfec_rx_block_t block_i,  // held while busy
    // verilator lint_on UNUSEDSIGNAL
    input logic drop_i,
    input logic harq_wr_idle_i,  // every write-back is done
    output logic init_done_o,
    output logic init_err_o,  // with init_done_o
    output logic wb_done_o,
    output logic harq_busy_o,
    // DMA read client
    output logic rx_dma_harq_rd_req_valid_o,
    input logic dma_rx_harq_rd_req_ready_i,
    output kfec_dma_req_t rx_dma_harq_rd_req_o,
    input logic dma_rx_harq_rd_beat_valid_i,
    output logic rx_dma_harq_rd_beat_ready_o,
    input kfec_dma_rd_beat_t dma_rx_harq_rd_beat_i,
    // DMA write client
    output logic rx_dma_harq_wr_req_valid_o,
    input logic dma_rx_harq_wr_req_ready_i,
    output kfec_dma_req_t rx_dma_harq_wr_req_o,
    output logic rx_dma_harq_wr_beat_valid_o,
    input logic dma_rx_harq_wr_beat_ready_i,
    output kfec_dma_wr_beat_t rx_dma_harq_wr_beat_o,
    // LLR buffer, loader side
    output kfec_llr_req_t harq_llr_req_o,
    // The unit does not read the free flags.
    // verilator lint_off UNUSEDSIGNAL
    input kfec_llr_rsp_t llr_harq_rsp_i
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned GATHER_BYTES = 16;
  localparam int unsigned GATHER_W = 8 * GATHER_BYTES;
  localparam int unsigned GATHER_COUNT_W = $clog2(GATHER_BYTES + 1);
  localparam int unsigned WB_BYTES = 32;
  localparam int unsigned WB_COUNT_W = $clog2(WB_BYTES + 1);
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned PAIR_BYTES = 3 * PAIR;  // Ls, Lp1, Lp2 of two positions
  localparam int unsigned TAIL_W = $clog2(TAIL_LLRS + 1);
  localparam int unsigned BANK_W = $clog2(LLR_BANKS);

  typedef enum logic [3:0] {
    HARQ_IDLE,
    HARQ_CLEAR,
    HARQ_GATHER_WAIT,
    HARQ_GATHER_REQUEST,
    HARQ_GATHER,
    HARQ_INIT_DONE,
    HARQ_WB_REQUEST,
    HARQ_WB,
    HARQ_WB_DONE
  } harq_state_e;

  typedef logic [LDPC_BANK_W-1:0] bank_t;  // LDPC bank, parity banks from 4
  typedef logic [LLR_OFFSET_W-1:0] offset_t;

  typedef enum logic [1:0] {
    READ_NONE,
    READ_PAIR,
    READ_TAIL,
    READ_LDPC
  } read_kind_e;

  // CONTROL
  harq_state_e                                    state_q;
  harq_state_e                                    state_d;
  logic                                           block_start;

  // BLOCK SIZES
  logic           [           K_W-1:0]            half_m;  // M = ceil(K/2)
  logic           [  LLR_OFFSET_W-1:0]            clear_last;  // ceil(M/2) - 1
  logic           [  LLR_OFFSET_W-1:0]            half_pair_last;  // M/2 - 1, turbo only

  // POSITION PAIR
  // Positions k = 2j and 2j + 1 lie in banks 2h and 2h + 1 at one offset, because the
  // turbo M is even.
  logic           [  LLR_OFFSET_W-1:0]            pair_offset_q;
  logic                                           pair_half_q;
  logic           [           K_W-1:0]            pair_k_q;  // k of the even position
  logic                                           pair_tail_q;  // positions done, tail next
  logic                                           rows_done_q;  // clear of the banks done
  logic           [        TAIL_W-1:0]            tail_q;
  logic                                           pair_last;
  logic                                           pair_step;
  logic                                           tail_step;
  logic                                           tail_last;
  logic                                           tails_done;
  logic           [          PAIR-1:0]            pair_filler;

  // CLEAR
  logic                                           clear_rows;
  logic                                           clear_end;
  logic           [     LLR_BANKS-1:0]            clear_filler;
  logic           [  LLR_OFFSET_W-1:0]            turbo_clear_last;

  // LDPC CODEWORD
  // The clear tracks the codeword position of bank 0 at each offset for the filler. The
  // gather and the write-back scan the codeword in order, two positions per cycle unless
  // they share a bank.
  logic           [      LDPC_W_W-1:0]            width;  // W = ceil(Z/8)
  logic           [  LLR_OFFSET_W-1:0]            ldpc_clear_last;  // nb W - 1
  logic           [      LDPC_N_W-1:0]            clear_column_q;  // column Z
  logic           [      LDPC_Z_W-1:0]            clear_row_q;  // row of bank 0
  logic           [LDPC_LLR_BANKS-1:0]            ldpc_clear_filler;
  kfec_ldpc_pos_t                                 scan_pos_q;
  kfec_ldpc_pos_t                                 scan_one;
  kfec_ldpc_pos_t                                 scan_two;
  logic           [      LDPC_N_W-1:0]            scan_index_q;  // codeword position of lane 0
  logic                                           scan_done_q;
  logic                                           scan_pair;  // two positions this step
  logic           [GATHER_COUNT_W-1:0]            scan_count;
  logic                                           scan_step;
  logic           [          PAIR-1:0]            scan_filler;
  bank_t          [          PAIR-1:0]            scan_bank;
  offset_t        [          PAIR-1:0]            scan_offset;
  logic                                           rd_two_s1_q;
  logic                                           rd_two_s2_q;
  bank_t          [          PAIR-1:0]            rd_bank_s1_q;
  bank_t          [          PAIR-1:0]            rd_bank_s2_q;

  // REGION LENGTH
  logic           [    HARQ_LEN_W-1:0]            region_bytes;  // 3 K + 12
  logic           [    HARQ_LEN_W-1:0]            region_padded;
  kfec_dma_req_t                                  rd_req_q;
  kfec_dma_req_t                                  wr_req_q;

  // HARQ GATHER
  logic           [      GATHER_W-1:0]            gbuf_q;
  logic           [GATHER_COUNT_W-1:0]            gcount_q;
  logic                                           glast_q;
  logic                                           gerr_q;
  logic                                           gbeat_accept;
  logic           [GATHER_COUNT_W-1:0]            gpop;
  logic           [GATHER_COUNT_W-1:0]            gcount_mid;
  logic                                           gop_ready;
  logic                                           gop;
  logic                                           gather_end;
  logic           [          PAIR-1:0][LLR_W-1:0] gather_ls;
  logic           [          PAIR-1:0][LLR_W-1:0] gather_lp1;
  logic           [          PAIR-1:0][LLR_W-1:0] gather_lp2;
  logic           [          PAIR-1:0][LLR_W-1:0] gather_ldpc;

  // WRITE-BACK
  logic                                           rd_issue;
  read_kind_e                                     rd_kind;
  read_kind_e                                     rd_kind_s1_q;
  read_kind_e                                     rd_kind_s2_q;
  logic                                           rd_half_s1_q;
  logic                                           rd_half_s2_q;
  logic           [        TAIL_W-1:0]            rd_tail_s1_q;
  logic           [        TAIL_W-1:0]            rd_tail_s2_q;
  logic           [          PAIR-1:0][LLR_W-1:0] wb_ls;
  logic           [          PAIR-1:0][LLR_W-1:0] wb_lp1;
  logic           [          PAIR-1:0][LLR_W-1:0] wb_lp2;
  logic           [          PAIR-1:0][LLR_W-1:0] wb_tail;
  logic           [          PAIR-1:0][LLR_W-1:0] wb_ldpc;
  logic           [    WB_COUNT_W-1:0]            wissue_n;
  logic           [    WB_COUNT_W-1:0]            wpush_n;
  logic           [    WB_COUNT_W-1:0]            wpush_done;  // bytes arriving, also dropped
  logic           [  8*PAIR_BYTES-1:0]            wpush_bytes;
  logic                                           wreads_done;
  logic                                           wspace;
  logic                                           wbeats_done;

  // SEQUENCE
  assign block_start = init_start_i || wb_start_i;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      HARQ_IDLE: begin
        if (init_start_i) state_d = block_i.combine ? HARQ_GATHER_WAIT : HARQ_CLEAR;
        else if (wb_start_i) state_d = HARQ_WB_REQUEST;
      end
      HARQ_CLEAR: begin
        if (drop_i || clear_end) state_d = HARQ_INIT_DONE;
      end
      HARQ_GATHER_WAIT: begin
        if (drop_i) state_d = HARQ_INIT_DONE;
        else if (harq_wr_idle_i) state_d = HARQ_GATHER_REQUEST;
      end
      HARQ_GATHER_REQUEST: begin
        if (dma_rx_harq_rd_req_ready_i) state_d = HARQ_GATHER;
      end
      HARQ_GATHER: begin
        if (gather_end) state_d = HARQ_INIT_DONE;
      end
      HARQ_INIT_DONE: state_d = HARQ_IDLE;
      HARQ_WB_REQUEST: begin
        if (dma_rx_harq_wr_req_ready_i) state_d = HARQ_WB;
      end
      HARQ_WB: begin
        if (wbeats_done) state_d = HARQ_WB_DONE;
      end
      HARQ_WB_DONE: state_d = HARQ_IDLE;
      default: state_d = HARQ_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= HARQ_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  assign init_done_o = (state_q == HARQ_INIT_DONE);
  assign init_err_o = gerr_q;
  assign wb_done_o = (state_q == HARQ_WB_DONE);
  assign harq_busy_o = (state_q != HARQ_IDLE);

  // BLOCK SIZES
  assign half_m = (block_i.k + K_W'(1)) >> 1;
  assign turbo_clear_last = LLR_OFFSET_W'(((half_m + K_W'(1)) >> 1) - K_W'(1));
  assign width = ldpc_width(block_i.code.z);
  assign ldpc_clear_last = LLR_OFFSET_W'(block_i.code.nb) * LLR_OFFSET_W'(width) - LLR_OFFSET_W'(1);
  assign clear_last = block_i.ldpc ? ldpc_clear_last : turbo_clear_last;
  assign half_pair_last = LLR_OFFSET_W'((half_m >> 1) - K_W'(1));

  // POSITION PAIR
  assign pair_last = (pair_k_q == block_i.k - K_W'(PAIR));
  assign tail_last = (tail_q == TAIL_W'(TAIL_LLRS - PAIR));
  assign tails_done = (tail_q == TAIL_W'(TAIL_LLRS));
  assign pair_filler[0] = (pair_k_q < K_W'(block_i.filler));
  assign pair_filler[1] = (pair_k_q + K_W'(1) < K_W'(block_i.filler));

  always_comb begin
    pair_step = 1'b0;
    tail_step = 1'b0;
    unique case (state_q)
      HARQ_CLEAR: tail_step = !tails_done;
      HARQ_GATHER: begin
        pair_step = gop && !pair_tail_q && !block_i.ldpc;
        tail_step = gop && pair_tail_q && !block_i.ldpc;
      end
      HARQ_WB: begin
        pair_step = rd_issue && !pair_tail_q && !block_i.ldpc;
        tail_step = rd_issue && pair_tail_q && !block_i.ldpc;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_offset_q <= '0;
      pair_half_q   <= 1'b0;
      pair_k_q      <= '0;
      pair_tail_q   <= 1'b0;
    end else if (block_start) begin
      pair_offset_q <= '0;
      pair_half_q   <= 1'b0;
      pair_k_q      <= '0;
      pair_tail_q   <= 1'b0;
    end else if (clear_rows) begin
      pair_offset_q <= pair_offset_q + LLR_OFFSET_W'(1);
    end else if (pair_step) begin
      pair_k_q <= pair_k_q + K_W'(PAIR);
      if (pair_last) begin
        pair_tail_q <= 1'b1;
      end else if (!pair_half_q && (pair_offset_q == half_pair_last)) begin
        pair_half_q   <= 1'b1;
        pair_offset_q <= '0;
      end else begin
        pair_offset_q <= pair_offset_q + LLR_OFFSET_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
    end else if (block_start) begin
      tail_q <= '0;
    end else if (tail_step) begin
      tail_q <= tail_q + TAIL_W'(PAIR);
    end
  end

  // CLEAR
  // Every bank clears one offset per cycle, ceil(M/2) offsets in all, and the tail flops
  // two per cycle alongside. A convolutional M may be odd, so the last offset holds one
  // position of the segment half in bank 0 of that half only.
  assign clear_rows = (state_q == HARQ_CLEAR) && !drop_i && !rows_done_q;
  assign clear_end  = (rows_done_q || (pair_offset_q == clear_last)) && (tails_done || tail_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_done_q <= 1'b0;
    end else if (block_start) begin
      rows_done_q <= 1'b0;
    end else if (clear_rows && (pair_offset_q == clear_last)) begin
      rows_done_q <= 1'b1;
    end
  end

  // Filler positions of the first block start as Ls = +31.
  always_comb begin
    for (int unsigned j = 0; j < LLR_BANKS; j++) begin
      logic [K_W-1:0] position;
      position = ((j >= PAIR) ? half_m : '0) + K_W'({pair_offset_q, 1'b0}) + K_W'(j % PAIR);
      clear_filler[j] = (position < K_W'(block_i.filler));
    end
  end

  // LDPC FILLER IN THE CLEAR
  // Offset o of bank j holds row 8 (o mod W) + j of column o / W.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_column_q <= '0;
      clear_row_q    <= '0;
    end else if (block_start) begin
      clear_column_q <= '0;
      clear_row_q    <= '0;
    end else if (clear_rows && block_i.ldpc) begin
      if (clear_row_q + LDPC_Z_W'(LDPC_LLR_BANKS) >= block_i.code.z) begin
        clear_column_q <= clear_column_q + LDPC_N_W'(block_i.code.z);
        clear_row_q    <= '0;
      end else begin
        clear_row_q <= clear_row_q + LDPC_Z_W'(LDPC_LLR_BANKS);
      end
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < LDPC_LLR_BANKS; j++) begin
      ldpc_clear_filler[j] = (clear_column_q + LDPC_N_W'(clear_row_q) + LDPC_N_W'(j)
          < LDPC_N_W'(block_i.filler));
    end
  end

  // LDPC SCAN
  assign scan_one = ldpc_pos_next(scan_pos_q, block_i.code.z, width);
  assign scan_two = ldpc_pos_next(scan_one, block_i.code.z, width);
  assign scan_pair = (scan_index_q != block_i.code.n - LDPC_N_W'(1))
      && (scan_pos_q.row[LDPC_BANK_W-1:0] != scan_one.row[LDPC_BANK_W-1:0]);
  assign scan_count = scan_pair ? GATHER_COUNT_W'(PAIR) : GATHER_COUNT_W'(1);
  assign scan_step = block_i.ldpc && (((state_q == HARQ_GATHER) && gop)
      || ((state_q == HARQ_WB) && rd_issue));

  always_comb begin
    scan_bank[0]   = scan_pos_q.row[LDPC_BANK_W-1:0];
    scan_bank[1]   = scan_one.row[LDPC_BANK_W-1:0];
    scan_offset[0] = ldpc_offset(scan_pos_q.base, scan_pos_q.row);
    scan_offset[1] = ldpc_offset(scan_one.base, scan_one.row);
    for (int unsigned p = 0; p < PAIR; p++) begin
      scan_filler[p] = (scan_index_q + LDPC_N_W'(p) < LDPC_N_W'(block_i.filler));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_pos_q   <= '0;
      scan_index_q <= '0;
      scan_done_q  <= 1'b0;
    end else if (block_start) begin
      scan_pos_q   <= '0;
      scan_index_q <= '0;
      scan_done_q  <= 1'b0;
    end else if (scan_step) begin
      scan_pos_q   <= scan_pair ? scan_two : scan_one;
      scan_index_q <= scan_index_q + LDPC_N_W'(scan_count);
      scan_done_q  <= (scan_index_q + LDPC_N_W'(scan_count) == block_i.code.n);
    end
  end

  // REQUESTS
  // An LDPC region is the N LLRs of the codeword.
  assign region_bytes  = block_i.ldpc ? HARQ_LEN_W'(block_i.code.n)
      : HARQ_LEN_W'(block_i.k) + HARQ_LEN_W'({block_i.k, 1'b0}) + HARQ_LEN_W'(TAIL_LLRS);
  assign region_padded = (region_bytes + HARQ_LEN_W'(BEAT_BYTES - 1))
      & ~HARQ_LEN_W'(BEAT_BYTES - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_req_q <= '0;
      wr_req_q <= '0;
    end else if (block_start) begin
      rd_req_q.tag  <= block_i.tag;
      rd_req_q.addr <= block_i.harq_addr;
      rd_req_q.len  <= DMA_LEN_W'(region_bytes);
      wr_req_q.tag  <= block_i.tag;
      wr_req_q.addr <= block_i.harq_addr;
      wr_req_q.len  <= DMA_LEN_W'(region_padded);
    end
  end

  assign rx_dma_harq_rd_req_valid_o = (state_q == HARQ_GATHER_REQUEST);
  assign rx_dma_harq_rd_req_o = rd_req_q;
  assign rx_dma_harq_wr_req_valid_o = (state_q == HARQ_WB_REQUEST);
  assign rx_dma_harq_wr_req_o = wr_req_q;

  // HARQ GATHER
  // Beats land in a byte queue; a position pair takes six bytes per cycle and the tail LLRs
  // two. A beat is taken when it fits behind this cycle's pop. After a kill or a failed read
  // the remaining beats are only counted off.
  always_comb begin
    if (block_i.ldpc) begin
      gop_ready = (gcount_q >= scan_count);
      gop = (state_q == HARQ_GATHER) && !drop_i && !gerr_q && !scan_done_q && gop_ready;
      gather_end = glast_q && (scan_done_q || drop_i || gerr_q || !gop_ready);
    end else begin
      gop_ready = (gcount_q >= (pair_tail_q ? GATHER_COUNT_W'(PAIR) : GATHER_COUNT_W'(PAIR_BYTES)));
      gop = (state_q == HARQ_GATHER) && !drop_i && !gerr_q && !tails_done && gop_ready;
      gather_end = glast_q && (tails_done || drop_i || gerr_q || !gop_ready);
    end
  end

  always_comb begin
    gpop = '0;
    if (gop && block_i.ldpc) gpop = scan_count;
    else if (gop) gpop = pair_tail_q ? GATHER_COUNT_W'(PAIR) : GATHER_COUNT_W'(PAIR_BYTES);
  end

  assign gcount_mid = gcount_q - gpop;

  // SKID SLOT
  logic              gready_q;  // ready to the DMA
  logic              gready_d;
  logic              gport_accept;
  logic              gport_last_q;  // last beat taken at the port
  logic              gport_last_d;
  logic              gskid_valid_q;
  logic              gskid_valid_d;
  kfec_dma_rd_beat_t gskid_q;
  logic              gbeat_valid;
  kfec_dma_rd_beat_t gbeat;
  logic              gbeat_room;

  // The ready to the DMA comes from a flop, because the room in the queue depends on this
  // cycle's pop and so on the whole LDPC scan. A beat taken while the queue has no room
  // waits in the skid slot, and the ready is low while the slot is full.
  assign gport_accept = gready_q && dma_rx_harq_rd_beat_valid_i;
  assign gbeat_valid = gskid_valid_q || gport_accept;
  assign gbeat = gskid_valid_q ? gskid_q : dma_rx_harq_rd_beat_i;
  assign gbeat_room = drop_i || gerr_q
      || (gcount_mid <= GATHER_COUNT_W'(GATHER_BYTES - BEAT_BYTES));
  assign gbeat_accept = (state_q == HARQ_GATHER) && gbeat_valid && gbeat_room;

  assign gskid_valid_d = !block_start && gbeat_valid && !gbeat_accept;
  assign gport_last_d = !block_start
      && (gport_last_q || (gport_accept && dma_rx_harq_rd_beat_i.last));
  assign gready_d = (state_d == HARQ_GATHER) && !gport_last_d && !gskid_valid_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gready_q      <= 1'b0;
      gport_last_q  <= 1'b0;
      gskid_valid_q <= 1'b0;
    end else begin
      gready_q      <= gready_d;
      gport_last_q  <= gport_last_d;
      gskid_valid_q <= gskid_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gport_accept && !gbeat_accept) gskid_q <= dma_rx_harq_rd_beat_i;
  end

  assign rx_dma_harq_rd_beat_ready_o = gready_q;

  // BYTE QUEUE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gbuf_q   <= '0;
      gcount_q <= '0;
      glast_q  <= 1'b0;
      gerr_q   <= 1'b0;
    end else if (block_start) begin
      gbuf_q   <= '0;
      gcount_q <= '0;
      glast_q  <= 1'b0;
      gerr_q   <= 1'b0;
    end else if ((state_q == HARQ_GATHER) && (gop || gbeat_accept)) begin
      if (gbeat_accept && !drop_i && !gerr_q) begin
        gbuf_q   <= (gbuf_q >> (8 * gpop)) | (GATHER_W'(gbeat.data) << (8 * gcount_mid));
        gcount_q <= gcount_mid + GATHER_COUNT_W'(BEAT_BYTES);
      end else begin
        gbuf_q   <= gbuf_q >> (8 * gpop);
        gcount_q <= gcount_mid;
      end
      if (gbeat_accept && gbeat.last) begin
        glast_q <= 1'b1;
        gerr_q  <= gbeat.err;
      end
    end
  end

  // Filler positions are forced after the load: systematic +31, parity 1 zero.
  always_comb begin
    for (int unsigned p = 0; p < PAIR; p++) begin
      gather_ls[p]  = pair_filler[p] ? LLR_POS_MAX : llr_from_byte(gbuf_q[8*(3*p)+:8]);
      gather_lp1[p] = pair_filler[p] ? LLR_W'(0) : llr_from_byte(gbuf_q[8*(3*p+1)+:8]);
      gather_lp2[p] = llr_from_byte(gbuf_q[8*(3*p+2)+:8]);
    end
  end

  // The filler of an LDPC block is loaded as +31 like a known zero.
  always_comb begin
    for (int unsigned p = 0; p < PAIR; p++) begin
      gather_ldpc[p] = scan_filler[p] ? LLR_POS_MAX : llr_from_byte(gbuf_q[8*p+:8]);
    end
  end

  // WRITE-BACK READS
  // Each read of a pair pushes six bytes two cycles later.
  assign wreads_done = block_i.ldpc ? scan_done_q : (pair_tail_q && tails_done);
  assign rd_issue = (state_q == HARQ_WB) && !drop_i && !wreads_done && wspace;

  always_comb begin
    rd_kind  = READ_NONE;
    wissue_n = '0;
    if (rd_issue && block_i.ldpc) begin
      rd_kind  = READ_LDPC;
      wissue_n = WB_COUNT_W'(scan_count);
    end else if (rd_issue) begin
      rd_kind  = pair_tail_q ? READ_TAIL : READ_PAIR;
      wissue_n = pair_tail_q ? WB_COUNT_W'(PAIR) : WB_COUNT_W'(PAIR_BYTES);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_kind_s1_q <= READ_NONE;
      rd_kind_s2_q <= READ_NONE;
    end else begin
      rd_kind_s1_q <= rd_kind;
      rd_kind_s2_q <= rd_kind_s1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_kind != READ_NONE) begin
      rd_half_s1_q <= pair_half_q;
      rd_tail_s1_q <= tail_q;
    end
    if (rd_kind_s1_q != READ_NONE) begin
      rd_half_s2_q <= rd_half_s1_q;
      rd_tail_s2_q <= rd_tail_s1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_kind == READ_LDPC) begin
      rd_two_s1_q  <= scan_pair;
      rd_bank_s1_q <= scan_bank;
    end
    if (rd_kind_s1_q == READ_LDPC) begin
      rd_two_s2_q  <= rd_two_s1_q;
      rd_bank_s2_q <= rd_bank_s1_q;
    end
  end

  // WRITE-BACK BYTES
  // The tail flops do not change during the write-back, so they are read in the push cycle.
  always_comb begin
    for (int unsigned p = 0; p < PAIR; p++) begin
      wb_ldpc[p] = rd_bank_s2_q[p][BANK_W]
          ? llr_harq_rsp_i.par_rd_data[rd_bank_s2_q[p][BANK_W-1:0]][LLR_W-1:0]
          : llr_harq_rsp_i.sys_rd_data[rd_bank_s2_q[p][BANK_W-1:0]];
      wb_ls[p] = llr_harq_rsp_i.sys_rd_data[PAIR*rd_half_s2_q+p];
      wb_lp1[p] = llr_harq_rsp_i.par_rd_data[PAIR*rd_half_s2_q+p][LLR_W-1:0];
      wb_lp2[p] = llr_harq_rsp_i.par_rd_data[PAIR*rd_half_s2_q+p][2*LLR_W-1:LLR_W];
      wb_tail[p] = llr_harq_rsp_i.tail[TAIL_INDEX_W'(rd_tail_s2_q)+TAIL_INDEX_W'(p)];
    end
  end

  always_comb begin
    wpush_n     = '0;
    wpush_bytes = '0;
    if (!drop_i) begin
      if (rd_kind_s2_q == READ_PAIR) begin
        wpush_n = WB_COUNT_W'(PAIR_BYTES);
        for (int unsigned p = 0; p < PAIR; p++) begin
          wpush_bytes[8*(3*p)+:8]   = byte_from_llr(wb_ls[p]);
          wpush_bytes[8*(3*p+1)+:8] = byte_from_llr(wb_lp1[p]);
          wpush_bytes[8*(3*p+2)+:8] = byte_from_llr(wb_lp2[p]);
        end
      end else if (rd_kind_s2_q == READ_TAIL) begin
        wpush_n = WB_COUNT_W'(PAIR);
        for (int unsigned p = 0; p < PAIR; p++) begin
          wpush_bytes[8*p+:8] = byte_from_llr(wb_tail[p]);
        end
      end else if (rd_kind_s2_q == READ_LDPC) begin
        wpush_n = rd_two_s2_q ? WB_COUNT_W'(PAIR) : WB_COUNT_W'(1);
        wpush_bytes[7:0] = byte_from_llr(wb_ldpc[0]);
        if (rd_two_s2_q) wpush_bytes[15:8] = byte_from_llr(wb_ldpc[1]);
      end
    end
  end

  always_comb begin
    unique case (rd_kind_s2_q)
      READ_PAIR: wpush_done = WB_COUNT_W'(PAIR_BYTES);
      READ_TAIL: wpush_done = WB_COUNT_W'(PAIR);
      READ_LDPC: wpush_done = rd_two_s2_q ? WB_COUNT_W'(PAIR) : WB_COUNT_W'(1);
      default:   wpush_done = '0;
    endcase
  end

  // WRITE-BACK BEATS
  kfec_rr_harq_pack #(
      .PUSH_BYTES(PAIR_BYTES),
      .WB_BYTES  (WB_BYTES)
  ) u_pack (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (block_start),
      .load_i         (wb_start_i),
      .beats_i        (HARQ_BEATS_W'(region_padded >> 3)),
      .active_i       (state_q == HARQ_WB),
      .drop_i         (drop_i),
      .issue_count_i  (wissue_n),
      .push_count_i   (wpush_n),
      .arrive_count_i (wpush_done),
      .push_bytes_i   (wpush_bytes),
      .reads_done_i   (wreads_done),
      .space_o        (wspace),
      .done_o         (wbeats_done),
      .wr_beat_valid_o(rx_dma_harq_wr_beat_valid_o),
      .wr_beat_ready_i(dma_rx_harq_wr_beat_ready_i),
      .wr_beat_o      (rx_dma_harq_wr_beat_o)
  );

  // LLR BUFFER REQUEST
  // Writes of the clear and the gather, and reads of the write-back. The block sequence
  // sets the half.
  always_comb begin
    harq_llr_req_o             = '0;
    harq_llr_req_o.par_wr_mask = '1;
    for (int unsigned p = 0; p < PAIR; p++) begin
      harq_llr_req_o.tail_wr_index[p] = TAIL_INDEX_W'(tail_q) + TAIL_INDEX_W'(p);
    end
    unique case (state_q)
      HARQ_CLEAR: begin
        for (int unsigned j = 0; j < LLR_BANKS; j++) begin
          harq_llr_req_o.sys_wr_en[j]     = clear_rows;
          harq_llr_req_o.sys_wr_offset[j] = pair_offset_q;
          harq_llr_req_o.sys_wr_data[j]   = clear_filler[j] ? LLR_POS_MAX : '0;
          harq_llr_req_o.par_wr_en[j]     = clear_rows;
          harq_llr_req_o.par_wr_offset[j] = pair_offset_q;
          if (block_i.ldpc) begin
            harq_llr_req_o.sys_wr_data[j] = ldpc_clear_filler[j] ? LLR_POS_MAX : '0;
            harq_llr_req_o.par_wr_data[j][LLR_W-1:0] = ldpc_clear_filler[LLR_BANKS+j]
                ? LLR_POS_MAX : '0;
          end
        end
        harq_llr_req_o.tail_wr_en = {PAIR{tail_step && !drop_i}};
      end
      HARQ_GATHER: begin
        for (int unsigned p = 0; p < PAIR; p++) begin
          harq_llr_req_o.tail_wr_data[p] = llr_from_byte(gbuf_q[8*p+:8]);
        end
        if (block_i.ldpc) begin
          for (int unsigned p = 0; p < PAIR; p++) begin
            if ((p == 0) || scan_pair) begin
              if (scan_bank[p][BANK_W]) begin
                harq_llr_req_o.par_wr_en[scan_bank[p][BANK_W-1:0]] = gop;
                harq_llr_req_o.par_wr_offset[scan_bank[p][BANK_W-1:0]] = scan_offset[p];
                harq_llr_req_o.par_wr_data[scan_bank[p][BANK_W-1:0]][LLR_W-1:0] = gather_ldpc[p];
              end else begin
                harq_llr_req_o.sys_wr_en[scan_bank[p][BANK_W-1:0]] = gop;
                harq_llr_req_o.sys_wr_offset[scan_bank[p][BANK_W-1:0]] = scan_offset[p];
                harq_llr_req_o.sys_wr_data[scan_bank[p][BANK_W-1:0]] = gather_ldpc[p];
              end
            end
          end
        end else begin
          for (int unsigned p = 0; p < PAIR; p++) begin
            harq_llr_req_o.sys_wr_en[PAIR*pair_half_q+p] = pair_step;
            harq_llr_req_o.sys_wr_offset[PAIR*pair_half_q+p] = pair_offset_q;
            harq_llr_req_o.sys_wr_data[PAIR*pair_half_q+p] = gather_ls[p];
            harq_llr_req_o.par_wr_en[PAIR*pair_half_q+p] = pair_step;
            harq_llr_req_o.par_wr_offset[PAIR*pair_half_q+p] = pair_offset_q;
            harq_llr_req_o.par_wr_data[PAIR*pair_half_q+p] = {gather_lp2[p], gather_lp1[p]};
          end
        end
        harq_llr_req_o.tail_wr_en = {PAIR{tail_step}};
      end
      default: ;
    endcase
    if (!block_i.ldpc) begin
      for (int unsigned p = 0; p < PAIR; p++) begin
        harq_llr_req_o.sys_rd_en[PAIR*pair_half_q+p]     = rd_issue && !pair_tail_q;
        harq_llr_req_o.sys_rd_offset[PAIR*pair_half_q+p] = pair_offset_q;
        harq_llr_req_o.par_rd_en[PAIR*pair_half_q+p]     = rd_issue && !pair_tail_q;
        harq_llr_req_o.par_rd_offset[PAIR*pair_half_q+p] = pair_offset_q;
      end
    end else begin
      for (int unsigned p = 0; p < PAIR; p++) begin
        if ((p == 0) || scan_pair) begin
          if (scan_bank[p][BANK_W]) begin
            harq_llr_req_o.par_rd_en[scan_bank[p][BANK_W-1:0]]     = rd_issue;
            harq_llr_req_o.par_rd_offset[scan_bank[p][BANK_W-1:0]] = scan_offset[p];
          end else begin
            harq_llr_req_o.sys_rd_en[scan_bank[p][BANK_W-1:0]]     = rd_issue;
            harq_llr_req_o.sys_rd_offset[scan_bank[p][BANK_W-1:0]] = scan_offset[p];
          end
        end
      end
    end
  end

endmodule
