-f rtl/kfec_common.f
rtl/kfec_crc.sv
rtl/kfec_qpp_agen.sv
rtl/kfec_turbo_pkg.sv
rtl/kfec_llr_buf.sv
rtl/kfec_siso_fwd.sv
rtl/kfec_siso_lifo.sv
rtl/kfec_siso_bwd.sv
rtl/kfec_siso_llr.sv
rtl/kfec_siso_win.sv
rtl/kfec_siso.sv
rtl/kfec_turbo_fetch.sv
rtl/kfec_turbo_tail.sv
rtl/kfec_turbo_mem.sv
rtl/kfec_turbo_crc_chk.sv
rtl/kfec_iter_ctrl.sv
rtl/kfec_turbo_dec.sv
