// Tail-biting convolutional encoder, sixteen input bits per cycle.
module kfec_cc_enc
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

  localparam int unsigned MEMORY = 6;
  localparam int unsigned TAPS = MEMORY + 1;
  localparam int unsigned WINDOW_W = TX_WORD_W + MEMORY;
  localparam logic [TAPS-1:0] GEN0 = 7'o133;
  localparam logic [TAPS-1:0] GEN1 = 7'o171;
  localparam logic [TAPS-1:0] GEN2 = 7'o165;

  typedef enum logic [1:0] {
    CC_IDLE,
    CC_RUN,
    CC_DRAIN,
    CC_HANDOVER
  } cc_state_e;

  // Generator bit 6 - j multiplies c[k - j].
  function automatic logic [TX_WORD_W-1:0] cc_stream(input logic [WINDOW_W-1:0] window,
                                                     input logic [TAPS-1:0] generator);
    logic [TX_WORD_W-1:0] result;
    for (int unsigned b = 0; b < TX_WORD_W; b++) begin
      result[b] = 1'b0;
      for (int unsigned j = 0; j < TAPS; j++) begin
        result[b] ^= generator[TAPS-1-j] & window[MEMORY+b-j];
      end
    end
    return result;
  endfunction

  // CONTROL
  cc_state_e                  cc_state_q;
  kfec_tx_blk_t               blk_q;
  logic         [IN_ADDR_W:0] word_count_q;
  logic         [IN_ADDR_W:0] rd_word_q;
  logic                       accept;
  logic                       handover;
  logic                       rd;
  logic                       rd_last;

  assign accept = seg_enc_blk_valid_i && enc_seg_blk_ready_o;
  assign handover = enc_rm_coded_valid_o && rm_enc_coded_ready_i;
  assign enc_seg_blk_ready_o = (cc_state_q == CC_IDLE) && (coded_free_i || job_drop_i);
  assign rd = (cc_state_q == CC_RUN) && !job_drop_i;
  assign rd_last = rd && (rd_word_q == word_count_q - 1'b1);

  // READ PIPELINE
  typedef struct packed {
    logic                 last;
    logic [IN_ADDR_W-1:0] word;
  } read_info_t;

  read_info_t                 rd_info;
  logic                       s2_valid;
  read_info_t                 s2_info;
  logic       [TX_WORD_W-1:0] s2_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cc_state_q <= CC_IDLE;
    end else if (job_drop_i && (cc_state_q != CC_HANDOVER)) begin
      cc_state_q <= CC_IDLE;
    end else begin
      unique case (cc_state_q)
        CC_IDLE: begin
          if (accept) cc_state_q <= CC_RUN;
        end
        CC_RUN: begin
          if (rd_last) cc_state_q <= CC_DRAIN;
        end
        CC_DRAIN: begin
          if (s2_valid && s2_info.last) cc_state_q <= CC_HANDOVER;
        end
        CC_HANDOVER: begin
          if (handover) cc_state_q <= CC_IDLE;
        end
        default: cc_state_q <= CC_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_q        <= '0;
      word_count_q <= '0;
    end else if (accept && !job_drop_i) begin
      blk_q        <= seg_enc_blk_i;
      word_count_q <= (IN_ADDR_W + 1)'((seg_enc_blk_i.k + K_W'(TX_WORD_W - 1)) >> TX_BIT_SEL_W);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_word_q <= '0;
    end else if (accept || rd) begin
      rd_word_q <= accept ? '0 : rd_word_q + 1'b1;
    end
  end

  assign enc_in_rd_en_o = rd;
  assign enc_in_rd_addr_o = IN_ADDR_W'(rd_word_q);

  assign rd_info.last = rd_last;
  assign rd_info.word = IN_ADDR_W'(rd_word_q);

  kfec_enc_read #(
      .INFO_W($bits(read_info_t))
  ) u_read (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_drop_i      (job_drop_i),
      .rd_i            (rd),
      .rd_info_i       (rd_info),
      .in_enc_rd_data_i(in_enc_rd_data_i),
      .s2_valid_o      (s2_valid),
      .s2_info_o       (s2_info),
      .s2_data_o       (s2_data)
  );

  // SHIFT REGISTER
  // The register starts with the last six bits of the block, so it ends in
  // the state it started from.
  logic [  MEMORY-1:0] history_q;
  logic [WINDOW_W-1:0] window;

  assign window = {s2_data, history_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else if (accept || s2_valid) begin
      history_q <= accept ? seg_enc_blk_i.cc_state : window[WINDOW_W-1-:MEMORY];
    end
  end

  // CODED MEMORY WRITES
  assign enc_coded_wr_en_o = s2_valid;
  assign enc_coded_wr_addr_o = s2_info.word;
  assign enc_coded_wr_data_o = {
    cc_stream(window, GEN2), cc_stream(window, GEN1), cc_stream(window, GEN0)
  };
  assign enc_coded_wr_mask_o = {CODED_W{1'b1}};

  // HANDOVER
  logic coded_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coded_valid_q <= 1'b0;
    end else if ((s2_valid && s2_info.last && !job_drop_i) || handover) begin
      coded_valid_q <= !handover;
    end
  end

  assign enc_seg_release_o = (cc_state_q == CC_DRAIN) && s2_valid && s2_info.last;
  assign enc_rm_coded_valid_o = coded_valid_q;
  assign enc_rm_coded_o.blk = blk_q;
  assign enc_rm_coded_o.tail = '0;
  assign enc_busy_o = (cc_state_q != CC_IDLE);

endmodule
