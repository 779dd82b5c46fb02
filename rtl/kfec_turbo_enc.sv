// Turbo encoder: constituent encoder 1 sixteen steps per cycle, encoder 2 one step per cycle.
module kfec_turbo_enc
  import kfec_pkg::*;
  import kfec_tx_pkg::*;
#(
    parameter  int unsigned MAX_K     = K_MAX,
    localparam int unsigned IN_DEPTH  = MAX_K / TX_WORD_W,
    localparam int unsigned IN_ADDR_W = $clog2(IN_DEPTH)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           job_drop_i,
    input  logic                           coded_free_i,
    input  logic                           seg_enc_blk_valid_i,
    output logic                           enc_seg_blk_ready_o,
    input  kfec_tx_blk_t                   seg_enc_blk_i,
    output logic                           enc_in_rd_en_o,
    output logic           [IN_ADDR_W-1:0] enc_in_rd_addr_o,
    input  logic           [TX_WORD_W-1:0] in_enc_rd_data_i,
    output logic                           enc_coded_wr_en_o,
    output logic           [IN_ADDR_W-1:0] enc_coded_wr_addr_o,
    output logic           [  CODED_W-1:0] enc_coded_wr_data_o,
    output logic           [  CODED_W-1:0] enc_coded_wr_mask_o,
    output logic                           enc_seg_release_o,
    output logic                           enc_rm_coded_valid_o,
    input  logic                           rm_enc_coded_ready_i,
    output kfec_tx_coded_t                 enc_rm_coded_o,
    output logic                           enc_busy_o
);

  localparam int unsigned STATE_W = 3;
  localparam int unsigned HALF_WORD = TX_WORD_W / 2;

  typedef enum logic [2:0] {
    ENC_IDLE,
    ENC_NATURAL,
    ENC_NATURAL_DRAIN,
    ENC_INTERLEAVED,
    ENC_INTERLEAVED_DRAIN,
    ENC_HANDOVER
  } enc_state_e;

  typedef struct packed {
    logic [STATE_W-1:0]   state;
    logic [TX_WORD_W-1:0] parity;
  } rsc_word_t;

  typedef struct packed {
    logic [2:0] systematic;
    logic [2:0] parity;
  } rsc_tail_t;

  // One step of the constituent encoder, state {s1, s2, s3}.
  function automatic logic [STATE_W:0] rsc_step(input logic [STATE_W-1:0] state, input logic u);
    logic a;
    logic p;
    a = u ^ state[1] ^ state[0];
    p = a ^ state[2] ^ state[0];
    return {a, state[2:1], p};
  endfunction

  function automatic rsc_word_t rsc_word(input logic [STATE_W-1:0] state,
                                         input logic [TX_WORD_W-1:0] bits, input logic half);
    rsc_word_t result;
    logic [STATE_W:0] step;
    result.state  = state;
    result.parity = '0;
    for (int unsigned i = 0; i < TX_WORD_W; i++) begin
      if (!half || (i < HALF_WORD)) begin
        step = rsc_step(result.state, bits[i]);
        result.state = step[STATE_W:1];
        result.parity[i] = step[0];
      end
    end
    return result;
  endfunction

  // Three steps with input s2 xor s3, which drive the state to zero.
  function automatic rsc_tail_t rsc_tail(input logic [STATE_W-1:0] state);
    rsc_tail_t result;
    logic [STATE_W-1:0] current;
    logic [STATE_W:0] step;
    current = state;
    for (int unsigned i = 0; i < 3; i++) begin
      result.systematic[i] = current[1] ^ current[0];
      step = rsc_step(current, result.systematic[i]);
      current = step[STATE_W:1];
      result.parity[i] = step[0];
    end
    return result;
  endfunction

  // CONTROL
  enc_state_e                 enc_state_q;
  kfec_tx_blk_t               blk_q;
  logic         [IN_ADDR_W:0] word_count_q;  // ceil(K / 16)
  logic                       half_last_q;  // the last word holds eight bits
  logic         [IN_ADDR_W:0] rd_word_q;
  logic         [    K_W-1:0] rd_step_q;
  logic                       accept;
  logic                       handover;
  logic                       natural_rd;
  logic                       natural_rd_last;
  logic                       interleaved_rd;
  logic                       interleaved_rd_last;
  logic                       agen_valid;
  logic         [    K_W-1:0] agen_index;

  assign accept = seg_enc_blk_valid_i && enc_seg_blk_ready_o;
  assign handover = enc_rm_coded_valid_o && rm_enc_coded_ready_i;
  assign enc_seg_blk_ready_o = (enc_state_q == ENC_IDLE) && (coded_free_i || job_drop_i);
  assign natural_rd = (enc_state_q == ENC_NATURAL) && !job_drop_i;
  assign natural_rd_last = natural_rd && (rd_word_q == word_count_q - 1'b1);
  assign interleaved_rd = (enc_state_q == ENC_INTERLEAVED) && agen_valid && !job_drop_i;
  assign interleaved_rd_last = interleaved_rd && (rd_step_q == blk_q.k - K_W'(1));

  // PIPELINE
  typedef struct packed {
    logic                    interleaved;
    logic                    last;
    logic [IN_ADDR_W-1:0]    word;
    logic [K_W-1:0]          step;
    logic [TX_BIT_SEL_W-1:0] bit_sel;
  } read_info_t;

  read_info_t                 rd_info;
  logic                       s2_valid;
  read_info_t                 s2_info;
  logic       [TX_WORD_W-1:0] s2_data;
  logic                       s2_natural;
  logic                       s2_interleaved;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_state_q <= ENC_IDLE;
    end else if (job_drop_i && (enc_state_q != ENC_HANDOVER)) begin
      enc_state_q <= ENC_IDLE;
    end else begin
      unique case (enc_state_q)
        ENC_IDLE: begin
          if (accept) enc_state_q <= ENC_NATURAL;
        end
        ENC_NATURAL: begin
          if (natural_rd_last) enc_state_q <= ENC_NATURAL_DRAIN;
        end
        ENC_NATURAL_DRAIN: begin
          if (s2_natural && s2_info.last) enc_state_q <= ENC_INTERLEAVED;
        end
        ENC_INTERLEAVED: begin
          if (interleaved_rd_last) enc_state_q <= ENC_INTERLEAVED_DRAIN;
        end
        ENC_INTERLEAVED_DRAIN: begin
          if (s2_interleaved && s2_info.last) enc_state_q <= ENC_HANDOVER;
        end
        ENC_HANDOVER: begin
          if (handover) enc_state_q <= ENC_IDLE;
        end
        default: enc_state_q <= ENC_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_q        <= '0;
      word_count_q <= '0;
      half_last_q  <= 1'b0;
    end else if (accept && !job_drop_i) begin
      blk_q        <= seg_enc_blk_i;
      word_count_q <= (IN_ADDR_W + 1)'((seg_enc_blk_i.k + K_W'(TX_WORD_W - 1)) >> TX_BIT_SEL_W);
      half_last_q  <= seg_enc_blk_i.k[TX_BIT_SEL_W-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_word_q <= '0;
    end else if (accept || natural_rd) begin
      rd_word_q <= accept ? '0 : rd_word_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_step_q <= '0;
    end else if (accept || interleaved_rd) begin
      rd_step_q <= accept ? '0 : rd_step_q + K_W'(1);
    end
  end

  kfec_qpp_agen u_qpp_agen (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (accept && !job_drop_i),
      .k_i      (seg_enc_blk_i.k),
      .f1_i     (seg_enc_blk_i.f1),
      .f2_i     (seg_enc_blk_i.f2),
      .advance_i(interleaved_rd),
      .valid_o  (agen_valid),
      .index_o  (agen_index)
  );

  assign enc_in_rd_en_o = natural_rd || interleaved_rd;
  assign enc_in_rd_addr_o = natural_rd ? IN_ADDR_W'(rd_word_q)
      : IN_ADDR_W'(agen_index >> TX_BIT_SEL_W);

  // READ PIPELINE
  assign rd_info.interleaved = interleaved_rd;
  assign rd_info.last = natural_rd ? natural_rd_last : interleaved_rd_last;
  assign rd_info.word = IN_ADDR_W'(rd_word_q);
  assign rd_info.step = rd_step_q;
  assign rd_info.bit_sel = agen_index[TX_BIT_SEL_W-1:0];

  kfec_enc_read #(
      .INFO_W($bits(read_info_t))
  ) u_read (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_drop_i      (job_drop_i),
      .rd_i            (natural_rd || interleaved_rd),
      .rd_info_i       (rd_info),
      .in_enc_rd_data_i(in_enc_rd_data_i),
      .s2_valid_o      (s2_valid),
      .s2_info_o       (s2_info),
      .s2_data_o       (s2_data)
  );

  assign s2_natural = s2_valid && !s2_info.interleaved;
  assign s2_interleaved = s2_valid && s2_info.interleaved;

  // CONSTITUENT ENCODER 1
  logic      [STATE_W-1:0] enc1_state_q;
  rsc_word_t               enc1_word;
  rsc_tail_t               enc1_tail_q;

  assign enc1_word = rsc_word(enc1_state_q, s2_data, s2_info.last && half_last_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc1_state_q <= '0;
    end else if (accept || s2_natural) begin
      enc1_state_q <= accept ? '0 : enc1_word.state;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc1_tail_q <= '0;
    end else if (s2_natural && s2_info.last) begin
      enc1_tail_q <= rsc_tail(enc1_word.state);
    end
  end

  // CONSTITUENT ENCODER 2
  logic      [  STATE_W-1:0] enc2_state_q;
  logic      [    STATE_W:0] enc2_step;
  logic      [TX_WORD_W-1:0] enc2_parity_q;
  logic      [TX_WORD_W-1:0] enc2_parity;
  logic                      enc2_word_end;
  rsc_tail_t                 enc2_tail_q;

  assign enc2_step = rsc_step(enc2_state_q, s2_data[s2_info.bit_sel]);

  always_comb begin
    enc2_parity = enc2_parity_q;
    enc2_parity[s2_info.step[TX_BIT_SEL_W-1:0]] = enc2_step[0];
  end

  assign enc2_word_end = s2_interleaved
      && ((s2_info.step[TX_BIT_SEL_W-1:0] == TX_BIT_SEL_W'(TX_WORD_W - 1)) || s2_info.last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc2_state_q <= '0;
    end else if (accept || s2_interleaved) begin
      enc2_state_q <= accept ? '0 : enc2_step[STATE_W:1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc2_parity_q <= '0;
    end else if (s2_interleaved) begin
      enc2_parity_q <= enc2_parity;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc2_tail_q <= '0;
    end else if (s2_interleaved && s2_info.last) begin
      enc2_tail_q <= rsc_tail(enc2_step[STATE_W:1]);
    end
  end

  // CODED MEMORY WRITES
  always_comb begin
    enc_coded_wr_en_o   = 1'b0;
    enc_coded_wr_addr_o = s2_info.word;
    enc_coded_wr_data_o = '0;
    enc_coded_wr_mask_o = '0;
    if (s2_natural) begin
      enc_coded_wr_en_o   = 1'b1;
      enc_coded_wr_data_o = {{TX_WORD_W{1'b0}}, enc1_word.parity, s2_data};
      enc_coded_wr_mask_o = {{TX_WORD_W{1'b0}}, {2 * TX_WORD_W{1'b1}}};
    end else if (enc2_word_end) begin
      enc_coded_wr_en_o   = 1'b1;
      enc_coded_wr_addr_o = IN_ADDR_W'(s2_info.step >> TX_BIT_SEL_W);
      enc_coded_wr_data_o = {enc2_parity, {2 * TX_WORD_W{1'b0}}};
      enc_coded_wr_mask_o = {{TX_WORD_W{1'b1}}, {2 * TX_WORD_W{1'b0}}};
    end
  end

  // HANDOVER
  logic coded_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coded_valid_q <= 1'b0;
    end else if ((s2_interleaved && s2_info.last && !job_drop_i) || handover) begin
      coded_valid_q <= !handover;
    end
  end

  assign enc_seg_release_o = (enc_state_q == ENC_INTERLEAVED_DRAIN) && s2_interleaved
      && s2_info.last;
  assign enc_rm_coded_valid_o = coded_valid_q;

  // Tail bits in the order of the specification's stream table.
  always_comb begin
    enc_rm_coded_o.blk = blk_q;
    enc_rm_coded_o.tail = {
      enc2_tail_q.parity[2],
      enc2_tail_q.systematic[1],
      enc1_tail_q.parity[2],
      enc1_tail_q.systematic[1],
      enc2_tail_q.systematic[2],
      enc2_tail_q.parity[0],
      enc1_tail_q.systematic[2],
      enc1_tail_q.parity[0],
      enc2_tail_q.parity[1],
      enc2_tail_q.systematic[0],
      enc1_tail_q.parity[1],
      enc1_tail_q.systematic[0]
    };
  end

  assign enc_busy_o = (enc_state_q != ENC_IDLE);

endmodule
