// Circular-buffer walk of one code block with saturating combine into the LLR buffer.
module kfec_rr_walk
  import kfec_pkg::*;
  import kfec_rx_pkg::*;
#(
    parameter  int unsigned MAX_E            = E_MAX,
    localparam int unsigned STAGE_BANK_DEPTH = ((MAX_E + 1) / 2 + STAGE_LLRS - 1) / STAGE_LLRS,
    localparam int unsigned STAGE_INDEX_W    = $clog2(STAGE_BANK_DEPTH * STAGE_LLRS),
    localparam int unsigned WALK_LANES       = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic walk_prepare_i,  // record settled, before the half is cleared or gathered
    input logic walk_start_i,
    // The walk uses the code-block fields of the record only.
    // verilator lint_off UNUSEDSIGNAL
    input kfec_rx_block_t block_i,  // held while the walk runs
    // verilator lint_on UNUSEDSIGNAL
    input logic drop_i,
    output logic walk_done_o,
    output logic walk_busy_o,
    // staging RAM read
    output logic [STAGE_BANKS-1:0] walk_stage_rd_en_o,
    output logic [STAGE_BANKS-1:0][STAGE_INDEX_W-1:0] walk_stage_rd_index_o,
    input logic [STAGE_BANKS-1:0][LLR_W-1:0] stage_walk_rd_data_i,
    // LLR buffer, loader side
    output kfec_llr_req_t walk_llr_req_o,
    // The walk does not read the free flags.
    // verilator lint_off UNUSEDSIGNAL
    input kfec_llr_rsp_t llr_walk_rsp_i
    // verilator lint_on UNUSEDSIGNAL
);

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

  // One selected position as the walker emits it.
  typedef struct packed {
    stream_e                  stream;
    logic [K_W-1:0]           index;       // d index
    logic                     stage_bank;
    logic [STAGE_INDEX_W-1:0] stage_base;  // first LLR of the channel column in its bank
    logic [E_W-1:0]           chan_row;
  } pick_t;

  // One word of the LLR buffer.
  typedef struct packed {
    kfec_llr_sel_e           sel;
    logic [BANK_W-1:0]       bank;
    logic [LLR_OFFSET_W-1:0] offset;  // tail index for the tail
  } word_t;

  // One read-modify-write of the LLR buffer.
  typedef struct packed {
    word_t                    word;
    logic                     lane;         // parity 2 in the upper half of a parity word
    logic                     stage_bank;
    logic [STAGE_INDEX_W-1:0] stage_index;
  } access_t;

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
  walk_state_e state_q;
  walk_state_e state_d;
  logic setup_en;
  logic run_start;

  // BLOCK CONSTANTS
  logic [K_W-1:0] block_d;  // K + 4
  logic [K_W-1:0] rows_ext;
  logic [SUB_ROW_W-1:0] last_row_q;  // R - 1
  logic [K_W-1:0] kpi_q;  // 32 R
  logic [SUB_COL_W-1:0] dummy_q;  // N_D
  logic [NULL_LIMIT_W-1:0] null_limit_q;  // N_D + F
  logic [K_W-1:0] k_q;
  logic [K_W-1:0] half_k_q;  // M
  logic [E_W-1:0] e_last_q;  // E - 1
  logic [COLS_W-1:0] cols_last_q;  // cols - 1
  logic cols_even_q;
  logic cols_one_q;

  // COLUMN LENGTHS
  logic divided;  // E divided by the column count

  // WALKER
  logic gen_q;  // positions left to emit
  region_e region_q;
  logic [SUB_COL_W-1:0] col_q;
  logic [SUB_ROW_W-1:0] row_q;
  logic sub_q;  // next candidate is parity 2
  logic pair_q;  // turbo interleaved parity
  region_e region_start;
  logic [SUB_COL_W-1:0] col_start;
  logic pair_start;
  logic [SUB_ROW_W-1:0] row_start;
  logic sub_start;
  logic [SUB_COL_W-1:0] col_next;
  region_e region_next;
  logic region_last;
  logic pair_next;
  logic [SUB_ROW_W-1:0] row_next_col;
  logic sub_next_col;
  logic col_end;
  logic [E_W-1:0] e_count_q;
  logic advance;
  logic stall;

  // CANDIDATES
  // Candidate 0 is the walker's position; in the parity region candidate 1
  // is the one after it, parity 2 of the same row or parity 1 of the next.
  logic [SUB_COL_W-1:0] cand_perm;
  logic [K_W-1:0] cand_y_row;  // y index, parity 1 or systematic
  logic [K_W-1:0] cand_y_inc;
  logic [K_W-1:0] cand_y_par2;  // parity 2, one position later
  logic [K_W-1:0] cand_y_down;  // parity 1 of the next row
  logic row_null;
  logic par2_null;
  logic down_null;
  stream_e cand0_stream;
  logic [K_W-1:0] cand0_y;
  logic cand0_valid;
  stream_e cand1_stream;
  logic [K_W-1:0] cand1_y;
  logic cand1_exists;
  logic cand1_valid;
  logic stage_collide;
  logic last_pick;
  logic take_both;
  logic take_one;
  logic turbo_take_both;
  logic turbo_take_one;
  logic step_two;  // walker passes both candidates

  // LDPC WALKER
  logic start_ready;
  kfec_ldpc_pos_t [WALK_LANES-1:0] ldpc_pos;
  logic ldpc_lanes_apart;
  logic [WALK_LANES-1:0][LDPC_BANK_W-1:0] ldpc_bank;
  logic ldpc_step;
  logic ldpc_take_both;

  // CHANNEL POSITION
  // Row r and column c of the channel matrix of the next pick, and for each
  // staging bank the number of its LLRs in the columns left of c.
  logic [COLS_W-1:0] chan_col_q;
  logic [E_W-1:0] chan_row_q;
  logic [STAGE_BANKS-1:0][STAGE_INDEX_W-1:0] chan_base_q;
  logic [STAGE_BANKS-1:0][STAGE_INDEX_W-1:0] count_first;  // LLRs of column 0
  logic [STAGE_BANKS-1:0][STAGE_INDEX_W-1:0] base_plus_one;
  logic [STAGE_BANKS-1:0][STAGE_INDEX_W-1:0] base_plus_two;
  logic chan_wrap_one;
  logic chan_wrap_two;
  logic [COLS_W-1:0] chan_col_after;
  pick_t [WALK_LANES-1:0] pick;

  // PIPELINE
  logic [WALK_LANES-1:0] g1_valid_q;
  pick_t [WALK_LANES-1:0] g1_q;
  logic [WALK_LANES-1:0] g1_upper;
  logic [WALK_LANES-1:0][K_W-1:0] g1_local;
  access_t [WALK_LANES-1:0] g2_d;
  logic [WALK_LANES-1:0] g2_valid_q;
  access_t [WALK_LANES-1:0] g2_q;
  logic [WALK_LANES-1:0] a_valid_q;
  access_t [WALK_LANES-1:0] a_q;
  logic [WALK_LANES-1:0] d_valid_q;
  access_t [WALK_LANES-1:0] d_q;
  logic [WALK_LANES-1:0] x_valid_q;
  access_t [WALK_LANES-1:0] x_q;
  logic [WALK_LANES-1:0][LLR_W-1:0] x_old;
  logic [WALK_LANES-1:0][LLR_W-1:0] x_new;
  logic [WALK_LANES-1:0][LLR_W-1:0] x_sum;
  logic pipe_empty;

  // SEQUENCE
  assign pipe_empty = !(|g1_valid_q) && !(|g2_valid_q) && !(|a_valid_q) && !(|d_valid_q)
      && !(|x_valid_q);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      WALK_IDLE: begin
        if (walk_start_i) state_d = WALK_SETUP;
      end
      WALK_SETUP: state_d = drop_i ? WALK_DONE : WALK_DIVIDE;
      WALK_DIVIDE: begin
        if (drop_i) state_d = WALK_DONE;
        else if (divided && start_ready) state_d = WALK_RUN;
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
  assign run_start   = (state_q == WALK_DIVIDE) && (state_d == WALK_RUN);

  // BLOCK CONSTANTS
  assign setup_en    = (state_q == WALK_SETUP);
  assign block_d     = block_i.conv ? block_i.k : block_i.k + K_W'(4);
  assign rows_ext    = (block_d + K_W'(SUB_COLS - 1)) >> SUB_COL_W;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_row_q   <= '0;
      kpi_q        <= '0;
      dummy_q      <= '0;
      null_limit_q <= '0;
      k_q          <= '0;
      half_k_q     <= '0;
      e_last_q     <= '0;
      cols_last_q  <= '0;
      cols_even_q  <= 1'b0;
      cols_one_q   <= 1'b0;
    end else if (setup_en) begin
      last_row_q <= SUB_ROW_W'(rows_ext - K_W'(1));
      kpi_q <= rows_ext << SUB_COL_W;
      dummy_q <= SUB_COL_W'((rows_ext << SUB_COL_W) - block_d);
      null_limit_q <= NULL_LIMIT_W'(SUB_COL_W'((rows_ext << SUB_COL_W) - block_d))
          + NULL_LIMIT_W'(block_i.filler);
      k_q <= block_i.k;
      half_k_q <= (block_i.k + K_W'(1)) >> 1;
      e_last_q <= block_i.e - E_W'(1);
      cols_last_q <= block_i.cols - COLS_W'(1);
      cols_even_q <= !block_i.cols[0];
      cols_one_q <= (block_i.cols == COLS_W'(1));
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

  // A parity column whose first row has parity 1 NULL starts on parity 2,
  // so that parity 2 pairs with parity 1 of the row below.
  assign pair_start = !block_i.conv && (region_start == REGION_V1);
  assign row_start = first_row(
      pair_start, column_perm(block_i.conv, col_start), null_limit_q, dummy_q, last_row_q
  );
  assign sub_start = pair_start && ({row_start, column_perm(
      block_i.conv, col_start
  )} < K_W'(null_limit_q));
  assign pair_next = !block_i.conv && (region_next == REGION_V1);
  assign row_next_col = first_row(
      pair_next, column_perm(block_i.conv, col_next), null_limit_q, dummy_q, last_row_q
  );
  assign sub_next_col = pair_next && ({row_next_col, column_perm(
      block_i.conv, col_next
  )} < K_W'(null_limit_q));

  // CANDIDATES
  // A position is NULL when its y index falls among the dummy bits, or among
  // the filler bits in the systematic and parity-1 streams.
  assign cand_perm = column_perm(block_i.conv, col_q);
  assign cand_y_row = {row_q, cand_perm};
  assign cand_y_inc = cand_y_row + K_W'(1);
  assign cand_y_par2 = (cand_y_inc == kpi_q) ? '0 : cand_y_inc;
  assign cand_y_down = cand_y_row + K_W'(SUB_COLS);
  assign row_null = cand_y_row < K_W'(null_limit_q);
  assign par2_null = cand_y_par2 < K_W'(dummy_q);
  assign down_null = cand_y_down < K_W'(null_limit_q);

  always_comb begin
    if (block_i.conv) cand0_stream = stream_e'(region_q);
    else if (!pair_q) cand0_stream = STREAM_SYS;
    else cand0_stream = sub_q ? STREAM_PAR2 : STREAM_PAR1;
  end

  assign cand0_y = (pair_q && sub_q) ? cand_y_par2 : cand_y_row;
  assign cand0_valid = gen_q && ((pair_q && sub_q) ? !par2_null : !row_null);
  assign cand1_stream = sub_q ? STREAM_PAR1 : STREAM_PAR2;
  assign cand1_y = sub_q ? cand_y_down : cand_y_par2;
  assign cand1_exists = pair_q && (!sub_q || (row_q != last_row_q));
  assign cand1_valid = gen_q && cand1_exists && (sub_q ? !down_null : !par2_null);

  // Picks e and e + 1 share a staging bank only across the end of a channel
  // row with an even column count.
  assign stage_collide = cols_even_q && (chan_col_q == cols_last_q);
  assign last_pick = (e_count_q == e_last_q);
  assign turbo_take_both = cand0_valid && cand1_valid && !stage_collide && !last_pick;
  assign turbo_take_one = (cand0_valid || cand1_valid) && !turbo_take_both;
  assign take_both = block_i.ldpc ? ldpc_take_both : turbo_take_both;
  assign take_one = block_i.ldpc ? (gen_q && !ldpc_take_both) : turbo_take_one;
  assign step_two = cand1_exists && !(cand0_valid && cand1_valid && !turbo_take_both);

  assign col_end = (row_q == last_row_q) && (!pair_q || sub_q || step_two);

  always_comb begin
    stall = 1'b0;
    for (int unsigned l = 0; l < WALK_LANES; l++) begin
      for (int unsigned m = 0; m < WALK_LANES; m++) begin
        if (g2_valid_q[l] && a_valid_q[m] && (g2_q[l].word == a_q[m].word)) stall = 1'b1;
        if (g2_valid_q[l] && d_valid_q[m] && (g2_q[l].word == d_q[m].word)) stall = 1'b1;
      end
    end
  end

  assign advance = (state_q == WALK_RUN) && !stall;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_q <= REGION_V0;
      pair_q   <= 1'b0;
      col_q    <= '0;
      row_q    <= '0;
      sub_q    <= 1'b0;
    end else if (run_start) begin
      region_q <= region_start;
      pair_q   <= pair_start;
      col_q    <= col_start;
      row_q    <= row_start;
      sub_q    <= sub_start;
    end else if (advance && gen_q && !block_i.ldpc) begin
      if (col_end) begin
        region_q <= region_next;
        pair_q   <= pair_next;
        col_q    <= col_next;
        row_q    <= row_next_col;
        sub_q    <= sub_next_col;
      end else if (pair_q && !step_two && !sub_q) begin
        sub_q <= 1'b1;
      end else begin
        row_q <= row_q + SUB_ROW_W'(1);
        sub_q <= sub_q && step_two;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q     <= 1'b0;
      e_count_q <= '0;
    end else if (run_start) begin
      gen_q     <= 1'b1;
      e_count_q <= '0;
    end else if (drop_i) begin
      gen_q <= 1'b0;
    end else if (advance && take_both) begin
      gen_q     <= (e_count_q + E_W'(1) != e_last_q);
      e_count_q <= e_count_q + E_W'(2);
    end else if (advance && take_one) begin
      gen_q     <= !last_pick;
      e_count_q <= e_count_q + E_W'(1);
    end
  end

  // LDPC WALKER
  // The LDPC walk has its own position counters and takes the channel position and the
  // pipeline of the turbo walk.
  assign ldpc_step = advance && gen_q && block_i.ldpc;

  kfec_rr_ldpc_walk u_ldpc_walk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ldpc_i       (block_i.ldpc),
      .z_i          (block_i.code.z),
      .nb_i         (block_i.code.nb),
      .k0_i         (block_i.code.k0),
      .filler_i     (block_i.filler),
      .prepare_i    (walk_prepare_i),
      .ready_o      (start_ready),
      .load_i       (run_start),
      .step_i       (ldpc_step),
      .step_both_i  (ldpc_take_both),
      .lane_pos_o   (ldpc_pos),
      .lanes_apart_o(ldpc_lanes_apart)
  );

  always_comb begin
    for (int unsigned l = 0; l < WALK_LANES; l++) begin
      ldpc_bank[l] = ldpc_pos[l].row[LDPC_BANK_W-1:0];
    end
  end

  assign ldpc_take_both = gen_q && ldpc_lanes_apart && !stage_collide && !last_pick;

  // CHANNEL POSITION
  kfec_rr_walk_cols #(
      .STAGE_INDEX_W(STAGE_INDEX_W)
  ) u_cols (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .e_i         (block_i.e),
      .cols_i      (block_i.cols),
      .setup_i     (setup_en),
      .divide_i    (state_q == WALK_DIVIDE),
      .divided_o   (divided),
      .column_i    (chan_col_q),
      .base_i      (chan_base_q),
      .base_first_o(count_first),
      .base_one_o  (base_plus_one),
      .base_two_o  (base_plus_two)
  );

  assign chan_col_after = chan_col_q + COLS_W'(1);
  assign chan_wrap_one  = (chan_col_q == cols_last_q);
  assign chan_wrap_two  = (chan_col_after == cols_last_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_col_q  <= '0;
      chan_row_q  <= '0;
      chan_base_q <= '0;
    end else if (run_start) begin
      chan_col_q  <= '0;
      chan_row_q  <= '0;
      chan_base_q <= '0;
    end else if (advance && take_both) begin
      if (cols_one_q) begin
        chan_row_q <= chan_row_q + E_W'(2);
      end else if (chan_wrap_one) begin
        chan_col_q  <= COLS_W'(1);
        chan_row_q  <= chan_row_q + E_W'(1);
        chan_base_q <= count_first;
      end else if (chan_wrap_two) begin
        chan_col_q  <= '0;
        chan_row_q  <= chan_row_q + E_W'(1);
        chan_base_q <= '0;
      end else begin
        chan_col_q  <= chan_col_q + COLS_W'(2);
        chan_base_q <= base_plus_two;
      end
    end else if (advance && take_one) begin
      if (chan_wrap_one) begin
        chan_col_q  <= '0;
        chan_row_q  <= chan_row_q + E_W'(1);
        chan_base_q <= '0;
      end else begin
        chan_col_q  <= chan_col_after;
        chan_base_q <= base_plus_one;
      end
    end
  end

  // PICKS
  // Lane 0 takes candidate 0, or candidate 1 when candidate 0 is NULL.
  always_comb begin
    logic bank_first;
    logic bank_second;
    bank_first = chan_row_q[0] ^ chan_col_q[0];
    bank_second = chan_wrap_one ? !chan_row_q[0] : !bank_first;

    pick[0].stream = cand0_valid ? cand0_stream : cand1_stream;
    pick[0].index = (cand0_valid ? cand0_y : cand1_y) - K_W'(dummy_q);
    pick[0].stage_bank = bank_first;
    pick[0].stage_base = chan_base_q[bank_first];
    pick[0].chan_row = chan_row_q;

    pick[1].stream = cand1_stream;
    pick[1].index = cand1_y - K_W'(dummy_q);
    pick[1].stage_bank = bank_second;
    pick[1].stage_base = chan_wrap_one ? '0 : base_plus_one[bank_second];
    pick[1].chan_row = chan_row_q + E_W'(chan_wrap_one);

    // An LDPC pick carries its buffer word in the index: banks 4 to 7 are the parity-1
    // field of the parity banks.
    if (block_i.ldpc) begin
      for (int unsigned l = 0; l < WALK_LANES; l++) begin
        pick[l].stream = ldpc_bank[l][BANK_W] ? STREAM_PAR1 : STREAM_SYS;
        pick[l].index  = {ldpc_bank[l][BANK_W-1:0], ldpc_offset(ldpc_pos[l].base, ldpc_pos[l].row)};
      end
    end
  end

  // STAGE G1, PICKS REGISTERED
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g1_valid_q <= '0;
    end else if (drop_i) begin
      g1_valid_q <= '0;
    end else if (advance) begin
      g1_valid_q <= {take_both, take_both || take_one};
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && (take_both || take_one)) g1_q <= pick;
  end

  // STAGE G2, BUFFER WORDS
  // Position k lies in half h = (k >= M), bank 2 h + (k - h M) mod 2, and
  // staging LLR (r, c) at its column base plus r / 2.
  always_comb begin
    for (int unsigned l = 0; l < WALK_LANES; l++) begin
      g1_upper[l] = (g1_q[l].index >= half_k_q);
      g1_local[l] = g1_upper[l] ? g1_q[l].index - half_k_q : g1_q[l].index;
      g2_d[l] = '0;
      g2_d[l].stage_bank = g1_q[l].stage_bank;
      g2_d[l].stage_index = g1_q[l].stage_base + STAGE_INDEX_W'(g1_q[l].chan_row >> 1);
      g2_d[l].lane = (g1_q[l].stream == STREAM_PAR2) && (g1_q[l].index < k_q);
      if (block_i.ldpc) begin
        g2_d[l].lane        = 1'b0;
        g2_d[l].word.sel    = (g1_q[l].stream == STREAM_SYS) ? LLR_SEL_SYS : LLR_SEL_PAR;
        g2_d[l].word.bank   = g1_q[l].index[LLR_OFFSET_W+:BANK_W];
        g2_d[l].word.offset = g1_q[l].index[LLR_OFFSET_W-1:0];
      end else if (g1_q[l].index >= k_q) begin
        g2_d[l].word.sel    = LLR_SEL_TAIL;
        g2_d[l].word.offset = LLR_OFFSET_W'({g1_q[l].stream, 2'(g1_q[l].index - k_q)});
      end else begin
        g2_d[l].word.sel    = (g1_q[l].stream == STREAM_SYS) ? LLR_SEL_SYS : LLR_SEL_PAR;
        g2_d[l].word.bank   = {g1_upper[l], g1_local[l][0]};
        g2_d[l].word.offset = LLR_OFFSET_W'(g1_local[l] >> 1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g2_valid_q <= '0;
    end else if (drop_i) begin
      g2_valid_q <= '0;
    end else if (advance) begin
      g2_valid_q <= g1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && g1_valid_q[0]) g2_q <= g2_d;
  end

  // STAGE A, READS
  // Picks enter this stage only when no pick ahead of them still has to
  // write the same buffer word, so a read never returns a stale value and
  // never meets the write of that word. A word comes back no sooner than
  // eight cycles later for a legal block, so this interlock is a guard and
  // costs no throughput.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= '0;
    end else begin
      a_valid_q <= (advance && !drop_i) ? g2_valid_q : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && g2_valid_q[0]) a_q <= g2_q;
  end

  // The two picks of a cycle sit in different staging banks.
  always_comb begin
    walk_stage_rd_en_o    = '0;
    walk_stage_rd_index_o = '0;
    for (int unsigned l = 0; l < WALK_LANES; l++) begin
      if (a_valid_q[l]) begin
        walk_stage_rd_en_o[a_q[l].stage_bank]    = 1'b1;
        walk_stage_rd_index_o[a_q[l].stage_bank] = a_q[l].stage_index;
      end
    end
  end

  // STAGE D, READS IN FLIGHT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= '0;
      x_valid_q <= '0;
    end else begin
      d_valid_q <= a_valid_q;
      x_valid_q <= d_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_valid_q[0]) d_q <= a_q;
  end

  always_ff @(posedge clk_i) begin
    if (d_valid_q[0]) x_q <= d_q;
  end

  // STAGE X, SATURATING ADD AND WRITE
  // Both memories return their read data from flops in this cycle; a tail
  // value is read from the tail flops here.
  always_comb begin
    for (int unsigned l = 0; l < WALK_LANES; l++) begin
      unique case (x_q[l].word.sel)
        LLR_SEL_SYS: x_old[l] = llr_walk_rsp_i.sys_rd_data[x_q[l].word.bank];
        LLR_SEL_PAR: begin
          x_old[l] = x_q[l].lane ? llr_walk_rsp_i.par_rd_data[x_q[l].word.bank][2*LLR_W-1:LLR_W]
              : llr_walk_rsp_i.par_rd_data[x_q[l].word.bank][LLR_W-1:0];
        end
        default: x_old[l] = llr_walk_rsp_i.tail[x_q[l].word.offset[TAIL_INDEX_W-1:0]];
      endcase
      x_new[l] = stage_walk_rd_data_i[x_q[l].stage_bank];
      x_sum[l] = llr_add(x_old[l], x_new[l]);
    end
  end

  // LLR BUFFER REQUEST
  // Reads leave from stage A and writes from stage X, the two picks of a cycle in different
  // banks of both memories. The block sequence sets the half.
  always_comb begin
    walk_llr_req_o = '0;
    for (int unsigned l = 0; l < WALK_LANES; l++) begin
      if (a_valid_q[l] && (a_q[l].word.sel == LLR_SEL_SYS)) begin
        walk_llr_req_o.sys_rd_en[a_q[l].word.bank]     = 1'b1;
        walk_llr_req_o.sys_rd_offset[a_q[l].word.bank] = a_q[l].word.offset;
      end
      if (a_valid_q[l] && (a_q[l].word.sel == LLR_SEL_PAR)) begin
        walk_llr_req_o.par_rd_en[a_q[l].word.bank]     = 1'b1;
        walk_llr_req_o.par_rd_offset[a_q[l].word.bank] = a_q[l].word.offset;
      end
    end
    for (int unsigned l = 0; l < WALK_LANES; l++) begin
      if (x_valid_q[l] && (x_q[l].word.sel == LLR_SEL_SYS)) begin
        walk_llr_req_o.sys_wr_en[x_q[l].word.bank]     = 1'b1;
        walk_llr_req_o.sys_wr_offset[x_q[l].word.bank] = x_q[l].word.offset;
        walk_llr_req_o.sys_wr_data[x_q[l].word.bank]   = x_sum[l];
      end
      if (x_valid_q[l] && (x_q[l].word.sel == LLR_SEL_PAR)) begin
        walk_llr_req_o.par_wr_en[x_q[l].word.bank]     = 1'b1;
        walk_llr_req_o.par_wr_offset[x_q[l].word.bank] = x_q[l].word.offset;
        walk_llr_req_o.par_wr_data[x_q[l].word.bank]   = {x_sum[l], x_sum[l]};
        walk_llr_req_o.par_wr_mask[x_q[l].word.bank]   = x_q[l].lane ? 2'b10 : 2'b01;
      end
      walk_llr_req_o.tail_wr_en[l]    = x_valid_q[l] && (x_q[l].word.sel == LLR_SEL_TAIL);
      walk_llr_req_o.tail_wr_index[l] = x_q[l].word.offset[TAIL_INDEX_W-1:0];
      walk_llr_req_o.tail_wr_data[l]  = x_sum[l];
    end
  end

endmodule
