// Staging RAM of one code block in two banks, packed per bank as the gather fills it.
module kfec_rr_stage
  import kfec_pkg::*;
  import kfec_rx_pkg::*;
#(
    parameter  int unsigned MAX_E            = E_MAX,
    localparam int unsigned STAGE_BANK_DEPTH = ((MAX_E + 1) / 2 + STAGE_LLRS - 1) / STAGE_LLRS,
    localparam int unsigned STAGE_INDEX_W    = $clog2(STAGE_BANK_DEPTH * STAGE_LLRS)
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // gather writes
    input  logic                                      gather_stage_wr_valid_i,
    input  logic [ STAGE_LLRS-1:0][        LLR_W-1:0] gather_stage_wr_data_i,
    input  logic [ STAGE_LLRS-1:0]                    gather_stage_wr_bank_i,
    input  logic [ STAGE_LLRS-1:0]                    gather_stage_wr_keep_i,
    input  logic                                      gather_stage_wr_last_i,
    output logic                                      stage_gather_wr_done_o,
    // walk reads
    input  logic [STAGE_BANKS-1:0]                    walk_stage_rd_en_i,
    input  logic [STAGE_BANKS-1:0][STAGE_INDEX_W-1:0] walk_stage_rd_index_i,
    output logic [STAGE_BANKS-1:0][        LLR_W-1:0] stage_walk_rd_data_o
);

  localparam int unsigned SLOT_W = $clog2(STAGE_LLRS);
  localparam int unsigned WORD_W = STAGE_INDEX_W - SLOT_W;
  // A beat of eight LLRs holds at most five of one bank, so a bank's packing
  // register never holds more than seven LLRs plus five new ones.
  localparam int unsigned BEAT_MAX = STAGE_LLRS / 2 + 1;
  localparam int unsigned PACK_SLOTS = STAGE_LLRS - 1 + BEAT_MAX;
  localparam int unsigned FILL_W = $clog2(PACK_SLOTS + 1);

  // INPUT REGISTER
  logic in_valid_q;
  logic in_last_q;
  logic [STAGE_LLRS-1:0][LLR_W-1:0] in_data_q;
  logic [STAGE_LLRS-1:0] in_bank_q;
  logic [STAGE_LLRS-1:0] in_keep_q;

  // PACKING, PER BANK
  logic [STAGE_BANKS-1:0][PACK_SLOTS-1:0][LLR_W-1:0] pack_q;
  logic [STAGE_BANKS-1:0][FILL_W-1:0] fill_q;
  logic [STAGE_BANKS-1:0][WORD_W-1:0] word_q;
  logic [STAGE_BANKS-1:0][PACK_SLOTS-1:0][LLR_W-1:0] pack_all;
  logic [STAGE_BANKS-1:0][FILL_W-1:0] fill_all;
  logic [STAGE_BANKS-1:0] pack_full;
  logic flush_q;  // partial words left after the last beat
  logic [STAGE_BANKS-1:0] flush_write;

  // RAM PORTS
  logic [STAGE_BANKS-1:0] ram_en;
  logic [STAGE_BANKS-1:0] ram_we;
  logic [STAGE_BANKS-1:0][WORD_W-1:0] ram_addr;
  logic [STAGE_BANKS-1:0][STAGE_W-1:0] ram_wr_data;
  logic [STAGE_BANKS-1:0][STAGE_W-1:0] ram_rd_data;

  // READ
  logic [STAGE_BANKS-1:0] rd_valid_q;
  logic [STAGE_BANKS-1:0][SLOT_W-1:0] rd_slot_q;
  logic [STAGE_BANKS-1:0][SLOT_W-1:0] rd_slot_s2_q;
  logic [STAGE_BANKS-1:0][STAGE_W-1:0] rd_word_q;

  // INPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_last_q  <= 1'b0;
    end else begin
      in_valid_q <= gather_stage_wr_valid_i;
      in_last_q  <= gather_stage_wr_valid_i && gather_stage_wr_last_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gather_stage_wr_valid_i) begin
      in_data_q <= gather_stage_wr_data_i;
      in_bank_q <= gather_stage_wr_bank_i;
      in_keep_q <= gather_stage_wr_keep_i;
    end
  end

  // PACKING
  // Each kept LLR of the beat goes to the slot after the LLRs already held
  // for its bank, in beat order. A full word of eight is written at once and
  // the rest moves down.
  always_comb begin
    for (int unsigned b = 0; b < STAGE_BANKS; b++) begin
      logic [FILL_W-1:0] rank;
      pack_all[b] = pack_q[b];
      rank = fill_q[b];
      for (int unsigned i = 0; i < STAGE_LLRS; i++) begin
        if (in_valid_q && in_keep_q[i] && (in_bank_q[i] == b[0])) begin
          pack_all[b][rank] = in_data_q[i];
          rank = rank + FILL_W'(1);
        end
      end
      fill_all[b] = rank;
      pack_full[b] = (fill_all[b] >= FILL_W'(STAGE_LLRS));
      flush_write[b] = (in_last_q || flush_q) && !pack_full[b] && (fill_all[b] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q  <= '0;
      word_q  <= '0;
      flush_q <= 1'b0;
    end else begin
      flush_q <= (in_last_q || flush_q) && (|pack_full);
      for (int unsigned b = 0; b < STAGE_BANKS; b++) begin
        if (stage_gather_wr_done_o) begin
          fill_q[b] <= '0;
          word_q[b] <= '0;
        end else if (pack_full[b]) begin
          fill_q[b] <= fill_all[b] - FILL_W'(STAGE_LLRS);
          word_q[b] <= word_q[b] + WORD_W'(1);
        end else if (flush_write[b]) begin
          fill_q[b] <= '0;
        end else begin
          fill_q[b] <= fill_all[b];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < STAGE_BANKS; b++) begin
      if (in_valid_q || flush_q) begin
        if (pack_full[b]) begin
          pack_q[b] <= pack_all[b] >> (STAGE_LLRS * LLR_W);
        end else begin
          pack_q[b] <= pack_all[b];
        end
      end
    end
  end

  // The block is in the RAM once no bank has a full word left to write.
  assign stage_gather_wr_done_o = (in_last_q || flush_q) && !(|pack_full);

  // MEMORIES
  // The gather fills the banks only while the walk is idle, so each bank
  // needs one port.
  always_comb begin
    for (int unsigned b = 0; b < STAGE_BANKS; b++) begin
      ram_we[b] = pack_full[b] || flush_write[b];
      ram_en[b] = ram_we[b] || walk_stage_rd_en_i[b];
      ram_addr[b] = ram_we[b] ? word_q[b] : walk_stage_rd_index_i[b][STAGE_INDEX_W-1:SLOT_W];
      ram_wr_data[b] = pack_all[b][STAGE_LLRS-1:0];
    end
  end

  for (genvar b = 0; b < STAGE_BANKS; b++) begin : g_bank
    kfec_ram_1p #(
        .DEPTH(STAGE_BANK_DEPTH),
        .WIDTH(STAGE_W)
    ) u_ram (
        .clk_i    (clk_i),
        .en_i     (ram_en[b]),
        .we_i     (ram_we[b]),
        .addr_i   (ram_addr[b]),
        .wr_data_i(ram_wr_data[b]),
        .wr_mask_i({STAGE_W{1'b1}}),
        .rd_data_o(ram_rd_data[b])
    );
  end

  // READ DATA
  // The RAM output is registered whole, and the LLR is picked behind the
  // register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= '0;
    end else begin
      rd_valid_q <= walk_stage_rd_en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < STAGE_BANKS; b++) begin
      if (walk_stage_rd_en_i[b]) rd_slot_q[b] <= walk_stage_rd_index_i[b][SLOT_W-1:0];
      if (rd_valid_q[b]) begin
        rd_slot_s2_q[b] <= rd_slot_q[b];
        rd_word_q[b]    <= ram_rd_data[b];
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < STAGE_BANKS; b++) begin
      stage_walk_rd_data_o[b] = rd_word_q[b][rd_slot_s2_q[b]*LLR_W+:LLR_W];
    end
  end

endmodule
