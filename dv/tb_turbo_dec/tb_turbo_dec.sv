module tb_turbo_dec;
  import kfec_pkg::*;
  import kfec_turbo_pkg::*;
  import tb_turbo_dec_pkg::*;

  localparam realtime CLOCK_PERIOD = 10ns;

  logic clk = 1'b0;
  longint unsigned cycle_count = 0;
  longint unsigned cycle_limit;

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  always @(posedge clk) cycle_count <= cycle_count + 1;

  tb_turbo_dec_if tb_if (.clk_i(clk));

  assign tb_if.cycle = cycle_count;

  // LLR BUFFER TO DECODER
  logic dec_llr_claim;
  logic dec_llr_claim_half;
  logic dec_llr_release;
  logic dec_llr_release_half;
  logic dec_llr_rd_en;
  logic dec_llr_rd_half;
  logic [PAIR-1:0][LLR_OFFSET_W-1:0] dec_llr_rd_sys_offset;
  logic [LLR_OFFSET_W-1:0] dec_llr_rd_par_offset;
  logic [LLR_BANKS-1:0][LLR_W-1:0] llr_dec_rd_sys_data;
  logic [LLR_BANKS-1:0][2*LLR_W-1:0] llr_dec_rd_par_data;
  logic [TAIL_LLRS-1:0][LLR_W-1:0] llr_dec_tail;

  assign tb_if.dec_llr_claim = dec_llr_claim;
  assign tb_if.dec_llr_claim_half = dec_llr_claim_half;
  assign tb_if.dec_llr_release = dec_llr_release;
  assign tb_if.dec_llr_release_half = dec_llr_release_half;
  assign tb_if.dec_llr_rd_en = dec_llr_rd_en;

  // LLR BUFFER MODEL
  // The decoder side of the input buffer: two halves of four systematic and four parity
  // banks, read data from flops two cycles after the read. The testbench loads a free half
  // through a simple write port, so this unit test does not depend on the loader.
  localparam int unsigned LLR_DEPTH = K_MAX / 4;

  logic [LLR_W-1:0] model_sys[2][LLR_BANKS][LLR_DEPTH];
  logic [2*LLR_W-1:0] model_par[2][LLR_BANKS][LLR_DEPTH];
  logic [TAIL_LLRS-1:0][LLR_W-1:0] model_tail[2];
  logic [1:0] model_owned;
  logic model_rd_s1;
  logic model_rd_half_s1;
  logic [PAIR-1:0][LLR_OFFSET_W-1:0] model_sys_offset_s1;
  logic [LLR_OFFSET_W-1:0] model_par_offset_s1;

  always_ff @(posedge clk or negedge tb_if.rst_ni) begin
    if (!tb_if.rst_ni) begin
      model_owned <= '0;
    end else begin
      if (dec_llr_claim) model_owned[dec_llr_claim_half] <= 1'b1;
      if (dec_llr_release) model_owned[dec_llr_release_half] <= 1'b0;
    end
  end

  assign tb_if.llr_ldr_free = ~model_owned;

  always_ff @(posedge clk) begin
    if (tb_if.ldr_llr_wr_en) begin
      unique case (tb_if.ldr_llr_wr_sel)
        LLR_SEL_SYS: begin
          model_sys[tb_if.ldr_llr_wr_half][tb_if.ldr_llr_wr_bank][tb_if.ldr_llr_wr_offset] <=
              tb_if.ldr_llr_wr_data[LLR_W-1:0];
        end
        LLR_SEL_PAR: begin
          if (tb_if.ldr_llr_wr_mask[0]) begin
            model_par[tb_if.ldr_llr_wr_half][tb_if.ldr_llr_wr_bank][tb_if.ldr_llr_wr_offset][LLR_W-1:0] <=
                tb_if.ldr_llr_wr_data[LLR_W-1:0];
          end
          if (tb_if.ldr_llr_wr_mask[1]) begin
            model_par[tb_if.ldr_llr_wr_half][tb_if.ldr_llr_wr_bank][tb_if.ldr_llr_wr_offset][2*LLR_W-1:LLR_W] <=
                tb_if.ldr_llr_wr_data[2*LLR_W-1:LLR_W];
          end
        end
        default: begin
          model_tail[tb_if.ldr_llr_wr_half][tb_if.ldr_llr_wr_offset] <=
              tb_if.ldr_llr_wr_data[LLR_W-1:0];
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge tb_if.rst_ni) begin
    if (!tb_if.rst_ni) begin
      model_rd_s1 <= 1'b0;
    end else begin
      model_rd_s1 <= dec_llr_rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_llr_rd_en) begin
      model_rd_half_s1    <= dec_llr_rd_half;
      model_sys_offset_s1 <= dec_llr_rd_sys_offset;
      model_par_offset_s1 <= dec_llr_rd_par_offset;
    end
    if (model_rd_s1) begin
      for (int bank = 0; bank < LLR_BANKS; bank++) begin
        llr_dec_rd_sys_data[bank] <=
            model_sys[model_rd_half_s1][bank][model_sys_offset_s1[bank%PAIR]];
        llr_dec_rd_par_data[bank] <= model_par[model_rd_half_s1][bank][model_par_offset_s1];
      end
    end
  end

  assign llr_dec_tail = model_tail[dec_llr_rd_half];

  assert property (@(posedge clk) disable iff (!tb_if.rst_ni)
      dec_llr_rd_en |-> model_owned[dec_llr_rd_half])
  else $error("decoder reads LLR half %0d, which it has not claimed", dec_llr_rd_half);

  // DESIGN
  kfec_turbo_dec u_dec (
      .clk_i                  (clk),
      .rst_ni                 (tb_if.rst_ni),
      .job_kill_i             (tb_if.job_kill),
      .ldr_dec_cb_valid_i     (tb_if.ldr_dec_cb_valid),
      .dec_ldr_cb_ready_o     (tb_if.dec_ldr_cb_ready),
      .ldr_dec_cb_i           (tb_if.ldr_dec_cb),
      .dec_out_valid_o        (tb_if.dec_out_valid),
      .out_dec_ready_i        (tb_if.out_dec_ready),
      .dec_out_block_o        (tb_if.dec_out_block),
      .out_dec_hd_rd_en_i     (tb_if.out_dec_hd_rd_en),
      .out_dec_hd_rd_copy_i   (tb_if.out_dec_hd_rd_copy),
      .out_dec_hd_rd_addr_i   (tb_if.out_dec_hd_rd_addr),
      .dec_out_hd_rd_valid_o  (tb_if.dec_out_hd_rd_valid),
      .dec_out_hd_rd_data_o   (tb_if.dec_out_hd_rd_data),
      .out_dec_hd_release_i   (tb_if.out_dec_hd_release),
      .dec_busy_o             (tb_if.dec_busy),
      .dec_llr_claim_o        (dec_llr_claim),
      .dec_llr_claim_half_o   (dec_llr_claim_half),
      .dec_llr_release_o      (dec_llr_release),
      .dec_llr_release_half_o (dec_llr_release_half),
      .dec_llr_rd_en_o        (dec_llr_rd_en),
      .dec_llr_rd_half_o      (dec_llr_rd_half),
      .dec_llr_rd_sys_offset_o(dec_llr_rd_sys_offset),
      .dec_llr_rd_par_offset_o(dec_llr_rd_par_offset),
      .llr_dec_rd_sys_data_i  (llr_dec_rd_sys_data),
      .llr_dec_rd_par_data_i  (llr_dec_rd_par_data),
      .llr_dec_tail_i         (llr_dec_tail)
  );

  kfec_qpp_agen u_agen (
      .clk_i    (clk),
      .rst_ni   (tb_if.rst_ni),
      .start_i  (tb_if.agen_start),
      .k_i      (tb_if.agen_k),
      .f1_i     (tb_if.agen_f1),
      .f2_i     (tb_if.agen_f2),
      .advance_i(tb_if.agen_advance),
      .valid_o  (tb_if.agen_valid),
      .index_o  (tb_if.agen_index)
  );

  kfec_qpp_agen #(
      .LANES(PAIR)
  ) u_agen_pair (
      .clk_i    (clk),
      .rst_ni   (tb_if.rst_ni),
      .start_i  (tb_if.agen_start),
      .k_i      (tb_if.agen_k),
      .f1_i     (tb_if.agen_f1),
      .f2_i     (tb_if.agen_f2),
      .advance_i(tb_if.agen_pair_advance),
      .valid_o  (tb_if.agen_pair_valid),
      .index_o  (tb_if.agen_pair_index)
  );

  // INTERNAL EVENTS
  // Counted for the tests that must show they reached them: a read and a write of one
  // extrinsic address in one cycle (a pair without a permutation), a half-iteration
  // abandoned while its pairs were still being issued, and the CRC check sharing the
  // hard-decision read port with the output unit.
  logic [LLR_BANKS-1:0] ext_collision;

  for (genvar bank = 0; bank < LLR_BANKS; bank++) begin : g_ext_watch
    assign ext_collision[bank] = u_dec.u_mem.g_ext_bank[bank].u_ext_ram.rd_en_i
        && u_dec.u_mem.g_ext_bank[bank].u_ext_ram.wr_en_i
        && (u_dec.u_mem.g_ext_bank[bank].u_ext_ram.rd_addr_i
            == u_dec.u_mem.g_ext_bank[bank].u_ext_ram.wr_addr_i);
  end

  assign tb_if.collision_waived = u_dec.u_mem.g_ext_bank[0].u_ext_ram.u_ram_checker.collision_waived;

  // CONFLICT INJECTION
  // For a block whose output is undefined anyway, a write of extrinsic bank 0 that meets a
  // read is moved to the address being read, so that the RAM checker sees the conflict.
  always @(negedge clk) begin
    if (tb_if.inject_conflict && u_dec.u_mem.g_ext_bank[0].u_ext_ram.rd_en_i
        && u_dec.u_mem.g_ext_bank[0].u_ext_ram.wr_en_i) begin
      force u_dec.u_mem.g_ext_bank[0].u_ext_ram.wr_addr_i =
          u_dec.u_mem.g_ext_bank[0].u_ext_ram.rd_addr_i;
    end else begin
      release u_dec.u_mem.g_ext_bank[0].u_ext_ram.wr_addr_i;
    end
  end

  always @(posedge clk) begin
    if (tb_if.rst_ni === 1'b1) begin
      if (ext_collision != '0) tb_if.ext_collisions++;
      if (u_dec.ctrl_dec_clear && u_dec.u_fetch.issue_active_q) tb_if.mid_half_clears++;
      if (u_dec.crc_mem_hd_rd_en && (u_dec.u_ctrl.held_q != '0)) tb_if.hd_crc_reads_held++;
      if (u_dec.u_crc_chk.issue_active_q && !u_dec.u_crc_chk.issue_rest_q && tb_if.out_dec_hd_rd_en)
        tb_if.hd_crc_waits++;
    end
  end

  // HANDSHAKE RULES SEEN AT THE PORTS
  property stable_until_ready(logic valid, logic ready, logic [63:0] payload);
    @(posedge clk) disable iff (!tb_if.rst_ni) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  assert property (stable_until_ready(
      tb_if.dec_out_valid, tb_if.out_dec_ready, 64'(tb_if.dec_out_block)
  ))
  else $error("dec_out_valid_o dropped or its record changed before out_dec_ready_i");

  assert property (@(posedge clk) disable iff (!tb_if.rst_ni)
      dec_llr_claim |-> tb_if.ldr_dec_cb_valid && tb_if.dec_ldr_cb_ready &&
                        dec_llr_claim_half == tb_if.ldr_dec_cb.half)
  else $error("LLR half claimed outside a code-block handshake or for the wrong half");

  assert property (@(posedge clk) disable iff (!tb_if.rst_ni)
      tb_if.ldr_dec_cb_valid && tb_if.dec_ldr_cb_ready |-> dec_llr_claim)
  else $error("code-block record accepted without a claim of its half");

  // NO TRANSFER IN RESET
  // Counted rather than asserted, so that only the reset test fails on them.
  always @(posedge clk) begin
    if (tb_if.rst_ni === 1'b0) begin
      if (tb_if.dec_ldr_cb_ready !== 1'b0) begin
        if (tb_if.reset_violations == 0) $display("[%0t] dec_ldr_cb_ready_o high in reset", $time);
        tb_if.reset_violations++;
      end
      if (tb_if.dec_out_valid !== 1'b0 || tb_if.dec_out_hd_rd_valid !== 1'b0) begin
        if (tb_if.reset_violations == 0) $display("[%0t] decoder output valid in reset", $time);
        tb_if.reset_violations++;
      end
    end
  end

  // LLR HALF OWNERSHIP
  logic [1:0] llr_owned;
  logic running_half;

  for (genvar h = 0; h < 2; h++) begin : g_half
    assert property (@(posedge clk) disable iff (!tb_if.rst_ni)
        dec_llr_claim && dec_llr_claim_half == h |=> !tb_if.llr_ldr_free[h])
    else $error("LLR half %0d still free after its claim", h);

    assert property (@(posedge clk) disable iff (!tb_if.rst_ni)
        dec_llr_release && dec_llr_release_half == h |=> tb_if.llr_ldr_free[h])
    else $error("LLR half %0d not free after its release", h);

    assert property (@(posedge clk) disable iff (!tb_if.rst_ni)
        dec_llr_release && dec_llr_release_half == h |-> llr_owned[h])
    else $error("LLR half %0d released while not claimed", h);
  end

  always_ff @(posedge clk or negedge tb_if.rst_ni) begin
    if (!tb_if.rst_ni) begin
      llr_owned <= '0;
      running_half <= 1'b0;
    end else begin
      if (dec_llr_claim) begin
        llr_owned[dec_llr_claim_half] <= 1'b1;
        running_half <= dec_llr_claim_half;
      end
      if (dec_llr_release) llr_owned[dec_llr_release_half] <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!tb_if.rst_ni) $rose(
      tb_if.dec_out_valid
  ) |-> !llr_owned[running_half] || (dec_llr_release && dec_llr_release_half == running_half))
  else $error("decoded block handed out before its LLR half was released");

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle_count == cycle_limit) begin
      $display("TEST FAILED: watchdog, %0d cycles", cycle_limit);
      $fatal(1, "cycle limit reached");
    end
  end

  initial begin
    tb_env env;
    if (!$value$plusargs("max_cycles=%d", cycle_limit)) cycle_limit = 20_000_000;
    env = new(tb_if);
    env.run();
    $finish;
  end
endmodule
