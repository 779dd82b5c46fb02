-f rtl/kfec_common_sva.f
rtl/kfec_llr_buf_checker.sv
rtl/kfec_siso_checker.sv
rtl/kfec_siso_lifo_checker.sv
rtl/kfec_qpp_agen_checker.sv
rtl/kfec_turbo_fetch_checker.sv
rtl/kfec_turbo_dec_checker.sv
rtl/kfec_turbo_mem_checker.sv
