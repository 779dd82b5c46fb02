-f dv/tb_top/tb.f
dv/power/kfec_power_tests.sv
dv/power/kfec_power_dump.sv
dv/power/kfec_power_gate_count.sv
dv/power/kfec_power_mode_count.sv
