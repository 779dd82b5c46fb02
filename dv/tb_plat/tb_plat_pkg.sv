// Models of fetch, paths and DMA, the register driver and the completion scoreboard.
package tb_plat_pkg;
  import kfec_pkg::*;

  // REGISTER MAP
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h014;

  localparam int unsigned SQ_BASE_LO = 'h00;
  localparam int unsigned SQ_BASE_HI = 'h04;
  localparam int unsigned CQ_BASE_LO = 'h08;
  localparam int unsigned CQ_BASE_HI = 'h0C;
  localparam int unsigned RING_SIZE = 'h10;
  localparam int unsigned SQ_TAIL = 'h14;
  localparam int unsigned SQ_HEAD = 'h18;
  localparam int unsigned CQ_TAIL = 'h1C;
  localparam int unsigned CQ_HEAD = 'h20;
  localparam int unsigned CTRL = 'h24;
  localparam int unsigned STATUS = 'h28;
  localparam int unsigned COAL_COUNT = 'h2C;
  localparam int unsigned COAL_TIMER = 'h30;
  localparam int unsigned ERR_ADDR_LO = 'h34;
  localparam int unsigned ERR_ADDR_HI = 'h38;
  localparam int unsigned ERR_INFO = 'h3C;
  localparam int unsigned STAT_JOBS = 'h40;
  localparam int unsigned STAT_CBS = 'h44;
  localparam int unsigned STAT_CRC_FAIL = 'h48;
  localparam int unsigned STAT_ERRORS = 'h4C;
  localparam int unsigned STAT_HALF_ITERS = 'h50;
  localparam int unsigned STAT_RESERVED_FIRST = 'h54;
  localparam int unsigned STAT_RESERVED_LAST = 'h78;
  localparam int unsigned STAT_CLEAR = 'h7C;

  localparam int unsigned NUM_STATS = 5;
  localparam longint unsigned STAT_MAX = 64'hFFFF_FFFF;

  localparam logic [31:0] ID_VALUE = 32'h4B46_4543;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0002;

  localparam int unsigned STATE_IDLE = 0;
  localparam int unsigned STATE_ENABLED = 1;
  localparam int unsigned STATE_DRAINING = 2;
  localparam int unsigned STATE_ERROR = 3;

  localparam int unsigned KIND_FETCH = 1;
  localparam int unsigned KIND_READ = 2;
  localparam int unsigned KIND_WRITE = 3;
  localparam int unsigned KIND_CQE = 4;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  function automatic logic [AXIL_ADDR_W-1:0] queue_reg(int unsigned q, int unsigned offset);
    return AXIL_ADDR_W'('h100 + 'h80 * q + offset);
  endfunction

  // RANDOM NUMBERS
  // A private xorshift generator keeps every run reproducible from its seed alone.
  class plat_rng;
    bit [31:0] state;

    function new(int unsigned seed);
      state = seed ^ 32'h9E37_79B9;
      if (state == 0) state = 1;
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      return low + next() % (high - low + 1);
    endfunction

    function bit chance(int unsigned percent);
      return (next() % 100) < percent;
    endfunction
  endclass

  // JOB PLAN
  // What the models will do with one job, and what was seen of it at the ports.
  class plat_plan;
    int unsigned sw_tag;
    int unsigned queue_id;
    int unsigned sq_index;
    kfec_status_e fetch_status = STATUS_OK;
    bit rx = 1'b1;
    kfec_status_e path_status = STATUS_OK;
    bit tb_crc_checked;
    bit tb_crc_pass;
    bit [7:0] cb_crc_fail;
    bit [15:0] half_iters;
    bit [7:0] cb_count;
    int unsigned fetch_latency = 3;
    int unsigned path_latency = 20;
    int unsigned write_tail = 0;
    int read_error_at = -1;
    int write_error_at = -1;
    bit tail_error;  // the last write response of the tail fails, after the result
    bit late_write;  // write busy rises one cycle after the result
    bit cqe_fail;

    bit dispatched;
    bit aborted;
    bit killed;
    bit cqe_written;
    int tag = -1;
    longint unsigned dispatch_cycle;

    function new(int unsigned sw_tag);
      this.sw_tag = sw_tag;
    endfunction

    function bit bus_error();
      return fetch_status == STATUS_BUS_ERROR || read_error_at >= 0 || write_error_at >= 0
          || tail_error;
    endfunction

    // Expected entry, from the interface specification: bus error, then abort, then own result.
    function kfec_cqe_t expected(bit phase);
      kfec_cqe_t entry;
      kfec_status_e status;
      entry = '0;
      if (bus_error()) status = STATUS_BUS_ERROR;
      else if (aborted) status = STATUS_ABORTED;
      else if (fetch_status != STATUS_OK) status = fetch_status;
      else status = path_status;
      entry.sw_tag = (fetch_status == STATUS_BUS_ERROR) ? 32'h0 : sw_tag;
      entry.sq_index = 16'(sq_index);
      entry.status = 8'(status);
      entry.flags[CQE_FLAG_PHASE] = phase;
      if (fetch_status == STATUS_OK) begin
        entry.flags[CQE_FLAG_TB_CRC_CHECKED] = tb_crc_checked;
        entry.flags[CQE_FLAG_TB_CRC_PASS] = tb_crc_pass;
        entry.half_iters = half_iters;
        entry.cb_crc_fail = cb_crc_fail;
        entry.cb_count = cb_count;
      end
      return entry;
    endfunction

    function void randomize_result(plat_rng rng);
      rx = rng.chance(50);
      path_status = rng.chance(20) ? STATUS_CRC_FAIL : STATUS_OK;
      tb_crc_checked = rng.chance(50);
      tb_crc_pass = tb_crc_checked && rng.chance(70);
      cb_crc_fail = 8'(rng.range(0, 3));
      half_iters = 16'(rng.range(0, 128));
      cb_count = 8'(rng.range(1, 16));
      fetch_latency = rng.range(0, 12);
      path_latency = rng.range(1, 120);
      write_tail = rng.chance(30) ? rng.range(1, 20) : 0;
    endfunction

    // Errors strike before the job would end, so that its stages see the kill.
    function void randomize_errors(plat_rng rng, int unsigned percent);
      if (!rng.chance(percent)) return;
      case (rng.range(
          0, 3
      ))
        0: fetch_status = STATUS_DESC_ERROR;
        1: fetch_status = STATUS_BUS_ERROR;
        2: read_error_at = int'(rng.range(0, path_latency - 1));
        default: write_error_at = int'(rng.range(0, path_latency - 1));
      endcase
    endfunction
  endclass

  // RUNNING PATH JOB
  class plat_path_job;
    plat_plan plan;
    int unsigned tag;
    int unsigned elapsed;
    int unsigned tail;
    int unsigned tail_steps;
    int unsigned kill_wait;
    bit error_sent;
    bit ending;

    function new(plat_plan plan, int unsigned tag);
      this.plan = plan;
      this.tag  = tag;
    endfunction
  endclass

  // ENVIRONMENT
  // One step per clock edge samples the ports, advances every model and drives the inputs,
  // so the timing of each model is exact and free of races between processes.
  class plat_env;
    virtual tb_plat_if vif;
    plat_rng rng;
    byte unsigned memory[longint unsigned];
    plat_plan plans[int unsigned];
    plat_plan tag_plan[NUM_TAGS];
    longint unsigned sq_base[NUM_QUEUES];
    bit [NUM_QUEUES-1:0] hold_mask;
    int unsigned fetch_ready_percent = 80;
    int unsigned req_ready_percent = 80;
    int unsigned beat_ready_percent = 80;
    int unsigned done_latency_min = 0;
    int unsigned done_latency_max = 6;
    int unsigned kill_timeout = 5000;
    bit fetch_stall;
    longint unsigned cycle;
    int unsigned errors;
    int unsigned dispatch_queue_log[$];
    longint unsigned dispatch_cycle_log[$];
    longint unsigned cqe_addr_log[$];
    longint unsigned cqe_done_cycle_log[$];
    int unsigned cqe_count;
    longint unsigned last_entry_dispatch;
    longint unsigned irq_rise_cycle;
    bit irq_seen;

    kfec_dispatch_t fetch_fifo[$];
    bit fetch_active;
    kfec_dispatch_t fetch_current;
    plat_plan fetch_plan;
    int unsigned fetch_count;
    bit [NUM_TAGS-1:0] fetch_busy;
    plat_path_job jobs[$];

    kfec_fetch_result_t fetch_result_queue[$];
    kfec_result_t tx_queue[$];
    kfec_result_t rx_queue[$];
    kfec_dma_error_t rd_error_queue[$];
    kfec_dma_error_t wr_error_queue[$];

    bit req_taken;
    kfec_dma_req_t req_current;
    logic [AXI_DATA_W-1:0] beat_data[2];
    int unsigned beats;
    bit done_wait;
    int unsigned done_count;
    bit [NUM_TAGS-1:0] cqe_busy;

    function new(virtual tb_plat_if vif, plat_rng rng);
      this.vif = vif;
      this.rng = rng;
    endfunction

    function void fail(string message);
      errors++;
      $error("%0t: %s", $time, message);
    endfunction

    // MEMORY
    function void write_bytes(longint unsigned addr, logic [127:0] data, int unsigned count);
      for (int unsigned i = 0; i < count; i++) memory[addr+64'(i)] = data[8*i+:8];
    endfunction

    function logic [127:0] read_bytes(longint unsigned addr, int unsigned count);
      logic [127:0] data;
      data = '0;
      for (int unsigned i = 0; i < count; i++) begin
        data[8*i+:8] = memory.exists(addr + 64'(i)) ? memory[addr+64'(i)] : 8'h00;
      end
      return data;
    endfunction

    function void clear_region(longint unsigned addr, int unsigned count);
      for (int unsigned i = 0; i < count; i++) memory.delete(addr + 64'(i));
    endfunction

    function void write_descriptor(longint unsigned addr, plat_plan plan);
      logic [127:0] head;
      head = '0;
      head[7:0] = plan.rx ? 8'(OP_TURBO_DEC) : 8'(OP_TURBO_ENC);
      head[63:32] = plan.sw_tag;
      write_bytes(addr, head, 16);
      write_bytes(addr + 16, '0, 16);
      write_bytes(addr + 32, '0, 16);
      write_bytes(addr + 48, '0, 16);
    endfunction

    function kfec_cqe_t read_cqe(longint unsigned addr);
      return kfec_cqe_t'(read_bytes(addr, CQE_BYTES));
    endfunction

    // RESET
    task reset_models();
      fetch_fifo.delete();
      fetch_active = 1'b0;
      fetch_busy   = '0;
      jobs.delete();
      fetch_result_queue.delete();
      tx_queue.delete();
      rx_queue.delete();
      rd_error_queue.delete();
      wr_error_queue.delete();
      req_taken = 1'b0;
      beats = 0;
      done_wait = 1'b0;
      cqe_busy = '0;
      last_entry_dispatch = 0;
      foreach (tag_plan[t]) tag_plan[t] = null;
      vif.fetch_ready <= 1'b0;
      vif.fetch_result_valid <= 1'b0;
      vif.fetch_result <= '0;
      vif.tx_result_valid <= 1'b0;
      vif.tx_result <= '0;
      vif.rx_result_valid <= 1'b0;
      vif.rx_result <= '0;
      vif.rd_error_valid <= 1'b0;
      vif.rd_error <= '0;
      vif.wr_error_valid <= 1'b0;
      vif.wr_error <= '0;
      vif.rd_busy <= '0;
      vif.wr_busy <= '0;
      vif.req_ready <= 1'b0;
      vif.beat_ready <= 1'b0;
      vif.done_valid <= 1'b0;
      vif.done <= '0;
    endtask

    task run();
      reset_models();
      forever begin
        @(posedge vif.clk_i);
        if (!vif.rst_ni) reset_models();
        else step();
      end
    endtask

    task step();
      cycle++;
      if (vif.irq && !irq_seen) irq_rise_cycle = cycle;
      irq_seen = vif.irq;
      sample_dispatch();
      sample_kill();
      sample_cqe();
      advance_fetch();
      advance_paths();
      advance_cqe();
      drive_ports();
      drive_busy();
      vif.fetch_ready <= !fetch_stall && rng.chance(fetch_ready_percent);
      vif.req_ready   <= rng.chance(req_ready_percent);
      vif.beat_ready  <= rng.chance(beat_ready_percent);
    endtask

    // DISPATCH
    task sample_dispatch();
      kfec_dispatch_t dispatch;
      int unsigned sw_tag;
      plat_plan plan;
      if (!(vif.fetch_valid && vif.fetch_ready)) return;
      dispatch = vif.dispatch;
      sw_tag   = 32'(read_bytes(dispatch.desc_addr + 4, 4));
      if (!plans.exists(sw_tag)) begin
        fail($sformatf("dispatch of an unknown descriptor at 0x%0h", dispatch.desc_addr));
        return;
      end
      plan = plans[sw_tag];
      if (plan.dispatched) fail($sformatf("job 0x%0h dispatched twice", sw_tag));
      if (plan.queue_id != int'(dispatch.queue_id) || plan.sq_index != int'(dispatch.sq_index)) begin
        fail($sformatf(
             "job 0x%0h dispatched as queue %0d index %0d, submitted to %0d index %0d",
             sw_tag,
             dispatch.queue_id,
             dispatch.sq_index,
             plan.queue_id,
             plan.sq_index
             ));
      end
      if (dispatch.desc_addr != sq_base[dispatch.queue_id] + 64 * dispatch.sq_index) begin
        fail($sformatf(
             "descriptor address 0x%0h for queue %0d index %0d",
             dispatch.desc_addr,
             dispatch.queue_id,
             dispatch.sq_index
             ));
      end
      plan.dispatched = 1'b1;
      plan.tag = int'(dispatch.tag);
      if (hold_mask[dispatch.queue_id]) plan.aborted = 1'b1;
      plan.dispatch_cycle = cycle;
      tag_plan[dispatch.tag] = plan;
      dispatch_queue_log.push_back(int'(dispatch.queue_id));
      dispatch_cycle_log.push_back(cycle);
      fetch_fifo.push_back(dispatch);
    endtask

    task sample_kill();
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (vif.job_kill[t] && tag_plan[t] != null) tag_plan[t].killed = 1'b1;
      end
    endtask

    // DESCRIPTOR FETCH
    // The error record, the end of busy and the fetch result share one cycle on purpose.
    task advance_fetch();
      if (!fetch_active) begin
        if (fetch_fifo.size() > 0) begin
          fetch_current = fetch_fifo.pop_front();
          fetch_plan = tag_plan[fetch_current.tag];
          fetch_count = fetch_plan.fetch_latency;
          fetch_active = 1'b1;
          fetch_busy[fetch_current.tag] = 1'b1;
        end
      end else if (fetch_count > 0) begin
        fetch_count--;
      end else begin
        if (fetch_plan.fetch_status == STATUS_BUS_ERROR) begin
          rd_error_queue.push_back('{tag: fetch_current.tag, client: 2'(RD_CLIENT_DESC),
                                   addr: fetch_current.desc_addr});
        end
        fetch_busy[fetch_current.tag] = 1'b0;
        fetch_result_queue.push_back('{tag: fetch_current.tag, sw_tag: fetch_plan.sw_tag,
                                     status: fetch_plan.fetch_status});
        if (fetch_plan.fetch_status == STATUS_OK) begin
          plat_path_job job;
          job = new(fetch_plan, int'(fetch_current.tag));
          jobs.push_back(job);
        end
        fetch_active = 1'b0;
      end
    endtask

    // PATHS
    // A killed job stops two cycles after it sees the kill, as a pipeline would drain it.
    task advance_paths();
      plat_path_job keep[$];
      foreach (jobs[i]) begin
        plat_path_job job;
        plat_plan plan;
        job  = jobs[i];
        plan = job.plan;
        if (!job.ending) begin
          bit finish;
          job.elapsed++;
          if (plan.read_error_at >= 0 && job.elapsed == plan.read_error_at + 1) begin
            rd_error_queue.push_back('{tag: 2'(job.tag), client: 2'(RD_CLIENT_LLR),
                                     addr: 64'h0000_0040_0000_0000 + 64'(plan.sw_tag) * 64'h100});
            job.error_sent = 1'b1;
          end
          if (plan.write_error_at >= 0 && job.elapsed == plan.write_error_at + 1) begin
            wr_error_queue.push_back('{tag: 2'(job.tag), client: 2'(WR_CLIENT_HARD),
                                     addr: 64'h0000_0050_0000_0000 + 64'(plan.sw_tag) * 64'h100});
            job.error_sent = 1'b1;
          end
          if (plan.killed) job.kill_wait++;
          if (job.kill_wait >= 2) begin
            finish = 1'b1;
          end else if (plan.aborted || job.error_sent) begin
            finish = 1'b0;
            if (job.elapsed > kill_timeout) begin
              fail($sformatf("job 0x%0h (tag %0d) never killed", plan.sw_tag, job.tag));
              finish = 1'b1;
            end
          end else begin
            finish = job.elapsed >= plan.path_latency;
          end
          if (finish) begin
            kfec_result_t result;
            result = '{
                tag: 2'(job.tag),
                status: plan.path_status,
                tb_crc_checked: plan.tb_crc_checked,
                tb_crc_pass: plan.tb_crc_pass,
                cb_crc_fail: plan.cb_crc_fail,
                half_iters: plan.half_iters,
                cb_count: plan.cb_count
            };
            if (plan.rx) rx_queue.push_back(result);
            else tx_queue.push_back(result);
            job.ending = 1'b1;
            job.tail   = plan.write_tail;
          end
          keep.push_back(job);
        end else if (job.tail > 0) begin
          job.tail--;
          job.tail_steps++;
          keep.push_back(job);
        end else if (plan.tail_error) begin
          wr_error_queue.push_back('{tag: 2'(job.tag), client: 2'(WR_CLIENT_HARQ),
                                   addr: 64'h0000_0060_0000_0000 + 64'(plan.sw_tag) * 64'h100});
        end
      end
      jobs = keep;
    endtask

    // COMPLETION WRITES
    task sample_cqe();
      if (vif.req_valid && vif.req_ready) begin
        if (req_taken) fail("second completion-write request before the first was done");
        req_taken   = 1'b1;
        req_current = vif.req;
        if (fetch_busy[vif.req.tag]) fail("completion write while the descriptor fetch is busy");
        foreach (jobs[i]) begin
          if (jobs[i].tag == int'(vif.req.tag)) begin
            fail($sformatf("completion write for tag %0d before its transfers finished", vif.req.tag
                 ));
          end
        end
        if (vif.req.len != DMA_LEN_W'(CQE_BYTES)) fail("completion-write length is not 16");
      end
      if (vif.beat_valid && vif.beat_ready) begin
        if (beats >= 2) begin
          fail("more than two completion-entry beats");
        end else begin
          if (vif.beat.last != (beats == 1)) fail("completion-entry last flag misplaced");
          beat_data[beats] = vif.beat.data;
          beats++;
        end
      end
    endtask

    task advance_cqe();
      vif.done_valid <= 1'b0;
      if (!(req_taken && beats == 2)) return;
      if (!done_wait) begin
        done_wait = 1'b1;
        done_count = rng.range(done_latency_min, done_latency_max);
        cqe_busy[req_current.tag] = 1'b1;
      end else if (done_count > 0) begin
        done_count--;
      end else begin
        plat_plan plan;
        bit error;
        plan  = tag_plan[req_current.tag];
        error = plan != null && plan.cqe_fail;
        if (plan == null) begin
          fail($sformatf("completion entry for tag %0d, which was never dispatched", req_current.tag
               ));
        end else begin
          if (plan.dispatch_cycle < last_entry_dispatch) begin
            fail($sformatf("job 0x%0h completes after a job dispatched later", plan.sw_tag));
          end
          last_entry_dispatch = plan.dispatch_cycle;
        end
        vif.done_valid <= 1'b1;
        vif.done <= '{tag: req_current.tag, err: error};
        if (error) begin
          wr_error_queue.push_back('{tag: req_current.tag, client: 2'(WR_CLIENT_CQE),
                                   addr: req_current.addr});
        end else begin
          write_bytes(req_current.addr, {beat_data[1], beat_data[0]}, CQE_BYTES);
          if (plan != null) plan.cqe_written = 1'b1;
        end
        cqe_addr_log.push_back(req_current.addr);
        cqe_done_cycle_log.push_back(cycle);
        cqe_count++;
        cqe_busy[req_current.tag] = 1'b0;
        req_taken = 1'b0;
        beats = 0;
        done_wait = 1'b0;
      end
    endtask

    // PORT DRIVERS
    task drive_ports();
      vif.fetch_result_valid <= fetch_result_queue.size() > 0;
      if (fetch_result_queue.size() > 0) vif.fetch_result <= fetch_result_queue.pop_front();
      vif.tx_result_valid <= tx_queue.size() > 0;
      if (tx_queue.size() > 0) vif.tx_result <= tx_queue.pop_front();
      vif.rx_result_valid <= rx_queue.size() > 0;
      if (rx_queue.size() > 0) vif.rx_result <= rx_queue.pop_front();
      vif.rd_error_valid <= rd_error_queue.size() > 0;
      if (rd_error_queue.size() > 0) vif.rd_error <= rd_error_queue.pop_front();
      vif.wr_error_valid <= wr_error_queue.size() > 0;
      if (wr_error_queue.size() > 0) vif.wr_error <= wr_error_queue.pop_front();
    endtask

    task drive_busy();
      logic [NUM_TAGS-1:0] rd_busy;
      logic [NUM_TAGS-1:0] wr_busy;
      rd_busy = fetch_busy;
      wr_busy = cqe_busy;
      foreach (jobs[i]) begin
        if (!jobs[i].ending) rd_busy[jobs[i].tag] = 1'b1;
        if (!(jobs[i].ending && jobs[i].tail_steps == 0 && jobs[i].plan.late_write)) begin
          wr_busy[jobs[i].tag] = 1'b1;
        end
      end
      vif.rd_busy <= rd_busy;
      vif.wr_busy <= wr_busy;
    endtask

    function bit quiet();
      return !fetch_active && fetch_fifo.size() == 0 && jobs.size() == 0 && !req_taken;
    endfunction
  endclass

  // REGISTER PORT DRIVER
  class plat_axil;
    virtual tb_plat_if vif;
    plat_rng rng;
    semaphore lock;
    int unsigned delay_max = 2;
    int unsigned ready_percent = 70;
    int unsigned errors;

    function new(virtual tb_plat_if vif, plat_rng rng);
      this.vif = vif;
      this.rng = rng;
      lock = new(1);
    endfunction

    task idle();
      vif.awvalid <= 1'b0;
      vif.awaddr  <= '0;
      vif.awprot  <= '0;
      vif.wvalid  <= 1'b0;
      vif.wdata   <= '0;
      vif.wstrb   <= '0;
      vif.bready  <= 1'b0;
      vif.arvalid <= 1'b0;
      vif.araddr  <= '0;
      vif.arprot  <= '0;
      vif.rready  <= 1'b0;
    endtask

    task write(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data, input logic [3:0] strb,
               output logic [1:0] resp);
      int unsigned aw_delay;
      int unsigned w_delay;
      lock.get(1);
      aw_delay = rng.range(0, delay_max);
      w_delay  = rng.range(0, delay_max);
      fork
        begin
          repeat (aw_delay) @(posedge vif.clk_i);
          vif.awvalid <= 1'b1;
          vif.awaddr  <= addr;
          vif.awprot  <= 3'(rng.range(0, 7));
          do @(posedge vif.clk_i); while (!vif.awready);
          vif.awvalid <= 1'b0;
        end
        begin
          repeat (w_delay) @(posedge vif.clk_i);
          vif.wvalid <= 1'b1;
          vif.wdata  <= data;
          vif.wstrb  <= strb;
          do @(posedge vif.clk_i); while (!vif.wready);
          vif.wvalid <= 1'b0;
        end
      join
      do begin
        vif.bready <= rng.chance(ready_percent);
        @(posedge vif.clk_i);
      end while (!(vif.bvalid && vif.bready));
      resp = vif.bresp;
      vif.bready <= 1'b0;
      lock.put(1);
    endtask

    task read(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data,
              output logic [1:0] resp);
      lock.get(1);
      repeat (rng.range(0, delay_max)) @(posedge vif.clk_i);
      vif.arvalid <= 1'b1;
      vif.araddr  <= addr;
      vif.arprot  <= 3'(rng.range(0, 7));
      do @(posedge vif.clk_i); while (!vif.arready);
      vif.arvalid <= 1'b0;
      do begin
        vif.rready <= rng.chance(ready_percent);
        @(posedge vif.clk_i);
      end while (!(vif.rvalid && vif.rready));
      data = vif.rdata;
      resp = vif.rresp;
      vif.rready <= 1'b0;
      lock.put(1);
    endtask

    task write_expect(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                      input logic [1:0] expected);
      logic [1:0] resp;
      write(addr, data, 4'hF, resp);
      if (resp !== expected) begin
        errors++;
        $error("%0t: write 0x%08h to 0x%03h answered %0d, expected %0d", $time, data, addr, resp,
               expected);
      end
    endtask

    task write_ok(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data);
      write_expect(addr, data, OKAY);
    endtask

    task read_value(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data);
      logic [1:0] resp;
      read(addr, data, resp);
      if (resp !== OKAY) begin
        errors++;
        $error("%0t: read of 0x%03h answered %0d", $time, addr, resp);
      end
    endtask

    task read_expect(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] expected,
                     input logic [1:0] expected_resp = OKAY);
      logic [31:0] data;
      logic [ 1:0] resp;
      read(addr, data, resp);
      if (resp !== expected_resp || data !== expected) begin
        errors++;
        $error("%0t: read of 0x%03h gave 0x%08h answer %0d, expected 0x%08h answer %0d", $time,
               addr, data, resp, expected, expected_resp);
      end
    endtask
  endclass

  // SOFTWARE VIEW OF ONE QUEUE
  class plat_queue;
    int unsigned q;
    plat_env env;
    plat_axil axil;
    longint unsigned sq_base;
    longint unsigned cq_base;
    int unsigned sq_log2 = 1;
    int unsigned cq_log2 = 1;
    int unsigned sq_tail;
    int unsigned sq_head;
    int unsigned cq_head;
    bit phase = 1'b1;
    plat_plan pending[$];
    int unsigned completed;
    int unsigned errors;
    longint unsigned stats[NUM_STATS];  // expected counters, from the checked entries

    function new(int unsigned q, plat_env env, plat_axil axil);
      this.q = q;
      this.env = env;
      this.axil = axil;
    endfunction

    function int unsigned sq_mask();
      return (1 << sq_log2) - 1;
    endfunction

    function int unsigned cq_mask();
      return (1 << cq_log2) - 1;
    endfunction

    function logic [AXIL_ADDR_W-1:0] addr(int unsigned offset);
      return queue_reg(q, offset);
    endfunction

    task configure(longint unsigned sq_base, longint unsigned cq_base, int unsigned sq_log2,
                   int unsigned cq_log2);
      this.sq_base = sq_base;
      this.cq_base = cq_base;
      this.sq_log2 = sq_log2;
      this.cq_log2 = cq_log2;
      sq_tail = 0;
      sq_head = 0;
      cq_head = 0;
      phase = 1'b1;
      env.sq_base[q] = sq_base;
      env.clear_region(cq_base, CQE_BYTES << cq_log2);
      axil.write_ok(addr(SQ_BASE_LO), sq_base[31:0]);
      axil.write_ok(addr(SQ_BASE_HI), sq_base[63:32]);
      axil.write_ok(addr(CQ_BASE_LO), cq_base[31:0]);
      axil.write_ok(addr(CQ_BASE_HI), cq_base[63:32]);
      axil.write_ok(addr(RING_SIZE), (cq_log2 << 8) | sq_log2);
    endtask

    task coalesce(int unsigned count, int unsigned timer);
      axil.write_ok(addr(COAL_COUNT), count);
      axil.write_ok(addr(COAL_TIMER), timer);
    endtask

    task enable();
      axil.write_ok(addr(CTRL), 32'h1);
    endtask

    task stop();
      axil.write_ok(addr(CTRL), 32'h0);
    endtask

    task abort();
      axil.write_ok(addr(CTRL), 32'h2);
    endtask

    task read_state(output int unsigned state);
      logic [31:0] status;
      axil.read_value(addr(STATUS), status);
      state = int'(status[1:0]);
    endtask

    task wait_state(int unsigned state, int unsigned limit = 20000);
      int unsigned now;
      for (int unsigned i = 0; i < limit; i++) begin
        read_state(now);
        if (now == state) return;
      end
      errors++;
      $error("%0t: queue %0d never reached state %0d", $time, q, state);
    endtask

    function int unsigned sq_free();
      return sq_mask() - ((sq_tail - sq_head) & sq_mask());
    endfunction

    // Descriptors are written first and the doorbell once, so a batch can meet dispatch.
    task submit(plat_plan plans[$], bit ring = 1'b1);
      logic [31:0] head;
      int unsigned count;
      if (plans.size() > sq_mask()) begin
        errors++;
        $error("%0t: %0d descriptors do not fit queue %0d", $time, plans.size(), q);
        return;
      end
      while (sq_free() < plans.size()) begin
        axil.read_value(addr(SQ_HEAD), head);
        sq_head = head;
        if (sq_free() < plans.size()) begin
          poll(count);
          repeat (8) @(posedge env.vif.clk_i);
        end
      end
      foreach (plans[i]) begin
        plans[i].queue_id = q;
        plans[i].sq_index = sq_tail;
        env.plans[plans[i].sw_tag] = plans[i];
        env.write_descriptor(sq_base + 64 * sq_tail, plans[i]);
        sq_tail = (sq_tail + 1) & sq_mask();
        pending.push_back(plans[i]);
      end
      if (ring) axil.write_ok(addr(SQ_TAIL), sq_tail);
    endtask

    task ring_doorbell();
      axil.write_ok(addr(SQ_TAIL), sq_tail);
    endtask

    // STATISTICS MODEL
    // Counters are in register order, each saturating at 2^32 - 1.
    static function void entry_increments(kfec_cqe_t entry,
                                          output longint unsigned increment[NUM_STATS]);
      increment[0] = 1;
      increment[1] = entry.cb_count;
      increment[2] = entry.status == 8'(STATUS_CRC_FAIL);
      increment[3] = entry.status == 8'(STATUS_DESC_ERROR) || entry.status == 8'(STATUS_BUS_ERROR);
      increment[4] = entry.half_iters;
    endfunction

    function void count_entry(kfec_cqe_t entry);
      longint unsigned increment[NUM_STATS];
      entry_increments(entry, increment);
      foreach (stats[s]) stats[s] = saturate(stats[s] + increment[s]);
    endfunction

    static function longint unsigned saturate(longint unsigned value);
      return value > STAT_MAX ? STAT_MAX : value;
    endfunction

    function logic [AXIL_ADDR_W-1:0] stat_addr(int unsigned index);
      return addr(STAT_JOBS + 4 * index);
    endfunction

    task stat_write(int unsigned index, logic [31:0] value);
      axil.write_ok(stat_addr(index), value);
      stats[index] = value;
    endtask

    task stat_clear();
      axil.write_ok(addr(STAT_CLEAR), 32'h1);
      foreach (stats[s]) stats[s] = 0;
    endtask

    task check_stats(string when);
      logic [31:0] value;
      foreach (stats[s]) begin
        axil.read_value(stat_addr(s), value);
        if (value !== 32'(stats[s])) begin
          errors++;
          $error("%0t: queue %0d counter 0x%02h is 0x%08h %s, expected 0x%08h", $time, q,
                 STAT_JOBS + 4 * s, value, when, 32'(stats[s]));
        end
      end
    endtask

    function void check_entry(kfec_cqe_t got);
      plat_plan  plan;
      kfec_cqe_t expected;
      if (pending.size() == 0) begin
        errors++;
        $error("%0t: queue %0d unexpected completion %p", $time, q, got);
        return;
      end
      plan = pending.pop_front();
      expected = plan.expected(phase);
      count_entry(expected);
      if (got !== expected) begin
        errors++;
        $error("%0t: queue %0d completion %0d of job 0x%0h\n  got      %p\n  expected %p", $time,
               q, cq_head, plan.sw_tag, got, expected);
      end
      completed++;
    endfunction

    // New entries are found by their phase bit, as a driver would.
    task poll(output int unsigned count, input bit write_head = 1'b1);
      kfec_cqe_t entry;
      count = 0;
      forever begin
        entry = env.read_cqe(cq_base + CQE_BYTES * cq_head);
        if (entry.flags[CQE_FLAG_PHASE] != phase) break;
        check_entry(entry);
        cq_head = (cq_head + 1) & cq_mask();
        if (cq_head == 0) phase = !phase;
        count++;
      end
      if (count > 0 && write_head) axil.write_ok(addr(CQ_HEAD), cq_head);
    endtask

    task drain(int unsigned limit = 100000);
      int unsigned count;
      int unsigned waited;
      waited = 0;
      while (pending.size() > 0 && waited < limit) begin
        poll(count);
        if (count == 0) begin
          repeat (4) @(posedge env.vif.clk_i);
          waited += 4;
        end
      end
      if (pending.size() > 0) begin
        errors++;
        $error("%0t: queue %0d still owes %0d completions", $time, q, pending.size());
      end
    endtask
  endclass

endpackage
