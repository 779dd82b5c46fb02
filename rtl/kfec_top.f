-f rtl/kfec_common.f
-f rtl/kfec_plat.f
-f rtl/kfec_dma.f
-f rtl/kfec_tx.f
-f rtl/kfec_rx.f
-f rtl/kfec_power.f
rtl/kfec_top.sv
