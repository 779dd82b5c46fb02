// Burst sizing and the address-channel register of one AXI4 direction.
module kfec_dma_burst_issue
  import kfec_pkg::*;
#(
    parameter  int unsigned NUM_CLIENTS = 4,
    localparam int unsigned CLIENT_W    = $clog2(NUM_CLIENTS),
    localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - 3,
    localparam int unsigned BEATS_W     = DMA_LEN_W - 2,
    localparam int unsigned BURST_W     = $clog2(BURST_MAX) + 1
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // ENTRIES AT THE ISSUE POINTERS
    input  logic [NUM_CLIENTS-1:0][BEAT_ADDR_W-1:0] entry_beat_addr_i,
    input  logic [NUM_CLIENTS-1:0][    BEATS_W-1:0] entry_beats_i,
    input  logic [NUM_CLIENTS-1:0][    BEATS_W-1:0] entry_issued_i,
    output logic [NUM_CLIENTS-1:0][    BURST_W-1:0] burst_beats_o,
    output logic [NUM_CLIENTS-1:0]                  burst_entry_done_o,  // the burst ends the entry
    // GRANTED BURST
    input  logic                                    burst_valid_i,
    input  logic [   CLIENT_W-1:0]                  burst_client_i,
    output logic                                    ax_free_o,
    // AXI ADDRESS CHANNEL
    output logic [   AXI_ID_W-1:0]                  m_axi_axid_o,
    output logic [ AXI_ADDR_W-1:0]                  m_axi_axaddr_o,
    output logic [            7:0]                  m_axi_axlen_o,
    output logic [            2:0]                  m_axi_axsize_o,
    output logic [            1:0]                  m_axi_axburst_o,
    output logic                                    m_axi_axlock_o,
    output logic [            3:0]                  m_axi_axcache_o,
    output logic [            2:0]                  m_axi_axprot_o,
    output logic                                    m_axi_axvalid_o,
    input  logic                                    m_axi_axready_i
);

  // BURST SIZE
  // A burst ends at BURST_MAX beats or at the next BURST_MAX-beat boundary, so it never
  // crosses 4 KB.
  always_comb begin
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      automatic logic [BEATS_W-1:0] remaining;
      automatic logic [BURST_W-1:0] to_boundary;
      remaining = entry_beats_i[c] - entry_issued_i[c];
      to_boundary = BURST_W'(BURST_MAX) - BURST_W'(entry_beat_addr_i[c][3:0]);
      burst_beats_o[c] = (remaining < BEATS_W'(to_boundary)) ? BURST_W'(remaining) : to_boundary;
      burst_entry_done_o[c] = remaining == BEATS_W'(burst_beats_o[c]);
    end
  end

  // ADDRESS REGISTER
  logic                   ax_valid_q;
  logic [   CLIENT_W-1:0] ax_id_q;
  logic [BEAT_ADDR_W-1:0] ax_beat_addr_q;
  logic [            7:0] ax_len_q;

  assign ax_free_o = !ax_valid_q || m_axi_axready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ax_valid_q <= 1'b0;
    end else if (ax_free_o) begin
      ax_valid_q <= burst_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (burst_valid_i) begin
      ax_id_q <= burst_client_i;
      ax_beat_addr_q <= entry_beat_addr_i[burst_client_i];
      ax_len_q <= 8'(burst_beats_o[burst_client_i] - 1'b1);
    end
  end

  assign m_axi_axid_o = AXI_ID_W'(ax_id_q);
  assign m_axi_axaddr_o = {ax_beat_addr_q, 3'b000};
  assign m_axi_axlen_o = ax_len_q;
  assign m_axi_axsize_o = 3'd3;
  assign m_axi_axburst_o = AXI_BURST_INCR;
  assign m_axi_axlock_o = 1'b0;
  assign m_axi_axcache_o = 4'b0011;
  assign m_axi_axprot_o = 3'b000;
  assign m_axi_axvalid_o = ax_valid_q;

endmodule
