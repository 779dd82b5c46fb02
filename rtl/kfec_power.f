-f rtl/kfec_common.f
rtl/kfec_power_ctrl.sv
