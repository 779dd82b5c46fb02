// Descriptor fetch, validation and expansion into job records, in dispatch order.
module kfec_desc_fetch
  import kfec_pkg::*;
(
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
    input kfec_logmap_table_t [NUM_LOGMAP_TABLES-1:0] csr_fetch_logmap_i
);

  localparam int unsigned DISP_DEPTH = 2;  // one descriptor read in flight behind the one held
  localparam int unsigned DISP_IDX_W = $clog2(DISP_DEPTH);
  localparam int unsigned DISP_PTR_W = DISP_IDX_W + 1;
  localparam int unsigned DESC_BEATS = DESC_BYTES / AXI_STRB_W;
  localparam int unsigned BEAT_W = $clog2(DESC_BEATS);
  localparam int unsigned FLAGS_LSB = 8;  // byte 1 of the first beat

  typedef enum logic [1:0] {
    FETCH_COLLECT,  // taking the beats of the oldest dispatch
    FETCH_CHECK,    // validation running
    FETCH_OFFER     // job offered to its path
  } fetch_state_e;

  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [QUEUE_W-1:0] queue_id;
    logic [ADDR_W-1:0]  desc_addr;
    logic               killed;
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
      if (req_handshake) disp_req_ptr_q <= disp_req_ptr_q + 1'b1;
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
        if (accept) begin
          disp_q[d].tag <= sched_fetch_dispatch_i.tag;
          disp_q[d].queue_id <= sched_fetch_dispatch_i.queue_id;
          disp_q[d].desc_addr <= sched_fetch_dispatch_i.desc_addr;
        end
        if (accept || kill) disp_q[d].killed <= !accept;
      end
    end
  end

  // DESCRIPTOR READ REQUESTS
  logic [DISP_IDX_W-1:0] req_index;

  assign req_index = disp_req_ptr_q[DISP_IDX_W-1:0];
  assign fetch_dma_rd_req_valid_o = disp_req_ptr_q != disp_acc_ptr_q;
  assign fetch_dma_rd_req_o.tag = disp_q[req_index].tag;
  assign fetch_dma_rd_req_o.addr = disp_q[req_index].desc_addr;
  assign fetch_dma_rd_req_o.len = DMA_LEN_W'(DESC_BYTES);
  assign req_handshake = fetch_dma_rd_req_valid_o && dma_fetch_rd_req_ready_i;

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
  kfec_status_e                    status;

  assign desc = kfec_desc_t'(desc_bits_q);
  assign fetch_dma_rd_beat_ready_o = live_q && state_q == FETCH_COLLECT;
  assign beat_handshake = dma_fetch_rd_beat_valid_i && fetch_dma_rd_beat_ready_o;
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

  // A bus error on the fetch leaves the descriptor undefined, so it outranks the check.
  always_comb begin
    if (killed) begin
      status = STATUS_ABORTED;
    end else if (bus_err_q) begin
      status = STATUS_BUS_ERROR;
    end else if (!check_ok) begin
      status = STATUS_DESC_ERROR;
    end else begin
      status = STATUS_OK;
    end
  end

  assign offer_taken = (fetch_tx_job_valid_o && tx_fetch_job_ready_i)
      || (fetch_rx_job_valid_o && rx_fetch_job_ready_i);
  assign disp_pop = (check_done && status != STATUS_OK) || offer_taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FETCH_COLLECT;
      beat_q <= '0;
      bus_err_q <= 1'b0;
    end else begin
      if (beat_handshake) beat_q <= beat_q + 1'b1;
      if (check_start) bus_err_q <= dma_fetch_rd_beat_i.err;
      unique case (state_q)
        FETCH_COLLECT: if (check_start) state_q <= FETCH_CHECK;
        FETCH_CHECK: begin
          if (check_done) state_q <= (status == STATUS_OK) ? FETCH_OFFER : FETCH_COLLECT;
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
      result_valid_q <= check_done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_done) begin
      result_q.tag <= disp_q[disp_head_index].tag;
      result_q.sw_tag <= bus_err_q ? '0 : desc.sw_tag;
      result_q.status <= status;
    end
  end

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
    job.e0 = E_W'(desc.e0);
    job.e1 = E_W'(desc.e1);
    job.e_switch = (desc.e_switch < desc.c) ? C_W'(desc.e_switch) : C_W'(desc.c);
    job.rv = RV_W'(desc.rv);
    job.cols = COLS_W'(desc.cols);
    job.input_addr = desc.input_addr;
    job.output_addr = desc.output_addr;
    job.harq_addr = desc.harq_addr;
    job.ldpc = '0;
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
