module kfec_gate_delayed (
    input  wire source_i,
    output wire delayed_o
);
  assign delayed_o = source_i;
endmodule

// The delayed nets of $recrem in the cell models stay undriven under Verilator,
// which holds each flop's internal reset low for good. The binds drive those nets
// from the pins, as a simulator with zero timing-check delays would.
bind sg13g2_dfrbp_1 kfec_gate_delayed u_reset_b (.source_i(RESET_B), .delayed_o(delayed_RESET_B));
bind sg13g2_dfrbp_2 kfec_gate_delayed u_reset_b (.source_i(RESET_B), .delayed_o(delayed_RESET_B));
bind sg13g2_dfrbpq_1 kfec_gate_delayed u_reset_b (.source_i(RESET_B), .delayed_o(delayed_RESET_B));
bind sg13g2_dfrbpq_2 kfec_gate_delayed u_reset_b (.source_i(RESET_B), .delayed_o(delayed_RESET_B));
bind sg13g2_sdfrbp_1 kfec_gate_delayed u_reset_b (.source_i(RESET_B), .delayed_o(delayed_RESET_B));
bind sg13g2_sdfrbp_2 kfec_gate_delayed u_reset_b (.source_i(RESET_B), .delayed_o(delayed_RESET_B));
bind sg13g2_sdfrbpq_1 kfec_gate_delayed u_reset_b (.source_i(RESET_B), .delayed_o(delayed_RESET_B));
bind sg13g2_sdfrbpq_2 kfec_gate_delayed u_reset_b (.source_i(RESET_B), .delayed_o(delayed_RESET_B));
bind sg13g2_sdfbbp_1 kfec_gate_delayed u_reset_b (.source_i(RESET_B), .delayed_o(delayed_RESET_B));
bind sg13g2_sdfbbp_1 kfec_gate_delayed u_set_b (.source_i(SET_B), .delayed_o(delayed_SET_B));
bind sg13g2_dlhr_1 kfec_gate_delayed u_reset_b (.source_i(RESET_B), .delayed_o(delayed_RESET_B));
bind sg13g2_dlhrq_1 kfec_gate_delayed u_reset_b (.source_i(RESET_B), .delayed_o(delayed_RESET_B));
bind sg13g2_dllr_1 kfec_gate_delayed u_reset_b (.source_i(RESET_B), .delayed_o(delayed_RESET_B));
bind sg13g2_dllrq_1 kfec_gate_delayed u_reset_b (.source_i(RESET_B), .delayed_o(delayed_RESET_B));
