-f rtl/kfec_common_sva.f
rtl/kfec_power_ctrl_checker.sv
