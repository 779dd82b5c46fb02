// Types and sizes shared by the units of the receive path.
package kfec_rx_pkg;

  import kfec_pkg::*;

  // STAGING RAM
  localparam int unsigned STAGE_LLRS = AXI_DATA_W / 8;  // LLRs per word, one read beat
  localparam int unsigned STAGE_W = STAGE_LLRS * LLR_W;
  localparam int unsigned STAGE_BANKS = 2;  // by channel row plus column, mod 2

  // SUB-BLOCK INTERLEAVER
  localparam int unsigned SUB_COLS = 32;
  localparam int unsigned SUB_COL_W = 5;
  localparam int unsigned SUB_ROW_W = 8;  // ceil((K_MAX + 4) / 32) rows
  localparam int unsigned NULL_LIMIT_W = 7;  // dummy plus filler positions, below 95

  // HARQ REGION
  localparam int unsigned HARQ_LEN_W = K_W + 2;  // bytes, up to 3 K_MAX + 16
  localparam int unsigned HARQ_BEATS_W = HARQ_LEN_W - 3;
  localparam int unsigned EMPTY_K = 40;  // code block handed out for a dropped job
  localparam int unsigned EMPTY_F1 = 3;
  localparam int unsigned EMPTY_F2 = 10;

  // OUTPUT
  localparam int unsigned OUT_BEATS_W = A_W - 5;  // write beats of a transport block

  // JOB INFORMATION, LOADER TO OUTPUT
  typedef struct packed {
    logic [TAG_W-1:0]     tag;
    logic                 conv;         // convolutional job, decoded by the Viterbi decoder
    logic                 ldpc;         // LDPC job, decoded by the LDPC decoder
    logic [A_W-1:0]       tb_size;
    logic [CRC_W-1:0]     tb_crc_poly;
    logic [CRC_LEN_W-1:0] tb_crc_len;
    logic [C_W-1:0]       c;
    logic [ADDR_W-1:0]    output_addr;
  } kfec_rx_job_info_t;

  // LDPC CODEWORD
  // Position p = column Z + row lies in buffer bank row mod 8 at offset column W + (row >> 3),
  // W = ceil(Z/8). Units step through positions with counters, base holding column W.
  localparam int unsigned LDPC_W_W = LDPC_Z_W - 3;  // W, up to 12
  localparam int unsigned LDPC_BANK_W = $clog2(LDPC_LLR_BANKS);

  typedef struct packed {
    logic [LDPC_Z_W-1:0]  z;
    logic [LDPC_NB_W-1:0] nb;
    logic [LDPC_N_W-1:0]  n;   // nb Z
    logic [LDPC_N_W-1:0]  k0;  // of the block's redundancy version
  } kfec_rx_ldpc_t;

  typedef struct packed {
    logic [LDPC_NB_W-1:0]    column;
    logic [LDPC_Z_W-1:0]     row;
    logic [LLR_OFFSET_W-1:0] base;    // column W
  } kfec_ldpc_pos_t;

  function automatic logic [LDPC_W_W-1:0] ldpc_width(logic [LDPC_Z_W-1:0] z);
    return LDPC_W_W'(((LDPC_Z_W + 1)'(z) + (LDPC_Z_W + 1)'(7)) >> 3);
  endfunction

  // The next position in codeword order, without the wrap at the codeword end.
  function automatic kfec_ldpc_pos_t ldpc_pos_next(kfec_ldpc_pos_t pos, logic [LDPC_Z_W-1:0] z,
                                                   logic [LDPC_W_W-1:0] width);
    kfec_ldpc_pos_t next;
    next = pos;
    if (pos.row == z - LDPC_Z_W'(1)) begin
      next.column = pos.column + LDPC_NB_W'(1);
      next.row    = '0;
      next.base   = pos.base + LLR_OFFSET_W'(width);
    end else begin
      next.row = pos.row + LDPC_Z_W'(1);
    end
    return next;
  endfunction

  function automatic logic [LLR_OFFSET_W-1:0] ldpc_offset(logic [LLR_OFFSET_W-1:0] base,
                                                          logic [LDPC_Z_W-1:0] row);
    return base + LLR_OFFSET_W'(row >> LDPC_BANK_W);
  endfunction

  // CODE BLOCK, LOADER SEQUENCER TO ITS UNITS
  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic              half;
    logic              conv;       // convolutional block
    logic              ldpc;       // LDPC block
    logic [K_W-1:0]    k;
    logic [F_W-1:0]    filler;     // filler bits of this block
    logic [E_W-1:0]    e;
    logic [RV_W-1:0]   rv;
    logic [COLS_W-1:0] cols;
    logic              combine;
    logic [ADDR_W-1:0] harq_addr;  // start of the block's HARQ region
    kfec_rx_ldpc_t     code;       // LDPC block only
  } kfec_rx_block_t;

  // LLR GATHER COMMAND
  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [ADDR_W-1:0] addr;
    logic [E_W-1:0]    len;
    logic [COLS_W-1:0] cols;
    logic              skip;  // dropped job, nothing to read
  } kfec_rx_gather_t;

  // SOFT VALUES
  localparam logic [LLR_W-1:0] LLR_POS_MAX = LLR_W'(31);
  localparam logic [LLR_W-1:0] LLR_NEG_MAX = LLR_W'(-32);

  // A signed memory byte clamped to the soft-value range.
  function automatic logic [LLR_W-1:0] llr_from_byte(logic [7:0] value);
    if (!value[7] && (value[6:LLR_W-1] != '0)) begin
      return LLR_POS_MAX;
    end else if (value[7] && (value[6:LLR_W-1] != '1)) begin
      return LLR_NEG_MAX;
    end
    return value[LLR_W-1:0];
  endfunction

  function automatic logic [7:0] byte_from_llr(logic [LLR_W-1:0] value);
    return {{(8 - LLR_W) {value[LLR_W-1]}}, value};
  endfunction

  // Saturating sum of two soft values.
  function automatic logic [LLR_W-1:0] llr_add(logic [LLR_W-1:0] a, logic [LLR_W-1:0] b);
    logic [LLR_W:0] sum;
    sum = {a[LLR_W-1], a} + {b[LLR_W-1], b};
    if (sum[LLR_W] != sum[LLR_W-1]) begin
      return sum[LLR_W] ? LLR_NEG_MAX : LLR_POS_MAX;
    end
    return sum[LLR_W-1:0];
  endfunction

endpackage
