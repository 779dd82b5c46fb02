// Copy of the channel LLRs of a code block from the LLR input buffer into the APP memory.
module kfec_ldpc_chan
  import kfec_pkg::*;
  import kfec_ldpc_pkg::*;
#(
    parameter int unsigned MAX_Z = LDPC_Z_MAX
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      ctrl_chan_start_i,        // pulse
    input  logic                                      ctrl_chan_half_i,
    input  logic [    LDPC_Z_W-1:0]                   ctrl_chan_z_i,            // held
    input  logic [   LDPC_NB_W-1:0]                   ctrl_chan_nb_i,
    input  logic [       MAX_Z-1:0]                   ctrl_chan_lane_mask_i,
    output logic                                      chan_ctrl_done_o,         // pulse
    // LLR input buffer, data two cycles after the read
    output logic                                      dec_llr_rd_en_o,
    output logic                                      dec_llr_rd_half_o,
    output logic [             1:0][LLR_OFFSET_W-1:0] dec_llr_rd_sys_offset_o,
    output logic [LLR_OFFSET_W-1:0]                   dec_llr_rd_par_offset_o,
    input  logic [   LLR_BANKS-1:0][       LLR_W-1:0] llr_dec_rd_sys_data_i,
    // Only the parity-1 field holds LDPC values.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [   LLR_BANKS-1:0][     2*LLR_W-1:0] llr_dec_rd_par_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // APP column writes
    output logic                                      chan_cnu_wr_en_o,
    output logic [   LDPC_NB_W-1:0]                   chan_cnu_wr_column_o,
    output logic [       MAX_Z-1:0][  LDPC_APP_W-1:0] chan_cnu_wr_data_o
);

  localparam int unsigned READ_LATENCY = 2;
  localparam int unsigned BANKS = LDPC_CHAN_PER_CYCLE;
  localparam int unsigned BANK_BIT_W = $clog2(BANKS);

  typedef struct packed {
    logic [LDPC_NB_W-1:0]          column;
    logic [LDPC_CHAN_OFFSET_W-1:0] chunk;        // eight rows of the column
    logic                          column_last;
    logic                          block_last;
  } chan_read_t;

  // READ ISSUE
  logic                                                active_q;
  logic       [      LLR_OFFSET_W-1:0]                 offset_q;
  logic       [         LDPC_NB_W-1:0]                 column_q;
  logic       [LDPC_CHAN_OFFSET_W-1:0]                 chunk_q;
  logic       [LDPC_CHAN_OFFSET_W-1:0]                 chunk_last;
  chan_read_t                                          issue_read;

  // RETURN
  logic       [      READ_LATENCY-1:0]                 return_valid_q;
  chan_read_t [      READ_LATENCY-1:0]                 return_read_q;
  chan_read_t                                          data_read;
  logic                                                data_valid;
  logic       [             BANKS-1:0][LDPC_APP_W-1:0] chunk_value;
  logic       [             MAX_Z-1:0][LDPC_APP_W-1:0] word_q;
  logic       [             MAX_Z-1:0][LDPC_APP_W-1:0] word;

  // READ ISSUE
  // Offsets c ceil(Z/8) + j follow each other, so one counter walks the whole block.
  assign chunk_last = LDPC_CHAN_OFFSET_W'((ctrl_chan_z_i + LDPC_Z_W'(BANKS - 1)) >> BANK_BIT_W)
      - LDPC_CHAN_OFFSET_W'(1);

  always_comb begin
    issue_read.column = column_q;
    issue_read.chunk = chunk_q;
    issue_read.column_last = (chunk_q == chunk_last);
    issue_read.block_last = (chunk_q == chunk_last) && (column_q == ctrl_chan_nb_i - LDPC_NB_W'(1));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      offset_q <= '0;
      column_q <= '0;
      chunk_q  <= '0;
    end else if (ctrl_chan_start_i) begin
      active_q <= 1'b1;
      offset_q <= '0;
      column_q <= '0;
      chunk_q  <= '0;
    end else if (active_q) begin
      active_q <= !issue_read.block_last;
      offset_q <= offset_q + LLR_OFFSET_W'(1);
      if (issue_read.column_last) begin
        column_q <= column_q + LDPC_NB_W'(1);
        chunk_q  <= '0;
      end else begin
        chunk_q <= chunk_q + LDPC_CHAN_OFFSET_W'(1);
      end
    end
  end

  assign dec_llr_rd_en_o            = active_q;
  assign dec_llr_rd_half_o          = ctrl_chan_half_i;
  assign dec_llr_rd_sys_offset_o[0] = offset_q;
  assign dec_llr_rd_sys_offset_o[1] = offset_q;
  assign dec_llr_rd_par_offset_o    = offset_q;

  // RETURN TRACKING
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_valid_q <= '0;
    end else begin
      return_valid_q <= {return_valid_q[READ_LATENCY-2:0], active_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (active_q || (|return_valid_q)) begin
      return_read_q <= {return_read_q[READ_LATENCY-2:0], issue_read};
    end
  end

  assign data_valid = return_valid_q[READ_LATENCY-1];
  assign data_read  = return_read_q[READ_LATENCY-1];

  // COLUMN WORD
  // Banks 0 to 3 are the systematic banks and banks 4 to 7 the parity-1 fields, for rows
  // 8 j to 8 j + 7 of the column. Lanes at or above Z are written as zero.
  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      logic [LLR_W-1:0] llr;
      if (b < LLR_BANKS) begin
        llr = llr_dec_rd_sys_data_i[b%LLR_BANKS];
      end else begin
        llr = llr_dec_rd_par_data_i[b%LLR_BANKS][LLR_W-1:0];
      end
      chunk_value[b] = LDPC_APP_W'($signed(llr));
    end
    for (int unsigned r = 0; r < MAX_Z; r++) begin
      if (!ctrl_chan_lane_mask_i[r]) begin
        word[r] = '0;
      end else if (LDPC_CHAN_OFFSET_W'(r >> BANK_BIT_W) == data_read.chunk) begin
        word[r] = chunk_value[r%BANKS];
      end else begin
        word[r] = word_q[r];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_valid) begin
      word_q <= word;
    end
  end

  assign chan_cnu_wr_en_o     = data_valid && data_read.column_last;
  assign chan_cnu_wr_column_o = data_read.column;
  assign chan_cnu_wr_data_o   = word;
  assign chan_ctrl_done_o     = data_valid && data_read.block_last;

endmodule
