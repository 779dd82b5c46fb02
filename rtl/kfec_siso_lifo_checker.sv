// Overflow, underflow and window-load checks of the window LIFO, bound into kfec_siso_lifo.
module kfec_siso_lifo_checker
  import kfec_pkg::*;
  import kfec_turbo_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              siso_lifo_start_i,
    input logic              siso_lifo_clear_i,
    input logic [   M_W-1:0] siso_lifo_m_i,
    input logic              push_en,
    input logic [PAIR_W-1:0] push_k_q,
    input logic              push_window_end,
    input logic              pop_active_q,
    input logic              pop_half_q,
    input logic [ WIN_W-1:0] pop_index_q,
    input logic              pend_valid_q,
    input logic              pop_load,
    input logic [  NW_W-1:0] pop_load_number,
    input logic              pop_load_last,
    input logic              pop_first_q,
    input logic [  NW_W-1:0] pop_number_q,
    input logic              pop_last_q
);

  // CHECK ENABLE
  bit checks_on;

  kfec_check_enable u_check_enable (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .checks_on_o(checks_on),
      .started_o  ()
  );

  localparam int unsigned COUNT_W = WIN_W + 2;

  logic [1:0][COUNT_W-1:0] fill_q;  // entries written and not yet read, per window half
  logic [1:0]              closed_q;  // the half holds a whole window
  logic                    push_half;
  logic [1:0]              push_here;
  logic [1:0]              pop_here;
  logic [1:0]              windows_open_q;  // windows closed by the push side and not yet popped
  logic                    pop_done;

  assign push_half = push_k_q[WIN_W];

  // OCCUPANCY MODEL
  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      push_here[h] = push_en && (push_half == h[0]);
      pop_here[h]  = pop_active_q && (pop_half_q == h[0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q   <= '0;
      closed_q <= '0;
    end else if (siso_lifo_start_i || siso_lifo_clear_i) begin
      fill_q   <= '0;
      closed_q <= '0;
    end else begin
      for (int unsigned h = 0; h < 2; h++) begin
        fill_q[h] <= fill_q[h] + COUNT_W'(push_here[h]) - COUNT_W'(pop_here[h]);
        if (push_here[h] && push_window_end) begin
          closed_q[h] <= 1'b1;
        end else if (pop_here[h] && (pop_index_q == '0)) begin
          closed_q[h] <= 1'b0;
        end
      end
    end
  end

  // WINDOW ACCOUNTING
  assign pop_done = pop_active_q && (pop_index_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      windows_open_q <= '0;
    end else if (siso_lifo_start_i || siso_lifo_clear_i) begin
      windows_open_q <= '0;
    end else begin
      windows_open_q <= windows_open_q + 2'(push_window_end) - 2'(pop_done);
    end
  end

  a_push_in_segment :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    push_en |-> push_k_q < PAIR_W'(siso_lifo_m_i >> 1))
  else $error("window LIFO push past the segment end");

  a_pop_while_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    pop_active_q == (windows_open_q != '0))
  else
    $error(
        "backward unit %s with %0d windows waiting",
        pop_active_q ? "reads" : "idles",
        windows_open_q
    );

  a_pending_second :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    pend_valid_q == (windows_open_q == 2'd2))
  else $error("pending window does not match %0d windows waiting", windows_open_q);

  // OVERFLOW AND UNDERFLOW
  a_push_open_half :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    push_en |-> !closed_q[push_half] && (fill_q[push_half] < COUNT_W'(WIN_PAIRS)))
  else $error("window LIFO overflow: push into a half that still holds a window");

  a_pop_closed_half :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    pop_active_q |-> closed_q[pop_half_q] && (fill_q[pop_half_q] == COUNT_W'(pop_index_q) + 1))
  else $error("window LIFO underflow: read of an entry not written");

  a_pending_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    push_window_end |-> !pend_valid_q)
  else $error("two windows wait for the backward unit");

  a_pending_behind_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    pend_valid_q |-> pop_active_q)
  else $error("pending window while the backward unit is free");

  // WINDOW LOAD
  // The window that the pop side takes is announced a cycle before its first read,
  // early enough for the NII read of its start vector.
  logic            load_q;
  logic [NW_W-1:0] load_number_q;
  logic            load_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= 1'b0;
    end else begin
      load_q <= pop_load && !siso_lifo_start_i && !siso_lifo_clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    load_number_q <= pop_load_number;
    load_last_q   <= pop_load_last;
  end

  a_load_then_first_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    load_q == (pop_active_q && pop_first_q))
  else $error("first read of a window without its load a cycle before, or the reverse");

  a_load_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    load_q |-> pop_number_q == load_number_q && pop_last_q == load_last_q)
  else $error("window %0d read after window %0d was announced", pop_number_q, load_number_q);

endmodule

bind kfec_siso_lifo kfec_siso_lifo_checker u_lifo_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .siso_lifo_start_i(siso_lifo_start_i),
    .siso_lifo_clear_i(siso_lifo_clear_i),
    .siso_lifo_m_i    (siso_lifo_m_i),
    .push_en          (push_en),
    .push_k_q         (push_k_q),
    .push_window_end  (push_window_end),
    .pop_active_q     (pop_active_q),
    .pop_half_q       (pop_half_q),
    .pop_index_q      (pop_index_q),
    .pend_valid_q     (pend_valid_q),
    .pop_load         (pop_load),
    .pop_load_number  (pop_load_window.window),
    .pop_load_last    (pop_load_window.last),
    .pop_first_q      (pop_first_q),
    .pop_number_q     (pop_number_q),
    .pop_last_q       (pop_last_q)
);
