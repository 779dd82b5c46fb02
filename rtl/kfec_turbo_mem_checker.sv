// Write and read-port checks of the hard-decision RAMs, bound into kfec_turbo_mem.
module kfec_turbo_mem_checker
  import kfec_pkg::*;
  import kfec_turbo_pkg::*;
#(
    parameter  int unsigned NUM_PORTS = 2,
    localparam int unsigned PORT_W    = $clog2(NUM_PORTS)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ctrl_mem_copy_i,
    input logic [1:0] siso_mem_out_valid_i,
    input kfec_siso_out_pair_t [1:0] siso_mem_out_i,
    input logic [NUM_PORTS-1:0] port_en,
    input logic [NUM_PORTS-1:0] port_copy,
    input logic [NUM_PORTS-1:0][HD_ADDR_W-1:0] port_addr,
    input logic [NUM_PORTS-1:0] port_held,  // takes bits fetched with the last word
    input logic hd_rd_en,
    input logic [PORT_W-1:0] hd_rd_port
);

  // CHECK ENABLE
  bit checks_on;

  kfec_check_enable u_check_enable (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .checks_on_o(checks_on),
      .started_o  ()
  );

  // ONE WRITE PER PARITY
  // Both decisions of a parity go into one RAM word, so they must share an offset.
  for (genvar b = 0; b < PAIR; b++) begin : g_parity
    a_one_word :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      (&siso_mem_out_valid_i) |-> (siso_mem_out_i[0][b].offset == siso_mem_out_i[1][b].offset)
        && (siso_mem_out_i[0][b].half != siso_mem_out_i[1][b].half))
    else $error("decisions of parity %0d fall in two words", b);
  end

  // ONE READ PER PORT
  a_one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) $countones(port_en) <= 1)
  else $error("CRC check and output unit read the hard-decision RAMs in one cycle");

  a_read_not_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    hd_rd_en && (|siso_mem_out_valid_i) |-> port_copy[hd_rd_port] != ctrl_mem_copy_i)
  else $error("copy %0d read while the engines write it", ctrl_mem_copy_i);

  // READS IN NATURAL ORDER
  // A word past the split words takes its low bits from the reader's previous RAM word,
  // so it must follow the word before it of the same copy.
  logic [NUM_PORTS-1:0] last_valid_q;
  logic [NUM_PORTS-1:0] last_copy_q;
  logic [NUM_PORTS-1:0][HD_ADDR_W-1:0] last_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= '0;
      last_copy_q  <= '0;
      last_addr_q  <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (port_en[p]) begin
          last_valid_q[p] <= 1'b1;
          last_copy_q[p]  <= port_copy[p];
          last_addr_q[p]  <= port_addr[p];
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      port_en[p] && port_held[p] |-> last_valid_q[p] && (last_copy_q[p] == port_copy[p])
        && (last_addr_q[p] + HD_ADDR_W'(1) == port_addr[p]))
    else
      $error("reader %0d reads word %0d of copy %0d out of order", p, port_addr[p], port_copy[p]);
  end

endmodule

bind kfec_turbo_mem kfec_turbo_mem_checker #(
    .NUM_PORTS(NUM_PORTS)
) u_turbo_mem_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .ctrl_mem_copy_i(ctrl_mem_copy_i),
    .siso_mem_out_valid_i(siso_mem_out_valid_i),
    .siso_mem_out_i(siso_mem_out_i),
    .port_en(port_en),
    .port_copy(port_copy),
    .port_addr(port_addr),
    .port_held({
      port_read[1].upper && (port_read[1].lower_src == HD_LOWER_HELD),
      port_read[0].upper && (port_read[0].lower_src == HD_LOWER_HELD)
    }),
    .hd_rd_en(hd_rd_en),
    .hd_rd_port(hd_rd_port)
);
