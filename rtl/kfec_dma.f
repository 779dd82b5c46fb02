-f rtl/kfec_common.f
rtl/kfec_dma_rr_arb.sv
rtl/kfec_dma_track.sv
rtl/kfec_dma_burst_issue.sv
rtl/kfec_dma_rd.sv
rtl/kfec_dma_wr.sv
rtl/kfec_desc_check.sv
rtl/kfec_ldpc_table_check.sv
rtl/kfec_desc_fetch.sv
