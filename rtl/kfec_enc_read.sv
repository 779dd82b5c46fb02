// Two-stage read of the input bit memory for both encoders.
module kfec_enc_read
  import kfec_tx_pkg::*;
#(
    parameter int unsigned INFO_W = 1  // fields carried with each word
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 job_drop_i,
    input  logic                 rd_i,
    input  logic [   INFO_W-1:0] rd_info_i,
    input  logic [TX_WORD_W-1:0] in_enc_rd_data_i,
    output logic                 s2_valid_o,
    output logic [   INFO_W-1:0] s2_info_o,
    output logic [TX_WORD_W-1:0] s2_data_o
);

  logic                 s1_valid_q;
  logic [   INFO_W-1:0] s1_info_q;
  logic                 s2_valid_q;
  logic [   INFO_W-1:0] s2_info_q;
  logic [TX_WORD_W-1:0] s2_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= rd_i;
      s2_valid_q <= s1_valid_q && !job_drop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_i) begin
      s1_info_q <= rd_info_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_info_q <= s1_info_q;
      s2_data_q <= in_enc_rd_data_i;
    end
  end

  assign s2_valid_o = s2_valid_q;
  assign s2_info_o  = s2_info_q;
  assign s2_data_o  = s2_data_q;

endmodule
