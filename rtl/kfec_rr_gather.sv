// LLR gather of one code block into the staging RAM.
module kfec_rr_gather
  import kfec_pkg::*;
  import kfec_rx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // command
    input logic cmd_valid_i,
    output logic cmd_ready_o,
    input kfec_rx_gather_t cmd_i,
    output logic gather_done_o,  // block in the staging RAM
    output logic gather_done_err_o,  // with done: the read failed
    output logic gather_busy_o,
    // DMA read client
    output logic rx_dma_llr_rd_req_valid_o,
    input logic dma_rx_llr_rd_req_ready_i,
    output kfec_dma_req_t rx_dma_llr_rd_req_o,
    input logic dma_rx_llr_rd_beat_valid_i,
    output logic rx_dma_llr_rd_beat_ready_o,
    input kfec_dma_rd_beat_t dma_rx_llr_rd_beat_i,
    // staging RAM write
    output logic gather_stage_wr_valid_o,
    output logic [STAGE_LLRS-1:0][LLR_W-1:0] gather_stage_wr_data_o,
    output logic [STAGE_LLRS-1:0] gather_stage_wr_bank_o,
    output logic [STAGE_LLRS-1:0] gather_stage_wr_keep_o,
    output logic gather_stage_wr_last_o,
    input logic stage_gather_wr_done_i
);

  localparam int unsigned DIV_STEPS = E_W;
  localparam int unsigned MUL_STEPS = COLS_W;
  localparam int unsigned SETUP_STEPS = DIV_STEPS + MUL_STEPS + 1;
  localparam int unsigned SETUP_COUNT_W = $clog2(SETUP_STEPS + 1);
  localparam int unsigned POS_W = E_W + 3;  // up to five times E
  localparam int unsigned FLIP_LOOK = STAGE_LLRS / 2;  // flips a beat can hold
  localparam int unsigned LANE_W = $clog2(STAGE_LLRS);
  localparam int unsigned MUL_INDEX_W = $clog2(COLS_W);

  typedef enum logic [2:0] {
    GATHER_IDLE,
    GATHER_REQUEST,
    GATHER_BEATS,
    GATHER_FLUSH,
    GATHER_DONE
  } gather_state_e;

  gather_state_e                                state_q;
  gather_state_e                                state_d;
  logic                                         cmd_accept;
  logic                                         req_accept;
  logic                                         beat_accept;
  logic                                         done_err_q;
  kfec_dma_req_t                                req_q;

  // SETUP
  logic          [          E_W-1:0]            len_q;
  logic          [       COLS_W-1:0]            cols_q;
  logic          [SETUP_COUNT_W-1:0]            setup_count_q;
  logic                                         setup_done;
  logic                                         div_step;
  logic                                         mul_step;
  logic          [          E_W-1:0]            div_quot_q;  // R0 when done
  logic          [       COLS_W-1:0]            div_rem_q;  // Rm when done
  logic          [         COLS_W:0]            div_trial;
  logic                                         div_fits;
  logic          [  MUL_INDEX_W-1:0]            mul_bit_index;
  logic          [        POS_W-1:0]            mul_acc_q;  // Rm (R0 + 1) when done

  // BANK OF EACH LLR
  // The bank (r + c) mod 2 of channel position n is n mod 2, flipped once
  // after every column of even length. Those columns all have the same
  // length, so the flips are kept as the next one and a step.
  logic          [        POS_W-1:0]            flip_next_q;  // next flip, from the beat start
  logic          [        POS_W-1:0]            flip_step_q;
  logic          [       COLS_W-1:0]            flip_left_q;
  logic                                         flip_parity_q;
  logic          [      FLIP_LOOK:0][POS_W-1:0] flip_at;
  logic          [    FLIP_LOOK-1:0]            flip_hit;
  logic          [      FLIP_LOOK:0][POS_W-1:0] flip_stride;
  logic          [         LANE_W:0]            flip_count;
  logic          [   STAGE_LLRS-1:0]            lane_flip;
  logic          [          E_W-1:0]            left_q;  // LLRs not yet taken

  assign cmd_ready_o = (state_q == GATHER_IDLE);
  assign cmd_accept  = cmd_valid_i && cmd_ready_o;
  assign req_accept  = (state_q == GATHER_REQUEST) && dma_rx_llr_rd_req_ready_i;
  assign beat_accept = (state_q == GATHER_BEATS) && setup_done && dma_rx_llr_rd_beat_valid_i;

  // SEQUENCE
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      GATHER_IDLE: begin
        if (cmd_accept) state_d = cmd_i.skip ? GATHER_DONE : GATHER_REQUEST;
      end
      GATHER_REQUEST: begin
        if (req_accept) state_d = GATHER_BEATS;
      end
      GATHER_BEATS: begin
        if (beat_accept && dma_rx_llr_rd_beat_i.last) state_d = GATHER_FLUSH;
      end
      GATHER_FLUSH: begin
        if (stage_gather_wr_done_i) state_d = GATHER_DONE;
      end
      GATHER_DONE: state_d = GATHER_IDLE;
      default: state_d = GATHER_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= GATHER_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // REQUEST
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else if (cmd_accept) begin
      req_q.tag  <= cmd_i.tag;
      req_q.addr <= cmd_i.addr;
      req_q.len  <= DMA_LEN_W'(cmd_i.len);
    end
  end

  assign rx_dma_llr_rd_req_valid_o = (state_q == GATHER_REQUEST);
  assign rx_dma_llr_rd_req_o = req_q;

  // SETUP
  // R0 = E / cols and Rm = E mod cols by restoring division, then Rm (R0 + 1)
  // by shift and add, while the read request goes out.
  assign setup_done = (setup_count_q == SETUP_COUNT_W'(SETUP_STEPS));
  assign div_step = (state_q != GATHER_IDLE) && (setup_count_q < SETUP_COUNT_W'(DIV_STEPS));
  assign mul_step = (state_q != GATHER_IDLE) && (setup_count_q >= SETUP_COUNT_W'(DIV_STEPS))
      && (setup_count_q < SETUP_COUNT_W'(DIV_STEPS + MUL_STEPS));
  assign mul_bit_index = MUL_INDEX_W'(DIV_STEPS + MUL_STEPS - 1) - MUL_INDEX_W'(setup_count_q);
  assign div_trial = {div_rem_q, div_quot_q[E_W-1]};
  assign div_fits = div_trial >= {1'b0, cols_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      len_q         <= '0;
      cols_q        <= '0;
      setup_count_q <= '0;
      div_quot_q    <= '0;
      div_rem_q     <= '0;
      mul_acc_q     <= '0;
    end else if (cmd_accept) begin
      len_q         <= cmd_i.len;
      cols_q        <= cmd_i.cols;
      setup_count_q <= '0;
      div_quot_q    <= cmd_i.len;
      div_rem_q     <= '0;
      mul_acc_q     <= '0;
    end else if (div_step) begin
      setup_count_q <= setup_count_q + SETUP_COUNT_W'(1);
      div_quot_q    <= {div_quot_q[E_W-2:0], div_fits};
      div_rem_q     <= COLS_W'(div_fits ? div_trial - {1'b0, cols_q} : div_trial);
    end else if (mul_step) begin
      setup_count_q <= setup_count_q + SETUP_COUNT_W'(1);
      mul_acc_q <= (mul_acc_q << 1) + (div_rem_q[mul_bit_index] ? POS_W'(div_quot_q) + POS_W'(1) : '0);
    end else if (!setup_done && (state_q != GATHER_IDLE)) begin
      setup_count_q <= setup_count_q + SETUP_COUNT_W'(1);
    end
  end

  // BANK OF EACH LLR
  // Columns of R0 + 1 LLRs come first, Rm of them. With R0 odd they are the
  // even ones and flip at their ends; with R0 even the others do, from
  // Rm (R0 + 1) + R0 on. A beat of eight holds at most four flips.
  always_comb begin
    for (int unsigned j = 0; j <= FLIP_LOOK; j++) begin
      flip_stride[j] = POS_W'(j) * flip_step_q;
      flip_at[j] = flip_next_q + flip_stride[j];
    end
    for (int unsigned j = 0; j < FLIP_LOOK; j++) begin
      flip_hit[j] = (COLS_W'(j) < flip_left_q) && (flip_at[j] < POS_W'(STAGE_LLRS));
    end
    flip_count = '0;
    for (int unsigned j = 0; j < FLIP_LOOK; j++) begin
      flip_count = flip_count + (LANE_W + 1)'(flip_hit[j]);
    end
    for (int unsigned i = 0; i < STAGE_LLRS; i++) begin
      lane_flip[i] = flip_parity_q;
      for (int unsigned j = 0; j < FLIP_LOOK; j++) begin
        if (flip_hit[j] && (flip_at[j][LANE_W-1:0] <= LANE_W'(i))) lane_flip[i] = !lane_flip[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flip_next_q   <= '0;
      flip_step_q   <= '0;
      flip_left_q   <= '0;
      flip_parity_q <= 1'b0;
      left_q        <= '0;
    end else if ((state_q != GATHER_IDLE)
        && (setup_count_q == SETUP_COUNT_W'(DIV_STEPS + MUL_STEPS))) begin
      flip_parity_q <= 1'b0;
      left_q        <= len_q;
      if (div_quot_q[0]) begin
        flip_step_q <= POS_W'(div_quot_q) + POS_W'(1);
        flip_next_q <= POS_W'(div_quot_q) + POS_W'(1);
        flip_left_q <= div_rem_q;
      end else begin
        flip_step_q <= POS_W'(div_quot_q);
        flip_next_q <= mul_acc_q + POS_W'(div_quot_q);
        flip_left_q <= (div_quot_q == '0) ? '0 : cols_q - div_rem_q;
      end
    end else if (beat_accept) begin
      left_q <= (left_q > E_W'(STAGE_LLRS)) ? left_q - E_W'(STAGE_LLRS) : '0;
      if (flip_left_q != '0) begin
        flip_next_q   <= flip_at[flip_count] - POS_W'(STAGE_LLRS);
        flip_left_q   <= flip_left_q - COLS_W'(flip_count);
        flip_parity_q <= flip_parity_q ^ flip_count[0];
      end
    end
  end

  // BEATS
  // Every beat of the request is taken, also after a kill, so that the read
  // client ends each request at its last beat.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_err_q <= 1'b0;
    end else if (cmd_accept) begin
      done_err_q <= 1'b0;
    end else if (beat_accept) begin
      done_err_q <= dma_rx_llr_rd_beat_i.err;
    end
  end

  assign rx_dma_llr_rd_beat_ready_o = (state_q == GATHER_BEATS) && setup_done;

  always_comb begin
    for (int unsigned i = 0; i < STAGE_LLRS; i++) begin
      gather_stage_wr_data_o[i] = llr_from_byte(dma_rx_llr_rd_beat_i.data[i*8+:8]);
      gather_stage_wr_bank_o[i] = i[0] ^ lane_flip[i];
      gather_stage_wr_keep_o[i] = (E_W'(i) < left_q);
    end
  end

  assign gather_stage_wr_valid_o = beat_accept;
  assign gather_stage_wr_last_o  = dma_rx_llr_rd_beat_i.last;

  // DONE
  assign gather_done_o           = (state_q == GATHER_DONE);
  assign gather_done_err_o       = done_err_q;
  assign gather_busy_o           = (state_q != GATHER_IDLE);

endmodule
