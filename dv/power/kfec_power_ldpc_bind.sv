// The trace is taken against the testbench's free-running clock, which the build names
// when it is not tb_top's.
`ifndef KFEC_POWER_CLOCK
`define KFEC_POWER_CLOCK tb_top.clk
`endif

bind kfec_ldpc_dec kfec_power_ldpc_trace #(
    .LANES(MAX_Z)
) u_power_trace (
    .reference_clk_i(`KFEC_POWER_CLOCK),
    .*
);
