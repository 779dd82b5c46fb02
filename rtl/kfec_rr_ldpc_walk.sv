// Position counters of the circular-buffer walk over an LDPC codeword.
module kfec_rr_ldpc_walk
  import kfec_pkg::*;
  import kfec_rx_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // code block, held from the prepare to the end of the walk
    input  logic                           ldpc_i,
    input  logic           [ LDPC_Z_W-1:0] z_i,
    input  logic           [LDPC_NB_W-1:0] nb_i,
    input  logic           [ LDPC_N_W-1:0] k0_i,
    input  logic           [      F_W-1:0] filler_i,
    // walk
    input  logic                           prepare_i,     // start the start-position search
    output logic                           ready_o,       // start position found
    input  logic                           load_i,        // walk starts at the start position
    input  logic                           step_i,        // lane 0 taken
    input  logic                           step_both_i,   // lane 1 taken too
    output kfec_ldpc_pos_t [          1:0] lane_pos_o,    // next two positions
    output logic                           lanes_apart_o  // in different banks
);

  // The next position on the circular buffer, which wraps from the end of the codeword to
  // the first position after the filler.
  function automatic kfec_ldpc_pos_t circle_next(kfec_ldpc_pos_t pos, logic [LDPC_NB_W-1:0] nb,
                                                 logic [LDPC_Z_W-1:0] z, logic [LDPC_W_W-1:0] width,
                                                 kfec_ldpc_pos_t wrap);
    if ((pos.column == nb - LDPC_NB_W'(1)) && (pos.row == z - LDPC_Z_W'(1))) begin
      return wrap;
    end
    return ldpc_pos_next(pos, z, width);
  endfunction

  // START SEARCH
  // The start position max(k0, F) and the first position after the filler, F, are split
  // into column and row by subtracting Z once per cycle, at most nb - 1 times.
  logic           [LDPC_N_W-1:0] start_rem_q;
  kfec_ldpc_pos_t                start_pos_q;
  logic           [LDPC_N_W-1:0] fill_rem_q;
  kfec_ldpc_pos_t                fill_pos_q;
  logic           [LDPC_W_W-1:0] width_q;  // W = ceil(Z/8)
  logic                          start_more;
  logic                          fill_more;
  kfec_ldpc_pos_t                start_pos;
  kfec_ldpc_pos_t                fill_pos;

  // WALKER
  kfec_ldpc_pos_t                pos_q;
  kfec_ldpc_pos_t                pos_one;
  kfec_ldpc_pos_t                pos_two;

  // START SEARCH
  assign start_more = (start_rem_q >= LDPC_N_W'(z_i));
  assign fill_more  = (fill_rem_q >= LDPC_N_W'(z_i));
  assign ready_o    = !ldpc_i || (!start_more && !fill_more);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_rem_q <= '0;
      start_pos_q <= '0;
      fill_rem_q  <= '0;
      fill_pos_q  <= '0;
      width_q     <= '0;
    end else if (prepare_i) begin
      start_rem_q <= (k0_i < LDPC_N_W'(filler_i)) ? LDPC_N_W'(filler_i) : k0_i;
      start_pos_q <= '0;
      fill_rem_q  <= LDPC_N_W'(filler_i);
      fill_pos_q  <= '0;
      width_q     <= ldpc_width(z_i);
    end else if (ldpc_i) begin
      if (start_more) begin
        start_rem_q        <= start_rem_q - LDPC_N_W'(z_i);
        start_pos_q.column <= start_pos_q.column + LDPC_NB_W'(1);
        start_pos_q.base   <= start_pos_q.base + LLR_OFFSET_W'(width_q);
      end
      if (fill_more) begin
        fill_rem_q        <= fill_rem_q - LDPC_N_W'(z_i);
        fill_pos_q.column <= fill_pos_q.column + LDPC_NB_W'(1);
        fill_pos_q.base   <= fill_pos_q.base + LLR_OFFSET_W'(width_q);
      end
    end
  end

  always_comb begin
    start_pos     = start_pos_q;
    start_pos.row = LDPC_Z_W'(start_rem_q);
    fill_pos      = fill_pos_q;
    fill_pos.row  = LDPC_Z_W'(fill_rem_q);
  end

  // WALKER
  // Consecutive positions differ in bank except across a column end when Z mod 8 is 1, or
  // across the wrap.
  assign pos_one = circle_next(pos_q, nb_i, z_i, width_q, fill_pos);
  assign pos_two = circle_next(pos_one, nb_i, z_i, width_q, fill_pos);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q <= '0;
    end else if (load_i) begin
      pos_q <= start_pos;
    end else if (step_i) begin
      pos_q <= step_both_i ? pos_two : pos_one;
    end
  end

  assign lane_pos_o[0] = pos_q;
  assign lane_pos_o[1] = pos_one;
  assign lanes_apart_o = (pos_q.row[LDPC_BANK_W-1:0] != pos_one.row[LDPC_BANK_W-1:0]);

endmodule
