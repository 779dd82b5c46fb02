-f rtl/kfec_turbo_dec.f
-f rtl/kfec_viterbi.f
-f rtl/kfec_ldpc_dec.f
rtl/kfec_rx_pkg.sv
rtl/kfec_rr_gather.sv
rtl/kfec_rr_stage.sv
rtl/kfec_rr_ldpc_walk.sv
rtl/kfec_rr_walk_cols.sv
rtl/kfec_rr_walk.sv
rtl/kfec_rr_harq_pack.sv
rtl/kfec_rr_harq.sv
rtl/kfec_rate_recovery.sv
rtl/kfec_rx_output.sv
rtl/kfec_rx_path.sv
