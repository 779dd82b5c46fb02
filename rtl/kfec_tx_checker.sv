// Stream and job checks of the transmit path, bound into kfec_tx_path.
// The records are passed whole, and only some of their fields are checked.
// verilator lint_off UNUSEDSIGNAL
module kfec_tx_checker
  import kfec_pkg::*;
  import kfec_tx_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic              [NUM_TAGS-1:0] job_kill_i,
    input logic                             fetch_tx_job_valid_i,
    input logic                             tx_fetch_job_ready_o,
    input kfec_job_t                        fetch_tx_job_i,
    input logic                             tx_dma_rd_req_valid_o,
    input logic                             dma_tx_rd_req_ready_i,
    input kfec_dma_req_t                    tx_dma_rd_req_o,
    input logic                             dma_tx_rd_beat_valid_i,
    input logic                             tx_dma_rd_beat_ready_o,
    input kfec_dma_rd_beat_t                dma_tx_rd_beat_i,
    input logic                             tx_dma_wr_req_valid_o,
    input logic                             dma_tx_wr_req_ready_i,
    input kfec_dma_req_t                    tx_dma_wr_req_o,
    input logic                             tx_dma_wr_beat_valid_o,
    input logic                             dma_tx_wr_beat_ready_i,
    input kfec_dma_wr_beat_t                tx_dma_wr_beat_o,
    input logic                             dma_tx_wr_done_valid_i,
    input kfec_dma_wr_done_t                dma_tx_wr_done_i,
    input logic                             tx_sched_result_valid_o,
    input kfec_result_t                     tx_sched_result_o,
    input logic                             tx_busy_o,
    input kfec_job_t                        job_q,
    input logic                             job_start,
    input logic                             seg_rd_error,
    input logic                             rm_coded_release,
    input logic                             seg_enc_blk_valid,
    input logic                             enc_seg_blk_ready,
    input kfec_tx_blk_t                     seg_enc_blk,
    input logic                             enc_rm_valid,
    input logic                             rm_enc_ready,
    input kfec_tx_coded_t                   enc_rm_coded,
    input logic                             turbo_busy,
    input logic                             cc_busy,
    input logic                             turbo_rm_valid,
    input logic                             cc_rm_valid,
    input logic                             coded_busy_q,
    input logic                             enc_coded_wr_en,
    input logic                             rm_coded_rd_en
);

  // CHECK ENABLE
  bit checks_on;

  kfec_check_enable u_check_enable (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .checks_on_o(checks_on),
      .started_o  ()
  );

  localparam int unsigned BEAT_COUNT_W = DMA_LEN_W;

  // VALID AND READY
  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fetch_tx_job_valid_i && !tx_fetch_job_ready_o |=>
      fetch_tx_job_valid_i && $stable(
      fetch_tx_job_i
  ))
  else $error("job offer changed before it was taken");

  a_rd_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    tx_dma_rd_req_valid_o && !dma_tx_rd_req_ready_i |=>
      tx_dma_rd_req_valid_o && $stable(
      tx_dma_rd_req_o
  ))
  else $error("read request changed before it was taken");

  a_rd_beat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    dma_tx_rd_beat_valid_i && !tx_dma_rd_beat_ready_o |=>
      dma_tx_rd_beat_valid_i && $stable(
      dma_tx_rd_beat_i
  ))
  else $error("read beat changed before it was taken");

  a_wr_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    tx_dma_wr_req_valid_o && !dma_tx_wr_req_ready_i |=>
      tx_dma_wr_req_valid_o && $stable(
      tx_dma_wr_req_o
  ))
  else $error("write request changed before it was taken");

  a_wr_beat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    tx_dma_wr_beat_valid_o && !dma_tx_wr_beat_ready_i |=>
      tx_dma_wr_beat_valid_o && $stable(
      tx_dma_wr_beat_o
  ))
  else $error("write beat changed before it was taken");

  a_blk_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    seg_enc_blk_valid && !enc_seg_blk_ready |=> seg_enc_blk_valid && $stable(
      seg_enc_blk
  ))
  else $error("code-block record changed before it was taken");

  a_coded_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    enc_rm_valid && !rm_enc_ready |=> enc_rm_valid && $stable(
      enc_rm_coded
  ))
  else $error("coded-block record changed before it was taken");

  // KNOWN CONTROLS
  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !$isunknown(
      {
        tx_fetch_job_ready_o,
        tx_dma_rd_req_valid_o,
        tx_dma_rd_beat_ready_o,
        tx_dma_wr_req_valid_o,
        tx_dma_wr_beat_valid_o,
        tx_sched_result_valid_o,
        tx_busy_o
      }
  ))
  else $error("transmit path control output unknown");

  // ENCODERS
  a_one_encoder :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !(turbo_busy && cc_busy))
  else $error("both encoders busy");

  a_one_coded :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !(turbo_rm_valid && cc_rm_valid))
  else $error("both encoders offer a coded block");

  a_coded_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    enc_coded_wr_en |-> coded_busy_q)
  else $error("coded memory written without being claimed");

  a_coded_no_overlap :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !(enc_coded_wr_en && rm_coded_rd_en))
  else $error("coded memory written and walked in one cycle");

  // READ BEATS
  int unsigned                 rd_beats_expected;
  int unsigned                 rd_beats_seen;
  int unsigned                 rd_open;
  logic        [DMA_LEN_W-1:0] rd_len_queue      [$];

  always_comb begin
    rd_beats_expected = (rd_len_queue.size() == 0) ? 0 : (int'(rd_len_queue[0]) + 7) >> 3;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_len_queue.delete();
      rd_beats_seen <= 0;
      rd_open <= 0;
    end else begin
      if (tx_dma_rd_req_valid_o && dma_tx_rd_req_ready_i) begin
        rd_len_queue.push_back(tx_dma_rd_req_o.len);
      end
      if (dma_tx_rd_beat_valid_i && tx_dma_rd_beat_ready_o) begin
        if (rd_len_queue.size() == 0) begin
          $error("read beat without an outstanding request");
        end else begin
          if (dma_tx_rd_beat_i.last != (rd_beats_seen + 1 == rd_beats_expected)) begin
            $error("read beat %0d of %0d with last %0b", rd_beats_seen + 1, rd_beats_expected,
                   dma_tx_rd_beat_i.last);
          end
          if (dma_tx_rd_beat_i.last) begin
            void'(rd_len_queue.pop_front());
            rd_beats_seen <= 0;
          end else begin
            rd_beats_seen <= rd_beats_seen + 1;
          end
        end
      end
      rd_open <= rd_len_queue.size();
    end
  end

  a_rd_req_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    tx_dma_rd_req_valid_o |-> (tx_dma_rd_req_o.len != '0) && (tx_dma_rd_req_o.len <= 64)
      && (tx_dma_rd_req_o.tag == job_q.tag))
  else $error("read request length %0d or tag out of range", tx_dma_rd_req_o.len);

  // WRITE BEATS
  logic        [BEAT_COUNT_W-1:0] wr_beats_left_q;
  logic                           wr_open_q;
  logic        [       TAG_W-1:0] wr_tag_queue    [$];
  int unsigned                    wr_done_owed;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_beats_left_q <= '0;
      wr_open_q       <= 1'b0;
      wr_tag_queue.delete();
      wr_done_owed <= 0;
    end else begin
      if (tx_dma_wr_req_valid_o && dma_tx_wr_req_ready_i) begin
        wr_beats_left_q <= BEAT_COUNT_W'((32'(tx_dma_wr_req_o.len) + 7) >> 3);
        wr_open_q       <= 1'b1;
        wr_tag_queue.push_back(tx_dma_wr_req_o.tag);
      end
      if (tx_dma_wr_beat_valid_o && dma_tx_wr_beat_ready_i) begin
        if (!wr_open_q) begin
          $error("write beat before its request was taken");
        end else if (tx_dma_wr_beat_o.last != (wr_beats_left_q == BEAT_COUNT_W'(1))) begin
          $error("write beat with %0d left has last %0b", wr_beats_left_q, tx_dma_wr_beat_o.last);
        end
        wr_beats_left_q <= wr_beats_left_q - BEAT_COUNT_W'(1);
        if (tx_dma_wr_beat_o.last) wr_open_q <= 1'b0;
      end
      if (dma_tx_wr_done_valid_i) begin
        if (wr_tag_queue.size() == 0) begin
          $error("write done without a request");
        end else begin
          if (dma_tx_wr_done_i.tag != wr_tag_queue[0]) begin
            $error("write done for tag %0d, expected %0d", dma_tx_wr_done_i.tag, wr_tag_queue[0]);
          end
          void'(wr_tag_queue.pop_front());
        end
      end
      wr_done_owed <= wr_tag_queue.size();
    end
  end

  a_wr_req_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    tx_dma_wr_req_valid_o |-> (tx_dma_wr_req_o.len != '0) && (tx_dma_wr_req_o.tag == job_q.tag)
      && (tx_dma_wr_req_o.addr == job_q.output_addr))
  else $error("write request length, tag or address wrong");

  a_wr_one_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    tx_dma_wr_req_valid_o |-> !wr_open_q)
  else $error("second write request while beats are owed");

  // RESULTS
  int unsigned jobs_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs_open <= 0;
    end else begin
      jobs_open <= jobs_open + ((fetch_tx_job_valid_i && tx_fetch_job_ready_o) ? 1 : 0)
          - (tx_sched_result_valid_o ? 1 : 0);
    end
  end

  a_one_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) jobs_open <= 1)
  else $error("more than one job in the transmit path");

  a_result_for_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    tx_sched_result_valid_o |-> (jobs_open == 1) && (tx_sched_result_o.tag == job_q.tag))
  else $error("result without a job, or for the wrong tag");

  a_result_after_transfers :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    tx_sched_result_valid_o |-> !wr_open_q && (wr_done_owed == 0) && (rd_open == 0)
      && !dma_tx_rd_beat_valid_i
      && !tx_dma_rd_req_valid_o && !tx_dma_wr_req_valid_o && !tx_dma_wr_beat_valid_o)
  else $error("result while transfers of the job are open");

  a_result_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    tx_sched_result_valid_o |=> !tx_sched_result_valid_o)
  else $error("result held for more than one cycle");

  a_idle_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !tx_busy_o |-> !tx_dma_rd_req_valid_o && !tx_dma_wr_req_valid_o && !tx_dma_wr_beat_valid_o)
  else $error("idle transmit path drives a request");

  // STARTED JOB
  // The stages work for a job only between its start and its result, so
  // nothing is left to run under the tag once its result is sent.
  logic job_started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_started_q <= 1'b0;
    end else if (job_start || tx_sched_result_valid_o) begin
      job_started_q <= job_start;
    end
  end

  // The start is decided a cycle before the stages see it, so the kill is
  // checked in that cycle. A kill in the start cycle itself is a drop.
  logic launch_killed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launch_killed_q <= 1'b0;
    end else begin
      launch_killed_q <= job_kill_i[job_q.tag];
    end
  end

  a_start_not_killed :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    job_start |-> !launch_killed_q)
  else $error("job started after its kill was raised");

  a_work_in_started_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    tx_dma_rd_req_valid_o || tx_dma_wr_req_valid_o || tx_dma_wr_beat_valid_o || enc_coded_wr_en
      || rm_coded_rd_en |-> job_started_q)
  else $error("transfer or work outside a started job");

  // FINISHED BLOCKS
  // The result counts the blocks whose walk ended before the job was dropped, and a
  // job that no kill or read error reached counts all C of them.
  logic       job_dropped_q;
  logic [7:0] coded_taken_q;
  logic [7:0] walks_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_dropped_q <= 1'b0;
      coded_taken_q <= '0;
      walks_done_q  <= '0;
    end else if (fetch_tx_job_valid_i && tx_fetch_job_ready_o) begin
      job_dropped_q <= job_kill_i[fetch_tx_job_i.tag];
      coded_taken_q <= '0;
      walks_done_q  <= '0;
    end else begin
      // The read error flag of the previous job clears only at the start.
      if (job_kill_i[job_q.tag] || (job_started_q && seg_rd_error)) job_dropped_q <= 1'b1;
      if (enc_rm_valid && rm_enc_ready) coded_taken_q <= coded_taken_q + 8'd1;
      if (rm_coded_release) walks_done_q <= walks_done_q + 8'd1;
    end
  end

  a_result_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    tx_sched_result_valid_o |-> (tx_sched_result_o.cb_count == walks_done_q)
      && (walks_done_q <= coded_taken_q) && (coded_taken_q <= 8'(job_q.c)))
  else
    $error(
        "result counts %0d blocks, %0d walks ended of %0d taken",
        tx_sched_result_o.cb_count,
        walks_done_q,
        coded_taken_q
    );

  a_result_whole_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    tx_sched_result_valid_o && !job_dropped_q |-> (tx_sched_result_o.cb_count == 8'(job_q.c)))
  else $error("job never dropped counts %0d of %0d blocks", tx_sched_result_o.cb_count, job_q.c);

  // Every accepted job gives exactly one result.
  // verilator lint_off VARHIDDEN
  a_job_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fetch_tx_job_valid_i && tx_fetch_job_ready_o |-> s_eventually tx_sched_result_valid_o)
  else $error("job without a result");
  // verilator lint_on VARHIDDEN

endmodule
// verilator lint_on UNUSEDSIGNAL

bind kfec_tx_path kfec_tx_checker u_tx_checker (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .job_kill_i             (job_kill_i),
    .fetch_tx_job_valid_i   (fetch_tx_job_valid_i),
    .tx_fetch_job_ready_o   (tx_fetch_job_ready_o),
    .fetch_tx_job_i         (fetch_tx_job_i),
    .tx_dma_rd_req_valid_o  (tx_dma_rd_req_valid_o),
    .dma_tx_rd_req_ready_i  (dma_tx_rd_req_ready_i),
    .tx_dma_rd_req_o        (tx_dma_rd_req_o),
    .dma_tx_rd_beat_valid_i (dma_tx_rd_beat_valid_i),
    .tx_dma_rd_beat_ready_o (tx_dma_rd_beat_ready_o),
    .dma_tx_rd_beat_i       (dma_tx_rd_beat_i),
    .tx_dma_wr_req_valid_o  (tx_dma_wr_req_valid_o),
    .dma_tx_wr_req_ready_i  (dma_tx_wr_req_ready_i),
    .tx_dma_wr_req_o        (tx_dma_wr_req_o),
    .tx_dma_wr_beat_valid_o (tx_dma_wr_beat_valid_o),
    .dma_tx_wr_beat_ready_i (dma_tx_wr_beat_ready_i),
    .tx_dma_wr_beat_o       (tx_dma_wr_beat_o),
    .dma_tx_wr_done_valid_i (dma_tx_wr_done_valid_i),
    .dma_tx_wr_done_i       (dma_tx_wr_done_i),
    .tx_sched_result_valid_o(tx_sched_result_valid_o),
    .tx_sched_result_o      (tx_sched_result_o),
    .tx_busy_o              (tx_busy_o),
    .job_q                  (job_q),
    .job_start              (job_start),
    .seg_rd_error           (seg_rd_error),
    .rm_coded_release       (rm_coded_release),
    .seg_enc_blk_valid      (seg_enc_blk_valid),
    .enc_seg_blk_ready      (enc_seg_blk_ready),
    .seg_enc_blk            (seg_enc_blk),
    .enc_rm_valid           (enc_rm_valid),
    .rm_enc_ready           (rm_enc_ready),
    .enc_rm_coded           (enc_rm_coded),
    .turbo_busy             (turbo_busy),
    .cc_busy                (cc_busy),
    .turbo_rm_valid         (turbo_rm_valid),
    .cc_rm_valid            (cc_rm_valid),
    .coded_busy_q           (coded_busy_q),
    .enc_coded_wr_en        (enc_coded_wr_en),
    .rm_coded_rd_en         (rm_coded_rd_en)
);
