// Byte queue and beat slot that pack the HARQ write-back into AXI beats.
module kfec_rr_harq_pack
  import kfec_pkg::*;
  import kfec_rx_pkg::*;
#(
    parameter  int unsigned PUSH_BYTES = 6,
    parameter  int unsigned WB_BYTES   = 32,
    localparam int unsigned WB_W       = 8 * WB_BYTES,
    localparam int unsigned WB_COUNT_W = $clog2(WB_BYTES + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,  // block start, queue empty
    input logic load_i,  // write-back start, beat count valid
    input logic [HARQ_BEATS_W-1:0] beats_i,  // beats of the padded region
    input logic active_i,  // write-back runs
    input logic drop_i,  // remaining beats go out as zeros
    // reads and their bytes
    input logic [WB_COUNT_W-1:0] issue_count_i,  // bytes of this cycle's read
    input logic [WB_COUNT_W-1:0] push_count_i,  // bytes pushed this cycle
    input logic [WB_COUNT_W-1:0] arrive_count_i,  // bytes arriving, also dropped
    input logic [8*PUSH_BYTES-1:0] push_bytes_i,
    input logic reads_done_i,  // every read issued
    output logic space_o,  // room for one more read
    output logic done_o,  // every beat taken
    // DMA write beats
    output logic wr_beat_valid_o,
    input logic wr_beat_ready_i,
    output kfec_dma_wr_beat_t wr_beat_o
);

  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;

  // BYTE QUEUE
  logic              [        WB_W-1:0] wbuf_q;
  logic              [  WB_COUNT_W-1:0] wcount_q;
  logic              [  WB_COUNT_W-1:0] winflight_q;
  logic              [  WB_COUNT_W-1:0] wpop;
  logic              [  WB_COUNT_W-1:0] wcount_mid;

  // BEAT SLOT
  logic                                 wslot_valid_q;
  kfec_dma_wr_beat_t                    wslot_q;
  logic                                 wslot_free;
  logic                                 wslot_load;
  logic              [HARQ_BEATS_W-1:0] wbeats_left_q;

  // BYTE QUEUE
  // Each read pushes its bytes two cycles later, so a read waits for room for the bytes of
  // every read still on its way.
  assign space_o = (wcount_q + winflight_q) <= WB_COUNT_W'(WB_BYTES - PUSH_BYTES);
  assign wpop = (wslot_load && !drop_i)
      ? ((wcount_q >= WB_COUNT_W'(BEAT_BYTES)) ? WB_COUNT_W'(BEAT_BYTES) : wcount_q) : '0;
  assign wcount_mid = wcount_q - wpop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wbuf_q      <= '0;
      wcount_q    <= '0;
      winflight_q <= '0;
    end else if (clear_i) begin
      wbuf_q      <= '0;
      wcount_q    <= '0;
      winflight_q <= '0;
    end else if (active_i) begin
      wbuf_q <= (wbuf_q >> (8 * wpop)) | (WB_W'(push_bytes_i) << (8 * wcount_mid));
      wcount_q <= wcount_mid + push_count_i;
      winflight_q <= winflight_q + issue_count_i - arrive_count_i;
    end
  end

  // BEAT SLOT
  // Bytes above the count are zero, so the last beat is padded with zeros.
  assign wslot_free = !wslot_valid_q || wr_beat_ready_i;
  assign wslot_load = active_i && wslot_free && (wbeats_left_q != '0)
      && (drop_i || (wcount_q >= WB_COUNT_W'(BEAT_BYTES))
      || (reads_done_i && (winflight_q == '0) && (wcount_q != '0)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wslot_valid_q <= 1'b0;
      wslot_q       <= '0;
      wbeats_left_q <= '0;
    end else if (load_i) begin
      wbeats_left_q <= beats_i;
    end else begin
      if (wslot_load) begin
        wslot_valid_q <= 1'b1;
        wslot_q.data  <= drop_i ? '0 : wbuf_q[AXI_DATA_W-1:0];
        wslot_q.last  <= (wbeats_left_q == HARQ_BEATS_W'(1));
        wbeats_left_q <= wbeats_left_q - HARQ_BEATS_W'(1);
      end else if (wr_beat_ready_i) begin
        wslot_valid_q <= 1'b0;
      end
    end
  end

  assign done_o          = (wbeats_left_q == '0) && !wslot_valid_q;
  assign wr_beat_valid_o = wslot_valid_q;
  assign wr_beat_o       = wslot_q;

endmodule
