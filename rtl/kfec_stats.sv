// Per-queue completion statistics, five saturating counters for each queue.
module kfec_stats
  import kfec_pkg::*;
#(
    parameter int unsigned NUM_STATS = 5,
    parameter int unsigned STAT_W = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // RETIRED COMPLETION ENTRIES
    input logic                    sched_stats_retire_valid_i,
    input logic      [QUEUE_W-1:0] sched_stats_retire_queue_i,
    input kfec_cqe_t               sched_stats_retire_entry_i,

    // REGISTER BANK
    input  logic [NUM_QUEUES-1:0][NUM_STATS-1:0]             csr_stats_write_i,
    input  logic [NUM_QUEUES-1:0]                            csr_stats_clear_i,
    input  logic [    STAT_W-1:0]                            csr_stats_data_i,
    output logic [NUM_QUEUES-1:0][NUM_STATS-1:0][STAT_W-1:0] stats_csr_count_o
);

  // COUNTER INDICES, IN REGISTER ORDER
  localparam int unsigned STAT_JOBS = 0;
  localparam int unsigned STAT_CBS = 1;
  localparam int unsigned STAT_CRC_FAIL = 2;
  localparam int unsigned STAT_ERRORS = 3;
  localparam int unsigned STAT_HALF_ITERS = 4;

  localparam int unsigned INCREMENT_W = $bits(sched_stats_retire_entry_i.half_iters);

  // Only the status, code-block count and half-iterations of an entry are counted.
  logic unused_entry;
  assign unused_entry = ^{sched_stats_retire_entry_i.reserved_12,
      sched_stats_retire_entry_i.cb_crc_fail, sched_stats_retire_entry_i.flags,
      sched_stats_retire_entry_i.sq_index, sched_stats_retire_entry_i.sw_tag};

  // INCREMENTS
  logic [7:0] retire_status;
  logic [NUM_STATS-1:0][INCREMENT_W-1:0] increment;

  assign retire_status = sched_stats_retire_entry_i.status;
  assign increment[STAT_JOBS] = INCREMENT_W'(1);
  assign increment[STAT_CBS] = INCREMENT_W'(sched_stats_retire_entry_i.cb_count);
  assign increment[STAT_CRC_FAIL] = INCREMENT_W'(retire_status == 8'(STATUS_CRC_FAIL));
  assign increment[STAT_ERRORS] = INCREMENT_W'(retire_status == 8'(STATUS_DESC_ERROR)
      || retire_status == 8'(STATUS_BUS_ERROR));
  assign increment[STAT_HALF_ITERS] = sched_stats_retire_entry_i.half_iters;

  // CLOCK GATE
  // A counter changes only in the cycle of its update, write or clear, so the clock has no
  // hangover.
  logic stats_wake;
  logic unused_clock_enable;
  logic stats_clk;

  assign stats_wake = sched_stats_retire_valid_i || |csr_stats_write_i || |csr_stats_clear_i;

  kfec_unit_clock #(
      .HOLD(0)
  ) u_clock (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .wake_i  (stats_wake),
      .clk_o   (stats_clk),
      .clk_en_o(unused_clock_enable)
  );

  // COUNTERS
  // A write or clear in the cycle of an update takes the update on top, so none is lost.
  logic [NUM_QUEUES-1:0][NUM_STATS-1:0][STAT_W-1:0] count_q;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic update_here;

    assign update_here = sched_stats_retire_valid_i && sched_stats_retire_queue_i == QUEUE_W'(q);

    for (genvar s = 0; s < NUM_STATS; s++) begin : g_stat
      logic [STAT_W-1:0] base;
      logic [  STAT_W:0] sum;
      logic              count_en;

      always_comb begin
        if (csr_stats_write_i[q][s]) begin
          base = csr_stats_data_i;
        end else if (csr_stats_clear_i[q]) begin
          base = '0;
        end else begin
          base = count_q[q][s];
        end
      end

      assign sum = {1'b0, base} + (STAT_W + 1)'(update_here ? increment[s] : '0);
      assign count_en = update_here || csr_stats_write_i[q][s] || csr_stats_clear_i[q];

      always_ff @(posedge stats_clk or negedge rst_ni) begin
        if (!rst_ni) begin
          count_q[q][s] <= '0;
        end else if (count_en) begin
          count_q[q][s] <= sum[STAT_W] ? '1 : sum[STAT_W-1:0];
        end
      end
    end
  end

  assign stats_csr_count_o = count_q;

endmodule
