// Shared types, sizes and records of the Kupang-FEC block.
package kfec_pkg;

  // SIZES
  localparam int unsigned K_MAX = 6144;
  localparam int unsigned K_MIN = 40;
  localparam int unsigned E_MAX = 24576;
  localparam int unsigned CC_K_MAX = 512;
  localparam int unsigned CC_K_MIN = 16;
  localparam int unsigned C_MAX = 16;
  localparam int unsigned F_MAX = 63;
  localparam int unsigned ITER_MAX = 8;
  localparam int unsigned WINDOW = 32;
  localparam int unsigned TAIL_LLRS = 12;
  localparam int unsigned COLS_MAX = 32;
  localparam int unsigned NUM_QUEUES = 4;
  localparam int unsigned NUM_TAGS = 4;
  localparam int unsigned RING_MAX = 256;
  localparam int unsigned CB_CRC_LEN = 24;
  localparam logic [23:0] CRC24B_POLY = 24'h800063;

  // WIDTHS
  localparam int unsigned K_W = 13;  // up to K_MAX + 4
  localparam int unsigned M_W = 12;  // half a block, up to K_MAX / 2
  localparam int unsigned E_W = 15;
  localparam int unsigned A_W = 17;  // up to C_MAX * K_MAX
  localparam int unsigned C_W = 5;
  localparam int unsigned F_W = 6;
  localparam int unsigned ITER_W = 4;
  localparam int unsigned HALF_ITER_W = 5;  // per code block, 1 to 16
  localparam int unsigned COLS_W = 6;
  localparam int unsigned RV_W = 2;
  localparam int unsigned CRC_W = 24;
  localparam int unsigned CRC_LEN_W = 5;
  localparam int unsigned TAG_W = 2;
  localparam int unsigned QUEUE_W = 2;
  localparam int unsigned SQ_INDEX_W = 8;
  localparam int unsigned SW_TAG_W = 32;
  localparam int unsigned ADDR_W = 64;
  localparam int unsigned LLR_W = 6;
  localparam int unsigned EXT_W = 8;
  localparam int unsigned METRIC_W = 10;
  localparam int unsigned DMA_LEN_W = 20;
  localparam int unsigned HD_WORD_W = 16;  // hard-decision read word
  localparam int unsigned HD_ADDR_W = 9;  // K_MAX / HD_WORD_W words

  // LLR INPUT BUFFER BANKS
  // Bank {h, b} of a half holds local position i = addr - h M of segment half h with
  // i mod 2 = b, at offset i >> 1; bank index 2 h + b.
  localparam int unsigned LLR_BANKS = 4;
  localparam int unsigned LLR_OFFSET_W = M_W - 1;  // up to K_MAX / 4
  localparam int unsigned TAIL_INDEX_W = $clog2(TAIL_LLRS);
  localparam int unsigned LLR_TAIL_PORTS = 2;  // tail writes per cycle

  // LLR INPUT BUFFER, LOADER PORT
  // The loader reaches one half at a time, every bank at once. Read data follows its
  // enable by two cycles.
  typedef struct packed {
    logic                                        half;
    logic [LLR_BANKS-1:0]                        sys_wr_en;
    logic [LLR_BANKS-1:0][LLR_OFFSET_W-1:0]      sys_wr_offset;
    logic [LLR_BANKS-1:0][LLR_W-1:0]             sys_wr_data;
    logic [LLR_BANKS-1:0]                        sys_rd_en;
    logic [LLR_BANKS-1:0][LLR_OFFSET_W-1:0]      sys_rd_offset;
    logic [LLR_BANKS-1:0]                        par_wr_en;
    logic [LLR_BANKS-1:0][LLR_OFFSET_W-1:0]      par_wr_offset;
    logic [LLR_BANKS-1:0][2*LLR_W-1:0]           par_wr_data;    // {parity 2, parity 1}
    logic [LLR_BANKS-1:0][1:0]                   par_wr_mask;
    logic [LLR_BANKS-1:0]                        par_rd_en;
    logic [LLR_BANKS-1:0][LLR_OFFSET_W-1:0]      par_rd_offset;
    logic [LLR_TAIL_PORTS-1:0]                   tail_wr_en;
    logic [LLR_TAIL_PORTS-1:0][TAIL_INDEX_W-1:0] tail_wr_index;
    logic [LLR_TAIL_PORTS-1:0][LLR_W-1:0]        tail_wr_data;
  } kfec_llr_req_t;

  typedef struct packed {
    logic [1:0]                        free;         // per half, not held by a decoder
    logic [LLR_BANKS-1:0][LLR_W-1:0]   sys_rd_data;
    logic [LLR_BANKS-1:0][2*LLR_W-1:0] par_rd_data;
    logic [TAIL_LLRS-1:0][LLR_W-1:0]   tail;         // of the loader's half
  } kfec_llr_rsp_t;

  // REGISTER FIELDS
  localparam int unsigned RING_LOG2_W = 4;
  localparam int unsigned IN_FLIGHT_W = 3;
  localparam int unsigned DROPPED_W = 8;
  localparam int unsigned ERR_KIND_W = 3;
  localparam int unsigned IRQ_W = 2 * NUM_QUEUES;
  localparam int unsigned COAL_COUNT_W = 8;
  localparam int unsigned COAL_TIMER_W = 24;

  // AXI
  localparam int unsigned AXI_ADDR_W = 64;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 2;
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned AXIL_STRB_W = AXIL_DATA_W / 8;
  localparam int unsigned BURST_MAX = 16;
  localparam int unsigned BURSTS_IN_FLIGHT = 8;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // DMA CLIENTS (each is also its fixed AXI ID)
  localparam int unsigned NUM_RD_CLIENTS = 4;
  localparam int unsigned NUM_WR_CLIENTS = 4;
  localparam int unsigned RD_CLIENT_DESC = 0;
  localparam int unsigned RD_CLIENT_LLR = 1;
  localparam int unsigned RD_CLIENT_HARQ = 2;
  localparam int unsigned RD_CLIENT_TB = 3;
  localparam int unsigned WR_CLIENT_HARQ = 0;
  localparam int unsigned WR_CLIENT_HARD = 1;
  localparam int unsigned WR_CLIENT_CODED = 2;
  localparam int unsigned WR_CLIENT_CQE = 3;

  // ENUMERATIONS
  // Encode opcodes have bit 0 set.
  typedef enum logic [2:0] {
    OP_TURBO_DEC = 3'd0,
    OP_TURBO_ENC = 3'd1,
    OP_CC_DEC    = 3'd2,
    OP_CC_ENC    = 3'd3,
    OP_LDPC_DEC  = 3'd4
  } kfec_opcode_e;

  localparam int unsigned OPCODE_W = $bits(kfec_opcode_e);

  typedef enum logic [2:0] {
    STATUS_OK         = 3'd0,
    STATUS_CRC_FAIL   = 3'd1,
    STATUS_DESC_ERROR = 3'd2,
    STATUS_BUS_ERROR  = 3'd3,
    STATUS_ABORTED    = 3'd4
  } kfec_status_e;

  typedef enum logic [1:0] {
    ET_OFF  = 2'd0,
    ET_CRC  = 2'd1,
    ET_HARD = 2'd2
  } kfec_et_mode_e;

  typedef enum logic [1:0] {
    CRC_SEL_NONE = 2'd0,  // no early-termination CRC on this block
    CRC_SEL_CB   = 2'd1,  // CRC24B of the code block
    CRC_SEL_TB   = 2'd2   // 24-bit TB CRC of a single-block TB
  } kfec_crc_sel_e;

  typedef enum logic [1:0] {
    LLR_SEL_SYS  = 2'd0,  // systematic memory, one LLR per position
    LLR_SEL_PAR  = 2'd1,  // parity memory, {parity 2, parity 1} per position
    LLR_SEL_TAIL = 2'd2   // twelve tail LLRs, offset 0 to 11
  } kfec_llr_sel_e;

  typedef enum logic [1:0] {
    QUEUE_IDLE     = 2'd0,
    QUEUE_ENABLED  = 2'd1,
    QUEUE_DRAINING = 2'd2,
    QUEUE_ERROR    = 2'd3
  } kfec_queue_state_e;

  // DESCRIPTOR, 64 BYTES IN MEMORY
  // Declared from the highest byte down, so that byte i of the descriptor is bits
  // [8*i+7:8*i] when the eight beats are concatenated with beat 0 lowest.
  typedef struct packed {
    logic [63:0] harq_addr;    // bytes 56-63
    logic [63:0] output_addr;  // bytes 48-55
    logic [63:0] input_addr;   // bytes 40-47
    logic [7:0]  reserved_39;
    logic [7:0]  cols;         // byte 38
    logic [7:0]  rv;           // byte 37
    logic [7:0]  e_switch;     // byte 36
    logic [15:0] e1;           // bytes 34-35
    logic [15:0] e0;           // bytes 32-33
    logic [15:0] f2_minus;     // bytes 30-31
    logic [15:0] f1_minus;     // bytes 28-29
    logic [15:0] f2_plus;      // bytes 26-27
    logic [15:0] f1_plus;      // bytes 24-25; bytes 24-31 are the code-table address of opcode 4
    logic [15:0] k_minus;      // bytes 22-23
    logic [15:0] k_plus;       // bytes 20-21
    logic [7:0]  reserved_19;
    logic [7:0]  filler;       // byte 18
    logic [7:0]  c_minus;      // byte 17
    logic [7:0]  c;            // byte 16
    logic [7:0]  tb_crc_len;   // byte 15
    logic [23:0] tb_crc_poly;  // bytes 12-14
    logic [31:0] tb_size;      // bytes 8-11
    logic [31:0] sw_tag;       // bytes 4-7
    logic [7:0]  reserved_3;
    logic [7:0]  max_iter;     // byte 2
    logic [7:0]  flags;        // byte 1
    logic [7:0]  opcode;       // byte 0
  } kfec_desc_t;

  localparam int unsigned DESC_BYTES = 64;
  localparam int unsigned FLAG_COMBINE = 0;
  localparam int unsigned FLAG_ET_LSB = 1;  // flags[2:1]
  localparam int unsigned FLAG_LOGMAP = 3;  // turbo decode only
  localparam int unsigned FLAG_TABLE_LSB = 4;  // flags[5:4], turbo decode only

  // LOG-MAP CORRECTION TABLE
  // A table register holds entry i at bits 3i+2:3i and the index shift at bits 25:24,
  // which is the packed layout of kfec_logmap_table_t.
  localparam int unsigned LOGMAP_ENTRIES = 8;
  localparam int unsigned LOGMAP_ENTRY_W = 3;
  localparam int unsigned LOGMAP_SHIFT_W = 2;
  localparam int unsigned NUM_LOGMAP_TABLES = 4;
  localparam int unsigned LOGMAP_SEL_W = 2;

  typedef struct packed {
    logic [LOGMAP_SHIFT_W-1:0]                     shift;
    logic [LOGMAP_ENTRIES-1:0][LOGMAP_ENTRY_W-1:0] entry;
  } kfec_logmap_table_t;

  localparam int unsigned LOGMAP_TABLE_W = $bits(kfec_logmap_table_t);

  // Reset value of every table register, for channel LLRs at four times the true LLR. A
  // concatenation rather than a named pattern, which Icarus does not take in a package.
  localparam kfec_logmap_table_t LOGMAP_TABLE_RESET = {
    LOGMAP_SHIFT_W'(1), {3'd0, 3'd0, 3'd0, 3'd0, 3'd1, 3'd1, 3'd2, 3'd3}
  };

  // Decoding mode of a turbo block. The table is not used in max-log mode.
  typedef struct packed {
    logic               enable;
    kfec_logmap_table_t correction;
  } kfec_logmap_t;

  // LDPC CODES
  // The parity-check matrix is mb x nb circulants of size Z. Row r of block row i has its one
  // in column (r + shift) mod Z of the circulant's block column.
  localparam int unsigned LDPC_Z_MIN = 8;
  localparam int unsigned LDPC_Z_MAX = 96;
  localparam int unsigned LDPC_NB_MAX = 24;
  localparam int unsigned LDPC_MB_MIN = 4;
  localparam int unsigned LDPC_MB_MAX = 12;
  localparam int unsigned LDPC_KB_MAX = 20;
  localparam int unsigned LDPC_CIRC_MAX = 96;
  localparam int unsigned LDPC_WEIGHT_MIN = 2;  // circulants per block row
  localparam int unsigned LDPC_WEIGHT_MAX = 20;
  localparam int unsigned LDPC_N_MAX = LDPC_NB_MAX * LDPC_Z_MAX;
  localparam int unsigned LDPC_K_MAX = LDPC_KB_MAX * LDPC_Z_MAX;
  localparam int unsigned LDPC_NUM_TABLES = 2;  // table buffers, ping-pong by job

  localparam int unsigned LDPC_Z_W = 7;
  localparam int unsigned LDPC_NB_W = 5;
  localparam int unsigned LDPC_MB_W = 4;
  localparam int unsigned LDPC_CIRC_W = 7;  // circulant count and index
  localparam int unsigned LDPC_WEIGHT_W = 5;
  localparam int unsigned LDPC_N_W = 12;
  localparam int unsigned LDPC_TABLE_W = $clog2(LDPC_NUM_TABLES);

  // Soft values of the decoder: posterior (APP) and check-message magnitude
  localparam int unsigned LDPC_APP_W = 8;
  localparam int unsigned LDPC_MAG_W = 5;

  // Codeword position p = column Z + r sits in LLR buffer bank r mod 8 at offset
  // column ceil(Z/8) + (r >> 3). Banks 0 to 3 are the systematic banks, banks 4 to 7 the
  // parity-1 field of the parity banks.
  localparam int unsigned LDPC_LLR_BANKS = 8;

  // Code table in memory: a 16-byte header, then one 16-bit entry per circulant in
  // processing order, block row by block row.
  localparam int unsigned LDPC_HDR_BYTES = 16;
  localparam int unsigned LDPC_ENTRY_BYTES = 2;
  localparam int unsigned LDPC_TABLE_BYTES_MAX = LDPC_HDR_BYTES + LDPC_ENTRY_BYTES * LDPC_CIRC_MAX;

  typedef struct packed {
    logic [3:0][15:0] k0;          // bytes 8-15, k0 of redundancy version i at bytes 8+2i
    logic [31:0]      reserved_4;
    logic [7:0]       circulants;  // byte 3
    logic [7:0]       mb;          // byte 2
    logic [7:0]       nb;          // byte 1
    logic [7:0]       z;           // byte 0
  } kfec_ldpc_hdr_mem_t;

  typedef struct packed {
    logic       last;         // bit 15, last circulant of its block row
    logic [1:0] reserved_13;
    logic [4:0] column;       // bits 12:8
    logic       reserved_7;
    logic [6:0] shift;        // bits 6:0
  } kfec_ldpc_entry_mem_t;

  typedef struct packed {
    logic                 last;
    logic [LDPC_NB_W-1:0] column;
    logic [LDPC_Z_W-1:0]  shift;
  } kfec_ldpc_entry_t;

  typedef struct packed {
    logic [LDPC_Z_W-1:0]    z;
    logic [LDPC_NB_W-1:0]   nb;
    logic [LDPC_MB_W-1:0]   mb;
    logic [LDPC_CIRC_W-1:0] circulants;
  } kfec_ldpc_code_t;

  // LDPC part of a job, from the checked header
  typedef struct packed {
    logic [LDPC_TABLE_W-1:0] table_index;
    kfec_ldpc_code_t         code;
    logic [LDPC_N_W-1:0]     k0;           // of the job's redundancy version
  } kfec_ldpc_job_t;

  // COMPLETION ENTRY, 16 BYTES IN MEMORY
  typedef struct packed {
    logic [31:0] reserved_12;
    logic [7:0]  cb_count;     // byte 11
    logic [7:0]  cb_crc_fail;  // byte 10
    logic [15:0] half_iters;   // bytes 8-9
    logic [7:0]  flags;        // byte 7
    logic [7:0]  status;       // byte 6
    logic [15:0] sq_index;     // bytes 4-5
    logic [31:0] sw_tag;       // bytes 0-3
  } kfec_cqe_t;

  localparam int unsigned CQE_BYTES = 16;
  localparam int unsigned CQE_FLAG_PHASE = 0;
  localparam int unsigned CQE_FLAG_TB_CRC_CHECKED = 1;
  localparam int unsigned CQE_FLAG_TB_CRC_PASS = 2;

  // DISPATCH, FROM THE QUEUES TO DESCRIPTOR FETCH
  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic [QUEUE_W-1:0]    queue_id;
    logic [SQ_INDEX_W-1:0] sq_index;
    logic [ADDR_W-1:0]     desc_addr;
  } kfec_dispatch_t;

  // JOB RECORD, A VALIDATED DESCRIPTOR
  typedef struct packed {
    logic [TAG_W-1:0]     tag;
    logic [QUEUE_W-1:0]   queue_id;
    kfec_opcode_e         opcode;
    logic                 combine;
    kfec_et_mode_e        et_mode;
    kfec_logmap_t         logmap;       // copied from its table register at descriptor read
    logic [ITER_W-1:0]    max_iter;     // 1 to 8
    logic [A_W-1:0]       tb_size;      // A
    logic [CRC_W-1:0]     tb_crc_poly;
    logic [CRC_LEN_W-1:0] tb_crc_len;   // 0 to 24
    logic [C_W-1:0]       c;            // 1 to 16
    logic [C_W-1:0]       c_minus;
    logic [F_W-1:0]       filler;
    logic [K_W-1:0]       k_plus;
    logic [K_W-1:0]       k_minus;
    logic [K_W-1:0]       f1_plus;
    logic [K_W-1:0]       f2_plus;
    logic [K_W-1:0]       f1_minus;
    logic [K_W-1:0]       f2_minus;
    logic [E_W-1:0]       e0;
    logic [E_W-1:0]       e1;
    logic [C_W-1:0]       e_switch;     // clamped to C
    logic [RV_W-1:0]      rv;
    logic [COLS_W-1:0]    cols;         // 1 to 32
    logic [ADDR_W-1:0]    input_addr;
    logic [ADDR_W-1:0]    output_addr;
    logic [ADDR_W-1:0]    harq_addr;
    kfec_ldpc_job_t       ldpc;         // LDPC decode only; k_plus holds kb Z
  } kfec_job_t;

  // FETCH OUTCOME, ONE PER DISPATCHED JOB
  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic [SW_TAG_W-1:0] sw_tag;
    kfec_status_e        status;  // OK (job sent to a path), DESC_ERROR or BUS_ERROR
  } kfec_fetch_result_t;

  // JOB RESULT, FROM THE LAST STAGE OF A PATH
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    kfec_status_e     status;          // OK or CRC_FAIL; overridden for killed jobs
    logic             tb_crc_checked;
    logic             tb_crc_pass;
    logic [7:0]       cb_crc_fail;
    logic [15:0]      half_iters;
    logic [7:0]       cb_count;
  } kfec_result_t;

  // CODE-BLOCK RECORD, LOADER TO DECODER, WITH THE LLR BUFFER HALF IT OWNS
  typedef struct packed {
    logic [TAG_W-1:0]        tag;
    logic                    half;
    logic                    conv;        // convolutional block, for the Viterbi decoder
    logic                    ldpc;        // LDPC block, for the LDPC decoder
    logic [K_W-1:0]          k;
    logic [K_W-1:0]          f1;
    logic [K_W-1:0]          f2;
    logic [F_W-1:0]          filler;      // filler bits at the start of this block
    kfec_crc_sel_e           crc_sel;
    logic [CRC_W-1:0]        crc_poly;    // polynomial of the selected CRC
    kfec_et_mode_e           et_mode;
    kfec_logmap_t            logmap;
    logic [ITER_W-1:0]       max_iter;
    logic [C_W-1:0]          cb_index;
    logic                    first;
    logic                    last;
    kfec_ldpc_code_t         ldpc_code;
    logic [LDPC_TABLE_W-1:0] ldpc_table;
  } kfec_cb_t;

  // DECODED BLOCK, DECODER TO OUTPUT, WITH THE HARD-DECISION COPY IT HOLDS
  typedef struct packed {
    logic [TAG_W-1:0]       tag;
    logic                   copy;
    logic [K_W-1:0]         k;
    logic [F_W-1:0]         filler;
    kfec_crc_sel_e          crc_sel;
    logic                   et_crc_pass;  // the early-termination CRC passed on this copy
    logic [HALF_ITER_W-1:0] half_iters;
    logic [C_W-1:0]         cb_index;
    logic                   first;
    logic                   last;
  } kfec_dec_out_t;

  // DMA CLIENT RECORDS
  typedef struct packed {
    logic [TAG_W-1:0]     tag;
    logic [ADDR_W-1:0]    addr;  // any byte address
    logic [DMA_LEN_W-1:0] len;   // bytes, at least 1
  } kfec_dma_req_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;  // bytes of the request in order, byte 0 in bits 7:0
    logic                  last;
    logic                  err;   // set on the last beat when any beat of the request failed
  } kfec_dma_rd_beat_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
  } kfec_dma_wr_beat_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic             err;
  } kfec_dma_wr_done_t;

  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [1:0]        client;  // read or write client index, which is also the AXI ID
    logic [ADDR_W-1:0] addr;    // address of the failing burst
  } kfec_dma_error_t;

endpackage
