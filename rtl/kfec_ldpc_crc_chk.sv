// Early-termination CRC check of an LDPC decision copy, eight bits per cycle.
module kfec_ldpc_crc_chk
  import kfec_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 ctrl_crc_start_i,      // pulse
    input  logic                 ctrl_crc_clear_i,      // abandon the running check
    input  logic                 ctrl_crc_copy_i,       // sampled with the start
    input  logic [      K_W-1:0] ctrl_crc_k_i,          // held for the block
    input  logic [      F_W-1:0] ctrl_crc_filler_i,
    input  logic [    CRC_W-1:0] ctrl_crc_poly_i,
    // hard-decision reads, latency 3, never in a cycle with an output read
    input  logic                 out_dec_hd_rd_en_i,
    output logic                 crc_mem_hd_rd_en_o,
    output logic                 crc_mem_hd_rd_copy_o,
    output logic [HD_ADDR_W-1:0] crc_mem_hd_rd_addr_o,
    input  logic [HD_WORD_W-1:0] mem_crc_hd_rd_data_i,
    // result
    output logic                 crc_ctrl_busy_o,
    output logic                 crc_ctrl_done_o,       // pulse
    output logic                 crc_ctrl_pass_o        // with the done pulse
);

  localparam int unsigned READ_LATENCY = 3;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned BYTE_ADDR_W = HD_ADDR_W + 1;
  localparam int unsigned BIT_W = 3;
  localparam int unsigned WORD_BIT_W = $clog2(HD_WORD_W);

  // READ ISSUE
  logic                                   issue_active_q;
  logic                                   issue_rest_q;  // a word was issued in the last cycle
  logic                                   issue_copy_q;
  logic [   HD_ADDR_W-1:0]                issue_word_q;
  logic [   HD_ADDR_W-1:0]                issue_last_word;
  logic                                   issue_en;

  // RETURN
  logic [READ_LATENCY-1:0]                return_valid_q;
  logic [READ_LATENCY-1:0][HD_ADDR_W-1:0] return_word_q;
  logic                                   feed_high_q;  // high byte of the returned word next
  logic [   HD_ADDR_W-1:0]                feed_word_q;
  logic [ BYTE_ADDR_W-1:0]                feed_byte;
  logic [ BYTE_ADDR_W-1:0]                first_byte;
  logic [ BYTE_ADDR_W-1:0]                end_byte;
  logic [      BYTE_W-1:0]                feed_raw;
  logic [       BIT_W-1:0]                feed_skip;
  logic                                   feed_cycle;
  logic                                   feed_valid;
  logic                                   feed_last;
  logic [      BYTE_W-1:0]                feed_data;
  logic [             3:0]                feed_count;
  logic                                   crc_started_q;
  logic                                   crc_closing_q;
  logic                                   done_q;
  logic                                   pass_q;
  // Only the zero flag of the CRC register is needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [       CRC_W-1:0]                crc_value;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   crc_zero;

  // READ ISSUE
  assign issue_last_word = HD_ADDR_W'((ctrl_crc_k_i - K_W'(1)) >> WORD_BIT_W);
  assign issue_en = issue_active_q && !issue_rest_q && !out_dec_hd_rd_en_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_active_q <= 1'b0;
      issue_rest_q   <= 1'b0;
      issue_copy_q   <= 1'b0;
      issue_word_q   <= '0;
    end else if (ctrl_crc_clear_i) begin
      issue_active_q <= 1'b0;
      issue_rest_q   <= 1'b0;
    end else if (ctrl_crc_start_i) begin
      issue_active_q <= 1'b1;
      issue_rest_q   <= 1'b0;
      issue_copy_q   <= ctrl_crc_copy_i;
      issue_word_q   <= HD_ADDR_W'(ctrl_crc_filler_i >> WORD_BIT_W);
    end else if (issue_active_q) begin
      issue_rest_q <= issue_en;
      if (issue_en) begin
        issue_active_q <= (issue_word_q != issue_last_word);
        issue_word_q   <= issue_word_q + HD_ADDR_W'(1);
      end
    end
  end

  assign crc_mem_hd_rd_en_o   = issue_en;
  assign crc_mem_hd_rd_copy_o = issue_copy_q;
  assign crc_mem_hd_rd_addr_o = issue_word_q;

  // RETURN TRACKING
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_valid_q <= '0;
      return_word_q  <= '0;
    end else if (ctrl_crc_clear_i) begin
      return_valid_q <= '0;
    end else begin
      return_valid_q <= {return_valid_q[READ_LATENCY-2:0], issue_en};
      return_word_q  <= {return_word_q[READ_LATENCY-2:0], issue_word_q};
    end
  end

  // BYTE FEED
  // A returned word is fed as its low byte, then its high byte in the next cycle, while
  // the read data stays registered; words are issued at least two cycles apart.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      feed_high_q <= 1'b0;
      feed_word_q <= '0;
    end else if (ctrl_crc_clear_i) begin
      feed_high_q <= 1'b0;
    end else begin
      feed_high_q <= return_valid_q[READ_LATENCY-1];
      if (return_valid_q[READ_LATENCY-1]) begin
        feed_word_q <= return_word_q[READ_LATENCY-1];
      end
    end
  end

  assign feed_cycle = return_valid_q[READ_LATENCY-1] || feed_high_q;
  assign feed_byte = feed_high_q ? {feed_word_q, 1'b1} : {return_word_q[READ_LATENCY-1], 1'b0};
  assign feed_raw   = feed_high_q ? mem_crc_hd_rd_data_i[HD_WORD_W-1:BYTE_W]
      : mem_crc_hd_rd_data_i[BYTE_W-1:0];
  assign first_byte = BYTE_ADDR_W'(ctrl_crc_filler_i >> BIT_W);
  assign end_byte = BYTE_ADDR_W'((ctrl_crc_k_i + K_W'(BYTE_W - 1)) >> BIT_W);
  assign feed_skip = ctrl_crc_filler_i[BIT_W-1:0];
  assign feed_valid = feed_cycle && (feed_byte >= first_byte) && (feed_byte < end_byte);
  assign feed_last = feed_valid && (feed_byte == end_byte - BYTE_ADDR_W'(1));

  // The first byte loses its filler bits and the last byte holds K mod 8 bits when K is
  // not a whole number of bytes.
  always_comb begin
    if (feed_byte == first_byte) begin
      feed_data  = feed_raw >> feed_skip;
      feed_count = 4'(BYTE_W) - 4'(feed_skip);
    end else if ((feed_byte == end_byte - BYTE_ADDR_W'(1)) && (ctrl_crc_k_i[BIT_W-1:0] != '0)) begin
      feed_data  = feed_raw;
      feed_count = 4'(ctrl_crc_k_i[BIT_W-1:0]);
    end else begin
      feed_data  = feed_raw;
      feed_count = 4'(BYTE_W);
    end
  end

  kfec_crc u_crc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_i      (feed_valid && !crc_started_q),
      .poly_i      (ctrl_crc_poly_i),
      .len_i       (CRC_LEN_W'(CB_CRC_LEN)),
      .data_valid_i(feed_valid),
      .data_i      (feed_data),
      .data_count_i(feed_count),
      .crc_o       (crc_value),
      .zero_o      (crc_zero)
  );

  // RESULT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_started_q <= 1'b0;
      crc_closing_q <= 1'b0;
      done_q        <= 1'b0;
      pass_q        <= 1'b0;
    end else if (ctrl_crc_clear_i || ctrl_crc_start_i) begin
      crc_started_q <= 1'b0;
      crc_closing_q <= 1'b0;
      done_q        <= 1'b0;
      pass_q        <= 1'b0;
    end else begin
      if (feed_valid) begin
        crc_started_q <= 1'b1;
      end
      crc_closing_q <= feed_last;
      done_q        <= crc_closing_q;
      if (crc_closing_q) begin
        pass_q <= crc_zero;
      end
    end
  end

  assign crc_ctrl_busy_o = issue_active_q || (|return_valid_q) || feed_high_q || crc_closing_q;
  assign crc_ctrl_done_o = done_q;
  assign crc_ctrl_pass_o = pass_q;

endmodule
