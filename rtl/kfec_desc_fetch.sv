// Descriptor fetch, validation and expansion into job records, in dispatch order.
module kfec_desc_fetch
  import kfec_pkg::*;
#(
    parameter int unsigned LDPC_LANES = LDPC_Z_MAX
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic               [NUM_TAGS-1:0] job_kill_i,
    // DISPATCH
    input  logic                              sched_fetch_valid_i,
    output logic                              fetch_sched_ready_o,
    // The SQ index stays with the scheduler, which writes the completion.
    /* verilator lint_off UNUSEDSIGNAL */
    input  kfec_dispatch_t                    sched_fetch_dispatch_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // DESCRIPTOR READ
    output logic                              fetch_dma_rd_req_valid_o,
    input  logic                              dma_fetch_rd_req_ready_i,
    output kfec_dma_req_t                     fetch_dma_rd_req_o,
    input  logic                              dma_fetch_rd_beat_valid_i,
    output logic                              fetch_dma_rd_beat_ready_o,
    input  kfec_dma_rd_beat_t                 dma_fetch_rd_beat_i,
    // RESULT
    output logic                              fetch_sched_result_valid_o,
    output kfec_fetch_result_t                fetch_sched_result_o,
    // JOBS
    output logic                              fetch_tx_job_valid_o,
    input  logic                              tx_fetch_job_ready_i,
    output kfec_job_t                         fetch_tx_job_o,
    output logic                              fetch_rx_job_valid_o,
    input  logic                              rx_fetch_job_ready_i,
    output kfec_job_t                         fetch_rx_job_o,
    output logic                              fetch_busy_o,

    // LOG-MAP CORRECTION TABLES
    input kfec_logmap_table_t [NUM_LOGMAP_TABLES-1:0] csr_fetch_logmap_i,

    // LDPC CODE TABLES
    output logic                                fetch_ldpc_alloc_valid_o,
    input  logic                                ldpc_fetch_alloc_ready_i,
    output logic             [       TAG_W-1:0] fetch_ldpc_alloc_tag_o,
    input  logic             [LDPC_TABLE_W-1:0] ldpc_fetch_alloc_index_i,
    output logic                                fetch_ldpc_entry_wr_en_o,
    output logic             [LDPC_TABLE_W-1:0] fetch_ldpc_entry_wr_table_o,
    output logic             [ LDPC_CIRC_W-1:0] fetch_ldpc_entry_wr_index_o,
    output kfec_ldpc_entry_t                    fetch_ldpc_entry_wr_o,
    output logic                                fetch_ldpc_free_o,
    output logic             [LDPC_TABLE_W-1:0] fetch_ldpc_free_index_o
);

  localparam int unsigned DISP_DEPTH = 2;  // one descriptor read in flight behind the one held
  localparam int unsigned DISP_IDX_W = $clog2(DISP_DEPTH);
  localparam int unsigned DISP_PTR_W = DISP_IDX_W + 1;
  localparam int unsigned DESC_BEATS = DESC_BYTES / AXI_STRB_W;
  localparam int unsigned BEAT_W = $clog2(DESC_BEATS);
  localparam int unsigned FLAGS_LSB = 8;  // byte 1 of the first beat
  localparam int unsigned BEAT_ENTRIES = AXI_DATA_W / (8 * LDPC_ENTRY_BYTES);
  localparam int unsigned SLOT_W = $clog2(BEAT_ENTRIES);

  typedef enum logic [2:0] {
    FETCH_COLLECT,       // taking the beats of the oldest dispatch
    FETCH_CHECK,         // validation running
    FETCH_OFFER,         // job offered to its path
    FETCH_HEADER,        // code-table header read
    FETCH_HEADER_CHECK,  // header checked against the descriptor
    FETCH_ENTRIES        // table buffer claimed, entries read, checked and written
  } fetch_state_e;

  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [QUEUE_W-1:0] queue_id;
    logic [ADDR_W-1:0]  desc_addr;
    logic               killed;
    logic               read_err;   // an earlier read of this descriptor failed
  } disp_entry_t;

  typedef logic [DISP_PTR_W-1:0] disp_ptr_t;

  // RESET RELEASE
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // DISPATCH QUEUE
  disp_entry_t [DISP_DEPTH-1:0] disp_q;
  disp_ptr_t                    disp_acc_ptr_q;  // next free entry
  disp_ptr_t                    disp_req_ptr_q;  // next descriptor read to request
  disp_ptr_t                    disp_head_ptr_q;  // descriptor being collected, checked or offered
  logic        [DISP_IDX_W-1:0] disp_head_index;
  logic                         disp_accept;
  logic                         disp_pop;
  logic                         req_handshake;
  logic                         rewind;
  logic                         drop_err;
  logic        [DISP_IDX_W-1:0] next_index;

  assign fetch_sched_ready_o = live_q
      && (disp_acc_ptr_q - disp_head_ptr_q != disp_ptr_t'(DISP_DEPTH));
  assign disp_accept = sched_fetch_valid_i && fetch_sched_ready_o;
  assign disp_head_index = disp_head_ptr_q[DISP_IDX_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disp_acc_ptr_q  <= '0;
      disp_req_ptr_q  <= '0;
      disp_head_ptr_q <= '0;
    end else begin
      if (disp_accept) disp_acc_ptr_q <= disp_acc_ptr_q + 1'b1;
      if (rewind) disp_req_ptr_q <= disp_head_ptr_q + 1'b1;
      else if (req_handshake) disp_req_ptr_q <= disp_req_ptr_q + 1'b1;
      if (disp_pop) disp_head_ptr_q <= disp_head_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disp_q <= '0;
    end else begin
      for (int unsigned d = 0; d < DISP_DEPTH; d++) begin
        automatic logic accept = disp_accept && disp_acc_ptr_q[DISP_IDX_W-1:0] == DISP_IDX_W'(d);
        automatic logic kill = job_kill_i[disp_q[d].tag];
        automatic logic fail = drop_err && next_index == DISP_IDX_W'(d);
        if (accept) begin
          disp_q[d].tag <= sched_fetch_dispatch_i.tag;
          disp_q[d].queue_id <= sched_fetch_dispatch_i.queue_id;
          disp_q[d].desc_addr <= sched_fetch_dispatch_i.desc_addr;
        end
        if (accept || kill) disp_q[d].killed <= !accept;
        if (accept || fail) disp_q[d].read_err <= !accept;
      end
    end
  end

  // READ REQUESTS
  // The code table of an LDPC job is read on the descriptor's own client, whose beats return
  // in request order. Descriptor reads wait from the check of an LDPC descriptor until its
  // entry read is requested, and a look-ahead read already requested is dropped and requested
  // again behind the table.
  logic [DISP_IDX_W-1:0] req_index;
  logic                  desc_req_valid;
  logic                  desc_req_held_q;  // shown to the DMA and not yet taken
  logic                  table_hold_q;
  logic                  table_req_valid_q;
  logic [    ADDR_W-1:0] table_req_addr_q;
  logic [ DMA_LEN_W-1:0] table_req_len_q;
  logic                  table_req_shown;
  logic                  table_req_handshake;
  logic [     TAG_W-1:0] head_tag;

  assign req_index = disp_req_ptr_q[DISP_IDX_W-1:0];
  assign head_tag = disp_q[disp_head_index].tag;
  assign next_index = disp_head_index + 1'b1;
  assign desc_req_valid = disp_req_ptr_q != disp_acc_ptr_q && (!table_hold_q || desc_req_held_q);
  assign table_req_shown = table_req_valid_q && !desc_req_held_q;
  assign fetch_dma_rd_req_valid_o = table_req_shown || desc_req_valid;

  always_comb begin
    if (table_req_shown) begin
      fetch_dma_rd_req_o.tag  = head_tag;
      fetch_dma_rd_req_o.addr = table_req_addr_q;
      fetch_dma_rd_req_o.len  = table_req_len_q;
    end else begin
      fetch_dma_rd_req_o.tag  = disp_q[req_index].tag;
      fetch_dma_rd_req_o.addr = disp_q[req_index].desc_addr;
      fetch_dma_rd_req_o.len  = DMA_LEN_W'(DESC_BYTES);
    end
  end

  assign req_handshake = desc_req_valid && !table_req_shown && dma_fetch_rd_req_ready_i;
  assign table_req_handshake = table_req_shown && dma_fetch_rd_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_req_held_q <= 1'b0;
    end else begin
      desc_req_held_q <= desc_req_valid && !table_req_shown && !dma_fetch_rd_req_ready_i;
    end
  end

  // COLLECT AND CHECK
  fetch_state_e                    state_q;
  logic         [DESC_BYTES*8-1:0] desc_bits_q;
  kfec_desc_t                      desc;
  logic         [      BEAT_W-1:0] beat_q;
  logic                            bus_err_q;
  logic                            beat_handshake;
  logic                            check_start;
  logic                            check_done;
  logic                            check_ok;
  logic                            killed;
  logic                            offer;
  logic                            offer_taken;
  logic                            decide;
  kfec_status_e                    status;
  logic                            ldpc_job;
  logic                            table_beat_ready;
  logic                            table_beat;

  assign desc = kfec_desc_t'(desc_bits_q);
  assign ldpc_job = desc.opcode == 8'(OP_LDPC_DEC);
  assign fetch_dma_rd_beat_ready_o = live_q && (state_q == FETCH_COLLECT || table_beat_ready);
  assign beat_handshake = dma_fetch_rd_beat_valid_i && live_q && state_q == FETCH_COLLECT;
  assign table_beat = dma_fetch_rd_beat_valid_i && live_q && table_beat_ready;
  assign check_start = beat_handshake && dma_fetch_rd_beat_i.last;
  assign killed = disp_q[disp_head_index].killed || job_kill_i[disp_q[disp_head_index].tag];

  kfec_desc_check u_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(check_start),
      .desc_i (desc),
      .done_o (check_done),
      .ok_o   (check_ok)
  );

  // CODE TABLE
  logic                                        table_err_q;  // the header or entry read failed
  logic                                        hdr_sent_q;
  logic                                        drop_q;  // look-ahead descriptor beats come first
  logic                                        hdr_beat_q;
  logic                 [LDPC_HDR_BYTES*8-1:0] hdr_bits_q;
  logic                                        hdr_start;
  logic                                        hdr_done;
  logic                                        hdr_ok;
  logic                                        claimed_q;
  logic                                        claim;
  logic                                        free_valid;
  logic                 [    LDPC_TABLE_W-1:0] table_index_q;
  logic                 [     LDPC_CIRC_W-1:0] entries_left_q;  // entries not yet taken
  logic                                        entries_last_q;  // last entry beat taken
  logic                                        entry_beat;
  logic                                        entries_ok;
  logic                                        entries_done;
  kfec_ldpc_entry_mem_t [    BEAT_ENTRIES-1:0] slot_entry_q;  // beat being written
  logic                 [    BEAT_ENTRIES-1:0] slot_used_q;
  logic                 [          SLOT_W-1:0] slot_q;  // next entry of the beat to write
  logic                                        slot_check_q;  // beat not yet checked
  logic                                        slot_last;
  logic                 [    BEAT_ENTRIES-1:0] beat_used;
  logic                 [     LDPC_CIRC_W-1:0] entry_index_q;
  kfec_ldpc_hdr_mem_t                          hdr;
  kfec_ldpc_code_t                             code;
  logic                 [             K_W-1:0] code_k;
  logic                 [        LDPC_N_W-1:0] code_k0;
  logic                 [          ADDR_W-1:0] table_addr;

  assign hdr = kfec_ldpc_hdr_mem_t'(hdr_bits_q);
  assign table_addr = {desc.f2_minus, desc.f1_minus, desc.f2_plus, desc.f1_plus};
  assign hdr_start = table_beat && state_q == FETCH_HEADER && !drop_q && dma_fetch_rd_beat_i.last;
  assign rewind = table_req_handshake && state_q == FETCH_HEADER;
  assign drop_err = table_beat && drop_q && dma_fetch_rd_beat_i.last && dma_fetch_rd_beat_i.err;
  assign claim = fetch_ldpc_alloc_valid_o && ldpc_fetch_alloc_ready_i;

  // One entry is written a cycle, so a beat of four is taken as the last of the one before
  // is written.
  assign slot_last = slot_used_q[slot_q] && (slot_q == SLOT_W'(BEAT_ENTRIES - 1)
      || !slot_used_q[slot_q+1'b1]);
  assign table_beat_ready = (state_q == FETCH_HEADER && hdr_sent_q)
      || (state_q == FETCH_ENTRIES && claimed_q && !table_req_valid_q && !entries_last_q
          && (slot_used_q == '0 || slot_last));
  assign entry_beat = table_beat && state_q == FETCH_ENTRIES;
  assign entries_done = state_q == FETCH_ENTRIES && entries_last_q && slot_used_q == '0
      && !slot_check_q;

  always_comb begin
    for (int unsigned j = 0; j < BEAT_ENTRIES; j++) begin
      beat_used[j] = entries_left_q > LDPC_CIRC_W'(j);
    end
  end

  kfec_ldpc_table_check #(
      .MAX_Z(LDPC_LANES)
  ) u_table_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .hdr_start_i (hdr_start),
      .hdr_i       (hdr),
      .tb_size_i   (desc.tb_size),
      .tb_crc_len_i(desc.tb_crc_len),
      .c_i         (desc.c),
      .filler_i    (desc.filler),
      .rv_i        (desc.rv[RV_W-1:0]),
      .hdr_done_o  (hdr_done),
      .hdr_ok_o    (hdr_ok),
      .code_o      (code),
      .k_o         (code_k),
      .k0_o        (code_k0),
      .beat_valid_i(slot_check_q),
      .beat_entry_i(slot_entry_q),
      .beat_used_i (slot_used_q),
      .entries_ok_o(entries_ok)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_hold_q <= 1'b0;
      table_req_valid_q <= 1'b0;
      table_err_q <= 1'b0;
      hdr_sent_q <= 1'b0;
      drop_q <= 1'b0;
      hdr_beat_q <= 1'b0;
      claimed_q <= 1'b0;
      table_index_q <= '0;
      entries_left_q <= '0;
      entries_last_q <= 1'b0;
      slot_used_q <= '0;
      slot_q <= '0;
      slot_check_q <= 1'b0;
      entry_index_q <= '0;
    end else begin
      // header request
      if (state_q == FETCH_CHECK && check_done && !decide) begin
        table_hold_q <= 1'b1;
        table_req_valid_q <= 1'b1;
        hdr_sent_q <= 1'b0;
        drop_q <= 1'b0;
        hdr_beat_q <= 1'b0;
      end
      if (rewind) begin
        hdr_sent_q <= 1'b1;
        drop_q <= disp_req_ptr_q - disp_head_ptr_q != disp_ptr_t'(1);
      end
      if (check_start) table_err_q <= 1'b0;

      // header beats
      if (table_beat && state_q == FETCH_HEADER) begin
        if (drop_q) begin
          if (dma_fetch_rd_beat_i.last) drop_q <= 1'b0;
        end else begin
          hdr_beat_q <= 1'b1;
          if (dma_fetch_rd_beat_i.last) table_err_q <= dma_fetch_rd_beat_i.err;
        end
      end

      // buffer claim, then the entry request
      if (state_q == FETCH_HEADER_CHECK && hdr_done && !decide) begin
        entries_left_q <= hdr.circulants[LDPC_CIRC_W-1:0];
        entries_last_q <= 1'b0;
        entry_index_q  <= '0;
      end
      if (claim) begin
        claimed_q <= 1'b1;
        table_index_q <= ldpc_fetch_alloc_index_i;
        table_req_valid_q <= 1'b1;
      end else if (table_req_handshake) begin
        table_req_valid_q <= 1'b0;
      end
      if (table_req_handshake && state_q == FETCH_ENTRIES) table_hold_q <= 1'b0;

      // entry beats and writes
      if (entry_beat) begin
        entries_left_q <= entries_left_q - LDPC_CIRC_W'($countones(beat_used));
        if (dma_fetch_rd_beat_i.last) begin
          entries_last_q <= 1'b1;
          table_err_q <= dma_fetch_rd_beat_i.err;
        end
      end
      slot_check_q <= entry_beat;
      if (entry_beat) begin
        slot_used_q <= beat_used;
        slot_q <= '0;
      end else if (slot_used_q != '0) begin
        slot_used_q <= slot_last ? '0 : slot_used_q;
        slot_q <= slot_q + 1'b1;
      end
      if (slot_used_q != '0) entry_index_q <= entry_index_q + 1'b1;

      // end of the table
      if (decide) begin
        table_hold_q <= 1'b0;
        table_req_valid_q <= 1'b0;
      end
      if (free_valid || offer_taken) claimed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == FETCH_CHECK && check_done) begin
      table_req_addr_q <= table_addr;
      table_req_len_q  <= DMA_LEN_W'(LDPC_HDR_BYTES);
    end
    if (claim) begin
      table_req_addr_q <= table_addr + ADDR_W'(LDPC_HDR_BYTES);
      table_req_len_q  <= DMA_LEN_W'({entries_left_q, 1'b0});
    end
    if (table_beat && state_q == FETCH_HEADER && !drop_q) begin
      hdr_bits_q[hdr_beat_q*AXI_DATA_W+:AXI_DATA_W] <= dma_fetch_rd_beat_i.data;
    end
    if (entry_beat) slot_entry_q <= dma_fetch_rd_beat_i.data;
  end

  assign fetch_ldpc_alloc_valid_o = state_q == FETCH_ENTRIES && !claimed_q;
  assign fetch_ldpc_alloc_tag_o = head_tag;
  assign fetch_ldpc_entry_wr_en_o = slot_used_q != '0;
  assign fetch_ldpc_entry_wr_table_o = table_index_q;
  assign fetch_ldpc_entry_wr_index_o = entry_index_q;
  assign fetch_ldpc_entry_wr_o.last = slot_entry_q[slot_q].last;
  assign fetch_ldpc_entry_wr_o.column = slot_entry_q[slot_q].column;
  assign fetch_ldpc_entry_wr_o.shift = slot_entry_q[slot_q].shift;

  // OUTCOME
  // A bus error on the fetch leaves the descriptor undefined, so it outranks the check. A
  // table read error likewise outranks the table checks.
  always_comb begin
    if (killed) begin
      status = STATUS_ABORTED;
    end else if (bus_err_q) begin
      status = STATUS_BUS_ERROR;
    end else if (!check_ok) begin
      status = STATUS_DESC_ERROR;
    end else if (table_err_q) begin
      status = STATUS_BUS_ERROR;
    end else if ((state_q == FETCH_HEADER_CHECK && !hdr_ok)
                 || (state_q == FETCH_ENTRIES && !entries_ok)) begin
      status = STATUS_DESC_ERROR;
    end else begin
      status = STATUS_OK;
    end
  end

  assign decide = (state_q == FETCH_CHECK && check_done && (status != STATUS_OK || !ldpc_job))
      || (state_q == FETCH_HEADER_CHECK && hdr_done && status != STATUS_OK) || entries_done;

  assign offer_taken = (fetch_tx_job_valid_o && tx_fetch_job_ready_i)
      || (fetch_rx_job_valid_o && rx_fetch_job_ready_i);
  assign disp_pop = (decide && status != STATUS_OK) || offer_taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FETCH_COLLECT;
      beat_q <= '0;
      bus_err_q <= 1'b0;
    end else begin
      if (beat_handshake) beat_q <= beat_q + 1'b1;
      if (check_start) bus_err_q <= dma_fetch_rd_beat_i.err || disp_q[disp_head_index].read_err;
      unique case (state_q)
        FETCH_COLLECT: if (check_start) state_q <= FETCH_CHECK;
        FETCH_CHECK: begin
          if (check_done) state_q <= (status == STATUS_OK) ? FETCH_OFFER : FETCH_COLLECT;
          if (check_done && !decide) state_q <= FETCH_HEADER;
        end
        FETCH_HEADER: if (hdr_start) state_q <= FETCH_HEADER_CHECK;
        FETCH_HEADER_CHECK: begin
          if (hdr_done) state_q <= decide ? FETCH_COLLECT : FETCH_ENTRIES;
        end
        FETCH_ENTRIES: begin
          if (decide) state_q <= (status == STATUS_OK) ? FETCH_OFFER : FETCH_COLLECT;
        end
        FETCH_OFFER: if (offer_taken) state_q <= FETCH_COLLECT;
        default: state_q <= FETCH_COLLECT;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_handshake) begin
      desc_bits_q[beat_q*AXI_DATA_W+:AXI_DATA_W] <= dma_fetch_rd_beat_i.data;
    end
  end

  // RESULT
  logic               result_valid_q;
  kfec_fetch_result_t result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= decide;
    end
  end

  always_ff @(posedge clk_i) begin
    if (decide) begin
      result_q.tag <= head_tag;
      result_q.sw_tag <= (bus_err_q || status == STATUS_BUS_ERROR) ? '0 : desc.sw_tag;
      result_q.status <= status;
    end
  end

  // A table that fails, or whose job is dropped, frees its buffer with the result.
  logic free_q;

  assign free_valid = decide && status != STATUS_OK && claimed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= 1'b0;
    end else begin
      free_q <= free_valid;
    end
  end

  assign fetch_ldpc_free_o = free_q;
  assign fetch_ldpc_free_index_o = table_index_q;

  assign fetch_sched_result_valid_o = result_valid_q;
  assign fetch_sched_result_o = result_q;

  // LOG-MAP TABLE COPY
  // The table is copied when the first beat, which carries the opcode and the flags, is
  // taken, so a later register write never reaches the job.
  logic                            beat_turbo_decode;
  logic                            beat_logmap;
  logic         [LOGMAP_SEL_W-1:0] beat_table;
  logic                            copy_en;
  kfec_logmap_t                    logmap_q;

  assign beat_turbo_decode = kfec_opcode_e'(dma_fetch_rd_beat_i.data[OPCODE_W-1:0]) == OP_TURBO_DEC;
  assign beat_logmap = dma_fetch_rd_beat_i.data[FLAGS_LSB+FLAG_LOGMAP];
  assign beat_table = dma_fetch_rd_beat_i.data[FLAGS_LSB+FLAG_TABLE_LSB+:LOGMAP_SEL_W];
  assign copy_en = beat_handshake && beat_q == '0;

  always_ff @(posedge clk_i) begin
    if (copy_en) begin
      logmap_q.enable <= beat_turbo_decode && beat_logmap;
      logmap_q.correction <= beat_turbo_decode ? csr_fetch_logmap_i[beat_table] : '0;
    end
  end

  // JOB RECORD
  kfec_job_t job;

  always_comb begin
    job.tag = disp_q[disp_head_index].tag;
    job.queue_id = disp_q[disp_head_index].queue_id;
    job.opcode = kfec_opcode_e'(desc.opcode[OPCODE_W-1:0]);
    job.combine = desc.flags[FLAG_COMBINE];
    job.et_mode = kfec_et_mode_e'(desc.flags[FLAG_ET_LSB+:2]);
    job.logmap = logmap_q;
    job.max_iter = ITER_W'(desc.max_iter);
    job.tb_size = A_W'(desc.tb_size);
    job.tb_crc_poly = desc.tb_crc_poly;
    job.tb_crc_len = CRC_LEN_W'(desc.tb_crc_len);
    job.c = C_W'(desc.c);
    job.c_minus = C_W'(desc.c_minus);
    job.filler = F_W'(desc.filler);
    job.k_plus = K_W'(desc.k_plus);
    job.k_minus = K_W'(desc.k_minus);
    job.f1_plus = K_W'(desc.f1_plus);
    job.f2_plus = K_W'(desc.f2_plus);
    job.f1_minus = K_W'(desc.f1_minus);
    job.f2_minus = K_W'(desc.f2_minus);
    if (ldpc_job) begin
      job.c_minus  = '0;
      job.k_plus   = code_k;
      job.k_minus  = '0;
      job.f1_plus  = '0;
      job.f2_plus  = '0;
      job.f1_minus = '0;
      job.f2_minus = '0;
    end
    job.e0 = E_W'(desc.e0);
    job.e1 = E_W'(desc.e1);
    job.e_switch = (desc.e_switch < desc.c) ? C_W'(desc.e_switch) : C_W'(desc.c);
    job.rv = RV_W'(desc.rv);
    job.cols = COLS_W'(desc.cols);
    job.input_addr = desc.input_addr;
    job.output_addr = desc.output_addr;
    job.harq_addr = desc.harq_addr;
    job.ldpc.table_index = ldpc_job ? table_index_q : '0;
    job.ldpc.code = ldpc_job ? code : '0;
    job.ldpc.k0 = ldpc_job ? code_k0 : '0;
  end

  // Encode opcodes have bit 0 set.
  assign offer = state_q == FETCH_OFFER;
  assign fetch_tx_job_valid_o = offer && desc.opcode[0];
  assign fetch_rx_job_valid_o = offer && !desc.opcode[0];
  assign fetch_tx_job_o = job;
  assign fetch_rx_job_o = job;

  assign fetch_busy_o = disp_acc_ptr_q != disp_head_ptr_q || state_q != FETCH_COLLECT
      || result_valid_q;

endmodule
