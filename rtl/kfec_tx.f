-f rtl/kfec_common.f
rtl/kfec_tx_pkg.sv
rtl/kfec_crc.sv
rtl/kfec_qpp_agen.sv
rtl/kfec_tx_seg_gather.sv
rtl/kfec_tx_seg.sv
rtl/kfec_enc_read.sv
rtl/kfec_turbo_enc.sv
rtl/kfec_cc_enc.sv
rtl/kfec_rate_match_walk.sv
rtl/kfec_rate_match_pack.sv
rtl/kfec_rate_match.sv
rtl/kfec_tx_path.sv
