// Window LIFO of a SISO engine: two windows of forward results by pair, read back in reverse.
module kfec_siso_lifo
  import kfec_pkg::*;
  import kfec_turbo_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic siso_lifo_clear_i,
    input logic siso_lifo_start_i,
    input logic [M_W-1:0] siso_lifo_m_i,  // segment length in steps, a multiple of 4
    // push side
    input logic fwd_lifo_push_valid_i,
    input kfec_siso_entry_t fwd_lifo_push_entry_i,
    output logic lifo_siso_push_last_o,  // the segment's last pair is pushed
    // window taken by the pop side, one cycle before its first read
    output logic lifo_siso_load_o,
    output logic [NW_W-1:0] lifo_siso_load_window_o,
    output logic lifo_siso_load_last_o,  // the window is the segment's last
    // pop issue, one cycle before the RAM data
    output logic lifo_siso_issue_first_o,  // first read of a window
    output logic lifo_siso_issue_last_o,
    // popped entry, registered
    output logic lifo_bwd_pop_valid_o,
    output kfec_siso_entry_t lifo_bwd_pop_entry_o,
    output logic lifo_bwd_pop_first_o,
    output logic lifo_bwd_pop_end_o,
    output logic [NW_W-1:0] lifo_bwd_pop_window_o,
    output logic lifo_siso_busy_o
);

  // Window waiting for the pop side.
  typedef struct packed {
    logic             half;
    logic [WIN_W-1:0] top;     // index of its last pair
    logic [NW_W-1:0]  window;
    logic             last;
  } lifo_window_t;

  // PUSH SIDE
  logic         [     PAIR_W-1:0] push_k_q;  // pair index in the segment
  logic         [     PAIR_W-1:0] push_last_k;
  logic                           push_en;
  logic                           push_open_q;  // the window being pushed holds pairs
  logic                           push_window_end;
  logic                           push_segment_end;
  lifo_window_t                   push_window;

  // POP SIDE
  logic                           pop_active_q;
  logic                           pop_first_q;
  logic                           pop_half_q;
  logic         [       NW_W-1:0] pop_number_q;  // window index in the segment
  logic                           pop_last_q;
  logic         [      WIN_W-1:0] pop_index_q;
  logic                           pop_ending;
  logic                           pop_free;
  logic                           pop_load;
  lifo_window_t                   pop_load_window;
  logic                           pend_valid_q;
  lifo_window_t                   pend_window_q;

  // READ PIPELINE
  logic         [LIFO_ADDR_W-1:0] ram_rd_addr;
  logic         [     LIFO_W-1:0] ram_rd_data;
  logic         [LIFO_ADDR_W-1:0] ram_wr_addr;
  logic                           read_valid_s1;
  logic                           read_first_s1;
  logic                           read_end_s1;
  logic         [       NW_W-1:0] read_window_s1;

  // PUSH COUNTER
  assign push_en = fwd_lifo_push_valid_i && !siso_lifo_clear_i;
  assign push_last_k = siso_lifo_m_i[M_W-1:1] - PAIR_W'(1);
  assign push_segment_end = (push_k_q == push_last_k);
  assign push_window_end = push_en && (push_k_q[WIN_W-1:0] == '1 || push_segment_end);
  assign push_window = '{
          half: push_k_q[WIN_W],
          top: push_k_q[WIN_W-1:0],
          window: NW_W'(push_k_q >> WIN_W),
          last: push_segment_end
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_k_q <= '0;
    end else if (siso_lifo_start_i || siso_lifo_clear_i) begin
      push_k_q <= '0;
    end else if (push_en) begin
      push_k_q <= push_k_q + PAIR_W'(1);
    end
  end

  // A window that is only partly pushed counts as work in flight, because the fetch may
  // pause inside a window.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_open_q <= 1'b0;
    end else if (siso_lifo_start_i || siso_lifo_clear_i) begin
      push_open_q <= 1'b0;
    end else if (push_en) begin
      push_open_q <= !push_window_end;
    end
  end

  assign lifo_siso_push_last_o = push_en && push_segment_end;

  // POP SEQUENCE
  // A full window ends in the cycle its predecessor pops its last entry, so the pop side
  // runs without gaps; only a short last window waits in the pending register.
  assign pop_ending            = pop_active_q && (pop_index_q == '0);
  assign pop_free              = !pop_active_q || pop_ending;
  assign pop_load              = pop_free && (push_window_end || pend_valid_q);
  assign pop_load_window       = pend_valid_q ? pend_window_q : push_window;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_active_q <= 1'b0;
      pop_first_q  <= 1'b0;
      pend_valid_q <= 1'b0;
    end else if (siso_lifo_start_i || siso_lifo_clear_i) begin
      pop_active_q <= 1'b0;
      pop_first_q  <= 1'b0;
      pend_valid_q <= 1'b0;
    end else begin
      if (pop_load) begin
        pop_active_q <= 1'b1;
        pop_first_q  <= 1'b1;
      end else if (pop_active_q) begin
        pop_active_q <= !pop_ending;
        pop_first_q  <= 1'b0;
      end
      if (push_window_end && !pop_free) begin
        pend_valid_q <= 1'b1;
      end else if (pop_load) begin
        pend_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_half_q    <= 1'b0;
      pop_number_q  <= '0;
      pop_last_q    <= 1'b0;
      pop_index_q   <= '0;
      pend_window_q <= '0;
    end else begin
      if (pop_load) begin
        pop_half_q   <= pop_load_window.half;
        pop_number_q <= pop_load_window.window;
        pop_last_q   <= pop_load_window.last;
        pop_index_q  <= pop_load_window.top;
      end else if (pop_active_q) begin
        pop_index_q <= pop_index_q - WIN_W'(1);
      end
      if (push_window_end && !pop_free) begin
        pend_window_q <= push_window;
      end
    end
  end

  // WINDOW RAM
  // The RAM's read multiplexer selects by address bit 0 in its first level, so both
  // addresses are bit-reversed. The window half, which holds for a whole window, then
  // drives the wide first level, and the pair index, which counts down on every read,
  // switches only the narrow last levels.
  assign ram_wr_addr = {<<{push_k_q[LIFO_ADDR_W-1:0]}};
  assign ram_rd_addr = {<<{{pop_half_q, pop_index_q}}};

  kfec_ram_2p #(
      .DEPTH(LIFO_DEPTH),
      .WIDTH(LIFO_W)
  ) u_window_ram (
      .clk_i    (clk_i),
      .rd_en_i  (pop_active_q),
      .rd_addr_i(ram_rd_addr),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (push_en),
      .wr_addr_i(ram_wr_addr),
      .wr_data_i(fwd_lifo_push_entry_i),
      .wr_mask_i({LIFO_W{1'b1}})
  );

  // READ PIPELINE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_s1 <= 1'b0;
    end else if (siso_lifo_clear_i) begin
      read_valid_s1 <= 1'b0;
    end else begin
      read_valid_s1 <= pop_active_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_active_q) begin
      read_first_s1  <= pop_first_q;
      read_end_s1    <= pop_ending;
      read_window_s1 <= pop_number_q;
    end
  end

  // OUTPUTS
  assign lifo_siso_load_o        = pop_load;
  assign lifo_siso_load_window_o = pop_load_window.window;
  assign lifo_siso_load_last_o   = pop_load_window.last;
  assign lifo_siso_issue_first_o = pop_active_q && pop_first_q;
  assign lifo_siso_issue_last_o  = pop_last_q;
  assign lifo_bwd_pop_valid_o    = read_valid_s1;
  assign lifo_bwd_pop_entry_o    = ram_rd_data;
  assign lifo_bwd_pop_first_o    = read_first_s1;
  assign lifo_bwd_pop_end_o      = read_end_s1;
  assign lifo_bwd_pop_window_o   = read_window_s1;
  assign lifo_siso_busy_o        = push_open_q || pop_active_q || pend_valid_q || read_valid_s1;

endmodule
