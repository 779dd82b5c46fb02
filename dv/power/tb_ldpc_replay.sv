module tb_ldpc_replay;
  import kfec_pkg::*;
  import kfec_power_ldpc_pkg::*;

  localparam realtime HALF_PERIOD = 7.8ns;
  localparam int unsigned MISMATCHES_SHOWN = 10;
  localparam int unsigned FILL_BLOCKS = 2;  // hand-outs that include the pipeline fill
  localparam int unsigned LANES = `KFEC_REPLAY_LANES;  // the netlist's or the RTL's

  logic clk = 1'b0;
  logic clock_enable = 1'b0;  // latched while the clock is low, as a clock gate does
  logic dut_clk;
  kfec_power_ldpc_in_t inputs = '0;
  kfec_power_ldpc_out_t outputs;
  kfec_power_ldpc_in_t next_inputs;
  kfec_power_ldpc_out_t expected;
  logic next_enable;

  string trace = "";
  string file = "";
  int fd = 0;
  longint unsigned start = 0;
  longint unsigned length = 0;
  longint unsigned cycle = 0;  // rising edges so far
  logic window_open = 1'b0;  // the next rising edge falls in the window
  longint unsigned mismatches = 0;
  longint unsigned unqualified = 0;  // data outputs that differ outside their valid
  longint unsigned root_enabled = 0;  // window cycles with the decoder's clock running
  longint unsigned handouts[$];

  always #(HALF_PERIOD) clk = ~clk;

  assign dut_clk = clk & clock_enable;

  // DESIGN
  // The netlist has no parameter, so its build names the lane count it was made with.
`ifdef KFEC_GATE_NETLIST
  kfec_ldpc_dec dut (
`else
  kfec_ldpc_dec #(
      .MAX_Z(LANES)
  ) dut (
`endif
      .clk_i                      (dut_clk),
      .rst_ni                     (inputs.rst_ni),
      .job_kill_i                 (inputs.job_kill_i),
      .job_retire_i               (inputs.job_retire_i),
      .fetch_ldpc_alloc_valid_i   (inputs.fetch_ldpc_alloc_valid_i),
      .ldpc_fetch_alloc_ready_o   (outputs.ldpc_fetch_alloc_ready_o),
      .fetch_ldpc_alloc_tag_i     (inputs.fetch_ldpc_alloc_tag_i),
      .ldpc_fetch_alloc_index_o   (outputs.ldpc_fetch_alloc_index_o),
      .fetch_ldpc_entry_wr_en_i   (inputs.fetch_ldpc_entry_wr_en_i),
      .fetch_ldpc_entry_wr_table_i(inputs.fetch_ldpc_entry_wr_table_i),
      .fetch_ldpc_entry_wr_index_i(inputs.fetch_ldpc_entry_wr_index_i),
      .fetch_ldpc_entry_wr_i      (inputs.fetch_ldpc_entry_wr_i),
      .fetch_ldpc_free_i          (inputs.fetch_ldpc_free_i),
      .fetch_ldpc_free_index_i    (inputs.fetch_ldpc_free_index_i),
      .ldr_dec_cb_valid_i         (inputs.ldr_dec_cb_valid_i),
      .dec_ldr_cb_ready_o         (outputs.dec_ldr_cb_ready_o),
      .ldr_dec_cb_i               (inputs.ldr_dec_cb_i),
      .dec_out_valid_o            (outputs.dec_out_valid_o),
      .out_dec_ready_i            (inputs.out_dec_ready_i),
      .dec_out_block_o            (outputs.dec_out_block_o),
      .out_dec_hd_rd_en_i         (inputs.out_dec_hd_rd_en_i),
      .out_dec_hd_rd_copy_i       (inputs.out_dec_hd_rd_copy_i),
      .out_dec_hd_rd_addr_i       (inputs.out_dec_hd_rd_addr_i),
      .dec_out_hd_rd_valid_o      (outputs.dec_out_hd_rd_valid_o),
      .dec_out_hd_rd_data_o       (outputs.dec_out_hd_rd_data_o),
      .out_dec_hd_release_i       (inputs.out_dec_hd_release_i),
      .dec_busy_o                 (outputs.dec_busy_o),
      .dec_llr_claim_o            (outputs.dec_llr_claim_o),
      .dec_llr_claim_half_o       (outputs.dec_llr_claim_half_o),
      .dec_llr_release_o          (outputs.dec_llr_release_o),
      .dec_llr_release_half_o     (outputs.dec_llr_release_half_o),
      .dec_llr_rd_en_o            (outputs.dec_llr_rd_en_o),
      .dec_llr_rd_half_o          (outputs.dec_llr_rd_half_o),
      .dec_llr_rd_sys_offset_o    (outputs.dec_llr_rd_sys_offset_o),
      .dec_llr_rd_par_offset_o    (outputs.dec_llr_rd_par_offset_o),
      .llr_dec_rd_sys_data_i      (inputs.llr_dec_rd_sys_data_i),
      .llr_dec_rd_par_data_i      (inputs.llr_dec_rd_par_data_i)
  );

  // TRACE
  // Record n holds cycle n, from rising edge n to rising edge n + 1. It is read at the
  // falling edge before, where it sets the clock enable, and its inputs change at its
  // rising edge, as flops of the free clock would change them.
  function automatic void read_record();
    int count;
    count = $fscanf(fd, "%d %h %h\n", next_enable, next_inputs, expected);
    if (count != 3) begin
      $display("TEST FAILED: the trace ends at cycle %0d, before the end of the window at %0d", cycle,
               start + length);
      $fatal(1, "trace too short");
    end
  endfunction

  initial begin
    string header;
    int unsigned trace_lanes;
    int unsigned trace_in_w;
    int unsigned trace_out_w;
    if (!$value$plusargs("trace=%s", trace)) $fatal(1, "the replay needs +trace=<file>");
    void'($value$plusargs("dump=%s", file));
    void'($value$plusargs("dump_start=%d", start));
    void'($value$plusargs("dump_cycles=%d", length));
    if (file == "" || length == 0) $fatal(1, "the replay needs +dump=<file> and +dump_cycles=<n>");
    fd = $fopen(trace, "r");
    if (fd == 0) $fatal(1, "cannot read the trace %s", trace);
    if ($fgets(header, fd) == 0
        || $sscanf(header, "# kfec_ldpc_dec port trace, lanes %d, input bits %d, output bits %d",
                   trace_lanes, trace_in_w, trace_out_w) != 3)
      $fatal(1, "%s has no trace header", trace);
    if (trace_lanes != LANES || trace_in_w != IN_W || trace_out_w != OUT_W) begin
      $display("TEST FAILED: %s has %0d lanes, %0d input and %0d output bits, the replay %0d, %0d and %0d",
               trace, trace_lanes, trace_in_w, trace_out_w, LANES, IN_W, OUT_W);
      $fatal(1, "trace of another decoder");
    end
    $display("replay of %s into %0d lanes, window of %0d cycles from cycle %0d", trace, LANES, length,
             start);
    read_record();
    clock_enable = next_enable;
    inputs = next_inputs;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    inputs <= next_inputs;
    if (cycle == start) begin
      $dumpfile(file);
      $dumpvars(0, dut);
      $display("window start: %0d code blocks handed out", handouts.size());
    end
    if (window_open && clock_enable) root_enabled <= root_enabled + 1;
    if (cycle == start + length) finish();
  end

  // OUTPUTS
  // Cycle n ends at this falling edge, so its outputs are compared here before record n + 1
  // is read.
  always @(negedge clk) begin
    kfec_power_ldpc_out_t mask;
    mask = compared(expected);
    if (((outputs ^ expected) & mask) != '0) begin
      mismatches++;
      if (mismatches <= MISMATCHES_SHOWN) show_mismatch(cycle - 1, mask);
    end
    if (outputs != expected) unqualified++;
    if (outputs.dec_out_valid_o && inputs.out_dec_ready_i) handouts.push_back(cycle - 1);
    window_open <= cycle >= start && cycle < start + length;
    if (cycle < start + length) begin
      read_record();
      clock_enable = next_enable;
    end
  end

  function automatic void show_mismatch(longint unsigned at, kfec_power_ldpc_out_t mask);
    kfec_power_ldpc_out_t seen = outputs & mask;
    kfec_power_ldpc_out_t want = expected & mask;
    $display("mismatch in cycle %0d:", at);
    if (seen.ldpc_fetch_alloc_ready_o != want.ldpc_fetch_alloc_ready_o
        || seen.ldpc_fetch_alloc_index_o != want.ldpc_fetch_alloc_index_o)
      $display("  alloc ready and index %b %h, recorded %b %h", seen.ldpc_fetch_alloc_ready_o,
               seen.ldpc_fetch_alloc_index_o, want.ldpc_fetch_alloc_ready_o, want.ldpc_fetch_alloc_index_o);
    if (seen.dec_ldr_cb_ready_o != want.dec_ldr_cb_ready_o)
      $display("  dec_ldr_cb_ready_o %b, recorded %b", seen.dec_ldr_cb_ready_o, want.dec_ldr_cb_ready_o);
    if (seen.dec_out_valid_o != want.dec_out_valid_o || seen.dec_out_block_o != want.dec_out_block_o)
      $display("  dec_out_valid_o %b block %h, recorded %b %h", seen.dec_out_valid_o, seen.dec_out_block_o,
               want.dec_out_valid_o, want.dec_out_block_o);
    if (seen.dec_out_hd_rd_valid_o != want.dec_out_hd_rd_valid_o
        || seen.dec_out_hd_rd_data_o != want.dec_out_hd_rd_data_o)
      $display("  dec_out_hd_rd_valid_o %b data %h, recorded %b %h", seen.dec_out_hd_rd_valid_o,
               seen.dec_out_hd_rd_data_o, want.dec_out_hd_rd_valid_o, want.dec_out_hd_rd_data_o);
    if (seen.dec_busy_o != want.dec_busy_o)
      $display("  dec_busy_o %b, recorded %b", seen.dec_busy_o, want.dec_busy_o);
    if (seen.dec_llr_claim_o != want.dec_llr_claim_o || seen.dec_llr_claim_half_o != want.dec_llr_claim_half_o
        || seen.dec_llr_release_o != want.dec_llr_release_o
        || seen.dec_llr_release_half_o != want.dec_llr_release_half_o)
      $display("  LLR claim %b half %b, release %b half %b, recorded %b %b, %b %b", seen.dec_llr_claim_o,
               seen.dec_llr_claim_half_o, seen.dec_llr_release_o, seen.dec_llr_release_half_o,
               want.dec_llr_claim_o, want.dec_llr_claim_half_o, want.dec_llr_release_o,
               want.dec_llr_release_half_o);
    if (seen.dec_llr_rd_en_o != want.dec_llr_rd_en_o || seen.dec_llr_rd_half_o != want.dec_llr_rd_half_o
        || seen.dec_llr_rd_sys_offset_o != want.dec_llr_rd_sys_offset_o
        || seen.dec_llr_rd_par_offset_o != want.dec_llr_rd_par_offset_o)
      $display("  LLR read %b half %b offsets %h %h, recorded %b %b %h %h", seen.dec_llr_rd_en_o,
               seen.dec_llr_rd_half_o, seen.dec_llr_rd_sys_offset_o, seen.dec_llr_rd_par_offset_o,
               want.dec_llr_rd_en_o, want.dec_llr_rd_half_o, want.dec_llr_rd_sys_offset_o,
               want.dec_llr_rd_par_offset_o);
  endfunction

  // END OF THE WINDOW
  // The same lines as the power dump of tb_top, with the block interval taken from the
  // hand-outs of decoded code blocks at the decoder's port.
  function automatic void finish();
    longint unsigned sum = 0;
    longint unsigned worst = 0;
    int unsigned count = 0;
    $display("activity of %0d cycles from cycle %0d written to %s", length, start, file);
    $display("window end: %0d code blocks handed out", handouts.size());
    $display("root clock enabled cycles %0d", root_enabled);
    foreach (handouts[i]) begin
      if (i >= FILL_BLOCKS && handouts[i] >= start && handouts[i] < start + length) begin
        longint unsigned interval = handouts[i] - handouts[i-1];
        sum += interval;
        count++;
        if (interval > worst) worst = interval;
      end
    end
    if (count == 0) $display("block interval: no steady-state hand-out in the window");
    else
      $display(
          "block interval: %0d intervals in the window, mean %.1f worst %0d cycles",
          count,
          real'(sum) / real'(count),
          worst
      );
    $display("replay: %0d cycles, %0d with a compared output different from the trace, %0d with any output bit different",
             cycle, mismatches, unqualified);
    $dumpflush;
    if (mismatches != 0) begin
      $display("TEST FAILED: %0d cycles with outputs other than recorded", mismatches);
      $fatal(1, "replay mismatch");
    end
    $display("TEST PASSED");
    $finish;
  endfunction
endmodule
