// Saturation, update and clear checks of the statistics counters, bound into kfec_stats.
module kfec_stats_checker
  import kfec_pkg::*;
#(
    parameter int unsigned NUM_STATS = 5,
    parameter int unsigned STAT_W = 32
) (
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input logic                                                  retire_valid_i,
    input logic      [   QUEUE_W-1:0]                            retire_queue_i,
    input kfec_cqe_t                                             retire_entry_i,
    input logic      [NUM_QUEUES-1:0][NUM_STATS-1:0]             write_i,
    input logic      [NUM_QUEUES-1:0]                            clear_i,
    input logic      [    STAT_W-1:0]                            data_i,
    input logic      [NUM_QUEUES-1:0][NUM_STATS-1:0][STAT_W-1:0] count_i
);

  localparam logic [STAT_W-1:0] STAT_MAX = '1;
  localparam int unsigned STAT_JOBS = 0;
  localparam int unsigned STAT_CBS = 1;
  localparam int unsigned STAT_CRC_FAIL = 2;
  localparam int unsigned STAT_ERRORS = 3;
  localparam int unsigned STAT_HALF_ITERS = 4;

  // CHECK ENABLE
  bit   checks_on;
  logic started_q;

  kfec_check_enable u_check_enable (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .checks_on_o(checks_on),
      .started_o  (started_q)
  );

  logic checking;

  assign checking = checks_on && rst_ni && started_q;

  logic unused_entry;
  assign unused_entry = ^{retire_entry_i.reserved_12, retire_entry_i.cb_crc_fail,
      retire_entry_i.flags, retire_entry_i.sq_index, retire_entry_i.sw_tag};

  // EXPECTED INCREMENTS
  // Written from the register description in whole integers, apart from the counters.
  longint unsigned increment[NUM_STATS];

  always_comb begin
    for (int s = 0; s < NUM_STATS; s++) increment[s] = 0;
    increment[STAT_JOBS] = 1;
    increment[STAT_CBS] = longint'(retire_entry_i.cb_count);
    increment[STAT_CRC_FAIL] = (retire_entry_i.status == 8'(STATUS_CRC_FAIL)) ? 1 : 0;
    increment[STAT_ERRORS] = (retire_entry_i.status == 8'(STATUS_DESC_ERROR)
        || retire_entry_i.status == 8'(STATUS_BUS_ERROR)) ? 1 : 0;
    increment[STAT_HALF_ITERS] = longint'(retire_entry_i.half_iters);
  end

  // A write or clear is one register access, so it never meets another in one cycle.
  a_one_access :
  assert property (@(posedge clk_i) !checking || $countones({write_i, clear_i}) <= 1)
  else $error("two statistics writes or clears in one cycle");

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic update;

    assign update = retire_valid_i && retire_queue_i == QUEUE_W'(q);

    for (genvar s = 0; s < NUM_STATS; s++) begin : g_stat
      longint unsigned              base;
      longint unsigned              total;
      logic            [STAT_W-1:0] expected_q;
      logic            [STAT_W-1:0] previous_q;
      logic                         update_q;
      logic                         write_q;
      logic                         clear_q;

      // SHADOW OF THE NEXT VALUE
      always_comb begin
        if (write_i[q][s]) base = longint'(data_i);
        else if (clear_i[q]) base = 0;
        else base = longint'(count_i[q][s]);
        total = base + (update ? increment[s] : 0);
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          expected_q <= '0;
          previous_q <= '0;
          update_q   <= 1'b0;
          write_q    <= 1'b0;
          clear_q    <= 1'b0;
        end else begin
          expected_q <= (total > longint'(STAT_MAX)) ? STAT_MAX : STAT_W'(total);
          previous_q <= count_i[q][s];
          update_q   <= update;
          write_q    <= write_i[q][s];
          clear_q    <= clear_i[q];
        end
      end

      // UPDATES
      a_update_kept :
      assert property (@(posedge clk_i) !checking || !update_q || count_i[q][s] == expected_q)
      else
        $error(
            "queue %0d counter %0d is 0x%0h after an update, expected 0x%0h",
            q,
            s,
            count_i[q][s],
            expected_q
        );

      a_write_plus_update :
      assert property (@(posedge clk_i) !checking || !write_q || count_i[q][s] == expected_q)
      else
        $error(
            "queue %0d counter %0d is 0x%0h after a write, expected 0x%0h",
            q,
            s,
            count_i[q][s],
            expected_q
        );

      a_clear :
      assert property (@(posedge clk_i) !checking || !clear_q || count_i[q][s] == expected_q)
      else
        $error(
            "queue %0d counter %0d is 0x%0h after a clear, expected 0x%0h",
            q,
            s,
            count_i[q][s],
            expected_q
        );

      a_hold :
      assert property (@(posedge clk_i)
        !checking || update_q || write_q || clear_q || count_i[q][s] == previous_q)
      else $error("queue %0d counter %0d changed with no update, write or clear", q, s);

      // SATURATION
      a_saturated :
      assert property (@(posedge clk_i)
        !checking || previous_q != STAT_MAX || write_q || clear_q || count_i[q][s] == STAT_MAX)
      else $error("queue %0d counter %0d wrapped from its maximum", q, s);

      a_no_wrap :
      assert property (@(posedge clk_i)
        !checking || write_q || clear_q || count_i[q][s] >= previous_q)
      else $error("queue %0d counter %0d went down with no write or clear", q, s);
    end
  end

endmodule

bind kfec_stats kfec_stats_checker #(
    .NUM_STATS(NUM_STATS),
    .STAT_W   (STAT_W)
) u_stats_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .retire_valid_i(sched_stats_retire_valid_i),
    .retire_queue_i(sched_stats_retire_queue_i),
    .retire_entry_i(sched_stats_retire_entry_i),
    .write_i       (csr_stats_write_i),
    .clear_i       (csr_stats_clear_i),
    .data_i        (csr_stats_data_i),
    .count_i       (stats_csr_count_o)
);
