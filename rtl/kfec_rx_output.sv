// Decode output: CRC checks, desegmentation and hard-bit packing of each decoded block.
module kfec_rx_output
  import kfec_pkg::*;
  import kfec_rx_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic              [ NUM_TAGS-1:0] job_kill_i,
    // jobs from the loader
    input  logic                              ldr_out_job_valid_i,
    output logic                              out_ldr_job_pop_o,
    input  kfec_rx_job_info_t                 ldr_out_job_i,
    input  logic              [ NUM_TAGS-1:0] ldr_out_drop_i,
    input  logic              [ NUM_TAGS-1:0] ldr_out_harq_busy_i,
    // decoded blocks of the turbo decoder
    input  logic                              dec_out_valid_i,
    output logic                              out_dec_ready_o,
    input  kfec_dec_out_t                     dec_out_block_i,
    output logic                              out_dec_hd_rd_en_o,
    output logic                              out_dec_hd_rd_copy_o,
    output logic              [HD_ADDR_W-1:0] out_dec_hd_rd_addr_o,
    input  logic                              dec_out_hd_rd_valid_i,
    input  logic              [HD_WORD_W-1:0] dec_out_hd_rd_data_i,
    output logic                              out_dec_hd_release_o,
    // decoded blocks of the Viterbi decoder
    input  logic                              vit_out_valid_i,
    output logic                              out_vit_ready_o,
    input  kfec_dec_out_t                     vit_out_block_i,
    output logic                              out_vit_hd_rd_en_o,
    output logic              [HD_ADDR_W-1:0] out_vit_hd_rd_addr_o,
    input  logic                              vit_out_hd_rd_valid_i,
    input  logic              [HD_WORD_W-1:0] vit_out_hd_rd_data_i,
    output logic                              out_vit_hd_release_o,
    // decoded blocks of the LDPC decoder
    input  logic                              ldpc_out_valid_i,
    output logic                              out_ldpc_ready_o,
    input  kfec_dec_out_t                     ldpc_out_block_i,
    output logic                              out_ldpc_hd_rd_en_o,
    output logic                              out_ldpc_hd_rd_copy_o,
    output logic              [HD_ADDR_W-1:0] out_ldpc_hd_rd_addr_o,
    input  logic                              ldpc_out_hd_rd_valid_i,
    input  logic              [HD_WORD_W-1:0] ldpc_out_hd_rd_data_i,
    output logic                              out_ldpc_hd_release_o,
    // DMA write client 1, hard bits
    output logic                              rx_dma_hard_wr_req_valid_o,
    input  logic                              dma_rx_hard_wr_req_ready_i,
    output kfec_dma_req_t                     rx_dma_hard_wr_req_o,
    output logic                              rx_dma_hard_wr_beat_valid_o,
    input  logic                              dma_rx_hard_wr_beat_ready_i,
    output kfec_dma_wr_beat_t                 rx_dma_hard_wr_beat_o,
    input  logic                              dma_rx_hard_wr_done_valid_i,
    // results
    output logic                              rx_sched_result_valid_o,
    output kfec_result_t                      rx_sched_result_o,
    output logic                              out_busy_o
);

  localparam int unsigned BYTE_IDX_W = K_W - 3;
  localparam int unsigned WORD_DEPTH = 4;  // hard-decision words read ahead
  localparam int unsigned WORD_PTR_W = $clog2(WORD_DEPTH) + 1;
  localparam int unsigned BIT_COUNT_W = 4;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned BEAT_IDX_W = $clog2(BEAT_BYTES);

  typedef enum logic [2:0] {
    OUT_IDLE,
    OUT_BLOCK,
    OUT_CHECK,
    OUT_FLUSH,
    OUT_PAD,
    OUT_WAIT,
    OUT_RESULT
  } out_state_e;

  // CONTROL
  out_state_e                                         state_q;
  out_state_e                                         state_d;
  logic                                               job_open_q;  // blocks of the job to come
  logic                                               src_conv;  // next block from Viterbi
  logic                                               src_ldpc;  // next block from LDPC
  logic                                               src_valid;
  kfec_dec_out_t                                      src_block;
  logic                                               block_accept;
  logic                                               job_start;
  logic                                               drop_at_start;
  logic                                               drop;
  logic                                               block_end;

  // JOB
  kfec_rx_job_info_t                                  job_q;
  logic                                               job_drop_q;
  logic                                               job_req_q;  // the hard-bit request was issued
  logic                                               req_valid_q;
  logic                                               req_accepted_q;
  logic                                               wr_done_q;
  logic              [        A_W-1:0]                pay_left_q;  // payload bits still to pack
  logic              [OUT_BEATS_W-1:0]                total_beats_q;
  logic              [OUT_BEATS_W-1:0]                beats_sent_q;
  logic              [            7:0]                cb_fail_q;
  logic              [        C_W-1:0]                cb_done_q;  // blocks taken before a drop
  logic              [           15:0]                half_sum_q;

  // BLOCK
  // The decoded-block record is kept whole; its CRC flags are recomputed here.
  // verilator lint_off UNUSEDSIGNAL
  kfec_dec_out_t                                      blk_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                                               blk_conv_q;  // from the Viterbi decoder
  logic                                               blk_ldpc_q;  // from the LDPC decoder
  logic              [ BYTE_IDX_W-1:0]                first_byte_q;  // F / 8
  logic              [ BYTE_IDX_W-1:0]                byte_q;  // next natural byte of the copy
  logic              [ BYTE_IDX_W-1:0]                byte_end;  // ceil(K/8)
  logic              [ BYTE_IDX_W-1:0]                byte_tb_end;  // ceil((K - L_cb) / 8)
  logic              [        K_W-1:0]                bit_tb_end;  // K - L_cb
  logic              [        K_W-1:0]                bit_next;  // first bit of this byte
  logic              [  HD_ADDR_W-1:0]                rd_word_q;
  logic              [  HD_ADDR_W-1:0]                rd_word_last;
  logic              [ WORD_PTR_W-1:0]                rd_inflight_q;

  // HARD-DECISION WORDS
  logic              [ WORD_DEPTH-1:0][HD_WORD_W-1:0] word_fifo_q;
  logic              [ WORD_PTR_W-1:0]                word_wr_ptr_q;
  logic              [ WORD_PTR_W-1:0]                word_rd_ptr_q;
  logic              [ WORD_PTR_W-1:0]                word_count;
  logic                                               rd_issue;
  logic                                               hd_rd_valid;
  logic              [  HD_WORD_W-1:0]                hd_rd_data;

  // STAGE B1, BYTE SELECT
  logic                                               byte_en;
  logic                                               b1_fire;
  logic              [  HD_WORD_W-1:0]                b1_word;
  logic              [            7:0]                b1_byte;
  logic              [            2:0]                b1_shift;
  logic              [BIT_COUNT_W-1:0]                b1_count;
  logic                                               b1_tb;
  logic              [BIT_COUNT_W-1:0]                b1_tb_bits;  // TB bits of the byte
  logic              [BIT_COUNT_W-1:0]                b1_pack;
  logic                                               b1_pop;

  // STAGE B2, CRC AND PACKING
  logic                                               b2_valid_q;
  logic              [            7:0]                b2_data_q;
  logic              [BIT_COUNT_W-1:0]                b2_count_q;
  logic                                               b2_tb_q;
  logic              [BIT_COUNT_W-1:0]                b2_tb_bits_q;
  logic              [BIT_COUNT_W-1:0]                b2_pack_q;
  logic                                               b2_init_cb_q;
  logic                                               b2_init_tb_q;
  logic                                               b2_use;
  logic              [           14:0]                acc_q;
  logic              [BIT_COUNT_W-1:0]                acc_bits_q;
  logic              [           14:0]                acc_ext;
  logic              [BIT_COUNT_W-1:0]                acc_bits_ext;
  logic              [            7:0]                pack_mask;

  // BEATS
  logic                                               byte_out_valid;
  logic              [            7:0]                byte_out;
  logic                                               beat_flush;
  logic                                               pad_load;
  logic              [ AXI_DATA_W-1:0]                beat_q;
  logic              [ BEAT_IDX_W-1:0]                beat_bytes_q;
  logic                                               slot_can_load;
  logic                                               slot_load;
  logic              [ AXI_DATA_W-1:0]                slot_data;
  logic                                               slot_valid_q;
  kfec_dma_wr_beat_t                                  slot_q;

  // CRC
  // Only the zero flags are checked; the remainders stay open.
  // verilator lint_off UNUSEDSIGNAL
  logic              [      CRC_W-1:0]                cb_crc;
  logic              [      CRC_W-1:0]                tb_crc;
  // verilator lint_on UNUSEDSIGNAL
  logic                                               cb_crc_zero;
  logic                                               tb_crc_zero;

  // DECODER SELECT
  // Blocks come in job order, each from the decoder of its job: the current
  // job's while it has blocks to come, else the next job's.
  assign src_conv = job_open_q ? job_q.conv : (ldr_out_job_valid_i && ldr_out_job_i.conv);
  assign src_ldpc = job_open_q ? job_q.ldpc : (ldr_out_job_valid_i && ldr_out_job_i.ldpc);
  assign src_valid = src_conv ? vit_out_valid_i : src_ldpc ? ldpc_out_valid_i : dec_out_valid_i;
  assign src_block = src_conv ? vit_out_block_i : src_ldpc ? ldpc_out_block_i : dec_out_block_i;
  assign out_dec_ready_o = (state_q == OUT_IDLE) && !src_conv && !src_ldpc;
  assign out_vit_ready_o = (state_q == OUT_IDLE) && src_conv;
  assign out_ldpc_ready_o = (state_q == OUT_IDLE) && src_ldpc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_open_q <= 1'b0;
      blk_conv_q <= 1'b0;
      blk_ldpc_q <= 1'b0;
    end else if (block_accept) begin
      job_open_q <= !src_block.last;
      blk_conv_q <= src_conv;
      blk_ldpc_q <= src_ldpc;
    end
  end

  // SEQUENCE
  assign block_accept = src_valid && (state_q == OUT_IDLE);
  assign job_start = block_accept && src_block.first;
  assign drop_at_start = ldr_out_drop_i[ldr_out_job_i.tag] || job_kill_i[ldr_out_job_i.tag];
  assign drop = job_drop_q || ldr_out_drop_i[job_q.tag] || job_kill_i[job_q.tag];
  assign block_end       = (state_q == OUT_BLOCK) && (rd_inflight_q == '0)
      && (drop || ((byte_q == byte_end) && !b2_valid_q));

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      OUT_IDLE: begin
        if (block_accept) state_d = OUT_BLOCK;
      end
      OUT_BLOCK: begin
        if (block_end) state_d = OUT_CHECK;
      end
      OUT_CHECK: state_d = blk_q.last ? OUT_FLUSH : OUT_IDLE;
      OUT_FLUSH: begin
        if (drop || ((acc_bits_q == '0) && (beat_bytes_q == '0))) state_d = OUT_PAD;
      end
      OUT_PAD: begin
        if ((!job_req_q || (beats_sent_q == total_beats_q)) && !slot_valid_q) state_d = OUT_WAIT;
      end
      OUT_WAIT: begin
        if ((!job_req_q || wr_done_q) && !req_valid_q && !ldr_out_harq_busy_i[job_q.tag]) begin
          state_d = OUT_RESULT;
        end
      end
      OUT_RESULT: state_d = OUT_IDLE;
      default: state_d = OUT_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= OUT_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // JOB
  assign out_ldr_job_pop_o = job_start && ldr_out_job_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q         <= '0;
      job_drop_q    <= 1'b0;
      job_req_q     <= 1'b0;
      pay_left_q    <= '0;
      total_beats_q <= '0;
      cb_fail_q     <= '0;
      cb_done_q     <= '0;
      half_sum_q    <= '0;
    end else begin
      if (job_start) begin
        job_q         <= ldr_out_job_i;
        job_drop_q    <= drop_at_start;
        job_req_q     <= !drop_at_start;
        total_beats_q <= OUT_BEATS_W'((ldr_out_job_i.tb_size + A_W'(AXI_DATA_W - 1)) >> 6);
      end else if (state_q != OUT_IDLE) begin
        job_drop_q <= drop;
      end

      // A block taken in or after the cycle its job is dropped is not counted, since a
      // killed decoder hands its block out unfinished.
      if (job_start) begin
        cb_done_q  <= C_W'(!drop_at_start);
        half_sum_q <= drop_at_start ? '0 : 16'(src_block.half_iters);
      end else if (block_accept && !drop) begin
        cb_done_q  <= cb_done_q + C_W'(1);
        half_sum_q <= half_sum_q + 16'(src_block.half_iters);
      end
      if (job_start) begin
        pay_left_q <= ldr_out_job_i.tb_size;
      end else if (b1_fire) begin
        pay_left_q <= pay_left_q - A_W'(b1_pack);
      end
      if (job_start) begin
        cb_fail_q <= '0;
      end else if ((state_q == OUT_CHECK) && !drop && (job_q.c > C_W'(1)) && !cb_crc_zero) begin
        cb_fail_q <= cb_fail_q + 8'd1;
      end
    end
  end

  // HARD-BIT WRITE REQUEST
  // One request per job, issued with its first block; the bytes follow as the
  // blocks are decoded.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q    <= 1'b0;
      req_accepted_q <= 1'b0;
      wr_done_q      <= 1'b0;
    end else if (job_start) begin
      req_valid_q    <= !drop_at_start;
      req_accepted_q <= 1'b0;
      wr_done_q      <= 1'b0;
    end else begin
      if (req_valid_q && dma_rx_hard_wr_req_ready_i) begin
        req_valid_q    <= 1'b0;
        req_accepted_q <= 1'b1;
      end
      if (dma_rx_hard_wr_done_valid_i) wr_done_q <= 1'b1;
    end
  end

  assign rx_dma_hard_wr_req_valid_o = req_valid_q;
  assign rx_dma_hard_wr_req_o.tag = job_q.tag;
  assign rx_dma_hard_wr_req_o.addr = job_q.output_addr;
  assign rx_dma_hard_wr_req_o.len = DMA_LEN_W'((DMA_LEN_W'(job_q.tb_size) + DMA_LEN_W'(7)) >> 3);

  // BLOCK
  assign byte_end = BYTE_IDX_W'((blk_q.k + K_W'(7)) >> 3);
  assign bit_tb_end = blk_q.k - ((job_q.c > C_W'(1)) ? K_W'(CB_CRC_LEN) : '0);
  assign byte_tb_end = BYTE_IDX_W'((bit_tb_end + K_W'(7)) >> 3);
  assign rd_word_last = HD_ADDR_W'((byte_end - BYTE_IDX_W'(1)) >> 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_q        <= '0;
      first_byte_q <= '0;
    end else if (block_accept) begin
      blk_q        <= src_block;
      first_byte_q <= BYTE_IDX_W'(src_block.filler >> 3);
    end
  end

  // HARD-DECISION READS
  assign word_count = word_wr_ptr_q - word_rd_ptr_q;
  assign rd_issue   = (state_q == OUT_BLOCK) && !drop && (rd_word_q <= rd_word_last)
      && ((rd_inflight_q + word_count) < WORD_PTR_W'(WORD_DEPTH));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_word_q     <= '0;
      rd_inflight_q <= '0;
    end else begin
      if (block_accept) begin
        rd_word_q <= HD_ADDR_W'(src_block.filler >> 4);
      end else if (rd_issue) begin
        rd_word_q <= rd_word_q + HD_ADDR_W'(1);
      end
      rd_inflight_q <= rd_inflight_q + WORD_PTR_W'(rd_issue) - WORD_PTR_W'(hd_rd_valid);
    end
  end

  assign out_dec_hd_rd_en_o = rd_issue && !blk_conv_q && !blk_ldpc_q;
  assign out_dec_hd_rd_copy_o = blk_q.copy;
  assign out_dec_hd_rd_addr_o = rd_word_q;
  assign out_vit_hd_rd_en_o = rd_issue && blk_conv_q;
  assign out_vit_hd_rd_addr_o = rd_word_q;
  assign out_ldpc_hd_rd_en_o = rd_issue && blk_ldpc_q;
  assign out_ldpc_hd_rd_copy_o = blk_q.copy;
  assign out_ldpc_hd_rd_addr_o = rd_word_q;
  assign hd_rd_valid = blk_conv_q ? vit_out_hd_rd_valid_i
      : blk_ldpc_q ? ldpc_out_hd_rd_valid_i : dec_out_hd_rd_valid_i;
  assign hd_rd_data = blk_conv_q ? vit_out_hd_rd_data_i
      : blk_ldpc_q ? ldpc_out_hd_rd_data_i : dec_out_hd_rd_data_i;

  // The copy goes back once every read of it has returned.
  assign out_dec_hd_release_o = block_end && !blk_conv_q && !blk_ldpc_q;
  assign out_vit_hd_release_o = block_end && blk_conv_q;
  assign out_ldpc_hd_release_o = block_end && blk_ldpc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_wr_ptr_q <= '0;
      word_rd_ptr_q <= '0;
    end else if (block_end) begin
      word_wr_ptr_q <= '0;
      word_rd_ptr_q <= '0;
    end else begin
      if (hd_rd_valid) word_wr_ptr_q <= word_wr_ptr_q + WORD_PTR_W'(1);
      if (b1_fire && b1_pop) word_rd_ptr_q <= word_rd_ptr_q + WORD_PTR_W'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (hd_rd_valid) word_fifo_q[word_wr_ptr_q[WORD_PTR_W-2:0]] <= hd_rd_data;
  end

  // STAGE B1, BYTE SELECT
  // Natural byte j of the copy holds d[8j .. 8j + 7]. The first byte of a
  // turbo block loses its filler bits, and the last byte of a convolutional
  // or LDPC block holds K mod 8 bits when K is not a whole number of bytes.
  // An LDPC K need not be a multiple of 8, so the CB CRC can start inside a
  // byte, and that byte gives the TB only its bits below K - 24.
  assign b1_fire  = (state_q == OUT_BLOCK) && !drop && byte_en && (byte_q != byte_end)
      && (word_count != '0);
  assign b1_word = word_fifo_q[word_rd_ptr_q[WORD_PTR_W-2:0]];
  assign b1_byte = byte_q[0] ? b1_word[15:8] : b1_word[7:0];
  assign b1_shift = (byte_q == first_byte_q) ? blk_q.filler[2:0] : 3'd0;
  assign b1_count = ((byte_q == byte_end - BYTE_IDX_W'(1)) && (blk_q.k[2:0] != '0))
      ? BIT_COUNT_W'(blk_q.k[2:0]) : BIT_COUNT_W'(8) - BIT_COUNT_W'(b1_shift);
  assign b1_tb = (byte_q < byte_tb_end);
  assign bit_next = K_W'({byte_q, 3'b000}) + K_W'(b1_shift);
  assign b1_tb_bits = !b1_tb ? '0
      : (bit_tb_end - bit_next < K_W'(b1_count)) ? BIT_COUNT_W'(bit_tb_end - bit_next) : b1_count;
  assign b1_pack = (pay_left_q < A_W'(b1_tb_bits)) ? BIT_COUNT_W'(pay_left_q) : b1_tb_bits;
  assign b1_pop = byte_q[0] || (byte_q == byte_end - BYTE_IDX_W'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      byte_q <= '0;
    end else if (block_accept) begin
      byte_q <= BYTE_IDX_W'(src_block.filler >> 3);
    end else if (b1_fire) begin
      byte_q <= byte_q + BYTE_IDX_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b2_valid_q <= 1'b0;
    end else if (drop || block_accept) begin
      b2_valid_q <= 1'b0;
    end else if (byte_en) begin
      b2_valid_q <= b1_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b1_fire) begin
      b2_data_q    <= b1_byte >> b1_shift;
      b2_count_q   <= b1_count;
      b2_tb_q      <= b1_tb;
      b2_tb_bits_q <= b1_tb_bits;
      b2_pack_q    <= b1_pack;
      b2_init_cb_q <= (byte_q == first_byte_q);
      b2_init_tb_q <= (byte_q == first_byte_q) && blk_q.first;
    end
  end

  // STAGE B2, CRC
  assign b2_use = b2_valid_q && byte_en;

  kfec_crc u_cb_crc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_i      (b2_use && b2_init_cb_q),
      .poly_i      (CRC24B_POLY),
      .len_i       (CRC_LEN_W'(CB_CRC_LEN)),
      .data_valid_i(b2_use),
      .data_i      (b2_data_q),
      .data_count_i(b2_count_q),
      .crc_o       (cb_crc),
      .zero_o      (cb_crc_zero)
  );

  kfec_crc u_tb_crc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_i      (b2_use && b2_init_tb_q),
      .poly_i      (job_q.tb_crc_poly),
      .len_i       (job_q.tb_crc_len),
      .data_valid_i(b2_use && b2_tb_q),
      .data_i      (b2_data_q),
      .data_count_i(b2_tb_bits_q),
      .crc_o       (tb_crc),
      .zero_o      (tb_crc_zero)
  );

  // STAGE B2, PACKING
  // Payload bits collect LSB-first; a whole byte goes to the beat each time
  // eight have gathered.
  assign pack_mask    = 8'((9'd1 << b2_pack_q) - 9'd1);
  assign acc_ext      = acc_q | (15'(b2_data_q & pack_mask) << acc_bits_q);
  assign acc_bits_ext = acc_bits_q + b2_pack_q;

  always_comb begin
    byte_out_valid = 1'b0;
    byte_out       = acc_q[7:0];
    if (b2_use && (acc_bits_ext >= BIT_COUNT_W'(8))) begin
      byte_out_valid = 1'b1;
      byte_out       = acc_ext[7:0];
    end else if ((state_q == OUT_FLUSH) && !drop && (acc_bits_q != '0) && byte_en) begin
      byte_out_valid = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q      <= '0;
      acc_bits_q <= '0;
    end else if (job_start) begin
      acc_q      <= '0;
      acc_bits_q <= '0;
    end else if (b2_use) begin
      if (acc_bits_ext >= BIT_COUNT_W'(8)) begin
        acc_q      <= acc_ext >> 8;
        acc_bits_q <= acc_bits_ext - BIT_COUNT_W'(8);
      end else begin
        acc_q      <= acc_ext;
        acc_bits_q <= acc_bits_ext;
      end
    end else if (byte_out_valid) begin
      acc_q      <= '0;
      acc_bits_q <= '0;
    end
  end

  // BEATS
  // The last byte of a beat waits until the beat can leave, which is the only
  // back-pressure on the byte stages.
  assign slot_can_load = req_accepted_q && (!slot_valid_q || dma_rx_hard_wr_beat_ready_i);
  assign byte_en = slot_can_load || (beat_bytes_q != BEAT_IDX_W'(BEAT_BYTES - 1));
  assign beat_flush = (state_q == OUT_FLUSH) && !drop && (acc_bits_q == '0)
      && (beat_bytes_q != '0) && slot_can_load;
  assign pad_load = (state_q == OUT_PAD) && job_req_q && (beats_sent_q != total_beats_q)
      && slot_can_load;

  always_comb begin
    slot_data = beat_q;
    slot_data[beat_bytes_q*8+:8] = byte_out;
  end

  assign slot_load = (byte_out_valid && (beat_bytes_q == BEAT_IDX_W'(BEAT_BYTES - 1)))
      || beat_flush || pad_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q       <= '0;
      beat_bytes_q <= '0;
    end else if (job_start || slot_load) begin
      beat_q       <= '0;
      beat_bytes_q <= '0;
    end else if (byte_out_valid) begin
      beat_q       <= slot_data;
      beat_bytes_q <= beat_bytes_q + BEAT_IDX_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= 1'b0;
      slot_q       <= '0;
      beats_sent_q <= '0;
    end else begin
      if (slot_load) begin
        slot_valid_q <= 1'b1;
        slot_q.data  <= pad_load ? '0 : (byte_out_valid ? slot_data : beat_q);
        slot_q.last  <= (beats_sent_q + OUT_BEATS_W'(1) == total_beats_q);
      end else if (dma_rx_hard_wr_beat_ready_i) begin
        slot_valid_q <= 1'b0;
      end
      if (job_start) begin
        beats_sent_q <= '0;
      end else if (slot_load) begin
        beats_sent_q <= beats_sent_q + OUT_BEATS_W'(1);
      end
    end
  end

  assign rx_dma_hard_wr_beat_valid_o = slot_valid_q;
  assign rx_dma_hard_wr_beat_o       = slot_q;

  // RESULT
  always_comb begin
    rx_sched_result_o = '0;
    rx_sched_result_o.tag = job_q.tag;
    rx_sched_result_o.tb_crc_checked = (job_q.tb_crc_len != '0);
    rx_sched_result_o.tb_crc_pass = (job_q.tb_crc_len != '0) && tb_crc_zero;
    rx_sched_result_o.cb_crc_fail = cb_fail_q;
    rx_sched_result_o.half_iters = half_sum_q;
    rx_sched_result_o.cb_count = 8'(cb_done_q);
    rx_sched_result_o.status         = ((cb_fail_q != '0)
        || ((job_q.tb_crc_len != '0) && !tb_crc_zero)) ? STATUS_CRC_FAIL : STATUS_OK;
  end

  assign rx_sched_result_valid_o = (state_q == OUT_RESULT);
  assign out_busy_o = (state_q != OUT_IDLE) || slot_valid_q || req_valid_q;

endmodule
