[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -U SYNTHESIS --top kfec_tx_path -G MAX_K=64 -G MAX_E=256 kfec_pkg.sv kfec_ram_1p.sv kfec_ram_2p.sv kfec_clock_gate.sv kfec_unit_clock.sv kfec_sync.sv kfec_reset_sync.sv kfec_tx_pkg.sv kfec_crc.sv kfec_qpp_agen.sv kfec_tx_seg_gather.sv kfec_tx_seg.sv kfec_enc_read.sv kfec_turbo_enc.sv kfec_cc_enc.sv kfec_rate_match_walk.sv kfec_rate_match_pack.sv kfec_rate_match.sv kfec_tx_path.sv tx-03_shadow.sv
prep -top kfec_tx_path
flatten
memory_map
opt_clean

[files]
../../../rtl/kfec_pkg.sv
../../../rtl/kfec_ram_1p.sv
../../../rtl/kfec_ram_2p.sv
../../../rtl/kfec_clock_gate.sv
../../../rtl/kfec_unit_clock.sv
../../../rtl/kfec_sync.sv
../../../rtl/kfec_reset_sync.sv
../../../rtl/kfec_tx_pkg.sv
../../../rtl/kfec_crc.sv
../../../rtl/kfec_qpp_agen.sv
../../../rtl/kfec_tx_seg_gather.sv
../../../rtl/kfec_tx_seg.sv
../../../rtl/kfec_enc_read.sv
../../../rtl/kfec_turbo_enc.sv
../../../rtl/kfec_cc_enc.sv
../../../rtl/kfec_rate_match_walk.sv
../../../rtl/kfec_rate_match_pack.sv
../../../rtl/kfec_rate_match.sv
../../../rtl/kfec_tx_path.sv
tx-03_shadow.sv
