// The top-level cover groups sample the design's internal nets, which a netlist does not
// keep, so the gate build takes this empty module in their place.
module kfec_tb_cover (
    input logic        clk,
          kfec_sys_if  sys,
          kfec_axi_if  axi,
          kfec_axil_if axil
);
endmodule
