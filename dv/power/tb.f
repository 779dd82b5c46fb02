dv/power/kfec_power_tests.sv
dv/power/kfec_power_dump.sv
dv/power/kfec_power_gate_count.sv
