-f rtl/kfec_turbo_dec_sva.f
-f rtl/kfec_viterbi_sva.f
-f rtl/kfec_ldpc_dec_sva.f
rtl/kfec_rr_walk_checker.sv
rtl/kfec_rr_stage_checker.sv
rtl/kfec_rr_harq_checker.sv
rtl/kfec_rate_recovery_checker.sv
rtl/kfec_rx_output_checker.sv
rtl/kfec_rx_checker.sv
