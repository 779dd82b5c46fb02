-f rtl/kfec_common_sva.f
-f rtl/kfec_plat_sva.f
-f rtl/kfec_dma_sva.f
-f rtl/kfec_tx_sva.f
-f rtl/kfec_rx_sva.f
-f rtl/kfec_power_sva.f
rtl/kfec_clock_gate_checker.sv
