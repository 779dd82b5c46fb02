-f rtl/kfec_power.f
-f rtl/kfec_power_sva.f
dv/tb_power/tb_power.sv
