[options]

[gold]
read_liberty -lib sram/RM_IHPSG13_*_typ_1p20V_25C.lib
read_slang -D SYNTHESIS --top kfec_llr_buf gold/rtl/kfec_pkg.sv gold/rtl/kfec_turbo_pkg.sv gold/rtl/kfec_ram_2p.sv gold/rtl/kfec_llr_buf.sv
prep -top kfec_llr_buf
flatten
memory_map
opt_clean

[gate]
read_liberty -lib sram/RM_IHPSG13_*_typ_1p20V_25C.lib
read_slang -D SYNTHESIS --top kfec_llr_buf gate/rtl/kfec_pkg.sv gate/rtl/kfec_turbo_pkg.sv gate/rtl/kfec_ram_2p.sv gate/rtl/kfec_llr_buf.sv
prep -top kfec_llr_buf
flatten
memory_map
opt_clean

# The sat strategy proves partitions with flops vacuously here (its initial-state options
# contradict each other on the gate flops), so every partition goes to sby with abc pdr.
[strategy pdr]
use sby
engine abc pdr
timeout 300
