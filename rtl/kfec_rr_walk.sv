// Circular-buffer walk of one code block with saturating combine into the LLR buffer.
module kfec_rr_walk
  import kfec_pkg::*;
  import kfec_rx_pkg::*;
#(
    parameter  int unsigned MAX_E       = E_MAX,
    localparam int unsigned STAGE_DEPTH = (MAX_E + STAGE_LLRS - 1) / STAGE_LLRS,
    localparam int unsigned STAGE_AW    = $clog2(STAGE_DEPTH),
    localparam int unsigned WALK_LANES  = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic walk_start_i,
    // The walk uses the code-block fields of the record only.
    // verilator lint_off UNUSEDSIGNAL
    input kfec_rx_block_t block_i,  // held while the walk runs
    // verilator lint_on UNUSEDSIGNAL
    input logic drop_i,
    output logic walk_done_o,
    output logic walk_busy_o,
    // staging RAM read
    output logic walk_stage_rd_en_o,
    output logic [STAGE_AW-1:0] walk_stage_rd_addr_o,
    input logic [STAGE_W-1:0] stage_walk_rd_data_i,
    // LLR buffer, loader side
    output logic [LLR_BANKS-1:0] walk_llr_sys_rd_en_o,
    output logic [LLR_BANKS-1:0][LLR_OFFSET_W-1:0] walk_llr_sys_rd_offset_o,
    input logic [LLR_BANKS-1:0][LLR_W-1:0] llr_walk_sys_rd_data_i,
    output logic [LLR_BANKS-1:0] walk_llr_par_rd_en_o,
    output logic [LLR_BANKS-1:0][LLR_OFFSET_W-1:0] walk_llr_par_rd_offset_o,
    input logic [LLR_BANKS-1:0][2*LLR_W-1:0] llr_walk_par_rd_data_i,
    output logic [LLR_BANKS-1:0] walk_llr_sys_wr_en_o,
    output logic [LLR_BANKS-1:0][LLR_OFFSET_W-1:0] walk_llr_sys_wr_offset_o,
    output logic [LLR_BANKS-1:0][LLR_W-1:0] walk_llr_sys_wr_data_o,
    output logic [LLR_BANKS-1:0] walk_llr_par_wr_en_o,
    output logic [LLR_BANKS-1:0][LLR_OFFSET_W-1:0] walk_llr_par_wr_offset_o,
    output logic [LLR_BANKS-1:0][2*LLR_W-1:0] walk_llr_par_wr_data_o,
    output logic [LLR_BANKS-1:0][1:0] walk_llr_par_wr_mask_o,
    output logic [WALK_LANES-1:0] walk_llr_tail_wr_en_o,
    output logic [WALK_LANES-1:0][TAIL_INDEX_W-1:0] walk_llr_tail_wr_index_o,
    output logic [WALK_LANES-1:0][LLR_W-1:0] walk_llr_tail_wr_data_o,
    input logic [TAIL_LLRS-1:0][LLR_W-1:0] llr_walk_tail_i
);

  localparam int unsigned DIV_STEPS = E_W;
  localparam int unsigned DIV_COUNT_W = $clog2(DIV_STEPS + 1);
  localparam int unsigned BYTE_SEL_W = $clog2(STAGE_LLRS);
  localparam int unsigned BANK_W = $clog2(LLR_BANKS);

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_SETUP,
    WALK_DIVIDE,
    WALK_RUN,
    WALK_DONE
  } walk_state_e;

  typedef enum logic [1:0] {
    STREAM_SYS  = 2'd0,
    STREAM_PAR1 = 2'd1,
    STREAM_PAR2 = 2'd2
  } stream_e;

  // Circular-buffer region: turbo has the systematic and the interleaved
  // parity region, convolutional one region per stream.
  typedef enum logic [1:0] {
    REGION_V0 = 2'd0,
    REGION_V1 = 2'd1,
    REGION_V2 = 2'd2
  } region_e;

  // One read-modify-write of the LLR buffer, addressed by word and lane.
  typedef struct packed {
    kfec_llr_sel_e           sel;
    logic [BANK_W-1:0]       bank;
    logic [LLR_OFFSET_W-1:0] offset;    // tail index for the tail
    logic                    lane;      // parity 2 in the upper half of a parity word
    logic [STAGE_AW-1:0]     word;
    logic [BYTE_SEL_W-1:0]   byte_sel;
  } access_t;

  // The same access once its reads are issued.
  typedef struct packed {
    kfec_llr_sel_e           sel;
    logic [BANK_W-1:0]       bank;
    logic [LLR_OFFSET_W-1:0] offset;
    logic                    lane;
    logic [BYTE_SEL_W-1:0]   byte_sel;
  } rmw_t;

  // Sub-block interleaver column permutation.
  function automatic logic [SUB_COL_W-1:0] column_perm(logic conv, logic [SUB_COL_W-1:0] column);
    // The turbo permutation is the 5-bit bit reversal, and the convolutional
    // one is the same with its lowest bit inverted.
    return {column[0], column[1], column[2], column[3], column[4] ^ conv};
  endfunction

  // First row of a column that holds a position worth visiting.
  function automatic logic [SUB_ROW_W-1:0] first_row(
      logic region, logic [SUB_COL_W-1:0] perm, logic [NULL_LIMIT_W-1:0] null_limit,
      logic [SUB_COL_W-1:0] dummy, logic [SUB_ROW_W-1:0] last_row);
    logic [NULL_LIMIT_W-1:0] perm_ext;
    logic [SUB_ROW_W-1:0] row;
    perm_ext = NULL_LIMIT_W'(perm);
    if (perm_ext >= null_limit) row = SUB_ROW_W'(0);
    else if (perm_ext + NULL_LIMIT_W'(32) >= null_limit) row = SUB_ROW_W'(1);
    else if (perm_ext + NULL_LIMIT_W'(64) >= null_limit) row = SUB_ROW_W'(2);
    else row = SUB_ROW_W'(3);
    // Parity 2 sits one position later and has no filler, so in the
    // interleaved region its first row is 0 or 1.
    if (region) begin
      if ({1'b0, perm} + 6'd1 >= {1'b0, dummy}) row = '0;
      else if (row > SUB_ROW_W'(1)) row = SUB_ROW_W'(1);
    end
    return (row > last_row) ? last_row : row;
  endfunction

  // CONTROL
  walk_state_e                    state_q;
  walk_state_e                    state_d;
  logic                           setup_en;

  // BLOCK CONSTANTS
  logic        [         K_W-1:0] block_d;  // K + 4
  logic        [         K_W-1:0] rows_ext;
  logic        [   SUB_ROW_W-1:0] last_row_q;  // R - 1
  logic        [         K_W-1:0] kpi_q;  // 32 R
  logic        [   SUB_COL_W-1:0] dummy_q;  // N_D
  logic        [NULL_LIMIT_W-1:0] null_limit_q;  // N_D + F
  logic        [         K_W-1:0] k_q;
  logic        [         K_W-1:0] half_k_q;  // M
  logic        [         E_W-1:0] e_q;

  // DIVIDER, E BY THE COLUMN COUNT
  logic        [         E_W-1:0] div_quot_q;  // R0 when done
  logic        [      COLS_W-1:0] div_rem_q;  // Rm when done
  logic        [ DIV_COUNT_W-1:0] div_count_q;
  logic        [        COLS_W:0] div_trial;
  logic                           div_fits;

  // WALKER
  logic                           gen_q;  // positions left to emit
  region_e                        region_q;
  logic        [   SUB_COL_W-1:0] col_q;
  logic        [   SUB_ROW_W-1:0] row_q;
  logic                           sub_q;  // 0: parity 1, 1: parity 2
  logic                           pair_q;  // turbo interleaved parity, two positions per row
  region_e                        region_start;
  logic        [   SUB_COL_W-1:0] col_start;
  logic                           start_pair;
  logic        [   SUB_ROW_W-1:0] start_row;
  logic        [   SUB_COL_W-1:0] col_next;
  region_e                        region_next;
  logic                           region_last;
  logic                           pair_next;
  logic        [   SUB_ROW_W-1:0] row_next_col;
  logic                           col_end;
  logic        [         E_W-1:0] e_count_q;
  logic                           advance;
  logic                           stall;

  // CANDIDATE POSITION
  stream_e                        cand_stream;
  logic        [   SUB_COL_W-1:0] cand_perm;
  logic        [         K_W-1:0] cand_pos_main;  // y index of parity 1 or systematic
  logic        [         K_W-1:0] cand_pos_inc;
  logic        [         K_W-1:0] cand_pos_par2;
  logic                           cand_shift;  // turbo parity 2, one position later
  logic                           cand_null;
  logic                           cand_valid;
  logic        [         K_W-1:0] cand_index;

  // CHANNEL POSITION
  logic        [      COLS_W-1:0] chan_col_q;
  logic        [         E_W-1:0] chan_base_q;
  logic        [         E_W-1:0] chan_row_q;
  logic        [         E_W-1:0] chan_pos;

  // PIPELINE
  logic                           g1_valid_q;
  stream_e                        g1_stream_q;
  logic        [         K_W-1:0] g1_index_q;
  logic        [         E_W-1:0] g1_chan_q;
  logic                           g1_upper;
  logic        [         K_W-1:0] g1_local;
  access_t                        g2_d;
  logic                           g2_valid_q;
  access_t                        g2_q;
  logic                           a_valid_q;
  access_t                        a_q;
  logic                           d_valid_q;
  rmw_t                           d_q;
  logic                           x_valid_q;
  rmw_t                           x_q;
  logic        [     STAGE_W-1:0] x_stage_q;
  logic        [       LLR_W-1:0] x_old;
  logic        [       LLR_W-1:0] x_new;
  logic        [       LLR_W-1:0] x_sum;
  logic                           pipe_empty;

  // SEQUENCE
  assign pipe_empty = !g1_valid_q && !g2_valid_q && !a_valid_q && !d_valid_q && !x_valid_q;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      WALK_IDLE: begin
        if (walk_start_i) state_d = WALK_SETUP;
      end
      WALK_SETUP: state_d = drop_i ? WALK_DONE : WALK_DIVIDE;
      WALK_DIVIDE: begin
        if (drop_i) state_d = WALK_DONE;
        else if (div_count_q == DIV_COUNT_W'(DIV_STEPS)) state_d = WALK_RUN;
      end
      WALK_RUN: begin
        if (!gen_q && pipe_empty) state_d = WALK_DONE;
      end
      WALK_DONE: state_d = WALK_IDLE;
      default: state_d = WALK_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WALK_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  assign walk_done_o = (state_q == WALK_DONE);
  assign walk_busy_o = (state_q != WALK_IDLE);

  // BLOCK CONSTANTS
  assign setup_en = (state_q == WALK_SETUP);
  assign block_d = block_i.conv ? block_i.k : block_i.k + K_W'(4);
  assign rows_ext = (block_d + K_W'(SUB_COLS - 1)) >> SUB_COL_W;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_row_q   <= '0;
      kpi_q        <= '0;
      dummy_q      <= '0;
      null_limit_q <= '0;
      k_q          <= '0;
      half_k_q     <= '0;
      e_q          <= '0;
    end else if (setup_en) begin
      last_row_q <= SUB_ROW_W'(rows_ext - K_W'(1));
      kpi_q <= rows_ext << SUB_COL_W;
      dummy_q <= SUB_COL_W'((rows_ext << SUB_COL_W) - block_d);
      null_limit_q <= NULL_LIMIT_W'(SUB_COL_W'((rows_ext << SUB_COL_W) - block_d))
          + NULL_LIMIT_W'(block_i.filler);
      k_q <= block_i.k;
      half_k_q <= (block_i.k + K_W'(1)) >> 1;
      e_q <= block_i.e;
    end
  end

  // DIVIDER
  // Restoring division, one quotient bit per cycle from the top; the
  // dividend shifts out of the quotient register as the quotient shifts in.
  assign div_trial = {div_rem_q, div_quot_q[E_W-1]};
  assign div_fits  = div_trial >= {1'b0, block_i.cols};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_quot_q  <= '0;
      div_rem_q   <= '0;
      div_count_q <= '0;
    end else if (setup_en) begin
      div_quot_q  <= block_i.e;
      div_rem_q   <= '0;
      div_count_q <= '0;
    end else if ((state_q == WALK_DIVIDE) && (div_count_q != DIV_COUNT_W'(DIV_STEPS))) begin
      div_quot_q  <= {div_quot_q[E_W-2:0], div_fits};
      div_rem_q   <= COLS_W'(div_fits ? div_trial - {1'b0, block_i.cols} : div_trial);
      div_count_q <= div_count_q + DIV_COUNT_W'(1);
    end
  end

  // WALKER
  // A turbo walk starts at k0 = 24 R rv, which is always the top of a column:
  // systematic column 0 or 24, or interleaved parity column 8 or 20. A
  // convolutional walk starts at 0.
  always_comb begin
    region_start = REGION_V0;
    col_start    = SUB_COL_W'(0);
    if (!block_i.conv) begin
      unique case (block_i.rv)
        2'd0: ;
        2'd1: col_start = SUB_COL_W'(24);
        2'd2: begin
          region_start = REGION_V1;
          col_start    = SUB_COL_W'(8);
        end
        default: begin
          region_start = REGION_V1;
          col_start    = SUB_COL_W'(20);
        end
      endcase
    end
  end

  assign col_next = col_q + SUB_COL_W'(1);
  assign region_last = block_i.conv ? (region_q == REGION_V2) : (region_q == REGION_V1);

  always_comb begin
    region_next = region_q;
    if (col_q == SUB_COL_W'(SUB_COLS - 1)) begin
      region_next = region_last ? REGION_V0 : region_e'(region_q + 2'd1);
    end
  end

  assign start_pair = !block_i.conv && (region_start == REGION_V1);
  assign start_row = first_row(
      start_pair, column_perm(block_i.conv, col_start), null_limit_q, dummy_q, last_row_q
  );
  assign pair_next = !block_i.conv && (region_next == REGION_V1);
  assign row_next_col = first_row(
      pair_next, column_perm(block_i.conv, col_next), null_limit_q, dummy_q, last_row_q
  );
  assign col_end = (row_q == last_row_q) && (!pair_q || sub_q);

  assign stall        = g2_valid_q && ((a_valid_q && (a_q.sel == g2_q.sel)
      && (a_q.bank == g2_q.bank) && (a_q.offset == g2_q.offset))
      || (d_valid_q && (d_q.sel == g2_q.sel) && (d_q.bank == g2_q.bank)
      && (d_q.offset == g2_q.offset)));
  assign advance = (state_q == WALK_RUN) && !stall;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_q <= REGION_V0;
      pair_q   <= 1'b0;
      col_q    <= '0;
      row_q    <= '0;
      sub_q    <= 1'b0;
    end else if ((state_q == WALK_DIVIDE) && (state_d == WALK_RUN)) begin
      region_q <= region_start;
      pair_q   <= start_pair;
      col_q    <= col_start;
      row_q    <= start_row;
      sub_q    <= 1'b0;
    end else if (advance && gen_q) begin
      if (col_end) begin
        region_q <= region_next;
        pair_q   <= pair_next;
        col_q    <= col_next;
        row_q    <= row_next_col;
        sub_q    <= 1'b0;
      end else if (pair_q && !sub_q) begin
        sub_q <= 1'b1;
      end else begin
        row_q <= row_q + SUB_ROW_W'(1);
        sub_q <= 1'b0;
      end
    end
  end

  // CANDIDATE POSITION
  // A position is NULL when its y index falls among the dummy bits, or among
  // the filler bits in the systematic and parity-1 streams.
  always_comb begin
    if (block_i.conv) cand_stream = stream_e'(region_q);
    else if (!pair_q) cand_stream = STREAM_SYS;
    else cand_stream = sub_q ? STREAM_PAR2 : STREAM_PAR1;
  end

  assign cand_perm = column_perm(block_i.conv, col_q);
  assign cand_pos_main = {row_q, cand_perm};
  assign cand_pos_inc = cand_pos_main + K_W'(1);
  assign cand_pos_par2 = (cand_pos_inc == kpi_q) ? '0 : cand_pos_inc;
  assign cand_shift = pair_q && sub_q;
  assign cand_null = cand_shift ? (cand_pos_par2 < K_W'(dummy_q))
      : (cand_pos_main < K_W'(null_limit_q));
  assign cand_valid = gen_q && !cand_null;
  assign cand_index = (cand_shift ? cand_pos_par2 : cand_pos_main) - K_W'(dummy_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q     <= 1'b0;
      e_count_q <= '0;
    end else if ((state_q == WALK_DIVIDE) && (state_d == WALK_RUN)) begin
      gen_q     <= 1'b1;
      e_count_q <= '0;
    end else if (drop_i) begin
      gen_q <= 1'b0;
    end else if (advance && cand_valid) begin
      gen_q     <= (e_count_q != e_q - E_W'(1));
      e_count_q <= e_count_q + E_W'(1);
    end
  end

  // CHANNEL POSITION
  // Row-major output index e = r cols + c sits at n = c R0 + min(c, Rm) + r.
  assign chan_pos = chan_base_q + chan_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_col_q  <= '0;
      chan_base_q <= '0;
      chan_row_q  <= '0;
    end else if ((state_q == WALK_DIVIDE) && (state_d == WALK_RUN)) begin
      chan_col_q  <= '0;
      chan_base_q <= '0;
      chan_row_q  <= '0;
    end else if (advance && cand_valid) begin
      if (chan_col_q == block_i.cols - COLS_W'(1)) begin
        chan_col_q  <= '0;
        chan_base_q <= '0;
        chan_row_q  <= chan_row_q + E_W'(1);
      end else begin
        chan_col_q  <= chan_col_q + COLS_W'(1);
        chan_base_q <= chan_base_q + div_quot_q + E_W'(chan_col_q < div_rem_q);
      end
    end
  end

  // STAGE G1, STREAM AND INDEX
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g1_valid_q <= 1'b0;
    end else if (drop_i) begin
      g1_valid_q <= 1'b0;
    end else if (advance) begin
      g1_valid_q <= cand_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && cand_valid) begin
      g1_stream_q <= cand_stream;
      g1_index_q  <= cand_index;
      g1_chan_q   <= chan_pos;
    end
  end

  // STAGE G2, BUFFER WORD
  // Position k lies in half h = (k >= M), bank 2 h + (k - h M) mod 2.
  assign g1_local = g1_upper ? g1_index_q - half_k_q : g1_index_q;
  assign g1_upper = (g1_index_q >= half_k_q);

  always_comb begin
    g2_d          = '0;
    g2_d.word     = STAGE_AW'(g1_chan_q >> BYTE_SEL_W);
    g2_d.byte_sel = g1_chan_q[BYTE_SEL_W-1:0];
    g2_d.lane     = (g1_stream_q == STREAM_PAR2) && (g1_index_q < k_q);
    if (g1_index_q >= k_q) begin
      g2_d.sel    = LLR_SEL_TAIL;
      g2_d.offset = LLR_OFFSET_W'({g1_stream_q, 2'(g1_index_q - k_q)});
    end else begin
      g2_d.sel    = (g1_stream_q == STREAM_SYS) ? LLR_SEL_SYS : LLR_SEL_PAR;
      g2_d.bank   = {g1_upper, g1_local[0]};
      g2_d.offset = LLR_OFFSET_W'(g1_local >> 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g2_valid_q <= 1'b0;
    end else if (drop_i) begin
      g2_valid_q <= 1'b0;
    end else if (advance) begin
      g2_valid_q <= g1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && g1_valid_q) g2_q <= g2_d;
  end

  // STAGE A, READS
  // An access enters this stage only when no access ahead of it still has to
  // write the same buffer word, so its read never returns a stale value and
  // never meets the write of that word. Positions two or fewer apart in the
  // walk never share a word for a legal block, so this interlock is a guard
  // and costs no throughput.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else begin
      a_valid_q <= advance && g2_valid_q && !drop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && g2_valid_q) a_q <= g2_q;
  end

  assign walk_stage_rd_en_o   = a_valid_q;
  assign walk_stage_rd_addr_o = a_q.word;

  always_comb begin
    for (int unsigned b = 0; b < LLR_BANKS; b++) begin
      walk_llr_sys_rd_en_o[b] = a_valid_q && (a_q.sel == LLR_SEL_SYS) && (a_q.bank == BANK_W'(b));
      walk_llr_par_rd_en_o[b] = a_valid_q && (a_q.sel == LLR_SEL_PAR) && (a_q.bank == BANK_W'(b));
      walk_llr_sys_rd_offset_o[b] = a_q.offset;
      walk_llr_par_rd_offset_o[b] = a_q.offset;
    end
  end

  // STAGE D, STAGING WORD REGISTERED
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
      x_valid_q <= 1'b0;
    end else begin
      d_valid_q <= a_valid_q;
      x_valid_q <= d_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_valid_q) begin
      d_q.sel      <= a_q.sel;
      d_q.bank     <= a_q.bank;
      d_q.offset   <= a_q.offset;
      d_q.lane     <= a_q.lane;
      d_q.byte_sel <= a_q.byte_sel;
    end
  end

  always_ff @(posedge clk_i) begin
    if (d_valid_q) begin
      x_q       <= d_q;
      x_stage_q <= stage_walk_rd_data_i;
    end
  end

  // STAGE X, SATURATING ADD AND WRITE
  // The buffer's read data comes from its own flops in this cycle; a tail
  // value is read from the tail flops here.
  always_comb begin
    unique case (x_q.sel)
      LLR_SEL_SYS: x_old = llr_walk_sys_rd_data_i[x_q.bank];
      LLR_SEL_PAR: begin
        x_old = x_q.lane ? llr_walk_par_rd_data_i[x_q.bank][2*LLR_W-1:LLR_W]
            : llr_walk_par_rd_data_i[x_q.bank][LLR_W-1:0];
      end
      default: x_old = llr_walk_tail_i[x_q.offset[TAIL_INDEX_W-1:0]];
    endcase
  end

  assign x_new = x_stage_q[x_q.byte_sel*LLR_W+:LLR_W];
  assign x_sum = llr_add(x_old, x_new);

  always_comb begin
    for (int unsigned b = 0; b < LLR_BANKS; b++) begin
      walk_llr_sys_wr_en_o[b] = x_valid_q && (x_q.sel == LLR_SEL_SYS) && (x_q.bank == BANK_W'(b));
      walk_llr_par_wr_en_o[b] = x_valid_q && (x_q.sel == LLR_SEL_PAR) && (x_q.bank == BANK_W'(b));
      walk_llr_sys_wr_offset_o[b] = x_q.offset;
      walk_llr_par_wr_offset_o[b] = x_q.offset;
      walk_llr_sys_wr_data_o[b] = x_sum;
      walk_llr_par_wr_data_o[b] = {x_sum, x_sum};
      walk_llr_par_wr_mask_o[b] = x_q.lane ? 2'b10 : 2'b01;
    end
  end

  assign walk_llr_tail_wr_en_o[0] = x_valid_q && (x_q.sel == LLR_SEL_TAIL);
  assign walk_llr_tail_wr_index_o[0] = x_q.offset[TAIL_INDEX_W-1:0];
  assign walk_llr_tail_wr_data_o[0] = x_sum;
  assign walk_llr_tail_wr_en_o[1] = 1'b0;
  assign walk_llr_tail_wr_index_o[1] = '0;
  assign walk_llr_tail_wr_data_o[1] = '0;

endmodule
