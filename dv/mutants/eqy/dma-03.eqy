[options]

[gold]
read_liberty -lib sram/RM_IHPSG13_*_typ_1p20V_25C.lib
read_slang -D SYNTHESIS --top kfec_dma_rd gold/rtl/kfec_pkg.sv gold/rtl/kfec_ram_2p.sv gold/rtl/kfec_dma_rr_arb.sv gold/rtl/kfec_dma_track.sv gold/rtl/kfec_dma_burst_issue.sv gold/rtl/kfec_dma_rd.sv
prep -top kfec_dma_rd
flatten
memory_map
opt_clean

[gate]
read_liberty -lib sram/RM_IHPSG13_*_typ_1p20V_25C.lib
read_slang -D SYNTHESIS --top kfec_dma_rd gate/rtl/kfec_pkg.sv gate/rtl/kfec_ram_2p.sv gate/rtl/kfec_dma_rr_arb.sv gate/rtl/kfec_dma_track.sv gate/rtl/kfec_dma_burst_issue.sv gate/rtl/kfec_dma_rd.sv
prep -top kfec_dma_rd
flatten
memory_map
opt_clean

# The mutated field of req_entry has no load, so req_entry is compared only through the
# flops it feeds.
[match kfec_dma_rd]
gold-nomatch req_entry
gate-nomatch req_entry

# The sat strategy proves partitions with flops vacuously here (its initial-state options
# contradict each other on the gate flops), so every partition goes to sby with abc pdr.
[strategy pdr]
use sby
engine abc pdr
timeout 300
