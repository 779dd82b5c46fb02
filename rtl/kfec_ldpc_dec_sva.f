-f rtl/kfec_common_sva.f
rtl/kfec_ldpc_sched_checker.sv
rtl/kfec_ldpc_cnu_checker.sv
rtl/kfec_ldpc_ctrl_checker.sv
rtl/kfec_ldpc_dec_checker.sv
