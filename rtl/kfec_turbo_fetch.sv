// Pair issue of the turbo decoder: interleaver addresses, memory reads and the bank crossbar.
module kfec_turbo_fetch
  import kfec_pkg::*;
  import kfec_turbo_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // half-iteration control
    input logic ctrl_fetch_start_i,  // pulse
    input logic ctrl_fetch_clear_i,
    input logic [K_W-1:0] ctrl_fetch_k_i,  // held for the block
    input logic [K_W-1:0] ctrl_fetch_f1_i,
    input logic [K_W-1:0] ctrl_fetch_f2_i,
    input logic [M_W-1:0] ctrl_fetch_m_i,
    input logic ctrl_fetch_half_i,  // LLR buffer half
    input logic ctrl_fetch_code_i,  // held for the half-iteration
    input logic ctrl_fetch_first_i,  // first half-iteration
    // LLR buffer
    output logic dec_llr_rd_en_o,
    output logic dec_llr_rd_half_o,
    output logic [PAIR-1:0][LLR_OFFSET_W-1:0] dec_llr_rd_sys_offset_o,
    output logic [LLR_OFFSET_W-1:0] dec_llr_rd_par_offset_o,
    input logic [LLR_BANKS-1:0][LLR_W-1:0] llr_dec_rd_sys_data_i,
    input logic [LLR_BANKS-1:0][2*LLR_W-1:0] llr_dec_rd_par_data_i,
    // extrinsic memory
    output logic fetch_mem_ext_rd_en_o,
    output logic [PAIR-1:0][LLR_OFFSET_W-1:0] fetch_mem_ext_rd_offset_o,  // [parity]
    input logic [LLR_BANKS-1:0][EXT_WORD_W-1:0] mem_fetch_ext_rd_data_i,  // [bank], registered
    // engines
    output logic fetch_siso_pair_valid_o,
    output kfec_siso_pair_t [1:0] fetch_siso_pair_o,  // [engine]
    output logic fetch_ctrl_busy_o
);

  localparam int unsigned ENGINES = 2;

  // ISSUE
  logic                                      issue_active_q;
  logic [LLR_OFFSET_W-1:0]                   issue_k_q;  // pair index in the segment
  logic                                      issue_last;
  logic                                      issue_go;
  logic                                      agen_start;
  logic                                      agen_advance;
  logic                                      agen_valid;
  logic [        PAIR-1:0][         K_W-1:0] agen_index;
  logic [        PAIR-1:0][         K_W-1:0] issue_position;  // engine 0, per parity
  logic [        PAIR-1:0]                   issue_swap;  // engine 0 reads segment half 1
  logic [        PAIR-1:0][LLR_OFFSET_W-1:0] issue_offset;

  // READ PIPELINE
  logic                                      read_valid_f1;
  logic                                      read_valid_f2;
  logic                                      read_valid_f3;
  logic [        PAIR-1:0]                   read_swap_f1;
  logic [        PAIR-1:0]                   read_swap_f2;
  logic [        PAIR-1:0]                   read_swap_f3;
  logic [        PAIR-1:0][LLR_OFFSET_W-1:0] read_offset_f1;
  logic [        PAIR-1:0][LLR_OFFSET_W-1:0] read_offset_f2;
  logic [        PAIR-1:0][LLR_OFFSET_W-1:0] read_offset_f3;
  logic [LLR_OFFSET_W-1:0]                   read_k_f1;

  // INTERLEAVER
  // The generator is restarted with every natural half-iteration and holds pi(0), pi(1)
  // until the interleaved half-iteration after it advances it.
  assign agen_start   = ctrl_fetch_start_i && !ctrl_fetch_code_i;
  assign agen_advance = issue_go && ctrl_fetch_code_i;

  kfec_qpp_agen #(
      .LANES(PAIR)
  ) u_agen (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (agen_start),
      .k_i      (ctrl_fetch_k_i),
      .f1_i     (ctrl_fetch_f1_i),
      .f2_i     (ctrl_fetch_f2_i),
      .advance_i(agen_advance),
      .valid_o  (agen_valid),
      .index_o  (agen_index)
  );

  // PAIR COUNTER
  // An interleaved pair waits for the generator; it is always ready, having been
  // started a whole half-iteration earlier.
  assign issue_go   = issue_active_q && (agen_valid || !ctrl_fetch_code_i);
  assign issue_last = (issue_k_q == LLR_OFFSET_W'((ctrl_fetch_m_i >> 1) - M_W'(1)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_active_q <= 1'b0;
      issue_k_q      <= '0;
    end else if (ctrl_fetch_clear_i) begin
      issue_active_q <= 1'b0;
      issue_k_q      <= '0;
    end else if (ctrl_fetch_start_i) begin
      issue_active_q <= 1'b1;
      issue_k_q      <= '0;
    end else if (issue_go) begin
      issue_active_q <= !issue_last;
      issue_k_q      <= issue_k_q + LLR_OFFSET_W'(1);
    end
  end

  // POSITIONS
  // Engine 0 reads position x of parity b, engine 1 x + M mod K: the same offset of
  // parity bank b in the other segment half.
  always_comb begin
    for (int unsigned b = 0; b < PAIR; b++) begin
      logic [K_W:0] diff;
      issue_position[b] = ctrl_fetch_code_i ? agen_index[b] : K_W'({issue_k_q, b[0]});
      diff              = {1'b0, issue_position[b]} - {1'b0, K_W'(ctrl_fetch_m_i)};
      issue_swap[b]     = !diff[K_W];
      issue_offset[b]   = issue_swap[b] ? diff[M_W-1:1] : issue_position[b][M_W-1:1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_f1 <= 1'b0;
      read_valid_f2 <= 1'b0;
      read_valid_f3 <= 1'b0;
    end else if (ctrl_fetch_clear_i) begin
      read_valid_f1 <= 1'b0;
      read_valid_f2 <= 1'b0;
      read_valid_f3 <= 1'b0;
    end else begin
      read_valid_f1 <= issue_go;
      read_valid_f2 <= read_valid_f1;
      read_valid_f3 <= read_valid_f2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_go) begin
      read_swap_f1   <= issue_swap;
      read_offset_f1 <= issue_offset;
      read_k_f1      <= issue_k_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_f1) begin
      read_swap_f2   <= read_swap_f1;
      read_offset_f2 <= read_offset_f1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_f2) begin
      read_swap_f3   <= read_swap_f2;
      read_offset_f3 <= read_offset_f2;
    end
  end

  // MEMORY READS
  assign dec_llr_rd_en_o           = read_valid_f1;
  assign dec_llr_rd_half_o         = ctrl_fetch_half_i;
  assign dec_llr_rd_sys_offset_o   = read_offset_f1;
  assign dec_llr_rd_par_offset_o   = read_k_f1;
  assign fetch_mem_ext_rd_en_o     = read_valid_f1 && !ctrl_fetch_first_i;
  assign fetch_mem_ext_rd_offset_o = read_offset_f1;

  // CROSSBAR
  // Parity b of engine e sits in bank 2 (e ^ swap_b) + b of the systematic and extrinsic
  // memories, and parity is read in natural order from bank 2 e + b.
  always_comb begin
    for (int unsigned e = 0; e < ENGINES; e++) begin
      for (int unsigned b = 0; b < PAIR; b++) begin
        logic                  half;
        logic [           1:0] bank;
        logic [EXT_WORD_W-1:0] ext_word;
        logic [   2*LLR_W-1:0] par_word;
        half = e[0] ^ read_swap_f3[b];
        bank = {half, b[0]};
        ext_word = mem_fetch_ext_rd_data_i[bank];
        par_word = llr_dec_rd_par_data_i[{e[0], b[0]}];
        fetch_siso_pair_o[e][b].ls = llr_dec_rd_sys_data_i[bank];
        fetch_siso_pair_o[e][b].la = ctrl_fetch_first_i ? '0 : ext_word[EXT_W-1:0];
        fetch_siso_pair_o[e][b].lp = ctrl_fetch_code_i ? par_word[2*LLR_W-1:LLR_W]
            : par_word[LLR_W-1:0];
        fetch_siso_pair_o[e][b].pos = '{
            ref_bit: ext_word[EXT_BIT_D2],
            half: half,
            offset: read_offset_f3[b]
        };
      end
    end
  end

  // OUTPUTS
  assign fetch_siso_pair_valid_o = read_valid_f3;
  assign fetch_ctrl_busy_o = issue_active_q || read_valid_f1 || read_valid_f2 || read_valid_f3;

endmodule
